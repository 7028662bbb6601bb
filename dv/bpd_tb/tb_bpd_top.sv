// Top-level testbench of bpd_top

`timescale 1ns / 1ps

module tb_bpd_top;
  import bpd_model_pkg::*;
  import bpd_tb_pkg::*;
  import bpd_test_pkg::*;

  // 61.44 MHz
  logic clk;
  initial clk = 1'b0;
  always #8.138 clk = ~clk;

  bpd_sys_if sys_if (.clk(clk));
  bpd_soft_if soft_if (
      .clk  (clk),
      .rst_n(sys_if.rst_n)
  );
  bpd_rec_if rec_if (
      .clk  (clk),
      .rst_n(sys_if.rst_n)
  );
  bpd_apb_if apb_if (
      .clk  (clk),
      .rst_n(sys_if.rst_n)
  );
  bpd_probe_if probe_if (.clk(clk));

  bpd_top u_dut (
      .clk          (clk),
      .rst_n        (sys_if.rst_n),
      .s_axis_tvalid(soft_if.tvalid),
      .s_axis_tready(soft_if.tready),
      .s_axis_tdata (soft_if.tdata),
      .s_axis_tuser (soft_if.tuser),
      .s_axis_tlast (soft_if.tlast),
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

  // Unit ports for the phase of each occasion
  assign probe_if.occ_start = u_dut.u_ingest.occ_start;
  assign probe_if.occ_start_slot = u_dut.u_ingest.occ_start_slot;
  assign probe_if.occ_start_buf = u_dut.u_ingest.occ_start_buf;
  assign probe_if.exp_done = u_dut.u_search.exp_done;
  assign probe_if.exp_done_buf = u_dut.u_search.exp_done_buf;
  assign probe_if.fe_start = u_dut.u_seq.fe_start;
  assign probe_if.fe_jd = u_dut.u_seq.fe_jd;
  assign probe_if.ld_done = u_dut.u_seq.ld_done;
  assign probe_if.res_valid = u_dut.u_post.res_valid;
  assign probe_if.res_ready = u_dut.u_post.res_ready;
  assign probe_if.res_jd_flat = u_dut.u_post.res_jd_flat;
  assign probe_if.recq_full = u_dut.u_post.u_recq.full;

  // Every port sampled just before each edge
  clocking mon_cb @(posedge clk);
    default input #1step;
    input rst_n = sys_if.rst_n;
    input s_valid = soft_if.tvalid, s_ready = soft_if.tready, s_data = soft_if.tdata;
    input s_user = soft_if.tuser, s_last = soft_if.tlast;
    input m_valid = rec_if.tvalid, m_ready = rec_if.tready, m_data = rec_if.tdata;
    input m_last = rec_if.tlast;
    input psel = apb_if.psel, penable = apb_if.penable, pwrite = apb_if.pwrite;
    input paddr = apb_if.paddr, pwdata = apb_if.pwdata, pstrb = apb_if.pstrb;
    input prdata = apb_if.prdata, pready = apb_if.pready, pslverr = apb_if.pslverr;
    input irq = apb_if.irq;
    input occ_start = probe_if.occ_start, occ_start_slot = probe_if.occ_start_slot;
    input occ_start_buf = probe_if.occ_start_buf;
    input exp_done = probe_if.exp_done, exp_done_buf = probe_if.exp_done_buf;
    input fe_start = probe_if.fe_start, fe_jd = probe_if.fe_jd, ld_done = probe_if.ld_done;
    input res_valid = probe_if.res_valid, res_ready = probe_if.res_ready;
    input res_jd_flat = probe_if.res_jd_flat, recq_full = probe_if.recq_full;
  endclocking

  bpd_env env;
  longint cycle = 0;
  longint last_activity = 0;

  initial begin
    string test;
    int seed;
    if (!$value$plusargs("test=%s", test)) test = "smoke";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("test %s", test);
    env = new(soft_if, rec_if, apb_if, sys_if);
    void'($value$plusargs("max_cycles=%d", env.max_cycles));
    void'($value$plusargs("stall_cycles=%d", env.stall_cycles));
    env.run(test);
    $finish;
  end

  initial begin
    bpd_edge e;
    wait (env != null);
    forever begin
      @(mon_cb);
      cycle++;
      e = new();
      e.cycle = cycle;
      e.beat = mon_cb.s_valid && mon_cb.s_ready;
      e.s_data = mon_cb.s_data;
      e.s_user = mon_cb.s_user;
      e.s_last = mon_cb.s_last;
      e.m_beat = mon_cb.m_valid && mon_cb.m_ready;
      e.m_ready = mon_cb.m_ready;
      e.m_data = mon_cb.m_data;
      e.m_last = mon_cb.m_last;
      e.apb = mon_cb.psel && mon_cb.penable && mon_cb.pready;
      e.pwrite = mon_cb.pwrite;
      e.paddr = mon_cb.paddr;
      e.pwdata = mon_cb.pwdata;
      e.pstrb = mon_cb.pstrb;
      e.prdata = mon_cb.prdata;
      e.pslverr = mon_cb.pslverr;
      e.irq = mon_cb.irq;
      e.s_valid = mon_cb.s_valid;
      e.s_ready = mon_cb.s_ready;
      e.m_valid = mon_cb.m_valid;
      e.occ_start = mon_cb.occ_start;
      e.occ_start_slot = mon_cb.occ_start_slot;
      e.occ_start_buf = mon_cb.occ_start_buf;
      e.exp_done = mon_cb.exp_done;
      e.exp_done_buf = mon_cb.exp_done_buf;
      e.fe_start = mon_cb.fe_start;
      e.fe_jd = mon_cb.fe_jd;
      e.ld_done = mon_cb.ld_done;
      e.res_taken = mon_cb.res_valid & mon_cb.res_ready;
      e.res_jd_flat = mon_cb.res_jd_flat;
      e.recq_full = mon_cb.recq_full;
      env.sb.on_edge(e, mon_cb.rst_n);
      if (e.beat || e.m_beat) last_activity = cycle;
    end
  end

  // Watchdogs: a cycle budget, and nothing moving with occasions open
  initial begin
    wait (env != null);
    forever begin
      @(posedge clk);
      if (cycle > env.max_cycles)
        $fatal(1, "watchdog: test still running after %0d cycles\nTEST FAILED", env.max_cycles);
      if (env.sb.open_count() > 0 && cycle - last_activity > env.stall_cycles)
        $fatal(1, "watchdog: %0d occasions open and nothing moved for %0d cycles\nTEST FAILED",
               env.sb.open_count(), env.stall_cycles);
    end
  end
endmodule
