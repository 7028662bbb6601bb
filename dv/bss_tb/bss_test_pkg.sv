// Tests of the bss_top testbench

package bss_test_pkg;
  import bss_model_pkg::*;
  import bss_tb_pkg::*;

  `include "bss_defs.vh"

  // Configuration as the cases files give it
  typedef struct {
    bit enable;
    int lmax;
    int mask;
    int window;
    int advance;
    int t_pss;
    int t_sss;
    int t_dmrs;
  } bss_setup_t;

  function automatic bss_setup_t setup_default();
    bss_setup_t s;
    s.enable = 1;
    s.lmax = 8;
    s.mask = 7;
    s.window = 8;
    s.advance = 9;
    s.t_pss = `BSS_RST_T_PSS;
    s.t_sss = `BSS_RST_T_SSS;
    s.t_dmrs = `BSS_RST_T_DMRS;
    return s;
  endfunction

  function automatic int lmax_code(int lmax);
    case (lmax)
      4: return 0;
      8: return 1;
      64: return 2;
      default: return 3;
    endcase
  endfunction

  // Useful start of symbol s of a half frame at 15, 30 or 120 kHz
  function automatic longint symbol_start(int s, int scs_khz);
    int per_half_ms = 7 * scs_khz / 15;
    int extra = (scs_khz == 15) ? 2 : (scs_khz == 30) ? 4 : 16;
    return longint'(274) * s + 18 + extra * (s / per_half_ms + 1);
  endfunction

  class bss_env;
    virtual bss_sample_if sample_vif;
    virtual bss_rec_if rec_vif;
    virtual bss_apb_if apb_vif;
    virtual bss_sys_if sys_vif;

    bss_sample_driver samples;
    bss_apb_driver apb;
    bss_sink sink;
    bss_scoreboard sb;
    Prng rng;
    int seed = 1;
    string test;
    longint max_cycles = 3_000_000;
    longint stall_cycles = 40_000;
    longint cycle = 0;
    longint last_record_cycle = 0;
    int expect_status[8];
    bit expect_clean = 0;

    function new(virtual bss_sample_if s_vif, virtual bss_rec_if r_vif, virtual bss_apb_if a_vif,
                 virtual bss_sys_if y_vif, int seed_in);
      sample_vif = s_vif;
      rec_vif = r_vif;
      apb_vif = a_vif;
      sys_vif = y_vif;
      seed = seed_in;
      rng = new(longint'(seed));
      samples = new(s_vif);
      apb = new(a_vif);
      begin
        Prng sink_rng = new(longint'(seed) + 77);
        sink = new(r_vif, sink_rng);
      end
      sb = new();
    endfunction

    task cycles(int n);
      repeat (n) @(apb_vif.drv_cb);
    endtask

    task start();
      samples.idle();
      apb.idle();
      sys_vif.drv_cb.rst_drive_n <= 1'b0;
      rec_vif.drv_cb.tready <= 1'b0;
      cycles(8);
      sys_vif.drv_cb.rst_drive_n <= 1'b1;
      cycles(1);
      fork
        sink.run();
      join_none
    endtask

    // Shadow copy then commit, and no second commit within 32 cycles
    task configure(bss_setup_t s);
      bit [31:0] cfg = 0;
      cfg[`BSS_CFGR_ENABLE] = s.enable;
      cfg[`BSS_CFGR_LMAX] = 2'(lmax_code(s.lmax));
      cfg[`BSS_CFGR_NID2_MASK] = 3'(s.mask);
      cfg[`BSS_CFGR_WINDOW] = 6'(s.window);
      cfg[`BSS_CFGR_ADVANCE] = 5'(s.advance);
      apb.write(`BSS_REG_CFG, cfg);
      apb.write(`BSS_REG_T_PSS, 32'(s.t_pss));
      apb.write(`BSS_REG_T_SSS, 32'(s.t_sss));
      apb.write(`BSS_REG_T_DMRS, 32'(s.t_dmrs));
      apb.write(`BSS_REG_CMD, 32'h1);
      cycles(40);
    endtask

    // Wait until every candidate with all its samples has its record
    task drain(int quiet_cycles = 6000);
      longint since = cycle;
      forever begin
        longint last = (last_record_cycle > since) ? last_record_cycle : since;
        cycles(64);
        if (sb.unmatched_complete() == 0 && cycle - last > 300) break;
        if (cycle - last > quiet_cycles) break;
      end
    endtask

    function bss_cell make_cell(int nid, int ibar, longint timing, real freq, real amp);
      bss_cell c = new(nid, ibar, timing, freq, amp);
      return c;
    endfunction

    function void check(bit cond, string msg);
      if (!cond) sb.fail(msg);
    endfunction

    // Counters, irq and status against the ledger
    task finish();
      bit [31:0] v, st, en;
      longint drops = sb.cnt_drop + sb.unmatched_complete();
      longint accepted = sb.cnt_records + sb.waiting();
      cycles(8);
      apb.read(`BSS_REG_CNT_SAMPLES, v);
      check(v == 32'(sb.cnt_samples), $sformatf("CNT_SAMPLES %0d, ledger %0d", v, sb.cnt_samples));
      apb.read(`BSS_REG_CNT_CAND, v);
      check(v == 32'(accepted), $sformatf("CNT_CAND %0d, ledger %0d", v, accepted));
      apb.read(`BSS_REG_CNT_DROP, v);
      check(v == 32'(drops), $sformatf("CNT_DROP %0d, ledger %0d", v, drops));
      for (int s = 1; s <= 6; s++) begin
        apb.read(12'(`BSS_REG_CNT_DETECTED + 4 * (s - 1)), v);
        check(v == 32'(sb.cnt_status[s]), $sformatf("CNT_%s %0d, ledger %0d", status_name(s), v,
                                                    sb.cnt_status[s]));
      end
      apb.read(`BSS_REG_CNT_RATE_ERR, v);
      check(v == 32'(sb.cnt_rate_err), $sformatf("CNT_RATE_ERR %0d, ledger %0d", v,
                                                 sb.cnt_rate_err));
      apb.read(`BSS_REG_CNT_SEGMENTS, v);
      check(v == 32'(sb.cnt_segments), $sformatf("CNT_SEGMENTS %0d, ledger %0d", v,
                                                 sb.cnt_segments));
      apb.read(`BSS_REG_TIME_LO, v);
      check(v == 32'(sb.cnt_samples), $sformatf("TIME_LO %0d, ledger %0d", v, sb.cnt_samples));
      apb.read(`BSS_REG_STATUS, v);
      check(v[`BSS_STAT_GEN] == 4'(sb.gen), $sformatf("STATUS generation %0d, ledger %0d",
                                                      v[`BSS_STAT_GEN], sb.gen));
      check(int'(v[`BSS_STAT_CAND_LEVEL]) == sb.waiting() ||
            int'(v[`BSS_STAT_CAND_LEVEL]) + 1 == sb.waiting(),
            $sformatf("STATUS %0d candidates queued, %0d waiting for samples",
                      v[`BSS_STAT_CAND_LEVEL], sb.waiting()));
      foreach (sb.pending[i]) begin
        bss_cand_t c = sb.model.cands[sb.pending[i]];
        $display("  no record for candidate %0d: N_ID2 %0d timing %0d lag %0d reported at lag %0d gen %0d%s",
                 sb.pending[i], c.nid2, c.timing, c.lag, c.report, c.cfg.gen,
                 sb.model.complete(c) ? "" : ", samples still missing");
      end
      $display("  STATUS %08h at the end", v);
      if (drops > 0) sb.irq_status[`BSS_IRQ_DROP] = 1;
      apb.read(`BSS_REG_IRQ_STATUS, st);
      apb.read(`BSS_REG_IRQ_ENABLE, en);
      check(st[7:0] == sb.irq_status, $sformatf("IRQ_STATUS %02h, ledger %02h", st[7:0],
                                                sb.irq_status));
      check(en[7:0] == sb.irq_enable, $sformatf("IRQ_ENABLE %02h, ledger %02h", en[7:0],
                                                sb.irq_enable));
      cycles(1);
      check(apb_vif.irq === |(st[7:0] & en[7:0]), $sformatf("irq %b with IRQ_STATUS %02h and IRQ_ENABLE %02h",
                                                            apb_vif.irq, st[7:0], en[7:0]));
      if (expect_clean) begin
        check(drops == 0, $sformatf("%0d candidates dropped", drops));
        check(sb.cnt_status[`BSS_ST_OVERRUN] == 0, "OVERRUN records");
        check(sb.cnt_status[`BSS_ST_TRUNCATED] == 0, "TRUNCATED records");
        check(sb.cnt_rate_err == 0, "rate errors");
      end
      $display("summary: %0d samples, %0d candidates, %0d records (%0d DETECTED, %0d NO_SSS, %0d NO_DMRS, %0d OVERRUN, %0d TRUNCATED, %0d FLUSHED), %0d dropped",
               sb.cnt_samples, sb.model.cands.size(), sb.cnt_records, sb.cnt_status[1],
               sb.cnt_status[2], sb.cnt_status[3], sb.cnt_status[4], sb.cnt_status[5],
               sb.cnt_status[6], drops);
    endtask

    function int failures();
      return sb.errors + sample_vif.failures + rec_vif.failures + apb_vif.failures;
    endfunction

    task run(string name);
      test = name;
      if (!$value$plusargs("bp=%d", sink.stall_pct)) sink.stall_pct = 0;
      start();
      apb.write(`BSS_REG_IRQ_ENABLE, rng.word() & 32'hFF);
      case (name)
        "model": test_model();
        "smoke": test_smoke();
        "regs": test_regs();
        "cases": test_cases();
        "directed": test_directed();
        "random": test_random();
        "throughput": test_throughput();
        "latency": test_latency();
        "load_b": test_load_b();
        "load_d": test_load_d();
        "commit": test_commit();
        "flush": test_flush();
        "rate": test_rate();
        "drop": test_drop();
        "commands": test_commands();
        "recommit": test_recommit();
        "tail": test_tail();
        default: $fatal(1, "unknown test %s", name);
      endcase
      if (name != "model") begin
        drain();
        finish();
      end
      cycles(4);
      check(samples.sent == sb.cnt_samples, $sformatf("%0d samples sent, %0d accepted", samples.sent,
                                                   sb.cnt_samples));
      if (failures() == 0) $display("TEST PASSED");
      else $fatal(1, "%0d failures\nTEST FAILED", failures());
    endtask

    // Waveform of a list of cells, placed after the samples sent so far
    function bss_stream build(bss_cell cells[$], int length, real noise_rms, int tag = 0);
      bss_wave w = new(length);
      bss_stream s = new();
      foreach (cells[c]) begin
        cells[c].index = sb.model.count() + cells[c].timing;
        cells[c].phase = TWO_PI * rng.uniform();
        w.add_ssb(cells[c], rng);
      end
      w.add_noise(noise_rms, rng);
      s.append(w, tag);
      return s;
    endfunction

    // Truth against the records, for cells that must be found
    function void expect_found(bss_cell cells[$], int lmax);
      foreach (cells[c]) begin
        bit hit = 0;
        foreach (sb.seen[i]) begin
          bss_rec_t r = sb.seen[i].rec;
          if (r.beat0[`BSS_REC_STATUS] == `BSS_ST_DETECTED && r.beat0[`BSS_REC_NID] == cells[c].nid &&
              r.beat0[`BSS_REC_TIMING] == 32'(cells[c].index) &&
              r.beat0[`BSS_REC_IBAR] == 3'(cells[c].ibar))
            hit = 1;
        end
        check(hit, $sformatf("no DETECTED record for cell %s", cells[c].text()));
      end
    endfunction

    // Model alone on noiseless SSBs
    task test_model();
      bss_setup_t st = setup_default();
      int found = 0, total = 0;
      int rounds;
      if (!$value$plusargs("rounds=%d", rounds)) rounds = 6;
      for (int round = 0; round < rounds; round++) begin
        bss_cell cells[$];
        bss_stream s;
        bss_model m = new();
        bss_cfg_t cfg;
        int nid = (round == 0) ? 0 : (round == 1) ? 1007 : rng.range(0, 1007);
        int ibar = (round % 2 == 0) ? 0 : 7;
        real freq = (round == 2) ? 0.45 : (round == 3) ? -0.45 : (rng.uniform() - 0.5) * 0.6;
        longint p = 400 + rng.range(0, 1) + round;
        st.advance = (round % 3 == 0) ? 0 : (round % 3 == 1) ? 9 : 17;
        st.lmax = (round == 4) ? 4 : (round == 5) ? 64 : 8;
        cfg = cfg_from_regs({11'h0, 5'(st.advance), 2'b0, 6'(st.window), 1'b0, 3'(st.mask), 1'b0,
                             2'(lmax_code(st.lmax)), 1'b1}, 32'(st.t_pss), 32'(st.t_sss),
                            32'(st.t_dmrs), 1);
        cells.push_back(make_cell(nid, ibar, p, freq, 1000.0));
        s = build(cells, int'(p) + 1300, 0.0);
        for (int n = 0; n < s.size(); n++) m.add_sample(s.i_part[n], s.q_part[n], 0, cfg);
        total++;
        foreach (m.cands[c]) begin
          bss_result_t r = m.run_job(m.cands[c]);
          bss_rec_t rec = pack_record(m.cands[c], c, r);
          $display("REC %032h %032h", rec.beat0, rec.beat1);
          $display("  cell %s: %s", cells[0].text(), rec_text(rec));
          if (r.status == `BSS_ST_DETECTED && r.nid == nid && r.ibar == ibar &&
              m.cands[c].timing == 32'(p)) begin
            int total_offset = m.cands[c].coarse + r.fine;
            real err = real'(total_offset) / 32768.0 - freq;
            found++;
            check(err < 0.02 && err > -0.02, $sformatf("offset %.4f SCS, sent %.4f", real'(total_offset) / 32768.0, freq));
          end
        end
        if (m.cands.size() != 1)
          $display("  round %0d: %0d candidates for one cell, the others from the silence after it",
                   round, m.cands.size());
      end
      check(found == total, $sformatf("model found %0d of %0d cells", found, total));
    endtask

    // One SSB at high SNR
    task test_smoke();
      bss_setup_t st = setup_default();
      bss_cell cells[$];
      int nid = rng.range(0, 1007);
      cells.push_back(make_cell(nid, rng.range(0, 7), 500 + rng.range(0, 1), 0.1, 1000.0));
      configure(st);
      samples.send(build(cells, 1800, 30.0), 2);
      drain();
      expect_found(cells, 8);
    endtask

    // Registers: identity, reset values, errors and refused commits
    task test_regs();
      bit [31:0] v, rd;
      bit err;
      apb.read(`BSS_REG_ID, v);
      check(v == `BSS_ID_VALUE, $sformatf("ID %08h", v));
      apb.read(`BSS_REG_VERSION, v);
      check(v == `BSS_VERSION_VALUE, $sformatf("VERSION %08h", v));
      apb.read(`BSS_REG_CFG_ACT, v);
      check(v == `BSS_RST_CFG, $sformatf("CFG_ACT %08h after reset", v));
      apb.read(`BSS_REG_T_PSS_ACT, v);
      check(v == 32'(`BSS_RST_T_PSS), $sformatf("T_PSS_ACT %0d after reset", v));
      apb.access(1, `BSS_REG_ID, 32'h1234, 4'hF, rd, err);
      check(err, "write to ID without pslverr");
      apb.access(0, 12'h100, 32'h0, 4'h0, rd, err);
      check(err && rd == 0, "read of an unmapped address without pslverr or with data");
      apb.access(0, `BSS_REG_CMD, 32'h0, 4'h0, rd, err);
      check(!err && rd == 0, "read of CMD with pslverr or data");
      foreach (int_reasons[i]) begin
        apb.write(`BSS_REG_CFG, int_reasons[i]);
        apb.write(`BSS_REG_CMD, 32'h1);
        apb.read(`BSS_REG_STATUS, v);
        check(v[`BSS_STAT_REFUSED] && int'(v[`BSS_STAT_REASON]) == i + 1,
              $sformatf("CFG %08h: STATUS %08h, want reason %0d", int_reasons[i], v, i + 1));
      end
      apb.write(`BSS_REG_CFG, 32'h0009_0873, 4'h1);
      apb.read(`BSS_REG_CFG, v);
      configure(setup_default());
      apb.read(`BSS_REG_STATUS, v);
      check(!v[`BSS_STAT_REFUSED] && v[`BSS_STAT_GEN] == 4'd1, $sformatf("STATUS %08h after a commit", v));
    endtask

    bit [31:0] int_reasons[3] = '{32'h0009_0876, 32'h0009_0172, 32'h0012_0872};

    // Cases file of the transmit chain
    task test_cases();
      string path, line;
      int fd, rate = 2, count = 0;
      bss_setup_t st = setup_default();
      bss_stream s = new();
      bit committed = 0;
      if (!$value$plusargs("cases=%s", path)) $fatal(1, "test cases needs +cases=FILE");
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      while ($fgets(line, fd)) begin
        string words[$];
        split(line, words);
        if (words.size() == 0 || words[0].substr(0, 0) == "#") continue;
        if (words[0] == "cfg") begin
          if (s.size() > 0) begin
            samples.send(s, rate);
            s = new();
          end
          for (int i = 1; i < words.size(); i++) set_key(st, words[i]);
          configure(st);
          committed = 1;
        end else if (words[0] == "rate") rate = words[1].atoi();
        else if (words[0] == "bp") sink.stall_pct = words[1].atoi();
        else if (words[0] == "truth") $write("%s", line);
        else begin
          int i, q, t;
          if ($sscanf(line, "%d %d %d", i, q, t) != 3) $fatal(1, "bad line in %s: %s", path, line);
          s.i_part.push_back(i);
          s.q_part.push_back(q);
          s.tuser.push_back(t);
          count++;
        end
      end
      $fclose(fd);
      if (!committed) configure(st);
      $display("cases %s: %0d samples at %0d cycles a sample, %0d%% backpressure", path, count, rate,
               sink.stall_pct);
      samples.send(s, rate);
      drain();

      // What the model predicts, for comparison with the file's comments
      foreach (sb.model.cands[c]) begin
        bss_cand_t cand = sb.model.cands[c];
        bss_rec_t want;
        if (!sb.model.complete(cand)) continue;
        want = pack_record(cand, c, sb.model.run_job(cand));
        $display("model: %s", rec_text(want));
      end
    endtask

    function void split(string line, ref string words[$]);
      string word = "";
      for (int i = 0; i < line.len(); i++) begin
        byte ch = line[i];
        if (ch == " " || ch == "\t" || ch == "\n" || ch == "\r") begin
          if (word.len() > 0) words.push_back(word);
          word = "";
        end else word = {word, string'(ch)};
      end
      if (word.len() > 0) words.push_back(word);
    endfunction

    function void set_key(inout bss_setup_t st, input string kv);
      int eq = -1;
      string key, value;
      for (int i = 0; i < kv.len(); i++) if (kv[i] == "=") eq = i;
      if (eq < 0) $fatal(1, "bad cfg entry %s", kv);
      key = kv.substr(0, eq - 1);
      value = kv.substr(eq + 1, kv.len() - 1);
      case (key)
        "enable": st.enable = value.atoi();
        "lmax": st.lmax = value.atoi();
        "mask": st.mask = value.atoi();
        "window": st.window = value.atoi();
        "advance": st.advance = value.atoi();
        "t_pss": st.t_pss = value.atoi();
        "t_sss": st.t_sss = value.atoi();
        "t_dmrs": st.t_dmrs = value.atoi();
        default: $fatal(1, "unknown cfg key %s", key);
      endcase
    endfunction

    // Directed datapath scenarios built here, each under its own commit
    task scenario(string name, bss_setup_t st, bss_cell cells[$], int length, real noise, int rate);
      int seen_before = sb.seen.size();
      $display("scenario %s: %0d cells, Lmax %0d, W %0d, advance %0d", name, cells.size(), st.lmax,
               st.window, st.advance);
      configure(st);
      samples.send(build(cells, length, noise), rate);
      drain();
      expect_found(cells, st.lmax);
      check(sb.seen.size() > seen_before, $sformatf("scenario %s sent no record", name));
    endtask

    task test_directed();
      bss_setup_t st;
      bss_cell cells[$];
      bss_cell c;

      // N_ID 0 and 1007, each N_ID2 and v
      st = setup_default();
      foreach (directed_nids[i]) begin
        cells.delete();
        cells.push_back(make_cell(directed_nids[i], rng.range(0, 7), 400 + i, 0.05, 900.0));
        scenario($sformatf("N_ID %0d", directed_nids[i]), st, cells, 1700, 20.0, 2);
      end

      // Lmax 4 with n_hf and Lmax 64, i_bar 0 and 7
      for (int i = 0; i < 4; i++) begin
        st = setup_default();
        st.lmax = (i < 2) ? 4 : 64;
        cells.delete();
        cells.push_back(make_cell(rng.range(0, 1007), (i % 2) ? 7 : 0, 401 + i, -0.1, 900.0));
        scenario($sformatf("Lmax %0d i_bar %0d", st.lmax, cells[0].ibar), st, cells, 1700, 20.0, 2);
      end

      // Offsets of 0.45 SCS either way
      for (int i = 0; i < 2; i++) begin
        st = setup_default();
        cells.delete();
        cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), 400 + i, i ? -0.45 : 0.45, 900.0));
        scenario($sformatf("offset %.2f", cells[0].freq), st, cells, 1700, 20.0, 2);
      end

      // Advances 0, 9 and 17
      foreach (directed_advances[i]) begin
        st = setup_default();
        st.advance = directed_advances[i];
        cells.delete();
        cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), 420 + i, 0.2, 900.0));
        scenario($sformatf("advance %0d", st.advance), st, cells, 1700, 20.0, 2);
      end

      // Two cells of one N_ID2 at W and W + 1 lags
      for (int d = 0; d < 2; d++) begin
        int nid2 = rng.range(0, 2);
        st = setup_default();
        cells.delete();
        c = new(3 * rng.range(0, 335) + nid2, rng.range(0, 7), 400, 0.0, 900.0);
        cells.push_back(c);
        c = new(3 * rng.range(0, 335) + nid2, rng.range(0, 7), 400 + st.window + d, 0.0, 700.0);
        scenario_pair($sformatf("two cells %0d lags apart", st.window + d), st, cells[0], c);
      end

      // An echo past W, and a two-tap channel inside it
      for (int i = 0; i < 2; i++) begin
        st = setup_default();
        cells.delete();
        c = new(rng.range(0, 1007), rng.range(0, 7), 410, 0.0, 900.0);
        c.echo_delay = i ? 3 : st.window + 12;
        c.echo_gain = i ? 0.5 : 0.7;
        cells.push_back(c);
        scenario(i ? "two-tap channel" : "echo past W", st, cells, 1800, 20.0, 2);
      end
    endtask

    int directed_nids[8] = '{0, 1007, 1, 2, 5, 6, 503, 1004};
    int directed_advances[3] = '{0, 9, 17};

    // Two cells, only their records are checked against the model
    task scenario_pair(string name, bss_setup_t st, bss_cell a, bss_cell b);
      bss_cell cells[$];
      int seen_before = sb.seen.size();
      cells.push_back(a);
      cells.push_back(b);
      $display("scenario %s: N_ID %0d and %0d", name, a.nid, b.nid);
      configure(st);
      samples.send(build(cells, 1800, 10.0), 2);
      drain();
      $display("  %0d records", sb.seen.size() - seen_before);
    endtask

    // Random traffic: cells, segments and configurations, backpressure throughout
    task test_random();
      int bursts;
      if (!$value$plusargs("bursts=%d", bursts)) bursts = 6;
      if (!$value$plusargs("bp=%d", sink.stall_pct)) sink.stall_pct = 20;
      for (int b = 0; b < bursts; b++) begin
        bss_setup_t st = setup_default();
        bss_cell cells[$];
        int n_cells = rng.range(1, 4);
        int length = 2400 + rng.range(0, 1500);
        int rate = rng.chance(50) ? 2 : rng.range(3, 8);
        bss_stream s;
        st.lmax = rng.chance(30) ? 4 : rng.chance(50) ? 64 : 8;
        st.window = rng.range(2, 20);
        st.advance = rng.range(0, 17);
        st.mask = rng.chance(80) ? 7 : rng.range(1, 6);
        st.t_pss = rng.range(700, 1200);
        st.t_sss = rng.range(3000, 9000);
        st.t_dmrs = rng.range(15000, 35000);
        for (int c = 0; c < n_cells; c++) begin
          bss_cell one = new(rng.range(0, 1007), rng.range(0, 7), rng.range(300, length - 1200),
                              (rng.uniform() - 0.5) * 0.9, 300.0 + 900.0 * rng.uniform());
          cells.push_back(one);
        end
        configure(st);
        s = build(cells, length, 40.0 + 200.0 * rng.uniform(), b & 15);

        // A retune in some bursts cuts the stream into segments
        if (rng.chance(40)) begin
          int cut = rng.range(500, s.size() - 100);
          for (int n = cut; n < s.size(); n++) s.tuser[n] = (b + 7) & 15;
          $display("burst %0d: segment change at sample %0d of the burst", b, cut);
        end
        $display("burst %0d: %0d cells, %0d samples, %0d cycles a sample", b, n_cells, s.size(), rate);
        samples.send(s, rate);
      end
    endtask

    // Job engine back to back with every sample in the ring
    task test_throughput();
      bss_setup_t st = setup_default();
      bss_cell cells[$];
      longint input_end, worst = 0, total = 0;
      int counted = 0;
      if (!$value$plusargs("bp=%d", sink.stall_pct)) sink.stall_pct = 10;
      st.t_sss = 800;

      // Four timings, all three N_ID2 at each
      for (int g = 0; g < 4; g++)
        for (int u = 0; u < 3; u++)
          cells.push_back(make_cell(3 * rng.range(0, 335) + u, rng.range(0, 7), 400 + 1000 * g,
                                    (rng.uniform() - 0.5) * 0.4, 600.0));
      configure(st);
      samples.send(build(cells, 400 + 1000 * 3 + 1200, 150.0), 2);
      input_end = cycle;
      drain();

      // A gap counts once the FFT of its job cannot have waited for samples
      for (int i = 2; i < sb.seen.size(); i++)
        if (sb.seen[i-2].cycle > input_end) begin
          longint gap = sb.seen[i].cycle - sb.seen[i-1].cycle;
          counted++;
          total += gap;
          if (gap > worst) worst = gap;
        end
      if (counted == 0) check(0, "no back-to-back records with every sample in the ring");
      else begin
        $display("throughput: %0d of %0d records back to back, mean %.1f, worst %0d cycles a candidate",
                 counted, sb.seen.size(), real'(total) / counted, worst);
        check(worst <= 1536, $sformatf("%0d cycles between back-to-back records", worst));
      end
    endtask

    // One SSB with no later one: its record comes on its own
    task test_latency();
      bss_setup_t st = setup_default();
      bss_cell cells[$];
      bss_stream s;
      longint last_needed;
      cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), 600, 0.1, 900.0));
      configure(st);
      s = build(cells, 600 - st.advance + 1078 + 2, 20.0);
      samples.send(s, 2);
      last_needed = cycle;
      drain();
      check(sb.seen.size() == 1, $sformatf("%0d records for one SSB", sb.seen.size()));
      if (sb.seen.size() > 0)
        $display("latency: record out %0d cycles after the last sample of its job",
                 sb.seen[0].cycle - last_needed);
      expect_found(cells, 8);
    endtask

    // Cells around one SSB position
    function void position_cells(ref bss_cell cells[$], longint start, int per_position,
                                 int position);
      for (int i = 0; i < per_position; i++) begin
        bss_cell c = new(3 * rng.range(0, 335) + (i % 3), position % 8, start + 13 * i,
                         (rng.uniform() - 0.5) * 0.2, 700.0);
        cells.push_back(c);
      end
    endfunction

    task load(int scs_khz, int lmax, int per_position, int rate, int n_list[$], int t_pss);
      bss_setup_t st = setup_default();
      bss_cell cells[$];
      int first_symbol[4] = '{4, 8, 16, 20};
      int position = 0;
      longint last = 0;
      if (!$value$plusargs("bp=%d", sink.stall_pct)) sink.stall_pct = 10;
      st.lmax = lmax;
      st.t_pss = t_pss;
      st.t_sss = 800;
      void'($value$plusargs("t_pss=%d", st.t_pss));
      void'($value$plusargs("t_sss=%d", st.t_sss));
      foreach (n_list[n])
        for (int j = 0; j < 4; j++) begin
          longint p = 300 + symbol_start(first_symbol[j] + 28 * n_list[n], scs_khz) -
              symbol_start(4, scs_khz);
          position_cells(cells, p, per_position, position++);
          last = p;
        end
      expect_clean = 1;
      configure(st);
      $display("load: %0d positions, %0d cells, %0d cycles a sample", position, cells.size(), rate);
      samples.send(build(cells, int'(last) + 13 * per_position + 1300, 150.0), rate);
      drain();
      $display("load: %0d candidates for %0d cells", sb.model.cands.size(), cells.size());
      check(sb.model.cands.size() * 100 >= cells.size() * 85 &&
            sb.model.cands.size() * 100 <= cells.size() * 115,
            $sformatf("load stimulus gave %0d candidates for %0d cells", sb.model.cands.size(),
                      cells.size()));
    endtask

    task test_load_b();
      int n_list[$] = '{0, 1};
      load(30, 8, 8, 8, n_list, 600);
    endtask

    task test_load_d();
      int n_list[$];
      int full;
      if (!$value$plusargs("full=%d", full)) full = 0;
      if (full) n_list = '{0, 1, 2, 3, 5, 6, 7, 8, 10, 11, 12, 13, 15, 16, 17, 18};
      else n_list = '{0, 1, 2, 3};
      load(120, 64, 2, 2, n_list, `BSS_RST_T_PSS);
    endtask

    // Commits while samples stream, each at least 32 cycles after the last
    task test_commit();
      bss_setup_t st = setup_default();
      bss_cell cells[$];
      bss_stream s;
      bit done = 0;
      int commits = 0;
      if (!$value$plusargs("bp=%d", sink.stall_pct)) sink.stall_pct = 10;
      for (int i = 0; i < 10; i++)
        cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), 400 + 700 * i + rng.range(0, 300),
                                  (rng.uniform() - 0.5) * 0.8, 900.0));
      configure(st);
      s = build(cells, 400 + 700 * 10 + 1500, 30.0);
      fork
        begin
          samples.send(s, 2);
          done = 1;
        end
      join_none
      while (!done) begin
        cycles(rng.range(40, 3000));
        if (done) break;
        st.window = rng.range(2, 24);
        st.advance = rng.range(0, 17);
        st.mask = rng.chance(70) ? 7 : rng.range(0, 7);
        st.enable = rng.chance(85);
        st.t_pss = rng.range(600, 1100);
        st.lmax = rng.chance(50) ? 8 : rng.chance(50) ? 4 : 64;
        configure(st);
        commits++;
      end
      $display("commit: %0d commits while streaming", commits);
    endtask

    // Flushes while candidates are queued, tready high
    task test_flush();
      bss_setup_t st = setup_default();
      bss_cell cells[$];
      bss_stream s;
      bit done = 0;
      int flushes = 0;
      sink.stall_pct = 0;
      for (int i = 0; i < 12; i++)
        cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), 400 + 160 * i, 0.0, 900.0));
      configure(st);
      s = build(cells, 400 + 160 * 12 + 1300, 20.0);
      fork
        begin
          samples.send(s, 2);
          done = 1;
        end
      join_none
      cycles(rng.range(3000, 5000));
      while (flushes < 3) begin
        longint at_count = sb.model.count(), at_cycle;
        bit [31:0] v;
        apb.write(`BSS_REG_CMD, 32'h2);
        at_cycle = cycle;
        flushes++;
        cycles(`BSS_FLUSH_BOUND + 4);
        foreach (sb.pending[i]) begin
          bss_cand_t c = sb.model.cands[sb.pending[i]];
          check(c.report + 64 >= at_count,
                $sformatf("candidate N_ID2 %0d timing %0d reported before the flush has no record %0d cycles after it",
                          c.nid2, c.timing, cycle - at_cycle));
        end
        apb.read(`BSS_REG_STATUS, v);
        check(!v[`BSS_STAT_FLUSHING], "STATUS still shows a flush in progress");
        apb.read(`BSS_REG_IRQ_STATUS, v);
        check(v[`BSS_IRQ_FLUSH_DONE], "IRQ bit FLUSH_DONE not set after a flush");
        apb.write(`BSS_REG_IRQ_STATUS, 32'h80);
        cycles(rng.range(1500, 4000));
      end
      wait (done);
    endtask

    // Samples faster than one every two cycles stall, and none is lost
    task test_rate();
      bss_setup_t st = setup_default();
      bss_cell cells[$];
      cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), 450, 0.05, 900.0));
      configure(st);
      samples.send(build(cells, 1900, 20.0), 1);
      drain();
      check(sb.cnt_rate_err > 0, "no stalled cycle at one sample a cycle");
      $display("rate: %0d stalled cycles for %0d samples", sb.cnt_rate_err, sb.cnt_samples);
      expect_found(cells, 8);
    endtask

    // Records held back until the candidate queue overflows
    task test_drop();
      bss_setup_t st = setup_default();
      bss_cell cells[$];
      bss_stream s;
      for (int i = 0; i < 30; i++)
        cells.push_back(make_cell(3 * rng.range(0, 335) + (i % 3), rng.range(0, 7),
                                  400 + 1100 * (i / 3), (rng.uniform() - 0.5) * 0.4, 600.0));
      configure(st);
      s = build(cells, 400 + 1100 * 10 + 1300, 150.0);
      sink.stall_pct = 100;
      samples.send(s, 2);
      cycles(rng.range(0, 20000));
      sink.stall_pct = rng.chance(50) ? 0 : 30;
      drain();
      $display("drop: %0d candidates, %0d records, %0d dropped", sb.model.cands.size(), sb.cnt_records,
               sb.cnt_drop + sb.unmatched_complete());
      check(sb.cnt_drop + sb.unmatched_complete() > 0, "no candidate dropped");
    endtask

    // Flush with nothing to end, flush with commit, clear with traffic
    task test_commands();
      bss_setup_t st = setup_default();
      bss_cell cells[$];
      bit [31:0] v;
      bit done = 0;
      sink.stall_pct = 0;
      apb.write(`BSS_REG_IRQ_STATUS, 32'hFF);
      apb.write(`BSS_REG_CMD, 32'h2);
      cycles(3);
      apb.read(`BSS_REG_IRQ_STATUS, v);
      check(v[`BSS_IRQ_FLUSH_DONE], "FLUSH_DONE not set within three cycles of a flush with nothing to end");
      apb.write(`BSS_REG_IRQ_STATUS, 32'h80);

      // Commit and flush in one write
      for (int i = 0; i < 8; i++)
        cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), 400 + 200 * i, 0.1, 800.0));
      configure(st);
      fork
        begin
          samples.send(build(cells, 400 + 200 * 8 + 1300, 60.0), 2);
          done = 1;
        end
      join_none
      cycles(rng.range(2500, 4000));
      st.window = rng.range(2, 30);
      apb.write(`BSS_REG_CFG, {11'h0, 5'(st.advance), 2'b0, 6'(st.window), 1'b0, 3'(st.mask), 1'b0,
                               2'(lmax_code(st.lmax)), 1'b1});
      apb.write(`BSS_REG_CMD, 32'h3);
      cycles(`BSS_FLUSH_BOUND + 4);
      apb.read(`BSS_REG_CFG_ACT, v);
      check(v[`BSS_CFGR_WINDOW] == 6'(st.window), $sformatf("CFG_ACT %08h after commit with flush", v));
      apb.read(`BSS_REG_IRQ_STATUS, v);
      check(v[`BSS_IRQ_FLUSH_DONE], "FLUSH_DONE not set after a flush with a commit");
      wait (done);
      drain();

      // TIME_HI latched by TIME_LO
      apb.read(`BSS_REG_TIME_LO, v);
      check(v == 32'(sb.cnt_samples), $sformatf("TIME_LO %0d, ledger %0d", v, sb.cnt_samples));
      apb.read(`BSS_REG_TIME_HI, v);
      check(v == 0, $sformatf("TIME_HI %08h", v));
    endtask

    // A commit lands while a search is open, with the same or a new configuration
    task test_recommit();
      bss_setup_t st = setup_default();
      int rounds;
      if (!$value$plusargs("rounds=%d", rounds)) rounds = 8;
      if (!$value$plusargs("bp=%d", sink.stall_pct)) sink.stall_pct = 10;
      configure(st);
      for (int r = 0; r < rounds; r++) begin
        bss_cell cells[$];
        bss_stream s;
        bit done = 0;
        longint base = sb.model.count();
        longint peak;
        int offset = rng.range(-6, 10);
        cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), 400, 0.05, 900.0));
        s = build(cells, 1700, 30.0);
        peak = base + 400 + 259;
        fork
          begin
            samples.send(s, 2);
            done = 1;
          end
        join_none
        while (sb.model.count() < peak + offset) cycles(1);
        if (r % 2 == 1) begin
          st.t_pss = rng.range(800, 1000);
          apb.write(`BSS_REG_T_PSS, 32'(st.t_pss));
        end
        apb.write(`BSS_REG_CMD, 32'h1);
        $display("round %0d: commit %s at sample %0d, peak expected at lag %0d", r,
                 (r % 2) ? "of a new T_PSS" : "of the same configuration", sb.model.count(), peak);
        wait (done);
        cycles(40);
        drain();
      end
    endtask

    // One SSB and a short tail after its job's last sample, from reset each time
    task test_tail();
      int tails, hung = 0;
      if (!$value$plusargs("tails=%d", tails)) tails = 24;
      for (int t = 0; t < tails; t++) begin
        bss_setup_t st = setup_default();
        bss_cell cells[$];
        longint p = 600 + rng.range(0, 1);
        int tail = (t < 16) ? t : rng.range(16, 600);
        int rate = rng.chance(50) ? 2 : 8;
        if (t > 0) begin
          sys_vif.drv_cb.rst_drive_n <= 1'b0;
          cycles(4);
          sys_vif.drv_cb.rst_drive_n <= 1'b1;
          cycles(2);
        end
        samples.sent = 0;
        apb.write(`BSS_REG_IRQ_ENABLE, 32'(sb.irq_enable));
        configure(st);
        cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), p, 0.1, 900.0));
        samples.send(build(cells, int'(p) - st.advance + 1078 + tail, 20.0), rate);
        drain();
        if (sb.unmatched_complete() != 0) begin
          hung++;
          $display("tail %0d after the last sample of the job: no record, timing %0d, rate %0d", tail,
                   p, rate);
        end else $display("tail %0d: record after %0d samples, rate %0d", tail, sb.seen[0].sample_count,
                          rate);
      end
      check(hung == 0, $sformatf("%0d of %0d single SSBs without a record", hung, tails));
    endtask
  endclass

endpackage
