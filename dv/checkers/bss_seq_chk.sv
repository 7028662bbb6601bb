// Bound checks on bss_seq

`include "bss_defs.vh"

// The checks read only the half and window fields of a job.
/* verilator lint_off UNUSEDSIGNAL */
module bss_seq_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       cand_valid,
    input logic                       cand_ready,
    input logic                       flush_req,
    input logic                       job_valid,
    input logic                       job_ready,
    input logic [     `BSS_JOB_W-1:0] job_data,
    input logic                       fft_flush,
    input logic                       fft_done,
    input logic [   `BSS_OWNER_W-1:0] grid_owner0,
    input logic [   `BSS_OWNER_W-1:0] grid_owner1,
    input logic                       sss_start,
    input logic                       sss_half,
    input logic                       sss_abort,
    input logic                       sss_done,
    input logic                       dmrs_start,
    input logic                       dmrs_half,
    input logic                       dmrs_abort,
    input logic                       dmrs_done,
    input logic                       m_axis_tvalid,
    input logic                       m_axis_tready,
    input logic [`BSS_REC_BEAT_W-1:0] m_axis_tdata,
    input logic                       m_axis_tlast,
    input logic                       ev_record,
    input logic                       ev_flush_done,
    input logic                       flushing,
    input logic                       busy,
    input logic [                2:0] recq_count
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

  // Unit activity as the ports show it
  logic fft_run;
  logic fft_half;
  logic sss_run;
  logic sss_run_half;
  logic dmrs_run;
  logic dmrs_run_half;
  logic beat;

  wire  job_take = job_valid && job_ready;
  wire  beat_take = m_axis_tvalid && m_axis_tready;
  wire  job_half = job_data[`BSS_JOB_HALF];

  function automatic logic [`BSS_OWNER_W-1:0] owner(logic half);
    return half ? grid_owner1 : grid_owner0;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fft_run  <= 1'b0;
      sss_run  <= 1'b0;
      dmrs_run <= 1'b0;
      beat     <= 1'b0;
    end else begin
      if (job_take) begin
        fft_run  <= 1'b1;
        fft_half <= job_half;
      end else if (fft_done) begin
        fft_run <= 1'b0;
      end
      if (sss_start) begin
        sss_run      <= 1'b1;
        sss_run_half <= sss_half;
      end else if (sss_done || sss_abort) begin
        sss_run <= 1'b0;
      end
      if (dmrs_start) begin
        dmrs_run      <= 1'b1;
        dmrs_run_half <= dmrs_half;
      end else if (dmrs_done || dmrs_abort) begin
        dmrs_run <= 1'b0;
      end
      if (beat_take) beat <= ~beat;
    end
  end

  // Grid ownership
  for (genvar g = 0; g < 2; g++) begin : g_half
    a_owner_code :
    assert property (@(posedge clk) disable iff (!armed) owner(
        g
    ) inside {`BSS_OWNER_FFT, `BSS_OWNER_SSS, `BSS_OWNER_DMRS})
    else report_failure($sformatf("half %0d: owner code %0d", g, owner(g)));
  end

  a_one_back_end_half :
  assert property (@(posedge clk) disable iff (!armed)
      !(grid_owner0 != `BSS_OWNER_FFT && grid_owner1 != `BSS_OWNER_FFT))
  else report_failure("both halves owned by the back end");

  a_job_half_owned :
  assert property (@(posedge clk) disable iff (!armed) job_take |-> owner(
      job_half
  ) == `BSS_OWNER_FFT)
  else report_failure("job issued for a half the FFT does not own");

  a_fft_half_kept :
  assert property (@(posedge clk) disable iff (!armed) fft_run |-> owner(
      fft_half
  ) == `BSS_OWNER_FFT)
  else report_failure("half taken from a running FFT job");

  a_sss_start_owned :
  assert property (@(posedge clk) disable iff (!armed) sss_start |-> owner(
      sss_half
  ) == `BSS_OWNER_SSS)
  else report_failure("SSS started on a half it does not own");

  a_dmrs_start_owned :
  assert property (@(posedge clk) disable iff (!armed) dmrs_start |-> owner(
      dmrs_half
  ) == `BSS_OWNER_DMRS)
  else report_failure("DMRS started on a half it does not own");

  a_sss_half_kept :
  assert property (@(posedge clk) disable iff (!armed) sss_run && !sss_abort && !sss_done |-> owner(
      sss_run_half
  ) == `BSS_OWNER_SSS)
  else report_failure("half taken from a running SSS");

  a_dmrs_half_kept :
  assert property (@(posedge clk) disable iff (!armed) dmrs_run && !dmrs_abort && !dmrs_done |->
      owner(
      dmrs_run_half
  ) == `BSS_OWNER_DMRS)
  else report_failure("half taken from a running DMRS");

  // Units
  a_job_hold :
  assert property (@(posedge clk) disable iff (!armed) job_valid && !job_ready |=>
      job_valid && $stable(
      job_data
  ))
  else report_failure("job dropped or changed before job_ready");

  a_job_one :
  assert property (@(posedge clk) disable iff (!armed) job_take |-> !fft_run)
  else report_failure("job issued while the FFT runs one");

  a_fft_flush_running :
  assert property (@(posedge clk) disable iff (!armed) fft_flush |-> fft_run)
  else report_failure("fft_flush without a running FFT job");

  a_sss_start_idle :
  assert property (@(posedge clk) disable iff (!armed) sss_start |-> !sss_run && !dmrs_run)
  else report_failure("SSS started while the back end runs");

  a_dmrs_start_idle :
  assert property (@(posedge clk) disable iff (!armed) dmrs_start |-> !dmrs_run)
  else report_failure("DMRS started while it runs");

  a_sss_abort_running :
  assert property (@(posedge clk) disable iff (!armed) sss_abort |-> sss_run && !sss_start)
  else report_failure("sss_abort without a running SSS");

  a_dmrs_abort_running :
  assert property (@(posedge clk) disable iff (!armed) dmrs_abort |-> dmrs_run && !dmrs_start)
  else report_failure("dmrs_abort without a running DMRS");

  a_busy :
  assert property (@(posedge clk) disable iff (!armed) fft_run || sss_run || dmrs_run |-> busy)
  else report_failure("busy low while a unit runs a job");

  // Record stream
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid)
  else report_failure("m_axis_tvalid high in reset");

  a_data_zero :
  assert property (@(posedge clk) disable iff (!armed) !m_axis_tvalid |-> m_axis_tdata == '0
      && !m_axis_tlast)
  else report_failure("m_axis_tdata not zero while tvalid is low");

  a_axis_hold :
  assert property (@(posedge clk) disable iff (!armed) m_axis_tvalid && !m_axis_tready |=>
      m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ))
  else report_failure("m_axis changed under backpressure");

  a_tlast_place :
  assert property (@(posedge clk) disable iff (!armed) m_axis_tvalid |-> m_axis_tlast == beat)
  else report_failure("tlast not on the second beat of a record");

  a_one_event :
  assert property (@(posedge clk) disable iff (!armed) ev_record == $past(
      beat_take && m_axis_tlast
  ))
  else report_failure("ev_record not once per record, one cycle after its last beat");

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!armed) recq_count <= `BSS_REC_QUEUE_DEPTH)
  else report_failure("record queue overflow");

  a_valid_count :
  assert property (@(posedge clk) disable iff (!armed) m_axis_tvalid == (recq_count != 0))
  else report_failure("m_axis_tvalid and the record queue disagree");

  // Flush
  a_flush_flag :
  assert property (@(posedge clk) disable iff (!armed) flush_req |=> flushing)
  else report_failure("flushing low after flush_req");

  a_flush_done_flag :
  assert property (@(posedge clk) disable iff (!armed) ev_flush_done |-> flushing)
  else report_failure("ev_flush_done outside a flush");

  a_flush_done_end :
  assert property (@(posedge clk) disable iff (!armed) ev_flush_done && !flush_req |=> !flushing)
  else report_failure("flushing high after ev_flush_done");

  a_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {
        cand_ready,
        job_valid,
        fft_flush,
        sss_start,
        sss_abort,
        dmrs_start,
        dmrs_abort,
        m_axis_tvalid,
        m_axis_tlast,
        ev_record,
        ev_flush_done,
        flushing,
        busy
      }
  ))
  else report_failure("unknown control output");

endmodule
/* verilator lint_on UNUSEDSIGNAL */
