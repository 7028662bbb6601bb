// Retire and record properties of the formal proof, for simulation

`include "bpd_defs.vh"

// The checks read a few fields of the descriptors, results and beats.
/* verilator lint_off UNUSEDSIGNAL */
module bpd_post_formal_chk #(
    parameter int ABORT_LIMIT = `BPD_REC_QUEUE_BEATS + 23,
    parameter int OCCASION_LIMIT = `BPD_REC_QUEUE_BEATS + 46
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [              `BPD_NUM_CORES-1:0] res_valid,
    input logic [              `BPD_NUM_CORES-1:0] res_ready,
    input logic [    `BPD_NUM_CORES*`BPD_JD_W-1:0] res_jd_flat,
    input logic [   `BPD_NUM_CORES*`BPD_RES_W-1:0] res_data_flat,
    input logic                                    post_occ_push,
    input logic [                  `BPD_OCC_W-1:0] post_occ_slot,
    input logic                                    post_info_valid,
    input logic [                  `BPD_OCC_W-1:0] post_info_slot,
    input logic [              `BPD_JOB_CNT_W-1:0] post_info_jobs,
    input logic [             `BPD_PAIR_CNT_W-1:0] post_info_skipped,
    input logic [             `BPD_PAIR_CNT_W-1:0] post_info_merged,
    input logic [                  `BPD_MAL_W-1:0] post_info_reason,
    input logic                                    job_done,
    input logic [                  `BPD_OCC_W-1:0] job_done_slot,
    input logic                                    rec_sent,
    input logic [                  `BPD_OCC_W-1:0] rec_sent_slot,
    input logic [      `BPD_NUM_OCC*`BPD_OS_W-1:0] os_flat,
    input logic                                    abort_valid,
    input logic [                  `BPD_CTX_W-1:0] abort_ctx,
    input logic                                    ev_occ_rec,
    input logic                                    ev_det_rec,
    input logic                                    ev_abort_done,
    input logic                                    m_axis_tvalid,
    input logic                                    m_axis_tready,
    input logic [               `BPD_BEAT_W64-1:0] m_axis_tdata,
    input logic                                    m_axis_tlast,
    // internal state
    input logic                                    take,
    input logic [                  `BPD_OCC_W-1:0] head_slot,
    input logic [                  `BPD_OCC_W-1:0] retire_slot,
    input logic [                  `BPD_JOB_W-1:0] retire_job,
    input logic                                    retire_detected,
    input logic                                    occ_load,
    input logic [                  `BPD_OCC_W-1:0] rec_slot,
    input logic [       `BPD_OCC_W+`BPD_STATUS_W+1:0] pop_side,
    input logic [                    `BPD_NUM_OCC-1:0] listed,
    input logic [        `BPD_NUM_OCC*`BPD_NUM_OCC-1:0] older_reg,
    input logic [                    `BPD_NUM_OCC-1:0] pending,
    input logic                                    retire_valid,
    input logic [                             2:0] ser_left,
    input logic [       `BPD_OCC_W+`BPD_STATUS_W+1:0] ser_side,
    input logic                                    abort_q_reg,
    input logic [                  `BPD_CTX_W-1:0] abort_ctx_q_reg,
    input logic                                    none_found_reg,
    input logic [    $clog2(`BPD_REC_QUEUE_BEATS):0] q_count,
    input logic                                    q_valid,
    input logic [  $clog2(`BPD_REC_QUEUE_BEATS)-1:0] q_rd_ptr,
    input logic [  $clog2(`BPD_REC_QUEUE_BEATS)-1:0] q_wr_ptr,
    input logic [`BPD_BEAT_W64+`BPD_OCC_W+`BPD_STATUS_W+2:0] q_entries [`BPD_REC_QUEUE_BEATS],
    input logic [`BPD_RES_W+34+`BPD_RNTI_W-1:0] rb_entries [2*`BPD_NUM_CORES],
    input logic [              `BPD_NUM_CORES-1:0] rb_rd,
    input logic [              `BPD_NUM_CORES-1:0] rb_wr,
    input logic [                             1:0] rb_count [`BPD_NUM_CORES],
    input logic [                `BPD_NUM_OCC-1:0] info_reg,
    input logic [                `BPD_NUM_OCC-1:0] aborted_reg,
    input logic [              `BPD_JOB_CNT_W-1:0] jobs_reg [`BPD_NUM_OCC],
    input logic [                  `BPD_MAL_W-1:0] reason_reg [`BPD_NUM_OCC],
    input logic [              `BPD_JOB_CNT_W-1:0] decoded_reg [`BPD_NUM_OCC]
);

  localparam int SLOTS = `BPD_NUM_OCC;
  localparam int CORES = `BPD_NUM_CORES;
  localparam int OCC_W = `BPD_OCC_W;
  localparam int JOB_W = `BPD_JOB_W;
  localparam int CNT_W = `BPD_JOB_CNT_W;
  localparam int RES_W = `BPD_RES_W;
  localparam int JD_W = `BPD_JD_W;
  localparam int OS_W = `BPD_OS_W;
  localparam int SIDE_W = 1 + OCC_W + `BPD_STATUS_W + 1;
  localparam int QUEUE = `BPD_REC_QUEUE_BEATS;
  localparam int QPTR_W = $clog2(QUEUE);

  // Checks start at the first reset, because the state before it is random
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT
  logic off;

  assign off = rst_n !== 1'b1 || !reset_seen;

  always @(posedge clk) if (rst_n === 1'b0) reset_seen <= 1'b1;

  function automatic logic [`BPD_CTX_W-1:0] slot_ctx(int s);
    return os_flat[s*OS_W+:`BPD_CTX_W];
  endfunction

  // Slot state of the neighbours, as in the proof
  logic [      SLOTS-1:0] held;
  logic [      SLOTS-1:0] owed;
  logic [      SLOTS-1:0] info;
  logic [      SLOTS-1:0] malformed;
  logic [      SLOTS-1:0] hit;
  logic [      SLOTS-1:0] queued;
  logic [SLOTS*SLOTS-1:0] older;
  logic [      CNT_W-1:0] jobs           [SLOTS];
  logic [`BPD_PAIR_CNT_W-1:0] skipped    [SLOTS];
  logic [`BPD_PAIR_CNT_W-1:0] merged     [SLOTS];
  logic [      CNT_W-1:0] accepted       [SLOTS];
  logic [      CNT_W-1:0] done           [SLOTS];
  logic [      CNT_W-1:0] taken          [SLOTS];
  logic [      CNT_W-1:0] taken_detected [SLOTS];
  logic [      CNT_W-1:0] det_left       [SLOTS];
  logic [`BPD_JOBS_MAX-1:0] seen         [SLOTS];

  // Result fields at the buffer inputs
  logic [CORES-1:0] accept;
  logic [OCC_W-1:0] res_slot      [CORES];
  logic [JOB_W-1:0] res_job       [CORES];
  logic [CORES-1:0] res_cancelled;

  always_comb begin
    for (int c = 0; c < CORES; c++) begin
      accept[c] = res_valid[c] && res_ready[c];
      res_slot[c] = res_jd_flat[c*JD_W+:OCC_W];
      res_job[c] = res_jd_flat[c*JD_W+2+:JOB_W];
      res_cancelled[c] = res_data_flat[c*RES_W+`BPD_RES_CANCELLED];
    end
  end

  // Record stream
  wire                     beat_out = m_axis_tvalid && m_axis_tready;
  wire                     side_occ = pop_side[0];
  wire [        OCC_W-1:0] side_slot = pop_side[OCC_W:1];
  logic [              2:0] beat;
  logic [       SIDE_W-1:0] first_side;
  logic [`BPD_STATUS_W-1:0] status;
  wire                     occ_end = beat_out && m_axis_tlast && side_occ;
  wire                     det_end = beat_out && m_axis_tlast && !side_occ;

  // Abort reach, one cycle after the write
  logic                  abort_q;
  logic [`BPD_CTX_W-1:0] abort_ctx_q;
  logic [     SLOTS-1:0] abort_reach;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      abort_reach[s] = abort_q && slot_ctx(s) == abort_ctx_q
          && (owed[s] || post_occ_push && post_occ_slot == OCC_W'(s));
    end
  end

  logic take_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      owed <= '0;
      info <= '0;
      malformed <= '0;
      hit <= '0;
      queued <= '0;
      older <= '0;
      beat <= '0;
      abort_q <= 1'b0;
      abort_ctx_q <= '0;
      take_q <= 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        jobs[s] <= '0;
        accepted[s] <= '0;
        done[s] <= '0;
        taken[s] <= '0;
        taken_detected[s] <= '0;
        det_left[s] <= '0;
        seen[s] <= '0;
      end
    end else begin
      abort_q <= abort_valid;
      abort_ctx_q <= abort_ctx;
      take_q <= take;

      for (int s = 0; s < SLOTS; s++) begin
        for (int c = 0; c < CORES; c++) begin
          if (accept[c] && res_slot[c] == OCC_W'(s)) begin
            accepted[s] <= accepted[s] + 1'b1;
            if (!res_cancelled[c]) seen[s][res_job[c]] <= 1'b1;
          end
        end
        if (accept[0] && accept[1] && res_slot[0] == OCC_W'(s) && res_slot[1] == OCC_W'(s)) begin
          accepted[s] <= accepted[s] + CNT_W'(2);
        end
        if (job_done && job_done_slot == OCC_W'(s)) done[s] <= done[s] + 1'b1;
        if (take_q && retire_slot == OCC_W'(s)) begin
          taken[s] <= taken[s] + 1'b1;
          if (retire_detected) taken_detected[s] <= taken_detected[s] + 1'b1;
        end
        if (det_end && side_slot == OCC_W'(s)) det_left[s] <= det_left[s] + 1'b1;
        if (occ_load && rec_slot == OCC_W'(s)) queued[s] <= 1'b1;
        if (occ_end && side_slot == OCC_W'(s)) begin
          owed[s] <= 1'b0;
          queued[s] <= 1'b0;
        end
        if (rec_sent && rec_sent_slot == OCC_W'(s)) held[s] <= 1'b0;
        if (post_info_valid && post_info_slot == OCC_W'(s)) begin
          info[s] <= 1'b1;
          jobs[s] <= post_info_jobs;
          skipped[s] <= post_info_skipped;
          merged[s] <= post_info_merged;
          malformed[s] <= post_info_reason != `BPD_MAL_NONE;
        end
        if (abort_reach[s]) hit[s] <= 1'b1;
        if (post_occ_push && post_occ_slot == OCC_W'(s)) begin
          held[s] <= 1'b1;
          owed[s] <= 1'b1;
          info[s] <= 1'b0;
          queued[s] <= 1'b0;
          hit[s] <= abort_reach[s];
          accepted[s] <= '0;
          done[s] <= '0;
          taken[s] <= '0;
          taken_detected[s] <= '0;
          det_left[s] <= '0;
          seen[s] <= '0;
          for (int k = 0; k < SLOTS; k++) begin
            older[s*SLOTS+k] <= 1'b0;
            if (k != s) older[k*SLOTS+s] <= 1'b1;
          end
        end
      end

      if (beat_out) begin
        if (beat == 3'd0) begin
          first_side <= pop_side;
          status <= m_axis_tdata[`BPD_OCC_STATUS];
        end
        beat <= m_axis_tlast ? 3'd0 : beat + 3'd1;
      end
    end
  end

  logic [SLOTS-1:0] older_open;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      older_open[k] = owed[k] && !queued[k] && older[k*SLOTS+int'(head_slot)];
    end
  end

  // Counts of an occasion record's second beat
  wire [CNT_W-1:0] beat1_decoded = m_axis_tdata[70-64:64-64];
  wire [`BPD_PAIR_CNT_W-1:0] beat1_skipped = m_axis_tdata[79-64:71-64];
  wire [`BPD_PAIR_CNT_W-1:0] beat1_merged = m_axis_tdata[88-64:80-64];
  wire [`BPD_DET_CNT_W-1:0] beat1_detections = m_axis_tdata[93-64:89-64];
  wire [CNT_W-1:0] beat1_duplicates = m_axis_tdata[100-64:94-64];
  wire [CNT_W-1:0] beat1_overflow = m_axis_tdata[107-64:101-64];

  // Abort and occasion windows with m_axis_tready high
  logic abort_on;
  logic [6:0] abort_age;
  logic [SLOTS-1:0] abort_set;
  logic [SLOTS-1:0] ready_set;
  logic occ_on;
  logic [OCC_W-1:0] occ_slot;
  logic [6:0] occ_age;
  logic [SLOTS-1:0] occ_start;
  logic hit_idle;

  always_comb begin
    hit_idle = 1'b1;
    for (int s = 0; s < SLOTS; s++) if (hit[s] && done[s] != accepted[s]) hit_idle = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      ready_set[s] = !owed[s] || info[s] && !hit[s] && (malformed[s] || accepted[s] == jobs[s]);
    end
    for (int s = 0; s < SLOTS; s++) begin
      occ_start[s] = owed[s] && info[s] && !malformed[s] && !hit[s] && ready_set[s] && !abort_q
          && hit_idle && !(occ_end && side_slot == OCC_W'(s));
      for (int k = 0; k < SLOTS; k++) begin
        if (older[k*SLOTS+s] && !ready_set[k]) occ_start[s] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_on <= 1'b0;
      occ_on <= 1'b0;
    end else begin
      if (abort_on && abort_age != 7'h7f) abort_age <= abort_age + 1'b1;
      if (abort_on && abort_age == 7'd1) abort_set <= abort_reach;
      for (int s = 0; s < SLOTS; s++) begin
        if (occ_end && side_slot == OCC_W'(s)) abort_set[s] <= 1'b0;
      end
      if (abort_on && (!m_axis_tready || abort_age > 7'd1 && abort_set == '0)) abort_on <= 1'b0;
      // A later abort ends the window, and its own starts
      if (abort_valid) begin
        abort_on <= m_axis_tready;
        abort_age <= 7'd1;
        abort_set <= '0;
      end

      if (occ_on && occ_age != 7'h7f) occ_age <= occ_age + 1'b1;
      if (occ_on && (occ_end && side_slot == occ_slot || !m_axis_tready || abort_valid)) begin
        occ_on <= 1'b0;
      end
      if (!occ_on && m_axis_tready && !abort_valid && |occ_start) begin
        occ_on <= 1'b1;
        occ_age <= 7'd1;
        for (int s = SLOTS - 1; s >= 0; s--) if (occ_start[s]) occ_slot <= OCC_W'(s);
      end
    end
  end

  // Occasion records in the serializer and, by their last beat, in the queue
  logic [SLOTS-1:0] in_ser;
  logic [SLOTS-1:0] in_queue;
  logic [SIDE_W:0] q_entry [QUEUE];
  logic [6:0] last_pos;
  logic queue_once;

  always_comb begin
    in_ser = '0;
    if (ser_left != 3'd0 && ser_side[0]) in_ser[ser_side[OCC_W:1]] = 1'b1;
    in_queue = '0;
    last_pos = '0;
    queue_once = 1'b1;
    for (int i = 0; i < QUEUE; i++) begin
      q_entry[i] = q_entries[QPTR_W'(q_rd_ptr+QPTR_W'(i))][`BPD_BEAT_W64+SIDE_W:`BPD_BEAT_W64];
    end
    for (int i = 0; i < QUEUE; i++) begin
      if (i < int'(q_count) && q_entry[i][1:0] == 2'b11) begin
        if (in_queue[q_entry[i][OCC_W+1:2]]) queue_once = 1'b0;
        in_queue[q_entry[i][OCC_W+1:2]] = 1'b1;
        if (abort_set[q_entry[i][OCC_W+1:2]]) last_pos = 7'(i);
      end
    end
  end

  // Cycles left of the abort window, the measure of the proof
  logic [2:0] pending_count;
  logic [6:0] abort_left;

  always_comb begin
    pending_count = '0;
    for (int s = 0; s < SLOTS; s++) pending_count = pending_count + 3'(pending[s]);
    if (|(abort_set & pending)) begin
      abort_left = 7'(q_count) + 7'(ser_left) + 7'(retire_valid) * 7'd5
          + 7'(pending_count) * 7'd3 + 7'(q_count == '0);
    end else if (|(abort_set & in_ser)) begin
      abort_left = 7'(q_count) + 7'(ser_left) + 7'(q_count == '0);
    end else begin
      abort_left = last_pos;
    end
  end

  logic age_order;

  always_comb begin
    age_order = 1'b1;
    for (int a = 0; a < SLOTS; a++) begin
      if (listed[a] && older_reg[a*SLOTS+a]) age_order = 1'b0;
      for (int b = 0; b < SLOTS; b++) begin
        if (a != b && listed[a] && listed[b]) begin
          if (older_reg[a*SLOTS+b] == older_reg[b*SLOTS+a]) age_order = 1'b0;
          for (int c = 0; c < SLOTS; c++) begin
            if (c != a && c != b && listed[c] && older_reg[a*SLOTS+b] && older_reg[b*SLOTS+c]
                && !older_reg[a*SLOTS+c]) begin
              age_order = 1'b0;
            end
          end
        end
      end
    end
  end

  logic [2:0] none_age;

  always_ff @(posedge clk) begin
    if (!rst_n) none_age <= '0;
    else none_age <= {none_age[1:0], abort_q && abort_reach == '0};
  end

  // verilog_format: off
  // Neighbour rules
  m_push_free: assume property (@(posedge clk) disable iff (off)
      post_occ_push |-> (!held[post_occ_slot] || rec_sent && rec_sent_slot == post_occ_slot)
          && done[post_occ_slot] == accepted[post_occ_slot])
    else $error("%m: slot %0d pushed before its record and results are done", post_occ_slot);

  m_info_once: assume property (@(posedge clk) disable iff (off)
      post_info_valid |-> owed[post_info_slot] && !info[post_info_slot]
          && (post_info_reason == `BPD_MAL_NONE || post_info_jobs == '0
              && post_info_skipped == '0 && post_info_merged == '0))
    else $error("%m: outcome of slot %0d not pushed, repeated or malformed with counts",
        post_info_slot);

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    m_ctx_held: assume property (@(posedge clk) disable iff (off)
        owed[s] |-> $stable(os_flat[s*OS_W+:`BPD_CTX_W]))
      else $error("%m: context of pushed slot %0d changed", s);
  end

  for (genvar c = 0; c < CORES; c++) begin : g_core
    m_res_cancel: assume property (@(posedge clk) disable iff (off)
        res_valid[c] && res_cancelled[c] |-> hit[res_slot[c]] || abort_reach[res_slot[c]]
            || abort_valid && slot_ctx(int'(res_slot[c])) == abort_ctx)
      else $error("%m: core %0d result cancelled, but no abort reached slot %0d", c, res_slot[c]);

    m_res_job: assume property (@(posedge clk) disable iff (off)
        res_valid[c] && !res_cancelled[c] && !hit[res_slot[c]] |->
            held[res_slot[c]] && !seen[res_slot[c]][res_job[c]]
                && (!info[res_slot[c]] || CNT_W'(res_job[c]) < jobs[res_slot[c]]))
      else $error("%m: core %0d result of slot %0d job %0d not expected", c, res_slot[c],
          res_job[c]);
  end

  // Retire order
  a_take_head: assert property (@(posedge clk) disable iff (off)
      take |-> owed[head_slot] && info[head_slot] && !malformed[head_slot] && !hit[head_slot]
          && older_open == '0)
    else $error("%m: result of slot %0d taken ahead of an older occasion or after an abort",
        head_slot);

  a_take_order: assert property (@(posedge clk) disable iff (off)
      take_q |-> retire_job == JOB_W'(taken[retire_slot]) && taken[retire_slot] < jobs[retire_slot])
    else $error("%m: slot %0d job %0d retired, job %0d expected", retire_slot, retire_job,
        taken[retire_slot]);

  a_done_once: assert property (@(posedge clk) disable iff (off)
      job_done |-> done[job_done_slot] < accepted[job_done_slot])
    else $error("%m: job_done of slot %0d without a result", job_done_slot);

  // Records whole and in order
  a_beats_whole: assert property (@(posedge clk) disable iff (off)
      beat_out && beat != 3'd0 |-> pop_side == first_side)
    else $error("%m: record beats interleaved");

  a_beat_type: assert property (@(posedge clk) disable iff (off)
      beat_out && beat == 3'd0 |->
          m_axis_tdata[`BPD_REC_TYPE] == (side_occ ? `BPD_REC_OCCASION : `BPD_REC_DETECTION))
    else $error("%m: record type differs from its side bits");

  a_beat_last: assert property (@(posedge clk) disable iff (off)
      beat_out |-> m_axis_tlast == (beat == (side_occ ? 3'd1 : 3'd3)))
    else $error("%m: tlast on beat %0d", beat);

  a_beat_owed: assert property (@(posedge clk) disable iff (off)
      beat_out |-> owed[side_slot])
    else $error("%m: record of slot %0d after its occasion record", side_slot);

  // One occasion record per occasion, with its counts
  a_occ_status: assert property (@(posedge clk) disable iff (off)
      occ_end |->
          status == `BPD_ST_COMPLETE && info[side_slot] && !malformed[side_slot]
              && taken[side_slot] == jobs[side_slot]
              && beat1_skipped == skipped[side_slot] && beat1_merged == merged[side_slot]
          || status == `BPD_ST_MALFORMED && info[side_slot] && malformed[side_slot]
          || status == `BPD_ST_ABORTED && hit[side_slot])
    else $error("%m: slot %0d occasion record status %0d not its outcome", side_slot, status);

  a_occ_counts: assert property (@(posedge clk) disable iff (off)
      occ_end |->
          (status == `BPD_ST_MALFORMED) ?
              beat1_decoded == '0 && beat1_detections == '0 && beat1_duplicates == '0
                  && beat1_overflow == '0 :
              beat1_decoded == taken[side_slot]
                  && CNT_W'(beat1_detections) == det_left[side_slot]
                  && CNT_W'(beat1_detections) + beat1_duplicates + beat1_overflow
                      == taken_detected[side_slot])
    else $error("%m: slot %0d occasion record counts differ from its retired jobs", side_slot);

  a_events: assert property (@(posedge clk) disable iff (off)
      rec_sent == $past(occ_end) && ev_occ_rec == $past(occ_end) && ev_det_rec == $past(det_end))
    else $error("%m: record events not one cycle after the last beat");

  a_rec_sent: assert property (@(posedge clk) disable iff (off)
      rec_sent |-> rec_sent_slot == $past(side_slot) && held[rec_sent_slot] && !owed[rec_sent_slot])
    else $error("%m: rec_sent of slot %0d, not the record that left", rec_sent_slot);

  // Progress
  a_abort_bound: assert property (@(posedge clk) disable iff (off)
      abort_on && abort_age > 7'(ABORT_LIMIT) |-> abort_set == '0)
    else $error("%m: ABORTED records of slots %b later than %0d cycles", abort_set, ABORT_LIMIT);

  a_abort_none: assert property (@(posedge clk) disable iff (off)
      none_age[1] |-> ev_abort_done)
    else $error("%m: abort that reached nothing gave no ev_abort_done");

  // Result buffers and slot registers, invariants of the occasion proof
  logic [SLOTS-1:0] hit_near;
  logic buffers_ok;
  logic slots_ok;

  logic [OCC_W-1:0] slot_a;
  logic [OCC_W-1:0] slot_b;
  logic [JOB_W-1:0] job_a;
  logic [JOB_W-1:0] job_b;
  logic [CORES-1:0] head_at;

  always_comb begin
    slot_a = '0;
    slot_b = '0;
    job_a = '0;
    job_b = '0;
    hit_near = hit | abort_reach;
    buffers_ok = 1'b1;
    for (int c = 0; c < CORES; c++) begin
      if (rb_count[c] > 2'd2 || rb_wr[c] != (rb_rd[c] ^ rb_count[c][0])) buffers_ok = 1'b0;
      for (int i = 0; i < 2; i++) begin
        head_at = (i == 0) ? rb_rd : ~rb_rd;
        slot_a = rb_entries[c*2+int'(head_at[c])][RES_W+:OCC_W];
        job_a = rb_entries[c*2+int'(head_at[c])][RES_W+2+:JOB_W];
        if (i < int'(rb_count[c]) && !hit_near[slot_a]) begin
          if (!listed[slot_a] || rb_entries[c*2+int'(head_at[c])][`BPD_RES_CANCELLED]
              || CNT_W'(job_a) < decoded_reg[slot_a] || info[slot_a] && CNT_W'(job_a) >= jobs[slot_a]) begin
            buffers_ok = 1'b0;
          end
          if (i == 0 && rb_count[c] == 2'd2) begin
            slot_b = rb_entries[c*2+int'(!rb_rd[c])][RES_W+:OCC_W];
            job_b = rb_entries[c*2+int'(!rb_rd[c])][RES_W+2+:JOB_W];
            if (!hit_near[slot_b] && (slot_a == slot_b ? job_a >= job_b : !older[int'(slot_a)*SLOTS+int'(slot_b)])) begin
              buffers_ok = 1'b0;
            end
          end
        end
      end
    end
    slots_ok = pending == (listed & aborted_reg) && (aborted_reg & ~hit) == '0
        && (listed & hit & ~aborted_reg) == '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (listed[s]) begin
        if (info_reg[s] != info[s] || !info[s] && decoded_reg[s] != '0) slots_ok = 1'b0;
        if (info[s] && (jobs_reg[s] != jobs[s] || (reason_reg[s] != `BPD_MAL_NONE) != malformed[s])) begin
          slots_ok = 1'b0;
        end
      end
      if (owed[s] && !listed[s] && !hit[s] && !info[s]) slots_ok = 1'b0;
      for (int k = 0; k < SLOTS; k++) begin
        if (s != k && listed[s] && listed[k] && older_reg[s*SLOTS+k] != older[s*SLOTS+k]) slots_ok = 1'b0;
      end
    end
  end

  a_buffers: assert property (@(posedge clk) disable iff (off) buffers_ok)
    else $error("%m: result buffer holds a result out of job order or of no open occasion");

  a_slot_regs: assert property (@(posedge clk) disable iff (off) slots_ok)
    else $error("%m: occasion list registers differ from the occasions pushed");

  // Invariants of the abort proof
  a_queue_state: assert property (@(posedge clk) disable iff (off)
      q_count <= (QPTR_W + 1)'(QUEUE) && q_valid == (q_count != '0)
          && QPTR_W'(q_wr_ptr - q_rd_ptr) == q_count[QPTR_W-1:0])
    else $error("%m: record queue count, valid and pointers disagree");

  a_ser_state: assert property (@(posedge clk) disable iff (off)
      ser_left <= 3'd4 && (!ser_side[0] || ser_left <= 3'd2))
    else $error("%m: serializer holds %0d beats", ser_left);

  a_abort_regs: assert property (@(posedge clk) disable iff (off)
      abort_q == abort_q_reg && abort_ctx_q == abort_ctx_q_reg && (!none_age[0] || none_found_reg))
    else $error("%m: abort registers differ from the write");

  a_age_order: assert property (@(posedge clk) disable iff (off) age_order)
    else $error("%m: age matrix does not order the listed slots");

  a_record_place: assert property (@(posedge clk) disable iff (off)
      (pending & ~listed) == '0 && (listed & ~owed) == '0 && (listed & (in_ser | in_queue)) == '0
          && (in_ser & in_queue) == '0 && ((in_ser | in_queue) & ~owed) == '0
          && (owed & ~(listed | in_ser | in_queue)) == '0 && (owed & ~held) == '0 && queue_once)
    else $error("%m: an occasion is neither listed, built nor queued, or in two places");

  a_abort_measure: assert property (@(posedge clk) disable iff (off)
      abort_on && abort_age > 7'd1 |-> (abort_set & ~(pending | in_ser | in_queue)) == '0
          && (abort_set == '0 || abort_age + abort_left <= 7'(ABORT_LIMIT)))
    else $error("%m: abort window at %0d cycles with %0d more to go", abort_age, abort_left);

  a_occasion_bound: assert property (@(posedge clk) disable iff (off)
      occ_on |-> occ_age <= 7'(OCCASION_LIMIT))
    else $error("%m: occasion record of slot %0d later than %0d cycles", occ_slot,
        OCCASION_LIMIT);
  // verilog_format: on

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind bpd_post bpd_post_formal_chk u_formal_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .res_valid        (res_valid),
    .res_ready        (res_ready),
    .res_jd_flat      (res_jd_flat),
    .res_data_flat    (res_data_flat),
    .post_occ_push    (post_occ_push),
    .post_occ_slot    (post_occ_slot),
    .post_info_valid  (post_info_valid),
    .post_info_slot   (post_info_slot),
    .post_info_jobs   (post_info_jobs),
    .post_info_skipped(post_info_skipped),
    .post_info_merged (post_info_merged),
    .post_info_reason (post_info_reason),
    .job_done         (job_done),
    .job_done_slot    (job_done_slot),
    .rec_sent         (rec_sent),
    .rec_sent_slot    (rec_sent_slot),
    .os_flat          (os_flat),
    .abort_valid      (abort_valid),
    .abort_ctx        (abort_ctx),
    .ev_occ_rec       (ev_occ_rec),
    .ev_det_rec       (ev_det_rec),
    .ev_abort_done    (ev_abort_done),
    .m_axis_tvalid    (m_axis_tvalid),
    .m_axis_tready    (m_axis_tready),
    .m_axis_tdata     (m_axis_tdata),
    .m_axis_tlast     (m_axis_tlast),
    .take             (take),
    .head_slot        (head_slot),
    .retire_slot      (retire_slot_reg),
    .retire_job       (retire_entry_reg[`BPD_RES_W+2+:`BPD_JOB_W]),
    .retire_detected  (retire_entry_reg[`BPD_RES_DETECTED]),
    .occ_load         (occ_load),
    .rec_slot         (rec_slot),
    .pop_side         (pop_side),
    .listed           (listed_reg),
    .older_reg        (older_reg),
    .pending          (abort_pend_reg),
    .retire_valid     (retire_valid_reg),
    .ser_left         (ser_left_reg),
    .ser_side         (ser_side_reg),
    .abort_q_reg      (abort_q_reg),
    .abort_ctx_q_reg  (abort_ctx_q_reg),
    .none_found_reg   (none_found_reg),
    .q_count          (u_recq.count_reg),
    .q_valid          (u_recq.valid_reg),
    .q_rd_ptr         (u_recq.rd_ptr_reg),
    .q_wr_ptr         (u_recq.wr_ptr_reg),
    .q_entries        (u_recq.entry_reg),
    .rb_entries       (rb_entry_reg),
    .rb_rd            (rb_rd_reg),
    .rb_wr            (rb_wr_reg),
    .rb_count         (rb_count_reg),
    .info_reg         (info_reg),
    .aborted_reg      (aborted_reg),
    .jobs_reg         (jobs_reg),
    .reason_reg       (reason_reg),
    .decoded_reg      (decoded_reg)
);
