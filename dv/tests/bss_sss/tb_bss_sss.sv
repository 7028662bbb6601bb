// Testbench of bss_sss with a grid memory, a client B CORDIC and a reference model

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

// Sequences of TS 38.211 sections 7.4.2.2 and 7.4.2.3, bit n set where the chip is -1
class Sequences;
  static bit ready = 0;
  static bit [126:0] pss_x, sss_x0, sss_x1;

  static function void prepare();
    if (ready) return;
    pss_x  = m_sequence(7'b1110110, 4);
    sss_x0 = m_sequence(7'b0000001, 4);
    sss_x1 = m_sequence(7'b0000001, 1);
    ready  = 1;
  endfunction

  static function bit [126:0] m_sequence(bit [6:0] init, int tap);
    bit [126:0] x;
    x[6:0] = init;
    for (int i = 0; i < 120; i++) x[i+7] = x[i+tap] ^ x[i];
    return x;
  endfunction

  static function int pss(int nid2, int n);
    prepare();
    return pss_x[(n+43*nid2)%127] ? -1 : 1;
  endfunction

  static function int sss(int nid1, int nid2, int n);
    int m0 = 15 * (nid1 / 112) + 5 * nid2;
    int m1 = nid1 % 112;
    prepare();
    return (sss_x0[(n+m0)%127] ? -1 : 1) * (sss_x1[(n+m1)%127] ? -1 : 1);
  endfunction
endclass

// Bit-exact arithmetic of the SSB synchronizer
class Arith;
  static function longint sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  static function int cordic(longint x_in, longint y_in);
    int atan_table[14] = '{8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};
    longint x, y, x_new, y_new;
    int shift, z;
    if (x_in == 0 && y_in == 0) return 0;
    shift = 0;
    while ((x_in >>> shift) < -8192 || (x_in >>> shift) > 8191 || (y_in >>> shift) < -8192
           || (y_in >>> shift) > 8191)
    shift++;
    x = x_in >>> shift;
    y = y_in >>> shift;
    z = 0;
    if (x < 0) begin
      x = -x;
      y = -y;
      z = -32768;
    end
    for (int i = 0; i < 14; i++) begin
      if (y >= 0) begin
        x_new = x + (y >>> i);
        y_new = y - (x >>> i);
        z = z + atan_table[i];
      end else begin
        x_new = x - (y >>> i);
        y_new = y + (x >>> i);
        z = z - atan_table[i];
      end
      x = x_new;
      y = y_new;
    end
    return int'(shortint'(z));
  endfunction

  static function bit [15:0] compress(longint unsigned value);
    int e = 0;
    while ((value >> e) >= 1024) e++;
    return {e[5:0], 10'(value >> e)};
  endfunction
endclass

// Reference model of one SSS job
class SssModel;
  int y0_re[127], y0_im[127], y2_re[127], y2_im[127];
  bit pass;
  int nid1;
  int fine;
  longint metric, norm, power, coherent;
  longint a_re, a_im;

  function void compute(int nid2, int t_sss);
    longint h_re[127], h_im[127], z_re[127], z_im[127];
    longint hs_re, hs_im, dot_re, dot_im, s, g_re[127], g_im[127], gs_re, gs_im;
    int theta;
    for (int n = 0; n < 127; n++) begin
      h_re[n] = y0_re[n] * Sequences::pss(nid2, n);
      h_im[n] = y0_im[n] * Sequences::pss(nid2, n);
    end
    norm  = 0;
    power = 0;
    for (int n = 0; n < 127; n++) begin
      hs_re = 0;
      hs_im = 0;
      for (int j = -2; j <= 2; j++) begin
        if (n + j >= 0 && n + j <= 126) begin
          hs_re += h_re[n+j];
          hs_im += h_im[n+j];
        end
      end
      dot_re  = longint'(y2_re[n]) * hs_re + longint'(y2_im[n]) * hs_im;
      dot_im  = longint'(y2_im[n]) * hs_re - longint'(y2_re[n]) * hs_im;
      z_re[n] = Arith::sat16(dot_re >>> 7);
      z_im[n] = Arith::sat16(dot_im >>> 7);
      norm += z_re[n] * z_re[n] + z_im[n] * z_im[n];
      power += longint'(y2_re[n]) * y2_re[n] + longint'(y2_im[n]) * y2_im[n];
    end
    metric = -1;
    for (int hyp = 0; hyp < 336; hyp++) begin
      longint acc_re = 0, acc_im = 0;
      for (int n = 0; n < 127; n++) begin
        acc_re += z_re[n] * Sequences::sss(hyp, nid2, n);
        acc_im += z_im[n] * Sequences::sss(hyp, nid2, n);
      end
      s = acc_re * acc_re + acc_im * acc_im;
      if (s > metric) begin
        metric = s;
        nid1   = hyp;
        a_re   = acc_re;
        a_im   = acc_im;
      end
    end
    pass = (metric << 16) > longint'(t_sss) * (127 * norm + 1);
    theta = Arith::cordic(a_re, a_im);
    fine = (theta * 15308 + 32768) >>> 16;
    coherent = 0;
    if (pass) begin
      for (int n = 0; n < 127; n++) begin
        g_re[n] = y2_re[n] * Sequences::sss(nid1, nid2, n);
        g_im[n] = y2_im[n] * Sequences::sss(nid1, nid2, n);
      end
      for (int n = 0; n < 127; n++) begin
        gs_re = 0;
        gs_im = 0;
        for (int j = -2; j <= 2; j++) begin
          if (n + j >= 0 && n + j <= 126) begin
            gs_re += g_re[n+j];
            gs_im += g_im[n+j];
          end
        end
        coherent += gs_re * gs_re + gs_im * gs_im;
      end
    end
  endfunction

  function logic [`BSS_SSS_RES_W-1:0] result();
    logic [`BSS_SSS_RES_W-1:0] r = '0;
    r[`BSS_SSS_PASS]   = pass;
    r[`BSS_SSS_NID1]   = nid1[8:0];
    r[`BSS_SSS_FINE]   = fine[15:0];
    r[`BSS_SSS_METRIC] = Arith::compress(metric);
    r[`BSS_SSS_NORM]   = Arith::compress(norm);
    r[`BSS_SSS_POWER]  = Arith::compress(power);
    r[`BSS_SSS_COH]    = Arith::compress(coherent);
    return r;
  endfunction
endclass

module tb_bss_sss;

  localparam int TIMEOUT_CYCLES = 2000;
  localparam int SEQ_FIRST = `BSS_SEQ_SC_FIRST;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   now = 0;

  always #5 clk = ~clk;
  always @(posedge clk) now <= now + 1;

  // DUT ports
  logic start = 1'b0;
  logic half = 1'b0;
  logic [1:0] nid2 = '0;
  logic [`BSS_THRESH_W-1:0] t_sss = '0;
  logic abort = 1'b0;
  wire done;
  wire [`BSS_SSS_RES_W-1:0] result;
  wire rd_en;
  wire rd_half;
  wire [`BSS_GRID_ADDR_W-1:0] rd_addr;
  logic [`BSS_GRID_DATA_W-1:0] rd_data;
  wire cordic_valid;
  logic cordic_ready = 1'b0;
  wire [`BSS_CORDIC_IN_W-1:0] cordic_x;
  wire [`BSS_CORDIC_IN_W-1:0] cordic_y;
  logic cordic_done = 1'b0;
  logic [`BSS_ANGLE_W-1:0] cordic_angle = '0;

  bss_sss dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .half        (half),
      .nid2        (nid2),
      .t_sss       (t_sss),
      .abort       (abort),
      .done        (done),
      .result      (result),
      .rd_en       (rd_en),
      .rd_half     (rd_half),
      .rd_addr     (rd_addr),
      .rd_data     (rd_data),
      .cordic_valid(cordic_valid),
      .cordic_ready(cordic_ready),
      .cordic_x    (cordic_x),
      .cordic_y    (cordic_y),
      .cordic_done (cordic_done),
      .cordic_angle(cordic_angle)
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

  // Client B CORDIC, fixed latency and random stalls
  int cordic_latency;
  int cordic_ready_percent;
  longint queue_x[$];
  longint queue_y[$];
  int queue_due[$];

  always @(posedge clk) begin
    if (rst_n && cordic_valid && cordic_ready) begin
      queue_x.push_back(longint'($signed(cordic_x)));
      queue_y.push_back(longint'($signed(cordic_y)));
      queue_due.push_back(now + cordic_latency);
    end
  end

  always @(negedge clk) begin
    cordic_ready <= rng != null && rng.chance(cordic_ready_percent);
    cordic_done  <= 1'b0;
    if (queue_due.size() != 0 && queue_due[0] <= now) begin
      cordic_done  <= 1'b1;
      cordic_angle <= 16'(Arith::cordic(queue_x[0], queue_y[0]));
      void'(queue_x.pop_front());
      void'(queue_y.pop_front());
      void'(queue_due.pop_front());
    end
  end

  // Done monitor
  int done_count = 0;
  logic [`BSS_SSS_RES_W-1:0] last_result;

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
      if (rd_en && (abort || !(owned || start))) fail("grid read of a half the SSS does not own");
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
    NO_PSS,
    TONE_SMALL
  } kind_t;

  function automatic logic [31:0] pack(real re, real im);
    longint r = Arith::sat16(longint'($rtoi(re >= 0 ? re + 0.5 : re - 0.5)));
    longint i = Arith::sat16(longint'($rtoi(im >= 0 ? im + 0.5 : im - 0.5)));
    return {16'(i), 16'(r)};
  endfunction

  function automatic void fill_random(int h, real rms);
    for (int a = 0; a < 1024; a++) grid[h][a] = pack(rms * rng.gauss(), rms * rng.gauss());
  endfunction

  // An SSB on symbols 0 and 2 of one half
  function automatic real fill_ssb(int h, kind_t kind, int nid1, int nid2_value, real amplitude,
                                   real noise);
    real g0_re, g0_im, g1_re, g1_im, rot, delay, ch_re, ch_im, arg, c_re, c_im;
    int d;
    g0_re = rng.gauss() * 0.7;
    g0_im = rng.gauss() * 0.7;
    g1_re = (kind == SSB_TWO_TAP) ? rng.gauss() * 0.5 : 0.0;
    g1_im = (kind == SSB_TWO_TAP) ? rng.gauss() * 0.5 : 0.0;
    delay = real'(rng.range(1, 24));
    rot   = 6.283185307179586 * (rng.uniform() - 0.5);
    for (int n = 0; n < 127; n++) begin
      arg = -6.283185307179586 * real'(n) * delay / 256.0;
      ch_re = g0_re + g1_re * $cos(arg) - g1_im * $sin(arg);
      ch_im = g0_im + g1_re * $sin(arg) + g1_im * $cos(arg);
      d = Sequences::pss(nid2_value, n);
      grid[h][SEQ_FIRST+n] = pack(amplitude * ch_re * d + noise * rng.gauss(),
                                  amplitude * ch_im * d + noise * rng.gauss());
      c_re = ch_re * $cos(rot) - ch_im * $sin(rot);
      c_im = ch_re * $sin(rot) + ch_im * $cos(rot);
      d = Sequences::sss(nid1, nid2_value, n);
      grid[h][512+SEQ_FIRST+n] = pack(amplitude * c_re * d + noise * rng.gauss(),
                                      amplitude * c_im * d + noise * rng.gauss());
    end
    return amplitude * $sqrt(g0_re * g0_re + g0_im * g0_im);
  endfunction

  function automatic void fill_job(int h, kind_t kind, int nid1, int nid2_value, output bit clean);
    real amplitude = real'(rng.range(200, 9000));
    real levels[6] = '{0.0, 0.3, 1.0, 2.0, 4.0, 8.0};
    int level = rng.range(0, 5);
    real noise = amplitude * levels[level];
    real gain = 0.0;
    fill_random(0, amplitude);
    fill_random(1, amplitude);
    case (kind)
      SSB_FLAT, SSB_TWO_TAP: gain = fill_ssb(h, kind, nid1, nid2_value, amplitude, noise);
      ZERO: for (int a = 0; a < 1024; a++) grid[h][a] = '0;
      TONE: begin
        for (int n = 0; n < 127; n++) grid[h][512+SEQ_FIRST+n] = '0;
        grid[h][512+SEQ_FIRST+rng.range(0, 126)] =
            pack(amplitude * rng.gauss(), amplitude * rng.gauss());
      end
      FULL_SCALE: for (int a = 0; a < 1024; a++) grid[h][a] = rng.word();
      NO_PSS: for (int n = 0; n < 127; n++) grid[h][SEQ_FIRST+n] = '0;
      TONE_SMALL: begin
        for (int n = 0; n < 127; n++) grid[h][512+SEQ_FIRST+n] = '0;
        grid[h][512+SEQ_FIRST+rng.range(0, 126)] =
            pack(real'(rng.range(-6, 6)), real'(rng.range(-6, 6)));
        for (int n = 0; n < 127; n++)
        grid[h][SEQ_FIRST+n] = pack(real'(rng.range(-150, 150)), real'(rng.range(-150, 150)));
      end
      default: ;
    endcase
    // Weak channels lose the sequence to rounding, so they do not count as clean
    clean = (level == 0) && (kind == SSB_FLAT) && (gain >= 150.0);
  endfunction

  function automatic SssModel expect_job(int h, int nid2_value, int t);
    SssModel m = new();
    for (int n = 0; n < 127; n++) begin
      m.y0_re[n] = int'($signed(grid[h][SEQ_FIRST+n][15:0]));
      m.y0_im[n] = int'($signed(grid[h][SEQ_FIRST+n][31:16]));
      m.y2_re[n] = int'($signed(grid[h][512+SEQ_FIRST+n][15:0]));
      m.y2_im[n] = int'($signed(grid[h][512+SEQ_FIRST+n][31:16]));
    end
    m.compute(nid2_value, t);
    return m;
  endfunction

  // Job statistics
  int jobs = 0;
  int passes = 0;
  int fails = 0;
  int clean_hits = 0;
  int clean_jobs = 0;
  int cordic_aborts = 0;
  bit [2:0] nid2_seen;
  int cycles_min = 1 << 30;
  int cycles_max = 0;
  int kind_seen[8];
  int tone_pass = 0;

  task automatic pulse_start(int h, int nid2_value, int t, output int count_before);
    @(negedge clk);
    count_before = done_count;
    start = 1'b1;
    half = h[0];
    nid2 = nid2_value[1:0];
    t_sss = t[15:0];
    @(negedge clk);
    start = 1'b0;
    half  = rng.chance(50);
    nid2  = 2'(rng.word());
    t_sss = 16'(rng.word());
  endtask

  // One job on the grid as filled, to its done, checked against the model
  task automatic check_job(int h, kind_t kind, int nid2_value, int nid1, int t, bit clean,
                           output bit pass);
    int begin_time, count_before;
    SssModel m;
    m = expect_job(h, nid2_value, t);
    pass = m.pass;
    pulse_start(h, nid2_value, t, count_before);
    begin_time = now - 1;
    while (done_count == count_before && now - begin_time < TIMEOUT_CYCLES) @(negedge clk);
    jobs++;
    kind_seen[kind]++;
    if (done_count != count_before + 1) begin
      fail($sformatf("job %0d (kind %s): no done", jobs, kind.name()));
      return;
    end
    if (kind == TONE_SMALL) tone_pass += m.pass;
    if (now - begin_time - 1 < cycles_min) cycles_min = now - begin_time - 1;
    if (now - begin_time - 1 > cycles_max) cycles_max = now - begin_time - 1;
    if (m.pass) passes++;
    else fails++;
    nid2_seen[nid2_value] = 1'b1;
    if (clean) begin
      clean_jobs++;
      if (m.nid1 == nid1 && (m.pass || t > 6554)) clean_hits++;
      else fail($sformatf("model misses the noiseless SSB of N_ID1 %0d", nid1));
    end
    if (last_result !== m.result())
      fail($sformatf(
           {
             "job %0d (kind %s, N_ID2 %0d, T %0d): result %h, expected %h ",
             "(pass %0d N1 %0d fine %0d S %0d N %0d P %0d C %0d)"
           },
           jobs,
           kind.name(),
           nid2_value,
           t,
           last_result,
           m.result(),
           m.pass,
           m.nid1,
           m.fine,
           m.metric,
           m.norm,
           m.power,
           m.coherent
           ));
  endtask

  task automatic run_job(kind_t kind, int t);
    int h = rng.range(0, 1);
    int nid2_value = rng.range(0, 2);
    int nid1 = rng.range(0, 335);
    bit clean, pass;
    fill_job(h, kind, nid1, nid2_value, clean);
    check_job(h, kind, nid2_value, nid1, t, clean, pass);
  endtask

  // Threshold edge
  // We draw noisy SSBs until the highest passing threshold T* fits below 65535,
  // then run that grid at T* - 1, T* and T* + 1. One term more or less in N
  // moves the flip away from T* + 1.
  int edge_grids = 0;
  longint edge_min = 65535;
  longint edge_max = 0;

  task automatic run_edge(int nid2_value);
    int h, nid1;
    longint t_edge;
    kind_t kind;
    real amplitude, noise;
    bit pass;
    SssModel m;
    t_edge = -1;
    for (int attempt = 0; attempt < 20 && (t_edge < 1 || t_edge > 65534); attempt++) begin
      h = rng.range(0, 1);
      nid1 = rng.range(0, 335);
      kind = rng.chance(50) ? SSB_FLAT : SSB_TWO_TAP;
      amplitude = real'(rng.range(1000, 9000));
      fill_random(0, amplitude);
      fill_random(1, amplitude);
      noise = amplitude * (0.2 + 2.8 * rng.uniform());
      void'(fill_ssb(h, kind, nid1, nid2_value, amplitude, noise));
      m = expect_job(h, nid2_value, 0);
      t_edge = m.metric > 0 ? ((m.metric << 16) - 1) / (127 * m.norm + 1) : -1;
    end
    if (t_edge < 1 || t_edge > 65534) begin
      fail($sformatf("no grid of N_ID2 %0d has its threshold edge within range", nid2_value));
      return;
    end
    edge_grids++;
    if (t_edge < edge_min) edge_min = t_edge;
    if (t_edge > edge_max) edge_max = t_edge;

    check_job(h, kind, nid2_value, nid1, int'(t_edge) - 1, 1'b0, pass);
    if (!pass) fail($sformatf("model fails below its threshold edge %0d", t_edge));
    check_job(h, kind, nid2_value, nid1, int'(t_edge), 1'b0, pass);
    if (!pass) fail($sformatf("model fails at its threshold edge %0d", t_edge));
    check_job(h, kind, nid2_value, nid1, int'(t_edge) + 1, 1'b0, pass);
    if (pass) fail($sformatf("model passes above its threshold edge %0d", t_edge));
  endtask

  // A job aborted after some cycles, then at once or soon a normal one
  task automatic run_abort();
    int h = rng.range(0, 1);
    int count_before;
    int wait_cycles = rng.range(0, 900);
    bit clean;
    fill_job(h, SSB_FLAT, rng.range(0, 335), rng.range(0, 2), clean);
    pulse_start(h, rng.range(0, 2), 6554, count_before);
    if (rng.chance(50)) begin
      // Abort around the CORDIC request, so that its answer is stale
      while (!cordic_valid && done_count == count_before) @(negedge clk);
      wait_cycles = rng.range(0, cordic_latency + 2);
      cordic_aborts++;
    end
    repeat (wait_cycles) @(negedge clk);
    if (done_count != count_before || done) return;
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    repeat (rng.range(0, 3)) @(negedge clk);
    if (done_count != count_before) fail("done after abort");
    run_job(SSB_FLAT, 6554);
  endtask

  // An abort raised in a cycle in which the unit reads, in the PSS and SSS
  // pass or in the coherent pass, then a normal job
  int reading_aborts = 0;

  task automatic run_abort_reading(bit coherent);
    int h, nid2_value, count_before, begin_time;
    SssModel m;
    for (int attempt = 0; attempt < 10; attempt++) begin
      h = rng.range(0, 1);
      nid2_value = rng.range(0, 2);
      fill_random(0, 3000.0);
      fill_random(1, 3000.0);
      void'(fill_ssb(h, SSB_FLAT, rng.range(0, 335), nid2_value, 4000.0, 0.0));
      m = expect_job(h, nid2_value, 6554);
      if (m.pass || !coherent) break;
    end
    if (coherent && !m.pass) begin
      fail("no passing grid for an abort in the coherent pass");
      return;
    end
    pulse_start(h, nid2_value, 6554, count_before);
    begin_time = now - 1;
    repeat (coherent ? rng.range(590, 700) : rng.range(0, 250)) @(negedge clk);
    while (!rd_en && done_count == count_before && now - begin_time < TIMEOUT_CYCLES)
      @(negedge clk);
    if (!rd_en || done_count != count_before) begin
      fail($sformatf("no grid read to abort in the %s pass", coherent ? "coherent" : "first"));
      return;
    end
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    reading_aborts++;
    repeat (rng.range(0, 3)) @(negedge clk);
    if (done_count != count_before) fail("done after abort");
    run_job(SSB_FLAT, 6554);
  endtask

  // The shared tables against our own sequences
  `include "bss_tables.vh"

  task automatic check_tables();
    bit [126:0] x0 = Sequences::m_sequence(7'b0000001, 4);
    bit [126:0] x1 = Sequences::m_sequence(7'b0000001, 1);
    if (x0 !== `BSS_SSS_X0) fail("BSS_SSS_X0 differs from the m-sequence");
    if (x1 !== `BSS_SSS_X1) fail("BSS_SSS_X1 differs from the m-sequence");
    for (int u = 0; u < 3; u++)
      for (int n = 0; n < 127; n++)
        if (bss_pss_seq(2'(u)) [n] != (Sequences::pss(u, n) < 0))
          fail($sformatf("bss_pss_seq(%0d) bit %0d differs", u, n));
  endtask

  initial begin
    automatic longint unsigned seed = 1;
    automatic int t;
    void'($value$plusargs("seed=%d", seed));
    rng = new(seed);
    cordic_latency = rng.range(2, 24);
    cordic_ready_percent = rng.range(30, 100);
    $display("seed %0d, CORDIC latency %0d, ready %0d %%", seed, cordic_latency,
             cordic_ready_percent);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    check_tables();

    // Every kind, then random kinds and thresholds
    for (int k = 0; k < 7; k++) run_job(kind_t'(k), 6554);
    for (int j = 0; j < 60; j++) begin
      t = rng.chance(70) ? 6554 : rng.chance(50) ? rng.range(0, 65535) : rng.range(0, 3);
      run_job(kind_t'(rng.chance(60) ? rng.range(0, 1) : rng.range(2, 6)), t);
    end
    // One Z alone gives S = N, so T = 516 passes exactly when 4 N > 516
    for (int j = 0; j < 12; j++) run_job(TONE_SMALL, 516);
    for (int j = 0; j < 12; j++) run_abort();
    for (int j = 0; j < 9; j++) run_edge(j % 3);
    $display("cycles from start to done: %0d to %0d", cycles_min, cycles_max);
    $display("threshold edges on %0d grids, T* from %0d to %0d", edge_grids, edge_min, edge_max);

    // A CORDIC slower than a job, so that stale answers meet the next job
    while (queue_due.size() != 0) @(negedge clk);
    cordic_latency = rng.range(640, 760);
    $display("CORDIC latency %0d", cordic_latency);
    run_job(SSB_FLAT, 6554);
    for (int j = 0; j < 6; j++) run_abort();
    for (int j = 0; j < 8; j++) run_abort_reading(j[0]);
    repeat (50) @(negedge clk);
    errors += dut.u_chk.error_count;

    $display("jobs %0d, SSS passed %0d, failed %0d, noiseless SSBs found %0d of %0d", jobs, passes,
             fails, clean_hits, clean_jobs);
    $display("aborts near the CORDIC request: %0d", cordic_aborts);
    $display("aborts in a reading cycle: %0d of 8", reading_aborts);
    $display("single-tone boundary jobs passed: %0d of 12", tone_pass);
    if (passes == 0 || fails == 0) fail("passes and fails did not both occur");
    if (nid2_seen != 3'b111) fail("not every N_ID2 was covered");
    if (edge_grids != 9) fail($sformatf("threshold edge ran on %0d of 9 grids", edge_grids));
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
