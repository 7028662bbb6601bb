// Testbench of bss_peak with a bss_cordic instance, against a lag-by-lag model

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

// Arithmetic of the interface specification
class Arith;
  static function int cordic(longint big_x, longint big_y);
    int atan[14] = '{8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};
    longint x, y, nx, ny;
    int z;
    int s;
    if (big_x == 0 && big_y == 0) return 0;
    s = 0;
    while ((big_x >>> s) < -8192 || (big_x >>> s) > 8191 || (big_y >>> s) < -8192 ||
           (big_y >>> s) > 8191)
    s++;
    x = big_x >>> s;
    y = big_y >>> s;
    z = 0;
    if (x < 0) begin
      x = -x;
      y = -y;
      z = -32768;
    end
    for (int i = 0; i < 14; i++) begin
      if (y >= 0) begin
        nx = x + (y >>> i);
        ny = y - (x >>> i);
        z += atan[i];
      end else begin
        nx = x - (y >>> i);
        ny = y + (x >>> i);
        z -= atan[i];
      end
      x = nx;
      y = ny;
    end
    return int'(16'(z));
  endfunction

  static function bit [15:0] compress(longint unsigned value);
    int e = 0;
    while ((value >> e) >= 1024) e++;
    return {6'(e), 10'(value >> e)};
  endfunction
endclass

// Search configuration as the peak picker loads it
class Config;
  bit enable;
  bit [1:0] lmax;
  bit [2:0] mask;
  int window;
  int advance;
  int t_pss;
  int t_sss;
  int t_dmrs;
  int generation;

  function bit [`BSS_CFG_W-1:0] bus();
    bit [`BSS_CFG_W-1:0] b;
    b = '0;
    b[`BSS_CFG_ENABLE] = enable;
    b[`BSS_CFG_LMAX] = lmax;
    b[`BSS_CFG_NID2_MASK] = mask;
    b[`BSS_CFG_WINDOW] = 6'(window);
    b[`BSS_CFG_ADVANCE] = 5'(advance);
    b[`BSS_CFG_T_PSS] = 16'(t_pss);
    b[`BSS_CFG_T_SSS] = 16'(t_sss);
    b[`BSS_CFG_T_DMRS] = 16'(t_dmrs);
    return b;
  endfunction
endclass

// One lag as driven
class Lag;
  bit [31:0] index;
  bit tested;
  bit restart;
  bit [3:0] generation;
  bit [3:0] tag;
  longint c1_re[3];
  longint c1_im[3];
  longint c2_re[3];
  longint c2_im[3];
  longint energy;
  int cycle;
endclass

