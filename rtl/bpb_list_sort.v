`include "bpb_defs.vh"

// Rank network of the path list. Candidate 2p of path p carries the path's
// metric and candidate 2p + 1 the metric of the other bit. Every pair of
// candidates is compared once, and the rank of a candidate is the number of
// candidates of active paths ahead of it in ascending (metric, index) order,
// so a tie goes to the lower index. Counted over the even candidates alone,
// the same comparisons rank the paths by (metric, path index).
module bpb_list_sort (
    input  wire [      2*`BPB_LIST_MAX*`BPB_PM_W-1:0] cand_metric_flat,
    input  wire [                  `BPB_LIST_MAX-1:0] path_active,
    output wire [2*`BPB_LIST_MAX*(`BPB_PATH_W+1)-1:0] cand_rank_flat,
    output wire [      `BPB_LIST_MAX*`BPB_PATH_W-1:0] path_rank_flat
);

  localparam PATHS = `BPB_LIST_MAX;
  localparam CANDS = 2 * PATHS;
  localparam PM_W = `BPB_PM_W;
  localparam PATH_W = `BPB_PATH_W;
  localparam CAND_W = PATH_W + 1;

  // Five-bit count of the ones in a 16-bit word, as a balanced adder tree
  function [4:0] count_ones;
    input [15:0] word;
    reg [15:0] level1;
    reg [11:0] level2;
    reg [7:0] level3;
    integer n;
    begin
      for (n = 0; n < 8; n = n + 1) begin
        level1[2*n+:2] = {1'b0, word[2*n]} + {1'b0, word[2*n+1]};
      end
      for (n = 0; n < 4; n = n + 1) begin
        level2[3*n+:3] = {1'b0, level1[4*n+:2]} + {1'b0, level1[4*n+2+:2]};
      end
      for (n = 0; n < 2; n = n + 1) begin
        level3[4*n+:4] = {1'b0, level2[6*n+:3]} + {1'b0, level2[6*n+3+:3]};
      end
      count_ones = {1'b0, level3[3:0]} + {1'b0, level3[7:4]};
    end
  endfunction

  wire [CANDS-1:0] cand_valid;

  genvar i;
  genvar j;
  generate
    for (i = 0; i < CANDS; i = i + 1) begin : g_valid
      assign cand_valid[i] = path_active[i/2];
    end
  endgenerate

  // Pairwise comparison
  // not_above[i*CANDS+j] for i < j is metric i <= metric j, so candidate i is
  // ahead of candidate j when it is 1 and behind it when it is 0.
  wire [CANDS*CANDS-1:0] not_above;

  generate
    for (i = 0; i < CANDS; i = i + 1) begin : g_compare_row
      for (j = 0; j < CANDS; j = j + 1) begin : g_compare_col
        if (i < j) begin : g_pair
          assign not_above[i*CANDS+j] =
              cand_metric_flat[i*PM_W+:PM_W] <= cand_metric_flat[j*PM_W+:PM_W];
        end else begin : g_unused
          assign not_above[i*CANDS+j] = 1'b0;
        end
      end
    end
  endgenerate

  // Candidates ahead of each candidate, and their count
  generate
    for (i = 0; i < CANDS; i = i + 1) begin : g_rank
      wire [CANDS-1:0] ahead;
      // The count of a candidate of an inactive path can exceed the rank
      // range, and its dropped top bit is never used.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [4:0] ahead_count;
      /* verilator lint_on UNUSEDSIGNAL */

      for (j = 0; j < CANDS; j = j + 1) begin : g_ahead
        if (j < i) begin : g_lower
          assign ahead[j] = cand_valid[j] & (~cand_valid[i] | not_above[j*CANDS+i]);
        end else if (j > i) begin : g_higher
          assign ahead[j] = cand_valid[j] & (~cand_valid[i] | ~not_above[i*CANDS+j]);
        end else begin : g_self
          assign ahead[j] = 1'b0;
        end
      end

      assign ahead_count = count_ones(ahead);
      assign cand_rank_flat[i*CAND_W+:CAND_W] = ahead_count[CAND_W-1:0];

      if (i % 2 == 0) begin : g_path
        wire [PATHS-1:0] path_ahead;
        /* verilator lint_off UNUSEDSIGNAL */
        wire [4:0] path_ahead_count;
        /* verilator lint_on UNUSEDSIGNAL */

        for (j = 0; j < PATHS; j = j + 1) begin : g_even
          assign path_ahead[j] = ahead[2*j];
        end

        assign path_ahead_count = count_ones({{(16 - PATHS) {1'b0}}, path_ahead});
        assign path_rank_flat[(i/2)*PATH_W+:PATH_W] = path_ahead_count[PATH_W-1:0];
      end
    end
  endgenerate

endmodule
