// Testbench of bpd_ingest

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

// Beats of one occasion as the upstream offers them
class Occasion;
  logic [`BPD_BEAT_DATA_W-1:0] data[$];
  logic [`BPD_TUSER_W-1:0] tuser[$];
  int gap_percent;
  int abort_beat;
  int abort_gap_beat;
  int abort_ctx;
  int expected_reason;
  bit expect_aborted;
endclass

// An occasion that passed its tlast, as the sequencer sees it
class Finished;
  int buffer;
  int epoch;
  int end_cycle;
  bit readback;
  logic [`BPD_BEAT_DATA_W-1:0] beats[$];
endclass

module tb_bpd_ingest;

  localparam int LLRS = `BPD_LLRS_PER_BEAT;
  localparam int IN_W = `BPD_LLR_IN_W;
  localparam int CTXS = `BPD_NUM_CTX;
  localparam int SLOTS = `BPD_NUM_OCC;
  localparam int BUFS = `BPD_NUM_CCE_BUFS;
  localparam int NCCE_MAX = `BPD_NCCE_MAX;
  localparam int REASONS = 5;
  localparam int TIMEOUT_CYCLES = 3000000;
  localparam int RANDOM_OCCASIONS = 150;
  localparam int LONG_LATE_BEATS = 2700;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   epoch = 0;

  always #5 clk = ~clk;

  // DUT ports
  logic                        s_axis_tvalid = 1'b0;
  logic                        s_axis_tready;
  logic [`BPD_BEAT_DATA_W-1:0] s_axis_tdata = '0;
  logic [    `BPD_TUSER_W-1:0] s_axis_tuser = '0;
  logic                        s_axis_tlast = 1'b0;
  logic [            CTXS-1:0] act_enable = '0;
  logic [CTXS*`BPD_NCCE_W-1:0] act_ncce_flat = '0;
  logic                        occ_slot_avail;
  logic [      `BPD_OCC_W-1:0] occ_free_slot;
  logic                        occ_accept;
  logic [      `BPD_CTX_W-1:0] occ_accept_ctx;
  logic [  `BPD_SLOTNUM_W-1:0] occ_accept_slotnum;
  logic [      `BPD_TAG_W-1:0] occ_accept_tag;
  logic                        abort_valid = 1'b0;
  logic [      `BPD_CTX_W-1:0] abort_ctx = '0;
  logic                        occ_start;
  logic [      `BPD_OCC_W-1:0] occ_start_slot;
  logic                        occ_start_buf;
  logic                        occ_end;
  logic [      `BPD_OCC_W-1:0] occ_end_slot;
  logic [      `BPD_MAL_W-1:0] occ_end_reason;
  logic                        occ_end_aborted;
  logic [            BUFS-1:0] buf_release = '0;
  logic                        rd_en = 1'b0;
  logic                        rd_buf = 1'b0;
  logic [     `BPD_BEAT_W-1:0] rd_addr = '0;
  logic [`BPD_BEAT_DATA_W-1:0] rd_data;

  bpd_ingest u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_tvalid     (s_axis_tvalid),
      .s_axis_tready     (s_axis_tready),
      .s_axis_tdata      (s_axis_tdata),
      .s_axis_tuser      (s_axis_tuser),
      .s_axis_tlast      (s_axis_tlast),
      .act_enable        (act_enable),
      .act_ncce_flat     (act_ncce_flat),
      .occ_slot_avail    (occ_slot_avail),
      .occ_free_slot     (occ_free_slot),
      .occ_accept        (occ_accept),
      .occ_accept_ctx    (occ_accept_ctx),
      .occ_accept_slotnum(occ_accept_slotnum),
      .occ_accept_tag    (occ_accept_tag),
      .abort_valid       (abort_valid),
      .abort_ctx         (abort_ctx),
      .occ_start         (occ_start),
      .occ_start_slot    (occ_start_slot),
      .occ_start_buf     (occ_start_buf),
      .occ_end           (occ_end),
      .occ_end_slot      (occ_end_slot),
      .occ_end_reason    (occ_end_reason),
      .occ_end_aborted   (occ_end_aborted),
      .buf_release       (buf_release),
      .rd_en             (rd_en),
      .rd_buf            (rd_buf),
      .rd_addr           (rd_addr),
      .rd_data           (rd_data)
  );

  Prng prng;
  int  seed;

  function automatic void fail(string message);
    $display("tb_bpd_ingest: cycle %0d: %s", cycle, message);
    $display("TEST FAILED");
    $fatal(1, "tb_bpd_ingest: FAIL");
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > TIMEOUT_CYCLES) begin
      fail($sformatf("time-out after %0d cycles", TIMEOUT_CYCLES));
    end
  end

  // Occasion slots as the register unit hands them out
  logic [SLOTS-1:0] slot_owned;
  logic [SLOTS-1:0] slot_ended;
  bit               slots_blocked = 1'b0;
  bit               slots_held = 1'b0;

  assign occ_slot_avail = !slots_blocked && slot_owned != '1;

  always_comb begin
    occ_free_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!slot_owned[s]) occ_free_slot = `BPD_OCC_W'(s);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_owned <= '0;
      slot_ended <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_owned[s] && slot_ended[s] && !slots_held && prng.chance(20)) begin
          slot_owned[s] <= 1'b0;
          slot_ended[s] <= 1'b0;
        end
      end
      if (occ_end) slot_ended[occ_end_slot] <= 1'b1;
      if (occ_accept) slot_owned[occ_free_slot] <= 1'b1;
    end
  end

  // Reference model of the framing, from the soft-bit input rules
  bit                             m_in_occ;
  bit                             m_aborted;
  bit                             m_tuser_changed;
  bit                             m_enabled;
  int                             m_ncce;
  int                             m_slot;
  int                             m_buffer;
  logic    [    `BPD_TUSER_W-1:0] m_tuser;
  logic    [`BPD_BEAT_DATA_W-1:0] m_beats               [        $];
  bit                             m_owned               [     BUFS];
  bit                             end_due;
  int                             end_slot;
  int                             end_reason;
  bit                             end_aborted;
  Finished                        finished              [        $];
  int                             last_reason;
  bit                             last_aborted;
  int                             ended_occasions = 0;
  int                             reason_count          [REASONS+1];
  int                             aborted_count = 0;
  int                             buffer_count          [     BUFS];
  int                             beats_checked = 0;
  int                             clamps_checked = 0;
  int                             refused_cycles = 0;
  int                             first_fire_cycle = -1;

  // Read-back pipeline
  bit                             read_stage1;
  bit                             read_stage2;
  logic    [`BPD_BEAT_DATA_W-1:0] read_expect1;
  logic    [`BPD_BEAT_DATA_W-1:0] read_expect2;
  logic    [`BPD_BEAT_DATA_W-1:0] rd_expected;

  function automatic logic [`BPD_BEAT_DATA_W-1:0] clamp(logic [`BPD_BEAT_DATA_W-1:0] beat);
    logic [`BPD_BEAT_DATA_W-1:0] result;
    result = beat;
    for (int k = 0; k < LLRS; k++) begin
      if (beat[IN_W*k+:IN_W] == 6'b100000) result[IN_W*k+:IN_W] = 6'b100001;
    end
    return result;
  endfunction

  // The lowest code that holds
  function automatic int reason_of(bit enabled, logic [`BPD_TUSER_W-1:0] first_tuser,
                                   bit tuser_changed, int ncce, int tlast_beat);
    if (!enabled) return 1;
    if (int'(first_tuser[`BPD_TUSER_SLOTNUM]) > `BPD_SLOTNUM_MAX) return 2;
    if (tuser_changed) return 3;
    if (tlast_beat < 9 * ncce - 1) return 4;
    if (tlast_beat > 9 * ncce - 1) return 5;
    return 0;
  endfunction

  function automatic void model_reset();
    m_in_occ = 1'b0;
    m_aborted = 1'b0;
    end_due = 1'b0;
    read_stage1 = 1'b0;
    read_stage2 = 1'b0;
    for (int b = 0; b < BUFS; b++) m_owned[b] = 1'b0;
    finished.delete();
  endfunction

  always @(posedge clk) begin
    bit                         fire;
    bit                         first;
    bit                         expect_ready;
    int                         ctx;
    int                         lowest_free;
    int                         reason;
    logic    [`BPD_TUSER_W-1:0] tuser;
    Finished                    done;
    if (!rst_n) begin
      if (s_axis_tready !== 1'b0) fail("tready high in reset");
      model_reset();
    end else begin
      // End one cycle after the tlast beat
      if (occ_end !== end_due) fail($sformatf("occ_end %b, expected %b", occ_end, end_due));
      if (end_due) begin
        if (int'(occ_end_slot) != end_slot || int'(occ_end_reason) != end_reason ||
            occ_end_aborted !== end_aborted) begin
          fail($sformatf(
               "occ_end slot %0d reason %0d aborted %b, expected slot %0d reason %0d aborted %b",
               occ_end_slot,
               occ_end_reason,
               occ_end_aborted,
               end_slot,
               end_reason,
               end_aborted
               ));
        end
        last_reason  = end_reason;
        last_aborted = end_aborted;
        ended_occasions++;
        if (end_aborted) aborted_count++;
        else reason_count[end_reason]++;
      end
      end_due = 1'b0;

      // Read-back, two cycles after the read
      if (read_stage2) begin
        if (rd_data !== read_expect2) begin
          fail($sformatf("read-back %h, expected %h", rd_data, read_expect2));
        end
        beats_checked++;
      end
      read_stage2  = read_stage1;
      read_expect2 = read_expect1;
      read_stage1  = rd_en;
      read_expect1 = rd_expected;

      // Acceptance
      lowest_free  = !m_owned[0] ? 0 : !m_owned[1] ? 1 : -1;
      expect_ready = m_in_occ || (occ_slot_avail && lowest_free >= 0);
      if (s_axis_tready !== expect_ready) begin
        fail($sformatf("tready %b, expected %b", s_axis_tready, expect_ready));
      end
      fire  = s_axis_tvalid && s_axis_tready;
      first = fire && !m_in_occ;
      if (s_axis_tvalid && !s_axis_tready) refused_cycles++;
      if (occ_accept !== first || occ_start !== first) begin
        fail($sformatf("occ_accept %b occ_start %b, expected %b", occ_accept, occ_start, first));
      end
      tuser = s_axis_tuser;
      if (first) begin
        ctx = int'(tuser[`BPD_TUSER_CTX]);
        if (occ_start_slot !== occ_free_slot || int'(occ_start_buf) != lowest_free ||
            occ_accept_ctx !== tuser[`BPD_TUSER_CTX] ||
            occ_accept_slotnum !== tuser[`BPD_TUSER_SLOTNUM] ||
            occ_accept_tag !== tuser[`BPD_TUSER_TAG]) begin
          fail($sformatf(
               "first beat: slot %0d buf %0d ctx %0d slotnum %0d tag %0d",
               occ_start_slot,
               occ_start_buf,
               occ_accept_ctx,
               occ_accept_slotnum,
               occ_accept_tag
               ));
        end
        first_fire_cycle = cycle;
        m_in_occ = 1'b1;
        m_aborted = 1'b0;
        m_tuser_changed = 1'b0;
        m_tuser = tuser;
        m_enabled = act_enable[ctx];
        m_ncce = int'(act_ncce_flat[`BPD_NCCE_W*ctx+:`BPD_NCCE_W]);
        m_slot = int'(occ_free_slot);
        m_buffer = lowest_free;
        m_owned[lowest_free] = 1'b1;
        m_beats.delete();
        buffer_count[lowest_free]++;
      end

      // An abort counts from the first beat to the last, both included.
      if (m_in_occ && abort_valid && abort_ctx == m_tuser[`BPD_TUSER_CTX]) m_aborted = 1'b1;

      if (fire) begin
        if (!first && tuser !== m_tuser) m_tuser_changed = 1'b1;
        m_beats.push_back(clamp(s_axis_tdata));
        if (s_axis_tlast) begin
          reason = reason_of(m_enabled, m_tuser, m_tuser_changed, m_ncce, m_beats.size() - 1);
          end_due = 1'b1;
          end_slot = m_slot;
          end_aborted = m_aborted;
          end_reason = m_aborted ? 0 : reason;
          done = new();
          done.buffer = m_buffer;
          done.epoch = epoch;
          done.end_cycle = cycle + 1;
          done.readback = !m_aborted && reason == 0;
          done.beats = m_beats;
          finished.push_back(done);
          m_in_occ = 1'b0;
        end
      end

      for (int b = 0; b < BUFS; b++) begin
        if (buf_release[b]) begin
          if (!m_owned[b]) fail($sformatf("testbench released free buffer %0d", b));
          m_owned[b] = 1'b0;
        end
      end
    end
  end

  // Sequencer stand-in: reads a well-formed occasion back in a random beat
  // order, then releases its buffer.
  bit releases_held = 1'b0;

  initial begin
    Finished done;
    int      order[$];
    int      pick;
    int      swap;
    forever begin
      @(negedge clk);
      rd_en = 1'b0;
      buf_release = '0;
      if (!rst_n || finished.size() == 0 || releases_held) continue;
      done = finished[0];
      if (done.epoch != epoch) begin
        void'(finished.pop_front());
        continue;
      end
      if (cycle <= done.end_cycle) continue;
      void'(finished.pop_front());
      if (done.readback) begin
        order.delete();
        foreach (done.beats[k]) order.push_back(k);
        for (int k = order.size() - 1; k > 0; k--) begin
          pick = prng.range(0, k);
          swap = order[k];
          order[k] = order[pick];
          order[pick] = swap;
        end
        foreach (order[k]) begin
          if (!rst_n || done.epoch != epoch) break;
          rd_en = 1'b1;
          rd_buf = 1'(done.buffer);
          rd_addr = `BPD_BEAT_W'(order[k]);
          rd_expected = done.beats[order[k]];
          @(negedge clk);
          rd_en = 1'b0;
          if (prng.chance(10)) @(negedge clk);
        end
      end
      repeat (prng.range(0, 4)) @(negedge clk);
      if (rst_n && done.epoch == epoch) begin
        buf_release[done.buffer] = 1'b1;
      end
    end
  end

  // Stimulus
  // Random LLRs, one in ten the most negative code so that the clamp is seen
  function automatic logic [`BPD_BEAT_DATA_W-1:0] random_beat();
    logic [`BPD_BEAT_DATA_W-1:0] beat;
    for (int k = 0; k < LLRS; k++) begin
      beat[IN_W*k+:IN_W] = prng.chance(10) ? 6'b100000 : IN_W'(prng.word());
    end
    return beat;
  endfunction

  function automatic int context_ncce(int ctx);
    return int'(act_ncce_flat[`BPD_NCCE_W*ctx+:`BPD_NCCE_W]);
  endfunction

  function automatic void configure(int ctx, bit enable, int ncce);
    act_enable[ctx] = enable;
    act_ncce_flat[`BPD_NCCE_W*ctx+:`BPD_NCCE_W] = `BPD_NCCE_W'(ncce);
  endfunction

  function automatic int random_ncce();
    case (prng.range(
        0, 5
    ))
      0: return 1;
      1: return 16;
      2: return NCCE_MAX;
      3: return prng.range(1, 8);
      default: return prng.range(1, NCCE_MAX);
    endcase
  endfunction

  // Builds an occasion of context ctx that holds the reasons in mask (bit
  // k - 1 for code k) and nothing else. EARLY and LATE exclude each other.
  function automatic Occasion make_occasion(int ctx, int mask, int ncce);
    Occasion                    occasion;
    logic    [`BPD_TUSER_W-1:0] tuser;
    int                         last;
    int                         length;
    int                         changed;
    occasion = new();
    configure(ctx, !mask[0], ncce);
    last = 9 * ncce - 1;
    tuser[`BPD_TUSER_CTX] = `BPD_CTX_W'(ctx);
    tuser[`BPD_TUSER_TAG] = `BPD_TAG_W'(prng.word());
    tuser[`BPD_TUSER_SLOTNUM] = mask[1] ? `BPD_SLOTNUM_W'(prng.range(160, 255)) :
        `BPD_SLOTNUM_W'(prng.range(0, `BPD_SLOTNUM_MAX));
    if (mask[3]) length = prng.range(mask[2] ? 2 : 1, last);
    else if (mask[4]) length = last + 1 + prng.range(1, 30);
    else length = last + 1;
    if (mask[2] && length < 2) length = 2;
    changed = mask[2] ? prng.range(1, length - 1) : length;
    for (int b = 0; b < length; b++) begin
      occasion.data.push_back(random_beat());
      if (b == changed) begin
        tuser = tuser ^ (`BPD_TUSER_W'(1) << prng.range(3, `BPD_TUSER_W - 1));
      end
      occasion.tuser.push_back(tuser);
    end
    occasion.gap_percent = prng.chance(50) ? 0 : prng.range(5, 50);
    occasion.abort_beat = -1;
    occasion.abort_gap_beat = -1;
    occasion.abort_ctx = ctx;
    occasion.expected_reason = 0;
    for (int k = REASONS - 1; k >= 0; k--) begin
      if (mask[k]) occasion.expected_reason = k + 1;
    end
    occasion.expect_aborted = 1'b0;
    return occasion;
  endfunction

  // Offers the beats from the current negedge and returns at the negedge
  // after the last one was taken. An abort, when asked for, is raised in the
  // cycle its beat is taken.
  task automatic send(Occasion occasion);
    for (int b = 0; b < occasion.data.size(); b++) begin
      if (b == occasion.abort_gap_beat) begin
        s_axis_tvalid = 1'b0;
        abort_valid   = 1'b1;
        abort_ctx     = `BPD_CTX_W'(occasion.abort_ctx);
        @(negedge clk);
        abort_valid = 1'b0;
      end
      if (b > 0 && prng.chance(occasion.gap_percent)) begin
        s_axis_tvalid = 1'b0;
        s_axis_tdata  = random_beat();
        s_axis_tlast  = prng.chance(50);
        repeat (prng.range(1, 3)) @(negedge clk);
      end
      s_axis_tvalid = 1'b1;
      s_axis_tdata  = occasion.data[b];
      s_axis_tuser  = occasion.tuser[b];
      s_axis_tlast  = b == occasion.data.size() - 1;
      #1;
      while (!s_axis_tready) begin
        @(negedge clk);
        #1;
      end
      if (b == occasion.abort_beat) begin
        abort_valid = 1'b1;
        abort_ctx   = `BPD_CTX_W'(occasion.abort_ctx);
      end
      @(negedge clk);
      abort_valid = 1'b0;
      abort_ctx   = `BPD_CTX_W'(prng.word());
    end
    s_axis_tvalid = 1'b0;
    s_axis_tlast  = 1'b0;
  endtask

  task automatic expect_outcome(Occasion occasion, string label);
    @(negedge clk);
    if (last_reason != (occasion.expect_aborted ? 0 : occasion.expected_reason) ||
        last_aborted != occasion.expect_aborted) begin
      fail($sformatf(
           "%s: reason %0d aborted %b, intended %0d %b",
           label,
           last_reason,
           last_aborted,
           occasion.expected_reason,
           occasion.expect_aborted
           ));
    end
  endtask

  task automatic idle_until_free();
    while (finished.size() != 0 || m_owned[0] || m_owned[1]) @(negedge clk);
  endtask

  // Test sequence
  initial begin
    Occasion occasion;
    Occasion second;
    int      mask;
    int      ncce;
    int      ctx;
    int      count;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    prng = new(longint'(seed));
    $display("tb_bpd_ingest: seed %0d", seed);
    foreach (reason_count[r]) reason_count[r] = 0;
    foreach (buffer_count[b]) buffer_count[b] = 0;
    for (int c = 0; c < CTXS; c++) configure(c, 1'b1, random_ncce());

    // A beat waits in reset, and is taken in the first cycle after it.
    occasion = make_occasion(2, 0, 1);
    s_axis_tvalid = 1'b1;
    s_axis_tdata = occasion.data[0];
    s_axis_tuser = occasion.tuser[0];
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    count = cycle;
    send(occasion);
    expect_outcome(occasion, "first cycle after reset");
    if (first_fire_cycle != count) fail("beat at the end of reset was not taken at once");

    // Every reason alone and combined, N_CCE 1, 16 and 135
    for (mask = 0; mask < 32; mask++) begin
      if (mask[3] && mask[4]) continue;
      for (int n = 0; n < 3; n++) begin
        ncce = n == 0 ? 1 : n == 1 ? 16 : NCCE_MAX;
        occasion = make_occasion(prng.range(0, CTXS - 1), mask, ncce);
        send(occasion);
        expect_outcome(occasion, $sformatf("reasons %b N_CCE %0d", mask, ncce));
        if (prng.chance(50)) repeat (prng.range(0, 3)) @(negedge clk);
      end
    end

    // Aborts at the first, a middle and the last beat, between beats, and of
    // another context
    for (int place = 0; place < 5; place++) begin
      ctx = prng.range(0, CTXS - 1);
      occasion = make_occasion(ctx, prng.chance(50) ? 0 : 4, prng.chance(50) ? 16 : 2);
      occasion.expect_aborted = place != 4;
      case (place)
        0: occasion.abort_beat = 0;
        1: occasion.abort_beat = prng.range(1, occasion.data.size() - 2);
        2: occasion.abort_beat = occasion.data.size() - 1;
        3: occasion.abort_beat = -1;
        default: begin
          occasion.abort_beat = prng.range(0, occasion.data.size() - 1);
          occasion.abort_ctx  = (ctx + 1) % CTXS;
        end
      endcase
      if (place == 3) occasion.abort_gap_beat = prng.range(1, occasion.data.size() - 1);
      send(occasion);
      expect_outcome(occasion, $sformatf("abort case %0d", place));
    end

    // No slot free: the first beat waits while slots are withheld.
    idle_until_free();
    slots_blocked = 1'b1;
    occasion = make_occasion(5, 0, 16);
    fork
      send(occasion);
      begin
        repeat (prng.range(5, 20)) @(negedge clk);
        slots_blocked = 1'b0;
      end
    join
    expect_outcome(occasion, "slot withheld");

    // Both buffers taken: with releases held two occasions are accepted and a
    // third waits for a release.
    idle_until_free();
    releases_held = 1'b1;
    count = refused_cycles;
    for (int k = 0; k < 2; k++) begin
      occasion = make_occasion(k, 0, 1);
      send(occasion);
    end
    occasion = make_occasion(3, 0, 16);
    fork
      send(occasion);
      begin
        repeat (10) @(negedge clk);
        if (!(m_owned[0] && m_owned[1])) fail("both buffers should be owned");
        releases_held = 1'b0;
      end
    join
    expect_outcome(occasion, "both buffers");
    if (refused_cycles - count < 9) fail("third occasion was not held off");

    // A configuration change inside an occasion has no effect on it.
    occasion = make_occasion(6, 0, 16);
    fork
      send(occasion);
      begin
        repeat (20) @(negedge clk);
        configure(6, 1'b0, 3);
      end
    join
    expect_outcome(occasion, "configuration change mid-occasion");

    // Reset in the middle of an occasion, with the next beat offered in the
    // first cycle after it
    for (int trial = 0; trial < 3; trial++) begin
      occasion = make_occasion(prng.range(0, CTXS - 1), 0, 16);
      fork
        send(occasion);
        repeat (prng.range(3, 100)) @(negedge clk);
      join_any
      disable fork;
      rst_n = 1'b0;
      epoch++;
      abort_valid   = 1'b0;
      s_axis_tvalid = prng.chance(50);
      repeat (prng.range(1, 4)) @(negedge clk);
      second = make_occasion(prng.range(0, CTXS - 1), 0, random_ncce());
      s_axis_tvalid = 1'b1;
      s_axis_tdata = second.data[0];
      s_axis_tuser = second.tuser[0];
      s_axis_tlast = second.data.size() == 1;
      rst_n = 1'b1;
      count = cycle;
      send(second);
      expect_outcome(second, "after reset");
      if (first_fire_cycle != count) fail("beat after a reset was not taken at once");
    end

    // Random occasions, with configuration changes between them
    for (int k = 0; k < RANDOM_OCCASIONS; k++) begin
      ctx  = prng.range(0, CTXS - 1);
      mask = 0;
      if (prng.chance(25)) begin
        mask = prng.range(1, 31);
        if (mask[3] && mask[4]) mask[4] = 1'b0;
      end
      occasion = make_occasion(ctx, mask, prng.chance(80) ? context_ncce(ctx) : random_ncce());
      if (prng.chance(10)) begin
        occasion.abort_beat = prng.range(0, occasion.data.size() - 1);
        occasion.expect_aborted = 1'b1;
      end
      send(occasion);
      expect_outcome(occasion, $sformatf("random occasion %0d", k));
      if (prng.chance(30)) repeat (prng.range(1, 30)) @(negedge clk);
    end

    // A late occasion longer than twice the longest one still ends LATE, and
    // the next occasion is framed as usual.
    occasion = make_occasion(3, 16, NCCE_MAX);
    occasion.gap_percent = 0;
    while (occasion.data.size() < LONG_LATE_BEATS) begin
      occasion.data.push_back(random_beat());
      occasion.tuser.push_back(occasion.tuser[0]);
    end
    send(occasion);
    expect_outcome(occasion, $sformatf("late occasion of %0d beats", LONG_LATE_BEATS));
    occasion = make_occasion(3, 0, NCCE_MAX);
    send(occasion);
    expect_outcome(occasion, "occasion after a long late one");

    idle_until_free();
    repeat (10) @(negedge clk);
    $display("tb_bpd_ingest: %0d occasions, %0d aborted, reasons 0..5: %0d %0d %0d %0d %0d %0d",
             ended_occasions, aborted_count, reason_count[0], reason_count[1], reason_count[2],
             reason_count[3], reason_count[4], reason_count[5]);
    $display("tb_bpd_ingest: buffers %0d %0d, %0d beats read back, %0d cycles refused",
             buffer_count[0], buffer_count[1], beats_checked, refused_cycles);
    for (int r = 0; r <= REASONS; r++) begin
      if (reason_count[r] == 0) fail($sformatf("reason %0d never seen", r));
    end
    if (buffer_count[0] == 0 || buffer_count[1] == 0) fail("a buffer was never used");
    $display("TEST PASSED");
    $finish;
  end

endmodule
