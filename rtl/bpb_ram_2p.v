// Two-port 256-word RAM, one write port and one read port, on an SRAM macro.
// The macro gives its read data late in the cycle after the read (about 5.3 ns
// at the slow corner), so a register follows it and reads take two cycles.
// Widths without a macro are built from flip-flops with the same timing.
module bpb_ram_2p #(
    parameter WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             wr_en,
    input  wire [      7:0] wr_addr,
    input  wire [WIDTH-1:0] wr_data,
    input  wire             rd_en,
    input  wire [      7:0] rd_addr,
    output wire [WIDTH-1:0] rd_data
);


  // The macros are never enabled in reset, whatever the users' registers hold
  // before their own reset has taken effect.
  wire write_enable = wr_en & rst_n;
  wire read_enable = rd_en & rst_n;
  localparam DEPTH = 256;

  wire [WIDTH-1:0] array_dout;
  reg              rd_pending_reg;
  reg  [WIDTH-1:0] rd_data_reg;

  generate
    if (WIDTH == 32) begin : g_macro_32
      wire [WIDTH-1:0] unused_a_dout;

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
    end else if (WIDTH == 16) begin : g_macro_16
      wire [WIDTH-1:0] unused_a_dout;

      RM_IHPSG13_2P_256x16_c2_bm_bist u_sram (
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
    end else begin : g_flops
      reg [WIDTH-1:0] array_reg      [0:DEPTH-1];
      reg [WIDTH-1:0] array_dout_reg;

      always @(posedge clk) begin
        if (write_enable) begin
          array_reg[wr_addr] <= wr_data;
        end
        if (read_enable) begin
          array_dout_reg <= array_reg[rd_addr];
        end
      end

      assign array_dout = array_dout_reg;
    end
  endgenerate

  // Output register
  // Before the first read returns rd_data has no meaning.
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
