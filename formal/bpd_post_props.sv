// Formal wrapper of bpd_post with bpd_seq and the cores as free responders

`include "bpd_defs.vh"

// Small sizes: an 8-bit payload, four remembered detections and a record
// queue of one detection record. The wrapper is read first, with the RTL in
// one unit, so the RTL sees these values.
`ifdef FORMAL
`undef BPD_A_MAX
`define BPD_A_MAX 8
`undef BPD_RES_PAYLOAD
`define BPD_RES_PAYLOAD 22:15
`undef BPD_RES_CANCELLED
`define BPD_RES_CANCELLED 23
`undef BPD_RES_W
`define BPD_RES_W 24
`undef BPD_DET_MAX
`define BPD_DET_MAX 4
`ifndef QUEUE_BEATS
`define QUEUE_BEATS 4
`endif
`undef BPD_REC_QUEUE_BEATS
`define BPD_REC_QUEUE_BEATS `QUEUE_BEATS
`endif

module bpd_post_props (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [              `BPD_NUM_CORES-1:0] res_valid,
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
    input logic [`BPD_NUM_OCC*`BPD_PAIR_CNT_W-1:0] live_skipped_flat,
    input logic [`BPD_NUM_OCC*`BPD_PAIR_CNT_W-1:0] live_merged_flat,
    input logic [      `BPD_NUM_OCC*`BPD_OS_W-1:0] os_flat,
    input logic                                    abort_valid,
    input logic [                  `BPD_CTX_W-1:0] abort_ctx,
    input logic                                    m_axis_tready,
    // responder choices
    input logic                                    issue,
    input logic                                    issue_core,
    input logic                                    track,
    input logic [                  `BPD_OCC_W-1:0] track_slot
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
`ifdef JOBS_MAX
  localparam int JOBS_MAX = `JOBS_MAX;
