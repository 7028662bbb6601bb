// Top-level testbench of the bpb_top netlist

`timescale 1ns / 1ps

module tb_gate;
  import bpb_model_pkg::*;
  import bpb_tb_pkg::*;

  // 61.44 MHz
  logic clk;
  initial clk = 1'b0;
  always #8.138 clk = ~clk;

  bpb_sys_if sys_if (.clk(clk));
  bpb_llr_if llr_if (
      .clk  (clk),
      .rst_n(sys_if.rst_n)
  );
  bpb_rec_if rec_if (
      .clk  (clk),
      .rst_n(sys_if.rst_n)
  );
  bpb_apb_if apb_if (
      .clk  (clk),
      .rst_n(sys_if.rst_n)
  );
  bpb_probe_if probe_if (.clk(clk));

  bpb_top u_dut (
      .clk          (clk),
      .rst_n        (sys_if.rst_n),
      .s_axis_tvalid(llr_if.tvalid),
      .s_axis_tready(llr_if.tready),
      .s_axis_tdata (llr_if.tdata),
      .s_axis_tuser (llr_if.tuser),
      .s_axis_tlast (llr_if.tlast),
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

  // Probes tied off
  // The netlist is flat and keeps no unit ports, and no checker is bound, so
  // only tests that never wait on a probe can run here.
  assign probe_if.dec_busy = 1'b0;
  assign probe_if.load_start = 1'b0;
  assign probe_if.load_ctx = '0;
  assign probe_if.load_tag = '0;
  assign probe_if.load_store_wr = 1'b0;
  assign probe_if.chk_pending = 0;

  // Every port sampled just before each edge
  clocking mon_cb @(posedge clk);
    default input #1step;
    input rst_n = sys_if.rst_n;
    input s_valid = llr_if.tvalid, s_ready = llr_if.tready, s_data = llr_if.tdata;
    input s_user = llr_if.tuser, s_last = llr_if.tlast;
    input m_valid = rec_if.tvalid, m_ready = rec_if.tready, m_data = rec_if.tdata;
    input psel = apb_if.psel, penable = apb_if.penable, pwrite = apb_if.pwrite;
    input paddr = apb_if.paddr, pwdata = apb_if.pwdata, pstrb = apb_if.pstrb;
    input prdata = apb_if.prdata, pready = apb_if.pready, pslverr = apb_if.pslverr;
    input irq = apb_if.irq;
  endclocking

  // Records must really be held back, or the run proves little about the record queue
  class bpb_gate_env extends bpb_env;
    longint held_records;
    int min_records;

    function new(virtual bpb_llr_if llr_port, virtual bpb_rec_if rec_port,
                 virtual bpb_apb_if apb_port, virtual bpb_sys_if sys_port,
                 virtual bpb_probe_if probe_port);
      super.new(llr_port, rec_port, apb_port, sys_port, probe_port);
      if (!$value$plusargs("min_records=%d", min_records)) min_records = 2;
    endfunction

    virtual task run_test(string test);
      super.run_test(test);
      $display("%0d records, %0d cycles with a record held by backpressure", sb.records,
               held_records);
      if (sb.records < min_records)
        sb.fail($sformatf("%0d records, the gate-level test needs %0d", sb.records, min_records));
      if (held_records == 0) sb.fail("no record was held by backpressure");
    endtask
  endclass

  bpb_gate_env env;
  longint cycle = 0;
  longint last_activity = 0;

  initial begin
    string test;
    int seed;
    if (!$value$plusargs("test=%s", test)) test = "smoke";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("test %s", test);
    env = new(llr_if, rec_if, apb_if, sys_if, probe_if);
    env.run(test);
    $finish;
  end

  initial begin
    bpb_edge e;
    wait (env != null);
    forever begin
      @(mon_cb);
      cycle++;
      e = new();
      e.cycle = cycle;
      e.beat = mon_cb.s_valid && mon_cb.s_ready;
      e.tready = mon_cb.s_ready;
      e.tdata = mon_cb.s_data;
      e.tuser = mon_cb.s_user;
      e.tlast = mon_cb.s_last;
      e.apb = mon_cb.psel && mon_cb.penable && mon_cb.pready;
      e.apb_write = mon_cb.pwrite;
      e.paddr = mon_cb.paddr;
      e.pwdata = mon_cb.pwdata;
      e.pstrb = mon_cb.pstrb;
      e.prdata = mon_cb.prdata;
      e.pslverr = mon_cb.pslverr;
      e.record = mon_cb.m_valid && mon_cb.m_ready;
      e.m_valid = mon_cb.m_valid;
      e.m_ready = mon_cb.m_ready;
      e.rec = mon_cb.m_data;
      e.dec_busy = 1'b0;
      env.sb.on_edge(e, mon_cb.rst_n, mon_cb.irq);
      if (mon_cb.rst_n && mon_cb.m_valid && !mon_cb.m_ready) env.held_records++;
      if (e.beat || e.record) last_activity = cycle;
    end
  end

  // Watchdogs: a cycle budget, and no record or beat for too long with jobs in flight
  initial begin
    longint stall_cycles;
    if (!$value$plusargs("stall_cycles=%d", stall_cycles)) stall_cycles = 100000;
    wait (env != null);
    forever begin
      @(posedge clk);
      if (cycle > env.max_cycles)
        $fatal(1, "watchdog: test still running after %0d cycles", env.max_cycles);
      if (env.sb.outstanding() > 0 && cycle - last_activity > stall_cycles)
        $fatal(
            1,
            "watchdog: %0d jobs in flight and nothing moved for %0d cycles",
            env.sb.outstanding(),
            stall_cycles
        );
    end
  end
endmodule
