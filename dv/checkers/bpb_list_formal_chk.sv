// Rank network and fork-step properties of the formal proof, for simulation

`include "bpb_defs.vh"

module bpb_list_sort_formal_chk (
    input logic [      2*`BPB_LIST_MAX*`BPB_PM_W-1:0] cand_metric_flat,
    input logic [                  `BPB_LIST_MAX-1:0] path_active,
    input logic [2*`BPB_LIST_MAX*(`BPB_PATH_W+1)-1:0] cand_rank_flat,
    input logic [      `BPB_LIST_MAX*`BPB_PATH_W-1:0] path_rank_flat
);

  localparam int PATHS = `BPB_LIST_MAX;
  localparam int CANDS = 2 * PATHS;
  localparam int PM_W = `BPB_PM_W;
  localparam int PATH_W = `BPB_PATH_W;
  localparam int CAND_W = PATH_W + 1;

  function automatic logic precedes(int a, int b);
    logic [PM_W-1:0] metric_a;
    logic [PM_W-1:0] metric_b;
    metric_a = cand_metric_flat[a*PM_W+:PM_W];
    metric_b = cand_metric_flat[b*PM_W+:PM_W];
    return metric_a < metric_b || (metric_a == metric_b && a < b);
  endfunction

  // Ranks count the candidates of active paths ahead in (metric, index)
  // order, and path ranks the same over the even candidates. The network is
  // combinational, so the check waits for its inputs to settle.
  always_comb begin
    for (int i = 0; i < CANDS; i++) begin
      int ahead;
      ahead = 0;
      for (int j = 0; j < CANDS; j++) begin
        if (path_active[j/2] && precedes(j, i)) ahead++;
      end
      if (path_active[i/2]) begin
        a_cand_rank :
        assert final (int'(cand_rank_flat[i*CAND_W+:CAND_W]) == ahead)
        else
          $error(
              "%m: candidate %0d has rank %0d, %0d candidates come before it",
              i,
              cand_rank_flat[i*CAND_W+:CAND_W],
              ahead
          );
      end
    end
    for (int p = 0; p < PATHS; p++) begin
      int ahead;
      ahead = 0;
      for (int q = 0; q < PATHS; q++) begin
        if (path_active[q] && precedes(2 * q, 2 * p)) ahead++;
      end
      if (path_active[p]) begin
        a_path_rank :
        assert final (int'(path_rank_flat[p*PATH_W+:PATH_W]) == ahead)
        else
          $error(
              "%m: path %0d has rank %0d, %0d paths come before it",
              p,
              path_rank_flat[p*PATH_W+:PATH_W],
              ahead
          );
      end
    end
  end

endmodule

module bpb_list_formal_chk (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 pass_begin,
    input logic                                 leaf_valid,
    input logic                                 leaf_info,
    input logic [                 `BPB_K_W-1:0] leaf_info_idx,
    input logic [ `BPB_LIST_MAX*`BPB_INT_W-1:0] leaf_llr_flat,
    input logic                                 leaf_done,
    input logic [            `BPB_LIST_MAX-1:0] dec_bits,
    input logic [`BPB_LIST_MAX*`BPB_PATH_W-1:0] fork_parent_flat,
    input logic [            `BPB_LIST_MAX-1:0] path_active,
    input logic                                 fork_fire,
    input logic                                 forced_fire,
    input logic                                 known_leaf,
    input logic                                 fork_valid,
    input logic [             `BPB_LSIZE_W-1:0] count,
    input logic [             `BPB_LSIZE_W-1:0] list_size,
    input logic [  `BPB_LIST_MAX*`BPB_PM_W-1:0] metric_flat,
    input logic [     `BPB_LIST_MAX*`BPB_K-1:0] bits_flat
);

  localparam int PATHS = `BPB_LIST_MAX;
  localparam int CANDS = 2 * PATHS;
  localparam int PM_W = `BPB_PM_W;
  localparam int INT_W = `BPB_INT_W;
  localparam int PATH_W = `BPB_PATH_W;
  localparam int K = `BPB_K;

  // Candidates of a fork as the specification builds them
  logic                fork_open;
  logic [    PM_W-1:0] cand_metric   [CANDS];
  logic [   PATHS-1:0] cand_hard;
  int                  fork_paths;
  int                  fork_size;
  logic [`BPB_K_W-1:0] fork_index;
  logic [       K-1:0] fork_bits     [PATHS];
  logic                single_open;
  logic                single_hard;
  logic [    PM_W-1:0] single_metric;
  logic                pass_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || pass_begin) begin
      fork_open <= 1'b0;
    end else if (fork_fire) begin
      fork_open  <= 1'b1;
      fork_paths <= int'(count);
      fork_size  <= int'(list_size);
      fork_index <= leaf_info_idx;
      for (int p = 0; p < PATHS; p++) begin
        logic [INT_W-1:0] llr;
        logic [INT_W-1:0] magnitude;
        logic [PM_W:0] sum;
        llr = leaf_llr_flat[p*INT_W+:INT_W];
        magnitude = llr[INT_W-1] ? -llr : llr;
        sum = {1'b0, metric_flat[p*PM_W+:PM_W]} + (PM_W + 1)'(magnitude);
        cand_metric[2*p] <= metric_flat[p*PM_W+:PM_W];
        cand_metric[2*p+1] <= sum > `BPB_PM_MAX ? PM_W'(`BPB_PM_MAX) : sum[PM_W-1:0];
        cand_hard[p] <= llr[INT_W-1];
        fork_bits[p] <= bits_flat[p*K+:K];
      end
    end else if (leaf_done) begin
      fork_open <= 1'b0;
    end
    single_open   <= rst_n && forced_fire && leaf_info && !known_leaf && list_size == 1;
    single_hard   <= leaf_llr_flat[INT_W-1];
    single_metric <= metric_flat[PM_W-1:0];
    if (!rst_n) pass_seen <= 1'b0;
    else if (pass_begin) pass_seen <= 1'b1;
  end

  // Survivors: Q = min(2P, L) candidates, each the parent's with its bit,
  // strictly ascending in (metric, index), and every candidate left out
  // after the last of them
  int   survivors;
  logic survivors_ok;
  logic single_ok;

  function automatic logic precedes(logic [PM_W-1:0] metric_a, int index_a,
                                    logic [PM_W-1:0] metric_b, int index_b);
    return metric_a < metric_b || (metric_a == metric_b && index_a < index_b);
  endfunction

  always_comb begin
    int   chosen[PATHS];
    logic taken [CANDS];
    survivors = (2 * fork_paths > fork_size) ? fork_size : 2 * fork_paths;
    survivors_ok = path_active == PATHS'((1 << survivors) - 1);
    for (int c = 0; c < CANDS; c++) taken[c] = 1'b0;
    for (int r = 0; r < PATHS; r++) begin
      int parent;
      logic [PM_W-1:0] metric;
      parent = int'(fork_parent_flat[r*PATH_W+:PATH_W]);
      chosen[r] = 2 * parent + int'(dec_bits[r] != cand_hard[parent]);
      metric = metric_flat[r*PM_W+:PM_W];
      if (r < survivors) begin
        taken[chosen[r]] = 1'b1;
        if (parent >= fork_paths || metric != cand_metric[chosen[r]]) survivors_ok = 1'b0;
        if (bits_flat[r*K+:K] != ((fork_bits[parent] & ~(K'(1) << fork_index)) |
                                  (K'(dec_bits[r]) << fork_index))) begin
          survivors_ok = 1'b0;
        end
        if (r > 0 && !precedes(metric_flat[(r-1)*PM_W+:PM_W], chosen[r-1], metric, chosen[r])) begin
          survivors_ok = 1'b0;
        end
      end
    end
    if (survivors > 0) begin
      for (int c = 0; c < 2 * fork_paths; c++) begin
        if (!taken[c] && !precedes(
                cand_metric[chosen[survivors-1]], chosen[survivors-1], cand_metric[c], c
            )) begin
          survivors_ok = 1'b0;
        end
      end
    end
    single_ok = path_active == PATHS'(1) && dec_bits[0] == single_hard &&
        fork_parent_flat[PATH_W-1:0] == '0 && metric_flat[PM_W-1:0] == single_metric;
  end

  // verilog_format: off
  a_fork_survivors: assert property (@(posedge clk) disable iff (!rst_n)
      fork_open && leaf_done |-> survivors_ok)
    else $error("%m: fork survivors are not the %0d smallest candidates in order", survivors);

  a_single_path: assert property (@(posedge clk) disable iff (!rst_n)
      single_open && leaf_done |-> single_ok)
    else $error("%m: with L = 1 the leaf did not keep the hard decision at its metric");

  a_paths_in_list: assert property (@(posedge clk) disable iff (!rst_n || !pass_seen)
      list_size >= 1 && list_size <= PATHS && count >= 1 && count <= list_size)
    else $error("%m: %0d paths with list size %0d", count, list_size);
  // verilog_format: on

endmodule

bind bpb_list_sort bpb_list_sort_formal_chk u_formal_chk (
    .cand_metric_flat(cand_metric_flat),
    .path_active     (path_active),
    .cand_rank_flat  (cand_rank_flat),
    .path_rank_flat  (path_rank_flat)
);

bind bpb_list bpb_list_formal_chk u_formal_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .pass_begin      (pass_begin),
    .leaf_valid      (leaf_valid),
    .leaf_info       (leaf_info),
    .leaf_info_idx   (leaf_info_idx),
    .leaf_llr_flat   (leaf_llr_flat),
    .leaf_done       (leaf_done),
    .dec_bits        (dec_bits),
    .fork_parent_flat(fork_parent_flat),
    .path_active     (path_active),
    .fork_fire       (fork_fire),
    .forced_fire     (forced_fire),
    .known_leaf      (known_leaf),
    .fork_valid      (fork_valid_reg),
    .count           (count_reg),
    .list_size       (list_size_reg),
    .metric_flat     (metric_reg),
    .bits_flat       (bits_reg)
);
