// Self test of the reference model, no RTL

`timescale 1ns / 1ps

module tb_model;
  import bpb_model_pkg::*;

  `include "bpb_defs.vh"

  int failures = 0;
  int checks = 0;

  task automatic expect_true(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      $display("FAIL: %s", what);
    end
  endtask

  // Case file reading

  class case_job;
    int ctx, tag, cell_id, lmax, nu, sfn, hrf;
    bit [31:0] payload;
    bit [47:0] beats[$];
  endclass

  function automatic int read_cases(string path, ref case_job jobs[$]);
    int fd, line_no;
    string   line;
    case_job pending;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL: cannot open %s", path);
      return -1;
    end
    line_no = 0;
    pending = null;
    while ($fgets(
        line, fd
    ) > 0) begin
      int n, count;
      line_no++;
      if (line.len() == 0 || line[0] == "#" || line == "\n") continue;
      if (pending == null) begin
        pending = new();
        n = $sscanf(
            line,
            "J %d %d %d %d %d %d %d %h %d",
            pending.ctx,
            pending.tag,
            pending.cell_id,
            pending.lmax,
            pending.nu,
            pending.sfn,
            pending.hrf,
            pending.payload,
            count
        );
        if (n != 9) begin
          $display("FAIL: %s:%0d: no J line", path, line_no);
          $fclose(fd);
          return -1;
        end
        pending.beats = {};
        for (int b = 0; b < count; b++) pending.beats.push_back('0);
        continue;
      end
      for (int b = 0; b < pending.beats.size(); b++) begin
        bit [47:0] value;
        if ($sscanf(line.substr(13 * b, 13 * b + 11), "%h", value) != 1) begin
          $display("FAIL: %s:%0d: beat %0d unreadable", path, line_no, b);
          $fclose(fd);
          return -1;
        end
        pending.beats[b] = value;
      end
      jobs.push_back(pending);
      pending = null;
    end
    $fclose(fd);
    if (pending != null) begin
      $display("FAIL: %s: J line without beats", path);
      return -1;
    end
    return jobs.size();
  endfunction

  function automatic bpb_model_job model_job(int ctx, int tag, int cell_id, int lmax, int nu_set,
                                             int lsize, int depth, int gen);
    bpb_model_job job;
    job = new();
    job.ctx = ctx;
    job.tag = tag;
    job.gen = gen;
    job.cfg = cfg_reset();
    job.cfg.cell_id = 10'(cell_id);
    job.cfg.lmax = lmax_code(lmax);
    job.cfg.nu = 8'(nu_set);
    job.cfg.lsize = 4'(lsize);
    job.cfg.depth = 3'(depth);
    job.kmask = '0;
    job.kval = '0;
    return job;
  endfunction

  // Tables

  task automatic test_tables();
    bit seen[56];
    int info_leaves;
    bpb_code::build();
    expect_true(bpb_code::rate0_nodes == 29, $sformatf(
                "rate-0 nodes %0d, not 29", bpb_code::rate0_nodes));
    expect_true(bpb_code::single_frozen == 18, $sformatf(
                "single frozen leaves %0d, not 18", bpb_code::single_frozen));
    info_leaves = 0;
    foreach (bpb_code::op_kind[i]) begin
      if (bpb_code::op_kind[i] == 0 && bpb_code::info_index[bpb_code::op_off[i]] >= 0)
        info_leaves++;
    end
    expect_true(info_leaves == 56, $sformatf("information leaves %0d", info_leaves));
    foreach (seen[i]) seen[i] = 0;
    for (int k = 0; k < 56; k++) seen[bpb_code::pi[k]] = 1;
    for (int k = 0; k < 56; k++) expect_true(seen[k], $sformatf("Pi misses %0d", k));
    expect_true(bpb_code::crc24c('0) == 0, "CRC of zero");
  endtask

  // Known SFN advance: the two examples of the specification

  task automatic test_advance();
    bit [31:0] mask, val, m_out, v_out;
    mask = put_sfn('0, 10'h3FF);
    val  = put_sfn('0, 10'd100);
    advance_known(mask, val, 1, m_out, v_out);
    expect_true(payload_sfn(m_out) == 10'h3FF && payload_sfn(v_out) == 10'd102, $sformatf(
                "SFN 100 + 1 period gave %0d known %03h", payload_sfn(v_out), payload_sfn(m_out)));
    mask = put_sfn('0, 10'h3FD);
    advance_known(mask, val, 1, m_out, v_out);
    expect_true(payload_sfn(m_out) == 10'h001, $sformatf(
                "unknown SFN bit 1 gave known %03h", payload_sfn(m_out)));
    advance_known(mask, val, 0, m_out, v_out);
    expect_true(m_out == mask && v_out == val, "delta 0 changes nothing");
  endtask

  // Hypothesis counts without known bits

  task automatic test_hypotheses();
    bpb_decoder dec;
    int want[4] = '{0, 13, 18, 23};
    dec = new();
    for (int s = 1; s <= 3; s++) begin
      dec.hypotheses(s, '0, '0);
      expect_true(dec.hyp_x.size() == want[s], $sformatf(
                  "span %0d gives %0d hypotheses", s, dec.hyp_x.size()));
    end
    // A fully known SFN leaves exactly one
    for (int sfn = 0; sfn < 1024; sfn += 7) begin
      for (int s = 1; s <= 3; s++) begin
        dec.hypotheses(s, put_sfn('0, 10'h3FF), put_sfn('0, 10'(sfn)));
        expect_true(dec.hyp_x.size() == 1, $sformatf(
                    "known SFN %0d span %0d leaves %0d", sfn, s, dec.hyp_x.size()));
      end
    end
  endtask

  // Rate-0 node: inputs of -100 and -90 add 190

  task automatic test_rate0();
    bpb_scl scl;
    scl = new();
    for (int i = 0; i < 512; i++) scl.chan[i] = 127;
    scl.chan[0]   = -100;
    scl.chan[1]   = -90;
    scl.list_size = 1;
    scl.frz_known = '0;
    scl.frz_value = '0;
    scl.decode();
    expect_true(scl.rank_count == 1 && scl.rank_metric[0] == 190 && scl.rank_bits[0] == '0,
                $sformatf("rate-0 example: metric %0d", scl.rank_metric[0]));
    scl.list_size = 8;
    scl.decode();
    expect_true(scl.rank_metric[0] == 190 && scl.rank_bits[0] == '0, $sformatf(
                "rate-0 example at L 8: metric %0d", scl.rank_metric[0]));
  endtask

  // Ties: zero LLRs keep the lower candidate, so path r ends in the bits of r

  task automatic test_tie();
    bpb_scl scl;
    scl = new();
    for (int i = 0; i < 512; i++) scl.chan[i] = 0;
    scl.list_size = 8;
    scl.frz_known = '0;
    scl.frz_value = '0;
    scl.decode();
    expect_true(scl.rank_count == 8, "tie: eight paths");
    for (int r = 0; r < scl.rank_count; r++) begin
      bit [55:0] want;
      want = '0;
      want[55] = r[0];
      want[54] = r[1];
      want[53] = r[2];
      expect_true(scl.rank_metric[r] == 0 && scl.rank_bits[r] == want, $sformatf(
                  "tie: rank %0d bits %014h metric %0d", r, scl.rank_bits[r], scl.rank_metric[r]));
    end
    // One negative LLR on the last leaf's parent flips the order of the pair
    scl.chan[511] = -1;
    scl.decode();
    expect_true(scl.rank_metric[0] == 0, "tie with -1: best metric 0");
  endtask

  // Encoder against the case files and decoding of the case jobs

  task automatic test_cases(string path);
    case_job  jobs  [$];
    bpb_model model;
    if (read_cases(path, jobs) <= 0) begin
      failures++;
      return;
    end
    model = new();
    foreach (jobs[i]) begin
      case_job cj;
      bpb_model_job job;
      bpb_store st;
      bpb_rec_t rec;
      bit e[E];
      int sign_errors;
      cj = jobs[i];

      // Noiseless beats carry the signs of our own transmit chain
      if (cj.beats.size() == BEATS) begin
        bpb_code::transmit(cj.payload, cj.cell_id, lmax_code(cj.lmax), cj.nu, e);
        sign_errors = 0;
        for (int k = 0; k < E; k++) begin
          int v;
          v = int'($signed(cj.beats[k/8][6*(k%8)+:6]));
          if ((v < 0) != e[k]) sign_errors++;
        end
        expect_true(sign_errors == 0, $sformatf(
                    "%s job %0d: %0d signs differ from the encoder", path, i, sign_errors));
      end

      // Through the block model: beats, then the record it predicts
      job = null;
      for (int b = 0; b < cj.beats.size(); b++) begin
        bit [11:0] tuser;
        tuser = {9'(cj.tag), 3'(cj.ctx)};
        model.active[cj.ctx] = cfg_reset();
        model.active[cj.ctx].cell_id = 10'(cj.cell_id);
        model.active[cj.ctx].lmax = lmax_code(cj.lmax);
        model.active[cj.ctx].nu = 8'(1 << cj.nu);
        model.beat(cj.beats[b], tuser, b == cj.beats.size() - 1, 0);
      end
      job = model.ctx_jobs[cj.ctx].pop_back();
      st  = new();
      rec = model.dec.run(job, st);
      if (cj.beats.size() != BEATS) begin
        expect_true(rec == record_head(END_MALFORMED, cj.ctx, cj.tag, 0), $sformatf(
                    "%s job %0d: %s", path, i, record_text(rec)));
      end else begin
        expect_true(
            int'(rec[`BPB_REC_STATUS]) == END_DECODED && int'(rec[`BPB_REC_PAYLOAD]) == cj.payload &&
                    int'(rec[`BPB_REC_SFN]) == cj.sfn && int'(rec[`BPB_REC_HRF]) == cj.hrf &&
                    int'(rec[`BPB_REC_NU]) == cj.nu && int'(rec[`BPB_REC_PASSES_RUN]) == 1,
            $sformatf("%s job %0d: %s", path, i, record_text(rec)));
      end
    end
  endtask

  // Two to four periods combined under the right timing hypothesis

  task automatic test_combining();
    bpb_decoder dec;
    bpb_store st;
    int oldest[4] = '{30, 1022, 12, 126};
    dec = new();
    foreach (oldest[o]) begin
      for (int span = 1; span <= 3; span++) begin
        bit [31:0] pay;
        bpb_rec_t rec;
        int cell_id, lmax, nu;
        cell_id = 17 + 100 * o + span;
        lmax = (o % 2 != 0) ? 64 : 8;
        nu = 5;
        pay = $urandom;
        st = new();
        for (int m = span; m >= 0; m--) begin
          bpb_model_job job;
          bit [47:0] beats[BEATS];
          int sfn;
          sfn = (oldest[o] + 2 * (span - m)) % 1024;
          pay = put_sfn(pay, 10'(sfn));
          job = model_job(0, 100 - m, cell_id, lmax, 1 << nu, 8, span + 1, 3);
          bpb_tx::beats(pay, cell_id, lmax_code(lmax), nu, 1.0, 0.0, beats);
          job.beats = beats;
          rec = dec.run(job, st);
          if (m > 0) continue;
          expect_true(
              int'(rec[`BPB_REC_STATUS]) == END_DECODED && int'(rec[`BPB_REC_PAYLOAD]) == pay &&
                      dec.last_span == span,
              $sformatf("combining oldest SFN %0d span %0d: %s", oldest[o], span, record_text(rec)
              ));
          if (int'(rec[`BPB_REC_STATUS]) == END_DECODED) begin
            int hyp;
            hyp = int'(rec[`BPB_REC_HYP]);
            expect_true(dec.hyp_x[hyp] == (oldest[o] >> 1) % 8, $sformatf(
                        "combining oldest SFN %0d span %0d: hypothesis x %0d",
                        oldest[o],
                        span,
                        dec.hyp_x[hyp]
                        ));
            // With every period at amplitude 1 the combined LLRs are span + 1
            expect_true(int'(rec[`BPB_REC_METRIC]) == 0, "combined metric 0");
          end
        end
      end
    end
  endtask

  // Known bits frozen in the decoder, and a wrong known bit rejects the pass

  task automatic test_known();
    bpb_decoder dec;
    bpb_store st;
    bpb_model_job job;
    bpb_rec_t rec;
    bit [31:0] pay;
    bit [47:0] beats[BEATS];
    dec = new();
    st  = new();
    pay = 32'h1234_5678;
    bpb_tx::beats(pay, 300, `BPB_LMAX_8, 2, 6.0, 0.0, beats);
    job = model_job(1, 9, 300, 8, 1 << 2, 4, 1, 0);
    job.beats = beats;
    job.kmask = 32'hFFFF_FFFF;
    job.kval = pay;
    rec = dec.run(job, st);
    expect_true(int'(rec[`BPB_REC_STATUS]) == END_DECODED && int'(rec[`BPB_REC_PAYLOAD]) == pay,
                $sformatf("all known: %s", record_text(rec)));
    job = model_job(1, 9, 300, 8, 1 << 2, 4, 1, 0);
    job.beats = beats;
    job.kmask = 32'h0000_0001;
    job.kval = ~pay;
    rec = dec.run(job, st);
    expect_true(int'(rec[`BPB_REC_STATUS]) == END_CRC_FAIL && int'(rec[`BPB_REC_PASSES_RUN]) == 1,
                $sformatf("wrong known bit: %s", record_text(rec)));
    // Two nus, the right one second, exhaustive
    job = model_job(1, 9, 300, 8, 32'h0C, 8, 1, 0);
    job.beats = beats;
    job.cfg.search = 1;
    rec = dec.run(job, st);
    expect_true(
        int'(rec[`BPB_REC_STATUS]) == END_DECODED && int'(rec[`BPB_REC_NU]) == 2 &&
                int'(rec[`BPB_REC_HYP]) == 0 && int'(rec[`BPB_REC_PASSES_RUN]) == 2,
        $sformatf("two nus: %s", record_text(rec)));
  endtask

  // Control rules through the block model, one edge at a time

  longint cycle_now = 0;

  function automatic bpb_edge idle_edge(bpb_model model);
    bpb_edge e;
    e = new();
    cycle_now++;
    e.cycle   = cycle_now;
    e.m_ready = 1;
    void'(model.step(e));
    return e;
  endfunction

  function automatic void idle_edges(bpb_model model, int count);
    repeat (count) void'(idle_edge(model));
  endfunction

  function automatic void write_edge(bpb_model model, bit [11:0] addr, bit [31:0] data);
    bpb_edge e;
    e = new();
    cycle_now++;
    e.cycle = cycle_now;
    e.m_ready = 1;
    e.apb = 1;
    e.apb_write = 1;
    e.paddr = addr;
    e.pwdata = data;
    e.pstrb = 4'hF;
    void'(model.step(e));
  endfunction

  function automatic bit [31:0] read_edge(bpb_model model, bit [11:0] addr, bit [31:0] shown,
                                          output bit [31:0] mask);
    bpb_edge e;
    bit [31:0] data;
    bit slverr;
    e = new();
    cycle_now++;
    e.cycle   = cycle_now;
    e.m_ready = 1;
    model.now = e;
    model.read_reg(model.img_new, addr, data, slverr, mask);
    e.apb = 1;
    e.paddr = addr;
    e.prdata = shown;
    void'(model.step(e));
    return data;
  endfunction

  // A short job of count beats, which ends MALFORMED
  function automatic void short_job(bpb_model model, int ctx, int tag, int count);
    for (int b = 0; b < count; b++) begin
      bpb_edge e;
      e = new();
      cycle_now++;
      e.cycle = cycle_now;
      e.m_ready = 1;
      e.beat = 1;
      e.tready = 1;
      e.tuser = {9'(tag), 3'(ctx)};
      e.tlast = (b == count - 1);
      void'(model.step(e));
    end
  endfunction

  function automatic void record_edge(bpb_model model, int status, int ctx, int tag, int gen);
    bpb_edge e;
    e = new();
    cycle_now++;
    e.cycle = cycle_now;
    e.m_valid = 1;
    e.m_ready = 1;
    e.record = 1;
    e.rec = record_head(status, ctx, tag, gen);
    void'(model.step(e));
  endfunction

  function automatic bit [11:0] cmd_addr(int ctx);
    return `BPB_REG_CTX_BASE + 12'(ctx) * `BPB_REG_CTX_STRIDE + 12'(`BPB_CTX_CMD);
  endfunction

  function automatic bit [11:0] status_addr(int ctx);
    return `BPB_REG_CTX_BASE + 12'(ctx) * `BPB_REG_CTX_STRIDE + 12'(`BPB_CTX_STATUS);
  endfunction

  task automatic expect_no_model_errors(bpb_model model, string what);
    expect_true(model.errors.size() == 0, $sformatf(
                "%s: %s", what, model.errors.size() > 0 ? model.errors[0] : ""));
    model.errors.delete();
  endtask

  // A slot is owned until its record and tlast, and may stay owned 76 cycles
  task automatic test_slot_release();
    bpb_model model;
    bit [31:0] data, mask;
    bit [7:0] sure, open;
    int low, high;
    model = new();
    model.irq_enable = 4'hF;
    short_job(model, 2, 10, 20);
    idle_edges(model, 5);
    model.busy_bounds(cycle_now + 1, sure, open, low, high);
    expect_true(low == 1 && high == 1 && sure == 8'h04, $sformatf(
                "job before its record: slots %0d to %0d, contexts %02h", low, high, sure));
    record_edge(model, END_MALFORMED, 2, 10, 0);
    expect_no_model_errors(model, "short job");

    // Released at most 76 cycles after the record, free from the cycle after
    model.busy_bounds(cycle_now + 77, sure, open, low, high);
    expect_true(low == 0 && high == 1 && open == 8'h04, $sformatf(
                "read set up 76 cycles after the record: slots %0d to %0d, open %02h", low, high,
                open));
    model.busy_bounds(cycle_now + 78, sure, open, low, high);
    expect_true(low == 0 && high == 0 && open == 0, $sformatf(
                "read set up 77 cycles after the record: slots %0d to %0d, open %02h", low, high,
                open));
    idle_edges(model, 10);
    model.busy_bounds(cycle_now + 1, sure, open, low, high);
    expect_true(low == 0 && high == 1 && sure == 0 && open == 8'h04, $sformatf(
                "10 cycles after the record: slots %0d to %0d, open %02h", low, high, open));

    // A flush now may or may not find the job in flight
    write_edge(model, cmd_addr(2), 32'h2);
    idle_edges(model, 1);
    data = read_edge(model, status_addr(2), 32'h0, mask);
    expect_true(mask[9] == 0, "flush inside the release window leaves the pending bit open");
    idle_edges(model, 80);
    model.busy_bounds(cycle_now + 1, sure, open, low, high);
    expect_true(low == 0 && high == 0 && open == 0 && model.slots_settled(cycle_now),
                "slot free once the release bound has passed");

    // A flush in the record's cycle counts the job in flight
    short_job(model, 3, 11, 5);
    idle_edges(model, 3);
    begin
      bpb_edge e;
      e = new();
      cycle_now++;
      e.cycle = cycle_now;
      e.m_valid = 1;
      e.m_ready = 1;
      e.record = 1;
      e.rec = record_head(END_MALFORMED, 3, 11, 0);
      e.apb = 1;
      e.apb_write = 1;
      e.paddr = cmd_addr(3);
      e.pwdata = 32'h2;
      e.pstrb = 4'hF;
      void'(model.step(e));
    end
    idle_edges(model, 1);
    data = read_edge(model, status_addr(3), 32'h200, mask);
    expect_true(data[9] && mask[9], "flush in the record's cycle sets the pending bit");
    idle_edges(model, 100);

    // Flush of an idle context: emptied at once, no pending bit
    write_edge(model, cmd_addr(4), 32'h2);
    idle_edges(model, 1);
    data = read_edge(model, status_addr(4), 32'h0, mask);
    expect_true(!data[9] && mask[9], "flush of an idle context leaves no pending bit");
    expect_no_model_errors(model, "slot release");
  endtask

  // A read shows the registers of its setup cycle
  task automatic test_read_timing();
    bpb_model model;
    bit [31:0] data, mask;
    model = new();
    write_edge(model, `BPB_REG_IRQ_ENABLE, 32'h5);
    data = read_edge(model, `BPB_REG_IRQ_ENABLE, 32'h0, mask);
    expect_true(data == 0, "a read in the edge after a write shows the old value");
    data = read_edge(model, `BPB_REG_IRQ_ENABLE, 32'h5, mask);
    expect_true(data == 5, "a read two edges after a write shows the new value");
    expect_no_model_errors(model, "read timing");
  endtask

  // ABORT_DONE: at the last ABORTED record, or for a command that ended no job
  task automatic test_abort_done();
    bpb_model model;
    bit [31:0] data, mask;
    model = new();
    model.irq_enable = 4'h8;

    // No job: set two cycles after the write
    write_edge(model, cmd_addr(1), 32'h4);
    idle_edges(model, 1);
    expect_true(model.irq_known() && !model.irq_expected(),
                "ABORT_DONE not yet set one cycle after an abort that ended no job");
    idle_edges(model, 1);
    expect_true(model.irq_known() && model.irq_expected(),
                "ABORT_DONE set two cycles after an abort that ended no job");
    write_edge(model, `BPB_REG_IRQ_STATUS, 32'h8);
    expect_true(model.irq_known() && !model.irq_expected(), "ABORT_DONE cleared");

    // One streaming job: set exactly at its ABORTED record
    short_job(model, 5, 20, 30);
    write_edge(model, cmd_addr(5), 32'h4);
    idle_edges(model, 3);
    record_edge(model, END_ABORTED, 5, 20, 0);
    expect_true(model.irq_known() && model.irq_expected(),
                "ABORT_DONE set by the last ABORTED record");
    write_edge(model, `BPB_REG_IRQ_STATUS, 32'h8);

    // A finished job whose record may already be queued: open until it
    // leaves, and a clear in between leaves the bit open after it
    short_job(model, 6, 30, 12);
    idle_edges(model, 2);
    write_edge(model, cmd_addr(6), 32'h4);
    expect_true(!model.irq_known(), "ABORT_DONE open while the job's record may be queued");
    write_edge(model, `BPB_REG_IRQ_STATUS, 32'h8);
    idle_edges(model, 5);
    record_edge(model, END_MALFORMED, 6, 30, 0);
    expect_true(!model.irq_known(), "ABORT_DONE open after a clear inside the window");
    idle_edges(model, 1);
    data = read_edge(model, `BPB_REG_IRQ_STATUS, 32'hD, mask);
    expect_true(mask[3] == 0, "IRQ_STATUS bit 3 not predicted after a clear inside the window");
    write_edge(model, `BPB_REG_IRQ_STATUS, 32'h8);
    expect_true(model.irq_known() && !model.irq_expected(), "ABORT_DONE known after a later clear");

    // Deadline figure of the streaming abort
    expect_true(model.abort_log.size() == 3 && model.abort_log[1].deadline_figure() == 4, $sformatf(
                "deadline figure %0d", model.abort_log[1].deadline_figure()));
    expect_no_model_errors(model, "ABORT_DONE");
  endtask

  initial begin
    string noiseless_path, length_path;
    if (!$value$plusargs("noiseless=%s", noiseless_path))
      noiseless_path = "dv/tests/cases/noiseless.txt";
    if (!$value$plusargs("length=%s", length_path)) length_path = "dv/tests/cases/length.txt";
    test_tables();
    test_advance();
    test_hypotheses();
    test_rate0();
    test_tie();
    test_cases(noiseless_path);
    test_cases(length_path);
    test_combining();
    test_known();
    test_read_timing();
    test_slot_release();
    test_abort_done();
    $display("%0d checks, %0d failed", checks, failures);
    if (failures != 0) $fatal(1, "model self test failed");
    $display("TEST PASSED");
    $finish;
  end
endmodule
