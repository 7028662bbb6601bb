// Testbench of bss_ingest

// Lint waivers: the monitor updates the reference model with blocking
// assignments on purpose, testbench variables start from their declaration
// values, and the classes share this file.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */

`include "bss_defs.vh"

// Random numbers drawn alike in every simulator
class Prng;
  local longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h6a09_e667_f3bc_c908;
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

// One filtered sample as bss_pss should see it
class HbSample;
  logic [19:0] data;
  logic [31:0] index;
  bit          restart;
  logic [ 3:0] gen;
  logic [ 3:0] tag;
  int          accepted_at;
endclass

// Sample input, segments, half-band filter and ring contents, written from
// the interface specification. Indices are kept relative to the sample time
// at reset, which the testbench can preload.
class IngestModel;
  logic [47:0] base;
  logic [31:0] samples       [$];
  int          accepted_at   [$];
  int          segment_first;
  bit          started;
  logic [ 3:0] last_tuser;
  int          fifo_count;
  bit          popped_last;
  int          popped_at     [$];

  function void reset(logic [47:0] new_base);
    base = new_base;
    samples.delete();
    accepted_at.delete();
    segment_first = 0;
    started = 0;
    last_tuser = '0;
    fifo_count = 0;
    popped_last = 0;
    popped_at.delete();
  endfunction

  function int count();
    return samples.size();
  endfunction

  function int accepted_cycle(int n);
    return accepted_at[n];
  endfunction

  function logic [47:0] time_now();
    return base + 48'(samples.size());
  endfunction

  function int tap(int j);
    case (j)
      0, 10: return 2;
      2, 8: return -45;
      4, 6: return 299;
      5: return 512;
      default: return 0;
    endcase
  endfunction

  function int part(int n, int p);
    logic signed [15:0] v;
    v = samples[n][16*p+:16];
    return int'(v);
  endfunction

  // y(n) = sat10((sum of h(j) x(n - j) + 2^14) >> 15), zero before the
  // segment's first sample
  function logic [19:0] filter(int n);
    logic [19:0] y;
    for (int p = 0; p < 2; p++) begin
      longint acc = 0;
      longint r;
      for (int j = 0; j < 11; j++) begin
        if (n - j >= segment_first) acc += longint'(tap(j)) * longint'(part(n - j, p));
      end
      r = (acc + 16384) >>> 15;
      if (r > 511) r = 511;
      if (r < -512) r = -512;
      y[10*p+:10] = r[9:0];
    end
    return y;
  endfunction

  // Input FIFO occupancy: drains one sample every other cycle when not empty
  function bit tready();
    return fifo_count < `BSS_IN_FIFO_DEPTH;
  endfunction

  function void step_fifo(bit accept, int now);
    bit pop = (fifo_count > 0) && !popped_last;
    fifo_count += int'(accept) - int'(pop);
    popped_last = pop;
    if (pop) popped_at.push_back(now);
  endfunction

  function int popped();
    return popped_at.size();
  endfunction

  function int popped_cycle(int n);
    return popped_at[n];
  endfunction

  function HbSample accept(logic [31:0] data, logic [3:0] tuser, logic [3:0] gen, int now,
                           output bit new_segment);
    HbSample s = new();
    s.restart   = !started || (tuser != last_tuser);
    new_segment = started && (tuser != last_tuser);
    if (s.restart) segment_first = samples.size();
    s.index = base[31:0] + 32'(samples.size());
    samples.push_back(data);
    accepted_at.push_back(now);
    s.data = filter(samples.size() - 1);
    s.gen = gen;
    s.tag = tuser;
    s.accepted_at = now;
    started = 1;
    last_tuser = tuser;
    return s;
  endfunction

  // Word addr with ring_count at r_rel samples past the base. Known words are
  // those written since reset and the cleared words below sample 0. With an
  // odd count the newest word holds a lone even sample, and only its lane 0
  // is known.
  function bit ring_word(int addr, longint r_rel, bit clear_done, output logic [63:0] data,
                         output bit lone);
    longint pairs = r_rel / 2;
    longint base_pair = longint'(base[11:1]);
    data = 'x;
    lone = 0;
    if (r_rel % 2 == 1 && longint'(addr) == (base_pair + pairs) % 2048) begin
      data[31:0] = samples[2*pairs];
      lone = 1;
      return 1;
    end
    if (pairs > 0) begin
      longint top = pairs - 1;
      longint top_word = (base_pair + top) % 2048;
      longint j = top - (top_word - longint'(addr) + 2048) % 2048;
      if (j >= 0) begin
        data = {samples[2*j+1], samples[2*j]};
        return 1;
      end
    end
    if (clear_done && addr >= 2048 - 6) begin
      data = '0;
      return 1;
    end
    return 0;
  endfunction
endclass

// A granted ring read and what it must return
class RingRead;
  int          due;
  int          addr;
  bit          known;
  bit          lone;
  logic [63:0] data;
endclass

module tb_bss_ingest;

  localparam int TIMEOUT_CYCLES = 3_000_000;
  localparam int CLEAR_SETTLE = 16;
  localparam int RING_LATENCY_LIMIT = 24;
  // Cycles from the pop of an even sample to ring_count covering it when its
  // partner stays away: 8 cycles of waiting and the write
  localparam int LONE_LATENCY = 9;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   now = 0;

  always #5 clk = ~clk;
  always @(posedge clk) now <= now + 1;

  // DUT ports
  logic                        s_axis_tvalid = 1'b0;
  wire                         s_axis_tready;
  logic [   `BSS_SAMPLE_W-1:0] s_axis_tdata = '0;
  logic [    `BSS_TUSER_W-1:0] s_axis_tuser = '0;
  logic [      `BSS_GEN_W-1:0] cfg_gen = '0;
  wire                         hb_valid;
  wire  [2*`BSS_CORR_IN_W-1:0] hb_data;
  wire  [      `BSS_IDX_W-1:0] hb_index;
  wire                         hb_restart;
  wire  [      `BSS_GEN_W-1:0] hb_gen;
  wire  [    `BSS_TUSER_W-1:0] hb_tag;
  logic                        ring_rd_req = 1'b0;
  logic [`BSS_RING_ADDR_W-1:0] ring_rd_addr = '0;
  wire                         ring_rd_gnt;
  wire                         ring_rd_valid;
  wire  [`BSS_RING_DATA_W-1:0] ring_rd_data;
  wire  [      `BSS_IDX_W-1:0] ring_count;
  wire  [      `BSS_IDX_W-1:0] sample_count;
  wire                         seg_change;
  wire  [      `BSS_IDX_W-1:0] seg_start;
  wire  [     `BSS_TIME_W-1:0] sample_time;
  wire                         ev_sample;
  wire                         ev_rate_err;
  wire                         ev_segment;

  bss_ingest dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .cfg_gen      (cfg_gen),
      .hb_valid     (hb_valid),
      .hb_data      (hb_data),
      .hb_index     (hb_index),
      .hb_restart   (hb_restart),
      .hb_gen       (hb_gen),
      .hb_tag       (hb_tag),
      .ring_rd_req  (ring_rd_req),
      .ring_rd_addr (ring_rd_addr),
      .ring_rd_gnt  (ring_rd_gnt),
      .ring_rd_valid(ring_rd_valid),
      .ring_rd_data (ring_rd_data),
      .ring_count   (ring_count),
      .sample_count (sample_count),
      .seg_change   (seg_change),
      .seg_start    (seg_start),
      .sample_time  (sample_time),
      .ev_sample    (ev_sample),
      .ev_rate_err  (ev_rate_err),
      .ev_segment   (ev_segment)
  );

  // Testbench state
  Prng               rng;
  IngestModel        model;
  HbSample           hb_expected                [$];
  RingRead           reads                      [$];
  int                seg_expected               [$];
  int                errors = 0;
  int                since_reset = 0;
  bit                was_reset = 1'b0;
  logic       [31:0] expected_seg_start = '0;
  logic       [31:0] last_ring_count = '0;

  // Stimulus settings, changed by the phases
  int                rate_mode = 0;
  int                data_mode = 0;
  int                tuser_percent = 0;
  int                double_percent = 0;
  int                gen_percent = 0;
  int                read_mode = 0;
  bit                source_on = 1'b0;
  int                sent = 0;

  // Statistics
  int                stalled_cycles = 0;
  int                rate_err_pulses = 0;
  int                segment_events = 0;
  int                seg_changes = 0;
  int                hb_outputs = 0;
  int                hb_latency_min = 1 << 30;
  int                hb_latency_max = 0;
  int                ring_latency_min = 1 << 30;
  int                ring_latency_max = 0;
  int                reads_granted = 0;
  int                reads_refused = 0;
  int                refused_run = 0;
  int                pair_writes = 0;
  int                lone_writes = 0;
  int                lone_latency_min = 1 << 30;
  int                lone_latency_max = 0;
  int                lone_reads = 0;
  int                race_newest = 0;
  int                race_oldest = 0;
  int                saturated = 0;
  int                resets = 0;
  int                first_cycle_samples = 0;

  // Distance of a 32-bit index from the sample time at reset
  function automatic longint rel(logic [31:0] value);
    logic [31:0] distance = value - model.base[31:0];
    return longint'(distance);
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("t=%0d: %s", now, message);
  endfunction

  // Sample source
  function automatic int pick_gap();
    case (rate_mode)
      0: return 2;
      1: return rng.range(1, 4);
      2: return rng.chance(70) ? 1 : rng.range(2, 12);
      3: return 16;
      4: return rng.range(2, 16);
      5: return rng.chance(80) ? 2 : rng.range(3, 14);
      default: return 1;
    endcase
  endfunction

  // One part of a sample: random, moderate, full scale, LSB only or +-1
  function automatic logic [15:0] pick_part();
    int pick = rng.range(0, 3);
    case (data_mode)
      1: return 16'(rng.range(-2048, 2047));
      2: begin
        if (pick == 0) return 16'h7fff;
        if (pick == 1) return 16'h8000;
        if (pick == 2) return 16'h8001;
        return rng.chance(50) ? 16'h7fff : 16'h8000;
      end
      3: return 16'(rng.range(-1, 1));
      4: return rng.chance(50) ? 16'h0001 : 16'hffff;
      default: return 16'(rng.word());
    endcase
  endfunction

  logic [3:0] tuser_now = '0;
  logic [3:0] tuser_before = '0;
  int double_countdown = 0;

  function automatic logic [3:0] next_tuser();
    bit change = rng.chance(tuser_percent);
    if (double_countdown > 0) begin
      double_countdown--;
      if (double_countdown == 0) begin
        logic [3:0] previous = tuser_now;
        tuser_now = rng.chance(50) ? tuser_before : 4'(tuser_now + rng.range(1, 15));
        tuser_before = previous;
        return tuser_now;
      end
    end
    if (change) begin
      tuser_before = tuser_now;
      tuser_now = 4'(tuser_now + rng.range(1, 15));
      if (rng.chance(double_percent)) double_countdown = rng.range(1, 5);
    end
    return tuser_now;
  endfunction

  initial begin : source
    int gap;
    @(negedge clk);
    forever begin
      gap = pick_gap();
      repeat (gap - 1) @(negedge clk);
      if (!source_on) begin
        @(negedge clk);
        continue;
      end
      s_axis_tvalid = 1'b1;
      s_axis_tdata  = {pick_part(), pick_part()};
      s_axis_tuser  = next_tuser();
      do @(posedge clk); while (!s_axis_tready);
      sent++;
      @(negedge clk);
      s_axis_tvalid = 1'b0;
      s_axis_tdata  = 'x;
    end
  end

  initial begin : generation
    forever begin
      @(negedge clk);
      if (rng != null && rng.chance(gen_percent)) cfg_gen = 4'(rng.word());
    end
  end

  // Ring reader standing in for bss_fft
  bit gnt_seen = 1'b0;
  int burst_left = 0;
  longint walk_pair = -1;

  // Words counts a word holding a lone sample, so the newest word read can
  // be that one.
  function automatic bit pick_read(output int addr);
    longint r_rel = rel(ring_count);
    longint words = (r_rel + 1) / 2;
    longint low = (words > 2048) ? words - 2048 : 0;
    bit clear_done = since_reset >= CLEAR_SETTLE;
    longint j;
    longint base_pair = longint'(model.base[11:1]);
    int kind = rng.range(0, 99);
    if (words == 0 || (kind < 8 && read_mode != 4)) begin
      if (!clear_done) return 0;
      addr = 2048 - rng.range(1, 6);
      return 1;
    end
    if (read_mode == 3) begin
      if (walk_pair < low || walk_pair >= words || rng.chance(1)) begin
        walk_pair = words - 1 - longint'(rng.range(0, int'(words - 1 - low)));
      end
      j = walk_pair;
      walk_pair++;
    end else if (kind < 30 || read_mode == 4) begin
      j = words - 1;
    end else if (kind < 50) begin
      j = low;
    end else begin
      j = low + longint'(rng.range(0, int'(words - 1 - low)));
    end
    addr = int'((base_pair + j) % 2048);
    return 1;
  endfunction

  initial begin : reader
    int addr;
    forever begin
      @(negedge clk);
      if (!rst_n || model == null) begin
        ring_rd_req = 1'b0;
        burst_left  = 0;
        continue;
      end
      if (ring_rd_req && !gnt_seen) begin
        if (rng.chance(20) && pick_read(addr)) ring_rd_addr = 11'(addr);
        continue;
      end
      ring_rd_req = 1'b0;
      case (read_mode)
        0: if (!rng.chance(30)) continue;
        1: ;
        4: ;
        2: begin
          if (burst_left == 0) begin
            burst_left = rng.chance(50) ? rng.range(1, 30) : -rng.range(1, 60);
          end
          if (burst_left < 0) begin
            burst_left++;
            continue;
          end
          burst_left--;
        end
        default: if ((now % 2) != 0) continue;
      endcase
      if (pick_read(addr)) begin
        ring_rd_req  = 1'b1;
        ring_rd_addr = 11'(addr);
      end
    end
  end

  // Monitor and reference model
  always @(posedge clk) begin
    if (!rst_n) begin
      if (was_reset) begin
        if (hb_valid !== 1'b0) fail("hb_valid in reset");
        if (ring_rd_valid !== 1'b0) fail("ring_rd_valid in reset");
        if (seg_change !== 1'b0) fail("seg_change in reset");
      end
      if (s_axis_tready !== 1'b0) fail("s_axis_tready high in reset");
      if (ring_rd_gnt !== 1'b0) fail("ring_rd_gnt in reset");
      if (ev_sample || ev_rate_err || ev_segment) fail("counter event in reset");
      model.reset(48'd0);
      hb_expected.delete();
      reads.delete();
      seg_expected.delete();
      expected_seg_start = '0;
      last_ring_count = '0;
      since_reset = 0;
      refused_run = 0;
      gnt_seen = 1'b0;
      was_reset = 1'b1;
    end else begin
      check_cycle();
      was_reset = 1'b0;
      since_reset++;
    end
  end

  // Right after reset the clear of the words below sample 0 can hold a lone
  // write back.
  function automatic int lone_limit(int n);
    int popped_since = model.popped_cycle(n) - (now - since_reset);
    return (popped_since < CLEAR_SETTLE) ? LONE_LATENCY + CLEAR_SETTLE : LONE_LATENCY;
  endfunction

  // ring_count has just become odd to cover even sample n
  function automatic void check_lone(int n);
    int latency;
    if (n >= model.popped()) return;
    latency = now - model.popped_cycle(n);
    lone_writes++;
    if (latency < lone_latency_min) lone_latency_min = latency;
    if (latency > lone_latency_max) lone_latency_max = latency;
    if (latency < LONE_LATENCY)
      fail($sformatf("even sample %0d written alone %0d cycles after it left the FIFO", n, latency));
    if (latency > lone_limit(n))
      fail($sformatf("even sample %0d counted %0d cycles after it left the FIFO", n, latency));
  endfunction

  task automatic check_cycle();
    bit exp_tready = model.tready();
    bit accept = s_axis_tvalid && exp_tready;
    bit new_segment = 1'b0;
    longint r_rel = rel(ring_count);
    longint r_last = rel(last_ring_count);
    logic [47:0] time_now = model.time_now();
    logic [31:0] time_low = time_now[31:0];
    HbSample taken = null;

    // Handshake and events
    if (s_axis_tready !== exp_tready)
      fail($sformatf("s_axis_tready %b, FIFO model holds %0d", s_axis_tready, model.fifo_count));
    if (ev_sample !== accept) fail("ev_sample differs from the accepted samples");
    if (ev_rate_err !== (s_axis_tvalid && !exp_tready)) fail("ev_rate_err differs");
    if (s_axis_tvalid && !exp_tready) stalled_cycles++;
    if (ev_rate_err) rate_err_pulses++;

    // Sample time before this cycle's sample
    if (sample_time !== model.time_now())
      fail($sformatf("sample_time %h, expected %h", sample_time, model.time_now()));
    if (sample_count !== time_low) fail("sample_count differs from the sample time");

    // Ring count: monotonic, never ahead of the samples taken, odd only for a
    // lone even sample, which its odd partner then completes
    if (r_rel < r_last || r_rel > r_last + 2) fail("ring_count not monotonic");
    if (r_last % 2 == 1 && r_rel > r_last + 1) fail("ring_count passed a lone sample by two");
    if (r_rel > longint'(model.count())) fail("ring_count ahead of the samples taken");
    if (r_rel % 2 == 1 && r_rel > longint'(model.popped()))
      fail("ring_count odd before its even sample left the FIFO");
    for (longint s = r_last; s < r_rel; s++) begin
      if (s % 2 == 1) begin
        int latency = now - model.accepted_cycle(int'(s));
        pair_writes++;
        if (latency < ring_latency_min) ring_latency_min = latency;
        if (latency > ring_latency_max) ring_latency_max = latency;
      end else if (s + 1 == r_rel) begin
        check_lone(int'(s));
      end
    end
    if (model.count() >= 2) begin
      int newest = (model.count() / 2) * 2 - 1;
      int waited = now - model.accepted_cycle(newest);
      if (r_rel <= longint'(newest) && waited > RING_LATENCY_LIMIT)
        fail($sformatf("sample %0d not in the ring %0d cycles after it was taken", newest, waited));
    end
    if (model.popped() % 2 == 1) begin
      int newest = model.popped() - 1;
      int waited = now - model.popped_cycle(newest);
      if (r_rel <= longint'(newest) && waited >= lone_limit(newest))
        fail($sformatf("even sample %0d not in the ring %0d cycles after it left the FIFO",
                       newest, waited));
    end
    last_ring_count = ring_count;

    // Sample into the model
    if (accept) begin
      taken = model.accept(s_axis_tdata, s_axis_tuser, cfg_gen, now, new_segment);
      hb_expected.push_back(taken);
      if (since_reset == 0) first_cycle_samples++;
      if (new_segment) begin
        seg_expected.push_back(int'(taken.index - model.base[31:0]));
        segment_events++;
      end
    end
    if (ev_segment !== new_segment)
      fail($sformatf("ev_segment %b, expected %b", ev_segment, new_segment));

    // Segment changes: one pulse per change, before the ring holds its sample
    if (seg_change) begin
      seg_changes++;
      if (seg_expected.size() == 0) begin
        fail("seg_change without a segment change");
      end else begin
        if (rel(seg_start) != longint'(seg_expected[0]))
          fail($sformatf("seg_start %0d, expected %0d", rel(seg_start), seg_expected[0]));
        if (r_rel > longint'(seg_expected[0]))
          fail($sformatf("seg_change for sample %0d after the ring holds it", seg_expected[0]));
        void'(seg_expected.pop_front());
      end
    end else if (seg_expected.size() == 0 && seg_start !== expected_seg_start) begin
      fail($sformatf("seg_start %h, expected %h", seg_start, expected_seg_start));
    end
    if (taken != null && taken.restart) expected_seg_start = taken.index;
    foreach (seg_expected[i]) begin
      if (r_rel > longint'(seg_expected[i]))
        fail($sformatf("no seg_change for sample %0d", seg_expected[i]));
    end

    // Filtered samples in order
    if (hb_valid) begin
      if (hb_expected.size() == 0) begin
        fail("hb_valid without a sample");
      end else begin
        HbSample e = hb_expected.pop_front();
        int latency = now - e.accepted_at;
        hb_outputs++;
        if (hb_data !== e.data || hb_index !== e.index || hb_restart !== e.restart
            || hb_gen !== e.gen || hb_tag !== e.tag) begin
          string seen = $sformatf("%h %0d %b %h %h", hb_data, hb_index, hb_restart, hb_gen, hb_tag);
          string want = $sformatf("%h %0d %b %h %h", e.data, e.index, e.restart, e.gen, e.tag);
          fail({"data, index, restart, gen, tag ", seen, ", expected ", want});
        end
        if (e.data[9:0] == 10'h1ff || e.data[9:0] == 10'h200) saturated++;
        if (latency < hb_latency_min) hb_latency_min = latency;
        if (latency > hb_latency_max) hb_latency_max = latency;
      end
    end

    // Ring reads
    if (reads.size() != 0 && reads[0].due == now) begin
      RingRead rd = reads.pop_front();
      if (ring_rd_valid !== 1'b1) fail("no ring_rd_valid two cycles after the grant");
      else if (rd.known && rd.lone) begin
        lone_reads++;
        if (ring_rd_data[31:0] !== rd.data[31:0])
          fail($sformatf("ring word %0d lane 0: %h, expected the lone sample %h", rd.addr,
                         ring_rd_data[31:0], rd.data[31:0]));
      end else if (rd.known && ring_rd_data !== rd.data)
        fail($sformatf("ring word %0d: %h, expected %h", rd.addr, ring_rd_data, rd.data));
    end else if (ring_rd_valid !== 1'b0) begin
      fail("ring_rd_valid without a grant");
    end
    gnt_seen = ring_rd_gnt;
    if (ring_rd_gnt) begin
      RingRead rd = new();
      if (!ring_rd_req) fail("ring_rd_gnt without a request");
      rd.due   = now + 2;
      rd.addr  = int'(ring_rd_addr);
      rd.known = model.ring_word(rd.addr, r_rel, since_reset >= CLEAR_SETTLE, rd.data, rd.lone);
      if (!rd.known) fail($sformatf("read of word %0d, which the model does not know", rd.addr));
      if (r_rel >= 2 && rd.addr == int'((longint'(model.base[11:1]) + r_rel / 2 - 1) % 2048)
          && r_rel != r_last)
        race_newest++;
      if (r_rel >= 4096 && rd.addr == int'((longint'(model.base[11:1]) + r_rel / 2) % 2048))
        race_oldest++;
      reads.push_back(rd);
      reads_granted++;
      refused_run = 0;
    end else if (ring_rd_req) begin
      reads_refused++;
      refused_run++;
      if (refused_run > 1 && since_reset > CLEAR_SETTLE) fail("ring read refused twice in a row");
    end

    model.step_fifo(accept, now);
  endtask

  // Phases
  task automatic stream(int samples);
    int target = sent + samples;
    source_on = 1'b1;
    while (sent < target) @(negedge clk);
  endtask

  task automatic drain();
    source_on = 1'b0;
    repeat (40) @(negedge clk);
    if (hb_expected.size() != 0) fail("filtered samples missing at the end of a phase");
    if (rel(ring_count) != longint'(model.count())) fail("ring_count short of the samples taken");
    if (seg_expected.size() != 0) fail("seg_change missing at the end of a phase");
  endtask

  // Stop the source once the samples taken end on an even one, so that it
  // has no partner, then hold the pause with the reader on the newest word.
  task automatic pause_after_even(int cycles);
    int lone_before = lone_reads;
    int read_before = read_mode;
    source_on = 1'b0;
    forever begin
      repeat (4) @(negedge clk);
      if (!s_axis_tvalid && model.count() % 2 == 1) break;
      source_on = 1'b1;
      begin
        int target = sent + 1;
        while (sent < target) @(negedge clk);
      end
      source_on = 1'b0;
    end
    read_mode = 4;
    repeat (cycles) @(negedge clk);
    if (rel(ring_count) != longint'(model.count()))
      fail($sformatf("ring_count %0d after a pause, %0d samples taken", rel(ring_count),
                     model.count()));
    repeat (8) @(negedge clk);
    if (lone_reads == lone_before) fail("no read of a lone sample during a pause");
    read_mode = read_before;
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    resets++;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic settings(int rate, int data, int tuser, int twice, int gen, int read);
    rate_mode = rate;
    data_mode = data;
    tuser_percent = tuser;
    double_percent = twice;
    gen_percent = gen;
    read_mode = read;
  endtask

  task automatic report(string name);
    $display("t=%0d: %s done, %0d errors, %0d samples", now, name, errors, sent);
  endtask

  // Preload the sample time through the design's registers, as if the block
  // had run that long, to cross 2^32
  task automatic preload(logic [47:0] base);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    dut.time_low_reg = base[3:0];
    dut.time_high_reg = base[47:4];
    dut.time_high_next_reg = base[47:4] + 1'b1;
    dut.ring_words_reg = base[31:1];
    dut.hb_count_reg = base[31:0];
    model.base = base;
    last_ring_count = base[31:0];
    rst_n = 1'b1;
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
    rng   = new(seed);
    model = new();
    model.reset(48'd0);

    // A sample waits through reset and is taken in the first cycle after it
    settings(0, 0, 1, 0, 2, 3);
    repeat (3) @(negedge clk);
    source_on = 1'b1;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    stream(4000);
    drain();
    if (stalled_cycles != 0) fail("stalls at one sample every two cycles");
    if (first_cycle_samples == 0) fail("no sample in the first cycle after reset");
    if (lone_writes > 1) fail("lone writes at one sample every two cycles");
    report("nominal rate");

    // Random rates with bursts, random reads
    for (int round = 0; round < 16; round++) begin
      settings(rng.range(1, 2), rng.range(0, 1), 2, 30, 3, round % 4);
      stream(6000);
    end
    drain();
    report("bursts");

    // Segment changes in quick succession
    settings(1, 0, 10, 60, 5, 2);
    stream(15000);
    drain();
    report("segments");

    // Reset in mid-stream, some with a sample waiting
    for (int round = 0; round < 40; round++) begin
      settings(rng.range(0, 2), 0, 3, 40, 3, rng.range(0, 3));
      stream(rng.range(1, 900));
      repeat (rng.range(0, 3)) @(negedge clk);
      apply_reset(rng.range(1, 4));
    end
    stream(3000);
    drain();
    report("resets");

    // Full-scale and LSB-only input
    settings(1, 2, 2, 0, 1, 1);
    stream(4000);
    settings(2, 3, 2, 0, 1, 0);
    stream(3000);
    settings(1, 4, 2, 0, 1, 2);
    stream(2000);
    drain();
    report("extremes");

    // Slow rates
    settings(3, 1, 1, 0, 1, 3);
    stream(600);
    settings(4, 0, 1, 0, 1, 0);
    stream(1500);
    drain();
    report("slow");

    // Pauses after an even sample, longer and shorter than the wait
    for (int round = 0; round < 60; round++) begin
      settings(rng.range(0, 2), 0, 1, 0, 1, rng.range(0, 3));
      stream(rng.range(1, 300));
      pause_after_even(rng.range(LONE_LATENCY + 12, 60));
    end
    settings(5, 0, 1, 0, 1, 4);
    stream(3000);
    drain();
    if (lone_writes == 0) fail("no lone writes");
    report("pauses");

    // Across 2^32 samples, with the ring wrapping twice
    settings(1, 0, 1, 30, 2, 1);
    source_on = 1'b0;
    repeat (10) @(negedge clk);
    preload({16'h00a5, 32'hffff_fc40});
    stream(10000);
    drain();
    report("wrap");

    // A long run that overwrites the ring, with the reads racing the writes
    settings(2, 0, 1, 30, 2, 1);
    stream(30000);
    settings(0, 0, 1, 30, 2, 3);
    stream(20000);
    drain();
    report("long");

    errors += dut.u_chk.error_count;
    $display("samples %0d, filtered %0d, saturated parts %0d, resets %0d", sent, hb_outputs,
             saturated, resets);
    $display("samples taken in the first cycle after reset %0d", first_cycle_samples);
    $display("stalled cycles %0d, ev_rate_err pulses %0d", stalled_cycles, rate_err_pulses);
    $display("segment changes %0d, seg_change pulses %0d", segment_events, seg_changes);
    $display(
        "reads granted %0d, refused %0d, pair writes %0d, newest-word races %0d, oldest-word races %0d",
        reads_granted, reads_refused, pair_writes, race_newest, race_oldest);
    $display("latency acceptance to hb_valid: %0d to %0d cycles", hb_latency_min, hb_latency_max);
    $display("latency acceptance of the odd sample to ring_count: %0d to %0d cycles",
             ring_latency_min, ring_latency_max);
    $display("lone writes %0d, reads of a lone word %0d", lone_writes, lone_reads);
    $display("latency FIFO pop of a lone even sample to ring_count: %0d to %0d cycles",
             lone_latency_min, lone_latency_max);
    if (stalled_cycles != rate_err_pulses) fail("stalled cycles and ev_rate_err pulses differ");
    if (stalled_cycles == 0) fail("no stalls seen");
    if (race_newest == 0 || race_oldest == 0) fail("reads never raced the writes");
    if (lone_writes == 0 || lone_reads == 0) fail("lone writes never seen or read");
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
  end

endmodule
