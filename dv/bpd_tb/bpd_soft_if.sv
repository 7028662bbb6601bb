// Soft-bit stream into bpd_top

`timescale 1ns / 1ps

interface bpd_soft_if (
    input logic clk,
    input logic rst_n
);
  logic        tvalid;
  logic        tready;
  logic [71:0] tdata;
  logic [14:0] tuser;
  logic        tlast;

  int          failures = 0;

  clocking drv_cb @(posedge clk);
    default input #1step output #1;
    output tvalid, tdata, tuser, tlast;
    input tready;
  endclocking

  // Inside an occasion, for the ready check below
  logic in_occ;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) in_occ <= 1'b0;
    else if (tvalid && tready) in_occ <= !tlast;
  end

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tready)
  else begin
    failures++;
    $error("%m: s_axis_tready high in reset");
  end

  a_ready_held_in_occasion :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) in_occ |-> tready)
  else begin
    failures++;
    $error("%m: s_axis_tready low inside an occasion");
  end

  a_ready_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(tready))
  else begin
    failures++;
    $error("%m: s_axis_tready unknown");
  end
endinterface
