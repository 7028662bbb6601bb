// Bound checks on bpb_mask

`include "bpb_defs.vh"

// The checks read a few fields of the descriptor and the store state.
/* verilator lint_off UNUSEDSIGNAL */
module bpb_mask_chk #(
    parameter int JOB_LATENCY_MAX  = 32,
    parameter int PASS_LATENCY_MAX = 16
) (
    input logic                                                             clk,
    input logic                                                             rst_n,
    input logic                                                             job_req,
    input logic [                                            `BPB_JD_W-1:0] job_desc,
    input logic                                                             job_ack,
    input logic [                                      `BPB_PASS_CNT_W-1:0] job_num_hyp,
    input logic                                                             pass_req,
    input logic [                                           `BPB_HYP_W-1:0] pass_index,
    input logic                                                             pass_half,
    input logic                                                             pass_ready,
    input logic [                                            `BPB_NU_W-1:0] pass_nu,
    input logic                                                             pass_store_wr,
    input logic [                                       `BPB_NUM_SLOTS-2:0] comb_use,
    input logic [                            (`BPB_NUM_SLOTS-1)*`BPB_N-1:0] comb_mask_flat,
    input logic                                                             pd_wr_en,
    input logic                                                             pd_wr_half,
    input logic [                                            `BPB_PD_W-1:0] pd_wr_data,
    input logic [`BPB_NUM_CTX*`BPB_NUM_SLOTS*(1+`BPB_TAG_W+`BPB_GEN_W)-1:0] store_state_flat
);

  // Checks hold off until a first reset has been applied, because the design
  // and the registers here start from a random state.
  logic reset_seen;
  wire  armed = rst_n && reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  localparam int COMB_N = `BPB_NUM_SLOTS - 1;
  localparam int ENTRY_W = 1 + `BPB_TAG_W + `BPB_GEN_W;

  // Failures are counted as well, so that a testbench can refuse to pass
  // in a simulator that goes on after an assertion error.
  int error_count = 0;

  function automatic void report_failure(string message);
    error_count++;
    $error("%m: %s", message);
  endfunction

  // Handshake state
  logic                       job_pending;
  logic                       job_acked;
  logic [`BPB_PASS_CNT_W-1:0] num_hyp;
  logic                       pass_pending;
  logic                       pass_half_seen;
  logic                       pd_written;
  logic                       masks_hold;
  int                         job_wait;
  int                         pass_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_pending <= 1'b0;
      job_acked <= 1'b0;
      num_hyp <= '0;
      pass_pending <= 1'b0;
      pass_half_seen <= 1'b0;
      pd_written <= 1'b0;
      masks_hold <= 1'b0;
      job_wait <= 0;
      pass_wait <= 0;
    end else begin
      job_wait  <= job_pending ? job_wait + 1 : 0;
      pass_wait <= pass_pending ? pass_wait + 1 : 0;
      if (job_ack) begin
        job_pending <= 1'b0;
        job_acked <= 1'b1;
        num_hyp <= job_num_hyp;
      end
      if (pass_ready) begin
        pass_pending <= 1'b0;
        masks_hold   <= 1'b1;
      end
      if (pd_wr_en) begin
        pd_written <= 1'b1;
      end
      if (pass_req) begin
        pass_pending <= 1'b1;
        pass_half_seen <= pass_half;
        pd_written <= 1'b0;
        masks_hold <= 1'b0;
      end
      // A job request drops a pass in preparation.
      if (job_req) begin
        job_pending <= 1'b1;
        job_acked <= 1'b0;
        pass_pending <= 1'b0;
        masks_hold <= 1'b0;
      end
    end
  end

  // Requests
  a_job_req_idle :
  assert property (@(posedge clk) disable iff (!armed) job_req |-> !job_pending && !pass_req)
  else report_failure("job_req while a job is being set up, or with pass_req");

  a_pass_req_after_ack :
  assert property (@(posedge clk) disable iff (!armed) pass_req |-> job_acked && !pass_pending)
  else report_failure("pass_req before job_ack or while a pass is being prepared");

  a_pass_index_range :
  assert property (@(posedge clk) disable iff (!armed) pass_req |-> {1'b0, pass_index} < num_hyp)
  else report_failure($sformatf("pass_index %0d with %0d hypotheses", pass_index, num_hyp));

  // Answers
  a_job_ack_expected :
  assert property (@(posedge clk) disable iff (!armed) job_ack |-> job_pending)
  else report_failure("job_ack without job_req");

  a_job_ack_latency :
  assert property (@(posedge clk) disable iff (!armed) job_wait < JOB_LATENCY_MAX)
  else report_failure($sformatf("no job_ack %0d cycles after job_req", JOB_LATENCY_MAX));

  a_num_hyp_range :
  assert property (@(posedge clk) disable iff (!armed)
      job_ack |-> job_num_hyp >= 1 && job_num_hyp <= `BPB_HYP_MAX)
  else report_failure($sformatf("job_num_hyp %0d outside 1 to %0d", job_num_hyp, `BPB_HYP_MAX));

  a_pass_ready_expected :
  assert property (@(posedge clk) disable iff (!armed) pass_ready |-> pass_pending)
  else report_failure("pass_ready without pass_req");

  a_pass_ready_latency :
  assert property (@(posedge clk) disable iff (!armed) pass_wait < PASS_LATENCY_MAX)
  else report_failure($sformatf("no pass_ready %0d cycles after pass_req", PASS_LATENCY_MAX));

  // Descriptor writes
  a_pd_write_in_pass :
  assert property (@(posedge clk) disable iff (!armed)
      pd_wr_en |-> pass_pending && !pd_written && pd_wr_half == pass_half_seen)
  else report_failure("descriptor write outside a pass, twice, or to the wrong half");

  a_pd_written_at_ready :
  assert property (@(posedge clk) disable iff (!armed) pass_ready |-> pd_written)
  else report_failure("pass_ready before the descriptor was written");

  a_pd_known :
  assert property (@(posedge clk) disable iff (!armed) pd_wr_en |-> !$isunknown(pd_wr_data))
  else report_failure("descriptor with unknown bits");

  // Masks hold from pass_ready until the next request.
  a_masks_stable :
  assert property (@(posedge clk) disable iff (!armed) masks_hold |-> $stable({comb_mask_flat, comb_use}))
  else report_failure("masks or comb_use changed before the next pass_req");

  // Combined periods
  logic [`BPB_TAG_W-1:0] job_tag;
  logic [`BPB_GEN_W-1:0] job_gen;
  logic [`BPB_CTX_W-1:0] job_ctx;
  logic [    COMB_N-1:0] slot_mismatch;
  logic [   ENTRY_W-1:0] entry;
  logic [`BPB_TAG_W-1:0] old_tag;
  int                    slot_index;

  assign job_tag = job_desc[`BPB_JD_TAG];
  assign job_gen = job_desc[`BPB_JD_GEN];
  assign job_ctx = job_desc[`BPB_JD_CTX];

  always_comb begin
    slot_mismatch = '0;
    for (int m = 1; m <= COMB_N; m++) begin
      old_tag = job_tag - m[`BPB_TAG_W-1:0];
      slot_index = `BPB_NUM_SLOTS * int'(job_ctx) + int'(old_tag[`BPB_SLOT_W-1:0]);
      entry = store_state_flat[ENTRY_W*slot_index+:ENTRY_W];
      if (entry[ENTRY_W-1-:`BPB_GEN_W] != job_gen || entry[`BPB_TAG_W:1] != old_tag) begin
        slot_mismatch[m-1] = 1'b1;
      end
    end
  end

  a_comb_generation :
  assert property (@(posedge clk) disable iff (!armed) pass_ready |-> (comb_use & slot_mismatch) == '0)
  else
    report_failure($sformatf("pass combines a slot of another tag or generation (use %b)", comb_use
                   ));

  a_comb_one_nu :
  assert property (@(posedge clk) disable iff (!armed) pass_ready && comb_use != '0 |-> pass_store_wr)
  else report_failure("combining in a job with more than one nu");

  a_comb_depth :
  assert property (@(posedge clk) disable iff (!armed)
      pass_ready |-> (comb_use >> (int'(job_desc[`BPB_JD_DEPTH]) - 1)) == '0)
  else report_failure($sformatf("comb_use %b beyond depth %0d", comb_use, job_desc[`BPB_JD_DEPTH]));

  a_pass_known :
  assert property (@(posedge clk) disable iff (!armed) pass_ready |-> !$isunknown(
      {pass_nu, pass_store_wr, comb_use, comb_mask_flat}
  ))
  else report_failure("pass outputs unknown at pass_ready");

  a_controls_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown({job_ack, pass_ready, pd_wr_en}))
  else report_failure("control output unknown");

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind bpb_mask bpb_mask_chk u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_req         (job_req),
    .job_desc        (job_desc),
    .job_ack         (job_ack),
    .job_num_hyp     (job_num_hyp),
    .pass_req        (pass_req),
    .pass_index      (pass_index),
    .pass_half       (pass_half),
    .pass_ready      (pass_ready),
    .pass_nu         (pass_nu),
    .pass_store_wr   (pass_store_wr),
    .comb_use        (comb_use),
    .comb_mask_flat  (comb_mask_flat),
    .pd_wr_en        (pd_wr_en),
    .pd_wr_half      (pd_wr_half),
    .pd_wr_data      (pd_wr_data),
    .store_state_flat(store_state_flat)
);
