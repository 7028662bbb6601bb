// Stimulus, drivers and ledger scoreboard of the bpd_top testbench

package bpd_tb_pkg;
  import bpd_model_dec_pkg::*;
  import bpd_model_pkg::*;

  `include "bpd_defs.vh"

  // Where an occasion is inside the block when an abort, a framing error or a
  // reset meets it. Streaming runs from the first beat to the tlast beat, both
  // included. Past tlast a well-formed occasion is expanding until bpd_search
  // reports exp_done for its buffer, then decoding while one of its jobs is in
  // the front end or a core (fe_start of its slot to the core's result
  // handshake into bpd_post), and waiting while jobs remain and none is out.
  // Once every job has gone to bpd_post, and for a malformed or a streaming
  // aborted occasion past tlast, it is retiring, or queue full while the
  // record queue of bpd_post is full.
  // Slot and buffer of an aborted occasion are free this long after the CMD
  // write, by the specification's bound
  localparam int ABORT_SLOT_CYCLES = 320;

  localparam int PH_IDLE = 0;
  localparam int PH_STREAMING = 1;
  localparam int PH_EXPANDING = 2;
  localparam int PH_WAITING = 3;
  localparam int PH_DECODING = 4;
  localparam int PH_RETIRING = 5;
  localparam int PH_QUEUE_FULL = 6;

  // Malformed occasion length against 9 N_CCE beats
  localparam int LEN_ONE = 0;
  localparam int LEN_SHORT = 1;
  localparam int LEN_EXACT = 2;
  localparam int LEN_LONG = 3;

  function automatic string phase_name(int phase);
    case (phase)
      PH_IDLE: return "idle";
      PH_STREAMING: return "streaming";
      PH_EXPANDING: return "expanding";
      PH_WAITING: return "waiting";
      PH_DECODING: return "decoding";
      PH_RETIRING: return "retiring";
      default: return "queue full";
    endcase
  endfunction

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

    // Probe of the unit ports
    bit occ_start;
    bit [1:0] occ_start_slot;
    bit occ_start_buf;
    bit exp_done;
    bit exp_done_buf;
    bit fe_start;
    bit [`BPD_JD_W-1:0] fe_jd;
    bit [1:0] ld_done;
    bit [1:0] res_taken;
    bit [2*`BPD_JD_W-1:0] res_jd_flat;
    bit recq_full;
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
    // Per core, the load number of the first job of the context loaded
    // behind a job of another context, or -1
    longint behind[2];
  endclass

  // Ledger of accepted occasions against records and counters
  class bpd_scoreboard;
    // Cleared where no probe reaches unit ports (the flat netlist)
    bit probed = 1;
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

    // Occasion slots owned after each of the last three edges, and those
    // that an abort may still hold
    int owned_hist[3];
    bit [7:0] owned_ctx_hist[3];
    int maybe_hist[3];
    bit [7:0] maybe_ctx_hist[3];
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

    // Occasion slot and CCE buffer of each owned occasion, and the context
    // of every job loaded into each core
    bpd_occ slot_occ[4];
    bpd_occ buf_occ[2];
    int core_ctx[2][$];
    longint core_loads[2];
    bit recq_full;

    // Cleared by a test that polls BUSY and STATUS itself and reports an
    // owned bit that overstays once per abort rather than at every read
    bit check_owned_reads = 1;

    // Cover points
    covergroup cg_malformed with function sample (int mal_reason, int occ_ncce, int length_class);
      cp_reason: coverpoint mal_reason {
        bins disabled = {`BPD_MAL_DISABLED};
        bins slotnum = {`BPD_MAL_SLOTNUM};
        bins tuser = {`BPD_MAL_TUSER};
        bins early = {`BPD_MAL_EARLY};
        bins late = {`BPD_MAL_LATE};
      }
      cp_ncce: coverpoint occ_ncce {
        bins ncce_1 = {1};
        bins ncce_2_15 = {[2 : 15]};
        bins ncce_16 = {16};
        bins ncce_17_134 = {[17 : 134]};
        bins ncce_135 = {135};
      }
      cp_length: coverpoint length_class {
        bins one_beat = {LEN_ONE};
        bins short_occ = {LEN_SHORT};
        bins exact = {LEN_EXACT};
        bins long_occ = {LEN_LONG};
      }
      x_reason_ncce: cross cp_reason, cp_ncce;
      x_reason_length: cross cp_reason, cp_length;
    endgroup

    covergroup cg_outcome with function sample (int rec_status, int met_phase);
      cp_status: coverpoint rec_status {
        bins complete = {`BPD_ST_COMPLETE};
        bins aborted = {`BPD_ST_ABORTED};
        bins malformed = {`BPD_ST_MALFORMED};
      }
      cp_phase: coverpoint met_phase {
        bins streaming = {PH_STREAMING};
        bins expanding = {PH_EXPANDING};
        bins waiting = {PH_WAITING};
        bins decoding = {PH_DECODING};
        bins retiring = {PH_RETIRING};
        bins queue_full = {PH_QUEUE_FULL};
      }
      x_status_phase: cross cp_status, cp_phase;
    endgroup

    covergroup cg_ratematch with function sample (int mode, int al, int n);
      cp_mode: coverpoint mode {
        bins repetition = {0};
        bins puncturing = {1};
        bins shortening = {2};
      }
      cp_al: coverpoint al {
        bins al_1 = {1};
        bins al_2 = {2};
        bins al_4 = {4};
        bins al_8 = {8};
        bins al_16 = {16};
      }
      cp_n: coverpoint n {
        bins n_128 = {128};
        bins n_256 = {256};
        bins n_512 = {512};
      }
      x_mode_al: cross cp_mode, cp_al;
      x_mode_n: cross cp_mode, cp_n;
    endgroup

    covergroup cg_search with function sample (int kind);
      cp_event: coverpoint kind {
        bins skip = {0};
        bins merge = {1};
        bins duplicate = {2};
        bins overflow = {3};
      }
    endgroup

    covergroup cg_commit with function sample (int reason);
      cp_result: coverpoint reason {
        bins accepted = {`BPD_CERR_NONE};
        bins range_err = {`BPD_CERR_RANGE};
        bins size_err = {`BPD_CERR_SIZE};
        bins al_err = {`BPD_CERR_AL};
        bins rnti_err = {`BPD_CERR_RNTI};
        bins ue_rnti_err = {`BPD_CERR_UE_RNTI};
        bins jobs_err = {`BPD_CERR_JOBS};
      }
    endgroup

    covergroup cg_abort with function sample (int cores);
      cp_cores_busy: coverpoint cores {
        bins none = {0};
        bins one = {1};
        bins two = {2};
      }
    endgroup

    covergroup cg_decode with function sample (int lsize);
      cp_list_size: coverpoint lsize {
        bins list_1 = {1};
        bins list_2 = {2};
        bins list_3 = {3};
        bins list_4 = {4};
        bins list_5 = {5};
        bins list_6 = {6};
        bins list_7 = {7};
        bins list_8 = {8};
      }
    endgroup

    covergroup cg_detection with function sample (int rnti_index);
      cp_rnti_index: coverpoint rnti_index {
        bins rnti_0 = {0};
        bins rnti_1 = {1};
        bins rnti_2 = {2};
        bins rnti_3 = {3};
      }
    endgroup

    covergroup cg_set with function sample (bit ue, bit scramble);
      cp_set_type: coverpoint ue {
        bins common = {0};
        bins ue_specific = {1};
      }
      cp_scramble: coverpoint scramble {
        bins plain = {0};
        bins ue_rnti = {1};
      }
      x_set_scramble: cross cp_set_type, cp_scramble;
    endgroup

    covergroup cg_hash with function sample (int coreset, int slotnum);
      cp_coreset: coverpoint coreset {
        bins coreset_0 = {0};
        bins coreset_1 = {1};
        bins coreset_2 = {2};
      }
      cp_slot: coverpoint slotnum {
        bins slot_0 = {0};
        bins slot_1_158 = {[1 : 158]};
        bins slot_159 = {159};
      }
    endgroup

    covergroup cg_reset with function sample (int met_phase);
      cp_phase: coverpoint met_phase {
        bins idle = {PH_IDLE};
        bins streaming = {PH_STREAMING};
        bins expanding = {PH_EXPANDING};
        bins waiting = {PH_WAITING};
        bins decoding = {PH_DECODING};
        bins retiring = {PH_RETIRING};
        bins queue_full = {PH_QUEUE_FULL};
      }
    endgroup

    // Phases met, for the tests that aim at one
    int outcome_hits[4][7];
    int reset_hits[7];
    int abort_core_hits[3];

    function new();
      model = new();
      cg_malformed = new();
      cg_outcome = new();
      cg_ratematch = new();
      cg_search = new();
      cg_commit = new();
      cg_abort = new();
      cg_decode = new();
      cg_detection = new();
      cg_set = new();
      cg_hash = new();
      cg_reset = new();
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
    // left and the occasion has passed its tlast. An aborted occasion may
    // keep it up to ABORT_SLOT_CYCLES after the CMD write, while the front
    // end finishes a read of its buffer.
    function int owned_count(output bit [7:0] per_ctx, output int maybe, output bit [7:0] maybe_ctx);
      int n = 0;
      per_ctx = 0;
      maybe = 0;
      maybe_ctx = 0;
      foreach (occs[i])
        if (!(occs[i].closed && occs[i].ended)) begin
          n++;
          per_ctx[occs[i].ctx] = 1;
        end else if (occs[i].aborted && cycle <= occs[i].abort_cycle + ABORT_SLOT_CYCLES) begin
          maybe++;
          maybe_ctx[occs[i].ctx] = 1;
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
      int met = 0;
      foreach (occs[i])
        if (!occs[i].closed) begin
          int phase = phase_of(occs[i]);
          cg_reset.sample(phase);
          reset_hits[phase]++;
          met++;
        end
      if (met == 0) begin
        cg_reset.sample(PH_IDLE);
        reset_hits[PH_IDLE]++;
      end
      foreach (occs[i]) if (!occs[i].closed) dropped_by_reset++;
      foreach (slot_occ[i]) slot_occ[i] = null;
      foreach (buf_occ[i]) buf_occ[i] = null;
      foreach (core_ctx[c]) core_ctx[c].delete();
      core_loads = '{0, 0};
      recq_full = 0;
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
      maybe_hist = '{0, 0, 0};
      maybe_ctx_hist = '{0, 0, 0};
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
      if (trace && (e.occ_start || e.exp_done || e.fe_start || e.ld_done != 0 || e.res_taken != 0))
        $display("trace @%0d: probe start %0d slot %0d buf %0d | exp_done %0d buf %0d | fe_start %0d slot %0d job %0d | ld_done %b | res_taken %b slots %0d %0d | queue full %0d",
                 cycle, e.occ_start, e.occ_start_slot, e.occ_start_buf, e.exp_done, e.exp_done_buf,
                 e.fe_start, e.fe_jd[`BPD_JD_OCC], e.fe_jd[`BPD_JD_JOB], e.ld_done, e.res_taken,
                 e.res_jd_flat[`BPD_JD_OCC], e.res_jd_flat[`BPD_JD_W+:2], e.recq_full);
      get_counts(edge_counts);
      apply_pending();
      check_irq_line(e.irq);
      first_beat_now = 0;
      if (e.beat) on_beat(e);
      if (probed) on_probe(e);
      if (e.m_beat) on_rec_beat(e);
      foreach (aborts[a])
        if (!aborts[a].done) begin
          if (!e.m_ready) aborts[a].backpressured = 1;
          if (e.m_beat) aborts[a].beats_after++;
        end
      begin
        bit [7:0] per_ctx, maybe_ctx;
        int maybe;
        int owned = owned_count(per_ctx, maybe, maybe_ctx);
        owned_hist = '{owned_hist[1], owned_hist[2], owned};
        owned_ctx_hist = '{owned_ctx_hist[1], owned_ctx_hist[2], per_ctx};
        maybe_hist = '{maybe_hist[1], maybe_hist[2], maybe};
        maybe_ctx_hist = '{maybe_ctx_hist[1], maybe_ctx_hist[2], maybe_ctx};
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
        if (probed && !e.occ_start) fail("first beat taken without occ_start at bpd_ingest's ports");
        o.slot = e.occ_start_slot;
        o.buffer = e.occ_start_buf;
        slot_occ[o.slot] = o;
        buf_occ[o.buffer] = o;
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
            int length = (o.beats == 1) ? LEN_ONE : (o.beats < o.expected_beats) ? LEN_SHORT :
                (o.beats == o.expected_beats) ? LEN_EXACT : LEN_LONG;
            cg_malformed.sample(o.reason, cfg_ncce(o.snap), length);
            mal_hits[o.reason][length]++;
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
      cg_detection.sample(int'(rec[`BPD_DET_RNTI_IDX]));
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
      if (slot_occ[o.slot] == o) slot_occ[o.slot] = null;
      sample_outcome(o, status, rec);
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
        if (do_commit) cg_commit.sample(refused);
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
      end else if (a == `BPD_REG_BUSY && check_owned_reads) begin
        int lo = owned_hist[0], hi = owned_hist[0] + maybe_hist[0], hi_sure = owned_hist[0];
        int slots = $countones(value[3:0]);
        foreach (owned_hist[h]) begin
          if (owned_hist[h] < lo) lo = owned_hist[h];
          if (owned_hist[h] + maybe_hist[h] > hi) hi = owned_hist[h] + maybe_hist[h];
          if (owned_hist[h] > hi_sure) hi_sure = owned_hist[h];
        end
        live_reads++;
        if (value[31:10] != 0 || value[7:4] != 0 || slots < lo || slots > hi ||
            (hi_sure == 0 && value[9:8] != 0))
          fail($sformatf("BUSY %h with %0d to %0d occasions owned (%s)", value, lo, hi,
                         owned_text()));
      end else if (a >= `BPD_REG_CTX_BASE && a < 12'h500 && a[6:0] == `BPD_CTX_STATUS &&
                   check_owned_reads) begin
        int c = (a - `BPD_REG_CTX_BASE) >> 7;
        bit all_on = 1, all_off = 1;
        foreach (owned_ctx_hist[h]) begin
          if (owned_ctx_hist[h][c] || maybe_ctx_hist[h][c]) all_off = 0;
          if (!owned_ctx_hist[h][c]) all_on = 0;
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
          if (!occs[i].aborted) occs[i].abort_phase = phase_of(occs[i]);
          occs[i].aborted = 1;
          occs[i].abort_cycle = cycle;
          if (!occs[i].ended) occs[i].aborted_streaming = 1;
          if (!occs[i].ended || occs[i].last_cycle == cycle) occs[i].must_abort = 1;
          note.occs.push_back(occs[i]);
        end
      foreach (core_ctx[c]) begin
        note.behind[c] = -1;
        if (core_ctx[c].size() > 1 && core_ctx[c][0] != ctx)
          for (int j = core_ctx[c].size() - 1; j >= 1; j--)
            if (core_ctx[c][j] == ctx)
              note.behind[c] = core_loads[c] - longint'(core_ctx[c].size()) + longint'(j);
      end
      if (note.occs.size() == 0) begin
        note.empty = 1;
        note.due = cycle + 8;
      end else begin
        int busy = cores_busy(ctx);
        cg_abort.sample(busy);
        abort_core_hits[busy]++;
      end
      aborts.push_back(note);
    endfunction

    // Cores with a job of the context loaded or running
    function int cores_busy(int ctx);
      int n = 0;
      foreach (core_ctx[c]) begin
        bit hit = 0;
        foreach (core_ctx[c][j]) if (core_ctx[c][j] == ctx) hit = 1;
        n += hit;
      end
      return n;
    endfunction

    // Phase of an open occasion in the current cycle
    function int phase_of(bpd_occ o);
      int jobs;
      if (!o.ended || o.last_cycle == cycle) return PH_STREAMING;
      if (o.aborted_streaming || o.reason != 0 || o.expansion == null)
        return recq_full ? PH_QUEUE_FULL : PH_RETIRING;
      if (!o.expanded) return PH_EXPANDING;
      jobs = o.expansion.jobs.size();
      if (o.handed < jobs) return (o.issued > o.handed) ? PH_DECODING : PH_WAITING;
      return recq_full ? PH_QUEUE_FULL : PH_RETIRING;
    endfunction

    // Unit ports: expansion, jobs into the front end and the cores, results
    // into bpd_post, and the record queue
    function void on_probe(bpd_edge e);
      recq_full = e.recq_full;
      if (e.exp_done && buf_occ[e.exp_done_buf] != null) buf_occ[e.exp_done_buf].expanded = 1;
      if (e.fe_start && slot_occ[e.fe_jd[`BPD_JD_OCC]] != null)
        slot_occ[e.fe_jd[`BPD_JD_OCC]].issued++;
      for (int c = 0; c < 2; c++) begin
        bit [`BPD_JD_W-1:0] jd = e.res_jd_flat[c*`BPD_JD_W+:`BPD_JD_W];
        if (e.res_taken[c]) begin
          if (core_ctx[c].size() == 0) fail($sformatf("core %0d handed a result with no job loaded", c));
          else void'(core_ctx[c].pop_front());
          if (slot_occ[jd[`BPD_JD_OCC]] != null) slot_occ[jd[`BPD_JD_OCC]].handed++;
        end
        if (e.ld_done[c]) begin
          core_ctx[c].push_back(int'(e.fe_jd[`BPD_JD_CTX]));
          core_loads[c]++;
          if (slot_occ[e.fe_jd[`BPD_JD_OCC]] != null) slot_occ[e.fe_jd[`BPD_JD_OCC]].loaded++;
        end
      end
    endfunction

    // Outcome, search events, codes and configuration of a closed occasion
    function void sample_outcome(bpd_occ o, int status, bit [127:0] rec);
      int phase = -1;
      if (o.aborted) phase = o.abort_phase;
      else if (status == `BPD_ST_MALFORMED) phase = PH_STREAMING;
      if (phase >= 0) begin
        cg_outcome.sample(status, phase);
        outcome_hits[status][phase]++;
      end
      if (rec[`BPD_OCC_SKIPPED] != 0) cg_search.sample(0);
      if (rec[`BPD_OCC_MERGED] != 0) cg_search.sample(1);
      if (rec[`BPD_OCC_DUPLICATES] != 0) cg_search.sample(2);
      if (rec[`BPD_OCC_OVERFLOW] != 0) cg_search.sample(3);
      if (status != `BPD_ST_COMPLETE || o.expansion == null || o.expansion.jobs.size() == 0) return;

      cg_decode.sample(cfg_lsize(o.snap));
      foreach (o.expansion.jobs[j]) begin
        bpd_job_t job = o.expansion.jobs[j];
        bit [31:0] set_word = cfg_set(o.snap, job.set);
        int n, k, e, mode;
        bpd_code_params(job.a, 1 << job.al_code, n, k, e, mode);
        cg_ratematch.sample(mode, 1 << job.al_code, n);
        cg_set.sample(set_word[`BPD_SETR_UE], set_word[`BPD_SETR_SCRAMBLE]);
      end
      for (int s = 0; s < 2; s++) begin
        bit [31:0] set_word = cfg_set(o.snap, s);
        bit has_job = 0;
        foreach (o.expansion.jobs[j]) if (o.expansion.jobs[j].set == s) has_job = 1;
        if (set_word[`BPD_SETR_UE] && has_job) begin
          cg_hash.sample(cfg_coreset(o.snap), int'(o.slotnum));
          break;
        end
      end
    endfunction

    // Phases met by aborts, errors and resets so far
    function void phase_report();
      string line;
      $display("phases met (streaming, expanding, waiting, decoding, retiring, queue full):");
      for (int s = 1; s <= 3; s++) begin
        line = "";
        for (int p = 1; p <= 6; p++) line = {line, $sformatf(" %4d", outcome_hits[s][p])};
        $display("  status %0d:%s", s, line);
      end
      line = "";
      for (int p = 0; p <= 6; p++) line = {line, $sformatf(" %4d", reset_hits[p])};
      $display("  reset (idle first):%s", line);
      $display("  aborts with 0, 1, 2 cores busy on the context: %0d %0d %0d", abort_core_hits[0],
               abort_core_hits[1], abort_core_hits[2]);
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
