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

  always @(*) begin
    for (int c = 0; c < CORES; c++) begin
      accept[c] = res_valid[c] && res_ready[c];
      res_slot[c] = res_jd_flat[c*JD_W+:OCC_W];
      res_job[c] = res_jd_flat[c*JD_W+2+:JOB_W];
      res_cancelled[c] = res_data_flat[c*RES_W+`BPD_RES_CANCELLED];
    end
  end

  // Next job to issue: bpd_seq feeds the oldest occasion that is not aborted
  // and still has jobs to issue, and waits until its outcome has gone to
  // bpd_post
  logic [SLOTS-1:0] unissued;
  logic [SLOTS-1:0] issue_first;
  logic [OCC_W-1:0] issue_slot;
  logic issue_any;

  always @(*) begin
    for (int s = 0; s < SLOTS; s++) begin
      unissued[s] = owed[s] && !hit[s] && !(info[s] && (malformed[s] || issued[s] == jobs[s]));
    end
    issue_first = unissued;
    for (int s = 0; s < SLOTS; s++) begin
      for (int k = 0; k < SLOTS; k++) begin
        if (unissued[k] && older[k*SLOTS+s]) issue_first[s] = 1'b0;
      end
    end
    issue_slot = '0;
    for (int s = 0; s < SLOTS; s++) if (issue_first[s]) issue_slot = OCC_W'(s);
    issue_any = |unissued && info[issue_slot];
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
      abort_ctx_q <= '0;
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
        assume (!held[post_occ_slot] || rec_sent && rec_sent_slot == post_occ_slot);
        assume (!in_core[post_occ_slot]);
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

`ifdef COVER_RECORDS
  // Events that the bounded records task must reach
  logic [CNT_W-1:0] cover_decoded;
  logic [`BPD_DET_CNT_W-1:0] cover_detections;
  logic [CNT_W-1:0] cover_duplicates;

  assign cover_decoded    = m_axis_tdata[70-64:64-64];
  assign cover_detections = m_axis_tdata[93-64:89-64];
  assign cover_duplicates = m_axis_tdata[100-64:94-64];

  always @(*) begin
    if (started && rst_n) begin
      cover (occ_end && status == `BPD_ST_COMPLETE && cover_decoded == 7'd2 && cover_detections != '0);
      cover (occ_end && status == `BPD_ST_COMPLETE && cover_detections != '0);
      cover (occ_end && det_left[side_slot] != '0);
      cover (occ_end && status == `BPD_ST_ABORTED && cover_decoded != '0);
      cover (occ_end && status == `BPD_ST_MALFORMED);
      cover (occ_end && cover_duplicates != '0);
      cover (take_q && u_dut.retire_entry_reg[RES_W+2+:JOB_W] == 6'd1 && core_count[0] == 2'd0
          && core_count[1] == 2'd0 && accepted[take_slot] == 7'd2 && jobs[take_slot] == 7'd2);
    end
  end
`endif

`ifdef CHECK_ABORT
`define CHECK_PLACES
`endif
`ifdef CHECK_OCCASION
`define CHECK_PLACES
`endif

`ifdef CHECK_PLACES
  // Where each occasion record is: listed, built and waiting in the
  // serializer, or its last beat in the queue. The progress tasks prove
  // these by induction with their bounds.
  localparam int QUEUE = `BPD_REC_QUEUE_BEATS;
  localparam int QPTR_W = $clog2(QUEUE);

  wire [2:0] ser_left = u_dut.ser_left_reg;
  wire [SIDE_W-1:0] ser_side = u_dut.ser_side_reg;
  wire [QPTR_W:0] q_count = u_dut.u_recq.count_reg;
  wire [SLOTS-1:0] listed = u_dut.listed_reg;
  wire [SLOTS-1:0] pending = u_dut.abort_pend_reg;
  logic [SLOTS-1:0] watch;
  logic [SLOTS-1:0] in_ser;
  logic [SLOTS-1:0] in_queue;
  logic [SIDE_W:0] q_entry [QUEUE];
  logic [6:0] last_pos;
  logic [2:0] pending_count;
  logic [2:0] none_age;

  always @(*) begin
    in_ser = '0;
    if (ser_left != 3'd0 && ser_side[0]) in_ser[ser_side[OCC_W:1]] = 1'b1;
    in_queue = '0;
    last_pos = '0;
    for (int i = 0; i < QUEUE; i++) begin
      q_entry[i] = u_dut.u_recq.entry_reg[QPTR_W'(u_dut.u_recq.rd_ptr_reg+QPTR_W'(i))]
          [`BPD_BEAT_W64+SIDE_W:`BPD_BEAT_W64];
      if (i < q_count && q_entry[i][1:0] == 2'b11) begin
        in_queue[q_entry[i][OCC_W+1:2]] = 1'b1;
        if (watch[q_entry[i][OCC_W+1:2]]) last_pos = 7'(i);
      end
    end
    pending_count = '0;
    for (int s = 0; s < SLOTS; s++) pending_count = pending_count + 3'(pending[s]);
  end

  always @(posedge clk) begin
    if (!rst_n) none_age <= '0;
    else none_age <= {none_age[1:0], abort_q && abort_reach == '0};
  end

  always @(*) begin
    if (started && rst_n) begin
      // An abort that reaches no occasion raises ev_abort_done three cycles
      // after the write
      if (none_age[1]) assert (ev_abort_done);
      if (none_age[0]) assert (u_dut.none_found_reg);
      assert (abort_q == u_dut.abort_q_reg && abort_ctx_q == u_dut.abort_ctx_q_reg);

      // Queue and serializer
      assert (q_count <= (QPTR_W + 1)'(QUEUE));
      assert (u_dut.u_recq.valid_reg == (q_count != '0));
      assert (QPTR_W'(u_dut.u_recq.wr_ptr_reg - u_dut.u_recq.rd_ptr_reg) == q_count[QPTR_W-1:0]);
      assert (ser_left <= 3'd4);
      if (ser_left != 3'd0 && ser_side[0]) assert (ser_left <= 3'd2);

      // Each pushed occasion's record is in exactly one place
      assert ((pending & ~listed) == '0);
      assert ((listed & ~owed) == '0);
      assert ((listed & (in_ser | in_queue)) == '0);
      assert ((in_ser & in_queue) == '0);
      assert (((in_ser | in_queue) & ~owed) == '0);
      assert ((owed & ~(listed | in_ser | in_queue)) == '0);
      assert ((owed & ~held) == '0);
      if (rec_sent) assert (held[rec_sent_slot] && !owed[rec_sent_slot]);
      for (int i = 0; i < QUEUE; i++) begin
        for (int j = 0; j < QUEUE; j++) begin
          if (i < j && j < q_count && q_entry[i][1:0] == 2'b11 && q_entry[j][1:0] == 2'b11) begin
            assert (q_entry[i][OCC_W+1:2] != q_entry[j][OCC_W+1:2]);
          end
        end
      end

      // The age matrix orders the listed slots
      for (int a = 0; a < SLOTS; a++) begin
        if (listed[a]) assert (!u_dut.older_reg[a*SLOTS+a]);
        for (int b = 0; b < SLOTS; b++) begin
          if (a != b && listed[a] && listed[b]) begin
            assert (u_dut.older_reg[a*SLOTS+b] != u_dut.older_reg[b*SLOTS+a]);
            for (int c = 0; c < SLOTS; c++) begin
              if (c != a && c != b && listed[c] && u_dut.older_reg[a*SLOTS+b]
                  && u_dut.older_reg[b*SLOTS+c]) begin
                assert (u_dut.older_reg[a*SLOTS+c]);
              end
            end
          end
        end
      end
    end
  end
`endif

`ifdef CHECK_ABORT
  // An abort's occasion records leave within ABORT_LIMIT cycles of the
  // write, with m_axis_tready high and no other abort from the write on
  logic track_on;
  logic [6:0] track_age;
  logic [SLOTS-1:0] track_set;
  wire track_go = abort_valid && track && !track_on;

  assign watch = track_set;

  always @(*) begin
    if (track_go || track_on) assume (m_axis_tready);
    if (track_on) assume (!abort_valid);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      track_on <= 1'b0;
      track_age <= '0;
      track_set <= '0;
    end else begin
      if (track_on && track_age != 7'h7f) track_age <= track_age + 1'b1;
      if (track_on && track_age == 7'd1) track_set <= abort_reach;
      for (int s = 0; s < SLOTS; s++) begin
        if (occ_end && side_slot == OCC_W'(s)) track_set[s] <= 1'b0;
      end
      if (track_on && track_age > 7'd1 && track_set == '0) track_on <= 1'b0;
      if (track_go) begin
        track_on <= 1'b1;
        track_age <= 7'd1;
        track_set <= '0;
      end
    end
  end

  // Cycles left, an upper bound that falls by one or more every cycle. While
  // an ABORTED record of the abort is pending, ahead of it are the queue, the
  // serializer, the retire register (load and four beats) and every pending
  // ABORTED record (load and two beats), and one more cycle while the queue
  // is empty, because its output is registered.
  logic [6:0] left;

  always @(*) begin
    if (|(track_set & pending)) begin
      left = 7'(q_count) + 7'(ser_left) + 7'(u_dut.retire_valid_reg) * 7'd5
          + 7'(pending_count) * 7'd3 + 7'(q_count == '0);
    end else if (|(track_set & in_ser)) begin
      left = 7'(q_count) + 7'(ser_left) + 7'(q_count == '0);
    end else begin
      left = last_pos;
    end
  end

  always @(*) begin
    if (started && rst_n) begin
      if (track_on && track_age > 7'(`ABORT_LIMIT)) assert (track_set == '0);
      if (!track_on) assert (track_set == '0);
      if (track_on) assert (track_age != 7'd0);
      if (track_on && track_age > 7'd1) begin
        assert ((track_set & ~(pending | in_ser | in_queue)) == '0);
        if (track_set != '0) assert (track_age + left <= 7'(`ABORT_LIMIT));
      end
    end
  end
`endif

`ifdef CHECK_OCCASION
  // A well-formed occasion's record leaves within OCCASION_LIMIT cycles of
  // the first cycle in which every result of it and of every older occasion
  // has been handed to bpd_post and no job of an aborted occasion is out,
  // with m_axis_tready high and no abort from then on
  localparam int SEQ = 4;

  // Jobs of each core in issue order: its result buffer, then the core
  logic [OCC_W-1:0] seq_slot [CORES][SEQ];
  logic [JOB_W-1:0] seq_job [CORES][SEQ];
  logic seq_valid [CORES][SEQ];
  logic seq_cancelled [CORES][SEQ];
  logic [RES_W+JOB_W+1:0] rb_entry [CORES][2];
  logic [3:0] entries [SLOTS];
  logic [2:0] buffered [SLOTS];
  logic [1:0] spilled [SLOTS];
  logic [SLOTS-1:0] hit_out;
  logic [SLOTS-1:0] hit_near;
  logic [SLOTS-1:0] ready_set;

  always @(*) begin
    hit_out = '0;
    hit_near = hit | abort_reach;
    for (int s = 0; s < SLOTS; s++) begin
      entries[s] = '0;
      buffered[s] = '0;
      spilled[s] = '0;
    end
    for (int c = 0; c < CORES; c++) begin
      if (u_dut.spill_valid_reg[c]) begin
        spilled[u_dut.spill_slot_reg[c]] = spilled[u_dut.spill_slot_reg[c]] + 2'd1;
      end
      for (int i = 0; i < 2; i++) begin
        rb_entry[c][i] = u_dut.rb_entry_reg[c*2+int'(u_dut.rb_rd_reg[c]^1'(i))][RES_W+JOB_W+1:0];
      end
      for (int i = 0; i < SEQ; i++) begin
        if (i < u_dut.rb_count_reg[c]) begin
          seq_valid[c][i] = 1'b1;
          seq_slot[c][i] = rb_entry[c][i][RES_W+:OCC_W];
          seq_job[c][i] = rb_entry[c][i][RES_W+2+:JOB_W];
          seq_cancelled[c][i] = rb_entry[c][i][`BPD_RES_CANCELLED];
          buffered[seq_slot[c][i]] = buffered[seq_slot[c][i]] + 3'd1;
        end else begin
          seq_valid[c][i] = (i - u_dut.rb_count_reg[c]) < core_count[c];
          seq_slot[c][i] = core_q[c][(i-u_dut.rb_count_reg[c])&1][JOB_W+:OCC_W];
          seq_job[c][i] = core_q[c][(i-u_dut.rb_count_reg[c])&1][JOB_W-1:0];
          seq_cancelled[c][i] = 1'b0;
        end
        if (seq_valid[c][i]) begin
          if (hit_near[seq_slot[c][i]]) hit_out[seq_slot[c][i]] = 1'b1;
          else entries[seq_slot[c][i]] = entries[seq_slot[c][i]] + 4'd1;
        end
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      ready_set[s] = !owed[s] || info[s] && !hit[s]
          && (malformed[s] || issued[s] == jobs[s] && !in_core[s]);
    end
  end

  logic track_on;
  logic [OCC_W-1:0] track_occ;
  logic [6:0] track_age;
  logic track_start;

  always @(*) begin
    track_start = track && !track_on && owed[track_slot] && !malformed[track_slot]
        && ready_set[track_slot] && hit_out == '0 && !(occ_end && side_slot == track_slot)
        && !abort_q;
    for (int k = 0; k < SLOTS; k++) begin
      if (older[k*SLOTS+track_slot] && !ready_set[k]) track_start = 1'b0;
    end
    if (track_start || track_on) assume (m_axis_tready && !abort_valid);
    watch = track_on ? SLOTS'(1) << track_occ : '0;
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

  // Cycles left, an upper bound that falls by one or more every cycle. While
  // the occasion is listed, ahead of its record are the queue, the
  // serializer, the retire register, every pending ABORTED record, and for
  // it and every older listed occasion its record (load and two beats) and
  // each job not yet taken (take, load and four beats).
  logic [7:0] left;

  always @(*) begin
    if (listed[track_occ]) begin
      left = 8'(q_count) + 8'(ser_left) + 8'(u_dut.retire_valid_reg) * 8'd5
          + 8'(pending_count) * 8'd3 + 8'(q_count == '0);
      for (int s = 0; s < SLOTS; s++) begin
        if (listed[s] && !pending[s] && (s == int'(track_occ) || older[s*SLOTS+track_occ])) begin
          left = left + 8'd3;
          if (!malformed[s]) left = left + 8'(jobs[s] - u_dut.decoded_reg[s]) * 8'd6;
        end
      end
    end else if (in_ser[track_occ]) begin
      left = 8'(q_count) + 8'(ser_left) + 8'(q_count == '0);
    end else begin
      left = 8'(last_pos);
    end
  end

  always @(*) begin
    if (started && rst_n) begin
      if (track_on) assert (track_age <= 7'(`OCCASION_LIMIT));

      // Invariants of the induction
      for (int c = 0; c < CORES; c++) begin
        assert (u_dut.rb_count_reg[c] <= 2'd2 && core_count[c] <= 2'd2);
        assert (u_dut.rb_wr_reg[c] == (u_dut.rb_rd_reg[c] ^ u_dut.rb_count_reg[c][0]));
        // A result taken in to be dropped is of an aborted occasion, and so
        // is the held result that the drop register was set for
        if (u_dut.spill_valid_reg[c]) assert (hit[u_dut.spill_slot_reg[c]]);
        if (u_dut.held_drop_reg[c]) begin
          assert (past_hold[c] && (past_data[c][`BPD_RES_CANCELLED]
              || u_dut.aborted_reg[past_jd[c][OCC_W-1:0]]));
        end
        for (int i = 0; i < SEQ; i++) begin
          if (seq_valid[c][i] && !hit_near[seq_slot[c][i]]) begin
            assert (listed[seq_slot[c][i]] && info[seq_slot[c][i]] && !malformed[seq_slot[c][i]]);
            assert (!seq_cancelled[c][i]);
            assert (CNT_W'(seq_job[c][i]) >= u_dut.decoded_reg[seq_slot[c][i]]);
            assert (CNT_W'(seq_job[c][i]) < issued[seq_slot[c][i]]);
            for (int k = 0; k < SEQ; k++) begin
              if (i < k && seq_valid[c][k] && !hit_near[seq_slot[c][k]]) begin
                if (seq_slot[c][i] == seq_slot[c][k]) assert (seq_job[c][i] < seq_job[c][k]);
                else assert (older[seq_slot[c][i]*SLOTS+seq_slot[c][k]]);
              end
            end
            for (int u = 0; u < SLOTS; u++) begin
              if (unissued[u] && u != int'(seq_slot[c][i])) assert (older[seq_slot[c][i]*SLOTS+u]);
            end
            for (int k = 0; k < SEQ; k++) begin
              if (c == 0 && seq_valid[1][k] && seq_slot[1][k] == seq_slot[0][i]) begin
                assert (seq_job[1][k] != seq_job[0][i]);
              end
            end
          end
        end
      end
      for (int s = 0; s < SLOTS; s++) begin
        assert (jobs[s] <= CNT_W'(JOBS_MAX));
        assert (accepted[s] - done[s] == CNT_W'(buffered[s]) + CNT_W'(spilled[s])
            + CNT_W'(job_done && job_done_slot == OCC_W'(s)));
        if (owed[s] && !hit[s]) begin
          assert (issued[s] <= jobs[s]);
          if (!info[s]) assert (issued[s] == '0);
        end
        if (listed[s]) begin
          assert (u_dut.info_reg[s] == info[s]);
          if (!info[s]) assert (u_dut.decoded_reg[s] == '0);
          if (info[s]) begin
            assert (u_dut.jobs_reg[s] == jobs[s]);
            assert ((u_dut.reason_reg[s] != `BPD_MAL_NONE) == malformed[s]);
            if (!hit_near[s] && !malformed[s]) begin
              assert (u_dut.decoded_reg[s] <= issued[s]);
              assert (CNT_W'(entries[s]) == issued[s] - u_dut.decoded_reg[s]);
            end
          end
        end
        if (owed[s] && !listed[s] && !hit[s]) begin
          assert (info[s] && (malformed[s] || issued[s] == jobs[s]));
        end
        if (listed[s] && hit[s]) assert (u_dut.aborted_reg[s]);
        if (u_dut.aborted_reg[s]) assert (hit[s]);
      end
      assert (pending == (listed & u_dut.aborted_reg));
      for (int a = 0; a < SLOTS; a++) begin
        for (int b = 0; b < SLOTS; b++) begin
          if (a != b && listed[a] && listed[b]) begin
            assert (u_dut.older_reg[a*SLOTS+b] == older[a*SLOTS+b]);
          end
        end
      end
      if (track_on) begin
        assert (track_age != 7'd0);
        assert (owed[track_occ] && !hit[track_occ] && info[track_occ] && !malformed[track_occ]);
        assert (hit_out == '0);
        for (int s = 0; s < SLOTS; s++) begin
          if (s == int'(track_occ) || older[s*SLOTS+track_occ]) assert (ready_set[s]);
        end
        assert (8'(track_age) + left <= 8'(`OCCASION_LIMIT));
      end
    end
  end
`endif

endmodule
