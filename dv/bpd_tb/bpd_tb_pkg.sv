// Stimulus, drivers and ledger scoreboard of the bpd_top testbench

package bpd_tb_pkg;
  import bpd_model_dec_pkg::*;
  import bpd_model_pkg::*;

  `include "bpd_defs.vh"

  function automatic bit [11:0] ctx_reg(int ctx, bit [6:0] offset);
    return 12'(`BPD_REG_CTX_BASE + `BPD_REG_CTX_STRIDE * ctx + offset);
  endfunction

  // Soft-bit noise and clamping
  function automatic real gauss(real sigma);
    real u1, u2;
    if (sigma <= 0.0) return 0.0;
    u1 = (real'($urandom()) + 1.0) / 4294967297.0;
    u2 = real'($urandom()) / 4294967296.0;
    return sigma * $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function automatic int clamp6(real value);
    int v = $rtoi(value >= 0.0 ? value + 0.5 : value - 0.5);
    if (v > 31) return 31;
    if (v < -32) return -32;
    return v;
  endfunction

  // A DCI placed into an occasion
  typedef struct {
    int job;
    int al_code;
    int f;
    int a;
    bit [15:0] rnti;
    bit [139:0] payload;
  } bpd_dci_t;

  // One occasion as the upstream sends it
  class bpd_occ_item;
    int ctx;
    int tag;
    int slotnum;
    int llrs[];
    bit [71:0] beats[$];
    bit [14:0] tusers[$];
    bit lasts[$];
    bpd_dci_t dcis[$];
    bpd_expansion expansion;

    // Empty occasion of n_cce CCEs, zero or noise
    function new(int ctx_in, int tag_in, int slotnum_in, int n_cce, real noise = 0.0);
      ctx = ctx_in;
      tag = tag_in & 15;
      slotnum = slotnum_in;
      llrs = new[108 * n_cce];
      foreach (llrs[i]) llrs[i] = clamp6(gauss(noise));
    endfunction

    function bit [14:0] tuser();
      return {4'(tag), 8'(slotnum), 3'(ctx)};
    endfunction

    // DCI on one job's candidate with amplitude and noise
    function void place(bpd_cfg_t c, int job_idx, bit [15:0] rnti, int amp, real sigma,
                        bit [139:0] payload = '0, bit random_payload = 1);
      bpd_job_t job = expansion.jobs[job_idx];
      bpd_dci_t dci;
      bit cw[];
      if (random_payload)
        for (int i = 0; i < 140; i++) payload[i] = (i < job.a) ? 1'($urandom()) : 1'b0;
      bpd_encode_dci(payload, job.a, rnti, 1 << job.al_code, job.cinit, cw);
      foreach (cw[i]) llrs[108*job.f+i] = clamp6(real'(cw[i] ? -amp : amp) + gauss(sigma));
      dci.job = job_idx;
      dci.al_code = job.al_code;
      dci.f = job.f;
      dci.a = job.a;
      dci.rnti = rnti;
      dci.payload = payload;
      dcis.push_back(dci);
    endfunction

    function bit overlaps(int f, int al_code);
      foreach (dcis[d])
        if (f < dcis[d].f + (1 << dcis[d].al_code) && dcis[d].f < f + (1 << al_code)) return 1;
      return 0;
    endfunction

    // Up to count DCIs on random jobs whose CCEs are still free
    function int place_random(bpd_cfg_t c, int count, int amp, real sigma);
      int order[$];
      int placed = 0;
      foreach (expansion.jobs[j]) order.push_back(j);
      order.shuffle();
      foreach (order[o]) begin
        bpd_job_t job = expansion.jobs[order[o]];
        int picks[$];
        if (placed >= count) break;
        if (overlaps(job.f, job.al_code)) continue;
        for (int i = 0; i < 4; i++) if (job.mask[i]) picks.push_back(i);
        if (picks.size() == 0) continue;
        place(c, order[o], cfg_rnti(c, picks[$urandom_range(picks.size()-1)]), amp, sigma);
        placed++;
      end
      return placed;
    endfunction

    // Beats from the llrs bits, tlast on the last one
    function void frame();
      beats.delete();
      tusers.delete();
      lasts.delete();
      for (int b = 0; b < llrs.size() / 12; b++) begin
        bit [71:0] data;
        for (int k = 0; k < 12; k++) data[6*k+:6] = 6'(llrs[12*b+k]);
        beats.push_back(data);
        tusers.push_back(tuser());
        lasts.push_back(b == llrs.size() / 12 - 1);
      end
    endfunction

    // Malformed variants
    function void cut(int count);
      while (beats.size() > count) begin
        void'(beats.pop_back());
        void'(tusers.pop_back());
        void'(lasts.pop_back());
      end
      foreach (lasts[b]) lasts[b] = (b == beats.size() - 1);
    endfunction

    function void stretch(int extra);
      for (int i = 0; i < extra; i++) begin
        beats.push_back(72'($urandom()));
        tusers.push_back(tuser());
        lasts.push_back(0);
      end
      foreach (lasts[b]) lasts[b] = (b == beats.size() - 1);
    endfunction

    function string text();
      return $sformatf("ctx %0d tag %0d slot %0d beats %0d dcis %0d", ctx, tag, slotnum,
                       beats.size(), dcis.size());
    endfunction
  endclass

  // Soft-bit stream driver with random tvalid gaps
  class bpd_soft_driver;
    virtual bpd_soft_if vif;
    int gap_pct = 0;
    bit abandon;

    function new(virtual bpd_soft_if soft_vif);
      vif = soft_vif;
    endfunction

    task idle();
      vif.drv_cb.tvalid <= 1'b0;
      vif.drv_cb.tlast <= 1'b0;
      vif.drv_cb.tdata <= '0;
      vif.drv_cb.tuser <= '0;
    endtask

    task put(bpd_occ_item item, int b);
      vif.drv_cb.tvalid <= 1'b1;
      vif.drv_cb.tdata <= item.beats[b];
      vif.drv_cb.tuser <= item.tusers[b];
      vif.drv_cb.tlast <= item.lasts[b];
    endtask

    // Beats first to last - 1; returns with tvalid low
    task send_range(bpd_occ_item item, int first, int last);
      for (int b = first; b < last && !abandon; b++) begin
        while (gap_pct > 0 && $urandom_range(99) < gap_pct && !abandon) begin
          idle();
          @(vif.drv_cb);
        end
        put(item, b);
        do @(vif.drv_cb); while (!vif.drv_cb.tready && !abandon);
      end
      idle();
    endtask

    task send(bpd_occ_item item);
      send_range(item, 0, item.beats.size());
    endtask
  endclass

  // APB4 master
  class bpd_apb_driver;
    virtual bpd_apb_if vif;
    bit busy;
    bit abandon;

    function new(virtual bpd_apb_if apb_vif);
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

    // Setup phase now, access phase at the next edge
    task setup(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb);
      vif.drv_cb.psel <= 1'b1;
      vif.drv_cb.penable <= 1'b0;
      vif.drv_cb.pwrite <= write;
      vif.drv_cb.paddr <= addr;
      vif.drv_cb.pwdata <= write ? wdata : 32'h0;
      vif.drv_cb.pstrb <= write ? strb : 4'h0;
      vif.drv_cb.pprot <= 3'(addr[4:2]);
    endtask

    task access(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                output bit [31:0] rdata, output bit err);
      while (busy) @(vif.drv_cb);
      busy = 1;
      @(vif.drv_cb);
      setup(write, addr, wdata, strb);
      @(vif.drv_cb);
      vif.drv_cb.penable <= 1'b1;
      do @(vif.drv_cb); while (!vif.drv_cb.pready && !abandon);
      rdata = vif.drv_cb.prdata;
      err = vif.drv_cb.pslverr;
      idle();
      busy = 0;
    endtask

    task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      bit [31:0] rdata;
      bit err;
      access(1, addr, data, strb, rdata, err);
    endtask

    task read(bit [11:0] addr, output bit [31:0] data);
      bit err;
      access(0, addr, '0, '0, data, err);
    endtask

    task write_cfg(int ctx, bpd_cfg_t c);
      for (int i = 0; i < CFG_WORDS; i++) write(ctx_reg(ctx, 7'(4 * i)), cfg_word(c, i));
    endtask

    task command(int ctx, bit commit, bit abort);
      write(ctx_reg(ctx, `BPD_CTX_CMD), {30'b0, abort, commit});
    endtask
  endclass

  // Record sink with random backpressure
  class bpd_rec_sink;
    virtual bpd_rec_if vif;
    int stall_pct = 0;
    bit manual;

    function new(virtual bpd_rec_if rec_vif);
      vif = rec_vif;
    endfunction

    task run();
      forever begin
        @(vif.drv_cb);
        if (!manual) vif.drv_cb.tready <= ($urandom_range(99) >= stall_pct);
      end
    endtask
  endclass

  // All ports at one clock edge
  class bpd_edge;
    longint cycle;
    bit beat;
    bit [71:0] s_data;
    bit [14:0] s_user;
    bit s_last;
    bit m_beat;
    bit m_ready;
    bit [63:0] m_data;
    bit m_last;
    bit apb;
    bit pwrite;
    bit [11:0] paddr;
    bit [31:0] pwdata;
    bit [3:0] pstrb;
    bit [31:0] prdata;
    bit pslverr;
  endclass

  // An abort as seen at the ports
  class bpd_abort_note;
    longint cycle;
    int ctx;
    bpd_occ occs[$];
    bit backpressured;
    bit done;
  endclass

  // Ledger of accepted occasions against records and counters
  class bpd_scoreboard;
    bpd_model model;
    bpd_occ occs[$];
    bpd_occ current;
    bit [63:0] rec_beats[$];
    bpd_abort_note aborts[$];
    int next_id;
    int errors;
    int dropped_by_reset;
    bit in_reset = 1;
    bit abort_deadline_check;
    longint cycle;

    // Outcomes as counted since the last reset or counter clear
    longint n_occ, n_complete, n_aborted, n_malformed, n_decodes, n_detect;
    longint n_skipped, n_merged, n_dups, n_overflow;

    // Interrupt causes since their last clear; ABORT_DONE is left open when
    // every occasion of an abort still ended COMPLETE or MALFORMED
    bit [4:0] irq_expected;
    bit [4:0] irq_dont_care;

    // Figures
    longint worst_latency;
    longint worst_abort;
    int aborts_done;
    int aborted_with_decodes;

    int cov_reason;
    int cov_length;
    covergroup cg_malformed;
      option.per_instance = 1;
      cp_reason: coverpoint cov_reason {bins reason[] = {[1 : 5]};}
      cp_length: coverpoint cov_length {
        bins one_beat = {0}; bins short_occ = {1}; bins exact = {2}; bins long_occ = {3};
      }
      x_reason_length: cross cp_reason, cp_length;
    endgroup

    int cov_status;
    covergroup cg_outcome;
      option.per_instance = 1;
      cp_status: coverpoint cov_status {bins status[] = {[1 : 3]};}
    endgroup

    function new();
      model = new();
      cg_malformed = new();
      cg_outcome = new();
      clear_counts();
    endfunction

    function void fail(string text);
      errors++;
      $display("ERROR: scoreboard @%0d: %s", cycle, text);
      if (errors >= 20) $fatal(1, "too many errors\nTEST FAILED");
    endfunction

    function void clear_counts();
      n_occ = 0;
      n_complete = 0;
      n_aborted = 0;
      n_malformed = 0;
      n_decodes = 0;
      n_detect = 0;
      n_skipped = 0;
      n_merged = 0;
      n_dups = 0;
      n_overflow = 0;
    endfunction

    function int open_count();
      int n = 0;
      foreach (occs[i]) if (!occs[i].closed) n++;
      return n;
    endfunction

    function bpd_occ last_occ();
      return occs.size() ? occs[$] : null;
    endfunction

    // Reset: every open occasion ends without a record
    function void on_reset();
      foreach (occs[i]) if (!occs[i].closed) dropped_by_reset++;
      occs.delete();
      current = null;
      rec_beats.delete();
      aborts.delete();
      model.reset();
      clear_counts();
      irq_expected = 0;
      irq_dont_care = 0;
    endfunction

    function void on_edge(bpd_edge e, bit rst_n);
      cycle = e.cycle;
      if (!rst_n) begin
        if (!in_reset) on_reset();
        in_reset = 1;
        return;
      end
      in_reset = 0;
      if (e.beat) on_beat(e);
      if (e.m_beat) on_rec_beat(e);
      foreach (aborts[a]) if (!aborts[a].done && !e.m_ready) aborts[a].backpressured = 1;
      if (e.apb) on_apb(e);
    endfunction

    // Soft-bit beats
    function void on_beat(bpd_edge e);
      bpd_occ o = current;
      int b;
      if (o == null) begin
        o = new();
        o.id = next_id++;
        o.ctx = int'(e.s_user[`BPD_TUSER_CTX]);
        o.slotnum = e.s_user[`BPD_TUSER_SLOTNUM];
        o.tag = e.s_user[`BPD_TUSER_TAG];
        o.tuser = e.s_user;
        o.snap = model.active[o.ctx];
        o.gen = model.gen[o.ctx];
        o.first_cycle = cycle;
        o.expected_beats = 9 * cfg_ncce(o.snap);
        if (cfg_enable(o.snap) && o.slotnum <= 159) o.expansion = new(o.snap, int'(o.slotnum));
        occs.push_back(o);
        current = o;
        n_occ++;
      end
      b = o.beats++;
      if (!o.aborted_streaming) begin
        if (b < o.expected_beats)
          for (int k = 0; k < 12; k++) o.llrs.push_back(int'($signed(e.s_data[6*k+:6])));
        if (b > 0 && e.s_user != o.tuser) o.tuser_bad = 1;
        if (e.s_last && b < o.expected_beats - 1) o.early = 1;
        if (!e.s_last && b == o.expected_beats - 1) o.late = 1;
      end
      if (e.s_last) begin
        o.ended = 1;
        o.last_cycle = cycle;
        current = null;
        if (!o.aborted_streaming) begin
          o.finish_framing();
          o.predict();
          if (o.reason != 0) begin
            cov_reason = o.reason;
            cov_length = (o.beats == 1) ? 0 : (o.beats < o.expected_beats) ? 1 :
                (o.beats == o.expected_beats) ? 2 : 3;
            cg_malformed.sample();
          end
        end
      end
    endfunction

    // Records
    function void on_rec_beat(bpd_edge e);
      rec_beats.push_back(e.m_data);
      if (rec_beats.size() > 4) begin
        fail("record longer than four beats");
        rec_beats.delete();
        return;
      end
      if (!e.m_last) return;
      if (rec_beats[0][`BPD_REC_TYPE] == `BPD_REC_DETECTION && rec_beats.size() == 4)
        on_detection({rec_beats[3], rec_beats[2], rec_beats[1], rec_beats[0]});
      else if (rec_beats[0][`BPD_REC_TYPE] == `BPD_REC_OCCASION && rec_beats.size() == 2)
        on_occasion({rec_beats[1], rec_beats[0]});
      else fail($sformatf("record of type %0d with %0d beats", rec_beats[0][3:0], rec_beats.size()));
      rec_beats.delete();
    endfunction

    // Oldest occasion of the context without its occasion record
    function bpd_occ owner(bit [63:0] beat0);
      int ctx = int'(beat0[`BPD_REC_CTX]);
      foreach (occs[i]) if (!occs[i].closed && occs[i].ctx == ctx) return occs[i];
      fail($sformatf("record of context %0d with no open occasion: %h", ctx, beat0));
      return null;
    endfunction

    function bit header_ok(bpd_occ o, bit [63:0] beat0);
      bit [63:0] want = o.header(beat0[3:0]);
      if (beat0[22:0] == want[22:0]) return 1;
      fail($sformatf(
           "record header %h, expected gen %0d tag %0d slot %0d of occasion %0d (order or generation)",
           beat0[22:0], o.gen, o.tag, o.slotnum, o.id));
      return 0;
    endfunction

    // Only ABORTED records may pass earlier occasions
    function void check_retire_order(bpd_occ o);
      foreach (occs[i]) begin
        if (occs[i] == o) break;
        if (!occs[i].closed && !occs[i].aborted)
          fail($sformatf("record of occasion %0d (ctx %0d) passed occasion %0d (ctx %0d)", o.id,
                         o.ctx, occs[i].id, occs[i].ctx));
      end
    endfunction

    function void on_detection(bit [255:0] rec);
      bpd_occ o = owner(rec[63:0]);
      int k;
      if (o == null || !header_ok(o, rec[63:0])) return;
      k = o.det_seen;
      if (!o.predicted || o.reason != 0) begin
        fail($sformatf("detection record for occasion %0d, which decodes nothing", o.id));
        return;
      end
      if (k >= o.det_expected.size()) begin
        fail($sformatf("extra detection record %0d of occasion %0d: %h", k, o.id, rec));
        return;
      end
      if (rec != o.det_expected[k]) begin
        fail($sformatf("detection %0d of occasion %0d\n  seen     %h\n  expected %h", k, o.id,
                       rec, o.det_expected[k]));
      end else begin
        bpd_job_t job = o.expansion.jobs[o.det_job[k]];
        int idx = int'(rec[`BPD_DET_RNTI_IDX]);
        if (!job.mask[idx] || rec[`BPD_DET_RNTI] != cfg_rnti(o.snap, idx))
          fail($sformatf("detection of occasion %0d reports RNTI %0d outside its mask", o.id, idx));
      end
      check_retire_order(o);
      o.det_seen++;
      n_detect++;
    endfunction

    function void on_occasion(bit [127:0] rec);
      bpd_occ o = owner(rec[63:0]);
      int status;
      string why;
      if (o == null || !header_ok(o, rec[63:0])) return;
      status = int'(rec[`BPD_OCC_STATUS]);

      if (status == `BPD_ST_ABORTED) begin
        if (!o.aborted) fail($sformatf("ABORTED record for occasion %0d, never aborted", o.id));
        else begin
          why = o.check_aborted(rec);
          if (why != "") fail($sformatf("ABORTED record of occasion %0d: %s (%h)", o.id, why, rec));
          if (rec[`BPD_OCC_DECODED] != 0) aborted_with_decodes++;
        end
      end else begin
        if (!o.ended || !o.predicted)
          fail($sformatf("occasion %0d ended %0d before its tlast", o.id, status));
        else if (rec != o.occ_expected)
          fail($sformatf("occasion record of occasion %0d\n  seen     %h\n  expected %h", o.id, rec,
                         o.occ_expected));
        else if (o.det_seen != o.dets)
          fail($sformatf("occasion %0d closed after %0d of %0d detection records", o.id,
                         o.det_seen, o.dets));
        check_retire_order(o);
      end

      o.closed = 1;
      o.status_seen = status;
      o.close_cycle = cycle;
      cov_status = status;
      cg_outcome.sample();
      case (status)
        `BPD_ST_COMPLETE: n_complete++;
        `BPD_ST_ABORTED: n_aborted++;
        default: n_malformed++;
      endcase
      n_decodes += rec[`BPD_OCC_DECODED];
      n_skipped += rec[`BPD_OCC_SKIPPED];
      n_merged += rec[`BPD_OCC_MERGED];
      n_dups += rec[`BPD_OCC_DUPLICATES];
      n_overflow += rec[`BPD_OCC_OVERFLOW];
      irq_expected[`BPD_IRQ_RECORD] = 1;
      if (status == `BPD_ST_MALFORMED) irq_expected[`BPD_IRQ_MALFORMED] = 1;
      if (rec[`BPD_OCC_OVERFLOW] != 0) irq_expected[`BPD_IRQ_OVERFLOW] = 1;
      if (o.ended && o.last_cycle < cycle && cycle - o.last_cycle > worst_latency &&
          status == `BPD_ST_COMPLETE)
        worst_latency = cycle - o.last_cycle;

      // Abort completion
      foreach (aborts[a]) begin
        bit all_closed = 1;
        bit any_aborted = 0;
        if (aborts[a].done) continue;
        foreach (aborts[a].occs[i]) begin
          if (!aborts[a].occs[i].closed) all_closed = 0;
          if (aborts[a].occs[i].status_seen == `BPD_ST_ABORTED) any_aborted = 1;
        end
        if (!all_closed) continue;
        aborts[a].done = 1;
        aborts_done++;
        if (cycle - aborts[a].cycle > worst_abort) worst_abort = cycle - aborts[a].cycle;
        if (abort_deadline_check && !aborts[a].backpressured && cycle - aborts[a].cycle > 96)
          fail($sformatf("abort of context %0d took %0d cycles to its last record",
                         aborts[a].ctx, cycle - aborts[a].cycle));
        if (any_aborted) irq_expected[`BPD_IRQ_ABORT_DONE] = 1;
        else irq_dont_care[`BPD_IRQ_ABORT_DONE] = 1;
      end
    endfunction

    // Register accesses
    function void on_apb(bpd_edge e);
      if (e.pwrite) begin
        bit err, do_commit, do_abort, clear;
        int ctx, refused;
        bit [4:0] irq_clear;
        model.write(e.paddr, e.pwdata, e.pstrb, err, ctx, do_commit, do_abort, refused, clear,
                    irq_clear);
        if (e.pslverr != err)
          fail($sformatf("pslverr %0d on write of %h, expected %0d", e.pslverr, e.paddr, err));
        irq_expected &= ~irq_clear;
        irq_dont_care &= ~irq_clear;
        if (clear) clear_counts();
        if (do_abort) abort(ctx);
        if (do_commit && refused != 0) irq_expected[`BPD_IRQ_COMMIT_ERR] = 1;
      end else begin
        bit [31:0] data, mask;
        bit err;
        model.read_expect(e.paddr, data, mask, err);
        if (e.pslverr != err || (e.prdata & mask) != (data & mask))
          fail($sformatf("read of %h gave %h err %0d, expected %h err %0d (mask %h)", e.paddr,
                         e.prdata, e.pslverr, data, err, mask));
      end
    endfunction

    function void abort(int ctx);
      bpd_abort_note note = new();
      note.cycle = cycle;
      note.ctx = ctx;
      foreach (occs[i])
        if (!occs[i].closed && occs[i].ctx == ctx) begin
          occs[i].aborted = 1;
          occs[i].abort_cycle = cycle;
          if (!occs[i].ended) occs[i].aborted_streaming = 1;
          note.occs.push_back(occs[i]);
        end
      if (note.occs.size() == 0) begin
        note.done = 1;
        irq_expected[`BPD_IRQ_ABORT_DONE] = 1;
      end
      aborts.push_back(note);
    endfunction

    // Final ledger
    function void report_open();
      foreach (occs[i])
        if (!occs[i].closed)
          fail($sformatf("occasion %0d (ctx %0d tag %0d) has no occasion record, %0d of %0d detections",
                         occs[i].id, occs[i].ctx, occs[i].tag, occs[i].det_seen, occs[i].dets));
    endfunction
  endclass

endpackage
