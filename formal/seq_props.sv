// Formal wrapper of bpb_seq with its neighbours as free responders

`include "bpb_defs.vh"

module seq_props (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                job_start,
    input logic [              `BPB_CTX_W-1:0] job_start_ctx,
    input logic [              `BPB_TAG_W-1:0] job_start_tag,
    input logic [             `BPB_SLOT_W-1:0] job_start_slot,
    input logic                                job_end,
    input logic [             `BPB_SLOT_W-1:0] job_end_slot,
    input logic                                job_end_malformed,
    input logic [`BPB_NUM_SLOTS*`BPB_JD_W-1:0] slot_desc_flat,
    input logic                                abort_cmd,
    input logic [              `BPB_CTX_W-1:0] abort_ctx,
    input logic [            `BPB_NUM_CTX-1:0] store_clear,
    input logic                                job_ack,
    input logic [         `BPB_PASS_CNT_W-1:0] job_num_hyp,
    input logic                                pass_ready,
    input logic [               `BPB_NU_W-1:0] pass_nu,
    input logic                                pass_store_wr,
    input logic                                load_done,
    input logic                                replay_finish,
    input logic                                dec_finish,
    input logic                                dec_quiet,
    input logic                                res_valid,
    input logic                                res_accept,
    input logic [               `BPB_PM_W-1:0] res_metric,
    input logic [              `BPB_RES_W-1:0] res_fields,
    input logic                                m_axis_tready
);

  localparam int SLOTS = `BPB_NUM_SLOTS;
  localparam int CTXS = `BPB_NUM_CTX;
  localparam int SLOT_W = `BPB_SLOT_W;
  // Longest wait of a responder in the progress task, and most passes per job
  localparam int WAIT = 2;
`ifdef PROGRESS_PASSES
  localparam int MAX_PASSES = `PROGRESS_PASSES;
`else
  localparam int MAX_PASSES = 2;
`endif

  logic                     slot_release;
  logic [       SLOT_W-1:0] slot_release_idx;
  logic [         CTXS-1:0] clear_req;
  logic                     inval_req;
  logic [   `BPB_CTX_W-1:0] inval_ctx;
  logic [        SLOTS-1:0] inval_slots;
  logic                     job_req;
  logic [    `BPB_JD_W-1:0] job_desc;
  logic                     pass_req;
  logic [   `BPB_HYP_W-1:0] pass_index;
  logic                     pass_half;
  logic                     load_start;
  logic                     load_half;
  logic [   `BPB_CTX_W-1:0] load_ctx;
  logic [   `BPB_TAG_W-1:0] load_tag;
  logic [   `BPB_GEN_W-1:0] load_gen;
  logic                     load_store_wr;
  logic                     replay_start;
  logic [       SLOT_W-1:0] replay_slot;
  logic [    `BPB_NU_W-1:0] replay_nu;
  logic [  `BPB_CELL_W-1:0] replay_cell;
  logic                     replay_busy;
  logic                     dec_start;
  logic                     dec_half;
  logic                     dec_abort;
  logic                     dec_busy;
  logic                     pass_end;
  logic                     res_half;
  logic                     m_axis_tvalid;
  logic [   `BPB_REC_W-1:0] m_axis_tdata;
  logic                     m_axis_tlast;
  logic                     rec_fire;
  logic [`BPB_STATUS_W-1:0] rec_status;
  logic                     rec_abort_done;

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

  // Start in reset and stay out of it
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == started);

  // bpb_regs and bpb_ingest: a job starts on a slot that is not owned, one
  // job streams at a time, and a descriptor holds while its slot is owned.
  logic [    SLOTS-1:0] owned;
  logic                 streaming;
  logic [   SLOT_W-1:0] stream_slot;
  logic [`BPB_JD_W-1:0] past_desc   [SLOTS];
  logic [    SLOTS-1:0] desc_held;

  always @(posedge clk) begin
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
    for (int s = 0; s < SLOTS; s++) begin
      past_desc[s] <= slot_desc_flat[s*`BPB_JD_W+:`BPB_JD_W];
      desc_held[s] <= rst_n && owned[s] && !(job_start && job_start_slot == SLOT_W'(s));
    end
  end

  // Small sizes: two contexts, one tag bit, and only the descriptor fields
  // that steer the sequencer (search mode and clear mark). Result data is
  // one bit of fields and two bits of metric.
  logic [`BPB_JD_W-1:0] desc_used;

  always @(*) begin
    desc_used = '0;
    desc_used[`BPB_JD_SEARCH] = 1'b1;
    desc_used[`BPB_JD_CLEAR] = 1'b1;
    assume (job_start_ctx < 2 && abort_ctx < 2);
    assume (job_start_tag < 2);
    for (int s = 0; s < SLOTS; s++) begin
      assume ((slot_desc_flat[s*`BPB_JD_W+:`BPB_JD_W] & ~desc_used) == '0);
    end
    assume (res_fields < 2 && res_metric < 4);
  end

  always @(*) begin
    if (job_start) assume (!owned[job_start_slot] && !streaming);
    if (job_end) begin
      assume (streaming && job_end_slot == stream_slot ||
              job_start && job_end_slot == job_start_slot);
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (started && desc_held[s] && owned[s]) begin
        assume (slot_desc_flat[s*`BPB_JD_W+:`BPB_JD_W] == past_desc[s]);
      end
    end
  end

  // bpb_mask answers each request once, at least a cycle later
  logic job_wait;
  logic pass_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_wait  <= 1'b0;
      pass_wait <= 1'b0;
    end else begin
      if (job_req) job_wait <= 1'b1;
      else if (job_ack) job_wait <= 1'b0;
      if (pass_req) pass_wait <= 1'b1;
      else if (pass_ready) pass_wait <= 1'b0;
    end
  end

  always @(*) begin
    assume (job_ack == job_wait);
    if (job_ack) assume (job_num_hyp >= 1 && job_num_hyp <= MAX_PASSES);
    assume (pass_ready == pass_wait);
  end

  // bpb_ingest replays and bpb_rrc loads: the replay is busy from the cycle
  // after its start until it finishes, and the load is done after that.
  logic replay_run;
  logic load_wait;
  logic load_replayed;

  assign replay_busy = replay_run;

  always @(posedge clk) begin
    if (!rst_n) begin
      replay_run    <= 1'b0;
      load_wait     <= 1'b0;
      load_replayed <= 1'b0;
    end else begin
      if (replay_start) replay_run <= 1'b1;
      else if (replay_finish) replay_run <= 1'b0;
      if (load_start) begin
        load_wait     <= 1'b1;
        load_replayed <= 1'b0;
      end else if (load_done) begin
        load_wait <= 1'b0;
      end
      if (replay_start) load_replayed <= 1'b1;
    end
  end

  always @(*) begin
    assume (replay_finish == replay_run);
    assume (load_done == (load_wait && load_replayed && !replay_run && !replay_start));
  end

  // bpb_scd: busy from the cycle after dec_start through pass_end, or until
  // an abort has taken effect. A pass whose last leaf is answered in the
  // abort cycle still ends.
  localparam logic [1:0] DEC_IDLE = 2'd0;
  localparam logic [1:0] DEC_RUN = 2'd1;
  localparam logic [1:0] DEC_END = 2'd2;
  localparam logic [1:0] DEC_STOP = 2'd3;

  logic [1:0] dec_state;
  logic       dec_half_seen;
  logic       post_wait;
  logic       post_half;

  assign dec_busy = dec_state != DEC_IDLE;
  assign pass_end = dec_state == DEC_END;
  assign res_half = post_half;

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_state <= DEC_IDLE;
      post_wait <= 1'b0;
    end else begin
      case (dec_state)
        DEC_IDLE: if (dec_start) dec_state <= DEC_RUN;
        DEC_RUN: begin
          if (dec_finish) dec_state <= DEC_END;
          else if (dec_abort) dec_state <= DEC_STOP;
        end
        DEC_END:  dec_state <= DEC_IDLE;
        default:  if (dec_quiet) dec_state <= DEC_IDLE;
      endcase
      if (pass_end) post_wait <= 1'b1;
      else if (res_valid) post_wait <= 1'b0;
    end
    if (dec_state == DEC_IDLE && dec_start) dec_half_seen <= dec_half;
    if (pass_end) post_half <= dec_half_seen;
  end

  // bpb_post reports each ended pass once, before the next pass can end.
  // Decoding, stopping and checking each take one or two cycles.
  logic dec_long;
  logic post_long;

  always @(posedge clk) begin
    dec_long  <= rst_n && dec_state != DEC_IDLE && dec_state != DEC_END &&
        !(dec_state == DEC_RUN && (dec_finish || dec_abort)) &&
        !(dec_state == DEC_STOP && dec_quiet);
    post_long <= rst_n && post_wait && !res_valid;
  end

  always @(*) begin
    if (dec_finish && dec_state == DEC_RUN) assume (!post_wait);
    if (res_valid) assume (post_wait);
    if (dec_long && dec_state == DEC_RUN && !post_wait) assume (dec_finish || dec_abort);
    if (dec_long && dec_state == DEC_STOP) assume (dec_quiet);
    if (post_long) assume (res_valid);
  end

  // Reference of the jobs in flight
  logic [SLOTS-1:0] awaiting;
  logic [SLOTS-1:0] ended;
  logic [SLOTS-1:0] queued;
  logic [`BPB_CTX_W-1:0] job_ctx[SLOTS];
  logic [`BPB_TAG_W-1:0] job_tag[SLOTS];
  logic [SLOTS-1:0] older[SLOTS];
  logic [SLOTS-1:0] must_abort;
  logic [SLOT_W-1:0] head;

  assign head = u_dut.rq_head;

  // Jobs an abort must end: accepted by the write cycle, record not yet in
  // the record queue, and not reaching their ending in the write cycle.
  logic [SLOTS-1:0] abort_hit;
  logic [SLOTS-1:0] ending_now;

  always @(*) begin
    for (int s = 0; s < SLOTS; s++) begin
      ending_now[s] = u_dut.res_final && u_dut.res_slot == SLOT_W'(s) ||
          u_dut.turn_bad && u_dut.turn_slot == SLOT_W'(s) ||
          u_dut.push && u_dut.push_slot == SLOT_W'(s);
      abort_hit[s] = abort_cmd && awaiting[s] && job_ctx[s] == abort_ctx && !queued[s] &&
          !ending_now[s];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      awaiting   <= '0;
      ended      <= '0;
      queued     <= '0;
      must_abort <= '0;
    end else begin
      must_abort <= must_abort | abort_hit;
      if (u_dut.push) queued[u_dut.push_slot] <= 1'b1;
      if (rec_fire) awaiting[head] <= 1'b0;
      if (job_end) ended[job_end_slot] <= 1'b1;
      if (job_start) begin
        for (int s = 0; s < SLOTS; s++) older[s][job_start_slot] <= 1'b0;
        awaiting[job_start_slot]   <= 1'b1;
        ended[job_start_slot]      <= job_end;
        queued[job_start_slot]     <= 1'b0;
        must_abort[job_start_slot] <= abort_cmd && abort_ctx == job_start_ctx;
        job_ctx[job_start_slot]    <= job_start_ctx;
        job_tag[job_start_slot]    <= job_start_tag;
        older[job_start_slot]      <= awaiting & ~(rec_fire ? SLOTS'(1) << head : '0);
      end
    end
  end

  // Records
  logic past_wait;
  logic [`BPB_REC_W-1:0] past_tdata;

  always @(posedge clk) begin
    past_wait  <= rst_n && m_axis_tvalid && !m_axis_tready;
    past_tdata <= m_axis_tdata;
  end

`ifdef SHORT_JOBS
  // One pass per job and no backpressure, which keeps the search short
  always @(*) begin
    assume (m_axis_tready);
    if (job_ack) assume (job_num_hyp == 1);
  end
`endif

`ifdef CHECK_ABORT_DONE
  // An abort that ends no job answers with rec_abort_done two cycles after
  // the write. A job ending in the write cycle makes the outcome free, so
  // such a command is not checked.
  logic idle_abort;
  logic [1:0] idle_abort_past = 2'b00;

  always @(*) begin
    idle_abort = abort_cmd && !(job_start && job_start_ctx == abort_ctx);
    for (int s = 0; s < SLOTS; s++) begin
      if (awaiting[s] && job_ctx[s] == abort_ctx && !queued[s] && !must_abort[s]) begin
        idle_abort = 1'b0;
      end
    end
  end

  always @(posedge clk) idle_abort_past <= {idle_abort_past[0], rst_n && idle_abort};

  always @(*) begin
    if (started && idle_abort_past[1]) assert (rec_abort_done);
  end
`endif

`ifdef CHECK_PROGRESS
  // A job alone in the block, with no abort and m_axis_tready high, leaves
  // its record within PROGRESS_LIMIT cycles of its tlast.
  localparam int PROGRESS_LIMIT = `PROGRESS_LIMIT;
  logic [5:0] job_age[SLOTS];

  always @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (!rst_n || job_start && job_start_slot == SLOT_W'(s)) job_age[s] <= '0;
      else if (awaiting[s] && ended[s] && job_age[s] != '1) job_age[s] <= job_age[s] + 6'd1;
    end
  end

  always @(*) begin
    assume (!abort_cmd && m_axis_tready);
    if (job_start) assume (awaiting == '0);
    if (started) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (awaiting[s]) assert (job_age[s] <= 6'(PROGRESS_LIMIT));
      end
    end
  end
`endif

`ifdef COVER_DEPTHS
  // Events that the bounded tasks must reach within their depths: a record
  // with a younger job of its context waiting, and on jobs that went through
  // the decoder a record, one held by backpressure, an abort that cuts a
  // running pass, an abort that ends no job while a pass decodes, and with
  // one pass per job two such records of one context.
  logic                    decoded_rec;
  logic [`BPB_NUM_CTX-1:0] decoded_seen;
  logic                    dec_abort_seen;
  logic                    idle_abort_seen;
  logic [             1:0] idle_abort_delay;
  logic                    same_ctx_waiting;

  assign decoded_rec = rec_fire && rec_status >= `BPB_ST_DECODED &&
      rec_status <= `BPB_ST_EXHAUSTED;

  always @(*) begin
    same_ctx_waiting = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (awaiting[s] && SLOT_W'(s) != head && job_ctx[s] == job_ctx[head]) same_ctx_waiting = 1'b1;
    end
    idle_abort_seen = abort_cmd && dec_busy && !(job_start && job_start_ctx == abort_ctx);
    for (int s = 0; s < SLOTS; s++) begin
      if (awaiting[s] && job_ctx[s] == abort_ctx && !queued[s] && !must_abort[s]) begin
        idle_abort_seen = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      decoded_seen     <= '0;
      dec_abort_seen   <= 1'b0;
      idle_abort_delay <= 2'b00;
    end else begin
      if (decoded_rec) decoded_seen[job_ctx[head]] <= 1'b1;
      if (dec_abort) dec_abort_seen <= 1'b1;
      idle_abort_delay <= {idle_abort_delay[0], idle_abort_seen};
    end
  end

  always @(*) begin
    if (started) begin
`ifdef SHORT_JOBS
      cover (decoded_rec && decoded_seen[job_ctx[head]]);
`else
      cover (rec_fire && same_ctx_waiting);
      cover (decoded_rec);
      cover (decoded_rec && past_wait);
      cover (rec_fire && must_abort[head] && dec_abort_seen);
      cover (idle_abort_delay[1] && rec_abort_done);
`endif
    end
  end
`endif

  always @(*) begin
    if (started) begin
`ifdef CHECK_RECORDS
      // One record per accepted job, and the slot outlives it
      if (rec_fire) assert (awaiting[head]);
      if (u_dut.push) assert (awaiting[u_dut.push_slot] && !queued[u_dut.push_slot]);
      if (u_dut.push) assert (!u_dut.rq_full);
      if (slot_release) assert (!awaiting[slot_release_idx] && ended[slot_release_idx]);
      if (slot_release) assert (owned[slot_release_idx]);
`endif
`ifdef CHECK_STREAM
      // m_axis rules
      if (past_wait) assert (m_axis_tvalid && m_axis_tdata == past_tdata);
      if (m_axis_tvalid) begin
        assert (m_axis_tlast);
        assert (m_axis_tdata[`BPB_REC_STATUS] >= `BPB_ST_DECODED &&
                m_axis_tdata[`BPB_REC_STATUS] <= `BPB_ST_MALFORMED);
        assert (m_axis_tdata[`BPB_REC_CTX] == job_ctx[head]);
        assert (m_axis_tdata[`BPB_REC_TAG] == job_tag[head]);
      end
`endif
`ifdef CHECK_ORDER
      // Records of one context in acceptance order
      if (rec_fire) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (awaiting[s] && older[head][s]) assert (job_ctx[s] != job_ctx[head]);
        end
      end
`endif
`ifdef CHECK_ABORT
      // An abort ends every job of its context that it reaches
      if (rec_fire && must_abort[head]) assert (rec_status == `BPB_ST_ABORTED);
`endif
`ifdef CHECK_DECODER
      if (dec_start) assert (dec_state == DEC_IDLE);
`endif
    end
  end

endmodule
