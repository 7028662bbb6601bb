// Testbench of bss_seq with behavioural peak queue, FFT, SSS and DMRS, and a record model

`timescale 1ns / 1ps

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
endclass

// One candidate from its creation in the peak queue to its record
class Candidate;
  localparam int NEVER = 32'h7fff_ffff;

  int                         id;
  logic [    `BSS_CAND_W-1:0] desc;
  logic [               31:0] w;

  // Life in the sequencer, as cycles
  int                         taken_at      = -1;
  int                         offer_at      = -1;
  int                         job_at        = -1;
  int                         job_half      = -1;
  int                         ready_at      = NEVER;
  int                         built_at      = -1;
  int                         sent_at       = -1;

  // Endings
  bit                         trunc;
  int                         trunc_at      = NEVER;
  bit                         flushed;
  int                         flushed_at    = NEVER;
  int                         fft_status    = -1;
  bit                         sss_started;
  bit                         sss_ended;
  logic [ `BSS_SSS_RES_W-1:0] sss_res;
  bit                         dmrs_started;
  bit                         dmrs_ended;
  logic [`BSS_DMRS_RES_W-1:0] dmrs_res;

  function int nid2();
    return int'(desc[`BSS_CAND_NID2]);
  endfunction

  function int nid1();
    return int'(sss_res[`BSS_SSS_NID1]);
  endfunction

  function bit final_known();
    return ready_at != NEVER;
  endfunction

  function void set_ready(int cycle);
    if (cycle < ready_at) ready_at = cycle;
  endfunction

  // A job's ending, in the order of precedence of the job endings
  function int status();
    if (flushed) return 6;
    if (trunc) return 5;
    if (fft_status == 1) return 4;
    if (fft_status == 2) return 5;
    if (!sss_res[0]) return 2;
    if (!dmrs_res[0]) return 3;
    return 1;
  endfunction

  // Both beats, with the fields the status leaves undecided at zero
  function logic [255:0] record();
    logic [127:0] b0;
    logic [127:0] b1;
    int st = status();
    int ibar;
    int lmax = int'(desc[`BSS_CAND_LMAX]);
    b0 = '0;
    b1 = '0;
    b0[2:0] = st[2:0];
    b0[7:4] = desc[`BSS_CAND_GEN];
    b0[11:8] = desc[`BSS_CAND_TAG];
    b0[13:12] = lmax[1:0];
    b0[15:14] = desc[`BSS_CAND_NID2];
    b0[63:48] = desc[`BSS_CAND_NUM];
    b0[95:64] = desc[`BSS_CAND_TIMING];
    b0[111:96] = desc[`BSS_CAND_COARSE];
    b1[15:0] = desc[`BSS_CAND_PSS_METRIC];
    b1[31:16] = desc[`BSS_CAND_PSS_ENERGY];
    if (st == 1 || st == 2 || st == 3) begin
      b1[47:32] = sss_res[`BSS_SSS_METRIC];
      b1[63:48] = sss_res[`BSS_SSS_NORM];
      b1[79:64] = sss_res[`BSS_SSS_POWER];
    end
    if (st == 1 || st == 3) begin
      int nid = 3 * nid1() + nid2();
      b0[24:16]   = sss_res[`BSS_SSS_NID1];
      b0[41:32]   = nid[9:0];
      b0[127:112] = sss_res[`BSS_SSS_FINE];
      b1[95:80]   = sss_res[`BSS_SSS_COH];
      b1[111:96]  = dmrs_res[`BSS_DMRS_BEST];
      b1[127:112] = dmrs_res[`BSS_DMRS_SECOND];
    end
    if (st == 1) begin
      ibar = int'(dmrs_res[`BSS_DMRS_IBAR]);
      b0[27:25] = ibar[2:0];
      if (lmax == 0) begin
        b0[30:28] = ibar[2:0] % 4;
        b0[3] = ibar[2];
      end else begin
        b0[30:28] = ibar[2:0];
      end
    end
    return {b1, b0};
  endfunction
endclass

// One flush and what it ended
class Flush;
  int       at;
  Candidate covered   [$];
  bit       ready_high     = 1;
  int       last_out       = -1;
endclass

