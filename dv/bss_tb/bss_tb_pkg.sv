// Stimulus, drivers and ledger scoreboard of the bss_top testbench

package bss_tb_pkg;
  import bss_model_pkg::*;

  `include "bss_defs.vh"

  // Random numbers drawn alike in every simulator
  class Prng;
    local longint unsigned state;

    function new(longint unsigned seed);
      longint unsigned z;
      z = seed ^ 64'h5851_f42d_4c95_7f2d;
      z = (z ^ (z >> 33)) * 64'hff51_afd7_ed55_8ccd;
      z = (z ^ (z >> 33)) * 64'hc4ce_b9fe_1a85_ec53;
      state = z ^ (z >> 33);
    endfunction

    function int unsigned word();
      longint unsigned z;
      state = state + 64'h9e37_79b9_7f4a_7c15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
      z = z ^ (z >> 31);
      return z[31:0];
    endfunction

    function int range(int low, int high);
      return low + int'(word() % unsigned'(high - low + 1));
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction

    function real uniform();
      return (real'(word()) + 0.5) / 4294967296.0;
    endfunction

    function real gauss(real sigma);
      return sigma * $sqrt(-2.0 * $ln(uniform())) * $cos(6.283185307179586 * uniform());
    endfunction
  endclass

  localparam real TWO_PI = 6.283185307179586;

  // One SS/PBCH block as a cell sends it
  class bss_cell;
    int nid;
    int ibar;
    longint timing;
    longint index;
    real freq;
    real amp;
    real phase;
    int echo_delay = 0;
    real echo_gain = 0.0;
    real snr_db = 99.0;

    function new(int nid_in, int ibar_in, longint timing_in, real freq_in, real amp_in);
      nid = nid_in;
      ibar = ibar_in;
      timing = timing_in;
      index = timing_in;
      freq = freq_in;
      amp = amp_in;
      phase = 0.0;
    endfunction

    function string text();
      return $sformatf("N_ID %0d i_bar %0d timing %0d offset %.3f SCS", nid, ibar, timing, freq);
    endfunction
  endclass

  // Baseband waveform built up in reals, then quantized
  class bss_wave;
    real re[];
    real im[];
    real cos_table[256];
    real sin_table[256];

    function new(int length);
      re = new[length];
      im = new[length];
      foreach (re[i]) begin
        re[i] = 0.0;
        im[i] = 0.0;
      end
      for (int m = 0; m < 256; m++) begin
        cos_table[m] = $cos(TWO_PI * m / 256.0);
        sin_table[m] = $sin(TWO_PI * m / 256.0);
      end
    endfunction

    // Resource grid of one SSB, unit power per RE
    function void grid(bss_cell c, Prng rng, ref real g_re[4][240], ref real g_im[4][240]);
      bit cs[];
      int nid2 = c.nid % 3, nid1 = c.nid / 3;
      real h = 0.7071067811865476;
      for (int l = 0; l < 4; l++)
        for (int k = 0; k < 240; k++) begin
          bit data_re = (l == 1 || l == 3 || (l == 2 && (k < 48 || k >= 192)));
          g_re[l][k] = data_re ? (rng.chance(50) ? h : -h) : 0.0;
          g_im[l][k] = data_re ? (rng.chance(50) ? h : -h) : 0.0;
        end
      for (int n = 0; n < 127; n++) begin
        g_re[0][56+n] = pss_d(nid2, n);
        g_im[0][56+n] = 0.0;
        g_re[2][56+n] = sss_d(nid1, nid2, n);
        g_im[2][56+n] = 0.0;
      end
      gold(dmrs_cinit(c.nid, c.ibar), 288, cs);
      for (int m = 0; m < 144; m++) begin
        int sym, k;
        dmrs_re(c.nid, m, sym, k);
        g_re[sym][k] = cs[2*m] ? -h : h;
        g_im[sym][k] = cs[2*m+1] ? -h : h;
      end
    endfunction

    // Four symbols with their prefixes, offset, phase and an optional echo
    function void add_ssb(bss_cell c, Prng rng);
      real g_re[4][240], g_im[4][240];
      real scale = c.amp / $sqrt(240.0);
      grid(c, rng, g_re, g_im);
      for (int l = 0; l < 4; l++) begin
        real t_re[256], t_im[256];
        for (int i = 0; i < 256; i++) begin
          real sr = 0.0, si = 0.0;
          for (int k = 0; k < 240; k++) begin
            int m = ((k - 120) * i) & 255;
            sr += g_re[l][k] * cos_table[m] - g_im[l][k] * sin_table[m];
            si += g_re[l][k] * sin_table[m] + g_im[l][k] * cos_table[m];
          end
          t_re[i] = sr * scale;
          t_im[i] = si * scale;
        end
        for (int j = -18; j < 256; j++) begin
          longint n = c.timing + 274 * l + j;
          int i = (j + 256) % 256;
          real ang = TWO_PI * c.freq * real'(n - c.timing) / 256.0 + c.phase;
          real cr = $cos(ang), ci = $sin(ang);
          real vr = t_re[i] * cr - t_im[i] * ci;
          real vi = t_re[i] * ci + t_im[i] * cr;
          if (n >= 0 && n < re.size()) begin
            re[n] += vr;
            im[n] += vi;
          end
          if (c.echo_delay > 0 && n + c.echo_delay >= 0 && n + c.echo_delay < re.size()) begin
            re[n+c.echo_delay] += c.echo_gain * vr;
            im[n+c.echo_delay] += c.echo_gain * vi;
          end
        end
      end
    endfunction

    function void add_noise(real rms, Prng rng);
      real sigma = rms * 0.7071067811865476;
      if (rms <= 0.0) return;
      foreach (re[i]) begin
        re[i] += rng.gauss(sigma);
        im[i] += rng.gauss(sigma);
      end
    endfunction

    function automatic int quantize(real v);
      longint q = longint'(v >= 0.0 ? v + 0.5 : v - 0.5);
      if (q > 32767) return 32767;
      if (q < -32768) return -32768;
      return int'(q);
    endfunction
  endclass

  // Samples to send, with their segment tags
  class bss_stream;
    int i_part[$];
    int q_part[$];
    int tuser[$];

    function void append(bss_wave w, int tag, int first = 0, int last = -1);
      if (last < 0) last = w.re.size() - 1;
      for (int n = first; n <= last; n++) begin
        i_part.push_back(w.quantize(w.re[n]));
        q_part.push_back(w.quantize(w.im[n]));
        tuser.push_back(tag);
      end
    endfunction

    function int size();
      return i_part.size();
    endfunction
  endclass

  // Sample driver: one sample every rate cycles, each held until taken
  class bss_sample_driver;
    virtual bss_sample_if vif;
    int sent = 0;
    longint last_cycle_sent;
    bit abort = 0;

    function new(virtual bss_sample_if sample_vif);
      vif = sample_vif;
    endfunction

    task idle();
      vif.drv_cb.tvalid <= 1'b0;
      vif.drv_cb.tdata <= '0;
      vif.drv_cb.tuser <= '0;
    endtask

    // Align to this interface's own edge first, because a caller woken by
    // another clocking block can run before this one has fired in the same step.
    task send(bss_stream s, int rate, int first = 0, int last = -1);
      if (last < 0) last = s.size() - 1;
      @(vif.drv_cb);
      for (int n = first; n <= last && !abort; n++) begin
        vif.drv_cb.tvalid <= 1'b1;
        vif.drv_cb.tdata <= {16'(s.q_part[n]), 16'(s.i_part[n])};
        vif.drv_cb.tuser <= 4'(s.tuser[n]);
        @(vif.drv_cb);
        while (vif.drv_cb.tready !== 1'b1 && !abort) @(vif.drv_cb);
        if (abort) break;
        sent++;
        if (rate > 1) begin
          vif.drv_cb.tvalid <= 1'b0;
          repeat (rate - 1) @(vif.drv_cb);
        end
      end
      vif.drv_cb.tvalid <= 1'b0;
    endtask
  endclass

  // APB4 master, one access at a time
  class bss_apb_driver;
    virtual bss_apb_if vif;
    semaphore lock;

    function new(virtual bss_apb_if apb_vif);
      vif = apb_vif;
      lock = new(1);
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

    task access(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                output bit [31:0] rdata, output bit err);
      lock.get();
      @(vif.drv_cb);
      vif.drv_cb.psel <= 1'b1;
      vif.drv_cb.penable <= 1'b0;
      vif.drv_cb.pwrite <= write;
      vif.drv_cb.paddr <= addr;
      vif.drv_cb.pwdata <= write ? wdata : 32'h0;
      vif.drv_cb.pstrb <= write ? strb : 4'h0;
      vif.drv_cb.pprot <= 3'(addr);
      @(vif.drv_cb);
      vif.drv_cb.penable <= 1'b1;
      @(vif.drv_cb);
      while (vif.drv_cb.pready !== 1'b1) @(vif.drv_cb);
      rdata = vif.drv_cb.prdata;
      err = vif.drv_cb.pslverr;
      idle();
      lock.put();
    endtask

    // Access that the master abandons after limit wait states, as one that is reset itself would
    task try_access(bit write, bit [11:0] addr, bit [31:0] wdata, int limit, output bit done);
      lock.get();
      @(vif.drv_cb);
      vif.drv_cb.psel <= 1'b1;
      vif.drv_cb.penable <= 1'b0;
      vif.drv_cb.pwrite <= write;
      vif.drv_cb.paddr <= addr;
      vif.drv_cb.pwdata <= write ? wdata : 32'h0;
      vif.drv_cb.pstrb <= write ? 4'hF : 4'h0;
      vif.drv_cb.pprot <= 3'(addr);
      @(vif.drv_cb);
      vif.drv_cb.penable <= 1'b1;
      @(vif.drv_cb);
      for (int waited = 0; vif.drv_cb.pready !== 1'b1 && waited < limit; waited++) @(vif.drv_cb);
      done = vif.drv_cb.pready === 1'b1;
      idle();
      lock.put();
    endtask

    task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      bit [31:0] rdata;
      bit err;
      access(1'b1, addr, data, strb, rdata, err);
    endtask

    task read(bit [11:0] addr, output bit [31:0] data);
      bit err;
      access(1'b0, addr, 32'h0, 4'h0, data, err);
    endtask
  endclass

  // Record sink with random backpressure
  class bss_sink;
    virtual bss_rec_if vif;
    int stall_pct = 0;
    Prng rng;

    function new(virtual bss_rec_if rec_vif, Prng rng_in);
      vif = rec_vif;
      rng = rng_in;
    endfunction

    task run();
      forever begin
        vif.drv_cb.tready <= !rng.chance(stall_pct);
        @(vif.drv_cb);
      end
    endtask
  endclass

  // What the monitor saw at one clock edge
  class bss_edge;
    longint cycle;
    bit s_acc;
    bit s_stall;
    bit [31:0] s_data;
    bit [3:0] s_user;
    bit m_beat;
    bit [127:0] m_data;
    bit m_last;
    bit apb;
    bit pwrite;
    bit [11:0] paddr;
    bit [31:0] pwdata;
    bit [3:0] pstrb;
    bit [31:0] prdata;
    bit pslverr;
    bit irq;
  endclass

  // One record as it left, and the candidate it belongs to
  typedef struct {
    longint cycle;
    longint sample_count;
    bss_rec_t rec;
    int cand;
  } bss_seen_t;

  function automatic string status_name(int status);
    case (status)
      1: return "DETECTED";
      2: return "NO_SSS";
      3: return "NO_DMRS";
      4: return "OVERRUN";
      5: return "TRUNCATED";
      6: return "FLUSHED";
      default: return $sformatf("status%0d", status);
    endcase
  endfunction

  function automatic string rec_text(bss_rec_t r);
    shortint coarse = shortint'(r.beat0[`BSS_REC_COARSE]);
    shortint fine = shortint'(r.beat0[`BSS_REC_FINE]);
    int status = int'(r.beat0[`BSS_REC_STATUS]);
    int nid = int'(r.beat0[`BSS_REC_NID]);
    int ibar = int'(r.beat0[`BSS_REC_IBAR]);
    int unsigned timing = r.beat0[`BSS_REC_TIMING];
    int number = int'(r.beat0[`BSS_REC_CAND_NUM]);
    int gen = int'(r.beat0[`BSS_REC_GEN]);
    int tag = int'(r.beat0[`BSS_REC_TAG]);
    return $sformatf("%s N_ID %0d i_bar %0d timing %0d coarse %0d fine %0d number %0d gen %0d tag %0d",
                     status_name(status), nid, ibar, timing, coarse, fine, number, gen, tag);
  endfunction

  // One flush as the ledger follows it
  typedef struct {
    longint cycle;
    longint count;
    int snapshot[$];
    int kept;
    bit seen_flushed;
    longint last_flushed;
  } bss_flush_t;

  // Register file, model and ledger of every candidate
  class bss_scoreboard;
    bss_model model;
    int errors = 0;
    int max_errors = 20;
    bit check_records = 1;
    bit quiet = 0;

    // Registers as the port sees them
    bit [31:0] shadow_cfg, shadow_t_pss, shadow_t_sss, shadow_t_dmrs;
    bit [31:0] active_cfg, active_t_pss, active_t_sss, active_t_dmrs;
    int gen;
    bit refused;
    int reason;
    bit [7:0] irq_status;
    bit [7:0] irq_enable;
    longint commit_cycle = -1000;

    // Counters as the ledger has them
    longint cnt_samples, cnt_records, cnt_drop, cnt_rate_err, cnt_segments;
    longint cnt_status[8];
    longint sample_time;
    int last_tag = -1;

    // Record counts and interrupt bits land in the cycle after the last beat
    int due_status[$];

    // Ledger: model candidates not yet matched to a record
    int pending[$];
    int dropped[$];
    int cand_base = 0;
    int next_cand = 0;
    bss_seen_t seen[$];
    longint accept_cycle[$];
    bit [127:0] beat0_hold;
    bit have_beat0 = 0;
    longint flush_counts[$];
    longint flush_cycles[$];
    bss_flush_t flushes[$];
    longint cycle;
    bit in_reset = 0;
    int resets = 0;

    // Checks at every edge
    bit exact_reads = 1;
    int irq_slack = 2;
    bit drop_exact = 0;
    longint irq_change_cycle = 0;
    bit [7:0] irq_last = 0;
    int cand_latency = 64;
    int record_queue = `BSS_REC_QUEUE_DEPTH;
    int rate_window = 8;
    bit [8:0] acc_history = 0;
    longint cand_read_cycle[2];
    bit [31:0] cand_read_value[2];

    function new();
      model = new();
      void'($value$plusargs("cand_latency=%d", cand_latency));
      reset();
    endfunction

    function void reset();
      model.reset();
      shadow_cfg = `BSS_RST_CFG;
      shadow_t_pss = 32'(`BSS_RST_T_PSS);
      shadow_t_sss = 32'(`BSS_RST_T_SSS);
      shadow_t_dmrs = 32'(`BSS_RST_T_DMRS);
      active_cfg = shadow_cfg;
      active_t_pss = shadow_t_pss;
      active_t_sss = shadow_t_sss;
      active_t_dmrs = shadow_t_dmrs;
      gen = 0;
      refused = 0;
      reason = 0;
      irq_status = 0;
      irq_enable = 0;
      irq_last = 0;
      clear_counters();
      cnt_samples = 0;
      sample_time = 0;
      due_status.delete();
      pending.delete();
      dropped.delete();
      cand_base = 0;
      seen.delete();
      accept_cycle.delete();
      next_cand = 0;
      have_beat0 = 0;
      last_tag = -1;
      acc_history = 0;
      flush_counts.delete();
      flush_cycles.delete();
      flushes.delete();
      commit_cycle = -1000;
    endfunction

    function void clear_counters();
      cnt_samples = 0;
      cnt_records = 0;
      cnt_drop = 0;
      cnt_rate_err = 0;
      cnt_segments = 0;
      foreach (cnt_status[s]) cnt_status[s] = 0;
    endfunction

    // Go on after a mismatch to show the ones behind it, up to a limit
    function void fail(string msg);
      errors++;
      $display("ERROR cycle %0d: %s", cycle, msg);
      if (errors >= max_errors) $fatal(1, "%0d mismatches\nTEST FAILED", errors);
    endfunction

    function bss_cfg_t active();
      return cfg_from_regs(active_cfg, active_t_pss, active_t_sss, active_t_dmrs, gen);
    endfunction

    // FLUSH_DONE follows the last FLUSHED record, so its set cycle is open for a while
    function bit [7:0] loose_bits();
      bit [7:0] m = 0;
      if (!drop_exact) m[`BSS_IRQ_DROP] = 1;
      if (flush_cycles.size() > 0 && cycle - flush_cycles[flush_cycles.size() - 1] <= `BSS_FLUSH_BOUND + 32)
        m[`BSS_IRQ_FLUSH_DONE] = 1;
      return m;
    endfunction

    function void on_edge(bss_edge e, bit rst_n);
      cycle = e.cycle;
      if (!rst_n) begin
        if (!in_reset) begin
          resets++;
          reset();
        end
        in_reset = 1;
        return;
      end
      in_reset = 0;

      // What the port shows was settled by the edges before this one
      check_irq(e);
      if (e.apb && !e.pwrite) check_read(e);

      // Clear and W1C before the sets of the same cycle
      if (e.apb && e.pwrite) on_apb_early(e);
      while (due_status.size() > 0) count_record(due_status.pop_front());

      // Samples take the generation before a commit in the same cycle
      acc_history = {acc_history[7:0], e.s_acc};
      if (e.s_stall) begin
        cnt_rate_err++;
        irq_status[`BSS_IRQ_RATE_ERR] = 1;
        // The FIFO drains a sample every two cycles, so filling it takes three in the last eight
        if ($countones(acc_history[8:1]) < 3)
          fail($sformatf("s_axis_tready low with only %0d samples accepted in the 8 cycles before",
                         $countones(acc_history[8:1])));
      end
      if (e.s_acc) begin
        int tag = int'(e.s_user);
        if (last_tag >= 0 && tag != last_tag) cnt_segments++;
        last_tag = tag;
        cnt_samples++;
        sample_time++;
        accept_cycle.push_back(e.cycle);
        model.add_sample(int'($signed(e.s_data[15:0])), int'($signed(e.s_data[31:16])), tag,
                         active());
        while (next_cand < model.cands.size()) pending.push_back(next_cand++);
      end

      if (e.apb && e.pwrite) on_apb(e);
      if (e.m_beat) on_beat(e);
    endfunction

    // irq against IRQ_STATUS AND IRQ_ENABLE as the ledger has them
    function void check_irq(bss_edge e);
      bit [7:0] loose = loose_bits();
      bit [7:0] v = irq_status & irq_enable;
      bit low = |(v & ~loose);
      bit high = |((irq_status | loose) & irq_enable);
      if (v != irq_last) irq_change_cycle = cycle;
      irq_last = v;
      if ((e.irq < low || e.irq > high) && cycle - irq_change_cycle >= irq_slack)
        fail($sformatf("irq %b, ledger IRQ_STATUS %02h IRQ_ENABLE %02h", e.irq, irq_status,
                       irq_enable));
    endfunction

    function void expect_read(bss_edge e, string name, bit [31:0] want, bit [31:0] mask = '1);
      if ((e.prdata & mask) != (want & mask))
        fail($sformatf("%s read %08h, ledger %08h (mask %08h)", name, e.prdata, want, mask));
    endfunction

    // Registers whose every change the ledger times exactly
    function void check_read(bss_edge e);
      bit [11:0] addr = {e.paddr[11:2], 2'b00};
      bit [31:0] st = 0;
      if (addr == `BSS_REG_CNT_CAND) begin
        cand_read_cycle[0] = cand_read_cycle[1];
        cand_read_value[0] = cand_read_value[1];
        cand_read_cycle[1] = e.cycle;
        cand_read_value[1] = e.prdata;
      end
      if (!exact_reads) return;
      st[`BSS_STAT_GEN] = 4'(gen);
      st[`BSS_STAT_REFUSED] = refused;
      st[`BSS_STAT_REASON] = 2'(reason);
      case (addr)
        `BSS_REG_IRQ_STATUS: begin
          bit [7:0] loose = loose_bits();
          expect_read(e, "IRQ_STATUS", {24'h0, irq_status}, ~{24'h0, loose});
          if (e.irq !== |(e.prdata[7:0] & irq_enable))
            fail($sformatf("irq %b at a read of IRQ_STATUS %02h with IRQ_ENABLE %02h", e.irq,
                           e.prdata[7:0], irq_enable));
        end
        `BSS_REG_IRQ_ENABLE: expect_read(e, "IRQ_ENABLE", {24'h0, irq_enable});
        `BSS_REG_STATUS: expect_read(e, "STATUS", st, 32'h0000_007F);
        `BSS_REG_CFG: expect_read(e, "CFG", shadow_cfg);
        `BSS_REG_T_PSS: expect_read(e, "T_PSS", shadow_t_pss);
        `BSS_REG_T_SSS: expect_read(e, "T_SSS", shadow_t_sss);
        `BSS_REG_T_DMRS: expect_read(e, "T_DMRS", shadow_t_dmrs);
        `BSS_REG_CFG_ACT: expect_read(e, "CFG_ACT", active_cfg);
        `BSS_REG_T_PSS_ACT: expect_read(e, "T_PSS_ACT", active_t_pss);
        `BSS_REG_T_SSS_ACT: expect_read(e, "T_SSS_ACT", active_t_sss);
        `BSS_REG_T_DMRS_ACT: expect_read(e, "T_DMRS_ACT", active_t_dmrs);
        `BSS_REG_CNT_SAMPLES: expect_read(e, "CNT_SAMPLES", 32'(cnt_samples));
        `BSS_REG_TIME_LO: expect_read(e, "TIME_LO", 32'(sample_time));
        `BSS_REG_CNT_RATE_ERR: expect_read(e, "CNT_RATE_ERR", 32'(cnt_rate_err));
        `BSS_REG_CNT_SEGMENTS: expect_read(e, "CNT_SEGMENTS", 32'(cnt_segments));
        default:
        if (addr >= `BSS_REG_CNT_DETECTED && addr <= `BSS_REG_CNT_FLUSHED) begin
          int s = int'(addr - `BSS_REG_CNT_DETECTED) / 4 + 1;
          expect_read(e, $sformatf("CNT_%s", status_name(s)), 32'(cnt_status[s]));
        end
      endcase
    endfunction

    function void on_apb_early(bss_edge e);
      bit [11:0] addr = {e.paddr[11:2], 2'b00};
      bit [31:0] mask = {{8{e.pstrb[3]}}, {8{e.pstrb[2]}}, {8{e.pstrb[1]}}, {8{e.pstrb[0]}}};
      if (addr == `BSS_REG_IRQ_STATUS) irq_status &= ~(e.pwdata[7:0] & mask[7:0]);
      if (addr == `BSS_REG_CMD && e.pwdata[`BSS_CMD_CLEAR] && mask[`BSS_CMD_CLEAR]) begin
        clear_counters();
        cand_base = model.cands.size();
      end
    endfunction

    function void on_apb(bss_edge e);
      bit [11:0] addr = {e.paddr[11:2], 2'b00};
      bit [31:0] mask = {{8{e.pstrb[3]}}, {8{e.pstrb[2]}}, {8{e.pstrb[1]}}, {8{e.pstrb[0]}}};
      case (addr)
        `BSS_REG_IRQ_ENABLE: irq_enable = (irq_enable & ~mask[7:0]) | (e.pwdata[7:0] & mask[7:0]);
        `BSS_REG_CFG: shadow_cfg = (shadow_cfg & ~mask) | (e.pwdata & mask & 32'h001F_3F77);
        `BSS_REG_T_PSS: shadow_t_pss = (shadow_t_pss & ~mask) | (e.pwdata & mask & 32'hFFFF);
        `BSS_REG_T_SSS: shadow_t_sss = (shadow_t_sss & ~mask) | (e.pwdata & mask & 32'hFFFF);
        `BSS_REG_T_DMRS: shadow_t_dmrs = (shadow_t_dmrs & ~mask) | (e.pwdata & mask & 32'hFFFF);
        `BSS_REG_CMD: begin
          bit [31:0] cmd = e.pwdata & mask;
          if (cmd[`BSS_CMD_COMMIT]) commit();
          if (cmd[`BSS_CMD_FLUSH]) begin
            bss_flush_t f;
            irq_status[`BSS_IRQ_FLUSH_DONE] = 1;
            flush_counts.push_back(model.count());
            flush_cycles.push_back(e.cycle);
            f.cycle = e.cycle;
            f.count = model.count();
            f.snapshot = pending;
            f.kept = 0;
            f.seen_flushed = 0;
            f.last_flushed = -1;
            flushes.push_back(f);
          end
        end
        default: ;
      endcase
    endfunction

    function void commit();
      int why = 0;
      if (shadow_cfg[`BSS_CFGR_LMAX] == 2'd3) why = 1;
      else if (shadow_cfg[`BSS_CFGR_WINDOW] < 2) why = 2;
      else if (shadow_cfg[`BSS_CFGR_ADVANCE] > 17) why = 3;
      if (why != 0) begin
        refused = 1;
        reason = why;
        irq_status[`BSS_IRQ_COMMIT_ERR] = 1;
        return;
      end
      if (cycle - commit_cycle < 32) fail("testbench: two commits less than 32 cycles apart");
      commit_cycle = cycle;
      refused = 0;
      reason = 0;
      active_cfg = shadow_cfg;
      active_t_pss = shadow_t_pss;
      active_t_sss = shadow_t_sss;
      active_t_dmrs = shadow_t_dmrs;
      gen = (gen + 1) & 15;
    endfunction

    function void count_record(int status);
      cnt_records++;
      if (status >= 1 && status <= 6) cnt_status[status]++;
      irq_status[`BSS_IRQ_RECORD] = 1;
      if (status == 1) irq_status[`BSS_IRQ_DETECTED] = 1;
      if (status == 4) irq_status[`BSS_IRQ_OVERRUN] = 1;
      if (status == 5) irq_status[`BSS_IRQ_TRUNCATED] = 1;
    endfunction

    function void on_beat(bss_edge e);
      bss_rec_t r;
      if (!have_beat0) begin
        if (e.m_last) fail("tlast on the first beat of a record");
        beat0_hold = e.m_data;
        have_beat0 = 1;
        return;
      end
      if (!e.m_last) fail("no tlast on the second beat of a record");
      have_beat0 = 0;
      r.beat0 = beat0_hold;
      r.beat1 = e.m_data;
      $display("REC %032h %032h", r.beat0, r.beat1);
      on_record(r, e.cycle);
    endfunction

    // Cycles between the report lag's sample and a given cycle
    function longint since_report(bss_cand_t c, longint at);
      if (c.report < 0 || c.report >= accept_cycle.size()) return -1;
      return at - accept_cycle[c.report];
    endfunction

    // A flush ends every candidate of its snapshot but those already in the record queue
    function void flush_rule(int cand, int status, longint at);
      bss_cand_t c = model.cands[cand];
      bit in_any = 0;
      foreach (flushes[f]) begin
        bit member = 0;
        foreach (flushes[f].snapshot[i]) if (flushes[f].snapshot[i] == cand) member = 1;
        if (!member) continue;
        in_any = 1;
        if (status == `BSS_ST_FLUSHED) begin
          flushes[f].seen_flushed = 1;
          flushes[f].last_flushed = at;
        end else if (since_report(c, flushes[f].cycle) >= 0 &&
                     since_report(c, flushes[f].cycle) < cand_latency) begin
          // Reported so shortly before the write that it may have entered later
        end else if (flushes[f].seen_flushed) begin
          fail($sformatf("candidate %0d (N_ID2 %0d timing %0d) ends %s after a FLUSHED record of the flush at cycle %0d",
                         cand, c.nid2, c.timing, status_name(status), flushes[f].cycle));
        end else begin
          flushes[f].kept++;
          if (flushes[f].kept > record_queue)
            fail($sformatf("candidate %0d ends %s, the %0d-th record past the flush at cycle %0d, more than the record queue holds",
                           cand, status_name(status), flushes[f].kept, flushes[f].cycle));
        end
      end
      if (status == `BSS_ST_FLUSHED && !in_any)
        fail($sformatf("candidate %0d (N_ID2 %0d timing %0d) FLUSHED though reported after every flush",
                       cand, c.nid2, c.timing));
    endfunction

    // Match a record to its candidate and compare every bit
    function void on_record(bss_rec_t r, longint at);
      int status = int'(r.beat0[`BSS_REC_STATUS]);
      int found = -1;
      bss_seen_t s;
      bss_cand_t c;
      bss_rec_t want;
      int number = seen.size();
      s.cycle = at;
      s.sample_count = model.count();
      s.rec = r;
      s.cand = -1;
      due_status.push_back(status);
      if (!quiet) $display("  record %0d: %s, %0d samples in", seen.size(), rec_text(r), model.count());

      foreach (pending[i]) begin
        bss_cand_t p = model.cands[pending[i]];
        if (p.timing == r.beat0[`BSS_REC_TIMING] && p.nid2 == int'(r.beat0[`BSS_REC_NID2])) begin
          found = i;
          break;
        end
      end
      if (found < 0) begin
        fail($sformatf("record %s matches no candidate of the model", rec_text(r)));
        seen.push_back(s);
        return;
      end

      // Earlier candidates were dropped, those of one lag enter in N_ID2 order
      begin
        int keep[$];
        for (int i = 0; i < found; i++) begin
          cnt_drop++;
          dropped.push_back(pending[i]);
          irq_status[`BSS_IRQ_DROP] = 1;
          if (!quiet) $display("  candidate %0d (N_ID2 %0d timing %0d) dropped", pending[i],
                               model.cands[pending[i]].nid2, model.cands[pending[i]].timing);
        end
        s.cand = pending[found];
        for (int i = found + 1; i < pending.size(); i++) keep.push_back(pending[i]);
        pending = keep;
      end
      c = model.cands[s.cand];
      seen.push_back(s);
      flush_rule(s.cand, status, at);
      if (!check_records) return;

      // Timing-dependent endings by the ledger rules
      if (status == `BSS_ST_FLUSHED) begin
        bit allowed = 0;
        foreach (flush_counts[f]) if (c.report < flush_counts[f]) allowed = 1;
        if (!allowed) fail($sformatf("FLUSHED record for a candidate reported after every flush: %s",
                                     rec_text(r)));
        want = short_record(c, number, status);
      end else if (status == `BSS_ST_OVERRUN && !c.trunc) begin
        if (model.count() - model.wstart(c) < `BSS_RING_SAFE)
          fail($sformatf("OVERRUN record while the sample time was only %0d past the window start",
                         model.count() - model.wstart(c)));
        want = short_record(c, number, status);
      end else begin
        if (!model.complete(c)) begin
          fail($sformatf("record %s before the last sample of its job arrived", rec_text(r)));
          return;
        end
        want = pack_record(c, number, model.run_job(c));
      end
      if (want != r) begin
        fail($sformatf("record differs from the model\n  seen  %032h %032h\n  model %032h %032h\n  seen  %s\n  model %s",
                       r.beat0, r.beat1, want.beat0, want.beat1, rec_text(r), rec_text(want)));
      end
    endfunction

    // Candidates whose samples are all in and have no record were dropped
    function int waiting();
      int n = 0;
      foreach (pending[i]) if (!model.complete(model.cands[pending[i]])) n++;
      return n;
    endfunction

    function int unmatched_complete();
      int n = 0;
      foreach (pending[i]) if (model.complete(model.cands[pending[i]])) n++;
      return n;
    endfunction

    // CNT_CAND and CNT_DROP since the last clear
    function longint accepted_since_clear();
      longint n = 0;
      foreach (seen[i]) if (seen[i].cand >= cand_base) n++;
      foreach (pending[i])
        if (pending[i] >= cand_base && !model.complete(model.cands[pending[i]])) n++;
      return n;
    endfunction

    function longint dropped_since_clear();
      longint n = 0;
      foreach (dropped[i]) if (dropped[i] >= cand_base) n++;
      foreach (pending[i])
        if (pending[i] >= cand_base && model.complete(model.cands[pending[i]])) n++;
      return n;
    endfunction
  endclass

endpackage
