// Bound checks on the bpb_scd pass and leaf handshakes
`include "bpb_defs.vh"

module bpb_scd_chk (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 cb_wr_en,
    input logic                                 cb_wr_half,
    input logic                                 pd_wr_en,
    input logic                                 pd_wr_half,
    input logic                                 dec_start,
    input logic                                 dec_half,
    input logic                                 dec_abort,
    input logic                                 dec_busy,
    input logic                                 pass_begin,
    input logic                                 pass_begin_half,
    input logic                                 leaf_valid,
    input logic                                 leaf_info,
    input logic [                 `BPB_K_W-1:0] leaf_info_idx,
    input logic [ `BPB_LIST_MAX*`BPB_INT_W-1:0] leaf_llr_flat,
    input logic                                 leaf_done,
    input logic [            `BPB_LIST_MAX-1:0] dec_bits,
    input logic [`BPB_LIST_MAX*`BPB_PATH_W-1:0] fork_parent_flat,
    input logic [            `BPB_LIST_MAX-1:0] path_active,
    input logic                                 r0_valid,
    input logic [  `BPB_LIST_MAX*`BPB_PM_W-1:0] r0_sum_flat,
    input logic                                 pass_end,
    input logic [            `BPB_LIST_MAX-1:0] active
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
  localparam int PW = `BPB_PATH_W;
  localparam int FROZEN_LEAVES = 18;
  localparam int RATE0_NODES = 29;
  localparam int LEAVES = `BPB_K + FROZEN_LEAVES;
  localparam int ABORT_CYCLES = 4;

  // Pass state seen at the ports
  logic leaf_open;
  logic decoding_half;
  logic aborted;
  int   leaf_count;
  int   rate0_count;
  int   abort_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      leaf_open   <= 1'b0;
      aborted     <= 1'b0;
      leaf_count  <= 0;
      rate0_count <= 0;
      abort_age   <= 0;
    end else begin
      if (leaf_valid) begin
        leaf_open <= 1'b1;
      end else if (leaf_done) begin
        leaf_open <= 1'b0;
      end
      if (dec_start && !dec_busy) begin
        decoding_half <= dec_half;
        leaf_count    <= 0;
        rate0_count   <= 0;
      end else begin
        leaf_count  <= leaf_count + int'(leaf_valid);
        rate0_count <= rate0_count + int'(r0_valid);
      end
      if (!dec_busy) begin
        aborted <= 1'b0;
      end else if (dec_abort) begin
        aborted <= 1'b1;
      end
      abort_age <= (aborted && dec_busy && !leaf_open && !leaf_valid) ? abort_age + 1 : 0;
    end
  end

  // Pass start and end
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!armed) dec_start |-> !dec_busy)
  else $error("%m: dec_start while busy");

  a_begin_follows_start :
  assert property (@(posedge clk) disable iff (!armed)
      dec_start && !dec_busy |=> dec_busy && pass_begin && pass_begin_half == $past(
      dec_half
  ))
  else $error("%m: no pass_begin after dec_start");

  a_begin_only_after_start :
  assert property (@(posedge clk) disable iff (!armed) pass_begin |-> $past(dec_start))
  else $error("%m: pass_begin without dec_start");

  a_end_after_answer :
  assert property (@(posedge clk) disable iff (!armed) pass_end |-> $past(leaf_done) && dec_busy)
  else $error("%m: pass_end not right after a leaf answer");

  a_idle_after_end :
  assert property (@(posedge clk) disable iff (!armed) pass_end |=> !dec_busy)
  else $error("%m: dec_busy still high after pass_end");

  a_end_counts :
  assert property (@(posedge clk) disable iff (!armed)
      pass_end |-> leaf_count == LEAVES && rate0_count == RATE0_NODES)
  else $error("%m: pass ended after %0d leaves and %0d rate-0 nodes", leaf_count, rate0_count);

  // Events to the list unit
  a_events_in_pass :
  assert property (@(posedge clk) disable iff (!armed) leaf_valid || r0_valid |-> dec_busy)
  else $error("%m: event outside a pass");

  a_one_event :
  assert property (@(posedge clk) disable iff (!armed) !(leaf_valid && r0_valid))
  else $error("%m: leaf and rate-0 event in one cycle");

  a_no_event_while_leaf_open :
  assert property (@(posedge clk) disable iff (!armed) leaf_valid || r0_valid |-> !leaf_open)
  else $error("%m: event while a leaf is unanswered");

  a_leaf_fields_known :
  assert property (@(posedge clk) disable iff (!armed) leaf_valid |-> !$isunknown(
      {leaf_info, leaf_info_idx, leaf_llr_flat}
  ))
  else $error("%m: unknown leaf fields");

  a_info_index_range :
  assert property (@(posedge clk) disable iff (!armed)
      leaf_valid && leaf_info |-> leaf_info_idx < `BPB_K)
  else $error("%m: leaf_info_idx %0d out of range", leaf_info_idx);

  // Leaf fields hold from one leaf to the next
  a_leaf_fields_hold :
  assert property (@(posedge clk) disable iff (!armed)
      $past(rst_n) && !leaf_valid && !aborted && !$past(aborted) |-> $stable({leaf_info, leaf_info_idx}))
  else $error("%m: leaf fields changed between leaves");

  a_sums_known :
  assert property (@(posedge clk) disable iff (!armed) r0_valid |-> !$isunknown(r0_sum_flat))
  else $error("%m: unknown rate-0 sums");

  // Answers from the list unit
  a_answer_expected :
  assert property (@(posedge clk) disable iff (!armed) leaf_done |-> leaf_open)
  else $error("%m: leaf_done with no leaf open, or in the leaf_valid cycle");

  a_answer_known :
  assert property (@(posedge clk) disable iff (!armed) leaf_done |-> !$isunknown(
      {dec_bits, fork_parent_flat, path_active}
  ))
  else $error("%m: unknown leaf answer");

  a_active_prefix :
  assert property (@(posedge clk) disable iff (!armed)
      leaf_done |-> path_active[0] && ((path_active & (path_active + 1'b1)) == '0))
  else $error("%m: path_active %b is not a prefix of the paths", path_active);

  a_active_grows :
  assert property (@(posedge clk) disable iff (!armed)
      leaf_done && !aborted |-> (active & ~path_active) == '0)
  else $error("%m: path_active %b drops a path of %b", path_active, active);

  generate
    for (genvar p = 0; p < PATHS; p++) begin : g_parent
      a_parent_active :
      assert property (@(posedge clk) disable iff (!armed)
          leaf_done && path_active[p] |-> active[fork_parent_flat[p*PW+:PW]])
      else $error("%m: path %0d forks from inactive path %0d", p, fork_parent_flat[p*PW+:PW]);
    end
  endgenerate

  // Abort
  a_no_event_after_abort :
  assert property (@(posedge clk) disable iff (!armed) aborted |-> !leaf_valid && !r0_valid)
  else $error("%m: event after an abort");

  a_abort_takes_effect :
  assert property (@(posedge clk) disable iff (!armed) abort_age <= ABORT_CYCLES)
  else $error("%m: still busy %0d cycles after the abort", abort_age);

  // Channel-buffer half being decoded is not rewritten
  a_no_load_into_decoding_half :
  assert property (@(posedge clk) disable iff (!armed)
      dec_busy |-> !(cb_wr_en && cb_wr_half == decoding_half) &&
                   !(pd_wr_en && pd_wr_half == decoding_half))
  else $error("%m: write into the half being decoded");

endmodule

bind bpb_scd bpb_scd_chk u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cb_wr_en        (cb_wr_en),
    .cb_wr_half      (cb_wr_half),
    .pd_wr_en        (pd_wr_en),
    .pd_wr_half      (pd_wr_half),
    .dec_start       (dec_start),
    .dec_half        (dec_half),
    .dec_abort       (dec_abort),
    .dec_busy        (dec_busy),
    .pass_begin      (pass_begin),
    .pass_begin_half (pass_begin_half),
    .leaf_valid      (leaf_valid),
    .leaf_info       (leaf_info),
    .leaf_info_idx   (leaf_info_idx),
    .leaf_llr_flat   (leaf_llr_flat),
    .leaf_done       (leaf_done),
    .dec_bits        (dec_bits),
    .fork_parent_flat(fork_parent_flat),
    .path_active     (path_active),
    .r0_valid        (r0_valid),
    .r0_sum_flat     (r0_sum_flat),
    .pass_end        (pass_end),
    .active          (active)
);
