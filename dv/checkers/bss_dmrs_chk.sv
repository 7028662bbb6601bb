// Bound checks on bss_dmrs

`include "bss_defs.vh"

/* verilator lint_off UNUSEDSIGNAL */
module bss_dmrs_chk (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        start,
    input logic                        half,
    input logic [      `BSS_NID_W-1:0] nid,
    input logic                        abort,
    input logic                        done,
    input logic                        idle,
    input logic                        rd_en,
    input logic                        rd_half,
    input logic [`BSS_GRID_ADDR_W-1:0] rd_addr
);

  localparam int ABORT_BOUND = 4;
  localparam int SYMBOL_LEN = `BSS_FFT_N;
  localparam int SUBCARRIERS = `BSS_SSB_SC;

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
  logic [1:0] job_v;
  int reads;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      reads  <= 0;
    end else begin
      if (start) begin
        active   <= 1'b1;
        job_half <= half;
        job_v    <= nid[1:0];
        reads    <= 0;
      end else begin
        if (done || abort) active <= 1'b0;
        if (rd_en) reads <= reads + 1;
      end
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

  a_done_reads :
  assert property (@(posedge clk) disable iff (!armed) done |-> reads == `BSS_DMRS_RE)
  else report_failure("done after other than 144 grid reads");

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

  a_read_place :
  assert property (@(posedge clk) disable iff (!armed) rd_en |-> rd_addr[1:0] == job_v
      && int'(rd_addr) >= SYMBOL_LEN && int'(rd_addr) % SYMBOL_LEN < SUBCARRIERS)
  else report_failure("grid read off the DMRS subcarriers");

  a_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown({done, rd_en}))
  else report_failure("unknown control output");

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind bss_dmrs bss_dmrs_chk u_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .start  (start),
    .half   (half),
    .nid    (nid),
    .abort  (abort),
    .done   (done),
    .idle   (state_reg == 3'd0),
    .rd_en  (rd_en),
    .rd_half(rd_half),
    .rd_addr(rd_addr)
);
