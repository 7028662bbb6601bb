// Environment and tests of the bpd_top testbench

package bpd_test_pkg;
  import bpd_model_dec_pkg::*;
  import bpd_model_pkg::*;
  import bpd_tb_pkg::*;

  `include "bpd_defs.vh"

  class bpd_env;
    virtual bpd_soft_if soft_vif;
    virtual bpd_rec_if rec_vif;
    virtual bpd_apb_if apb_vif;
    virtual bpd_sys_if sys_vif;
    bpd_soft_driver stream;
    bpd_apb_driver apb;
    bpd_rec_sink sink;
    bpd_scoreboard sb;
    int tags[8];
    longint max_cycles = 3_000_000;
    longint stall_cycles = 200_000;
    string test;

    function new(virtual bpd_soft_if s, virtual bpd_rec_if r, virtual bpd_apb_if a,
                 virtual bpd_sys_if y);
      soft_vif = s;
      rec_vif = r;
      apb_vif = a;
      sys_vif = y;
      stream = new(s);
      apb = new(a);
      sink = new(r);
      sb = new();
    endfunction

    function void expect_that(bit condition, string text);
      if (!condition) sb.fail({"test check: ", text});
    endfunction

    task cycles(int n);
      repeat (n) @(soft_vif.drv_cb);
    endtask

    // Reset for a number of cycles, drivers quiet
    task reset_pulse(int length = 5);
      stream.abandon = 1;
      apb.abandon = 1;
      sys_vif.drv_cb.rst_drive_n <= 1'b0;
      stream.idle();
      apb.idle();
      cycles(length);
      stream.abandon = 0;
      apb.abandon = 0;
      apb.busy = 0;
      sys_vif.drv_cb.rst_drive_n <= 1'b1;
      foreach (tags[c]) tags[c] = 0;
    endtask

    // Configuration
    task configure(int ctx, bpd_ctx_cfg c, bit commit = 1);
      apb.write_cfg(ctx, c.pack());
      if (commit) begin
        apb.command(ctx, 1, 0);
        cycles(1);
        expect_that(!sb.model.status_err[ctx],
                    $sformatf("commit of context %0d refused, reason %0d", ctx,
                              sb.model.status_reason[ctx]));
      end
    endtask

    function bpd_ctx_cfg cfg_basic(int ncce = 16);
      bpd_ctx_cfg c = new();
      c.ncce = ncce;
      c.size = '{40, 0, 0, 0};
      c.rnti = '{16'h4601, 16'hFFFF, 16'h1234, 16'hABCD};
      c.rnti_en = 4'b0111;
      c.set_rntis = '{4'b0011, 4'b0001};
      c.m[0][2] = (ncce >= 4) ? 2 : 0;
      c.m[0][3] = (ncce >= 8) ? 1 : 0;
      c.m[0][0] = (ncce < 4) ? 1 : 0;
      return c;
    endfunction

    function bpd_ctx_cfg cfg_random(int max_pairs);
      bpd_ctx_cfg c;
      int choices[] = '{1, 2, 3, 4, 6, 8, 12, 16, 24, 32, 48, 64, 100, 135};
      bpd_expansion x;
      forever begin
        c = new();
        c.ncce = choices[$urandom_range(choices.size() - 1)];
        c.lsize = $urandom_range(1, 8);
        c.coreset = $urandom_range(0, 2);
        c.nid = 16'($urandom());
        c.ue_rnti = 16'($urandom_range(1, 65535));
        for (int i = 0; i < 4; i++)
          c.size[i] = (i == 0 || $urandom_range(1)) ? $urandom_range(12, 140) : 0;
        for (int i = 0; i < 4; i++) c.rnti[i] = 16'($urandom_range(1, 65535));
        c.rnti_en = 4'($urandom_range(1, 15));
        for (int s = 0; s < 2; s++) begin
          c.set_en[s] = (s == 0) || $urandom_range(1);
          c.set_ue[s] = (s == 1) && $urandom_range(1);
          c.set_scramble[s] = c.set_ue[s] && $urandom_range(1);
          c.set_sizes[s] = 4'($urandom_range(1, 15));
          c.set_rntis[s] = 4'($urandom_range(1, 15)) | c.rnti_en;
          for (int a = 0; a < 5; a++)
            c.m[s][a] = ((1 << a) <= c.ncce && $urandom_range(2) == 0) ? $urandom_range(1, 3) : 0;
        end
        if (commit_check(c.pack()) != 0) continue;
        x = new(c.pack(), 0);
        if (x.jobs.size() + x.merged <= max_pairs) return c;
      end
    endfunction

    // Occasions
    function bpd_occ_item new_occ(int ctx, int slotnum, real noise = 0.0);
      bpd_cfg_t c = sb.model.active[ctx];
      bpd_occ_item item = new(ctx, tags[ctx]++, slotnum, cfg_ncce(c), noise);
      item.expansion = new(c, (slotnum <= 159) ? slotnum : 0);
      if (!cfg_enable(c)) item.expansion.jobs.delete();
      return item;
    endfunction

    function bpd_occ_item random_occ(int ctx, int max_dcis, real noise = 1.0);
      bpd_occ_item item = new_occ(ctx, $urandom_range(0, 159), $urandom_range(1) ? noise : 0.0);
      void'(item.place_random(sb.model.active[ctx], $urandom_range(0, max_dcis),
                              $urandom_range(6, 31), $urandom_range(1) ? 1.5 : 0.0));
      item.frame();
      return item;
    endfunction

    task send(bpd_occ_item item);
      stream.send(item);
      cycles(1);
    endtask

    // Register write whose access phase meets beat k of the occasion
    task send_with_write(bpd_occ_item item, int k, bit [11:0] addr, bit [31:0] data);
      stream.send_range(item, 0, k);
      while (apb.busy) cycles(1);
      apb.busy = 1;
      apb.setup(1, addr, data, 4'hF);
      cycles(1);
      apb_vif.drv_cb.penable <= 1'b1;
      stream.put(item, k);
      cycles(1);
      apb.idle();
      apb.busy = 0;
      if (soft_vif.drv_cb.tready !== 1'b1) begin
        sb.fail($sformatf("beat %0d not taken in the cycle of its register write", k));
        do cycles(1); while (soft_vif.drv_cb.tready !== 1'b1);
      end
      stream.taken++;
      stream.idle();
      stream.send_range(item, k + 1, item.beats.size());
      cycles(1);
    endtask

    // Waits for configuration threads started beside the stream
    int side_threads;
    bit traffic_stop;
    bit traffic_done;

    task wait_side_threads();
      while (side_threads > 0 || apb.busy) cycles(1);
    endtask

    // The scoreboard's occasion of the last item sent
    function bpd_occ seen();
      return sb.last_occ();
    endfunction

    task drain(longint budget = 1_500_000);
      longint origin = sb.cycle;
      cycles(4);
      while (sb.open_count() > 0 || sb.rec_beats.size() > 0) begin
        cycles(16);
        if (sb.cycle - origin > budget) begin
          sb.fail($sformatf("%0d occasions still open after %0d cycles", sb.open_count(), budget));
          break;
        end
      end
      cycles(8);
      if (stream.taken != sb.beats_total) begin
        sb.fail($sformatf("stream driver counted %0d beats taken, the ports showed %0d",
                          stream.taken, sb.beats_total));
        stream.taken = sb.beats_total;
      end
      if (quiet_reads) quiet_check();
    endtask

    // Quiet point: every register that moves with traffic, checked by the
    // ledger, and BUSY and the STATUS owned bits all clear
    bit quiet_reads = 1;

    task quiet_check();
      bit [31:0] value;
      for (int a = `BPD_REG_IRQ_STATUS; a <= `BPD_REG_CNT_OVERFLOW; a += 4)
        if (a != `BPD_REG_CNT_CTRL && a != 12'h01C) apb.read(12'(a), value);
      apb.read(`BPD_REG_BUSY, value);
      if (sb.open_count() == 0) expect_that(value == 0, $sformatf("BUSY %h at a quiet point", value));
      for (int c = 0; c < 8; c++) begin
        apb.read(ctx_reg(c, `BPD_CTX_STATUS), value);
        if (sb.open_count() == 0) expect_that(!value[12], $sformatf("context %0d owned at a quiet point", c));
      end
    endtask

    // Register reads at random while traffic runs
    bit poll_stop;
    bit poll_running;

    task poller(int pause_max = 30);
      bit [31:0] value;
      poll_running = 1;
      while (!poll_stop) begin
        int pick = $urandom_range(0, 13);
        bit [11:0] addr;
        if (pick < 10) addr = 12'(`BPD_REG_CNT_OCC + 4 * pick);
        else if (pick == 10) addr = `BPD_REG_IRQ_STATUS;
        else if (pick == 11) addr = `BPD_REG_BUSY;
        else addr = ctx_reg($urandom_range(0, 7), `BPD_CTX_STATUS);
        apb.read(addr, value);
        cycles($urandom_range(0, pause_max));
      end
      poll_running = 0;
    endtask

    task stop_poller();
      poll_stop = 1;
      while (poll_running) cycles(1);
      poll_stop = 0;
    endtask

    // Register write whose access phase falls in the cycle after the
    // handshake of the last beat of the next occasion record, the cycle in
    // which that record counts; other beats are let through one by one
    task write_at_record_end(bit [11:0] addr, bit [31:0] data);
      sink.manual = 1;
      rec_vif.drv_cb.tready <= 1'b0;
      while (apb.busy) cycles(1);
      apb.busy = 1;
      cycles(2);
      forever begin
        if (rec_vif.drv_cb.tvalid && rec_vif.drv_cb.tlast && sb.rec_beats.size() == 1 &&
            sb.rec_beats[0][3:0] == `BPD_REC_OCCASION)
          break;
        if (rec_vif.drv_cb.tvalid) begin
          rec_vif.drv_cb.tready <= 1'b1;
          cycles(1);
          rec_vif.drv_cb.tready <= 1'b0;
        end
        cycles(2);
      end
      apb.setup(1, addr, data, 4'hF);
      rec_vif.drv_cb.tready <= 1'b1;
      cycles(1);
      apb_vif.drv_cb.penable <= 1'b1;
      rec_vif.drv_cb.tready <= 1'b0;
      cycles(1);
      apb.idle();
      apb.busy = 0;
      cycles(2);
      expect_that(sb.irq_set_cycle[`BPD_IRQ_RECORD] == sb.last_write_cycle,
                  "write did not meet the occasion record");
    endtask

    // Counters, interrupt and the ledger at the end
    task finish();
      bit [31:0] value;
      int if_failures;
      bit [11:0] counter_addr[10] = '{
          `BPD_REG_CNT_OCC, `BPD_REG_CNT_COMPLETE, `BPD_REG_CNT_ABORTED, `BPD_REG_CNT_MALFORM,
          `BPD_REG_CNT_DECODES, `BPD_REG_CNT_DETECT, `BPD_REG_CNT_SKIPPED, `BPD_REG_CNT_MERGED,
          `BPD_REG_CNT_DUPLIC, `BPD_REG_CNT_OVERFLOW};
      string counter_name[10] = '{"OCC", "COMPLETE", "ABORTED", "MALFORM", "DECODES", "DETECT",
                                  "SKIPPED", "MERGED", "DUPLIC", "OVERFLOW"};
      longint counter_want[10];

      sink.manual = 1;
      rec_vif.drv_cb.tready <= 1'b1;
      drain();
      sb.report_open();
      counter_want = '{sb.n_occ, sb.n_complete, sb.n_aborted, sb.n_malformed, sb.n_decodes,
                       sb.n_detect, sb.n_skipped, sb.n_merged, sb.n_dups, sb.n_overflow};
      for (int i = 0; i < 10; i++) begin
        apb.read(counter_addr[i], value);
        if (value != 32'(counter_want[i]))
          sb.fail($sformatf("CNT_%s reads %0d, ledger has %0d", counter_name[i], value,
                            counter_want[i]));
      end
      apb.read(`BPD_REG_IRQ_STATUS, value);
      if ((value[4:0] & ~sb.irq_dont_care) != (sb.irq_expected & ~sb.irq_dont_care))
        sb.fail($sformatf("IRQ_STATUS %b, expected %b (free %b)", value[4:0], sb.irq_expected,
                          sb.irq_dont_care));
      cycles(2);
      if (apb_vif.irq !== |(value[4:0] & sb.model.irq_enable))
        sb.fail($sformatf("irq %b with IRQ_STATUS %b and IRQ_ENABLE %b", apb_vif.irq, value[4:0],
                          sb.model.irq_enable));
      apb.read(`BPD_REG_BUSY, value);
      if (value[9:0] != 0) sb.fail($sformatf("BUSY %h after the last record", value));

      sb.phase_report();
      if_failures = soft_vif.failures + rec_vif.failures + apb_vif.failures;
      $display("ledger: %0d occasions, %0d complete, %0d aborted, %0d malformed, %0d decodes",
               sb.n_occ, sb.n_complete, sb.n_aborted, sb.n_malformed, sb.n_decodes);
      $display("ledger: %0d detections, %0d skipped, %0d merged, %0d duplicates, %0d overflow",
               sb.n_detect, sb.n_skipped, sb.n_merged, sb.n_dups, sb.n_overflow);
      if (sb.dropped_by_reset) $display("ledger: %0d occasions ended by reset", sb.dropped_by_reset);
      if (sb.errors == 0 && if_failures == 0) $display("TEST PASSED");
      else begin
        $display("TEST FAILED (%0d scoreboard errors, %0d interface assertion failures)",
                 sb.errors, if_failures);
        $fatal(1, "test %s failed", test);
      end
    endtask

    task start();
      sys_vif.drv_cb.rst_drive_n <= 1'b0;
      stream.idle();
      apb.idle();
      rec_vif.drv_cb.tready <= 1'b0;
      cycles(6);
      sys_vif.drv_cb.rst_drive_n <= 1'b1;
      cycles(2);
      fork
        sink.run();
      join_none
    endtask

    task run(string name);
      test = name;
      if (!$value$plusargs("bp=%d", sink.stall_pct)) sink.stall_pct = 0;
      if (!$value$plusargs("gap=%d", stream.gap_pct)) stream.gap_pct = 0;
      start();
      case (name)
        "smoke": test_smoke();
        "random": test_random();
        "modes": test_modes();
        "boundary": test_boundary();
        "sizes": test_sizes();
        "ncce": test_ncce();
        "coreset": test_coreset();
        "sets": test_sets();
        "jobless": test_jobless();
        "rnti": test_rnti();
        "dup": test_dup();
        "extremes": test_extremes();
        "malformed": test_malformed();
        "commit": test_commit();
        "abort": test_abort();
        "reset": test_reset();
        "backpressure": test_backpressure();
        "throughput": test_throughput();
        "latency": test_latency();
        "retarget": test_retarget();
        "live": test_live();
        "races": test_races();
        "abort_stream": test_abort_stream();
        "abort_queue": test_abort_queue();
        "abort_stall": test_stall(1);
        "retarget_stall": test_stall(2);
        "abort_loss": test_abort_loss();
        "commit_refuse": test_commit_refuse();
        "generation": test_generation();
        "bp_patterns": test_bp_patterns();
        "slots": test_slots();
        "reset_mid": test_reset_mid();
        "malformed_ncce": test_malformed_ncce();
        "phases": test_phases();
        "reset_phase": test_reset_phase();
        "list_rnti": test_list_rnti();
        "abort_slot": test_abort_slot();
        "abort_release": test_abort_release();
        default: $fatal(1, "unknown test %s", name);
      endcase
      finish();
    endtask

    // Tests

    task test_smoke();
      bpd_occ_item item;
      configure(0, cfg_basic());
      item = new_occ(0, 5);
      item.place(sb.model.active[0], 0, 16'h4601, 20, 0.0);
      item.frame();
      send(item);
      drain();
      expect_that(seen().dets == 1, $sformatf("model found %0d detections", seen().dets));
    endtask

    task test_random();
      int occasions;
      if (!$value$plusargs("occasions=%d", occasions)) occasions = 48;
      if (!$value$plusargs("bp=%d", sink.stall_pct)) sink.stall_pct = 10;
      if (!$value$plusargs("gap=%d", stream.gap_pct)) stream.gap_pct = 10;
      for (int c = 0; c < 4; c++) configure(c, cfg_random(12));
      for (int n = 0; n < occasions; n++) begin
        int ctx = $urandom_range(0, 3);
        if ($urandom_range(15) == 0) begin
          side_threads++;
          fork
            begin
              int other = $urandom_range(0, 3);
              configure(other, cfg_random(12));
              side_threads--;
            end
          join_none
        end
        send(random_occ(ctx, 3));
      end
      wait_side_threads();
    endtask

    // One DCI on the first job of each listed AL and size
    task send_each(int ctx, int slotnum, int amp, real sigma, bit any_job = 0);
      bpd_expansion x = new(sb.model.active[ctx], slotnum);
      foreach (x.jobs[j]) begin
        bpd_occ_item item = new_occ(ctx, slotnum, sigma);
        bpd_job_t job = x.jobs[j];
        bit first = 1;
        for (int i = 0; i < j; i++)
          if (x.jobs[i].al_code == job.al_code && x.jobs[i].a == job.a) first = 0;
        if (!first && !any_job) continue;
        item.place(sb.model.active[ctx], j, cfg_rnti(sb.model.active[ctx], $clog2(
                   job.mask & -job.mask)), amp, sigma);
        item.frame();
        send(item);
        cycles(2);
        expect_that(seen().dets >= 1,
                    $sformatf("model found no detection for AL %0d A %0d at CCE %0d",
                              1 << job.al_code, job.a, job.f));
      end
    endtask

    task test_modes();
      bpd_ctx_cfg c = cfg_basic(16);
      int modes_seen[3] = '{0, 0, 0};
      c.size = '{20, 40, 60, 0};
      c.set_sizes[0] = 4'b0111;
      c.m[0] = '{2, 1, 1, 1, 0};
      configure(0, c);
      foreach (c.size[i])
        for (int a = 0; a < 4; a++) begin
          int n, k, e, mode;
          if (c.size[i] == 0 || c.size[i] + 24 > 108 << a) continue;
          bpd_code_params(c.size[i], 1 << a, n, k, e, mode);
          modes_seen[mode]++;
        end
      expect_that(modes_seen[0] > 0 && modes_seen[1] > 0 && modes_seen[2] > 0,
                  "configuration misses a rate-matching mode");
      send_each(0, 7, 24, 0.0);
      send_each(0, 8, 12, 2.0);
    endtask

    task test_boundary();
      bpd_ctx_cfg c = cfg_basic(16);
      c.size = '{23, 24, 70, 71};
      c.set_sizes[0] = 4'b1111;
      c.m[0] = '{1, 1, 0, 0, 0};
      configure(0, c);
      send_each(0, 0, 20, 0.0);
      send_each(0, 1, 10, 1.0);
    endtask

    task test_sizes();
      bpd_ctx_cfg c = cfg_basic(16);
      c.size = '{12, 140, 84, 85};
      c.set_sizes[0] = 4'b1111;
      c.m[0] = '{2, 1, 1, 0, 0};
      configure(0, c);
      send_each(0, 3, 20, 0.0);
      expect_that(seen().expansion.skipped == 4, "K > E pairs not skipped as planned");
    endtask

    task test_ncce();
      int sizes[3] = '{1, 16, 135};
      foreach (sizes[s]) begin
        bpd_ctx_cfg c = cfg_basic(sizes[s]);
        bpd_occ_item item;
        c.m[0] = '{0, 0, 0, 0, 0};
        c.m[0][0] = (sizes[s] == 1) ? 1 : 2;
        if (sizes[s] >= 16) c.m[0][4] = 1;
        if (sizes[s] >= 16) c.m[0][2] = 3;
        c.m[1] = '{2, 0, 0, 0, 0};
        c.set_en[1] = (sizes[s] > 1);
        c.set_ue[1] = 1;
        configure(s, c);
        item = new_occ(s, 159);
        void'(item.place_random(sb.model.active[s], 3, 20, 0.5));
        item.frame();
        send(item);
        expect_that(item.beats.size() == 9 * sizes[s], "occasion length");
      end
    endtask

    task test_coreset();
      int slots[3] = '{0, 77, 159};
      for (int cs = 0; cs < 3; cs++) begin
        bpd_ctx_cfg c = cfg_basic(48);
        c.coreset = cs;
        c.ue_rnti = 16'h1000 + 16'(cs * 4099);
        c.set_en = '{1, 1};
        c.set_ue = '{0, 1};
        c.set_scramble = '{0, 1};
        c.m[1] = '{2, 2, 2, 1, 1};
        configure(cs, c);
        foreach (slots[s]) begin
          bpd_occ_item item = new_occ(cs, slots[s], 1.0);
          void'(item.place_random(sb.model.active[cs], 3, 16, 1.0));
          item.frame();
          send(item);
        end
      end
    endtask

    task test_sets();
      bpd_ctx_cfg c = cfg_basic(32);
      bpd_occ_item item;
      // Both types, and a common set 1 overlapping set 0
      c.set_en = '{1, 1};
      c.set_ue = '{0, 1};
      c.m[0] = '{2, 2, 2, 1, 0};
      c.m[1] = '{4, 2, 2, 1, 1};
      configure(0, c);
      for (int n = 0; n < 3; n++) begin
        item = new_occ(0, 40 + n, 1.0);
        void'(item.place_random(sb.model.active[0], 3, 16, 0.5));
        item.frame();
        send(item);
      end
      c.set_ue = '{0, 0};
      c.set_rntis = '{4'b0001, 4'b0010};
      configure(1, c);
      item = new_occ(1, 9);
      void'(item.place_random(sb.model.active[1], 2, 16, 0.0));
      item.frame();
      send(item);
      cycles(2);
      expect_that(seen().expansion.merged > 0, "overlapping common sets merged nothing");

      // N_CCE 1 with M_1 = 8 in both sets
      c = cfg_basic(1);
      c.size = '{30, 50, 0, 0};
      c.set_sizes = '{4'b0011, 4'b0001};
      c.set_en = '{1, 1};
      c.set_rntis = '{4'b0001, 4'b0010};
      c.m[0] = '{8, 0, 0, 0, 0};
      c.m[1] = '{8, 0, 0, 0, 0};
      configure(2, c);
      for (int r = 0; r < 2; r++) begin
        item = new_occ(2, r);
        item.place(sb.model.active[2], 0, cfg_rnti(sb.model.active[2], r), 20, 0.0);
        item.frame();
        send(item);
        cycles(2);
        expect_that(seen().expansion.merged == 22 && seen().dets == 1,
                    $sformatf("N_CCE 1 merged %0d detections %0d", seen().expansion.merged,
                              seen().dets));
      end
    endtask

    task test_jobless();
      bpd_ctx_cfg c = cfg_basic(4);
      int save_gap = stream.gap_pct;
      c.set_en = '{0, 0};
      configure(1, c);
      c = cfg_basic(4);
      c.size = '{100, 0, 0, 0};
      c.m[0] = '{1, 0, 0, 0, 0};
      configure(2, c);
      configure(0, cfg_basic(8));
      stream.gap_pct = 0;
      for (int n = 0; n < 12; n++) begin
        int ctx = (n % 3 == 0) ? 0 : (n % 3 == 1) ? 1 : 2;
        bpd_occ_item item = new_occ(ctx, n);
        if (ctx == 0) void'(item.place_random(sb.model.active[0], 1, 20, 0.0));
        item.frame();
        stream.send(item);
      end
      stream.gap_pct = save_gap;
    endtask

    task test_rnti();
      bpd_ctx_cfg c = cfg_basic(8);
      bit [15:0] senders[4] = '{16'h7777, 16'hFFFF, 16'h1234, 16'h4601};
      c.rnti_en = 4'b0011;
      c.set_rntis[0] = 4'b0001;
      configure(0, c);
      foreach (senders[s]) begin
        bpd_occ_item item = new_occ(0, s);
        item.place(sb.model.active[0], 0, senders[s], 24, 0.0);
        item.frame();
        send(item);
        cycles(2);
        expect_that(seen().dets == (s == 3), $sformatf("RNTI %h: %0d detections", senders[s],
                                                       seen().dets));
      end
    endtask

    task test_dup();
      bpd_ctx_cfg c = cfg_basic(16);
      bpd_occ_item item;
      bpd_cfg_t active;
      int placed = 0;

      // AL 16 DCI and its AL 8 copy in the other set
      c.set_en = '{1, 1};
      c.m[0] = '{0, 0, 0, 0, 1};
      c.m[1] = '{0, 0, 0, 1, 0};
      configure(0, c);
      item = new_occ(0, 1);
      item.place(sb.model.active[0], 0, 16'h4601, 20, 0.0);
      item.frame();
      send(item);
      cycles(2);
      expect_that(seen().dups == 1, $sformatf("AL 8 copy gave %0d duplicates", seen().dups));

      // More than 16 detections with copies: pick a UE RNTI whose candidates
      // leave room for 18 distinct DCIs and two copies
      c = cfg_basic(135);
      c.size = '{40, 0, 0, 0};
      c.set_en = '{1, 1};
      c.set_ue = '{0, 1};
      c.m[0] = '{8, 8, 8, 0, 0};
      c.m[1] = '{8, 8, 8, 0, 0};
      c.lsize = 2;
      for (int tries = 0; tries < 200; tries++) begin
        bpd_expansion x;
        int free_jobs = 0;
        int starts[$];
        int lengths[$];
        c.ue_rnti = 16'($urandom_range(1, 65535));
        x = new(c.pack(), 11);
        foreach (x.jobs[j]) begin
          int f = x.jobs[j].f;
          int length = 1 << x.jobs[j].al_code;
          bit clash = 0;
          foreach (starts[i]) if (f < starts[i] + lengths[i] && starts[i] < f + length) clash = 1;
          if (!clash) begin
            free_jobs++;
            starts.push_back(f);
            lengths.push_back(length);
          end
        end
        if (free_jobs >= 22) break;
      end
      configure(1, c);
      active = sb.model.active[1];
      item = new_occ(1, 11);
      // Sixteen distinct DCIs, a copy of a reported one, two more distinct
      // ones (overflow) and a copy of an overflowed one
      foreach (item.expansion.jobs[j]) begin
        bpd_job_t job = item.expansion.jobs[j];
        int src = -1;
        int distinct = item.dcis.size() - placed;
        if (item.overlaps(job.f, job.al_code)) continue;
        if (distinct >= 16 && placed < 2)
          foreach (item.dcis[d])
            if (src < 0 && ((placed == 0 && d < 16) || (placed == 1 && distinct == 18 && d >= 17)))
              src = d;
        if (src >= 0) begin
          item.place(active, j, 16'h4601, 24, 0.0, item.dcis[src].payload, 0);
          placed++;
        end else if (distinct < 18) item.place(active, j, 16'h4601, 24, 0.0);
      end
      item.frame();
      send(item);
      cycles(2);
      $display("dup: %0d DCIs placed (%0d copies), detections %0d duplicates %0d overflow %0d",
               item.dcis.size(), placed, seen().dets, seen().dups, seen().overflow);
      expect_that(item.dcis.size() - placed >= 18 && placed == 2, $sformatf("only %0d DCIs placed", item.dcis.size()));
      expect_that(seen().dets == 16 && seen().overflow == 3 && seen().dups == 1,
                  "more than 16 detections gave the wrong split");
    endtask

    task test_extremes();
      bpd_ctx_cfg c = cfg_basic(16);
      int fills[4] = '{0, 31, -32, 99};
      c.size = '{40, 70, 0, 0};
      c.set_sizes[0] = 4'b0011;
      c.m[0] = '{2, 2, 2, 1, 1};
      configure(0, c);
      foreach (fills[f]) begin
        bpd_occ_item item = new_occ(0, f);
        foreach (item.llrs[i]) item.llrs[i] = (fills[f] == 99) ? ((i % 2) ? 31 : -32) : fills[f];
        item.frame();
        send(item);
      end
      for (int n = 0; n < 2; n++) begin
        bpd_occ_item item = new_occ(0, 10 + n);
        void'(item.place_random(sb.model.active[0], 2, 32, 0.0));
        item.frame();
        send(item);
        cycles(2);
        expect_that(seen().dets >= 1, "full-scale DCI not detected by the model");
      end
    endtask

    task test_malformed();
      bpd_occ_item item;
      bpd_ctx_cfg c = cfg_basic(2);
      int lengths[4] = '{1, 10, 18, 25};
      int disabled_lengths[4] = '{1, 5, 9, 25};
      int missing;
      configure(0, c);

      // Every reason against every length class, back to back
      for (int reason = 1; reason <= 5; reason++)
        foreach (lengths[l]) begin
          int ctx = (reason == 1) ? 7 : 0;
          int middle;
          int length = (reason == 1) ? disabled_lengths[l] : lengths[l];
          item = new_occ(ctx, (reason == 2) ? 160 + l : l);
          item.frame();
          if (length < item.beats.size()) item.cut(length);
          else item.stretch(length - item.beats.size());
          if (reason == 3) begin
            if (item.beats.size() == 1) continue;
            middle = item.beats.size() / 2;
            item.tusers[middle] = item.tusers[middle] ^ 15'h0800;
          end
          if (reason == 4 && lengths[l] >= 18) item.cut(17);
          if (reason == 5 && lengths[l] <= 18) begin
            item.stretch(19 - item.beats.size());
          end
          stream.send(item);
        end

      // Each followed by a good occasion
      item = new_occ(0, 3);
      item.place(sb.model.active[0], 0, 16'h4601, 20, 0.0);
      item.frame();
      send(item);
      cycles(2);
      expect_that(seen().reason == 0 && seen().dets == 1, "good occasion after malformed ones");
      sb.mal_report(missing);
      expect_that(missing == 0, $sformatf("%0d reachable malformed cells not hit", missing));
    endtask

    task test_commit();
      bpd_ctx_cfg a = cfg_basic(8), b;
      bpd_occ_item item;
      int positions[3] = '{0, 36, 71};
      bit [31:0] value;
      b = a.copy();
      b.nid = 16'h0202;
      configure(0, a);

      // Commit on the first, a middle and the last beat
      foreach (positions[p]) begin
        bit [3:0] gen_before = sb.model.gen[0];
        bpd_cfg_t old_cfg = sb.model.active[0];
        if (p % 2) apb.write_cfg(0, a.pack());
        else apb.write_cfg(0, b.pack());
        item = new_occ(0, p);
        item.place(old_cfg, 0, 16'h4601, 20, 0.0);
        item.frame();
        send_with_write(item, positions[p], ctx_reg(0, `BPD_CTX_CMD), 32'h1);
        expect_that(seen().gen == gen_before && seen().snap == old_cfg,
                    $sformatf("commit on beat %0d reached its own occasion", positions[p]));
        expect_that(seen().dets == 1, "occasion lost its DCI");
      end

      // Shadow write old_cfg tlast changes nothing
      item = new_occ(0, 9);
      item.place(sb.model.active[0], 0, 16'h4601, 20, 0.0);
      item.frame();
      send_with_write(item, 40, ctx_reg(0, `BPD_CTX_IDS), 32'h4601_0303);
      expect_that(seen().dets == 1, "shadow write reached the streaming occasion");

      // Sixteen commits with no occasion between them
      for (int n = 0; n < 16; n++) apb.command(0, 1, 0);
      item = new_occ(0, 12);
      item.place(sb.model.active[0], 1, 16'h4601, 20, 0.0);
      item.frame();
      send(item);
      apb.read(ctx_reg(0, `BPD_CTX_STATUS), value);

      // Refusals of each reason leave the active copy
      for (int reason = 1; reason <= 6; reason++) begin
        bpd_ctx_cfg bad = a.copy();
        case (reason)
          1: bad.lsize = 9;
          2: bad.size[1] = 11;
          3: bad.m[0][4] = 1;
          4: bad.set_rntis[0] = 4'b1000;
          5: begin
            bad.set_en[1] = 1;
            bad.set_ue[1] = 1;
            bad.ue_rnti = 0;
          end
          default: begin
            bad.size = '{20, 30, 40, 50};
            bad.set_sizes[0] = 4'b1111;
            bad.m[0] = '{8, 8, 2, 1, 0};
          end
        endcase
        apb.write_cfg(0, bad.pack());
        apb.command(0, 1, 0);
        cycles(1);
        expect_that(sb.model.status_reason[0] == reason,
                    $sformatf("refusal model gave %0d for %0d", sb.model.status_reason[0], reason));
        apb.read(ctx_reg(0, `BPD_CTX_STATUS), value);
        apb.read(`BPD_REG_COMMIT_ERR, value);
        apb.read(ctx_reg(0, `BPD_CTX_ACTIVE + `BPD_CTX_CFG), value);
      end
      apb.write(`BPD_REG_COMMIT_ERR, 32'hFF);
      configure(0, a);
      item = new_occ(0, 13);
      item.place(sb.model.active[0], 0, 16'h4601, 20, 0.0);
      item.frame();
      send(item);

      // Register map sweep: every mapped and some unmapped addresses
      for (int addr = 0; addr < 12'h180; addr += 4) apb.read(12'(addr), value);
      apb.read(12'hFFC, value);
      apb.write(`BPD_REG_ID, 32'h0);
      apb.write(12'h01C, 32'h1);
      apb.write(ctx_reg(0, `BPD_CTX_STATUS), 32'h1);
      apb.write(ctx_reg(0, `BPD_CTX_ACTIVE), 32'h1);
      apb.write(ctx_reg(0, 7'h30), 32'h1);
      apb.write(ctx_reg(1, `BPD_CTX_SIZES), 32'h1122_3344, 4'b0101);
      apb.read(ctx_reg(1, `BPD_CTX_SIZES), value);
      apb.write(`BPD_REG_IRQ_ENABLE, 32'h1F);
    endtask

    task test_abort();
      bpd_ctx_cfg c = cfg_basic(8);
      bpd_ctx_cfg heavy = cfg_basic(64);
      bpd_occ_item item;
      int positions[3] = '{0, 36, 71};
      sink.manual = 1;
      rec_vif.drv_cb.tready <= 1'b1;
      sb.abort_deadline_check = 1;
      stream.gap_pct = 30;
      heavy.size = '{140, 0, 0, 0};
      heavy.m[0] = '{0, 0, 8, 8, 4};
      configure(0, c);
      configure(1, heavy);
      apb.write(`BPD_REG_IRQ_ENABLE, 32'h1F);

      // Abort at the first, a middle and the last beat while streaming
      foreach (positions[p]) begin
        item = new_occ(0, p);
        item.place(sb.model.active[0], 0, 16'h4601, 20, 0.0);
        item.frame();
        send_with_write(item, positions[p], ctx_reg(0, `BPD_CTX_CMD), 32'h2);
        expect_that(seen().aborted, "abort missed the streaming occasion");
        drain();
        item = new_occ(0, 20 + p);
        item.place(sb.model.active[0], 0, 16'h4601, 20, 0.0);
        item.frame();
        send(item);
        drain();
        expect_that(seen().status_seen == `BPD_ST_COMPLETE && seen().det_seen == 1,
                    "occasion after an abort did not decode");
      end

      // Abort while streaming, then an early tlast
      item = new_occ(0, 30);
      item.frame();
      item.cut(40);
      send_with_write(item, 10, ctx_reg(0, `BPD_CTX_CMD), 32'h2);
      drain();

      // Abort while context 0 decodes on one core and context 1 on the other
      c.ncce = 16;
      c.size = '{60, 0, 0, 0};
      c.m[0] = '{0, 0, 4, 2, 1};
      configure(0, c);
      for (int round = 0; round < 4; round++) begin
        bpd_occ_item busy = new_occ(1, round);
        item = new_occ(0, 40 + round);
        item.place(sb.model.active[0], 0, 16'h4601, 20, 0.0);
        item.place(sb.model.active[0], 3, 16'h4601, 20, 0.0);
        item.frame();
        void'(busy.place_random(sb.model.active[1], 2, 20, 0.0));
        busy.frame();
        send(item);
        send(busy);
        cycles(300 + 500 * round);
        apb.command(0, 0, 1);
        drain();
        item = new_occ(0, 50 + round);
        item.place(sb.model.active[0], 0, 16'h4601, 20, 0.0);
        item.frame();
        send(item);
        drain();
        expect_that(seen().status_seen == `BPD_ST_COMPLETE, "occasion after an abort");
      end

      // Abort that finds nothing, and abort with commit in one write
      apb.command(3, 0, 1);
      apb.command(0, 1, 1);
      item = new_occ(0, 60);
      item.place(sb.model.active[0], 0, 16'h4601, 20, 0.0);
      item.frame();
      send(item);
      drain();
      $display("abort: worst %0d cycles from the CMD write to the last record (%0d aborts, %0d ABORTED records after decodes)",
               sb.worst_abort, sb.aborts_done, sb.aborted_with_decodes);
    endtask

    task test_reset();
      bpd_occ_item item;
      bit [31:0] value;
      bpd_ctx_cfg c = cfg_basic(16);

      // Reset alone, then every register at its reset value
      reset_pulse(3);
      cycles(3);
      for (int addr = 0; addr < 12'h200; addr += 4) apb.read(12'(addr), value);

      // Reset in mid-traffic
      configure(0, c);
      configure(1, cfg_basic(8));
      fork
        for (int n = 0; n < 6; n++) begin
          item = new_occ(n % 2, n);
          void'(item.place_random(sb.model.active[n%2], 2, 20, 0.0));
          item.frame();
          stream.send(item);
          if (stream.abandon) break;
        end
        begin
          cycles(1200);
          reset_pulse(4);
        end
      join
      expect_that(sb.dropped_by_reset > 0, "mid-traffic reset ended no occasion");
      configure(0, c);
      item = new_occ(0, 1);
      item.place(sb.model.active[0], 0, 16'h4601, 20, 0.0);
      item.frame();
      send(item);
      drain();
      expect_that(seen().status_seen == `BPD_ST_COMPLETE, "no decode after reset");

      // An access on every port in the first cycle after reset ends
      drain();
      sys_vif.drv_cb.rst_drive_n <= 1'b0;
      cycles(4);
      item = new_occ(0, 2);
      item.frame();
      item.cut(9);
      sink.manual = 1;
      apb.busy = 1;
      apb.setup(1, `BPD_REG_IRQ_ENABLE, 32'h1F, 4'hF);
      cycles(1);
      // Setup phase taken in the last reset cycle, access phase in the first
      // cycle with rst_n high
      apb_vif.drv_cb.penable <= 1'b1;
      stream.put(item, 0);
      rec_vif.drv_cb.tready <= 1'b1;
      sys_vif.drv_cb.rst_drive_n <= 1'b1;
      cycles(1);
      expect_that(soft_vif.drv_cb.tready === 1'b1, "beat refused in the first cycle after reset");
      expect_that(apb_vif.drv_cb.pready === 1'b1, "APB access stalled after reset");
      if (soft_vif.drv_cb.tready === 1'b1) stream.taken++;
      apb.idle();
      apb.busy = 0;
      stream.idle();
      stream.send_range(item, 1, 9);
      foreach (tags[t]) tags[t] = 0;
      drain();
      expect_that(seen() != null && seen().status_seen == `BPD_ST_MALFORMED,
                  "occasion of a reset context did not end MALFORMED");
      sink.manual = 0;
    endtask

    task test_backpressure();
      for (int ctx = 0; ctx < 3; ctx++) configure(ctx, cfg_basic(8));
      sink.manual = 1;
      rec_vif.drv_cb.tready <= 1'b0;
      fork
        for (int n = 0; n < 24; n++) send(random_occ(n % 3, 2));
        for (int phase = 0; phase < 6; phase++) begin
          rec_vif.drv_cb.tready <= 1'b0;
          cycles(phase == 0 ? 30000 : 8000);
          rec_vif.drv_cb.tready <= 1'b1;
          cycles(phase * 300 + 20);
        end
      join
      sink.manual = 0;
      sink.stall_pct = 50;
    endtask

    // Occasion of 36 decodes at A = 140, N = 512, L = 8
    function bpd_ctx_cfg cfg_heavy();
      bpd_ctx_cfg c = cfg_basic(64);
      c.lsize = 8;
      c.size = '{140, 0, 0, 0};
      c.set_en = '{1, 1};
      c.set_ue = '{0, 1};
      c.set_scramble = '{0, 1};
      c.set_rntis = '{4'b0001, 4'b0001};
      c.m[0] = '{0, 0, 8, 8, 4};
      c.m[1] = '{0, 0, 8, 8, 0};
      return c;
    endfunction

    task test_throughput();
      int occasions;
      longint first_close, span, decodes = 0;
      bpd_occ seen_occs[$];
      if (!$value$plusargs("occasions=%d", occasions)) occasions = 6;
      if (!$value$plusargs("bp=%d", sink.stall_pct)) sink.stall_pct = 10;
      configure(0, cfg_heavy());
      configure(1, cfg_heavy());
      for (int n = 0; n < occasions; n++) begin
        bpd_occ_item item = new_occ(n % 2, n);
        void'(item.place_random(sb.model.active[n%2], 2, 20, 0.0));
        item.frame();
        send(item);
        seen_occs.push_back(seen());
        expect_that(seen().expansion.jobs.size() == 36, "occasion is not 36 decodes");
      end
      drain();
      for (int n = 1; n < seen_occs.size(); n++) decodes += seen_occs[n].decoded;
      first_close = seen_occs[0].close_cycle;
      span = seen_occs[$].close_cycle - first_close;
      if (decodes > 0) begin
        $display("throughput: %0.1f cycles per blind decode over %0d decodes (limit 853)",
                 real'(span) / real'(decodes), decodes);
        expect_that(span <= 853 * decodes, "throughput below 72 blind decodes per ms");
      end
    endtask

    task test_latency();
      int occasions;
      longint origin;
      if (!$value$plusargs("occasions=%d", occasions)) occasions = 4;
      if (!$value$plusargs("bp=%d", sink.stall_pct)) sink.stall_pct = 10;
      configure(0, cfg_heavy());
      origin = sb.cycle;
      for (int n = 0; n < occasions; n++) begin
        bpd_occ_item item = new_occ(0, n);
        void'(item.place_random(sb.model.active[0], 2, 20, 0.0));
        item.frame();
        while (sb.cycle < origin + 30720 * n) cycles(1);
        send(item);
      end
      drain();
      foreach (sb.occs[i])
        expect_that(sb.occs[i].close_cycle - sb.occs[i].last_cycle <= 30720,
                    $sformatf("occasion %0d record %0d cycles after its last beat", i,
                              sb.occs[i].close_cycle - sb.occs[i].last_cycle));
      $display("latency: worst %0d cycles from last beat to occasion record (limit 30720)",
               sb.worst_latency);
    endtask

    // Same traffic without and with retargets of context 0
    task retarget_phase(bpd_occ_item items[$], int kind, output longint span);
      longint origin = sb.cycle;
      longint last_other = 0;
      int first_id = sb.next_id;
      bpd_ctx_cfg c = cfg_basic(8);
      fork
        foreach (items[n]) begin
          if (kind != 0 && n > 0 && n % 50 == 0) begin
            side_threads++;
            fork
              begin
                if (kind == 2) apb.command(0, 0, 1);
                else begin
                  c.nid = c.nid + 1;
                  configure(0, c);
                end
                side_threads--;
              end
            join_none
          end
          stream.send(items[n]);
        end
      join
      wait_side_threads();
      drain();
      foreach (sb.occs[i])
        if (sb.occs[i].id >= first_id && sb.occs[i].ctx != 0 &&
            sb.occs[i].close_cycle > last_other)
          last_other = sb.occs[i].close_cycle;
      span = last_other - origin;
    endtask

    task test_retarget();
      int occasions = $test$plusargs("long") ? 1000 : 150;
      bpd_occ_item items[$];
      longint plain, moved;
      if (!$value$plusargs("bp=%d", sink.stall_pct)) sink.stall_pct = 10;
      for (int ctx = 0; ctx < 4; ctx++) configure(ctx, cfg_basic(8));
      for (int n = 0; n < occasions; n++) begin
        bpd_occ_item item = new_occ(n % 4, n % 160, 1.0);
        void'(item.place_random(sb.model.active[n%4], 1, 20, 0.5));
        item.frame();
        items.push_back(item);
      end
      retarget_phase(items, 0, plain);
      retarget_phase(items, 1, moved);
      $display("retarget: other contexts took %0d cycles without and %0d with retargets (%0.2f %%)",
               plain, moved, 100.0 * (real'(moved) - real'(plain)) / real'(plain));
      expect_that(moved * 100 <= plain * 102, "retargets cost the other contexts more than 2 %");
    endtask
    // Registers while traffic runs

    task test_live();
      int batches;
      if (!$value$plusargs("batches=%d", batches)) batches = 4;
      if (!$value$plusargs("bp=%d", sink.stall_pct)) sink.stall_pct = 20;
      if (!$value$plusargs("gap=%d", stream.gap_pct)) stream.gap_pct = 10;
      for (int c = 0; c < 4; c++) configure(c, cfg_random(8));
      apb.write(`BPD_REG_IRQ_ENABLE, 32'h1F);
      fork
        poller();
      join_none
      for (int batch = 0; batch < batches; batch++) begin
        for (int n = 0; n < 10; n++) begin
          // Context 5 is never enabled, so its occasions end MALFORMED
          int ctx = ($urandom_range(9) == 0) ? 5 : $urandom_range(0, 3);
          int action = $urandom_range(0, 11);
          if (action < 3) begin
            side_threads++;
            fork
              begin
                case (action)
                  0: apb.write(`BPD_REG_IRQ_STATUS, 32'($urandom_range(1, 31)));
                  1: apb.write(`BPD_REG_IRQ_ENABLE, 32'($urandom_range(0, 31)));
                  default: apb.write(`BPD_REG_CNT_CTRL, 32'h1);
                endcase
                side_threads--;
              end
            join_none
          end
          send(random_occ(ctx, 2));
        end
        wait_side_threads();
        stop_poller();
        drain();
        fork
          poller();
        join_none
      end
      stop_poller();
      $display("live: %0d register reads checked against the ledger, irq checked on %0d cycles",
               sb.live_reads, sb.irq_checks);
    endtask

    // Clears that meet the set or increment they clear
    task test_races();
      bpd_occ_item item;
      bit [31:0] value;
      configure(0, cfg_basic(8));
      apb.write(`BPD_REG_IRQ_ENABLE, 32'h1F);
      sink.manual = 1;
      rec_vif.drv_cb.tready <= 1'b0;

      for (int round = 0; round < 3; round++) begin
        // W1C of RECORD in the cycle an occasion record leaves
        apb.write(`BPD_REG_IRQ_STATUS, 32'h1F);
        item = new_occ(0, round);
        item.place(sb.model.active[0], 0, 16'h4601, 20, 0.0);
        item.frame();
        send(item);
        write_at_record_end(`BPD_REG_IRQ_STATUS, 32'h1F);
        apb.read(`BPD_REG_IRQ_STATUS, value);
        expect_that(value[`BPD_IRQ_RECORD], "W1C won over the RECORD set in its cycle");

        // W1C of MALFORMED against a MALFORMED record
        apb.write(`BPD_REG_IRQ_STATUS, 32'h1F);
        item = new_occ(6, round);
        item.frame();
        send(item);
        write_at_record_end(`BPD_REG_IRQ_STATUS, 32'h04);
        apb.read(`BPD_REG_IRQ_STATUS, value);
        expect_that(value[`BPD_IRQ_MALFORMED], "W1C won over the MALFORMED set in its cycle");

        // Counter clear in the cycle of a record's increments
        item = new_occ(0, 10 + round);
        item.place(sb.model.active[0], 1, 16'h4601, 20, 0.0);
        item.frame();
        send(item);
        write_at_record_end(`BPD_REG_CNT_CTRL, 32'h1);
        apb.read(`BPD_REG_CNT_COMPLETE, value);
        expect_that(value == 1, $sformatf("CNT_COMPLETE %0d after a clear met its increment", value));
        apb.read(`BPD_REG_CNT_DECODES, value);
        expect_that(value == 3, $sformatf("CNT_DECODES %0d after a clear met its increment", value));
        apb.read(`BPD_REG_CNT_DETECT, value);
        expect_that(value == 0, "CNT_DETECT counted a record that left before the clear");

        // Counter clear in the cycle of a first beat
        sink.manual = 0;
        item = new_occ(0, 20 + round);
        item.frame();
        send_with_write(item, 0, `BPD_REG_CNT_CTRL, 32'h1);
        apb.read(`BPD_REG_CNT_OCC, value);
        expect_that(value == 1, $sformatf("CNT_OCC %0d after a clear met a first beat", value));
        drain();
        sink.manual = 1;
        rec_vif.drv_cb.tready <= 1'b0;

        // W1C one cycle after the set: either result, then a plain clear
        apb.write(`BPD_REG_IRQ_STATUS, 32'h1F);
        apb.read(`BPD_REG_IRQ_STATUS, value);
        expect_that(value == 0, $sformatf("IRQ_STATUS %h after clearing every bit", value));
      end
      sink.manual = 0;
    endtask

    // Aborts of streaming occasions

    task test_abort_stream();
      bpd_ctx_cfg c = cfg_basic(8), b;
      bpd_occ_item item;
      bit [31:0] value;
      configure(0, c);
      configure(1, c);
      apb.write(`BPD_REG_IRQ_ENABLE, 32'h1F);
      sink.manual = 1;
      rec_vif.drv_cb.tready <= 1'b1;

      for (int round = 0; round < 4; round++) begin
        stream.gap_pct = 20 + 15 * round;

        // Early tlast with a changed tuser after the abort
        item = new_occ(0, round);
        item.place(sb.model.active[0], 0, 16'h4601, 20, 0.0);
        item.frame();
        item.cut(30 + round);
        item.tusers[20] = item.tusers[20] ^ 15'h0808;
        send_with_write(item, 5 + round, ctx_reg(0, `BPD_CTX_CMD), 32'h2);
        drain();
        expect_that(seen().status_seen == `BPD_ST_ABORTED, "streaming occasion not ABORTED");
        item = new_occ(0, 10 + round);
        item.place(sb.model.active[0], 0, 16'h4601, 20, 0.0);
        item.frame();
        send(item);
        drain();
        expect_that(seen().status_seen == `BPD_ST_COMPLETE && seen().det_seen == 1,
                    "occasion after an aborted early tlast did not decode");

        // Late tlast, and an occasion of another context streaming next
        item = new_occ(0, 20 + round);
        item.frame();
        item.stretch(25);
        send_with_write(item, 40, ctx_reg(0, `BPD_CTX_CMD), 32'h2);
        item = new_occ(1, 30 + round);
        item.place(sb.model.active[1], 1, 16'h4601, 20, 0.0);
        item.frame();
        send(item);
        drain();
        expect_that(seen().status_seen == `BPD_ST_COMPLETE, "other context after an abort");

        // Abort on the last beat of a one-beat occasion
        item = new_occ(0, 40 + round);
        item.frame();
        item.cut(1);
        send_with_write(item, 0, ctx_reg(0, `BPD_CTX_CMD), 32'h2);
        drain();
        expect_that(seen().status_seen == `BPD_ST_ABORTED, "abort on first and last beat");
      end

      // Abort, then commit, in one write while an occasion streams; the
      // aborted occasion keeps the old generation
      b = c.copy();
      b.nid = 16'h0321;
      b.size = '{52, 0, 0, 0};
      apb.write_cfg(0, b.pack());
      item = new_occ(0, 50);
      item.frame();
      send_with_write(item, 30, ctx_reg(0, `BPD_CTX_CMD), 32'h3);
      drain();
      expect_that(seen().status_seen == `BPD_ST_ABORTED, "abort with commit missed the occasion");
      item = new_occ(0, 51);
      item.place(sb.model.active[0], 0, 16'h4601, 20, 0.0);
      item.frame();
      send(item);
      drain();
      expect_that(seen().det_seen == 1 && seen().gen == sb.model.gen[0],
                  "occasion after abort with commit");

      // Both in the cycle of a first beat
      apb.write_cfg(0, c.pack());
      item = new_occ(0, 52);
      item.frame();
      send_with_write(item, 0, ctx_reg(0, `BPD_CTX_CMD), 32'h3);
      drain();
      expect_that(seen().status_seen == `BPD_ST_ABORTED, "abort with commit on a first beat");

      // Abort with a refused commit: the abort still happens
      b.lsize = 0;
      apb.write_cfg(0, b.pack());
      item = new_occ(0, 53);
      item.frame();
      send_with_write(item, 20, ctx_reg(0, `BPD_CTX_CMD), 32'h3);
      drain();
      expect_that(seen().status_seen == `BPD_ST_ABORTED && sb.model.status_reason[0] == 1,
                  "abort with a refused commit");

      // Aborts that find nothing set ABORT_DONE within 8 cycles
      for (int round = 0; round < 3; round++) begin
        apb.write(`BPD_REG_IRQ_STATUS, 32'h1F);
        if (round == 2) begin
          item = new_occ(1, 60);
          item.frame();
          fork
            send(item);
          join_none
          cycles(20);
        end
        apb.command(round == 0 ? 3 : 0, 0, 1);
        cycles(8);
        apb.read(`BPD_REG_IRQ_STATUS, value);
        expect_that(value[`BPD_IRQ_ABORT_DONE], "ABORT_DONE not set within 8 cycles by an empty abort");
        for (int t = 0; t < 40 && !value[`BPD_IRQ_ABORT_DONE]; t++) apb.read(`BPD_REG_IRQ_STATUS, value);
        $display("abort_stream: empty abort, ABORT_DONE read set %0d cycles after the CMD write",
                 sb.cycle - sb.last_write_cycle);
        drain();
      end
      sink.manual = 0;
    endtask

    // Abort with a full record queue ahead and the other core on an N = 512
    // job of another context; m_axis_tready rises with the CMD write
    task test_abort_queue();
      bpd_ctx_cfg c0 = cfg_basic(16), c2 = cfg_basic(4);
      int rounds;
      int both_busy = 0;
      if (!$value$plusargs("rounds=%d", rounds)) rounds = 8;
      c0.size = '{140, 0, 0, 0};
      c0.m[0] = '{0, 0, 3, 0, 0};
      c2.size = '{40, 0, 0, 0};
      c2.m[0] = '{4, 0, 0, 0, 0};
      configure(0, c0);
      configure(1, cfg_heavy());
      configure(2, c2);
      sink.manual = 1;
      for (int round = 0; round < rounds; round++) begin
        bpd_occ_item fill = new_occ(2, round), mine = new_occ(0, round), other = new_occ(1, round);
        bit [31:0] value;
        traffic_done = 0;
        for (int j = 0; j < 4; j++) fill.place(sb.model.active[2], j, 16'h4601, 20, 0.0);
        fill.frame();
        mine.place(sb.model.active[0], 0, 16'h4601, 20, 0.0);
        mine.frame();
        void'(other.place_random(sb.model.active[1], 2, 20, 0.0));
        other.frame();
        rec_vif.drv_cb.tready <= 1'b0;
        fork
          begin
            stream.send(fill);
            stream.send(mine);
            stream.send(other);
            traffic_done = 1;
          end
        join_none
        while (sb.last_occ() == null || sb.last_occ().ctx != 0 || !sb.last_occ().ended) cycles(1);
        cycles(40 + 300 * round);
        apb.read(`BPD_REG_BUSY, value);
        if (value[9:8] == 2'b11) both_busy++;

        // CMD write with m_axis_tready high from its access phase on
        while (apb.busy) cycles(1);
        apb.busy = 1;
        apb.setup(1, ctx_reg(0, `BPD_CTX_CMD), 32'h2, 4'hF);
        cycles(1);
        apb_vif.drv_cb.penable <= 1'b1;
        rec_vif.drv_cb.tready <= 1'b1;
        cycles(1);
        apb.idle();
        apb.busy = 0;
        while (!traffic_done) cycles(1);
        drain();
      end
      $display("abort_queue: worst %0d cycles from the CMD write to the last record, both cores busy at %0d of %0d aborts",
               sb.worst_abort, both_busy, rounds);
      sink.manual = 0;
    endtask

    // Stalls of other contexts during aborts (kind 1) or retargets (kind 2)

    function bpd_ctx_cfg cfg_stall0();
      bpd_ctx_cfg c = cfg_basic(16);
      c.size = '{140, 0, 0, 0};
      c.m[0] = '{0, 0, 4, 2, 0};
      return c;
    endfunction

    task stall_phase(bpd_occ_item items[$], int kind, int delays[$], output longint times[$]);
      longint origin;
      int first_id;
      int ctx0_sent = 0;
      bpd_ctx_cfg c0 = cfg_stall0();
      // Kinds 3 and 4 stream context 0 with a CMD write on beat 10: an abort
      // of the enabled context, or nothing while it is disabled, so that
      // neither decodes and the other contexts see the same load
      c0.enable = (kind != 4);
      configure(0, c0);
      drain();
      origin = sb.cycle;
      first_id = sb.next_id;
      foreach (items[n]) begin
        if (kind >= 3 && items[n].ctx == 0)
          send_with_write(items[n], 10, ctx_reg(0, `BPD_CTX_CMD), (kind == 3) ? 32'h2 : 32'h0);
        else stream.send(items[n]);
        if ((kind == 1 || kind == 2) && items[n].ctx == 0) begin
          int delay = delays[ctx0_sent++];
          side_threads++;
          fork
            begin
              cycles(delay);
              if (kind == 1) apb.command(0, 0, 1);
              else begin
                c0.nid = c0.nid + 1;
                configure(0, c0);
              end
              side_threads--;
            end
          join_none
        end
      end
      wait_side_threads();
      drain();
      times.delete();
      foreach (sb.occs[i])
        if (sb.occs[i].id >= first_id && sb.occs[i].ctx != 0) begin
          foreach (sb.occs[i].det_cycle[d]) times.push_back(sb.occs[i].det_cycle[d] - origin);
          times.push_back(sb.occs[i].close_cycle - origin);
        end
    endtask

    task test_stall(int kind);
      int occasions;
      bpd_occ_item items[$];
      int delays[$];
      longint plain[$], moved[$];
      longint one_decode, worst = -1000000, best = 1000000;
      bpd_ctx_cfg probe = cfg_basic(4);
      bpd_occ_item item;
      if (!$value$plusargs("occasions=%d", occasions)) occasions = 64;
      sink.manual = 1;
      rec_vif.drv_cb.tready <= 1'b1;

      // One decode of N = 512, K = 164, L = 8 at the ports
      probe.size = '{140, 0, 0, 0};
      probe.m[0] = '{0, 0, 1, 0, 0};
      configure(4, probe);
      item = new_occ(4, 0);
      item.frame();
      send(item);
      drain();
      one_decode = seen().close_cycle - seen().last_cycle;

      for (int ctx = 1; ctx < 4; ctx++) configure(ctx, cfg_basic(8));
      configure(0, cfg_stall0());
      for (int n = 0; n < occasions; n++) begin
        int ctx = n % 4;
        item = new_occ(ctx, n % 160, 1.0);
        void'(item.place_random(sb.model.active[ctx], 1, 20, 0.5));
        item.frame();
        items.push_back(item);
        if (ctx == 0) delays.push_back($urandom_range(0, 1500));
      end
      stall_phase(items, 0, delays, plain);
      stall_phase(items, kind, delays, moved);
      expect_that(plain.size() == moved.size(), "other contexts sent different records");
      foreach (plain[i])
        if (i < moved.size()) begin
          if (moved[i] - plain[i] > worst) worst = moved[i] - plain[i];
          if (moved[i] - plain[i] < best) best = moved[i] - plain[i];
        end
      $display("%s: one blind decode %0d cycles at the ports (limit 1600), other contexts' records moved by %0d to %0d cycles",
               kind == 1 ? "abort_stall" : "retarget_stall", one_decode, best, worst);

      // Aborts on beat 10 against the same occasions ending MALFORMED
      if (kind == 1) begin
        longint worst_all = worst;
        worst = -1000000;
        best = 1000000;
        stall_phase(items, 4, delays, plain);
        stall_phase(items, 3, delays, moved);
        expect_that(plain.size() == moved.size(), "other contexts sent different records");
        foreach (plain[i])
          if (i < moved.size()) begin
            if (moved[i] - plain[i] > worst) worst = moved[i] - plain[i];
            if (moved[i] - plain[i] < best) best = moved[i] - plain[i];
          end
        $display("abort_stall: aborts on beat 10 against disabled occasions moved the records by %0d to %0d cycles",
                 best, worst);
        if (worst_all > worst) worst = worst_all;
      end
      expect_that(one_decode <= 1600, "one N = 512, L = 8 decode above 1,600 cycles");
      expect_that(worst <= one_decode,
                  $sformatf("a record of another context was delayed %0d cycles", worst));
      sink.manual = 0;
    endtask

    task test_abort_loss();
      int occasions = $test$plusargs("long") ? 1000 : 150;
      bpd_occ_item items[$];
      longint plain, moved;
      if (!$value$plusargs("bp=%d", sink.stall_pct)) sink.stall_pct = 10;
      for (int ctx = 0; ctx < 4; ctx++) configure(ctx, cfg_basic(8));
      for (int n = 0; n < occasions; n++) begin
        bpd_occ_item item = new_occ(n % 4, n % 160, 1.0);
        void'(item.place_random(sb.model.active[n%4], 1, 20, 0.5));
        item.frame();
        items.push_back(item);
      end
      retarget_phase(items, 0, plain);
      retarget_phase(items, 2, moved);
      $display("abort_loss: other contexts took %0d cycles without and %0d with aborts (%0.2f %%)",
               plain, moved, 100.0 * (real'(moved) - real'(plain)) / real'(plain));
      expect_that(moved * 100 <= plain * 102, "aborts cost the other contexts more than 2 %");
    endtask

    // Commit refusals, one reason at a time and in pairs

    task test_commit_refuse();
      bpd_ctx_cfg good = cfg_basic(16);
      bit [31:0] value;
      int cases = 26;
      apb.write(`BPD_REG_IRQ_ENABLE, 32'h02);
      for (int n = 0; n < cases; n++) begin
        bpd_ctx_cfg bad = good.copy();
        int want;
        int ctx = n % 8;
        bpd_occ_item item;
        bit [3:0] gen_before;
        case (n)
          0: begin bad.lsize = 0; want = 1; end
          1: begin bad.lsize = 9; want = 1; end
          2: begin bad.ncce = 0; want = 1; end
          3: begin bad.ncce = 136; want = 1; end
          4: begin bad.coreset = 3; want = 1; end
          5: begin bad.m[0][2] = 9; want = 1; end
          6: begin bad.m[1][0] = 9; want = 0; end
          7: begin bad.size[1] = 11; want = 2; end
          8: begin bad.size[3] = 141; want = 2; end
          9: begin bad.size = '{12, 140, 0, 0}; bad.set_sizes[0] = 4'b0011; want = 0; end
          10: begin bad.ncce = 8; bad.m[0][4] = 1; want = 3; end
          11: begin bad.m[0][4] = 1; want = 0; end
          12: begin bad.ncce = 8; bad.m[1][4] = 1; want = 0; end
          13: begin bad.set_rntis[0] = 4'b1000; want = 4; end
          14: begin bad.rnti_en = 4'b0000; want = 4; end
          15: begin bad.set_en[1] = 1; bad.set_ue[1] = 1; bad.ue_rnti = 0; want = 5; end
          16: begin bad.set_ue[1] = 1; bad.m[1] = '{1, 0, 0, 0, 0}; bad.ue_rnti = 0; want = 0; end
          17, 18: begin
            // 64 pairs pass; one more at AL 4 in set 1 is refused
            bad.ncce = 32;
            bad.size = '{20, 30, 40, 50};
            bad.set_sizes[0] = 4'b1111;
            bad.m[0] = '{8, 8, 0, 0, 0};
            bad.set_en[1] = (n == 18);
            bad.m[1] = '{0, 0, 1, 0, 0};
            want = (n == 18) ? 6 : 0;
          end
          19: begin
            // Skipped pairs are outside the count
            bad.ncce = 32;
            bad.size = '{140, 140, 140, 140};
            bad.set_sizes[0] = 4'b1111;
            bad.m[0] = '{8, 8, 8, 0, 0};
            want = 0;
          end
          20: begin
            // Merged pairs are inside it
            bad.ncce = 32;
            bad.size = '{20, 30, 40, 50};
            bad.set_sizes = '{4'b1111, 4'b1111};
            bad.set_en = '{1, 1};
            bad.m[0] = '{8, 0, 0, 0, 0};
            bad.m[1] = '{8, 0, 0, 0, 1};
            want = 6;
          end
          21: begin bad.lsize = 9; bad.size[1] = 11; want = 1; end
          22: begin bad.size[1] = 11; bad.ncce = 8; bad.m[0][4] = 1; want = 2; end
          23: begin bad.ncce = 8; bad.m[0][4] = 1; bad.set_rntis[0] = 4'b1000; want = 3; end
          24: begin
            bad.set_rntis[0] = 4'b1000;
            bad.set_en[1] = 1;
            bad.set_ue[1] = 1;
            bad.ue_rnti = 0;
            want = 4;
          end
          default: begin
            bad.set_en[1] = 1;
            bad.set_ue[1] = 1;
            bad.ue_rnti = 0;
            bad.size = '{20, 30, 40, 50};
            bad.set_sizes[0] = 4'b1111;
            bad.m[0] = '{8, 8, 2, 0, 0};
            want = 5;
          end
        endcase

        configure(ctx, good);
        gen_before = sb.model.gen[ctx];
        apb.write(`BPD_REG_IRQ_STATUS, 32'h1F);
        apb.write(`BPD_REG_COMMIT_ERR, 32'hFF);
        apb.write_cfg(ctx, bad.pack());
        apb.command(ctx, 1, 0);
        cycles(1);
        expect_that(commit_check(bad.pack()) == want && sb.model.status_reason[ctx] == want,
                    $sformatf("case %0d: model refuses with %0d, expected %0d", n,
                              sb.model.status_reason[ctx], want));
        apb.read(ctx_reg(ctx, `BPD_CTX_STATUS), value);
        apb.read(`BPD_REG_COMMIT_ERR, value);
        apb.read(`BPD_REG_IRQ_STATUS, value);
        for (int w = 0; w < CFG_WORDS; w++) apb.read(ctx_reg(ctx, 7'(`BPD_CTX_ACTIVE + 4 * w)), value);
        cycles(4);
        expect_that(apb_vif.irq === (want != 0), $sformatf("case %0d: irq %b", n, apb_vif.irq));

        // The context still decodes on what is active
        if (n % 4 == 0) begin
          item = new_occ(ctx, n);
          item.place(sb.model.active[ctx], 0, 16'h4601, 20, 0.0);
          item.frame();
          send(item);
          drain();
          expect_that(seen().dets == 1 && (want == 0 || seen().gen == gen_before),
                      $sformatf("case %0d: occasion after the commit", n));
        end

        // A passing commit clears the refusal
        if (want != 0) begin
          apb.write(`BPD_REG_COMMIT_ERR, 32'(1 << ((ctx + 1) % 8)));
          apb.read(`BPD_REG_COMMIT_ERR, value);
          apb.write(`BPD_REG_COMMIT_ERR, 32'(1 << ctx));
          apb.read(`BPD_REG_COMMIT_ERR, value);
          configure(ctx, good);
          apb.read(ctx_reg(ctx, `BPD_CTX_STATUS), value);
          expect_that(value[4] == 0 && value[10:8] == 0, "passing commit left the refusal");
        end
      end
    endtask

    // Generations 1 to 15, the wrap to 0 and on, carried in the records
    task test_generation();
      bpd_ctx_cfg c = cfg_basic(4);
      bit [31:0] value;
      c.m[0] = '{2, 0, 0, 0, 0};
      for (int n = 0; n < 20; n++) begin
        bpd_occ_item item;
        c.nid = 16'(n);
        if (n == 9) begin
          bpd_ctx_cfg bad = c.copy();
          bad.ncce = 0;
          apb.write_cfg(2, bad.pack());
          apb.command(2, 1, 0);
        end
        configure(2, c);
        apb.read(ctx_reg(2, `BPD_CTX_STATUS), value);
        item = new_occ(2, n);
        item.place(sb.model.active[2], n % 2, 16'h4601, 20, 0.0);
        item.frame();
        send(item);
        drain();
        expect_that(seen().gen == 4'(n + 1) && seen().status_seen == `BPD_ST_COMPLETE &&
                    seen().det_seen == 1, $sformatf("occasion after commit %0d", n + 1));
      end
    endtask

    // Every record backpressure pattern
    task test_bp_patterns();
      for (int c = 0; c < 3; c++) configure(c, cfg_random(10));
      for (int p = 0; p < 6; p++) begin
        sink.pattern = p;
        sink.stall_pct = 40;
        stream.gap_pct = (p % 2) ? 0 : 15;
        for (int n = 0; n < 8; n++) send(random_occ($urandom_range(0, 3), 3));
        drain();
      end
      sink.pattern = 0;
    endtask

    // Four slots owned behind a long record backpressure
    task test_slots();
      bpd_ctx_cfg c = cfg_basic(4);
      bit [31:0] value;
      c.m[0] = '{1, 0, 0, 0, 0};
      configure(0, c);
      sink.manual = 1;
      for (int round = 0; round < 3; round++) begin
        bpd_occ_item fifth;
        int low = 0;
        longint closed;
        rec_vif.drv_cb.tready <= 1'b0;

        // Malformed one-beat occasions, then decoding ones
        for (int n = 0; n < 4; n++) begin
          bpd_occ_item item = new_occ((n < round) ? 0 : 5, n);
          if (item.ctx == 5) begin
            item.frame();
            item.cut(1);
          end else begin
            item.place(sb.model.active[0], 0, 16'h4601, 20, 0.0);
            item.frame();
          end
          send(item);
        end
        cycles(3000);
        apb.read(`BPD_REG_BUSY, value);
        expect_that(value[3:0] == 4'hF, $sformatf("BUSY %h with four occasions owned", value));
        apb.read(ctx_reg(5, `BPD_CTX_STATUS), value);

        // The fifth first beat waits with s_axis_tready low
        fifth = new_occ(0, 10 + round);
        fifth.place(sb.model.active[0], 0, 16'h4601, 20, 0.0);
        fifth.frame();
        stream.put(fifth, 0);
        for (int t = 0; t < 2000; t++) begin
          cycles(1);
          if (!soft_vif.drv_cb.tready) low++;
        end
        expect_that(low == 2000, $sformatf("s_axis_tready high on %0d cycles with four slots owned",
                                           2000 - low));
        expect_that(sb.n_occ % 5 == 4, "fifth occasion accepted with four slots owned");
        stream.idle();

        // One record out frees one slot
        fork
          stream.send(fifth);
        join_none
        closed = sb.n_complete + sb.n_malformed;
        rec_vif.drv_cb.tready <= 1'b1;
        while (sb.n_complete + sb.n_malformed == closed) cycles(1);
        rec_vif.drv_cb.tready <= 1'b0;
        cycles(200);
        expect_that(sb.last_occ().tag == fifth.tag && sb.last_occ().ctx == 0,
                    "fifth occasion not accepted after a slot was freed");
        rec_vif.drv_cb.tready <= 1'b1;
        drain();
      end
      sink.manual = 0;
    endtask

    // Reset in the middle of a record beat, a streaming occasion and decodes,
    // then a beat, an APB access and m_axis_tready in the first cycle after it
    task test_reset_mid();
      int rounds;
      if (!$value$plusargs("rounds=%d", rounds)) rounds = 9;
      for (int round = 0; round < rounds; round++) begin
        int kind = round % 3;
        bit [31:0] value;
        bpd_occ_item item;
        bpd_ctx_cfg c = cfg_basic(16);
        c.m[0] = '{2, 2, 2, 1, 1};
        configure(0, c);
        configure(1, cfg_basic(8));
        sink.manual = (kind == 0);
        rec_vif.drv_cb.tready <= (kind != 0);
        sink.stall_pct = 30;
        traffic_stop = 0;
        traffic_done = 0;
        fork
          begin
            for (int n = 0; n < 8 && !traffic_stop; n++) begin
              bpd_occ_item occ = new_occ(n % 2, n);
              void'(occ.place_random(sb.model.active[n%2], 3, 20, 0.0));
              occ.frame();
              stream.send(occ);
            end
            traffic_done = 1;
          end
        join_none

        // Trigger
        case (kind)
          0: begin
            while (!rec_vif.drv_cb.tvalid) cycles(1);
            rec_vif.drv_cb.tready <= 1'b1;
            cycles(1);
            rec_vif.drv_cb.tready <= 1'b0;
            cycles(3 + $urandom_range(0, 20));
            expect_that(rec_vif.drv_cb.tvalid && sb.rec_beats.size() > 0,
                        "reset not in the middle of a record");
          end
          1: begin
            while (sb.current == null || sb.current.beats < 5 + 7 * round) cycles(1);
          end
          default: begin
            value = 0;
            while (value[9:8] == 0) apb.read(`BPD_REG_BUSY, value);
            cycles($urandom_range(0, 200));
          end
        endcase
        traffic_stop = 1;

        // Reset, and every port busy in the first cycle after it
        $display("reset_mid: round %0d, reset at cycle %0d", round, sb.cycle);
        item = new_occ(round % 2, 100 + round);
        item.frame();
        stream.abandon = 1;
        apb.abandon = 1;
        sys_vif.drv_cb.rst_drive_n <= 1'b0;
        cycles(1);
        stream.idle();
        apb.idle();
        cycles($urandom_range(1, 4));
        while (!traffic_done) cycles(1);
        stream.abandon = 0;
        apb.abandon = 0;
        apb.busy = 1;
        sink.manual = 1;
        rec_vif.drv_cb.tready <= 1'b0;
        case (round % 3)
          0: apb.setup(1, `BPD_REG_IRQ_ENABLE, 32'h1F, 4'hF);
          1: apb.setup(0, `BPD_REG_ID, 32'h0, 4'h0);
          default: apb.setup(1, ctx_reg(round % 2, `BPD_CTX_CMD), 32'h1, 4'hF);
        endcase
        cycles(1);
        apb_vif.drv_cb.penable <= 1'b1;
        stream.put(item, 0);
        rec_vif.drv_cb.tready <= 1'b1;
        sys_vif.drv_cb.rst_drive_n <= 1'b1;
        cycles(1);
        expect_that(soft_vif.drv_cb.tready === 1'b1, "beat refused in the first cycle after reset");
        expect_that(apb_vif.drv_cb.pready === 1'b1, "APB access stalled after reset");
        expect_that(rec_vif.drv_cb.tvalid === 1'b0, "record offered in the first cycle after reset");
        if (soft_vif.drv_cb.tready === 1'b1) stream.taken++;
        apb.idle();
        apb.busy = 0;
        stream.idle();
        stream.send_range(item, 1, item.beats.size());
        foreach (tags[t]) tags[t] = 0;
        sink.manual = 0;
        drain();
        expect_that(seen() != null && seen().status_seen == `BPD_ST_MALFORMED,
                    "occasion after reset did not end MALFORMED (DISABLED)");
      end
      $display("reset_mid: %0d occasions ended by reset", sb.dropped_by_reset);
    endtask

    // Every malformed reason against every length class at N_CCE 1, 7, 16,
    // 60 and 135, each N_CCE closed by an occasion that decodes
    task test_malformed_ncce();
      int sizes[5] = '{1, 7, 16, 60, 135};
      foreach (sizes[s]) begin
        bpd_ctx_cfg c = cfg_basic(sizes[s]);
        bpd_occ_item item;
        int expected = 9 * sizes[s];
        configure(0, c);
        c.enable = 0;
        configure(7, c);
        for (int reason = `BPD_MAL_DISABLED; reason <= `BPD_MAL_LATE; reason++)
          for (int length = LEN_ONE; length <= LEN_LONG; length++) begin
            int beats = (length == LEN_ONE) ? 1 : (length == LEN_SHORT) ? expected - 1 :
                (length == LEN_EXACT) ? expected : expected + 1;
            if (reason == `BPD_MAL_TUSER && length == LEN_ONE) continue;
            if (reason == `BPD_MAL_EARLY && length >= LEN_EXACT) continue;
            if (reason == `BPD_MAL_LATE && length != LEN_LONG) continue;
            item = new_occ((reason == `BPD_MAL_DISABLED) ? 7 : 0,
                           (reason == `BPD_MAL_SLOTNUM) ? $urandom_range(160, 255) : $urandom_range(0, 159));
            item.frame();
            if (beats < item.beats.size()) item.cut(beats);
            else item.stretch(beats - item.beats.size());
            if (reason == `BPD_MAL_TUSER) begin
              int b = $urandom_range(1, beats - 1);
              item.tusers[b] = item.tusers[b] ^ (15'h1 << $urandom_range(0, 14));
            end
            send(item);
            expect_that(seen().reason == reason,
                        $sformatf("N_CCE %0d, %0d beats: reason %0d, meant %0d", sizes[s], beats,
                                  seen().reason, reason));
          end
        item = new_occ(0, $urandom_range(0, 159));
        item.place(sb.model.active[0], 0, 16'h4601, 20, 0.0);
        item.frame();
        send(item);
        drain();
        expect_that(seen().status_seen == `BPD_ST_COMPLETE && seen().det_seen == 1,
                    $sformatf("occasion after the malformed ones at N_CCE %0d", sizes[s]));
      end
    endtask

    // Phases of an occasion inside the block, as the scoreboard reads them
    // from the probe

    function bpd_occ find_occ(int ctx, int tag);
      foreach (sb.occs[i])
        if (sb.occs[i].ctx == ctx && sb.occs[i].tag == 4'(tag) && !sb.occs[i].closed) return sb.occs[i];
      return null;
    endfunction

    task wait_phase(bpd_occ o, int phase, string what);
      longint origin = sb.cycle;
      while (!o.closed && sb.phase_of(o) != phase && sb.cycle - origin < 100_000) cycles(1);
      expect_that(!o.closed && sb.phase_of(o) == phase,
                  $sformatf("%s never met phase %s", what, phase_name(phase)));
    endtask

    task hold_records();
      sink.manual = 1;
      rec_vif.drv_cb.tready <= 1'b0;
    endtask

    task release_records();
      rec_vif.drv_cb.tready <= 1'b1;
      sink.manual = 0;
    endtask

    // Contexts of the phase tests: 0 three jobs at AL 4 and 8, 1 six N = 512
    // jobs at A = 140, 2 four AL 1 jobs on CCEs 0 to 3, 3 no job, 4 a long
    // expansion at slot 159, 5 one AL 16 job
    task phase_contexts();
      bpd_ctx_cfg c;
      configure(0, cfg_basic(16));
      configure(1, cfg_stall0());
      c = cfg_basic(4);
      c.m[0] = '{4, 0, 0, 0, 0};
      configure(2, c);
      c = cfg_basic(4);
      c.set_en = '{0, 0};
      configure(3, c);
      c = cfg_basic(4);
      c.set_en = '{1, 1};
      c.set_ue = '{1, 1};
      c.set_scramble = '{0, 1};
      c.m[0] = '{4, 2, 1, 0, 0};
      c.m[1] = '{4, 2, 1, 0, 0};
      configure(4, c);
      c = cfg_basic(16);
      c.m[0] = '{0, 0, 0, 0, 1};
      configure(5, c);
    endtask

    // Occasion of context 2 with a DCI on each of the first count jobs
    function bpd_occ_item filler(int count);
      bpd_occ_item item = new_occ(2, $urandom_range(0, 159));
      for (int j = 0; j < count; j++) item.place(sb.model.active[2], j, 16'h4601, 20, 0.0);
      item.frame();
      return item;
    endfunction

    function bpd_occ_item plain_occ(int ctx, int slotnum = -1);
      bpd_occ_item item = new_occ(ctx, (slotnum < 0) ? $urandom_range(0, 159) : slotnum);
      if (item.expansion.jobs.size() > 0)
        item.place(sb.model.active[ctx], 0, cfg_rnti(sb.model.active[ctx], 0), 20, 0.0);
      item.frame();
      return item;
    endfunction

    // Abort of the context once its occasion is in the phase
    task abort_in_phase(bpd_occ o, int phase, int status, string what);
      int hits_before = sb.outcome_hits[status][phase];
      wait_phase(o, phase, what);
      apb.command(o.ctx, 0, 1);
      release_records();
      drain();
      expect_that(sb.outcome_hits[status][phase] > hits_before,
                  $sformatf("%s: abort in phase %s did not end %0d (ended %0d after phase %s)", what,
                            phase_name(phase), status, o.status_seen, phase_name(o.abort_phase)));
    endtask

    task test_phases();
      bpd_occ_item item;
      bpd_occ o;
      int hits_before;
      apb.write(`BPD_REG_IRQ_ENABLE, 32'h1F);
      phase_contexts();

      // Streaming, no core busy
      item = plain_occ(0);
      hits_before = sb.outcome_hits[`BPD_ST_ABORTED][PH_STREAMING];
      send_with_write(item, 20, ctx_reg(0, `BPD_CTX_CMD), 32'h2);
      drain();
      expect_that(sb.outcome_hits[`BPD_ST_ABORTED][PH_STREAMING] > hits_before, "abort while streaming");

      // Expanding: Y of slot 159 takes 160 cycles, the occasion 36 beats
      item = plain_occ(4, 159);
      send(item);
      abort_in_phase(seen(), PH_EXPANDING, `BPD_ST_ABORTED, "slot 159 expansion");

      // Waiting behind six N = 512 jobs of context 1
      stream.send(plain_occ(1));
      item = plain_occ(0);
      send(item);
      hits_before = sb.abort_core_hits[0];
      abort_in_phase(seen(), PH_WAITING, `BPD_ST_ABORTED, "occasion behind another context");
      expect_that(sb.abort_core_hits[0] > hits_before, "abort of a waiting occasion with a core busy");

      // Decoding on both cores, then on one
      send(plain_occ(0));
      o = seen();
      hits_before = sb.abort_core_hits[2];
      while (!o.closed && (sb.cores_busy(0) < 2 || o.loaded < 3)) cycles(1);
      abort_in_phase(o, PH_DECODING, `BPD_ST_ABORTED, "three jobs on two cores");
      expect_that(sb.abort_core_hits[2] > hits_before, "abort with both cores on the context");
      send(plain_occ(5));
      o = seen();
      hits_before = sb.abort_core_hits[1];
      while (!o.closed && sb.cores_busy(5) < 1) cycles(1);
      abort_in_phase(o, PH_DECODING, `BPD_ST_ABORTED, "one AL 16 job");
      expect_that(sb.abort_core_hits[1] > hits_before, "abort with one core on the context");

      // Retiring: a jobless occasion behind decodes, and records in the
      // queue while m_axis is held
      stream.send(plain_occ(1));
      send(plain_occ(3));
      abort_in_phase(seen(), PH_RETIRING, `BPD_ST_ABORTED, "jobless occasion behind decodes");
      hold_records();
      send(plain_occ(3));
      cycles(60);
      abort_in_phase(seen(), PH_RETIRING, `BPD_ST_COMPLETE, "jobless record in the queue");
      hold_records();
      item = plain_occ(0);
      item.cut(20);
      send(item);
      cycles(60);
      abort_in_phase(seen(), PH_RETIRING, `BPD_ST_MALFORMED, "malformed record in the queue");

      // Queue full: four detection records fill it, or three and an
      // occasion record, and two more beats
      hold_records();
      stream.send(filler(4));
      send(plain_occ(3));
      while (!sb.recq_full) cycles(1);
      abort_in_phase(seen(), PH_QUEUE_FULL, `BPD_ST_ABORTED, "jobless occasion behind a full queue");
      hold_records();
      stream.send(filler(3));
      o = find_occ(2, tags[2] - 1);
      send(plain_occ(3));
      while (!sb.recq_full) cycles(1);
      abort_in_phase(o, PH_QUEUE_FULL, `BPD_ST_COMPLETE, "occasion record in a full queue");
      hold_records();
      stream.send(filler(3));
      item = plain_occ(0);
      item.stretch(3);
      send(item);
      while (!sb.recq_full) cycles(1);
      abort_in_phase(seen(), PH_QUEUE_FULL, `BPD_ST_MALFORMED, "malformed record in a full queue");

      // A malformed occasion alone, and one that decodes on every context
      item = plain_occ(0);
      item.cut(1);
      send(item);
      for (int ctx = 0; ctx < 6; ctx++) begin
        send(plain_occ(ctx));
        drain();
        expect_that(seen().status_seen == `BPD_ST_COMPLETE,
                    $sformatf("context %0d after the aborts", ctx));
      end
    endtask

    // Abort while a job of the occasion is in the front end. The slot may
    // stay owned while the front end finishes its buffer read, and must be
    // free by the specification's bound after the CMD write.
    task test_abort_slot();
      bit [31:0] value;
      phase_contexts();
      sink.manual = 1;
      rec_vif.drv_cb.tready <= 1'b1;
      // Rounds 0 to 2 meet jobs 0 to 2 of context 0 (AL 8 and AL 4), round 3
      // the single AL 16 job of context 5, the longest buffer read
      for (int round = 0; round < 4; round++) begin
        bpd_occ o;
        int ctx = (round < 3) ? 0 : 5;
        longint write_cycle, released = -1, owned = -1;
        send(plain_occ(ctx));
        o = seen();
        while (!o.closed && o.issued < ((round < 3) ? round + 1 : 1)) cycles(1);
        cycles(1);
        expect_that(o.issued > o.loaded, $sformatf("round %0d: no job in the front end", round));
        write_cycle = sb.cycle;
        apb.command(ctx, 0, 1);
        while (!o.closed) cycles(1);
        cycles(4);
        while (released < 0 && sb.cycle <= write_cycle + ABORT_SLOT_CYCLES + 8) begin
          apb.read(`BPD_REG_BUSY, value);
          if (value[3:0] == 0) released = sb.cycle - write_cycle;
          else begin
            owned = sb.cycle - write_cycle;
            cycles(10);
          end
        end
        $display("abort_slot: round %0d, BUSY shows the slot owned %0d and free %0d cycles after the CMD write",
                 round, owned, released);
        expect_that(released >= 0, $sformatf("slot still owned %0d cycles after the abort", owned));
        drain();
      end
      sink.manual = 0;
    endtask

    // Slot and buffer release after an abort whose jobs wait in a core's
    // spare half behind a decode of another context

    // Which spare halves the sweep of a configuration must find holding a
    // job of the aborted context behind another context's decode, as bits
    // 2 core + half, and whether both cores must be met at once
    typedef struct {
      string name;
      int first_ctx;
      int first_m[3];
      int second_ctx;
      int second_m[3];
      int abort_ctx;
      int lo;
      int hi;
      int step;
      bit [3:0] aim;
      bit aim_both;
    } release_case_t;

    // One size (A = 140), RNTI 0x1234 alone, set 0 common, set 1 off, M_L at
    // AL 4, 8 and 16
    function bpd_ctx_cfg cfg_release(int m[3]);
      bpd_ctx_cfg c = new();
      c.coreset = 0;
      c.lsize = 8;
      c.ncce = 64;
      c.nid = 16'd2;
      c.ue_rnti = 16'd2;
      c.size = '{140, 0, 0, 0};
      c.rnti = '{16'h1234, 16'h0, 16'h0, 16'h0};
      c.rnti_en = 4'b0001;
      c.set_en = '{1, 0};
      c.set_sizes = '{4'b0001, 4'b0000};
      c.set_rntis = '{4'b0001, 4'b0000};
      c.m[0] = '{0, 0, m[0], m[1], m[2]};
      return c;
    endfunction

    // Noiseless occasion at slot 1, DCIs on the first job and on the last
    // job clear of it
    function bpd_occ_item release_occ(int ctx);
      bpd_occ_item item = new_occ(ctx, 1);
      item.place(sb.model.active[ctx], 0, 16'h1234, 20, 0.0);
      for (int j = item.expansion.jobs.size() - 1; j > 0; j--)
        if (!item.overlaps(item.expansion.jobs[j].f, item.expansion.jobs[j].al_code)) begin
          item.place(sb.model.active[ctx], j, 16'h1234, 20, 0.0);
          break;
        end
      item.frame();
      return item;
    endfunction

    // One point from reset: both occasions back to back, the ABORT write
    // delay cycles after the last beat, then STATUS and BUSY read in turn
    // with no idle cycle between accesses until both show the slot free.
    // Figures are cycles after the write, -1 where never seen.
    task release_point(release_case_t k, int delay, output int slot, output int status_last,
                       output int busy_last, output int record_at, output longint behind[2]);
      bpd_occ_item first, second;
      bpd_occ o;
      bpd_abort_note note;
      longint write_cycle;
      int offset = 0;
      bit status_free = 0, busy_free = 0;
      bit [31:0] value;
      status_last = -1;
      busy_last = -1;
      record_at = -1;

      drain();
      reset_pulse(4);
      cycles(4);
      configure(k.first_ctx, cfg_release(k.first_m));
      configure(k.second_ctx, cfg_release(k.second_m));
      first = release_occ(k.first_ctx);
      second = release_occ(k.second_ctx);
      stream.send(first);
      stream.send(second);

      // Access phase in the cycle delay after the last beat
      apb.busy = 1;
      cycles(delay - 2);
      apb.setup(1, ctx_reg(k.abort_ctx, `BPD_CTX_CMD), 32'h2, 4'hF);
      cycles(1);
      apb_vif.drv_cb.penable <= 1'b1;
      cycles(1);
      o = (sb.occs[0].ctx == k.abort_ctx) ? sb.occs[0] : sb.occs[$];
      slot = o.slot;

      sb.check_owned_reads = 0;
      while (offset < ABORT_SLOT_CYCLES + 8 || !status_free || !busy_free) begin
        bit status_turn = (offset % 4) == 0;
        apb.setup(0, status_turn ? ctx_reg(k.abort_ctx, `BPD_CTX_STATUS) : `BPD_REG_BUSY, 32'h0,
                  4'h0);
        cycles(1);
        apb_vif.drv_cb.penable <= 1'b1;
        cycles(1);
        offset += 2;
        value = apb_vif.drv_cb.prdata;
        if (status_turn) begin
          status_free = !value[12];
          if (value[12]) status_last = offset;
        end else begin
          busy_free = !value[slot];
          if (value[slot]) busy_last = offset;
        end
        if (offset >= 4000) break;
      end
      apb.idle();
      apb.busy = 0;

      // The ledger takes the last read at this edge, still unchecked
      cycles(1);
      sb.check_owned_reads = 1;
      write_cycle = sb.last_write_cycle;
      note = sb.aborts[$];
      behind = note.behind;
      expect_that(sb.occs.size() == 2 && o.ctx == k.abort_ctx,
                  $sformatf("%s: two occasions and one of context %0d expected", k.name,
                            k.abort_ctx));
      expect_that(write_cycle - sb.occs[$].last_cycle == longint'(delay),
                  $sformatf("%s: CMD write %0d cycles after the last beat, meant %0d", k.name,
                            write_cycle - sb.occs[$].last_cycle, delay));
      expect_that(o.aborted && note.cycle == write_cycle,
                  $sformatf("%s +%0d: the abort found no occasion", k.name, delay));
      expect_that(status_free && busy_free,
                  $sformatf("%s +%0d: slot still owned %0d cycles after the abort", k.name, delay,
                            offset));
      drain();
      if (o.closed) record_at = int'(o.close_cycle - write_cycle);
    endtask

    task test_abort_release();
      release_case_t cases[$];
      bit [3:0] met_all = 0;
      int pick;
      sink.manual = 1;
      rec_vif.drv_cb.tready <= 1'b1;

      // The defect case, then the other context first, and 9, 10 and 11
      // jobs ahead so that the waiting job moves to core 1 and to half 1
      cases.push_back('{"report", 0, '{4, 2, 2}, 2, '{0, 2, 2}, 2, 3400, 5200, 25, 4'b0101, 1});
      cases.push_back('{"swapped", 2, '{0, 2, 2}, 0, '{4, 2, 2}, 0, 1200, 2600, 50, 4'b0101, 1});
      cases.push_back('{"nine", 0, '{5, 2, 2}, 2, '{0, 2, 2}, 2, 4100, 6050, 50, 4'b0110, 0});
      cases.push_back('{"ten", 0, '{6, 2, 2}, 2, '{0, 2, 2}, 2, 5050, 6350, 50, 4'b1010, 1});
      cases.push_back('{"eleven", 0, '{7, 2, 2}, 2, '{0, 2, 2}, 2, 5350, 7300, 50, 4'b1001, 0});

      // One configuration or a narrower sweep, to reproduce a point
      if ($value$plusargs("release_case=%d", pick)) begin
        release_case_t keep = cases[pick];
        cases = '{keep};
      end
      if ($value$plusargs("release_lo=%d", cases[0].lo)) cases[0].hi = cases[0].lo;
      void'($value$plusargs("release_hi=%d", cases[0].hi));
      void'($value$plusargs("release_step=%d", cases[0].step));

      foreach (cases[n]) begin
        release_case_t k = cases[n];
        int worst = -1, worst_delay = -1, over = 0, points = 0;
        bit [3:0] met = 0;
        bit met_both = 0;
        for (int delay = k.lo; delay <= k.hi; delay += k.step) begin
          int slot, status_last, busy_last, record_at, last;
          longint behind[2];
          string waits = "";
          release_point(k, delay, slot, status_last, busy_last, record_at, behind);

          // Halves take turns with every load, so the load count gives the half
          foreach (behind[c])
            if (behind[c] >= 0) begin
              waits = {waits, $sformatf(" core %0d half %0d", c, behind[c] % 2)};
              met[2*c+int'(behind[c]%2)] = 1;
            end
          if (behind[0] >= 0 && behind[1] >= 0) met_both = 1;

          last = (status_last > busy_last) ? status_last : busy_last;
          points++;
          if (last > ABORT_SLOT_CYCLES) over++;
          if (last > worst) begin
            worst = last;
            worst_delay = delay;
          end
          $display("abort_release: %s, write +%0d: ABORTED record +%0d, STATUS bit 12 set up to +%0d, BUSY bit %0d up to +%0d, waiting:%s",
                   k.name, delay, record_at, status_last, slot, busy_last,
                   (waits == "") ? " none" : waits);
        end
        met_all |= met;
        $display("abort_release: %s, worst %0d cycles from the CMD write to the free slot at write +%0d, %0d of %0d points above %0d",
                 k.name, worst, worst_delay, over, points, ABORT_SLOT_CYCLES);
        expect_that(over == 0,
                    $sformatf("%s: slot owned up to %0d cycles after the CMD write (write +%0d after the last beat), %0d of %0d points above %0d",
                              k.name, worst, worst_delay, over, points, ABORT_SLOT_CYCLES));
        if (cases.size() > 1) begin
          expect_that((met & k.aim) == k.aim,
                      $sformatf("%s: jobs waited in halves %b (bit 2 core + half), aimed at %b",
                                k.name, met, k.aim));
          expect_that(met_both || !k.aim_both,
                      $sformatf("%s: no abort met jobs waiting on both cores", k.name));
        end
      end
      if (cases.size() > 1)
        expect_that(met_all == 4'b1111, $sformatf("halves met %b, not all four", met_all));
      sink.manual = 0;
    endtask

    // Reset once the occasion is in the phase; the contexts come back
    // disabled, so each round configures them again
    task test_reset_phase();
      bpd_occ_item item;
      bpd_occ o;
      for (int phase = PH_IDLE; phase <= PH_QUEUE_FULL; phase++) begin
        int hits_before = sb.reset_hits[phase];
        phase_contexts();
        traffic_done = 0;
        case (phase)
          PH_IDLE: traffic_done = 1;
          PH_STREAMING: begin
            item = plain_occ(0);
            fork
              begin
                stream.send(item);
                traffic_done = 1;
              end
            join_none
            while (sb.current == null || sb.current.beats < 30) cycles(1);
          end
          PH_EXPANDING: begin
            send(plain_occ(4, 159));
            wait_phase(seen(), phase, "slot 159 expansion");
          end
          PH_WAITING: begin
            stream.send(plain_occ(1));
            send(plain_occ(0));
            wait_phase(seen(), phase, "occasion behind another context");
          end
          PH_DECODING: begin
            send(plain_occ(0));
            wait_phase(seen(), phase, "three jobs");
            cycles($urandom_range(0, 100));
          end
          PH_RETIRING: begin
            stream.send(plain_occ(1));
            send(plain_occ(3));
            wait_phase(seen(), phase, "jobless occasion behind decodes");
          end
          default: begin
            hold_records();
            stream.send(filler(4));
            send(plain_occ(3));
            while (!sb.recq_full) cycles(1);
            wait_phase(seen(), phase, "jobless occasion behind a full queue");
          end
        endcase
        traffic_done = 1;
        reset_pulse(3);
        cycles(4);
        release_records();
        expect_that(sb.reset_hits[phase] > hits_before,
                    $sformatf("reset did not meet an occasion in phase %s", phase_name(phase)));
      end
      phase_contexts();
      for (int ctx = 0; ctx < 6; ctx++) send(plain_occ(ctx));
      drain();
      expect_that(seen().status_seen == `BPD_ST_COMPLETE, "occasion after the resets");
    endtask

    // List sizes 1 to 8, each RNTI index, both set types with and without
    // the UE RNTI in the scrambling, every CORESET index mod 3, slots 0 and
    // 159
    task test_list_rnti();
      for (int lsize = 1; lsize <= 8; lsize++) begin
        bpd_ctx_cfg c = cfg_basic(16);
        bpd_occ_item item;
        int slotnum = (lsize % 2) ? 0 : 159;
        int placed;
        c.lsize = lsize;
        c.coreset = lsize % 3;
        c.ue_rnti = 16'(16'h2000 + 977 * lsize);
        c.rnti = '{16'h4601, 16'hFFFF, 16'h1234, 16'hABCD};
        c.rnti_en = 4'b1111;
        c.set_en = '{1, 1};
        c.set_ue = '{0, 1};
        c.set_scramble = '{lsize[0], lsize[1]};
        c.set_rntis = '{4'b1111, 4'b1111};
        c.m[0] = '{0, 0, 1, 0, 0};
        c.m[1] = '{0, 2, 0, 1, 0};
        configure(0, c);
        item = new_occ(0, slotnum, 0.5);
        item.place(sb.model.active[0], 0, c.rnti[(lsize - 1) % 4], 16, 1.0);
        placed = item.place_random(sb.model.active[0], 1, 16, 1.0);
        item.frame();
        send(item);
        drain();
        expect_that(seen().dets == 1 + placed,
                    $sformatf("list size %0d: %0d detections of %0d DCIs", lsize, seen().dets,
                              1 + placed));
      end
    endtask
  endclass

endpackage
