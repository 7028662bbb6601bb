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
      longint drops = sb.dropped_since_clear();
      longint accepted = sb.accepted_since_clear();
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
      check(v == 32'(sb.sample_time), $sformatf("TIME_LO %0d, ledger %0d", v, sb.sample_time));
      apb.read(`BSS_REG_STATUS, v);
      check(v[`BSS_STAT_GEN] == 4'(sb.gen), $sformatf("STATUS generation %0d, ledger %0d",
                                                      v[`BSS_STAT_GEN], sb.gen));
      // The sequencer can hold one candidate while the FFT runs the job of another
      check(int'(v[`BSS_STAT_CAND_LEVEL]) <= sb.waiting() &&
            int'(v[`BSS_STAT_CAND_LEVEL]) + 2 >= sb.waiting(),
            $sformatf("STATUS %0d candidates queued, %0d waiting for samples",
                      v[`BSS_STAT_CAND_LEVEL], sb.waiting()));
      foreach (sb.pending[i]) begin
        bss_cand_t c = sb.model.cands[sb.pending[i]];
        $display("  no record for candidate %0d: N_ID2 %0d timing %0d lag %0d reported at lag %0d gen %0d%s",
                 sb.pending[i], c.nid2, c.timing, c.lag, c.report, c.cfg.gen,
                 sb.model.complete(c) ? "" : ", samples still missing");
      end
      $display("  STATUS %08h at the end", v);
      if (drops > 0 && !sb.drop_exact) sb.irq_status[`BSS_IRQ_DROP] = 1;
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
        "seg_ssb": test_seg_ssb();
        "seg_window": test_seg_window();
        "seg_close": test_seg_close();
        "seg_read": test_seg_read();
        "retune": test_retune();
        "flush_full": test_flush_full(0);
        "flush_twice": test_flush_full(1);
        "flush_wait": test_flush_wait();
        "flush_edge": test_flush_edge();
        "overload": test_overload();
        "rate_burst": test_rate_burst();
        "cfg_fields": test_cfg_fields();
        "cfg_refused": test_cfg_refused();
        "cfg_search": test_cfg_search();
        "cfg_enqueue": test_cfg_enqueue();
        "cfg_disable": test_cfg_disable();
        "extreme_zero": test_extreme(0);
        "extreme_lsb": test_extreme(1);
        "extreme_fullscale": test_extreme(2);
        "clear": test_clear();
        "irq": test_irq();
        "reset_phases": test_reset_phases();
        "reset_early": test_reset_early();
        "flush_grid": test_flush_grid();
        "reset_apb": test_reset_apb();
        default: $fatal(1, "unknown test %s", name);
      endcase
      if (name != "model") begin
        drain();
        finish();
      end
      cycles(4);
      check(samples.sent == sb.sample_time, $sformatf("%0d samples sent, %0d accepted", samples.sent,
                                                   sb.sample_time));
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
    // Background sending
    bit sending = 0;

    task send_background(bss_stream s, int rate);
      sending = 1;
      fork
        begin
          samples.send(s, rate);
          sending = 0;
        end
      join_none
    endtask

    task wait_sent();
      while (sending) cycles(1);
    endtask

    function int next_tag(int tag);
      return (tag + 1 + rng.range(0, 13)) % 16;
    endfunction

    // Retag every sample from index first of the stream on
    function void retag(bss_stream s, int first, int tag);
      for (int n = first; n < s.size(); n++) s.tuser[n] = tag;
    endfunction

    // Record of the candidate with this timing and N_ID2, or -1
    function int record_of(longint timing, int nid2 = -1);
      foreach (sb.seen[i]) begin
        bss_rec_t r = sb.seen[i].rec;
        if (r.beat0[`BSS_REC_TIMING] == 32'(timing) &&
            (nid2 < 0 || int'(r.beat0[`BSS_REC_NID2]) == nid2))
          return i;
      end
      return -1;
    endfunction

    function int status_of(int i);
      return int'(sb.seen[i].rec.beat0[`BSS_REC_STATUS]);
    endfunction

    // The candidate of a cell, with its status checked
    function void expect_ending(bss_cell c, int want, string what);
      int i = record_of(c.index, c.nid % 3);
      if (i < 0) begin
        check(0, $sformatf("%s: no record for cell %s", what, c.text()));
        return;
      end
      check(status_of(i) == want, $sformatf("%s: cell %s ends %s, want %s", what, c.text(),
                                             status_name(status_of(i)), status_name(want)));
    endfunction

    // No record from a lag whose correlator window holds a segment start
    function void expect_untested(longint cut, string what);
      foreach (sb.seen[i]) begin
        longint lag = longint'(sb.seen[i].rec.beat0[`BSS_REC_TIMING]) + 259;
        check(!(lag >= cut && lag < cut + 264),
              $sformatf("%s: record from lag %0d, %0d lags after the change", what, lag, lag - cut));
      end
    endfunction

    // Every candidate whose window crosses a segment start ends TRUNCATED, the others do not
    function void expect_truncation();
      foreach (sb.seen[i]) begin
        bss_cand_t c;
        longint w;
        bit crosses = 0;
        int st = status_of(i);
        if (sb.seen[i].cand < 0) continue;
        c = sb.model.cands[sb.seen[i].cand];
        w = sb.model.wstart(c);
        foreach (sb.model.seg_starts[k])
          if (sb.model.seg_starts[k] > w && sb.model.seg_starts[k] <= w + 1077 &&
              sb.model.seg_starts[k] > c.report)
            crosses = 1;
        if (st == `BSS_ST_FLUSHED || st == `BSS_ST_OVERRUN) continue;
        check(crosses == (st == `BSS_ST_TRUNCATED),
              $sformatf("candidate timing %0d, window %0d to %0d, %s a segment start, ends %s",
                        c.timing, w, w + 1077, crosses ? "crosses" : "does not cross",
                        status_name(st)));
      end
    endfunction

    function void expect_none_lost();
      check(sb.dropped.size() == 0, $sformatf("%0d candidates dropped", sb.dropped.size()));
      check(sb.pending.size() == 0, $sformatf("%0d candidates without a record", sb.pending.size()));
    endfunction

    // Change inside an SSB, then an SSB of the new segment
    task test_seg_ssb();
      bss_setup_t st = setup_default();
      int tag = 0;
      configure(st);
      for (int r = 0; r < 6; r++) begin
        bss_cell cells[$];
        bss_stream s;
        int cut = 400 + ((r == 0) ? 259 + st.window + 1 : (r == 1) ? 1077 - st.advance : rng.range(300, 1060));
        cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), 400, 0.05, 900.0));
        cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), cut + 300, -0.05, 900.0));
        s = build(cells, cut + 300 + 1400, 30.0, tag);
        tag = next_tag(tag);
        retag(s, cut, tag);
        $display("seg_ssb %0d: change %0d samples after the first PSS sample", r, cut - 400);
        samples.send(s, 2);
        drain();
        expect_ending(cells[0], `BSS_ST_TRUNCATED, "change inside the SSB");
        expect_ending(cells[1], `BSS_ST_DETECTED, "SSB after the change");
      end
      expect_truncation();
      expect_none_lost();
    endtask

    // Change inside the correlator window of a PSS
    task test_seg_window();
      bss_setup_t st = setup_default();
      int tag = 3;
      configure(st);
      for (int r = 0; r < 6; r++) begin
        bss_cell cells[$];
        bss_stream s;
        longint base = sb.model.count();
        int cut = 400 + ((r == 0) ? -4 : (r == 1) ? 259 : rng.range(-4, 259));
        int later = cut + ((r < 3) ? 5 : rng.range(5, 200));
        cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), 400, 0.05, 900.0));
        cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), later + 1100, 0.1, 900.0));
        s = build(cells, later + 1100 + 1400, 30.0, tag);
        tag = next_tag(tag);
        retag(s, cut, tag);
        $display("seg_window %0d: change at lag %0d of the PSS, next SSB %0d after the change", r,
                 cut - 400 - 259, later + 1100 - cut);
        samples.send(s, 2);
        drain();
        expect_untested(cut + base, "change in the correlator window");
        expect_ending(cells[1], `BSS_ST_DETECTED, "SSB of the new segment");
      end

      // The earliest tested lag, and a window reaching back into the old segment
      for (int r = 0; r < 3; r++) begin
        bss_cell cells[$];
        bss_stream s;
        int cut = 500;
        cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), cut + 5 + r, 0.0, 900.0));
        s = build(cells, cut + 1500, 30.0, tag);
        tag = next_tag(tag);
        retag(s, cut, tag);
        samples.send(s, 2);
        drain();
        expect_ending(cells[0], `BSS_ST_DETECTED, "PSS at the first tested lag");
      end
      expect_truncation();
      expect_none_lost();
    endtask

    // Two changes close together
    task test_seg_close();
      bss_setup_t st = setup_default();
      int tag = 5;
      configure(st);
      for (int r = 0; r < 6; r++) begin
        bss_cell cells[$];
        bss_stream s;
        int first_cut = 400 + rng.range(300, 1000);
        int gap = (r == 0) ? 1 : (r == 1) ? 264 : rng.range(2, 300);
        int old_tag = tag;
        cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), 400, 0.05, 900.0));
        cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), first_cut + gap + 40, 0.0,
                                  900.0));
        s = build(cells, first_cut + gap + 40 + 1400, 30.0, tag);
        tag = next_tag(tag);
        retag(s, first_cut, tag);
        tag = (r % 2) ? old_tag : next_tag(tag);
        retag(s, first_cut + gap, tag);
        $display("seg_close %0d: changes %0d samples apart", r, gap);
        samples.send(s, 2);
        drain();
        expect_ending(cells[0], `BSS_ST_TRUNCATED, "SSB before two changes");
        expect_ending(cells[1], `BSS_ST_DETECTED, "SSB after two changes");
      end
      expect_truncation();
      expect_none_lost();
    endtask

    // Change while the job reads, including one sample either side of its last
    task test_seg_read();
      bss_setup_t st = setup_default();
      int tag = 9;
      int offsets[$] = '{1077, 1078, 1, 1079, 0};
      configure(st);
      for (int r = 0; r < 8; r++) begin
        bss_cell cells[$];
        bss_stream s;
        int offset = (r < offsets.size()) ? offsets[r] : rng.range(270, 1076);
        int w = 400 - st.advance;
        int cut = w + offset;
        int rate = 8;
        if (cut <= 400 + 259 + st.window) cut = 400 + 259 + st.window + 1 + rng.range(0, 40);
        cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), 400, 0.05, 900.0));
        s = build(cells, w + 1078 + 400, 30.0, tag);
        tag = next_tag(tag);
        retag(s, cut, tag);
        $display("seg_read %0d: change at sample %0d of the job's 1078", r, cut - w);
        samples.send(s, rate);
        drain();
        expect_ending(cells[0], (cut - w <= 1077) ? `BSS_ST_TRUNCATED : `BSS_ST_DETECTED,
                      $sformatf("change at sample %0d of the job", cut - w));
      end
      expect_truncation();
      expect_none_lost();
    endtask

    // Retuning run, with SSBs inside the segments and across the changes
    task test_retune();
      bss_setup_t st = setup_default();
      bss_cell whole[$];
      int segments = 8, length = 4000, rate = 2, tag = 0;
      real noise = 900.0 / $pow(10.0, 10.0 / 20.0);
      if ($test$plusargs("long")) begin
        segments = 200;
        length = 38400;
        rate = 8;
        max_cycles = 64'd200_000_000;
      end
      void'($value$plusargs("segments=%d", segments));
      void'($value$plusargs("segment_length=%d", length));
      void'($value$plusargs("rate=%d", rate));
      sb.quiet = $test$plusargs("long");
      configure(st);
      for (int k = 0; k < segments; k++) begin
        bss_cell cells[$];
        bss_stream s;
        int per = (length >= 8000) ? length / 4000 : 1;
        for (int j = 0; j < per; j++) begin
          int lo = 300 + j * (length / per), hi = (j + 1) * (length / per) - 1400;
          cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), rng.range(lo, hi),
                                    (rng.uniform() - 0.5) * 0.6, 900.0));
        end
        if (k < segments - 1)
          cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7),
                                    length - rng.range(280, 1000), 0.1, 900.0));
        s = build(cells, length, noise, tag);
        tag = next_tag(tag);
        for (int j = 0; j < cells.size() - ((k < segments - 1) ? 1 : 0); j++)
          whole.push_back(cells[j]);
        samples.send(s, rate);
        if (k % 20 == 19) $display("retune: %0d segments sent", k + 1);
      end
      drain();
      expect_found(whole, 8);
      expect_truncation();
      expect_none_lost();
      $display("retune: %0d segments of %0d samples, %0d SSBs inside, %0d records, %0d TRUNCATED",
               segments, length, whole.size(), sb.seen.size(), sb.cnt_status[`BSS_ST_TRUNCATED]);
    endtask

    // Three N_ID2 at one timing every spacing samples. Overlapping SSBs need a low T_pss,
    // which also passes noise, so a silent tail lets every job's samples arrive without
    // adding candidates.
    function bss_stream dense(int groups, int spacing, int extra, ref bss_cell cells[$]);
      bss_stream s;
      for (int g = 0; g < groups; g++)
        for (int u = 0; u < 3; u++)
          cells.push_back(make_cell(3 * rng.range(0, 335) + u, rng.range(0, 7), 400 + spacing * g,
                                    (rng.uniform() - 0.5) * 0.4, 600.0));
      s = build(cells, 400 + spacing * groups + 1300 + extra, 60.0);
      for (int n = 0; n < 1600; n++) begin
        s.i_part.push_back(0);
        s.q_part.push_back(0);
        s.tuser.push_back(s.tuser[s.tuser.size() - 1]);
      end
      return s;
    endfunction

    task wait_queue_level(int level, output bit [31:0] v);
      do apb.read(`BSS_REG_STATUS, v); while (int'(v[`BSS_STAT_CAND_LEVEL]) < level && sending);
    endtask

    // Poll IRQ_STATUS after a flush for the first read showing FLUSH_DONE
    task poll_flush_done(longint from, output longint seen_at);
      bit [31:0] v;
      seen_at = -1;
      while (cycle - from < 600) begin
        apb.read(`BSS_REG_IRQ_STATUS, v);
        if (v[`BSS_IRQ_FLUSH_DONE]) begin
          seen_at = cycle;
          return;
        end
      end
    endtask

    function void report_flushes(longint done_at);
      longint last = -1;
      foreach (sb.flushes[f]) begin
        longint bound = sb.flushes[f].last_flushed - sb.flushes[f].cycle;
        $display("flush at cycle %0d: %0d candidates in its snapshot, %0d left from the record queue, last FLUSHED record %0d cycles after the write",
                 sb.flushes[f].cycle, sb.flushes[f].snapshot.size(), sb.flushes[f].kept,
                 sb.flushes[f].last_flushed < 0 ? -1 : bound);
        if (sb.flushes[f].last_flushed >= 0)
          check(bound <= `BSS_FLUSH_BOUND, $sformatf("last FLUSHED record %0d cycles after the write",
                                                     bound));
        if (sb.flushes[f].last_flushed > last) last = sb.flushes[f].last_flushed;
      end
      if (last >= 0) begin
        $display("flush: FLUSH_DONE first read set %0d cycles after the last FLUSHED beat", done_at - last);
        check(done_at > last, $sformatf("FLUSH_DONE read set %0d cycles after the last FLUSHED beat",
                                            done_at - last));
      end
      check(done_at >= 0, "FLUSH_DONE never set");
    endfunction

    // Flush with a full candidate queue and the back end running, once or twice
    task test_flush_full(bit twice);
      bss_setup_t st = setup_default();
      bss_cell cells[$];
      bss_stream s;
      bit [31:0] v;
      longint at, done_at;
      sink.stall_pct = 0;
      apb.write(`BSS_REG_IRQ_STATUS, 32'hFF);
      st.t_pss = 250;
      configure(st);
      s = dense(16, 140, 0, cells);
      if (twice) sink.stall_pct = 100;
      send_background(s, 2);
      wait_queue_level(twice ? 10 : 16, v);

      // Let records pile up in the record queue before the first flush
      if (twice) while (sb.model.count() < 4800 && sending) cycles(16);
      $display("flush: STATUS %08h, %0d candidates queued, job %s", v, v[`BSS_STAT_CAND_LEVEL],
               v[`BSS_STAT_BUSY] ? "running" : "idle");
      check(twice || v[`BSS_STAT_CAND_LEVEL] == 16, "candidate queue never full");
      fork
        begin
          cycles(2);
          sink.stall_pct = 0;
        end
      join_none
      apb.write(`BSS_REG_CMD, 32'h2);
      at = cycle;
      if (twice) begin
        cycles(rng.range(2, 40));
        apb.read(`BSS_REG_STATUS, v);
        check(v[`BSS_STAT_FLUSHING], "STATUS shows no flush in progress right after the write");
        apb.write(`BSS_REG_CMD, 32'h2);
      end
      poll_flush_done(at, done_at);
      wait_sent();
      drain();
      report_flushes(done_at);
    endtask

    // Cycles from the report lag's sample to the CNT_CAND step, to within one read
    task measure_entry(output longint low, output longint high);
      bss_cell cells[$];
      bit [31:0] v, first;
      int cands = sb.model.cands.size();
      longint accepted;
      cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), 400, 0.05, 900.0));
      send_background(build(cells, 1800, 30.0), 2);
      while (sb.model.cands.size() == cands) cycles(1);
      accepted = sb.accept_cycle[sb.model.cands[sb.model.cands.size() - 1].report];
      apb.read(`BSS_REG_CNT_CAND, first);
      do apb.read(`BSS_REG_CNT_CAND, v); while (v == first && cycle - accepted < 400);

      // Read edges as the monitor saw them, the step lies between the last two
      cycles(1);
      low = sb.cand_read_cycle[0] - accepted;
      high = sb.cand_read_cycle[1] - 1 - accepted;
      wait_sent();
      drain();
      $display("candidate entry: CNT_CAND steps between %0d and %0d cycles after the report lag's sample",
               low, high);
    endtask

    // Flush swept over the cycles around a candidate's entry into the queue
    task test_flush_edge();
      bss_setup_t st = setup_default();
      longint low, high;
      int boundary = -1000;
      sink.stall_pct = 0;
      configure(st);
      measure_entry(low, high);
      for (int d = int'(low) - 8; d <= int'(high) + 8; d++) begin
        bss_cell cells[$];
        int cands = sb.model.cands.size();
        longint accepted, offset;
        int i;
        cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), 400, 0.05, 900.0));
        send_background(build(cells, 1800, 30.0), 2);
        while (sb.model.cands.size() == cands) cycles(1);
        accepted = sb.accept_cycle[sb.model.cands[sb.model.cands.size() - 1].report];
        while (cycle < accepted + d - 2) cycles(1);
        apb.write(`BSS_REG_CMD, 32'h2);

        // The monitor can run after the driver at one edge, so the ledger is read a cycle later
        cycles(1);
        offset = sb.flush_cycles[sb.flush_cycles.size() - 1] - accepted;
        wait_sent();
        drain();
        i = record_of(cells[0].index, cells[0].nid % 3);
        if (i < 0) begin
          check(0, "flush_edge: no record");
          continue;
        end
        $display("flush_edge: write %0d cycles after the report lag's sample, record %s", offset,
                 status_name(status_of(i)));
        if (status_of(i) == `BSS_ST_FLUSHED) begin
          if (boundary < -999) boundary = int'(offset);
        end else
          check(boundary < -999, $sformatf("candidate ran normally with the write %0d cycles after its report, though an earlier write at %0d flushed",
                                            offset, boundary));
        apb.write(`BSS_REG_IRQ_STATUS, 32'h80);
      end
      $display("flush_edge: the first write that flushed came %0d cycles after the report lag's sample, the candidate entered %0d to %0d cycles after it",
               boundary, low, high);
      check(boundary >= low && boundary <= high, "the first flushing write is not in the cycle the candidate entered");
    endtask

    // Flush while the only job waits for samples, then traffic resumes
    task test_flush_wait();
      bss_setup_t st = setup_default();
      sink.stall_pct = 0;
      configure(st);
      for (int r = 0; r < 3; r++) begin
        bss_cell cells[$];
        bss_stream s;
        bit [31:0] v;
        longint at, done_at;
        int stop = 400 + 259 + st.window + rng.range(20, 600);
        apb.write(`BSS_REG_IRQ_STATUS, 32'h80);
        sb.flushes.delete();
        cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), 400, 0.05, 900.0));
        cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), stop + 500, 0.0, 900.0));
        s = build(cells, stop + 500 + 1400, 30.0);
        samples.send(s, 2, 0, stop);
        cycles(rng.range(40, 400));
        apb.read(`BSS_REG_STATUS, v);
        $display("flush_wait %0d: stream stopped %0d samples after the PSS, STATUS %08h", r, stop - 400, v);
        apb.write(`BSS_REG_CMD, 32'h2);
        at = cycle;
        poll_flush_done(at, done_at);
        samples.send(s, 2, stop + 1);
        drain();
        report_flushes(done_at);
        expect_ending(cells[0], `BSS_ST_FLUSHED, "job waiting for samples");
        expect_ending(cells[1], `BSS_ST_DETECTED, "SSB after the flush");
      end
    endtask

    // Flush swept over the back end of one job, each write from reset and followed by a second SSB
    task test_flush_grid();
      bss_setup_t st = setup_default();
      bss_cell cells[$];
      bss_stream s;
      int first = 280, last = 1250, step = 1;
      int boundary = -1000, points = 0, flushed = 0;
      void'($value$plusargs("flush_first=%d", first));
      void'($value$plusargs("flush_last=%d", last));
      void'($value$plusargs("flush_step=%d", step));
      max_cycles = 64'd20_000_000;
      sink.stall_pct = 0;

      // One stream for every point, so that only the write moves
      cells.push_back(make_cell(321, 6, 400, 0.1, 1000.0));
      s = build(cells, 1700, 30.0);

      // First the write in the cycle after the last of the 1,700 samples
      flush_grid_point(st, cells[0], s, -1, boundary, flushed);
      points++;
      for (int d = first; d <= last; d += step) begin
        flush_grid_point(st, cells[0], s, d, boundary, flushed);
        points++;
      end
      $display("flush_grid: %0d points from %0d to %0d cycles after the job's last window sample, %0d FLUSHED, first unflushed write at %0d",
               points, first, last, flushed, boundary);
      check(flushed > 0, "flush_grid: no point ended FLUSHED");
    endtask

    task flush_grid_point(bss_setup_t st, bss_cell ssb, bss_stream s, int delay, inout int boundary,
                          inout int flushed);
      bss_cell later[$];
      bss_cand_t c;
      longint last_read, target, at, offset, done_at;
      int i;

      // Clean start
      sys_vif.drv_cb.rst_drive_n <= 1'b0;
      cycles(4);
      sys_vif.drv_cb.rst_drive_n <= 1'b1;
      cycles(2);
      samples.sent = 0;
      apb.write(`BSS_REG_IRQ_ENABLE, rng.word() & 32'hFF);
      configure(st);

      send_background(s, 2);
      while (sb.model.cands.size() == 0 && sending) cycles(1);
      if (sb.model.cands.size() == 0) begin
        check(0, "flush_grid: the SSB gave no candidate");
        wait_sent();
        return;
      end
      c = sb.model.cands[0];
      last_read = sb.model.wstart(c) + 1077;
      while (sb.model.count() <= last_read) cycles(1);

      // The write lands four cycles after the call
      if (delay < 0) target = sb.accept_cycle[last_read] + 2 * (s.size() - 1 - last_read) + 1;
      else target = sb.accept_cycle[last_read] + delay;
      while (cycle < target - 4) cycles(1);
      apb.write(`BSS_REG_CMD, 32'h2);

      // The monitor can run after the driver at one edge, so the ledger is read a cycle later
      cycles(1);
      at = sb.flush_cycles[sb.flush_cycles.size() - 1];
      offset = at - sb.accept_cycle[last_read];
      poll_flush_done(at, done_at);
      wait_sent();
      if (delay < 0)
        check(at == sb.accept_cycle[s.size() - 1] + 1,
              $sformatf("flush_grid: testbench wrote CMD %0d cycles after the last sample, not in the cycle after it",
                        at - sb.accept_cycle[s.size() - 1]));
      drain();
      report_flushes(done_at);

      i = record_of(ssb.index, ssb.nid % 3);
      if (i < 0) check(0, $sformatf("flush_grid: write %0d cycles after the last window sample, no record", offset));
      else begin
        $display("flush_grid: write %0d cycles after the job's last window sample (%0d after the last sample), record %s",
                 offset, at - sb.accept_cycle[s.size() - 1], status_name(status_of(i)));
        if (status_of(i) == `BSS_ST_FLUSHED) begin
          flushed++;
          check(boundary < -999 || delay < 0,
                $sformatf("flush_grid: write %0d cycles after the last window sample flushed, though one at %0d found the record gone",
                          offset, boundary));
        end else begin
          check(status_of(i) == `BSS_ST_DETECTED,
                $sformatf("flush_grid: unflushed SSB ends %s", status_name(status_of(i))));
          if (boundary < -999 && delay >= 0) boundary = int'(offset);
        end
      end

      // A second SSB after the flush decodes normally. It starts early in its block, because the
      // segment goes on. A candidate that its PBCH symbols raise near the end of the block waits
      // for samples until the next reset, so only candidates with every sample in need a record.
      later.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), 40, (rng.uniform() - 0.5) * 0.4,
                                900.0));
      samples.send(build(later, 1200, 30.0), 2);
      drain();
      expect_ending(later[0], `BSS_ST_DETECTED, "SSB after the flush");
      check(sb.dropped.size() == 0, $sformatf("flush_grid: %0d candidates dropped", sb.dropped.size()));
      check(sb.unmatched_complete() == 0,
            $sformatf("flush_grid: %0d candidates with every sample in and no record", sb.unmatched_complete()));
      finish();
    endtask

    // Records held until candidates drop and jobs overrun, then traffic resumes
    task test_overload();
      bss_setup_t st = setup_default();
      bss_cell cells[$], later[$];
      bss_stream s;
      st.t_pss = 250;
      configure(st);
      s = dense(10, 300, 6000, cells);
      sink.stall_pct = 100;
      samples.send(s, 2);
      cycles(rng.range(0, 2000));
      sink.stall_pct = rng.chance(50) ? 0 : 20;
      drain();
      $display("overload: %0d candidates, %0d dropped, %0d OVERRUN", sb.model.cands.size(),
               sb.dropped.size(), sb.cnt_status[`BSS_ST_OVERRUN]);
      check(sb.dropped.size() + sb.unmatched_complete() > 0, "no candidate dropped");
      check(sb.cnt_status[`BSS_ST_OVERRUN] > 0, "no job ended OVERRUN");
      configure(setup_default());
      for (int i = 0; i < 4; i++)
        later.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), 400 + 1200 * i, 0.05, 900.0));
      samples.send(build(later, 400 + 1200 * 4 + 1300, 30.0), 2);
      drain();
      expect_found(later, 8);
    endtask

    // Samples in bursts faster than one every two cycles
    task test_rate_burst();
      bss_setup_t st = setup_default();
      bss_cell cells[$];
      bss_stream s;
      int n = 0;
      for (int i = 0; i < 4; i++)
        cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), 400 + 1300 * i, 0.05, 900.0));
      configure(st);
      s = build(cells, 400 + 1300 * 4 + 1300, 30.0);
      while (n < s.size()) begin
        int len = rng.range(1, 300);
        int rate = rng.chance(60) ? 1 : rng.range(2, 3);
        int last = (n + len - 1 < s.size() - 1) ? n + len - 1 : s.size() - 1;
        samples.send(s, rate, n, last);
        n = last + 1;
        if (rng.chance(30)) cycles(rng.range(1, 12));
      end
      drain();
      check(sb.cnt_rate_err > 0, "no stalled cycle");
      $display("rate_burst: %0d stalled cycles for %0d samples", sb.cnt_rate_err, sb.sample_time);
      expect_found(cells, 8);
    endtask

    // One SSB under the configuration just committed
    task one_ssb(bss_setup_t st, string what, int rate = 2);
      bss_cell cells[$];
      int seen_before = sb.seen.size(), cands = sb.model.cands.size();
      cells.push_back(make_cell(3 * rng.range(0, 335) + rng.range(0, 2), rng.range(0, 7), 400, 0.05, 900.0));
      samples.send(build(cells, 1800, 30.0), rate);
      drain();
      $display("%s: %0d candidates, %0d records", what, sb.model.cands.size() - cands, sb.seen.size() - seen_before);
      for (int i = seen_before; i < sb.seen.size(); i++) begin
        if (sb.seen[i].cand < cands) continue;
        check(int'(sb.seen[i].rec.beat0[`BSS_REC_GEN]) == sb.gen,
              $sformatf("%s: record of generation %0d, active %0d", what,
                        sb.seen[i].rec.beat0[`BSS_REC_GEN], sb.gen));
        $display("  %s", rec_text(sb.seen[i].rec));
      end
    endtask

    task read_active();
      bit [31:0] v;
      apb.read(`BSS_REG_CFG_ACT, v);
      apb.read(`BSS_REG_T_PSS_ACT, v);
      apb.read(`BSS_REG_T_SSS_ACT, v);
      apb.read(`BSS_REG_T_DMRS_ACT, v);
      apb.read(`BSS_REG_STATUS, v);
    endtask

    // A commit on every field
    task test_cfg_fields();
      bss_setup_t st = setup_default();
      string names[$] = '{"Lmax 4", "Lmax 64", "mask 0", "mask one", "W 2", "W 63", "advance 0",
                          "advance 17", "T_pss 65535", "T_pss 600", "T_sss 65535", "T_sss 800",
                          "T_dmrs 65535", "T_dmrs 18000", "enable off", "enable on", "Lmax 8"};
      configure(st);
      foreach (names[i]) begin
        case (i)
          0: st.lmax = 4;
          1: st.lmax = 64;
          2: st.mask = 0;
          3: st.mask = 1 << rng.range(0, 2);
          4: st.window = 2;
          5: st.window = 63;
          6: st.advance = 0;
          7: st.advance = 17;
          8: st.t_pss = 65535;
          9: st.t_pss = 600;
          10: st.t_sss = 65535;
          11: st.t_sss = 800;
          12: st.t_dmrs = 65535;
          13: st.t_dmrs = 18000;
          14: st.enable = 0;
          15: st.enable = 1;
          16: st.lmax = 8;
        endcase
        if (i == 4) st.mask = 7;
        configure(st);
        read_active();
        one_ssb(st, names[i]);
      end
    endtask

    // Refused commits leave the active copy, the generation and the records alone
    task test_cfg_refused();
      bss_setup_t st = setup_default();
      bit [31:0] bad[$] = '{32'h0009_0876, 32'h0009_0072, 32'h0009_0172, 32'h0012_0873,
                             32'h0012_0872, 32'h001F_0873, 32'h001F_0173, 32'h0013_0000};
      st.lmax = 64;
      st.advance = 4;
      configure(st);
      foreach (bad[i]) begin
        bit [31:0] v;
        bit [31:0] cfg = bad[i];
        if (i >= 5) cfg[`BSS_CFGR_NID2_MASK] = 3'(rng.range(1, 7));
        apb.write(`BSS_REG_CFG, cfg);
        apb.write(`BSS_REG_T_PSS, 32'(rng.range(600, 1200)));
        apb.write(`BSS_REG_CMD, 32'h1);
        apb.read(`BSS_REG_STATUS, v);
        $display("cfg_refused: CFG %08h, STATUS %08h", cfg, v);
        read_active();
        one_ssb(st, $sformatf("after refusing CFG %08h", cfg));
        apb.write(`BSS_REG_IRQ_STATUS, 32'h40);
      end
      configure(st);
      one_ssb(st, "after a good commit");
    endtask

    // A commit while the search of a PSS is open, one per PSS field
    task test_cfg_search();
      bss_setup_t base = setup_default();
      configure(base);
      for (int r = 0; r < 8; r++) begin
        bss_setup_t st = base;
        bss_cell cells[$];
        bss_stream s;
        int u;
        longint peak;
        bit was_open;
        int cands;
        cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), 400, 0.05, 900.0));
        u = cells[0].nid % 3;
        case (r % 4)
          0: st.enable = 0;
          1: st.mask = 7 & ~(1 << u);
          2: st.t_pss = base.t_pss + rng.range(1, 400);
          3: st.window = base.window + rng.range(1, 10);
        endcase
        s = build(cells, 1800, 30.0);
        peak = sb.model.count() + 400 + 259;
        apb.write(`BSS_REG_CFG, {11'h0, 5'(st.advance), 2'b0, 6'(st.window), 1'b0, 3'(st.mask), 1'b0,
                                 2'(lmax_code(st.lmax)), st.enable});
        apb.write(`BSS_REG_T_PSS, 32'(st.t_pss));
        cands = sb.model.cands.size();
        send_background(s, 2);
        while (!sb.model.open[u] && sb.model.count() < peak + base.window) cycles(1);
        cycles(rng.range(0, 2 * base.window - 4));
        was_open = sb.model.open[u];
        apb.write(`BSS_REG_CMD, 32'h1);
        $display("cfg_search %0d: %s committed at sample %0d, search %s", r,
                 (r % 4 == 0) ? "enable off" : (r % 4 == 1) ? "mask bit off" :
                 (r % 4 == 2) ? "higher T_pss" : "new W", sb.model.count(),
                 was_open ? "open" : "closed");
        check(was_open || sb.model.cands.size() > cands, "search neither open nor reported at the commit");
        wait_sent();
        cycles(40);
        drain();
        configure(base);
      end
    endtask

    // A commit swept over the cycles around a candidate's entry into the queue
    task test_cfg_enqueue();
      bss_setup_t st = setup_default();
      int span = 40;
      longint low, high;
      void'($value$plusargs("span=%d", span));
      configure(st);
      measure_entry(low, high);
      for (int d = -4; d < span; d++) begin
        bss_cell cells[$];
        bss_stream s;
        int cands;
        cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), 400, 0.05, 900.0));
        s = build(cells, 1800, 30.0);
        st.lmax = (st.lmax == 8) ? 64 : 8;
        st.t_sss = (st.t_sss == 6554) ? 6000 : 6554;
        apb.write(`BSS_REG_CFG, {11'h0, 5'(st.advance), 2'b0, 6'(st.window), 1'b0, 3'(st.mask), 1'b0,
                                 2'(lmax_code(st.lmax)), st.enable});
        apb.write(`BSS_REG_T_SSS, 32'(st.t_sss));
        cands = sb.model.cands.size();
        send_background(s, 2);
        while (sb.model.cands.size() == cands && sending) cycles(1);
        if (d >= 0) cycles(d);
        else while (sb.model.count() < sb.model.cands[sb.model.cands.size() - 1].report + 1 + d) cycles(1);
        apb.write(`BSS_REG_CMD, 32'h1);
        wait_sent();
        cycles(40);
        drain();
      end
    endtask

    // Disable with candidates queued, which still finish
    task test_cfg_disable();
      bss_setup_t st = setup_default();
      bss_cell cells[$];
      bss_stream s;
      bit [31:0] v;
      int cands;
      sink.stall_pct = 10;
      st.t_pss = 250;
      configure(st);
      s = dense(12, 200, 2000, cells);
      send_background(s, 2);
      wait_queue_level(4, v);
      st.enable = 0;
      apb.write(`BSS_REG_CFG, 32'h0009_0870);
      apb.write(`BSS_REG_CMD, 32'h1);
      cycles(1);
      cands = sb.model.cands.size();
      $display("cfg_disable: %0d queued at the disable, %0d candidates so far", v[`BSS_STAT_CAND_LEVEL], cands);
      wait_sent();
      drain();
      check(sb.model.cands.size() == cands, $sformatf("%0d candidates after the disable",
                                                          sb.model.cands.size() - cands));
      foreach (sb.model.cands[i])
        check(sb.model.cands[i].cfg.enable, "candidate under a disabled configuration");
      expect_none_lost();
      check(sb.cnt_status[`BSS_ST_FLUSHED] == 0, "FLUSHED records without a flush");
    endtask

    // Input extremes: all zero, LSB only, full scale
    task test_extreme(int kind);
      bss_setup_t st = setup_default();
      bss_stream s = new();
      int length = 30000;
      void'($value$plusargs("samples=%d", length));
      st.t_pss = (kind == 1) ? 400 : st.t_pss;
      configure(st);
      for (int n = 0; n < length; n++) begin
        int i = 0, q = 0;
        if (kind == 1) begin
          i = rng.range(-1, 1);
          q = rng.range(-1, 1);
        end else if (kind == 2) begin
          i = rng.chance(50) ? 32767 : -32768;
          q = rng.chance(50) ? 32767 : -32768;
        end
        s.i_part.push_back(i);
        s.q_part.push_back(q);
        s.tuser.push_back((n / 9000) & 15);
      end

      // A full-scale SSB over the full-scale noise
      if (kind == 2) begin
        bss_cell cells[$];
        bss_stream t;
        cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), 400, 0.05, 60000.0));
        t = build(cells, 1800, 0.0, 15);
        for (int n = 0; n < t.size(); n++) begin
          s.i_part.push_back(t.i_part[n]);
          s.q_part.push_back(t.q_part[n]);
          s.tuser.push_back(15);
        end
      end
      begin
        int rate = rng.chance(50) ? 2 : 4;
        samples.send(s, rate, 0, length - 1);
        last_record_cycle = cycle;
        if (s.size() > length) samples.send(s, rate, length);
      end
      drain();
      $display("extreme %0d: %0d candidates, %0d records", kind, sb.model.cands.size(), sb.seen.size());
      if (kind == 0) check(sb.model.cands.size() == 0 && sb.seen.size() == 0, "candidates from zeros");
      if (kind == 1) check(sb.cnt_status[`BSS_ST_DETECTED] == 0, "DETECTED from LSB noise");
      check(sb.unmatched_complete() == 0, "candidates without records");
    endtask

    // Counter clears while samples and records flow
    task test_clear();
      bss_setup_t st = setup_default();
      bss_cell cells[$];
      bss_stream s;
      int clears = 0;
      sink.stall_pct = 0;
      sb.drop_exact = 1;
      for (int i = 0; i < 10; i++)
        cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), 400 + 900 * i, 0.05, 900.0));
      configure(st);
      s = build(cells, 400 + 900 * 10 + 1300, 30.0);
      send_background(s, rng.chance(50) ? 2 : 3);
      while (sending) begin
        bit near = 0;
        cycles(rng.range(200, 2500));
        if (!sending) break;
        foreach (sb.model.cands[i]) begin
          longint since = sb.since_report(sb.model.cands[i], cycle);
          if (since >= 0 && since < sb.cand_latency + 8) near = 1;
        end
        if (near) continue;
        apb.write(`BSS_REG_CMD, (rng.chance(30) ? 32'h2 : 32'h0) | 32'h4);
        clears++;
        $display("clear %0d at cycle %0d, %0d samples, %0d records", clears, cycle, sb.sample_time,
                 sb.seen.size());
        for (int k = 0; k < 3; k++) begin
          bit [31:0] v;
          apb.read(`BSS_REG_CNT_SAMPLES, v);
          apb.read(`BSS_REG_CNT_DETECTED, v);
          apb.read(`BSS_REG_TIME_LO, v);
        end
      end
      check(clears > 0, "no clear made");
    endtask

    // Every interrupt bit set, masked and cleared, with irq watched every cycle
    task test_irq();
      bss_setup_t st = setup_default();
      bss_cell cells[$];
      bss_stream s;
      bit [31:0] v;
      sb.irq_slack = 0;
      sink.stall_pct = 0;
      configure(st);
      for (int step = 0; step < 6; step++) begin
        apb.write(`BSS_REG_IRQ_ENABLE, rng.word() & 32'hFF);
        case (step)
          0: begin
            apb.write(`BSS_REG_CFG, 32'h0009_0876);
            apb.write(`BSS_REG_CMD, 32'h1);
            apb.write(`BSS_REG_CFG, `BSS_RST_CFG | 32'h1);
          end
          1: begin
            apb.write(`BSS_REG_CMD, 32'h2);
            cycles(`BSS_FLUSH_BOUND + 40);
          end
          2: begin
            bss_stream t = new();
            for (int n = 0; n < 40; n++) begin
              t.i_part.push_back(rng.range(-300, 300));
              t.q_part.push_back(rng.range(-300, 300));
              t.tuser.push_back(0);
            end
            samples.send(t, 1);
          end
          3: begin
            cells.delete();
            cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), 400, 0.05, 900.0));
            samples.send(build(cells, 1800, 30.0), 2);
            drain();
          end
          4: begin
            cells.delete();
            cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), 400, 0.05, 900.0));
            s = build(cells, 1800, 30.0);
            retag(s, 900, 7);
            samples.send(s, 2);
            drain();
          end
          5: begin
            st.t_pss = 250;
            configure(st);
            cells.delete();
            s = dense(8, 150, 5000, cells);
            sink.stall_pct = 100;
            samples.send(s, 2);
            sink.stall_pct = 0;
            drain();
          end
        endcase
        apb.read(`BSS_REG_IRQ_STATUS, v);
        $display("irq step %0d: IRQ_STATUS %02h, ledger %02h, IRQ_ENABLE %02h", step, v[7:0],
                 sb.irq_status, sb.irq_enable);

        // Masks and single-bit W1C
        for (int b = 0; b < 8; b++) begin
          apb.write(`BSS_REG_IRQ_ENABLE, 32'(1 << b));
          apb.read(`BSS_REG_IRQ_STATUS, v);
          if (step < 5 || b != `BSS_IRQ_DROP) apb.write(`BSS_REG_IRQ_ENABLE, rng.word() & 32'hFF);
          if (rng.chance(40) && b != `BSS_IRQ_DROP) begin
            apb.write(`BSS_REG_IRQ_STATUS, 32'(1 << b));
            apb.read(`BSS_REG_IRQ_STATUS, v);
          end
        end
      end

      // DROP, whose set cycle the ledger only infers
      sb.irq_status[`BSS_IRQ_DROP] = sb.dropped.size() + sb.unmatched_complete() > 0;
      apb.read(`BSS_REG_IRQ_STATUS, v);
      check(v[`BSS_IRQ_DROP] == sb.irq_status[`BSS_IRQ_DROP], $sformatf("DROP %b, %0d dropped",
            v[`BSS_IRQ_DROP], sb.dropped.size() + sb.unmatched_complete()));
      check(sb.cnt_status[`BSS_ST_OVERRUN] > 0 && sb.cnt_status[`BSS_ST_TRUNCATED] > 0 &&
            sb.cnt_status[`BSS_ST_DETECTED] > 0, "an ending of the irq steps missing");
      for (int b = 0; b < 8; b++) begin
        apb.write(`BSS_REG_IRQ_ENABLE, 32'hFF);
        apb.write(`BSS_REG_IRQ_STATUS, 32'(1 << b));
        if (b == `BSS_IRQ_DROP) sb.irq_status[b] = 0;
        apb.read(`BSS_REG_IRQ_STATUS, v);
      end
      check(v[7:0] == 0, $sformatf("IRQ_STATUS %02h after clearing every bit", v[7:0]));
      sb.drop_exact = 1;
      cycles(4);
    endtask

    // Reset with a sample and an APB access waiting for its first cycle
    task reset_and_touch(int hold, bit write);
      bit [31:0] data = rng.word();
      samples.abort = 1;
      sys_vif.drv_cb.rst_drive_n <= 1'b0;
      wait_sent();
      samples.abort = 0;

      // A sample offered and registers written in reset must leave no trace. The writes are
      // given up in their first access cycle, because pready can be low in reset.
      sample_vif.drv_cb.tvalid <= 1'b1;
      sample_vif.drv_cb.tdata <= rng.word();
      begin
        bit done;
        apb.try_access(1'b1, `BSS_REG_T_DMRS, rng.word(), 0, done);
        apb.try_access(1'b1, `BSS_REG_IRQ_ENABLE, 32'hFF, 0, done);
        apb.try_access(1'b1, `BSS_REG_CMD, 32'h7, 0, done);
      end
      cycles(hold);
      apb.lock.get();
      apb_vif.drv_cb.psel <= 1'b1;
      apb_vif.drv_cb.penable <= 1'b0;
      apb_vif.drv_cb.pwrite <= write;
      apb_vif.drv_cb.paddr <= write ? `BSS_REG_IRQ_ENABLE : `BSS_REG_ID;
      apb_vif.drv_cb.pwdata <= write ? 32'hFF : 32'h0;
      apb_vif.drv_cb.pstrb <= write ? 4'hF : 4'h0;
      sample_vif.drv_cb.tvalid <= 1'b1;
      sample_vif.drv_cb.tdata <= data;
      sample_vif.drv_cb.tuser <= 4'(rng.range(0, 15));
      @(apb_vif.drv_cb);
      sys_vif.drv_cb.rst_drive_n <= 1'b1;
      apb_vif.drv_cb.penable <= 1'b1;
      @(apb_vif.drv_cb);
      check(sample_vif.drv_cb.tready === 1'b1, "s_axis_tready low in the first cycle after reset");
      check(apb_vif.drv_cb.pready === 1'b1 && apb_vif.drv_cb.pslverr === 1'b0 &&
            (write || apb_vif.drv_cb.prdata == `BSS_ID_VALUE),
            $sformatf("APB access in the first cycle after reset: pready %b pslverr %b prdata %08h",
                      apb_vif.drv_cb.pready, apb_vif.drv_cb.pslverr, apb_vif.drv_cb.prdata));
      sample_vif.drv_cb.tvalid <= 1'b0;
      apb.idle();
      apb.lock.put();
      samples.sent = 1;
      cycles(2);
      check(sb.sample_time == 1, $sformatf("%0d samples accepted in the first cycle after reset",
                                           sb.sample_time));
      begin
        bit [31:0] v;
        apb.read(`BSS_REG_T_DMRS, v);
        apb.read(`BSS_REG_CNT_RATE_ERR, v);
        apb.read(`BSS_REG_STATUS, v);
        apb.read(`BSS_REG_IRQ_STATUS, v);
      end
    endtask

    // Reset in mid-traffic at each phase
    task test_reset_phases();
      string phases[4] = '{"samples streaming", "a job reading", "the back end working",
                           "a record leaving under backpressure"};
      for (int ph = 0; ph < 8; ph++) begin
        bss_setup_t st = setup_default();
        bss_cell cells[$];
        bss_stream s;
        bit [31:0] v;
        int p = ph % 4;
        int resets = sb.resets;
        sink.stall_pct = (p == 3) ? 70 : 0;
        apb.write(`BSS_REG_IRQ_ENABLE, rng.word() & 32'hFF);
        configure(st);
        for (int i = 0; i < 3; i++)
          cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), 400 + 1200 * i, 0.05, 900.0));
        s = build(cells, 400 + 1200 * 3 + 1300, 30.0);
        send_background(s, (p == 1) ? 8 : 2);
        case (p)
          0: cycles(rng.range(100, 3000));
          1: begin
            bit reading = 0;
            while (!reading && sending) begin
              cycles(4);
              foreach (sb.pending[i]) begin
                bss_cand_t c = sb.model.cands[sb.pending[i]];
                if (sb.model.count() > sb.model.wstart(c) + 200 && !sb.model.complete(c)) reading = 1;
              end
            end
          end
          2: begin
            bit busy = 0;
            while (!busy && sending) begin
              apb.read(`BSS_REG_STATUS, v);
              foreach (sb.pending[i])
                if (sb.model.complete(sb.model.cands[sb.pending[i]]) && v[`BSS_STAT_BUSY]) busy = 1;
            end
            cycles(rng.range(0, 200));
          end
          3: begin
            while (!(rec_vif.tvalid === 1'b1 && rec_vif.tready !== 1'b1) && cycle < max_cycles) cycles(1);
          end
        endcase
        $display("reset %0d with %s, %0d samples in, %0d records", ph, phases[p], sb.sample_time,
                 sb.seen.size());
        reset_and_touch(rng.range(1, 6), ph % 2);
        check(sb.resets == resets + 1, "ledger saw no reset");
        sink.stall_pct = 0;
        if (ph % 2) sb.irq_enable = 8'hFF;
        configure(st);
        cells.delete();
        cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), 400, 0.05, 900.0));
        samples.send(build(cells, 1800, 30.0), 2);
        drain();
        expect_found(cells, 8);
      end
    endtask

    // One APB access that the master holds through a reset. Edge 0 is the setup phase and the
    // access phase starts at edge 1. The reset covers edges reset_at to reset_at + hold - 1, with
    // reset_at at most 1, so the access can complete only after it.
    task held_access(string what, bit write, bit [11:0] addr, bit [31:0] wdata, int reset_at, int hold,
                     output bit [31:0] rdata, output bit err);
      int first = (reset_at < 0) ? reset_at : 0;
      int want = (reset_at + hold > 1) ? reset_at + hold : 1;
      int done_at = -1000, high = 0, bad_reset = 0;
      rdata = 0;
      err = 0;
      apb.lock.get();
      @(apb_vif.drv_cb);
      for (int e = first; e <= want + 1; e++) begin
        bit in_reset = e >= reset_at && e < reset_at + hold;
        sys_vif.drv_cb.rst_drive_n <= !in_reset;
        if (e >= 0 && done_at < -999) begin
          apb_vif.drv_cb.psel <= 1'b1;
          apb_vif.drv_cb.penable <= e >= 1;
          apb_vif.drv_cb.pwrite <= write;
          apb_vif.drv_cb.paddr <= addr;
          apb_vif.drv_cb.pwdata <= write ? wdata : 32'h0;
          apb_vif.drv_cb.pstrb <= write ? 4'hF : 4'h0;
          apb_vif.drv_cb.pprot <= 3'h0;
        end else apb.idle();
        @(apb_vif.drv_cb);
        if (apb_vif.drv_cb.rst_n !== !in_reset) bad_reset++;
        if (in_reset && apb_vif.drv_cb.pready !== 1'b0) high++;

        // The master takes the first ready access cycle, in reset or not
        if (e >= 1 && done_at < -999 && apb_vif.drv_cb.pready === 1'b1) begin
          done_at = e;
          rdata = apb_vif.drv_cb.prdata;
          err = apb_vif.drv_cb.pslverr;
        end
      end
      apb.idle();
      apb.lock.put();
      samples.sent = 0;
      check(bad_reset == 0, $sformatf("%s: testbench reset schedule off at %0d edges", what, bad_reset));
      check(high == 0, $sformatf("%s: pready high in reset, in %0d of %0d reset cycles", what, high, hold));
      if (done_at < -999) check(0, $sformatf("%s: access not completed in the two cycles after reset", what));
      else if (done_at != want)
        check(0, $sformatf("%s: access completed %s (prdata %08h pslverr %b), want the first cycle after reset",
                           what, (done_at < reset_at + hold) ? $sformatf("in reset cycle %0d of %0d", done_at - reset_at + 1, hold) :
                           $sformatf("%0d cycles after reset", done_at - reset_at - hold + 1), rdata, err));
      $display("%s: reset at edges %0d to %0d, access completed at edge %0d, prdata %08h pslverr %b, pready high in %0d reset cycles",
               what, reset_at, reset_at + hold - 1, done_at, rdata, err, high);
    endtask

    // Held read with its expected data and error
    task held_read(string what, bit [11:0] addr, int reset_at, int hold, bit [31:0] want, bit want_err);
      bit [31:0] v;
      bit err;
      held_access(what, 1'b0, addr, 32'h0, reset_at, hold, v, err);
      check(v == want && err == want_err, $sformatf("%s: read %08h pslverr %b, want %08h pslverr %b", what, v,
                                                    err, want, want_err));
    endtask

    // Held write, then a read back
    task held_write(string what, bit [11:0] addr, bit [31:0] data, int reset_at, int hold, bit [31:0] want,
                    bit want_err);
      bit [31:0] v;
      bit err;
      held_access(what, 1'b1, addr, data, reset_at, hold, v, err);
      check(err == want_err, $sformatf("%s: write pslverr %b, want %b", what, err, want_err));
      apb.read(addr, v);
      check(v == want, $sformatf("%s: reads back %08h after the write, want %08h", what, v, want));
    endtask

    // Traffic after a reset: a commit and one SSB that must be found
    task reset_traffic(string what, int resets);
      bss_setup_t st = setup_default();
      bss_cell cells[$];
      check(sb.resets == resets + 1, $sformatf("%s: ledger saw %0d resets, want 1", what, sb.resets - resets));
      configure(st);
      cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), 400, 0.05, 900.0));
      samples.send(build(cells, 1800, 30.0), 2);
      drain();
      expect_found(cells, 8);
    endtask

    // APB accesses held by the master through resets of several lengths and phases
    task test_reset_apb();
      int resets;
      sb.max_errors = 200;
      apb.write(`BSS_REG_CFG, 32'h0005_1F01);

      // Read of CFG with the reset in its access phase, one, two and several cycles
      foreach (reset_apb_holds[h]) begin
        string what = $sformatf("read of CFG, %0d-cycle reset in the access phase", reset_apb_holds[h]);
        resets = sb.resets;
        apb.write(`BSS_REG_CFG, 32'h0005_1F01);
        held_read(what, `BSS_REG_CFG, 1, reset_apb_holds[h], `BSS_RST_CFG, 1'b0);
        reset_traffic(what, resets);
      end

      // Write of CFG held the same way
      foreach (reset_apb_holds[h]) begin
        string what = $sformatf("write of CFG, %0d-cycle reset in the access phase", reset_apb_holds[h]);
        resets = sb.resets;
        held_write(what, `BSS_REG_CFG, 32'h0005_1F01, 1, reset_apb_holds[h], 32'h0005_1F01, 1'b0);
        reset_traffic(what, resets);
      end

      // Setup phase in reset: with the access phase in reset too, and as the last reset cycle
      resets = sb.resets;
      apb.write(`BSS_REG_CFG, 32'h0005_1F01);
      held_read("read of CFG, setup in the first of 3 reset cycles", `BSS_REG_CFG, 0, 3, `BSS_RST_CFG, 1'b0);
      reset_traffic("setup in the first reset cycle", resets);
      resets = sb.resets;
      held_write("write of T_SSS, setup in the third of 4 reset cycles", `BSS_REG_T_SSS, 32'h0000_1234, -2, 4,
                 32'h0000_1234, 1'b0);
      reset_traffic("setup inside the reset", resets);
      resets = sb.resets;
      apb.write(`BSS_REG_CFG, 32'h0005_1F01);
      held_read("read of CFG, setup in the last of 3 reset cycles", `BSS_REG_CFG, -2, 3, `BSS_RST_CFG, 1'b0);
      reset_traffic("setup in the last reset cycle", resets);

      // Read-only registers, and a write to one
      resets = sb.resets;
      held_read("read of VERSION", `BSS_REG_VERSION, 1, 2, `BSS_VERSION_VALUE, 1'b0);
      reset_traffic("read of VERSION", resets);
      resets = sb.resets;
      held_write("write of VERSION", `BSS_REG_VERSION, 32'h1234_5678, 1, 3, `BSS_VERSION_VALUE, 1'b1);
      reset_traffic("write of VERSION", resets);
      resets = sb.resets;
      held_read("read of STATUS", `BSS_REG_STATUS, 1, 2, 32'h0, 1'b0);
      reset_traffic("read of STATUS", resets);

      // Counters that the traffic before the reset has moved
      resets = sb.resets;
      held_read("read of CNT_SAMPLES", `BSS_REG_CNT_SAMPLES, 1, 4, 32'h0, 1'b0);
      reset_traffic("read of CNT_SAMPLES", resets);
      resets = sb.resets;
      held_read("read of CNT_DETECTED", `BSS_REG_CNT_DETECTED, 1, 2, 32'h0, 1'b0);
      reset_traffic("read of CNT_DETECTED", resets);

      // Writes that the first cycle after reset takes like any other
      resets = sb.resets;
      held_write("write of IRQ_ENABLE", `BSS_REG_IRQ_ENABLE, 32'h0000_00FF, 1, 2, 32'h0000_00FF, 1'b0);
      reset_traffic("write of IRQ_ENABLE", resets);
      resets = sb.resets;
      held_write("write of CNT_CAND", `BSS_REG_CNT_CAND, 32'h0000_0001, 1, 2, 32'h0, 1'b1);
      reset_traffic("write of CNT_CAND", resets);
    endtask

    int reset_apb_holds[4] = '{2, 1, 5, 16};

    // A PSS within the first 17 samples after reset, its window reaching before index 0
    task test_reset_early();
      for (int r = 0; r < 6; r++) begin
        bss_setup_t st = setup_default();
        bss_cell cells[$];
        longint p = (r == 0) ? 5 : (r == 1) ? 16 : rng.range(5, 16);
        if (r > 0) begin
          sys_vif.drv_cb.rst_drive_n <= 1'b0;
          cycles(3);
          sys_vif.drv_cb.rst_drive_n <= 1'b1;
          cycles(1);
          samples.sent = 0;
        end
        st.advance = 17;
        configure(st);
        cells.push_back(make_cell(rng.range(0, 1007), rng.range(0, 7), p, 0.05, 900.0));
        samples.send(build(cells, int'(p) - 17 + 1078 + 300, 30.0), 2);
        drain();
        $display("reset_early %0d: PSS at sample %0d, window from %0d", r, p, p - 17);
        expect_found(cells, 8);
      end
    endtask
  endclass

endpackage
