// Bound checks on bss_sss

`include "bss_defs.vh"

/* verilator lint_off UNUSEDSIGNAL */
module bss_sss_chk (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        start,
    input logic                        half,
    input logic                        abort,
    input logic                        done,
    input logic                        idle,
    input logic                        rd_en,
    input logic                        rd_half,
    input logic [`BSS_GRID_ADDR_W-1:0] rd_addr,
    input logic                        cordic_valid,
    input logic                        cordic_ready,
    input logic [`BSS_CORDIC_IN_W-1:0] cordic_x,
    input logic [`BSS_CORDIC_IN_W-1:0] cordic_y,
    input logic                        cordic_done
);

  localparam int ABORT_BOUND = 4;
  localparam int SEQ_FIRST = `BSS_SEQ_SC_FIRST;
  localparam int SEQ_LAST = `BSS_SEQ_SC_FIRST + `BSS_SEQ_LEN - 1;
  localparam int SSS_SYMBOL = 2 * `BSS_FFT_N;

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

  // Job bookkeeping
  logic active;
  logic job_half;
  int   starts;
  int   dones;
  int   aborts;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      starts <= 0;
      dones  <= 0;
      aborts <= 0;
    end else begin
      if (start) begin
        active   <= 1'b1;
        job_half <= half;
        starts   <= starts + 1;
      end else if (done || abort) begin
        active <= 1'b0;
      end
      if (done) dones <= dones + 1;
      if (abort && active && !start) aborts <= aborts + 1;
    end
  end

  // Jobs
  a_start_free :
  assert property (@(posedge clk) disable iff (!armed) start |-> !active || abort)
  else report_failure("start while a job runs");

  // A done can meet an abort in its own cycle, and then it still counts.
  a_done_in_job :
  assert property (@(posedge clk) disable iff (!armed) done |-> active && !start)
  else report_failure("done without a running job");

  a_abort_idle :
  assert property (@(posedge clk) disable iff (!armed) abort && !start |-> ##[1:ABORT_BOUND] idle)
  else report_failure("not idle within four cycles of abort");

  // Grid reads
  // The sequencer gives the half back in the cycle of the abort.
  a_abort_no_read :
  assert property (@(posedge clk) disable iff (!armed) abort |-> !rd_en)
  else report_failure("grid read in the cycle of an abort");

  a_read_in_job :
  assert property (@(posedge clk) disable iff (!armed) rd_en |-> active)
  else report_failure("grid read outside a job");

  a_read_half :
  assert property (@(posedge clk) disable iff (!armed) rd_en |-> rd_half == job_half)
  else report_failure("grid read to the other half");

  a_read_range :
  assert property (@(posedge clk) disable iff (!armed) rd_en |->
      (int'(rd_addr) >= SEQ_FIRST && int'(rd_addr) <= SEQ_LAST)
      || (int'(rd_addr) >= SSS_SYMBOL + SEQ_FIRST && int'(rd_addr) <= SSS_SYMBOL + SEQ_LAST))
  else report_failure("grid read outside the PSS and SSS subcarriers");

  // CORDIC client B
  a_cordic_hold :
  assert property (@(posedge clk) disable iff (!armed) cordic_valid && !cordic_ready |=>
      cordic_valid && $stable(
      cordic_x
  ) && $stable(
      cordic_y
  ))
  else report_failure("CORDIC request dropped or changed before cordic_ready");

  a_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown({done, rd_en, cordic_valid}))
  else report_failure("unknown control output");

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind bss_sss bss_sss_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (start),
    .half        (half),
    .abort       (abort),
    .done        (done),
    .idle        (state_reg == 3'd0),
    .rd_en       (rd_en),
    .rd_half     (rd_half),
    .rd_addr     (rd_addr),
    .cordic_valid(cordic_valid),
    .cordic_ready(cordic_ready),
    .cordic_x    (cordic_x),
    .cordic_y    (cordic_y),
    .cordic_done (cordic_done)
);
