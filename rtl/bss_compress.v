// Metric compression to 16 bits: exponent e in 15:10 is the smallest shift
// that brings the value below 1024, and the mantissa is the value shifted by e.
`include "bss_defs.vh"

module bss_compress #(
    parameter IN_W = 64
) (
    input  wire [               IN_W-1:0] value,
    output wire [`BSS_CMETRIC_W-1:0] compressed
);

  localparam MANT_W = `BSS_CMETRIC_MANT_W;
  localparam EXP_W = `BSS_CMETRIC_W - MANT_W;

  reg [EXP_W-1:0] exponent;
  // Only the mantissa bits of the shifted value are kept
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ IN_W-1:0] shifted;
  /* verilator lint_on UNUSEDSIGNAL */

  integer bit_index;

  // Exponent from the highest set bit
  always @(*) begin
    exponent = {EXP_W{1'b0}};
    for (bit_index = MANT_W; bit_index < IN_W; bit_index = bit_index + 1) begin
      if (value[bit_index]) begin
        exponent = bit_index[EXP_W-1:0] - MANT_W[EXP_W-1:0] + 1'b1;
      end
    end
    shifted = value >> exponent;
  end

  assign compressed = {exponent, shifted[MANT_W-1:0]};

endmodule
