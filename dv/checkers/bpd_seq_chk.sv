// Bound checks on bpd_seq

`include "bpd_defs.vh"

// The checks read a few fields of the descriptor.
/* verilator lint_off UNUSEDSIGNAL */
module bpd_seq_chk (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 occ_start,
    input logic [               `BPD_OCC_W-1:0] occ_start_slot,
    input logic                                 occ_start_buf,
    input logic                                 occ_end,
    input logic [               `BPD_OCC_W-1:0] occ_end_slot,
    input logic [        `BPD_NUM_CCE_BUFS-1:0] buf_release,
    input logic [             `BPD_NUM_OCC-1:0] occ_release,
    input logic [        `BPD_NUM_CCE_BUFS-1:0] exp_cancel,
    input logic                                 fe_start,
    input logic                                 fe_core,
    input logic [                `BPD_JD_W-1:0] fe_jd,
    input logic                                 fz_done,
    input logic                                 rr_done,
    input logic [           `BPD_NUM_CORES-1:0] ld_done,
    input logic [           `BPD_NUM_CORES-1:0] core_ld_ready,
    input logic                                 cancel_valid,
    input logic [             `BPD_NUM_OCC-1:0] cancel_occ,
    input logic [           `BPD_NUM_CORES-1:0] core_drop,
    input logic [`BPD_NUM_CORES*`BPD_OCC_W-1:0] core_drop_slot_flat,
    input logic                                 post_occ_push,
    input logic [               `BPD_OCC_W-1:0] post_occ_slot,
    input logic                                 post_info_valid,
    input logic [               `BPD_OCC_W-1:0] post_info_slot,
    input logic                                 job_done,
    input logic [               `BPD_OCC_W-1:0] job_done_slot,
    input logic                                 rec_sent,
    input logic [               `BPD_OCC_W-1:0] rec_sent_slot,
    input logic [             `BPD_NUM_OCC-1:0] active,
    input logic [             `BPD_NUM_OCC-1:0] aborted,
    input logic [`BPD_NUM_OCC*`BPD_JOB_CNT_W-1:0] outstanding_flat
);

  localparam int SLOTS = `BPD_NUM_OCC;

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

  // Jobs of a slot that bpd_post reports done or the cores drop in this cycle
  function automatic int done_count(int slot);
    done_count = int'(job_done && job_done_slot == slot);
    for (int c = 0; c < `BPD_NUM_CORES; c++) begin
      if (core_drop[c] && core_drop_slot_flat[c*`BPD_OCC_W+:`BPD_OCC_W] == slot) done_count++;
    end
  endfunction

  // Front-end job in flight, buffers and slots seen from outside
  logic                          fe_busy;
  logic                          fz_seen;
  logic                          rr_seen;
  logic [`BPD_NUM_CCE_BUFS-1:0] buf_held;
  logic [             SLOTS-1:0] slot_open;
  logic [             SLOTS-1:0] slot_ended;
  logic [             SLOTS-1:0] slot_rec;
  logic [             SLOTS-1:0] slot_info;
  logic                          both_done;

  assign both_done = fe_busy && (fz_seen || fz_done) && (rr_seen || rr_done);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fe_busy    <= 1'b0;
      fz_seen    <= 1'b0;
      rr_seen    <= 1'b0;
      buf_held   <= '0;
      slot_open  <= '0;
      slot_ended <= '0;
      slot_rec   <= '0;
      slot_info  <= '0;
    end else begin
      if (fe_start) begin
        fe_busy <= 1'b1;
        fz_seen <= 1'b0;
        rr_seen <= 1'b0;
      end else if (both_done) begin
        fe_busy <= 1'b0;
      end else begin
        if (fz_done) fz_seen <= 1'b1;
        if (rr_done) rr_seen <= 1'b1;
      end
      buf_held <= (buf_held & ~buf_release) | (occ_start ? (1 << occ_start_buf) : '0);
      for (int s = 0; s < SLOTS; s++) begin
        if (occ_start && occ_start_slot == s) begin
          slot_open[s]  <= 1'b1;
          slot_ended[s] <= 1'b0;
          slot_rec[s]   <= 1'b0;
          slot_info[s]  <= 1'b0;
        end else begin
          if (occ_release[s]) slot_open[s] <= 1'b0;
          if (occ_end && occ_end_slot == s) slot_ended[s] <= 1'b1;
          if (rec_sent && rec_sent_slot == s) slot_rec[s] <= 1'b1;
          if (post_info_valid && post_info_slot == s) slot_info[s] <= 1'b1;
        end
      end
    end
  end

  // Front end, one job at a time
  a_one_fe_job :
  assert property (@(posedge clk) disable iff (!armed) fe_start |-> !fe_busy)
  else report_failure("fe_start while a front-end job is in flight");

  a_fe_stable :
  assert property (@(posedge clk) disable iff (!armed) fe_busy && !fe_start |-> $stable(
      fe_core
  ) && $stable(
      fe_jd
  ))
  else report_failure("fe_core or fe_jd changed before ld_done");

  a_fe_done_in_flight :
  assert property (@(posedge clk) disable iff (!armed) (fz_done || rr_done) |-> fe_busy)
  else report_failure("fz_done or rr_done without a front-end job");

  // Loads
  a_ld_onehot :
  assert property (@(posedge clk) disable iff (!armed) $onehot0(ld_done))
  else report_failure("ld_done to both cores");

  a_ld_ready :
  assert property (@(posedge clk) disable iff (!armed) (ld_done & ~core_ld_ready) == '0)
  else report_failure("ld_done to a core without ld_ready");

  a_ld_core :
  assert property (@(posedge clk) disable iff (!armed) ld_done != '0 |-> ld_done[fe_core])
  else report_failure("ld_done to another core than fe_core");

  a_ld_after_both :
  assert property (@(posedge clk) disable iff (!armed) ld_done != '0 |-> $past(both_done))
  else report_failure("ld_done before fz_done and rr_done");

  a_fe_slot_live :
  assert property (@(posedge clk) disable iff (!armed) fe_start |-> active[fe_jd[`BPD_JD_OCC]])
  else report_failure("fe_start for a slot that is not live");

  // Buffers and slots
  a_occ_start_free :
  assert property (@(posedge clk) disable iff (!armed) occ_start |-> !buf_held[occ_start_buf]
      && !slot_open[occ_start_slot])
  else report_failure("occ_start on a buffer or slot in use");

  a_buf_release :
  assert property (@(posedge clk) disable iff (!armed) (buf_release & ~buf_held) == '0)
  else report_failure("buf_release of a free buffer");

  a_exp_cancel :
  assert property (@(posedge clk) disable iff (!armed) (exp_cancel & ~buf_held) == '0)
  else report_failure("exp_cancel of a free buffer");

  a_slot_release :
  assert property (@(posedge clk) disable iff (!armed) (occ_release & ~(slot_open & slot_rec
      & slot_ended)) == '0)
  else report_failure("slot released before its record left or before its tlast");

  for (genvar g = 0; g < SLOTS; g++) begin : g_slot
    a_slot_release_jobs :
    assert property (@(posedge clk) disable iff (!armed) occ_release[g] |-> $past(
        outstanding_flat[g*`BPD_JOB_CNT_W+:`BPD_JOB_CNT_W]
    ) == '0)
    else report_failure("slot released with a job left");
  end

  a_cancel_live :
  assert property (@(posedge clk) disable iff (!armed) cancel_valid |-> cancel_occ != '0)
  else report_failure("cancel_valid without a slot");

  a_cancel_quiet :
  assert property (@(posedge clk) disable iff (!armed) !cancel_valid |-> cancel_occ == '0)
  else report_failure("cancel_occ without cancel_valid");

  // Reports to bpd_post
  a_push :
  assert property (@(posedge clk) disable iff (!armed) post_occ_push == $past(
      occ_start
  ) && (!post_occ_push || post_occ_slot == $past(
      occ_start_slot
  )))
  else report_failure("post_occ_push does not follow occ_start");

  a_info_once :
  assert property (@(posedge clk) disable iff (!armed) post_info_valid |-> slot_open[post_info_slot]
      && !slot_info[post_info_slot] && slot_ended[post_info_slot])
  else report_failure("post_info twice, before tlast or for a free slot");

  // A core drops only cancelled jobs, and never more than the slot has out
  for (genvar c = 0; c < `BPD_NUM_CORES; c++) begin : g_drop
    a_core_drop_owner :
    assert property (@(posedge clk) disable iff (!armed) core_drop[c] |->
        active[core_drop_slot_flat[c*`BPD_OCC_W+:`BPD_OCC_W]]
        && aborted[core_drop_slot_flat[c*`BPD_OCC_W+:`BPD_OCC_W]])
    else report_failure($sformatf("core %0d dropped a job of a slot that is not aborted", c));
  end

  for (genvar g = 0; g < SLOTS; g++) begin : g_done
    a_done_outstanding :
    assert property (@(posedge clk) disable iff (!armed)
        done_count(g) <= int'(outstanding_flat[g*`BPD_JOB_CNT_W+:`BPD_JOB_CNT_W]))
    else report_failure($sformatf("slot %0d: more jobs done or dropped than outstanding", g));
  end

  a_job_done_owner :
  assert property (@(posedge clk) disable iff (!armed) job_done |-> active[job_done_slot]
      && outstanding_flat[job_done_slot*`BPD_JOB_CNT_W+:`BPD_JOB_CNT_W] != '0)
  else report_failure("job_done for a slot without outstanding jobs");

  a_rec_sent_owner :
  assert property (@(posedge clk) disable iff (!armed) rec_sent |-> slot_open[rec_sent_slot]
      && !slot_rec[rec_sent_slot])
  else report_failure("rec_sent twice or for a free slot");

  a_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {fe_start, ld_done, buf_release, occ_release, cancel_valid, post_occ_push, post_info_valid,
       core_drop}
  ))
  else report_failure("unknown control output");

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind bpd_seq bpd_seq_chk u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .occ_start       (occ_start),
    .occ_start_slot  (occ_start_slot),
    .occ_start_buf   (occ_start_buf),
    .occ_end         (occ_end),
    .occ_end_slot    (occ_end_slot),
    .buf_release     (buf_release),
    .occ_release     (occ_release),
    .exp_cancel      (exp_cancel),
    .fe_start        (fe_start),
    .fe_core         (fe_core),
    .fe_jd           (fe_jd),
    .fz_done         (fz_done),
    .rr_done         (rr_done),
    .ld_done         (ld_done),
    .core_ld_ready   (core_ld_ready),
    .cancel_valid    (cancel_valid),
    .cancel_occ      (cancel_occ),
    .core_drop       (core_drop),
    .core_drop_slot_flat(core_drop_slot_flat),
    .post_occ_push   (post_occ_push),
    .post_occ_slot   (post_occ_slot),
    .post_info_valid (post_info_valid),
    .post_info_slot  (post_info_slot),
    .job_done        (job_done),
    .job_done_slot   (job_done_slot),
    .rec_sent        (rec_sent),
    .rec_sent_slot   (rec_sent_slot),
    .active          (active_reg),
    .aborted         (aborted_reg),
    .outstanding_flat({outstanding_reg[3], outstanding_reg[2], outstanding_reg[1], outstanding_reg[0]})
);
