// Decoder core against the bit-exact model

`timescale 1ns / 1ps

`include "bpd_defs.vh"

interface bpd_core_if (input logic clk);
  logic rst_n;
  logic cb_wr_en;
  logic [`BPD_CB_ADDR_W-1:0] cb_wr_addr;
  logic [`BPD_CB_DATA_W-1:0] cb_wr_data;
  logic fd_wr_en;
  logic [`BPD_FD_W-1:0] fd_wr_data;
  logic ld_done;
  logic [`BPD_JD_W-1:0] ld_jd;
  logic ld_ready;
  logic idle;
  logic cancel_valid;
  logic [`BPD_NUM_OCC-1:0] cancel_occ;
  logic drop_valid;
  logic [`BPD_OCC_W-1:0] drop_slot;
  logic res_valid;
  logic res_ready;
  logic [`BPD_JD_W-1:0] res_jd;
  logic [`BPD_RES_W-1:0] res_data;
endinterface

module tb_bpd_core;
  import bpd_model_dec_pkg::*;

  localparam int CANCEL_LIMIT = 32;
  localparam int DECODE_LIMIT = 1600;
  localparam int STALL_LIMIT = 20000;
  localparam longint RUN_LIMIT = 5_000_000;

  logic clk = 0;
  always #8 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  bpd_core_if bus (clk);

  bpd_core dut (
      .clk         (clk),
      .rst_n       (bus.rst_n),
      .cb_wr_en    (bus.cb_wr_en),
      .cb_wr_addr  (bus.cb_wr_addr),
      .cb_wr_data  (bus.cb_wr_data),
      .fd_wr_en    (bus.fd_wr_en),
      .fd_wr_data  (bus.fd_wr_data),
      .ld_done     (bus.ld_done),
      .ld_jd       (bus.ld_jd),
      .ld_ready    (bus.ld_ready),
      .idle        (bus.idle),
      .cancel_valid(bus.cancel_valid),
      .cancel_occ  (bus.cancel_occ),
      .drop_valid  (bus.drop_valid),
      .drop_slot   (bus.drop_slot),
      .res_valid   (bus.res_valid),
      .res_ready   (bus.res_ready),
      .res_jd      (bus.res_jd),
      .res_data    (bus.res_data)
  );

  int failures = 0;
  int checks = 0;

  function automatic void expect_true(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      $display("FAIL @%0d: %s", cycle, what);
    end
  endfunction

  // One job with its stimulus and expected result

  class core_job;
    string name;
    int a, al, n, k, e, mode, list_size, occ;
    bit [30:0] cinit;
    bit [15:0] rntis[4];
    bit [3:0] mask;
    int ch[512];
    bit [`BPD_FD_W-1:0] fd;
    bit [`BPD_JD_W-1:0] jd;
    bpd_dec_result_t expected;
    bit must_cancel;
    bit may_cancel;
    longint cancel_cycle;
    bit dropped;
    longint load_cycle;
    longint result_cycle;
    bit loaded;
    bit retired;

    function new(string name, int a, int al, int list_size, int soft_bits[], bit [30:0] cinit,
                 bit [15:0] rntis[4], bit [3:0] mask, int occ, int job_index);
      bit info[512];
      int pos[164];
      this.name = name;
      this.a = a;
      this.al = al;
      this.list_size = list_size;
      this.cinit = cinit;
      this.rntis = rntis;
      this.mask = mask;
      this.occ = occ;
      bpd_code_params(a, al, n, k, e, mode);
      bpd_frozen_set(n, k, e, mode, info, pos);
      bpd_channel_llrs(soft_bits, e, n, mode, cinit, ch);
      fd = bpd_fd_pack(n, k, info, pos);
      jd = bpd_jd_pack(occ, job_index, a, al, cinit, mask, list_size, rntis);
      expected = bpd_decode(ch, n, k, a, list_size, rntis, mask, info, pos);
    endfunction
  endclass

  // Loads the spare half whenever it is free

  class core_driver;
    virtual bpd_core_if vif;
    core_job pending[$];
    bit gaps;
    bit verbose;

    function new(virtual bpd_core_if vif);
      this.vif = vif;
    endfunction

    task run();
      forever begin
        core_job job;
        int words[$];
        int fd_slot;
        @(negedge vif.clk);
        if (pending.size() == 0 || !vif.ld_ready || !vif.rst_n) continue;
        job = pending.pop_front();
        for (int w = 0; w < job.n / 8; w++) words.push_back(w);
        words.shuffle();
        fd_slot = $urandom_range(0, words.size());
        for (int slot = 0; slot <= words.size(); slot++) begin
          if (slot == fd_slot) begin
            vif.fd_wr_en = 1;
            vif.fd_wr_data = job.fd;
            @(negedge vif.clk);
            vif.fd_wr_en = 0;
          end
          if (slot < words.size()) begin
            vif.cb_wr_en = 1;
            vif.cb_wr_addr = 6'(words[slot]);
            for (int i = 0; i < 8; i++) vif.cb_wr_data[8 * i +: 8] = 8'(job.ch[8 * words[slot] + i]);
            @(negedge vif.clk);
            vif.cb_wr_en = 0;
            vif.cb_wr_data = '0;
          end
          if (gaps && $urandom_range(0, 3) == 0) repeat ($urandom_range(1, 3)) @(negedge vif.clk);
        end
        vif.ld_done = 1;
        vif.ld_jd = job.jd;
        job.load_cycle = cycle + 1;
        if (verbose) $display("@%0d load job %0d %s", cycle, job.jd[`BPD_JD_JOB], job.name);
        job.loaded = 1;
        @(negedge vif.clk);
        vif.ld_done = 0;
        vif.ld_jd = '0;
      end
    endtask
  endclass

  // Takes results under random backpressure and compares them

  class core_scoreboard;
    virtual bpd_core_if vif;
    core_job expected[$];
    int ready_percent = 100;
    int ready_override = -1;
    int cancelled_seen = 0;
    int dropped_seen = 0;
    int cancel_latency = 0;
    int retired = 0;
    longint last_progress = 0;

    function new(virtual bpd_core_if vif);
      this.vif = vif;
    endfunction

    // A cancelled job ends within the limit, whatever the consumer does
    function void note_latency(core_job job, string how);
      longint latency = job.result_cycle - job.cancel_cycle;
      if (latency > cancel_latency) cancel_latency = int'(latency);
      expect_true(latency <= CANCEL_LIMIT, $sformatf("%s: %s %0d cycles after the cancel", job.name, how,
                                                     latency));
    endfunction

    // A drop takes the newest cancelled job of its slot, never the one whose
    // result is showing
    function void take_drop(bit [`BPD_OCC_W-1:0] slot);
      int index = -1;
      foreach (expected[i]) begin
        if (expected[i].loaded && expected[i].must_cancel && expected[i].occ == int'(slot) &&
            !(i == 0 && vif.res_valid))
          index = i;
      end
      if (index < 0) begin
        expect_true(0, $sformatf("drop of slot %0d without a cancelled job of it", slot));
        return;
      end
      expected[index].result_cycle = cycle;
      expected[index].dropped = 1;
      expected[index].retired = 1;
      dropped_seen++;
      note_latency(expected[index], "drop");
      expected.delete(index);
      last_progress = cycle;
    endfunction

    function void check(core_job job, bit [`BPD_RES_W-1:0] res, bit [`BPD_JD_W-1:0] res_jd);
      bit cancelled = res[`BPD_RES_CANCELLED];
      bit detected = res[`BPD_RES_DETECTED];
      string what = $sformatf("%s (A=%0d AL=%0d L=%0d mask %b)", job.name, job.a, job.al,
                              job.list_size, job.mask);
      expect_true(res_jd == job.jd, $sformatf("%s: res_jd job %0d occ %0d, loaded job %0d occ %0d", what,
                                              res_jd[`BPD_JD_JOB], res_jd[`BPD_JD_OCC],
                                              job.jd[`BPD_JD_JOB], job.jd[`BPD_JD_OCC]));
      // A decode that ends as the cancel arrives may report its result
      if (job.must_cancel && !(!cancelled && job.result_cycle <= job.cancel_cycle + 1)) begin
        expect_true(cancelled, {what, ": CANCELLED missing"});
        expect_true(!detected, {what, ": cancelled result reports a detection"});
        cancelled_seen++;
        note_latency(job, "cancelled result");
        return;
      end
      if (job.may_cancel && cancelled) return;
      expect_true(!cancelled, {what, ": unexpected CANCELLED"});
      expect_true(detected == job.expected.detected,
                  $sformatf("%s: detected %0d, model %0d", what, detected, job.expected.detected));
      if (detected && job.expected.detected) begin
        expect_true(int'(res[`BPD_RES_RNTI_IDX]) == job.expected.rnti_idx,
                    $sformatf("%s: RNTI index %0d, model %0d", what, res[`BPD_RES_RNTI_IDX],
                              job.expected.rnti_idx));
        expect_true(int'(res[`BPD_RES_METRIC]) == job.expected.metric,
                    $sformatf("%s: metric %0d, model %0d", what, res[`BPD_RES_METRIC],
                              job.expected.metric));
        expect_true(res[`BPD_RES_PAYLOAD] == job.expected.payload,
                    $sformatf("%s: payload %h, model %h", what, res[`BPD_RES_PAYLOAD],
                              job.expected.payload));
      end
    endfunction

    // Outputs seen at a falling edge hold until the next rising edge, so the
    // handshake of that edge uses the ready chosen now
    task run();
      forever begin
        @(negedge vif.clk);
        vif.res_ready = ($urandom_range(1, 100) <= (ready_override >= 0 ? ready_override : ready_percent));
        if (vif.drop_valid) take_drop(vif.drop_slot);
        if (vif.res_valid && vif.res_ready) begin
          core_job job;
          if (expected.size() == 0) begin
            expect_true(0, "result with no job loaded");
          end else begin
            job = expected.pop_front();
            job.result_cycle = cycle;
            job.retired = 1;
            check(job, vif.res_data, vif.res_jd);
          end
          retired++;
          last_progress = cycle;
        end
      end
    endtask
  endclass

  core_driver driver;
  core_scoreboard scoreboard;
  int job_count = 0;
  int saturated_jobs = 0;
  int detected_jobs = 0;

  // Stimulus helpers

  function automatic void payload_random(int a, output bit [139:0] payload);
    payload = '0;
    for (int i = 0; i < a; i++) payload[i] = $urandom_range(0, 1);
  endfunction

  function automatic void rntis_random(output bit [15:0] rntis[4]);
    for (int i = 0; i < 4; i++) rntis[i] = 16'($urandom);
    for (int i = 1; i < 4; i++)
      for (int j = 0; j < i; j++) if (rntis[i] == rntis[j]) rntis[i] = rntis[i] ^ 16'h5a5a;
  endfunction

  function automatic void coded_soft(bit [139:0] payload, int a, bit [15:0] rnti, int al, bit [30:0] cinit,
                                     int amplitude, real sigma, output int soft_bits[]);
    bit cw[];
    int unsigned state = $urandom;
    bpd_encode_dci(payload, a, rnti, al, cinit, cw);
    bpd_soft_bits(cw, amplitude, sigma, state, soft_bits);
  endfunction

  function automatic core_job make_job(string name, int a, int al, int list_size, int soft_bits[],
                                       bit [30:0] cinit, bit [15:0] rntis[4], bit [3:0] mask, int occ);
    core_job job = new(name, a, al, list_size, soft_bits, cinit, rntis, mask, occ, job_count % 64);
    job_count++;
    if (job.expected.detected) detected_jobs++;
    if (bpd_stat_max_metric >= 4095) saturated_jobs++;
    return job;
  endfunction

  function automatic int a_random(int al);
    return $urandom_range(12, (al == 1) ? 84 : 140);
  endfunction

  task automatic submit(core_job job);
    scoreboard.expected.push_back(job);
    driver.pending.push_back(job);
  endtask

  task automatic drain();
    while (scoreboard.expected.size() != 0 || driver.pending.size() != 0) @(negedge clk);
    while (!bus.idle) @(negedge clk);
  endtask

  task automatic wait_loaded(core_job job);
    while (!job.loaded) @(negedge clk);
  endtask

  task automatic pulse_cancel(bit [3:0] slots);
    @(negedge clk);
    bus.cancel_valid = 1;
    bus.cancel_occ = slots;
    @(negedge clk);
    bus.cancel_valid = 0;
    bus.cancel_occ = '0;
  endtask

  // Mark the jobs of the slots, return the cycle the core sees the cancel
  function automatic longint mark_cancel(bit [3:0] slots);
    foreach (scoreboard.expected[i]) begin
      core_job job = scoreboard.expected[i];
      if (slots[job.occ] && job.loaded) begin
        job.must_cancel = 1;
        job.cancel_cycle = cycle + 2;
      end
    end
    return cycle + 2;
  endfunction

  // Test phases

  task automatic phase_throughput();
    int als[3] = '{4, 8, 16};
    int measured[3];
    bit [15:0] rntis[4];
    bit [139:0] payload;
    int soft_bits[];
    scoreboard.ready_percent = 100;
    foreach (als[i]) begin
      core_job job;
      bit [30:0] cinit = 31'($urandom);
      drain();
      rntis_random(rntis);
      payload_random(140, payload);
      coded_soft(payload, 140, rntis[1], als[i], cinit, 8, 6.0, soft_bits);
      job = make_job($sformatf("cycles AL%0d", als[i]), 140, als[i], 8, soft_bits, cinit, rntis, 4'b0011, 0);
      submit(job);
      while (!bus.res_valid) @(negedge clk);
      measured[i] = int'(cycle - job.load_cycle);
      drain();
    end
    foreach (als[i]) begin
      $display("cycles AL%0d %0d", als[i], measured[i]);
      expect_true(measured[i] <= DECODE_LIMIT,
                  $sformatf("AL%0d decode takes %0d cycles, above %0d", als[i], measured[i], DECODE_LIMIT));
    end
  endtask

  task automatic phase_directed();
    int als[5] = '{1, 2, 4, 8, 16};
    int found;
    bit [15:0] rntis[4];
    bit [139:0] payload;
    int soft_bits[];
    bit [30:0] cinit;
    scoreboard.ready_percent = 70;

    // All-zero and full-scale channel LLRs, every code length and mode
    foreach (als[i]) begin
      int sizes[2] = '{12, (als[i] == 1) ? 84 : 140};
      foreach (sizes[j]) begin
        int e = 108 * als[i];
        rntis_random(rntis);
        cinit = 31'($urandom);
        soft_bits = new[e];
        foreach (soft_bits[s]) soft_bits[s] = 0;
        submit(make_job("all-zero", sizes[j], als[i], 8, soft_bits, cinit, rntis, 4'b1111, 0));
        foreach (soft_bits[s]) soft_bits[s] = 31;
        submit(make_job("full-scale +31", sizes[j], als[i], 4, soft_bits, cinit, rntis, 4'b1111, 1));
        foreach (soft_bits[s]) soft_bits[s] = -32;
        submit(make_job("full-scale -32", sizes[j], als[i], 8, soft_bits, cinit, rntis, 4'b1111, 0));
        foreach (soft_bits[s]) soft_bits[s] = $urandom_range(0, 1) ? 31 : -32;
        submit(make_job("full-scale random", sizes[j], als[i], 8, soft_bits, cinit, rntis, 4'b1111, 1));
        submit(make_job("full-scale random L1", sizes[j], als[i], 1, soft_bits, cinit, rntis, 4'b1111, 0));
        payload_random(sizes[j], payload);
        coded_soft(payload, sizes[j], rntis[2], als[i], cinit, 31, 0.0, soft_bits);
        submit(make_job("full-scale DCI", sizes[j], als[i], 8, soft_bits, cinit, rntis, 4'b0100, 1));
        coded_soft(payload, sizes[j], rntis[3], als[i], cinit, 31, 24.0, soft_bits);
        submit(make_job("full-scale DCI, heavy noise", sizes[j], als[i], 8, soft_bits, cinit, rntis,
                        4'b1000, 0));
      end
    end

    // DCI under an RNTI outside the mask
    rntis_random(rntis);
    cinit = 31'($urandom);
    payload_random(60, payload);
    coded_soft(payload, 60, rntis[3], 4, cinit, 12, 0.0, soft_bits);
    submit(make_job("RNTI outside the mask", 60, 4, 8, soft_bits, cinit, rntis, 4'b0111, 0));
    expect_true(!scoreboard.expected[$].expected.detected, "model detects an RNTI outside the mask");

    // The last information bit is the last CRC bit, so a list path with it
    // flipped passes under r1 = r2 ^ 1. Search for candidates where it survives.
    found = 0;
    for (int trial = 0; trial < 6; trial++) begin
      int al = als[trial % 5];
      int a = (al == 1) ? 40 : 100;
      core_job both, only_r1;
      for (int attempt = 0; attempt < 80; attempt++) begin
        rntis_random(rntis);
        rntis[0] = rntis[3] ^ 16'h0001;
        cinit = 31'($urandom);
        payload_random(a, payload);
        coded_soft(payload, a, rntis[3], al, cinit, $urandom_range(3, 12), (attempt % 2) ? 4.0 : 0.0,
                   soft_bits);
        only_r1 = make_job("wrong path under r1 only", a, al, 8, soft_bits, cinit, rntis, 4'b0001, 1);
        if (only_r1.expected.detected) break;
      end
      both = make_job("r2 at index 3 with r1 at 0", a, al, 8, soft_bits, cinit, rntis, 4'b1001, 0);
      if (only_r1.expected.detected) begin
        found++;
        expect_true(only_r1.expected.rnti_idx == 0 && only_r1.expected.metric > 0,
                    "model: the r1 detection is a wrong path");
        expect_true(both.expected.detected && both.expected.rnti_idx == 3,
                    "model: the best path passes under r2 first");
      end
      submit(both);
      submit(only_r1);
    end
    $display("wrong paths under r1 found in %0d of 6 trials", found);
    expect_true(found >= 2, "wrong paths under another RNTI constructed");

    // Long rate-0 runs under full-scale noise at the smallest K
    for (int trial = 0; trial < 6; trial++) begin
      int al = (trial % 2) ? 16 : 4;
      rntis_random(rntis);
      cinit = 31'($urandom);
      soft_bits = new[108 * al];
      foreach (soft_bits[s]) soft_bits[s] = $urandom_range(0, 1) ? 31 : -32;
      submit(make_job("rate-0 runs", 12, al, 1 + trial, soft_bits, cinit, rntis, 4'b1111, trial % 2));
    end
    drain();
  endtask

  task automatic phase_random(int jobs);
    int als[5] = '{1, 2, 4, 8, 16};
    real sigmas[6] = '{0.0, 2.0, 5.0, 8.0, 12.0, 20.0};
    bit [15:0] rntis[4];
    bit [139:0] payload;
    int soft_bits[];
    driver.gaps = 1;
    scoreboard.ready_percent = 60;
    for (int j = 0; j < jobs; j++) begin
      int al = als[$urandom_range(0, 4)];
      int a = a_random(al);
      int list_size = $urandom_range(1, 8);
      bit [3:0] mask = 4'($urandom_range(1, 15));
      bit [30:0] cinit = 31'($urandom);
      int kind = $urandom_range(0, 9);
      rntis_random(rntis);
      payload_random(a, payload);
      if (kind == 0) begin
        soft_bits = new[108 * al];
        foreach (soft_bits[s]) soft_bits[s] = $urandom_range(0, 63) - 32;
      end else begin
        coded_soft(payload, a, rntis[$urandom_range(0, 3)], al, cinit, $urandom_range(4, 31),
                   sigmas[$urandom_range(0, 5)], soft_bits);
      end
      submit(make_job($sformatf("random %0d", j), a, al, list_size, soft_bits, cinit, rntis, mask,
                      $urandom_range(0, 1)));
      // Cancels of slots without jobs change nothing
      if ($urandom_range(0, 15) == 0) pulse_cancel(4'b1100);
      while (driver.pending.size() > 2) @(negedge clk);
    end
    drain();
    driver.gaps = 0;
  endtask

  task automatic phase_cancel();
    bit [15:0] rntis[4];
    bit [139:0] payload;
    int soft_bits[];
    bit [30:0] cinit;
    core_job first, second, third;
    bit [1:0] halves_run = 2'b00;
    scoreboard.ready_percent = 100;

    // Cancel in mid-decode
    for (int trial = 0; trial < 6; trial++) begin
      drain();
      rntis_random(rntis);
      cinit = 31'($urandom);
      payload_random(140, payload);
      coded_soft(payload, 140, rntis[0], 16, cinit, 12, 4.0, soft_bits);
      first = make_job("cancel mid-decode", 140, 16, 8, soft_bits, cinit, rntis, 4'b0001, trial % 4);
      submit(first);
      wait_loaded(first);
      repeat ($urandom_range(1, 600)) @(negedge clk);
      if (!first.retired) void'(mark_cancel(4'b0001 << (trial % 4)));
      pulse_cancel(4'b0001 << (trial % 4));
    end

    // Cancel of a loaded half behind a decode that goes on, with each half
    // running once. The cancelled job is dropped without waiting for the
    // decode. A lone job between the rounds moves the spare half.
    for (int round = 0; round < 2; round++) begin
      drain();
      rntis_random(rntis);
      cinit = 31'($urandom);
      payload_random(140, payload);
      coded_soft(payload, 140, rntis[1], 8, cinit, 12, 2.0, soft_bits);
      if (round == 1 && halves_run[dut.spare_reg]) begin
        submit(make_job("moves the spare half", 140, 8, 8, soft_bits, cinit, rntis, 4'b0010, 0));
        drain();
      end
      first = make_job("running, kept", 140, 8, 8, soft_bits, cinit, rntis, 4'b0010, 0);
      second = make_job("loaded, cancelled", 140, 8, 8, soft_bits, cinit, rntis, 4'b0010, 2);
      third = make_job("after the cancel", 140, 8, 8, soft_bits, cinit, rntis, 4'b0010, 2);
      submit(first);
      submit(second);
      wait_loaded(second);
      @(negedge clk);
      if (!first.retired) begin
        halves_run[dut.run_half_reg] = 1'b1;
        void'(mark_cancel(4'b0100));
        pulse_cancel(4'b0100);
        while (!second.retired) @(negedge clk);
        expect_true(second.dropped && !first.retired,
                    "cancelled loaded half not dropped ahead of the decode before it");
      end else expect_true(0, "first job ended before its successor loaded");
      submit(third);
      drain();
    end
    expect_true(halves_run == 2'b11, "cancel behind a decode on both halves");

    // Cancels while the consumer holds a result: a loaded half and then the
    // running job leave without a result, and the held result stays
    drain();
    scoreboard.ready_override = 0;
    rntis_random(rntis);
    cinit = 31'($urandom);
    payload_random(12, payload);
    coded_soft(payload, 12, rntis[0], 1, cinit, 12, 0.0, soft_bits);
    first = make_job("held result", 12, 1, 8, soft_bits, cinit, rntis, 4'b0001, 0);
    payload_random(140, payload);
    coded_soft(payload, 140, rntis[0], 16, cinit, 12, 0.0, soft_bits);
    second = make_job("running behind a held result", 140, 16, 8, soft_bits, cinit, rntis, 4'b0001, 1);
    third = make_job("loaded behind a held result", 140, 16, 8, soft_bits, cinit, rntis, 4'b0001, 2);
    submit(first);
    submit(second);
    submit(third);
    wait_loaded(third);
    while (!bus.res_valid) @(negedge clk);
    expect_true(!second.retired && bus.res_jd == first.jd, "first result held with the second job running");
    void'(mark_cancel(4'b0100));
    pulse_cancel(4'b0100);
    repeat (CANCEL_LIMIT) @(negedge clk);
    expect_true(third.dropped, "loaded half not dropped while a result is held");
    void'(mark_cancel(4'b0010));
    pulse_cancel(4'b0010);
    repeat (CANCEL_LIMIT) @(negedge clk);
    expect_true(second.dropped, "cancelled decode not dropped while a result is held");
    expect_true(!first.retired && bus.res_valid && bus.res_jd == first.jd, "held result lost");
    scoreboard.ready_override = -1;
    drain();

    // Cancel of the running and the loaded half of one slot
    rntis_random(rntis);
    cinit = 31'($urandom);
    payload_random(100, payload);
    coded_soft(payload, 100, rntis[2], 16, cinit, 12, 2.0, soft_bits);
    first = make_job("running, cancelled", 100, 16, 8, soft_bits, cinit, rntis, 4'b0100, 3);
    second = make_job("loaded with it, cancelled", 100, 16, 8, soft_bits, cinit, rntis, 4'b0100, 3);
    submit(first);
    submit(second);
    wait_loaded(second);
    repeat ($urandom_range(1, 100)) @(negedge clk);
    if (!first.retired) begin
      void'(mark_cancel(4'b1000));
      pulse_cancel(4'b1000);
    end
    third = make_job("after the abort", 100, 16, 8, soft_bits, cinit, rntis, 4'b0100, 3);
    drain();
    submit(third);
    drain();
  endtask

  // Cycle watchdog

  initial begin
    forever begin
      @(negedge clk);
      if (cycle > RUN_LIMIT) begin
        $display("TEST FAILED: watchdog at cycle %0d", cycle);
        $fatal(1, "run limit");
      end
      if (scoreboard != null && scoreboard.expected.size() != 0 && scoreboard.expected[0].loaded &&
          cycle - scoreboard.last_progress > STALL_LIMIT &&
          cycle - scoreboard.expected[0].load_cycle > STALL_LIMIT) begin
        $display("TEST FAILED: no result for %0d cycles (%s)", STALL_LIMIT, scoreboard.expected[0].name);
        $fatal(1, "hang");
      end
    end
  end

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    bus.rst_n = 0;
    bus.cb_wr_en = 0;
    bus.cb_wr_addr = '0;
    bus.cb_wr_data = '0;
    bus.fd_wr_en = 0;
    bus.fd_wr_data = '0;
    bus.ld_done = 0;
    bus.ld_jd = '0;
    bus.cancel_valid = 0;
    bus.cancel_occ = '0;
    bus.res_ready = 0;
    driver = new(bus);
    scoreboard = new(bus);
    driver.verbose = $test$plusargs("verbose");
    void'($value$plusargs("ready=%d", scoreboard.ready_override));
    repeat (8) @(negedge clk);
    bus.rst_n = 1;
    @(negedge clk);
    expect_true(bus.idle && bus.ld_ready && !bus.res_valid, "idle and ready after reset");

    fork
      driver.run();
      scoreboard.run();
    join_none

    phase_throughput();
    phase_directed();
    phase_random(120);
    phase_cancel();
    scoreboard.last_progress = cycle;

    expect_true(bus.idle && bus.ld_ready && !bus.res_valid, "idle and ready at the end");
    expect_true(saturated_jobs > 0, "a model path metric reached 4095");
    expect_true(scoreboard.cancelled_seen >= 6, "cancelled decodes seen");
    $display("cancelled results %0d, drops %0d, longest cancel latency %0d cycles",
             scoreboard.cancelled_seen, scoreboard.dropped_seen, scoreboard.cancel_latency);
    $display("jobs %0d, detections %0d, saturated metrics %0d, checks %0d", job_count, detected_jobs,
             saturated_jobs, checks);
    if (failures == 0) $display("TEST PASSED: %0d results", scoreboard.retired);
    else begin
      $display("TEST FAILED: %0d of %0d checks", failures, checks);
      $fatal(1, "core test failed");
    end
    $finish;
  end

endmodule
