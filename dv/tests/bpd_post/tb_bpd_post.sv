// Testbench of bpd_post with behavioural cores and sequencer, and a record model

`timescale 1ns / 1ps

`include "bpd_defs.vh"

// Random numbers drawn alike in every simulator
class Prng;
  local longint unsigned state;

  function new(longint unsigned seed);
    longint unsigned z;
    z = seed ^ 64'h5851_f42d_4c95_7f2d;
    z = (z ^ (z >> 33)) * 64'hff51_afd7_ed55_8ccd;
    z = (z ^ (z >> 33)) * 64'hc4ce_b9fe_1a85_ec53;
    state = z ^ (z >> 33);
  endfunction

  function int unsigned word();
    longint unsigned z;
    state = state + 64'h9e37_79b9_7f4a_7c15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    z = z ^ (z >> 31);
    return z[31:0];
  endfunction

  function int range(int low, int high);
    return low + int'(word() % unsigned'(high - low + 1));
  endfunction

  function bit chance(int percent);
    return range(0, 99) < percent;
  endfunction
endclass

// One job's result as a core gives it
class Result;
  int                          job;
  int                          core;
  bit                          detected;
  int                          rnti_idx;
  int                          metric;
  int                          a;
  logic [     `BPD_A_MAX-1:0]  payload;
  int                          cce;
  int                          al;
  int                          set_index;
  int                          m;
  int                          size;
  bit                          hold;
  bit                          cancelled;
  bit                          shown;
  bit                          taken;
endclass

// One occasion: what bpd_seq reports, its results and the records we expect
class Occasion;
  int                       id;
  int                       slot;
  int                       ctx;
  int                       gen;
  int                       tag;
  int                       slotnum;
  int                       jobs;
  int                       skipped;
  int                       merged;
  int                       reason;
  logic [`BPD_RNTI_W-1:0]   rntis        [`BPD_NUM_RNTI];
  Result                    results      [$];
  bit                       info_sent;
  bit                       aborted;
  int                       retired_at_abort;
  int                       taken;
  int                       job_done_count;
  bit                       record_seen;
  logic [`BPD_DET_W-1:0]    expected     [$];
  int                       received;

  function logic [`BPD_DET_W-1:0] header(int kind);
    logic [`BPD_DET_W-1:0] r;
    r = '0;
    r[`BPD_REC_TYPE] = kind[3:0];
    r[`BPD_REC_CTX] = ctx[2:0];
    r[`BPD_REC_GEN] = gen[3:0];
    r[`BPD_REC_TAG] = tag[3:0];
    r[`BPD_REC_SLOTNUM] = slotnum[7:0];
    return r;
  endfunction

  // Records of the first count jobs, then the occasion record
  function void expect_records(int count, int status);
    logic [`BPD_A_W+`BPD_RNTI_W+`BPD_A_MAX-1:0] memory[$];
    logic [`BPD_A_W+`BPD_RNTI_W+`BPD_A_MAX-1:0] key;
    logic [`BPD_A_MAX-1:0] clean;
    logic [`BPD_DET_W-1:0] r;
    int detections = 0;
    int duplicates = 0;
    int overflow = 0;
    bit found;
    expected.delete();
    if (status != `BPD_ST_MALFORMED) begin
      for (int j = 0; j < count; j++) begin
        Result res = results[j];
        if (!res.detected) continue;
        clean = '0;
        for (int i = 0; i < res.a; i++) clean[i] = res.payload[i];
        key = {res.a[7:0], rntis[res.rnti_idx], clean};
        found = 0;
        foreach (memory[k]) if (memory[k] == key) found = 1;
        if (found) begin
          duplicates++;
        end else if (detections < `BPD_DET_MAX) begin
          memory.push_back(key);
          detections++;
          r = header(`BPD_REC_DETECTION);
          r[`BPD_DET_AL] = res.al[2:0];
          r[`BPD_DET_CCE] = res.cce[7:0];
          r[`BPD_DET_SET] = res.set_index[0];
          r[`BPD_DET_M] = res.m[2:0];
          r[`BPD_DET_SIZE_IDX] = res.size[1:0];
          r[`BPD_DET_RNTI_IDX] = res.rnti_idx[1:0];
          r[`BPD_DET_A] = res.a[7:0];
          r[`BPD_DET_METRIC] = res.metric[11:0];
          r[`BPD_DET_PAYLOAD_LSB+:`BPD_A_MAX] = clean;
          r[`BPD_DET_RNTI] = rntis[res.rnti_idx];
          expected.push_back(r);
        end else begin
          overflow++;
        end
      end
    end
    r = header(`BPD_REC_OCCASION);
    r[`BPD_OCC_STATUS] = status[1:0];
    if (status == `BPD_ST_MALFORMED) begin
      r[`BPD_OCC_MAL_REASON] = reason[2:0];
    end else begin
      r[`BPD_OCC_DECODED] = count[6:0];
      r[`BPD_OCC_SKIPPED] = skipped[8:0];
      r[`BPD_OCC_MERGED] = merged[8:0];
      r[`BPD_OCC_DETECTIONS] = detections[4:0];
      r[`BPD_OCC_DUPLICATES] = duplicates[6:0];
      r[`BPD_OCC_OVERFLOW] = overflow[6:0];
    end
    expected.push_back(r);
  endfunction
endclass

module tb_bpd_post;

  localparam int SLOTS = `BPD_NUM_OCC;
  localparam int TIMEOUT_CYCLES = 400_000;
  localparam int ABORT_DEADLINE = 96;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   now = 0;

  always #5 clk = ~clk;
  always @(posedge clk) now <= now + 1;

  // DUT ports
  logic [`BPD_NUM_CORES-1:0] res_valid = '0;
  wire [`BPD_NUM_CORES-1:0] res_ready;
  logic [`BPD_NUM_CORES*`BPD_JD_W-1:0] res_jd_flat = '0;
  logic [`BPD_NUM_CORES*`BPD_RES_W-1:0] res_data_flat = '0;
  logic post_occ_push = 1'b0;
  logic [`BPD_OCC_W-1:0] post_occ_slot = '0;
  logic post_info_valid = 1'b0;
  logic [`BPD_OCC_W-1:0] post_info_slot = '0;
  logic [`BPD_JOB_CNT_W-1:0] post_info_jobs = '0;
  logic [`BPD_PAIR_CNT_W-1:0] post_info_skipped = '0;
  logic [`BPD_PAIR_CNT_W-1:0] post_info_merged = '0;
  logic [`BPD_MAL_W-1:0] post_info_reason = '0;
  logic [SLOTS*`BPD_PAIR_CNT_W-1:0] live_skipped_flat = '0;
  logic [SLOTS*`BPD_PAIR_CNT_W-1:0] live_merged_flat = '0;
  wire job_done;
  wire [`BPD_OCC_W-1:0] job_done_slot;
  wire rec_sent;
  wire [`BPD_OCC_W-1:0] rec_sent_slot;
  logic [SLOTS*`BPD_OS_W-1:0] os_flat = '0;
  logic abort_valid = 1'b0;
  logic [`BPD_CTX_W-1:0] abort_ctx = '0;
  wire ev_occ_rec;
  wire [`BPD_STATUS_W-1:0] ev_occ_status;
  wire [43:0] ev_occ_counts;
  wire ev_det_rec;
  wire ev_abort_done;
  wire m_axis_tvalid;
  logic m_axis_tready = 1'b0;
  wire [`BPD_BEAT_W64-1:0] m_axis_tdata;
  wire m_axis_tlast;

  bpd_post dut (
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

  // Testbench state
  Prng     rng;
  Occasion all_occ    [$];
  Occasion slot_occ   [SLOTS];
  Result   core_queue [`BPD_NUM_CORES][$];
  Occasion core_owner [`BPD_NUM_CORES][$];
  int      errors = 0;
  int      next_id = 0;
  int      ready_mode = 0;
  int      det_events = 0;
  int      occ_events = 0;
  int      det_records = 0;
  int      occ_records = 0;
  int      abort_done_events = 0;
  int      abort_time = -1;
  int      abort_latency_max = 0;
  int      pending_aborts = 0;

  function automatic void fail(string message);
    errors++;
    $error("t=%0d: %s", now, message);
  endfunction

  // Record stream ready: 0 high, 1 random 10 % low, 2 long stretches low,
  // 3 held low
  initial begin
    automatic int stretch = 0;
    forever begin
      @(negedge clk);
      case (ready_mode)
        0: m_axis_tready = 1'b1;
        1: m_axis_tready = !rng.chance(10);
        2: begin
          if (stretch == 0) begin
            m_axis_tready = !m_axis_tready;
            stretch = m_axis_tready ? rng.range(5, 60) : rng.range(500, 3000);
          end
          stretch--;
        end
        default: m_axis_tready = 1'b0;
      endcase
    end
  end

  // Cores: each shows its results in load order after a decode time
  for (genvar c = 0; c < `BPD_NUM_CORES; c++) begin : g_core
    initial begin
      Result   res;
      Occasion occ;
      logic [`BPD_JD_W-1:0] jd;
      logic [`BPD_RES_W-1:0] data;
      forever begin
        @(negedge clk);
        if (core_queue[c].size() == 0) continue;
        res = core_queue[c][0];
        occ = core_owner[c][0];
        repeat (rng.range(0, 40)) @(negedge clk);
        while (res.hold) @(negedge clk);
        jd = '0;
        jd[`BPD_JD_OCC] = occ.slot[1:0];
        jd[`BPD_JD_JOB] = res.job[5:0];
        jd[`BPD_JD_BUF] = rng.range(0, 1);
        jd[`BPD_JD_CCE] = res.cce[7:0];
        jd[`BPD_JD_AL] = res.al[2:0];
        jd[`BPD_JD_SET] = res.set_index[0];
        jd[`BPD_JD_M] = res.m[2:0];
        jd[`BPD_JD_SIZE_IDX] = res.size[1:0];
        jd[`BPD_JD_A] = res.a[7:0];
        for (int i = 0; i < `BPD_NUM_RNTI; i++) jd[`BPD_JD_RNTIS_LSB+16*i+:16] = occ.rntis[i];
        jd[`BPD_JD_CTX] = occ.ctx[2:0];
        data = '0;
        data[`BPD_RES_DETECTED] = res.detected && !res.cancelled;
        data[`BPD_RES_RNTI_IDX] = res.rnti_idx[1:0];
        data[`BPD_RES_METRIC] = res.metric[11:0];
        data[`BPD_RES_PAYLOAD] = res.payload;
        data[`BPD_RES_CANCELLED] = res.cancelled;
        res.shown = 1;
        res_jd_flat[c*`BPD_JD_W+:`BPD_JD_W] = jd;
        res_data_flat[c*`BPD_RES_W+:`BPD_RES_W] = data;
        res_valid[c] = 1'b1;
        do @(posedge clk); while (!res_ready[c]);
        @(negedge clk);
        res_valid[c] = 1'b0;
        res_data_flat[c*`BPD_RES_W+:`BPD_RES_W] = '0;
        res.taken = 1;
        occ.taken++;
        void'(core_queue[c].pop_front());
        void'(core_owner[c].pop_front());
      end
    end
  end

  // Record monitor
  logic [`BPD_DET_W-1:0] beats_in;
  int beat_count = 0;

  // The record events follow the last beat by one cycle, so the monitor
  // looks at the stream one cycle late.
  logic mon_fire_q;
  logic mon_last_q;
  logic [63:0] mon_data_q;

  always @(posedge clk) begin
    mon_fire_q <= rst_n && m_axis_tvalid && m_axis_tready;
    mon_last_q <= m_axis_tlast;
    mon_data_q <= m_axis_tdata;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      beats_in   = '0;
      beat_count = 0;
    end
    if (rst_n && job_done) begin
      if (slot_occ[job_done_slot] == null) fail("job_done for a free slot");
      else slot_occ[job_done_slot].job_done_count++;
    end
    if (rst_n && ev_det_rec) det_events++;
    if (rst_n && ev_abort_done) begin
      abort_done_events++;
      if (abort_time >= 0) begin
        if (now - abort_time > abort_latency_max) abort_latency_max = now - abort_time;
      end
    end
    if (rst_n && mon_fire_q) begin
      beats_in[64*beat_count+:64] = mon_data_q;
      beat_count++;
      if (mon_last_q) begin
        if (ev_occ_rec) begin
          occ_events++;
          if (ev_occ_counts != beats_in[107:64]) fail("ev_occ_counts differs from the record");
          if (ev_occ_status != beats_in[`BPD_OCC_STATUS]) fail("ev_occ_status differs");
          if (!rec_sent) fail("no rec_sent with the occasion record");
        end
        check_record(beats_in, beat_count);
        beat_count = 0;
        beats_in   = '0;
      end
    end
  end

  task automatic check_record(logic [`BPD_DET_W-1:0] rec, int beats);
    Occasion occ = null;
    int kind = rec[`BPD_REC_TYPE];
    foreach (all_occ[i]) begin
      if (all_occ[i].slotnum == rec[`BPD_REC_SLOTNUM] && !all_occ[i].record_seen
          && all_occ[i].tag == rec[`BPD_REC_TAG])
        occ = all_occ[i];
    end
    if (occ == null) begin
      fail($sformatf("record of no known occasion: %h", rec));
      return;
    end
    if (kind == `BPD_REC_DETECTION) begin
      det_records++;
      if (beats != 4) fail("detection record not four beats");
      if (!ev_det_rec) fail("no ev_det_rec with the detection record");
    end else begin
      occ_records++;
      if (beats != 2) fail("occasion record not two beats");
      if (rec_sent_slot != occ.slot) fail("rec_sent for another slot");
    end
    if (occ.expected.size() == 0) begin
      fail($sformatf("occasion %0d: record not expected %h", occ.id, rec));
      return;
    end
    if (occ.expected[0] !== rec) begin
      fail($sformatf("occasion %0d record %0d:\n got %h\nwant %h", occ.id, occ.received, rec,
                     occ.expected[0]));
    end
    void'(occ.expected.pop_front());
    occ.received++;
    // Order: earlier occasions that were not aborted are finished, and in
    // the context, earlier occasions have their occasion record
    foreach (all_occ[i]) begin
      Occasion other = all_occ[i];
      if (other.id >= occ.id) continue;
      if (!occ.aborted && !other.aborted && other.expected.size() != 0)
        fail($sformatf("record of occasion %0d ahead of occasion %0d", occ.id, other.id));
      if (kind == `BPD_REC_OCCASION && other.ctx == occ.ctx && !other.record_seen)
        fail($sformatf("occasion record %0d ahead of %0d of its context", occ.id, other.id));
    end
    if (kind == `BPD_REC_OCCASION) occ.record_seen = 1;
  endtask

  // Sequencer stand-in
  function automatic void set_slot_fields(Occasion occ);
    logic [`BPD_OS_W-1:0] os;
    os = '0;
    os[`BPD_OS_CTX] = occ.ctx[2:0];
    os[`BPD_OS_GEN] = occ.gen[3:0];
    os[`BPD_OS_TAG] = occ.tag[3:0];
    os[`BPD_OS_SLOTNUM] = occ.slotnum[7:0];
    os_flat[occ.slot*`BPD_OS_W+:`BPD_OS_W] = os;
    live_skipped_flat[occ.slot*9+:9] = occ.skipped[8:0];
    live_merged_flat[occ.slot*9+:9] = occ.merged[8:0];
  endfunction

  // Slots come back once the record has left and every result was taken
  task automatic wait_slot(output int slot);
    forever begin
      for (int s = 0; s < SLOTS; s++) begin
        Occasion o = slot_occ[s];
        if (o == null) begin
          slot = s;
          return;
        end
        if (o.record_seen && o.job_done_count == o.results.size() && o.taken == o.results.size())
        begin
          slot_occ[s] = null;
          slot = s;
          return;
        end
      end
      @(negedge clk);
    end
  endtask

  function automatic Occasion make_occasion(int jobs, int reason, int det_percent, int pool);
    Occasion occ = new();
    logic [`BPD_A_MAX-1:0] payloads[$];
    occ.id = next_id++;
    occ.ctx = rng.range(0, 7);
    occ.gen = rng.range(0, 15);
    occ.tag = occ.id % 16;
    occ.slotnum = occ.id % 160;
    occ.jobs = (reason != 0) ? 0 : jobs;
    occ.reason = reason;
    occ.skipped = (reason != 0) ? 0 : rng.range(0, 300);
    occ.merged = (reason != 0) ? 0 : rng.range(0, 300);
    for (int i = 0; i < `BPD_NUM_RNTI; i++) occ.rntis[i] = rng.range(1, 65535);
    // Two RNTI entries of one value report one detection as a copy
    if (rng.chance(30)) occ.rntis[2] = occ.rntis[0];
    for (int p = 0; p < pool; p++) begin
      logic [`BPD_A_MAX-1:0] value;
      for (int w = 0; w < 5; w++) value[w*32+:32] = rng.word();
      payloads.push_back(value[`BPD_A_MAX-1:0]);
    end
    for (int j = 0; j < occ.jobs; j++) begin
      Result res = new();
      res.job = j;
      res.detected = rng.chance(det_percent);
      res.rnti_idx = rng.range(0, 3);
      res.metric = rng.range(0, 4095);
      res.a = (pool <= 4) ? 40 : rng.range(12, 140);
      res.payload = payloads[rng.range(0, pool - 1)];
      res.cce = rng.range(0, 134);
      res.al = rng.range(0, 4);
      res.set_index = rng.range(0, 1);
      res.m = rng.range(0, 7);
      res.size = rng.range(0, 3);
      res.core = rng.range(0, 1);
      occ.results.push_back(res);
    end
    return occ;
  endfunction

  // Push an occasion, hand its jobs to the cores and report its outcome
  task automatic run_occasion(Occasion occ, bit send_info, bit hold_from, int hold_at);
    int slot;
    wait_slot(slot);
    occ.slot = slot;
    slot_occ[slot] = occ;
    set_slot_fields(occ);
    all_occ.push_back(occ);
    occ.expect_records(occ.jobs, occ.reason != 0 ? `BPD_ST_MALFORMED : `BPD_ST_COMPLETE);
    post_occ_push = 1'b1;
    post_occ_slot = slot[1:0];
    @(negedge clk);
    post_occ_push = 1'b0;
    foreach (occ.results[j]) begin
      Result res = occ.results[j];
      res.hold = hold_from && (j >= hold_at);
      core_queue[res.core].push_back(res);
      core_owner[res.core].push_back(occ);
    end
    if (send_info) send_outcome(occ);
  endtask

  task automatic send_outcome(Occasion occ);
    repeat (rng.range(0, 3)) @(negedge clk);
    post_info_valid   = 1'b1;
    post_info_slot    = occ.slot[1:0];
    post_info_jobs    = occ.jobs[6:0];
    post_info_skipped = occ.skipped[8:0];
    post_info_merged  = occ.merged[8:0];
    post_info_reason  = occ.reason[2:0];
    occ.info_sent     = 1;
    @(negedge clk);
    post_info_valid = 1'b0;
  endtask

  function automatic bit older_finished(Occasion occ);
    foreach (all_occ[i]) begin
      if (all_occ[i].id < occ.id && !all_occ[i].record_seen && !all_occ[i].aborted) return 0;
    end
    return 1;
  endfunction

  // Abort one context: the listed occasions of it without a record get
  // ABORTED records carrying what has retired so far.
  task automatic abort_context(int ctx);
    foreach (all_occ[i]) begin
      Occasion o = all_occ[i];
      if (o.ctx != ctx || o.aborted || o.expected.size() == 0 || o.record_seen) continue;
      // Its occasion record must not be on its way yet
      if (o.expected.size() == 1 && o.expected[0][`BPD_REC_TYPE] == `BPD_REC_OCCASION
          && o.info_sent && o.job_done_count == o.results.size() && o.jobs == o.taken
          && older_finished(o))
        continue;
      o.aborted = 1;
      o.retired_at_abort = o.job_done_count;
      o.expect_records(o.retired_at_abort, `BPD_ST_ABORTED);
      for (int r = 0; r < o.received; r++) void'(o.expected.pop_front());
      foreach (o.results[j]) begin
        if (!o.results[j].shown) o.results[j].cancelled = 1;
        o.results[j].hold = 0;
      end
    end
    abort_valid = 1'b1;
    abort_ctx   = ctx[2:0];
    abort_time  = now;
    @(negedge clk);
    abort_valid = 1'b0;
  endtask

  task automatic drain(int limit);
    int start = now;
    forever begin
      bit busy = 0;
      foreach (all_occ[i]) if (all_occ[i].expected.size() != 0) busy = 1;
      if (!busy) break;
      if (now - start > limit) begin
        fail("records missing at the end of a phase");
        foreach (all_occ[i])
          if (all_occ[i].expected.size() != 0)
            $display("  occasion %0d slot %0d: %0d records missing", all_occ[i].id,
                     all_occ[i].slot, all_occ[i].expected.size());
        break;
      end
      @(negedge clk);
    end
    repeat (50) @(negedge clk);
  endtask

  // Phases
  task automatic phase_random(int count, int mode);
    ready_mode = mode;
    for (int n = 0; n < count; n++) begin
      Occasion occ;
      int kind = rng.range(0, 9);
      if (kind == 0) occ = make_occasion(0, 0, 0, 1);
      else if (kind == 1) occ = make_occasion(0, rng.range(1, 5), 0, 1);
      else occ = make_occasion(rng.range(1, 12), 0, 50, rng.range(1, 6));
      run_occasion(occ, 1, 0, 0);
      repeat (rng.range(0, 30)) @(negedge clk);
    end
    drain(200_000);
  endtask

  task automatic phase_back_to_back();
    // Jobless and malformed occasions back to back, then a busy one
    ready_mode = 1;
    for (int n = 0; n < 12; n++) begin
      Occasion occ = (n % 2 == 0) ? make_occasion(0, 0, 0, 1) : make_occasion(0, n % 5 + 1, 0, 1);
      run_occasion(occ, 1, 0, 0);
    end
    drain(20_000);
  endtask

  task automatic phase_overflow();
    // More than 16 detections, with copies before and after the limit
    Occasion occ;
    ready_mode = 1;
    occ = make_occasion(48, 0, 100, 24);
    run_occasion(occ, 1, 0, 0);
    occ = make_occasion(64, 0, 90, 3);
    run_occasion(occ, 1, 0, 0);
    drain(100_000);
  endtask

  task automatic phase_aborts();
    Occasion occ;
    Occasion other;
    int ctx;
    ready_mode = 0;

    // Abort with part of the jobs retired, while an occasion of another
    // context waits behind it
    occ = make_occasion(8, 0, 70, 3);
    run_occasion(occ, 1, 1, 3);
    other = make_occasion(4, 0, 70, 3);
    while (other.ctx == occ.ctx) other.ctx = rng.range(0, 7);
    run_occasion(other, 1, 0, 0);
    while (occ.job_done_count < 3) @(negedge clk);
    repeat (20) @(negedge clk);
    abort_context(occ.ctx);
    drain(20_000);

    // Abort before the outcome is known, with two occasions of the context
    occ = make_occasion(5, 0, 70, 3);
    other = make_occasion(3, 0, 70, 3);
    other.ctx = occ.ctx;
    run_occasion(occ, 0, 1, 0);
    run_occasion(other, 0, 1, 0);
    repeat (10) @(negedge clk);
    abort_context(occ.ctx);
    drain(20_000);

    // Abort in the cycle before the push, as when the first beat comes with
    // the CMD write
    occ = make_occasion(4, 0, 70, 3);
    begin
      int slot;
      wait_slot(slot);
      occ.slot = slot;
      slot_occ[slot] = occ;
      set_slot_fields(occ);
      all_occ.push_back(occ);
      occ.aborted = 1;
      occ.expect_records(0, `BPD_ST_ABORTED);
      abort_valid = 1'b1;
      abort_ctx   = occ.ctx[2:0];
      abort_time  = now;
      @(negedge clk);
      abort_valid   = 1'b0;
      post_occ_push = 1'b1;
      post_occ_slot = slot[1:0];
      @(negedge clk);
      post_occ_push = 1'b0;
      foreach (occ.results[j]) begin
        occ.results[j].cancelled = 1;
        core_queue[occ.results[j].core].push_back(occ.results[j]);
        core_owner[occ.results[j].core].push_back(occ);
      end
    end
    drain(20_000);

    // Abort of a malformed occasion whose record waits behind held results
    occ = make_occasion(6, 0, 70, 3);
    run_occasion(occ, 1, 1, 2);
    other = make_occasion(0, 3, 0, 1);
    while (other.ctx == occ.ctx) other.ctx = rng.range(0, 7);
    run_occasion(other, 1, 0, 0);
    while (occ.job_done_count < 2) @(negedge clk);
    repeat (10) @(negedge clk);
    abort_context(other.ctx);
    abort_context(occ.ctx);
    drain(20_000);

    // Abort after the record is in the queue, and an abort that finds nothing
    ready_mode = 0;
    m_axis_tready = 0;
    occ = make_occasion(2, 0, 0, 1);
    run_occasion(occ, 1, 0, 0);
    repeat (200) @(negedge clk);
    ctx = occ.ctx;
    begin
      int done_before = abort_done_events;
      abort_context(ctx);
      repeat (4) @(negedge clk);
      if (abort_done_events != done_before + 1) fail("abort that found nothing: no ev_abort_done");
    end
    drain(20_000);

    // Abort of the occasion whose taken detection waits for the serializer,
    // while an occasion of another context is already the head
    ready_mode = 3;
    occ = make_occasion(12, 0, 100, 24);
    run_occasion(occ, 1, 1, 9);
    other = make_occasion(3, 0, 100, 3);
    while (other.ctx == occ.ctx) other.ctx = rng.range(0, 7);
    run_occasion(other, 1, 0, 0);
    repeat (300) @(negedge clk);
    if (!dut.retire_valid_reg) fail("no taken result waiting before the abort");
    abort_context(occ.ctx);
    ready_mode = 0;
    drain(20_000);

    // Two aborts over a full record queue, whose ABORTED records pass the
    // records of an older occasion of another context, with the ready held
    // high from the abort on
    ready_mode = 3;
    other = make_occasion(24, 0, 100, 24);
    other.ctx = 2;
    run_occasion(other, 1, 0, 0);
    for (int n = 0; n < 3; n++) begin
      occ = make_occasion(6, 0, 80, 2);
      occ.ctx = n % 2;
      run_occasion(occ, 1, 1, 0);
    end
    repeat (300) @(negedge clk);
    if (dut.u_recq.count_reg != `BPD_REC_QUEUE_BEATS) fail("record queue not full before the aborts");
    ready_mode = 0;
    abort_latency_max = 0;
    pending_aborts = abort_done_events;
    abort_context(0);
    abort_context(1);
    drain(20_000);
    if (abort_done_events != pending_aborts + 2) fail("ev_abort_done missing");
    if (abort_latency_max > ABORT_DEADLINE)
      fail($sformatf("last ABORTED record %0d cycles after the abort", abort_latency_max));
    $display("abort: last ABORTED record left %0d cycles after the CMD write", abort_latency_max);
  endtask

  // A result of an aborted occasion behind a head that waits for the other
  // core, once in the buffer behind the head and once held at the input of a
  // full buffer. Both are dropped while the other core's job still decodes.
  task automatic phase_drop_behind();
    Occasion occ;
    Occasion other;
    ready_mode = 0;
    for (int round = 0; round < 2; round++) begin
      occ = make_occasion(2 + round, 0, 50, 3);
      foreach (occ.results[j]) occ.results[j].core = (j == 0) ? 0 : 1;
      run_occasion(occ, 1, 1, 0);
      for (int j = 1; j < occ.results.size(); j++) occ.results[j].hold = 0;
      other = make_occasion(1, 0, 50, 3);
      while (other.ctx == occ.ctx) other.ctx = rng.range(0, 7);
      other.results[0].core = 1;
      run_occasion(other, 1, 0, 0);
      while (!other.results[0].shown) @(negedge clk);
      if (round == 0) while (!other.results[0].taken) @(negedge clk);
      repeat (5) @(negedge clk);
      if (other.results[0].taken == (round == 1)) fail("aborted result not where the round puts it");
      abort_context(other.ctx);
      repeat (24) @(negedge clk);
      if (other.job_done_count != 1)
        fail($sformatf("round %0d: result of an aborted occasion waits behind a held job", round));
      if (occ.results[0].shown) fail("held job shown before the check");
      occ.results[0].hold = 0;
      drain(20_000);
    end
  endtask

  // Watchdog
  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    foreach (all_occ[i])
      if (all_occ[i].expected.size() != 0)
        $display("  occasion %0d slot %0d jobs %0d taken %0d done %0d: %0d records missing",
                 all_occ[i].id, all_occ[i].slot, all_occ[i].jobs, all_occ[i].taken,
                 all_occ[i].job_done_count, all_occ[i].expected.size());
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

  initial begin
    automatic longint unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng = new(seed);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    phase_random(40, 0);
    $display("t=%0d: %s done, %0d errors", now, "phase_random", errors);
    phase_random(30, 1);
    $display("t=%0d: %s done, %0d errors", now, "phase_random", errors);
    phase_random(12, 2);
    $display("t=%0d: %s done, %0d errors", now, "phase_random", errors);
    phase_back_to_back();
    $display("t=%0d: %s done, %0d errors", now, "phase_back_to_back", errors);
    phase_overflow();
    $display("t=%0d: %s done, %0d errors", now, "phase_overflow", errors);
    phase_aborts();
    $display("t=%0d: %s done, %0d errors", now, "phase_aborts", errors);
    phase_drop_behind();
    $display("t=%0d: %s done, %0d errors", now, "phase_drop_behind", errors);

    for (int n = 0; n < 5000 && (core_queue[0].size() != 0 || core_queue[1].size() != 0); n++)
      @(negedge clk);
    repeat (5) @(negedge clk);
    foreach (all_occ[i]) begin
      if (!all_occ[i].record_seen) fail($sformatf("occasion %0d has no record", all_occ[i].id));
    end
    if (det_events != det_records) fail("ev_det_rec count differs");
    if (occ_events != occ_records) fail("ev_occ_rec count differs");
    foreach (slot_occ[s]) begin
      if (slot_occ[s] != null && slot_occ[s].job_done_count != slot_occ[s].taken)
        fail($sformatf("slot %0d: %0d job_done for %0d results", s, slot_occ[s].job_done_count,
                       slot_occ[s].taken));
    end
    errors += dut.u_chk.error_count;
    $display("occasions %0d, detection records %0d, occasion records %0d", all_occ.size(),
             det_records, occ_records);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
  end

endmodule
