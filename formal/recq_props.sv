// Formal wrapper of bpb_seq_recq

`include "bpb_defs.vh"

module recq_props (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      push,
    input logic [                   `BPB_SLOT_W-1:0] push_slot,
    input logic [  `BPB_NUM_SLOTS*`BPB_STATUS_W-1:0] status_flat,
    input logic [     `BPB_NUM_SLOTS*`BPB_CTX_W-1:0] ctx_flat,
    input logic [     `BPB_NUM_SLOTS*`BPB_TAG_W-1:0] tag_flat,
    input logic [     `BPB_NUM_SLOTS*`BPB_GEN_W-1:0] gen_flat,
    input logic [      `BPB_NUM_SLOTS*`BPB_NU_W-1:0] nu_flat,
    input logic [     `BPB_NUM_SLOTS*`BPB_HYP_W-1:0] hyp_flat,
    input logic [`BPB_NUM_SLOTS*`BPB_PASS_CNT_W-1:0] run_flat,
    input logic [`BPB_NUM_SLOTS*`BPB_PASS_CNT_W-1:0] acc_flat,
    input logic [      `BPB_NUM_SLOTS*`BPB_PM_W-1:0] metric_flat,
    input logic [     `BPB_NUM_SLOTS*`BPB_RES_W-1:0] fields_flat,
    input logic [                `BPB_NUM_SLOTS-1:0] abort_last,
    input logic                                      m_axis_tready
);

  localparam int DEPTH = `BPB_REC_QUEUE_DEPTH;
  localparam int SLOTS = `BPB_NUM_SLOTS;
  localparam int FIELDS_W = `BPB_STATUS_W + `BPB_CTX_W + `BPB_TAG_W + `BPB_GEN_W + `BPB_NU_W +
      `BPB_HYP_W + 2 * `BPB_PASS_CNT_W + `BPB_PM_W + `BPB_RES_W;

  logic                     full;
  logic [  `BPB_SLOT_W-1:0] head_slot;
  logic                     m_axis_tvalid;
  logic [   `BPB_REC_W-1:0] m_axis_tdata;
  logic                     m_axis_tlast;
  logic                     rec_fire;
  logic [`BPB_STATUS_W-1:0] rec_status;
  logic                     rec_abort_done;

  bpb_seq_recq u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .push          (push),
      .push_slot     (push_slot),
      .full          (full),
      .head_slot     (head_slot),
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
      .abort_last    (abort_last),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tlast  (m_axis_tlast),
      .rec_fire      (rec_fire),
      .rec_status    (rec_status),
      .rec_abort_done(rec_abort_done)
  );

  // Start in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // Reference queue of slot numbers, head in entry 0
  logic [`BPB_SLOT_W-1:0] model_q[DEPTH];
  logic [2:0] model_count;
  logic model_pop;
  logic [SLOTS-1:0] queued;

  assign model_pop = rec_fire;

  always @(*) begin
    queued = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (i < model_count) queued[model_q[i]] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      model_count <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (push && 3'(i) == model_count - 3'(model_pop)) begin
          model_q[i] <= push_slot;
        end else if (model_pop && i < DEPTH - 1) begin
          model_q[i] <= model_q[i+1];
        end
      end
      model_count <= model_count + 3'(push) - 3'(model_pop);
    end
  end

  // The producer pushes only into a queue with room, and a queued slot keeps its fields.
  logic [FIELDS_W-1:0] slot_fields [SLOTS];
  logic [FIELDS_W-1:0] past_fields [SLOTS];
  logic [   SLOTS-1:0] past_queued;
  logic                past_rst_n;

  always @(*) begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_fields[s] = {
        status_flat[s*`BPB_STATUS_W+:`BPB_STATUS_W],
        ctx_flat[s*`BPB_CTX_W+:`BPB_CTX_W],
        tag_flat[s*`BPB_TAG_W+:`BPB_TAG_W],
        gen_flat[s*`BPB_GEN_W+:`BPB_GEN_W],
        nu_flat[s*`BPB_NU_W+:`BPB_NU_W],
        hyp_flat[s*`BPB_HYP_W+:`BPB_HYP_W],
        run_flat[s*`BPB_PASS_CNT_W+:`BPB_PASS_CNT_W],
        acc_flat[s*`BPB_PASS_CNT_W+:`BPB_PASS_CNT_W],
        metric_flat[s*`BPB_PM_W+:`BPB_PM_W],
        fields_flat[s*`BPB_RES_W+:`BPB_RES_W]
      };
    end
  end

  always @(posedge clk) begin
    past_rst_n  <= rst_n;
    past_queued <= queued & ~({SLOTS{rec_fire}} & (SLOTS'(1) << head_slot));
    for (int s = 0; s < SLOTS; s++) past_fields[s] <= slot_fields[s];
  end

  always @(*) begin
    if (rst_n) assume (!(push && full));
    if (started && past_rst_n && rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (past_queued[s]) assume (slot_fields[s] == past_fields[s]);
      end
    end
  end

  // Stream
  logic                  past_wait;
  logic [`BPB_REC_W-1:0] past_tdata;

  always @(posedge clk) begin
    past_wait  <= rst_n && m_axis_tvalid && !m_axis_tready;
    past_tdata <= m_axis_tdata;
  end

  // Queue state against the reference, which makes the proof inductive
  always @(*) begin
    if (started && rst_n) begin
      assert (u_dut.count_reg == model_count);
      assert (u_dut.valid_reg == (model_count != 3'd0));
      assert (2'(u_dut.wr_ptr_reg - u_dut.rd_ptr_reg) == model_count[1:0]);
      for (int i = 0; i < DEPTH; i++) begin
        if (i < model_count) assert (u_dut.entry_reg[2'(u_dut.rd_ptr_reg+2'(i))] == model_q[i]);
      end
    end
  end

  always @(*) begin
    if (!rst_n) assert (!m_axis_tvalid);
    if (rst_n) begin
      // Records leave in push order, none lost or repeated
      assert (m_axis_tvalid == (model_count != 3'd0));
      if (m_axis_tvalid) assert (head_slot == model_q[0]);
      assert (model_count <= 3'(DEPTH));
      // A full queue is one holding four records, so the producer stops
      assert (full == (model_count == 3'(DEPTH)));
      // AXI-Stream rules
      if (started && past_wait) begin
        assert (m_axis_tvalid);
        assert (m_axis_tdata == past_tdata);
      end
      assert (m_axis_tlast);
      assert (rec_fire == (m_axis_tvalid && m_axis_tready));
      // The record is the head slot's
      if (m_axis_tvalid) begin
        assert (m_axis_tdata[`BPB_REC_STATUS] ==
                status_flat[model_q[0]*`BPB_STATUS_W+:`BPB_STATUS_W]);
        assert (m_axis_tdata[`BPB_REC_CTX] == ctx_flat[model_q[0]*`BPB_CTX_W+:`BPB_CTX_W]);
        assert (m_axis_tdata[`BPB_REC_TAG] == tag_flat[model_q[0]*`BPB_TAG_W+:`BPB_TAG_W]);
        assert (m_axis_tdata[`BPB_REC_GEN] == gen_flat[model_q[0]*`BPB_GEN_W+:`BPB_GEN_W]);
      end
      assert (rec_abort_done == (rec_fire && abort_last[model_q[0]]));
    end
  end

endmodule
