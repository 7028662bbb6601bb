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
      stream.idle();
      stream.send_range(item, k + 1, item.beats.size());
      cycles(1);
    endtask

    // Waits for configuration threads started beside the stream
    int side_threads;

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
      configure(0, c);

      // Every reason against every length class, back to back
      for (int reason = 1; reason <= 5; reason++)
        foreach (lengths[l]) begin
          int ctx = (reason == 1) ? 7 : 0;
          int middle;
          item = new_occ(ctx, (reason == 2) ? 160 + l : l);
          item.frame();
          if (lengths[l] < item.beats.size()) item.cut(lengths[l]);
          else item.stretch(lengths[l] - item.beats.size());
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
    task retarget_phase(bpd_occ_item items[$], bit retarget, output longint span);
      longint origin = sb.cycle;
      longint last_other = 0;
      int first_id = sb.next_id;
      bpd_ctx_cfg c = cfg_basic(8);
      fork
        foreach (items[n]) begin
          if (retarget && n > 0 && n % 50 == 0) begin
            side_threads++;
            fork
              begin
                c.nid = c.nid + 1;
                configure(0, c);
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
  endclass

endpackage
