// Top-level testbench of the bpd_top netlist

`timescale 1ns / 1ps

module tb_bpd_gate;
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
  endclocking

  // Short runs for the netlist
  // The netlist is flat and no checker is bound, so the tests here wait on
  // nothing but the ports. Each run ends with the ledger, counter and
  // interrupt checks of the RTL testbench.
  class bpd_gate_env extends bpd_env;
    longint held_cycles;
    int occasions;
    int min_detections;

    function new(virtual bpd_soft_if s, virtual bpd_rec_if r, virtual bpd_apb_if a,
                 virtual bpd_sys_if y);
      super.new(s, r, a, y);
      sb.probed = 0;
      if (!$value$plusargs("occasions=%d", occasions)) occasions = 4;
      if (!$value$plusargs("min_detections=%d", min_detections)) min_detections = occasions;
    endfunction

    // Noiseless occasions on two contexts, one or two DCIs each
    task test_gate();
      bpd_occ sent[$];
      bit [31:0] value;
      configure(0, cfg_basic());
      configure(1, cfg_basic(8));

      // Identity, then both contexts read back
      for (int addr = 'h000; addr <= 'h018; addr += 4) apb.read(12'(addr), value);
      for (int ctx = 0; ctx < 2; ctx++)
        for (int offset = 'h00; offset <= 'h64; offset += 4)
          apb.read(ctx_reg(ctx, 7'(offset)), value);

      for (int n = 0; n < occasions; n++) begin
        int ctx = n % 2;
        bpd_occ_item item = new_occ(ctx, $urandom_range(0, 159));
        void'(item.place_random(sb.model.active[ctx], $urandom_range(1, 2), 20, 0.0));
        item.frame();
        send(item);
        sent.push_back(seen());
      end
      drain();
      foreach (sent[n])
        expect_that(sent[n] != null && sent[n].dets >= 1, $sformatf(
                    "model found no detection in occasion %0d", n));
    endtask

    task run_gate(string name);
      test = name;
      if (!$value$plusargs("bp=%d", sink.stall_pct)) sink.stall_pct = 50;
      if (!$value$plusargs("gap=%d", stream.gap_pct)) stream.gap_pct = 0;
      start();
      case (name)
        "gate":   test_gate();
        "smoke":  test_smoke();
        "random": test_random();
        default:  $fatal(1, "unknown test %s", name);
      endcase

      // Records must really be held back, or the run proves little about the
      // record queue of the netlist
      sink.manual = 1;
      rec_vif.drv_cb.tready <= 1'b1;
      drain();
      $display("%0d records, %0d detections in %0d cycles, %0d with a record held by backpressure",
               sb.n_complete + sb.n_aborted + sb.n_malformed + sb.n_detect, sb.n_detect, sb.cycle,
               held_cycles);
      if (name == "gate" && sb.n_complete != occasions)
        sb.fail($sformatf(
                "%0d COMPLETE occasion records, %0d occasions sent", sb.n_complete, occasions));
      if (sb.n_detect < min_detections)
        sb.fail($sformatf(
                "%0d detections, the gate-level test needs %0d", sb.n_detect, min_detections));
      if (held_cycles == 0) sb.fail("no record was held by backpressure");
      finish();
    endtask
  endclass

  bpd_gate_env env;
  longint cycle = 0;
  longint last_activity = 0;

  initial begin
    string test;
    int seed;
    if (!$value$plusargs("test=%s", test)) test = "gate";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("test %s", test);
    env = new(soft_if, rec_if, apb_if, sys_if);
    void'($value$plusargs("max_cycles=%d", env.max_cycles));
    void'($value$plusargs("stall_cycles=%d", env.stall_cycles));
    env.run_gate(test);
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
      env.sb.on_edge(e, mon_cb.rst_n);
      if (mon_cb.rst_n && mon_cb.m_valid && !mon_cb.m_ready) env.held_cycles++;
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
        $fatal(
            1,
            "watchdog: %0d occasions open and nothing moved for %0d cycles\nTEST FAILED",
            env.sb.open_count(),
            env.stall_cycles
        );
    end
  end
endmodule
