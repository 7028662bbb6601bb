// Reset driven by the testbench

`timescale 1ns / 1ps

interface bpb_sys_if (
    input logic clk
);
  // Reset stays asserted until the testbench drives rst_drive_n to a known 1,
  // so the first edge already sees it. An initial value on the driven variable
  // itself would collide with the clocking block drive in Verilator.
  logic rst_drive_n;
  wire  rst_n = (rst_drive_n === 1'b1);

  clocking drv_cb @(posedge clk);
    default input #1step output #1;
    output rst_drive_n;
  endclocking
endinterface
