// Formal wrapper of bpd_ingest with bpd_seq and their neighbours as free responders

`include "bpd_defs.vh"

module bpd_buffers_props (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               s_axis_tvalid,
    input logic [                        1:0] tuser_bits,
    input logic                               s_axis_tlast,
    input logic [                        1:0] enable_bits,
    input logic [                        1:0] ncce_bits,
    input logic                               abort_valid,
    input logic                               abort_ctx_bit,
    input logic                               exp_done,
    input logic                               exp_done_buf,
    input logic [                        1:0] exp_jobs_bits,
    input logic                               fz_done,
    input logic                               rr_done,
    input logic                               rd_en,
    input logic [         `BPD_NUM_CORES-1:0] core_ld_ready,
    input logic [         `BPD_NUM_CORES-1:0] core_idle,
    input logic [         `BPD_NUM_CORES-1:0] core_drop,
    input logic [`BPD_NUM_CORES*`BPD_OCC_W-1:0] core_drop_slot_flat,
    input logic                               job_done,
    input logic [             `BPD_OCC_W-1:0] job_done_slot,
    input logic                               rec_sent,
    input logic [             `BPD_OCC_W-1:0] rec_sent_slot
);

  localparam int SLOTS = `BPD_NUM_OCC;
  localparam int BUFS = `BPD_NUM_CCE_BUFS;
  localparam int CNT_W = `BPD_JOB_CNT_W;
  localparam int OCC_W = `BPD_OCC_W;
  // Small sizes: two contexts, one or two CCEs, at most three jobs per
  // occasion. tuser varies in the context and in one bit of the slot number,
  // so a tuser change can make an occasion malformed. The beat data and the
  // search counts are zero, because they only reach the cut RAMs and bpd_post.
  localparam int CONTEXTS = 2;

  logic [        `BPD_BEAT_DATA_W-1:0] s_axis_tdata;
  logic [            `BPD_TUSER_W-1:0] s_axis_tuser;
  logic [            `BPD_NUM_CTX-1:0] act_enable;
  logic [`BPD_NUM_CTX*`BPD_NCCE_W-1:0] act_ncce_flat;
  logic [              `BPD_CTX_W-1:0] abort_ctx;
  logic [          `BPD_JOB_CNT_W-1:0] exp_jobs;
  logic [                   `BPD_BEAT_W-1:0] rd_addr;

  always @(*) begin
    s_axis_tdata = '0;
    s_axis_tuser = '0;
    s_axis_tuser[0] = tuser_bits[0];
    s_axis_tuser[3] = tuser_bits[1];
    act_enable = '0;
    act_ncce_flat = '0;
    for (int c = 0; c < `BPD_NUM_CTX; c++) begin
      act_ncce_flat[c*`BPD_NCCE_W+:`BPD_NCCE_W] = 1;
    end
    for (int c = 0; c < CONTEXTS; c++) begin
      act_enable[c] = enable_bits[c];
      act_ncce_flat[c*`BPD_NCCE_W+:`BPD_NCCE_W] = 1 + ncce_bits[c];
    end
    abort_ctx = `BPD_CTX_W'(abort_ctx_bit);
    exp_jobs = `BPD_JOB_CNT_W'(exp_jobs_bits);
    rd_addr = '0;
  end

  logic                                     s_axis_tready;
  logic                                     occ_slot_avail;
  logic [                   `BPD_OCC_W-1:0] occ_free_slot;
  logic                                     occ_accept;
  logic [                   `BPD_CTX_W-1:0] occ_accept_ctx;
  logic [               `BPD_SLOTNUM_W-1:0] occ_accept_slotnum;
  logic [                   `BPD_TAG_W-1:0] occ_accept_tag;
  logic                                     occ_start;
  logic [                   `BPD_OCC_W-1:0] occ_start_slot;
  logic                                     occ_start_buf;
  logic                                     occ_end;
  logic [                   `BPD_OCC_W-1:0] occ_end_slot;
  logic [                   `BPD_MAL_W-1:0] occ_end_reason;
  logic                                     occ_end_aborted;
  logic [                         BUFS-1:0] buf_release;
  logic                                     rd_buf;
  logic [             `BPD_BEAT_DATA_W-1:0] rd_data;
  logic [        SLOTS*`BPD_OS_W-1:0] os_flat;
  logic [                        SLOTS-1:0] os_owned;
  logic [                        SLOTS-1:0] occ_release;
  logic [                         BUFS-1:0] exp_cancel;
  logic                                     job_rd_buf;
  logic [                   `BPD_JOB_W-1:0] job_rd_idx;
  logic [                    `BPD_JD_W-1:0] job_rd_jd;
  logic                                     fe_start;
  logic                                     fe_core;
  logic [                    `BPD_JD_W-1:0] fe_jd;
  logic [              `BPD_NUM_CORES-1:0] ld_done;
  logic                                     cancel_valid;
  logic [                        SLOTS-1:0] cancel_occ;
  logic                                     post_occ_push;
  logic [                   `BPD_OCC_W-1:0] post_occ_slot;
  logic                                     post_info_valid;
  logic [                   `BPD_OCC_W-1:0] post_info_slot;
  logic [               `BPD_JOB_CNT_W-1:0] post_info_jobs;
  logic [              `BPD_PAIR_CNT_W-1:0] post_info_skipped;
  logic [              `BPD_PAIR_CNT_W-1:0] post_info_merged;
  logic [                   `BPD_MAL_W-1:0] post_info_reason;
  logic [ SLOTS*`BPD_PAIR_CNT_W-1:0] live_skipped_flat;
  logic [ SLOTS*`BPD_PAIR_CNT_W-1:0] live_merged_flat;

  bpd_ingest u_ingest (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_tvalid     (s_axis_tvalid),
      .s_axis_tready     (s_axis_tready),
      .s_axis_tdata      (s_axis_tdata),
      .s_axis_tuser      (s_axis_tuser),
      .s_axis_tlast      (s_axis_tlast),
      .act_enable        (act_enable),
      .act_ncce_flat     (act_ncce_flat),
      .occ_slot_avail    (occ_slot_avail),
      .occ_free_slot     (occ_free_slot),
      .occ_accept        (occ_accept),
      .occ_accept_ctx    (occ_accept_ctx),
      .occ_accept_slotnum(occ_accept_slotnum),
      .occ_accept_tag    (occ_accept_tag),
      .abort_valid       (abort_valid),
      .abort_ctx         (abort_ctx),
      .occ_start         (occ_start),
      .occ_start_slot    (occ_start_slot),
      .occ_start_buf     (occ_start_buf),
      .occ_end           (occ_end),
      .occ_end_slot      (occ_end_slot),
      .occ_end_reason    (occ_end_reason),
      .occ_end_aborted   (occ_end_aborted),
      .buf_release       (buf_release),
      .rd_en             (rd_en),
      .rd_buf            (rd_buf),
      .rd_addr           (rd_addr),
      .rd_data           (rd_data)
  );

  bpd_seq u_seq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .occ_start            (occ_start),
      .occ_start_slot       (occ_start_slot),
      .occ_start_buf        (occ_start_buf),
      .occ_end              (occ_end),
      .occ_end_slot         (occ_end_slot),
      .occ_end_reason       (occ_end_reason),
      .occ_end_aborted      (occ_end_aborted),
      .buf_release          (buf_release),
      .os_flat              (os_flat),
      .os_owned             (os_owned),
      .abort_valid          (abort_valid),
      .abort_ctx            (abort_ctx),
      .occ_release          (occ_release),
      .exp_done             (exp_done),
      .exp_done_buf         (exp_done_buf),
      .exp_jobs             (exp_jobs),
      .exp_skipped          ('0),
      .exp_merged           ('0),
      .exp_live_skipped_flat('0),
      .exp_live_merged_flat ('0),
      .exp_cancel           (exp_cancel),
      .job_rd_buf           (job_rd_buf),
      .job_rd_idx           (job_rd_idx),
      .job_rd_jd            (job_rd_jd),
      .fe_start             (fe_start),
      .fe_core              (fe_core),
      .fe_jd                (fe_jd),
      .fz_done              (fz_done),
      .rr_done              (rr_done),
      .ld_done              (ld_done),
      .core_ld_ready        (core_ld_ready),
      .core_idle            (core_idle),
      .cancel_valid         (cancel_valid),
      .cancel_occ           (cancel_occ),
      .core_drop            (core_drop),
      .core_drop_slot_flat  (core_drop_slot_flat),
      .post_occ_push        (post_occ_push),
      .post_occ_slot        (post_occ_slot),
      .post_info_valid      (post_info_valid),
      .post_info_slot       (post_info_slot),
      .post_info_jobs       (post_info_jobs),
      .post_info_skipped    (post_info_skipped),
      .post_info_merged     (post_info_merged),
      .post_info_reason     (post_info_reason),
      .live_skipped_flat    (live_skipped_flat),
      .live_merged_flat     (live_merged_flat),
      .job_done             (job_done),
      .job_done_slot        (job_done_slot),
      .rec_sent             (rec_sent),
      .rec_sent_slot        (rec_sent_slot)
  );

  // Start in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // bpd_regs: the lowest free slot is offered, and a slot holds the context
  // of its first beat from its acceptance to its release.
  logic [         SLOTS-1:0] slot_owned;
  logic [`BPD_CTX_W-1:0] slot_ctx [SLOTS];

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_owned <= '0;
    end else begin
      slot_owned <= (slot_owned & ~occ_release) |
          (occ_accept ? SLOTS'(1) << occ_free_slot : '0);
    end
    if (occ_accept) slot_ctx[occ_free_slot] <= occ_accept_ctx;
  end

  always @(*) begin
    occ_slot_avail = rst_n && slot_owned != '1;
    occ_free_slot  = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!slot_owned[s]) occ_free_slot = OCC_W'(s);
    end
    os_owned = slot_owned;
    os_flat  = '0;
    for (int s = 0; s < SLOTS; s++) begin
      os_flat[s*`BPD_OS_W+:`BPD_CTX_W] = slot_ctx[s];
    end
  end

  // bpd_search: one exp_done per started expansion unless it is cancelled,
  // never in the cycle of its cancel, and a table read returns the buffer
  // that is read.
  logic [BUFS-1:0] expanding;

  always @(posedge clk) begin
    if (!rst_n) begin
      expanding <= '0;
    end else begin
      for (int b = 0; b < BUFS; b++) begin
        if (occ_start && occ_start_buf == b) expanding[b] <= 1'b1;
        else if (exp_cancel[b] || exp_done && exp_done_buf == b) expanding[b] <= 1'b0;
      end
    end
  end

  always @(*) begin
    if (exp_done) assume (expanding[exp_done_buf] && !exp_cancel[exp_done_buf]);
    job_rd_jd = '0;
    job_rd_jd[`BPD_JD_BUF] = job_rd_buf;
  end

  // bpd_frozen and bpd_rrc: one fz_done and one rr_done per fe_start, each
  // at least a cycle later, and reads of the job's buffer only up to rr_done
  logic fe_run;
  logic fz_wait;
  logic rr_wait;
  logic fe_buf;

  always @(posedge clk) begin
    if (!rst_n) begin
      fe_run  <= 1'b0;
      fz_wait <= 1'b0;
      rr_wait <= 1'b0;
    end else if (fe_start) begin
      fe_run  <= 1'b1;
      fz_wait <= 1'b1;
      rr_wait <= 1'b1;
      fe_buf  <= fe_jd[`BPD_JD_BUF];
    end else begin
      if (fz_done) fz_wait <= 1'b0;
      if (rr_done) rr_wait <= 1'b0;
      if ((fz_done || !fz_wait) && (rr_done || !rr_wait)) fe_run <= 1'b0;
    end
  end

  always @(*) begin
    if (fz_done) assume (fe_run && fz_wait);
    if (rr_done) assume (fe_run && rr_wait);
    if (rd_en) assume (fe_run && rr_wait);
  end

  assign rd_buf = fe_buf;

  // Cores and bpd_post: a job is reported done by bpd_post or dropped by a
  // core only after it was loaded into a core, and each listed occasion's
  // record leaves once.
  logic [CNT_W-1:0] loaded [SLOTS];
  logic [CNT_W-1:0] leaving [SLOTS];
  logic [SLOTS-1:0] listed;

  always @(*) begin
    for (int s = 0; s < SLOTS; s++) begin
      leaving[s] = CNT_W'(job_done && job_done_slot == s);
      for (int c = 0; c < `BPD_NUM_CORES; c++) begin
        if (core_drop[c] && core_drop_slot_flat[c*`BPD_OCC_W+:`BPD_OCC_W] == s) begin
          leaving[s] = leaving[s] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      listed <= '0;
      for (int s = 0; s < SLOTS; s++) loaded[s] <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        loaded[s] <= loaded[s] + CNT_W'(ld_done != '0 && fe_jd[`BPD_JD_OCC] == s) - leaving[s];
        if (post_occ_push && post_occ_slot == s) listed[s] <= 1'b1;
        else if (rec_sent && rec_sent_slot == s) listed[s] <= 1'b0;
      end
    end
  end

  always @(*) begin
    for (int s = 0; s < SLOTS; s++) assume (leaving[s] <= loaded[s]);
    if (rec_sent) assume (listed[rec_sent_slot]);
  end

  // The two units, the checkers' references and the responders agree, the
  // invariant of the joint proof
  logic [SLOTS-1:0] slot_ok;
  logic [ BUFS-1:0] buf_ok;
  logic             front_ok;

  always @(*) begin
    front_ok = slot_owned == u_seq.u_formal_chk.live &&
        u_ingest.u_formal_chk.owned == u_seq.u_formal_chk.held &&
        fe_run == u_seq.u_formal_chk.fe_busy &&
        (!fe_run || fz_wait == !u_seq.u_formal_chk.fz_seen &&
            rr_wait == !u_seq.u_formal_chk.rr_seen && fe_buf == u_seq.u_formal_chk.fe_buf) &&
        (!fe_start || fe_jd[`BPD_JD_BUF] == u_seq.u_formal_chk.rd_buf_last) &&
        post_occ_push == u_seq.u_formal_chk.started_last &&
        (!post_occ_push || post_occ_slot == u_seq.u_formal_chk.started_slot);
    for (int s = 0; s < SLOTS; s++) begin
      automatic logic live = u_seq.u_formal_chk.live[s];
      automatic logic streaming = u_ingest.in_occ_reg && u_ingest.slot_reg == s;
      automatic logic ending = u_ingest.end_reg && u_ingest.end_slot_reg == s;
      slot_ok[s] = loaded[s] == u_seq.u_formal_chk.in_cores[s] &&
          u_seq.u_formal_chk.jobs[s] <= CNT_W'(3) &&
          listed[s] == (live && !u_seq.u_formal_chk.recorded[s] &&
              !(post_occ_push && post_occ_slot == s));
      if (streaming || ending) begin
        slot_ok[s] = slot_ok[s] && live && !u_seq.u_formal_chk.ended[s] &&
            u_seq.u_formal_chk.slot_buf[s] == u_ingest.u_formal_chk.ending_buf &&
            u_seq.u_formal_chk.held[u_seq.u_formal_chk.slot_buf[s]] &&
            u_seq.u_formal_chk.owner[u_seq.u_formal_chk.slot_buf[s]] == s &&
            !(streaming && ending);
      end
      if (live && !u_seq.u_formal_chk.ended[s]) slot_ok[s] = slot_ok[s] && (streaming || ending);
    end
    for (int b = 0; b < BUFS; b++) begin
      automatic logic [OCC_W-1:0] o = u_seq.u_formal_chk.owner[b];
      automatic logic held = u_seq.u_formal_chk.held[b];
      automatic logic stopped = u_seq.u_formal_chk.malformed[o] || u_seq.u_formal_chk.aborted[o];
      buf_ok[b] = !held || u_ingest.u_formal_chk.ended[b] == u_seq.u_formal_chk.ended[o];
      if (expanding[b]) begin
        buf_ok[b] = buf_ok[b] && held && !u_seq.u_formal_chk.expanded[o] &&
            (exp_cancel[b] || !buf_release[b] && !stopped);
      end else if (held && !u_seq.u_formal_chk.expanded[o]) begin
        buf_ok[b] = buf_ok[b] && stopped;
      end
      if (exp_cancel[b]) buf_ok[b] = buf_ok[b] && held;
    end
    if (started && rst_n) begin
      assert (front_ok);
      assert (slot_ok == '1);
      assert (buf_ok == '1);
    end
  end

  // The checkers' own reset flags follow the start, so their assertions hold
  // in every induction step
  always @(*) begin
    assert (u_ingest.u_formal_chk.reset_seen == started);
    assert (u_seq.u_formal_chk.reset_seen == started);
  end

  // Reachability of the releases that the proof is about, in the cover task
  logic [SLOTS-1:0] stream_aborted;

  always @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (occ_start && occ_start_slot == s) stream_aborted[s] <= 1'b0;
      else if (occ_end && occ_end_slot == s && occ_end_aborted) stream_aborted[s] <= 1'b1;
    end
  end

  always @(*) begin
    if (started && rst_n) begin
      // Buffer 0 and slot 0 stand for the others, which are symmetric
      automatic logic [OCC_W-1:0] o = u_seq.u_formal_chk.owner[0];
      automatic logic plain = !u_seq.u_formal_chk.malformed[o] && !u_seq.u_formal_chk.aborted[o];
      cover (buf_release[0] && plain && u_seq.u_formal_chk.jobs[o] == '0);
      cover (buf_release[0] && plain && u_seq.u_formal_chk.jobs[o] == CNT_W'(2));
      cover (buf_release[0] && u_seq.u_formal_chk.malformed[o]);
      cover (buf_release[0] && stream_aborted[o]);
      cover (buf_release[0] && u_seq.u_formal_chk.aborted[o] && !stream_aborted[o] &&
             u_seq.u_formal_chk.issued[o] != '0);
      cover (occ_release[0] && stream_aborted[0]);
      cover (occ_start && u_seq.u_formal_chk.live != '0 && u_ingest.u_formal_chk.ended == 2'b01);
    end
  end

endmodule
