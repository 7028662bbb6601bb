// Bound checks on bpb_seq

`include "bpb_defs.vh"

module bpb_seq_chk (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                job_start,
    input logic [              `BPB_CTX_W-1:0] job_start_ctx,
    input logic [              `BPB_TAG_W-1:0] job_start_tag,
    input logic [             `BPB_SLOT_W-1:0] job_start_slot,
    input logic                                job_end,
    input logic [             `BPB_SLOT_W-1:0] job_end_slot,
    input logic [`BPB_NUM_SLOTS*`BPB_JD_W-1:0] slot_desc_flat,
    input logic                                slot_release,
    input logic [             `BPB_SLOT_W-1:0] slot_release_idx,
    input logic                                abort_cmd,
    input logic                                job_req,
    input logic                                job_ack,
    input logic [         `BPB_PASS_CNT_W-1:0] job_num_hyp,
    input logic                                pass_req,
    input logic                                pass_half,
    input logic                                pass_ready,
    input logic                                load_start,
    input logic                                load_done,
    input logic                                replay_start,
    input logic                                replay_busy,
    input logic                                dec_start,
    input logic                                dec_half,
    input logic                                dec_abort,
    input logic                                dec_busy,
    input logic                                pass_end,
    input logic                                res_valid,
    input logic                                res_half,
    input logic                                m_axis_tvalid,
    input logic                                m_axis_tready,
    input logic [              `BPB_REC_W-1:0] m_axis_tdata,
    input logic                                m_axis_tlast,
    input logic                                rec_fire,
    input logic [           `BPB_STATUS_W-1:0] rec_status,
    input logic                                rec_abort_done,
    // internal state
    input logic [                         5:0] half_state_flat,
    input logic [                         1:0] half_drop,
    input logic [             `BPB_SLOT_W-1:0] load_slot,
    input logic [             `BPB_SLOT_W-1:0] rq_head,
    input logic                                rq_push,
    input logic                                rq_full
);

  // Checks hold off until a first reset has been applied, because the design
  // and the registers here start from a random state.
  logic reset_seen;
  wire  armed = rst_n && reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  localparam int SLOTS = `BPB_NUM_SLOTS;
  // A dropped load that started in the access cycle of an ABORT write ends 74
  // cycles later, 71 after the job's ABORTED record, and the slot is released
  // two cycles after that. Up to three lower slots can win the one release a
  // cycle first.
  localparam int RELEASE_LIMIT = 76;
  localparam logic [2:0] HALF_FREE = 3'd0;
  localparam logic [2:0] HALF_LOADING = 3'd1;
  localparam logic [2:0] HALF_FULL = 3'd2;
  localparam logic [2:0] HALF_DECODING = 3'd3;
  localparam logic [2:0] HALF_CHECKING = 3'd4;

  // Per-slot record of what the job showed at its first beat
  logic [              31:0] accepted_reg;
  logic [              31:0] records_reg;
  logic [         SLOTS-1:0] live_reg;
  logic [         SLOTS-1:0] ended_reg;
  logic [         SLOTS-1:0] recorded_reg;
  logic [         SLOTS-1:0] desc_taken_reg;
  logic [              31:0] order_reg     [SLOTS];
  logic [  `BPB_CTX_W-1:0]   ctx_reg       [SLOTS];
  logic [  `BPB_TAG_W-1:0]   tag_reg       [SLOTS];
  logic [  `BPB_GEN_W-1:0]   gen_reg       [SLOTS];
  logic                      mask_busy_reg;
  logic                      pass_busy_reg;
  logic                      load_busy_reg;
  logic [ `BPB_SLOT_W-1:0]   load_slot_reg;
  logic [         SLOTS-1:0] free_ready;
  logic [               3:0] free_wait_reg [SLOTS];
  logic [               6:0] hold_wait_reg [SLOTS];
  logic [               6:0] longest_wait_reg;
  logic [               6:0] longest_wait_next;
  logic [1:0][         2:0] half_state;
  logic                      older_waiting;

  // Only the generation of a descriptor is checked here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [`BPB_GEN_W-1:0] desc_gen(int slot);
    logic [`BPB_JD_W-1:0] desc;
    desc = slot_desc_flat[slot*`BPB_JD_W+:`BPB_JD_W];
    return desc[`BPB_JD_GEN];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign half_state[0] = half_state_flat[2:0];
  assign half_state[1] = half_state_flat[5:3];

  always_comb begin
    older_waiting = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (live_reg[s] && !recorded_reg[s] && s != int'(rq_head) &&
          ctx_reg[s] == ctx_reg[rq_head] && order_reg[s] < order_reg[rq_head]) begin
        older_waiting = 1'b1;
      end
    end
  end

  // A slot that could be freed: record gone, tlast seen, no load of it running
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      free_ready[s] = live_reg[s] && recorded_reg[s] && ended_reg[s] &&
          !(load_busy_reg && int'(load_slot_reg) == s);
    end
  end

  // Longest release wait of the run, kept over resets
  initial longest_wait_reg = '0;

  always_comb begin
    longest_wait_next = longest_wait_reg;
    for (int s = 0; s < SLOTS; s++) begin
      if (hold_wait_reg[s] > longest_wait_next) longest_wait_next = hold_wait_reg[s];
    end
  end

  always @(posedge clk) begin
    if (armed) longest_wait_reg <= longest_wait_next;
  end

  final $display("bpb_seq_chk: longest slot release wait %0d cycles", longest_wait_reg);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        free_wait_reg[s] <= '0;
        hold_wait_reg[s] <= '0;
      end
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (!free_ready[s]) free_wait_reg[s] <= '0;
        else if (free_wait_reg[s] != '1) free_wait_reg[s] <= free_wait_reg[s] + 1'b1;
        if (!(live_reg[s] && recorded_reg[s] && ended_reg[s])) hold_wait_reg[s] <= '0;
        else if (hold_wait_reg[s] != '1) hold_wait_reg[s] <= hold_wait_reg[s] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_reg   <= '0;
      records_reg    <= '0;
      live_reg       <= '0;
      ended_reg      <= '0;
      recorded_reg   <= '0;
      desc_taken_reg <= '0;
      mask_busy_reg  <= 1'b0;
      pass_busy_reg  <= 1'b0;
      load_busy_reg  <= 1'b0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (live_reg[s] && !desc_taken_reg[s]) begin
          gen_reg[s]        <= desc_gen(s);
          desc_taken_reg[s] <= 1'b1;
        end
      end
      if (job_start) begin
        accepted_reg                   <= accepted_reg + 1;
        live_reg[job_start_slot]       <= 1'b1;
        ended_reg[job_start_slot]      <= job_end && job_end_slot == job_start_slot;
        recorded_reg[job_start_slot]   <= 1'b0;
        desc_taken_reg[job_start_slot] <= 1'b0;
        order_reg[job_start_slot]      <= accepted_reg;
        ctx_reg[job_start_slot]        <= job_start_ctx;
        tag_reg[job_start_slot]        <= job_start_tag;
      end
      if (job_end && !(job_start && job_end_slot == job_start_slot)) begin
        ended_reg[job_end_slot] <= 1'b1;
      end
      if (rec_fire) begin
        records_reg           <= records_reg + 1;
        recorded_reg[rq_head] <= 1'b1;
      end
      if (slot_release) begin
        live_reg[slot_release_idx] <= 1'b0;
      end
      if (job_req) mask_busy_reg <= 1'b1;
      else if (job_ack) mask_busy_reg <= 1'b0;
      if (pass_req) pass_busy_reg <= 1'b1;
      else if (pass_ready) pass_busy_reg <= 1'b0;
      if (load_start) load_busy_reg <= 1'b1;
      else if (load_done) load_busy_reg <= 1'b0;
      if (load_start) load_slot_reg <= load_slot;
    end
  end

  // Output stream
  a_tvalid_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !m_axis_tvalid)
  else $error("%m: m_axis_tvalid high in reset");

  a_tdata_stable :
  assert property (@(posedge clk) disable iff (!armed)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(m_axis_tdata))
  else $error("%m: record changed or withdrawn while waiting");

  a_tdata_idle_zero :
  assert property (@(posedge clk) disable iff (!armed) !m_axis_tvalid |-> m_axis_tdata == '0)
  else $error("%m: m_axis_tdata not zero while m_axis_tvalid is low");

  a_tlast :
  assert property (@(posedge clk) disable iff (!armed) m_axis_tvalid |-> m_axis_tlast)
  else $error("%m: tlast low on a record");

  a_fire :
  assert property (@(posedge clk) disable iff (!armed) rec_fire == (m_axis_tvalid && m_axis_tready))
  else $error("%m: rec_fire is not the handshake");

  a_status :
  assert property (@(posedge clk) disable iff (!armed)
      rec_fire |-> rec_status == m_axis_tdata[`BPB_REC_STATUS])
  else $error("%m: rec_status differs from the record");

  // An abort that ends no job reports done two cycles after the write.
  a_abort_done :
  assert property (@(posedge clk) disable iff (!armed)
      rec_abort_done |-> (rec_fire && m_axis_tdata[`BPB_REC_STATUS] == `BPB_ST_ABORTED) ||
                         $past(abort_cmd, 2))
  else $error("%m: rec_abort_done with no ABORTED record leaving and no abort just before");

  // One record per job, after its first beat, in acceptance order per context
  a_records_bounded :
  assert property (@(posedge clk) disable iff (!armed) records_reg <= accepted_reg)
  else $error("%m: more records than jobs");

  a_record_of_live_job :
  assert property (@(posedge clk) disable iff (!armed)
      rec_fire |-> live_reg[rq_head] && !recorded_reg[rq_head])
  else $error("%m: record of slot %0d, which has no job waiting for one", rq_head);

  a_record_order :
  assert property (@(posedge clk) disable iff (!armed) rec_fire |-> !older_waiting)
  else $error("%m: record of slot %0d overtakes an older job of its context", rq_head);

  a_record_identity :
  assert property (@(posedge clk) disable iff (!armed)
      rec_fire |-> m_axis_tdata[`BPB_REC_CTX] == ctx_reg[rq_head] &&
                   m_axis_tdata[`BPB_REC_TAG] == tag_reg[rq_head] &&
                   m_axis_tdata[`BPB_REC_GEN] == gen_reg[rq_head])
  else $error("%m: record does not carry its job's context, tag and generation");

  a_release_after_record :
  assert property (@(posedge clk) disable iff (!armed)
      slot_release |-> live_reg[slot_release_idx] && recorded_reg[slot_release_idx] &&
                       ended_reg[slot_release_idx])
  else $error("%m: slot %0d released before its record and tlast", slot_release_idx);

  a_release_after_load :
  assert property (@(posedge clk) disable iff (!armed)
      slot_release |-> !(load_busy_reg && load_slot_reg == slot_release_idx))
  else $error("%m: slot %0d released while a load reads it", slot_release_idx);

  // Four slots can wait at most a few cycles for the one release per cycle.
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    a_release_prompt :
    assert property (@(posedge clk) disable iff (!armed) free_wait_reg[s] < 4'd6)
    else $error("%m: slot %0d kept after its record, tlast and loads", s);

    a_release_limit :
    assert property (@(posedge clk) disable iff (!armed) int'(hold_wait_reg[s]) <= RELEASE_LIMIT)
    else $error("%m: slot %0d kept more than %0d cycles after its record and tlast", s, RELEASE_LIMIT);
  end

  a_start_free_slot :
  assert property (@(posedge clk) disable iff (!armed) job_start |-> !live_reg[job_start_slot])
  else $error("%m: first beat on owned slot %0d", job_start_slot);

  a_queue_overflow :
  assert property (@(posedge clk) disable iff (!armed) !(rq_push && rq_full))
  else $error("%m: record queue overflow");

  // Handshakes with the neighbours
  a_job_req_alone :
  assert property (@(posedge clk) disable iff (!armed) job_req |-> !mask_busy_reg && !load_busy_reg)
  else $error("%m: job_req while a job is planned or a load runs");

  a_num_hyp :
  assert property (@(posedge clk) disable iff (!armed)
      job_ack |-> job_num_hyp >= 1 && job_num_hyp <= `BPB_HYP_MAX)
  else $error("%m: job_num_hyp %0d out of range", job_num_hyp);

  a_pass_req_alone :
  assert property (@(posedge clk) disable iff (!armed)
      pass_req |-> !pass_busy_reg && !load_busy_reg && !mask_busy_reg)
  else $error("%m: pass_req while a pass is prepared or loaded");

  a_load_alone :
  assert property (@(posedge clk) disable iff (!armed) load_start |-> !load_busy_reg)
  else $error("%m: load_start while a load runs");

  a_replay_idle :
  assert property (@(posedge clk) disable iff (!armed) replay_start |-> !replay_busy)
  else $error("%m: replay_start while the replay is busy");

  a_dec_start_idle :
  assert property (@(posedge clk) disable iff (!armed) dec_start |-> !dec_busy && !dec_abort)
  else $error("%m: dec_start while the decoder is busy or stopping");

  // Half states
  for (genvar h = 0; h < 2; h++) begin : g_half
    a_state_known :
    assert property (@(posedge clk) disable iff (!armed) half_state[h] <= HALF_CHECKING)
    else $error("%m: half %0d in unknown state %0d", h, half_state[h]);

    a_from_free :
    assert property (@(posedge clk) disable iff (!armed)
        half_state[h] == HALF_FREE |=> half_state[h] inside {HALF_FREE, HALF_LOADING})
    else $error("%m: half %0d left FREE for state %0d", h, half_state[h]);

    a_from_loading :
    assert property (@(posedge clk) disable iff (!armed)
        half_state[h] == HALF_LOADING |=> half_state[h] inside {HALF_LOADING, HALF_FULL, HALF_FREE})
    else $error("%m: half %0d left LOADING for state %0d", h, half_state[h]);

    a_from_full :
    assert property (@(posedge clk) disable iff (!armed)
        half_state[h] == HALF_FULL |=> half_state[h] inside {HALF_FULL, HALF_DECODING, HALF_FREE})
    else $error("%m: half %0d left FULL for state %0d", h, half_state[h]);

    a_from_decoding :
    assert property (@(posedge clk) disable iff (!armed)
        half_state[h] == HALF_DECODING |=> half_state[h] inside {HALF_DECODING, HALF_CHECKING, HALF_FREE})
    else $error("%m: half %0d left DECODING for state %0d", h, half_state[h]);

    a_from_checking :
    assert property (@(posedge clk) disable iff (!armed)
        half_state[h] == HALF_CHECKING |=> half_state[h] inside {HALF_CHECKING, HALF_FREE})
    else $error("%m: half %0d left CHECKING for state %0d", h, half_state[h]);

    // The descriptor of a half is written only when the half was free.
    a_pass_req_on_free :
    assert property (@(posedge clk) disable iff (!armed)
        pass_req && pass_half == h |-> half_state[h] == HALF_LOADING && $past(half_state[h]) == HALF_FREE)
    else $error("%m: pass_req on half %0d, which was not free", h);

    a_checking_freed_by_result :
    assert property (@(posedge clk) disable iff (!armed)
        half_state[h] == HALF_CHECKING && !(res_valid && res_half == h) |=> half_state[h] != HALF_FREE)
    else $error("%m: half %0d freed before bpb_post reported its pass", h);

    a_decoding_freed_when_stopped :
    assert property (@(posedge clk) disable iff (!armed)
        half_state[h] == HALF_DECODING && !(half_drop[h] && !dec_busy) |=> half_state[h] != HALF_FREE)
    else $error("%m: half %0d freed while its pass still decodes", h);

    a_dec_start_full :
    assert property (@(posedge clk) disable iff (!armed)
        dec_start && dec_half == h |-> half_state[h] == HALF_DECODING && $past(half_state[h]) == HALF_FULL)
    else $error("%m: dec_start on half %0d, which was not full", h);

    a_result_checking :
    assert property (@(posedge clk) disable iff (!armed)
        res_valid && res_half == h |-> half_state[h] == HALF_CHECKING)
    else $error("%m: result for half %0d, which is not being checked", h);
  end

  a_one_decoding :
  assert property (@(posedge clk) disable iff (!armed)
      !(half_state[0] == HALF_DECODING && half_state[1] == HALF_DECODING))
  else $error("%m: both halves decoding");

  a_pass_end_decoding :
  assert property (@(posedge clk) disable iff (!armed)
      pass_end |-> half_state[0] == HALF_DECODING || half_state[1] == HALF_DECODING)
  else $error("%m: pass_end with no half decoding");

  a_controls_known :
  assert property (@(posedge clk) disable iff (!armed)
      !$isunknown({m_axis_tvalid, job_req, pass_req, load_start, replay_start, dec_start, dec_abort,
                   slot_release, rec_fire, rec_abort_done}))
  else $error("%m: control output unknown");

endmodule

bind bpb_seq bpb_seq_chk u_bpb_seq_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .job_start        (job_start),
    .job_start_ctx    (job_start_ctx),
    .job_start_tag    (job_start_tag),
    .job_start_slot   (job_start_slot),
    .job_end          (job_end),
    .job_end_slot     (job_end_slot),
    .slot_desc_flat   (slot_desc_flat),
    .slot_release     (slot_release),
    .slot_release_idx (slot_release_idx),
    .abort_cmd        (abort_cmd),
    .job_req          (job_req),
    .job_ack          (job_ack),
    .job_num_hyp      (job_num_hyp),
    .pass_req         (pass_req),
    .pass_half        (pass_half),
    .pass_ready       (pass_ready),
    .load_start       (load_start),
    .load_done        (load_done),
    .replay_start     (replay_start),
    .replay_busy      (replay_busy),
    .dec_start        (dec_start),
    .dec_half         (dec_half),
    .dec_abort        (dec_abort),
    .dec_busy         (dec_busy),
    .pass_end         (pass_end),
    .res_valid        (res_valid),
    .res_half         (res_half),
    .m_axis_tvalid    (m_axis_tvalid),
    .m_axis_tready    (m_axis_tready),
    .m_axis_tdata     (m_axis_tdata),
    .m_axis_tlast     (m_axis_tlast),
    .rec_fire         (rec_fire),
    .rec_status       (rec_status),
    .rec_abort_done   (rec_abort_done),
    .half_state_flat  ({half_state_reg[1], half_state_reg[0]}),
    .half_drop        (half_drop_reg),
    .load_slot        (ls_slot),
    .rq_head          (rq_head),
    .rq_push          (push),
    .rq_full          (rq_full)
);