// Behavioural unit with a job, a finishing cycle and a result
class Unit;
  Candidate                      cand;
  int                            done_at    = -1;
  int                            busy_until = -1;
  int                            status;
  bit                            flushed;
  int                            flush_by   = -1;
  logic     [`BSS_SSS_RES_W-1:0] result;

  function bit active();
    return cand != null;
  endfunction

  function void clear();
    cand = null;
    done_at = -1;
    busy_until = -1;
    flushed = 0;
    flush_by = -1;
  endfunction
endclass

module tb_bss_seq;

  localparam int TIMEOUT_CYCLES = 3_000_000;
  localparam int QUEUE_DEPTH = `BSS_CAND_QUEUE_DEPTH;
  localparam int SPAN_LAST = `BSS_JOB_SPAN - 1;
  localparam int FLUSH_BOUND = `BSS_FLUSH_BOUND;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT ports
  logic cand_valid = 1'b0;
  wire cand_ready;
  logic [`BSS_CAND_W-1:0] cand_data = '0;
  logic [`BSS_CAND_LEVEL_W-1:0] cand_level = '0;
  logic seg_change = 1'b0;
  logic [`BSS_IDX_W-1:0] seg_start = '0;
  logic flush_req = 1'b0;
  wire job_valid;
  logic job_ready = 1'b0;
  wire [`BSS_JOB_W-1:0] job_data;
  wire fft_flush;
  logic fft_done = 1'b0;
  logic [`BSS_FFT_ST_W-1:0] fft_status = '0;
  wire [`BSS_OWNER_W-1:0] grid_owner0;
  wire [`BSS_OWNER_W-1:0] grid_owner1;
  wire sss_start;
  wire sss_half;
  wire [1:0] sss_nid2;
  wire [`BSS_THRESH_W-1:0] sss_t_sss;
  wire sss_abort;
  logic sss_done = 1'b0;
  logic [`BSS_SSS_RES_W-1:0] sss_result = '0;
  wire dmrs_start;
  wire dmrs_half;
  wire [`BSS_NID_W-1:0] dmrs_nid;
  wire [`BSS_THRESH_W-1:0] dmrs_t_dmrs;
  wire dmrs_abort;
  logic dmrs_done = 1'b0;
  logic [`BSS_DMRS_RES_W-1:0] dmrs_result = '0;
  wire m_axis_tvalid;
  logic m_axis_tready = 1'b0;
  wire [`BSS_REC_BEAT_W-1:0] m_axis_tdata;
  wire m_axis_tlast;
  wire ev_record;
  wire [`BSS_STATUS_W-1:0] ev_status;
  wire ev_flush_done;
  wire flushing;
  wire busy;

  bss_seq dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cand_valid   (cand_valid),
      .cand_ready   (cand_ready),
      .cand_data    (cand_data),
      .cand_level   (cand_level),
      .seg_change   (seg_change),
      .seg_start    (seg_start),
      .flush_req    (flush_req),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job_data     (job_data),
      .fft_flush    (fft_flush),
      .fft_done     (fft_done),
      .fft_status   (fft_status),
      .grid_owner0  (grid_owner0),
      .grid_owner1  (grid_owner1),
      .sss_start    (sss_start),
      .sss_half     (sss_half),
      .sss_nid2     (sss_nid2),
      .sss_t_sss    (sss_t_sss),
      .sss_abort    (sss_abort),
      .sss_done     (sss_done),
      .sss_result   (sss_result),
      .dmrs_start   (dmrs_start),
      .dmrs_half    (dmrs_half),
      .dmrs_nid     (dmrs_nid),
      .dmrs_t_dmrs  (dmrs_t_dmrs),
      .dmrs_abort   (dmrs_abort),
      .dmrs_done    (dmrs_done),
      .dmrs_result  (dmrs_result),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .ev_record    (ev_record),
      .ev_status    (ev_status),
      .ev_flush_done(ev_flush_done),
      .flushing     (flushing),
      .busy         (busy)
  );

  bind bss_seq bss_seq_chk u_chk (
      .clk          (clk),
      .rst_n        (rst_n),
      .cand_valid   (cand_valid),
      .cand_ready   (cand_ready),
      .flush_req    (flush_req),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job_data     (job_data),
      .fft_flush    (fft_flush),
      .fft_done     (fft_done),
      .grid_owner0  (grid_owner0),
      .grid_owner1  (grid_owner1),
      .sss_start    (sss_start),
      .sss_half     (sss_half),
      .sss_abort    (sss_abort),
      .sss_done     (sss_done),
      .dmrs_start   (dmrs_start),
      .dmrs_half    (dmrs_half),
      .dmrs_abort   (dmrs_abort),
      .dmrs_done    (dmrs_done),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .ev_record    (ev_record),
      .ev_flush_done(ev_flush_done),
      .flushing     (flushing),
      .busy         (busy),
      .recq_count   (u_recq.count_reg)
  );

  // Testbench state
  Prng rng;
  int cycle = 0;
  int errors = 0;

  Candidate queue[$];
  Candidate held[$];
  Candidate recq[$];
  Flush flushes[$];
  Unit fft_unit = new();
  Unit sss_unit = new();
  Unit dmrs_unit = new();
  Candidate offered;

  int next_id = 0;
  int recq_level = 0;
  int beat_index = 0;
  bit last_pop = 0;
  int last_pop_status = 0;
  bit model_flushing = 0;

  // Scenario knobs
  int arrival_pct = 0;
  int trunc_pct = 0;
  int seg_pct = 0;
  int flush_pct = 0;
  int ready_mode = 0;
  int ready_stretch = 0;
  int job_ready_pct = 70;
  int fft_min = 20;
  int fft_max = 200;
  int fft_ok_pct = 80;
  int sss_min = 5;
  int sss_max = 120;
  int sss_pass_pct = 60;
  int dmrs_min = 5;
  int dmrs_max = 120;
  int dmrs_pass_pct = 60;
  int reset_req = 0;
  bit flush_now = 0;
  int burst = 0;
  bit verbose = 0;
  bit seg_aim = 0;

  // Counts and measured latencies
  int records = 0;
  int records_by_status[8];
  int ev_records = 0;
  int reset_events = 0;
  int flush_done_events = 0;
  int flush_bound_max = -1;
  int flush_bound_count = 0;
  int late_seg_marks = 0;
  int offer_seg_marks = 0;
  int hold_seg_marks = 0;
  int second_flushes = 0;
  int resets = 0;
  int lat_take_offer_min = 1 << 30, lat_take_offer_max = -1;
  int lat_fft_sss_min = 1 << 30, lat_fft_sss_max = -1;
  int lat_sss_dmrs_min = 1 << 30, lat_sss_dmrs_max = -1;
  int lat_done_rec_min = 1 << 30, lat_done_rec_max = -1;
  int lat_fft_gap_min = 1 << 30, lat_fft_gap_max = -1;
  int fft_done_at = -1;
  int fft_free_at = -1;
  int sss_done_at = -1;
  int end_event_at = -1;
  Candidate end_event_cand;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= 20) $fatal(1, "too many errors");
  endfunction

  function automatic void span(inout int low, inout int high, input int value);
    if (value < low) low = value;
    if (value > high) high = value;
  endfunction

  function automatic bit seg_hits(logic [31:0] start, logic [31:0] w);
    logic [31:0] distance = start - w;
    return distance <= SPAN_LAST;
  endfunction

  // Candidates
  function automatic Candidate make_candidate();
    Candidate c = new();
    logic [`BSS_CAND_W-1:0] d;
    int advance = rng.range(0, `BSS_ADVANCE_MAX);
    int lmax = rng.range(0, 2);
    logic [31:0] timing;
    for (int i = 0; i < 5; i++) d[i*32+:32] = rng.word();
    timing = rng.chance(20) ? 32'hffff_fc00 + rng.range(0, 2047) : rng.word();
    d[`BSS_CAND_NID2] = 2'(rng.range(0, 2));
    d[`BSS_CAND_TIMING] = timing;
    d[`BSS_CAND_LMAX] = lmax[1:0];
    d[`BSS_CAND_ADVANCE] = advance[4:0];
    d[`BSS_CAND_NUM] = next_id[15:0];
    d[`BSS_CAND_TRUNC] = rng.chance(trunc_pct);
    c.id = next_id++;
    c.desc = d;
    c.w = timing - advance;
    return c;
  endfunction

  // Ends of a candidate's life that the model fixes
  function automatic void mark_trunc(Candidate c, int at, int ready);
    if (c.trunc || c.flushed) return;
    c.trunc = 1;
    c.trunc_at = at;
    c.set_ready(ready);
  endfunction

  function automatic bit unbuilt(Candidate c);
    return c.built_at < 0;
  endfunction

  // Random unit results
  function automatic logic [`BSS_SSS_RES_W-1:0] make_sss();
    logic [`BSS_SSS_RES_W-1:0] r;
    for (int i = 0; i < 3; i++) r[i*32+:32] = rng.word();
    r[`BSS_SSS_PASS] = rng.chance(sss_pass_pct);
    r[`BSS_SSS_NID1] = 9'(rng.range(0, `BSS_NID1_NUM - 1));
    return r;
  endfunction

  function automatic logic [`BSS_DMRS_RES_W-1:0] make_dmrs();
    logic [63:0] r;
    r = {rng.word(), rng.word()};
    r[`BSS_DMRS_PASS] = rng.chance(dmrs_pass_pct);
    return r[`BSS_DMRS_RES_W-1:0];
  endfunction

  // Reset of every model
  task automatic reset_models();
    queue.delete();
    held.delete();
    recq.delete();
    flushes.delete();
    fft_unit.clear();
    sss_unit.clear();
    dmrs_unit.clear();
    offered = null;
    recq_level = 0;
    beat_index = 0;
    last_pop = 0;
    model_flushing = 0;
    end_event_cand = null;
  endtask

  // One cycle: inputs go out at the falling edge, after the outputs of the
  // last rising edge have settled, and the models take the cycle's
  // handshakes in the order the sequencer sees them.
  task automatic step();
    bit take;
    bit jtake;
    bit beat;
    bit reset_now;
    bit pending;
    Candidate head;
    Candidate c0;

    cycle++;
    reset_now = (reset_req != 0);
    if (reset_now) reset_req--;
    rst_n = !reset_now;
    #1;

    if (reset_now) begin
      cand_valid = 0;
      seg_change = 0;
      flush_req  = 0;
      job_ready  = 0;
      fft_done   = 0;
      sss_done   = 0;
      dmrs_done  = 0;
      if (m_axis_tvalid) fail("m_axis_tvalid high in reset");
      // The event of a record that left just before the reset falls into it
      if (last_pop) reset_events++;
      reset_models();
      return;
    end

    // Events of the last cycle
    if (ev_record !== last_pop) fail($sformatf("ev_record %0b, expected %0b", ev_record, last_pop));
    if (ev_record) begin
      ev_records++;
      if (ev_status != last_pop_status[2:0])
        fail($sformatf("ev_status %0d, expected %0d", ev_status, last_pop_status));
    end
    last_pop = 0;

    pending  = 0;
    foreach (flushes[i]) if (flushes[i].last_out < 0) pending = 1;
    if (flushing !== model_flushing)
      fail($sformatf("flushing %0b, expected %0b", flushing, model_flushing));
    if (ev_flush_done !== (model_flushing && !pending))
      fail($sformatf("ev_flush_done %0b, expected %0b", ev_flush_done, model_flushing && !pending));
    if (ev_flush_done) flush_done_events++;

    // Record queue occupancy follows the model's builds
    if (m_axis_tvalid !== (recq_level != 0))
      fail($sformatf("m_axis_tvalid %0b with %0d records built", m_axis_tvalid, recq_level));

    // Inputs of this cycle
    cand_valid = (queue.size() != 0);
    cand_level = 5'(queue.size());
    cand_data = (queue.size() != 0) ? queue[0].desc : '0;

    fft_done = fft_unit.active() && fft_unit.done_at == cycle;
    fft_status = fft_unit.status[1:0];
    job_ready = !fft_unit.active() && rng.chance(job_ready_pct);
    sss_done = sss_unit.active() && sss_unit.done_at == cycle;
    sss_result = sss_unit.result;
    dmrs_done = dmrs_unit.active() && dmrs_unit.done_at == cycle;
    dmrs_result = dmrs_unit.result[`BSS_DMRS_RES_W-1:0];

    case (ready_mode)
      0: m_axis_tready = 1;
      1: m_axis_tready = !rng.chance(10);
      2: begin
        if (ready_stretch <= 0) begin
          m_axis_tready = !m_axis_tready;
          ready_stretch = m_axis_tready ? rng.range(2, 40) : rng.range(20, 600);
        end
        ready_stretch--;
      end
      default: m_axis_tready = 0;
    endcase

    flush_req  = flush_now || (flush_pct != 0 && rng.range(0, 9999) < flush_pct);
    flush_now  = 0;
    seg_change = 0;
    if (seg_aim && cand_ready && queue.size() != 0 && rng.chance(5)) begin
      seg_change = 1;
      seg_start  = queue[0].w + rng.range(SPAN_LAST - 2, SPAN_LAST + 1);
    end else if (seg_pct != 0 && rng.range(0, 9999) < seg_pct) begin
      seg_change = 1;
      seg_start  = pick_seg_start();
    end

    take = cand_valid && cand_ready;
    jtake = job_valid && job_ready;
    beat = m_axis_tvalid && m_axis_tready;

    // Candidate taken, with its mark from the peak queue
    c0 = null;
    if (take) begin
      c0 = queue.pop_front();
      c0.taken_at = cycle;
      held.push_back(c0);
      if (c0.desc[`BSS_CAND_TRUNC]) mark_trunc(c0, cycle, cycle + 1);
      if (c0.flushed) c0.set_ready(cycle + 1);
    end

    // Flush: the queue as bss_peak counts it and everything not yet built
    if (flush_req) begin
      Flush f = new();
      f.at = cycle;
      if (model_flushing) second_flushes++;
      if (c0 != null) f.covered.push_back(c0);
      foreach (queue[i]) f.covered.push_back(queue[i]);
      foreach (held[i]) if (unbuilt(held[i]) && held[i] != c0) f.covered.push_back(held[i]);
      foreach (f.covered[i]) begin
        Candidate c = f.covered[i];
        if (!c.flushed) begin
          c.flushed = 1;
          c.flushed_at = cycle;
        end
        if (c.taken_at >= 0) c.set_ready(cycle + 1);
      end
      // A flush with nothing to end is over at once
      if (f.covered.size() == 0) f.last_out = cycle;
      flushes.push_back(f);
      expect_unit_stops();
    end

    // Segment change: queued candidates take the mark in bss_peak, held
    // ones in the sequencer
    if (seg_change) begin
      foreach (queue[i]) if (seg_hits(seg_start, queue[i].w)) queue[i].desc[`BSS_CAND_TRUNC] = 1'b1;
      foreach (held[i]) begin
        Candidate c = held[i];
        if (c.job_at >= 0 || !unbuilt(c) || c.trunc || c.flushed) continue;
        if (!seg_hits(seg_start, c.w)) continue;
        if (c.taken_at == cycle) begin
          late_seg_marks++;
          mark_trunc(c, cycle, cycle + 2);
        end else begin
          if (c == offered) offer_seg_marks++;
          else hold_seg_marks++;
          mark_trunc(c, cycle, cycle + 1);
        end
      end
      // The FFT's own truncation of a running job
      if (fft_unit.active() && !fft_unit.flushed && fft_unit.done_at > cycle + 1 && seg_hits(
              seg_start, fft_unit.cand.w
          ) && rng.chance(
              70
          )) begin
        fft_unit.status  = int'(`BSS_FFT_TRUNCATED);
        fft_unit.done_at = cycle + rng.range(1, 12);
      end
    end

    take_offer();
    if (jtake) take_job();
    unit_events();

    // Record build, oldest first, never in the cycle of a flush
    if (!flush_req && recq_level < `BSS_REC_QUEUE_DEPTH) begin
      head = null;
      foreach (held[i]) begin
        if (unbuilt(held[i])) begin
          head = held[i];
          break;
        end
      end
      if (head != null && head.ready_at <= cycle) begin
        head.built_at = cycle;
        recq.push_back(head);
        recq_level++;
        if (head == end_event_cand) begin
          span(lat_done_rec_min, lat_done_rec_max, cycle + 1 - end_event_at);
          end_event_cand = null;
        end
      end
    end

    if (beat) take_beat();
    if (!m_axis_tready) foreach (flushes[i]) if (flushes[i].last_out < 0) flushes[i].ready_high = 0;

    // Arrivals, visible from the next cycle
    if (burst > 0 || rng.range(0, 999) < arrival_pct) begin
      if (burst > 0) burst--;
      if (queue.size() < QUEUE_DEPTH) queue.push_back(make_candidate());
    end

    model_flushing = flush_req || (model_flushing && pending);
    for (int i = flushes.size() - 1; i >= 0; i--) if (flushes[i].last_out >= 0) flushes.delete(i);
  endtask

  // Segment starts near the window of a candidate, on both sides of the
  // last sample of its window
  function automatic logic [31:0] pick_seg_start();
    Candidate pool[$];
    Candidate c;
    // Aimed at the offered job, the queue head as it is taken, or the held one
    if (seg_aim && rng.chance(80)) begin
      if (offered != null && rng.chance(50)) pool.push_back(offered);
      else if (queue.size() != 0 && cand_ready && rng.chance(60)) pool.push_back(queue[0]);
      else foreach (held[i]) if (unbuilt(held[i]) && held[i].job_at < 0) pool.push_back(held[i]);
    end
    if (pool.size() == 0) foreach (held[i]) if (unbuilt(held[i])) pool.push_back(held[i]);
    foreach (queue[i]) pool.push_back(queue[i]);
    if (fft_unit.active()) pool.push_back(fft_unit.cand);
    if (pool.size() == 0) return rng.word();
    c = pool[rng.range(0, pool.size()-1)];
    case (rng.range(
        0, 5
    ))
      0: return c.w + SPAN_LAST;
      1: return c.w + SPAN_LAST + 1;
      2: return c.w;
      3: return c.w - 1;
      default: return c.w + rng.range(0, 1400);
    endcase
  endfunction

  // After a flush the running units must stop: the FFT by fft_flush, the
  // SSS or DMRS by its abort in the next cycle
  task automatic expect_unit_stops();
    if (fft_unit.active() && fft_unit.done_at != cycle && fft_unit.flush_by < 0 &&
        !fft_unit.flushed)
      fft_unit.flush_by = cycle + 1;
    if (sss_unit.active() && sss_unit.done_at != cycle) sss_unit.flush_by = cycle + 1;
    if (dmrs_unit.active() && dmrs_unit.done_at != cycle) dmrs_unit.flush_by = cycle + 1;
  endtask

  // A new offer is the oldest held candidate that no mark stopped done_before now
  task automatic take_offer();
    if (!job_valid || offered != null) return;
    foreach (held[i]) begin
      Candidate c = held[i];
      if (c.job_at >= 0 || c.offer_at >= 0) continue;
      if ((c.trunc && c.trunc_at < cycle) || (c.flushed && c.flushed_at < cycle)) continue;
      offered = c;
      break;
    end
    if (offered == null) begin
      fail("job offered with no candidate to run");
      return;
    end
    offered.offer_at = cycle;
    span(lat_take_offer_min, lat_take_offer_max, cycle - offered.taken_at);
    if (job_data[`BSS_JOB_WSTART] != offered.w)
      fail($sformatf(
           "candidate %0d: job window start %h, expected %h",
           offered.id,
           job_data[`BSS_JOB_WSTART],
           offered.w
           ));
    if (job_data[`BSS_JOB_ADVANCE] != offered.desc[`BSS_CAND_ADVANCE])
      fail($sformatf("candidate %0d: job advance differs", offered.id));
    if (job_data[`BSS_JOB_COARSE] != offered.desc[`BSS_CAND_COARSE])
      fail($sformatf("candidate %0d: job coarse offset differs", offered.id));
    foreach (held[i]) begin
      Candidate c = held[i];
      if (c == offered) break;
      if (c.job_at < 0 && c.offer_at < 0 && !c.trunc && !c.flushed)
        fail($sformatf("candidate %0d skipped without an ending", c.id));
    end
    // The half must not hold a grid that the back end has still to use
    foreach (held[i]) begin
      Candidate c = held[i];
      if (c == offered || c.job_at < 0 || c.fft_status != 0) continue;
      if (c.flushed || c.dmrs_ended || (c.sss_ended && !c.sss_res[0])) continue;
      if (c.job_half == int'(job_data[`BSS_JOB_HALF]))
        fail($sformatf(
             "candidate %0d: job on half %0d, still used by candidate %0d",
             offered.id,
             job_data[`BSS_JOB_HALF],
             c.id
             ));
    end
  endtask

  task automatic take_job();
    Candidate c = offered;
    if (c == null) begin
      fail("job taken without an offer");
      return;
    end
    offered = null;
    c.job_at = cycle;
    c.job_half = int'(job_data[`BSS_JOB_HALF]);
    if (fft_free_at >= 0 && c.taken_at < fft_free_at && c.offer_at <= fft_free_at + 2 &&
        job_ready_pct == 100)
      span(lat_fft_gap_min, lat_fft_gap_max, cycle - fft_free_at);
    fft_unit.clear();
    fft_unit.cand = c;
    fft_unit.done_at = cycle + rng.range(fft_min, fft_max);
    fft_unit.status = rng.chance(fft_ok_pct) ? int'(`BSS_FFT_OK) : rng.range(1, 2);
    // A job marked after its offer must be stopped once it runs
    if (c.flushed || c.trunc) fft_unit.flush_by = cycle + 2;
  endtask

  // Unit pulses of this cycle
  task automatic unit_events();
    Candidate sss_cand;
    Candidate dmrs_cand;
    // FFT
    if (fft_flush) begin
      if (!fft_unit.active()) fail("fft_flush with no FFT job");
      else if (!fft_unit.cand.flushed && !fft_unit.cand.trunc)
        fail($sformatf("candidate %0d: fft_flush for a live job", fft_unit.cand.id));
      else if (fft_unit.done_at > cycle) begin
        fft_unit.flushed = 1;
        fft_unit.status  = int'(`BSS_FFT_FLUSHED);
        fft_unit.done_at = cycle + rng.range(1, 6);
      end
      fft_unit.flush_by = -1;
    end
    if (fft_unit.active() && fft_unit.flush_by >= 0 && cycle > fft_unit.flush_by &&
        fft_unit.done_at > cycle) begin
      fail($sformatf("candidate %0d: no fft_flush", fft_unit.cand.id));
      fft_unit.flush_by = -1;
    end
    if (fft_done) begin
      Candidate c = fft_unit.cand;
      if (c.flushed_at > cycle && !(c.trunc && c.trunc_at <= c.job_at)) begin
        c.fft_status = fft_unit.status;
        if (fft_unit.status != int'(`BSS_FFT_OK)) begin
          c.set_ready(cycle + 1);
          end_event_at   = cycle;
          end_event_cand = c;
        end else begin
          fft_done_at = cycle;
        end
      end
      fft_unit.clear();
      fft_free_at = cycle;
    end

    // SSS, whose done can meet the abort
    sss_cand = sss_unit.cand;
    if (sss_unit.active() && !sss_abort && sss_unit.flush_by >= 0 && cycle >= sss_unit.flush_by &&
        !sss_done) begin
      fail("no sss_abort after the flush");
      sss_unit.flush_by = -1;
    end
    if (sss_done) begin
      Candidate c = sss_unit.cand;
      if (c.flushed_at > cycle) begin
        c.sss_ended = 1;
        c.sss_res   = sss_unit.result;
        if (!sss_unit.result[0]) begin
          c.set_ready(cycle + 1);
          end_event_at   = cycle;
          end_event_cand = c;
        end else begin
          sss_done_at = cycle;
        end
      end
      sss_unit.clear();
    end
    if (sss_abort) begin
      if (sss_cand == null) fail("sss_abort with no SSS job");
      else if (!sss_cand.flushed) fail("sss_abort for a live job");
      sss_unit.clear();
      sss_unit.busy_until = cycle + rng.range(0, 4);
    end
    if (sss_start) begin
      Candidate c = null;
      if (sss_unit.active() || cycle <= sss_unit.busy_until) fail("sss_start while the SSS runs");
      foreach (held[i]) begin
        if (held[i].fft_status == 0 && !held[i].sss_started && held[i].flushed_at >= cycle) begin
          c = held[i];
          break;
        end
      end
      if (c == null) begin
        fail("sss_start with no job waiting");
      end else begin
        c.sss_started = 1;
        span(lat_fft_sss_min, lat_fft_sss_max, cycle - fft_done_at);
        if (sss_half != c.job_half[0])
          fail($sformatf("candidate %0d: SSS on the other half", c.id));
        if (sss_nid2 != c.desc[`BSS_CAND_NID2]) fail($sformatf("candidate %0d: sss_nid2", c.id));
        if (sss_t_sss != c.desc[`BSS_CAND_T_SSS]) fail($sformatf("candidate %0d: sss_t_sss", c.id));
        sss_unit.clear();
        sss_unit.cand = c;
        sss_unit.done_at = cycle + rng.range(sss_min, sss_max);
        sss_unit.result = make_sss();
        if (c.flushed) sss_unit.flush_by = cycle + 1;
      end
    end

    // DMRS
    dmrs_cand = dmrs_unit.cand;
    if (dmrs_unit.active() && !dmrs_abort && dmrs_unit.flush_by >= 0 &&
        cycle >= dmrs_unit.flush_by && !dmrs_done) begin
      fail("no dmrs_abort after the flush");
      dmrs_unit.flush_by = -1;
    end
    if (dmrs_done) begin
      Candidate c = dmrs_unit.cand;
      if (c.flushed_at > cycle) begin
        c.dmrs_ended = 1;
        c.dmrs_res   = dmrs_unit.result[`BSS_DMRS_RES_W-1:0];
        c.set_ready(cycle + 1);
        end_event_at   = cycle;
        end_event_cand = c;
      end
      dmrs_unit.clear();
    end
    if (dmrs_abort) begin
      if (dmrs_cand == null) fail("dmrs_abort with no DMRS job");
      else if (!dmrs_cand.flushed) fail("dmrs_abort for a live job");
      dmrs_unit.clear();
      dmrs_unit.busy_until = cycle + rng.range(0, 4);
    end
    if (dmrs_start) begin
      Candidate c = null;
      if (dmrs_unit.active() || cycle <= dmrs_unit.busy_until)
        fail("dmrs_start while the DMRS runs");
      foreach (held[i]) begin
        if (held[i].sss_ended && held[i].sss_res[0] && !held[i].dmrs_started &&
            held[i].flushed_at >= cycle) begin
          c = held[i];
          break;
        end
      end
      if (c == null) begin
        fail("dmrs_start with no job waiting");
      end else begin
        int nid = 3 * c.nid1() + c.nid2();
        c.dmrs_started = 1;
        span(lat_sss_dmrs_min, lat_sss_dmrs_max, cycle - sss_done_at);
        if (dmrs_half != c.job_half[0])
          fail($sformatf("candidate %0d: DMRS on the other half", c.id));
        if (dmrs_nid != nid[9:0])
          fail($sformatf("candidate %0d: dmrs_nid %0d, expected %0d", c.id, dmrs_nid, nid));
        if (dmrs_t_dmrs != c.desc[`BSS_CAND_T_DMRS]) fail($sformatf("candidate %0d: t_dmrs", c.id));
        dmrs_unit.clear();
        dmrs_unit.cand = c;
        dmrs_unit.done_at = cycle + rng.range(dmrs_min, dmrs_max);
        dmrs_unit.result = {54'd0, make_dmrs()};
        if (c.flushed) dmrs_unit.flush_by = cycle + 1;
      end
    end
  endtask

  // Record beats against the oldest built record
  task automatic take_beat();
    Candidate c;
    logic [255:0] expected;
    if (recq.size() == 0) begin
      fail("record beat with no record built");
      return;
    end
    c = recq[0];
    expected = c.record();
    if (m_axis_tlast !== (beat_index == 1)) fail("tlast not on the second beat");
    if (m_axis_tdata !== expected[beat_index*128+:128])
      fail($sformatf(
           "candidate %0d beat %0d:\n got %h\nwant %h",
           c.id,
           beat_index,
           m_axis_tdata,
           expected[beat_index*128+:128]
           ));
    if (beat_index == 0) begin
      beat_index = 1;
      return;
    end
    beat_index = 0;
    void'(recq.pop_front());
    recq_level--;
    c.sent_at = cycle;
    records++;
    records_by_status[c.status()]++;
    last_pop = 1;
    last_pop_status = c.status();
    foreach (held[i]) begin
      if (held[i] == c) begin
        held.delete(i);
        break;
      end
    end
    // Flushes whose last record this was
    foreach (flushes[i]) begin
      Flush f = flushes[i];
      bit   all_out = 1;
      if (f.last_out >= 0) continue;
      foreach (f.covered[k]) if (f.covered[k].sent_at < 0) all_out = 0;
      if (!all_out) continue;
      f.last_out = cycle;
      if (f.ready_high) begin
        int bound = cycle - (f.at - 1);
        flush_bound_count++;
        if (bound > flush_bound_max) flush_bound_max = bound;
        if (verbose)
          $display(
              "flush at %0d: %0d ended, last left %0d cycles after the write",
              f.at,
              f.covered.size(),
              bound
          );
        if (bound > FLUSH_BOUND - 1)
          fail($sformatf("last FLUSHED record left %0d cycles after the CMD write", bound));
      end
    end
  endtask

  initial begin
    forever begin
      @(negedge clk);
      step();
    end
  end

  // Scenario helpers
  // The scenario moves after the rising edge, so that every change of a knob
  // takes effect at the next falling edge
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit quiet();
    return queue.size() == 0 && held.size() == 0 && !fft_unit.active() && !sss_unit.active() &&
        !dmrs_unit.active() && !model_flushing && burst == 0;
  endfunction

  task automatic drain(string name, int limit);
    int start = cycle;
    arrival_pct = 0;
    flush_pct = 0;
    seg_pct = 0;
    burst = 0;
    if (ready_mode == 3) ready_mode = 0;
    while (!quiet()) begin
      if (cycle - start > limit) begin
        fail($sformatf("%s: not drained, %0d queued, %0d held", name, queue.size(), held.size()));
        foreach (held[i])
        $display(
            "  candidate %0d taken %0d offer %0d job %0d ready %0d built %0d",
            held[i].id,
            held[i].taken_at,
            held[i].offer_at,
            held[i].job_at,
            held[i].ready_at,
            held[i].built_at
        );
        reset_req = 3;
        wait_cycles(4);
        break;
      end
      wait_cycles(1);
    end
    wait_cycles(8);
    if (busy) fail($sformatf("%s: busy high when idle", name));
    if (flushing) fail($sformatf("%s: flushing high when idle", name));
    $display("cycle %0d: %s done, %0d records, %0d errors", cycle, name, records, errors);
  endtask

  task automatic set_units(int fmin, int fmax, int smin, int smax, int dmin, int dmax);
    fft_min  = fmin;
    fft_max  = fmax;
    sss_min  = smin;
    sss_max  = smax;
    dmrs_min = dmin;
    dmrs_max = dmax;
  endtask

  // Random traffic
  task automatic phase_random(string name, int cycles, int mode, int arrival, int trunc, int seg,
                              int flush);
    ready_mode  = mode;
    arrival_pct = arrival;
    trunc_pct   = trunc;
    seg_pct     = seg;
    flush_pct   = flush;
    wait_cycles(cycles);
    drain(name, 200_000);
  endtask

  // Flush with the record queue full, both halves busy, a candidate held
  // and a full candidate queue, the ready high from the CMD write on
  task automatic phase_flush_full(int rounds);
    for (int r = 0; r < rounds; r++) begin
      ready_mode = 3;
      trunc_pct = 0;
      fft_ok_pct = 100;
      sss_pass_pct = 100;
      set_units(2, 6, 2, 6, 2, 6);
      burst = 4;
      while (recq_level < `BSS_REC_QUEUE_DEPTH) wait_cycles(1);
      // One job in the back end, the next in the FFT
      set_units(2, 6, 3000, 5000, 3000, 5000);
      burst = 1;
      while (!(sss_unit.active() || dmrs_unit.active())) wait_cycles(1);
      set_units(3000, 5000, 3000, 5000, 3000, 5000);
      burst = 1;
      while (!fft_unit.active()) wait_cycles(1);
      burst = QUEUE_DEPTH + 2;
      while (burst > 0 || queue.size() < QUEUE_DEPTH) wait_cycles(1);
      wait_cycles(rng.range(0, 20));
      // The CMD write is the cycle done_before flush_req
      ready_mode = 0;
      wait_cycles(1);
      flush_now = 1;
      wait_cycles(1);
      sss_pass_pct = 60;
      if (r % 3 == 1) begin
        // A second flush, while the first is still in progress
        wait_cycles(rng.range(2, 30));
        burst = rng.range(1, 6);
        wait_cycles(rng.range(1, 8));
        flush_now = 1;
      end
      wait_cycles(300);
      set_units(20, 200, 5, 120, 5, 120);
      fft_ok_pct = 80;
      drain("flush full", 100_000);
    end
  endtask

  // Flushes that find nothing, or only candidates arriving around them
  task automatic phase_flush_edges();
    int done_before;
    ready_mode = 0;
    // Nothing to end
    for (int r = 0; r < 4; r++) begin
      done_before = flush_done_events;
      flush_now   = 1;
      wait_cycles(4);
      if (flush_done_events != done_before + 1) fail("flush with nothing to end: no ev_flush_done");
    end
    // A candidate entering with the CMD write is flushed, one entering
    // with flush_req is not
    for (int r = 0; r < 6; r++) begin
      set_units(20, 60, 5, 30, 5, 30);
      burst = 1;
      if (r % 2 == 0) wait_cycles(1);
      flush_now = 1;
      wait_cycles(1);
      drain("flush edge", 20_000);
    end
    // Flushes landing on every step of one job
    for (int r = 0; r < 40; r++) begin
      set_units(10, 40, 5, 30, 5, 30);
      ready_mode = r % 3;
      burst = rng.range(1, 3);
      wait_cycles(rng.range(1, 90));
      flush_now = 1;
      wait_cycles(1);
      drain("flush step", 20_000);
    end
  endtask

  // Resets in the middle of traffic
  task automatic phase_resets(int rounds);
    for (int r = 0; r < rounds; r++) begin
      ready_mode = rng.range(0, 2);
      arrival_pct = 40;
      trunc_pct = 5;
      seg_pct = 20;
      flush_pct = 5;
      set_units(10, 150, 5, 80, 5, 80);
      wait_cycles(rng.range(50, 3000));
      reset_req = rng.range(1, 4);
      resets++;
      wait_cycles(reset_req + 1);
      drain("reset", 200_000);
    end
  endtask

  // Watchdog
  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

  initial begin
    automatic longint unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng = new(seed);
    verbose = $test$plusargs("verbose");
    reset_req = 3;
    wait_cycles(5);

    set_units(20, 200, 5, 120, 5, 120);
    phase_random("plain", 100_000, 0, 20, 0, 0, 0);
    phase_random("backpressure", 100_000, 1, 30, 5, 0, 0);
    phase_random("segments", 150_000, 1, 40, 5, 30, 0);
    set_units(5, 40, 2, 20, 2, 20);
    phase_random("stalls", 200_000, 2, 60, 5, 10, 0);
    set_units(20, 200, 5, 120, 5, 120);
    phase_random("flushes", 200_000, 1, 40, 5, 20, 8);
    set_units(1, 4, 1, 4, 1, 4);
    job_ready_pct = 100;
    phase_random("short jobs", 30_000, 1, 300, 5, 30, 10);
    // Segment changes aimed at held and offered candidates, with the FFT slow
    // to take its jobs
    job_ready_pct = 4;
    seg_aim = 1;
    set_units(5, 60, 5, 40, 5, 40);
    phase_random("marks", 150_000, 1, 100, 2, 300, 0);
    phase_random("marks and flushes", 40_000, 1, 100, 2, 300, 30);
    seg_aim = 0;
    job_ready_pct = 70;
    phase_flush_full(30);
    phase_flush_edges();
    phase_resets(30);

    wait_cycles(10);
    errors += dut.u_chk.error_count;
    $display(
        "records %0d: detected %0d no_sss %0d no_dmrs %0d overrun %0d truncated %0d flushed %0d",
        records, records_by_status[1], records_by_status[2], records_by_status[3],
        records_by_status[4], records_by_status[5], records_by_status[6]);
    $display(
        "segment marks: at the take %0d, held %0d, offered %0d; second flushes %0d; resets %0d",
        late_seg_marks, hold_seg_marks, offer_seg_marks, second_flushes, resets);
    $display("flush: %0d bounds measured, last FLUSHED record at most %0d cycles after the write",
             flush_bound_count, flush_bound_max);
    $display("latency: take to offer %0d..%0d, FFT done to sss_start %0d..%0d", lat_take_offer_min,
             lat_take_offer_max, lat_fft_sss_min, lat_fft_sss_max);
    $display("latency: SSS done to dmrs_start %0d..%0d, ending to first beat valid %0d..%0d",
             lat_sss_dmrs_min, lat_sss_dmrs_max, lat_done_rec_min, lat_done_rec_max);
    $display("latency: FFT done to the next job taken, candidate waiting %0d..%0d",
             lat_fft_gap_min, lat_fft_gap_max);
    if (ev_records + reset_events != records) fail("ev_record count differs from the records");
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
  end

endmodule
