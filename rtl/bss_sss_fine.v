// Fine offset from the angle of A(best), (theta 15308 + 2^15) >> 16

`include "bss_defs.vh"

module bss_sss_fine (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    clear,
    input  wire                    angle_valid,
    input  wire [`BSS_ANGLE_W-1:0] angle,
    output wire                    fine_valid,
    output wire [ `BSS_FREQ_W-1:0] fine
);

  // The table functions name their argument nid2, like a port of bss_sss.
  /* verilator lint_off VARHIDDEN */
  `include "bss_tables.vh"
  /* verilator lint_on VARHIDDEN */

  localparam ANG_W = `BSS_ANGLE_W;
  localparam FREQ_W = `BSS_FREQ_W;
  // The scale is a multiple of four, so we multiply by a quarter of it and
  // take the result two bits lower, which leaves no constant product bits.
  localparam PROD_W = 30;
  localparam signed [PROD_W-1:0] SCALE = `BSS_FINE_SCALE >> 2;
  localparam signed [PROD_W-1:0] ROUND = 30'sd8192;

  reg                      fine_valid_reg;
  // The low half of the product only carries the rounding.
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [PROD_W-1:0] product_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [PROD_W-1:0] angle_wide = {{(PROD_W - ANG_W) {angle[ANG_W-1]}}, angle};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      fine_valid_reg <= 1'b0;
    end else begin
      fine_valid_reg <= angle_valid;
    end
  end

  always @(posedge clk) begin
    if (angle_valid) begin
      product_reg <= angle_wide * SCALE + ROUND;
    end
  end

  assign fine_valid = fine_valid_reg;
  assign fine       = product_reg[PROD_W-1-:FREQ_W];

endmodule
