// Record queue properties of the formal proof, for simulation

`include "bpb_defs.vh"

module bpb_seq_recq_formal_chk (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    push,
    input logic [                 `BPB_SLOT_W-1:0] push_slot,
    input logic                                    full,
    input logic [                 `BPB_SLOT_W-1:0] head_slot,
    input logic [`BPB_NUM_SLOTS*`BPB_STATUS_W-1:0] status_flat,
    input logic [   `BPB_NUM_SLOTS*`BPB_CTX_W-1:0] ctx_flat,
    input logic [   `BPB_NUM_SLOTS*`BPB_TAG_W-1:0] tag_flat,
    input logic [   `BPB_NUM_SLOTS*`BPB_GEN_W-1:0] gen_flat,
    input logic [              `BPB_NUM_SLOTS-1:0] abort_last,
    input logic                                    m_axis_tvalid,
    input logic                                    m_axis_tready,
    input logic [                  `BPB_REC_W-1:0] m_axis_tdata,
    input logic                                    m_axis_tlast,
    input logic                                    rec_fire,
    input logic                                    rec_abort_done,
    // internal state
    input logic [                             2:0] count,
    input logic                                    valid,
    input logic [                             1:0] rd_ptr,
    input logic [                             1:0] wr_ptr,
    input logic [                 `BPB_SLOT_W-1:0] entry         [`BPB_REC_QUEUE_DEPTH]
);

  localparam int DEPTH = `BPB_REC_QUEUE_DEPTH;

  // Checks start at the first reset, because the state before it is random
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT
  logic off;

  assign off = rst_n !== 1'b1 || !reset_seen;

  always @(posedge clk) if (rst_n === 1'b0) reset_seen <= 1'b1;

  // Reference queue of slot numbers, head in entry 0
  logic [`BPB_SLOT_W-1:0] model_q     [DEPTH];
  logic [            2:0] model_count;
  logic [`BPB_SLOT_W-1:0] model_head;

  assign model_head = model_q[0];

  logic state_ok;

  always_comb begin
    state_ok = count == model_count && valid == (model_count != 3'd0) &&
        2'(wr_ptr - rd_ptr) == model_count[1:0];
    for (int i = 0; i < DEPTH; i++) begin
      if (i < int'(model_count) && entry[2'(rd_ptr+2'(i))] != model_q[i]) state_ok = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_count <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (push && 3'(i) == model_count - 3'(rec_fire)) begin
          model_q[i] <= push_slot;
        end else if (rec_fire && i < DEPTH - 1) begin
          model_q[i] <= model_q[i+1];
        end
      end
      model_count <= model_count + 3'(push) - 3'(rec_fire);
    end
  end

  // verilog_format: off
  // Producer rule
  m_push_room: assume property (@(posedge clk) disable iff (off) push |-> !full)
    else $error("%m: push into a full record queue");

  // Order, loss and repetition
  a_valid_count: assert property (@(posedge clk) disable iff (off)
      m_axis_tvalid == (model_count != 3'd0))
    else $error("%m: tvalid %b with %0d records pushed and not sent", m_axis_tvalid, model_count);

  a_head_order: assert property (@(posedge clk) disable iff (off)
      m_axis_tvalid |-> head_slot == model_head)
    else $error("%m: head slot %0d, slot %0d was pushed first", head_slot, model_head);

  a_full_count: assert property (@(posedge clk) disable iff (off)
      full == (model_count == 3'(DEPTH)) && model_count <= 3'(DEPTH))
    else $error("%m: full %b with %0d records held", full, model_count);

  // Queue state against the reference, the invariant of the proof
  a_state: assert property (@(posedge clk) disable iff (off) state_ok)
    else $error("%m: queue state differs from the %0d records pushed and not sent", model_count);

  // m_axis rules
  a_reset_idle: assert property (@(posedge clk) rst_n === 1'b0 |-> !m_axis_tvalid)
    else $error("%m: tvalid high in reset");

  a_valid_held: assert property (@(posedge clk) disable iff (off)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(m_axis_tdata))
    else $error("%m: record withdrawn or changed before tready");

  a_last: assert property (@(posedge clk) disable iff (off) m_axis_tlast)
    else $error("%m: tlast low");

  a_fire: assert property (@(posedge clk) disable iff (off)
      rec_fire == (m_axis_tvalid && m_axis_tready))
    else $error("%m: rec_fire is not the handshake");

  // The record is the head slot's
  a_record_fields: assert property (@(posedge clk) disable iff (off)
      m_axis_tvalid |->
          m_axis_tdata[`BPB_REC_STATUS] == status_flat[model_head*`BPB_STATUS_W+:`BPB_STATUS_W] &&
          m_axis_tdata[`BPB_REC_CTX] == ctx_flat[model_head*`BPB_CTX_W+:`BPB_CTX_W] &&
          m_axis_tdata[`BPB_REC_TAG] == tag_flat[model_head*`BPB_TAG_W+:`BPB_TAG_W] &&
          m_axis_tdata[`BPB_REC_GEN] == gen_flat[model_head*`BPB_GEN_W+:`BPB_GEN_W])
    else $error("%m: record fields are not those of slot %0d", model_head);

  a_abort_done: assert property (@(posedge clk) disable iff (off)
      rec_abort_done == (rec_fire && abort_last[model_head]))
    else $error("%m: rec_abort_done does not follow the head slot's abort mark");
  // verilog_format: on

endmodule

bind bpb_seq_recq bpb_seq_recq_formal_chk u_formal_chk (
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
    .abort_last    (abort_last),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tlast  (m_axis_tlast),
    .rec_fire      (rec_fire),
    .rec_abort_done(rec_abort_done),
    .count         (count_reg),
    .valid         (valid_reg),
    .rd_ptr        (rd_ptr_reg),
    .wr_ptr        (wr_ptr_reg),
    .entry         (entry_reg)
);
