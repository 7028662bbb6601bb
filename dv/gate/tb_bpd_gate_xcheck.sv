// Reset of the bpd_top netlist from an unknown start

`timescale 1ns / 1ps

module tb_bpd_gate_xcheck;
  `include "bpd_defs.vh"

  localparam int RESET_CYCLES = 5;
  localparam int IDLE_CYCLES = 16;

  // 61.44 MHz
  logic clk;
  initial clk = 1'b0;
  always #8.138 clk = ~clk;

  logic        rst_n;
  logic        s_axis_tvalid;
  logic        s_axis_tready;
  logic [71:0] s_axis_tdata;
  logic [14:0] s_axis_tuser;
  logic        s_axis_tlast;
  logic        m_axis_tvalid;
  logic        m_axis_tready;
  logic [63:0] m_axis_tdata;
  logic        m_axis_tlast;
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

  bpd_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  int failures = 0;

  // Control outputs, checked in the middle of the cycle
  task automatic check_known(string phase, int cycle);
    logic [5:0] control;
    control = {s_axis_tready, m_axis_tvalid, m_axis_tlast, pready, pslverr, irq};
    if ($isunknown(control)) begin
      failures++;
      $error(
          "%s cycle %0d: s_axis_tready %b m_axis_tvalid %b m_axis_tlast %b pready %b pslverr %b irq %b",
          phase, cycle, s_axis_tready, m_axis_tvalid, m_axis_tlast, pready, pslverr, irq);
    end
  endtask

  initial begin
    // Inputs idle and known, registers and RAMs unknown
    rst_n = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tuser = '0;
    s_axis_tlast = 1'b0;
    m_axis_tready = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;

    for (int cycle = 1; cycle <= RESET_CYCLES; cycle++) begin
      @(posedge clk);
      @(negedge clk);
      check_known("reset", cycle);
    end
    rst_n = 1'b1;

    for (int cycle = 1; cycle <= IDLE_CYCLES; cycle++) begin
      @(posedge clk);
      @(negedge clk);
      check_known("idle after reset", cycle);
    end

    // One ID read, whose response must be known in its access phase
    psel  = 1'b1;
    paddr = `BPD_REG_ID;
    @(negedge clk);
    penable = 1'b1;
    #4;
    check_known("ID read", 1);
    if (prdata !== `BPD_ID_VALUE || pslverr !== 1'b0 || pready !== 1'b1) begin
      failures++;
      $error("ID read: pready %b pslverr %b prdata %h", pready, pslverr, prdata);
    end
    @(posedge clk);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    for (int cycle = 1; cycle <= 4; cycle++) begin
      @(posedge clk);
      @(negedge clk);
      check_known("idle after the read", cycle);
    end

    if (failures != 0) $fatal(1, "%0d checks found an unknown control output", failures);
    $display("control outputs known through reset, %0d idle cycles and an ID read",
             IDLE_CYCLES + 4);
    $display("TEST PASSED");
    $finish;
  end
endmodule
