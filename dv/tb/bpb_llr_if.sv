// LLR stream into the decoder

`timescale 1ns / 1ps

interface bpb_llr_if (
    input logic clk,
    input logic rst_n
);
  logic        tvalid;
  logic        tready;
  logic [47:0] tdata;
  logic [11:0] tuser;
  logic        tlast;

  // Failed checks, read by the testbench at the end
  int          failures = 0;

  clocking drv_cb @(posedge clk);
    default input #1step output #1;
    output tvalid, tdata, tuser, tlast;
    input tready;
  endclocking

  // Tracks whether a job is streaming, for the checks below
  logic in_job;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) in_job <= 1'b0;
    else if (tvalid && tready) in_job <= !tlast;
  end

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tready)
  else begin
    failures++;
    $error("%m: s_axis_tready high in reset");
  end

  a_ready_held_in_job :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) in_job |-> tready)
  else begin
    failures++;
    $error("%m: s_axis_tready low inside a job");
  end

  a_ready_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(tready))
  else begin
    failures++;
    $error("%m: s_axis_tready unknown");
  end
endinterface
