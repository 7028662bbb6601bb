// Sample stream into bss_top

`timescale 1ns / 1ps

interface bss_sample_if (
    input logic clk,
    input logic rst_n
);
  logic        tvalid;
  logic        tready;
  logic [31:0] tdata;
  logic [ 3:0] tuser;

  int          failures = 0;

  clocking drv_cb @(posedge clk);
    default input #1step output #1;
    output tvalid, tdata, tuser;
    input tready;
  endclocking

  a_tready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tready)
  else begin
    failures++;
    $error("%m: s_axis_tready high in reset");
  end

  a_tready_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(tready))
  else begin
    failures++;
    $error("%m: s_axis_tready unknown");
  end
endinterface
