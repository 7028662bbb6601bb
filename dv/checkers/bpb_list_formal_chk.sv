// Rank network and fork-step properties of the formal proof, for simulation

`include "bpb_defs.vh"

module bpb_list_sort_formal_chk (
    input logic                                       clk,
    input logic                                       rst_n,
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

  // Checks start at the first reset, because the state before it is random
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT
  logic off;

  assign off = rst_n !== 1'b1 || !reset_seen;

  always @(posedge clk) if (rst_n === 1'b0) reset_seen <= 1'b1;

  function automatic logic precedes(int a, int b);
    logic [PM_W-1:0] metric_a;
    logic [PM_W-1:0] metric_b;
    metric_a = cand_metric_flat[a*PM_W+:PM_W];
    metric_b = cand_metric_flat[b*PM_W+:PM_W];
    return metric_a < metric_b || (metric_a == metric_b && a < b);
  endfunction

  // Ranks count the candidates of active paths ahead in (metric, index)
  // order, and path ranks the same over the even candidates.
  logic ranks_ok;
  logic active_low;

  always_comb begin
    ranks_ok = 1'b1;
    for (int i = 0; i < CANDS; i++) begin
      int ahead;
      ahead = 0;
      for (int j = 0; j < CANDS; j++) begin
        if (path_active[j/2] && precedes(j, i)) ahead++;
      end
      if (path_active[i/2] && int'(cand_rank_flat[i*CAND_W+:CAND_W]) != ahead) ranks_ok = 1'b0;
    end
    for (int p = 0; p < PATHS; p++) begin
      int ahead;
      ahead = 0;
      for (int q = 0; q < PATHS; q++) begin
        if (path_active[q] && precedes(2 * q, 2 * p)) ahead++;
      end
      if (path_active[p] && int'(path_rank_flat[p*PATH_W+:PATH_W]) != ahead) ranks_ok = 1'b0;
    end
    active_low = path_active[0];
    for (int p = 1; p < PATHS; p++) begin
      if (path_active[p] && !path_active[p-1]) active_low = 1'b0;
    end
  end

  // verilog_format: off
  m_active_low: assume property (@(posedge clk) disable iff (off) active_low)
    else $error("%m: active paths %b are not the lowest ones", path_active);

  // Metrics that are not yet loaded after reset are left out.
  a_ranks: assert property (@(posedge clk) disable iff (off)
      !$isunknown(cand_metric_flat) |-> ranks_ok)
    else $error("%m: ranks %h and path ranks %h are not the (metric, index) order of %h",
                cand_rank_flat, path_rank_flat, cand_metric_flat);
  // verilog_format: on

endmodule

module bpb_list_formal_chk (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 pass_begin,
    input logic [             `BPB_LSIZE_W-1:0] begin_list_size,
    input logic                                 leaf_valid,
    input logic                                 leaf_info,
    input logic [                 `BPB_K_W-1:0] leaf_info_idx,
    input logic [ `BPB_LIST_MAX*`BPB_INT_W-1:0] leaf_llr_flat,
    input logic                                 r0_valid,
    input logic                                 pass_end,
    input logic                                 rank_valid,
    input logic                                 rank_ack,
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
    input logic [     `BPB_LIST_MAX*`BPB_K-1:0] bits_flat,
    input logic [            `BPB_LIST_MAX-1:0] hard,
    input logic [2*`BPB_LIST_MAX*`BPB_PM_W-1:0] fork_metric_flat
);

  localparam int PATHS = `BPB_LIST_MAX;
  localparam int CANDS = 2 * PATHS;
  localparam int PM_W = `BPB_PM_W;
  localparam int INT_W = `BPB_INT_W;
  localparam int PATH_W = `BPB_PATH_W;
  localparam int K = `BPB_K;

  // Checks start at the first reset, because the state before it is random
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT
  logic off;

  assign off = rst_n !== 1'b1 || !reset_seen;

  always @(posedge clk) if (rst_n === 1'b0) reset_seen <= 1'b1;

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
  logic                leaf_pending;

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
    if (!rst_n) begin
      pass_seen    <= 1'b0;
      leaf_pending <= 1'b0;
    end else if (pass_begin) begin
      pass_seen    <= 1'b1;
      leaf_pending <= 1'b0;
    end else if (leaf_valid) begin
      leaf_pending <= 1'b1;
    end else if (leaf_done) begin
      leaf_pending <= 1'b0;
    end
  end

  // Survivors: Q = min(2P, L) candidates, each the parent's with its bit,
  // strictly ascending in (metric, index), and every candidate left out
  // after the last of them
  int   survivors;
  logic survivors_ok;
  logic single_ok;
  logic candidates_ok;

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
    candidates_ok = hard == cand_hard;
    for (int c = 0; c < CANDS; c++) begin
      if (c / 2 < fork_paths && fork_metric_flat[c*PM_W+:PM_W] != cand_metric[c]) begin
        candidates_ok = 1'b0;
      end
    end
    single_ok = path_active == PATHS'(1) && dec_bits[0] == single_hard &&
        fork_parent_flat[PATH_W-1:0] == '0 && metric_flat[PM_W-1:0] == single_metric;
  end

  // verilog_format: off
  // bpb_scd rules
  m_pass_begin: assume property (@(posedge clk) disable iff (off)
      pass_begin |-> begin_list_size >= 1 && int'(begin_list_size) <= PATHS && !leaf_valid && !r0_valid)
    else $error("%m: pass_begin with list size %0d or with a leaf", begin_list_size);

  m_one_event: assume property (@(posedge clk) disable iff (off)
      !(leaf_valid && r0_valid) &&
          (leaf_valid || r0_valid || pass_end -> pass_seen && (!leaf_pending || leaf_done)) &&
          (leaf_valid && leaf_info -> int'(leaf_info_idx) < K))
    else $error("%m: leaf, rate-0 sum or pass_end outside a pass or over an unanswered leaf");

  m_rank_taken: assume property (@(posedge clk) disable iff (off)
      (pass_end -> !rank_valid || rank_ack) && (rank_ack -> rank_valid))
    else $error("%m: ranked result overwritten or acknowledged while absent");

  // Reachable states between leaves
  a_paths_in_list: assert property (@(posedge clk) disable iff (off)
      list_size >= 1 && int'(list_size) <= PATHS && count >= 1 && count <= list_size &&
          (leaf_pending || !fork_valid))
    else $error("%m: %0d paths with list size %0d, fork stage %b with no leaf pending",
                count, list_size, fork_valid);

  // The fork step
  a_fork_candidates: assert property (@(posedge clk) disable iff (off)
      fork_valid && fork_open |-> candidates_ok)
    else $error("%m: fork candidates are not those of the specification");

  a_fork_survivors: assert property (@(posedge clk) disable iff (off)
      fork_open && leaf_done |-> survivors_ok)
    else $error("%m: fork survivors are not the %0d smallest candidates in order", survivors);

  a_single_path: assert property (@(posedge clk) disable iff (off)
      single_open && leaf_done |-> single_ok)
    else $error("%m: with L = 1 the leaf did not keep the hard decision at its metric");
  // verilog_format: on

endmodule

bind bpb_list bpb_list_sort_formal_chk u_sort_formal_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cand_metric_flat(cand_metric),
    .path_active     (active),
    .cand_rank_flat  (cand_rank),
    .path_rank_flat  (path_rank)
);

bind bpb_list bpb_list_formal_chk u_formal_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .pass_begin      (pass_begin),
    .begin_list_size (begin_list_size),
    .leaf_valid      (leaf_valid),
    .leaf_info       (leaf_info),
    .leaf_info_idx   (leaf_info_idx),
    .leaf_llr_flat   (leaf_llr_flat),
    .r0_valid        (r0_valid),
    .pass_end        (pass_end),
    .rank_valid      (rank_valid),
    .rank_ack        (rank_ack),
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
    .bits_flat       (bits_reg),
    .hard            (hard_reg),
    .fork_metric_flat(cand_metric)
);
