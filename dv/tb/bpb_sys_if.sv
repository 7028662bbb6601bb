// Reset driven by the testbench

`timescale 1ns / 1ps

interface bpb_sys_if (
    input logic clk
);
  // Reset is asserted from time zero until the testbench has driven
  // rst_drive_n low once and then to a known 1. The driven variable itself
  // can start at 1 from a random start state, and an initial value on it
  // would collide with the clocking block drive in Verilator.
  logic rst_drive_n;
  logic reset_applied;
  wire  rst_n = reset_applied && (rst_drive_n === 1'b1);

  initial begin
    reset_applied = 1'b0;
    wait (rst_drive_n === 1'b0);
    reset_applied = 1'b1;
  end

  clocking drv_cb @(posedge clk);
    default input #1step output #1;
    output rst_drive_n;
  endclocking
endinterface
