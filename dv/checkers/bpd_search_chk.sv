// Bound checks on the occasion expansion

`include "bpd_defs.vh"

module bpd_search_chk (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         occ_start,
    input logic                                         occ_start_buf,
    input logic                                         exp_done,
    input logic                                         exp_done_buf,
    input logic [                   `BPD_JOB_CNT_W-1:0] exp_jobs,
    input logic [                  `BPD_PAIR_CNT_W-1:0] exp_skipped,
    input logic [                  `BPD_PAIR_CNT_W-1:0] exp_merged,
    input logic [`BPD_NUM_CCE_BUFS*`BPD_PAIR_CNT_W-1:0] live_skipped_flat,
    input logic [`BPD_NUM_CCE_BUFS*`BPD_PAIR_CNT_W-1:0] live_merged_flat,
    input logic [                `BPD_NUM_CCE_BUFS-1:0] exp_cancel,
    input logic [                                  2:0] state_reg,
    input logic                                         run_buf_reg,
    input logic [  `BPD_NUM_CCE_BUFS*`BPD_JOBS_MAX-1:0] filled_reg,
    input logic [                    `BPD_JOBS_MAX-1:0] match,
    input logic                                         p3_valid_reg,
    input logic                                         p3_skip_reg,
    input logic                                         pair_append,
    input logic [                       `BPD_JOB_W-1:0] append_idx
);

  // Checks hold off until a first reset has been applied, because the design
  // and the registers here start from a random state.
  logic reset_seen;
  wire  armed = rst_n && reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  localparam int BUFS = `BPD_NUM_CCE_BUFS;
  localparam int JOBS = `BPD_JOBS_MAX;

  // An expansion takes up to 256 cycles for Y (a malformed slot number can
  // reach 255), 17 for the remainders and one per pair, and a queued one may
  // wait for the other to end.
  localparam int EXPAND_LIMIT = 2 * (2 + 256 + 17 + 320 + 8);

  // Expansions started and not yet ended, with their age
  logic [BUFS-1:0] pending;
  int              age     [BUFS];

  always @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      for (int b = 0; b < BUFS; b++) age[b] <= 0;
    end else begin
      for (int b = 0; b < BUFS; b++) begin
        if (occ_start && occ_start_buf == 1'(b)) begin
          pending[b] <= 1'b1;
          age[b] <= 0;
        end else if (exp_cancel[b] || (exp_done && exp_done_buf == 1'(b))) begin
          pending[b] <= 1'b0;
        end else if (pending[b]) begin
          age[b] <= age[b] + 1;
        end
      end
    end
  end

  function automatic logic thermometer(logic [JOBS-1:0] filled);
    return ((filled + 1'b1) & filled) == '0;
  endfunction

  logic [JOBS-1:0] run_filled;
  logic [JOBS-1:0] done_filled;

  assign run_filled  = filled_reg[JOBS*run_buf_reg+:JOBS];
  assign done_filled = filled_reg[JOBS*exp_done_buf+:JOBS];

  // verilog_format: off
  // Start and end of an expansion
  a_done_started: assert property (@(posedge clk) disable iff (!armed)
      exp_done |-> pending[exp_done_buf])
    else $error("%m: exp_done for buffer %0d with no uncancelled expansion", exp_done_buf);

  a_start_free: assert property (@(posedge clk) disable iff (!armed)
      occ_start |-> !pending[occ_start_buf] || exp_cancel[occ_start_buf])
    else $error("%m: occ_start on buffer %0d while its expansion runs", occ_start_buf);

  a_done_in_time_0: assert property (@(posedge clk) disable iff (!armed)
      age[0] <= EXPAND_LIMIT)
    else $error("%m: no exp_done for buffer 0 within %0d cycles", EXPAND_LIMIT);

  a_done_in_time_1: assert property (@(posedge clk) disable iff (!armed)
      age[1] <= EXPAND_LIMIT)
    else $error("%m: no exp_done for buffer 1 within %0d cycles", EXPAND_LIMIT);

  // Job table
  a_job_count: assert property (@(posedge clk) disable iff (!armed)
      exp_done |-> int'(exp_jobs) <= JOBS)
    else $error("%m: %0d jobs", exp_jobs);

  a_dense_0: assert property (@(posedge clk) disable iff (!armed)
      thermometer(filled_reg[0+:JOBS]))
    else $error("%m: job indices of buffer 0 not dense");

  a_dense_1: assert property (@(posedge clk) disable iff (!armed)
      thermometer(filled_reg[JOBS+:JOBS]))
    else $error("%m: job indices of buffer 1 not dense");

  a_done_count: assert property (@(posedge clk) disable iff (!armed)
      exp_done |-> $countones(done_filled) == int'(exp_jobs))
    else $error("%m: exp_jobs %0d with %0d entries", exp_jobs, $countones(done_filled));

  a_append_next: assert property (@(posedge clk) disable iff (!armed)
      pair_append |-> $countones(run_filled) == int'(append_idx))
    else $error("%m: job appended at index %0d", append_idx);

  a_pair_kept: assert property (@(posedge clk) disable iff (!armed)
      p3_valid_reg && !p3_skip_reg && match == '0 |-> pair_append)
    else $error("%m: a pair beyond 64 jobs was dropped");

  a_one_match: assert property (@(posedge clk) disable iff (!armed)
      p3_valid_reg |-> $onehot0(match))
    else $error("%m: pair matches %0d earlier jobs", $countones(match));

  // Known values
  a_known: assert property (@(posedge clk) disable iff (!armed)
      !$isunknown({exp_done, state_reg, live_skipped_flat, live_merged_flat}))
    else $error("%m: unknown control or count");

  a_done_known: assert property (@(posedge clk) disable iff (!armed)
      exp_done |-> !$isunknown({exp_done_buf, exp_jobs, exp_skipped, exp_merged}))
    else $error("%m: unknown exp_done fields");
  // verilog_format: on

endmodule

bind bpd_search bpd_search_chk u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .occ_start        (occ_start),
    .occ_start_buf    (occ_start_buf),
    .exp_done         (exp_done),
    .exp_done_buf     (exp_done_buf),
    .exp_jobs         (exp_jobs),
    .exp_skipped      (exp_skipped),
    .exp_merged       (exp_merged),
    .live_skipped_flat(live_skipped_flat),
    .live_merged_flat (live_merged_flat),
    .exp_cancel       (exp_cancel),
    .state_reg        (state_reg),
    .run_buf_reg      (run_buf_reg),
    .filled_reg       (filled_reg),
    .match            (match),
    .p3_valid_reg     (p3_valid_reg),
    .p3_skip_reg      (p3_skip_reg),
    .pair_append      (pair_append),
    .append_idx       (append_idx)
);
