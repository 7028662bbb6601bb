// Reset of the bss_top testbench

`timescale 1ns / 1ps

interface bss_sys_if (
    input logic clk
);
  // Reset holds from time zero until the testbench first drives rst_drive_n
  // low, because the driven variable can start at 1 from a random state.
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
