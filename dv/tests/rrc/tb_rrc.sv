// Testbench of bpb_rrc

// Lint waivers: the monitors update the reference model with blocking
// assignments on purpose, testbench variables start from their declaration
// values, the classes share this file, and Verilator does not see class
// members used through handles.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */

`include "bpb_defs.vh"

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

// One load and what it must produce
class Load;
  int ctx;
  int tag;
  int gen;
  bit half;
  bit store_wr;
  bit [`BPB_NUM_SLOTS-2:0] comb_use;
  bit mask[`BPB_NUM_SLOTS-1][`BPB_N];
  int soft_bits[`BPB_E];
  int codeword[`BPB_N];
  int channel[`BPB_N];
  int lead;
endclass

module tb_rrc;

  localparam int LLRS = `BPB_LLRS_PER_BEAT;
  localparam int IN_W = `BPB_LLR_IN_W;
  localparam int CH_W = `BPB_CH_W;
  localparam int N = `BPB_N;
  localparam int SLOTS = `BPB_NUM_SLOTS;
  localparam int COMB = SLOTS - 1;
  localparam int CTXS = `BPB_NUM_CTX;
  localparam int STATE_W = 1 + `BPB_TAG_W + `BPB_GEN_W;
  localparam int TAGS = 1 << `BPB_TAG_W;
  localparam int GENS = 1 << `BPB_GEN_W;
  localparam int TIMEOUT_CYCLES = 200000;
  localparam int LOADS = 500;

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
  logic                          load_start = 1'b0;
  logic                          load_half = 1'b0;
  logic [        `BPB_CTX_W-1:0] load_ctx = '0;
  logic [        `BPB_TAG_W-1:0] load_tag = '0;
  logic [        `BPB_GEN_W-1:0] load_gen = '0;
  logic                          load_store_wr = 1'b0;
  logic [              COMB-1:0] comb_use = '0;
  logic [            COMB*N-1:0] comb_mask_flat = '0;
  logic                          rp_valid = 1'b0;
  logic [       `BPB_WORD_W-1:0] rp_word = '0;
  logic [         LLRS*IN_W-1:0] rp_data_a = '0;
  logic [         LLRS*IN_W-1:0] rp_data_b = '0;
  logic                          rp_last = 1'b0;
  logic                          cb_wr_en;
  logic                          cb_wr_half;
  logic [       `BPB_WORD_W-1:0] cb_wr_addr;
  logic [         LLRS*CH_W-1:0] cb_wr_data;
  logic                          load_done;
  logic [CTXS*SLOTS*STATE_W-1:0] store_state_flat;
  logic [              CTXS-1:0] clear_req = '0;
  logic                          inval_req = 1'b0;
  logic [        `BPB_CTX_W-1:0] inval_ctx = '0;
  logic [             SLOTS-1:0] inval_slots = '0;

  bpb_rrc u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .load_start      (load_start),
      .load_half       (load_half),
      .load_ctx        (load_ctx),
      .load_tag        (load_tag),
      .load_gen        (load_gen),
      .load_store_wr   (load_store_wr),
      .comb_use        (comb_use),
      .comb_mask_flat  (comb_mask_flat),
      .rp_valid        (rp_valid),
      .rp_word         (rp_word),
      .rp_data_a       (rp_data_a),
      .rp_data_b       (rp_data_b),
      .rp_last         (rp_last),
      .cb_wr_en        (cb_wr_en),
      .cb_wr_half      (cb_wr_half),
      .cb_wr_addr      (cb_wr_addr),
      .cb_wr_data      (cb_wr_data),
      .load_done       (load_done),
      .store_state_flat(store_state_flat),
      .clear_req       (clear_req),
      .inval_req       (inval_req),
      .inval_ctx       (inval_ctx),
      .inval_slots     (inval_slots)
  );

  Prng prng;
  int  seed;

  function automatic void fail(string message);
    $display("tb_rrc: cycle %0d: %s", cycle, message);
    $fatal(1, "tb_rrc: FAIL");
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > TIMEOUT_CYCLES) begin
      fail($sformatf("time-out after %0d cycles", TIMEOUT_CYCLES));
    end
  end

  // Store model
  int store_value[CTXS] [SLOTS] [N];
  bit store_valid[CTXS] [SLOTS];
  int store_tag  [CTXS] [SLOTS];
  int store_gen  [CTXS] [SLOTS];

  // Per-context history for the stimulus
  int context_tag[CTXS];
  int context_gen[CTXS];

  function automatic int saturate(int value, int limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  // Reference of rate recovery, deinterleaving and combining, LLR by LLR
  function automatic void predict(Load load);
    int recovered;
    int stored;
    int sum;
    for (int n = 0; n < N; n++) begin
      recovered = n < `BPB_REP_LEN ? load.soft_bits[n] + load.soft_bits[n+N] : load.soft_bits[n];
      load.codeword[16*PATTERN[n/16]+n%16] = recovered;
    end
    for (int j = 0; j < N; j++) begin
      sum = load.codeword[j];
      for (int m = 1; m <= COMB; m++) begin
        if (load.comb_use[m-1]) begin
          stored = store_value[load.ctx][(load.tag-m+TAGS)%SLOTS][j];
          sum += load.mask[m-1][j] ? -stored : stored;
        end
      end
      load.channel[j] = saturate(sum, `BPB_CH_MAX);
    end
  endfunction

  int count_full_comb = 0;
  int count_sat_high = 0;
  int count_sat_low = 0;
  int count_store_wr = 0;

  function automatic Load make_load();
    Load load;
    int  depth;
    int  tag;
    int  mode;
    bit  eligible;
    load = new();
    load.ctx = prng.chance(70) ? prng.range(0, 2) : prng.range(0, CTXS - 1);
    if (prng.chance(5)) context_gen[load.ctx] = (context_gen[load.ctx] + 1) % GENS;
    if (prng.chance(85)) begin
      context_tag[load.ctx] = (context_tag[load.ctx] + 1) % TAGS;
    end else if (prng.chance(50)) begin
      context_tag[load.ctx] = (context_tag[load.ctx] + prng.range(2, 5)) % TAGS;
    end
    load.tag = context_tag[load.ctx];
    load.gen = context_gen[load.ctx];
    load.half = prng.chance(50);
    load.store_wr = prng.chance(80);
    load.lead = prng.chance(50) ? 1 : prng.range(1, 8);

    // Combine what a mask unit would pick: valid, tag t - m, same generation
    depth = prng.chance(70) ? SLOTS : prng.range(1, SLOTS);
    load.comb_use = '0;
    for (int m = 1; m < depth; m++) begin
      tag = (load.tag - m + TAGS) % TAGS;
      eligible = store_valid[load.ctx][tag%SLOTS] && store_tag[load.ctx][tag%SLOTS] == tag &&
          store_gen[load.ctx][tag%SLOTS] == load.gen;
      load.comb_use[m-1] = eligible && prng.chance(85);
    end
    if (load.comb_use == '1) count_full_comb++;

    mode = prng.range(0, 9);
    for (int m = 0; m < COMB; m++) begin
      for (int j = 0; j < N; j++) begin
        case (mode)
          0: load.mask[m][j] = 1'b0;
          1: load.mask[m][j] = 1'b1;
          default: load.mask[m][j] = 1'(prng.word() & 1);
        endcase
      end
    end

    // Full-scale soft bits in many loads, so the stored periods saturate too
    mode = prng.range(0, 5);
    for (int i = 0; i < `BPB_E; i++) begin
      case (mode)
        0: load.soft_bits[i] = `BPB_LLR_IN_MAX;
        1: load.soft_bits[i] = -`BPB_LLR_IN_MAX;
        2: load.soft_bits[i] = prng.chance(50) ? `BPB_LLR_IN_MAX : -`BPB_LLR_IN_MAX;
        default: load.soft_bits[i] = prng.range(-`BPB_LLR_IN_MAX, `BPB_LLR_IN_MAX);
      endcase
    end

    predict(load);
    for (int j = 0; j < N; j++) begin
      if (load.channel[j] == `BPB_CH_MAX) count_sat_high++;
      if (load.channel[j] == -`BPB_CH_MAX) count_sat_low++;
    end
    return load;
  endfunction

  // Load checks and the store model
  Load current;
  bit loading = 1'b0;
  bit killed = 1'b0;
  bit seen_addr[`BPB_WORDS];
  int writes = 0;
  int first_rp_cycle;
  int last_rp_cycle;
  int word_latency = -1;
  int done_latency = -1;
  int count_kills = 0;
  int count_loads = 0;

  task automatic compare_state();
    logic [STATE_W-1:0] state;
    for (int c = 0; c < CTXS; c++) begin
      for (int s = 0; s < SLOTS; s++) begin
        state = store_state_flat[STATE_W*(SLOTS*c+s)+:STATE_W];
        if (state[0] !== store_valid[c][s] || (store_valid[c][s] &&
            (int'(state[`BPB_TAG_W:1]) != store_tag[c][s] ||
             int'(state[STATE_W-1:`BPB_TAG_W+1]) != store_gen[c][s]))) begin
          fail($sformatf(
               "store state ctx %0d slot %0d valid %b tag %0d gen %0d, expected %b %0d %0d",
               c,
               s,
               state[0],
               state[`BPB_TAG_W:1],
               state[STATE_W-1:`BPB_TAG_W+1],
               store_valid[c][s],
               store_tag[c][s],
               store_gen[c][s]
               ));
        end
      end
    end
  endtask

  always @(posedge clk) begin
    int expected;
    logic signed [CH_W-1:0] value;
    if (rst_n) begin
      if (rp_valid && rp_word == '0) first_rp_cycle = cycle;
      if (rp_valid && rp_last) last_rp_cycle = cycle;

      if (cb_wr_en) begin
        if (!loading) fail("channel write outside a load");
        if (writes == 0) begin
          if (word_latency < 0) word_latency = cycle - first_rp_cycle;
          if (cycle - first_rp_cycle != word_latency) fail("channel write latency changed");
        end
        if (cb_wr_half !== current.half) fail($sformatf("cb_wr_half %b", cb_wr_half));
        if (seen_addr[cb_wr_addr]) fail($sformatf("channel word %0d written twice", cb_wr_addr));
        seen_addr[cb_wr_addr] = 1'b1;
        for (int i = 0; i < LLRS; i++) begin
          value = cb_wr_data[CH_W*i+:CH_W];
          expected = current.channel[LLRS*cb_wr_addr+i];
          if (int'(value) != expected) begin
            fail($sformatf(
                 "ctx %0d tag %0d use %b: LLR %0d is %0d, expected %0d (current %0d)",
                 current.ctx,
                 current.tag,
                 current.comb_use,
                 LLRS * cb_wr_addr + i,
                 value,
                 expected,
                 current.codeword[LLRS*cb_wr_addr+i]
                 ));
          end
        end
        writes++;
      end

      if (load_done) begin
        if (!loading || writes != `BPB_WORDS) fail($sformatf("load_done after %0d words", writes));
        if (done_latency < 0) done_latency = cycle - last_rp_cycle;
        if (cycle - last_rp_cycle != done_latency) fail("load_done latency changed");
        loading = 1'b0;
        count_loads++;
      end
      compare_state();

      // The slot written by a load turns valid after its last channel word,
      // unless something cleared it while the load ran.
      if (cb_wr_en && writes == `BPB_WORDS && current.store_wr) begin
        store_value[current.ctx][current.tag%SLOTS] = current.codeword;
        if (!killed) begin
          store_valid[current.ctx][current.tag%SLOTS] = 1'b1;
          store_tag[current.ctx][current.tag%SLOTS]   = current.tag;
          store_gen[current.ctx][current.tag%SLOTS]   = current.gen;
        end else begin
          count_kills++;
        end
      end

      // A clear or invalidation of the slot being written keeps it invalid.
      if (loading && current.store_wr &&
          (clear_req[current.ctx] ||
           (inval_req && int'(inval_ctx) == current.ctx && inval_slots[current.tag%SLOTS]))) begin
        killed = 1'b1;
      end
      if (load_start) begin
        if (loading) fail("load_start during a load");
        loading = 1'b1;
        writes  = 0;
        foreach (seen_addr[a]) seen_addr[a] = 1'b0;
        killed = load_store_wr && inval_req && inval_ctx == load_ctx &&
            inval_slots[int'(load_tag)%SLOTS];
        if (load_store_wr) store_valid[load_ctx][int'(load_tag)%SLOTS] = 1'b0;
      end
      for (int c = 0; c < CTXS; c++) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (clear_req[c] || (inval_req && int'(inval_ctx) == c && inval_slots[s])) begin
            store_valid[c][s] = 1'b0;
          end
        end
      end
    end
  end

  // Clears and invalidations, one cycle at a time
  function automatic void disturb(int percent, int ctx_bias, int slot_bias);
    clear_req   = '0;
    inval_req   = 1'b0;
    inval_slots = '0;
    inval_ctx   = `BPB_CTX_W'(prng.word());
    if (!prng.chance(percent)) return;
    if (prng.chance(30)) begin
      clear_req[ctx_bias>=0&&prng.chance(50)?ctx_bias : prng.range(0, CTXS-1)] = 1'b1;
    end else begin
      inval_req = 1'b1;
      inval_ctx =
          `BPB_CTX_W'(ctx_bias >= 0 && prng.chance(60) ? ctx_bias : prng.range(0, CTXS - 1));
      inval_slots = SLOTS'(prng.word());
      if (slot_bias >= 0 && prng.chance(60)) inval_slots[slot_bias] = 1'b1;
    end
  endfunction

  // Drives one load from the current negedge and returns at the negedge of
  // its load_done cycle.
  task automatic run_load(Load load);
    int disturb_percent;
    disturb_percent = prng.chance(20) ? 4 : 0;
    disturb(disturb_percent, load.ctx, load.tag % SLOTS);
    load_start = 1'b1;
    load_half = load.half;
    load_ctx = `BPB_CTX_W'(load.ctx);
    load_tag = `BPB_TAG_W'(load.tag);
    load_gen = `BPB_GEN_W'(load.gen);
    load_store_wr = load.store_wr;
    comb_use = load.comb_use;
    for (int m = 0; m < COMB; m++) begin
      for (int j = 0; j < N; j++) comb_mask_flat[N*m+j] = load.mask[m][j];
    end
    current = load;
    for (int k = 0; k < load.lead; k++) begin
      @(negedge clk);
      load_start = 1'b0;
      disturb(disturb_percent, load.ctx, load.tag % SLOTS);
    end

    // Replay words; bank B past word 43 carries junk that must be ignored
    for (int w = 0; w < `BPB_WORDS; w++) begin
      rp_valid = 1'b1;
      rp_word  = `BPB_WORD_W'(w);
      rp_last  = w == `BPB_WORDS - 1;
      for (int i = 0; i < LLRS; i++) begin
        rp_data_a[IN_W*i+:IN_W] = IN_W'(load.soft_bits[LLRS*w+i]);
        rp_data_b[IN_W*i+:IN_W] = w < `BPB_BANK_B_BEATS ? IN_W'(load.soft_bits[N+LLRS*w+i]) :
            IN_W'(prng.word());
      end
      @(negedge clk);
      disturb(disturb_percent, load.ctx, load.tag % SLOTS);
    end
    rp_valid  = 1'b0;
    rp_last   = 1'b0;
    rp_data_a = (LLRS * IN_W)'({prng.word(), prng.word()});
    rp_data_b = (LLRS * IN_W)'({prng.word(), prng.word()});

    while (!load_done) begin
      @(negedge clk);
      disturb(disturb_percent, load.ctx, load.tag % SLOTS);
    end
  endtask

  // Test sequence
  initial begin
    Load load;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    prng = new(longint'(seed));
    $display("tb_rrc: seed %0d", seed);
    for (int c = 0; c < CTXS; c++) begin
      context_tag[c] = c == 1 ? TAGS - 3 : prng.range(0, TAGS - 1);
      context_gen[c] = prng.range(0, GENS - 1);
      for (int s = 0; s < SLOTS; s++) begin
        store_valid[c][s] = 1'b0;
      end
    end

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Every other load starts in the cycle of the previous load_done.
    for (int k = 0; k < LOADS; k++) begin
      if (k > 0 && prng.chance(70)) begin
        repeat (prng.range(
            1, 4
        )) begin
          @(negedge clk);
          load_start = 1'b0;
          disturb(3, -1, -1);
        end
      end
      load = make_load();
      if (load.store_wr) count_store_wr++;
      run_load(load);
    end
    @(negedge clk);
    load_start = 1'b0;
    disturb(0, -1, -1);
    repeat (5) @(negedge clk);
    if (loading) fail("load left open");

    if (count_full_comb < 10 || count_sat_high == 0 || count_sat_low == 0 || count_kills == 0) begin
      fail($sformatf(
           "thin coverage: %0d loads with three periods, %0d/%0d saturated, %0d kills",
           count_full_comb,
           count_sat_high,
           count_sat_low,
           count_kills
           ));
    end
    $display("tb_rrc: %0d loads, %0d with a store write, %0d with three stored periods",
             count_loads, count_store_wr, count_full_comb);
    $display("tb_rrc: %0d LLRs saturated high, %0d low, %0d store writes cut by a clear",
             count_sat_high, count_sat_low, count_kills);
    $display("tb_rrc: latency rp word to cb_wr %0d cycles, last rp word to load_done %0d cycles",
             word_latency, done_latency);
    $display("TEST PASSED");
    $finish;
  end

endmodule
