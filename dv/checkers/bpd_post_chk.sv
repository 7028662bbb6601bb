// Bound checks on bpd_post

`include "bpd_defs.vh"

// The checks read a few fields of the descriptors and the beats.
/* verilator lint_off UNUSEDSIGNAL */
module bpd_post_chk (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [           `BPD_NUM_CORES-1:0] res_valid,
    input logic [           `BPD_NUM_CORES-1:0] res_ready,
    input logic [ `BPD_NUM_CORES*`BPD_JD_W-1:0] res_jd_flat,
    input logic [`BPD_NUM_CORES*`BPD_RES_W-1:0] res_data_flat,
    input logic                                 post_occ_push,
    input logic [               `BPD_OCC_W-1:0] post_occ_slot,
    input logic                                 rec_sent,
    input logic [               `BPD_OCC_W-1:0] rec_sent_slot,
    input logic                                 m_axis_tvalid,
    input logic                                 m_axis_tready,
    input logic [            `BPD_BEAT_W64-1:0] m_axis_tdata,
    input logic                                 m_axis_tlast,
    input logic                                 retire,
    input logic [               `BPD_OCC_W-1:0] retire_slot,
    input logic [               `BPD_JOB_W-1:0] retire_job,
    input logic                                 q_full,
    input logic [                          4:0] q_count,
    input logic [             `BPD_NUM_OCC-1:0] aborted,
    input logic [           `BPD_NUM_CORES-1:0] head_wait,
    input logic [           `BPD_NUM_CORES-1:0] tail_wait
);

  localparam int SLOTS = `BPD_NUM_OCC;
  // A result of an aborted occasion waits only for the takes and drops of
  // the results around it, a few cycles, and never for a decode.
  localparam int DROP_WAIT = 16;

  // Checks hold off until a first reset has been applied, because the design
  // and the registers here start from a random state.
  logic reset_seen;
  wire  armed = rst_n && reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  int error_count = 0;

  function automatic void report_failure(string message);
    error_count++;
    $error("%m: %s", message);
  endfunction

  // Record framing and occasion bookkeeping
  logic [              2:0] beat;
  logic [              2:0] beats;
  logic [        SLOTS-1:0] open;
  logic [`BPD_JOB_W:0] next_job[SLOTS];
  wire pop = m_axis_tvalid && m_axis_tready;
  wire [3:0] beat_type = (beat == 0) ? m_axis_tdata[`BPD_REC_TYPE] : '0;
  wire [2:0] record_beats = (beat == 0) ?
      ((m_axis_tdata[`BPD_REC_TYPE] == `BPD_REC_DETECTION) ? 3'd4 : 3'd2) : beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat  <= '0;
      beats <= '0;
      open  <= '0;
      for (int s = 0; s < SLOTS; s++) next_job[s] <= '0;
    end else begin
      if (pop) begin
        if (beat == 0) beats <= record_beats;
        beat <= m_axis_tlast ? 3'd0 : beat + 3'd1;
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (post_occ_push && post_occ_slot == s) begin
          open[s] <= 1'b1;
          next_job[s] <= '0;
        end else begin
          if (rec_sent && rec_sent_slot == s) open[s] <= 1'b0;
          if (retire && retire_slot == s) next_job[s] <= next_job[s] + 1'b1;
        end
      end
    end
  end

  // Result handshakes
  for (genvar c = 0; c < `BPD_NUM_CORES; c++) begin : g_core
    a_res_hold :
    assert property (@(posedge clk) disable iff (!armed) res_valid[c] && !res_ready[c] |=>
        res_valid[c] && $stable(
        res_jd_flat[c*`BPD_JD_W+:`BPD_JD_W]
    ) && $stable(
        res_data_flat[c*`BPD_RES_W+:`BPD_RES_W]
    ))
    else report_failure($sformatf("core %0d result dropped or changed before res_ready", c));
  end

  // Results of aborted occasions, at a core's input and in the buffers
  int held_age[`BPD_NUM_CORES];
  int head_age[`BPD_NUM_CORES];
  int tail_age[`BPD_NUM_CORES];

  always_ff @(posedge clk) begin
    for (int c = 0; c < `BPD_NUM_CORES; c++) begin
      automatic logic [`BPD_OCC_W-1:0] slot = res_jd_flat[c*`BPD_JD_W+:`BPD_OCC_W];
      if (!rst_n || !(res_valid[c] && !res_ready[c]
          && (res_data_flat[c*`BPD_RES_W+`BPD_RES_CANCELLED] || aborted[slot]))) begin
        held_age[c] <= 0;
      end else begin
        held_age[c] <= held_age[c] + 1;
      end
      head_age[c] <= (!rst_n || !head_wait[c]) ? 0 : head_age[c] + 1;
      tail_age[c] <= (!rst_n || !tail_wait[c]) ? 0 : tail_age[c] + 1;
    end
  end

  for (genvar c = 0; c < `BPD_NUM_CORES; c++) begin : g_drop
    a_drop_wait :
    assert property (@(posedge clk) disable iff (!armed)
        held_age[c] <= DROP_WAIT && head_age[c] <= DROP_WAIT && tail_age[c] <= DROP_WAIT)
    else report_failure($sformatf("core %0d: result of an aborted occasion waits", c));
  end

  // Record stream
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid)
  else report_failure("m_axis_tvalid high in reset");

  a_data_zero :
  assert property (@(posedge clk) disable iff (!armed) !m_axis_tvalid |-> m_axis_tdata == '0
      && !m_axis_tlast)
  else report_failure("m_axis_tdata not zero while tvalid is low");

  a_axis_hold :
  assert property (@(posedge clk) disable iff (!armed) m_axis_tvalid && !m_axis_tready |=>
      m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ))
  else report_failure("m_axis changed under backpressure");

  a_record_type :
  assert property (@(posedge clk) disable iff (!armed) pop && beat == 0 |->
      m_axis_tdata[`BPD_REC_TYPE] inside {`BPD_REC_DETECTION, `BPD_REC_OCCASION})
  else report_failure("record of unknown type");

  a_tlast_place :
  assert property (@(posedge clk) disable iff (!armed) pop |-> m_axis_tlast == (beat == record_beats
      - 3'd1))
  else report_failure("tlast not on beat 3 of a detection or beat 1 of an occasion record");

  // Record queue
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!armed) q_count <= `BPD_REC_QUEUE_BEATS)
  else report_failure("record queue overflow");

  a_queue_under :
  assert property (@(posedge clk) disable iff (!armed) m_axis_tvalid |-> q_count != 0)
  else report_failure("record queue underflow");

  // Occasions
  a_push_free :
  assert property (@(posedge clk) disable iff (!armed) post_occ_push |-> !open[post_occ_slot])
  else report_failure("occasion pushed into a slot whose record has not left");

  a_one_record :
  assert property (@(posedge clk) disable iff (!armed) rec_sent |-> open[rec_sent_slot])
  else report_failure("second occasion record, or one for an occasion never pushed");

  a_job_order :
  assert property (@(posedge clk) disable iff (!armed) retire |-> next_job[retire_slot] == retire_job)
  else report_failure("result retired out of job order");

  a_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {m_axis_tvalid, res_ready, rec_sent, retire}
  ))
  else report_failure("unknown control output");

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind bpd_post bpd_post_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .res_valid    (res_valid),
    .res_ready    (res_ready),
    .res_jd_flat  (res_jd_flat),
    .res_data_flat(res_data_flat),
    .post_occ_push(post_occ_push),
    .post_occ_slot(post_occ_slot),
    .rec_sent     (rec_sent),
    .rec_sent_slot(rec_sent_slot),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tlast (m_axis_tlast),
    .retire       (retire),
    .retire_slot  (retire_slot),
    .retire_job   (result[`BPD_RES_W+2+:`BPD_JOB_W]),
    .q_full       (queue_full),
    .q_count      (u_recq.count_reg),
    .aborted      (aborted_reg),
    .head_wait    (head_drop & ~head_pop),
    .tail_wait    (tail_drop & ~tail_pop)
);
