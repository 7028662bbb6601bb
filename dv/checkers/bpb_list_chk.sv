// Bound checks on the path list

`include "bpb_defs.vh"

module bpb_list_chk (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 pass_begin,
    input logic                                 pass_begin_half,
    // Only the list size and the known bits of a descriptor are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [                `BPB_PD_W-1:0] pd_half0,
    input logic [                `BPB_PD_W-1:0] pd_half1,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                 leaf_valid,
    input logic                                 leaf_info,
    input logic [                 `BPB_K_W-1:0] leaf_info_idx,
    input logic [ `BPB_LIST_MAX*`BPB_INT_W-1:0] leaf_llr_flat,
    input logic                                 r0_valid,
    input logic [  `BPB_LIST_MAX*`BPB_PM_W-1:0] r0_sum_flat,
    input logic                                 pass_end,
    input logic                                 leaf_done,
    input logic [            `BPB_LIST_MAX-1:0] dec_bits,
    input logic [`BPB_LIST_MAX*`BPB_PATH_W-1:0] fork_parent_flat,
    input logic [            `BPB_LIST_MAX-1:0] path_active,
    input logic                                 rank_valid,
    input logic                                 rank_half,
    input logic [             `BPB_LSIZE_W-1:0] rank_count,
    input logic [     `BPB_LIST_MAX*`BPB_K-1:0] rank_bits_flat,
    input logic [  `BPB_LIST_MAX*`BPB_PM_W-1:0] rank_metric_flat,
    input logic                                 rank_ack,
    input logic [  `BPB_LIST_MAX*`BPB_PM_W-1:0] metric_reg
);

  // Checks hold off until a first reset has been applied, because the design
  // and the registers here start from a random state.
  logic reset_seen;
  wire  armed = rst_n && reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  localparam int PATHS = `BPB_LIST_MAX;
  localparam int PM_W = `BPB_PM_W;
  localparam int PATH_W = `BPB_PATH_W;
  localparam int INT_W = `BPB_INT_W;
  localparam int K = `BPB_K;

  typedef logic [PM_W-1:0] metric_t;

  function automatic metric_t add_saturated(metric_t metric, int unsigned addend);
    int unsigned total = int'(metric) + addend;
    return (total > `BPB_PM_MAX) ? metric_t'(`BPB_PM_MAX) : metric_t'(total);
  endfunction

  function automatic int unsigned magnitude(logic signed [INT_W-1:0] llr);
    int value = int'(llr);
    return (value < 0) ? -value : value;
  endfunction

  function automatic int unsigned active_count(logic [PATHS-1:0] active);
    return $countones(active);
  endfunction

  function automatic logic is_thermometer(logic [PATHS-1:0] active);
    return ((active + 1'b1) & active) == '0;
  endfunction

  // Pass and pending leaf as seen at the ports
  logic                           leaf_pending;
  logic                           pending_fork;
  logic        [           K-1:0] pass_known;
  logic        [           K-1:0] pass_value;
  int unsigned                    pass_list_size;
  logic        [ PATHS*INT_W-1:0] pending_llr;
  logic        [  PATHS*PM_W-1:0] pending_metric;
  logic        [       PATHS-1:0] pending_active;
  logic        [       PATHS-1:0] pending_forced_bits;
  logic                           pass_seen;
  logic                           begin_seen;
  logic                           r0_seen;
  logic        [  PATHS*PM_W-1:0] r0_metric;
  logic        [  PATHS*PM_W-1:0] r0_sum;
  logic        [  PATHS*PM_W-1:0] previous_metric;

  logic        [`BPB_LSIZE_W-1:0] begin_list_size;
  logic        [           K-1:0] begin_known;
  logic        [           K-1:0] begin_value;
  logic                           leaf_known;
  logic                           leaf_value;
  logic                           leaf_forced;
  logic        [       PATHS-1:0] leaf_forced_bits;

  assign begin_list_size = pass_begin_half ? pd_half1[`BPB_PD_LSIZE] : pd_half0[`BPB_PD_LSIZE];
  assign begin_known = pass_begin_half ? pd_half1[`BPB_PD_FRZ_KNOWN] : pd_half0[`BPB_PD_FRZ_KNOWN];
  assign begin_value = pass_begin_half ? pd_half1[`BPB_PD_FRZ_VALUE] : pd_half0[`BPB_PD_FRZ_VALUE];
  assign leaf_known = int'(leaf_info_idx) < K && pass_known[leaf_info_idx];
  assign leaf_value = int'(leaf_info_idx) < K && pass_value[leaf_info_idx];
  assign leaf_forced = !leaf_info || leaf_known || pass_list_size == 1;

  always_comb begin
    for (int p = 0; p < PATHS; p++) begin
      leaf_forced_bits[p] = leaf_info && (leaf_known ? leaf_value : leaf_llr_flat[p*INT_W+INT_W-1]);
    end
  end

  always_ff @(posedge clk) begin
    r0_metric <= metric_reg;
    r0_sum <= r0_sum_flat;
    previous_metric <= metric_reg;
    begin_seen <= pass_begin;
  end

  // Path metrics mean nothing until the first pass_begin after reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_seen <= 1'b0;
      leaf_pending <= 1'b0;
      pending_fork <= 1'b0;
      pass_list_size <= 1;
      r0_seen <= 1'b0;
    end else begin
      r0_seen <= r0_valid;
      if (pass_begin) begin
        pass_seen <= 1'b1;
        leaf_pending <= 1'b0;
        pass_known <= begin_known;
        pass_value <= begin_value;
        pass_list_size <= int'(begin_list_size);
      end else if (leaf_valid) begin
        leaf_pending <= 1'b1;
        pending_fork <= !leaf_forced;
        pending_llr <= leaf_llr_flat;
        pending_metric <= metric_reg;
        pending_active <= path_active;
        pending_forced_bits <= leaf_forced_bits;
      end else if (leaf_done) begin
        leaf_pending <= 1'b0;
      end
    end
  end

  // Fork answer: the survivors are the Q candidates that come first in
  // (metric, index), numbered in that order, each with its candidate's metric.
  function automatic logic fork_ok(
      logic [PATHS*INT_W-1:0] llr_flat, logic [PATHS*PM_W-1:0] old_flat,
      logic [PATHS-1:0] old_active, int unsigned list_size, logic [PATHS*PATH_W-1:0] parent_flat,
      logic [PATHS-1:0] bits, logic [PATHS-1:0] new_active, logic [PATHS*PM_W-1:0] new_flat);
    int unsigned parents = active_count(old_active);
    int unsigned survivors = (2 * parents < list_size) ? 2 * parents : list_size;
    metric_t cand_metric[2*PATHS];
    logic chosen[2*PATHS];
    metric_t last_metric = '0;
    int last_index = -1;
    for (int p = 0; p < PATHS; p++) begin
      metric_t metric = old_flat[p*PM_W+:PM_W];
      cand_metric[2*p] = metric;
      cand_metric[2*p+1] = add_saturated(metric, magnitude(llr_flat[p*INT_W+:INT_W]));
      chosen[2*p] = 1'b0;
      chosen[2*p+1] = 1'b0;
    end
    if (!is_thermometer(old_active) || new_active != PATHS'((1 << survivors) - 1)) begin
      return 1'b0;
    end
    for (int r = 0; r < int'(survivors); r++) begin
      int   parent = int'(parent_flat[r*PATH_W+:PATH_W]);
      logic hard = llr_flat[parent*INT_W+INT_W-1];
      int   index = 2 * parent + int'(bits[r] != hard);
      if (parent >= int'(parents) || chosen[index]) begin
        return 1'b0;
      end
      if (new_flat[r*PM_W+:PM_W] != cand_metric[index]) begin
        return 1'b0;
      end
      if (r > 0 && (cand_metric[index] < last_metric ||
                    (cand_metric[index] == last_metric && index < last_index))) begin
        return 1'b0;
      end
      chosen[index] = 1'b1;
      last_metric = cand_metric[index];
      last_index = index;
    end
    for (int c = 0; c < 2 * int'(parents); c++) begin
      if (!chosen[c] && (cand_metric[c] < last_metric ||
                         (cand_metric[c] == last_metric && c < last_index))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Forced answer: the bit of every path, and the LLR magnitude added where
  // that bit differs from the hard decision, on unchanged paths.
  function automatic logic forced_ok(logic [PATHS*INT_W-1:0] llr_flat,
                                     logic [PATHS*PM_W-1:0] old_flat, logic [PATHS-1:0] old_active,
                                     logic [PATHS-1:0] forced_bits,
                                     logic [PATHS*PATH_W-1:0] parent_flat, logic [PATHS-1:0] bits,
                                     logic [PATHS-1:0] new_active, logic [PATHS*PM_W-1:0] new_flat);
    if (new_active != old_active || bits != forced_bits) begin
      return 1'b0;
    end
    for (int p = 0; p < PATHS; p++) begin
      logic [INT_W-1:0] llr = llr_flat[p*INT_W+:INT_W];
      metric_t metric = old_flat[p*PM_W+:PM_W];
      if (parent_flat[p*PATH_W+:PATH_W] != PATH_W'(p)) begin
        return 1'b0;
      end
      if (old_active[p] && forced_bits[p] != llr[INT_W-1]) begin
        metric = add_saturated(metric, magnitude(llr));
      end
      if (old_active[p] && new_flat[p*PM_W+:PM_W] != metric) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic rate0_ok(logic [PATHS*PM_W-1:0] old_flat,
                                    logic [PATHS*PM_W-1:0] sum_flat, logic [PATHS-1:0] active,
                                    logic [PATHS*PM_W-1:0] new_flat);
    for (int p = 0; p < PATHS; p++) begin
      metric_t want = add_saturated(old_flat[p*PM_W+:PM_W], int'(sum_flat[p*PM_W+:PM_W]));
      if (active[p] && new_flat[p*PM_W+:PM_W] != want) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic never_lower(logic [PATHS*PM_W-1:0] old_flat,
                                       logic [PATHS*PM_W-1:0] new_flat, logic [PATHS-1:0] active);
    for (int p = 0; p < PATHS; p++) begin
      if (active[p] && new_flat[p*PM_W+:PM_W] < old_flat[p*PM_W+:PM_W]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic rank_ascending(logic [PATHS*PM_W-1:0] metric_flat, int unsigned count);
    for (int r = 1; r < PATHS; r++) begin
      if (r < int'(count) && metric_flat[r*PM_W+:PM_W] < metric_flat[(r-1)*PM_W+:PM_W]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Per-cycle results of the rules above
  logic fork_answer;
  logic forced_answer;
  logic fork_answer_ok;
  logic forced_answer_ok;
  logic rate0_sum_ok;
  logic metrics_not_lower;
  logic active_shape_ok;
  logic rank_order_ok;

  assign fork_answer = leaf_done && leaf_pending && pending_fork;
  assign forced_answer = leaf_done && leaf_pending && !pending_fork;
  assign fork_answer_ok = fork_ok(pending_llr, pending_metric, pending_active, pass_list_size,
                                  fork_parent_flat, dec_bits, path_active, metric_reg);
  assign forced_answer_ok = forced_ok(pending_llr, pending_metric, pending_active,
                                      pending_forced_bits, fork_parent_flat, dec_bits,
                                      path_active, metric_reg);
  assign rate0_sum_ok = rate0_ok(r0_metric, r0_sum, path_active, metric_reg);
  assign metrics_not_lower = never_lower(previous_metric, metric_reg, path_active);
  assign active_shape_ok = is_thermometer(path_active) && path_active[0] &&
      active_count(path_active) <= pass_list_size;
  assign rank_order_ok = rank_ascending(rank_metric_flat, int'(rank_count));

  // verilog_format: off
  // Input rules
  a_list_size_range: assert property (@(posedge clk) disable iff (!armed)
      pass_begin |-> begin_list_size inside {[1 : `BPB_LIST_MAX]})
    else $error("%m: list size %0d outside 1 to 8", begin_list_size);

  a_event_in_pass: assert property (@(posedge clk) disable iff (!armed)
      leaf_valid || r0_valid || pass_end |-> pass_seen)
    else $error("%m: leaf, rate-0 or pass_end event before the first pass_begin");

  a_begin_alone: assert property (@(posedge clk) disable iff (!armed)
      pass_begin |-> !leaf_valid && !r0_valid)
    else $error("%m: leaf or rate-0 event in the cycle of pass_begin");

  a_one_event: assert property (@(posedge clk) disable iff (!armed)
      !(leaf_valid && r0_valid))
    else $error("%m: leaf and rate-0 event in one cycle");

  a_event_after_answer: assert property (@(posedge clk) disable iff (!armed)
      leaf_valid || r0_valid || pass_end |-> !leaf_pending || leaf_done)
    else $error("%m: event before leaf_done of the previous leaf");

  a_info_index: assert property (@(posedge clk) disable iff (!armed)
      leaf_valid && leaf_info |-> leaf_info_idx < `BPB_K)
    else $error("%m: information index %0d", leaf_info_idx);

  a_end_after_ack: assert property (@(posedge clk) disable iff (!armed)
      pass_end |-> !rank_valid || rank_ack)
    else $error("%m: pass_end while the previous ranking is still held");

  a_ack_with_valid: assert property (@(posedge clk) disable iff (!armed)
      rank_ack |-> rank_valid)
    else $error("%m: rank_ack without rank_valid");

  // Leaf handshake
  a_done_once: assert property (@(posedge clk) disable iff (!armed)
      leaf_done |-> leaf_pending)
    else $error("%m: leaf_done with no leaf waiting");

  a_done_in_time: assert property (@(posedge clk) disable iff (!armed)
      leaf_valid && !pass_begin |-> ##[1:4] (leaf_done || pass_begin))
    else $error("%m: no leaf_done within 4 cycles");

  a_forced_next_cycle: assert property (@(posedge clk) disable iff (!armed)
      leaf_valid && leaf_forced && !pass_begin |=> leaf_done || pass_begin)
    else $error("%m: forced leaf not answered in the next cycle");

  a_answer_known: assert property (@(posedge clk) disable iff (!armed)
      leaf_done |-> !$isunknown({dec_bits, fork_parent_flat, path_active}))
    else $error("%m: leaf answer unknown");

  // Path list
  a_active_shape: assert property (@(posedge clk) disable iff (!armed)
      active_shape_ok)
    else $error("%m: path_active %b", path_active);

  a_fork_survivors: assert property (@(posedge clk) disable iff (!armed)
      fork_answer |-> fork_answer_ok)
    else $error("%m: fork survivors out of order, not the smallest, or with wrong metrics");

  a_forced_answer: assert property (@(posedge clk) disable iff (!armed)
      forced_answer |-> forced_answer_ok)
    else $error("%m: forced leaf answered with wrong bits, parents or metrics");

  a_rate0_sum: assert property (@(posedge clk) disable iff (!armed)
      r0_seen && !leaf_pending |-> rate0_sum_ok)
    else $error("%m: rate-0 sum not added with saturation");

  // Outside a fork no path is renumbered, so no active metric may fall.
  a_metric_never_lower: assert property (@(posedge clk) disable iff (!armed)
      pass_seen && !begin_seen && !fork_answer |-> metrics_not_lower)
    else $error("%m: a path metric fell outside a fork");

  // Ranked result
  a_rank_after_end: assert property (@(posedge clk) disable iff (!armed)
      pass_end |=> rank_valid)
    else $error("%m: no rank_valid after pass_end");

  a_rank_held: assert property (@(posedge clk) disable iff (!armed)
      rank_valid && !rank_ack && !pass_end |=>
      rank_valid && $stable({rank_half, rank_count, rank_bits_flat, rank_metric_flat}))
    else $error("%m: ranked result dropped or changed before rank_ack");

  a_rank_order: assert property (@(posedge clk) disable iff (!armed)
      rank_valid |-> rank_order_ok)
    else $error("%m: ranked metrics not in ascending order");

  a_rank_count: assert property (@(posedge clk) disable iff (!armed)
      rank_valid |-> rank_count inside {[1 : `BPB_LIST_MAX]})
    else $error("%m: rank_count %0d", rank_count);
  // verilog_format: on

endmodule

bind bpb_list bpb_list_chk u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .pass_begin      (pass_begin),
    .pass_begin_half (pass_begin_half),
    .pd_half0        (pd_half0),
    .pd_half1        (pd_half1),
    .leaf_valid      (leaf_valid),
    .leaf_info       (leaf_info),
    .leaf_info_idx   (leaf_info_idx),
    .leaf_llr_flat   (leaf_llr_flat),
    .r0_valid        (r0_valid),
    .r0_sum_flat     (r0_sum_flat),
    .pass_end        (pass_end),
    .leaf_done       (leaf_done),
    .dec_bits        (dec_bits),
    .fork_parent_flat(fork_parent_flat),
    .path_active     (path_active),
    .rank_valid      (rank_valid),
    .rank_half       (rank_half),
    .rank_count      (rank_count),
    .rank_bits_flat  (rank_bits_flat),
    .rank_metric_flat(rank_metric_flat),
    .rank_ack        (rank_ack),
    .metric_reg      (metric_reg)
);
