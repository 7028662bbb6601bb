// Bound checks on bss_ingest

`include "bss_defs.vh"

module bss_ingest_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_axis_tvalid,
    input logic                  s_axis_tready,
    input logic                  hb_valid,
    input logic                  ring_rd_req,
    input logic                  ring_rd_gnt,
    input logic                  ring_rd_valid,
    input logic [`BSS_IDX_W-1:0] ring_count,
    input logic [`BSS_IDX_W-1:0] sample_count,
    input logic                  seg_change,
    input logic                  ev_sample,
    input logic                  ev_rate_err,
    input logic                  ev_segment,
    // Internal
    input logic [           2:0] count_reg,
    input logic                  pop,
    input logic                  port_write,
    input logic                  write_reg,
    input logic                  lone_write,
    input logic                  word_write,
    input logic                  lone_reg,
    input logic                  held_reg,
    input logic                  clearing,
    input logic [           3:0] time_low_reg,
    input logic [          43:0] time_high_reg,
    input logic [          43:0] time_high_next_reg
);

  // Checks hold off until a first reset has been applied, because the design
  // and the registers here start from a random state.
  logic reset_seen;
  wire  armed = rst_n && reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  int error_count = 0;

  function automatic void report_failure(string message);
    error_count++;
    $error("%m: %s", message);
  endfunction

  localparam logic [2:0] DEPTH = `BSS_IN_FIFO_DEPTH;

  // Samples taken but not yet in the ring: the FIFO, a held even sample and
  // a pair waiting for its write. A lone write only shortens this.
  localparam int IN_FLIGHT_MAX = `BSS_IN_FIFO_DEPTH + 2;

  wire push = s_axis_tvalid && s_axis_tready;

  // Input FIFO
  a_tready_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready)
  else report_failure("s_axis_tready high in reset");

  a_tready_full :
  assert property (@(posedge clk) disable iff (!armed) !s_axis_tready |-> count_reg == DEPTH)
  else report_failure("s_axis_tready low with room in the FIFO");

  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!armed) count_reg <= DEPTH)
  else report_failure("FIFO count beyond its depth");

  a_fifo_overflow :
  assert property (@(posedge clk) disable iff (!armed) push |-> count_reg < DEPTH)
  else report_failure("push into a full FIFO");

  a_fifo_underflow :
  assert property (@(posedge clk) disable iff (!armed) pop |-> count_reg != 0)
  else report_failure("pop from an empty FIFO");

  a_pop_rate :
  assert property (@(posedge clk) disable iff (!armed) pop |=> !pop)
  else report_failure("two pops in a row");

  a_hb_rate :
  assert property (@(posedge clk) disable iff (!armed) hb_valid |=> !hb_valid)
  else report_failure("two filtered samples in a row");

  // Events
  a_ev_sample :
  assert property (@(posedge clk) ev_sample == push)
  else report_failure("ev_sample differs from the handshake");

  a_ev_rate_err :
  assert property (@(posedge clk) ev_rate_err == (rst_n && s_axis_tvalid && !s_axis_tready))
  else report_failure("ev_rate_err differs from the stalled cycles");

  a_ev_segment :
  assert property (@(posedge clk) ev_segment |-> push)
  else report_failure("ev_segment without a sample");

  a_seg_change_reset :
  assert property (@(posedge clk) disable iff (!armed) seg_change |-> $past(rst_n))
  else report_failure("seg_change in the first cycle after reset");

  // Ring read port
  a_gnt_req :
  assert property (@(posedge clk) ring_rd_gnt |-> ring_rd_req && rst_n)
  else report_failure("grant without a request");

  a_gnt_write :
  assert property (@(posedge clk) ring_rd_gnt |-> !port_write)
  else report_failure("grant in a write cycle");

  a_write_first :
  assert property (@(posedge clk) disable iff (!armed) ring_rd_req && !port_write |-> ring_rd_gnt)
  else report_failure("request refused with the port free");

  a_valid_after_gnt :
  assert property (@(posedge clk) disable iff (!rst_n) ring_rd_gnt |-> ##2 ring_rd_valid)
  else report_failure("no read data two cycles after a grant");

  a_valid_has_gnt :
  assert property (@(posedge clk) disable iff (!armed) ring_rd_valid |-> $past(ring_rd_gnt, 2))
  else report_failure("read data without a grant two cycles before");

  // Ring writes
  a_lone_port :
  assert property (@(posedge clk) disable iff (!armed) lone_write |-> !write_reg && !clearing)
  else report_failure("lone write on a busy port");

  a_lone_held :
  assert property (@(posedge clk) disable iff (!armed) lone_write |-> held_reg && !lone_reg)
  else report_failure("lone write without a held even sample");

  a_write_gap :
  assert property (@(posedge clk) disable iff (!armed) word_write |=> !word_write)
  else report_failure("two sample writes in a row");

  a_lone_flag :
  assert property (@(posedge clk) disable iff (!armed) lone_reg |-> held_reg || write_reg)
  else report_failure("lone sample counted with no word behind it");

  // Ring count
  a_count_step :
  assert property (@(posedge clk) disable iff (!armed) $past(
      rst_n
  ) |-> (ring_count - $past(
      ring_count
  )) inside {0, 1, 2})
  else report_failure("ring_count not monotonic");

  a_count_pair :
  assert property (@(posedge clk) disable iff (!armed) $past(
      rst_n
  ) && $past(
      ring_count[0]
  ) |-> (ring_count - $past(
      ring_count
  )) inside {0, 1})
  else report_failure("ring_count stepped by two from a lone sample");

  a_count_behind :
  assert property (@(posedge clk) disable iff (!armed) (sample_count - ring_count) <= IN_FLIGHT_MAX)
  else report_failure("ring_count ahead of the samples or too far behind");

  // Sample time
  a_time_successor :
  assert property (@(posedge clk) disable iff (!armed) &time_low_reg |->
      time_high_next_reg == time_high_reg + 1'b1)
  else report_failure("high part of the sample time without its successor at a wrap");

  a_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {s_axis_tready, hb_valid, ring_rd_gnt, ring_rd_valid, ring_count, seg_change, ev_segment}
  ))
  else report_failure("unknown control output");

endmodule

bind bss_ingest bss_ingest_chk u_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axis_tvalid     (s_axis_tvalid),
    .s_axis_tready     (s_axis_tready),
    .hb_valid          (hb_valid),
    .ring_rd_req       (ring_rd_req),
    .ring_rd_gnt       (ring_rd_gnt),
    .ring_rd_valid     (ring_rd_valid),
    .ring_count        (ring_count),
    .sample_count      (sample_count),
    .seg_change        (seg_change),
    .ev_sample         (ev_sample),
    .ev_rate_err       (ev_rate_err),
    .ev_segment        (ev_segment),
    .count_reg         (count_reg),
    .pop               (pop),
    .port_write        (port_write),
    .write_reg         (write_reg),
    .lone_write        (lone_write),
    .word_write        (word_write),
    .lone_reg          (lone_reg),
    .held_reg          (held_reg),
    .clearing          (clearing),
    .time_low_reg      (time_low_reg),
    .time_high_reg     (time_high_reg),
    .time_high_next_reg(time_high_next_reg)
);
