// Z store of the SSS search, one 256 x 32 two-port macro
// Port A only writes and port B only reads. The macro has no conflict
// handling, and the SSS never reads a word in the cycle it writes it.
// A register follows the macro, so read data comes two cycles after rd_en.
module bss_ram_sss (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        wr_en,
    input  wire [ 7:0] wr_addr,
    input  wire [31:0] wr_data,
    input  wire        rd_en,
    input  wire [ 7:0] rd_addr,
    output wire [31:0] rd_data
);

  localparam WIDTH = 32;

  // The macro is never enabled in reset, whatever the user's registers hold
  // before their own reset has taken effect.
  wire             write_enable = wr_en & rst_n;
  wire             read_enable = rd_en & rst_n;
  wire [WIDTH-1:0] array_dout;
  wire [WIDTH-1:0] unused_a_dout;
  reg              rd_pending_reg;
  reg  [WIDTH-1:0] rd_data_reg;

  RM_IHPSG13_2P_256x32_c2_bm_bist u_sram (
      .A_CLK      (clk),
      .A_MEN      (write_enable),
      .A_WEN      (write_enable),
      .A_REN      (1'b0),
      .A_ADDR     (wr_addr),
      .A_DIN      (wr_data),
      .A_BM       ({WIDTH{1'b1}}),
      .A_DLY      (1'b1),
      .A_DOUT     (unused_a_dout),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR(8'd0),
      .A_BIST_DIN ({WIDTH{1'b0}}),
      .A_BIST_BM  ({WIDTH{1'b0}}),
      .B_CLK      (clk),
      .B_MEN      (read_enable),
      .B_WEN      (1'b0),
      .B_REN      (read_enable),
      .B_ADDR     (rd_addr),
      .B_DIN      ({WIDTH{1'b0}}),
      .B_BM       ({WIDTH{1'b1}}),
      .B_DLY      (1'b1),
      .B_DOUT     (array_dout),
      .B_BIST_CLK (1'b0),
      .B_BIST_EN  (1'b0),
      .B_BIST_MEN (1'b0),
      .B_BIST_WEN (1'b0),
      .B_BIST_REN (1'b0),
      .B_BIST_ADDR(8'd0),
      .B_BIST_DIN ({WIDTH{1'b0}}),
      .B_BIST_BM  ({WIDTH{1'b0}})
  );

  // Output register
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_pending_reg <= 1'b0;
    end else begin
      rd_pending_reg <= read_enable;
    end
    if (rd_pending_reg) begin
      rd_data_reg <= array_dout;
    end
  end

  assign rd_data = rd_data_reg;

endmodule
