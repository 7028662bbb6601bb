// Bound checks on bss_fft

`include "bss_defs.vh"

// The checks read a few fields of the job descriptor and the grid address.
/* verilator lint_off UNUSEDSIGNAL */
module bss_fft_chk (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        job_valid,
    input logic                        job_ready,
    input logic [      `BSS_JOB_W-1:0] job_data,
    input logic                        flush,
    input logic                        done,
    input logic [   `BSS_FFT_ST_W-1:0] status,
    input logic                        ring_rd_req,
    input logic                        ring_rd_gnt,
    input logic                        ring_rd_valid,
    input logic [      `BSS_IDX_W-1:0] ring_count,
    input logic [      `BSS_IDX_W-1:0] sample_count,
    input logic                        seg_change,
    input logic [      `BSS_IDX_W-1:0] seg_start,
    input logic                        grid_wr_en,
    input logic                        grid_wr_half,
    input logic [`BSS_GRID_ADDR_W-1:0] grid_wr_addr,
    input logic                        read_load,
    input logic [      `BSS_IDX_W-1:0] read_wstart,
    input logic [                10:0] read_lo_offset,
    input logic [                10:0] read_hi_offset,
    input logic [                 2:0] read_inflight,
    input logic [                 2:0] read_alloc,
    input logic [                 2:0] read_ready,
    input logic                        read_start,
    input logic                        read_from_job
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

  // Sample indices of the pending word
  logic [`BSS_IDX_W-1:0] read_lo;
  logic [`BSS_IDX_W-1:0] read_hi;

  always_ff @(posedge clk) begin
    if (read_load) begin
      read_lo <= read_wstart + `BSS_IDX_W'(read_lo_offset);
      read_hi <= read_wstart + `BSS_IDX_W'(read_hi_offset);
    end
  end

  // Job bookkeeping
  logic open;
  logic open_half;
  logic [`BSS_IDX_W-1:0] open_wstart;
  logic cut;
  logic [`BSS_IDX_W-1:0] cut_start;

  wire accept = job_valid && job_ready;
  wire grant = ring_rd_req && ring_rd_gnt;
  wire [`BSS_IDX_W-1:0] accept_wstart = job_data[`BSS_JOB_WSTART];
  wire [`BSS_IDX_W-1:0] wstart_now = accept ? accept_wstart : open_wstart;
  wire [`BSS_IDX_W-1:0] change_distance = seg_start - wstart_now;
  wire cut_now = seg_change && (accept || open) && change_distance < `BSS_JOB_SPAN;
  wire [`BSS_IDX_W-1:0] stored_ahead = ring_count - read_hi;
  wire [`BSS_IDX_W-1:0] read_age = sample_count - read_lo;
  wire [`BSS_IDX_W-1:0] past_cut = read_hi - cut_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
      cut  <= 1'b0;
    end else begin
      if (accept) begin
        open <= 1'b1;
        open_half <= job_data[`BSS_JOB_HALF];
        open_wstart <= accept_wstart;
        cut <= 1'b0;
      end else if (done) begin
        open <= 1'b0;
      end
      if (cut_now && !cut) begin
        cut <= 1'b1;
        cut_start <= seg_start;
      end
    end
  end

  // Jobs and endings
  a_accept_idle :
  assert property (@(posedge clk) disable iff (!armed) accept |-> !open || done)
  else report_failure("job accepted while one runs");

  a_one_done :
  assert property (@(posedge clk) disable iff (!armed) done |-> open)
  else report_failure("done without a running job");

  a_done_reads :
  assert property (@(posedge clk) disable iff (!armed) done |-> read_inflight == 0)
  else report_failure("done with ring reads in flight");

  a_ready_idle :
  assert property (@(posedge clk) disable iff (!armed) job_ready |-> !open || done)
  else report_failure("job_ready high while a job runs");

  // Bin writes
  a_write_in_job :
  assert property (@(posedge clk) disable iff (!armed) grid_wr_en |-> open && !done)
  else report_failure("grid write outside a job or in the cycle of done");

  a_write_half :
  assert property (@(posedge clk) disable iff (!armed) grid_wr_en |-> grid_wr_half == open_half)
  else report_failure("grid write to the other half");

  a_write_bin :
  assert property (@(posedge clk) disable iff (!armed) grid_wr_en |->
      grid_wr_addr[7:0] < `BSS_SSB_SC)
  else report_failure("grid write past subcarrier 239");

  // Ring reads
  a_read_in_job :
  assert property (@(posedge clk) disable iff (!armed) grant |-> open)
  else report_failure("ring read outside a job");

  a_read_stored :
  assert property (@(posedge clk) disable iff (!armed) grant |->
      !stored_ahead[`BSS_IDX_W-1] && stored_ahead != 0)
  else report_failure("ring read of a sample at or above ring_count");

  a_read_safe :
  assert property (@(posedge clk) disable iff (!armed) grant |->
      read_age[`BSS_IDX_W-1] || read_age < `BSS_RING_SAFE)
  else report_failure("ring read of a sample that can have been overwritten");

  a_read_cut :
  assert property (@(posedge clk) disable iff (!armed) grant |-> !seg_change &&
      !(cut && !past_cut[`BSS_IDX_W-1]))
  else report_failure("ring read at or past the start of a new segment");

  a_read_base :
  assert property (@(posedge clk) disable iff (!armed) read_start |-> read_from_job)
  else report_failure("reader started with its window base on its own copy");

  a_read_bounds :
  assert property (@(posedge clk) disable iff (!armed) read_ready <= read_alloc &&
      read_alloc <= 3'd4 && read_inflight <= 3'd3)
  else report_failure("word buffer count out of range");

  a_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {job_ready, done, ring_rd_req, grid_wr_en}
  ))
  else report_failure("unknown control output");

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind bss_fft bss_fft_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_valid     (job_valid),
    .job_ready     (job_ready),
    .job_data      (job_data),
    .flush         (flush),
    .done          (done),
    .status        (status),
    .ring_rd_req   (ring_rd_req),
    .ring_rd_gnt   (ring_rd_gnt),
    .ring_rd_valid (ring_rd_valid),
    .ring_count    (ring_count),
    .sample_count  (sample_count),
    .seg_change    (seg_change),
    .seg_start     (seg_start),
    .grid_wr_en    (grid_wr_en),
    .grid_wr_half  (grid_wr_half),
    .grid_wr_addr  (grid_wr_addr),
    .read_load     (u_read.load),
    .read_wstart   (u_read.wstart_reg),
    .read_lo_offset(u_read.lo_reg),
    .read_hi_offset(u_read.hi_reg),
    .read_inflight (u_read.inflight_reg),
    .read_alloc    (u_read.alloc_count_reg),
    .read_ready    (u_read.ready_count_reg),
    .read_start    (u_read.start),
    .read_from_job (u_read.base_from_job_reg)
);