`else
  localparam int JOBS_MAX = 2;
`endif

  logic [      CORES-1:0] res_ready;
  logic                   job_done;
  logic [      OCC_W-1:0] job_done_slot;
  logic                   rec_sent;
  logic [      OCC_W-1:0] rec_sent_slot;
  logic                   ev_occ_rec;
  logic [`BPD_STATUS_W-1:0] ev_occ_status;
  logic [           43:0] ev_occ_counts;
  logic                   ev_det_rec;
  logic                   ev_abort_done;
  logic                   m_axis_tvalid;
  logic [`BPD_BEAT_W64-1:0] m_axis_tdata;
  logic                   m_axis_tlast;

  bpd_post u_dut (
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
      .live_skipped_flat(live_skipped_flat),
      .live_merged_flat (live_merged_flat),
      .job_done         (job_done),
      .job_done_slot    (job_done_slot),
      .rec_sent         (rec_sent),
      .rec_sent_slot    (rec_sent_slot),
      .os_flat          (os_flat),
      .abort_valid      (abort_valid),
      .abort_ctx        (abort_ctx),
      .ev_occ_rec       (ev_occ_rec),
      .ev_occ_status    (ev_occ_status),
      .ev_occ_counts    (ev_occ_counts),
      .ev_det_rec       (ev_det_rec),
      .ev_abort_done    (ev_abort_done),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tlast     (m_axis_tlast)
  );

  // Reset in the first cycle only
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == started);

  // Slot state of the neighbours
  // held: pushed, rec_sent not yet seen. owed: pushed, its occasion record
  // has not left m_axis. hit: an abort reached it, so its jobs may come back
  // cancelled. queued: its occasion record has been built.
  logic [SLOTS-1:0] held;
  logic [SLOTS-1:0] owed;
  logic [SLOTS-1:0] info;
  logic [SLOTS-1:0] malformed;
  logic [SLOTS-1:0] hit;
  logic [SLOTS-1:0] queued;
  logic [SLOTS*SLOTS-1:0] older;
  logic [CNT_W-1:0] jobs [SLOTS];
  logic [`BPD_PAIR_CNT_W-1:0] skipped [SLOTS];
  logic [`BPD_PAIR_CNT_W-1:0] merged [SLOTS];
  logic [CNT_W-1:0] issued [SLOTS];
  logic [CNT_W-1:0] accepted [SLOTS];
  logic [CNT_W-1:0] done [SLOTS];
  logic [CNT_W-1:0] taken [SLOTS];
  logic [CNT_W-1:0] taken_detected [SLOTS];
  logic [CNT_W-1:0] det_left [SLOTS];

  function automatic logic [`BPD_CTX_W-1:0] slot_ctx(int s);
    return os_flat[s*OS_W+:`BPD_CTX_W];
  endfunction

  // Jobs in each core, oldest in entry 0: slot and job number
  logic [OCC_W+JOB_W-1:0] core_q [CORES][2];
  logic [1:0] core_count [CORES];

  // Result fields at the buffer inputs
  logic [CORES-1:0] accept;
  logic [OCC_W-1:0] res_slot [CORES];
  logic [JOB_W-1:0] res_job [CORES];
  logic [CORES-1:0] res_cancelled;
  logic [CORES-1:0] res_detected;

  always @(*) begin
    for (int c = 0; c < CORES; c++) begin
      accept[c] = res_valid[c] && res_ready[c];
      res_slot[c] = res_jd_flat[c*JD_W+:OCC_W];
      res_job[c] = res_jd_flat[c*JD_W+2+:JOB_W];
      res_cancelled[c] = res_data_flat[c*RES_W+`BPD_RES_CANCELLED];
      res_detected[c] = res_data_flat[c*RES_W+`BPD_RES_DETECTED];
    end
  end

  // Next job to issue: the oldest well-formed slot, not aborted, whose
  // outcome has gone to bpd_post and that has jobs left
  logic [SLOTS-1:0] can_issue;
  logic [SLOTS-1:0] issue_first;
  logic [OCC_W-1:0] issue_slot;
  logic issue_any;

  always @(*) begin
    for (int s = 0; s < SLOTS; s++) begin
      can_issue[s] = owed[s] && info[s] && !malformed[s] && !hit[s] && issued[s] < jobs[s];
    end
    issue_first = can_issue;
    for (int s = 0; s < SLOTS; s++) begin
      for (int k = 0; k < SLOTS; k++) begin
        if (can_issue[k] && older[k*SLOTS+s]) issue_first[s] = 1'b0;
      end
    end
    issue_slot = '0;
    for (int s = 0; s < SLOTS; s++) if (issue_first[s]) issue_slot = OCC_W'(s);
    issue_any = |can_issue;
  end

  wire issue_go = issue && issue_any && core_count[issue_core] != 2'd2;

  // Record stream as it leaves, with the side bits of its beats
  wire beat_out = m_axis_tvalid && m_axis_tready;
  wire [SIDE_W-1:0] side = u_dut.pop_side;
  wire side_occ = side[0];
  wire [OCC_W-1:0] side_slot = side[OCC_W:1];
  logic [2:0] beat;
  logic [SIDE_W-1:0] first_side;
  logic [`BPD_STATUS_W-1:0] status;
  wire occ_end = beat_out && m_axis_tlast && side_occ;
  wire det_end = beat_out && m_axis_tlast && !side_occ;

  // Abort reach, one cycle after the write
  logic abort_q;
  logic [`BPD_CTX_W-1:0] abort_ctx_q;
  logic [SLOTS-1:0] abort_reach;

  always @(*) begin
    for (int s = 0; s < SLOTS; s++) begin
      abort_reach[s] = abort_q && slot_ctx(s) == abort_ctx_q
          && (owed[s] || post_occ_push && post_occ_slot == OCC_W'(s));
    end
  end

  // Taken result, seen in the retire register a cycle after the take
  logic take_q;
  wire [OCC_W-1:0] take_slot = u_dut.retire_slot_reg;
  wire [JOB_W-1:0] take_job = u_dut.retire_entry_reg[RES_W+2+:JOB_W];
  wire take_detected = u_dut.retire_entry_reg[`BPD_RES_DETECTED];

  always @(posedge clk) begin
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
      take_q <= 1'b0;
      for (int c = 0; c < CORES; c++) core_count[c] <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        jobs[s] <= '0;
        issued[s] <= '0;
        accepted[s] <= '0;
        done[s] <= '0;
        taken[s] <= '0;
        taken_detected[s] <= '0;
        det_left[s] <= '0;
      end
    end else begin
      abort_q <= abort_valid;
      abort_ctx_q <= abort_ctx;
      take_q <= u_dut.take;

      // Cores
      for (int c = 0; c < CORES; c++) begin
        if (accept[c]) core_q[c][0] <= core_q[c][1];
        if (issue_go && issue_core == 1'(c)) begin
          core_q[c][core_count[c]-2'(accept[c])] <= {issue_slot, JOB_W'(issued[issue_slot])};
        end
        core_count[c] <= core_count[c] + 2'(issue_go && issue_core == 1'(c)) - 2'(accept[c]);
      end

      for (int s = 0; s < SLOTS; s++) begin
        if (issue_go && issue_slot == OCC_W'(s)) issued[s] <= issued[s] + 1'b1;
        for (int c = 0; c < CORES; c++) begin
          if (accept[c] && res_slot[c] == OCC_W'(s)) accepted[s] <= accepted[s] + 1'b1;
        end
        if (accept[0] && accept[1] && res_slot[0] == OCC_W'(s) && res_slot[1] == OCC_W'(s)) begin
          accepted[s] <= accepted[s] + 2'd2;
        end
        if (job_done && job_done_slot == OCC_W'(s)) done[s] <= done[s] + 1'b1;
        if (take_q && take_slot == OCC_W'(s)) begin
          taken[s] <= taken[s] + 1'b1;
          if (take_detected) taken_detected[s] <= taken_detected[s] + 1'b1;
        end
        if (det_end && side_slot == OCC_W'(s)) det_left[s] <= det_left[s] + 1'b1;
        if (u_dut.occ_load && u_dut.rec_slot == OCC_W'(s)) queued[s] <= 1'b1;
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
          issued[s] <= '0;
          accepted[s] <= '0;
          done[s] <= '0;
          taken[s] <= '0;
          taken_detected[s] <= '0;
          det_left[s] <= '0;
          for (int k = 0; k < SLOTS; k++) begin
            older[s*SLOTS+k] <= 1'b0;
            if (k != s) older[k*SLOTS+s] <= 1'b1;
          end
        end
      end

      // Framing
      if (beat_out) begin
        if (beat == 3'd0) begin
          first_side <= side;
          status <= m_axis_tdata[`BPD_OCC_STATUS];
        end
        beat <= m_axis_tlast ? 3'd0 : beat + 3'd1;
      end
    end
  end

  // Neighbour rules
  logic [SLOTS-1:0] in_core;
  logic [CORES-1:0] past_hold;
  logic [JD_W-1:0] past_jd [CORES];
  logic [RES_W-1:0] past_data [CORES];
  logic [`BPD_CTX_W-1:0] past_ctx [SLOTS];

  always @(*) begin
    in_core = '0;
    for (int c = 0; c < CORES; c++) begin
      for (int i = 0; i < 2; i++) begin
        if (i < core_count[c]) in_core[core_q[c][i][OCC_W+JOB_W-1:JOB_W]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (int c = 0; c < CORES; c++) begin
      past_hold[c] <= rst_n && res_valid[c] && !res_ready[c];
      past_jd[c]   <= res_jd_flat[c*JD_W+:JD_W];
      past_data[c] <= res_data_flat[c*RES_W+:RES_W];
    end
    for (int s = 0; s < SLOTS; s++) past_ctx[s] <= slot_ctx(s);
  end

  always @(*) begin
    if (started) begin
      // A slot comes back once its record is sent and none of its jobs is out
      if (post_occ_push) begin
        assume (!held[post_occ_slot] && !in_core[post_occ_slot]);
        assume (done[post_occ_slot] == accepted[post_occ_slot]);
      end
      // One outcome per occasion, after its push. A malformed one has no job.
      if (post_info_valid) begin
        assume (owed[post_info_slot] && !info[post_info_slot]);
        assume (post_info_jobs <= CNT_W'(JOBS_MAX));
        if (post_info_reason != `BPD_MAL_NONE) begin
          assume (post_info_jobs == '0 && post_info_skipped == '0 && post_info_merged == '0);
        end
      end
      // A slot's context holds while the slot is pushed
      for (int s = 0; s < SLOTS; s++) begin
        if (held[s] || owed[s]) assume (slot_ctx(s) == past_ctx[s]);
      end
      // Each core returns its jobs in issue order and holds a result until
      // res_ready. Only a job of an occasion that an abort has reached comes
      // back cancelled, from the cycle of the write on.
      for (int c = 0; c < CORES; c++) begin
        if (res_valid[c]) begin
          assume (core_count[c] != 2'd0);
          assume ({res_slot[c], res_job[c]} == core_q[c][0]);
          if (res_cancelled[c]) begin
            assume (hit[res_slot[c]] || abort_reach[res_slot[c]]
                || abort_valid && slot_ctx(res_slot[c]) == abort_ctx);
          end
        end
        if (past_hold[c]) begin
          assume (res_valid[c]);
          assume (res_jd_flat[c*JD_W+:JD_W] == past_jd[c]);
          assume (res_data_flat[c*RES_W+:RES_W] == past_data[c]);
        end
      end
    end
  end

`ifdef CHECK_RECORDS
  // Retire order, records and counts
  logic [SLOTS-1:0] older_open;
  logic [CNT_W-1:0] beat1_decoded;
  logic [`BPD_DET_CNT_W-1:0] beat1_detections;
  logic [CNT_W-1:0] beat1_duplicates;
  logic [CNT_W-1:0] beat1_overflow;
  logic [`BPD_PAIR_CNT_W-1:0] beat1_skipped;
  logic [`BPD_PAIR_CNT_W-1:0] beat1_merged;
  logic past_occ_end;
  logic past_det_end;
  logic [OCC_W-1:0] past_slot;

  always @(*) begin
    older_open = '0;
    for (int k = 0; k < SLOTS; k++) begin
      older_open[k] = owed[k] && !queued[k] && older[k*SLOTS+u_dut.head_slot];
    end
  end

  assign beat1_decoded    = m_axis_tdata[70-64:64-64];
  assign beat1_skipped    = m_axis_tdata[79-64:71-64];
  assign beat1_merged     = m_axis_tdata[88-64:80-64];
  assign beat1_detections = m_axis_tdata[93-64:89-64];
  assign beat1_duplicates = m_axis_tdata[100-64:94-64];
  assign beat1_overflow   = m_axis_tdata[107-64:101-64];

  always @(posedge clk) begin
    past_occ_end <= rst_n && occ_end;
    past_det_end <= rst_n && det_end;
    past_slot <= side_slot;
  end

  always @(*) begin
    if (started) begin
      // Results retire in job order, each once, only for the oldest occasion
      // without a record and never after an abort reached it
      if (u_dut.take) begin
        assert (owed[u_dut.head_slot] && info[u_dut.head_slot] && !malformed[u_dut.head_slot]);
        assert (!hit[u_dut.head_slot]);
        assert (older_open == '0);
      end
      if (take_q) begin
        assert (take_job == JOB_W'(taken[take_slot]));
        assert (taken[take_slot] < jobs[take_slot]);
      end
      // A result leaves its buffer once, with one job_done
      for (int s = 0; s < SLOTS; s++) assert (done[s] <= accepted[s]);
      // Records are whole, one at a time
      if (beat_out) begin
        if (beat != 3'd0) assert (side == first_side);
        if (beat == 3'd0) begin
          assert (m_axis_tdata[`BPD_REC_TYPE] == (side_occ ? `BPD_REC_OCCASION : `BPD_REC_DETECTION));
        end
        assert (m_axis_tlast == (beat == (side_occ ? 3'd1 : 3'd3)));
        // A detection record leaves ahead of its occasion record
        assert (owed[side_slot]);
      end
      // Exactly one occasion record per occasion, with its counts
      if (occ_end) begin
        assert (owed[side_slot]);
        case (status)
          `BPD_ST_COMPLETE: begin
            assert (info[side_slot] && !malformed[side_slot]);
            assert (taken[side_slot] == jobs[side_slot]);
            assert (beat1_skipped == skipped[side_slot] && beat1_merged == merged[side_slot]);
          end
          `BPD_ST_MALFORMED: assert (info[side_slot] && malformed[side_slot]);
          `BPD_ST_ABORTED: assert (hit[side_slot]);
          default: assert (1'b0);
        endcase
        if (status == `BPD_ST_MALFORMED) begin
          assert (beat1_decoded == '0 && beat1_detections == '0);
          assert (beat1_duplicates == '0 && beat1_overflow == '0);
        end else begin
          assert (beat1_decoded == taken[side_slot]);
          assert (CNT_W'(beat1_detections) == det_left[side_slot]);
          assert (CNT_W'(beat1_detections) + beat1_duplicates + beat1_overflow
              == taken_detected[side_slot]);
        end
      end
      // Events one cycle after the last beat
      assert (rec_sent == past_occ_end && ev_occ_rec == past_occ_end);
      assert (ev_det_rec == past_det_end);
      if (rec_sent) assert (rec_sent_slot == past_slot && held[rec_sent_slot] && !owed[rec_sent_slot]);
    end
  end
`endif

`ifdef CHECK_ABORT
  // An abort's records leave within ABORT_LIMIT cycles of the write, and an
  // abort that reaches no occasion raises ev_abort_done three cycles after it
  logic track_on;
  logic [6:0] track_age;
  logic [SLOTS-1:0] track_set;
  logic [2:0] none_age;

  always @(*) assume (m_axis_tready);

  always @(posedge clk) begin
    if (!rst_n) begin
      track_on <= 1'b0;
      track_age <= '0;
      track_set <= '0;
      none_age <= '0;
    end else begin
      if (track_on && track_age != 7'h7f) track_age <= track_age + 1'b1;
      if (track_on && track_age == 7'd1) track_set <= abort_reach;
      for (int s = 0; s < SLOTS; s++) begin
        if (occ_end && side_slot == OCC_W'(s)) track_set[s] <= 1'b0;
      end
      if (abort_valid && track && !track_on) begin
        track_on <= 1'b1;
        track_age <= 7'd1;
        track_set <= '0;
      end
      none_age <= {none_age[1:0], abort_q && abort_reach == '0};
    end
  end

  always @(*) begin
    if (started && rst_n) begin
      if (track_on && track_age > 7'(`ABORT_LIMIT)) assert (track_set == '0);
      if (none_age[1]) assert (ev_abort_done);
    end
  end
`endif

`ifdef CHECK_OCCASION
  // With no abort, a well-formed occasion's record leaves within
  // OCCASION_LIMIT cycles of the first cycle in which every result of it and
  // of every older occasion has been handed to bpd_post
  logic [SLOTS-1:0] ready_set;
  logic track_on;
  logic [OCC_W-1:0] track_occ;
  logic [6:0] track_age;

  always @(*) begin
    assume (m_axis_tready && !abort_valid);
    for (int s = 0; s < SLOTS; s++) begin
      ready_set[s] = !owed[s] || info[s] && (malformed[s] || accepted[s] == jobs[s]);
    end
  end

  logic track_start;

  always @(*) begin
    track_start = track && !track_on && owed[track_slot] && info[track_slot]
        && !malformed[track_slot] && ready_set[track_slot];
    for (int k = 0; k < SLOTS; k++) begin
      if (older[k*SLOTS+track_slot] && !ready_set[k]) track_start = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      track_on <= 1'b0;
      track_age <= '0;
    end else begin
      if (track_on && track_age != 7'h7f) track_age <= track_age + 1'b1;
      if (track_on && occ_end && side_slot == track_occ) track_on <= 1'b0;
      if (track_start) begin
        track_on <= 1'b1;
        track_occ <= track_slot;
        track_age <= 7'd1;
      end
    end
  end

  always @(*) begin
    if (started && rst_n && track_on) assert (track_age <= 7'(`OCCASION_LIMIT));
  end
`endif

endmodule
