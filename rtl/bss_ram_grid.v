// Single-port 1,024 x 32 grid RAM, read data two cycles after the read

`include "bss_defs.vh"

module bss_ram_grid (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        en,
    input  wire                        we,
    input  wire [`BSS_GRID_ADDR_W-1:0] addr,
    input  wire [`BSS_GRID_DATA_W-1:0] wr_data,
    output wire [`BSS_GRID_DATA_W-1:0] rd_data
);

  localparam DATA_W = `BSS_GRID_DATA_W;
  localparam ADDR_W = `BSS_GRID_ADDR_W;

  // The macro is never enabled in reset, whatever the clients' registers
  // hold before their own reset has taken effect.
  wire              enable = en & rst_n;
  wire              write = enable & we;
  wire              read = enable & ~we;
  wire [DATA_W-1:0] macro_dout;
  reg               rd_pending_reg;
  reg  [DATA_W-1:0] rd_data_reg;

  RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
      .A_CLK      (clk),
      .A_MEN      (enable),
      .A_WEN      (write),
      .A_REN      (read),
      .A_ADDR     (addr),
      .A_DIN      (wr_data),
      .A_BM       ({DATA_W{1'b1}}),
      .A_DLY      (1'b1),
      .A_DOUT     (macro_dout),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR({ADDR_W{1'b0}}),
      .A_BIST_DIN ({DATA_W{1'b0}}),
      .A_BIST_BM  ({DATA_W{1'b0}})
  );

  // Output register
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_pending_reg <= 1'b0;
    end else begin
      rd_pending_reg <= read;
    end
    if (rd_pending_reg) begin
      rd_data_reg <= macro_dout;
    end
  end

  assign rd_data = rd_data_reg;

endmodule
