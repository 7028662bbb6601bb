// Drivers, record sink, scoreboard and tests of the top-level testbench

`timescale 1ns / 1ps

package bpb_tb_pkg;
  import bpb_model_pkg::*;

  `include "bpb_defs.vh"

  typedef enum int {
    INJ_NONE  = 0,
    INJ_SHORT = 1,
    INJ_LONG  = 2,
    INJ_TUSER = 3,
    INJ_ABORT = 4
  } bpb_inject_e;

  // Events of the test plan's cover points
  typedef enum int {
    CORNER_COMMIT_FIRST_BEAT = 0,
    CORNER_COMMIT_LAST_BEAT  = 1,
    CORNER_SFN_WRAP          = 2,
    CORNER_WRONG_HYPOTHESIS  = 3,
    CORNER_ALL_ZERO          = 4,
    CORNER_FULL_SCALE        = 5
  } bpb_corner_e;

  typedef enum int {
    ABORT_FIRST_BEAT     = 0,
    ABORT_STREAMING      = 1,
    ABORT_OLDEST         = 2,
    ABORT_QUEUED         = 3,
    ABORT_NO_JOB         = 4,
    ABORT_ENDED_NORMALLY = 5
  } bpb_abort_position_e;

  typedef enum int {
    FLOW_RECORD_STALLED = 0,
    FLOW_INPUT_STALLED  = 1
  } bpb_flow_e;

  typedef enum int {
    RESET_STREAMING        = 0,
    RESET_IN_FLIGHT        = 1,
    RESET_DECODING         = 2,
    RESET_RECORD_WAITING   = 3,
    RESET_BEAT_FIRST_CYCLE = 4,
    RESET_APB_FIRST_CYCLE  = 5
  } bpb_reset_event_e;

  function automatic bit [11:0] ctx_reg(int ctx, bit [5:0] offset);
    return `BPB_REG_CTX_BASE + 12'(ctx) * `BPB_REG_CTX_STRIDE + 12'(offset);
  endfunction

  // One job as sent on the LLR stream
  class bpb_job_item;
    int ctx;
    int tag;
    int cell_id;
    int lmax;
    int nu;
    int sfn;
    int hrf;
    bit [31:0] payload;
    bit [47:0] beats[$];
    bpb_inject_e inject;
    int bad_beat;
    bit [11:0] bad_tuser;
    string origin;
    // A configuration line of a case file, committed before the jobs after it
    bit is_config;
    bpb_cfg_t cfg;
    // The model's job once the first beat was accepted
    bpb_model_job job;

    function new();
      inject   = INJ_NONE;
      bad_beat = -1;
    endfunction

    function bit [11:0] tuser();
      return {9'(tag), 3'(ctx)};
    endfunction

    function bit [11:0] beat_tuser(int b);
      return (bad_beat >= 0 && b >= bad_beat) ? bad_tuser : tuser();
    endfunction

    // A coded job from the model's transmit chain
    static function bpb_job_item coded(int ctx, int tag, int cell_id, int lmax, int nu,
                                       bit [31:0] payload, real amplitude, real sigma);
      bpb_job_item item;
      bit [47:0] beats[BEATS];
      item = new();
      item.ctx = ctx;
      item.tag = tag;
      item.cell_id = cell_id;
      item.lmax = lmax;
      item.nu = nu;
      item.payload = payload;
      item.sfn = int'(payload_sfn(payload));
      item.hrf = int'(payload[`BPB_PAY_HRF]);
      bpb_tx::beats(payload, cell_id, lmax_code(lmax), nu, amplitude, sigma, beats);
      foreach (beats[b]) item.beats.push_back(beats[b]);
      item.origin = $sformatf("coded cell %0d Lmax %0d nu %0d A %0.1f sigma %0.1f", cell_id, lmax,
                              nu, amplitude, sigma);
      return item;
    endfunction

    function void make_short(int count);
      while (beats.size() > count) void'(beats.pop_back());
      inject = INJ_SHORT;
    endfunction

    function void make_long(int count);
      while (beats.size() < count) beats.push_back(48'({$urandom, $urandom}));
      inject = INJ_LONG;
    endfunction

    function void make_tuser(int beat, bit [11:0] other);
      inject = INJ_TUSER;
      bad_beat = beat;
      bad_tuser = other;
    endfunction

    function string text();
      return $sformatf(
          "ctx %0d tag %0d cell %0d Lmax %0d nu %0d SFN %0d payload %08h, %0d beats%s (%s)",
          ctx,
          tag,
          cell_id,
          lmax,
          nu,
          sfn,
          payload,
          beats.size(),
          inject == INJ_TUSER ? $sformatf(
              ", tuser %03h from beat %0d", bad_tuser, bad_beat
          ) : "",
          origin
      );
    endfunction
  endclass

  // Case files: '#' comments, a J line, then one line of beats
  class bpb_case_file;
    static function int read(string path, ref bpb_job_item items[$]);
      int fd, line_no;
      string line;
      bpb_job_item pending;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        $display("ERROR: cannot open case file %s", path);
        return -1;
      end
      line_no = 0;
      pending = null;
      while ($fgets(
          line, fd
      ) > 0) begin
        int count, fields;
        line_no++;
        if (line.len() == 0 || line[0] == "#" || line == "\n") continue;
        if (pending == null && line[0] == "C") begin
          bpb_job_item config_item;
          int ctx, cell_id, lmax, lsize, depth, search;
          bit [31:0] nu_set, kmask, kval;
          config_item = new();
          fields = $sscanf(
              line,
              "C %d %d %d %h %d %d %d %h %h",
              ctx,
              cell_id,
              lmax,
              nu_set,
              lsize,
              depth,
              search,
              kmask,
              kval
          );
          if (fields != 9 || !(lmax inside {4, 8, 64})) begin
            $display("ERROR: %s:%0d: expected a C line", path, line_no);
            $fclose(fd);
            return -1;
          end
          config_item.is_config = 1'b1;
          config_item.ctx = ctx;
          config_item.cfg = cfg_reset();
          config_item.cfg.cell_id = 10'(cell_id);
          config_item.cfg.lmax = lmax_code(lmax);
          config_item.cfg.nu = 8'(nu_set);
          config_item.cfg.lsize = 4'(lsize);
          config_item.cfg.depth = 3'(depth);
          config_item.cfg.search = 1'(search);
          config_item.cfg.kmask = kmask;
          config_item.cfg.kval = kval;
          config_item.origin = $sformatf("%s:%0d", path, line_no);
          items.push_back(config_item);
          continue;
        end
        if (pending == null) begin
          pending = new();
          fields = $sscanf(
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
          if (fields != 9 || count < 1 || !(pending.lmax inside {4, 8, 64})) begin
            $display("ERROR: %s:%0d: expected a J line", path, line_no);
            $fclose(fd);
            return -1;
          end
          pending.origin = $sformatf("%s:%0d", path, line_no);
          for (int b = 0; b < count; b++) pending.beats.push_back('0);
          continue;
        end
        if (line.len() < 13 * pending.beats.size() - 1) begin
          $display("ERROR: %s:%0d: expected %0d beats", path, line_no, pending.beats.size());
          $fclose(fd);
          return -1;
        end
        for (int b = 0; b < pending.beats.size(); b++) begin
          bit [47:0] value;
          if ($sscanf(line.substr(13 * b, 13 * b + 11), "%h", value) != 1) begin
            $display("ERROR: %s:%0d: beat %0d unreadable", path, line_no, b);
            $fclose(fd);
            return -1;
          end
          pending.beats[b] = value;
        end
        if (pending.beats.size() < BEATS) pending.inject = INJ_SHORT;
        if (pending.beats.size() > BEATS) pending.inject = INJ_LONG;
        items.push_back(pending);
        pending = null;
      end
      $fclose(fd);
      if (pending != null) begin
        $display("ERROR: %s: J line without beats at the end", path);
        return -1;
      end
      return items.size();
    endfunction
  endclass

  // LLR stream driver with random tvalid gaps
  class bpb_llr_driver;
    virtual bpb_llr_if vif;
    int gap_pct;
    bit abandon;
    bpb_job_item sent[$];

    function new(virtual bpb_llr_if llr_vif);
      vif = llr_vif;
      gap_pct = 0;
    endfunction

    task idle();
      vif.drv_cb.tvalid <= 1'b0;
      vif.drv_cb.tlast  <= 1'b0;
    endtask

    // Returns 0 when abandoned by a reset
    task send(bpb_job_item item, output bit done);
      int last;
      last = item.beats.size() - 1;
      done = 0;
      sent.push_back(item);
      for (int b = 0; b <= last; b++) begin
        while (gap_pct > 0 && $urandom_range(
            99
        ) < gap_pct) begin
          idle();
          @(vif.drv_cb);
          if (abandon) return;
        end
        vif.drv_cb.tvalid <= 1'b1;
        vif.drv_cb.tdata  <= item.beats[b];
        vif.drv_cb.tuser  <= item.beat_tuser(b);
        vif.drv_cb.tlast  <= (b == last);
        do begin
          @(vif.drv_cb);
          if (abandon) begin
            idle();
            return;
          end
        end while (!vif.drv_cb.tready);
      end
      idle();
      done = 1;
    endtask
  endclass

  // APB4 master with register helpers
  class bpb_apb_driver;
    virtual bpb_apb_if vif;
    bit busy;
    bit abandon;

    function new(virtual bpb_apb_if apb_vif);
      vif = apb_vif;
    endfunction

    task idle();
      vif.drv_cb.psel <= 1'b0;
      vif.drv_cb.penable <= 1'b0;
      vif.drv_cb.pwrite <= 1'b0;
      vif.drv_cb.paddr <= '0;
      vif.drv_cb.pwdata <= '0;
      vif.drv_cb.pstrb <= '0;
      vif.drv_cb.pprot <= '0;
    endtask

    task access (bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                 output bit [31:0] rdata, output bit err);
      while (busy) @(vif.drv_cb);
      busy = 1;
      @(vif.drv_cb);
      vif.drv_cb.psel <= 1'b1;
      vif.drv_cb.penable <= 1'b0;
      vif.drv_cb.pwrite <= write;
      vif.drv_cb.paddr <= addr;
      vif.drv_cb.pwdata <= write ? wdata : 32'h0;
      vif.drv_cb.pstrb <= write ? strb : 4'h0;
      vif.drv_cb.pprot <= 3'(addr[4:2]);
      @(vif.drv_cb);
      vif.drv_cb.penable <= 1'b1;
      do @(vif.drv_cb); while (!vif.drv_cb.pready && !abandon);
      rdata = vif.drv_cb.prdata;
      err   = vif.drv_cb.pslverr;
      idle();
      busy = 0;
    endtask

    task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      bit [31:0] rdata;
      bit err;
      access (1, addr, data, strb, rdata, err);
    endtask

    task read(bit [11:0] addr, output bit [31:0] data);
      bit err;
      access (0, addr, '0, '0, data, err);
    endtask

    task configure(int ctx, bpb_cfg_t cfg);
      write(ctx_reg(ctx, `BPB_CTX_CFG), cfg_word(cfg));
      write(ctx_reg(ctx, `BPB_CTX_NU), {24'b0, cfg.nu});
      write(ctx_reg(ctx, `BPB_CTX_KMASK), cfg.kmask);
      write(ctx_reg(ctx, `BPB_CTX_KVAL), cfg.kval);
    endtask

    task command(int ctx, bit [2:0] cmd);
      write(ctx_reg(ctx, `BPB_CTX_CMD), {29'b0, cmd});
    endtask

    task commit(int ctx);
      command(ctx, 3'b001);
    endtask

    task flush(int ctx);
      command(ctx, 3'b010);
    endtask

    task abort(int ctx);
      command(ctx, 3'b100);
    endtask

    task configure_commit(int ctx, bpb_cfg_t cfg);
      configure(ctx, cfg);
      commit(ctx);
    endtask
  endclass

  // Record sink with random m_axis_tready backpressure
  class bpb_rec_sink;
    virtual bpb_rec_if vif;
    int stall_pct;
    // Set when a test drives m_axis_tready itself
    bit manual;

    function new(virtual bpb_rec_if rec_vif);
      vif = rec_vif;
    endfunction

    task run();
      forever begin
        @(vif.drv_cb);
        if (!manual) vif.drv_cb.tready <= ($urandom_range(99) >= stall_pct);
      end
    endtask
  endclass

  // Ledger entry of one accepted job
  class bpb_ledger_entry;
    bpb_model_job job;
    bpb_job_item  item;
  endclass

  // A register write as the ports showed it, with the beat of the same edge
  class bpb_write_note;
    longint cycle;
    bit [11:0] addr;
    int ctx;
    bit [2:0] cmd;
    int beat;
    int stream_ctx;
  endclass

  // Ledger of accepted jobs against records and counters
  class bpb_scoreboard;
    bpb_model model;
    bpb_ledger_entry entries[int];
    bpb_job_item expected_items[$];
    int ledger_accepted;
    int ledger_endings[6];
    int records;
    int error_count;
    int max_errors;
    longint cycle;
    longint last_record_cycle;
    longint first_beat_cycle;
    bit first_beat_seen;
    bit post_reset_edge;
    bit post_reset_beat;
    bit post_reset_apb;
    int hits[5][6];
    bpb_ledger_entry unsampled[$];
    int abort_position[int];
    int aborts_seen;
    bit record_stalled;
    bit input_stalled;
    bpb_write_note write_notes[$];
    int payload_same;
    int payload_other;
    bit verbose;
    bit irq_wrong;
    bit irq_last;
    longint irq_rise_cycle;

    // BUSY reads by setup cycle, kept while log_busy is set
    bit log_busy;
    longint busy_setup[$];
    bit [31:0] busy_value[$];

    covergroup cg_inject with function sample (int kind, int length);
      cp_kind: coverpoint kind {
        bins none = {INJ_NONE};
        bins short_tlast = {INJ_SHORT};
        bins long_tlast = {INJ_LONG};
        bins tuser_change = {INJ_TUSER};
        bins abort = {INJ_ABORT};
      }
      cp_length: coverpoint length {
        bins one_beat = {1};
        bins beats_2_106 = {[2 : 106]};
        bins beats_107 = {107};
        bins beats_108 = {108};
        bins beats_109 = {109};
        bins beats_110_up = {[110 : $]};
      }
      x_kind_length: cross cp_kind, cp_length{
        ignore_bins none_other = binsof (cp_kind.none) && !binsof (cp_length.beats_108);
        ignore_bins short_other = binsof (cp_kind.short_tlast) && binsof (cp_length) intersect {
          [108 : $]
        };
        ignore_bins long_other = binsof (cp_kind.long_tlast) && binsof (cp_length) intersect {
          [1 : 108]
        };
        ignore_bins tuser_one = binsof (cp_kind.tuser_change) && binsof (cp_length.one_beat);
      }
    endgroup

    covergroup cg_ending with function sample (int status);
      cp_ending: coverpoint status {
        bins decoded = {END_DECODED};
        bins crc_fail = {END_CRC_FAIL};
        bins exhausted = {END_EXHAUSTED};
        bins aborted = {END_ABORTED};
        bins malformed = {END_MALFORMED};
      }
    endgroup

    // Jobs whose record came from the decoder. search is -1 for a job with
    // a single pass to run, where the mode makes no difference.
    covergroup cg_decode with function sample (
        int list_size, int depth, int periods, int lmax, int nu_count, int search
    );
      cp_list_size: coverpoint list_size {
        bins list_1 = {1};
        bins list_2 = {2};
        bins list_3 = {3};
        bins list_4 = {4};
        bins list_5 = {5};
        bins list_6 = {6};
        bins list_7 = {7};
        bins list_8 = {8};
      }
      cp_depth: coverpoint depth {
        bins depth_1 = {1}; bins depth_2 = {2}; bins depth_3 = {3}; bins depth_4 = {4};
      }
      cp_periods: coverpoint periods {
        bins periods_1 = {1}; bins periods_2 = {2}; bins periods_3 = {3}; bins periods_4 = {4};
      }
      cp_lmax: coverpoint lmax {bins lmax_4 = {4}; bins lmax_8 = {8}; bins lmax_64 = {64};}
      cp_nu: coverpoint nu_count {bins known = {1}; bins searched = {[2 : 8]};}
      x_lmax_nu: cross cp_lmax, cp_nu;
      cp_search: coverpoint search {bins stop_at_first = {0}; bins exhaustive = {1};}
    endgroup

    covergroup cg_corner with function sample (int corner);
      cp_corner: coverpoint corner {
        bins commit_first_beat = {CORNER_COMMIT_FIRST_BEAT};
        bins commit_last_beat = {CORNER_COMMIT_LAST_BEAT};
        bins sfn_wrap = {CORNER_SFN_WRAP};
        bins wrong_hypothesis_crc = {CORNER_WRONG_HYPOTHESIS};
        bins all_zero_llrs = {CORNER_ALL_ZERO};
        bins full_scale_llrs = {CORNER_FULL_SCALE};
      }
    endgroup

    covergroup cg_abort with function sample (int position);
      cp_position: coverpoint position {
        bins first_beat = {ABORT_FIRST_BEAT};
        bins streaming = {ABORT_STREAMING};
        bins oldest = {ABORT_OLDEST};
        bins queued = {ABORT_QUEUED};
        bins no_job = {ABORT_NO_JOB};
        bins ended_normally = {ABORT_ENDED_NORMALLY};
      }
    endgroup

    covergroup cg_flow with function sample (int flow);
      cp_backpressure: coverpoint flow {
        bins record_stalled = {FLOW_RECORD_STALLED}; bins input_stalled = {FLOW_INPUT_STALLED};
      }
    endgroup

    covergroup cg_reset with function sample (int event_kind);
      cp_reset: coverpoint event_kind {
        bins streaming = {RESET_STREAMING};
        bins jobs_in_flight = {RESET_IN_FLIGHT};
        bins decoding = {RESET_DECODING};
        bins record_waiting = {RESET_RECORD_WAITING};
        bins beat_first_cycle = {RESET_BEAT_FIRST_CYCLE};
        bins apb_first_cycle = {RESET_APB_FIRST_CYCLE};
      }
    endgroup

    function new();
      model = new();
      cg_inject = new();
      cg_ending = new();
      cg_decode = new();
      cg_corner = new();
      cg_abort = new();
      cg_flow = new();
      cg_reset = new();
      max_errors = 20;
      verbose = $test$plusargs("verbose");
    endfunction

    function void fail(string text);
      error_count++;
      $display("ERROR: %s", text);
      if (error_count >= max_errors) $fatal(1, "too many errors");
    endfunction

    function void reset();
      model.reset();
      entries.delete();
      unsampled.delete();
      ledger_accepted = 0;
      foreach (ledger_endings[i]) ledger_endings[i] = 0;
    endfunction

    static function int length_bin(int beats);
      if (beats <= 1) return 0;
      if (beats <= 106) return 1;
      if (beats >= 110) return 5;
      return beats - 105;
    endfunction

    // A job is counted once its record has left and its tlast has passed
    function void sample (bpb_ledger_entry entry);
      int kind, length;
      kind = entry.item == null ? INJ_NONE : int'(entry.item.inject);
      if (int'(entry.job.seen[`BPB_REC_STATUS]) == END_ABORTED) kind = INJ_ABORT;
      length = entry.job.beat_count;
      cg_inject.sample(kind, length);
      hits[kind][length_bin(length)]++;
    endfunction

    // Called on every clock edge with what the ports showed
    function void on_edge(bpb_edge e, bit rst_n, bit irq);
      bpb_model_job job;
      bit first, was_reset;
      bit [5:0] off;
      cycle = e.cycle;
      if (!rst_n) begin
        if (e.beat || e.record || e.apb)
          fail($sformatf(
               "cycle %0d: a transfer completed in reset (beat %0d, record %0d, APB %0d)",
               e.cycle,
               e.beat,
               e.record,
               e.apb
               ));
        if (!post_reset_edge && outstanding() > 0) cover_reset(e);
        reset();
        post_reset_edge = 1;
        return;
      end
      was_reset = post_reset_edge;
      post_reset_edge = 0;
      if (was_reset) begin
        post_reset_beat = e.beat;
        post_reset_apb  = e.apb;
        if (e.beat) cg_reset.sample(RESET_BEAT_FIRST_CYCLE);
        if (e.apb) cg_reset.sample(RESET_APB_FIRST_CYCLE);
      end

      if (irq && !irq_last) irq_rise_cycle = e.cycle;
      irq_last = irq;

      if (log_busy && e.apb && !e.apb_write && {e.paddr[11:2], 2'b00} == `BPB_REG_BUSY) begin
        busy_setup.push_back(e.cycle - 1);
        busy_value.push_back(e.prdata);
      end

      // One error per stretch of a wrong irq level
      if (model.irq_known() && irq != model.irq_expected()) begin
        if (!irq_wrong)
          fail($sformatf(
               "cycle %0d: irq %0d, expected %0d (status %04b enable %04b)",
               e.cycle,
               irq,
               model.irq_expected(),
               model.irq_status,
               model.irq_enable
               ));
        irq_wrong = 1;
      end else begin
        irq_wrong = 0;
      end

      first = e.beat && model.streaming == null;
      if (verbose && e.apb && e.apb_write && e.pwdata[`BPB_CMD_ABORT] && model.ctx_of(
              e.paddr, off
          ) >= 0 && off == `BPB_CTX_CMD) begin
        $display("cycle %0d: ABORT of ctx %0d, streaming %s after %0d beats", e.cycle, model.ctx_of(
                 e.paddr, off), model.streaming == null ? "none" : model.streaming.text(),
                 model.streaming == null ? 0 : model.streaming.beat_count);
      end
      if (e.apb && e.apb_write) begin
        bpb_write_note note;
        note = new();
        note.cycle = e.cycle;
        note.addr = {e.paddr[11:2], 2'b00};
        note.ctx = model.ctx_of(e.paddr, off);
        note.cmd = (note.ctx >= 0 && {off[5:2], 2'b00} == `BPB_CTX_CMD) ?
            e.pwdata[2:0] & {3{e.pstrb[0]}} : 3'b000;
        note.beat = !e.beat ? -1 : (model.streaming == null ? 0 : model.streaming.beat_count);
        note.stream_ctx = !e.beat ? -1 : int'(e.tuser[2:0]);
        write_notes.push_back(note);
        if (note.cmd[`BPB_CMD_COMMIT] && note.stream_ctx == note.ctx) begin
          if (first) cg_corner.sample(CORNER_COMMIT_FIRST_BEAT);
          if (e.tlast && note.beat == BEATS - 1) cg_corner.sample(CORNER_COMMIT_LAST_BEAT);
        end
      end
      if (e.m_valid && !e.m_ready && !record_stalled) cg_flow.sample(FLOW_RECORD_STALLED);
      record_stalled = e.m_valid && !e.m_ready;
      if (!e.tready && !input_stalled) cg_flow.sample(FLOW_INPUT_STALLED);
      input_stalled = !e.tready;
      if (e.beat && !first_beat_seen) begin
        first_beat_seen  = 1;
        first_beat_cycle = e.cycle;
      end
      job = model.step(e);
      while (model.errors.size() > 0) fail(model.errors.pop_front());
      cover_aborts();
      if (e.record && job != null) cover_record(job);

      if (first) begin
        bpb_ledger_entry entry;
        bpb_model_job started;
        entry = new();
        started = model.ctx_jobs[e.tuser[2:0]][$];
        entry.job = started;
        if (expected_items.size() > 0) begin
          entry.item = expected_items.pop_front();
          entry.item.job = started;
          if (entry.item.tuser() != e.tuser)
            fail($sformatf(
                 "cycle %0d: first beat tuser %03h, the driver sent %s",
                 e.cycle,
                 e.tuser,
                 entry.item.text()
                 ));
        end
        entries[started.id] = entry;
        ledger_accepted++;
      end
      if (e.apb && e.apb_write && {e.paddr[11:2], 2'b00} == `BPB_REG_CNT_CTRL && e.pstrb[0] &&
          e.pwdata[0]) begin
        ledger_accepted = first ? 1 : 0;
        foreach (ledger_endings[i]) ledger_endings[i] = 0;
      end
      if (e.record && e.rec[`BPB_REC_STATUS] inside {[1 : 5]})
        ledger_endings[e.rec[`BPB_REC_STATUS]]++;
      if (e.record && verbose) $display("cycle %0d: record %s", e.cycle, record_text(e.rec));
      if (first && verbose)
        $display("cycle %0d: first beat ctx %0d tag %0d", e.cycle, e.tuser[2:0], e.tuser[11:3]);
      if (e.beat && e.tlast && verbose)
        $display("cycle %0d: tlast ctx %0d tag %0d", e.cycle, e.tuser[2:0], e.tuser[11:3]);
      if (e.record) begin
        records++;
        last_record_cycle = e.cycle;
        if (job != null && entries.exists(job.id)) begin
          if (job.seen != job.expected) begin
            $display("  job: %s",
                     entries[job.id].item == null ? job.text() : entries[job.id].item.text());
          end
          unsampled.push_back(entries[job.id]);
          if (entries[job.id].item != null && int'(job.seen[`BPB_REC_STATUS]) == END_DECODED) begin
            if (job.seen[`BPB_REC_PAYLOAD] == entries[job.id].item.payload) payload_same++;
            else payload_other++;
          end
          entries.delete(job.id);
        end
      end
      for (int i = unsampled.size() - 1; i >= 0; i--) begin
        if (unsampled[i].job.tlast_seen) begin
          sample (unsampled[i]);
          unsampled.delete(i);
        end
      end
    endfunction

    function int outstanding();
      return model.jobs_in_flight() + (model.streaming != null);
    endfunction

    // Cover points

    // m_axis_tvalid is already low in the first reset edge, so a waiting
    // record is seen in the stall of the edge before
    function void cover_reset(bpb_edge e);
      if (model.streaming != null) cg_reset.sample(RESET_STREAMING);
      cg_reset.sample(RESET_IN_FLIGHT);
      if (e.dec_busy) cg_reset.sample(RESET_DECODING);
      if (record_stalled) cg_reset.sample(RESET_RECORD_WAITING);
    endfunction

    // Where each job of a new abort command stood at the write
    function void cover_aborts();
      while (aborts_seen < model.abort_log.size()) begin
        bpb_abort_cmd cmd;
        cmd = model.abort_log[aborts_seen];
        aborts_seen++;
        if (cmd.size == 0) cg_abort.sample(ABORT_NO_JOB);
        for (int i = 0; i < model.ctx_jobs[cmd.ctx].size(); i++) begin
          bpb_model_job job;
          job = model.ctx_jobs[cmd.ctx][i];
          if (job.abort_id != cmd.id) continue;
          if (job.accept_cycle == cmd.write_cycle) abort_position[job.id] = ABORT_FIRST_BEAT;
          else if (job.must_abort) abort_position[job.id] = ABORT_STREAMING;
          else if (i == 0) abort_position[job.id] = ABORT_OLDEST;
          else abort_position[job.id] = ABORT_QUEUED;
        end
      end
    endfunction

    static function bit llrs_outside(bpb_model_job job, int low, int high);
      for (int b = 0; b < BEATS; b++) begin
        for (int k = 0; k < 8; k++) begin
          int value;
          value = int'($signed(job.beats[b][6*k+:6]));
          if (value >= low && value <= high) return 0;
        end
      end
      return 1;
    endfunction

    function void cover_record(bpb_model_job job);
      int status, lmax, nu_count, search, last;
      bpb_pass_t combined, alone;
      status = int'(job.seen[`BPB_REC_STATUS]);
      cg_ending.sample(status);
      if (abort_position.exists(job.id)) begin
        cg_abort.sample(status == END_ABORTED ? abort_position[job.id] : ABORT_ENDED_NORMALLY);
        abort_position.delete(job.id);
      end
      if (job.beat_count == BEATS) begin
        if (llrs_outside(job, -32, -1) && llrs_outside(job, 1, 31))
          cg_corner.sample(CORNER_ALL_ZERO);
        if (llrs_outside(job, -30, 30)) cg_corner.sample(CORNER_FULL_SCALE);
      end

      // The model's decoder still holds this job's last pass only when it
      // predicted the ending that was seen
      if (!job.predicted || status != int'(job.expected[`BPB_REC_STATUS]) ||
          !(status inside {END_DECODED, END_CRC_FAIL, END_EXHAUSTED}))
        return;
      lmax = lmax_value(job.cfg.lmax);
      nu_count = $countones(job.cfg.nu);
      search = model.dec.last_passes > 1 ? int'(job.cfg.search) : -1;
      cg_decode.sample(int'(job.cfg.lsize), int'(job.cfg.depth), job.span + 1, lmax, nu_count,
                       search);
      if (job.span == 0) return;
      if (status == END_DECODED && int'(job.seen[`BPB_REC_SFN]) < 2 * job.span)
        cg_corner.sample(CORNER_SFN_WRAP);
      last = int'(job.seen[`BPB_REC_PASSES_RUN]) - 1;
      if (last < 0 || last >= model.dec.hyp_x.size()) return;
      combined = model.dec.check(job, job.span, model.dec.hyp_x[last], model.dec.hyp_k[last]);
      alone = model.dec.check(job, 0, 0, 0);
      if (alone.accepted && !combined.accepted) cg_corner.sample(CORNER_WRONG_HYPOTHESIS);
    endfunction

    // Pairs of injection kind and length bin that can occur
    static function bit possible_bin(int kind, int bin);
      case (kind)
        INJ_NONE:  return bin == 3;
        INJ_SHORT: return bin <= 2;
        INJ_LONG:  return bin >= 4;
        INJ_TUSER: return bin >= 1;
        default:   return 1;
      endcase
    endfunction

    // Pairs that a full error run must hit
    static function bit required_bin(int kind, int bin);
      return kind != INJ_NONE && possible_bin(kind, bin);
    endfunction

    function int empty_required_bins();
      int empty;
      empty = 0;
      for (int k = 0; k < 5; k++)
      for (int b = 0; b < 6; b++) if (required_bin(k, b) && hits[k][b] == 0) empty++;
      return empty;
    endfunction

    // Jobs per injection kind and length, '-' where the pair cannot occur
    function void report_coverage();
      string names[5] = '{"none", "short", "long", "tuser", "abort"};
      string line;
      $display("jobs by error injection and length:      1  2-106    107    108    109  >=110");
      for (int k = 0; k < 5; k++) begin
        line = {"  ", names[k]};
        while (line.len() < 36) line = {line, " "};
        for (int b = 0; b < 6; b++)
        line = {line, possible_bin(k, b) ? $sformatf(" %6d", hits[k][b]) : "      -"};
        $display("%s", line);
      end
    endfunction
  endclass

  // Environment and the tests
  class bpb_env;
    virtual bpb_llr_if llr_vif;
    virtual bpb_rec_if rec_vif;
    virtual bpb_apb_if apb_vif;
    virtual bpb_sys_if sys_vif;
    virtual bpb_probe_if probe_vif;
    bpb_llr_driver llr;
    bpb_apb_driver apb;
    bpb_rec_sink sink;
    bpb_scoreboard sb;
    int tag_next[NUM_CTX];
    int drain_limit;
    longint max_cycles;

    function new(virtual bpb_llr_if llr_port, virtual bpb_rec_if rec_port,
                 virtual bpb_apb_if apb_port, virtual bpb_sys_if sys_port,
                 virtual bpb_probe_if probe_port);
      llr_vif   = llr_port;
      rec_vif   = rec_port;
      apb_vif   = apb_port;
      sys_vif   = sys_port;
      probe_vif = probe_port;
      if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 5000000;
      llr = new(llr_vif);
      apb = new(apb_vif);
      sink = new(rec_vif);
      sb = new();
      drain_limit = 200000;
      if (!$value$plusargs("gap=%d", llr.gap_pct)) llr.gap_pct = 10;
      if (!$value$plusargs("backpressure=%d", sink.stall_pct)) sink.stall_pct = 10;
    endfunction

    task wait_cycles(int n);
      repeat (n) @(llr_vif.drv_cb);
    endtask

    task reset_dut(int cycles = 5);
      sys_vif.drv_cb.rst_drive_n <= 1'b0;
      llr.idle();
      apb.idle();
      wait_cycles(cycles);
      sys_vif.drv_cb.rst_drive_n <= 1'b1;
      wait_cycles(1);
    endtask

    task send(bpb_job_item item);
      bit done;
      sb.expected_items.push_back(item);
      llr.send(item, done);
    endtask

    function int next_tag(int ctx, int step = 4);
      int t;
      t = tag_next[ctx];
      tag_next[ctx] = (tag_next[ctx] + step) % 512;
      return t;
    endfunction

    static function bpb_cfg_t make_cfg(int cell_id, int lmax, int nu_set, int lsize, int depth = 1,
                                       bit search = 0);
      bpb_cfg_t cfg;
      cfg = cfg_reset();
      cfg.cell_id = 10'(cell_id);
      cfg.lmax = lmax_code(lmax);
      cfg.nu = 8'(nu_set);
      cfg.lsize = 4'(lsize);
      cfg.depth = 3'(depth);
      cfg.search = search;
      return cfg;
    endfunction

    static function int random_lmax();
      int choice;
      choice = $urandom_range(2);
      return choice == 0 ? 4 : (choice == 1 ? 8 : 64);
    endfunction

    // Waits for every record, then checks the counters against the ledger
    task drain_and_check();
      longint start;
      bit [31:0] value;
      bit [11:0] addr[6];
      addr[0] = `BPB_REG_CNT_ACCEPT;
      addr[1] = `BPB_REG_CNT_DECODED;
      addr[2] = `BPB_REG_CNT_CRCFAIL;
      addr[3] = `BPB_REG_CNT_EXHAUST;
      addr[4] = `BPB_REG_CNT_ABORTED;
      addr[5] = `BPB_REG_CNT_MALFORM;
      start   = sb.cycle;
      while (sb.outstanding() > 0) begin
        wait_cycles(1);
        if (sb.cycle - start > longint'(drain_limit)) begin
          sb.fail($sformatf(
                  "%0d jobs still outstanding %0d cycles after the last beat",
                  sb.outstanding(),
                  drain_limit
                  ));
          break;
        end
      end
      wait_cycles(4);
      for (int i = 0; i < 6; i++) begin
        int want;
        apb.read(addr[i], value);
        want = (i == 0) ? sb.ledger_accepted : sb.ledger_endings[i];
        if (value != want)
          sb.fail($sformatf("counter at %03h reads %0d, the ledger has %0d", addr[i], value, want));
      end
      // Slots may stay owned a while after the last record, which the model
      // checks on every read; they must all be free once it has settled
      apb.read(`BPB_REG_BUSY, value);
      while (value[11:0] != 0 && !sb.model.slots_settled(sb.cycle)) apb.read(`BPB_REG_BUSY, value);
      if (value[11:0] != 0) begin
        apb.read(`BPB_REG_BUSY, value);
        if (value[11:0] != 0)
          sb.fail($sformatf(
                  "BUSY reads %03h %0d cycles after the last record",
                  value[11:0],
                  sb.cycle - sb.last_record_cycle
                  ));
      end
      if (sb.entries.size() != 0)
        sb.fail($sformatf("%0d ledger entries without a record", sb.entries.size()));
      if (sb.expected_items.size() != 0)
        sb.fail($sformatf("%0d jobs sent but never accepted", sb.expected_items.size()));
    endtask

    task finish(string test);
      int port_failures;
      port_failures = llr_vif.failures + rec_vif.failures + apb_vif.failures;
      if (port_failures != 0) sb.fail($sformatf("%0d port protocol checks failed", port_failures));
      if (probe_vif.chk_pending != 0)
        sb.fail($sformatf(
                "the top-level checker holds %0d jobs without a record", probe_vif.chk_pending));
      $display(
          "%0d jobs accepted, %0d records (%0d decoded, %0d crc fail, %0d exhausted, %0d aborted, %0d malformed)",
          sb.model.accepted, sb.records, sb.model.endings[1], sb.model.endings[2],
          sb.model.endings[3], sb.model.endings[4], sb.model.endings[5]);
      $display("DECODED records with the payload sent: %0d, with another payload: %0d",
               sb.payload_same, sb.payload_other);
      sb.report_coverage();
      if (sb.error_count != 0) $fatal(1, "test %s failed with %0d errors", test, sb.error_count);
      $display("TEST PASSED");
    endtask

    // Tests

    task test_smoke();
      bpb_job_item item;
      bpb_cfg_t cfg;
      cfg = make_cfg(321, 8, 32'h08, 8);
      apb.configure_commit(2, cfg);
      item = bpb_job_item::coded(2, 17, 321, 8, 3, $urandom, 12.0, 0.0);
      send(item);
      drain_and_check();
      if (sb.model.endings[END_DECODED] != 1) sb.fail("the smoke job did not decode");
    endtask

    task run_items(bpb_job_item items[$], int lsize, bit round_robin);
      foreach (items[i]) begin
        bpb_job_item item;
        item = items[i];
        if (item.is_config) continue;
        if (round_robin) item.ctx = i % NUM_CTX;
        apb.configure_commit(item.ctx, make_cfg(item.cell_id, item.lmax, 1 << item.nu, lsize));
        send(item);
      end
    endtask

    task load_cases(string fallback, ref bpb_job_item items[$]);
      string path;
      if (!$value$plusargs("cases=%s", path)) path = fallback;
      if (bpb_case_file::read(path, items) <= 0) $fatal(1, "no jobs from %s", path);
      $display("%0d jobs from %s", items.size(), path);
    endtask

    task test_cases();
      bpb_job_item items[$];
      load_cases("dv/tests/cases/single_l8.txt", items);
      run_items(items, 8, 1);
      drain_and_check();
    endtask

    // Case files with their own configuration lines: contexts and tags as written
    task test_cases_cfg();
      bpb_job_item items[$];
      load_cases("dv/tests/cases/combine.txt", items);
      foreach (items[i]) begin
        if (items[i].is_config) apb.configure_commit(items[i].ctx, items[i].cfg);
        else send(items[i]);
      end
      drain_and_check();
    endtask

    task test_extremes(string fallback);
      bpb_job_item items[$];
      load_cases(fallback, items);
      run_items(items, 8, 1);
      drain_and_check();
      run_items(items, 1, 1);
      drain_and_check();
    endtask

    task test_lists();
      bpb_cfg_t cfgs[NUM_CTX];
      int jobs;
      if (!$value$plusargs("jobs=%d", jobs)) jobs = 48;
      for (int c = 0; c < NUM_CTX; c++) begin
        int lmax, nus, nu_set;
        lmax = random_lmax();
        nus = (c < 5) ? 1 : $urandom_range(1, 3);
        nu_set = 0;
        while ($countones(nu_set) < nus) nu_set |= 1 << $urandom_range(lmax == 4 ? 3 : 7);
        cfgs[c] = make_cfg($urandom_range(1007), lmax, nu_set, $urandom_range(1, 8), 1,
                           1'($urandom_range(1)));
        apb.configure_commit(c, cfgs[c]);
      end
      for (int j = 0; j < jobs; j++) begin
        int c, nu;
        bpb_job_item item;
        c  = $urandom_range(NUM_CTX - 1);
        nu = $urandom_range(lmax_value(cfgs[c].lmax) == 4 ? 3 : 7);
        if ($urandom_range(3) != 0) begin
          do nu = $urandom_range(7); while (!cfgs[c].nu[nu]);
        end
        item = bpb_job_item::coded(
            c,
            next_tag(
                c
            ),
            int'(cfgs[c].cell_id),
            lmax_value(
                cfgs[c].lmax
            ),
            nu,
            $urandom,
            8.0,
            4.0 + 0.25 * $urandom_range(
                40)
        );
        send(item);
      end
      drain_and_check();
    endtask

    // Known bits on back-to-back jobs whose SFN advances with the tag
    task test_known_b2b();
      bit [31:0] base[NUM_CTX];
      int tag0[NUM_CTX], count[NUM_CTX], cells[NUM_CTX], lmaxes[NUM_CTX];
      bpb_cfg_t cfgs[NUM_CTX];
      int jobs;
      if (!$value$plusargs("jobs=%d", jobs)) jobs = 64;
      llr.gap_pct = 0;
      for (int c = 0; c < NUM_CTX; c++) begin
        bit [31:0] mask;
        cells[c]  = $urandom_range(1007);
        lmaxes[c] = random_lmax();
        base[c]   = $urandom;
        tag0[c]   = $urandom_range(511);
        count[c]  = 0;
        case (c % 4)
          0: mask = 32'hFFFF_FFFF;
          1: mask = put_sfn('0, 10'h3FF);
          2: mask = $urandom;
          default: mask = $urandom & ~put_sfn('0, 10'h002);
        endcase
        cfgs[c] = make_cfg(cells[c], lmaxes[c], 1 << (c % 4), 8);
        cfgs[c].kmask = mask;
        cfgs[c].kval = base[c] & mask;
        apb.configure_commit(c, cfgs[c]);
      end
      for (int j = 0; j < jobs; j++) begin
        int c, tag;
        bit [31:0] pay;
        bpb_job_item item;
        c   = j % NUM_CTX;
        tag = (tag0[c] + count[c]) % 512;
        pay = $urandom;
        pay = (pay & ~cfgs[c].kmask) | (base[c] & cfgs[c].kmask);
        pay = put_sfn(pay, 10'(payload_sfn(base[c]) + 2 * count[c]));
        // Now and then a known bit is wrong, which must reject the candidate
        if ($urandom_range(9) == 0 && cfgs[c].kmask != 0) begin
          int b;
          do b = $urandom_range(31); while (!cfgs[c].kmask[b]);
          pay[b] = !pay[b];
        end
        item = bpb_job_item::coded(c, tag, cells[c], lmaxes[c], c % 4, pay, 8.0,
                                   1.0 * $urandom_range(2, 9));
        count[c]++;
        send(item);
      end
      drain_and_check();
    endtask

    task test_length();
      bpb_job_item items[$];
      bpb_job_item changed;
      int malformed;
      load_cases("dv/tests/cases/length.txt", items);
      changed = bpb_job_item::coded(5, 100, 77, 8, 2, $urandom, 16.0, 0.0);
      changed.make_tuser(40, {9'(100), 3'(6)});
      items.insert(items.size() / 2, changed);
      changed = bpb_job_item::coded(6, 200, 78, 64, 1, $urandom, 16.0, 0.0);
      changed.make_tuser(107, {9'(201), 3'(6)});
      items.insert(items.size() / 2 + 1, changed);
      malformed = 0;
      foreach (items[i]) if (items[i].inject != INJ_NONE) malformed++;
      llr.gap_pct = 0;
      run_items(items, 8, 0);
      drain_and_check();
      if (sb.model.endings[END_MALFORMED] != malformed)
        sb.fail($sformatf(
                "%0d MALFORMED records for %0d malformed jobs",
                sb.model.endings[END_MALFORMED],
                malformed
                ));
    endtask

    task test_throughput();
      bpb_job_item items[$];
      int jobs;
      longint cycles, per_job;
      if (!$value$plusargs("jobs=%d", jobs)) jobs = 64;
      sink.stall_pct = 10;
      llr.gap_pct = 0;
      for (int c = 0; c < NUM_CTX; c++) begin
        bpb_cfg_t cfg;
        int lmax;
        lmax = random_lmax();
        cfg  = make_cfg($urandom_range(1007), lmax, 1 << (c % 4), 8);
        apb.configure_commit(c, cfg);
        for (int j = c; j < jobs; j += NUM_CTX) begin
          bpb_job_item item;
          item = bpb_job_item::coded(
              c,
              next_tag(
                  c
              ),
              int'(cfg.cell_id),
              lmax,
              c % 4,
              $urandom,
              8.0,
              1.0 * $urandom_range(
                  2, 6)
          );
          items.push_back(item);
        end
      end
      items.shuffle();
      foreach (items[i]) send(items[i]);
      drain_and_check();
      cycles  = sb.last_record_cycle - sb.first_beat_cycle + 1;
      per_job = (cycles + longint'(items.size()) - 1) / longint'(items.size());
      $display("cycles per job: %0d", per_job);
      if (per_job > 1536) sb.fail($sformatf("%0d cycles per job, above 1536", per_job));
    endtask

    task test_reset();
      bpb_job_item item;
      bit done;
      bit [31:0] value;
      for (int c = 0; c < 4; c++) apb.configure_commit(c, make_cfg(100 + c, 8, 1 << c, 8));

      // Traffic cut by a reset at a random point
      fork
        begin
          for (int j = 0; j < 12; j++) begin
            int c;
            c = j % 4;
            item = bpb_job_item::coded(c, next_tag(c), 100 + c, 8, c, $urandom, 8.0, 3.0);
            sb.expected_items.push_back(item);
            llr.send(item, done);
            if (!done) break;
          end
        end
        begin
          // Hold a record at the output so reset meets m_axis_tvalid high
          wait_cycles($urandom_range(400, 2500));
          sink.stall_pct = 100;
          for (int i = 0; i < 4000 && !rec_vif.drv_cb.tvalid; i++) wait_cycles(1);
          if (!rec_vif.drv_cb.tvalid) sb.fail("no record waiting when reset was applied");
          llr.abandon = 1;
          apb.abandon = 1;
        end
      join
      llr.abandon = 0;
      apb.abandon = 0;
      llr.idle();
      apb.idle();
      sb.expected_items.delete();
      sys_vif.drv_cb.rst_drive_n <= 1'b0;
      wait_cycles(4);
      sink.stall_pct = 10;

      // Setup phase and first beat presented while reset is still low
      item = bpb_job_item::coded(1, 33, 0, 8, 0, $urandom, 10.0, 2.0);
      sb.expected_items.push_back(item);
      apb_vif.drv_cb.psel <= 1'b1;
      apb_vif.drv_cb.penable <= 1'b0;
      apb_vif.drv_cb.pwrite <= 1'b0;
      apb_vif.drv_cb.paddr <= `BPB_REG_ID;
      llr_vif.drv_cb.tvalid <= 1'b1;
      llr_vif.drv_cb.tdata <= item.beats[0];
      llr_vif.drv_cb.tuser <= item.tuser();
      llr_vif.drv_cb.tlast <= 1'b0;
      wait_cycles(1);
      sys_vif.drv_cb.rst_drive_n <= 1'b1;
      apb_vif.drv_cb.penable <= 1'b1;
      wait_cycles(1);

      // First edge after reset: both transfers must have completed
      apb.idle();
      if (!llr_vif.drv_cb.tready) sb.fail("s_axis_tready low in the first cycle after reset");
      if (!apb_vif.drv_cb.pready) sb.fail("pready low in the first cycle after reset");
      if (apb_vif.drv_cb.prdata != `BPB_ID_VALUE)
        sb.fail($sformatf("ID read in the first cycle after reset gave %08h", apb_vif.drv_cb.prdata
                ));
      for (int b = 1; b < BEATS; b++) begin
        llr_vif.drv_cb.tvalid <= 1'b1;
        llr_vif.drv_cb.tdata  <= item.beats[b];
        llr_vif.drv_cb.tlast  <= (b == BEATS - 1);
        do wait_cycles(1); while (!llr_vif.drv_cb.tready);
      end
      llr.idle();
      if (!sb.post_reset_beat || !sb.post_reset_apb)
        sb.fail("the first edge after reset saw no beat or no APB access");

      // Normal traffic after the reset
      for (int c = 0; c < 4; c++) apb.configure_commit(c, make_cfg(200 + c, 64, 1 << c, 8));
      for (int j = 0; j < 8; j++) begin
        int c;
        c = j % 4;
        send(bpb_job_item::coded(c, next_tag(c), 200 + c, 64, c, $urandom, 8.0, 2.5));
      end
      drain_and_check();
      if (sb.model.endings[END_DECODED] + sb.model.endings[END_CRC_FAIL] == 0)
        sb.fail("nothing decoded after the reset");
    endtask

    task test_unconfigured();
      bpb_job_item item;
      bit [31:0] value;
      apb.read(ctx_reg(5, `BPB_CTX_ACT_CFG), value);
      apb.read(ctx_reg(5, `BPB_CTX_STATUS), value);
      item = bpb_job_item::coded(5, 7, 0, 8, 0, $urandom, 10.0, 2.0);
      send(item);
      drain_and_check();
      if (sb.model.endings[END_DECODED] != 1) sb.fail("the unconfigured job did not decode");
    endtask

    // Periods of one MIB per context, combined over depth 2 to 4, with gaps,
    // flushes and re-commits that empty the store
    task test_combine();
      bit [31:0] mib[NUM_CTX];
      int sfn0[NUM_CTX], tag0[NUM_CTX], period[NUM_CTX], nu[NUM_CTX];
      bpb_cfg_t cfgs[NUM_CTX];
      int jobs;
      if (!$value$plusargs("jobs=%d", jobs)) jobs = 64;
      for (int c = 0; c < 4; c++) begin
        int lmax;
        lmax = random_lmax();
        nu[c] = $urandom_range(3);
        mib[c] = $urandom;
        sfn0[c] = $urandom_range(1023);
        tag0[c] = $urandom_range(511);
        period[c] = 0;
        cfgs[c] = make_cfg($urandom_range(1007), lmax, 1 << nu[c], 8, 2 + c % 3, 1'(c / 2));
        if (c == 3) begin
          // Known SFN bits 9 to 4 advance with the tag and prune hypotheses
          cfgs[c].kmask = put_sfn('0, 10'h3F0) | 32'h0000_0001;
          cfgs[c].kval  = put_sfn('0, 10'(sfn0[c])) | (mib[c] & 32'h1);
        end
        apb.configure_commit(c, cfgs[c]);
      end
      for (int j = 0; j < jobs; j++) begin
        int c, tag, action;
        bit [31:0] pay;
        bpb_job_item item;
        c = j % 4;
        action = $urandom_range(19);
        if (action == 0) apb.flush(c);
        if (action == 1) begin
          apb.commit(c);
          if (c == 3) begin
            // The committed known SFN now describes the next period sent
            cfgs[c].kval = put_sfn('0, 10'(sfn0[c] + 2 * period[c])) | (mib[c] & 32'h1);
            apb.configure_commit(c, cfgs[c]);
          end
        end
        if (action == 2) period[c]++;
        tag = (tag0[c] + period[c]) % 512;
        pay = put_sfn(mib[c], 10'(sfn0[c] + 2 * period[c]));
        item = bpb_job_item::coded(
            c,
            tag,
            int'(cfgs[c].cell_id),
            lmax_value(
                cfgs[c].lmax
            ),
            nu[c],
            pay,
            2.0,
            0.5 * $urandom_range(
                6, 16)
        );
        if (action == 3) begin
          // An abort invalidates the store slots of the jobs it ends
          fork
            send(item);
            begin
              wait_cycles($urandom_range(1, 1500));
              apb.abort(c);
            end
          join
        end else begin
          send(item);
        end
        period[c]++;
      end
      drain_and_check();
      begin
        int multi;
        multi = 0;
        foreach (sb.model.finished[i])
        if (sb.model.finished[i].seen[`BPB_REC_PASSES_RUN] > 1) multi++;
        $display("%0d of %0d jobs ran more than one pass", multi, sb.model.finished.size());
        if (multi == 0) sb.fail("no job combined stored periods");
      end
    endtask

    // Length and tuser faults of a kind, with lengths around 107 to 109 favoured
    static function void inject_random(bpb_job_item item, int kind);
      int length;
      bit [11:0] other;
      length = BEATS;
      if (kind == INJ_SHORT || (kind >= INJ_TUSER && $urandom_range(2) == 0))
        length = ($urandom_range(1) != 0) ? 107 : $urandom_range(1, 106);
      else if (kind == INJ_LONG || (kind >= INJ_TUSER && $urandom_range(1) == 0))
        length = ($urandom_range(1) != 0) ? 109 : $urandom_range(110, 116);
      if (length < BEATS) item.make_short(length);
      if (length > BEATS) item.make_long(length);
      if (kind == INJ_TUSER && length > 1) begin
        other = item.tuser() ^ 12'(1 << $urandom_range(11));
        item.make_tuser($urandom_range(1, (length < BEATS ? length : BEATS) - 1), other);
      end
    endfunction

    // Random error injection and aborts
    task test_errors();
      int jobs;
      int cells[NUM_CTX];
      if (!$value$plusargs("jobs=%d", jobs)) jobs = 60;
      apb.write(`BPB_REG_IRQ_ENABLE, 32'hF);
      for (int c = 0; c < NUM_CTX; c++) begin
        cells[c] = $urandom_range(1007);
        apb.configure_commit(c, make_cfg(cells[c], 8, 1 << c, $urandom_range(1, 8)));
      end
      for (int j = 0; j < jobs; j++) begin
        int c, kind;
        bpb_job_item item;
        c = $urandom_range(3);
        item = bpb_job_item::coded(c, next_tag(c), cells[c], 8, c, $urandom, 8.0, 3.0);
        kind = $urandom_range(6);
        inject_random(item, kind);
        if (kind >= 5) begin
          // Abort while the job streams or waits its turn
          fork
            send(item);
            begin
              wait_cycles($urandom_range(1, 400));
              apb.abort(c);
            end
          join
          while (sb.model.ctx_jobs[c].size() > 0) wait_cycles(1);
        end else begin
          send(item);
        end

        // Interrupt status seen and cleared now and then
        if ($urandom_range(3) == 0) begin
          bit [31:0] status;
          apb.read(`BPB_REG_IRQ_STATUS, status);
          apb.write(`BPB_REG_IRQ_STATUS, 32'(status & 4'($urandom)));
        end
      end
      drain_and_check();

      // Directed jobs for the pairs of kind and length that are still empty
      for (int kind = INJ_SHORT; kind <= INJ_ABORT; kind++) begin
        for (int bin = 0; bin < 6; bin++) begin
          if (!bpb_scoreboard::required_bin(kind, bin) || sb.hits[kind][bin] != 0) continue;
          directed_error(kind, bin, cells);
        end
      end
      drain_and_check();
      if (sb.empty_required_bins() != 0)
        sb.fail($sformatf(
                "%0d pairs of error kind and length were never hit", sb.empty_required_bins()));
    endtask

    // One job of an error kind with a length in a bin of the cross
    task directed_error(int kind, int bin, int cells[NUM_CTX]);
      int lengths[6] = '{1, 60, 107, 108, 109, 112};
      int c, length;
      bpb_job_item item;
      c = $urandom_range(3);
      length = lengths[bin];
      item = bpb_job_item::coded(c, next_tag(c), cells[c], 8, c, $urandom, 8.0, 3.0);
      if (length < BEATS) item.make_short(length);
      if (length > BEATS) item.make_long(length);
      if (kind == INJ_TUSER) item.make_tuser(50, item.tuser() ^ 12'h008);
      if (kind == INJ_ABORT && length == 1) begin
        // A one-beat job ends at once, so it waits behind a job of its
        // context being decoded and the abort ends both
        send(bpb_job_item::coded(c, next_tag(c), cells[c], 8, c, $urandom, 8.0, 3.0));
        send(item);
        apb.abort(c);
      end else if (kind == INJ_ABORT) begin
        // Aborted while it streams, so it ends ABORTED whatever its length
        fork
          send(item);
          begin
            while (item.job == null || item.job.beat_count < 40) wait_cycles(1);
            apb.abort(c);
          end
        join
      end else begin
        send(item);
      end
      drain_and_check();
    endtask

    // Register map, strobes, refused commits and interrupts
    task test_regs();
      bit [31:0] value;
      bit err;
      bpb_cfg_t bad[7];
      apb.read(`BPB_REG_ID, value);
      apb.read(`BPB_REG_VERSION, value);
      apb.write(`BPB_REG_ID, 32'h1234_5678);
      apb.read(12'h01C, value);
      apb.write(12'h038, 32'hFFFF_FFFF);
      apb.read(ctx_reg(3, 6'h28), value);
      apb.read(12'h300, value);
      apb.read(12'hFFC, value);
      apb.write(ctx_reg(2, `BPB_CTX_STATUS), 32'hFFFF_FFFF);
      apb.write(ctx_reg(2, `BPB_CTX_ACT_CFG), 32'hFFFF_FFFF);
      apb.read(ctx_reg(2, `BPB_CTX_CMD), value);
      apb.read(`BPB_REG_CNT_CTRL, value);
      apb.write(ctx_reg(4, `BPB_CTX_CFG), 32'hFFFF_FFFF);
      apb.read(ctx_reg(4, `BPB_CTX_CFG), value);
      apb.write(ctx_reg(4, `BPB_CTX_CFG), 32'h0000_0000, 4'b0101);
      apb.read(ctx_reg(4, `BPB_CTX_CFG), value);
      apb.write(ctx_reg(4, `BPB_CTX_KMASK), 32'hA5A5_5A5A, 4'b1001);
      apb.read(ctx_reg(4, `BPB_CTX_KMASK), value);
      apb.write(`BPB_REG_IRQ_ENABLE, 32'hF);

      // Each rule of the commit check, then a valid commit
      bad[0] = make_cfg(1008, 8, 1, 8);
      bad[1] = make_cfg(5, 8, 1, 0);
      bad[2] = make_cfg(5, 8, 1, 9);
      bad[3] = make_cfg(5, 8, 1, 8, 0);
      bad[4] = make_cfg(5, 8, 0, 8);
      bad[5] = make_cfg(5, 4, 32'h10, 8);
      bad[6] = make_cfg(5, 8, 32'h03, 8, 2);
      foreach (bad[i]) begin
        apb.configure_commit(i, bad[i]);
        apb.read(ctx_reg(i, `BPB_CTX_STATUS), value);
        apb.read(`BPB_REG_COMMIT_ERR, value);
        apb.read(`BPB_REG_IRQ_STATUS, value);
      end
      apb.write(ctx_reg(7, `BPB_CTX_CFG), 32'h0000_3000);
      apb.commit(7);
      apb.write(ctx_reg(7, `BPB_CTX_CFG), 32'h0058_1000 | 32'd999);
      apb.write(ctx_reg(7, `BPB_CTX_CFG), 32'h0001_0000, 4'b0100);
      apb.commit(7);
      apb.read(ctx_reg(7, `BPB_CTX_CFG), value);
      apb.write(ctx_reg(7, `BPB_CTX_CFG), 32'h0041_0000 | 32'd999);
      apb.commit(7);
      apb.read(ctx_reg(7, `BPB_CTX_ACT_CFG), value);
      apb.read(ctx_reg(7, `BPB_CTX_STATUS), value);
      apb.read(`BPB_REG_IRQ_STATUS, value);
      apb.write(`BPB_REG_COMMIT_ERR, 32'h0000_0055);
      apb.read(`BPB_REG_COMMIT_ERR, value);
      apb.write(`BPB_REG_IRQ_STATUS, 32'h0000_0002);
      apb.read(`BPB_REG_IRQ_STATUS, value);
      apb.write(`BPB_REG_COMMIT_ERR, 32'h0000_00FF);
      for (int c = 0; c < NUM_CTX; c++) apb.read(ctx_reg(c, `BPB_CTX_STATUS), value);

      // Records set RECORD and count, CNT_CTRL clears
      apb.configure_commit(0, make_cfg(44, 8, 1, 4));
      send(bpb_job_item::coded(0, 3, 44, 8, 0, $urandom, 12.0, 0.0));
      drain_and_check();
      apb.read(`BPB_REG_IRQ_STATUS, value);
      apb.write(`BPB_REG_CNT_CTRL, 32'h1);
      apb.read(`BPB_REG_CNT_ACCEPT, value);
      apb.write(`BPB_REG_IRQ_STATUS, 32'hF);
      apb.write(`BPB_REG_IRQ_ENABLE, 32'h0);
      drain_and_check();
    endtask

    task run(string test);
      fork
        sink.run();
      join_none
      llr.idle();
      apb.idle();
      reset_dut();
      run_test(test);
      finish(test);
    endtask

    virtual task run_test(string test);
      case (test)
        "smoke": test_smoke();
        "cases": test_cases();
        "cases_cfg": test_cases_cfg();
        "lists": test_lists();
        "known_b2b": test_known_b2b();
        "fullscale": test_extremes("dv/tests/cases/fullscale.txt");
        "allzero": test_extremes("dv/tests/cases/allzero.txt");
        "length": test_length();
        "combine": test_combine();
        "throughput": test_throughput();
        "reset": test_reset();
        "unconfigured": test_unconfigured();
        "errors": test_errors();
        "regs": test_regs();
        default: $fatal(1, "unknown test '%s'", test);
      endcase
    endtask
  endclass

endpackage
