// Single-port 2,048 x 72 RAM on one 2048 x 64 and two 1024 x 8 SRAM macros.
// Bits 63:0 sit in the wide macro and bits 71:64 in the narrow macro that the
// top address bit selects. As in the PBCH wrapper, a register follows the
// macros, so read data is valid two cycles after the read.
module bpd_ram_1p (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        en,
    input  wire        we,
    input  wire [10:0] addr,
    input  wire [71:0] wr_data,
    output wire [71:0] rd_data
);

  localparam WIDE_W = 64;
  localparam NARROW_W = 8;
  localparam NARROW_ADDR_W = 10;

  // The macros are never enabled in reset, whatever the users' registers
  // hold before their own reset has taken effect.
  wire                enable = en & rst_n;
  wire                write = enable & we;
  wire                read = enable & ~we;
  wire                upper = addr[NARROW_ADDR_W];
  wire [  WIDE_W-1:0] wide_dout;
  wire [NARROW_W-1:0] lower_dout;
  wire [NARROW_W-1:0] upper_dout;
  reg                 rd_pending_reg;
  reg                 rd_upper_reg;
  reg  [        71:0] rd_data_reg;

  RM_IHPSG13_1P_2048x64_c2_bm_bist u_wide (
      .A_CLK      (clk),
      .A_MEN      (enable),
      .A_WEN      (write),
      .A_REN      (read),
      .A_ADDR     (addr),
      .A_DIN      (wr_data[WIDE_W-1:0]),
      .A_BM       ({WIDE_W{1'b1}}),
      .A_DLY      (1'b1),
      .A_DOUT     (wide_dout),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR(11'd0),
      .A_BIST_DIN ({WIDE_W{1'b0}}),
      .A_BIST_BM  ({WIDE_W{1'b0}})
  );

  // Narrow half, words 0 to 1023
  RM_IHPSG13_1P_1024x8_c2_bm_bist u_narrow_lower (
      .A_CLK      (clk),
      .A_MEN      (enable & ~upper),
      .A_WEN      (write & ~upper),
      .A_REN      (read & ~upper),
      .A_ADDR     (addr[NARROW_ADDR_W-1:0]),
      .A_DIN      (wr_data[71:WIDE_W]),
      .A_BM       ({NARROW_W{1'b1}}),
      .A_DLY      (1'b1),
      .A_DOUT     (lower_dout),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR(10'd0),
      .A_BIST_DIN ({NARROW_W{1'b0}}),
      .A_BIST_BM  ({NARROW_W{1'b0}})
  );

  // Narrow half, words 1024 to 2047
  RM_IHPSG13_1P_1024x8_c2_bm_bist u_narrow_upper (
      .A_CLK      (clk),
      .A_MEN      (enable & upper),
      .A_WEN      (write & upper),
      .A_REN      (read & upper),
      .A_ADDR     (addr[NARROW_ADDR_W-1:0]),
      .A_DIN      (wr_data[71:WIDE_W]),
      .A_BM       ({NARROW_W{1'b1}}),
      .A_DLY      (1'b1),
      .A_DOUT     (upper_dout),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR(10'd0),
      .A_BIST_DIN ({NARROW_W{1'b0}}),
      .A_BIST_BM  ({NARROW_W{1'b0}})
  );

  // Output register
  // Before the first read returns rd_data has no meaning.
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_pending_reg <= 1'b0;
    end else begin
      rd_pending_reg <= read;
    end
    if (read) begin
      rd_upper_reg <= upper;
    end
    if (rd_pending_reg) begin
      rd_data_reg <= {rd_upper_reg ? upper_dout : lower_dout, wide_dout};
    end
  end

  assign rd_data = rd_data_reg;

endmodule
