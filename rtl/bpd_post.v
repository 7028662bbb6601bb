// Retire stage and records of the PDCCH decoder
// Results of both cores wait in a two-entry buffer per core, and the oldest
// listed occasion takes them in job order into a one-entry retire register.
// In the next stage we check the taken detection against the occasion's
// reported ones, build its record and pass it beat by beat into the record
// queue. An abort lists its occasions, their ABORTED records go ahead of
// anything the retire side has not yet taken, and their results are dropped
// wherever they wait.

`include "bpd_defs.vh"

module bpd_post (
    input  wire                                    clk,
    input  wire                                    rst_n,
    // core results, core c in entry c
    input  wire [              `BPD_NUM_CORES-1:0] res_valid,
    output wire [              `BPD_NUM_CORES-1:0] res_ready,
    input  wire [    `BPD_NUM_CORES*`BPD_JD_W-1:0] res_jd_flat,
    input  wire [   `BPD_NUM_CORES*`BPD_RES_W-1:0] res_data_flat,
    // occasions from bpd_seq
    input  wire                                    post_occ_push,
    input  wire [                  `BPD_OCC_W-1:0] post_occ_slot,
    input  wire                                    post_info_valid,
    input  wire [                  `BPD_OCC_W-1:0] post_info_slot,
    input  wire [              `BPD_JOB_CNT_W-1:0] post_info_jobs,
    input  wire [             `BPD_PAIR_CNT_W-1:0] post_info_skipped,
    input  wire [             `BPD_PAIR_CNT_W-1:0] post_info_merged,
    input  wire [                  `BPD_MAL_W-1:0] post_info_reason,
    input  wire [`BPD_NUM_OCC*`BPD_PAIR_CNT_W-1:0] live_skipped_flat,
    input  wire [`BPD_NUM_OCC*`BPD_PAIR_CNT_W-1:0] live_merged_flat,
    output wire                                    job_done,
    output wire [                  `BPD_OCC_W-1:0] job_done_slot,
    output wire                                    rec_sent,
    output wire [                  `BPD_OCC_W-1:0] rec_sent_slot,
    // snapshots, abort and events of bpd_regs
    input  wire [      `BPD_NUM_OCC*`BPD_OS_W-1:0] os_flat,
    input  wire                                    abort_valid,
    input  wire [                  `BPD_CTX_W-1:0] abort_ctx,
    output wire                                    ev_occ_rec,
    output wire [               `BPD_STATUS_W-1:0] ev_occ_status,
    output wire [                            43:0] ev_occ_counts,
    output wire                                    ev_det_rec,
    output wire                                    ev_abort_done,
    // records
    output wire                                    m_axis_tvalid,
    input  wire                                    m_axis_tready,
    output wire [               `BPD_BEAT_W64-1:0] m_axis_tdata,
    output wire                                    m_axis_tlast
);

  localparam SLOTS = `BPD_NUM_OCC;
  localparam CORES = `BPD_NUM_CORES;
  localparam OCC_W = `BPD_OCC_W;
  localparam CNT_W = `BPD_JOB_CNT_W;
  localparam PAIR_W = `BPD_PAIR_CNT_W;
  localparam DET_W = `BPD_DET_CNT_W;
  localparam PAY_W = `BPD_A_MAX;
  localparam BEAT_W = `BPD_BEAT_W64;
  localparam OS_W = `BPD_OS_W;

  // Result buffer entry: result with its payload masked to A bits,
  // descriptor bits 33:0 and the matched RNTI
  localparam JD_KEEP = 34;
  localparam ENT_W = `BPD_RES_W + JD_KEEP + `BPD_RNTI_W;
  localparam RB_DEPTH = 2;

  // Remembered detection: A, RNTI value and payload
  localparam KEY_W = `BPD_A_W + `BPD_RNTI_W + PAY_W;

  // Record queue side bits: occasion record, slot, status, last of an abort
  localparam SIDE_W = 1 + OCC_W + `BPD_STATUS_W + 1;
  localparam [2:0] DET_BEATS = `BPD_DET_BEATS;
  localparam [2:0] OCC_BEATS = `BPD_OCC_BEATS;

  // The detection record has reserved bits between its payload and its RNTI,
  // which the serializer does not store. The gap starts above the occasion
  // record too, so that record stays whole also for a smaller payload width.
  localparam PAY_END = `BPD_DET_PAYLOAD_LSB + PAY_W;
  localparam OCC_REC_W = `BPD_OCC_BEATS * `BPD_BEAT_W64;
  localparam GAP_LSB = (PAY_END > OCC_REC_W) ? PAY_END : OCC_REC_W;
  localparam GAP_W = `BPD_DET_W - `BPD_RNTI_W - GAP_LSB;
  localparam SER_W = `BPD_DET_W - GAP_W;

  integer s;
  integer k;
  integer c;

  // Result buffers
  reg [ENT_W-1:0] rb_entry_reg[0:CORES*RB_DEPTH-1];
  reg [CORES-1:0] rb_rd_reg;
  reg [CORES-1:0] rb_wr_reg;
  reg [1:0] rb_count_reg[0:CORES-1];

  // A result held at a full buffer that will be dropped, and one taken in to
  // be dropped
  reg [CORES-1:0] held_drop_reg;
  reg [CORES-1:0] spill_valid_reg;
  reg [OCC_W-1:0] spill_slot_reg[0:CORES-1];

  // Occasion list and counts
  reg [SLOTS-1:0] listed_reg;
  reg [SLOTS-1:0] info_reg;
  reg [SLOTS-1:0] aborted_reg;
  reg [SLOTS-1:0] abort_pend_reg;
  reg [SLOTS*SLOTS-1:0] older_reg;
  reg [CNT_W-1:0] jobs_reg[0:SLOTS-1];
  reg [PAIR_W-1:0] skipped_reg[0:SLOTS-1];
  reg [PAIR_W-1:0] merged_reg[0:SLOTS-1];
  reg [`BPD_MAL_W-1:0] reason_reg[0:SLOTS-1];
  reg [CNT_W-1:0] decoded_reg[0:SLOTS-1];
  reg [DET_W-1:0] detections_reg[0:SLOTS-1];
  reg [CNT_W-1:0] duplicates_reg[0:SLOTS-1];
  reg [CNT_W-1:0] overflow_reg[0:SLOTS-1];

  // Taken result
  reg retire_valid_reg;
  reg [OCC_W-1:0] retire_slot_reg;
  reg [ENT_W-1:0] retire_entry_reg;

  // Reported detections of the retiring occasion
  reg [KEY_W-1:0] memory_reg[0:`BPD_DET_MAX-1];

  // Record being passed into the queue
  reg [SER_W-1:0] ser_data_reg;
  reg [2:0] ser_left_reg;
  reg [SIDE_W-1:0] ser_side_reg;

  reg abort_q_reg;
  reg [`BPD_CTX_W-1:0] abort_ctx_q_reg;
  reg none_found_reg;
  reg job_done_reg;
  reg [OCC_W-1:0] job_done_slot_reg;

  // Result buffer heads and the entries behind them
  reg [CORES-1:0] head_valid;
  reg [ENT_W-1:0] head_entry[0:CORES-1];
  reg [CORES-1:0] head_drop;
  reg [CORES-1:0] head_match;
  reg [ENT_W-1:0] tail_entry[0:CORES-1];
  reg [CORES-1:0] tail_drop;
  reg [CORES-1:0] rb_full;

  // Occasion selection
  reg [SLOTS-1:0] slot_ctx_hit;
  reg [SLOTS-1:0] retire_set;
  reg [SLOTS-1:0] retire_head;
  reg [SLOTS-1:0] abort_head;
  reg [OCC_W-1:0] head_slot;
  reg [OCC_W-1:0] abort_slot;
  reg [SLOTS-1:0] slot_malformed;
  reg [SLOTS-1:0] slot_complete;
  reg [CORES*SLOTS-1:0] next_job_hit;
  reg [SLOTS-1:0] listed_now;
  reg [SLOTS-1:0] abort_match;
  reg [SLOTS-1:0] load_mask;
  reg [SLOTS-1:0] abort_others;

  wire queue_full;
  wire ser_free = (ser_left_reg == 3'd0);

  always @(*) begin
    for (c = 0; c < CORES; c = c + 1) begin
      head_valid[c] = (rb_count_reg[c] != 2'd0);
      head_entry[c] = rb_entry_reg[c*RB_DEPTH+rb_rd_reg[c]];
      rb_full[c] = (rb_count_reg[c] == RB_DEPTH);
      tail_entry[c] = rb_entry_reg[c*RB_DEPTH+!rb_rd_reg[c]];
    end
  end

  // Oldest listed occasion for retire, and oldest one an abort names
  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      slot_ctx_hit[s] = (os_flat[s*OS_W+:`BPD_CTX_W] == abort_ctx_q_reg);
    end
    retire_set = listed_reg & ~abort_pend_reg;
    for (s = 0; s < SLOTS; s = s + 1) begin
      retire_head[s] = retire_set[s];
      abort_head[s]  = abort_pend_reg[s];
      for (k = 0; k < SLOTS; k = k + 1) begin
        if (retire_set[k] && older_reg[k*SLOTS+s]) retire_head[s] = 1'b0;
        if (abort_pend_reg[k] && older_reg[k*SLOTS+s]) abort_head[s] = 1'b0;
      end
    end
    head_slot  = {OCC_W{1'b0}};
    abort_slot = {OCC_W{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (retire_head[s]) head_slot = s[OCC_W-1:0];
      if (abort_head[s]) abort_slot = s[OCC_W-1:0];
    end
  end

  // Per-slot state of the head, selected one-hot so that the age matrix and
  // the slot compares run side by side
  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      slot_malformed[s] = (reason_reg[s] != `BPD_MAL_NONE);
      slot_complete[s]  = (decoded_reg[s] == jobs_reg[s]);
      for (c = 0; c < CORES; c = c + 1) begin
        next_job_hit[c*SLOTS+s] = (head_entry[c][`BPD_RES_W+1:`BPD_RES_W] == s[OCC_W-1:0])
            && ({1'b0, head_entry[c][`BPD_RES_W+7:`BPD_RES_W+2]} == decoded_reg[s]);
      end
    end
  end

  // Take and occasion decisions
  // Occasion records, ABORTED ones too, wait for an empty retire register, so
  // that a taken job's detection record and counts go ahead of them.
  wire retire_busy = retire_valid_reg && !ser_free;
  wire abort_any = |abort_pend_reg;
  wire abort_load = ser_free && abort_any && !retire_valid_reg;
  wire head_info = |(retire_head & info_reg);
  wire head_bad = |(retire_head & info_reg & slot_malformed);
  wire head_done = |(retire_head & info_reg & ~slot_malformed & slot_complete);
  wire take_open = head_info && !head_bad && !head_done && !abort_any && !retire_busy;
  wire head_known = head_info && ser_free && !retire_valid_reg && !abort_any;
  wire head_malformed = head_known && head_bad;
  wire head_complete = head_known && head_done;

  always @(*) begin
    for (c = 0; c < CORES; c = c + 1) begin
      head_drop[c] = head_valid[c] && (head_entry[c][`BPD_RES_CANCELLED]
          || aborted_reg[head_entry[c][`BPD_RES_W+1:`BPD_RES_W]]);
      head_match[c] = head_valid[c] && !head_drop[c] && take_open
          && (|(retire_head & next_job_hit[c*SLOTS+:SLOTS]));
      tail_drop[c] = rb_full[c] && (tail_entry[c][`BPD_RES_CANCELLED]
          || aborted_reg[tail_entry[c][`BPD_RES_W+1:`BPD_RES_W]]);
    end
  end

  wire take = |head_match;
  wire take_core = !head_match[0];

  // One drop a cycle in which nothing is taken: a buffer head, else an entry
  // behind a head that waits, else a result taken in at a full buffer. Each
  // is reported with job_done.
  wire [CORES-1:0] head_pick = head_drop[0] ? 2'b01 : head_drop[1] ? 2'b10 : 2'b00;
  wire [CORES-1:0] tail_pick = (|head_drop) ? 2'b00 :
      tail_drop[0] ? 2'b01 : tail_drop[1] ? 2'b10 : 2'b00;
  wire [CORES-1:0] spill_pick = (|head_drop || |tail_drop) ? 2'b00 :
      spill_valid_reg[0] ? 2'b01 : spill_valid_reg[1] ? 2'b10 : 2'b00;
  wire drop_any = |head_drop || |tail_drop || |spill_valid_reg;
  wire [OCC_W-1:0] drop_slot = (|head_drop) ? head_entry[head_pick[1]][`BPD_RES_W+1:`BPD_RES_W] :
      (|tail_drop) ? tail_entry[tail_pick[1]][`BPD_RES_W+1:`BPD_RES_W] : spill_slot_reg[spill_pick[1]];
  wire [CORES-1:0] head_pop = take ? (2'b01 << take_core) : head_pick;
  wire [CORES-1:0] tail_pop = take ? {CORES{1'b0}} : tail_pick;
  wire [CORES-1:0] spill_pop = take ? {CORES{1'b0}} : spill_pick;

  // Retire of the taken result, while the serializer is free
  wire retire = retire_valid_reg && ser_free;
  wire [OCC_W-1:0] retire_slot = retire_slot_reg;
  wire [ENT_W-1:0] result = retire_entry_reg;

  // Fields of the retired result. The cancel flag, slot, job and buffer
  // were used on the buffer head already.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BPD_RES_W-1:0] res = result[`BPD_RES_W-1:0];
  wire [JD_KEEP-1:0] jd = result[`BPD_RES_W+:JD_KEEP];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`BPD_RNTI_W-1:0] res_rnti = result[ENT_W-1-:`BPD_RNTI_W];
  wire [`BPD_A_W-1:0] res_a = jd[`BPD_JD_A];
  wire [PAY_W-1:0] res_payload = res[`BPD_RES_PAYLOAD];
  wire [KEY_W-1:0] res_key = {res_a, res_rnti, res_payload};
  wire [DET_W-1:0] head_detections = detections_reg[retire_slot];

  reg duplicate;
  always @(*) begin
    duplicate = 1'b0;
    for (k = 0; k < `BPD_DET_MAX; k = k + 1) begin
      if ((k < head_detections) && (memory_reg[k] == res_key)) duplicate = 1'b1;
    end
  end

  wire detected = retire && res[`BPD_RES_DETECTED];
  wire room = (head_detections != `BPD_DET_MAX);
  wire emit = detected && !duplicate && room;
  wire count_duplicate = detected && duplicate;
  wire count_overflow = detected && !duplicate && !room;

  // Record to load, from the abort side or the retire side
  wire occ_load = abort_load || head_malformed || head_complete;
  wire load = occ_load || emit;
  // A detection record takes the header of the taken result's slot, which
  // need not be the head any more once an abort has passed it. A record
  // takes only the header fields of its snapshot.
  wire [OCC_W-1:0] rec_slot = retire_valid_reg ? retire_slot : abort_any ? abort_slot : head_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OS_W-1:0] rec_os = os_flat[rec_slot*OS_W+:OS_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`BPD_STATUS_W-1:0] rec_status = abort_load ? `BPD_ST_ABORTED :
      head_malformed ? `BPD_ST_MALFORMED : `BPD_ST_COMPLETE;

  always @(*) begin
    abort_others = abort_pend_reg | abort_match;
    abort_others[abort_slot] = 1'b0;
    abort_others = abort_others & slot_match_ctx(os_flat, os_flat[abort_slot*OS_W+:`BPD_CTX_W]);
  end

  wire abort_last = abort_load && !(|abort_others);

  reg [`BPD_DET_W-1:0] record;
  always @(*) begin
    record = {`BPD_DET_W{1'b0}};
    record[`BPD_REC_CTX] = rec_os[`BPD_OS_CTX];
    record[`BPD_REC_GEN] = rec_os[`BPD_OS_GEN];
    record[`BPD_REC_TAG] = rec_os[`BPD_OS_TAG];
    record[`BPD_REC_SLOTNUM] = rec_os[`BPD_OS_SLOTNUM];
    if (occ_load) begin
      record[`BPD_REC_TYPE]   = `BPD_REC_OCCASION;
      record[`BPD_OCC_STATUS] = rec_status;
      if (head_malformed) begin
        record[`BPD_OCC_MAL_REASON] = reason_reg[rec_slot];
      end else begin
        record[`BPD_OCC_DECODED]    = decoded_reg[rec_slot];
        record[`BPD_OCC_DETECTIONS] = detections_reg[rec_slot];
        record[`BPD_OCC_DUPLICATES] = duplicates_reg[rec_slot];
        record[`BPD_OCC_OVERFLOW]   = overflow_reg[rec_slot];
        if (abort_load) begin
          record[`BPD_OCC_SKIPPED] = live_skipped_flat[rec_slot*PAIR_W+:PAIR_W];
          record[`BPD_OCC_MERGED]  = live_merged_flat[rec_slot*PAIR_W+:PAIR_W];
        end else begin
          record[`BPD_OCC_SKIPPED] = skipped_reg[rec_slot];
          record[`BPD_OCC_MERGED]  = merged_reg[rec_slot];
        end
      end
    end else begin
      record[`BPD_REC_TYPE] = `BPD_REC_DETECTION;
      record[`BPD_DET_AL] = jd[`BPD_JD_AL];
      record[`BPD_DET_CCE] = jd[`BPD_JD_CCE];
      record[`BPD_DET_SET] = jd[`BPD_JD_SET];
      record[`BPD_DET_M] = jd[`BPD_JD_M];
      record[`BPD_DET_SIZE_IDX] = jd[`BPD_JD_SIZE_IDX];
      record[`BPD_DET_RNTI_IDX] = res[`BPD_RES_RNTI_IDX];
      record[`BPD_DET_A] = res_a;
      record[`BPD_DET_METRIC] = res[`BPD_RES_METRIC];
      record[`BPD_DET_PAYLOAD_LSB+:PAY_W] = res_payload;
      record[`BPD_DET_RNTI] = res_rnti;
    end
  end

  // Abort matching, one cycle after the CMD write so that an occasion whose
  // first beat came with the write is listed. An occasion whose record loads
  // in this cycle keeps that record.
  always @(*) begin
    load_mask = {SLOTS{1'b0}};
    if (occ_load) load_mask[rec_slot] = 1'b1;
    listed_now = listed_reg;
    if (post_occ_push) listed_now[post_occ_slot] = 1'b1;
    listed_now  = listed_now & ~load_mask;
    abort_match = (abort_q_reg ? listed_now & slot_ctx_hit : {SLOTS{1'b0}});
  end

  function automatic [SLOTS-1:0] slot_match_ctx;
    input [SLOTS*OS_W-1:0] flat;
    input [`BPD_CTX_W-1:0] ctx;
    integer i;
    begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        slot_match_ctx[i] = (flat[i*OS_W+:`BPD_CTX_W] == ctx);
      end
    end
  endfunction

  wire none_found = abort_q_reg && !(|abort_match) && !(abort_load && slot_ctx_hit[abort_slot]);

  // Result buffers. A full buffer also takes in a held result that will be
  // dropped, one per core, so that it never waits for a decode on the other
  // core. The decision comes from a register, because res_ready reaches the
  // core's run end in the same cycle.
  wire [CORES-1:0] rb_push = res_valid & res_ready & ~rb_full;
  wire [CORES-1:0] spill_push = res_valid & res_ready & rb_full;

  // The payload is masked to A bits on the way in, which keeps the shifter
  // off the duplicate compare.
  reg [ENT_W-1:0] rb_new[0:CORES-1];
  reg [`BPD_RES_W-1:0] new_res;
  reg [JD_KEEP-1:0] new_jd;
  reg [`BPD_A_W-1:0] new_a;

  always @(*) begin
    for (c = 0; c < CORES; c = c + 1) begin
      new_res = res_data_flat[c*`BPD_RES_W+:`BPD_RES_W];
      new_jd = res_jd_flat[c*`BPD_JD_W+:JD_KEEP];
      new_a = new_jd[`BPD_JD_A];
      new_res[`BPD_RES_PAYLOAD] = new_res[`BPD_RES_PAYLOAD] & ~({PAY_W{1'b1}} << new_a);
      rb_new[c] = {
        res_jd_flat[c*`BPD_JD_W+`BPD_JD_RNTIS_LSB+
            res_data_flat[c*`BPD_RES_W+1+:`BPD_RNTI_IDX_W]*`BPD_RNTI_W+:`BPD_RNTI_W],
        new_jd,
        new_res
      };
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rb_rd_reg <= {CORES{1'b0}};
      rb_wr_reg <= {CORES{1'b0}};
      for (c = 0; c < CORES; c = c + 1) begin
        rb_count_reg[c] <= 2'd0;
      end
      for (k = 0; k < CORES * RB_DEPTH; k = k + 1) begin
        rb_entry_reg[k] <= {ENT_W{1'b0}};
      end
    end else begin
      for (c = 0; c < CORES; c = c + 1) begin
        if (rb_push[c]) rb_entry_reg[c*RB_DEPTH+rb_wr_reg[c]] <= rb_new[c];
        // A push needs room and an entry behind the head leaves a full
        // buffer, so they never meet.
        if (rb_push[c] || tail_pop[c]) rb_wr_reg[c] <= !rb_wr_reg[c];
        if (head_pop[c]) rb_rd_reg[c] <= !rb_rd_reg[c];
        rb_count_reg[c] <= rb_count_reg[c] + {1'b0, rb_push[c]} - {1'b0, head_pop[c]}
            - {1'b0, tail_pop[c]};
      end
    end
  end

  // Held results to drop, and the one taken in per core
  always @(posedge clk) begin
    if (!rst_n) begin
      held_drop_reg   <= {CORES{1'b0}};
      spill_valid_reg <= {CORES{1'b0}};
      for (c = 0; c < CORES; c = c + 1) begin
        spill_slot_reg[c] <= {OCC_W{1'b0}};
      end
    end else begin
      for (c = 0; c < CORES; c = c + 1) begin
        held_drop_reg[c] <= res_valid[c] && !res_ready[c]
            && (res_data_flat[c*`BPD_RES_W+`BPD_RES_CANCELLED]
                || aborted_reg[res_jd_flat[c*`BPD_JD_W+:OCC_W]]);
        if (spill_push[c]) begin
          spill_valid_reg[c] <= 1'b1;
          spill_slot_reg[c]  <= res_jd_flat[c*`BPD_JD_W+:OCC_W];
        end else if (spill_pop[c]) begin
          spill_valid_reg[c] <= 1'b0;
        end
      end
    end
  end

  // Occasion list and counts
  always @(posedge clk) begin
    if (!rst_n) begin
      listed_reg     <= {SLOTS{1'b0}};
      info_reg       <= {SLOTS{1'b0}};
      aborted_reg    <= {SLOTS{1'b0}};
      abort_pend_reg <= {SLOTS{1'b0}};
      older_reg      <= {SLOTS * SLOTS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        jobs_reg[s]       <= {CNT_W{1'b0}};
        skipped_reg[s]    <= {PAIR_W{1'b0}};
        merged_reg[s]     <= {PAIR_W{1'b0}};
        reason_reg[s]     <= `BPD_MAL_NONE;
        decoded_reg[s]    <= {CNT_W{1'b0}};
        detections_reg[s] <= {DET_W{1'b0}};
        duplicates_reg[s] <= {CNT_W{1'b0}};
        overflow_reg[s]   <= {CNT_W{1'b0}};
      end
    end else begin
      if (post_occ_push) begin
        listed_reg[post_occ_slot]     <= 1'b1;
        info_reg[post_occ_slot]       <= 1'b0;
        aborted_reg[post_occ_slot]    <= 1'b0;
        decoded_reg[post_occ_slot]    <= {CNT_W{1'b0}};
        detections_reg[post_occ_slot] <= {DET_W{1'b0}};
        duplicates_reg[post_occ_slot] <= {CNT_W{1'b0}};
        overflow_reg[post_occ_slot]   <= {CNT_W{1'b0}};
      end
      for (s = 0; s < SLOTS; s = s + 1) begin
        for (k = 0; k < SLOTS; k = k + 1) begin
          if (post_occ_push && (post_occ_slot == s[OCC_W-1:0])) begin
            older_reg[s*SLOTS+k] <= 1'b0;
            if (k != s) older_reg[k*SLOTS+s] <= 1'b1;
          end
        end
      end

      if (post_info_valid) begin
        info_reg[post_info_slot]    <= 1'b1;
        jobs_reg[post_info_slot]    <= post_info_jobs;
        skipped_reg[post_info_slot] <= post_info_skipped;
        merged_reg[post_info_slot]  <= post_info_merged;
        reason_reg[post_info_slot]  <= post_info_reason;
      end

      for (s = 0; s < SLOTS; s = s + 1) begin
        if (take && retire_head[s]) decoded_reg[s] <= decoded_reg[s] + 1'b1;
      end

      if (retire) begin
        if (emit) detections_reg[retire_slot] <= head_detections + 1'b1;
        if (count_duplicate) duplicates_reg[retire_slot] <= duplicates_reg[retire_slot] + 1'b1;
        if (count_overflow) overflow_reg[retire_slot] <= overflow_reg[retire_slot] + 1'b1;
      end

      if (occ_load) listed_reg[rec_slot] <= 1'b0;
      if (abort_load) abort_pend_reg[abort_slot] <= 1'b0;

      // An abort in the cycle of the push wins over the push's clear.
      aborted_reg    <= (post_occ_push ? aborted_reg & ~(1 << post_occ_slot) : aborted_reg)
          | abort_match;
      abort_pend_reg <= (abort_load ? abort_pend_reg & ~(1 << abort_slot) : abort_pend_reg)
          | abort_match;
    end
  end

  // Retire register
  always @(posedge clk) begin
    if (!rst_n) begin
      retire_valid_reg <= 1'b0;
      retire_slot_reg  <= {OCC_W{1'b0}};
    end else if (take) begin
      retire_valid_reg <= 1'b1;
      retire_slot_reg  <= head_slot;
    end else if (retire) begin
      retire_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (take) retire_entry_reg <= head_entry[take_core];
  end

  // Reported detections
  always @(posedge clk) begin
    if (emit) memory_reg[head_detections[3:0]] <= res_key;
  end

  // Record into the queue, one beat a cycle. The serializer holds the record
  // without its reserved gap, which reads as zero.
  wire ser_push = !ser_free;
  wire ser_step = ser_push && !queue_full;

  function [SER_W-1:0] ser_fields;
    // The reserved gap of a record is dropped.
    /* verilator lint_off UNUSEDSIGNAL */
    input [`BPD_DET_W-1:0] full;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      ser_fields = {full[`BPD_DET_W-1:GAP_LSB+GAP_W], full[GAP_LSB-1:0]};
    end
  endfunction

  function [`BPD_DET_W-1:0] ser_record;
    input [SER_W-1:0] fields;
    begin
      ser_record = {fields[SER_W-1:GAP_LSB], {GAP_W{1'b0}}, fields[GAP_LSB-1:0]};
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ser_data_reg <= {SER_W{1'b0}};
      ser_left_reg <= 3'd0;
      ser_side_reg <= {SIDE_W{1'b0}};
    end else if (load) begin
      ser_data_reg <= ser_fields(record);
      ser_left_reg <= occ_load ? OCC_BEATS : DET_BEATS;
      ser_side_reg <= {abort_last, rec_status, rec_slot, occ_load};
    end else if (ser_step) begin
      ser_data_reg <= ser_fields(ser_record(ser_data_reg) >> BEAT_W);
      ser_left_reg <= ser_left_reg - 3'd1;
    end
  end

  // Events
  always @(posedge clk) begin
    if (!rst_n) begin
      abort_q_reg       <= 1'b0;
      abort_ctx_q_reg   <= {`BPD_CTX_W{1'b0}};
      none_found_reg    <= 1'b0;
      job_done_reg      <= 1'b0;
      job_done_slot_reg <= {OCC_W{1'b0}};
    end else begin
      abort_q_reg <= abort_valid;
      abort_ctx_q_reg <= abort_ctx;
      none_found_reg <= none_found;
      job_done_reg <= take || drop_any;
      job_done_slot_reg <= take ? head_slot : drop_slot;
    end
  end

  wire pop;
  wire pop_last;
  // Only the counts of an occasion record's last beat go to the counters.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BEAT_W-1:0] pop_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SIDE_W-1:0] pop_side;

  bpd_post_recq #(
      .SIDE_W(SIDE_W)
  ) u_recq (
      .clk          (clk),
      .rst_n        (rst_n),
      .push         (ser_push),
      .push_data    (ser_data_reg[BEAT_W-1:0]),
      .push_last    (ser_left_reg == 3'd1),
      .push_side    (ser_side_reg),
      .full         (queue_full),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .pop          (pop),
      .pop_data     (pop_data),
      .pop_last     (pop_last),
      .pop_side     (pop_side)
  );

  wire                     rec_end = pop && pop_last;
  wire                     side_occ = pop_side[0];

  // Record events
  // The events leave one cycle after the last beat, so that m_axis_tready
  // reaches no counter adder of bpd_regs in the same cycle.
  reg                      rec_sent_reg;
  reg  [        OCC_W-1:0] rec_sent_slot_reg;
  reg                      ev_det_rec_reg;
  reg                      ev_abort_done_reg;
  reg  [`BPD_STATUS_W-1:0] ev_occ_status_reg;
  reg  [             43:0] ev_occ_counts_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_sent_reg      <= 1'b0;
      ev_det_rec_reg    <= 1'b0;
      ev_abort_done_reg <= 1'b0;
    end else begin
      rec_sent_reg      <= rec_end && side_occ;
      ev_det_rec_reg    <= rec_end && !side_occ;
      ev_abort_done_reg <= (rec_end && pop_side[SIDE_W-1]) || none_found_reg;
    end
    if (rec_end) begin
      rec_sent_slot_reg <= pop_side[OCC_W:1];
      ev_occ_status_reg <= pop_side[OCC_W+`BPD_STATUS_W:OCC_W+1];
      ev_occ_counts_reg <= pop_data[43:0];
    end
  end

  assign res_ready     = ~rb_full | (held_drop_reg & ~spill_valid_reg);
  assign job_done      = job_done_reg;
  assign job_done_slot = job_done_slot_reg;
  assign rec_sent      = rec_sent_reg;
  assign rec_sent_slot = rec_sent_slot_reg;
  assign ev_occ_rec    = rec_sent_reg;
  assign ev_occ_status = ev_occ_status_reg;
  assign ev_occ_counts = ev_occ_counts_reg;
  assign ev_det_rec    = ev_det_rec_reg;
  assign ev_abort_done = ev_abort_done_reg;

endmodule
