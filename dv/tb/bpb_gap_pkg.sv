// Unfrozen known bits, abort deadlines at the ports and retargeting loss

`timescale 1ns / 1ps

package bpb_gap_pkg;
  import bpb_model_pkg::*;
  import bpb_tb_pkg::*;
  import bpb_ctrl_pkg::*;

  `include "bpb_defs.vh"

  // Last ABORTED record after the access cycle of the CMD write, and end of
  // the aborted context's decoder step after it
  localparam int ABORT_PORT_DEADLINE = 76;
  localparam int ABORT_STEP_DEADLINE = 12;

  class bpb_gap_env extends bpb_ctrl_env;
    // Abort figures per case
    string case_order[$];
    longint case_worst[string];
    longint case_best[string];
    longint case_sum[string];
    int case_count[string];
    longint step_worst[string];
    int step_count[string];
    int step_busy[string];

    function new(virtual bpb_llr_if llr_port, virtual bpb_rec_if rec_port,
                 virtual bpb_apb_if apb_port, virtual bpb_sys_if sys_port,
                 virtual bpb_probe_if probe_port);
      super.new(llr_port, rec_port, apb_port, sys_port, probe_port);
    endfunction

    virtual task run_test(string test);
      case (test)
        "known_unfrozen": test_known_unfrozen();
        "abort_ports": test_abort_ports();
        "retarget_loss": test_retarget_loss();
        default: super.run_test(test);
      endcase
    endtask

    // The same beats again under another tag
    static function bpb_job_item twin(bpb_job_item item, int tag);
      bpb_job_item copy;
      copy = new();
      copy.ctx = item.ctx;
      copy.tag = tag;
      copy.cell_id = item.cell_id;
      copy.lmax = item.lmax;
      copy.nu = item.nu;
      copy.sfn = item.sfn;
      copy.hrf = item.hrf;
      copy.payload = item.payload;
      copy.beats = item.beats;
      copy.origin = {item.origin, ", resent"};
      return copy;
    endfunction

    // Payload bits whose first scrambling bit depends on v
    static function bit scrambled_bit(int j, int lmax);
      if (j == `BPB_PAY_SFN_LO_FIRST + 1 || j == `BPB_PAY_SFN_LO_FIRST + 2 || j == `BPB_PAY_HRF)
        return 0;
      if (lmax == 64 && j >= `BPB_PAY_EXTRA_FIRST) return 0;
      return 1;
    endfunction

    // Known bits that disagree with the decoded payload

    // Each round sends one job whose payload differs from a known bit that is
    // checked after descrambling, because SFN bit 2 or 1 (or both) is unknown,
    // then the same beats under a commit where that bit agrees.
    task test_known_unfrozen();
      int rounds, rejected, picks[$];
      bit [31:0] value;
      if (!$value$plusargs("rounds=%d", rounds)) rounds = 24;
      picks.push_back(0);
      picks.push_back(`BPB_PAY_SFN_HI_FIRST);
      picks.push_back(`BPB_PAY_SCS);
      picks.push_back(`BPB_PAY_BARRED);
      picks.push_back(`BPB_PAY_SFN_LO_FIRST);
      picks.push_back(`BPB_PAY_SFN_LO_FIRST + 3);
      picks.push_back(`BPB_PAY_EXTRA_FIRST);
      picks.push_back(`BPB_PAY_SPARE);
      rejected = 0;
      for (int round = 0; round < rounds; round++) begin
        bpb_cfg_t cfg;
        bpb_job_item wrong, right;
        bit [31:0] pay, extra;
        int ctx, lmax, bit_index, nu, nus, nu_set, ending;
        string what;
        ctx = round % NUM_CTX;
        lmax = (round % 3 == 0) ? 4 : (round % 3 == 1) ? 8 : 64;

        // Checked position
        bit_index = picks[round%picks.size()];
        if (round >= picks.size() || !scrambled_bit(bit_index, lmax)) begin
          do bit_index = $urandom_range(31); while (!scrambled_bit(bit_index, lmax));
        end

        // One nu, or a search over two or three
        nus = (round % 4 < 2) ? 1 : 2 + round % 2;
        nu_set = 0;
        while ($countones(nu_set) < nus) nu_set |= 1 << $urandom_range(lmax == 4 ? 3 : 7);
        do nu = $urandom_range(7); while (!nu_set[nu]);
        cfg = make_cfg($urandom_range(1007), lmax, nu_set, $urandom_range(1, 8), 1,
                       1'(round % 4 == 3));

        // Known bits: the checked one, and on odd rounds others that agree,
        // SFN bits 2 and 1 left unknown (bit 2 known on every sixth round)
        pay = $urandom;
        extra = (round % 2 == 1) ? $urandom & $urandom : 32'h0;
        extra[`BPB_PAY_SFN_LO_FIRST+1] = (round % 6 == 5);
        extra[`BPB_PAY_SFN_LO_FIRST+2] = 1'b0;
        cfg.kmask = extra | (32'h1 << bit_index);
        cfg.kval = pay & cfg.kmask;
        cfg.kval[bit_index] = !pay[bit_index];
        what = $sformatf(
            "round %0d, known bit %0d contradicted (Lmax %0d, nu set %02h, %s)",
            round,
            bit_index,
            lmax,
            nu_set,
            cfg.search ? "exhaustive" : "stop at first"
        );

        apb.configure_commit(ctx, cfg);
        wrong = bpb_job_item::coded(ctx, next_tag(ctx), int'(cfg.cell_id), lmax, nu, pay, 8.0, 1.0);
        send(wrong);
        drain_and_check();
        ending = (nus == 1) ? END_CRC_FAIL : END_EXHAUSTED;
        expect_status(wrong, ending, what);
        expect_passes(wrong, nus, what);
        rejected++;

        // Control: the known value now agrees with the payload sent
        cfg.kval[bit_index] = pay[bit_index];
        apb.configure_commit(ctx, cfg);
        right = twin(wrong, next_tag(ctx));
        send(right);
        drain_and_check();
        expect_status(right, END_DECODED, {what, ", control with the bit agreeing"});
        if (right.job != null && right.job.ended && right.job.seen[`BPB_REC_PAYLOAD] != pay)
          sb.fail($sformatf(
                  "%s: control decoded %08h, sent %08h", what, right.job.seen[`BPB_REC_PAYLOAD], pay
                  ));
        if (sb.verbose) $display("%s: %s, control DECODED", what, status_name(ending));
      end

      // The two failing endings against their counters
      begin
        bit [31:0] crc_fail, exhausted;
        apb.read(`BPB_REG_CNT_CRCFAIL, crc_fail);
        apb.read(`BPB_REG_CNT_EXHAUST, exhausted);
        apb.read(`BPB_REG_CNT_DECODED, value);
        $display(
            "known bits contradicted after descrambling: %0d jobs, CNT_CRC_FAIL %0d, CNT_EXHAUST %0d, CNT_DECODED %0d",
            rejected, crc_fail, exhausted, value);
        if (crc_fail + exhausted != rejected)
          sb.fail($sformatf(
                  "%0d rejected jobs, counters show %0d CRC_FAIL and %0d EXHAUSTED",
                  rejected,
                  crc_fail,
                  exhausted
                  ));
        if (value != rounds)
          sb.fail($sformatf("%0d control jobs, CNT_DECODED reads %0d", rounds, value));
      end
    endtask

    // Abort deadline at the ports

    // Figures of the command at abort_log[index], under a case name. The
    // step bound applies when a pass of the aborted context was decoding.
    function void take_figure(string name, int index, bit decoding, bit must_abort,
                              longint step = 0);
      bpb_abort_cmd cmd;
      longint figure;
      if (index >= sb.model.abort_log.size()) begin
        sb.fail($sformatf("%s: the abort write was not seen", name));
        return;
      end
      cmd = sb.model.abort_log[index];
      if (!case_count.exists(name)) begin
        case_order.push_back(name);
        case_count[name] = 0;
        case_worst[name] = -1;
        case_best[name]  = 1000000;
        case_sum[name]   = 0;
        step_count[name] = 0;
        step_worst[name] = -1;
        step_busy[name]  = 0;
      end
      if (cmd.aborted == 0) begin
        if (must_abort)
          sb.fail($sformatf("%s: abort at cycle %0d ended no job ABORTED", name, cmd.write_cycle));
        return;
      end
      if (cmd.backpressured || !cmd.closed) begin
        sb.fail($sformatf(
                "%s: abort at cycle %0d not measured (m_axis_tready low or records missing)",
                name,
                cmd.write_cycle
                ));
        return;
      end
      figure = cmd.last_aborted_cycle - cmd.write_cycle;
      case_count[name]++;
      case_sum[name] += figure;
      if (figure > case_worst[name]) case_worst[name] = figure;
      if (figure < case_best[name]) case_best[name] = figure;
      if (sb.verbose)
        $display(
            "%s: abort at cycle %0d, %0d ABORTED, last %0d cycles after the write",
            name,
            cmd.write_cycle,
            cmd.aborted,
            figure
        );
      if (figure > longint'(ABORT_PORT_DEADLINE))
        sb.fail($sformatf(
                "%s: abort at cycle %0d, last ABORTED record %0d cycles after the write, above %0d",
                name,
                cmd.write_cycle,
                figure,
                ABORT_PORT_DEADLINE
                ));
      if (!decoding) return;
      step_count[name]++;
      if (cmd.busy_at_write) step_busy[name]++;
      if (step > step_worst[name]) step_worst[name] = step;
      if (step > longint'(ABORT_STEP_DEADLINE))
        sb.fail($sformatf(
                "%s: abort at cycle %0d, dec_busy still high %0d cycles after the write, above %0d",
                name,
                cmd.write_cycle,
                step,
                ABORT_STEP_DEADLINE
                ));
    endfunction

    function void report_cases();
      foreach (case_order[i]) begin
        string name;
        name = case_order[i];
        if (case_count[name] == 0) begin
          sb.fail($sformatf("%s: no abort deadline measured", name));
          continue;
        end
        $display("abort deadline, %s: %0d commands, %0d to %0d cycles, mean %0.1f (limit %0d)%s",
                 name, case_count[name], case_best[name], case_worst[name],
                 real'(case_sum[name]) / real'(case_count[name]), ABORT_PORT_DEADLINE,
                 step_count[name] == 0 ? "" : $sformatf
                 (", dec_busy high at %0d writes and low within %0d cycles (limit %0d)",
                  step_busy[name], step_worst[name], ABORT_STEP_DEADLINE));
      end
    endfunction

    task wait_load(bpb_job_item item);
      do
        @(probe_vif.mon_cb);
      while (!(probe_vif.mon_cb.load_start && probe_vif.mon_cb.load_ctx == 3'(item.ctx) &&
               probe_vif.mon_cb.load_tag == 9'(item.tag)));
    endtask

    task wait_busy(bit level);
      while (probe_vif.mon_cb.dec_busy != level) wait_cycles(1);
    endtask

    // Abort whose access phase is sampled `edges` edges from now, with the
    // index its command takes in the model's log. When dec_busy was high in
    // the access cycle, step is the number of cycles until it is first seen
    // low, and 0 otherwise.
    task abort_in(int ctx, int edges, output int index, output longint step);
      bpb_abort_cmd cmd;
      index = sb.model.abort_log.size();
      apb_write_in(ctx_reg(ctx, `BPB_CTX_CMD), 32'h4, edges);
      while (sb.model.abort_log.size() <= index) wait_cycles(1);
      cmd  = sb.model.abort_log[index];
      step = 0;
      if (!cmd.busy_at_write) return;
      step = 1000000;
      for (int i = 0; i < 400; i++) begin
        bpb_edge e;
        e = sb.model.now;
        if (e != null && e.cycle > cmd.write_cycle && !e.dec_busy) begin
          step = e.cycle - cmd.write_cycle;
          break;
        end
        wait_cycles(1);
      end
    endtask

    function bpb_job_item abort_job(int ctx, int cells[NUM_CTX], int nu_sets[NUM_CTX]);
      int nu;
      do nu = $urandom_range(7); while (!nu_sets[ctx][nu]);
      return bpb_job_item::coded(ctx, next_tag(ctx), cells[ctx], 8, nu, $urandom, 8.0, 1.5);
    endfunction

    // Context 2 is aborted. Context 7 runs eight exhaustive passes a job,
    // context 3 four, context 1 one.
    task test_abort_ports();
      int rounds, sweep, cells[NUM_CTX], nu_sets[NUM_CTX];
      if (!$value$plusargs("rounds=%d", rounds)) rounds = 8;
      if (!$value$plusargs("sweep=%d", sweep)) sweep = 12;
      llr.gap_pct = 0;
      sink.stall_pct = 0;
      apb.write(`BPB_REG_IRQ_ENABLE, 32'hF);
      for (int c = 0; c < NUM_CTX; c++) begin
        cells[c]   = $urandom_range(1007);
        nu_sets[c] = 1 << c % 8;
      end
      nu_sets[3] = 32'h0F;
      nu_sets[7] = 32'hFF;
      apb.configure_commit(1, make_cfg(cells[1], 8, nu_sets[1], 8));
      apb.configure_commit(2, make_cfg(cells[2], 8, nu_sets[2], 8));
      apb.configure_commit(3, make_cfg(cells[3], 8, nu_sets[3], 8, 1, 1'b1));
      apb.configure_commit(7, make_cfg(cells[7], 8, nu_sets[7], 8, 1, 1'b1));

      for (int round = 0; round < rounds; round++) begin
        // Another context's pass running, the aborted context's jobs waiting
        begin
          bpb_job_item running, waiting[2];
          int index;
          longint step;
          running = abort_job(7, cells, nu_sets);
          send(running);
          foreach (waiting[i]) begin
            waiting[i] = abort_job(2, cells, nu_sets);
            send(waiting[i]);
          end
          wait_busy(1);
          wait_cycles($urandom_range(0, 1500));
          abort_in(2, 2 + $urandom_range(3), index, step);
          drain_and_check();
          expect_status(running, END_DECODED, "job of another context");
          foreach (waiting[i]) expect_status(waiting[i], END_ABORTED, "waiting job");
          take_figure("another context decoding, jobs waiting", index, 0, 1);
        end

        // Job streaming in, with another context decoding on odd rounds
        begin
          bpb_job_item running, item, after;
          int index, beat, gaps[$];
          running = null;
          if (round % 2 == 1) begin
            running = abort_job(7, cells, nu_sets);
            send(running);
          end
          item = abort_job(2, cells, nu_sets);
          beat = $urandom_range(BEATS - 1);
          random_gaps(20, 3, gaps);
          index = sb.model.abort_log.size();
          command_on_beat(item, gaps, beat, 3'b100);
          after = abort_job(2, cells, nu_sets);
          send(after);
          drain_and_check();
          expect_status(item, END_ABORTED, $sformatf("job aborted on beat %0d", beat));
          expect_status(after, END_DECODED, "job after the abort");
          take_figure("job streaming in", index, 0, 1);
        end

        // Pass being loaded, behind another context's pass on odd rounds
        begin
          bpb_job_item ahead, item;
          int index, offset;
          longint step;
          ahead = null;
          if (round % 2 == 1) begin
            ahead = abort_job(1, cells, nu_sets);
            send(ahead);
          end
          item   = abort_job(2, cells, nu_sets);
          offset = $urandom_range(0, 60);
          fork
            send(item);
            begin
              wait_load(item);
              abort_in(2, 2 + offset, index, step);
            end
          join
          drain_and_check();
          expect_status(item, END_ABORTED, $sformatf("pass aborted %0d cycles into its load", offset
                        ));
          take_figure("pass being loaded", index, 0, 1);
        end

        // Pass being decoded: one pass, or the passes of an exhaustive
        // search, with another context's job queued behind on odd rounds
        for (int multi = 0; multi < 2; multi++) begin
          bpb_job_item item, behind;
          int ctx, index;
          longint step;
          ctx = (multi != 0) ? 3 : 2;
          item = abort_job(ctx, cells, nu_sets);
          behind = null;
          if (round % 2 == 1) behind = abort_job(1, cells, nu_sets);
          fork
            begin
              send(item);
              if (behind != null) send(behind);
            end
            begin
              wait_load(item);
              wait_busy(1);
            end
          join
          wait_cycles($urandom_range(1, (multi != 0) ? 1400 : 250));
          abort_in(ctx, 2, index, step);
          drain_and_check();
          expect_status(
              item, END_ABORTED,
              (multi != 0) ? "search aborted while decoding" : "pass aborted while decoding");
          if (behind != null) expect_status(behind, END_DECODED, "job queued behind");
          take_figure("pass being decoded", index, 1, 1, step);
        end

        // Records waiting in the record queue, one of the aborted context and
        // one of another, while a pass of the aborted context decodes.
        // m_axis_tready rises in the access cycle of the write.
        begin
          bpb_job_item queued[2], waiting[2];
          int index;
          longint step;
          sink.manual = 1;
          rec_vif.drv_cb.tready <= 1'b0;
          queued[0] = abort_job(2, cells, nu_sets);
          queued[1] = abort_job(1, cells, nu_sets);
          foreach (queued[i]) send(queued[i]);
          for (int i = 0; i < 2; i++) begin
            wait_busy(1);
            wait_busy(0);
          end
          wait_cycles(40);
          foreach (waiting[i]) begin
            waiting[i] = abort_job(2, cells, nu_sets);
            send(waiting[i]);
          end
          wait_busy(1);
          wait_cycles($urandom_range(0, 300));
          if (!rec_vif.drv_cb.tvalid) sb.fail("no record waiting at the output before the abort");
          fork
            abort_in(2, 3, index, step);
            begin
              repeat (2) @(rec_vif.drv_cb);
              rec_vif.drv_cb.tready <= 1'b1;
            end
          join
          drain_and_check();
          sink.manual = 0;
          foreach (queued[i]) expect_status(queued[i], END_DECODED, "record in the record queue");
          foreach (waiting[i]) expect_status(waiting[i], END_ABORTED, "job behind the queue");
          take_figure("records in the record queue", index, 1, 1, step);
        end
      end

      // Pass being checked: aborts swept over the cycles after dec_busy falls.
      // Once an abort finds the record sent, a later one must too.
      begin
        string outcomes;
        bit normal_seen;
        outcomes = "";
        normal_seen = 0;
        for (int offset = 0; offset < sweep; offset++) begin
          bpb_job_item item;
          int index;
          longint step;
          longint fall_cycle, write_cycle;
          bit aborted;
          item = abort_job(2, cells, nu_sets);
          fork
            send(item);
            begin
              wait_load(item);
              wait_busy(1);
            end
          join
          wait_busy(0);
          fall_cycle = sb.cycle;
          abort_in(2, 2 + offset, index, step);
          drain_and_check();
          take_figure("pass being checked", index, 0, 0);
          if (item.job == null || !item.job.ended) continue;
          write_cycle = sb.model.abort_log[index].write_cycle;
          aborted = int'(item.job.seen[`BPB_REC_STATUS]) == END_ABORTED;
          outcomes = {
            outcomes,
            aborted ? $sformatf(
                " %0d:A", write_cycle - fall_cycle
            ) : $sformatf(
                " %0d:D(record %0d)", write_cycle - fall_cycle, item.job.record_cycle - write_cycle
            )
          };
          if (aborted && normal_seen)
            sb.fail($sformatf(
                    "abort %0d cycles after dec_busy fell ended the job, an earlier one did not",
                    write_cycle - fall_cycle
                    ));
          // A normal record must have entered the record queue by the
          // access cycle, so with nothing ahead of it it leaves by the next
          if (!aborted && item.job.record_cycle > write_cycle + 1)
            sb.fail($sformatf(
                    "abort %0d cycles after dec_busy fell: DECODED record left %0d cycles after the write",
                    write_cycle - fall_cycle,
                    item.job.record_cycle - write_cycle
                    ));
          if (!aborted) normal_seen = 1;
        end
        $display(
            "pass being checked, cycles from dec_busy low to the write, A ABORTED, D DECODED with its record relative to the write:%s",
            outcomes);
      end
      report_cases();
    endtask

    // Retargeting against the other contexts' throughput

    // The same jobs run three times with a reset between: with no command for
    // context 0, with a retarget of context 0 every 50 jobs, and with a flush
    // of context 0 at the same points. A flush empties the store like a
    // retarget, so the third run isolates what the commit itself costs.
    task test_retarget_loss();
      int jobs, ctxs[$], period[NUM_CTX], tag0[NUM_CTX], sfn0[NUM_CTX], cells0[$];
      bit [31:0] mib[NUM_CTX];
      bpb_cfg_t cfgs[NUM_CTX];
      bpb_job_item others[$];
      longint cycles[3];
      int counts[3], passes0[3];
      string names[3] = '{"no command", "retargets", "flushes"};
      real loss, loss_flush;
      if (!$value$plusargs("jobs=%d", jobs)) jobs = 10000;
      if (!$value$plusargs("max_cycles=%d", max_cycles))
        max_cycles = longint'(jobs) * 3 * 6000 + 1000000;
      llr.gap_pct = 0;
      sink.stall_pct = 0;

      // Context 0 combines over four periods with unknown SFN. Contexts 1 and
      // 2 run one hypothesis, 3 and 4 search nu, 5 to 7 combine.
      for (int c = 0; c < NUM_CTX; c++) begin
        int lmax;
        lmax = random_lmax();
        mib[c] = $urandom;
        sfn0[c] = $urandom_range(1023) & ~1;
        tag0[c] = $urandom_range(511);
        period[c] = 0;
        case (c)
          0: cfgs[c] = make_cfg($urandom_range(1007), lmax, 1 << 1, 8, 4);
          1, 2: cfgs[c] = make_cfg($urandom_range(1007), lmax, 1 << (c % 4), $urandom_range(4, 8));
          3: cfgs[c] = make_cfg($urandom_range(1007), lmax, 32'h07, 8);
          4: cfgs[c] = make_cfg($urandom_range(1007), lmax, 32'h0A, 8, 1, 1'b1);
          5: begin
            // Every SFN bit known, so one hypothesis a job
            cfgs[c] = make_cfg($urandom_range(1007), lmax, 1 << 2, 8, 4);
            cfgs[c].kmask = put_sfn('0, 10'h3FF);
            cfgs[c].kval = put_sfn('0, 10'(sfn0[c]));
          end
          6: cfgs[c] = make_cfg($urandom_range(1007), lmax, 1 << 3, 8, 2);
          default: cfgs[c] = make_cfg($urandom_range(1007), lmax, 1 << 0, 8, 3);
        endcase
      end

      // Jobs of contexts 1 to 7, shared by the runs
      for (int j = 0; j < jobs; j++) begin
        int c, nu;
        c = $urandom_range(NUM_CTX - 1);
        ctxs.push_back(c);
        if (c == 0) begin
          others.push_back(null);
          continue;
        end
        do nu = $urandom_range(lmax_value(cfgs[c].lmax) == 4 ? 3 : 7); while (!cfgs[c].nu[nu]);
        others.push_back(bpb_job_item::coded(
                         c,
                         (tag0[c] + period[c]) % 512,
                         int'(cfgs[c].cell_id),
                         lmax_value(
                             cfgs[c].lmax
                         ),
                         nu,
                         put_sfn(
                             mib[c], 10'(sfn0[c] + 2 * period[c])
                         ),
                         8.0,
                         1.0 * $urandom_range(
                             1, 2)
                         ));
        period[c]++;
      end
      for (int r = 0; r <= jobs / 50; r++) cells0.push_back($urandom_range(1007));

      for (int run = 0; run < 3; run++) begin
        bpb_job_item sent[$];
        longint first_cycle, last_other;
        int cell0, pending, commands, lost, period0;
        if (run > 0) reset_dut();
        for (int c = 0; c < NUM_CTX; c++) apb.configure_commit(c, cfgs[c]);
        cell0 = int'(cfgs[0].cell_id);
        commands = 0;
        pending = 0;
        period0 = 0;
        for (int j = 0; j < jobs; j++) begin
          bpb_job_item item;
          if (run > 0 && j > 0 && j % 50 == 0) pending = 1;

          // The command is written while a job of another context streams,
          // so the next job of context 0 already sees it
          if (pending != 0 && ctxs[j] != 0) begin
            bpb_cfg_t cfg;
            pending = 0;
            retarget_busy++;
            if (run == 1) begin
              cfg = cfgs[0];
              cfg.cell_id = 10'(cells0[commands]);
              cell0 = cells0[commands];
              fork
                begin
                  apb.write(ctx_reg(0, `BPB_CTX_CFG), cfg_word(cfg));
                  apb.commit(0);
                  retarget_busy--;
                end
              join_none
            end else begin
              fork
                begin
                  apb.flush(0);
                  retarget_busy--;
                end
              join_none
            end
            commands++;
          end
          if (ctxs[j] == 0) begin
            item = bpb_job_item::coded(
                0,
                (tag0[0] + period0) % 512,
                cell0,
                lmax_value(
                    cfgs[0].lmax
                ),
                1,
                put_sfn(
                    mib[0], 10'(sfn0[0] + 2 * period0)
                ),
                8.0,
                1.5
            );
            period0++;
          end else begin
            item = others[j];
          end
          sent.push_back(item);
          send(item);
        end
        while (retarget_busy > 0) wait_cycles(1);
        drain_and_check();

        // Other contexts' jobs from the first beat to their last record
        first_cycle = sent[0].job.accept_cycle;
        last_other = 0;
        lost = 0;
        counts[run] = 0;
        passes0[run] = 0;
        foreach (sent[j]) begin
          bpb_model_job job;
          job = sent[j].job;
          if (job == null || !job.ended || int'(job.seen[`BPB_REC_STATUS]) != END_DECODED) begin
            lost++;
            continue;
          end
          if (sent[j].ctx == 0) begin
            passes0[run] += int'(job.seen[`BPB_REC_PASSES_RUN]);
            continue;
          end
          if (job.record_cycle > last_other) last_other = job.record_cycle;
          counts[run]++;
        end
        cycles[run] = last_other - first_cycle + 1;
        $display(
            "retarget loss run %0d (%s): %0d jobs, %0d commands, other contexts %0d jobs in %0d cycles (%0.4f jobs per 1000 cycles), context 0 ran %0d passes, %0d not decoded",
            run, names[run], jobs, commands, counts[run], cycles[run],
            1000.0 * real'(counts[run]) / real'(cycles[run]), passes0[run], lost);
        if (lost != 0) sb.fail($sformatf("run %0d: %0d jobs did not end DECODED", run, lost));
      end

      // Loss as the drop of the other contexts' jobs per cycle
      loss = 1.0 - (real'(counts[1]) / real'(cycles[1])) / (real'(counts[0]) / real'(cycles[0]));
      loss_flush = 1.0 - (real'(counts[1]) / real'(cycles[1])) /
          (real'(counts[2]) / real'(cycles[2]));
      $display(
          "retarget loss of the other contexts over %0d jobs: %0.3f %% against no command, %0.3f %% against flushes at the same points (limit %0.1f %%)",
          jobs, 100.0 * loss, 100.0 * loss_flush, 100.0 * RETARGET_LOSS_MAX);
      if (loss > RETARGET_LOSS_MAX)
        sb.fail($sformatf("retargeting costs the other contexts %0.3f %%", 100.0 * loss));
      if (loss_flush > RETARGET_LOSS_MAX)
        sb.fail($sformatf(
                "retargets cost the other contexts %0.3f %% more than flushes", 100.0 * loss_flush
                ));
      if (passes0[0] <= jobs / NUM_CTX)
        sb.fail("context 0 combined too little to populate its store");
    endtask
  endclass

endpackage
