// Testbench of bss_dmrs with a grid memory and a reference model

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

  function real uniform();
    return (real'(word()) + 0.5) / 4294967296.0;
  endfunction

  function real gauss();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(6.283185307179586 * uniform());
  endfunction
endclass

// Gold sequence of TS 38.211 section 5.2.1 and the PBCH DMRS mapping
class Dmrs;
  static function bit [287:0] gold(int unsigned c_init);
    bit x1[1600+288+31];
    bit x2[1600+288+31];
    bit [287:0] c;
    for (int n = 0; n < 31; n++) begin
      x1[n] = (n == 0);
      x2[n] = c_init[n];
    end
    for (int n = 0; n < 1600 + 288; n++) begin
      x1[n+31] = x1[n+3] ^ x1[n];
      x2[n+31] = x2[n+3] ^ x2[n+2] ^ x2[n+1] ^ x2[n];
    end
    for (int n = 0; n < 288; n++) c[n] = x1[n+1600] ^ x2[n+1600];
    return c;
  endfunction

  static function int unsigned c_init(int ibar, int nid);
    return (1 << 11) * (ibar + 1) * (nid / 4 + 1) + (1 << 6) * (ibar + 1) + (nid % 4);
  endfunction

  // Grid address of DMRS RE m
  static function int address(int m, int nid);
    int v = nid % 4;
    if (m < 60) return 256 + 4 * m + v;
    if (m < 72) return 512 + 4 * (m - 60) + v;
    if (m < 84) return 512 + 4 * (m - 72 + 48) + v;
    return 768 + 4 * (m - 84) + v;
  endfunction
endclass

class Arith;
  static function bit [15:0] compress(longint unsigned value);
    int e = 0;
    while ((value >> e) >= 1024) e++;
    return {e[5:0], 10'(value >> e)};
  endfunction
endclass

// Reference model of one DMRS job
class DmrsModel;
  int y_re[144], y_im[144];
  longint power[8];
  longint denominator;
  int best, second;
  bit pass;

  function void compute(int nid, int t_dmrs);
    bit [287:0] c;
    longint g_re, g_im, u_re, u_im;
    int a, b;
    denominator = 1;
    for (int m = 0; m < 144; m++)
    denominator += 8 * (longint'(y_re[m]) * y_re[m] + longint'(y_im[m]) * y_im[m]);
    for (int ibar = 0; ibar < 8; ibar++) begin
      c = Dmrs::gold(Dmrs::c_init(ibar, nid));
      power[ibar] = 0;
      for (int g = 0; g < 36; g++) begin
        g_re = 0;
        g_im = 0;
        for (int m = 4 * g; m < 4 * g + 4; m++) begin
          a = c[2*m] ? -1 : 1;
          b = c[2*m+1] ? -1 : 1;
          u_re = longint'(y_re[m]) * a + longint'(y_im[m]) * b;
          u_im = longint'(y_im[m]) * a - longint'(y_re[m]) * b;
          g_re += u_re;
          g_im += u_im;
        end
        power[ibar] += g_re * g_re + g_im * g_im;
      end
    end
    best = 0;
    for (int ibar = 1; ibar < 8; ibar++) if (power[ibar] > power[best]) best = ibar;
    second = -1;
    for (int ibar = 0; ibar < 8; ibar++)
    if (ibar != best && (second < 0 || power[ibar] > power[second])) second = ibar;
    pass = ((power[best] << 16) > longint'(t_dmrs) * denominator)
        && (8 * power[second] < 7 * power[best]);
  endfunction

  function logic [`BSS_DMRS_RES_W-1:0] result();
    logic [`BSS_DMRS_RES_W-1:0] r = '0;
    r[`BSS_DMRS_PASS]   = pass;
    r[`BSS_DMRS_IBAR]   = best[2:0];
    r[`BSS_DMRS_BEST]   = Arith::compress(power[best]);
    r[`BSS_DMRS_SECOND] = Arith::compress(power[second]);
    return r;
  endfunction
endclass

module tb_bss_dmrs;

  localparam int TIMEOUT_CYCLES = 1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   now = 0;

  always #5 clk = ~clk;
  always @(posedge clk) now <= now + 1;

  // DUT ports
  logic start = 1'b0;
  logic half = 1'b0;
  logic [`BSS_NID_W-1:0] nid = '0;
  logic [`BSS_THRESH_W-1:0] t_dmrs = '0;
  logic abort = 1'b0;
  wire done;
  wire [`BSS_DMRS_RES_W-1:0] result;
  wire rd_en;
  wire rd_half;
  wire [`BSS_GRID_ADDR_W-1:0] rd_addr;
  logic [`BSS_GRID_DATA_W-1:0] rd_data;

  bss_dmrs dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (start),
      .half   (half),
      .nid    (nid),
      .t_dmrs (t_dmrs),
      .abort  (abort),
      .done   (done),
      .result (result),
      .rd_en  (rd_en),
      .rd_half(rd_half),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  Prng rng;
  int  errors = 0;

  function automatic void fail(string message);
    errors++;
    $error("t=%0d: %s", now, message);
  endfunction

  // Grid memory, data two cycles after the read
  logic [31:0] grid[2][1024];
  logic read_valid_q;
  logic [31:0] read_data_q;

  always @(posedge clk) begin
    read_valid_q <= rd_en;
    read_data_q  <= grid[rd_half][rd_addr];
    rd_data      <= read_valid_q ? read_data_q : rng.word();
  end

  // Done monitor
  int done_count = 0;
  logic [`BSS_DMRS_RES_W-1:0] last_result;

  always @(posedge clk) begin
    if (rst_n && done) begin
      done_count  <= done_count + 1;
      last_result <= result;
    end
  end

  // Half ownership as the sequencer gives it: from the start to the done, and
  // back to the FFT already in the cycle of an abort
  logic owned = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      owned <= 1'b0;
    end else begin
      if (rd_en && (abort || !(owned || start))) fail("grid read of a half the DMRS does not own");
      if (start) owned <= 1'b1;
      else if (abort || done) owned <= 1'b0;
    end
  end

  // Grid contents
  typedef enum int {
    SSB_FLAT,
    SSB_TWO_TAP,
    NOISE,
    ZERO,
    TONE,
    FULL_SCALE,
    TONE_SMALL
  } kind_t;

  function automatic longint clamp(real value);
    longint r = longint'($rtoi(value >= 0 ? value + 0.5 : value - 0.5));
    if (r > 32767) return 32767;
    if (r < -32768) return -32768;
    return r;
  endfunction

  function automatic logic [31:0] pack(real re, real im);
    return {16'(clamp(im)), 16'(clamp(re))};
  endfunction

  function automatic void fill_random(int h, real rms);
    for (int a = 0; a < 1024; a++) grid[h][a] = pack(rms * rng.gauss(), rms * rng.gauss());
  endfunction

  // DMRS of one i_bar over a flat or two-tap channel
  function automatic real fill_dmrs(int h, kind_t kind, int nid_value, int ibar, real amplitude,
                                    real noise);
    bit [287:0] c = Dmrs::gold(Dmrs::c_init(ibar, nid_value));
    real g0_re, g0_im, g1_re, g1_im, delay, arg, ch_re, ch_im, r_re, r_im;
    int k;
    g0_re = rng.gauss() * 0.7;
    g0_im = rng.gauss() * 0.7;
    g1_re = (kind == SSB_TWO_TAP) ? rng.gauss() * 0.5 : 0.0;
    g1_im = (kind == SSB_TWO_TAP) ? rng.gauss() * 0.5 : 0.0;
    delay = real'(rng.range(1, 24));
    for (int m = 0; m < 144; m++) begin
      k = Dmrs::address(m, nid_value) % 256;
      arg = -6.283185307179586 * real'(k) * delay / 256.0;
      ch_re = g0_re + g1_re * $cos(arg) - g1_im * $sin(arg);
      ch_im = g0_im + g1_re * $sin(arg) + g1_im * $cos(arg);
      r_re = (c[2*m] ? -1.0 : 1.0) * 0.7071067811865476;
      r_im = (c[2*m+1] ? -1.0 : 1.0) * 0.7071067811865476;
      grid[h][Dmrs::address(
          m, nid_value
      )] = pack(
          amplitude * (ch_re * r_re - ch_im * r_im) + noise * rng.gauss(),
          amplitude * (ch_re * r_im + ch_im * r_re) + noise * rng.gauss()
      );
    end
    return amplitude * $sqrt(g0_re * g0_re + g0_im * g0_im);
  endfunction

  function automatic void fill_job(int h, kind_t kind, int nid_value, int ibar, output bit clean);
    real amplitude = real'(rng.range(200, 9000));
    real levels[6] = '{0.0, 0.3, 1.0, 2.0, 3.0, 6.0};
    int level = rng.range(0, 5);
    real noise = amplitude * levels[level];
    real gain = 0.0;
    fill_random(0, amplitude);
    fill_random(1, amplitude);
    case (kind)
      SSB_FLAT, SSB_TWO_TAP: gain = fill_dmrs(h, kind, nid_value, ibar, amplitude, noise);
      ZERO: for (int a = 0; a < 1024; a++) grid[h][a] = '0;
      TONE: begin
        for (int m = 0; m < 144; m++) grid[h][Dmrs::address(m, nid_value)] = '0;
        grid[h][Dmrs::address(rng.range(0, 143), nid_value)] =
            pack(amplitude * rng.gauss(), amplitude * rng.gauss());
      end
      FULL_SCALE: for (int a = 0; a < 1024; a++) grid[h][a] = rng.word();
      TONE_SMALL: begin
        for (int m = 0; m < 144; m++) grid[h][Dmrs::address(m, nid_value)] = '0;
        grid[h][Dmrs::address(rng.range(0, 143), nid_value)] =
            pack(real'(rng.range(-45, 45)), real'(rng.range(-45, 45)));
      end
      default: ;
    endcase
    // Weak channels lose the sequence to rounding, so they do not count as clean
    clean = (level == 0) && (kind == SSB_FLAT) && (gain >= 150.0);
  endfunction

  function automatic DmrsModel expect_job(int h, int nid_value, int t);
    DmrsModel model = new();
    for (int m = 0; m < 144; m++) begin
      model.y_re[m] = int'($signed(grid[h][Dmrs::address(m, nid_value)][15:0]));
      model.y_im[m] = int'($signed(grid[h][Dmrs::address(m, nid_value)][31:16]));
    end
    model.compute(nid_value, t);
    return model;
  endfunction

  // Job statistics
  int jobs = 0;
  int passes = 0;
  int fails = 0;
  int clean_hits = 0;
  int clean_jobs = 0;
  int cycles_min = 1 << 30;
  int cycles_max = 0;
  bit [7:0] ibar_seen;
  bit [3:0] v_seen;

  task automatic pulse_start(int h, int nid_value, int t, output int count_before);
    @(negedge clk);
    count_before = done_count;
    start  = 1'b1;
    half   = h[0];
    nid    = nid_value[9:0];
    t_dmrs = t[15:0];
    @(negedge clk);
    start  = 1'b0;
    half   = rng.chance(50);
    nid    = 10'(rng.word());
    t_dmrs = 16'(rng.word());
  endtask

  // One job on the grid as filled, to its done, checked against the model
  task automatic check_job(int h, kind_t kind, int nid_value, int ibar, int t, bit clean,
                           output bit pass);
    int begin_time, count_before;
    DmrsModel model;
    model = expect_job(h, nid_value, t);
    pass = model.pass;
    pulse_start(h, nid_value, t, count_before);
    begin_time = now - 1;
    while (done_count == count_before && now - begin_time < TIMEOUT_CYCLES) @(negedge clk);
    jobs++;
    if (done_count != count_before + 1) begin
      fail($sformatf("job %0d (kind %s): no done", jobs, kind.name()));
      return;
    end
    if (now - begin_time - 1 < cycles_min) cycles_min = now - begin_time - 1;
    if (now - begin_time - 1 > cycles_max) cycles_max = now - begin_time - 1;
    if (model.pass) passes++;
    else fails++;
    if (kind == SSB_FLAT || kind == SSB_TWO_TAP) begin
      ibar_seen[ibar] = 1'b1;
      v_seen[nid_value%4] = 1'b1;
    end
    if (clean) begin
      clean_jobs++;
      if (model.best == ibar && (model.pass || t > 29491)) clean_hits++;
      else
        fail($sformatf("model misses the noiseless DMRS of N_ID %0d i_bar %0d", nid_value, ibar));
    end
    if (last_result !== model.result())
      fail($sformatf(
           {
             "job %0d (kind %s, N_ID %0d, i_bar %0d, T %0d): result %h, expected %h ",
             "(pass %0d best %0d second %0d P %0d %0d D %0d)"
           },
           jobs,
           kind.name(),
           nid_value,
           ibar,
           t,
           last_result,
           model.result(),
           model.pass,
           model.best,
           model.second,
           model.power[model.best],
           model.power[model.second],
           model.denominator
           ));
  endtask

  task automatic run_job(kind_t kind, int nid_value, int ibar, int t);
    int h = rng.range(0, 1);
    bit clean, pass;
    fill_job(h, kind, nid_value, ibar, clean);
    check_job(h, kind, nid_value, ibar, t, clean, pass);
  endtask

  // Threshold edge
  // We draw noisy DMRS grids until the best clears the second by an eighth and
  // the highest passing threshold T* fits below 65535, then run that grid at
  // T* - 1, T* and T* + 1. Strong grids keep T D above 2^40, so the top part
  // of the bound's split sum counts at the flip. That part only sees a carry
  // from below in a few grids out of ten, hence the many grids.
  int edge_grids = 0;
  longint edge_min = 65535;
  longint edge_max = 0;

  task automatic run_edge(int nid_value);
    int h, ibar;
    longint t_edge;
    kind_t kind;
    real amplitude, noise;
    bit pass;
    DmrsModel model;
    t_edge = -1;
    for (int attempt = 0; attempt < 20 && (t_edge < 1 || t_edge > 65534); attempt++) begin
      h = rng.range(0, 1);
      ibar = rng.range(0, 7);
      kind = rng.chance(50) ? SSB_FLAT : SSB_TWO_TAP;
      amplitude = real'(rng.range(2000, 9000));
      fill_random(0, amplitude);
      fill_random(1, amplitude);
      noise = amplitude * (0.1 + 1.4 * rng.uniform());
      void'(fill_dmrs(h, kind, nid_value, ibar, amplitude, noise));
      model = expect_job(h, nid_value, 0);
      t_edge = -1;
      if (model.power[model.best] > 0
          && 8 * model.power[model.second] < 7 * model.power[model.best])
        t_edge = ((model.power[model.best] << 16) - 1) / model.denominator;
    end
    if (t_edge < 1 || t_edge > 65534) begin
      fail($sformatf("no grid of N_ID %0d has its threshold edge within range", nid_value));
      return;
    end
    edge_grids++;
    if (t_edge < edge_min) edge_min = t_edge;
    if (t_edge > edge_max) edge_max = t_edge;

    check_job(h, kind, nid_value, ibar, int'(t_edge) - 1, 1'b0, pass);
    if (!pass) fail($sformatf("model fails below its threshold edge %0d", t_edge));
    check_job(h, kind, nid_value, ibar, int'(t_edge), 1'b0, pass);
    if (!pass) fail($sformatf("model fails at its threshold edge %0d", t_edge));
    check_job(h, kind, nid_value, ibar, int'(t_edge) + 1, 1'b0, pass);
    if (pass) fail($sformatf("model passes above its threshold edge %0d", t_edge));
  endtask

  // A job aborted after some cycles, then at once or soon a normal one
  task automatic run_abort();
    int h = rng.range(0, 1);
    int nid_value = rng.range(0, 1007);
    int count_before;
    int wait_cycles = rng.range(0, 170);
    bit clean;
    fill_job(h, SSB_FLAT, nid_value, rng.range(0, 7), clean);
    pulse_start(h, nid_value, 29491, count_before);
    repeat (wait_cycles) @(negedge clk);
    if (done_count != count_before || done) return;
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    repeat (rng.range(0, 3)) @(negedge clk);
    if (done_count != count_before) fail("done after abort");
    run_job(SSB_FLAT, rng.range(0, 1007), rng.range(0, 7), 29491);
  endtask

  // An abort raised in a cycle in which the unit reads, then a normal job
  int reading_aborts = 0;

  task automatic run_abort_reading();
    int h = rng.range(0, 1);
    int nid_value = rng.range(0, 1007);
    int count_before, begin_time;
    bit clean;
    fill_job(h, SSB_FLAT, nid_value, rng.range(0, 7), clean);
    pulse_start(h, nid_value, 29491, count_before);
    begin_time = now - 1;
    repeat (rng.range(0, 140)) @(negedge clk);
    while (!rd_en && done_count == count_before && now - begin_time < TIMEOUT_CYCLES)
      @(negedge clk);
    if (!rd_en || done_count != count_before) begin
      fail("no grid read to abort");
      return;
    end
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    reading_aborts++;
    repeat (rng.range(0, 3)) @(negedge clk);
    if (done_count != count_before) fail("done after abort");
    run_job(SSB_FLAT, rng.range(0, 1007), rng.range(0, 7), 29491);
  endtask

  initial begin
    automatic longint unsigned seed = 1;
    automatic int t;
    void'($value$plusargs("seed=%d", seed));
    rng = new(seed);
    $display("seed %0d", seed);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Both ends of N_ID, every v with every i_bar, the special grids
    run_job(SSB_FLAT, 0, rng.range(0, 7), 29491);
    run_job(SSB_FLAT, 1007, rng.range(0, 7), 29491);
    for (int j = 0; j < 32; j++) run_job(SSB_FLAT, 4 * rng.range(0, 251) + j % 4, j / 4, 29491);
    for (int k = 2; k < 6; k++) run_job(kind_t'(k), rng.range(0, 1007), rng.range(0, 7), 29491);

    // One RE alone gives P = 2 E, so T = 16383 passes exactly when 8 E > 16383
    for (int j = 0; j < 12; j++) run_job(TONE_SMALL, rng.range(0, 1007), 0, 16383);

    // Random kinds and thresholds
    for (int j = 0; j < 80; j++) begin
      t = rng.chance(70) ? 29491 : rng.chance(50) ? rng.range(0, 65535) : rng.range(0, 3);
      run_job(kind_t'(rng.chance(60) ? rng.range(0, 1) : rng.range(2, 5)), rng.range(0, 1007),
              rng.range(0, 7), t);
    end
    for (int j = 0; j < 10; j++) run_abort();
    run_edge(0);
    run_edge(1007);
    for (int j = 0; j < 46; j++) run_edge(4 * rng.range(0, 251) + j % 4);
    for (int j = 0; j < 8; j++) run_abort_reading();
    repeat (20) @(negedge clk);
    errors += dut.u_chk.error_count;

    $display("jobs %0d, DMRS passed %0d, failed %0d, noiseless DMRS found %0d of %0d", jobs,
             passes, fails, clean_hits, clean_jobs);
    $display("cycles from start to done: %0d to %0d", cycles_min, cycles_max);
    $display("threshold edges on %0d grids, T* from %0d to %0d", edge_grids, edge_min, edge_max);
    $display("aborts in a reading cycle: %0d of 8", reading_aborts);
    if (passes == 0 || fails == 0) fail("passes and fails did not both occur");
    if (ibar_seen != 8'hff || v_seen != 4'hf) fail("not every i_bar and v was covered");
    if (edge_grids != 48) fail($sformatf("threshold edge ran on %0d of 48 grids", edge_grids));
    if (reading_aborts != 8) fail($sformatf("%0d of 8 aborts met a grid read", reading_aborts));
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
  end

endmodule
