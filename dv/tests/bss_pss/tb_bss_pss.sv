// Testbench of bss_pss against a direct model of the correlator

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

// One lag as the correlator should give it
class Lag;
  int unsigned index;
  bit          tested;
  bit          restart;
  int          gen;
  int          tag;
  int          c1_re   [`BSS_NUM_NID2];
  int          c1_im   [`BSS_NUM_NID2];
  int          c2_re   [`BSS_NUM_NID2];
  int          c2_im   [`BSS_NUM_NID2];
  longint      energy;
  int          sent_at;

  function logic [`BSS_NUM_NID2*2*`BSS_CORR_W-1:0] pack(bit second);
    logic [`BSS_NUM_NID2*2*`BSS_CORR_W-1:0] bus;
    for (int u = 0; u < `BSS_NUM_NID2; u++) begin
      bus[2*`BSS_CORR_W*u+:`BSS_CORR_W] = `BSS_CORR_W'(second ? c2_re[u] : c1_re[u]);
      bus[2*`BSS_CORR_W*u+`BSS_CORR_W+:`BSS_CORR_W] = `BSS_CORR_W'(second ? c2_im[u] : c1_im[u]);
    end
    return bus;
  endfunction
endclass

// The correlator as the interface specification writes it: direct sums over
// the samples of the segment, which count as zero before its start
class PssModel;
  int q_re[`BSS_NUM_NID2][`BSS_TAPS];
  int q_im[`BSS_NUM_NID2][`BSS_TAPS];
  int hist_re[$];
  int hist_im[$];
  int seg_age;
  bit started;

  function new(logic [6*`BSS_TAPS-1:0] taps[`BSS_NUM_NID2]);
    for (int u = 0; u < `BSS_NUM_NID2; u++) begin
      for (int k = 0; k < `BSS_TAPS; k++) begin
        q_re[u][k] = int'(signed'(taps[u][6*k+:3]));
        q_im[u][k] = int'(signed'(taps[u][6*k+3+:3]));
      end
    end
    started = 0;
  endfunction

  function void reset();
    started = 0;
  endfunction

  function Lag push(int re, int im, bit restart);
    Lag lag = new();
    lag.restart = restart || !started;
    if (lag.restart) begin
      hist_re.delete();
      hist_im.delete();
      seg_age = 0;
      started = 1;
    end
    hist_re.push_back(re);
    hist_im.push_back(im);
    if (hist_re.size() > 2 * `BSS_TAPS - 1) begin
      void'(hist_re.pop_front());
      void'(hist_im.pop_front());
    end
    seg_age++;
    lag.tested = (seg_age - 1 >= `BSS_LAG_SETTLE);
    lag.energy = 0;
    for (int u = 0; u < `BSS_NUM_NID2; u++) begin
      lag.c1_re[u] = 0;
      lag.c1_im[u] = 0;
      lag.c2_re[u] = 0;
      lag.c2_im[u] = 0;
    end
    for (int k = 0; k < `BSS_TAPS; k++) begin
      int distance = 2 * `BSS_TAPS - 2 - 2 * k;
      int yr = 0;
      int yi = 0;
      if (distance < hist_re.size()) begin
        yr = hist_re[hist_re.size()-1-distance];
        yi = hist_im[hist_im.size()-1-distance];
      end
      lag.energy += longint'(yr * yr + yi * yi);
      for (int u = 0; u < `BSS_NUM_NID2; u++) begin
        int pr = yr * q_re[u][k] + yi * q_im[u][k];
        int pi = yi * q_re[u][k] - yr * q_im[u][k];
        if (k < `BSS_HALF_TAPS) begin
          lag.c1_re[u] += pr;
          lag.c1_im[u] += pi;
        end else begin
          lag.c2_re[u] += pr;
          lag.c2_im[u] += pi;
        end
      end
    end
    return lag;
  endfunction
endclass

module tb_bss_pss;

  `include "bss_tables.vh"

  localparam int LATENCY = 4;
  localparam int IN_W = `BSS_CORR_IN_W;
  localparam int NID2 = `BSS_NUM_NID2;
  localparam int SETTLE = `BSS_LAG_SETTLE;
  localparam int TO_START = `BSS_LAG_TO_START;
  localparam int TIMEOUT_CYCLES = 3_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   now = 0;

  always #5 clk = ~clk;
  always @(posedge clk) now <= now + 1;

  // DUT ports
  logic hb_valid = 1'b0;
  logic [2*IN_W-1:0] hb_data = '0;
  logic [`BSS_IDX_W-1:0] hb_index = '0;
  logic hb_restart = 1'b0;
  logic [`BSS_GEN_W-1:0] hb_gen = '0;
  logic [`BSS_TUSER_W-1:0] hb_tag = '0;
  wire corr_valid;
  wire [`BSS_IDX_W-1:0] corr_index;
  wire corr_tested;
  wire corr_restart;
  wire [`BSS_GEN_W-1:0] corr_gen;
  wire [`BSS_TUSER_W-1:0] corr_tag;
  wire [NID2*2*`BSS_CORR_W-1:0] corr_c1;
  wire [NID2*2*`BSS_CORR_W-1:0] corr_c2;
  wire [`BSS_ENERGY_W-1:0] corr_energy;

  bss_pss dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .hb_valid    (hb_valid),
      .hb_data     (hb_data),
      .hb_index    (hb_index),
      .hb_restart  (hb_restart),
      .hb_gen      (hb_gen),
      .hb_tag      (hb_tag),
      .corr_valid  (corr_valid),
      .corr_index  (corr_index),
      .corr_tested (corr_tested),
      .corr_restart(corr_restart),
      .corr_gen    (corr_gen),
      .corr_tag    (corr_tag),
      .corr_c1     (corr_c1),
      .corr_c2     (corr_c2),
      .corr_energy (corr_energy)
  );

  // Testbench state
  Prng         rng;
  PssModel     model;
  Lag          expected              [$];
  int          errors = 0;
  int unsigned next_index = 0;
  int          gen = 0;
  int          tag = 0;
  int          lags_checked = 0;
  int          samples_sent = 0;
  int          latency_min = 1 << 30;
  int          latency_max = 0;
  longint      energy_max = 0;
  int          corr_max = 0;

  // Metrics of the lags seen while capture is on
  bit          capture = 0;
  int unsigned captured_index        [$];
  bit          captured_tested       [$];
  longint      captured_metric       [$] [NID2];

  function automatic void fail(string message);
    errors++;
    $error("t=%0d: %s", now, message);
  endfunction

  function automatic int field(logic [NID2*2*`BSS_CORR_W-1:0] bus, int u, bit imag);
    return int'(signed'(bus[2*`BSS_CORR_W*u+imag*`BSS_CORR_W+:`BSS_CORR_W]));
  endfunction

  function automatic void note_part(int value);
    int magnitude = value < 0 ? -value : value;
    if (magnitude > corr_max) corr_max = magnitude;
  endfunction

  // Monitor
  initial begin
    forever begin
      @(negedge clk);
      if (corr_valid === 1'b1) begin
        automatic Lag lag;
        if (expected.size() == 0) begin
          fail("corr_valid without an expected lag");
          continue;
        end
        lag = expected.pop_front();
        lags_checked++;
        if (now - lag.sent_at < latency_min) latency_min = now - lag.sent_at;
        if (now - lag.sent_at > latency_max) latency_max = now - lag.sent_at;
        if (corr_index !== lag.index || corr_tested !== lag.tested
            || corr_restart !== lag.restart || corr_gen !== lag.gen[3:0]
            || corr_tag !== lag.tag[3:0])
          fail($sformatf(
               "lag %0d: got index %0d tested %b restart %b gen %0d tag %0d, want %0d %b %b %0d %0d",
               lag.index,
               corr_index,
               corr_tested,
               corr_restart,
               corr_gen,
               corr_tag,
               lag.index,
               lag.tested,
               lag.restart,
               lag.gen,
               lag.tag
               ));
        if (corr_c1 !== lag.pack(0) || corr_c2 !== lag.pack(1)) begin
          for (int u = 0; u < NID2; u++)
          fail($sformatf(
               "lag %0d u %0d: got C1 (%0d, %0d) C2 (%0d, %0d), want (%0d, %0d) (%0d, %0d)",
               lag.index,
               u,
               field(
                   corr_c1, u, 0
               ),
               field(
                   corr_c1, u, 1
               ),
               field(
                   corr_c2, u, 0
               ),
               field(
                   corr_c2, u, 1
               ),
               lag.c1_re[u],
               lag.c1_im[u],
               lag.c2_re[u],
               lag.c2_im[u]
               ));
        end
        if (corr_energy !== lag.energy[`BSS_ENERGY_W-1:0] || lag.energy >= (64'd1 << `BSS_ENERGY_W))
          fail($sformatf("lag %0d: got E %0d, want %0d", lag.index, corr_energy, lag.energy));
        if (lag.energy > energy_max) energy_max = lag.energy;
        for (int u = 0; u < NID2; u++) begin
          note_part(lag.c1_re[u]);
          note_part(lag.c1_im[u]);
          note_part(lag.c2_re[u]);
          note_part(lag.c2_im[u]);
        end
        if (capture) begin
          automatic longint metric[NID2];
          for (int u = 0; u < NID2; u++) begin
            automatic longint c1r = longint'(field(corr_c1, u, 0));
            automatic longint c1i = longint'(field(corr_c1, u, 1));
            automatic longint c2r = longint'(field(corr_c2, u, 0));
            automatic longint c2i = longint'(field(corr_c2, u, 1));
            metric[u] = c1r * c1r + c1i * c1i + c2r * c2r + c2i * c2i;
          end
          captured_index.push_back(corr_index);
          captured_tested.push_back(corr_tested);
          captured_metric.push_back(metric);
        end
      end
    end
  end

  // Driver: one sample, then gap idle cycles (at least one)
  task automatic send(int re, int im, bit restart, int gap);
    Lag lag;
    logic [31:0] noise;
    if (restart) begin
      tag = (tag + rng.range(1, 15)) % 16;
    end
    if (rng.chance(1)) gen = rng.range(0, 15);
    lag = model.push(re, im, restart);
    lag.index = next_index;
    lag.gen = gen;
    lag.tag = tag;
    lag.sent_at = now;
    expected.push_back(lag);
    hb_valid   = 1'b1;
    hb_data    = {im[IN_W-1:0], re[IN_W-1:0]};
    hb_index   = next_index;
    hb_restart = restart;
    hb_gen     = gen[3:0];
    hb_tag     = tag[3:0];
    next_index++;
    samples_sent++;
    @(negedge clk);
    noise = rng.word();
    hb_valid = 1'b0;
    hb_data = noise[2*IN_W-1:0];
    hb_index = rng.word();
    hb_restart = rng.chance(50);
    repeat (gap) @(negedge clk);
  endtask

  task automatic drain();
    repeat (LATENCY + 2) @(negedge clk);
    if (expected.size() != 0) begin
      fail($sformatf("%0d lags missing", expected.size()));
      expected.delete();
    end
  endtask

  task automatic apply_reset(int cycles);
    int reset_at;
    rst_n = 1'b0;
    reset_at = now;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    // Lags whose samples were still in flight at the reset edge are lost
    foreach (expected[i])
      if (expected[i].sent_at + LATENCY <= reset_at)
        fail($sformatf("lag %0d lost although it was due before the reset", expected[i].index));
    expected.delete();
    model.reset();
    next_index = 0;
  endtask

  function automatic int gap_of(int mode);
    case (mode)
      0: return 1;
      1: return rng.range(1, 6);
      2: return rng.chance(80) ? 1 : rng.range(2, 60);
      default: return rng.range(1, 30);
    endcase
  endfunction

  function automatic int full_scale();
    return rng.chance(50) ? -512 : 511;
  endfunction

  // Random samples with restarts now and then
  task automatic phase_random(int count, int gap_mode, int restart_permille);
    for (int n = 0; n < count; n++) begin
      bit restart = rng.range(0, 999) < restart_permille;
      send(rng.range(-512, 511), rng.range(-512, 511), restart, gap_of(gap_mode));
    end
    drain();
  endtask

  // Every part at one end of the range, then the energy and correlation
  // extremes
  task automatic phase_full_scale();
    send(full_scale(), full_scale(), 1, 1);
    for (int n = 0; n < 1500; n++) send(full_scale(), full_scale(), 0, gap_of(1));
    send(-512, -512, 1, 1);
    for (int n = 0; n < 600; n++) send(-512, -512, 0, 1);
    for (int n = 0; n < 300; n++) send(511, -512, 0, 1);
    // Samples of each sequence's tap signs, which drive C towards its range
    for (int u = 0; u < NID2; u++) begin
      send(0, 0, 1, 1);
      for (int n = 0; n < 600; n++) begin
        int k = (n % 256) / 2;
        send(model.q_re[u][k] < 0 ? -512 : 511, model.q_im[u][k] < 0 ? -512 : 511, 0, 1);
      end
    end
    drain();
  endtask

  task automatic phase_zero();
    send(0, 0, 1, 1);
    for (int n = 0; n < 700; n++) send(0, 0, 0, gap_of(1));
    // Zeros after a full-scale stretch, so the running sums return to zero
    for (int n = 0; n < 300; n++) send(full_scale(), full_scale(), 0, 1);
    for (int n = 0; n < 600; n++) send(0, 0, 0, 1);
    drain();
  endtask

  // Restarts close together and at the ends of the window
  task automatic phase_restarts();
    int spacing[] = '{1, 1, 2, 3, 4, 127, 128, 253, 254, 255, 256, 263, 264, 265, 266, 300};
    foreach (spacing[i]) begin
      send(rng.range(-512, 511), rng.range(-512, 511), 1, gap_of(2));
      for (int n = 1; n < spacing[i]; n++)
      send(rng.range(-512, 511), rng.range(-512, 511), 0, gap_of(i % 2 == 0 ? 0 : 3));
    end
    // Two restarts back to back at the fastest rate
    for (int r = 0; r < 20; r++) begin
      int lead = rng.range(0, 400);
      for (int n = 0; n < lead; n++) send(rng.range(-512, 511), rng.range(-512, 511), 0, 1);
      send(rng.range(-512, 511), rng.range(-512, 511), 1, 1);
      send(rng.range(-512, 511), rng.range(-512, 511), rng.chance(50), 1);
      send(rng.range(-512, 511), rng.range(-512, 511), 1, 1);
    end
    drain();
  endtask

  // Resets with samples in flight, and a first sample without hb_restart
  task automatic phase_resets();
    for (int r = 0; r < 8; r++) begin
      int count = rng.range(1, 400);
      for (int n = 0; n < count; n++)
      send(rng.range(-512, 511), rng.range(-512, 511), rng.chance(1), gap_of(1));
      repeat (rng.range(0, 4)) @(negedge clk);
      apply_reset(rng.range(1, 3));
      repeat (rng.range(0, 3)) @(negedge clk);
      // The interface marks the first sample after reset, we also cope without
      for (int n = 0; n < 300; n++)
      send(rng.range(-512, 511), rng.range(-512, 511), (n == 0) && (r % 2 == 0), gap_of(1));
      drain();
    end
  endtask

  // Half-band filter of the interface specification
  function automatic int half_band(int x[$], int n);
    int h[11] = '{2, 0, -45, 0, 299, 512, 299, 0, -45, 0, 2};
    longint acc = 0;
    int y;
    for (int j = 0; j < 11; j++) if (n - j >= 0) acc += longint'(h[j]) * x[n-j];
    acc = (acc + (64'sd1 <<< 14)) >>> 15;
    y   = int'(acc);
    if (y > 511) y = 511;
    if (y < -512) y = -512;
    return y;
  endfunction

  // Search the captured lags for the largest metric of sequence u, check it
  // is at lag want and clearly above the other sequences
  task automatic check_peak(int u, int unsigned want, string what);
    longint best = -1;
    int unsigned best_index = 0;
    longint other = 0;
    foreach (captured_index[i]) begin
      if (!captured_tested[i]) continue;
      if (captured_metric[i][u] > best) begin
        best = captured_metric[i][u];
        best_index = captured_index[i];
      end
      for (int v = 0; v < NID2; v++)
      if (v != u && captured_metric[i][v] > other) other = captured_metric[i][v];
    end
    if (best_index != want)
      fail($sformatf("%s u %0d: peak at lag %0d, expected %0d", what, u, best_index, want));
    if (best <= 2 * other)
      fail($sformatf(
           "%s u %0d: peak %0d not above twice the other sequences' %0d", what, u, best, other));
    $display("%s u %0d: peak M %0d at lag %0d (expected %0d), other sequences at most %0d", what,
             u, best, best_index, want, other);
    captured_index.delete();
    captured_tested.delete();
    captured_metric.delete();
  endtask

  // A PSS made of the taps themselves, one sample in two, starting at an odd
  // or an even sample, in weak noise
  task automatic phase_pss_taps(int u, int parity, int gap_mode);
    int unsigned first;
    int lead = SETTLE + 40;
    if ((next_index + lead) % 2 != parity) lead++;
    send(rng.range(-6, 6), rng.range(-6, 6), 1, 1);
    for (int n = 1; n < lead; n++) send(rng.range(-6, 6), rng.range(-6, 6), 0, gap_of(gap_mode));
    first   = next_index;
    capture = 1;
    for (int n = 0; n < 2 * `BSS_TAPS + 300; n++) begin
      int re = rng.range(-6, 6);
      int im = rng.range(-6, 6);
      if (n % 2 == 0 && n / 2 < `BSS_TAPS) begin
        re += 100 * model.q_re[u][n/2];
        im += 100 * model.q_im[u][n/2];
      end
      send(re, im, 0, gap_of(gap_mode));
    end
    drain();
    capture = 0;
    check_peak(u, first + 2 * `BSS_TAPS - 2, $sformatf("taps, start %0d", first));
  endtask

  // A PSS OFDM symbol with its cyclic prefix in noise, through the half-band
  // filter. Its first useful sample is p, and the peak belongs at p + 259.
  task automatic phase_pss_wave(int u, int parity, int gap_mode);
    logic [126:0] seq = bss_pss_seq(u[1:0]);
    int x_re[$];
    int x_im[$];
    int lead = SETTLE + 60;
    int total;
    int p;
    int unsigned base;
    real scale = 260.0;
    if ((next_index + lead + `BSS_CP_LEN) % 2 != parity) lead++;
    for (int n = 0; n < lead; n++) begin
      x_re.push_back(rng.range(-300, 300));
      x_im.push_back(rng.range(-300, 300));
    end
    p = x_re.size() + `BSS_CP_LEN;
    for (int t = -`BSS_CP_LEN; t < `BSS_FFT_N; t++) begin
      real acc_re = 0.0;
      real acc_im = 0.0;
      for (int i = 0; i < `BSS_SEQ_LEN; i++) begin
        real angle = 2.0 * 3.141592653589793 * real'((`BSS_SEQ_SC_FIRST + i - `BSS_SSB_CENTER)
            * t) / real'(`BSS_FFT_N);
        real d = seq[i] ? -1.0 : 1.0;
        acc_re += d * $cos(angle);
        acc_im += d * $sin(angle);
      end
      x_re.push_back($rtoi(acc_re * scale) + rng.range(-300, 300));
      x_im.push_back($rtoi(acc_im * scale) + rng.range(-300, 300));
    end
    for (int n = 0; n < 300; n++) begin
      x_re.push_back(rng.range(-300, 300));
      x_im.push_back(rng.range(-300, 300));
    end
    total = x_re.size();
    base = next_index;
    capture = 1;
    for (int n = 0; n < total; n++)
      send(half_band(x_re, n), half_band(x_im, n), n == 0, gap_of(gap_mode));
    drain();
    capture = 0;
    check_peak(u, base + p + TO_START, $sformatf("waveform, p %0d", base + p));
  endtask

  // Watchdog
  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

  initial begin
    automatic longint unsigned seed = 1;
    automatic logic [6*`BSS_TAPS-1:0] taps[NID2];
    automatic int start_time;
    void'($value$plusargs("seed=%d", seed));
    rng = new(seed);
    for (int u = 0; u < NID2; u++) taps[u] = bss_pss_taps(u[1:0]);
    model = new(taps);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    start_time = now;
    phase_random(20000, 0, 1);
    $display("t=%0d: full rate done, %0d samples in %0d cycles, %0d errors", now, samples_sent,
             now - start_time, errors);
    phase_random(6000, 2, 2);
    phase_random(4000, 3, 2);
    $display("t=%0d: slower rates done, %0d errors", now, errors);
    phase_full_scale();
    $display("t=%0d: full scale done, largest E %0d, largest part %0d, %0d errors", now,
             energy_max, corr_max, errors);
    phase_zero();
    $display("t=%0d: all zero done, %0d errors", now, errors);
    phase_restarts();
    $display("t=%0d: restarts done, %0d errors", now, errors);
    phase_resets();
    $display("t=%0d: resets done, %0d errors", now, errors);
    for (int u = 0; u < NID2; u++) begin
      for (int parity = 0; parity < 2; parity++) begin
        phase_pss_taps(u, parity, parity == 0 ? 0 : 1);
        phase_pss_wave(u, parity, parity == 0 ? 0 : 3);
      end
    end
    $display("t=%0d: PSS peaks done, %0d errors", now, errors);

    errors += dut.u_chk.error_count;
    $display("samples %0d, lags checked %0d, latency %0d to %0d cycles", samples_sent,
             lags_checked, latency_min, latency_max);
    if (latency_min != LATENCY || latency_max != LATENCY)
      fail($sformatf("latency not fixed at %0d cycles", LATENCY));
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
  end

endmodule
