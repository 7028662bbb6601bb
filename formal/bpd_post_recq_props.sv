// Formal wrapper of bpd_post_recq

`include "bpd_defs.vh"

// A queue of QUEUE_BEATS entries. The wrapper is read first, with the RTL in
// one unit, so the RTL sees this value.
`ifdef FORMAL
`ifndef QUEUE_BEATS
`define QUEUE_BEATS 4
`endif
`undef BPD_REC_QUEUE_BEATS
`define BPD_REC_QUEUE_BEATS `QUEUE_BEATS
`endif

module bpd_post_recq_props #(
    parameter int SIDE_W = 6
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     push,
    input logic [`BPD_BEAT_W64-1:0] push_data,
    input logic                     push_last,
    input logic [       SIDE_W-1:0] push_side,
    input logic                     m_axis_tready
);

  localparam int DEPTH = `BPD_REC_QUEUE_BEATS;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int ENTRY_W = `BPD_BEAT_W64 + 1 + SIDE_W;

  logic                     full;
  logic                     m_axis_tvalid;
  logic [`BPD_BEAT_W64-1:0] m_axis_tdata;
  logic                     m_axis_tlast;
  logic                     pop;
  logic [`BPD_BEAT_W64-1:0] pop_data;
  logic                     pop_last;
  logic [       SIDE_W-1:0] pop_side;

  bpd_post_recq #(
      .SIDE_W(SIDE_W)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .push         (push),
      .push_data    (push_data),
      .push_last    (push_last),
      .push_side    (push_side),
      .full         (full),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .pop          (pop),
      .pop_data     (pop_data),
      .pop_last     (pop_last),
      .pop_side     (pop_side)
  );

  // Start in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // Reference queue, head in entry 0
  logic [ENTRY_W-1:0] model_q[DEPTH];
  logic [PTR_W:0] model_count;
  logic model_push;

  assign model_push = push && !full;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_count <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (model_push && (PTR_W + 1)'(i) == model_count - (PTR_W + 1)'(pop)) begin
          model_q[i] <= {push_side, push_last, push_data};
        end else if (pop && i < DEPTH - 1) begin
          model_q[i] <= model_q[i+1];
        end
      end
      model_count <= model_count + (PTR_W + 1)'(model_push) - (PTR_W + 1)'(pop);
    end
  end

  // Stream
  logic                     past_wait;
  logic [`BPD_BEAT_W64-1:0] past_tdata;
  logic                     past_tlast;

  always @(posedge clk) begin
    past_wait  <= rst_n && m_axis_tvalid && !m_axis_tready;
    past_tdata <= m_axis_tdata;
    past_tlast <= m_axis_tlast;
  end

  // Queue state against the reference, which makes the proof inductive
  always @(*) begin
    if (started && rst_n) begin
      assert (u_dut.count_reg == model_count);
      assert (u_dut.valid_reg == (model_count != '0));
      assert (PTR_W'(u_dut.wr_ptr_reg - u_dut.rd_ptr_reg) == model_count[PTR_W-1:0]);
      for (int i = 0; i < DEPTH; i++) begin
        if (i < model_count) assert (u_dut.entry_reg[PTR_W'(u_dut.rd_ptr_reg+PTR_W'(i))] == model_q[i]);
      end
    end
  end

  always @(*) begin
    if (!rst_n) assert (!m_axis_tvalid);
    if (started && rst_n) begin
      // Beats leave in push order, none lost or repeated
      assert (model_count <= (PTR_W + 1)'(DEPTH));
      assert (full == (model_count == (PTR_W + 1)'(DEPTH)));
      assert (m_axis_tvalid == (model_count != '0));
      if (m_axis_tvalid) begin
        assert ({pop_side, pop_last, pop_data} == model_q[0]);
        assert (m_axis_tdata == model_q[0][`BPD_BEAT_W64-1:0]);
        assert (m_axis_tlast == model_q[0][`BPD_BEAT_W64]);
      end else begin
        assert (m_axis_tdata == '0 && !m_axis_tlast);
      end
      assert (pop == (m_axis_tvalid && m_axis_tready));
      // m_axis rules
      if (past_wait) begin
        assert (m_axis_tvalid);
        assert (m_axis_tdata == past_tdata && m_axis_tlast == past_tlast);
      end
    end
  end

endmodule
