// Record, order and abort properties of the formal proof, for simulation

`include "bpb_defs.vh"

module bpb_seq_formal_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       job_start,
    input logic [     `BPB_CTX_W-1:0] job_start_ctx,
    input logic [     `BPB_TAG_W-1:0] job_start_tag,
    input logic [    `BPB_SLOT_W-1:0] job_start_slot,
    input logic                       job_end,
    input logic [    `BPB_SLOT_W-1:0] job_end_slot,
    input logic                       slot_release,
    input logic [    `BPB_SLOT_W-1:0] slot_release_idx,
    input logic                       abort_cmd,
    input logic [     `BPB_CTX_W-1:0] abort_ctx,
    input logic                       job_req,
    input logic                       job_ack,
    input logic [`BPB_PASS_CNT_W-1:0] job_num_hyp,
    input logic                       pass_req,
    input logic                       pass_ready,
    input logic                       load_start,
    input logic                       load_done,
    input logic                       replay_busy,
    input logic                       dec_start,
    input logic                       dec_busy,
    input logic                       pass_end,
    input logic                       res_valid,
    input logic                       m_axis_tvalid,
    input logic                       m_axis_tready,
    input logic [     `BPB_REC_W-1:0] m_axis_tdata,
    input logic                       m_axis_tlast,
    input logic                       rec_fire,
    input logic [  `BPB_STATUS_W-1:0] rec_status,
    input logic                       rec_abort_done,
    // internal state
    input logic [    `BPB_SLOT_W-1:0] rq_head,
    input logic                       rq_push,
    input logic [    `BPB_SLOT_W-1:0] rq_push_slot,
    input logic                       rq_full,
    input logic                       res_final,
    input logic [    `BPB_SLOT_W-1:0] res_slot,
    input logic                       turn_bad,
    input logic [    `BPB_SLOT_W-1:0] turn_slot
);

  localparam int SLOTS = `BPB_NUM_SLOTS;
  localparam int CTXS = `BPB_NUM_CTX;
  localparam int SLOT_W = `BPB_SLOT_W;
  // Progress bound and the most passes per job of the formal progress task
  localparam int PROGRESS_LIMIT = 26;
  localparam int PROGRESS_PASSES = 2;

  // Checks start at the first reset, because the state before it is random
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT
  logic off;

  assign off = rst_n !== 1'b1 || !reset_seen;

  always @(posedge clk) if (rst_n === 1'b0) reset_seen <= 1'b1;


  // Slots owned as bpb_regs sees them, and the job on the stream
  logic [SLOTS-1:0] owned;
  logic streaming;
  logic [SLOT_W-1:0] stream_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned     <= '0;
      streaming <= 1'b0;
    end else begin
      if (slot_release) owned[slot_release_idx] <= 1'b0;
      if (job_start) owned[job_start_slot] <= 1'b1;
      if (job_start) stream_slot <= job_start_slot;
      if (job_end) streaming <= 1'b0;
      else if (job_start) streaming <= 1'b1;
    end
  end

  // Reference of the jobs in flight
  logic [SLOTS-1:0] awaiting;
  logic [SLOTS-1:0] ended;
  logic [SLOTS-1:0] queued;
  logic [SLOTS-1:0] must_abort;
  logic [`BPB_CTX_W-1:0] job_ctx[SLOTS];
  logic [`BPB_TAG_W-1:0] job_tag[SLOTS];
  logic [SLOTS-1:0] abort_hit;
  logic idle_abort;
  logic [SLOT_W-1:0] order_q[CTXS][SLOTS];
  logic [2:0] order_count[CTXS];
  logic [SLOT_W-1:0] order_front;
  logic [2:0] order_held;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      abort_hit[s] = abort_cmd && awaiting[s] && job_ctx[s] == abort_ctx && !queued[s] &&
          !(res_final && res_slot == SLOT_W'(s)) && !(turn_bad && turn_slot == SLOT_W'(s)) &&
          !(rq_push && rq_push_slot == SLOT_W'(s));
    end
    idle_abort = abort_cmd && !(job_start && job_start_ctx == abort_ctx);
    for (int s = 0; s < SLOTS; s++) begin
      if (awaiting[s] && job_ctx[s] == abort_ctx && !queued[s] && !must_abort[s]) begin
        idle_abort = 1'b0;
      end
    end
    order_front = order_q[job_ctx[rq_head]][0];
    order_held  = order_count[job_ctx[rq_head]];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awaiting   <= '0;
      ended      <= '0;
      queued     <= '0;
      must_abort <= '0;
      for (int c = 0; c < CTXS; c++) order_count[c] <= '0;
    end else begin
      must_abort <= must_abort | abort_hit;
      if (rq_push) queued[rq_push_slot] <= 1'b1;
      if (rec_fire) awaiting[rq_head] <= 1'b0;
      if (job_end) ended[job_end_slot] <= 1'b1;
      if (job_start) begin
        awaiting[job_start_slot]   <= 1'b1;
        ended[job_start_slot]      <= job_end;
        queued[job_start_slot]     <= 1'b0;
        must_abort[job_start_slot] <= abort_cmd && abort_ctx == job_start_ctx;
        job_ctx[job_start_slot]    <= job_start_ctx;
        job_tag[job_start_slot]    <= job_start_tag;
      end
      for (int c = 0; c < CTXS; c++) begin
        logic pop;
        logic add;
        pop = rec_fire && job_ctx[rq_head] == c[`BPB_CTX_W-1:0];
        add = job_start && job_start_ctx == c[`BPB_CTX_W-1:0];
        for (int i = 0; i < SLOTS; i++) begin
          if (add && 3'(i) == order_count[c] - 3'(pop)) order_q[c][i] <= job_start_slot;
          else if (pop && i < SLOTS - 1) order_q[c][i] <= order_q[c][i+1];
        end
        order_count[c] <= order_count[c] + 3'(add) - 3'(pop);
      end
    end
  end

  // Progress of a job alone in the block. The formal task gives every
  // neighbour one or two cycles to answer, while the real ones take up to a
  // whole decode, so here only the cycles in which the sequencer waits on no
  // neighbour are counted against the same bound.
  logic             mask_wait;
  logic             pass_wait;
  logic             load_wait;
  logic             post_wait;
  logic             neighbour_wait;
  logic [SLOTS-1:0] alone;
  logic [      5:0] own_age        [SLOTS];

  assign neighbour_wait = mask_wait || pass_wait || load_wait || replay_busy || dec_busy ||
      post_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_wait <= 1'b0;
      pass_wait <= 1'b0;
      load_wait <= 1'b0;
      post_wait <= 1'b0;
      alone     <= '0;
    end else begin
      if (job_req) mask_wait <= 1'b1;
      else if (job_ack) mask_wait <= 1'b0;
      if (pass_req) pass_wait <= 1'b1;
      else if (pass_ready) pass_wait <= 1'b0;
      if (load_start) load_wait <= 1'b1;
      else if (load_done) load_wait <= 1'b0;
      if (pass_end) post_wait <= 1'b1;
      else if (res_valid) post_wait <= 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        if (job_start && job_start_slot == SLOT_W'(s)) begin
          alone[s] <= awaiting == '0 && !abort_cmd && m_axis_tready;
        end else if (job_start || abort_cmd || !m_axis_tready ||
                     job_ack && job_num_hyp > `BPB_PASS_CNT_W'(PROGRESS_PASSES)) begin
          alone[s] <= 1'b0;
        end
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (job_start && job_start_slot == SLOT_W'(s)) own_age[s] <= '0;
      else if (awaiting[s] && ended[s] && !neighbour_wait && own_age[s] != '1) begin
        own_age[s] <= own_age[s] + 6'd1;
      end
    end
  end

  // verilog_format: off
  // Neighbour rules
  m_start_free: assume property (@(posedge clk) disable iff (off)
      job_start |-> !owned[job_start_slot] && !streaming)
    else $error("%m: job_start on an owned slot or inside a job");

  m_end_streaming: assume property (@(posedge clk) disable iff (off)
      job_end |-> streaming && job_end_slot == stream_slot ||
                  job_start && job_end_slot == job_start_slot)
    else $error("%m: job_end for slot %0d, which is not streaming", job_end_slot);

  // One record per accepted job, and the slot outlives it
  a_record_of_job: assert property (@(posedge clk) disable iff (off)
      rec_fire |-> awaiting[rq_head])
    else $error("%m: record of slot %0d, which has no job waiting", rq_head);

  a_push_once: assert property (@(posedge clk) disable iff (off)
      rq_push |-> awaiting[rq_push_slot] && !queued[rq_push_slot] && !rq_full)
    else $error("%m: record of slot %0d pushed twice or into a full queue", rq_push_slot);

  a_release_after_record: assert property (@(posedge clk) disable iff (off)
      slot_release |-> owned[slot_release_idx] && !awaiting[slot_release_idx] &&
                       ended[slot_release_idx])
    else $error("%m: slot %0d released before its record and tlast", slot_release_idx);

  // m_axis rules
  a_tvalid_held: assert property (@(posedge clk) disable iff (off)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(m_axis_tdata))
    else $error("%m: record withdrawn or changed before tready");

  a_record_shape: assert property (@(posedge clk) disable iff (off)
      m_axis_tvalid |-> m_axis_tlast &&
          m_axis_tdata[`BPB_REC_STATUS] >= `BPB_ST_DECODED &&
          m_axis_tdata[`BPB_REC_STATUS] <= `BPB_ST_MALFORMED &&
          m_axis_tdata[`BPB_REC_CTX] == job_ctx[rq_head] &&
          m_axis_tdata[`BPB_REC_TAG] == job_tag[rq_head])
    else $error("%m: record status, context or tag wrong for slot %0d", rq_head);

  // Records of one context in acceptance order
  a_context_order: assert property (@(posedge clk) disable iff (off)
      rec_fire |-> order_held != 0 && rq_head == order_front)
    else $error("%m: record of slot %0d overtakes slot %0d of its context", rq_head, order_front);

  // An abort ends every job of its context that it reaches
  a_abort_ends: assert property (@(posedge clk) disable iff (off)
      rec_fire && must_abort[rq_head] |-> rec_status == `BPB_ST_ABORTED)
    else $error("%m: job of slot %0d reached by an abort ended with status %0d", rq_head,
                rec_status);

  a_idle_abort_done: assert property (@(posedge clk) disable iff (off)
      idle_abort ##1 rst_n |=> rec_abort_done)
    else $error("%m: no rec_abort_done two cycles after an abort that ended no job");

  for (genvar s = 0; s < SLOTS; s++) begin : g_progress
    a_progress: assert property (@(posedge clk) disable iff (off)
        alone[s] && awaiting[s] |-> own_age[s] <= 6'(PROGRESS_LIMIT))
      else $error("%m: lone job of slot %0d still without a record %0d cycles after its tlast",
                  s, own_age[s]);
  end

  a_dec_start_idle: assert property (@(posedge clk) disable iff (off) dec_start |-> !dec_busy)
    else $error("%m: dec_start while the decoder is busy");
  // verilog_format: on

endmodule

bind bpb_seq bpb_seq_formal_chk u_formal_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_start       (job_start),
    .job_start_ctx   (job_start_ctx),
    .job_start_tag   (job_start_tag),
    .job_start_slot  (job_start_slot),
    .job_end         (job_end),
    .job_end_slot    (job_end_slot),
    .slot_release    (slot_release),
    .slot_release_idx(slot_release_idx),
    .abort_cmd       (abort_cmd),
    .abort_ctx       (abort_ctx),
    .job_req         (job_req),
    .job_ack         (job_ack),
    .job_num_hyp     (job_num_hyp),
    .pass_req        (pass_req),
    .pass_ready      (pass_ready),
    .load_start      (load_start),
    .load_done       (load_done),
    .replay_busy     (replay_busy),
    .dec_start       (dec_start),
    .dec_busy        (dec_busy),
    .pass_end        (pass_end),
    .res_valid       (res_valid),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (m_axis_tready),
    .m_axis_tdata    (m_axis_tdata),
    .m_axis_tlast    (m_axis_tlast),
    .rec_fire        (rec_fire),
    .rec_status      (rec_status),
    .rec_abort_done  (rec_abort_done),
    .rq_head         (rq_head),
    .rq_push         (push),
    .rq_push_slot    (push_slot),
    .rq_full         (rq_full),
    .res_final       (res_final),
    .res_slot        (res_slot),
    .turn_bad        (turn_bad),
    .turn_slot       (turn_slot)
);
