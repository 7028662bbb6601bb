// Testbench of bpb_ingest, with a side check of bpb_gold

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

// One planned job of the stimulus
class Job;
  string                                        kind;
  int                                           length;
  logic  [                    `BPB_TUSER_W-1:0] tuser            [$];
  logic  [`BPB_LLRS_PER_BEAT*`BPB_LLR_IN_W-1:0] data             [$];
  int                                           gap_percent;
  int                                           lead_gap;
  int                                           abort_beat;
  bit                                           abort_in_gap;
  int                                           other_abort_beat;
endclass

// A job as the stream model saw it
class SeenJob;
  logic [                     `BPB_SLOT_W-1:0] slot;
  logic [                      `BPB_CTX_W-1:0] ctx;
  logic [                    `BPB_TUSER_W-1:0] tuser   [$];
  logic [`BPB_LLRS_PER_BEAT*`BPB_LLR_IN_W-1:0] beats   [$];
  bit                                          aborted;
endclass

// A replay and its expected words
class Replay;
  logic [                     `BPB_SLOT_W-1:0] slot;
  int                                          nu;
  int                                          cell_id;
  logic [`BPB_LLRS_PER_BEAT*`BPB_LLR_IN_W-1:0] word_a  [`BPB_WORDS];
  logic [`BPB_LLRS_PER_BEAT*`BPB_LLR_IN_W-1:0] word_b  [`BPB_WORDS];
endclass

module tb_ingest;

  localparam int LLRS = `BPB_LLRS_PER_BEAT;
  localparam int LLR_W = `BPB_LLR_IN_W;
  localparam int BEAT_BITS = LLRS * LLR_W;
  localparam int NC = 1600;
  localparam int TIMEOUT_CYCLES = 400000;
  localparam int GOLD_TRIALS = 400;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = ~clk;

  // DUT ports
  logic                    s_axis_tvalid = 1'b0;
  logic                    s_axis_tready;
  logic [   BEAT_BITS-1:0] s_axis_tdata = '0;
  logic [`BPB_TUSER_W-1:0] s_axis_tuser = '0;
  logic                    s_axis_tlast = 1'b0;
  logic                    slot_free;
  logic [ `BPB_SLOT_W-1:0] alloc_slot;
  logic                    job_start;
  logic [  `BPB_CTX_W-1:0] job_start_ctx;
  logic [  `BPB_TAG_W-1:0] job_start_tag;
  logic [ `BPB_SLOT_W-1:0] job_start_slot;
  logic                    job_end;
  logic [ `BPB_SLOT_W-1:0] job_end_slot;
  logic                    job_end_malformed;
  logic                    abort_cmd = 1'b0;
  logic [  `BPB_CTX_W-1:0] abort_ctx = '0;
  logic                    replay_start = 1'b0;
  logic [ `BPB_SLOT_W-1:0] replay_slot = '0;
  logic [   `BPB_NU_W-1:0] replay_nu = '0;
  logic [ `BPB_CELL_W-1:0] replay_cell = '0;
  logic                    replay_busy;
  logic                    rp_valid;
  logic [ `BPB_WORD_W-1:0] rp_word;
  logic [   BEAT_BITS-1:0] rp_data_a;
  logic [   BEAT_BITS-1:0] rp_data_b;
  logic                    rp_last;

  bpb_ingest u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tuser     (s_axis_tuser),
      .s_axis_tlast     (s_axis_tlast),
      .slot_free        (slot_free),
      .alloc_slot       (alloc_slot),
      .job_start        (job_start),
      .job_start_ctx    (job_start_ctx),
      .job_start_tag    (job_start_tag),
      .job_start_slot   (job_start_slot),
      .job_end          (job_end),
      .job_end_slot     (job_end_slot),
      .job_end_malformed(job_end_malformed),
      .abort_cmd        (abort_cmd),
      .abort_ctx        (abort_ctx),
      .replay_start     (replay_start),
      .replay_slot      (replay_slot),
      .replay_nu        (replay_nu),
      .replay_cell      (replay_cell),
      .replay_busy      (replay_busy),
      .rp_valid         (rp_valid),
      .rp_word          (rp_word),
      .rp_data_a        (rp_data_a),
      .rp_data_b        (rp_data_b),
      .rp_last          (rp_last)
  );

  // Gold generator on its own
  logic        gold_load = 1'b0;
  logic [30:0] gold_cinit = '0;
  logic [ 4:0] gold_sel = '0;
  logic        gold_step = 1'b0;
  logic [ 7:0] gold_bits;

  bpb_gold u_gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .load           (gold_load),
      .load_cinit     (gold_cinit),
      .load_offset_sel(gold_sel),
      .step           (gold_step),
      .bits           (gold_bits)
  );

  Prng prng;
  Prng gold_prng;
  int  seed;

  function automatic void fail(string message);
    $display("tb_ingest: cycle %0d: %s", cycle, message);
    $fatal(1, "tb_ingest: FAIL");
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > TIMEOUT_CYCLES) begin
      fail($sformatf("time-out after %0d cycles", TIMEOUT_CYCLES));
    end
  end

  // Reference Gold sequence, straight from TS 38.211 section 5.2.1
  function automatic void gold_chips(input logic [30:0] c_init, input int count, ref bit chips[]);
    bit x1[];
    bit x2[];
    int total;
    total = NC + count + 31;
    x1 = new[total];
    x2 = new[total];
    for (int n = 0; n < 31; n++) begin
      x1[n] = (n == 0);
      x2[n] = c_init[n];
    end
    for (int n = 0; n + 31 < total; n++) begin
      x1[n+31] = x1[n+3] ^ x1[n];
      x2[n+31] = x2[n+3] ^ x2[n+2] ^ x2[n+1] ^ x2[n];
    end
    chips = new[count];
    for (int n = 0; n < count; n++) begin
      chips[n] = x1[n+NC] ^ x2[n+NC];
    end
  endfunction

  function automatic int gold_offset(int sel);
    if (sel < 8) return sel * `BPB_E;
    if (sel < 16) return (sel - 8) * `BPB_E + 512;
    return 0;
  endfunction

  function automatic logic [BEAT_BITS-1:0] clamp_beat(logic [BEAT_BITS-1:0] beat);
    logic [BEAT_BITS-1:0] result;
    result = beat;
    for (int k = 0; k < LLRS; k++) begin
      if ($signed(beat[LLR_W*k+:LLR_W]) == -32) begin
        result[LLR_W*k+:LLR_W] = LLR_W'(-31);
      end
    end
    return result;
  endfunction

  function automatic string llrs_text(logic [BEAT_BITS-1:0] beat);
    string text;
    logic signed [LLR_W-1:0] value;
    text = "";
    for (int k = 0; k < LLRS; k++) begin
      value = beat[LLR_W*k+:LLR_W];
      text  = {text, $sformatf(" %0d", value)};
    end
    return text;
  endfunction

  // Slot allocation as the register block does it
  bit                     slot_owned           [`BPB_NUM_SLOTS];
  int                     release_at           [`BPB_NUM_SLOTS];
  bit                     alloc_pending = 1'b0;
  logic [`BPB_SLOT_W-1:0] alloc_pending_slot;
  int                     full_cycles = 0;

  always_comb begin
    slot_free  = 1'b0;
    alloc_slot = '0;
    for (int s = `BPB_NUM_SLOTS - 1; s >= 0; s--) begin
      if (!slot_owned[s]) begin
        slot_free  = 1'b1;
        alloc_slot = `BPB_SLOT_W'(s);
      end
    end
  end

  initial begin
    for (int s = 0; s < `BPB_NUM_SLOTS; s++) begin
      slot_owned[s] = 1'b0;
      release_at[s] = -1;
    end
  end

  always @(negedge clk) begin
    if (alloc_pending) begin
      slot_owned[alloc_pending_slot] = 1'b1;
      alloc_pending = 1'b0;
    end
    for (int s = 0; s < `BPB_NUM_SLOTS; s++) begin
      if (release_at[s] >= 0 && cycle >= release_at[s]) begin
        slot_owned[s] = 1'b0;
        release_at[s] = -1;
      end
    end
  end

  function automatic void release_slot(logic [`BPB_SLOT_W-1:0] slot, int delay);
    release_at[slot] = cycle + delay;
  endfunction

  // Stream model and job event checks
  SeenJob current;
  bit     model_in_job = 1'b0;
  bit     beat_taken = 1'b0;
  SeenJob ready_jobs          [$];
  int     count_good = 0;
  int     count_malformed = 0;
  int     count_aborted = 0;
  int     count_lengths       [int];

  always @(posedge clk) begin
    bit expected_ready;
    bit fire;
    bit malformed;
    beat_taken = 1'b0;
    if (!rst_n) begin
      if (s_axis_tready !== 1'b0) fail("tready high in reset");
      if (job_start !== 1'b0 || job_end !== 1'b0) fail("job event in reset");
      model_in_job = 1'b0;
    end else begin
      expected_ready = model_in_job || slot_free;
      if (s_axis_tready !== expected_ready) begin
        fail($sformatf(
             "tready %b, expected %b (in job %b, slot free %b)",
             s_axis_tready,
             expected_ready,
             model_in_job,
             slot_free
             ));
      end
      fire = s_axis_tvalid && s_axis_tready;
      beat_taken = fire;
      if (!slot_free && !model_in_job) full_cycles++;

      if (job_start !== (fire && !model_in_job)) fail($sformatf("job_start %b", job_start));
      if (fire && !model_in_job) begin
        if (job_start_ctx !== s_axis_tuser[`BPB_TUSER_CTX_MSB:`BPB_TUSER_CTX_LSB] ||
            job_start_tag !== s_axis_tuser[`BPB_TUSER_TAG_MSB:`BPB_TUSER_TAG_LSB] ||
            job_start_slot !== alloc_slot) begin
          fail($sformatf(
               "job_start ctx %0d tag %0d slot %0d, expected %0d %0d %0d",
               job_start_ctx,
               job_start_tag,
               job_start_slot,
               s_axis_tuser[`BPB_TUSER_CTX_MSB:`BPB_TUSER_CTX_LSB],
               s_axis_tuser[`BPB_TUSER_TAG_MSB:`BPB_TUSER_TAG_LSB],
               alloc_slot
               ));
        end
        current = new();
        current.slot = alloc_slot;
        current.ctx = s_axis_tuser[`BPB_TUSER_CTX_MSB:`BPB_TUSER_CTX_LSB];
        current.aborted = 1'b0;
        alloc_pending = 1'b1;
        alloc_pending_slot = alloc_slot;
        model_in_job = 1'b1;
      end

      if (model_in_job && abort_cmd && abort_ctx == current.ctx) begin
        current.aborted = 1'b1;
      end

      if (fire) begin
        current.tuser.push_back(s_axis_tuser);
        current.beats.push_back(clamp_beat(s_axis_tdata));
      end

      if (job_end !== (fire && s_axis_tlast)) fail($sformatf("job_end %b", job_end));
      if (fire && s_axis_tlast) begin
        malformed = current.beats.size() != `BPB_BEATS;
        foreach (current.tuser[k]) begin
          if (current.tuser[k] != current.tuser[0]) malformed = 1'b1;
        end
        if (current.aborted) malformed = 1'b0;
        if (job_end_slot !== current.slot || job_end_malformed !== malformed) begin
          fail($sformatf(
               "job_end slot %0d malformed %b, expected %0d %b (%0d beats, aborted %b)",
               job_end_slot,
               job_end_malformed,
               current.slot,
               malformed,
               current.beats.size(),
               current.aborted
               ));
        end
        if (count_lengths.exists(current.beats.size())) begin
          count_lengths[current.beats.size()]++;
        end else begin
          count_lengths[current.beats.size()] = 1;
        end
        if (current.aborted) begin
          count_aborted++;
          release_slot(current.slot, prng.range(0, 40));
        end else if (malformed) begin
          count_malformed++;
          release_slot(current.slot, prng.range(0, 40));
        end else begin
          count_good++;
          ready_jobs.push_back(current);
        end
        model_in_job = 1'b0;
      end
    end
  end

  // Stream driver
  Job jobs[$];
  bit stream_done = 1'b0;

  function automatic logic [BEAT_BITS-1:0] random_beat();
    logic [BEAT_BITS-1:0] beat;
    for (int k = 0; k < LLRS; k++) begin
      case (prng.range(
          0, 9
      ))
        0: beat[LLR_W*k+:LLR_W] = LLR_W'(-32);
        1: beat[LLR_W*k+:LLR_W] = LLR_W'(31);
        2: beat[LLR_W*k+:LLR_W] = LLR_W'(-31);
        default: beat[LLR_W*k+:LLR_W] = LLR_W'(prng.range(-32, 31));
      endcase
    end
    return beat;
  endfunction

  function automatic Job make_job(string kind);
    Job job;
    logic [`BPB_TUSER_W-1:0] tuser;
    int change_beat;
    job = new();
    job.kind = kind;
    job.length = `BPB_BEATS;
    job.gap_percent = prng.chance(50) ? 0 : prng.range(1, 40);
    job.lead_gap = prng.chance(60) ? 0 : prng.range(1, 30);
    job.abort_beat = -1;
    job.abort_in_gap = 1'b0;
    job.other_abort_beat = -1;
    change_beat = -1;
    case (kind)
      "len107": job.length = 107;
      "len109": job.length = 109;
      "short": job.length = prng.range(1, 106);
      "one": job.length = 1;
      "long": job.length = prng.range(110, 180);
      "tuser": change_beat = prng.range(1, 107);
      "tuser_last": change_beat = 107;
      "tuser_long": begin
        job.length  = prng.range(109, 130);
        change_beat = prng.range(108, job.length - 1);
      end
      "abort": begin
        job.length = prng.chance(50) ? `BPB_BEATS : prng.range(1, 140);
        job.abort_beat = prng.range(0, job.length - 1);
        job.abort_in_gap = prng.chance(50);
        job.gap_percent = prng.range(10, 50);
        if (prng.chance(30)) change_beat = prng.range(1, job.length);
      end
      "abort_first": job.abort_beat = 0;
      "abort_last": begin
        job.length = prng.chance(50) ? `BPB_BEATS : prng.range(1, 120);
        job.abort_beat = job.length - 1;
      end
      "abort_other": job.other_abort_beat = prng.range(0, job.length - 1);
      default: ;
    endcase
    tuser = `BPB_TUSER_W'(prng.word());
    for (int k = 0; k < job.length; k++) begin
      if (k == change_beat) begin
        if (prng.chance(50)) begin
          tuser[`BPB_TUSER_CTX_MSB:`BPB_TUSER_CTX_LSB] ^= `BPB_CTX_W'(prng.range(1, 7));
        end else begin
          tuser[`BPB_TUSER_TAG_MSB:`BPB_TUSER_TAG_LSB] ^= `BPB_TAG_W'(1 << prng.range(0, 8));
        end
      end
      job.tuser.push_back(tuser);
      job.data.push_back(random_beat());
    end
    return job;
  endfunction

  task automatic drive_stream();
    Job job;
    int beat;
    int lead;
    bit presenting;
    bit abort_sent;
    bit other_sent;
    logic [`BPB_CTX_W-1:0] ctx;
    job = null;
    beat = 0;
    lead = 0;
    presenting = 1'b0;
    forever begin
      @(negedge clk);
      abort_cmd = 1'b0;
      if (presenting && beat_taken) begin
        beat++;
        presenting = 1'b0;
      end
      if (job != null && beat == job.length) job = null;
      if (job == null) begin
        if (jobs.size() == 0) break;
        job = jobs.pop_front();
        ctx = job.tuser[0][`BPB_TUSER_CTX_MSB:`BPB_TUSER_CTX_LSB];
        beat = 0;
        lead = job.lead_gap;
        abort_sent = 1'b0;
        other_sent = 1'b0;
      end

      // Idle cycles before a job, with stray aborts
      if (lead > 0) begin
        lead--;
        s_axis_tvalid = 1'b0;
        abort_cmd = prng.chance(3);
        abort_ctx = `BPB_CTX_W'(prng.word());
        continue;
      end

      if (presenting || !prng.chance(job.gap_percent)) begin
        s_axis_tvalid = 1'b1;
        s_axis_tdata  = job.data[beat];
        s_axis_tuser  = job.tuser[beat];
        s_axis_tlast  = beat == job.length - 1;
        presenting    = 1'b1;
      end else begin
        s_axis_tvalid = 1'b0;
        s_axis_tdata  = BEAT_BITS'({prng.word(), prng.word()});
        s_axis_tlast  = prng.chance(50);
      end

      if (!abort_sent && beat == job.abort_beat && (presenting || job.abort_in_gap)) begin
        abort_cmd  = 1'b1;
        abort_ctx  = ctx;
        abort_sent = 1'b1;
      end else if (!other_sent && beat == job.other_abort_beat && presenting) begin
        abort_cmd  = 1'b1;
        abort_ctx  = ctx + `BPB_CTX_W'(prng.range(1, 7));
        other_sent = 1'b1;
      end
    end
    s_axis_tvalid = 1'b0;
    abort_cmd = 1'b0;
    stream_done = 1'b1;
  endtask

  // Replay driver and checker
  Replay expected_replay;
  bit    replay_open = 1'b0;
  bit    replay_done = 1'b0;
  int    replay_started_at;
  int    replay_words;
  int    replay_latency = -1;
  int    count_replays = 0;
  int    count_nu[8];

  function automatic Replay make_replay(SeenJob job, int nu, int cell_id);
    Replay replay;
    bit chips[];
    logic [LLR_W-1:0] value;
    replay = new();
    replay.slot = job.slot;
    replay.nu = nu;
    replay.cell_id = cell_id;
    gold_chips(31'(cell_id), (nu + 1) * `BPB_E, chips);
    for (int w = 0; w < `BPB_WORDS; w++) begin
      replay.word_a[w] = '0;
      replay.word_b[w] = '0;
      for (int k = 0; k < LLRS; k++) begin
        value = job.beats[w][LLR_W*k+:LLR_W];
        if (chips[nu*`BPB_E+8*w+k]) value = -value;
        replay.word_a[w][LLR_W*k+:LLR_W] = value;
        if (w < `BPB_BANK_B_BEATS) begin
          value = job.beats[w+`BPB_BANK_A_BEATS][LLR_W*k+:LLR_W];
          if (chips[nu*`BPB_E+512+8*w+k]) value = -value;
          replay.word_b[w][LLR_W*k+:LLR_W] = value;
        end
      end
    end
    return replay;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (replay_busy !== replay_open) begin
        fail($sformatf("replay_busy %b, expected %b", replay_busy, replay_open));
      end
      if (replay_start) begin
        replay_open = 1'b1;
        replay_started_at = cycle;
        replay_words = 0;
      end
      if (rp_valid) begin
        if (!replay_open) fail("rp_valid outside a replay");
        if (replay_words == 0) begin
          if (replay_latency < 0) replay_latency = cycle - replay_started_at;
          if (cycle - replay_started_at != replay_latency) begin
            fail($sformatf(
                 "replay began %0d cycles after replay_start, earlier %0d",
                 cycle - replay_started_at,
                 replay_latency
                 ));
          end
        end
        if (rp_word !== `BPB_WORD_W'(replay_words) || rp_last !== (replay_words == `BPB_WORDS - 1)) begin
          fail($sformatf("rp_word %0d rp_last %b, expected word %0d", rp_word, rp_last, replay_words
               ));
        end
        if (rp_data_a !== expected_replay.word_a[replay_words]) begin
          fail($sformatf(
               "slot %0d nu %0d cell_id %0d word %0d A:%s, expected%s",
               expected_replay.slot,
               expected_replay.nu,
               expected_replay.cell_id,
               replay_words,
               llrs_text(
                   rp_data_a
               ),
               llrs_text(
                   expected_replay.word_a[replay_words]
               )
               ));
        end
        if (replay_words < `BPB_BANK_B_BEATS &&
            rp_data_b !== expected_replay.word_b[replay_words]) begin
          fail($sformatf(
               "slot %0d nu %0d cell_id %0d word %0d B:%s, expected%s",
               expected_replay.slot,
               expected_replay.nu,
               expected_replay.cell_id,
               replay_words,
               llrs_text(
                   rp_data_b
               ),
               llrs_text(
                   expected_replay.word_b[replay_words]
               )
               ));
        end
        replay_words++;
        if (replay_words == `BPB_WORDS) begin
          replay_open = 1'b0;
          replay_done = 1'b1;
        end
      end else if (replay_open && replay_words != 0) begin
        fail($sformatf("replay stalled after %0d words", replay_words));
      end else if (replay_open && cycle - replay_started_at > 16) begin
        fail("replay did not begin");
      end
    end
  end

  task automatic drive_replays();
    SeenJob job;
    int pick;
    int repeats;
    int nu;
    int cell_id;
    while (!stream_done || ready_jobs.size() != 0) begin
      @(negedge clk);
      if (ready_jobs.size() == 0) continue;
      // Let slots pile up now and then, so the stream sees all four owned.
      if (prng.chance(90)) continue;
      if (prng.chance(10)) begin
        repeat (prng.range(100, 400)) @(negedge clk);
      end
      pick = prng.range(0, ready_jobs.size() - 1);
      job  = ready_jobs[pick];
      ready_jobs.delete(pick);
      repeats = prng.range(1, 3);
      for (int r = 0; r < repeats; r++) begin
        nu = count_replays < 8 ? count_replays : prng.range(0, 7);
        case (prng.range(
            0, 5
        ))
          0: cell_id = 0;
          1: cell_id = `BPB_CELL_MAX;
          default: cell_id = prng.range(0, `BPB_CELL_MAX);
        endcase
        expected_replay = make_replay(job, nu, cell_id);
        if (prng.chance(40)) begin
          repeat (prng.range(1, 12)) @(negedge clk);
        end
        replay_done  = 1'b0;
        replay_start = 1'b1;
        replay_slot  = job.slot;
        replay_nu    = `BPB_NU_W'(nu);
        replay_cell  = `BPB_CELL_W'(cell_id);
        @(negedge clk);
        replay_start = 1'b0;
        replay_slot  = `BPB_SLOT_W'(prng.word());
        replay_nu    = `BPB_NU_W'(prng.word());
        replay_cell  = `BPB_CELL_W'(prng.word());
        while (!replay_done) @(negedge clk);
        count_replays++;
        count_nu[nu]++;
      end
      release_slot(job.slot, prng.range(0, 3));
    end
  endtask

  // Gold generator check over all offsets
  int gold_position = -1;
  bit gold_expected[];
  bit gold_next_expected[];
  int gold_checked = 0;

  always @(posedge clk) begin
    logic [7:0] expected;
    if (rst_n && gold_position >= 0) begin
      for (int k = 0; k < 8; k++) expected[k] = gold_expected[gold_position+k];
      if (gold_bits !== expected) begin
        fail($sformatf(
             "gold c_init %h sel %0d position %0d bits %b, expected %b",
             gold_cinit,
             gold_sel,
             gold_position,
             gold_bits,
             expected
             ));
      end
      gold_checked++;
    end
    if (rst_n) begin
      if (gold_load) begin
        gold_position = gold_offset(int'(gold_sel));
        gold_expected = gold_next_expected;
      end else if (gold_step && gold_position >= 0) begin
        gold_position += 8;
      end
    end
  end

  task automatic drive_gold();
    int steps;
    for (int trial = 0; trial < GOLD_TRIALS; trial++) begin
      @(negedge clk);
      case (gold_prng.range(
          0, 5
      ))
        0: gold_cinit = '0;
        1: gold_cinit = '1;
        2: gold_cinit = 31'(gold_prng.range(0, `BPB_CELL_MAX));
        default: gold_cinit = 31'(gold_prng.word());
      endcase
      gold_sel = trial < 17 ? 5'(trial) : 5'(gold_prng.range(0, 16));
      gold_load = 1'b1;
      gold_step = gold_prng.chance(50);
      steps = gold_prng.range(1, 120);
      // Enough chips for every step of this trial, whatever the pattern.
      gold_chips(gold_cinit, gold_offset(int'(gold_sel)) + 8 * steps + 16, gold_next_expected);
      for (int k = 0; k < steps; k++) begin
        @(negedge clk);
        gold_load = 1'b0;
        gold_step = gold_prng.chance(70);
      end
      @(negedge clk);
      gold_load = 1'b0;
      gold_step = 1'b0;
      @(negedge clk);
    end
  endtask

  // Test sequence
  initial begin
    string kinds[$];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    prng = new(longint'(seed));
    gold_prng = new(longint'(seed) + 1000);
    $display("tb_ingest: seed %0d", seed);

    kinds = '{
        "len107",
        "len108",
        "len109",
        "short",
        "one",
        "long",
        "tuser",
        "tuser_last",
        "tuser_long",
        "abort",
        "abort_first",
        "abort_last",
        "abort_other"
    };
    foreach (kinds[k]) jobs.push_back(make_job(kinds[k]));
    for (int k = 0; k < 160; k++) begin
      case (prng.range(
          0, 9
      ))
        0, 1, 2, 3: jobs.push_back(make_job("len108"));
        4: jobs.push_back(make_job(prng.chance(50) ? "len107" : "len109"));
        5: jobs.push_back(make_job(prng.chance(50) ? "short" : "long"));
        6: jobs.push_back(make_job(prng.chance(50) ? "tuser" : "tuser_long"));
        7: jobs.push_back(make_job("abort"));
        8: jobs.push_back(make_job(prng.chance(50) ? "abort_first" : "abort_last"));
        default: jobs.push_back(make_job("abort_other"));
      endcase
    end

    // Reset, with a beat waiting and slots free, must hold tready low.
    s_axis_tvalid = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    fork
      drive_stream();
      drive_replays();
      drive_gold();
    join

    repeat (20) @(negedge clk);
    if (replay_open || model_in_job) fail("activity left at the end");
    for (int nu = 0; nu < 8; nu++) begin
      if (count_nu[nu] == 0) fail($sformatf("nu %0d was never replayed", nu));
    end
    if (!count_lengths.exists(
            107
        ) || !count_lengths.exists(
            108
        ) || !count_lengths.exists(
            109
        )) begin
      fail("jobs of 107, 108 and 109 beats were not all seen");
    end
    if (count_aborted == 0 || count_malformed == 0 || full_cycles == 0) begin
      fail("no aborted job, no malformed job or no cycle with every slot owned");
    end
    $display("tb_ingest: %0d good, %0d malformed, %0d aborted jobs, %0d replays", count_good,
             count_malformed, count_aborted, count_replays);
    $display("tb_ingest: %0d cycles with every slot owned, %0d gold checks", full_cycles,
             gold_checked);
    $display("tb_ingest: latency replay_start to first rp_valid %0d cycles", replay_latency);
    $display("TEST PASSED");
    $finish;
  end

endmodule
