// Bound checks on bss_peak

`include "bss_defs.vh"

// The checks read the mark bit of the descriptor apart from the rest.
/* verilator lint_off UNUSEDSIGNAL */
module bss_peak_chk (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         corr_valid,
    input logic                         cordic_valid,
    input logic                         cordic_done,
    input logic                         cand_valid,
    input logic                         cand_ready,
    input logic [      `BSS_CAND_W-1:0] cand_data,
    input logic [`BSS_CAND_LEVEL_W-1:0] cand_level,
    input logic                         ev_cand,
    input logic                         ev_drop,
    input logic [                  2:0] report,
    input logic [                  2:0] slot_valid,
    input logic [                  2:0] issue_hot,
    input logic                         wait_push
);

  localparam int DEPTH = `BSS_CAND_QUEUE_DEPTH;
  localparam int WAIT_DEPTH = 16;

  logic reset_seen;
  wire  armed = rst_n && reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Candidates waiting for their angle
  int waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= 0;
    end else begin
      waiting <= waiting + int'(wait_push) - int'(cordic_done);
    end
  end

  wire pop = cand_valid && cand_ready;
  wire [`BSS_CAND_W-2:0] cand_body = cand_data[`BSS_CAND_W-2:0];

  // Lags
  a_lag_rate :
  assert property (@(posedge clk) disable iff (!armed) corr_valid |=> !corr_valid)
  else $error("%m: lags in two consecutive cycles");

  // Report slots and the waiting entries
  a_slot_free :
  assert property (@(posedge clk) disable iff (!armed) (report & slot_valid & ~issue_hot) == 3'b000)
  else $error("%m: report into a busy slot, %b %b", report, slot_valid);

  a_wait_bound :
  assert property (@(posedge clk) disable iff (!armed) waiting <= WAIT_DEPTH)
  else $error("%m: %0d candidates wait for an angle", waiting);

  a_wait_under :
  assert property (@(posedge clk) disable iff (!armed) cordic_done |-> waiting > 0)
  else $error("%m: angle without a waiting candidate");

  // Candidate creation
  a_one_event :
  assert property (@(posedge clk) disable iff (!armed) (ev_cand || ev_drop) == cordic_done &&
      !(ev_cand && ev_drop))
  else
    $error("%m: ev_cand %b ev_drop %b for a created candidate %b", ev_cand, ev_drop, cordic_done);

  a_drop_full :
  assert property (@(posedge clk) disable iff (!armed) ev_drop |-> int'(cand_level) == DEPTH)
  else $error("%m: drop with %0d queued", cand_level);

  // Queue
  a_level_bound :
  assert property (@(posedge clk) disable iff (!armed) int'(cand_level) <= DEPTH)
  else $error("%m: queue level %0d", cand_level);

  a_valid_level :
  assert property (@(posedge clk) disable iff (!armed) cand_valid == (cand_level != 0))
  else $error("%m: cand_valid %b with level %0d", cand_valid, cand_level);

  a_level_step :
  assert property (@(posedge clk) disable iff (!armed) 1'b1 |=> cand_level == $past(
      cand_level
  ) + $past(
      ev_cand
  ) - $past(
      pop
  ))
  else $error("%m: queue level does not follow pushes and pops");

  a_head_hold :
  assert property (@(posedge clk) disable iff (!armed) cand_valid && !cand_ready |=>
      cand_valid && $stable(
      cand_body
  ) && (cand_data[`BSS_CAND_TRUNC] || !$past(
      cand_data[`BSS_CAND_TRUNC]
  )))
  else $error("%m: queue head changed under backpressure");

  a_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {cordic_valid, cand_valid, cand_level, ev_cand, ev_drop}
  ))
  else $error("%m: unknown control output");

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind bss_peak bss_peak_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .corr_valid  (corr_valid),
    .cordic_valid(cordic_valid),
    .cordic_done (cordic_done),
    .cand_valid  (cand_valid),
    .cand_ready  (cand_ready),
    .cand_data   (cand_data),
    .cand_level  (cand_level),
    .ev_cand     (ev_cand),
    .ev_drop     (ev_drop),
    .report      (report),
    .slot_valid  (slot_valid_reg),
    .issue_hot   (issue_hot),
    .wait_push   (x1_valid_reg)
);
