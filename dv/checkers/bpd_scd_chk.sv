// Bound checks on the tree walk datapath

`include "bpd_defs.vh"

module bpd_scd_chk (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                leaf_valid,
    input logic [`BPD_LIST_MAX*`BPD_INT_W-1:0] leaf_llr_flat,
    input logic                                r0_valid,
    input logic [ `BPD_LIST_MAX*`BPD_PM_W-1:0] r0_sum_flat,
    input logic [            `BPD_LIST_MAX-1:0] active
);

  // Paths that are not active show zero, so that the list may add or compare
  // every lane without looking at the path count.
  genvar p;
  generate
    for (p = 0; p < `BPD_LIST_MAX; p = p + 1) begin : g_path
      a_leaf_inactive_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
          leaf_valid && !active[p] |-> leaf_llr_flat[p*`BPD_INT_W+:`BPD_INT_W] == '0)
      else $error("bpd_scd: inactive path %0d shows a leaf LLR", p);

      a_rate0_inactive_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
          r0_valid && !active[p] |-> r0_sum_flat[p*`BPD_PM_W+:`BPD_PM_W] == '0)
      else $error("bpd_scd: inactive path %0d shows a rate-0 sum", p);
    end
  endgenerate

endmodule

bind bpd_scd bpd_scd_chk u_scd_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .leaf_valid   (leaf_valid),
    .leaf_llr_flat(leaf_llr_flat),
    .r0_valid     (r0_valid),
    .r0_sum_flat  (r0_sum_flat),
    .active       (active)
);
