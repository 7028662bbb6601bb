// Top-level testbench of bss_top

`timescale 1ns / 1ps

module tb_bss_top;
  import bss_model_pkg::*;
  import bss_tb_pkg::*;
  import bss_test_pkg::*;

  // 61.44 MHz
  logic clk;
  initial clk = 1'b0;
  always #8.138 clk = ~clk;

  bss_sys_if sys_if (.clk(clk));
  bss_sample_if sample_if (
      .clk  (clk),
      .rst_n(sys_if.rst_n)
  );
  bss_rec_if rec_if (
      .clk  (clk),
      .rst_n(sys_if.rst_n)
  );
  bss_apb_if apb_if (
      .clk  (clk),
      .rst_n(sys_if.rst_n)
  );

  bss_top u_dut (
      .clk          (clk),
      .rst_n        (sys_if.rst_n),
      .s_axis_tvalid(sample_if.tvalid),
      .s_axis_tready(sample_if.tready),
      .s_axis_tdata (sample_if.tdata),
      .s_axis_tuser (sample_if.tuser),
      .m_axis_tvalid(rec_if.tvalid),
      .m_axis_tready(rec_if.tready),
      .m_axis_tdata (rec_if.tdata),
      .m_axis_tlast (rec_if.tlast),
      .psel         (apb_if.psel),
      .penable      (apb_if.penable),
      .pwrite       (apb_if.pwrite),
      .paddr        (apb_if.paddr),
      .pwdata       (apb_if.pwdata),
      .pstrb        (apb_if.pstrb),
      .pprot        (apb_if.pprot),
      .prdata       (apb_if.prdata),
      .pready       (apb_if.pready),
      .pslverr      (apb_if.pslverr),
      .irq          (apb_if.irq)
  );

  // Every port sampled just before each edge
  clocking mon_cb @(posedge clk);
    default input #1step;
    input rst_n = sys_if.rst_n;
    input s_valid = sample_if.tvalid, s_ready = sample_if.tready, s_data = sample_if.tdata;
    input s_user = sample_if.tuser;
    input m_valid = rec_if.tvalid, m_ready = rec_if.tready, m_data = rec_if.tdata;
    input m_last = rec_if.tlast;
    input psel = apb_if.psel, penable = apb_if.penable, pwrite = apb_if.pwrite;
    input paddr = apb_if.paddr, pwdata = apb_if.pwdata, pstrb = apb_if.pstrb;
    input prdata = apb_if.prdata, pready = apb_if.pready, pslverr = apb_if.pslverr;
    input irq = apb_if.irq;
  endclocking

  bss_env env;
  longint cycle = 0;

  initial begin
    string test;
    int seed;
    if (!$value$plusargs("test=%s", test)) test = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("test %s seed %0d", test, seed);
    env = new(sample_if, rec_if, apb_if, sys_if, seed);
    void'($value$plusargs("max_cycles=%d", env.max_cycles));
    void'($value$plusargs("stall_cycles=%d", env.stall_cycles));
    env.run(test);
    $finish;
  end

  initial begin
    bss_edge e;
    wait (env != null);
    forever begin
      @(mon_cb);
      cycle++;
      env.cycle = cycle;
      e = new();
      e.cycle = cycle;
      e.s_acc = mon_cb.s_valid === 1'b1 && mon_cb.s_ready === 1'b1;
      e.s_stall = mon_cb.s_valid === 1'b1 && mon_cb.s_ready !== 1'b1;
      e.s_data = mon_cb.s_data;
      e.s_user = mon_cb.s_user;
      e.m_beat = mon_cb.m_valid === 1'b1 && mon_cb.m_ready === 1'b1;
      e.m_data = mon_cb.m_data;
      e.m_last = mon_cb.m_last === 1'b1;
      e.apb = mon_cb.psel === 1'b1 && mon_cb.penable === 1'b1 && mon_cb.pready === 1'b1;
      e.pwrite = mon_cb.pwrite;
      e.paddr = mon_cb.paddr;
      e.pwdata = mon_cb.pwdata;
      e.pstrb = mon_cb.pstrb;
      e.prdata = mon_cb.prdata;
      e.pslverr = mon_cb.pslverr;
      e.irq = mon_cb.irq;
      env.sb.on_edge(e, mon_cb.rst_n === 1'b1);
      if (e.m_beat && e.m_last) env.last_record_cycle = cycle;
    end
  end

  // Cycle budget, and no record for too long while candidates wait
  initial begin
    longint idle_since = 0;
    wait (env != null);
    forever begin
      int waiting;
      @(posedge clk);
      if (cycle > env.max_cycles)
        $fatal(1, "watchdog: test still running after %0d cycles\nTEST FAILED", env.max_cycles);
      if (env.sink.stall_pct >= 100) env.last_record_cycle = cycle;
      waiting = env.sb.unmatched_complete();
      if (waiting == 0) idle_since = cycle;
      if (waiting > 0 && cycle - env.last_record_cycle > env.stall_cycles &&
          cycle - idle_since > env.stall_cycles)
        $fatal(1, "watchdog: %0d candidates with all samples in and no record for %0d cycles\nTEST FAILED",
               env.sb.unmatched_complete(), env.stall_cycles);
    end
  end
endmodule
