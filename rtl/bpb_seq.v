// Job sequencer of Beysehir-PBCH
// Each owned slot holds its job's state and result, and an age matrix keeps
// the acceptance order. The load side (bpb_seq_load) fills a free
// channel-buffer half pass by pass while the decoder works on the other, and
// results are folded into the job's slot. Finished jobs enter the record queue
// oldest first, except that an abort lets its context's records overtake.

`include "bpb_defs.vh"

module bpb_seq (
    input  wire                                clk,
    input  wire                                rst_n,
    // job events
    input  wire                                job_start,
    input  wire [              `BPB_CTX_W-1:0] job_start_ctx,
    input  wire [              `BPB_TAG_W-1:0] job_start_tag,
    input  wire [             `BPB_SLOT_W-1:0] job_start_slot,
    input  wire                                job_end,
    input  wire [             `BPB_SLOT_W-1:0] job_end_slot,
    input  wire                                job_end_malformed,
    input  wire [`BPB_NUM_SLOTS*`BPB_JD_W-1:0] slot_desc_flat,
    output wire                                slot_release,
    output wire [             `BPB_SLOT_W-1:0] slot_release_idx,
    // commands and period store
    input  wire                                abort_cmd,
    input  wire [              `BPB_CTX_W-1:0] abort_ctx,
    input  wire [            `BPB_NUM_CTX-1:0] store_clear,
    output wire [            `BPB_NUM_CTX-1:0] clear_req,
    output wire                                inval_req,
    output wire [              `BPB_CTX_W-1:0] inval_ctx,
    output wire [          `BPB_NUM_SLOTS-1:0] inval_slots,
    // pass planning
    output wire                                job_req,
    output wire [               `BPB_JD_W-1:0] job_desc,
    input  wire                                job_ack,
    input  wire [         `BPB_PASS_CNT_W-1:0] job_num_hyp,
    output wire                                pass_req,
    output wire [              `BPB_HYP_W-1:0] pass_index,
    output wire                                pass_half,
    input  wire                                pass_ready,
    input  wire [               `BPB_NU_W-1:0] pass_nu,
    input  wire                                pass_store_wr,
    // loads
    output wire                                load_start,
    output wire                                load_half,
    output wire [              `BPB_CTX_W-1:0] load_ctx,
    output wire [              `BPB_TAG_W-1:0] load_tag,
    output wire [              `BPB_GEN_W-1:0] load_gen,
    output wire                                load_store_wr,
    input  wire                                load_done,
    output wire                                replay_start,
    output wire [             `BPB_SLOT_W-1:0] replay_slot,
    output wire [               `BPB_NU_W-1:0] replay_nu,
    output wire [             `BPB_CELL_W-1:0] replay_cell,
    input  wire                                replay_busy,
    // decoder
    output wire                                dec_start,
    output wire                                dec_half,
    output wire                                dec_abort,
    input  wire                                dec_busy,
    input  wire                                pass_end,
    // pass results
    input  wire                                res_valid,
    input  wire                                res_half,
    input  wire                                res_accept,
    input  wire [               `BPB_PM_W-1:0] res_metric,
    input  wire [              `BPB_RES_W-1:0] res_fields,
    // records
    output wire                                m_axis_tvalid,
    input  wire                                m_axis_tready,
    output wire [              `BPB_REC_W-1:0] m_axis_tdata,
    output wire                                m_axis_tlast,
    output wire                                rec_fire,
    output wire [           `BPB_STATUS_W-1:0] rec_status,
    output wire                                rec_abort_done
);

  localparam SLOTS = `BPB_NUM_SLOTS;
  localparam SLOT_W = `BPB_SLOT_W;
  localparam CTXS = `BPB_NUM_CTX;
  localparam CNT_W = `BPB_PASS_CNT_W;

  localparam [2:0] HALF_FREE = 3'd0;
  localparam [2:0] HALF_LOADING = 3'd1;
  localparam [2:0] HALF_FULL = 3'd2;
  localparam [2:0] HALF_DECODING = 3'd3;
  localparam [2:0] HALF_CHECKING = 3'd4;

  integer                     s;
  integer                     j;
  integer                     h;
  integer                     c;

  // Job table
  reg     [        SLOTS-1:0] live_reg;
  reg     [        SLOTS-1:0] tlast_reg;
  reg     [        SLOTS-1:0] malformed_reg;
  reg     [        SLOTS-1:0] turned_reg;
  reg     [        SLOTS-1:0] done_reg;
  reg     [        SLOTS-1:0] pushed_reg;
  reg     [        SLOTS-1:0] left_reg;
  reg     [        SLOTS-1:0] expedite_reg;
  reg     [        SLOTS-1:0] aborted_reg;
  reg     [        SLOTS-1:0] abort_last_reg;
  reg     [`BPB_STATUS_W-1:0] status_reg        [0:SLOTS-1];
  reg     [   `BPB_CTX_W-1:0] ctx_reg           [0:SLOTS-1];
  reg     [   `BPB_TAG_W-1:0] tag_reg           [0:SLOTS-1];
  reg     [        CNT_W-1:0] run_reg           [0:SLOTS-1];
  reg     [        CNT_W-1:0] acc_reg           [0:SLOTS-1];
  reg     [    `BPB_PM_W-1:0] metric_reg        [0:SLOTS-1];
  reg     [    `BPB_NU_W-1:0] nu_reg            [0:SLOTS-1];
  reg     [   `BPB_HYP_W-1:0] hyp_reg           [0:SLOTS-1];
  // Bits 7:3 hold the record's reserved bits and stay zero.
  reg     [   `BPB_RES_W-1:0] fields_reg        [0:SLOTS-1];
  // Bit j of older_reg[s] is set when the job in slot j came before the one in slot s.
  reg     [        SLOTS-1:0] older_reg         [0:SLOTS-1];

  // Channel-buffer halves
  reg     [              2:0] half_state_reg    [      0:1];
  reg     [              1:0] half_drop_reg;
  reg     [              1:0] half_last_reg;
  reg     [              1:0] half_store_wr_reg;
  reg     [       SLOT_W-1:0] half_slot_reg     [      0:1];
  reg     [   `BPB_HYP_W-1:0] half_hyp_reg      [      0:1];
  reg     [    `BPB_NU_W-1:0] half_nu_reg       [      0:1];
  reg                         newer_half_reg;

  reg                         dec_start_reg;
  reg                         dec_half_reg;
  reg                         dec_abort_reg;
  reg                         release_reg;
  reg     [       SLOT_W-1:0] release_idx_reg;
  reg     [         CTXS-1:0] clear_reg;
  reg                         inval_reg;
  reg     [   `BPB_CTX_W-1:0] inval_ctx_reg;
  reg     [        SLOTS-1:0] inval_slots_reg;
  reg     [        SLOTS-1:0] inval_pend_reg    [ 0:CTXS-1];
  reg                         abort_seen_reg;
  reg     [   `BPB_CTX_W-1:0] abort_ctx_reg;
  reg     [        SLOTS-1:0] abort_ended_reg;
  reg                         abort_none_reg;
  reg     [    `BPB_JD_W-1:0] job_desc_reg;

  // Descriptor fields
  wire    [    `BPB_JD_W-1:0] desc              [0:SLOTS-1];
  wire    [        SLOTS-1:0] desc_search;
  wire    [        SLOTS-1:0] desc_mark;

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_desc
      assign desc[g]        = slot_desc_flat[g*`BPB_JD_W+:`BPB_JD_W];
      assign desc_search[g] = desc[g][`BPB_JD_SEARCH];
      assign desc_mark[g]   = desc[g][`BPB_JD_CLEAR];
    end
  endgenerate

  // Load side outputs
  wire                  ls_loading;
  wire [    SLOT_W-1:0] ls_slot;
  wire                  ls_half;
  wire [ `BPB_NU_W-1:0] ls_nu;
  wire                  turn_take;
  wire                  turn_bad;
  wire                  turn_clear;
  wire                  claim;
  wire                  claim_half;
  wire [`BPB_HYP_W-1:0] claim_hyp;
  wire                  claim_last;
  wire                  cancel;
  wire                  load_go;
  wire                  load_go_store_wr;
  wire                  load_fin;

  // Record queue outputs
  wire                  rq_full;
  wire [    SLOT_W-1:0] rq_head;
  wire                  rq_abort_done;

  // Abort
  // abort_cmd comes combinationally from the APB write, so we register it and
  // act a cycle later. A job whose first beat came in the write cycle is live
  // by then and is ended with the context's other jobs. Every job of the
  // context whose record is not yet queued is ended, finished or not, except
  // one that an earlier abort has already ended.
  reg                   abort_req_reg;
  reg  [`BPB_CTX_W-1:0] abort_req_ctx_reg;
  reg  [     SLOTS-1:0] ctx_hit;
  reg  [     SLOTS-1:0] ended;
  reg  [     SLOTS-1:0] ended_last;
  reg  [     SLOTS-1:0] expedite_set;
  reg                   younger_ended;

  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      ctx_hit[s] = abort_req_reg & live_reg[s] & (ctx_reg[s] == abort_req_ctx_reg);
      ended[s] = ctx_hit[s] & ~pushed_reg[s] & ~aborted_reg[s];
      expedite_set[s] = ctx_hit[s] & ~pushed_reg[s];
    end
    for (s = 0; s < SLOTS; s = s + 1) begin
      younger_ended = 1'b0;
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (ended[j] && live_reg[j] && older_reg[j][s]) begin
          younger_ended = 1'b1;
        end
      end
      ended_last[s] = ended[s] & ~younger_ended;
    end
  end

  // Pass results
  wire res_take = res_valid & (half_state_reg[res_half] == HALF_CHECKING);
  wire [SLOT_W-1:0] res_slot = half_slot_reg[res_half];
  wire res_use = res_take & ~half_drop_reg[res_half] & ~ended[res_slot];
  wire [CNT_W-1:0] res_run = run_reg[res_slot] + 1'b1;
  wire [CNT_W-1:0] res_acc = acc_reg[res_slot] + {{(CNT_W - 1) {1'b0}}, res_accept};
  wire                      res_better = res_accept &
      ((acc_reg[res_slot] == {CNT_W{1'b0}}) | (res_metric < metric_reg[res_slot]));
  wire res_stop = res_use & res_accept & ~desc_search[res_slot];
  wire res_final = res_use & (res_stop | half_last_reg[res_half]);
  reg [`BPB_STATUS_W-1:0] res_status;

  always @(*) begin
    if (res_acc != {CNT_W{1'b0}}) begin
      res_status = `BPB_ST_DECODED;
    end else if (res_run == {{(CNT_W - 1) {1'b0}}, 1'b1}) begin
      res_status = `BPB_ST_CRC_FAIL;
    end else begin
      res_status = `BPB_ST_EXHAUSTED;
    end
  end

  // Halves to drop
  // An ended job gives up every half it holds and, through kill_slots, claims
  // no new one in the same cycle. A drop on a decoding half also stops the
  // decoder, unless its pass ends in this very cycle. bpb_post then still
  // reports that pass, and the result is thrown away.
  reg [SLOTS-1:0] kill_slots;
  reg [      1:0] kill_half;
  reg             abort_decoder;

  always @(*) begin
    kill_slots = ended;
    if (res_stop) begin
      kill_slots[res_slot] = 1'b1;
    end
    abort_decoder = 1'b0;
    for (h = 0; h < 2; h = h + 1) begin
      kill_half[h] = (half_state_reg[h] != HALF_FREE) && kill_slots[half_slot_reg[h]] &&
          !(res_take && (res_half == h[0]));
      if (kill_half[h] && half_state_reg[h] == HALF_DECODING && !half_drop_reg[h] && !pass_end) begin
        abort_decoder = 1'b1;
      end
    end
  end

  // Next job to take its turn
  reg [ SLOTS-1:0] waiting;
  reg [ SLOTS-1:0] turn_cand;
  reg [SLOT_W-1:0] turn_slot;

  always @(*) begin
    waiting   = live_reg & ~turned_reg;
    turn_slot = {SLOT_W{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      turn_cand[s] = waiting[s] & ~|(waiting & older_reg[s]);
      if (turn_cand[s]) begin
        turn_slot = s[SLOT_W-1:0];
      end
    end
  end

  wire turn_valid = |turn_cand & (tlast_reg[turn_slot] | done_reg[turn_slot]);
  wire turn_skip = done_reg[turn_slot] | ended[turn_slot];
  reg  inval_pending;

  always @(*) begin
    inval_pending = inval_reg;
    for (c = 0; c < CTXS; c = c + 1) begin
      if (inval_pend_reg[c] != {SLOTS{1'b0}}) begin
        inval_pending = 1'b1;
      end
    end
  end

  // A store clear or invalidation must be visible to bpb_mask before the next job_req.
  wire turn_block = inval_pending | (|clear_reg);

  bpb_seq_load u_load (
      .clk             (clk),
      .rst_n           (rst_n),
      .turn_valid      (turn_valid),
      .turn_slot       (turn_slot),
      .turn_skip       (turn_skip),
      .turn_malformed  (malformed_reg[turn_slot]),
      .turn_mark       (desc_mark[turn_slot]),
      .turn_block      (turn_block),
      .turn_take       (turn_take),
      .turn_bad        (turn_bad),
      .turn_clear      (turn_clear),
      .job_over        (done_reg | kill_slots),
      .half_free       ({half_state_reg[1] == HALF_FREE, half_state_reg[0] == HALF_FREE}),
      .half_cancel     (half_drop_reg | kill_half),
      .loading         (ls_loading),
      .slot            (ls_slot),
      .half            (ls_half),
      .nu              (ls_nu),
      .claim           (claim),
      .claim_half      (claim_half),
      .claim_hyp       (claim_hyp),
      .claim_last      (claim_last),
      .cancel          (cancel),
      .load_go         (load_go),
      .load_go_store_wr(load_go_store_wr),
      .load_fin        (load_fin),
      .job_req         (job_req),
      .job_ack         (job_ack),
      .job_num_hyp     (job_num_hyp),
      .pass_req        (pass_req),
      .pass_index      (pass_index),
      .pass_ready      (pass_ready),
      .pass_nu         (pass_nu),
      .pass_store_wr   (pass_store_wr),
      .load_start      (load_start),
      .load_store_wr   (load_store_wr),
      .load_done       (load_done),
      .replay_start    (replay_start),
      .replay_busy     (replay_busy)
  );

  // Records to push: the oldest finished job once every older one is
  // queued, or any finished job of an aborted context.
  reg [ SLOTS-1:0] unpushed;
  reg [ SLOTS-1:0] pushable;
  reg [ SLOTS-1:0] push_cand;
  reg [SLOT_W-1:0] push_slot;

  always @(*) begin
    unpushed  = live_reg & ~pushed_reg;
    push_slot = {SLOT_W{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      pushable[s] = unpushed[s] & done_reg[s] & (expedite_reg[s] | ~|(unpushed & older_reg[s]));
    end
    for (s = 0; s < SLOTS; s = s + 1) begin
      push_cand[s] = pushable[s] & ~|(pushable & older_reg[s]);
      if (push_cand[s]) begin
        push_slot = s[SLOT_W-1:0];
      end
    end
  end

  wire              push = |push_cand & ~rq_full;

  // Slots to release: record gone, tlast seen, no load of the job running.
  // A job that has ended may still hold the load side while bpb_mask plans
  // it. That planning reads the latched job_desc, so it does not keep the slot.
  reg  [ SLOTS-1:0] release_ok;
  reg               release_any;
  reg  [SLOT_W-1:0] release_pick;

  always @(*) begin
    release_any  = 1'b0;
    release_pick = {SLOT_W{1'b0}};
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      release_ok[s] = live_reg[s] & tlast_reg[s] &
          (left_reg[s] | (rec_fire & (rq_head == s[SLOT_W-1:0]))) &
          ~(ls_loading & (ls_slot == s[SLOT_W-1:0]));
      if (release_ok[s]) begin
        release_any  = 1'b1;
        release_pick = s[SLOT_W-1:0];
      end
    end
  end

  // Job table update
  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg       <= {SLOTS{1'b0}};
      tlast_reg      <= {SLOTS{1'b0}};
      malformed_reg  <= {SLOTS{1'b0}};
      turned_reg     <= {SLOTS{1'b0}};
      done_reg       <= {SLOTS{1'b0}};
      pushed_reg     <= {SLOTS{1'b0}};
      left_reg       <= {SLOTS{1'b0}};
      expedite_reg   <= {SLOTS{1'b0}};
      aborted_reg    <= {SLOTS{1'b0}};
      abort_last_reg <= {SLOTS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        status_reg[s] <= {`BPB_STATUS_W{1'b0}};
        ctx_reg[s]    <= {`BPB_CTX_W{1'b0}};
        tag_reg[s]    <= {`BPB_TAG_W{1'b0}};
        run_reg[s]    <= {CNT_W{1'b0}};
        acc_reg[s]    <= {CNT_W{1'b0}};
        older_reg[s]  <= {SLOTS{1'b0}};
      end
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (job_start && job_start_slot == s[SLOT_W-1:0]) begin
          // A job that is one beat long starts and ends in the same cycle.
          live_reg[s]       <= 1'b1;
          tlast_reg[s]      <= job_end && job_end_slot == s[SLOT_W-1:0];
          malformed_reg[s]  <= job_end && job_end_slot == s[SLOT_W-1:0] && job_end_malformed;
          turned_reg[s]     <= 1'b0;
          done_reg[s]       <= 1'b0;
          pushed_reg[s]     <= 1'b0;
          left_reg[s]       <= 1'b0;
          expedite_reg[s]   <= 1'b0;
          aborted_reg[s]    <= 1'b0;
          abort_last_reg[s] <= 1'b0;
          status_reg[s]     <= {`BPB_STATUS_W{1'b0}};
          ctx_reg[s]        <= job_start_ctx;
          tag_reg[s]        <= job_start_tag;
          run_reg[s]        <= {CNT_W{1'b0}};
          acc_reg[s]        <= {CNT_W{1'b0}};
          older_reg[s]      <= live_reg;
        end else begin
          if (release_any && release_pick == s[SLOT_W-1:0]) begin
            live_reg[s] <= 1'b0;
          end
          if (job_end && job_end_slot == s[SLOT_W-1:0]) begin
            tlast_reg[s]     <= 1'b1;
            malformed_reg[s] <= job_end_malformed;
          end
          if (turn_take && turn_slot == s[SLOT_W-1:0]) begin
            turned_reg[s] <= 1'b1;
          end
          if (ended[s]) begin
            done_reg[s]       <= 1'b1;
            aborted_reg[s]    <= 1'b1;
            status_reg[s]     <= `BPB_ST_ABORTED;
            abort_last_reg[s] <= ended_last[s];
          end else if (turn_bad && turn_slot == s[SLOT_W-1:0]) begin
            done_reg[s]   <= 1'b1;
            status_reg[s] <= `BPB_ST_MALFORMED;
          end else if (res_use && res_slot == s[SLOT_W-1:0]) begin
            run_reg[s] <= res_run;
            acc_reg[s] <= res_acc;
            if (res_final) begin
              done_reg[s]   <= 1'b1;
              status_reg[s] <= res_status;
            end
          end
          if (expedite_set[s]) begin
            expedite_reg[s] <= 1'b1;
          end
          if (push && push_slot == s[SLOT_W-1:0]) begin
            pushed_reg[s] <= 1'b1;
          end
          if (rec_fire && rq_head == s[SLOT_W-1:0]) begin
            left_reg[s] <= 1'b1;
          end
          // A new job is younger than every other.
          if (job_start) begin
            older_reg[s][job_start_slot] <= 1'b0;
          end
        end
      end
    end
  end

  // Best accepted pass of each job
  always @(posedge clk) begin
    if (res_use && res_better) begin
      metric_reg[res_slot] <= res_metric;
      nu_reg[res_slot]     <= half_nu_reg[res_half];
      hyp_reg[res_slot]    <= half_hyp_reg[res_half];
      fields_reg[res_slot] <= res_fields;
    end
  end

  // Decoder start: the older full half, once the decoder is idle
  wire older_half = ~newer_half_reg;
  wire dec_pick = (half_state_reg[older_half] == HALF_FULL) ? older_half : newer_half_reg;
  wire decoding = (half_state_reg[0] == HALF_DECODING) | (half_state_reg[1] == HALF_DECODING);
  wire dec_go = (half_state_reg[dec_pick] == HALF_FULL) & ~kill_half[dec_pick] & ~decoding &
      ~dec_busy & ~dec_abort_reg & ~rq_full;

  // A dropped load that was writing the store leaves its slot invalid. An
  // abort in the load_done cycle itself is covered by the abort's own
  // invalidation, which comes later.
  wire load_drop_inval = load_fin & half_drop_reg[ls_half] & half_store_wr_reg[ls_half];

  // Half table update
  always @(posedge clk) begin
    if (!rst_n) begin
      half_drop_reg     <= 2'b00;
      half_last_reg     <= 2'b00;
      half_store_wr_reg <= 2'b00;
      newer_half_reg    <= 1'b0;
      for (h = 0; h < 2; h = h + 1) begin
        half_state_reg[h] <= HALF_FREE;
        half_slot_reg[h]  <= {SLOT_W{1'b0}};
        half_hyp_reg[h]   <= {`BPB_HYP_W{1'b0}};
        half_nu_reg[h]    <= {`BPB_NU_W{1'b0}};
      end
    end else begin
      if (claim) begin
        newer_half_reg <= claim_half;
      end
      for (h = 0; h < 2; h = h + 1) begin
        case (half_state_reg[h])
          HALF_FREE: begin
            if (claim && claim_half == h[0]) begin
              half_state_reg[h]    <= HALF_LOADING;
              half_drop_reg[h]     <= 1'b0;
              half_store_wr_reg[h] <= 1'b0;
              half_slot_reg[h]     <= ls_slot;
              half_hyp_reg[h]      <= claim_hyp;
              half_last_reg[h]     <= claim_last;
            end
          end
          HALF_LOADING: begin
            if (cancel && ls_half == h[0]) begin
              half_state_reg[h] <= HALF_FREE;
            end else if (load_fin && ls_half == h[0]) begin
              half_state_reg[h] <= (half_drop_reg[h] | kill_half[h]) ? HALF_FREE : HALF_FULL;
            end else if (kill_half[h]) begin
              half_drop_reg[h] <= 1'b1;
            end
            if (load_go && ls_half == h[0]) begin
              half_nu_reg[h]       <= pass_nu;
              half_store_wr_reg[h] <= load_go_store_wr;
            end
          end
          HALF_FULL: begin
            if (kill_half[h]) begin
              half_state_reg[h] <= HALF_FREE;
            end else if (dec_go && dec_pick == h[0]) begin
              half_state_reg[h] <= HALF_DECODING;
            end
          end
          HALF_DECODING: begin
            if (pass_end) begin
              half_state_reg[h] <= HALF_CHECKING;
              half_drop_reg[h]  <= half_drop_reg[h] | kill_half[h];
            end else if (half_drop_reg[h] && !dec_busy && !dec_start_reg) begin
              half_state_reg[h] <= HALF_FREE;
            end else if (kill_half[h]) begin
              half_drop_reg[h] <= 1'b1;
            end
          end
          HALF_CHECKING: begin
            if (res_take && res_half == h[0]) begin
              half_state_reg[h] <= HALF_FREE;
            end else if (kill_half[h]) begin
              half_drop_reg[h] <= 1'b1;
            end
          end
          default: begin
            half_state_reg[h] <= HALF_FREE;
          end
        endcase
      end
    end
  end

  // Decoder control, slot release, store clears and invalidations
  reg [SLOTS-1:0] inval_new      [0:CTXS-1];
  reg             inval_issue;
  reg [ CTXS-1:0] inval_pick;
  reg [ CTXS-1:0] abort_clear;
  reg [ CTXS-1:0] turn_clear_vec;
  reg [SLOTS-1:0] abort_slots;

  // The abort's store work runs a cycle after the jobs end, from registers.
  always @(*) begin
    abort_slots = {SLOTS{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (abort_ended_reg[s]) begin
        abort_slots[tag_reg[s][SLOT_W-1:0]] = 1'b1;
      end
    end
    for (c = 0; c < CTXS; c = c + 1) begin
      inval_new[c] = {SLOTS{1'b0}};
      if (abort_seen_reg && abort_ctx_reg == c[`BPB_CTX_W-1:0]) begin
        inval_new[c] = inval_new[c] | abort_slots;
      end
      if (load_drop_inval && ctx_reg[half_slot_reg[ls_half]] == c[`BPB_CTX_W-1:0]) begin
        inval_new[c][tag_reg[half_slot_reg[ls_half]][SLOT_W-1:0]] = 1'b1;
      end
    end
    inval_issue = 1'b0;
    inval_pick  = {CTXS{1'b0}};
    for (c = CTXS - 1; c >= 0; c = c - 1) begin
      if (inval_pend_reg[c] != {SLOTS{1'b0}}) begin
        inval_issue = 1'b1;
        inval_pick = {CTXS{1'b0}};
        inval_pick[c] = 1'b1;
      end
    end
    abort_clear = {CTXS{1'b0}};
    if (abort_seen_reg && |(abort_ended_reg & desc_mark)) begin
      abort_clear[abort_ctx_reg] = 1'b1;
    end
    turn_clear_vec = {CTXS{1'b0}};
    if (turn_clear) begin
      turn_clear_vec[ctx_reg[turn_slot]] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_start_reg     <= 1'b0;
      dec_half_reg      <= 1'b0;
      dec_abort_reg     <= 1'b0;
      release_reg       <= 1'b0;
      release_idx_reg   <= {SLOT_W{1'b0}};
      clear_reg         <= {CTXS{1'b0}};
      inval_reg         <= 1'b0;
      inval_ctx_reg     <= {`BPB_CTX_W{1'b0}};
      inval_slots_reg   <= {SLOTS{1'b0}};
      abort_req_reg     <= 1'b0;
      abort_req_ctx_reg <= {`BPB_CTX_W{1'b0}};
      abort_seen_reg    <= 1'b0;
      abort_ctx_reg     <= {`BPB_CTX_W{1'b0}};
      abort_ended_reg   <= {SLOTS{1'b0}};
      abort_none_reg    <= 1'b0;
      job_desc_reg      <= {`BPB_JD_W{1'b0}};
      for (c = 0; c < CTXS; c = c + 1) begin
        inval_pend_reg[c] <= {SLOTS{1'b0}};
      end
    end else begin
      dec_start_reg <= dec_go;
      if (dec_go) begin
        dec_half_reg <= dec_pick;
      end
      dec_abort_reg     <= abort_decoder;
      release_reg       <= release_any;
      release_idx_reg   <= release_pick;

      abort_req_reg     <= abort_cmd;
      abort_req_ctx_reg <= abort_ctx;
      abort_seen_reg    <= abort_req_reg;
      abort_ctx_reg     <= abort_req_ctx_reg;
      abort_ended_reg   <= ended;
      abort_none_reg    <= abort_req_reg & ~|ended;
      clear_reg         <= abort_clear | turn_clear_vec;

      if (turn_take) begin
        job_desc_reg <= desc[turn_slot];
      end

      inval_reg <= inval_issue;
      for (c = 0; c < CTXS; c = c + 1) begin
        if (inval_pick[c]) begin
          inval_ctx_reg <= c[`BPB_CTX_W-1:0];
          inval_slots_reg <= inval_pend_reg[c];
          inval_pend_reg[c] <= inval_new[c];
        end else begin
          inval_pend_reg[c] <= inval_pend_reg[c] | inval_new[c];
        end
      end
    end
  end

  // Outputs
  assign slot_release     = release_reg;
  assign slot_release_idx = release_idx_reg;
  assign clear_req        = store_clear | clear_reg;
  assign inval_req        = inval_reg;
  assign inval_ctx        = inval_ctx_reg;
  assign inval_slots      = inval_slots_reg;
  assign job_desc         = job_desc_reg;
  assign pass_half        = ls_half;
  assign load_half        = ls_half;
  assign load_ctx         = ctx_reg[ls_slot];
  assign load_tag         = tag_reg[ls_slot];
  assign load_gen         = desc[ls_slot][`BPB_JD_GEN];
  assign replay_slot      = ls_slot;
  assign replay_nu        = ls_nu;
  assign replay_cell      = desc[ls_slot][`BPB_JD_CELL];
  assign dec_start        = dec_start_reg;
  assign dec_half         = dec_half_reg;
  assign dec_abort        = dec_abort_reg;

  // Record queue
  reg [SLOTS*`BPB_STATUS_W-1:0] status_flat;
  reg [SLOTS*`BPB_CTX_W-1:0] ctx_flat;
  reg [SLOTS*`BPB_TAG_W-1:0] tag_flat;
  reg [SLOTS*`BPB_GEN_W-1:0] gen_flat;
  reg [SLOTS*`BPB_NU_W-1:0] nu_flat;
  reg [SLOTS*`BPB_HYP_W-1:0] hyp_flat;
  reg [SLOTS*CNT_W-1:0] run_flat;
  reg [SLOTS*CNT_W-1:0] acc_flat;
  reg [SLOTS*`BPB_PM_W-1:0] metric_flat;
  reg [SLOTS*`BPB_RES_W-1:0] fields_flat;

  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      status_flat[s*`BPB_STATUS_W+:`BPB_STATUS_W] = status_reg[s];
      ctx_flat[s*`BPB_CTX_W+:`BPB_CTX_W]          = ctx_reg[s];
      tag_flat[s*`BPB_TAG_W+:`BPB_TAG_W]          = tag_reg[s];
      gen_flat[s*`BPB_GEN_W+:`BPB_GEN_W]          = desc[s][`BPB_JD_GEN];
      nu_flat[s*`BPB_NU_W+:`BPB_NU_W]             = nu_reg[s];
      hyp_flat[s*`BPB_HYP_W+:`BPB_HYP_W]          = hyp_reg[s];
      run_flat[s*CNT_W+:CNT_W]                    = run_reg[s];
      acc_flat[s*CNT_W+:CNT_W]                    = acc_reg[s];
      metric_flat[s*`BPB_PM_W+:`BPB_PM_W]         = metric_reg[s];
      fields_flat[s*`BPB_RES_W+:`BPB_RES_W]       = fields_reg[s];
    end
  end

  bpb_seq_recq u_recq (
      .clk           (clk),
      .rst_n         (rst_n),
      .push          (push),
      .push_slot     (push_slot),
      .full          (rq_full),
      .head_slot     (rq_head),
      .status_flat   (status_flat),
      .ctx_flat      (ctx_flat),
      .tag_flat      (tag_flat),
      .gen_flat      (gen_flat),
      .nu_flat       (nu_flat),
      .hyp_flat      (hyp_flat),
      .run_flat      (run_flat),
      .acc_flat      (acc_flat),
      .metric_flat   (metric_flat),
      .fields_flat   (fields_flat),
      .abort_last    (abort_last_reg),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tlast  (m_axis_tlast),
      .rec_fire      (rec_fire),
      .rec_status    (rec_status),
      .rec_abort_done(rq_abort_done)
  );

  // An abort that ends no job reports done at once, with no record.
  assign rec_abort_done = rq_abort_done | abort_none_reg;

endmodule
