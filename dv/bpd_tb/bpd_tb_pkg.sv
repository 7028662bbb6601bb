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

    realtime return_time = -1.0;

    // Beats the driver saw taken, against the ledger's count
    longint taken;

    // Beats first to last - 1; returns with tvalid low. A call that does not
    // follow the previous one back to back first waits for an edge. A
    // freshly forked thread that drives at once has its drive applied one
    // edge late in Verilator, after the handshake it waits for.
    task send_range(bpd_occ_item item, int first, int last);
      if ($realtime != return_time) @(vif.drv_cb);
      for (int b = first; b < last && !abandon; b++) begin
        while (gap_pct > 0 && $urandom_range(99) < gap_pct && !abandon) begin
          idle();
          @(vif.drv_cb);
        end
        put(item, b);
        do @(vif.drv_cb); while (!vif.drv_cb.tready && !abandon);
        if (vif.drv_cb.tready) taken++;
      end
      idle();
      return_time = $realtime;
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

    // 0 random, 1 alternate, 2 one cycle in three, 3 random bursts, 4 low
    // for a cycle after every tlast, 5 low only while tvalid is high
    int pattern = 0;
    int phase;
    int burst;
    bit burst_ready;
    bit ready_now;

    function new(virtual bpd_rec_if rec_vif);
      vif = rec_vif;
    endfunction

    function bit next_ready();
      phase++;
      case (pattern)
        1: return phase % 2;
        2: return (phase % 3) == 0;
        3: begin
          if (burst == 0) begin
            burst_ready = !burst_ready;
            burst = burst_ready ? $urandom_range(1, 40) : $urandom_range(1, 300);
          end
          burst--;
          return burst_ready;
        end
        4: begin
          bit last_taken = vif.drv_cb.tvalid && vif.drv_cb.tlast && ready_now;
          ready_now = !last_taken && ($urandom_range(99) >= stall_pct);
          return ready_now;
        end
        5: return !vif.drv_cb.tvalid || $urandom_range(3) == 0;
        default: return $urandom_range(99) >= stall_pct;
      endcase
    endfunction

    task run();
      forever begin
        @(vif.drv_cb);
        if (!manual) vif.drv_cb.tready <= next_ready();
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
    bit irq;
    bit s_valid;
    bit s_ready;
    bit m_valid;
  endclass

  // An abort as seen at the ports
  class bpd_abort_note;
    longint cycle;
    int ctx;
    bpd_occ occs[$];
    bit backpressured;
    bit done;
    bit cleared_while_pending;
    int beats_after;
    longint last_aborted_cycle;
    // An abort that finds nothing sets ABORT_DONE by this cycle
    bit empty;
    longint due;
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

    // Interrupt causes since their last clear; a bit in irq_dont_care may
    // read either way because a clear met a set whose cycle is not exact
    bit [4:0] irq_expected;
    bit [4:0] irq_dont_care;
    longint irq_set_cycle[5];
    longint irq_change;

    // Counts before the events of the current edge, for reads and clears
    // that meet an increment
    longint edge_counts[10];

    // A record counts, and sets its interrupt bits, in the cycle after its
    // last beat
    longint pend_counts[10];
    bit [4:0] pend_irq;

    // Occasion slots owned after each of the last three edges
    int owned_hist[3];
    bit [7:0] owned_ctx_hist[3];
    bit first_beat_now;
    longint beats_total;
    bit trace = $test$plusargs("trace");
    longint last_write_cycle;
    longint live_reads;
    longint irq_checks;

    // Malformed reason against length class, as hit
    int mal_hits[6][4];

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
      abort_deadline_check = 1;
      foreach (irq_set_cycle[b]) irq_set_cycle[b] = -100;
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

    function void get_counts(output longint c[10]);
      c = '{n_occ, n_complete, n_aborted, n_malformed, n_decodes, n_detect, n_skipped, n_merged,
            n_dups, n_overflow};
    endfunction

    function void put_counts(longint c[10]);
      n_occ = c[0];
      n_complete = c[1];
      n_aborted = c[2];
      n_malformed = c[3];
      n_decodes = c[4];
      n_detect = c[5];
      n_skipped = c[6];
      n_merged = c[7];
      n_dups = c[8];
      n_overflow = c[9];
    endfunction

    // A slot is owned from the first beat until the occasion record has
    // left and the occasion has passed its tlast
    function int owned_count(output bit [7:0] per_ctx);
      int n = 0;
      per_ctx = 0;
      foreach (occs[i])
        if (!(occs[i].closed && occs[i].ended)) begin
          n++;
          per_ctx[occs[i].ctx] = 1;
        end
      return n;
    endfunction

    function string owned_text();
      string text = "";
      foreach (occs[i])
        if (!(occs[i].closed && occs[i].ended))
          text = {text, $sformatf(" occasion %0d ctx %0d beats %0d ended %0d closed %0d;", occs[i].id,
                                  occs[i].ctx, occs[i].beats, occs[i].ended, occs[i].closed)};
      return text;
    endfunction

    function bit abort_pending();
      foreach (aborts[a]) if (!aborts[a].done) return 1;
      return 0;
    endfunction

    function void apply_pending();
      longint c[10];
      get_counts(c);
      foreach (c[i]) c[i] += pend_counts[i];
      put_counts(c);
      foreach (pend_counts[i]) pend_counts[i] = 0;
      for (int b = 0; b < 5; b++) if (pend_irq[b]) irq_set(b);
      pend_irq = '0;
      foreach (aborts[a])
        if (aborts[a].empty && !aborts[a].done && cycle >= aborts[a].due) begin
          aborts[a].done = 1;
          if (aborts[a].cleared_while_pending) irq_dont_care[`BPD_IRQ_ABORT_DONE] = 1;
          else irq_set(`BPD_IRQ_ABORT_DONE);
        end
    endfunction

    // Interrupt status bookkeeping
    function void irq_set(int b);
      irq_expected[b] = 1;
      irq_dont_care[b] = 0;
      irq_set_cycle[b] = cycle;
      irq_change = cycle;
    endfunction

    // A set in the cycle of the clear wins; a set one cycle earlier may
    // still be on its way into the register, so that bit is left open
    function void irq_clear_bits(bit [4:0] bits);
      for (int b = 0; b < 5; b++) begin
        if (!bits[b]) continue;
        if (b == `BPD_IRQ_ABORT_DONE)
          foreach (aborts[a]) if (!aborts[a].done) aborts[a].cleared_while_pending = 1;
        if (irq_set_cycle[b] == cycle) continue;
        if (irq_set_cycle[b] == cycle - 1) irq_dont_care[b] = 1;
        else begin
          irq_expected[b] = 0;
          irq_dont_care[b] = 0;
        end
      end
      irq_change = cycle;
    endfunction

    function bit [4:0] irq_open_bits();
      bit [4:0] open = irq_dont_care;
      for (int b = 0; b < 5; b++) if (irq_set_cycle[b] >= cycle - 1) open[b] = 1;
      if (abort_pending()) open[`BPD_IRQ_ABORT_DONE] = 1;
      return open;
    endfunction

    // irq follows IRQ_STATUS AND IRQ_ENABLE once both have been still for
    // three cycles
    function void check_irq_line(bit irq);
      bit [4:0] en = model.irq_enable;
      bit [4:0] open = irq_dont_care;
      if (abort_pending()) open[`BPD_IRQ_ABORT_DONE] = 1;
      if (cycle - irq_change < 3 || (open & en) != 0) return;
      irq_checks++;
      if (irq != |(irq_expected & en))
        fail($sformatf("irq %0d with IRQ_STATUS %b and IRQ_ENABLE %b", irq, irq_expected, en));
    endfunction

    function void mal_report(output int missing);
      string line;
      missing = 0;
      $display("malformed cross (rows reason 1 to 5, columns one beat, short, exact, long):");
      for (int r = 1; r <= 5; r++) begin
        line = "";
        for (int l = 0; l < 4; l++) begin
          bit reachable = !((r == 3 && l == 0) || (r == 4 && l >= 2) || (r == 5 && l != 3));
          line = {line, $sformatf(" %5s", reachable ? $sformatf("%0d", mal_hits[r][l]) : "-")};
          if (reachable && mal_hits[r][l] == 0) missing++;
        end
        $display("  reason %0d:%s", r, line);
      end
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
      foreach (pend_counts[i]) pend_counts[i] = 0;
      pend_irq = '0;
      model.reset();
      clear_counts();
      irq_expected = 0;
      irq_dont_care = 0;
      foreach (irq_set_cycle[b]) irq_set_cycle[b] = -100;
      irq_change = cycle;
      owned_hist = '{0, 0, 0};
      owned_ctx_hist = '{0, 0, 0};
    endfunction

    function void on_edge(bpd_edge e, bit rst_n);
      cycle = e.cycle;
      if (!rst_n) begin
        if (!in_reset) on_reset();
        in_reset = 1;
        return;
      end
      in_reset = 0;
      if (trace && (e.beat || e.m_beat || e.apb || e.s_valid))
        $display("trace @%0d: beat %0d%0d%0d user %h last %0d | rec %0d %h last %0d | apb %0d w %0d %h %h %h",
                 cycle, e.beat, e.s_valid, e.s_ready, e.s_user, e.s_last, e.m_beat, e.m_data, e.m_last, e.apb,
                 e.pwrite, e.paddr, e.pwdata, e.prdata);
      get_counts(edge_counts);
      apply_pending();
      check_irq_line(e.irq);
      first_beat_now = 0;
      if (e.beat) on_beat(e);
      if (e.m_beat) on_rec_beat(e);
      foreach (aborts[a])
        if (!aborts[a].done) begin
          if (!e.m_ready) aborts[a].backpressured = 1;
          if (e.m_beat) aborts[a].beats_after++;
        end
      begin
        bit [7:0] per_ctx;
        int owned = owned_count(per_ctx);
        owned_hist = '{owned_hist[1], owned_hist[2], owned};
        owned_ctx_hist = '{owned_ctx_hist[1], owned_ctx_hist[2], per_ctx};
        if (owned > 4 && first_beat_now) fail($sformatf("first beat accepted with %0d occasions owned", owned - 1));
      end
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
        first_beat_now = 1;
      end
      b = o.beats++;
      beats_total++;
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
          if (trace)
            $display("trace @%0d: occasion %0d ctx %0d ended after %0d of %0d beats, reason %0d",
                     cycle, o.id, o.ctx, o.beats, o.expected_beats, o.reason);
          o.predict();
          if (o.reason != 0) begin
            cov_reason = o.reason;
            cov_length = (o.beats == 1) ? 0 : (o.beats < o.expected_beats) ? 1 :
                (o.beats == o.expected_beats) ? 2 : 3;
            cg_malformed.sample();
            mal_hits[cov_reason][cov_length]++;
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
      if (o.aborted)
        foreach (aborts[a])
          foreach (aborts[a].occs[i])
            if (aborts[a].occs[i] == o && aborts[a].beats_after > 20)
              fail($sformatf("detection record of occasion %0d sent %0d beats after its abort",
                             o.id, aborts[a].beats_after));
      o.det_seen++;
      o.det_cycle.push_back(cycle);
      pend_counts[5]++;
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
        if (o.must_abort)
          fail($sformatf("occasion %0d aborted while streaming or on its last beat ended %0d",
                         o.id, status));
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
        `BPD_ST_COMPLETE: pend_counts[1]++;
        `BPD_ST_ABORTED: pend_counts[2]++;
        default: pend_counts[3]++;
      endcase
      pend_counts[4] += rec[`BPD_OCC_DECODED];
      pend_counts[6] += rec[`BPD_OCC_SKIPPED];
      pend_counts[7] += rec[`BPD_OCC_MERGED];
      pend_counts[8] += rec[`BPD_OCC_DUPLICATES];
      pend_counts[9] += rec[`BPD_OCC_OVERFLOW];
      pend_irq[`BPD_IRQ_RECORD] = 1;
      if (status == `BPD_ST_MALFORMED) pend_irq[`BPD_IRQ_MALFORMED] = 1;
      if (rec[`BPD_OCC_OVERFLOW] != 0) pend_irq[`BPD_IRQ_OVERFLOW] = 1;
      if (o.ended && o.last_cycle < cycle && cycle - o.last_cycle > worst_latency &&
          status == `BPD_ST_COMPLETE)
        worst_latency = cycle - o.last_cycle;

      // Abort completion
      // Abort completion; a MALFORMED record of an aborted occasion keeps its
      // place in retire order, so it is outside the deadline
      foreach (aborts[a]) begin
        bit all_closed = 1;
        longint span;
        if (aborts[a].done) continue;
        foreach (aborts[a].occs[i]) begin
          if (!aborts[a].occs[i].closed) all_closed = 0;
          else if (aborts[a].occs[i].status_seen != `BPD_ST_MALFORMED &&
                   aborts[a].occs[i].close_cycle > aborts[a].last_aborted_cycle)
            aborts[a].last_aborted_cycle = aborts[a].occs[i].close_cycle;
        end
        if (!all_closed) continue;
        aborts[a].done = 1;
        aborts_done++;
        span = aborts[a].last_aborted_cycle - aborts[a].cycle;
        if (span > worst_abort) worst_abort = span;
        if (abort_deadline_check && !aborts[a].backpressured && span > 96)
          fail($sformatf("abort of context %0d took %0d cycles to its last record",
                         aborts[a].ctx, span));
        if (aborts[a].cleared_while_pending) irq_dont_care[`BPD_IRQ_ABORT_DONE] = 1;
        else pend_irq[`BPD_IRQ_ABORT_DONE] = 1;
      end
    endfunction

    // Register accesses
    function void on_apb(bpd_edge e);
      if (e.pwrite) begin
        bit err, do_commit, do_abort, clear;
        int ctx, refused;
        bit [4:0] irq_clear;
        bit [4:0] enable_before = model.irq_enable;
        last_write_cycle = cycle;
        model.write(e.paddr, e.pwdata, e.pstrb, err, ctx, do_commit, do_abort, refused, clear,
                    irq_clear);
        if (e.pslverr != err)
          fail($sformatf("pslverr %0d on write of %h, expected %0d", e.pslverr, e.paddr, err));
        if (irq_clear != 0) irq_clear_bits(irq_clear);
        if (model.irq_enable != enable_before) irq_change = cycle;

        // A clear that meets an increment leaves the increment
        if (clear) begin
          longint now[10];
          get_counts(now);
          foreach (now[i]) now[i] -= edge_counts[i];
          put_counts(now);
        end
        if (do_abort) abort(ctx);
        if (do_commit && refused != 0) irq_set(`BPD_IRQ_COMMIT_ERR);
      end else begin
        bit [31:0] data, mask;
        bit err;
        model.read_expect(e.paddr, data, mask, err);
        if (e.pslverr != err || (e.prdata & mask) != (data & mask))
          fail($sformatf("read of %h gave %h err %0d, expected %h err %0d (mask %h)", e.paddr,
                         e.prdata, e.pslverr, data, err, mask));
        if (!err) check_live_read(e.paddr, e.prdata);
      end
    endfunction

    // Registers that move with traffic, exact up to the cycle of a change
    function void check_live_read(bit [11:0] addr, bit [31:0] value);
      bit [11:0] a = {addr[11:2], 2'b00};
      longint now[10];
      get_counts(now);
      if (a >= `BPD_REG_CNT_OCC && a <= `BPD_REG_CNT_OVERFLOW) begin
        int i = (a - `BPD_REG_CNT_OCC) >> 2;
        live_reads++;
        if (value != 32'(now[i]) && value != 32'(edge_counts[i]))
          fail($sformatf("counter at %h reads %0d, ledger has %0d (%0d before this cycle)", a,
                         value, 32'(now[i]), 32'(edge_counts[i])));
      end else if (a == `BPD_REG_IRQ_STATUS) begin
        bit [4:0] open = irq_open_bits();
        live_reads++;
        if (value[31:5] != 0 || (value[4:0] & ~open) != (irq_expected & ~open))
          fail($sformatf("IRQ_STATUS %b, expected %b (open %b)", value[4:0], irq_expected, open));
      end else if (a == `BPD_REG_BUSY) begin
        int lo = owned_hist[0], hi = owned_hist[0];
        int slots = $countones(value[3:0]);
        foreach (owned_hist[h]) begin
          if (owned_hist[h] < lo) lo = owned_hist[h];
          if (owned_hist[h] > hi) hi = owned_hist[h];
        end
        live_reads++;
        if (value[31:10] != 0 || value[7:4] != 0 || slots < lo || slots > hi ||
            (hi == 0 && value[9:8] != 0))
          fail($sformatf("BUSY %h with %0d to %0d occasions owned (%s)", value, lo, hi,
                         owned_text()));
      end else if (a >= `BPD_REG_CTX_BASE && a < 12'h500 && a[6:0] == `BPD_CTX_STATUS) begin
        int c = (a - `BPD_REG_CTX_BASE) >> 7;
        bit all_on = 1, all_off = 1;
        foreach (owned_ctx_hist[h]) begin
          if (owned_ctx_hist[h][c]) all_off = 0;
          else all_on = 0;
        end
        live_reads++;
        if ((all_on && !value[12]) || (all_off && value[12]))
          fail($sformatf("STATUS of context %0d bit 12 reads %0d, occasion owned %0d", c,
                         value[12], all_on));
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
          if (!occs[i].ended || occs[i].last_cycle == cycle) occs[i].must_abort = 1;
          note.occs.push_back(occs[i]);
        end
      if (note.occs.size() == 0) begin
        note.empty = 1;
        note.due = cycle + 8;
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
