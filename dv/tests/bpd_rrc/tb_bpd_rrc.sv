// Testbench of bpd_rrc

// Lint waivers: the monitors update the reference model with blocking
// assignments on purpose, testbench variables start from their declaration
// values, the classes share this file, and Verilator does not see class
// members used through handles.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */

`include "bpd_defs.vh"

// Random numbers drawn alike in every simulator
class Prng;
  local longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h2545_f491_4f6c_dd1d;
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

// Soft-bit patterns of a candidate
typedef enum int {
  PATTERN_RANDOM,
  PATTERN_HIGH,
  PATTERN_LOW,
  PATTERN_ALTERNATE,
  PATTERN_ZERO
} pattern_e;

// One job and the channel LLRs it must produce
class Job;
  int cce;
  int al_code;
  int al;
  int a;
  int k;
  int e;
  int n;
  int mode;
  bit buffer;
  bit [30:0] cinit;
  pattern_e pattern;
  int soft_bits[];
  int channel[];
endclass

module tb_bpd_rrc;

  localparam int IN_W = `BPD_LLR_IN_W;
  localparam int CH_W = `BPD_CH_W;
  localparam int LLRS = `BPD_LLRS_PER_BEAT;
  localparam int LANES = `BPD_CB_LLRS;
  localparam int DEPTH = `BPD_CCE_BUF_DEPTH;
  localparam int BUFS = `BPD_NUM_CCE_BUFS;
  localparam int NCCE_MAX = `BPD_NCCE_MAX;
  localparam int GOLD_NC = 1600;
  localparam int TIMEOUT_CYCLES = 400000;
  localparam int RANDOM_JOBS = 400;

  // Sub-block interleaver pattern of TS 38.212 section 5.4.1.1
  localparam int PATTERN[32] = '{
      0,
      1,
      2,
      4,
      3,
      5,
      6,
      7,
      8,
      16,
      9,
      17,
      10,
      18,
      11,
      19,
      12,
      20,
      13,
      21,
      14,
      22,
      15,
      23,
      24,
      25,
      26,
      28,
      27,
      29,
      30,
      31
  };

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = ~clk;

  // DUT ports
  logic                        fe_start = 1'b0;
  logic [       `BPD_JD_W-1:0] fe_jd = '0;
  logic                        rr_done;
  logic                        rd_en;
  logic                        rd_buf;
  logic [     `BPD_BEAT_W-1:0] rd_addr;
  logic [`BPD_BEAT_DATA_W-1:0] rd_data;
  logic                        cb_wr_en;
  logic [  `BPD_CB_ADDR_W-1:0] cb_wr_addr;
  logic [  `BPD_CB_DATA_W-1:0] cb_wr_data;

  bpd_rrc u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .fe_start  (fe_start),
      .fe_jd     (fe_jd),
      .rr_done   (rr_done),
      .rd_en     (rd_en),
      .rd_buf    (rd_buf),
      .rd_addr   (rd_addr),
      .rd_data   (rd_data),
      .cb_wr_en  (cb_wr_en),
      .cb_wr_addr(cb_wr_addr),
      .cb_wr_data(cb_wr_data)
  );

  Prng prng;
  int  seed;

  function automatic void fail(string message);
    $display("tb_bpd_rrc: cycle %0d: %s", cycle, message);
    $display("TEST FAILED");
    $fatal(1, "tb_bpd_rrc: FAIL");
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > TIMEOUT_CYCLES) begin
      fail($sformatf("time-out after %0d cycles", TIMEOUT_CYCLES));
    end
  end

  // CCE buffers
  // Read data is valid exactly two cycles after the read and random in any
  // other cycle, so a design that used it at another time would fail.
  logic [`BPD_BEAT_DATA_W-1:0] memory                  [BUFS][DEPTH];
  logic [`BPD_BEAT_DATA_W-1:0] read_stage;
  logic                        read_stage_valid = 1'b0;

  always @(posedge clk) begin
    read_stage_valid <= rd_en;
    if (rd_en) read_stage <= memory[rd_buf][rd_addr];
    rd_data <= read_stage_valid ? read_stage : `BPD_BEAT_DATA_W'({prng.word(), prng.word(), prng.word()});
  end

  // Reference from the receive chain of the specification
  function automatic void gold(bit [30:0] cinit, int length, ref bit chips[]);
    bit x1[];
    bit x2[];
    x1 = new[GOLD_NC + length + 31];
    x2 = new[GOLD_NC + length + 31];
    for (int n = 0; n < 31; n++) begin
      x1[n] = n == 0;
      x2[n] = cinit[n];
    end
    for (int n = 0; n < GOLD_NC + length; n++) begin
      x1[n+31] = x1[n+3] ^ x1[n];
      x2[n+31] = x2[n+3] ^ x2[n+2] ^ x2[n+1] ^ x2[n];
    end
    chips = new[length];
    for (int n = 0; n < length; n++) chips[n] = x1[n+GOLD_NC] ^ x2[n+GOLD_NC];
  endfunction

  function automatic int saturate(int value, int limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic void predict(Job job);
    bit chips[];
    int s[];
    int y[];
    int block;
    gold(job.cinit, job.e, chips);
    s = new[job.e];
    for (int i = 0; i < job.e; i++) s[i] = chips[i] ? -job.soft_bits[i] : job.soft_bits[i];
    y = new[job.n];
    for (int n = 0; n < job.n; n++) y[n] = 0;
    case (job.mode)
      int'(`BPD_MODE_REPEAT): begin
        for (int i = 0; i < job.e; i++) y[i%job.n] += s[i];
        for (int n = 0; n < job.n; n++) y[n] = saturate(y[n], `BPD_CH_MAX);
      end
      int'(`BPD_MODE_PUNCTURE): begin
        for (int n = job.n - job.e; n < job.n; n++) y[n] = s[n-(job.n-job.e)];
      end
      default: begin
        for (int n = 0; n < job.n; n++) y[n] = n < job.e ? s[n] : `BPD_CH_MAX;
      end
    endcase
    job.channel = new[job.n];
    block = job.n / 32;
    for (int n = 0; n < job.n; n++) begin
      job.channel[PATTERN[(32*n)/job.n]*block+n%block] = y[n];
    end
  endfunction

  function automatic Job make_job(int al_code, int a, pattern_e pattern);
    Job job;
    job = new();
    job.al_code = al_code;
    job.al = 1 << al_code;
    job.a = a;
    job.k = a + `BPD_CRC_W;
    job.e = `BPD_E_PER_CCE * job.al;
    job.n = job.al == 1 ? 128 : job.al == 2 ? 256 : 512;
    if (job.e >= job.n) job.mode = int'(`BPD_MODE_REPEAT);
    else if (16 * job.k <= 7 * job.e) job.mode = int'(`BPD_MODE_PUNCTURE);
    else job.mode = int'(`BPD_MODE_SHORTEN);
    job.cce = job.al * prng.range(0, NCCE_MAX / job.al - 1);
    job.buffer = prng.chance(50);
    job.cinit = prng.chance(10) ? 31'd0 : 31'(prng.word());
    job.pattern = pattern;
    job.soft_bits = new[job.e];
    for (int i = 0; i < job.e; i++) begin
      case (pattern)
        PATTERN_HIGH: job.soft_bits[i] = `BPD_LLR_IN_MAX;
        PATTERN_LOW: job.soft_bits[i] = -`BPD_LLR_IN_MAX;
        PATTERN_ALTERNATE: job.soft_bits[i] = prng.chance(50) ? `BPD_LLR_IN_MAX : -`BPD_LLR_IN_MAX;
        PATTERN_ZERO: job.soft_bits[i] = 0;
        default: job.soft_bits[i] = prng.range(-`BPD_LLR_IN_MAX, `BPD_LLR_IN_MAX);
      endcase
    end
    predict(job);
    return job;
  endfunction

  function automatic logic [`BPD_JD_W-1:0] descriptor(Job job);
    logic [`BPD_JD_W-1:0] jd;
    jd = {`BPD_JD_W{1'b0}};
    for (int i = 0; i < `BPD_JD_W; i++) jd[i] = 1'(prng.word());
    jd[`BPD_JD_BUF] = job.buffer;
    jd[`BPD_JD_CCE] = `BPD_NCCE_W'(job.cce);
    jd[`BPD_JD_AL] = `BPD_AL_W'(job.al_code);
    jd[`BPD_JD_A] = `BPD_A_W'(job.a);
    jd[`BPD_JD_K] = `BPD_K_W'(job.k);
    jd[`BPD_JD_E] = `BPD_E_W'(job.e);
    jd[`BPD_JD_NCODE] = job.n == 128 ? `BPD_NCODE_128 : job.n == 256 ? `BPD_NCODE_256 :
        `BPD_NCODE_512;
    jd[`BPD_JD_MODE] = `BPD_MODE_W'(job.mode);
    jd[`BPD_JD_CINIT] = job.cinit;
    return jd;
  endfunction

  // Candidate beats into the buffer, the rest of each beat random
  function automatic void store(Job job);
    int beat;
    for (int i = 0; i < job.e; i++) begin
      beat = 9 * job.cce + i / LLRS;
      memory[job.buffer][beat][IN_W*(i%LLRS)+:IN_W] = IN_W'(job.soft_bits[i]);
    end
  endfunction

  // Channel word checks
  Job current;
  bit running = 1'b0;
  bit seen_word[64];
  int writes = 0;
  int start_cycle;
  int max_cycles[5] = '{0, 0, 0, 0, 0};
  int jobs_per_mode[3] = '{0, 0, 0};
  int jobs_per_al[5] = '{0, 0, 0, 0, 0};

  always @(posedge clk) begin
    logic signed [CH_W-1:0] value;
    int expected;
    int taken;
    if (rst_n) begin
      if (cb_wr_en) begin
        if (!running) fail("channel write outside a job");
        if (int'(cb_wr_addr) >= current.n / LANES) begin
          fail($sformatf("channel word %0d beyond N = %0d", cb_wr_addr, current.n));
        end
        if (seen_word[cb_wr_addr]) fail($sformatf("channel word %0d written twice", cb_wr_addr));
        seen_word[cb_wr_addr] = 1'b1;
        for (int i = 0; i < LANES; i++) begin
          value = cb_wr_data[CH_W*i+:CH_W];
          expected = current.channel[LANES*cb_wr_addr+i];
          if (int'(value) != expected) begin
            fail($sformatf(
                 "AL %0d A %0d mode %0d cinit %h CCE %0d: LLR %0d is %0d, expected %0d",
                 current.al,
                 current.a,
                 current.mode,
                 current.cinit,
                 current.cce,
                 LANES * cb_wr_addr + i,
                 value,
                 expected
                 ));
          end
        end
        writes++;
      end
      if (rr_done) begin
        if (!running) fail("rr_done without a job");
        if (writes != current.n / LANES) fail($sformatf("rr_done after %0d words", writes));
        taken = cycle - start_cycle;
        if (taken > max_cycles[current.al_code]) max_cycles[current.al_code] = taken;
        jobs_per_mode[current.mode]++;
        jobs_per_al[current.al_code]++;
        running = 1'b0;
      end
      if (fe_start) begin
        if (running) fail("fe_start during a job");
        running = 1'b1;
        writes = 0;
        start_cycle = cycle;
        foreach (seen_word[w]) seen_word[w] = 1'b0;
      end
    end
  end

  // Drives one job from the current negedge and returns at the negedge after
  // its rr_done. The descriptor is held until then.
  task automatic run_job(Job job);
    store(job);
    current  = job;
    fe_start = 1'b1;
    fe_jd    = descriptor(job);
    @(negedge clk);
    fe_start = 1'b0;
    while (!rr_done) @(negedge clk);
    @(negedge clk);
    if (prng.chance(50)) begin
      repeat (prng.range(0, 3)) @(negedge clk);
    end
  endtask

  function automatic int random_size(int al_code);
    int k_max;
    k_max = `BPD_E_PER_CCE << al_code;
    if (k_max > `BPD_K_MAX) k_max = `BPD_K_MAX;
    return prng.range(`BPD_A_MIN, k_max - `BPD_CRC_W);
  endfunction

  // Test sequence
  initial begin
    pattern_e pattern;
    int       al_code;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    prng = new(longint'(seed));
    $display("tb_bpd_rrc: seed %0d", seed);
    for (int b = 0; b < BUFS; b++) begin
      for (int beat = 0; beat < DEPTH; beat++) begin
        memory[b][beat] = `BPD_BEAT_DATA_W'({prng.word(), prng.word(), prng.word()});
      end
    end

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Every AL and pattern, with the mode boundaries at AL 1 and 2
    for (int p = 0; p < 5; p++) begin
      pattern = pattern_e'(p);
      run_job(make_job(0, 23, pattern));
      run_job(make_job(0, 24, pattern));
      run_job(make_job(1, 70, pattern));
      run_job(make_job(1, 71, pattern));
      for (int code = 2; code <= 4; code++) run_job(make_job(code, random_size(code), pattern));
    end

    // Random jobs
    for (int j = 0; j < RANDOM_JOBS; j++) begin
      al_code = prng.range(0, 4);
      pattern = prng.chance(80) ? PATTERN_RANDOM : pattern_e'(prng.range(1, 4));
      run_job(make_job(al_code, random_size(al_code), pattern));
    end

    // Reset in the middle of a job, then a job at once
    fe_start = 1'b1;
    current  = make_job(4, 140, PATTERN_RANDOM);
    store(current);
    fe_jd = descriptor(current);
    @(negedge clk);
    fe_start = 1'b0;
    repeat (prng.range(20, 200)) @(negedge clk);
    rst_n   = 1'b0;
    running = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run_job(make_job(0, 40, PATTERN_RANDOM));
    run_job(make_job(4, 100, PATTERN_ALTERNATE));

    $display("tb_bpd_rrc: jobs per mode repeat %0d puncture %0d shorten %0d", jobs_per_mode[0],
             jobs_per_mode[1], jobs_per_mode[2]);
    $display(
        "tb_bpd_rrc: cycles from fe_start to rr_done, AL 1 %0d, AL 2 %0d, AL 4 %0d, AL 8 %0d, AL 16 %0d",
        max_cycles[0], max_cycles[1], max_cycles[2], max_cycles[3], max_cycles[4]);
    for (int code = 0; code < 5; code++) begin
      if (jobs_per_al[code] == 0) fail($sformatf("no job at AL code %0d", code));
    end
    if (max_cycles[4] > 320) fail($sformatf("AL 16 job takes %0d cycles", max_cycles[4]));
    $display("TEST PASSED");
    $finish;
  end

endmodule
