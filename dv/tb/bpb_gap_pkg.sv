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

  // Traffic shape of abort_load, times from the aborted job's first beat
  class bpb_load_shape;
    string name;
    bpb_cfg_t cfg;
    int stall_pct;
    int other_gap;
    bit other_first;
    bpb_job_item earlier;
    bpb_job_item job;
    bpb_job_item other;

    // Queue shape: jobs released before the aborted job's passes, jobs
    // accepted while it decodes, and the abort of their context
    bpb_job_item ahead[$];
    bpb_job_item behind[$];
    int second_ctx;
    longint second_gap;

    // BUSY slot bit of the aborted job, or -1 to judge by the slot count
    int slot;

    // Queue shape: best write, its records of context 6 after the first
    // write, replays that reached the bound, and the figure per second gap
    longint best_at;
    longint best_first;
    longint best_last;
    int replays;
    int reached;
    longint gap_release[longint];

    // Probe schedule of the run without an abort
    longint loads[$];
    longint rises[$];
    longint falls[$];
    int decoding[$];
    longint record_at;

    longint points[$];

    int runs;
    int aborted;
    int unreached;
    int meetings;
    int in_other_decode;
    int deadline_runs;
    longint worst_record;
    longint worst_record_at;
    longint worst_held;
    longint worst_held_low;
    longint worst_held_at;
    longint worst_release;
    longint worst_release_low;
    longint worst_release_at;
    longint worst_step;

    // Release figure of every write, cycles from record and tlast
    longint point_at[$];
    longint point_release[$];
    longint point_ref[$];

    function new(string shape_name, bpb_cfg_t shape_cfg);
      name = shape_name;
      cfg = shape_cfg;
      other_gap = -1;
      slot = -1;
      best_at = -1;
      worst_record = -1;
      worst_held = -1;
      worst_release = -1000000;
      worst_step = -1;
    endfunction

    function void add_around(longint at, int reach);
      for (longint t = at - longint'(reach); t <= at + longint'(reach); t++) add(t);
    endfunction

    function void add_spread(longint from, longint to, int count);
      for (int i = 0; i < count; i++) add(from + (to - from) * (2 * i + 1) / (2 * count));
    endfunction

    function void add(longint at);
      foreach (points[i]) if (points[i] == at) return;
      points.push_back(at);
    endfunction

    // Decode interval of the aborted context's n-th pass
    function int pass_interval(int n);
      int seen;
      seen = 0;
      foreach (decoding[i]) begin
        if (decoding[i] != job.ctx) continue;
        if (seen == n) return i;
        seen++;
      end
      return -1;
    endfunction

    function int passes();
      int count;
      count = 0;
      foreach (decoding[i]) if (decoding[i] == job.ctx) count++;
      return count;
    endfunction
  endclass

  // BUSY reads after an abort against the aborted job's record and tlast.
  // The slot is released in the cycle of the last read set up while it was
  // owned, or in one of the cycles up to the first read after it showing it free.
  class bpb_release_view;
    longint ref_cycle;
    longint last_owned;
    longint first_free;
    bit aimed;
    bit aimed_owned;

    function new();
      ref_cycle  = -1;
      last_owned = -1;
      first_free = -1;
    endfunction

    function longint low();
      return last_owned - ref_cycle;
    endfunction

    function longint high();
      return first_free - 1 - ref_cycle;
    endfunction
  endclass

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
        "abort_load": test_abort_load();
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

    // Aborts that meet a pass load

    // Probe events of the current run
    longint probe_loads[$];
    int probe_load_ctxs[$];
    longint probe_rises[$];
    longint probe_falls[$];
    bpb_decoder rank_decoder;

    task watch_probes();
      bit busy, busy_last, start;
      int ctx;
      busy_last = 0;
      forever begin
        @(probe_vif.mon_cb);
        start = probe_vif.mon_cb.load_start;
        ctx   = int'(probe_vif.mon_cb.load_ctx);
        busy  = probe_vif.mon_cb.dec_busy;
        // The monitor counts this edge in the same time step, so its count is
        // read 1 ns later.
        #1;
        if (start) begin
          probe_loads.push_back(sb.cycle);
          probe_load_ctxs.push_back(ctx);
        end
        if (busy && !busy_last) probe_rises.push_back(sb.cycle);
        if (!busy && busy_last) probe_falls.push_back(sb.cycle);
        busy_last = busy;
      end
    endtask

    // Context decoding at an edge, or -1. Each rise of dec_busy belongs to
    // the oldest load not yet decoded.
    function int decoding_at(longint cycle);
      for (int i = probe_rises.size() - 1; i >= 0; i--) begin
        if (probe_rises[i] > cycle) continue;
        if (i < probe_falls.size() && probe_falls[i] <= cycle) return -1;
        return i < probe_load_ctxs.size() ? probe_load_ctxs[i] : -1;
      end
      return -1;
    endfunction

    function bit load_seen(int ctx, longint cycle);
      foreach (probe_loads[i]) if (probe_loads[i] == cycle && probe_load_ctxs[i] == ctx) return 1;
      return 0;
    endfunction

    // Model rank of the first path passing its CRC
    function int crc_rank(bpb_job_item item, bpb_cfg_t cfg, int nu);
      bpb_model_job job;
      if (rank_decoder == null) rank_decoder = new();
      job = new();
      job.cfg = cfg;
      for (int b = 0; b < BEATS; b++) job.beats[b] = item.beats[b];
      rank_decoder.load_soft(job);
      rank_decoder.current_period(int'(cfg.cell_id), nu);
      for (int j = 0; j < N; j++) rank_decoder.scl.chan[j] = rank_decoder.cur[j];
      bpb_decoder::frozen_known(job, int'(cfg.cell_id), 0, 0, rank_decoder.scl.frz_known,
                                rank_decoder.scl.frz_value);
      rank_decoder.scl.list_size = int'(cfg.lsize);
      rank_decoder.scl.decode();
      for (int r = 0; r < rank_decoder.scl.rank_count; r++) begin
        bit [55:0] c;
        c = bpb_code::from_decoder_order(rank_decoder.scl.rank_bits[r]);
        if (bpb_code::crc24c(c[31:0]) == c[55:32]) return r;
      end
      return -1;
    endfunction

    // The load that meets the write is the job's third, and it starts once
    // the first pass has checked its paths in rank order. The job is drawn
    // until the model puts the first path passing its CRC third.
    function bpb_job_item meeting_job(bpb_cfg_t cfg);
      for (int draw = 0; draw < 4000; draw++) begin
        bpb_job_item item;
        item = bpb_job_item::coded(1, 60, int'(cfg.cell_id), 8, 0, $urandom, 8.0, 21.0);
        if (crc_rank(item, cfg, 0) == 2) begin
          item.origin = {item.origin, $sformatf(", draw %0d", draw)};
          return item;
        end
      end
      sb.fail("no job found whose first pass passes its CRC on the third path");
      return bpb_job_item::coded(1, 60, int'(cfg.cell_id), 8, 0, $urandom, 8.0, 21.0);
    endfunction

    // Latest record or tlast of the aborted jobs
    function longint release_reference(bpb_load_shape s, int index);
      bpb_job_item items[3];
      longint latest;
      int id;
      id = sb.model.abort_log[index].id;
      items[0] = s.earlier;
      items[1] = s.job;
      items[2] = s.other;
      latest = -1;
      foreach (items[i]) begin
        bpb_model_job job;
        if (items[i] == null || items[i].job == null || items[i].job.abort_id != id) continue;
        job = items[i].job;
        if (!job.ended || !job.tlast_seen) return -1;
        if (job.record_cycle > latest) latest = job.record_cycle;
        if (job.tlast_cycle > latest) latest = job.tlast_cycle;
      end
      return latest;
    endfunction

    // Context's slot still shown owned
    function bit shows_owned(bit [31:0] value, int ctx, longint cycle);
      int others;
      if (value[ctx]) return 1;
      others = 0;
      foreach (sb.model.owners[i])
      if (sb.model.owners[i].ctx != ctx && sb.model.slot_state(sb.model.owners[i], cycle) != 0)
        others++;
      return $countones(value[11:8]) > others;
    endfunction

    // APB write of CMD with ABORT set, driven from an edge so that its access
    // phase is sampled two edges later
    task abort_write(int ctx);
      apb_vif.drv_cb.psel <= 1'b1;
      apb_vif.drv_cb.penable <= 1'b0;
      apb_vif.drv_cb.pwrite <= 1'b1;
      apb_vif.drv_cb.paddr <= ctx_reg(ctx, `BPB_CTX_CMD);
      apb_vif.drv_cb.pwdata <= 32'h4;
      apb_vif.drv_cb.pstrb <= 4'hF;
      apb_vif.drv_cb.pprot <= 3'b000;
      @(apb_vif.drv_cb);
      apb_vif.drv_cb.penable <= 1'b1;
      @(apb_vif.drv_cb);
    endtask

    // ABORT of the shape's context `edges` edges from now, and of its second
    // context second_gap cycles later when that is set, then BUSY polled back
    // to back. Once the aborted records and tlasts are out, one idle cycle
    // may be put in so that a read is set up exactly `aim` cycles after them,
    // because reads two cycles apart could otherwise straddle the bound.
    task abort_and_poll(bpb_load_shape s, int index, longint edges, longint aim,
                        bpb_release_view v);
      longint rel, write_at, setups[$];
      bit [31:0] values[$];
      bit second;
      int ctx;
      ctx = s.job.ctx;
      if (apb.busy || edges < 2) $fatal(1, "ABORT write %0d edges ahead cannot be placed", edges);
      if (s.second_gap > 0 && s.second_gap < 3)
        $fatal(1, "second ABORT write %0d cycles after the first cannot be placed", s.second_gap);
      apb.busy = 1;
      repeat (edges - 2) @(apb_vif.drv_cb);
      abort_write(ctx);
      sb.busy_setup.delete();
      sb.busy_value.delete();
      sb.log_busy = 1;

      // Edges counted from the access cycle of the first write
      rel = 0;
      write_at = -1;
      second = s.second_gap > 0;
      while (rel < 4000) begin
        bit [31:0] value;
        longint setup, latest;
        bit owned;

        // Second write, whose setup phase a read must not take
        if (second && s.second_gap - rel - 2 < 2) begin
          if (s.second_gap - rel - 2 == 1) begin
            apb.idle();
            @(apb_vif.drv_cb);
            rel++;
          end
          abort_write(s.second_ctx);
          rel += 2;
          second = 0;
          continue;
        end

        if (v.ref_cycle >= 0 && write_at >= 0) begin
          longint target;
          target = v.ref_cycle + aim - write_at;
          if (target > rel + 1 && (target - rel - 1) % 2 == 1) begin
            apb.idle();
            @(apb_vif.drv_cb);
            rel++;
            continue;
          end
        end

        apb_vif.drv_cb.psel <= 1'b1;
        apb_vif.drv_cb.penable <= 1'b0;
        apb_vif.drv_cb.pwrite <= 1'b0;
        apb_vif.drv_cb.paddr <= `BPB_REG_BUSY;
        apb_vif.drv_cb.pwdata <= '0;
        apb_vif.drv_cb.pstrb <= '0;
        @(apb_vif.drv_cb);
        apb_vif.drv_cb.penable <= 1'b1;
        @(apb_vif.drv_cb);
        rel += 2;
        value = apb_vif.drv_cb.prdata;
        if (write_at < 0 && sb.model.abort_log.size() > index)
          write_at = sb.model.abort_log[index].write_cycle;
        if (write_at < 0) begin
          sb.fail($sformatf("%s: ABORT write not seen two cycles after its access", s.name));
          break;
        end
        setup = write_at + rel - 1;
        setups.push_back(setup);
        values.push_back(value);
        if (sb.model.abort_log[index].size == 0) break;

        owned = s.slot >= 0 ? value[8+s.slot] : shows_owned(value, ctx, setup);
        if (owned) begin
          v.last_owned = setup;
          v.first_free = -1;
        end else if (v.first_free < 0) begin
          v.first_free = setup;
        end
        if (v.ref_cycle >= 0 && setup == v.ref_cycle + aim) begin
          v.aimed = 1;
          v.aimed_owned = owned;
        end
        if (v.ref_cycle < 0) begin
          latest = release_reference(s, index);
          if (latest >= 0) v.ref_cycle = latest;
        end
        if (v.ref_cycle >= 0 && !second && !owned && setup >= v.ref_cycle + aim) break;
      end
      apb.idle();

      // The reads as the monitor saw them, one edge later
      @(apb_vif.drv_cb);
      sb.log_busy = 0;
      apb.busy = 0;
      if (sb.busy_setup.size() != setups.size()) begin
        sb.fail($sformatf("%s: %0d BUSY reads placed, %0d seen", s.name, setups.size(),
                          sb.busy_setup.size()));
        return;
      end
      foreach (setups[i])
      if (sb.busy_setup[i] != setups[i] || sb.busy_value[i] != values[i]) begin
        sb.fail($sformatf(
                "%s: BUSY read counted as set up in cycle %0d was set up in cycle %0d",
                s.name,
                setups[i],
                sb.busy_setup[i]
                ));
        return;
      end
    endtask

    // One run from reset, with the write `at` cycles after the first beat,
    // or a schedule run without a write when `at` is negative
    task load_run(bpb_load_shape s, longint at);
      bpb_job_item first, second;
      bpb_release_view v;
      longint start;
      int ctx, index;
      ctx = s.job.ctx;
      v = new();
      reset_dut();
      sink.stall_pct = s.stall_pct;
      apb.write(ctx_reg(ctx, `BPB_CTX_NU), {24'b0, s.cfg.nu});
      apb.write(ctx_reg(ctx, `BPB_CTX_CFG), cfg_word(s.cfg));
      apb.commit(ctx);
      if (s.earlier != null) begin
        send_all(s.earlier);
        drain_and_check();
      end

      first = s.other_first ? s.other : s.job;
      second = s.other_first ? s.job : s.other;
      start = longint'(s.other_first ? BEATS + s.other_gap : 1) + at;
      index = sb.model.abort_log.size();
      probe_loads.delete();
      probe_load_ctxs.delete();
      probe_rises.delete();
      probe_falls.delete();
      fork
        begin
          send_all(first);
          if (second != null) begin
            repeat (s.other_gap - 1) @(llr_vif.drv_cb);
            send_all(second);
          end
        end
        if (at >= 0) abort_and_poll(s, index, start, bpb_model::RELEASE_LAG + 1, v);
      join
      drain_and_check();

      if (first.job.tlast_cycle - first.job.accept_cycle != longint'(BEATS - 1) ||
          (second != null && second.job.accept_cycle - first.job.tlast_cycle != longint'(s.other_gap)))
        sb.fail($sformatf("%s: jobs not sent back to back as planned", s.name));
      if (s.other != null) expect_status(s.other, END_DECODED, $sformatf("%s, other job", s.name));
      if (at < 0) take_schedule(s);
      else judge(s, at, index, v);
    endtask

    function void take_schedule(bpb_load_shape s);
      longint first_beat;
      first_beat = s.job.job.accept_cycle;
      s.loads.delete();
      s.rises.delete();
      s.falls.delete();
      s.decoding.delete();
      if (probe_loads.size() != probe_rises.size() || probe_falls.size() != probe_rises.size()) begin
        sb.fail($sformatf(
                "%s: %0d loads for %0d decodes without an abort",
                s.name,
                probe_loads.size(),
                probe_rises.size()
                ));
        return;
      end
      foreach (probe_rises[i]) begin
        if (probe_loads[i] >= probe_rises[i])
          sb.fail($sformatf("%s: load %0d started after its decode", s.name, i));
        s.loads.push_back(probe_loads[i] - first_beat);
        s.rises.push_back(probe_rises[i] - first_beat);
        s.falls.push_back(probe_falls[i] - first_beat);
        s.decoding.push_back(probe_load_ctxs[i]);
      end
      s.record_at = s.job.job.record_cycle - first_beat;
      if (s.passes() == 0) sb.fail($sformatf("%s: no pass of context %0d decoded", s.name, s.job.ctx));
      if (sb.verbose)
        foreach (s.rises[i])
        $display("%s: load of context %0d at %0d, decode %0d to %0d, record at %0d", s.name,
                 s.decoding[i], s.loads[i], s.rises[i], s.falls[i], s.record_at);
    endfunction

    // Last ABORTED record of a command against the port deadline, and the
    // aborted context's decoder step when one of its passes was decoding
    function void check_deadline(bpb_load_shape s, string where, bpb_abort_cmd cmd, bit decoding);
      longint record_at, step_end;
      if (cmd.aborted == 0 || s.stall_pct != 0) return;
      record_at = cmd.last_aborted_cycle - cmd.write_cycle;
      if (record_at > longint'(ABORT_PORT_DEADLINE))
        sb.fail($sformatf(
                "%s: last ABORTED record of context %0d %0d cycles after the write, above %0d",
                where,
                cmd.ctx,
                record_at,
                ABORT_PORT_DEADLINE
                ));
      step_end = cmd.write_cycle;
      if (decoding) begin
        step_end = -1;
        foreach (probe_falls[i])
        if (step_end < 0 && probe_falls[i] > cmd.write_cycle) step_end = probe_falls[i];
        if (step_end < 0) step_end = cmd.write_cycle + 1000000;
        if (step_end - cmd.write_cycle > s.worst_step) s.worst_step = step_end - cmd.write_cycle;
        if (step_end - cmd.write_cycle > longint'(ABORT_STEP_DEADLINE))
          sb.fail($sformatf(
                  "%s: dec_busy still high %0d cycles after the write, above %0d",
                  where,
                  step_end - cmd.write_cycle,
                  ABORT_STEP_DEADLINE
                  ));
      end
      if (cmd.last_aborted_cycle - step_end > longint'(ABORT_DEADLINE))
        sb.fail($sformatf(
                "%s: last ABORTED record %0d cycles after the decoder step, above %0d",
                where,
                cmd.last_aborted_cycle - step_end,
                ABORT_DEADLINE
                ));
    endfunction

    // Release bound at the ports. The slot is owned in its release cycle and
    // free from the next, so a read set up RELEASE_LAG cycles after the record
    // and tlast may show it owned and a read set up one cycle later must not.
    function void judge_release(bpb_load_shape s, string where, longint at, longint write_at,
                                bpb_release_view v);
      longint lag;
      lag = bpb_model::RELEASE_LAG;
      if (v.ref_cycle < 0 || v.first_free < 0) begin
        sb.fail($sformatf("%s: slot not seen free (record and tlast at cycle %0d)", where,
                          v.ref_cycle));
        return;
      end
      s.point_at.push_back(at);
      s.point_release.push_back(v.high());
      s.point_ref.push_back(v.ref_cycle - write_at);
      if (v.first_free - 1 - write_at > s.worst_held) begin
        s.worst_held = v.first_free - 1 - write_at;
        s.worst_held_low = v.last_owned - write_at;
        s.worst_held_at = at;
      end
      if (v.high() > s.worst_release) begin
        s.worst_release = v.high();
        s.worst_release_low = v.low();
        s.worst_release_at = at;
      end
      if (v.last_owned > v.ref_cycle + lag)
        sb.fail($sformatf(
                "%s: slot of context %0d owned at a read set up %0d cycles after its record and tlast (limit %0d)",
                where,
                s.job.ctx,
                v.low(),
                lag
                ));
      else if (v.first_free > v.ref_cycle + lag + 1)
        sb.fail($sformatf(
                "%s: no read set up %0d cycles after the record and tlast, release bound not decided",
                where,
                lag + 1
                ));
    endfunction

    function void judge(bpb_load_shape s, longint at, int index, bpb_release_view v);
      bpb_abort_cmd cmd;
      longint write_at;
      int ctx, decoding, last;
      string where;
      ctx = s.job.ctx;
      where = $sformatf("%s, write %0d cycles after the first beat", s.name, at);
      if (index >= sb.model.abort_log.size()) begin
        sb.fail($sformatf("%s: the write was not seen", where));
        return;
      end
      cmd = sb.model.abort_log[index];
      write_at = cmd.write_cycle;
      if (write_at - s.job.job.accept_cycle != at)
        sb.fail($sformatf(
                "%s: the write landed %0d cycles after the first beat",
                where,
                write_at - s.job.job.accept_cycle
                ));
      s.runs++;
      decoding = decoding_at(write_at);
      if (load_seen(ctx, write_at + 1)) s.meetings++;
      if (s.other != null && decoding == s.other.ctx) s.in_other_decode++;
      if (cmd.size == 0) begin
        if (at < s.record_at) sb.fail($sformatf("%s: the abort reached no job", where));
        s.unreached++;
        return;
      end

      // ABORTED unless the last pass may have completed
      last = s.pass_interval(s.passes() - 1);
      if (last >= 0 && at < s.falls[last]) expect_status(s.job, END_ABORTED, where);

      if (cmd.aborted > 0) begin
        s.aborted++;
        if (cmd.last_aborted_cycle - write_at > s.worst_record) begin
          s.worst_record = cmd.last_aborted_cycle - write_at;
          s.worst_record_at = at;
        end
        if (s.stall_pct == 0) s.deadline_runs++;
        check_deadline(s, where, cmd, decoding == ctx);
      end

      judge_release(s, where, at, write_at, v);
      if (sb.verbose) begin
        string state, met;
        state = "decoder idle";
        if (decoding >= 0) state = $sformatf("context %0d decoding", decoding);
        met = "";
        if (load_seen(ctx, write_at + 1)) met = ", load start met";
        $display(
            "%s: %s, %0d ABORTED, last %0d after the write, released %0d to %0d after record and tlast at %0d%s",
            where, state, cmd.aborted, cmd.aborted > 0 ? cmd.last_aborted_cycle - write_at : -1,
            v.low(), v.high(), v.ref_cycle - write_at, met);
      end
    endfunction

    task run_points(bpb_load_shape s);
      load_run(s, -1);
      foreach (s.points[i]) load_run(s, s.points[i]);
    endtask

    function void report_load(bpb_load_shape s);
      string other, limit;
      if (s.runs == 0) begin
        sb.fail($sformatf("%s: no write placed", s.name));
        return;
      end
      other = "";
      if (s.other != null)
        other = $sformatf(", %0d while context %0d decoded", s.in_other_decode, s.other.ctx);
      if (s.unreached > 0) other = {other, $sformatf(", %0d after the record had left", s.unreached)};
      limit = ", deadline not checked under backpressure";
      if (s.deadline_runs > 0) limit = $sformatf(", limit %0d", ABORT_PORT_DEADLINE);
      if (s.worst_step >= 0)
        limit = {limit, $sformatf(", dec_busy low within %0d (limit %0d)", s.worst_step,
                                  ABORT_STEP_DEADLINE)};
      $display("abort_load, %s: %0d writes, %0d ended ABORTED, %0d met a load start%s", s.name,
               s.runs, s.aborted, s.meetings, other);
      $display("  write to last ABORTED record: at most %0d cycles (write at %0d)%s",
               s.worst_record, s.worst_record_at, limit);
      $display("  write to slot release: at most %0d to %0d cycles (write at %0d)", s.worst_held_low,
               s.worst_held, s.worst_held_at);
      $display("  record and tlast to slot release: at most %0d to %0d cycles (write at %0d, limit %0d)",
               s.worst_release_low, s.worst_release, s.worst_release_at, bpb_model::RELEASE_LAG);
      if (s.meetings == 0) sb.fail($sformatf("%s: no write met a load start", s.name));
    endfunction

    // Job of context 1, then one of context 6 in its reset configuration 575
    // cycles after its tlast
    function bpb_load_shape two_job_shape(string name, bpb_cfg_t cfg, bpb_job_item job);
      bpb_load_shape s;
      s = new(name, cfg);
      s.job = job;
      s.other = bpb_job_item::coded(6, 12, 0, 8, 0, $urandom, 8.0, 1.5);
      s.other_gap = 575;
      return s;
    endfunction

    // Queue shape: the aborted job of context 1 is accepted behind three jobs
    // of context 6, which hold the lower slots, so it takes the highest one.
    // Three more jobs of context 6 take the lower slots once the first three
    // are released, and wait behind its passes.
    function bpb_load_shape queue_shape(string name, bpb_cfg_t cfg);
      bpb_load_shape s;
      s = new(name, cfg);
      s.job = bpb_job_item::coded(1, 60, 0, 8, 5, $urandom, 8.0, 1.5);
      for (int i = 0; i < 3; i++) begin
        s.ahead.push_back(bpb_job_item::coded(6, 20 + i, 0, 8, 0, $urandom, 8.0, 1.5));
        s.behind.push_back(bpb_job_item::coded(6, 24 + i, 0, 8, 0, $urandom, 8.0, 1.5));
      end

      // The second and third jobs ahead are one beat long. They end MALFORMED
      // behind the first without a pass, which saves two passes a run.
      s.ahead[1].make_short(1);
      s.ahead[2].make_short(1);
      s.second_ctx = 6;
      return s;
    endfunction

    // One run of the queue shape from reset. The first ABORT write is `at`
    // cycles after the first beat of context 1's job, the second `gap` cycles
    // after the first, and a BUSY read is aimed `aim` cycles after the
    // aborted job's record and tlast. A schedule run without a write when
    // `at` is negative.
    task queue_run(bpb_load_shape s, longint at, longint gap, longint aim,
                   output bpb_release_view v);
      bit [31:0] value;
      bit slot_read;
      int index;
      v = new();
      reset_dut();
      sink.stall_pct = 0;
      apb.write(ctx_reg(s.job.ctx, `BPB_CTX_NU), {24'b0, s.cfg.nu});
      apb.write(ctx_reg(s.job.ctx, `BPB_CTX_CFG), cfg_word(s.cfg));
      apb.commit(s.job.ctx);
      s.second_gap = gap;
      s.job.job = null;
      foreach (s.ahead[i]) s.ahead[i].job = null;
      foreach (s.behind[i]) s.behind[i].job = null;
      index = sb.model.abort_log.size();
      probe_loads.delete();
      probe_load_ctxs.delete();
      probe_rises.delete();
      probe_falls.delete();
      slot_read = 0;
      fork
        begin
          foreach (s.ahead[i]) send_all(s.ahead[i]);
          send_all(s.job);
          while (!slot_read) @(llr_vif.drv_cb);
          foreach (s.behind[i]) send_all(s.behind[i]);
        end
        begin
          int slot;
          foreach (s.ahead[i]) wait_ended(s.ahead[i]);
          wait_cycles(bpb_model::RELEASE_LAG + 2);

          // The job of context 1 alone in flight, so its slot shows
          apb.read(`BPB_REG_BUSY, value);
          slot = -1;
          for (int b = 0; b < NUM_SLOTS; b++) if (value[8+b]) slot = b;
          if ($countones(value[11:8]) != 1 || !value[s.job.ctx])
            sb.fail($sformatf("%s: BUSY reads %03h with only context %0d's job in flight", s.name,
                              value[11:0], s.job.ctx));
          else if (s.slot < 0) s.slot = slot;
          else if (slot != s.slot)
            sb.fail($sformatf("%s: context %0d's job took slot %0d, slot %0d before", s.name,
                              s.job.ctx, slot, s.slot));
          slot_read = 1;

          if (at >= 0) begin
            longint now;
            @(apb_vif.drv_cb);
            #1;
            now = sb.cycle;
            @(apb_vif.drv_cb);
            abort_and_poll(s, index, s.job.job.accept_cycle + at - now - 1, aim, v);
          end
        end
      join
      drain_and_check();

      expect_status(s.ahead[0], END_DECODED, $sformatf("%s, first job ahead", s.name));
      for (int i = 1; i < s.ahead.size(); i++)
      expect_status(s.ahead[i], END_MALFORMED, $sformatf("%s, short job ahead", s.name));
      if (at < 0) begin
        take_schedule(s);
        return;
      end
      expect_status(s.job, END_ABORTED, $sformatf("%s, write at %0d", s.name, at));
      foreach (s.behind[i])
      expect_status(s.behind[i], END_ABORTED, $sformatf("%s, write at %0d, job behind", s.name, at));
    endtask

    // Figures of a queue run: both commands against the port deadline, the
    // release bound of context 1's slot, and the records of context 6
    // counted from the first write. A replay, whose read is aimed at the
    // bound itself, only checks that no read after the bound shows the slot.
    function void queue_judge(bpb_load_shape s, longint at, int index, bpb_release_view v,
                              bit replay, output longint first_at, output longint last_at);
      bpb_abort_cmd cmd[2];
      string where;
      where = $sformatf("%s, writes %0d and %0d cycles after the first beat", s.name, at,
                        at + s.second_gap);
      first_at = -1;
      last_at  = -1;
      if (index + 1 >= sb.model.abort_log.size()) begin
        sb.fail($sformatf("%s: the two writes were not seen", where));
        return;
      end
      foreach (cmd[i]) cmd[i] = sb.model.abort_log[index+i];
      if (cmd[0].write_cycle - s.job.job.accept_cycle != at ||
          cmd[1].write_cycle - cmd[0].write_cycle != s.second_gap)
        sb.fail($sformatf(
                "%s: writes landed %0d and %0d cycles after the first beat",
                where,
                cmd[0].write_cycle - s.job.job.accept_cycle,
                cmd[1].write_cycle - s.job.job.accept_cycle
                ));
      foreach (s.behind[i]) begin
        longint offset;
        if (s.behind[i].job == null || !s.behind[i].job.ended) continue;
        offset = s.behind[i].job.record_cycle - cmd[0].write_cycle;
        if (first_at < 0 || offset < first_at) first_at = offset;
        if (offset > last_at) last_at = offset;
      end
      if (replay) begin
        if (v.ref_cycle < 0)
          sb.fail($sformatf("%s, replay: record or tlast of context %0d not seen", where,
                            s.job.ctx));
        else if (v.last_owned > v.ref_cycle + bpb_model::RELEASE_LAG)
          sb.fail($sformatf(
                  "%s, replay: slot of context %0d owned at a read set up %0d cycles after its record and tlast (limit %0d)",
                  where,
                  s.job.ctx,
                  v.low(),
                  bpb_model::RELEASE_LAG
                  ));
        return;
      end

      s.runs++;
      if (load_seen(s.job.ctx, cmd[0].write_cycle + 1)) s.meetings++;
      if (cmd[0].aborted > 0) s.aborted++;
      s.deadline_runs++;
      foreach (cmd[i]) begin
        check_deadline(s, where, cmd[i], decoding_at(cmd[i].write_cycle) == cmd[i].ctx);
        if (cmd[i].last_aborted_cycle - cmd[i].write_cycle > s.worst_record) begin
          s.worst_record = cmd[i].last_aborted_cycle - cmd[i].write_cycle;
          s.worst_record_at = at;
        end
      end
      judge_release(s, where, at, cmd[0].write_cycle, v);
      if (sb.verbose)
        $display(
            "%s: records of context 6 %0d to %0d after the first, slot %0d released %0d to %0d after record and tlast at %0d",
            where, first_at, last_at, s.slot, v.low(), v.high(), v.ref_cycle - cmd[0].write_cycle);
    endfunction

    // Writes swept over one pass period of the queue shape, the second write
    // 72 cycles after the first. The points with the highest figure are run
    // again with a read aimed at the bound itself, and the best of them with
    // the second write moved.
    task queue_sweep(bpb_load_shape s);
      bpb_release_view v;
      longint behind_end, period, top, first_at, last_at, best, best_first, best_last;
      int p, index;
      queue_run(s, -1, 0, 0, v);
      if (s.slot != NUM_SLOTS - 1)
        sb.fail($sformatf("%s: context %0d's job took slot %0d, the shape needs slot %0d", s.name,
                          s.job.ctx, s.slot, NUM_SLOTS - 1));
      behind_end = s.behind[$].job.tlast_cycle - s.job.job.accept_cycle;
      p = -1;
      foreach (s.loads[i])
      if (p < 0 && s.decoding[i] == s.job.ctx && s.loads[i] > behind_end + 8 &&
          i + 1 < s.loads.size() && s.decoding[i+1] == s.job.ctx)
        p = i;
      if (p < 0) begin
        sb.fail($sformatf("%s: no pass of context %0d loads after the jobs behind it", s.name,
                          s.job.ctx));
        return;
      end
      period = s.loads[p+1] - s.loads[p];
      if (s.rises[p+1] - s.rises[p] > period) period = s.rises[p+1] - s.rises[p];

      for (longint at = s.loads[p] - 4; at <= s.loads[p] + period + 4; at++) begin
        index = sb.model.abort_log.size();
        queue_run(s, at, 72, bpb_model::RELEASE_LAG + 1, v);
        queue_judge(s, at, index, v, 0, first_at, last_at);
      end

      // Replays of the highest points, a read set up at the bound
      top = s.worst_release;
      best = -1;
      foreach (s.point_at[i]) begin
        longint at, ref_at;
        if (s.point_release[i] != top || s.replays >= 4) continue;
        at = s.point_at[i];
        s.replays++;
        index = sb.model.abort_log.size();
        queue_run(s, at, 72, bpb_model::RELEASE_LAG, v);
        queue_judge(s, at, index, v, 1, first_at, last_at);
        ref_at = v.ref_cycle - sb.model.abort_log[index].write_cycle;
        if (ref_at != s.point_ref[i])
          sb.fail($sformatf("%s, replay of the write at %0d: record and tlast %0d cycles after the write, %0d before",
                            s.name, at, ref_at, s.point_ref[i]));
        if (!v.aimed) begin
          sb.fail($sformatf("%s, replay of the write at %0d: no read set up %0d cycles after the record and tlast",
                            s.name, at, bpb_model::RELEASE_LAG));
          continue;
        end
        if (sb.verbose)
          $display("%s, replay of the write at %0d: slot %s at the read set up %0d cycles after the record and tlast (%0d after the write)",
                   s.name, at, v.aimed_owned ? "owned" : "free", bpb_model::RELEASE_LAG, ref_at);
        if (!v.aimed_owned) continue;
        s.reached++;
        if (best < 0) begin
          best = at;
          best_first = first_at;
          best_last = last_at;
        end
      end
      if (best < 0) begin
        sb.fail($sformatf(
                "%s: no write kept the slot owned up to a read set up %0d cycles after the record and tlast",
                s.name,
                bpb_model::RELEASE_LAG
                ));
        return;
      end
      s.best_at = best;
      s.best_first = best_first;
      s.best_last = best_last;

      // Second write moved around the best point
      for (longint gap = 68; gap <= 76; gap++) begin
        if (gap == 72) continue;
        index = sb.model.abort_log.size();
        queue_run(s, best, gap, bpb_model::RELEASE_LAG + 1, v);
        queue_judge(s, best, index, v, 0, first_at, last_at);
        s.gap_release[gap] = v.high();
      end
    endtask

    function void report_queue(bpb_load_shape s);
      string gaps;
      report_load(s);
      if (s.best_at < 0) return;
      gaps = "";
      foreach (s.gap_release[gap]) gaps = {gaps, $sformatf(" %0d:%0d", gap, s.gap_release[gap])};
      $display(
          "  context %0d's job in slot %0d, %0d of %0d replays owned at the read set up %0d cycles after record and tlast",
          s.job.ctx, s.slot, s.reached, s.replays, bpb_model::RELEASE_LAG);
      $display(
          "  write at %0d: context 6 records %0d to %0d cycles after it, slot released exactly %0d cycles after record and tlast",
          s.best_at, s.best_first, s.best_last, bpb_model::RELEASE_LAG);
      $display("  second write moved, cycles after the first and the upper end of the release figure:%s",
               gaps);
    endfunction

    task test_abort_load();
      bpb_load_shape shapes[$], s, queue;
      bpb_cfg_t search8, cfg;
      bpb_job_item meeting;
      longint meet, period, first_cycle;
      int p;
      fork
        watch_probes();
      join_none
      llr.gap_pct = 0;
      if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 20000000;
      first_cycle = sb.cycle;
      search8 = make_cfg(0, 8, 32'hFF, 8, 1, 1'b1);

      // Write 3 cycles after context 6's tlast
      meeting = meeting_job(search8);
      meet = longint'(2 * (BEATS - 1) + 575 + 3);
      s = two_job_shape("write 3 cycles after context 6's tlast", search8, meeting);
      s.add(meet);
      shapes.push_back(s);
      run_points(s);
      p = -1;
      foreach (s.loads[i]) if (s.decoding[i] == 1 && s.loads[i] == meet + 1) p = i;
      if (p < 0)
        sb.fail($sformatf("%s: no load of context 1 starts with the write", s.name));

      // Write swept over one pass period
      s = two_job_shape("write swept over a pass period", search8, meeting);
      shapes.push_back(s);
      load_run(s, -1);
      period = 0;
      if (p >= 0 && p + 1 < s.loads.size()) begin
        period = s.loads[p+1] - s.loads[p];
        if (s.rises[p+1] - s.rises[p] > period) period = s.rises[p+1] - s.rises[p];
      end
      if (period == 0) sb.fail("no pass period to sweep");
      for (longint at = meet - 4; at <= meet + period + 4; at++) s.add(at);
      foreach (s.points[i]) load_run(s, s.points[i]);

      // First and last pass
      s = new("first pass", search8);
      s.job = bpb_job_item::coded(1, 60, 0, 8, 5, $urandom, 8.0, 1.5);
      shapes.push_back(s);
      load_run(s, -1);
      for (int n = 0; n < 2; n++) s.add_around(s.loads[s.pass_interval(n)] - 1, 2);
      s.add_spread(s.rises[s.pass_interval(0)], s.falls[s.pass_interval(0)], 8);
      foreach (s.points[i]) load_run(s, s.points[i]);

      s = two_job_shape("last pass", search8, bpb_job_item::coded(1, 60, 0, 8, 5, $urandom, 8.0,
                                                                   1.5));
      shapes.push_back(s);
      load_run(s, -1);
      p = s.pass_interval(s.passes() - 1);
      s.add_around(s.loads[p] - 1, 2);
      s.add_spread(s.rises[p], s.falls[p], 6);
      for (longint at = s.falls[p] - 2; at <= s.record_at + 2; at++) s.add(at);
      foreach (s.points[i]) load_run(s, s.points[i]);

      // Context 1 loading while context 6 decodes
      s = two_job_shape("context 6 decoding", search8, bpb_job_item::coded(1, 60, 0, 8, 5,
                                                                            $urandom, 8.0, 1.5));
      s.other_first = 1;
      s.other_gap = 1;
      shapes.push_back(s);
      load_run(s, -1);
      s.add_around(s.loads[s.pass_interval(0)] - 1, 2);
      foreach (s.decoding[i]) if (s.decoding[i] == 6) s.add_spread(s.rises[i], s.falls[i], 6);
      foreach (s.points[i]) load_run(s, s.points[i]);

      // Other pass lengths
      for (int variant = 0; variant < 4; variant++) begin
        bpb_job_item job, earlier;
        string name;
        earlier = null;
        case (variant)
          0: begin
            cfg = make_cfg(0, 8, 32'hFF, 1, 1, 1'b1);
            job = bpb_job_item::coded(1, 60, 0, 8, 5, $urandom, 8.0, 1.5);
            name = "list size 1";
          end
          1: begin
            cfg = make_cfg(0, 64, 32'hFF, 8, 1, 1'b1);
            job = bpb_job_item::coded(1, 60, 0, 64, 5, $urandom, 8.0, 1.5);
            name = "Lmax 64";
          end
          2: begin
            cfg = make_cfg(0, 4, 32'h0F, 8, 1, 1'b1);
            job = bpb_job_item::coded(1, 60, 0, 4, 2, $urandom, 8.0, 1.5);
            name = "Lmax 4";
          end
          default: begin
            bit [31:0] mib;
            int sfn0;
            cfg  = make_cfg(0, 8, 32'h08, 4, 2, 1'b1);
            mib  = $urandom;
            sfn0 = 2 * $urandom_range(511);
            job  = period_job(1, cfg, mib, sfn0, 59, 1, 6.0, 1.5);
            earlier = period_job(1, cfg, mib, sfn0, 59, 0, 6.0, 1.5);
            name = "two periods combined, list size 4";
          end
        endcase
        s = two_job_shape(name, cfg, job);
        s.earlier = earlier;
        shapes.push_back(s);
        load_run(s, -1);
        if (variant == 3 && s.passes() < 13) sb.fail($sformatf("%s: %0d passes", name, s.passes()));
        for (int n = 1; n < 3; n++) s.add_around(s.loads[s.pass_interval(n)] - 1, 2);
        s.add_spread(s.rises[s.pass_interval(1)], s.rises[s.pass_interval(2)], 6);
        foreach (s.points[i]) load_run(s, s.points[i]);
      end

      // Record backpressure, release bound only
      s = two_job_shape("record backpressure 30 %", search8, bpb_job_item::coded(1, 60, 0, 8, 5,
                                                                                  $urandom, 8.0,
                                                                                  1.5));
      s.stall_pct = 30;
      shapes.push_back(s);
      load_run(s, -1);
      for (int n = 2; n < 4; n++) s.add_around(s.loads[s.pass_interval(n)] - 1, 2);
      s.add_spread(s.rises[s.pass_interval(2)], s.rises[s.pass_interval(3)], 6);
      foreach (s.points[i]) load_run(s, s.points[i]);

      // Aborted job in the highest slot, whose release waits behind the
      // three lower slots
      queue = queue_shape("slot 3 behind three releases", search8);
      queue_sweep(queue);

      foreach (shapes[i]) report_load(shapes[i]);
      report_queue(queue);
      if (shapes[1].meetings < 2) sb.fail("the sweep did not meet both load starts of its period");
      $display("abort_load: %0d cycles", sb.cycle - first_cycle);
    endtask
  endclass

endpackage
