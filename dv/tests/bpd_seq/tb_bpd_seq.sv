// Testbench of bpd_seq with behavioural ingest, search, front end, cores and post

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

// One occasion as the neighbours see it, with the times of its events
class Occasion;
  int id;
  int slot;
  int buffer;
  int ctx;
  int jobs;
  int skipped;
  int merged;
  int reason;
  int stream_cycles;
  int expand_cycles;
  bit expand_cancelled;

  int start_time = -1;
  int end_time = -1;
  int exp_time = -1;
  int abort_time = -1;
  int info_time = -1;
  int last_read_time = -1;
  int buf_release_time = -1;
  int slot_release_time = -1;
  int rec_time = -1;
  int quiet_time = -1;
  int issued;
  int done;
  int results;
  bit aborted;
  bit pushed;
  bit info_seen;

  // An abort while streaming hides the malformed reason, one past tlast does not
  function bit malformed();
    return reason != 0 && !(aborted && (end_time < 0 || abort_time <= end_time));
  endfunction
endclass

// One job on its way through the front end and a core
class Job;
  Occasion occ;
  int      index;
  int      core;
  int      decode_cycles;
  bit      cancelled;
endclass

module tb_bpd_seq;

  localparam int SLOTS = `BPD_NUM_OCC;
  localparam int CORES = `BPD_NUM_CORES;
  localparam int TIMEOUT_CYCLES = 600_000;
  localparam int RELEASE_SLACK = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   now = 0;

  always #5 clk = ~clk;
  always @(posedge clk) now <= now + 1;

  // DUT ports
  logic occ_start = 0;
  logic [1:0] occ_start_slot = 0;
  logic occ_start_buf = 0;
  logic occ_end = 0;
  logic [1:0] occ_end_slot = 0;
  logic [2:0] occ_end_reason = 0;
  logic occ_end_aborted = 0;
  wire [1:0] buf_release;
  logic [SLOTS*`BPD_OS_W-1:0] os_flat = '0;
  logic [SLOTS-1:0] os_owned = '0;
  logic abort_valid = 0;
  logic [2:0] abort_ctx = 0;
  wire [SLOTS-1:0] occ_release;
  logic exp_done = 0;
  logic exp_done_buf = 0;
  logic [6:0] exp_jobs = 0;
  logic [8:0] exp_skipped = 0;
  logic [8:0] exp_merged = 0;
  logic [17:0] exp_live_skipped_flat = '0;
  logic [17:0] exp_live_merged_flat = '0;
  wire [1:0] exp_cancel;
  wire job_rd_buf;
  wire [5:0] job_rd_idx;
  logic [`BPD_JD_W-1:0] job_rd_jd;
  wire fe_start;
  wire fe_core;
  wire [`BPD_JD_W-1:0] fe_jd;
  logic fz_done = 0;
  logic rr_done = 0;
  wire [CORES-1:0] ld_done;
  logic [CORES-1:0] core_ld_ready;
  logic [CORES-1:0] core_idle;
  wire cancel_valid;
  wire [SLOTS-1:0] cancel_occ;
  logic [CORES-1:0] core_drop = '0;
  logic [CORES*2-1:0] core_drop_slot_flat = '0;
  wire post_occ_push;
  wire [1:0] post_occ_slot;
  wire post_info_valid;
  wire [1:0] post_info_slot;
  wire [6:0] post_info_jobs;
  wire [8:0] post_info_skipped;
  wire [8:0] post_info_merged;
  wire [2:0] post_info_reason;
  wire [SLOTS*9-1:0] live_skipped_flat;
  wire [SLOTS*9-1:0] live_merged_flat;
  logic job_done = 0;
  logic [1:0] job_done_slot = 0;
  logic rec_sent = 0;
  logic [1:0] rec_sent_slot = 0;

  bpd_seq dut (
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
      .exp_skipped          (exp_skipped),
      .exp_merged           (exp_merged),
      .exp_live_skipped_flat(exp_live_skipped_flat),
      .exp_live_merged_flat (exp_live_merged_flat),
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

  Prng     rng;
  int      errors = 0;
  int      next_id = 0;
  Occasion all_occ     [$];
  Occasion slot_occ    [SLOTS];
  Occasion buf_occ     [2];
  Occasion post_order  [$];
  Job      core_jobs   [CORES][$];
  Job      results     [$];
  Job      fe_job;
  int      fe_finished = -1;
  int      fast_cores = 0;
  int      core_choices[CORES];
  int      idle_choices = 0;
  int      core_drops = 0;

  function automatic void fail(string message);
    errors++;
    $error("t=%0d: %s", now, message);
  endfunction

  // Search table: the descriptor names the occasion and the job
  always @(*) begin
    job_rd_jd = '0;
    if (buf_occ[job_rd_buf] != null) begin
      job_rd_jd[`BPD_JD_CINIT] = 31'(buf_occ[job_rd_buf].id * 64 + int'(job_rd_idx));
      job_rd_jd[`BPD_JD_BUF] = job_rd_buf;
    end
  end

  // Core state as bpd_seq sees it
  // always_comb runs once at time zero, which the queue sizes alone would
  // never trigger in a four-state simulator.
  always_comb begin
    for (int c = 0; c < CORES; c++) begin
      core_ld_ready[c] = core_jobs[c].size() < 2;
      core_idle[c] = core_jobs[c].size() == 0;
    end
  end

  logic [CORES-1:0] ready_seen;
  logic [CORES-1:0] idle_seen;
  always @(posedge clk) begin
    ready_seen <= core_ld_ready;
    idle_seen  <= core_idle;
  end

  // Front end and core loads
  // The drop of an aborted job and the next fe_start can come at one edge.
  // Both are handled in this block, the drop first, because two blocks would
  // race on fe_job.
  always @(posedge clk) begin
    if (rst_n && ld_done != 0) begin
      if (fe_job == null) fail("ld_done without a front-end job");
      else begin
        if (fe_job.occ.aborted && fe_job.occ.abort_time + 2 < now)
          fail("job of an aborted occasion loaded");
        fe_job.decode_cycles = fast_cores ? rng.range(5, 30) : rng.range(60, 300);
        core_jobs[fe_core].push_back(fe_job);
        fe_job = null;
      end
    end

    // A job of an aborted occasion leaves the front end without a load, and
    // bpd_seq counts it done itself.
    if (rst_n && fe_finished >= 0 && now == fe_finished + 1 && fe_job != null && ld_done == 0) begin
      if (!fe_job.occ.aborted) fail("front-end job neither loaded nor dropped");
      fe_job.occ.done++;
      fe_job = null;
    end

    if (rst_n && fe_start) begin
      automatic Occasion occ = slot_occ[fe_jd[`BPD_JD_OCC]];
      int expected_core;
      automatic int index = int'(fe_jd[`BPD_JD_JOB]);
      if (occ == null) begin
        fail("fe_start for a free slot");
      end else begin
        if (occ.exp_time < 0 || occ.end_time < 0) fail("job issued before exp_done and tlast");
        if (occ.aborted && occ.abort_time + 2 < now) fail("job of an aborted occasion issued");
        if (index != occ.issued) fail($sformatf("occasion %0d: job %0d issued for %0d", occ.id,
                                                index, occ.issued));
        if (fe_jd[`BPD_JD_CINIT] != 31'(occ.id * 64 + index)) fail("descriptor of another job");
        foreach (all_occ[i]) begin
          automatic Occasion other = all_occ[i];
          if (other.id < occ.id && !other.aborted && !other.malformed()
              && other.issued < other.jobs && other.start_time >= 0)
            fail($sformatf("occasion %0d issued ahead of occasion %0d", occ.id, other.id));
        end
        occ.issued++;
      end
      // The choice was made on the cores' state of the cycle before
      if (idle_seen[0] && ready_seen[0]) expected_core = 0;
      else if (idle_seen[1] && ready_seen[1]) expected_core = 1;
      else if (ready_seen[0]) expected_core = 0;
      else expected_core = 1;
      if (!ready_seen[fe_core]) fail("core without ld_ready chosen");
      if (fe_core != expected_core) fail($sformatf("core %0d chosen, expected %0d", fe_core,
                                                   expected_core));
      if (idle_seen[fe_core]) idle_choices++;
      core_choices[fe_core]++;
      fe_job = new();
      fe_job.occ = occ;
      fe_job.index = index;
      fe_job.core = fe_core;
    end
  end

  // Front-end stand-in: bpd_frozen and bpd_rrc finish on their own time
  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && fe_start) begin
        automatic int fz = rng.range(1, 40);
        automatic int rr = rng.range(1, 60);
        automatic Occasion occ = slot_occ[fe_jd[`BPD_JD_OCC]];
        for (int t = 1; t <= (fz > rr ? fz : rr); t++) begin
          @(negedge clk);
          fz_done = (t == fz);
          rr_done = (t == rr);
          if (t == rr && occ != null) occ.last_read_time = now;
        end
        @(negedge clk);
        fz_done = 0;
        rr_done = 0;
        fe_finished = now;
      end
    end
  end

  // Cores: the oldest job decodes and a cancel ends it early with a result.
  // A cancelled job behind it leaves at once through core_drop, one a cycle.
  initial begin
    forever begin
      @(negedge clk);
      core_drop = '0;
      if (!rst_n) continue;
      for (int c = 0; c < CORES; c++) begin
        for (int i = 1; i < core_jobs[c].size(); i++) begin
          if (core_jobs[c][i].cancelled) begin
            core_drop[c] = 1'b1;
            core_drop_slot_flat[c*2+:2] = core_jobs[c][i].occ.slot[1:0];
            core_jobs[c][i].occ.done++;
            core_jobs[c].delete(i);
            core_drops++;
            break;
          end
        end
        if (core_jobs[c].size() == 0) continue;
        if (core_jobs[c][0].decode_cycles > 0 && !core_jobs[c][0].cancelled) begin
          core_jobs[c][0].decode_cycles--;
          continue;
        end
        results.push_back(core_jobs[c].pop_front());
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && cancel_valid) begin
      for (int c = 0; c < CORES; c++)
        for (int i = 0; i < core_jobs[c].size(); i++)
          if (cancel_occ[core_jobs[c][i].occ.slot]) core_jobs[c][i].cancelled = 1;
    end
  end

  // Post stand-in: job_done per result, records in acceptance order
  initial begin
    forever begin
      @(negedge clk);
      job_done = 0;
      rec_sent = 0;
      if (!rst_n) continue;
      if (results.size() != 0 && rng.chance(70)) begin
        automatic Job job = results.pop_front();
        job_done = 1;
        job_done_slot = job.occ.slot[1:0];
        job.occ.done++;
        job.occ.results++;
      end
      // The oldest record, or an ABORTED one
      foreach (post_order[i]) begin
        automatic Occasion occ = post_order[i];
        automatic bit finished = occ.info_seen && (occ.malformed() || occ.results == occ.jobs);
        if (occ.aborted || (i == 0 && finished)) begin
          if (rng.chance(40)) begin
            rec_sent = 1;
            rec_sent_slot = occ.slot[1:0];
            occ.rec_time = now;
            post_order.delete(i);
          end
          break;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && post_occ_push) begin
      automatic Occasion occ = slot_occ[post_occ_slot];
      if (occ == null || occ.pushed) fail("post_occ_push without an occasion");
      else begin
        occ.pushed = 1;
        post_order.push_back(occ);
      end
    end
    if (rst_n && post_info_valid) begin
      automatic Occasion occ = slot_occ[post_info_slot];
      if (occ == null) fail("post_info for a free slot");
      else begin
        occ.info_seen = 1;
        occ.info_time = now;
        if (occ.aborted && occ.abort_time + 2 < now) fail("post_info of an aborted occasion");
        if (occ.malformed()) begin
          if (post_info_reason != occ.reason[2:0] || post_info_jobs != 0
              || post_info_skipped != 0 || post_info_merged != 0)
            fail($sformatf("occasion %0d: malformed outcome wrong", occ.id));
        end else if (post_info_reason != 0 || post_info_jobs != occ.jobs[6:0]
                     || post_info_skipped != occ.skipped[8:0] || post_info_merged != occ.merged[8:0])
          fail($sformatf("occasion %0d: outcome %0d/%0d/%0d, expected %0d/%0d/%0d", occ.id,
                         post_info_jobs, post_info_skipped, post_info_merged, occ.jobs,
                         occ.skipped, occ.merged));
      end
    end
  end

  // Cancels and releases
  // A buffer can be released in the cycle of its exp_cancel, so the cancels
  // are checked first, in the same block, while the buffer still has its owner.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < 2; b++) begin
        if (exp_cancel[b]) begin
          if (buf_occ[b] == null) fail("exp_cancel of a free buffer");
          else if (!buf_occ[b].aborted && !buf_occ[b].malformed()) fail("exp_cancel of a live occasion");
        end
      end
      if (cancel_valid) begin
        for (int s = 0; s < SLOTS; s++) begin
          automatic bit want = slot_occ[s] != null && slot_occ[s].aborted && slot_occ[s].rec_time < 0;
          if (cancel_occ[s] && (slot_occ[s] == null || !slot_occ[s].aborted))
            fail($sformatf("cancel of slot %0d, not aborted", s));
          if (want && !cancel_occ[s] && slot_occ[s].abort_time + 3 > now)
            fail($sformatf("slot %0d aborted but not cancelled", s));
        end
      end

      // Releases, each against its rule
      for (int b = 0; b < 2; b++) begin
        if (buf_release[b]) begin
          automatic Occasion occ = buf_occ[b];
          int due;
          if (occ == null) fail("release of a free buffer");
          else begin
            if (occ.end_time < 0) fail($sformatf("buffer of occasion %0d released before tlast", occ.id));
            if (occ.aborted) due = occ.abort_time > occ.end_time ? occ.abort_time : occ.end_time;
            else if (occ.malformed()) due = occ.end_time;
            else if (occ.jobs == 0) due = occ.exp_time > occ.end_time ? occ.exp_time : occ.end_time;
            else begin
              due = occ.last_read_time;
              if (occ.issued != occ.jobs || due < 0)
                fail($sformatf("buffer of occasion %0d released before its last job was read", occ.id));
            end
            if (occ.last_read_time > now) fail("buffer released while a job reads it");
            if (!occ.aborted && now > due + RELEASE_SLACK)
              fail($sformatf("buffer of occasion %0d released %0d cycles late", occ.id, now - due));
            occ.buf_release_time = now;
            buf_occ[b] = null;
          end
        end
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (occ_release[s]) begin
          automatic Occasion occ = slot_occ[s];
          automatic int dropping = 0;
          if (occ == null) fail("release of a free slot");
          else begin
            if (occ.rec_time < 0 || occ.end_time < 0) fail("slot released before record or tlast");
            // A dropped front-end job is counted by the loads block at this
            // same edge, which may run before or after this one.
            if (fe_job != null && fe_job.occ == occ && fe_finished >= 0 && now == fe_finished + 1
                && ld_done == 0)
              dropping = 1;
            if (occ.done + dropping != occ.issued)
              fail($sformatf("slot of occasion %0d released with %0d of %0d jobs done", occ.id,
                             occ.done + dropping, occ.issued));
            if (occ.buf_release_time < 0) fail("slot released before its buffer");
            occ.slot_release_time = now;
            slot_occ[s] = null;
            os_owned[s] = 1'b0;
          end
        end
      end
    end
  end

  // A slot is released soon after its tlast, its record, its buffer and its
  // last job, also when a core dropped that job
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        automatic Occasion occ = slot_occ[s];
        if (occ != null && occ.end_time >= 0 && occ.rec_time >= 0 && occ.buf_release_time >= 0
            && occ.done == occ.issued && !(fe_job != null && fe_job.occ == occ)) begin
          if (occ.quiet_time < 0) occ.quiet_time = now;
          else if (now > occ.quiet_time + RELEASE_SLACK)
            fail($sformatf("slot of occasion %0d not released %0d cycles after its last job", occ.id,
                           now - occ.quiet_time));
        end else if (occ != null) begin
          occ.quiet_time = -1;
        end
      end
    end
  end

  // Search stand-in, one expansion per buffer
  for (genvar b = 0; b < 2; b++) begin : g_search
    initial begin
      forever begin
        Occasion occ;
        @(negedge clk);
        if (!rst_n || !(occ_start && occ_start_buf == b)) continue;
        occ = slot_occ[occ_start_slot];
        exp_live_skipped_flat[b*9+:9] = 0;
        exp_live_merged_flat[b*9+:9] = 0;
        for (int t = 0; t < occ.expand_cycles; t++) begin
          @(negedge clk);
          if (exp_cancel[b]) begin
            occ.expand_cancelled = 1;
            break;
          end
          exp_live_skipped_flat[b*9+:9] = 9'(occ.skipped * t / occ.expand_cycles);
          exp_live_merged_flat[b*9+:9] = 9'(occ.merged * t / occ.expand_cycles);
        end
        if (occ.expand_cancelled) continue;
        while (exp_done) @(negedge clk);
        exp_done = 1;
        exp_done_buf = b;
        exp_jobs = occ.jobs[6:0];
        exp_skipped = occ.skipped[8:0];
        exp_merged = occ.merged[8:0];
        occ.exp_time = now;
        @(negedge clk);
        exp_done = 0;
      end
    end
  end

  // Ingest stand-in: one occasion streams at a time
  task automatic stream(Occasion occ, int abort_at);
    int slot = -1;
    int buffer = -1;
    while (slot < 0 || buffer < 0) begin
      @(negedge clk);
      slot = -1;
      buffer = -1;
      for (int s = SLOTS - 1; s >= 0; s--) if (slot_occ[s] == null) slot = s;
      for (int b = 1; b >= 0; b--) if (buf_occ[b] == null) buffer = b;
    end
    occ.slot = slot;
    occ.buffer = buffer;
    slot_occ[slot] = occ;
    buf_occ[buffer] = occ;
    all_occ.push_back(occ);
    os_flat[slot*`BPD_OS_W+:`BPD_OS_W] = '0;
    os_flat[slot*`BPD_OS_W+:3] = occ.ctx[2:0];
    os_owned[slot] = 1'b1;
    occ_start = 1;
    occ_start_slot = slot[1:0];
    occ_start_buf = buffer[0];
    occ.start_time = now;
    if (abort_at == 0) abort(occ.ctx);
    else @(negedge clk);
    occ_start = 0;
    for (int t = 1; t < occ.stream_cycles; t++) begin
      if (abort_at == t) abort(occ.ctx);
      else @(negedge clk);
    end
    occ_end = 1;
    occ_end_slot = slot[1:0];
    occ_end_reason = occ.reason[2:0];
    occ_end_aborted = occ.aborted;
    occ.end_time = now;
    if (abort_at == occ.stream_cycles) abort(occ.ctx);
    else @(negedge clk);
    occ_end = 0;
    occ_end_aborted = 0;
  endtask

  // ABORT of a context: every occasion of it without a record is ended
  task automatic abort(int ctx);
    foreach (all_occ[i]) begin
      Occasion occ = all_occ[i];
      if (occ.ctx == ctx && occ.slot_release_time < 0 && occ.rec_time < 0 && !occ.aborted) begin
        occ.aborted = 1;
        occ.abort_time = now;
      end
    end
    abort_valid = 1;
    abort_ctx = ctx[2:0];
    @(negedge clk);
    abort_valid = 0;
  endtask

  function automatic Occasion make_occasion(int jobs, int reason);
    Occasion occ = new();
    occ.id = next_id++;
    occ.ctx = rng.range(0, 7);
    occ.jobs = reason != 0 ? rng.range(0, 3) : jobs;
    occ.reason = reason;
    occ.skipped = rng.range(0, 200);
    occ.merged = rng.range(0, 200);
    occ.stream_cycles = rng.range(2, 120);
    occ.expand_cycles = rng.range(1, 150);
    return occ;
  endfunction

  task automatic drain(int limit);
    int start = now;
    forever begin
      bit busy = 0;
      foreach (all_occ[i]) if (all_occ[i].slot_release_time < 0) busy = 1;
      if (!busy) break;
      if (now - start > limit) begin
        fail("occasions not released at the end of a phase");
        foreach (all_occ[i])
          if (all_occ[i].slot_release_time < 0)
            $display("  occasion %0d slot %0d: jobs %0d issued %0d done %0d rec %0d aborted %0d",
                     all_occ[i].id, all_occ[i].slot, all_occ[i].jobs, all_occ[i].issued,
                     all_occ[i].done, all_occ[i].rec_time, all_occ[i].aborted);
        break;
      end
      @(negedge clk);
    end
  endtask

  task automatic phase_random(int count);
    for (int n = 0; n < count; n++) begin
      int kind = rng.range(0, 9);
      Occasion occ;
      if (kind == 0) occ = make_occasion(0, 0);
      else if (kind == 1) occ = make_occasion(0, rng.range(1, 5));
      else occ = make_occasion(rng.range(1, 10), 0);
      stream(occ, -1);
      repeat (rng.range(0, 40)) @(negedge clk);
    end
    drain(200_000);
  endtask

  task automatic phase_back_to_back();
    for (int n = 0; n < 16; n++) begin
      Occasion occ = (n % 2 == 0) ? make_occasion(0, 0) : make_occasion(0, n % 5 + 1);
      occ.stream_cycles = rng.range(1, 4);
      occ.expand_cycles = rng.range(1, 8);
      stream(occ, -1);
    end
    drain(20_000);
  endtask

  // Aborts at every stage of an occasion
  task automatic phase_aborts();
    Occasion occ;
    // While streaming, in the first-beat cycle and in the tlast cycle
    occ = make_occasion(6, 0);
    occ.expand_cycles = 200;
    stream(occ, 5);
    occ = make_occasion(4, 0);
    stream(occ, 0);
    occ = make_occasion(4, 0);
    stream(occ, occ.stream_cycles);
    drain(50_000);

    // Past tlast before the expansion ends
    occ = make_occasion(5, 0);
    occ.expand_cycles = 300;
    occ.stream_cycles = 10;
    stream(occ, -1);
    repeat (20) @(negedge clk);
    abort(occ.ctx);
    drain(50_000);

    // With jobs queued, in the front end and in the cores
    for (int n = 0; n < 12; n++) begin
      occ = make_occasion(10, 0);
      occ.expand_cycles = 5;
      occ.stream_cycles = 5;
      stream(occ, -1);
      while (occ.issued < 1 + n % 5) @(negedge clk);
      repeat (rng.range(0, 40)) @(negedge clk);
      abort(occ.ctx);
      repeat (rng.range(0, 100)) @(negedge clk);
    end
    drain(100_000);

    // A malformed occasion aborted past tlast, and two occasions of one
    // context aborted together
    occ = make_occasion(0, 4);
    occ.expand_cycles = 300;
    stream(occ, -1);
    abort(occ.ctx);
    begin
      Occasion first = make_occasion(8, 0);
      Occasion second = make_occasion(8, 0);
      second.ctx = first.ctx;
      first.stream_cycles = 5;
      second.stream_cycles = 5;
      stream(first, -1);
      stream(second, -1);
      while (first.issued < 2) @(negedge clk);
      abort(first.ctx);
    end
    drain(100_000);
  endtask

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

  initial begin
    automatic longint unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng = new(seed);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    phase_random(60);
    $display("t=%0d: random occasions done, %0d errors", now, errors);
    fast_cores = 1;
    phase_random(60);
    $display("t=%0d: random occasions with fast cores done, %0d errors", now, errors);
    phase_back_to_back();
    $display("t=%0d: jobless and malformed back to back done, %0d errors", now, errors);
    fast_cores = 0;
    phase_aborts();
    $display("t=%0d: aborts done, %0d errors", now, errors);

    foreach (all_occ[i]) begin
      automatic Occasion occ = all_occ[i];
      if (!occ.aborted && !occ.malformed() && occ.issued != occ.jobs)
        fail($sformatf("occasion %0d: %0d of %0d jobs issued", occ.id, occ.issued, occ.jobs));
      if (occ.buf_release_time < 0) fail($sformatf("occasion %0d kept its buffer", occ.id));
    end
    if (idle_choices == 0 || core_choices[0] == 0 || core_choices[1] == 0)
      fail("core choice not exercised");
    if (core_drops == 0) fail("no job dropped by a core");
    errors += dut.u_chk.error_count;
    $display("occasions %0d, jobs on core 0 %0d, core 1 %0d, on an idle core %0d, dropped %0d",
             all_occ.size(), core_choices[0], core_choices[1], idle_choices, core_drops);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
  end

endmodule
