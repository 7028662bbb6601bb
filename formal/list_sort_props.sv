// Formal wrapper of bpb_list_sort: ranks against the (metric, index) order

`include "bpb_defs.vh"

module list_sort_props (
    input logic [2*`BPB_LIST_MAX*`BPB_PM_W-1:0] cand_metric_flat,
    input logic [            `BPB_LIST_MAX-1:0] path_active
);

  localparam int PATHS = `BPB_LIST_MAX;
  localparam int CANDS = 2 * PATHS;
  localparam int PM_W = `BPB_PM_W;
  localparam int PATH_W = `BPB_PATH_W;
  localparam int CAND_W = PATH_W + 1;

  logic [CANDS*CAND_W-1:0] cand_rank_flat;
  logic [PATHS*PATH_W-1:0] path_rank_flat;

  bpb_list_sort u_dut (
      .cand_metric_flat(cand_metric_flat),
      .path_active     (path_active),
      .cand_rank_flat  (cand_rank_flat),
      .path_rank_flat  (path_rank_flat)
  );

  function automatic logic [PM_W-1:0] metric(int index);
    return cand_metric_flat[index*PM_W+:PM_W];
  endfunction

  // Candidate a comes before candidate b in ascending (metric, index) order
  function automatic logic precedes(int a, int b);
    return metric(a) < metric(b) || (metric(a) == metric(b) && a < b);
  endfunction

  // The active paths of the list are always the lowest ones.
  always @(*) begin
    assume (path_active[0]);
    for (int p = 1; p < PATHS; p++) begin
      if (path_active[p]) assume (path_active[p-1]);
    end
  end

  // The rank of every candidate of an active path is the number of such
  // candidates before it, and the same over the even candidates for paths.
  always @(*) begin
    for (int i = 0; i < CANDS; i++) begin
      logic [4:0] ahead;
      ahead = 0;
      for (int j = 0; j < CANDS; j++) begin
        if (path_active[j/2] && precedes(j, i)) ahead = ahead + 5'd1;
      end
      if (path_active[i/2]) assert (cand_rank_flat[i*CAND_W+:CAND_W] == ahead[CAND_W-1:0]);
    end
    for (int p = 0; p < PATHS; p++) begin
      logic [4:0] ahead;
      ahead = 0;
      for (int q = 0; q < PATHS; q++) begin
        if (path_active[q] && precedes(2 * q, 2 * p)) ahead = ahead + 5'd1;
      end
      if (path_active[p]) assert (path_rank_flat[p*PATH_W+:PATH_W] == ahead[PATH_W-1:0]);
    end
  end

endmodule
