// One level of a correlator adder tree: pairwise sums, one bit wider
module bss_pss_level #(
    parameter COUNT = 2,
    parameter IN_W  = 12
) (
    input  wire [        COUNT*IN_W-1:0] terms,
    output wire [(COUNT/2)*(IN_W+1)-1:0] sums
);

  genvar pair;

  generate
    for (pair = 0; pair < COUNT / 2; pair = pair + 1) begin : g_pair
      wire signed [IN_W-1:0] left = terms[(2*pair)*IN_W+:IN_W];
      wire signed [IN_W-1:0] right = terms[(2*pair+1)*IN_W+:IN_W];

      assign sums[pair*(IN_W+1)+:IN_W+1] = left + right;
    end
  endgenerate

endmodule
