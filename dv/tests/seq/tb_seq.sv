// Testbench of bpb_seq with behavioural neighbours and a record model

`timescale 1ns / 1ps

`include "bpb_defs.vh"

// Random numbers drawn alike in every simulator
class Prng;
  local longint unsigned state;

  // The seed is mixed first so that neighbouring seeds give unrelated streams.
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

  function bit one_in(int count);
    return range(1, count) == 1;
  endfunction
endclass

// One pass of a job as bpb_post will report it
class PassPlan;
  int                    nu;
  bit                    accept;
  int                    metric;
  logic [`BPB_RES_W-1:0] fields;
endclass

// One job: the plan, then what was seen of it
class Job;
  int                    id;
  int                    ctx;
  int                    tag;
  int                    gen;
  int                    cell_id;
  bit                    search;
  bit                    mark;
  bit                    malformed;
  bit                    store_wr;
  int                    num_hyp;
  PassPlan               passes       [$];
  logic [ `BPB_JD_W-1:0] desc;
  int                    length;
  int                    gap;
  bit                    hold;
  bit                    slow;

  int                    slot = -1;
  int                    start_time = -1;
  int                    end_time = -1;
  int                    job_req_time = -1;
  int                    decide_pass = -1;
  int                    decide_time = -1;
  int                    abort_id = -1;
  int                    abort_time = -1;
  bit                    abort_certain;
  bit                    expedite_ok;
  int                    record_time = -1;
  logic [`BPB_REC_W-1:0] record;
  bit                    record_abort_done;
  int                    next_pass_req;
  int                    last_load_pass = -1;

  // First cycle from which the job's ending is fixed, or a large number
  function int over_time();
    int t;
    t = 1 << 30;
    if (decide_time >= 0) t = decide_time;
    if (abort_time >= 0 && abort_time < t) t = abort_time;
    return t;
  endfunction

  // Last cycle in which a decoder start for the job may still be on its way.
  // bpb_seq registers the abort command, so an abort reaches its halves a
  // cycle after the write.
  function int decode_limit();
    int t;
    t = 1 << 30;
    if (decide_time >= 0) t = decide_time;
    if (abort_time >= 0 && abort_time + 1 < t) t = abort_time + 1;
    return t;
  endfunction

  function bit has_record();
    return record_time >= 0;
  endfunction
endclass

// One ABORT command and the jobs it may end
class AbortCmd;
  int id;
  int time_issued;
  int ctx;
  int step_end;
  bit aborted_seen;
  Job candidates[$];
endclass

module tb_seq;

  localparam int SLOTS = `BPB_NUM_SLOTS;
  localparam int CTXS = `BPB_NUM_CTX;
  localparam int NUM_JOBS = 320;
  localparam int TIMEOUT_CYCLES = 2_000_000;
  localparam int STALL_CYCLES = 40_000;
  localparam int ABORT_LIMIT = 64;
  localparam int ABORT_DONE_WAIT = 3;
  localparam int SLOW_STEP = 40;
  localparam int STAGE_CYCLES = 5000;

  localparam int H_FREE = 0;
  localparam int H_PREP = 1;
  localparam int H_READY = 2;
  localparam int H_LOADING = 3;
  localparam int H_FULL = 4;
  localparam int H_DECODING = 5;
  localparam int H_CHECKING = 6;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   now = 0;

  always #5 clk = ~clk;

  // DUT ports
  logic                                job_start = 1'b0;
  logic [              `BPB_CTX_W-1:0] job_start_ctx = '0;
  logic [              `BPB_TAG_W-1:0] job_start_tag = '0;
  logic [             `BPB_SLOT_W-1:0] job_start_slot = '0;
  logic                                job_end = 1'b0;
  logic [             `BPB_SLOT_W-1:0] job_end_slot = '0;
  logic                                job_end_malformed = 1'b0;
  logic [`BPB_NUM_SLOTS*`BPB_JD_W-1:0] slot_desc_flat = '0;
  logic                                slot_release;
  logic [             `BPB_SLOT_W-1:0] slot_release_idx;
  logic                                abort_cmd = 1'b0;
  logic [              `BPB_CTX_W-1:0] abort_ctx = '0;
  logic [            `BPB_NUM_CTX-1:0] store_clear = '0;
  logic [            `BPB_NUM_CTX-1:0] clear_req;
  logic                                inval_req;
  logic [              `BPB_CTX_W-1:0] inval_ctx;
  logic [          `BPB_NUM_SLOTS-1:0] inval_slots;
  logic                                job_req;
  logic [               `BPB_JD_W-1:0] job_desc;
  logic                                job_ack = 1'b0;
  logic [         `BPB_PASS_CNT_W-1:0] job_num_hyp = '0;
  logic                                pass_req;
  logic [              `BPB_HYP_W-1:0] pass_index;
  logic                                pass_half;
  logic                                pass_ready = 1'b0;
  logic [               `BPB_NU_W-1:0] pass_nu = '0;
  logic                                pass_store_wr = 1'b0;
  logic                                load_start;
  logic                                load_half;
  logic [              `BPB_CTX_W-1:0] load_ctx;
  logic [              `BPB_TAG_W-1:0] load_tag;
  logic [              `BPB_GEN_W-1:0] load_gen;
  logic                                load_store_wr;
  logic                                load_done = 1'b0;
  logic                                replay_start;
  logic [             `BPB_SLOT_W-1:0] replay_slot;
  logic [               `BPB_NU_W-1:0] replay_nu;
  logic [             `BPB_CELL_W-1:0] replay_cell;
  logic                                replay_busy = 1'b0;
  logic                                dec_start;
  logic                                dec_half;
  logic                                dec_abort;
  logic                                dec_busy = 1'b0;
  logic                                pass_end = 1'b0;
  logic                                res_valid = 1'b0;
  logic                                res_half = 1'b0;
  logic                                res_accept = 1'b0;
  logic [               `BPB_PM_W-1:0] res_metric = '0;
  logic [              `BPB_RES_W-1:0] res_fields = '0;
  logic                                m_axis_tvalid;
  logic                                m_axis_tready = 1'b0;
  logic [              `BPB_REC_W-1:0] m_axis_tdata;
  logic                                m_axis_tlast;
  logic                                rec_fire;
  logic [           `BPB_STATUS_W-1:0] rec_status;
  logic                                rec_abort_done;

  bpb_seq u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_start        (job_start),
      .job_start_ctx    (job_start_ctx),
      .job_start_tag    (job_start_tag),
      .job_start_slot   (job_start_slot),
      .job_end          (job_end),
      .job_end_slot     (job_end_slot),
      .job_end_malformed(job_end_malformed),
      .slot_desc_flat   (slot_desc_flat),
      .slot_release     (slot_release),
      .slot_release_idx (slot_release_idx),
      .abort_cmd        (abort_cmd),
      .abort_ctx        (abort_ctx),
      .store_clear      (store_clear),
      .clear_req        (clear_req),
      .inval_req        (inval_req),
      .inval_ctx        (inval_ctx),
      .inval_slots      (inval_slots),
      .job_req          (job_req),
      .job_desc         (job_desc),
      .job_ack          (job_ack),
      .job_num_hyp      (job_num_hyp),
      .pass_req         (pass_req),
      .pass_index       (pass_index),
      .pass_half        (pass_half),
      .pass_ready       (pass_ready),
      .pass_nu          (pass_nu),
      .pass_store_wr    (pass_store_wr),
      .load_start       (load_start),
      .load_half        (load_half),
      .load_ctx         (load_ctx),
      .load_tag         (load_tag),
      .load_gen         (load_gen),
      .load_store_wr    (load_store_wr),
      .load_done        (load_done),
      .replay_start     (replay_start),
      .replay_slot      (replay_slot),
      .replay_nu        (replay_nu),
      .replay_cell      (replay_cell),
      .replay_busy      (replay_busy),
      .dec_start        (dec_start),
      .dec_half         (dec_half),
      .dec_abort        (dec_abort),
      .dec_busy         (dec_busy),
      .pass_end         (pass_end),
      .res_valid        (res_valid),
      .res_half         (res_half),
      .res_accept       (res_accept),
      .res_metric       (res_metric),
      .res_fields       (res_fields),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tlast     (m_axis_tlast),
      .rec_fire         (rec_fire),
      .rec_status       (rec_status),
      .rec_abort_done   (rec_abort_done)
  );

  Prng prng;
  int  seed;
  bit  verbose;

  // Jobs in acceptance order, and the plan still to be streamed
  Job  jobs[$];
  Job  planned[$];
  Job  slot_job[SLOTS];
  logic [`BPB_JD_W-1:0] desc_shown[SLOTS];
  Job  stream_job;
  int  stream_idle_until = 0;
  int  next_tag[CTXS];
  int  ctx_gen[CTXS];
  int  job_count = 0;

  // Stand-in state
  Job  mask_job;
  int  mask_ack_at = -1;
  int  pass_ready_at = -1;
  int  req_half = 0;
  int  req_pass = 0;
  Job  load_job;
  int  load_pass = -1;
  int  load_half_seen = 0;
  bit  load_store_seen = 1'b0;
  int  load_started = -1;
  int  load_done_at = -1;
  bit  replay_seen = 0;
  int  replay_until = -1;
  int  last_load_done_time = -1;

  int  half_state[2];
  Job  half_job[2];
  int  half_pass[2];
  int  half_full_time[2];

  bit  scd_busy = 0;
  bit  scd_end_now = 0;
  int  scd_half = 0;
  int  scd_steps_left = 0;
  int  scd_step_end = 0;
  bit  scd_abort_pending = 0;
  int  scd_idle_from = 0;
  int  last_dec_job_id = -1;
  int  last_dec_pass = -1;

  typedef struct {
    int time_due;
    int half;
    Job job;
    int pass;
  } result_t;
  result_t results[$];
  int      last_result_time = -1;

  // Output side and checks
  int      tready_percent = 90;
  int      ready_cum[$];
  int      abort_period = 0;
  int      last_abort_time = -100;
  AbortCmd commands[$];
  int      seq_clear_time[CTXS];
  int      inval_due[CTXS][SLOTS];
  int      inval_allowed[CTXS][SLOTS];
  int      clear_due[CTXS];
  int      records_seen = 0;
  int      last_record_time = 0;
  int      status_count[8];
  int      abort_done_times[$];
  int      commands_without_records = 0;
  int      cover_finished = 0;
  int      max_abort_latency = 0;
  int      max_abort_ready_cycles = 0;
  int      commands_with_records = 0;
  int      gap_min = 1 << 30;
  int      gap_max = -1;
  int      gap_count = 0;
  int      res_gap_min = 1 << 30;
  int      res_gap_max = -1;
  int      claimed_after_result[2];
  int      half_freed_at[2];
  int      drops_seen = 0;
  int      cover_streaming = 0;
  int      cover_same_cycle = 0;
  int      cover_race = 0;
  int      cover_waiting = 0;
  int      cover_store_drop = 0;
  int      cover_ties = 0;
  int      dec_aborts_seen = 0;

  // Directed cases ahead of the random plan
  int      stage = 0;
  int      stage_start = 0;
  int      job_limit = NUM_JOBS;
  int      directed_count = 0;
  bit      tready_hold = 1'b0;
  int      idle_abort_id = -1;
  int      quick_abort_id = -1;
  int      late_abort_id = -1;
  int      late_abort_time = -1;
  bit      turn_race_reached = 1'b0;
  Job      waiting_long[2];
  Job      waiting_short[2];
  Job      turn_race[2];
  Job      repeat_jobs[4];
  Job      tie_job;

  // Failure report
  task automatic fail(string message);
    $display("tb_seq: cycle %0d seed %0d: %s", now, seed, message);
    $fatal(1, "tb_seq: FAIL");
  endtask

  function automatic string job_name(Job j);
    if (j == null) return "none";
    return $sformatf("job %0d (ctx %0d tag %0d slot %0d)", j.id, j.ctx, j.tag, j.slot);
  endfunction

  // Record model
  function automatic logic [`BPB_REC_W-1:0] base_record(Job j, logic [`BPB_STATUS_W-1:0] status);
    logic [`BPB_REC_W-1:0] r;
    r = '0;
    r[`BPB_REC_STATUS] = status;
    r[`BPB_REC_CTX] = j.ctx[`BPB_CTX_W-1:0];
    r[`BPB_REC_TAG] = j.tag[`BPB_TAG_W-1:0];
    r[`BPB_REC_GEN] = j.gen[`BPB_GEN_W-1:0];
    return r;
  endfunction

  bit tie_seen;

  function automatic logic [`BPB_REC_W-1:0] normal_record(Job j);
    logic [`BPB_REC_W-1:0] r;
    int best;
    int accepted;
    int run;
    best = -1;
    accepted = 0;
    if (j.malformed) return base_record(j, `BPB_ST_MALFORMED);
    if (!j.search) begin
      for (int i = 0; i < j.num_hyp; i++) begin
        if (j.passes[i].accept) begin
          best = i;
          break;
        end
      end
      run = (best >= 0) ? best + 1 : j.num_hyp;
      accepted = (best >= 0) ? 1 : 0;
    end else begin
      for (int i = 0; i < j.num_hyp; i++) begin
        if (j.passes[i].accept) begin
          accepted++;
          if (best >= 0 && j.passes[i].metric == j.passes[best].metric) tie_seen = 1'b1;
          if (best < 0 || j.passes[i].metric < j.passes[best].metric) best = i;
        end
      end
      run = j.num_hyp;
    end
    if (best >= 0) begin
      r = base_record(j, `BPB_ST_DECODED);
      r[`BPB_REC_NU] = j.passes[best].nu[`BPB_NU_W-1:0];
      r[`BPB_REC_HYP] = best[`BPB_HYP_W-1:0];
      r[`BPB_REC_PASSES_RUN] = run[`BPB_PASS_CNT_W-1:0];
      r[`BPB_REC_PASSES_ACC] = accepted[`BPB_PASS_CNT_W-1:0];
      r[`BPB_REC_METRIC] = j.passes[best].metric[`BPB_PM_W-1:0];
      r[`BPB_REC_W-1:`BPB_RES_LSB] = j.passes[best].fields;
    end else if (j.num_hyp == 1) begin
      r = base_record(j, `BPB_ST_CRC_FAIL);
      r[`BPB_REC_PASSES_RUN] = 1;
    end else begin
      r = base_record(j, `BPB_ST_EXHAUSTED);
      r[`BPB_REC_PASSES_RUN] = run[`BPB_PASS_CNT_W-1:0];
    end
    return r;
  endfunction

  // The pass whose result fixes the job's ending
  function automatic int deciding_pass(Job j);
    if (!j.search) begin
      for (int i = 0; i < j.num_hyp; i++) begin
        if (j.passes[i].accept) return i;
      end
    end
    return j.num_hyp - 1;
  endfunction

  // Plan
  function automatic Job plan_job(int index);
    Job j;
    int accept_percent;
    int metric_span;
    int pick;
    j = new();
    j.id = index;
    if (prng.chance(35)) begin
      j.ctx = prng.range(0, 1);
    end else begin
      j.ctx = prng.range(0, CTXS - 1);
    end
    j.tag = next_tag[j.ctx];
    next_tag[j.ctx] = (next_tag[j.ctx] + (prng.chance(80) ? 1 : prng.range(2, 5))) % 512;
    if (prng.chance(5)) ctx_gen[j.ctx] = (ctx_gen[j.ctx] + 1) % 16;
    j.gen = ctx_gen[j.ctx];
    j.cell_id = prng.range(0, `BPB_CELL_MAX);
    j.search = prng.chance(40);
    j.mark = prng.chance(15);
    j.malformed = prng.chance(8);
    j.store_wr = prng.chance(60);
    pick = prng.range(0, 99);
    if (pick < 55) j.num_hyp = 1;
    else if (pick < 85) j.num_hyp = prng.range(2, 4);
    else if (pick < 95) j.num_hyp = prng.range(5, 13);
    else j.num_hyp = prng.range(14, `BPB_HYP_MAX);
    case (prng.range(0, 3))
      0: accept_percent = 0;
      1: accept_percent = 20;
      2: accept_percent = 50;
      default: accept_percent = 90;
    endcase
    metric_span = prng.chance(50) ? 3 : `BPB_PM_MAX;
    for (int i = 0; i < j.num_hyp; i++) begin
      PassPlan p;
      p = new();
      p.nu = prng.range(0, 7);
      p.accept = prng.chance(accept_percent);
      p.metric = prng.range(0, metric_span);
      p.fields = `BPB_RES_W'({prng.word(), prng.word(), prng.word()});
      j.passes.push_back(p);
    end
    j.decide_pass = deciding_pass(j);
    j.length = j.malformed ? (prng.chance(20) ? 0 : prng.range(0, 150)) : prng.range(20, 140);
    j.gap = prng.chance(40) ? 0 : prng.range(1, 40);
    describe(j);
    return j;
  endfunction

  // Random descriptor fields, distinct from every job still in flight
  function automatic void describe(Job j);
    bit unique_desc;
    unique_desc = 1'b0;
    while (!unique_desc) begin
      j.desc = '0;
      j.desc[`BPB_JD_CTX] = j.ctx[`BPB_CTX_W-1:0];
      j.desc[`BPB_JD_TAG] = j.tag[`BPB_TAG_W-1:0];
      j.desc[`BPB_JD_GEN] = j.gen[`BPB_GEN_W-1:0];
      j.desc[`BPB_JD_CELL] = j.cell_id[`BPB_CELL_W-1:0];
      j.desc[`BPB_JD_LMAX] = 2'(prng.range(0, 2));
      j.desc[`BPB_JD_NU_SET] = 8'(prng.word());
      j.desc[`BPB_JD_LSIZE] = 4'(prng.range(1, 8));
      j.desc[`BPB_JD_DEPTH] = 3'(prng.range(1, 4));
      j.desc[`BPB_JD_SEARCH] = j.search;
      j.desc[`BPB_JD_KMASK] = prng.word();
      j.desc[`BPB_JD_KVAL] = prng.word();
      j.desc[`BPB_JD_CLEAR] = j.mark;
      unique_desc = 1'b1;
      foreach (jobs[k]) begin
        if (!jobs[k].has_record() && jobs[k].desc == j.desc) unique_desc = 1'b0;
      end
    end
  endfunction

  // A one-pass job of a directed case
  function automatic Job directed_job(int ctx, bit malformed, int length, int gap, bit slow);
    Job j;
    PassPlan p;
    j = new();
    j.id = directed_count++;
    j.ctx = ctx;
    j.tag = next_tag[ctx];
    next_tag[ctx] = (next_tag[ctx] + 1) % 512;
    j.gen = ctx_gen[ctx];
    j.cell_id = prng.range(0, `BPB_CELL_MAX);
    j.malformed = malformed;
    j.num_hyp = 1;
    p = new();
    p.nu = prng.range(0, 7);
    p.accept = prng.chance(50);
    p.metric = prng.range(0, `BPB_PM_MAX);
    p.fields = `BPB_RES_W'({prng.word(), prng.word(), prng.word()});
    j.passes.push_back(p);
    j.decide_pass = 0;
    j.length = length;
    j.gap = gap;
    j.slow = slow;
    describe(j);
    return j;
  endfunction

  function automatic int free_slot();
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_job[s] == null) return s;
    end
    return -1;
  endfunction

  function automatic Job find_desc(logic [`BPB_JD_W-1:0] desc);
    foreach (jobs[k]) begin
      if (jobs[k].slot >= 0 && slot_job[jobs[k].slot] == jobs[k] && jobs[k].desc == desc) begin
        return jobs[k];
      end
    end
    return null;
  endfunction

  // Phase settings by progress through the plan
  task automatic set_phase();
    if (job_count < directed_count + 110) begin
      abort_period   = 0;
      tready_percent = 90;
    end else if (job_count < directed_count + 230) begin
      abort_period   = 300;
      tready_percent = 60;
    end else begin
      abort_period   = 200;
      tready_percent = 100;
    end
  endtask

  // Directed cases
  // Each stage waits for a state of the stand-ins, then writes its abort or
  // lets the next directed job stream. The random plan starts after the last.
  function automatic bit finished(Job j);
    return j.has_record() && slot_job[j.slot] != j;
  endfunction

  function automatic bit streamed(Job j, int margin);
    return j.start_time >= 0 && stream_job != j && j.end_time < now - margin;
  endfunction

  // The job's load is over, so the load side is free for the next turn.
  function automatic bit loaded(Job j, int margin);
    return load_job == j && load_started < 0 && now > last_load_done_time + margin;
  endfunction

  task automatic directed_abort(int ctx);
    abort_cmd = 1'b1;
    abort_ctx = `BPB_CTX_W'(ctx);
  endtask

  task automatic next_stage();
    stage++;
    stage_start = now;
  endtask

  task automatic directed_step();
    if (stage < 13 && now - stage_start > STAGE_CYCLES) fail($sformatf("directed stage %0d stuck", stage));
    case (stage)
      // A malformed job that has had its turn waits behind the decoding job of
      // its context, first a long one, then a short one.
      0, 2: begin
        Job first;
        Job second;
        first  = (stage == 0) ? waiting_long[0] : waiting_short[0];
        second = (stage == 0) ? waiting_long[1] : waiting_short[1];
        if (streamed(second, 3) && loaded(first, 3)) begin
          if (first.decide_time >= 0) fail($sformatf("directed stage %0d: %s decided too early", stage, job_name(first)));
          directed_abort(first.ctx);
          next_stage();
        end
      end
      1: begin
        if (finished(waiting_long[0]) && finished(waiting_long[1])) begin
          waiting_short[0].hold = 1'b0;
          next_stage();
        end
      end
      3: begin
        if (finished(waiting_short[0]) && finished(waiting_short[1])) begin
          turn_race[0].hold = 1'b0;
          next_stage();
        end
      end
      // The abort reaches the malformed job in the cycle of its turn.
      4: begin
        if (job_end && stream_job == turn_race[1]) begin
          turn_race_reached = loaded(turn_race[0], 0) && turn_race[0].decide_time < 0;
          directed_abort(turn_race[0].ctx);
          next_stage();
        end
      end
      // Abort of a context with no job
      5: begin
        if (finished(turn_race[0]) && finished(turn_race[1]) && !scd_busy && results.size() == 0) begin
          idle_abort_id = commands.size();
          directed_abort(6);
          next_stage();
        end
      end
      6: begin
        if (now >= stage_start + 8) begin
          repeat_jobs[0].hold = 1'b0;
          next_stage();
        end
      end
      // Four aborts of one context while the records wait. The second comes
      // while the first's ABORTED records are still being queued, and it and
      // the fourth find only ended jobs.
      7: begin
        if (stream_job == repeat_jobs[2] && now >= repeat_jobs[2].start_time + 10) begin
          if (repeat_jobs[0].decide_time >= 0) fail($sformatf("directed stage 7: %s decided too early", job_name(repeat_jobs[0])));
          directed_abort(repeat_jobs[0].ctx);
          tready_hold = 1'b1;
          next_stage();
        end
      end
      8: begin
        if (now == stage_start + 2) begin
          quick_abort_id = commands.size();
          directed_abort(repeat_jobs[0].ctx);
          repeat_jobs[3].hold = 1'b0;
          next_stage();
        end
      end
      9: begin
        if (stream_job == repeat_jobs[3] && now >= repeat_jobs[3].start_time + 10) begin
          directed_abort(repeat_jobs[3].ctx);
          next_stage();
        end
      end
      10: begin
        if (now >= stage_start + 6) begin
          late_abort_id = commands.size();
          late_abort_time = now;
          directed_abort(repeat_jobs[3].ctx);
          next_stage();
        end
      end
      11: begin
        if (now >= stage_start + 12) begin
          tready_hold = 1'b0;
          next_stage();
        end
      end
      12: begin
        bit all_finished;
        all_finished = 1'b1;
        foreach (repeat_jobs[i]) all_finished &= finished(repeat_jobs[i]);
        if (all_finished) begin
          foreach (planned[i]) begin
            if (planned[i].hold) begin
              planned[i].hold = 1'b0;
              break;
            end
          end
          next_stage();
        end
      end
      default: ;
    endcase
  endtask

  // Stimulus of one cycle
  bit start_now;
  bit race_now;
  bit load_race_now;
  Job started;
  result_t res_now;
  bit res_now_valid;

  task automatic drive();
    int slot;
    job_start   = 1'b0;
    job_end     = 1'b0;
    abort_cmd   = 1'b0;
    store_clear = '0;
    job_ack     = 1'b0;
    pass_ready  = 1'b0;
    load_done   = 1'b0;
    res_valid   = 1'b0;
    start_now   = 1'b0;
    started     = null;
    res_now_valid = 1'b0;
    set_phase();

    // Stream: job start, job end
    if (stream_job != null && stream_job.end_time == now) begin
      job_end           = 1'b1;
      job_end_slot      = stream_job.slot[`BPB_SLOT_W-1:0];
      job_end_malformed = stream_job.malformed;
    end
    if ((stream_job == null || stream_job.end_time == now) && planned.size() > 0 &&
        !planned[0].hold && now >= stream_idle_until && free_slot() >= 0 && job_count < job_limit) begin
      // A new first beat follows the previous tlast by at least one cycle.
      if (stream_job == null) begin
        slot = free_slot();
        started = planned.pop_front();
        started.slot = slot;
        started.start_time = now;
        started.end_time = now + started.length;
        job_start = 1'b1;
        job_start_ctx = started.ctx[`BPB_CTX_W-1:0];
        job_start_tag = started.tag[`BPB_TAG_W-1:0];
        job_start_slot = slot[`BPB_SLOT_W-1:0];
        if (started.length == 0) begin
          job_end = 1'b1;
          job_end_slot = slot[`BPB_SLOT_W-1:0];
          job_end_malformed = 1'b1;
        end
        start_now = 1'b1;
      end
    end

    // Store clear from the registers on an idle context
    if (prng.chance(1)) begin
      int c;
      bit idle;
      c = prng.range(0, CTXS - 1);
      idle = 1'b1;
      foreach (jobs[k]) begin
        if (jobs[k].ctx == c && (!jobs[k].has_record() || jobs[k].record_time >= now - 4)) idle = 1'b0;
      end
      if (start_now && started.ctx == c) idle = 1'b0;
      if (idle) store_clear[c] = 1'b1;
    end

    // Descriptors written at the first beat show from the next cycle.
    for (int s = 0; s < SLOTS; s++) begin
      slot_desc_flat[s*`BPB_JD_W+:`BPB_JD_W] = desc_shown[s];
    end

    // Mask
    if (mask_ack_at == now) begin
      job_ack = 1'b1;
      job_num_hyp = mask_job.num_hyp[`BPB_PASS_CNT_W-1:0];
    end
    if (pass_ready_at == now) begin
      pass_ready = 1'b1;
      pass_nu = mask_job.passes[req_pass].nu[`BPB_NU_W-1:0];
      pass_store_wr = mask_job.store_wr;
    end

    // Replay and load
    replay_busy = (now <= replay_until);
    if (load_done_at == now) load_done = 1'b1;

    // Decoder
    dec_busy = scd_busy;
    pass_end = scd_end_now;

    // Results in order
    if (results.size() > 0 && results[0].time_due <= now) begin
      res_now = results.pop_front();
      res_now_valid = 1'b1;
      res_valid = 1'b1;
      res_half = res_now.half[0];
      res_accept = res_now.job.passes[res_now.pass].accept;
      res_metric = res_now.job.passes[res_now.pass].metric[`BPB_PM_W-1:0];
      res_fields = res_now.job.passes[res_now.pass].fields;
    end

    // Abort, sometimes on the context of a first beat or a deciding result in the same cycle
    race_now = res_now_valid && res_now.pass == res_now.job.decide_pass && !res_now.job.has_record() &&
        res_now.job.abort_id < 0 && prng.one_in(6);
    load_race_now = load_done && !race_now && load_job.abort_id < 0 && prng.one_in(8);
    if (abort_period > 0 && now >= last_abort_time + 2 &&
        (prng.one_in(abort_period) || (start_now && prng.one_in(12)) || race_now || load_race_now)) begin
      int live_ctx[$];
      foreach (jobs[k]) begin
        if (!jobs[k].has_record()) live_ctx.push_back(jobs[k].ctx);
      end
      if (race_now) begin
        abort_ctx = res_now.job.ctx[`BPB_CTX_W-1:0];
      end else if (load_race_now) begin
        abort_ctx = load_job.ctx[`BPB_CTX_W-1:0];
      end else if (start_now && prng.chance(30)) begin
        abort_ctx = started.ctx[`BPB_CTX_W-1:0];
      end else if (live_ctx.size() > 0 && prng.chance(85)) begin
        int pick;
        pick = live_ctx[prng.range(0, live_ctx.size() - 1)];
        abort_ctx = `BPB_CTX_W'(pick);
      end else begin
        abort_ctx = `BPB_CTX_W'(prng.range(0, CTXS - 1));
      end
      abort_cmd = 1'b1;
    end

    directed_step();

    m_axis_tready = prng.chance(tready_percent) && !tready_hold;
  endtask

  // Bookkeeping of an abort issued in this cycle
  task automatic book_abort();
    AbortCmd cmd;
    bit any_mark_certain;
    cmd = new();
    cmd.id = commands.size();
    cmd.time_issued = now;
    cmd.ctx = int'(abort_ctx);
    cmd.step_end = (scd_busy && !scd_end_now) ? scd_step_end : now;
    any_mark_certain = 1'b0;
    foreach (jobs[k]) begin
      Job j;
      j = jobs[k];
      if (j.ctx != int'(abort_ctx) || j.start_time > now) continue;
      if (!j.has_record()) j.expedite_ok = 1'b1;
      if (j.has_record() || j.abort_id >= 0) continue;
      // A job whose ending is already fixed keeps its record only when that
      // record is queued, which is not visible here.
      j.abort_id = cmd.id;
      j.abort_time = now;
      j.abort_certain = !((j.decide_time >= 0 && j.decide_time <= now) || (j.malformed && j.end_time < now));
      cmd.candidates.push_back(j);
      if (j.start_time == now) cover_same_cycle++;
      else if (j.end_time >= now) cover_streaming++;
      else if (j.job_req_time < 0) cover_waiting++;
      if (j.decide_time == now) cover_race++;
      if (j.abort_certain) begin
        if (inval_due[j.ctx][j.tag%4] < 0) inval_due[j.ctx][j.tag%4] = now + 8;
        if (j.mark) any_mark_certain = 1'b1;
      end
      inval_allowed[j.ctx][j.tag%4]++;
    end
    if (any_mark_certain && clear_due[abort_ctx] < 0) clear_due[abort_ctx] = now + 6;
    commands.push_back(cmd);
    last_abort_time = now;
  endtask

  // Check one record leaving
  task automatic take_record();
    logic [`BPB_REC_W-1:0] rec;
    logic [`BPB_REC_W-1:0] expect_normal;
    logic [`BPB_REC_W-1:0] expect_aborted;
    int ctx;
    int status;
    Job j;
    rec = m_axis_tdata;
    ctx = int'(rec[`BPB_REC_CTX]);
    status = int'(rec[`BPB_REC_STATUS]);
    j = null;
    foreach (jobs[k]) begin
      if (jobs[k].ctx == ctx && !jobs[k].has_record()) begin
        j = jobs[k];
        break;
      end
    end
    if (j == null) fail($sformatf("record %h with no job of context %0d waiting", rec, ctx));
    if (rec_status !== rec[`BPB_REC_STATUS]) fail("rec_status differs from the record");
    if (m_axis_tlast !== 1'b1) fail("tlast low on a record");
    tie_seen = 1'b0;
    expect_normal  = normal_record(j);
    if (tie_seen && rec === expect_normal) cover_ties++;
    expect_aborted = base_record(j, `BPB_ST_ABORTED);
    if (j.abort_id >= 0 && j.abort_certain) begin
      if (rec !== expect_aborted) begin
        fail($sformatf("%s: record %h, expected ABORTED %h", job_name(j), rec, expect_aborted));
      end
    end else if (j.abort_id >= 0) begin
      if (rec !== expect_aborted && rec !== expect_normal) begin
        fail($sformatf("%s: record %h, expected %h or ABORTED %h", job_name(j), rec, expect_normal,
                       expect_aborted));
      end
    end else if (rec !== expect_normal) begin
      fail($sformatf("%s: record %h, expected %h", job_name(j), rec, expect_normal));
    end

    // Once a command has sent an ABORTED record, the rest of its jobs are
    // not queued yet, so they end ABORTED too.
    if (j.abort_id >= 0) begin
      if (commands[j.abort_id].aborted_seen && rec !== expect_aborted) begin
        fail($sformatf("%s: record %h after an ABORTED record of its command, expected ABORTED %h",
                       job_name(j), rec, expect_aborted));
      end
      if (rec === expect_aborted) begin
        commands[j.abort_id].aborted_seen = 1'b1;
        if ((j.decide_time >= 0 && j.decide_time < j.abort_time) || (j.malformed && j.end_time < j.abort_time)) begin
          cover_finished++;
        end
      end
    end

    // Records of other contexts overtake only after an abort of this one.
    foreach (jobs[k]) begin
      if (jobs[k] == j) break;
      if (!jobs[k].has_record() && !j.expedite_ok) begin
        fail($sformatf("%s left ahead of older %s with no abort", job_name(j), job_name(jobs[k])));
      end
    end
    if (j.mark && j.malformed && status == int'(`BPB_ST_MALFORMED) && seq_clear_time[j.ctx] <= j.end_time) begin
      fail($sformatf("%s: marked malformed job left with no store clear at its turn", job_name(j)));
    end
    j.record = rec;
    j.record_time = now;
    j.record_abort_done = rec_abort_done;
    records_seen++;
    last_record_time = now;
    status_count[status]++;
  endtask

  // Check one cycle's outputs and advance the stand-ins
  task automatic observe();
    Job j;
    int h;
    result_t result;
    if (verbose) begin
      $display("%0d: start %0b/%0d end %0b/%0d abort %0b/%0d jreq %0b ack %0b preq %0b/%0d/%0d prdy %0b ld %0b/%0d rp %0b ldn %0b dec %0b/%0d dab %0b busy %0b pe %0b res %0b/%0d acc %0b rec %0b/%0b rel %0b/%0d clr %h inv %0b/%0d/%h",
               now, job_start, job_start_slot, job_end, job_end_slot, abort_cmd, abort_ctx, job_req, job_ack,
               pass_req, pass_index, pass_half, pass_ready, load_start, load_half, replay_start, load_done,
               dec_start, dec_half, dec_abort, dec_busy, pass_end, res_valid, res_half, res_accept,
               m_axis_tvalid, m_axis_tready, slot_release, slot_release_idx, clear_req, inval_req, inval_ctx,
               inval_slots);
    end
    ready_cum.push_back((ready_cum.size() > 0 ? ready_cum[$] : 0) + (m_axis_tready ? 1 : 0));

    // Jobs and aborts of this cycle
    if (start_now) begin
      jobs.push_back(started);
      slot_job[started.slot] = started;
      stream_job = (started.length == 0) ? null : started;
      if (started.length == 0) stream_idle_until = now + 1 + started.gap;
      job_count++;
    end else if (job_end && stream_job != null) begin
      stream_idle_until = now + 1 + stream_job.gap;
      stream_job = null;
    end
    if (res_now_valid) begin
      if (res_now.pass == res_now.job.decide_pass) res_now.job.decide_time = now;
    end
    if (abort_cmd) book_abort();

    // Record handshake
    if (rec_fire !== (m_axis_tvalid && m_axis_tready)) fail("rec_fire is not the m_axis handshake");
    if (m_axis_tvalid && m_axis_tready) take_record();
    if (rec_abort_done) abort_done_times.push_back(now);

    // Slot release
    if (slot_release) begin
      j = slot_job[slot_release_idx];
      if (j == null) fail($sformatf("release of free slot %0d", slot_release_idx));
      if (!j.has_record() || j.record_time >= now) fail($sformatf("%s released before its record", job_name(j)));
      if (j.end_time >= now || stream_job == j) fail($sformatf("%s released before its tlast", job_name(j)));
      if (load_job == j && load_done_at >= now) fail($sformatf("%s released during its load", job_name(j)));
      slot_job[slot_release_idx] = null;
    end

    // Store clears and invalidations
    if ((clear_req & store_clear) !== store_clear) fail("store_clear lost on clear_req");
    for (int c = 0; c < CTXS; c++) begin
      if (clear_req[c] && !store_clear[c]) begin
        bit allowed;
        allowed = 1'b0;
        foreach (jobs[k]) begin
          if (jobs[k].ctx == c && jobs[k].mark && jobs[k].start_time < now &&
              (!jobs[k].has_record() || jobs[k].record_time >= now - 4)) allowed = 1'b1;
        end
        if (!allowed) fail($sformatf("store clear of context %0d with no marked job", c));
        seq_clear_time[c] = now;
        clear_due[c] = -1;
      end
      if (clear_due[c] >= 0 && clear_due[c] < now) fail($sformatf("abort of a marked job of context %0d cleared no store", c));
    end
    if (inval_req) begin
      for (int b = 0; b < SLOTS; b++) begin
        if (inval_slots[b]) begin
          if (inval_allowed[inval_ctx][b] == 0) begin
            fail($sformatf("invalidation of context %0d slot %0d not called for", inval_ctx, b));
          end
          inval_due[inval_ctx][b] = -1;
          inval_allowed[inval_ctx][b]--;
        end
      end
    end
    for (int c = 0; c < CTXS; c++) begin
      for (int b = 0; b < SLOTS; b++) begin
        if (inval_due[c][b] >= 0 && inval_due[c][b] < now) begin
          fail($sformatf("store slot %0d of context %0d not invalidated", b, c));
        end
      end
    end

    // Mask: job requests
    if (job_ack) mask_ack_at = -1;
    if (job_req) begin
      j = find_desc(job_desc);
      if (j == null) fail("job_req with a descriptor of no owned slot");
      if (mask_ack_at >= 0 || pass_ready_at >= 0) fail("job_req while bpb_mask is busy");
      if (load_started >= 0) fail("job_req while a load is running");
      if (j.job_req_time >= 0) fail($sformatf("second job_req for %s", job_name(j)));
      if (j.malformed) fail($sformatf("job_req for malformed %s", job_name(j)));
      if (j.end_time >= now) fail($sformatf("job_req for %s before its tlast", job_name(j)));
      if (j.abort_time >= 0 && j.abort_time < now - 1) fail($sformatf("job_req for aborted %s", job_name(j)));
      foreach (jobs[k]) begin
        if (jobs[k] == j) break;
        if (jobs[k].job_req_time < 0 && !jobs[k].malformed &&
            !(jobs[k].abort_time >= 0 && jobs[k].abort_time < now)) begin
          fail($sformatf("job_req for %s ahead of %s", job_name(j), job_name(jobs[k])));
        end
      end
      if (j.mark && !(seq_clear_time[j.ctx] > j.end_time && seq_clear_time[j.ctx] > last_load_done_time &&
                      seq_clear_time[j.ctx] < now)) begin
        fail($sformatf("marked %s has no store clear before its first load", job_name(j)));
      end
      j.job_req_time = now;
      j.next_pass_req = 0;
      mask_job = j;
      mask_ack_at = now + prng.range(1, 20);
    end

    // Mask: pass requests
    if (pass_ready) pass_ready_at = -1;
    if (pass_req) begin
      h = int'(pass_half);
      if (mask_job == null || mask_ack_at >= 0) fail("pass_req before job_ack");
      if (pass_ready_at >= 0) fail("pass_req while one is pending");
      if (load_started >= 0) fail("pass_req during a load");
      if (job_desc !== mask_job.desc) fail("job_desc changed while the job runs");
      if (int'(pass_index) != mask_job.next_pass_req || int'(pass_index) >= mask_job.num_hyp) begin
        fail($sformatf("pass_req %0d for %s, expected %0d of %0d", pass_index, job_name(mask_job),
                       mask_job.next_pass_req, mask_job.num_hyp));
      end
      case (half_state[h])
        H_FREE: ;
        H_READY, H_FULL: begin
          if (half_job[h].over_time() >= now) begin
            fail($sformatf("half %0d rewritten while it holds live pass %0d of %s", h, half_pass[h],
                           job_name(half_job[h])));
          end
          drops_seen++;
        end
        default: fail($sformatf("pass_req on half %0d in state %0d", h, half_state[h]));
      endcase
      claimed_after_result[h] = (half_state[h] == H_FREE) ? half_freed_at[h] : -1;
      half_state[h] = H_PREP;
      half_job[h] = mask_job;
      half_pass[h] = int'(pass_index);
      req_half = h;
      req_pass = int'(pass_index);
      mask_job.next_pass_req++;
      pass_ready_at = now + prng.range(1, 12);
    end
    if (pass_ready) half_state[req_half] = H_READY;

    // Loads
    if (load_start) begin
      h = int'(load_half);
      if (load_done_at >= 0 || load_started >= 0) fail("load_start while a load runs");
      if (h != req_half || half_state[h] != H_READY) fail("load_start on a half without a ready descriptor");
      j = half_job[h];
      if (load_ctx != j.ctx[`BPB_CTX_W-1:0] || load_tag != j.tag[`BPB_TAG_W-1:0] ||
          load_gen != j.gen[`BPB_GEN_W-1:0]) begin
        fail($sformatf("load of %s with ctx %0d tag %0d gen %0d", job_name(j), load_ctx, load_tag, load_gen));
      end
      if (load_store_wr !== (half_pass[h] == 0 && j.store_wr)) fail("load_store_wr wrong");
      if (j == load_job && half_pass[h] != j.last_load_pass + 1) fail("loads out of pass order");
      if (j != load_job && half_pass[h] != 0) fail("first load of a job is not pass 0");
      j.last_load_pass = half_pass[h];
      load_job = j;
      load_pass = half_pass[h];
      load_half_seen = h;
      load_store_seen = load_store_wr;
      load_started = now;
      replay_seen = 1'b0;
      half_state[h] = H_LOADING;
    end
    if (replay_start) begin
      if (replay_busy) fail("replay_start while the replay is busy");
      if (load_started < 0 || replay_seen) fail("replay_start without its load_start");
      if (replay_slot != load_job.slot[`BPB_SLOT_W-1:0] ||
          replay_nu != load_job.passes[load_pass].nu[`BPB_NU_W-1:0] ||
          replay_cell != load_job.cell_id[`BPB_CELL_W-1:0]) begin
        fail($sformatf("replay of %s pass %0d with slot %0d nu %0d cell %0d", job_name(load_job), load_pass,
                       replay_slot, replay_nu, replay_cell));
      end
      replay_seen  = 1'b1;
      replay_until = now + `BPB_WORDS;
      load_done_at = now + `BPB_WORDS + prng.range(1, 4);
      // Some results land on the load_done cycle or the next one.
      if (results.size() > 0 && results[0].time_due > load_done_at + 1 && prng.chance(40)) begin
        results[0].time_due = load_done_at + prng.range(0, 1);
      end
    end
    if (load_done) begin
      h = load_half_seen;
      half_state[h] = H_FULL;
      half_full_time[h] = now;
      if (load_store_seen && load_job.over_time() <= now) begin
        cover_store_drop++;
        inval_allowed[load_job.ctx][load_job.tag%4]++;
        if (inval_due[load_job.ctx][load_job.tag%4] < 0) inval_due[load_job.ctx][load_job.tag%4] = now + 8;
      end
      load_done_at = -1;
      load_started = -1;
      last_load_done_time = now;
    end

    // Decoder
    if (dec_abort) begin
      if (!scd_busy) fail("dec_abort while the decoder has no pass to stop");
      if (half_job[scd_half].over_time() > now) fail("dec_abort of a pass whose job goes on");
      dec_aborts_seen++;
    end
    if (dec_start) begin
      int gap;
      h = int'(dec_half);
      if (dec_busy || scd_busy) fail("dec_start while the decoder is busy");
      if (dec_abort) fail("dec_start with dec_abort");
      if (half_state[h] != H_FULL) fail($sformatf("dec_start on half %0d in state %0d", h, half_state[h]));
      j = half_job[h];
      if (j.decode_limit() < now) fail($sformatf("dec_start of a dropped pass of %s", job_name(j)));
      if (j.id < last_dec_job_id || (j.id == last_dec_job_id && half_pass[h] <= last_dec_pass)) begin
        fail($sformatf("dec_start of %s pass %0d out of order", job_name(j), half_pass[h]));
      end
      for (int o = 0; o < 2; o++) begin
        if (o != h && half_state[o] == H_FULL && half_full_time[o] < half_full_time[h] &&
            half_job[o].decode_limit() >= now) fail("dec_start skips an older full pass");
      end
      gap = now - ((scd_idle_from > half_full_time[h] + 1) ? scd_idle_from : half_full_time[h] + 1);
      if (gap < gap_min) gap_min = gap;
      if (gap > gap_max) gap_max = gap;
      gap_count++;
      if (claimed_after_result[h] >= 0) begin
        if (now - claimed_after_result[h] < res_gap_min) res_gap_min = now - claimed_after_result[h];
        if (now - claimed_after_result[h] > res_gap_max) res_gap_max = now - claimed_after_result[h];
      end
      last_dec_job_id = j.id;
      last_dec_pass = half_pass[h];
      half_state[h] = H_DECODING;
      scd_half = h;
    end

    // Decoder model: steps end on their own schedule and an abort stops at the next one.
    if (scd_busy) begin
      if (scd_end_now) begin
        scd_end_now = 1'b0;
        scd_busy = 1'b0;
        scd_idle_from = now + 1;
        half_state[scd_half] = H_CHECKING;
        // bpb_list and bpb_post report in order, some passes much later than others.
        result.time_due = now + prng.range(1, prng.chance(30) ? 300 : 30);
        if (result.time_due <= last_result_time) result.time_due = last_result_time + 1;
        result.half = scd_half;
        result.job = half_job[scd_half];
        result.pass = half_pass[scd_half];
        results.push_back(result);
        last_result_time = result.time_due;
      end else if (now == scd_step_end) begin
        if (scd_abort_pending) begin
          scd_busy = 1'b0;
          scd_idle_from = now + 1;
          half_state[scd_half] = H_FREE;
        end else if (scd_steps_left == 1) begin
          scd_end_now = 1'b1;
        end else begin
          scd_steps_left--;
          if (half_job[scd_half].slow) scd_step_end = now + SLOW_STEP;
          else scd_step_end = now + prng.range(1, prng.chance(10) ? 120 : 25);
        end
      end
      if (dec_abort) scd_abort_pending = 1'b1;
    end else if (dec_start) begin
      scd_busy = 1'b1;
      scd_abort_pending = 1'b0;
      scd_steps_left = prng.range(1, 8);
      scd_step_end = now + prng.range(1, 25);
      if (half_job[scd_half].slow) begin
        scd_steps_left = 8;
        scd_step_end = now + SLOW_STEP;
      end
    end

    if (res_now_valid) begin
      h = res_now.half;
      if (half_state[h] != H_CHECKING || half_job[h] != res_now.job) fail("result model out of step");
      half_state[h] = H_FREE;
      half_freed_at[h] = now;
    end
  endtask

  // Every job has its one record and the block is idle
  function automatic bit all_done();
    if (job_count < job_limit || stream_job != null) return 1'b0;
    foreach (jobs[k]) begin
      if (!jobs[k].has_record()) return 1'b0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_job[s] != null) return 1'b0;
    end
    return results.size() == 0 && !scd_busy && load_done_at < 0;
  endfunction

  // rec_abort_done pulse in the cycles after the write of an abort that ended
  // no job, the first one that no other command owns if there is one, or -1
  function automatic int pulse_after(AbortCmd cmd, const ref bit owned[int]);
    int shared;
    shared = -1;
    foreach (abort_done_times[p]) begin
      if (abort_done_times[p] > cmd.time_issued && abort_done_times[p] <= cmd.time_issued + ABORT_DONE_WAIT) begin
        if (!owned.exists(abort_done_times[p])) return abort_done_times[p];
        if (shared < 0) shared = abort_done_times[p];
      end
    end
    return shared;
  endfunction

  // Last ABORTED record of a command, or null
  function automatic Job last_aborted(AbortCmd cmd);
    Job last;
    last = null;
    foreach (cmd.candidates[i]) begin
      if (cmd.candidates[i].record[`BPB_REC_STATUS] == `BPB_ST_ABORTED) last = cmd.candidates[i];
    end
    return last;
  endfunction

  // Abort deadlines and the abort-done pulses. A command that ended jobs owns
  // the pulse of its last ABORTED record, and one that ended none owns a pulse
  // just after its write. Two of them can share a cycle.
  task automatic check_commands();
    bit owned[int];
    foreach (commands[k]) begin
      AbortCmd cmd;
      Job last;
      int base;
      int ready_cycles;
      cmd = commands[k];
      last = last_aborted(cmd);
      if (last == null) continue;
      commands_with_records++;
      if (!last.record_abort_done) fail($sformatf("no rec_abort_done with the last ABORTED record (%s)", job_name(last)));
      owned[last.record_time] = 1'b1;
      base = (cmd.step_end > cmd.time_issued) ? cmd.step_end : cmd.time_issued;
      ready_cycles = (last.record_time > base) ? ready_cum[last.record_time] - ready_cum[base] : 0;
      if (ready_cycles > ABORT_LIMIT) begin
        fail($sformatf("abort of context %0d at cycle %0d: last ABORTED record after %0d ready cycles past the step end at %0d",
                       cmd.ctx, cmd.time_issued, ready_cycles, base));
      end
      if (ready_cycles > max_abort_ready_cycles) max_abort_ready_cycles = ready_cycles;
      if (last.record_time - cmd.time_issued > max_abort_latency) max_abort_latency = last.record_time - cmd.time_issued;
    end
    foreach (commands[k]) begin
      int pulse;
      if (last_aborted(commands[k]) != null) continue;
      pulse = pulse_after(commands[k], owned);
      if (pulse < 0) begin
        fail($sformatf("abort of context %0d at cycle %0d ended no job and raised no rec_abort_done",
                       commands[k].ctx, commands[k].time_issued));
      end
      owned[pulse] = 1'b1;
      commands_without_records++;
    end
    foreach (abort_done_times[p]) begin
      if (!owned.exists(abort_done_times[p])) begin
        fail($sformatf("rec_abort_done at cycle %0d belongs to no abort command", abort_done_times[p]));
      end
    end
  endtask

  // Outcome of the directed cases
  task automatic expect_aborted(Job j, bit last);
    if (j.record[`BPB_REC_STATUS] != `BPB_ST_ABORTED) begin
      fail($sformatf("directed: %s ended with status %0d, expected ABORTED", job_name(j), j.record[`BPB_REC_STATUS]));
    end
    if (j.record_abort_done != last) begin
      fail($sformatf("directed: %s rec_abort_done %0b with its record, expected %0b", job_name(j),
                     j.record_abort_done, last));
    end
  endtask

  task automatic check_directed();
    bit none[int];
    int pulse;
    for (int i = 0; i < 2; i++) begin
      expect_aborted(waiting_long[i], i == 1);
      expect_aborted(waiting_short[i], i == 1);
      expect_aborted(turn_race[i], i == 1);
    end
    foreach (repeat_jobs[i]) expect_aborted(repeat_jobs[i], i >= 2);
    if (!turn_race_reached) fail("directed: the first job's load was not over when the malformed job ended");
    if (repeat_jobs[0].record_time <= late_abort_time + ABORT_DONE_WAIT) begin
      fail("directed: the records had left before the last abort");
    end
    pulse = pulse_after(commands[idle_abort_id], none);
    if (pulse < 0) fail("directed: no rec_abort_done for the abort of an idle context");
    foreach (commands[k]) begin
      if ((k == quick_abort_id || k == late_abort_id) && commands[k].candidates.size() != 0) begin
        fail($sformatf("directed: abort command %0d found jobs that no earlier abort had ended", k));
      end
    end
    pulse = pulse_after(commands[quick_abort_id], none);
    if (pulse < 0) fail("directed: no rec_abort_done for the abort right after another");
    pulse = pulse_after(commands[late_abort_id], none);
    if (pulse < 0) fail("directed: no rec_abort_done for an abort that found only ended jobs");
  endtask

  initial begin : run
    PassPlan tie_pass;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    prng = new(longint'(seed));
    $display("tb_seq: seed %0d", seed);
    for (int c = 0; c < CTXS; c++) begin
      next_tag[c] = prng.range(0, 511);
      ctx_gen[c] = prng.range(0, 15);
      seq_clear_time[c] = -1;
      clear_due[c] = -1;
      for (int b = 0; b < SLOTS; b++) begin
        inval_due[c][b] = -1;
        inval_allowed[c][b] = 0;
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      slot_job[s] = null;
      desc_shown[s] = '0;
    end
    for (int h = 0; h < 2; h++) begin
      half_state[h] = H_FREE;
      half_full_time[h] = 0;
      claimed_after_result[h] = -1;
      half_freed_at[h] = -1;
    end
    ready_cum.push_back(0);

    // Directed jobs, all of context 3, then the random plan
    waiting_long[0]  = directed_job(3, 1'b0, 107, 0, 1'b1);
    waiting_long[1]  = directed_job(3, 1'b1, 111, 0, 1'b0);
    waiting_short[0] = directed_job(3, 1'b0, 107, 0, 1'b1);
    waiting_short[1] = directed_job(3, 1'b1, 74, 0, 1'b0);
    turn_race[0]     = directed_job(3, 1'b0, 107, 90, 1'b1);
    turn_race[1]     = directed_job(3, 1'b1, 75, 0, 1'b0);
    foreach (repeat_jobs[i]) repeat_jobs[i] = directed_job(3, 1'b0, 107, 0, i == 0);

    // Exhaustive search with two accepted passes of equal metric, so a tie
    // comes up on every seed
    tie_job = directed_job(5, 1'b0, 107, 0, 1'b0);
    tie_job.search = 1'b1;
    tie_job.passes[0].accept = 1'b1;
    tie_pass = new tie_job.passes[0];
    tie_pass.fields = ~tie_pass.fields;
    tie_job.passes.push_back(tie_pass);
    tie_job.num_hyp = 2;
    tie_job.decide_pass = deciding_pass(tie_job);
    describe(tie_job);
    waiting_short[0].hold = 1'b1;
    turn_race[0].hold = 1'b1;
    repeat_jobs[0].hold = 1'b1;
    repeat_jobs[3].hold = 1'b1;
    for (int i = 0; i < 2; i++) planned.push_back(waiting_long[i]);
    for (int i = 0; i < 2; i++) planned.push_back(waiting_short[i]);
    for (int i = 0; i < 2; i++) planned.push_back(turn_race[i]);
    foreach (repeat_jobs[i]) planned.push_back(repeat_jobs[i]);
    planned.push_back(tie_job);
    job_limit = directed_count + NUM_JOBS;
    for (int i = 0; i < NUM_JOBS; i++) begin
      planned.push_back(plan_job(directed_count + i));
      if (i == 0) planned[$].hold = 1'b1;
    end

    // Reset, during which the record stream is idle from the first cycle
    repeat (3) begin
      #1;
      if (m_axis_tvalid !== 1'b0) fail("m_axis_tvalid high in reset");
      @(negedge clk);
    end
    rst_n = 1'b1;

    while (!all_done()) begin
      @(negedge clk);
      now++;
      if (now > TIMEOUT_CYCLES) fail("time-out");
      if (now - last_record_time > STALL_CYCLES) fail("no record for too long");
      drive();
      #1;
      observe();
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_job[s] != null) desc_shown[s] = slot_job[s].desc;
      end
    end

    // Idle tail: nothing more may come out
    repeat (50) begin
      @(negedge clk);
      now++;
      drive();
      #1;
      observe();
      if (m_axis_tvalid || job_req || pass_req || dec_start) fail("activity after the last record");
    end
    check_commands();
    check_directed();
    for (int h = 0; h < 2; h++) begin
      if (half_state[h] != H_FREE && !(half_state[h] == H_FULL || half_state[h] == H_READY)) begin
        fail($sformatf("half %0d left in state %0d", h, half_state[h]));
      end
    end

    $display("tb_seq: %0d jobs, %0d records: DECODED %0d, CRC_FAIL %0d, EXHAUSTED %0d, ABORTED %0d, MALFORMED %0d",
             jobs.size(), records_seen, status_count[`BPB_ST_DECODED], status_count[`BPB_ST_CRC_FAIL],
             status_count[`BPB_ST_EXHAUSTED], status_count[`BPB_ST_ABORTED], status_count[`BPB_ST_MALFORMED]);
    $display("tb_seq: %0d abort commands, %0d with ABORTED records, %0d with none, last ABORTED record at most %0d cycles after the command, %0d ready cycles after the step end",
             commands.size(), commands_with_records, commands_without_records, max_abort_latency,
             max_abort_ready_cycles);
    $display("tb_seq: %0d decodes, decoder idle with a full half %0d to %0d cycles before dec_start",
             gap_count, gap_min, gap_max);
    $display("tb_seq: pass result to dec_start of a pass loaded into the freed half: %0d to %0d cycles",
             res_gap_min, res_gap_max);
    $display("tb_seq: %0d dropped descriptors, %0d dec_abort pulses, %0d cycles", drops_seen, dec_aborts_seen, now);
    $display("tb_seq: aborted jobs: %0d streaming, %0d started in the abort cycle, %0d waiting, %0d finished and waiting, %0d in a result race; %0d dropped store writes; %0d metric ties",
             cover_streaming, cover_same_cycle, cover_waiting, cover_finished, cover_race, cover_store_drop,
             cover_ties);
    if (cover_streaming == 0 || cover_same_cycle == 0 || cover_waiting == 0 || dec_aborts_seen == 0 ||
        cover_finished == 0 || commands_without_records == 0 ||
        cover_race == 0 || cover_store_drop == 0 ||
        drops_seen == 0 || cover_ties == 0 || status_count[`BPB_ST_MALFORMED] == 0 ||
        status_count[`BPB_ST_EXHAUSTED] == 0 || status_count[`BPB_ST_CRC_FAIL] == 0) begin
      fail("a case the test is meant to reach never came up");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
