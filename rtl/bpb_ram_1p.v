// Single-port 512 x 64 RAM with a bit mask on writes, on an SRAM macro.
// The macro gives its read data about 6.5 ns after the clock at the slow
// corner, so a register follows it and reads take two cycles.
module bpb_ram_1p (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        en,
    input  wire        we,
    input  wire [ 8:0] addr,
    input  wire [63:0] wr_data,
    input  wire [63:0] wr_mask,
    output wire [63:0] rd_data
);

  // The macro is never enabled in reset, whatever the users' registers hold
  // before their own reset has taken effect.
  wire        enable = en & rst_n;
  wire        write = enable & we;
  wire        read = enable & ~we;
  wire [63:0] array_dout;
  reg         rd_pending_reg;
  reg  [63:0] rd_data_reg;

  RM_IHPSG13_1P_512x64_c2_bm_bist u_sram (
      .A_CLK      (clk),
      .A_MEN      (enable),
      .A_WEN      (write),
      .A_REN      (read),
      .A_ADDR     (addr),
      .A_DIN      (wr_data),
      .A_BM       (wr_mask),
      .A_DLY      (1'b1),
      .A_DOUT     (array_dout),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR(9'd0),
      .A_BIST_DIN (64'd0),
      .A_BIST_BM  (64'd0)
  );

  // Output register
  // Before the first read returns rd_data has no meaning.
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_pending_reg <= 1'b0;
    end else begin
      rd_pending_reg <= read;
    end
    if (rd_pending_reg) begin
      rd_data_reg <= array_dout;
    end
  end

  assign rd_data = rd_data_reg;

endmodule
