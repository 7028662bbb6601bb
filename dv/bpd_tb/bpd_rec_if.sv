// Records out of bpd_top

`timescale 1ns / 1ps

interface bpd_rec_if (
    input logic clk,
    input logic rst_n
);
  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
  logic        tlast;

  int          failures = 0;

  clocking drv_cb @(posedge clk);
    default input #1step output #1;
    output tready;
    input tvalid, tdata, tlast;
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

  a_data_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) tvalid |-> !$isunknown(
      {tdata, tlast}
  ))
  else begin
    failures++;
    $error("%m: m_axis_tdata or m_axis_tlast unknown on a beat");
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

  a_beat_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) tvalid && !tready |=> $stable(
      {tdata, tlast}
  ))
  else begin
    failures++;
    $error("%m: m_axis beat changed before its handshake");
  end
endinterface
