// Control-path tests of the top-level testbench

`timescale 1ns / 1ps

package bpb_ctrl_pkg;
  import bpb_model_pkg::*;
  import bpb_tb_pkg::*;

  `include "bpb_defs.vh"

  localparam int ABORT_DEADLINE = 64;
  localparam real RETARGET_LOSS_MAX = 0.02;

  class bpb_ctrl_env extends bpb_env;
    bit stop_stream;
    bit traffic_done;
    int retarget_busy;
    int deadline_shown;
    int no_gaps[$];

    function new(virtual bpb_llr_if llr_port, virtual bpb_rec_if rec_port,
                 virtual bpb_apb_if apb_port, virtual bpb_sys_if sys_port,
                 virtual bpb_probe_if probe_port);
      super.new(llr_port, rec_port, apb_port, sys_port, probe_port);
    endfunction

    virtual task run_test(string test);
      case (test)
        "commit_beat": test_commit_beat();
        "commit16": test_commit16();
        "flush_marked": test_flush_marked();
        "abort_beat": test_abort_beat();
        "retarget": test_retarget();
        "reset_mid": test_reset_mid();
        "meet": test_meet();
        default: super.run_test(test);
      endcase
    endtask

    // Stimulus helpers

    // Beats first to last of a job, gaps[b] idle cycles before beat b
    task drive_beats(bpb_job_item item, int first, int last, int gaps[$]);
      if (first == 0) sb.expected_items.push_back(item);
      for (int b = first; b <= last; b++) begin
        if (b < gaps.size() && gaps[b] > 0) begin
          llr.idle();
          repeat (gaps[b]) @(llr_vif.drv_cb);
        end
        if (stop_stream) break;
        llr_vif.drv_cb.tvalid <= 1'b1;
        llr_vif.drv_cb.tdata  <= item.beats[b];
        llr_vif.drv_cb.tuser  <= item.beat_tuser(b);
        llr_vif.drv_cb.tlast  <= (b == item.beats.size() - 1);
        do @(llr_vif.drv_cb); while (!llr_vif.drv_cb.tready && !stop_stream);
        if (stop_stream) break;
      end
      llr.idle();
    endtask

    task send_all(bpb_job_item item);
      drive_beats(item, 0, item.beats.size() - 1, no_gaps);
    endtask

    // APB write whose access phase is sampled at the edge `edges` from now
    task apb_write_in(bit [11:0] addr, bit [31:0] data, int edges);
      if (apb.busy || edges < 2)
        $fatal(1, "timed APB write %0d edges ahead cannot be placed", edges);
      apb.busy = 1;
      repeat (edges - 2) @(apb_vif.drv_cb);
      apb_vif.drv_cb.psel <= 1'b1;
      apb_vif.drv_cb.penable <= 1'b0;
      apb_vif.drv_cb.pwrite <= 1'b1;
      apb_vif.drv_cb.paddr <= addr;
      apb_vif.drv_cb.pwdata <= data;
      apb_vif.drv_cb.pstrb <= 4'hF;
      apb_vif.drv_cb.pprot <= 3'b000;
      @(apb_vif.drv_cb);
      apb_vif.drv_cb.penable <= 1'b1;
      @(apb_vif.drv_cb);
      apb.idle();
      apb.busy = 0;
    endtask

    // A job streamed with gaps and register writes landing on given beats
    task stream_with_writes(bpb_job_item item, int gaps_in[$], int at_beat[$], bit [11:0] addr[$],
                            bit [31:0] data[$]);
      int gaps[$];
      int taken_at[$];
      int notes_before, elapsed;
      gaps = gaps_in;
      while (gaps.size() < item.beats.size()) gaps.push_back(0);
      if (gaps[0] < 2) gaps[0] = 2;
      elapsed = 0;
      foreach (gaps[b]) begin
        elapsed += gaps[b] + 1;
        taken_at.push_back(elapsed);
      end
      do @(llr_vif.drv_cb); while (!llr_vif.drv_cb.tready);
      notes_before = sb.write_notes.size();
      fork
        drive_beats(item, 0, item.beats.size() - 1, gaps);
        begin
          int now;
          now = 0;
          foreach (at_beat[w]) begin
            apb_write_in(addr[w], data[w], taken_at[at_beat[w]] - now);
            now = taken_at[at_beat[w]];
          end
        end
      join
      wait_cycles(1);
      for (int w = 0; w < at_beat.size() && notes_before + w < sb.write_notes.size(); w++) begin
        bpb_write_note note;
        note = sb.write_notes[notes_before+w];
        if (note.cmd != 0 && (note.beat != at_beat[w] || note.stream_ctx != item.ctx)) begin
          sb.fail($sformatf(
                  "command %03b of ctx %0d met beat %0d, meant for beat %0d of %s",
                  note.cmd,
                  note.ctx,
                  note.beat,
                  at_beat[w],
                  item.text()
                  ));
        end
      end
    endtask

    // One command on one beat of a job
    task command_on_beat(bpb_job_item item, int gaps[$], int beat, bit [2:0] cmd);
      int at_beat[$];
      bit [11:0] addr[$];
      bit [31:0] data[$];
      at_beat.push_back(beat);
      addr.push_back(ctx_reg(item.ctx, `BPB_CTX_CMD));
      data.push_back({29'b0, cmd});
      stream_with_writes(item, gaps, at_beat, addr, data);
    endtask

    // Register write in the cycle the waiting record's handshake completes,
    // with m_axis_tready driven by the test
    task write_on_record(bit [11:0] addr, bit [31:0] data);
      while (!rec_vif.drv_cb.tvalid) wait_cycles(1);
      fork
        apb_write_in(addr, data, 3);
        begin
          repeat (2) @(rec_vif.drv_cb);
          rec_vif.drv_cb.tready <= 1'b1;
          @(rec_vif.drv_cb);
          rec_vif.drv_cb.tready <= 1'b0;
        end
      join
      wait_cycles(1);
      if (sb.write_notes[$].cycle != sb.last_record_cycle)
        sb.fail($sformatf(
                "write of %03h at cycle %0d missed the record at cycle %0d",
                addr,
                sb.write_notes[$].cycle,
                sb.last_record_cycle
                ));
    endtask

    static function void random_gaps(int pct, int max_gap, ref int gaps[$]);
      gaps.delete();
      for (int b = 0; b < 120; b++)
      gaps.push_back(($urandom_range(99) < pct) ? $urandom_range(1, max_gap) : 0);
    endfunction

    task wait_ended(bpb_job_item item);
      while (item.job == null || !item.job.ended) wait_cycles(1);
    endtask

    task wait_beats(bpb_job_item item, int count);
      while (item.job == null || item.job.beat_count < count) wait_cycles(1);
    endtask

    // A period of one MIB whose SFN advances by two per tag
    static function bpb_job_item period_job(int ctx, bpb_cfg_t cfg, bit [31:0] mib, int sfn0,
                                            int tag0, int period, real amplitude, real sigma);
      int nu;
      nu = 0;
      while (!cfg.nu[nu]) nu++;
      return bpb_job_item::coded(
          ctx,
          (tag0 + period) % 512,
          int'(cfg.cell_id),
          lmax_value(
              cfg.lmax
          ),
          nu,
          put_sfn(
              mib, 10'(sfn0 + 2 * period)
          ),
          amplitude,
          sigma
      );
    endfunction

    // Checks on the record a job ended with

    function void expect_status(bpb_job_item item, int status, string what);
      if (item.job == null || !item.job.ended) begin
        sb.fail($sformatf("%s: no record for %s", what, item.text()));
        return;
      end
      if (int'(item.job.seen[`BPB_REC_STATUS]) != status)
        sb.fail($sformatf(
                "%s: %s ended %s, expected %s",
                what,
                item.text(),
                status_name(
                    int'(item.job.seen[`BPB_REC_STATUS])
                ),
                status_name(
                    status
                )
                ));
    endfunction

    function void expect_passes(bpb_job_item item, int passes, string what);
      if (item.job == null || !item.job.ended) begin
        sb.fail($sformatf("%s: no record for %s", what, item.text()));
        return;
      end
      if (int'(item.job.seen[`BPB_REC_PASSES_RUN]) != passes)
        sb.fail($sformatf(
                "%s: %s ran %0d passes, expected %0d",
                what,
                item.text(),
                item.job.seen[`BPB_REC_PASSES_RUN],
                passes
                ));
    endfunction

    function void expect_gen(bpb_job_item item, int gen, string what);
      if (item.job != null && item.job.ended && int'(item.job.seen[`BPB_REC_GEN]) != gen)
        sb.fail($sformatf(
                "%s: %s carries generation %0d, expected %0d",
                what,
                item.text(),
                item.job.seen[`BPB_REC_GEN],
                gen
                ));
    endfunction

    // Safe reconfiguration

    // COMMIT on the first, a middle and the last beat of a job, then a shadow
    // write before tlast. The job keeps its snapshot, and the next job takes
    // the committed configuration rather than the later shadow.
    task test_commit_beat();
      int places[3] = '{0, 54, 107};
      bpb_cfg_t old_cfg, new_cfg, late_cfg;
      llr.gap_pct = 0;
      apb.write(`BPB_REG_IRQ_ENABLE, 32'hF);
      foreach (places[p]) begin
        bpb_job_item first, second;
        int ctx, gaps[$], at_beat[$];
        bit [11:0] addr[$];
        bit [31:0] data[$];
        ctx = p + 1;
        old_cfg = make_cfg(100 + p, 8, 1 << ctx, 8);
        new_cfg = make_cfg(700 + p, 64, 1 << (ctx + 2), 4);
        late_cfg = make_cfg(900 + p, 4, 1 << ctx, 2);
        apb.configure_commit(ctx, old_cfg);
        apb.configure(ctx, new_cfg);
        first = bpb_job_item::coded(ctx, next_tag(ctx), 100 + p, 8, ctx, $urandom, 8.0, 1.5);
        random_gaps(20, 3, gaps);
        at_beat.push_back(places[p]);
        addr.push_back(ctx_reg(ctx, `BPB_CTX_CMD));
        data.push_back(32'h1);
        if (places[p] < BEATS - 1) begin
          at_beat.push_back(places[p] + 2);
          addr.push_back(ctx_reg(ctx, `BPB_CTX_CFG));
          data.push_back(cfg_word(late_cfg));
        end
        stream_with_writes(first, gaps, at_beat, addr, data);
        if (places[p] == BEATS - 1) apb.write(ctx_reg(ctx, `BPB_CTX_CFG), cfg_word(late_cfg));
        second = bpb_job_item::coded(ctx, next_tag(ctx), 700 + p, 64, ctx + 2, $urandom, 8.0, 1.5);
        send(second);
        drain_and_check();
        expect_status(first, END_DECODED, $sformatf("commit on beat %0d", places[p]));
        expect_status(second, END_DECODED, $sformatf("job after the commit on beat %0d", places[p]
                      ));
        expect_gen(second, (int'(first.job.gen) + 1) % 16, "job after the commit");
      end

      // Shadow write on a first beat, commit afterwards
      begin
        bpb_job_item first, second;
        int gaps[$], at_beat[$];
        bit [11:0] addr[$];
        bit [31:0] data[$];
        apb.configure_commit(4, make_cfg(444, 8, 1 << 4, 8));
        first = bpb_job_item::coded(4, next_tag(4), 444, 8, 4, $urandom, 8.0, 1.5);
        at_beat.push_back(0);
        addr.push_back(ctx_reg(4, `BPB_CTX_CFG));
        data.push_back(cfg_word(make_cfg(555, 8, 1 << 4, 8)));
        stream_with_writes(first, no_gaps, at_beat, addr, data);
        apb.commit(4);
        second = bpb_job_item::coded(4, next_tag(4), 555, 8, 4, $urandom, 8.0, 1.5);
        send(second);
        drain_and_check();
        expect_status(first, END_DECODED, "shadow write on the first beat");
        expect_status(second, END_DECODED, "job after the later commit");
      end

      // Commit on the first beat of a combining job, which keeps the old
      // generation and combines while the store clear goes to the next job
      begin
        bpb_cfg_t cfg;
        bit [31:0] mib;
        int sfn0, tag0;
        bpb_job_item period[3];
        cfg  = make_cfg(321, 8, 1 << 5, 8, 2, 1'b1);
        mib  = $urandom;
        sfn0 = 2 * $urandom_range(511);
        tag0 = $urandom_range(511);
        apb.configure_commit(5, cfg);
        foreach (period[i]) period[i] = period_job(5, cfg, mib, sfn0, tag0, i, 6.0, 1.5);
        send(period[0]);
        drain_and_check();
        command_on_beat(period[1], no_gaps, 0, 3'b001);
        send(period[2]);
        drain_and_check();
        expect_passes(period[0], 1, "first period");
        expect_passes(period[1], 13, "job whose first beat met the commit");
        expect_passes(period[2], 1, "job marked by the commit");
        expect_gen(period[1], int'(period[0].job.gen), "job whose first beat met the commit");
      end
    endtask

    // Sixteen commits bring the generation back, and only the clear event
    // keeps the old periods out
    task test_commit16();
      bpb_cfg_t cfg;
      bit [31:0] mib, value;
      int sfn0, tag0;
      llr.gap_pct = 0;
      for (int round = 0; round < 2; round++) begin
        bpb_job_item period[5];
        int ctx;
        ctx  = 1 + round;
        cfg  = make_cfg($urandom_range(1007), 8, 1 << (2 + round), 8, 4, 1'b1);
        mib  = $urandom;
        sfn0 = 2 * $urandom_range(511);
        tag0 = $urandom_range(511);
        apb.configure_commit(ctx, cfg);
        foreach (period[i]) period[i] = period_job(ctx, cfg, mib, sfn0, tag0, i, 6.0, 1.5);
        send(period[0]);
        send(period[1]);
        if (round == 0) begin
          // Idle context, past the 76 cycles a slot may stay owned, so
          // every commit empties the store at once
          send(period[2]);
          drain_and_check();
          wait_cycles(80);
          apb.read(ctx_reg(ctx, `BPB_CTX_STATUS), value);
          for (int i = 0; i < 16; i++) apb.commit(ctx);
        end else begin
          // With a job in flight the commits set the pending clear
          drain_and_check();
          fork
            send(period[2]);
            begin
              wait_beats(period[2], 1);
              for (int i = 0; i < 16; i++) apb.commit(ctx);
            end
          join
        end
        apb.read(ctx_reg(ctx, `BPB_CTX_STATUS), value);
        send(period[3]);
        send(period[4]);
        drain_and_check();
        expect_passes(period[2], 18, $sformatf("round %0d, third period", round));
        expect_passes(period[3], 1, $sformatf("round %0d, first period after 16 commits", round));
        expect_passes(period[4], 13, $sformatf("round %0d, second period after 16 commits", round));
        expect_gen(period[3], int'(period[2].job.gen), "generation after 16 commits");
      end
    endtask

    // Flush with a marked job that is aborted, malformed or good
    task test_flush_marked();
      llr.gap_pct = 0;
      apb.write(`BPB_REG_IRQ_ENABLE, 32'hF);
      for (int kind = 0; kind < 3; kind++) begin
        bpb_cfg_t cfg;
        bit [31:0] mib;
        int ctx, sfn0, tag0;
        bpb_job_item period[7];
        string what;
        ctx = 3 + kind;
        what = (kind == 0) ? "aborted marked job" : (kind == 1) ? "malformed marked job" :
            "good marked job";
        cfg = make_cfg($urandom_range(1007), 8, 1 << kind, 8, 4, 1'b1);
        mib = $urandom;
        sfn0 = 2 * $urandom_range(511);
        tag0 = $urandom_range(511);
        apb.configure_commit(ctx, cfg);
        foreach (period[i]) period[i] = period_job(ctx, cfg, mib, sfn0, tag0, i, 6.0, 1.5);
        for (int i = 0; i < 3; i++) send(period[i]);
        drain_and_check();

        // Flush while the fourth period is in flight, on its first beat for
        // the good marked job
        if (kind == 2) begin
          command_on_beat(period[3], no_gaps, 0, 3'b010);
        end else begin
          drive_beats(period[3], 0, 49, no_gaps);
          apb.flush(ctx);
          drive_beats(period[3], 50, BEATS - 1, no_gaps);
        end

        case (kind)
          0: begin
            // Marked job aborted before its first load, after the fourth
            // period has left
            drive_beats(period[4], 0, 39, no_gaps);
            wait_ended(period[3]);
            apb.abort(ctx);
            drive_beats(period[4], 40, BEATS - 1, no_gaps);
            send(period[5]);
            send(period[6]);
          end
          1: begin
            // Marked job malformed, a good job queued behind it
            period[4].make_short(70);
            send(period[4]);
            send(period[5]);
            send(period[6]);
          end
          default: begin
            send(period[4]);
            send(period[5]);
            send(period[6]);
          end
        endcase
        drain_and_check();

        expect_passes(period[3], 23, {what, ", period in flight at the flush"});
        if (kind == 0) expect_status(period[4], END_ABORTED, what);
        if (kind == 1) expect_status(period[4], END_MALFORMED, what);
        if (kind == 2) begin
          expect_passes(period[4], 1, what);
          expect_passes(period[5], 13, {what, ", next period"});
          expect_passes(period[6], 18, {what, ", period after"});
        end else begin
          expect_passes(period[5], 1, {what, ", next good period"});
          expect_passes(period[6], 13, {what, ", period after"});
        end
      end
    endtask

    // Aborts

    // Deadline of every abort so far, measured with m_axis_tready high
    function void report_deadline();
      longint worst;
      int measured;
      worst = -1000000;
      measured = 0;
      foreach (sb.model.abort_log[i]) begin
        bpb_abort_cmd cmd;
        longint figure;
        string reference;
        cmd = sb.model.abort_log[i];
        reference = cmd.busy_at_write ? "decoder step" : "write";
        figure = cmd.deadline_figure();
        if (figure == -1000000) continue;
        measured++;
        if (figure > worst) worst = figure;
        if (i < deadline_shown) continue;
        $display("abort of ctx %0d at cycle %0d: %0d ABORTED, last %0d cycles after the %s",
                 cmd.ctx, cmd.write_cycle, cmd.aborted, figure, reference);
        if (figure > longint'(ABORT_DEADLINE))
          sb.fail($sformatf(
                  "abort of ctx %0d: last ABORTED record %0d cycles late, above %0d",
                  cmd.ctx,
                  figure,
                  ABORT_DEADLINE
                  ));
      end
      deadline_shown = sb.model.abort_log.size();
      if (measured == 0) sb.fail("no abort deadline was measured");
      $display("abort deadline: worst %0d cycles over %0d commands (limit %0d)", worst, measured,
               ABORT_DEADLINE);
    endfunction

    task test_abort_beat();
      int places[3] = '{0, 54, 107};
      llr.gap_pct = 0;
      sink.stall_pct = 0;
      apb.write(`BPB_REG_IRQ_ENABLE, 32'hF);

      // Streaming job with tvalid gaps, aborted on a beat
      foreach (places[p]) begin
        bpb_job_item item, after;
        int ctx, gaps[$];
        ctx = 1 + p;
        apb.configure_commit(ctx, make_cfg(200 + p, 8, 1 << ctx, 8));
        item = bpb_job_item::coded(ctx, next_tag(ctx), 200 + p, 8, ctx, $urandom, 8.0, 1.5);
        if (places[p] == 54) begin
          // Left unchecked after the abort
          item.make_long(113);
          item.make_tuser(80, item.tuser() ^ 12'h010);
        end
        random_gaps(30, 3, gaps);
        command_on_beat(item, gaps, places[p], 3'b100);
        after = bpb_job_item::coded(ctx, next_tag(ctx), 200 + p, 8, ctx, $urandom, 8.0, 1.5);
        send(after);
        drain_and_check();
        expect_status(item, END_ABORTED, $sformatf("abort on beat %0d", places[p]));
        expect_status(after, END_DECODED, $sformatf("job after the abort on beat %0d", places[p]));
        if (places[p] < BEATS - 1 && item.job != null && item.job.record_cycle >= item.job.tlast_cycle)
          sb.fail($sformatf(
                  "ABORTED record of the job aborted on beat %0d waited for tlast", places[p]));
      end

      // Streaming job aborted while the context's previous job decodes
      begin
        bpb_job_item running, item;
        apb.configure_commit(4, make_cfg(404, 8, 32'h0F, 8, 1, 1'b1));
        running = bpb_job_item::coded(4, next_tag(4), 404, 8, 3, $urandom, 8.0, 1.5);
        item = bpb_job_item::coded(4, next_tag(4), 404, 8, 1, $urandom, 8.0, 1.5);
        send(running);
        command_on_beat(item, no_gaps, 30, 3'b100);
        drain_and_check();
        expect_status(running, END_ABORTED, "decoding job of the aborted context");
        expect_status(item, END_ABORTED, "streaming job of the aborted context");
      end

      // Running and queued jobs of one context
      begin
        bpb_job_item jobs[3];
        apb.configure_commit(6, make_cfg(606, 8, 32'hFF, 8, 1, 1'b1));
        foreach (jobs[i]) begin
          jobs[i] = bpb_job_item::coded(6, next_tag(6), 606, 8, i, $urandom, 8.0, 1.5);
          send(jobs[i]);
        end
        wait_cycles($urandom_range(300, 2500));
        apb.abort(6);
        drain_and_check();
        foreach (jobs[i]) expect_status(jobs[i], END_ABORTED, $sformatf("job %0d of three", i));
      end

      // Malformed job waiting behind its context's decoding job
      begin
        bpb_job_item running, malformed;
        running   = bpb_job_item::coded(6, next_tag(6), 606, 8, 4, $urandom, 8.0, 1.5);
        malformed = bpb_job_item::coded(6, next_tag(6), 606, 8, 4, $urandom, 8.0, 1.5);
        malformed.make_short(50);
        send(running);
        send(malformed);
        wait_cycles($urandom_range(200, 1500));
        apb.abort(6);
        drain_and_check();
        expect_status(running, END_ABORTED, "decoding job");
        expect_status(malformed, END_ABORTED, "malformed job waiting behind it");
      end

      // Queued jobs behind another context's running job
      begin
        bpb_job_item running, queued[2];
        apb.configure_commit(7, make_cfg(707, 8, 32'hFF, 8, 1, 1'b1));
        running = bpb_job_item::coded(7, next_tag(7), 707, 8, 6, $urandom, 8.0, 1.5);
        send(running);
        foreach (queued[i]) begin
          queued[i] = bpb_job_item::coded(6, next_tag(6), 606, 8, 2, $urandom, 8.0, 1.5);
          send(queued[i]);
        end
        wait_cycles(100);
        apb.abort(6);
        drain_and_check();
        expect_status(running, END_DECODED, "running job of another context");
        foreach (queued[i]) expect_status(queued[i], END_ABORTED, "queued job");
      end

      // Abort in the middle of a store write, whose slot is never combined
      begin
        bpb_cfg_t cfg;
        bit [31:0] mib;
        int sfn0, tag0;
        longint load_cycle, write_cycle;
        bpb_job_item   period[4];
        bpb_write_note note;
        cfg  = make_cfg(505, 8, 1 << 5, 8, 4, 1'b1);
        mib  = $urandom;
        sfn0 = 2 * $urandom_range(511);
        tag0 = $urandom_range(511);
        apb.configure_commit(5, cfg);
        foreach (period[i]) period[i] = period_job(5, cfg, mib, sfn0, tag0, i, 3.0, 2.0);
        // The aborted period is inverted at full scale, so combining any of
        // it would change the decoding
        period[2] = period_job(5, cfg, mib, sfn0, tag0, 2, -31.0, 0.0);
        send(period[0]);
        send(period[1]);
        drain_and_check();
        send(period[2]);
        do
        @(probe_vif.mon_cb);
        while (!(probe_vif.mon_cb.load_start && probe_vif.mon_cb.load_ctx == 5 &&
                 probe_vif.mon_cb.load_tag == 9'(period[2].tag) && probe_vif.mon_cb.load_store_wr));
        load_cycle = sb.cycle;
        wait_cycles($urandom_range(15, 35));
        apb.abort(5);
        wait_cycles(1);
        note = sb.write_notes[$];
        write_cycle = note.cycle;
        send(period[3]);
        drain_and_check();
        $display("store write of tag %0d aborted %0d cycles after its load started", period[2].tag,
                 write_cycle - load_cycle);
        if (write_cycle - load_cycle < 8 || write_cycle - load_cycle > 56)
          sb.fail("the abort did not meet the store write");
        expect_status(period[2], END_ABORTED, "job aborted in its store write");
        expect_passes(period[3], 23, "period after the aborted store write");
      end

      // Abort of a context with no job, which sets ABORT_DONE alone
      begin
        bpb_write_note note;
        apb.write(`BPB_REG_IRQ_STATUS, 32'hF);
        apb.write(`BPB_REG_IRQ_ENABLE, 32'h8);
        sb.irq_rise_cycle = -1;
        apb.abort(0);
        wait_cycles(1);
        note = sb.write_notes[$];
        wait_cycles(80);
        if (sb.irq_rise_cycle < 0)
          sb.fail("no ABORT_DONE interrupt for an abort that ended no job");
        else
          $display(
              "ABORT_DONE of an abort that ended no job: irq %0d cycles after the write",
              sb.irq_rise_cycle - note.cycle
          );
        apb.write(`BPB_REG_IRQ_STATUS, 32'hF);
        apb.write(`BPB_REG_IRQ_ENABLE, 32'hF);
      end

      // Abort with the record already waiting at the output
      begin
        bpb_job_item item;
        apb.configure_commit(2, make_cfg(222, 8, 1 << 2, 8));
        item = bpb_job_item::coded(2, next_tag(2), 222, 8, 2, $urandom, 8.0, 1.5);
        sink.stall_pct = 100;
        send(item);
        while (!rec_vif.drv_cb.tvalid) wait_cycles(1);
        apb.abort(2);
        wait_cycles(20);
        sink.stall_pct = 0;
        drain_and_check();
        expect_status(item, END_DECODED, "record waiting at the output");
      end

      report_deadline();

      // Running pass aborted at every phase of a few decoder steps
      apb.configure_commit(3, make_cfg(303, 8, 1 << 3, 8));
      for (int offset = 0; offset < 40; offset++) begin
        bpb_job_item item;
        item = bpb_job_item::coded(3, next_tag(3), 303, 8, 3, $urandom, 8.0, 1.5);
        send(item);
        while (!probe_vif.mon_cb.dec_busy) wait_cycles(1);
        wait_cycles(150 + offset);
        apb.abort(3);
        drain_and_check();
        expect_status(item, END_ABORTED, $sformatf("pass aborted %0d cycles in", 150 + offset));
      end

      report_deadline();
    endtask

    // Retargeting one context every 50 jobs
    //
    // The cycles the other contexts' jobs take are counted from the first beat
    // of the run to the last record of a job of contexts 1 to 7. Both runs
    // send the same jobs back to back with m_axis_tready high, so the loss is
    // the growth of that count.
    task test_retarget();
      int jobs, ctxs[$], retargets;
      bpb_job_item others[$];
      bpb_cfg_t cfgs[NUM_CTX];
      int cells0[$];
      longint cycles[2], latency[2];
      real loss;
      if (!$value$plusargs("jobs=%d", jobs)) jobs = 10000;
      if (!$value$plusargs("max_cycles=%d", max_cycles))
        max_cycles = longint'(jobs) * 2 * 3000 + 1000000;
      llr.gap_pct = 0;
      sink.stall_pct = 0;
      for (int c = 0; c < NUM_CTX; c++) begin
        int lmax;
        lmax = random_lmax();
        cfgs[c] = make_cfg($urandom_range(1007), lmax, 1 << (c % 4), $urandom_range(4, 8));
      end
      for (int j = 0; j < jobs; j++) begin
        int c;
        c = $urandom_range(NUM_CTX - 1);
        ctxs.push_back(c);
        if (c == 0) others.push_back(null);
        else
          others.push_back(bpb_job_item::coded(
                           c,
                           next_tag(
                               c
                           ),
                           int'(cfgs[c].cell_id),
                           lmax_value(
                               cfgs[c].lmax
                           ),
                           c % 4,
                           $urandom,
                           8.0,
                           1.0 * $urandom_range(
                               1, 3)
                           ));
      end
      for (int r = 0; r <= jobs / 50; r++) cells0.push_back($urandom_range(1007));

      for (int run = 0; run < 2; run++) begin
        bpb_job_item sent[$];
        longint first_cycle, last_other;
        int cell0, retarget_at, lost, count;
        if (run == 1) reset_dut();
        for (int c = 0; c < NUM_CTX; c++) apb.configure_commit(c, cfgs[c]);
        cell0 = int'(cfgs[0].cell_id);
        retargets = 0;
        retarget_at = -1;
        for (int j = 0; j < jobs; j++) begin
          bpb_job_item item;
          if (run == 1 && j > 0 && j % 50 == 0) retarget_at = j;
          // The retarget is written while a job of another context streams,
          // so the next job of context 0 already has the new cell
          if (retarget_at >= 0 && ctxs[j] != 0) begin
            bpb_cfg_t cfg;
            cfg = cfgs[0];
            cfg.cell_id = 10'(cells0[retargets]);
            cell0 = cells0[retargets];
            retargets++;
            retarget_at = -1;
            retarget_busy++;
            fork
              begin
                apb.configure_commit(0, cfg);
                retarget_busy--;
              end
            join_none
          end
          if (ctxs[j] == 0)
            item = bpb_job_item::coded(
                0, (j * 7) % 512, cell0, lmax_value(cfgs[0].lmax), 0, $urandom, 8.0, 2.0
            );
          else item = others[j];
          sent.push_back(item);
          send(item);
        end
        while (retarget_busy > 0) wait_cycles(1);
        drain_and_check();

        first_cycle = sent[0].job.accept_cycle;
        last_other = 0;
        latency[run] = 0;
        lost = 0;
        count = 0;
        foreach (sent[j]) begin
          bpb_model_job job;
          job = sent[j].job;
          if (job == null || !job.ended || int'(job.seen[`BPB_REC_STATUS]) != END_DECODED) begin
            lost++;
            continue;
          end
          if (sent[j].ctx == 0) continue;
          if (job.record_cycle > last_other) last_other = job.record_cycle;
          latency[run] += job.record_cycle - job.accept_cycle;
          count++;
        end
        cycles[run] = last_other - first_cycle + 1;
        $display(
            "retarget run %0d: %0d jobs, %0d retargets, other contexts take %0d cycles, mean latency %0d, %0d not decoded",
            run, jobs, retargets, cycles[run], count == 0 ? 0 : latency[run] / longint'(count),
            lost);
        if (lost != 0) sb.fail($sformatf("run %0d: %0d jobs did not end DECODED", run, lost));
      end
      loss = real'(cycles[1]) / real'(cycles[0]) - 1.0;
      $display("retarget loss of the other contexts: %0.3f %% over %0d jobs (limit %0.1f %%)",
               100.0 * loss, jobs, 100.0 * RETARGET_LOSS_MAX);
      if (loss > RETARGET_LOSS_MAX)
        sb.fail($sformatf("retargeting costs the other contexts %0.3f %%", 100.0 * loss));
    endtask

    // Reset

    // Reset with every port offering a transfer, an access phase held through
    // it, and a first beat and the access completing in the first cycle after
    task reset_offered(bpb_job_item item, int cycles);
      stop_stream = 1;
      llr.abandon = 1;
      apb.abandon = 1;
      wait_cycles(1);
      while (!traffic_done) wait_cycles(1);
      stop_stream = 0;
      llr.abandon = 0;
      apb.abandon = 0;
      apb.busy = 0;
      sb.expected_items.delete();
      sink.manual = 1;
      sys_vif.drv_cb.rst_drive_n <= 1'b0;
      rec_vif.drv_cb.tready <= 1'b1;
      llr_vif.drv_cb.tvalid <= 1'b1;
      llr_vif.drv_cb.tdata <= item.beats[0];
      llr_vif.drv_cb.tuser <= item.tuser();
      llr_vif.drv_cb.tlast <= 1'b0;
      apb_vif.drv_cb.psel <= 1'b1;
      apb_vif.drv_cb.penable <= 1'b0;
      apb_vif.drv_cb.pwrite <= 1'b0;
      apb_vif.drv_cb.paddr <= ctx_reg(item.ctx, `BPB_CTX_ACT_CFG);
      wait_cycles(1);
      apb_vif.drv_cb.penable <= 1'b1;
      wait_cycles(cycles - 1);
      sb.expected_items.push_back(item);
      sys_vif.drv_cb.rst_drive_n <= 1'b1;
      wait_cycles(1);

      // First edge after reset
      if (!llr_vif.drv_cb.tready) sb.fail("s_axis_tready low in the first cycle after reset");
      if (!apb_vif.drv_cb.pready) sb.fail("pready low in the first cycle after reset");
      if (apb_vif.drv_cb.prdata != cfg_word(cfg_reset()))
        sb.fail($sformatf("ACT_CFG read held through reset gave %08h", apb_vif.drv_cb.prdata));
      apb.idle();
      sink.manual = 0;
      drive_beats(item, 1, BEATS - 1, no_gaps);
      if (!sb.post_reset_beat || !sb.post_reset_apb)
        sb.fail("the first edge after reset saw no beat or no APB access");
    endtask

    // Requests that meet in one cycle
    task test_meet();
      bpb_job_item item, next;
      bit [31:0] value;
      apb.write(`BPB_REG_IRQ_ENABLE, 32'hF);
      apb.configure_commit(0, make_cfg(10, 8, 1, 8));
      sink.manual = 1;
      rec_vif.drv_cb.tready <= 1'b0;

      // Counter clear in the cycle of an increment
      send(bpb_job_item::coded(0, next_tag(0), 10, 8, 0, $urandom, 8.0, 1.5));
      write_on_record(`BPB_REG_CNT_CTRL, 32'h1);
      apb.read(`BPB_REG_CNT_DECODED, value);
      if (value != 1)
        sb.fail($sformatf("CNT_DECODED reads %0d after a clear met its increment", value));

      // RECORD cleared in the cycle it is set again
      send(bpb_job_item::coded(0, next_tag(0), 10, 8, 0, $urandom, 8.0, 1.5));
      write_on_record(`BPB_REG_IRQ_STATUS, 32'h1);
      apb.read(`BPB_REG_IRQ_STATUS, value);
      if (!value[`BPB_IRQ_RECORD]) sb.fail("RECORD cleared in the cycle it was set again");

      // COMMIT and FLUSH in the cycle the context's last record leaves
      for (int cmd = 1; cmd <= 2; cmd++) begin
        send(bpb_job_item::coded(0, next_tag(0), 10, 8, 0, $urandom, 8.0, 1.5));
        write_on_record(ctx_reg(0, `BPB_CTX_CMD), 32'(cmd));
        apb.read(ctx_reg(0, `BPB_CTX_STATUS), value);
        if (!value[9])
          sb.fail($sformatf("CMD %0d in the cycle of the last record set no pending clear", cmd));
        item = bpb_job_item::coded(0, next_tag(0), 10, 8, 0, $urandom, 8.0, 1.5);
        fork
          send(item);
          begin
            wait_beats(item, 1);
            wait_cycles(1);
            apb.read(ctx_reg(0, `BPB_CTX_STATUS), value);
            if (value[9]) sb.fail("the next job did not take the pending clear");
          end
        join
        while (!rec_vif.drv_cb.tvalid) wait_cycles(1);
        rec_vif.drv_cb.tready <= 1'b1;
        wait_cycles(1);
        rec_vif.drv_cb.tready <= 1'b0;
      end
      sink.manual = 0;
      drain_and_check();

      // Abort, commit and flush in one write while a job streams
      apb.write(ctx_reg(0, `BPB_CTX_CFG), cfg_word(make_cfg(11, 8, 1, 8)));
      item = bpb_job_item::coded(0, next_tag(0), 10, 8, 0, $urandom, 8.0, 1.5);
      command_on_beat(item, no_gaps, 60, 3'b111);
      apb.read(ctx_reg(0, `BPB_CTX_STATUS), value);
      next = bpb_job_item::coded(0, next_tag(0), 11, 8, 0, $urandom, 8.0, 1.5);
      send(next);
      drain_and_check();
      expect_status(item, END_ABORTED, "job streaming at a write of all three commands");
      expect_status(next, END_DECODED, "job after a write of all three commands");
      expect_gen(next, (int'(item.job.gen) + 1) % 16, "job after a write of all three commands");
    endtask

    task test_reset_mid();
      string points[3] = '{"a job streaming", "a decode running", "records queued"};
      apb.write(`BPB_REG_IRQ_ENABLE, 32'hF);
      foreach (points[p]) begin
        bpb_job_item items[$], item;
        bit [31:0] value;
        for (int c = 0; c < NUM_CTX; c++) apb.configure_commit(c, make_cfg(300 + c, 8, 1 << c, 8));
        for (int j = 0; j < 6; j++) begin
          int c;
          c = (j + p) % NUM_CTX;
          items.push_back(bpb_job_item::coded(c, next_tag(c), 300 + c, 8, c, $urandom, 8.0, 2.0));
        end
        if (p == 2) sink.stall_pct = 100;
        traffic_done = 0;
        fork
          begin
            foreach (items[j]) begin
              send_all(items[j]);
              if (stop_stream) break;
            end
            traffic_done = 1;
          end
          begin
            case (p)
              0: wait_beats(items[2], 50);
              1: begin
                wait_beats(items[1], BEATS);
                while (!probe_vif.mon_cb.dec_busy) wait_cycles(1);
                wait_cycles($urandom_range(50, 500));
              end
              default: begin
                while (!rec_vif.drv_cb.tvalid) wait_cycles(1);
                wait_cycles(3000);
              end
            endcase
            $display("cycle %0d: reset with %s, %0d jobs in flight", sb.cycle, points[p],
                     sb.outstanding());
            item = bpb_job_item::coded(1, 77, 0, 8, 0, $urandom, 8.0, 2.0);
            reset_offered(item, p == 0 ? 1 : 3 * p);
          end
        join
        sink.stall_pct = 10;

        // Reset state, then normal traffic
        apb.read(`BPB_REG_BUSY, value);
        apb.read(`BPB_REG_CNT_DECODED, value);
        apb.read(`BPB_REG_IRQ_ENABLE, value);
        for (int c = 0; c < NUM_CTX; c++) apb.read(ctx_reg(c, `BPB_CTX_STATUS), value);
        apb.write(`BPB_REG_IRQ_ENABLE, 32'hF);
        for (int c = 0; c < 4; c++) apb.configure_commit(c, make_cfg(500 + c, 64, 1 << c, 8));
        for (int j = 0; j < 4; j++)
        send(bpb_job_item::coded(j, next_tag(j), 500 + j, 64, j, $urandom, 8.0, 2.0));
        drain_and_check();
        expect_status(item, END_DECODED, $sformatf("first job after the reset with %s", points[p]));
      end
    endtask
  endclass

endpackage
