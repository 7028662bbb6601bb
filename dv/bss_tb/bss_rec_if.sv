// Record stream out of bss_top

`timescale 1ns / 1ps

interface bss_rec_if (
    input logic clk,
    input logic rst_n
);
  logic         tvalid;
  logic         tready;
  logic [127:0] tdata;
  logic         tlast;

  int           failures = 0;

  clocking drv_cb @(posedge clk);
    default input #1step output #1;
    output tready;
    input tvalid, tdata, tlast;
  endclocking

  a_tvalid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tvalid)
  else begin
    failures++;
    $error("%m: m_axis_tvalid high in reset");
  end

  a_tvalid_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(tvalid))
  else begin
    failures++;
    $error("%m: m_axis_tvalid unknown");
  end

  a_beat_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) tvalid |-> !$isunknown(
      {tdata, tlast}
  ))
  else begin
    failures++;
    $error("%m: record beat unknown");
  end

  // A beat offered stays until taken
  a_beat_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) tvalid && !tready |=> tvalid && $stable(
      {tdata, tlast}
  ))
  else begin
    failures++;
    $error("%m: record beat changed or withdrawn before it was taken");
  end
endinterface
