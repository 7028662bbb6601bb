// APB4 register port and the interrupt line of bss_top

`timescale 1ns / 1ps

interface bss_apb_if (
    input logic clk,
    input logic rst_n
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  int          failures = 0;

  clocking drv_cb @(posedge clk);
    default input #1step output #1;
    output psel, penable, pwrite, paddr, pwdata, pstrb, pprot;
    input prdata, pready, pslverr, rst_n;
  endclocking

  // pready in reset is checked by the reset_apb test, which holds accesses through it
  a_reset_response :
  assert property (@(posedge clk) !rst_n |-> prdata == 32'h0 && !pslverr)
  else begin
    failures++;
    $error("%m: APB response in reset is not zero data without error");
  end

  a_no_wait_states :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) psel && penable |-> pready)
  else begin
    failures++;
    $error("%m: pready low in an access phase");
  end

  a_outputs_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      irq
  ) && (!(psel && penable) || !$isunknown(
      {pready, prdata, pslverr}
  )))
  else begin
    failures++;
    $error("%m: APB response or irq unknown");
  end
endinterface
