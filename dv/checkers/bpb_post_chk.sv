// Bound checks on bpb_post

`include "bpb_defs.vh"

// The checks read a few fields of the descriptors and the record.
/* verilator lint_off UNUSEDSIGNAL */
module bpb_post_chk #(
    parameter int ACK_LATENCY_MAX = 16
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               rank_valid,
    input logic                               rank_half,
    input logic [           `BPB_LSIZE_W-1:0] rank_count,
    input logic [   `BPB_LIST_MAX*`BPB_K-1:0] rank_bits_flat,
    input logic [`BPB_LIST_MAX*`BPB_PM_W-1:0] rank_metric_flat,
    input logic                               rank_ack,
    input logic [              `BPB_PD_W-1:0] pd_half0,
    input logic [              `BPB_PD_W-1:0] pd_half1,
    input logic                               res_valid,
    input logic                               res_half,
    input logic                               res_accept,
    input logic [              `BPB_PM_W-1:0] res_metric,
    input logic [             `BPB_RES_W-1:0] res_fields
);

  // Checks hold off until a first reset has been applied, because the design
  // and the registers here start from a random state.
  logic reset_seen;
  wire  armed = rst_n && reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Failures are counted as well, so that a testbench can refuse to pass
  // in a simulator that goes on after an assertion error.
  int error_count = 0;

  function automatic void report_failure(string message);
    error_count++;
    $error("%m: %s", message);
  endfunction

  // One result per ranked set
  logic result_given;
  int   ack_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_given <= 1'b0;
      ack_wait <= 0;
    end else begin
      ack_wait <= (rank_valid && !rank_ack) ? ack_wait + 1 : 0;
      if (rank_ack) begin
        result_given <= 1'b0;
      end else if (res_valid) begin
        result_given <= 1'b1;
      end
    end
  end

  a_res_once :
  assert property (@(posedge clk) disable iff (!armed) res_valid |-> rank_valid && !result_given)
  else report_failure("res_valid without ranked paths, or twice for one set");

  a_ack_after_res :
  assert property (@(posedge clk) disable iff (!armed) rank_ack |-> rank_valid && (res_valid || result_given))
  else report_failure("rank_ack without a result");

  a_ack_latency :
  assert property (@(posedge clk) disable iff (!armed) ack_wait < ACK_LATENCY_MAX)
  else report_failure($sformatf("no rank_ack %0d cycles after rank_valid", ACK_LATENCY_MAX));

  a_res_half :
  assert property (@(posedge clk) disable iff (!armed) res_valid |-> res_half == rank_half)
  else
    report_failure($sformatf("result for half %0d while half %0d is ranked", res_half, rank_half));

  // The ranked paths hold until rank_ack.
  a_rank_stable :
  assert property (@(posedge clk) disable iff (!armed) rank_valid && !rank_ack |=>
      rank_valid && $stable(
      {rank_half, rank_count, rank_bits_flat, rank_metric_flat}
  ))
  else report_failure("ranked paths changed before rank_ack");

  a_rank_count_range :
  assert property (@(posedge clk) disable iff (!armed)
      rank_valid |-> rank_count >= 1 && rank_count <= `BPB_LIST_MAX)
  else report_failure($sformatf("rank_count %0d", rank_count));

  a_controls_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown({res_valid, rank_ack}))
  else report_failure("control output unknown");

  // An accepted result agrees with the known bits and the hypothesis.
  logic [ `BPB_PD_W-1:0] pd;
  logic [`BPB_REC_W-1:0] record;
  logic [`BPB_SFN_W-1:0] sfn;
  logic [`BPB_SFN_W-1:0] oldest_sfn;
  logic [    `BPB_A-1:0] payload;
  logic [           1:0] span;
  int                    flips;

  assign pd = res_half ? pd_half1 : pd_half0;
  assign record = {res_fields, `BPB_RES_LSB'(0)};
  assign sfn = record[`BPB_REC_SFN];
  assign payload = record[`BPB_REC_PAYLOAD];
  assign span = pd[`BPB_PD_SPAN];
  assign oldest_sfn = sfn - `BPB_SFN_W'({span, 1'b0});
  assign flips = $countones(oldest_sfn[`BPB_SFN_W-1:4] ^ sfn[`BPB_SFN_W-1:4]);

  a_sfn_hypothesis :
  assert property (@(posedge clk) disable iff (!armed)
      res_valid && res_accept && span != 2'd0 |->
      oldest_sfn[3:1] == pd[`BPB_PD_HYP_X] && flips == int'(pd[`BPB_PD_HYP_K]))
  else
    report_failure($sformatf("accepted SFN %0d against hypothesis x %0d, k %0d, span %0d", sfn,
                             pd[`BPB_PD_HYP_X], pd[`BPB_PD_HYP_K], span));

  a_known_bits :
  assert property (@(posedge clk) disable iff (!armed)
      res_valid && res_accept |-> ((payload ^ pd[`BPB_PD_KVAL]) & pd[`BPB_PD_KMASK]) == '0)
  else report_failure($sformatf("accepted payload %h breaks a known bit", payload));

  a_rejected_clear :
  assert property (@(posedge clk) disable iff (!armed)
      res_valid && !res_accept |-> res_metric == '0 && res_fields == '0)
  else report_failure("rejected pass with a metric or fields");

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind bpb_post bpb_post_chk u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .rank_valid      (rank_valid),
    .rank_half       (rank_half),
    .rank_count      (rank_count),
    .rank_bits_flat  (rank_bits_flat),
    .rank_metric_flat(rank_metric_flat),
    .rank_ack        (rank_ack),
    .pd_half0        (pd_half0),
    .pd_half1        (pd_half1),
    .res_valid       (res_valid),
    .res_half        (res_half),
    .res_accept      (res_accept),
    .res_metric      (res_metric),
    .res_fields      (res_fields)
);