// A candidate the model expects
class Expected;
  int seq;
  bit [31:0] best;
  bit [31:0] timing;
  bit [15:0] coarse;
  bit [15:0] metric;
  bit [15:0] energy;
  Config cfg;
  bit [3:0] tag;
  int report_cycle;
  int number;

  function bit [`BSS_CAND_W-1:0] descriptor(bit mark);
    bit [`BSS_CAND_W-1:0] d;
    d = '0;
    d[`BSS_CAND_NID2] = 2'(seq);
    d[`BSS_CAND_TIMING] = timing;
    d[`BSS_CAND_COARSE] = coarse;
    d[`BSS_CAND_PSS_METRIC] = metric;
    d[`BSS_CAND_PSS_ENERGY] = energy;
    d[`BSS_CAND_LMAX] = cfg.lmax;
    d[`BSS_CAND_ADVANCE] = 5'(cfg.advance);
    d[`BSS_CAND_T_SSS] = 16'(cfg.t_sss);
    d[`BSS_CAND_T_DMRS] = 16'(cfg.t_dmrs);
    d[`BSS_CAND_GEN] = 4'(cfg.generation);
    d[`BSS_CAND_TAG] = tag;
    d[`BSS_CAND_NUM] = 16'(number);
    d[`BSS_CAND_TRUNC] = mark;
    return d;
  endfunction
endclass

// Detection test and the three peak searches, lag by lag
class SearchModel;
  bit loaded;
  bit [3:0] stamp;
  Config cfg;
  bit open[3];
  bit [31:0] best[3];
  longint best_metric[3];
  longint best_energy[3];
  longint best_c1_re[3];
  longint best_c1_im[3];
  longint best_c2_re[3];
  longint best_c2_im[3];
  bit [3:0] best_tag[3];
  bit reported_last[3];

  // Scenario counts
  int passes;
  int reports;
  int replaced_at_window;
  int reopened_after_report;
  int ties;
  int triple_reports;
  int discarded_restart;
  int discarded_generation;
  int equal_threshold;
  int floor_blocked;
  int masked;
  int disabled;

  function void reset();
    loaded = 0;
    foreach (open[u]) open[u] = 0;
    foreach (reported_last[u]) reported_last[u] = 0;
  endfunction

  function void lag(Lag l, Config active, ref Expected out[$]);
    bit new_stamp = !loaded || (l.generation != stamp);
    int count = 0;
    if (new_stamp) cfg = active;
    for (int u = 0; u < 3; u++) begin
      longint m = l.c1_re[u] * l.c1_re[u] + l.c1_im[u] * l.c1_im[u] + l.c2_re[u] * l.c2_re[u] +
          l.c2_im[u] * l.c2_im[u];
      longint product = longint'(cfg.t_pss) * l.energy;
      bit above = 16 * m > product;
      bit pass = l.tested && cfg.enable && cfg.mask[u] && l.energy >= 256 && above;
      bit was_reported = reported_last[u];
      bit [31:0] distance;
      reported_last[u] = 0;
      if (l.tested && cfg.enable && cfg.mask[u] && l.energy >= 256 && 16 * m == product)
        equal_threshold++;
      if (l.tested && cfg.enable && cfg.mask[u] && l.energy < 256 && above) floor_blocked++;
      if (l.tested && cfg.enable && !cfg.mask[u] && above) masked++;
      if (l.tested && !cfg.enable && above) disabled++;
      if (pass) passes++;
      // step 1
      if (open[u] && (l.restart || new_stamp)) begin
        if (l.restart) discarded_restart++;
        else discarded_generation++;
      end
      if (l.restart || new_stamp) open[u] = 0;
      distance = l.index - best[u];
      if (!open[u]) begin
        // step 2
        if (pass) begin
          open[u] = 1;
          if (was_reported) reopened_after_report++;
          take(u, l, m);
        end
      end else if (pass && m > best_metric[u]) begin
        // step 3
        if (distance == 32'(cfg.window)) replaced_at_window++;
        take(u, l, m);
      end else begin
        if (pass && m == best_metric[u]) ties++;
        // step 4
        if (distance == 32'(cfg.window)) begin
          Expected e = new();
          longint  p_re = best_c2_re[u] * best_c1_re[u] + best_c2_im[u] * best_c1_im[u];
          longint  p_im = best_c2_im[u] * best_c1_re[u] - best_c2_re[u] * best_c1_im[u];
          e.seq = u;
          e.best = best[u];
          e.timing = best[u] - 32'd259;
          e.coarse = 16'(Arith::cordic(p_re, p_im));
          e.metric = Arith::compress(best_metric[u]);
          e.energy = Arith::compress(best_energy[u]);
          e.cfg = cfg;
          e.tag = best_tag[u];
          e.report_cycle = l.cycle;
          out.push_back(e);
          open[u] = 0;
          reported_last[u] = 1;
          reports++;
          count++;
        end
      end
    end
    if (count == 3) triple_reports++;
    loaded = 1;
    stamp  = l.generation;
  endfunction

  function void take(int u, Lag l, longint m);
    best[u] = l.index;
    best_metric[u] = m;
    best_energy[u] = l.energy;
    best_c1_re[u] = l.c1_re[u];
    best_c1_im[u] = l.c1_im[u];
    best_c2_re[u] = l.c2_re[u];
    best_c2_im[u] = l.c2_im[u];
    best_tag[u] = l.tag;
  endfunction
endclass

module tb_bss_peak;

  localparam int LAGS = 400_000;
  localparam int PART_MAX = (1 << 18) - 1;
  localparam int PULSE_LEAD = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   now = 0;

  always #5 clk = ~clk;
  always @(posedge clk) now <= now + 1;

  logic corr_valid = 1'b0;
  logic [31:0] corr_index = '0;
  logic corr_tested = 1'b0;
  logic corr_restart = 1'b0;
  logic [3:0] corr_gen = '0;
  logic [3:0] corr_tag = '0;
  logic [113:0] corr_c1 = '0;
  logic [113:0] corr_c2 = '0;
  logic [26:0] corr_energy = '0;
  logic [`BSS_CFG_W-1:0] cfg_active = '0;
  logic [3:0] cfg_gen = '0;
  wire cordic_valid;
  wire [39:0] cordic_x;
  wire [39:0] cordic_y;
  wire a_done;
  logic seg_change = 1'b0;
  logic [31:0] seg_start = '0;
  wire cand_valid;
  logic cand_ready = 1'b0;
  wire [`BSS_CAND_W-1:0] cand_data;
  wire [4:0] cand_level;
  wire ev_cand;
  wire ev_drop;
  logic b_valid = 1'b0;
  wire b_ready;
  logic [39:0] b_x = '0;
  logic [39:0] b_y = '0;
  wire b_done;
  wire [15:0] angle;

  bss_peak dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .corr_valid  (corr_valid),
      .corr_index  (corr_index),
      .corr_tested (corr_tested),
      .corr_restart(corr_restart),
      .corr_gen    (corr_gen),
      .corr_tag    (corr_tag),
      .corr_c1     (corr_c1),
      .corr_c2     (corr_c2),
      .corr_energy (corr_energy),
      .cfg_active  (cfg_active),
      .cfg_gen     (cfg_gen),
      .cordic_valid(cordic_valid),
      .cordic_x    (cordic_x),
      .cordic_y    (cordic_y),
      .cordic_done (a_done),
      .cordic_angle(angle),
      .seg_change  (seg_change),
      .seg_start   (seg_start),
      .cand_valid  (cand_valid),
      .cand_ready  (cand_ready),
      .cand_data   (cand_data),
      .cand_level  (cand_level),
      .ev_cand     (ev_cand),
      .ev_drop     (ev_drop)
  );

  bss_cordic u_cordic (
      .clk    (clk),
      .rst_n  (rst_n),
      .a_valid(cordic_valid),
      .a_x    (cordic_x),
      .a_y    (cordic_y),
      .a_done (a_done),
      .b_valid(b_valid),
      .b_ready(b_ready),
      .b_x    (b_x),
      .b_y    (b_y),
      .b_done (b_done),
      .angle  (angle)
  );

  Prng rng;
  SearchModel model;
  Config active;
  Expected expected[$];
  Expected queued[$];
  int errors = 0;

  // Segment changes seen by the queue: start and pulse cycle
  bit [31:0] change_start[$];
  int change_cycle[$];

  // Statistics
  int created = 0;
  int accepted = 0;
  int accepted_run = 0;
  int dropped = 0;
  int popped = 0;
  int marked = 0;
  int latency_min = 1 << 30;
  int latency_max = 0;
  int b_checked = 0;
  int b_latency = -1;
  int ready_mode = 0;
  int pattern_rate = 4;
  int segment_min = 300;
  int segment_max = 4000;
  int last_pulse = -1000;
  bit drain = 0;

  function automatic void fail(string message);
    errors++;
    $error("t=%0d: %s", now, message);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // Queue model, sampled at the clock edge
  always @(posedge clk) begin
    if (rst_n) begin
      automatic bit full = (queued.size() == 16);
      if (cand_level !== 5'(queued.size()))
        fail($sformatf("cand_level %0d, expected %0d", cand_level, queued.size()));
      if (cand_valid && cand_ready) begin
        if (queued.size() == 0) begin
          fail("candidate taken from an empty queue");
        end else begin
          automatic Expected e = queued.pop_front();
          automatic bit mark = 0;
          automatic bit [31:0] window = e.timing - 32'(e.cfg.advance);
          logic [`BSS_CAND_W-1:0] want;
          foreach (change_start[i]) begin
            automatic bit [31:0] after = change_start[i] - e.best;
            if (change_cycle[i] < now && !after[31] && after != 0 &&
                change_start[i] - window <= 32'd1077)
              mark = 1;
          end
          want = e.descriptor(mark);
          if (cand_data !== want)
            fail($sformatf("candidate %0d: got %h, expected %h", e.number, cand_data, want));
          if (mark) marked++;
          popped++;
        end
      end
      if (ev_cand || ev_drop) begin
        if (expected.size() == 0) begin
          fail("candidate that the model does not expect");
        end else begin
          automatic Expected e = expected.pop_front();
          automatic int latency = now - e.report_cycle;
          created++;
          latency_min = latency < latency_min ? latency : latency_min;
          latency_max = latency > latency_max ? latency : latency_max;
          if (ev_drop !== full)
            fail($sformatf("ev_drop %b with %0d queued", ev_drop, queued.size()));
          if (ev_cand && !full) begin
            e.number = accepted_run % 65536;
            accepted_run++;
            accepted++;
            queued.push_back(e);
          end else if (ev_drop) begin
            dropped++;
          end
        end
      end
    end
  end

  // Client B of the CORDIC
  longint b_want[$];
  int b_taken_at[$];

  function automatic longint random_part();
    int bits = rng.range(0, 40);
    longint v = {rng.word(), rng.word()};
    if (rng.chance(5)) return rng.chance(50) ? -(longint'(1) <<< 39) : (longint'(1) <<< 39) - 1;
    if (bits == 0) return 0;
    v = v >>> (64 - bits);
    return v;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      b_want.delete();
      b_taken_at.delete();
    end else begin
      if (b_done) begin
        if (b_want.size() == 0) begin
          fail("b_done without a request");
        end else begin
          automatic longint want = b_want.pop_front();
          automatic int taken = b_taken_at.pop_front();
          if (angle !== 16'(want))
            fail($sformatf("client B angle %h, expected %h", angle, 16'(want)));
          if (b_latency < 0) b_latency = now - taken;
          b_checked++;
        end
      end
      if (b_valid && b_ready) begin
        b_want.push_back(longint'(Arith::cordic($signed(b_x), $signed(b_y))));
        b_taken_at.push_back(now);
      end
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      if (b_valid && !b_ready) continue;
      b_valid = rng.chance(30);
      b_x = 40'(random_part());
      b_y = 40'(random_part());
      if (rng.chance(3)) begin
        b_x = 0;
        b_y = 0;
      end
      if (rng.chance(3)) b_x = 0;
      if (rng.chance(3)) b_y = 0;
    end
  end

  // Queue consumer: 0 always ready, 1 random, 2 long stretches low
  initial begin
    automatic int stretch = 0;
    forever begin
      @(negedge clk);
      if (drain) begin
        cand_ready = 1;
        continue;
      end
      case (ready_mode)
        0: cand_ready = 1;
        1: cand_ready = rng.chance(40);
        3: cand_ready = (now > last_pulse) && (now <= last_pulse + 60);
        default: begin
          if (stretch == 0) begin
            cand_ready = !cand_ready;
            stretch = cand_ready ? rng.range(5, 100) : rng.range(200, 4000);
          end
          stretch--;
        end
      endcase
    end
  end

  // Lag stimulus
  // Per sequence a plan of metric levels at coming lags: 1 below the
  // threshold, 2 to 5 above it in steps, 6 random parts above it.
  int plan[3][bit [31:0]];
  longint threshold_metric;
  longint energy_base;
  bit [31:0] index_now;
  bit [31:0] segment_first;
  int segment_left;
  bit [3:0] tag_now;
  bit [3:0] stamps[$];
  int pulse_at = -1;
  bit [31:0] next_start;
  bit pulse_early;
  bit pulse_scheduled;
  int early_pulses = 0;
  int lags_total = 0;
  bit [31:0] pulse_start;

  function automatic void set_parts(Lag l, int u, int level);
    longint p;
    real scale;
    case (level)
      1: scale = 0.7;
      2: scale = 1.35;
      3: scale = 1.7;
      4: scale = 2.1;
      5: scale = 2.6;
      default: scale = 2.6;
    endcase
    p = longint'($sqrt(scale * real'(threshold_metric) / 4.0)) + 1;
    if (p > PART_MAX) p = PART_MAX;
    if (level == 6) begin
      l.c1_re[u] = rng.range(int'(p * 3 / 4), int'(p));
      l.c1_im[u] = rng.range(int'(p * 3 / 4), int'(p));
      l.c2_re[u] = rng.range(int'(p * 3 / 4), int'(p));
      l.c2_im[u] = rng.range(int'(p * 3 / 4), int'(p));
    end else begin
      l.c1_re[u] = p;
      l.c1_im[u] = p;
      l.c2_re[u] = p;
      l.c2_im[u] = p;
    end
    if (rng.chance(50)) l.c1_re[u] = -l.c1_re[u];
    if (rng.chance(50)) l.c1_im[u] = -l.c1_im[u];
    if (rng.chance(50)) l.c2_re[u] = -l.c2_re[u];
    if (rng.chance(50)) l.c2_im[u] = -l.c2_im[u];
    // The most negative part value, only on the metric that is largest anyway
    if (level == 5 && p == PART_MAX && rng.chance(10)) l.c1_re[u] = -(PART_MAX + 1);
  endfunction

  function automatic void plan_patterns();
    int w = active.window;
    bit idle[3];
    for (int u = 0; u < 3; u++) begin
      idle[u] = 1;
      foreach (plan[u][i]) begin
        bit [31:0] ahead = i - index_now;
        if (!ahead[31]) idle[u] = 0;
      end
    end
    if (idle[0] && idle[1] && idle[2] && rng.chance(pattern_rate - 1)) begin
      bit [31:0] s = index_now + 32'(rng.range(1, 4));
      for (int u = 0; u < 3; u++) begin
        plan[u][s] = 3;
        if (rng.chance(50)) plan[u][s+1] = 2;
      end
      return;
    end
    for (int u = 0; u < 3; u++) begin
      bit [31:0] s;
      if (!idle[u] || !rng.chance(pattern_rate)) continue;
      s = index_now + 32'(rng.range(1, 6));
      case (rng.range(
          0, 8
      ))
        0: plan[u][s] = 2;
        1: begin
          plan[u][s] = 2;
          plan[u][s+32'(w)] = 3;
        end
        2: begin
          plan[u][s] = 2;
          plan[u][s+32'(w)+1] = 3;
        end
        3: begin
          plan[u][s] = 3;
          plan[u][s+32'(w)] = 3;
        end
        4: begin
          plan[u][s]   = 3;
          plan[u][s+1] = 3;
          plan[u][s+2] = 2;
        end
        5: begin
          for (int k = 0; k < 4; k++) plan[u][s+32'(k)] = 2 + k;
        end
        6: begin
          plan[u][s] = 2;
          plan[u][s+1] = 1;
          plan[u][s+32'(w)-1] = 2;
        end
        7: begin
          for (int k = 0; k < 2 * w; k++) plan[u][s+32'(k)] = rng.range(1, 6);
        end
        default: begin
          plan[u][s] = 4;
          plan[u][s+32'(w)+1] = 4;
          plan[u][s+32'(2*w)+1] = 5;
        end
      endcase
    end
  endfunction

  function automatic void new_threshold();
    energy_base = longint'(1) << rng.range(12, 22);
    energy_base = energy_base + rng.range(0, int'(energy_base) - 1);
    threshold_metric = longint'(active.t_pss) * energy_base / 16;
    if (threshold_metric < 64) threshold_metric = 64;
  endfunction

  function automatic Lag make_lag();
    Lag l = new();
    bit [31:0] into;
    int equal_seq = -1;
    l.index = index_now;
    l.restart = (index_now == segment_first);
    into = index_now - segment_first;
    l.tested = (into >= 264);
    l.tag = tag_now;
    stamps.push_back(cfg_gen);
    l.generation = stamps.pop_front();
    l.energy = energy_base + rng.range(-int'(energy_base / 10), int'(energy_base / 10));
    for (int u = 0; u < 3; u++) begin
      if (plan[u].exists(index_now)) begin
        set_parts(l, u, plan[u][index_now]);
        plan[u].delete(index_now);
        if (equal_seq < 0 && rng.chance(10)) equal_seq = u;
      end else begin
        longint p = longint'($sqrt(real'(threshold_metric) / 4.0)) / 4;
        l.c1_re[u] = rng.range(-int'(p), int'(p));
        l.c1_im[u] = rng.range(-int'(p), int'(p));
        l.c2_re[u] = rng.range(-int'(p), int'(p));
        l.c2_im[u] = rng.range(-int'(p), int'(p));
      end
    end
    // Energy on the edge of the test for one planted metric
    if (equal_seq >= 0 && active.t_pss == 16) begin
      longint m = l.c1_re[equal_seq] * l.c1_re[equal_seq] + l.c1_im[equal_seq] * l.c1_im[equal_seq]
          + l.c2_re[equal_seq] * l.c2_re[equal_seq] + l.c2_im[equal_seq] * l.c2_im[equal_seq];
      m = m + rng.range(-1, 1);
      if (m >= 256 && m < (1 << 27)) l.energy = m;
    end
    if (rng.chance(1)) l.energy = rng.range(250, 260);
    if (rng.chance(1)) l.energy = rng.range(0, (1 << 27) - 1);
    return l;
  endfunction

  task automatic drive_lag(Lag l);
    corr_valid = 1;
    corr_index = l.index;
    corr_tested = l.tested;
    corr_restart = l.restart;
    corr_gen = l.generation;
    corr_tag = l.tag;
    corr_energy = 27'(l.energy);
    for (int u = 0; u < 3; u++) begin
      corr_c1[38*u+:19] = 19'(l.c1_re[u]);
      corr_c1[38*u+19+:19] = 19'(l.c1_im[u]);
      corr_c2[38*u+:19] = 19'(l.c2_re[u]);
      corr_c2[38*u+19+:19] = 19'(l.c2_im[u]);
    end
    l.cycle = now;
    model.lag(l, active, expected);
  endtask

  task automatic random_lag_fields();
    corr_index = rng.word();
    corr_tested = rng.chance(50);
    corr_restart = rng.chance(50);
    corr_gen = 4'(rng.range(0, 15));
    corr_c1 = {rng.word(), rng.word(), rng.word(), rng.word()};
    corr_c2 = {rng.word(), rng.word(), rng.word(), rng.word()};
    corr_energy = 27'(rng.word());
  endtask

  function automatic Config random_config();
    Config c = new();
    int pick = rng.range(0, 9);
    c.enable = !rng.chance(8);
    c.lmax = 2'(rng.range(0, 2));
    c.mask = rng.chance(70) ? 3'b111 : 3'(rng.range(0, 7));
    c.window = pick < 4 ? 2 : pick < 7 ? 63 : rng.range(2, 63);
    c.advance = rng.range(0, 17);
    c.t_pss = rng.chance(20) ? 16 : rng.range(16, 4000);
    c.t_sss = rng.range(0, 65535);
    c.t_dmrs = rng.range(0, 65535);
    c.generation = (active == null) ? 0 : (active.generation + 1) % 16;
    return c;
  endfunction

  task automatic commit(Config c);
    active = c;
    cfg_active = c.bus();
    cfg_gen = 4'(c.generation);
  endtask

  // Segment of a given length. In an early-pulse segment the change is
  // pulsed right after a report whose window reaches the next start. Most
  // segments get a peak whose window ends close to that start.
  function automatic void new_segment(int length);
    bit [3:0] tag;
    segment_first = index_now;
    segment_left = length;
    next_start = index_now + 32'(length);
    pulse_early = rng.chance(40);
    pulse_scheduled = 0;
    do tag = 4'(rng.range(0, 15)); while (tag == tag_now);
    tag_now = tag;
    if (pulse_early || rng.chance(60)) begin
      bit [31:0] b = next_start - 32'd818 + 32'(active.advance) + 32'(rng.range(-3, 3));
      bit [31:0] into = b - index_now;
      if (into >= 270 && b + 64 - index_now < 32'(length)) plan[rng.range(0, 2)][b] = 5;
    end
  endfunction

  // One run of lags from reset
  task automatic run(int lags, bit [31:0] first_index, int commit_rate);
    int gap = 0;
    int next_commit = rng.range(100, 2000);
    int driven = 0;
    bit second_commit = 0;
    int stamp_delay = rng.range(1, 12);

    rst_n = 0;
    corr_valid = 0;
    seg_change = 0;
    repeat (4) @(negedge clk);
    model.reset();
    expected.delete();
    queued.delete();
    change_start.delete();
    change_cycle.delete();
    foreach (plan[u]) plan[u].delete();
    accepted_run = 0;
    commit(random_config());
    new_threshold();
    stamps.delete();
    repeat (stamp_delay) stamps.push_back(cfg_gen);
    index_now = first_index;
    tag_now   = 0;
    new_segment(rng.range(300, 3000));
    pulse_at = -1;
    rst_n = 1;

    while (driven < lags) begin
      @(negedge clk);
      corr_valid = 0;
      seg_change = 0;
      random_lag_fields();

      // configuration
      next_commit--;
      if (next_commit <= 0) begin
        Config c = random_config();
        commit(c);
        if (rng.chance(30)) new_threshold();
        next_commit   = second_commit ? rng.range(commit_rate / 2, commit_rate) : rng.range(1, 40);
        second_commit = !second_commit && rng.chance(20);
        if (!second_commit && next_commit < 40)
          next_commit = rng.range(commit_rate / 2, commit_rate);
      end

      // segment pulse
      if (now == pulse_at) begin
        seg_change = 1;
        seg_start  = pulse_start;
        change_start.push_back(pulse_start);
        change_cycle.push_back(now);
        last_pulse = now;
      end else begin
        seg_start = rng.word();
      end

      if (gap > 0) begin
        gap--;
        continue;
      end

      // lag
      if (segment_left == 0) begin
        new_segment(rng.chance(10) ? rng.range(265, 400) : rng.range(segment_min, segment_max));
        if (rng.chance(30)) new_threshold();
      end
      if (segment_left == PULSE_LEAD + 1 && !pulse_scheduled) begin
        pulse_at = now + rng.range(0, 40);
        pulse_start = next_start;
        pulse_scheduled = 1;
      end
      plan_patterns();
      begin
        int before_lag = expected.size();
        drive_lag(make_lag());
        for (int i = before_lag; i < expected.size(); i++) begin
          bit [31:0] ahead = next_start - expected[i].best;
          if (pulse_early && !pulse_scheduled && ahead <= 830 && ahead > 0) begin
            pulse_at = now + (rng.chance(30) ? rng.range(14, 17) : rng.range(1, 20));
            pulse_start = next_start;
            pulse_scheduled = 1;
            early_pulses++;
          end
        end
      end
      index_now++;
      segment_left--;
      driven++;
      lags_total++;
      gap = rng.chance(70) ? 1 : rng.range(1, 4);
    end

    // drain
    @(negedge clk);
    corr_valid = 0;
    drain = 1;
    repeat (200) @(negedge clk);
    drain = 0;
    if (expected.size() != 0) fail($sformatf("%0d candidates never created", expected.size()));
    if (queued.size() != 0) fail($sformatf("%0d candidates left in the queue", queued.size()));
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng   = new(longint'(seed));
    model = new();

    // Random inputs during the first reset
    repeat (3) begin
      @(negedge clk);
      random_lag_fields();
      corr_valid = rng.chance(50);
    end

    ready_mode = 0;
    run(LAGS / 4, rng.word(), 6000);
    ready_mode = 1;
    run(LAGS / 4, 32'hffff_ffff - 32'(rng.range(0, 40000)), 3000);
    ready_mode = 2;
    run(LAGS / 4, rng.word(), 6000);
    ready_mode = 1;
    run(LAGS / 4, rng.word(), 600);

    // Sparse candidates held in the queue until the segment change
    ready_mode   = 3;
    pattern_rate = 0;
    segment_min  = 1100;
    segment_max  = 1300;
    run(LAGS / 8, rng.word(), 1_000_000);

    $display("lags %0d, passes %0d, reports %0d, created %0d, accepted %0d, dropped %0d",
             lags_total, model.passes, model.reports, created, accepted, dropped);
    $display("popped %0d, marked %0d, replaced at b+W %0d, reopened at b+W+1 %0d, ties %0d",
             popped, marked, model.replaced_at_window, model.reopened_after_report, model.ties);
    $display("three reports on a lag %0d, discarded on restart %0d, on generation %0d",
             model.triple_reports, model.discarded_restart, model.discarded_generation);
    $display("equal to threshold %0d, energy floor %0d, masked %0d, disabled %0d",
             model.equal_threshold, model.floor_blocked, model.masked, model.disabled);
    $display("report to queue latency %0d to %0d cycles, CORDIC latency %0d, client B results %0d",
             latency_min, latency_max, b_latency, b_checked);
    $display("early segment pulses %0d", early_pulses);

    if (model.replaced_at_window == 0 || model.reopened_after_report == 0 || model.ties == 0)
      fail("a search case was not reached");
    if (model.triple_reports == 0 || model.discarded_restart == 0 || model.discarded_generation == 0)
      fail("a restart or report case was not reached");
    if (model.equal_threshold == 0 || model.floor_blocked == 0 || model.masked == 0 ||
        model.disabled == 0)
      fail("a test case was not reached");
    if (dropped == 0 || marked == 0 || b_checked == 0) fail("a queue case was not reached");

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #200_000_000;
    $fatal(1, "timeout");
  end

endmodule
