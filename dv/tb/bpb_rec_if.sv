// Result records out of the decoder

`timescale 1ns / 1ps

interface bpb_rec_if (
    input logic clk,
    input logic rst_n
);
  logic         tvalid;
  logic         tready;
  logic [127:0] tdata;
  logic         tlast;

  // Failed checks, read by the testbench at the end
  int           failures = 0;

  clocking drv_cb @(posedge clk);
    default input #1step output #1;
    output tready;
    input tvalid;
  endclocking

  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tvalid)
  else begin
    failures++;
    $error("%m: m_axis_tvalid high in reset");
  end

  a_valid_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(tvalid))
  else begin
    failures++;
    $error("%m: m_axis_tvalid unknown");
  end

  a_last_with_valid :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) tvalid |-> tlast)
  else begin
    failures++;
    $error("%m: m_axis_tlast low on a record");
  end

  a_data_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) tvalid |-> !$isunknown(tdata))
  else begin
    failures++;
    $error("%m: m_axis_tdata unknown on a record");
  end

  a_data_zero_idle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !tvalid |-> tdata == '0)
  else begin
    failures++;
    $error("%m: m_axis_tdata not zero while m_axis_tvalid is low");
  end

  a_valid_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) tvalid && !tready |=> tvalid)
  else begin
    failures++;
    $error("%m: m_axis_tvalid dropped before its handshake");
  end

  a_data_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) tvalid && !tready |=> $stable(tdata))
  else begin
    failures++;
    $error("%m: m_axis_tdata changed before its handshake");
  end
endinterface
