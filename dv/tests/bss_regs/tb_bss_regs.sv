// Testbench of bss_regs against a cycle model of the register map

`timescale 1ns / 1ps

`include "bss_defs.vh"

// Random numbers drawn alike in every simulator
class Prng;
  local longint unsigned state;

  function new(longint unsigned seed);
    longint unsigned z;
    z = seed ^ 64'h5851_f42d_4c95_7f2d;
    z = (z ^ (z >> 33)) * 64'hff51_afd7_ed55_8ccd;
    z = (z ^ (z >> 33)) * 64'hc4ce_b9fe_1a85_ec53;
    state = z ^ (z >> 33);
  endfunction

  function int unsigned word();
    longint unsigned z;
    state = state + 64'h9e37_79b9_7f4a_7c15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    z = z ^ (z >> 31);
    return z[31:0];
  endfunction

  function int range(int low, int high);
    return low + int'(word() % unsigned'(high - low + 1));
  endfunction

  function bit chance(int percent);
    return range(0, 99) < percent;
  endfunction
endclass

// Inputs of one cycle
class Stimulus;
  bit        rst_n;
  bit        psel;
  bit        penable;
  bit        pwrite;
  bit [11:0] paddr;
  bit [31:0] pwdata;
  bit [ 3:0] pstrb;
  bit [47:0] sample_time;
  bit        ev_sample;
  bit        ev_rate_err;
  bit        ev_segment;
  bit        ev_cand;
  bit        ev_drop;
  bit        ev_record;
  bit [ 2:0] ev_status;
  bit        ev_flush_done;
  bit [ 4:0] cand_level;
  bit        flushing;
  bit        busy;
endclass

// The register map as the interface specification describes it
class RegModel;
  // Counter order: samples, cand, drop, detected, no_sss, no_dmrs, overrun,
  // trunc, flushed, rate_err, segments
  localparam int COUNTERS = 11;

  bit [31:0] cfg_shadow;
  bit [15:0] t_pss_shadow;
  bit [15:0] t_sss_shadow;
  bit [15:0] t_dmrs_shadow;
  bit [31:0] cfg_act;
  bit [15:0] t_pss_act;
  bit [15:0] t_sss_act;
  bit [15:0] t_dmrs_act;
  bit [3:0] generation;
  bit refused;
  bit [1:0] reason;
  bit [7:0] irq_status;
  bit [7:0] irq_enable;
  bit [31:0] counter[COUNTERS];
  bit [15:0] time_hi;
  bit flush_pending;

  // Scenario counts
  int commits_passed;
  int refusals[4];
  int wraps;
  int clear_with_event;
  int w1c_with_set;
  int time_lo_reads;
  int errors_bad_addr;
  int errors_ro_write;
  int strobe_partial;
  int cmd_combos;

  function void reset();
    cfg_shadow = 32'h0009_0872;
    t_pss_shadow = 16'd960;
    t_sss_shadow = 16'd6554;
    t_dmrs_shadow = 16'd25500;
    cfg_act = cfg_shadow;
    t_pss_act = t_pss_shadow;
    t_sss_act = t_sss_shadow;
    t_dmrs_act = t_dmrs_shadow;
    generation = 0;
    refused = 0;
    reason = 0;
    irq_status = 0;
    irq_enable = 0;
    foreach (counter[i]) counter[i] = 0;
    time_hi = 0;
    flush_pending = 0;
  endfunction

  // 0 none, 1 read-only, 2 read-write, 3 write-only
  static function int kind(bit [11:0] addr);
    bit [11:0] a = {addr[11:2], 2'b00};
    if (a inside {12'h000, 12'h004, 12'h014, 12'h018, 12'h01C}) return 1;
    if (a >= 12'h030 && a <= 12'h068) return 1;
    if (a inside {12'h008, 12'h00C, 12'h020, 12'h024, 12'h028, 12'h02C}) return 2;
    if (a == 12'h010) return 3;
    return 0;
  endfunction

  function bit [31:0] read_value(bit [11:0] addr, Stimulus s);
    bit [11:0] a = {addr[11:2], 2'b00};
    case (a)
      12'h000: return 32'h4253_5343;
      12'h004: return 32'h0000_0100;
      12'h008: return {24'd0, irq_status};
      12'h00C: return {24'd0, irq_enable};
      12'h014:
      return {11'd0, s.cand_level, 6'd0, s.busy, s.flushing, 1'b0, reason, refused, generation};
      12'h018: return s.sample_time[31:0];
      12'h01C: return {16'd0, time_hi};
      12'h020: return cfg_shadow;
      12'h024: return {16'd0, t_pss_shadow};
      12'h028: return {16'd0, t_sss_shadow};
      12'h02C: return {16'd0, t_dmrs_shadow};
      12'h030: return cfg_act;
      12'h034: return {16'd0, t_pss_act};
      12'h038: return {16'd0, t_sss_act};
      12'h03C: return {16'd0, t_dmrs_act};
      default: begin
        if (a >= 12'h040 && a <= 12'h068) return counter[4'((a-12'h040)>>2)];
        return 32'd0;
      end
    endcase
  endfunction

  static function bit [31:0] strobed(bit [31:0] old_value, bit [31:0] new_value, bit [3:0] strb,
                                     bit [31:0] mask);
    bit [31:0] r = old_value;
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) r[8*b+:8] = new_value[8*b+:8];
    end
    return r & mask;
  endfunction

  // Expected APB outputs of the cycle
  function void outputs(Stimulus s, output bit [31:0] prdata, output bit pslverr);
    bit access = s.rst_n && s.psel && s.penable;
    int k = kind(s.paddr);
    bit error = (k == 0) || (s.pwrite && k == 1);
    prdata  = 0;
    pslverr = access && error;
    if (access && !s.pwrite && !error && k != 3) prdata = read_value(s.paddr, s);
  endfunction

  function bit irq();
    return |(irq_status & irq_enable);
  endfunction

  function bit [64:0] cfg_active_bus();
    bit [64:0] bus;
    bus[0] = cfg_act[0];
    bus[2:1] = cfg_act[2:1];
    bus[5:3] = cfg_act[6:4];
    bus[11:6] = cfg_act[13:8];
    bus[16:12] = cfg_act[20:16];
    bus[32:17] = t_pss_act;
    bus[48:33] = t_sss_act;
    bus[64:49] = t_dmrs_act;
    return bus;
  endfunction

  // State after the cycle
  function void step(Stimulus s);
    bit access = s.rst_n && s.psel && s.penable;
    int k = kind(s.paddr);
    bit error = (k == 0) || (s.pwrite && k == 1);
    bit [11:0] a = {s.paddr[11:2], 2'b00};
    bit wr = access && s.pwrite && !error;
    bit cmd = wr && a == 12'h010 && s.pstrb[0];
    bit commit = cmd && s.pwdata[0];
    bit flush = cmd && s.pwdata[1];
    bit clear = cmd && s.pwdata[2];
    bit [7:0] set;
    bit [7:0] clr;
    bit [COUNTERS-1:0] inc;
    int code;

    if (!s.rst_n) begin
      reset();
      return;
    end

    if (access && error) begin
      if (k == 0) errors_bad_addr++;
      else errors_ro_write++;
    end
    if (wr && s.pstrb != 4'hf) strobe_partial++;
    if (cmd && $countones(s.pwdata[2:0]) > 1) cmd_combos++;

    // events
    inc = 0;
    inc[0] = s.ev_sample;
    inc[1] = s.ev_cand;
    inc[2] = s.ev_drop;
    if (s.ev_record) begin
      case (s.ev_status)
        3'd1: inc[3] = 1;
        3'd2: inc[4] = 1;
        3'd3: inc[5] = 1;
        3'd4: inc[6] = 1;
        3'd5: inc[7] = 1;
        3'd6: inc[8] = 1;
        default: ;
      endcase
    end
    inc[9] = s.ev_rate_err;
    inc[10] = s.ev_segment;

    set = 0;
    set[0] = s.ev_record;
    set[1] = s.ev_record && s.ev_status == 3'd1;
    set[2] = s.ev_drop;
    set[3] = s.ev_record && s.ev_status == 3'd4;
    set[4] = s.ev_record && s.ev_status == 3'd5;
    set[5] = s.ev_rate_err;
    set[7] = s.ev_flush_done;

    // commit check
    code = 0;
    if (commit) begin
      if (cfg_shadow[2:1] == 2'd3) code = 1;
      else if (cfg_shadow[13:8] < 2) code = 2;
      else if (cfg_shadow[20:16] > 17) code = 3;
      if (code != 0) begin
        set[6]  = 1;
        refused = 1;
        reason  = code[1:0];
        refusals[code]++;
      end else begin
        cfg_act = cfg_shadow;
        t_pss_act = t_pss_shadow;
        t_sss_act = t_sss_shadow;
        t_dmrs_act = t_dmrs_shadow;
        if (generation == 4'd15) wraps++;
        generation = generation + 1;
        refused = 0;
        reason = 0;
        commits_passed++;
      end
    end

    clr = (wr && a == 12'h008 && s.pstrb[0]) ? s.pwdata[7:0] : 8'd0;
    if ((clr & set) != 0) w1c_with_set++;
    irq_status = (irq_status & ~clr) | set;
    if (wr && a == 12'h00C && s.pstrb[0]) irq_enable = s.pwdata[7:0];

    if (clear && inc != 0) clear_with_event++;
    foreach (counter[i]) counter[i] = clear ? 32'(inc[i]) : counter[i] + 32'(inc[i]);

    if (wr) begin
      case (a)
        12'h020: cfg_shadow = strobed(cfg_shadow, s.pwdata, s.pstrb, 32'h001f_3f77);
        12'h024: t_pss_shadow = 16'(strobed({16'd0, t_pss_shadow}, s.pwdata, s.pstrb, 32'hffff));
        12'h028: t_sss_shadow = 16'(strobed({16'd0, t_sss_shadow}, s.pwdata, s.pstrb, 32'hffff));
        12'h02C: t_dmrs_shadow = 16'(strobed({16'd0, t_dmrs_shadow}, s.pwdata, s.pstrb, 32'hffff));
        default: ;
      endcase
    end

    if (access && !s.pwrite && a == 12'h018) begin
      time_hi = s.sample_time[47:32];
      time_lo_reads++;
    end
    flush_pending = flush;
  endfunction
endclass

module tb_bss_regs;

  localparam int CYCLES = 200_000;

  // Transfers held through reset
  localparam bit [11:0] ADDR_CFG = 12'h020;
  localparam bit [31:0] CFG_RESET = 32'h0009_0872;
  localparam bit [31:0] CFG_WRITTEN = 32'h0005_1f01;
  localparam int RESET_CYCLES = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   now = 0;

  always #5 clk = ~clk;

  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;
  wire [`BSS_CFG_W-1:0] cfg_active;
  wire [`BSS_GEN_W-1:0] cfg_gen;
  wire flush_req;
  logic [47:0] sample_time;
  logic ev_sample;
  logic ev_rate_err;
  logic ev_segment;
  logic ev_cand;
  logic ev_drop;
  logic ev_record;
  logic [2:0] ev_status;
  logic ev_flush_done;
  logic [4:0] cand_level;
  logic flushing;
  logic busy;

  bss_regs dut (
      .clk          (clk),
      .rst_n        (rst_n),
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
      .irq          (irq),
      .cfg_active   (cfg_active),
      .cfg_gen      (cfg_gen),
      .flush_req    (flush_req),
      .sample_time  (sample_time),
      .ev_sample    (ev_sample),
      .ev_rate_err  (ev_rate_err),
      .ev_segment   (ev_segment),
      .ev_cand      (ev_cand),
      .ev_drop      (ev_drop),
      .ev_record    (ev_record),
      .ev_status    (ev_status),
      .ev_flush_done(ev_flush_done),
      .cand_level   (cand_level),
      .flushing     (flushing),
      .busy         (busy)
  );

  Prng rng;
  RegModel model;
  int errors = 0;
  int first_cycle_accesses = 0;
  int reset_accesses = 0;

  // APB transfer in progress: 0 idle, 1 setup done, access next
  int apb_phase = 0;
  bit [11:0] next_addr;
  bit next_write;
  bit [31:0] next_data;
  bit [3:0] next_strb;
  int event_rate = 20;
  bit [47:0] time_now;

  // APB response of the last cycle run
  bit [31:0] seen_prdata;
  bit seen_pready;
  bit seen_pslverr;

  // Scripted transfers run ahead of random ones
  typedef struct {
    bit write;
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0] strb;
  } transfer_t;
  transfer_t script[$];

  function automatic void fail(string message);
    errors++;
    $error("t=%0d: %s", now, message);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic bit [11:0] random_addr();
    int pick = rng.range(0, 99);
    bit [11:0] a;
    if (pick < 85) a = 12'(rng.range(0, 26) * 4);
    else if (pick < 95) a = 12'(rng.range(27, 1023) * 4);
    else a = 12'(rng.range(0, 4095));
    if (rng.chance(10)) a[1:0] = 2'(rng.range(0, 3));
    return a;
  endfunction

  function automatic bit [31:0] random_data(bit [11:0] addr);
    bit [31:0] d = rng.word();
    case ({
      addr[11:2], 2'b00
    })
      12'h020: begin
        if (rng.chance(70)) begin
          d[2:1]   = rng.chance(15) ? 2'd3 : 2'(rng.range(0, 2));
          d[13:8]  = rng.chance(15) ? 6'(rng.range(0, 1)) : 6'(rng.range(2, 63));
          d[20:16] = rng.chance(15) ? 5'(rng.range(18, 31)) : 5'(rng.range(0, 17));
        end
      end
      12'h010: d = rng.chance(70) ? 32'(rng.range(1, 7)) : d;
      12'h008: d = rng.chance(50) ? 32'(1 << rng.range(0, 7)) : d;
      default: ;
    endcase
    return d;
  endfunction

  // Drive one cycle of inputs
  task automatic drive(Stimulus s);
    rst_n = s.rst_n;
    psel = s.psel;
    penable = s.penable;
    pwrite = s.pwrite;
    paddr = s.paddr;
    pwdata = s.pwdata;
    pstrb = s.pstrb;
    pprot = 3'(rng.range(0, 7));
    sample_time = s.sample_time;
    ev_sample = s.ev_sample;
    ev_rate_err = s.ev_rate_err;
    ev_segment = s.ev_segment;
    ev_cand = s.ev_cand;
    ev_drop = s.ev_drop;
    ev_record = s.ev_record;
    ev_status = s.ev_status;
    ev_flush_done = s.ev_flush_done;
    cand_level = s.cand_level;
    flushing = s.flushing;
    busy = s.busy;
  endtask

  function automatic Stimulus make_stimulus(bit reset_now, bit force_setup);
    Stimulus s = new();
    s.rst_n = !reset_now;
    // APB
    if (apb_phase == 0) begin
      if (force_setup || rng.chance(60)) begin
        if (script.size() != 0) begin
          transfer_t t = script.pop_front();
          next_write = t.write;
          next_addr  = t.addr;
          next_data  = t.data;
          next_strb  = t.strb;
        end else begin
          next_write = rng.chance(50);
          next_addr  = random_addr();
          next_data  = random_data(next_addr);
          next_strb  = rng.chance(80) ? 4'hf : 4'(rng.range(0, 15));
        end
        s.psel = 1;
        s.penable = 0;
        apb_phase = 1;
      end
    end else begin
      // pready is low in reset, so the master holds the access phase
      s.psel = 1;
      s.penable = 1;
      apb_phase = reset_now ? 1 : 0;
    end
    if (s.psel) begin
      s.pwrite = next_write;
      s.paddr  = next_addr;
      s.pwdata = next_write ? next_data : rng.word();
      s.pstrb  = next_write ? next_strb : 4'h0;
    end else begin
      s.pwrite = rng.chance(50);
      s.paddr  = 12'(rng.range(0, 4095));
      s.pwdata = rng.word();
      s.pstrb  = 4'(rng.range(0, 15));
    end
    // events
    s.ev_sample = rng.chance(event_rate * 2);
    if (s.ev_sample) time_now = time_now + 1;
    if (rng.chance(1)) time_now = {rng.word(), 16'(rng.word())};
    s.sample_time = time_now;
    s.ev_rate_err = rng.chance(event_rate / 2);
    s.ev_segment = rng.chance(event_rate / 2);
    s.ev_cand = rng.chance(event_rate);
    s.ev_drop = !s.ev_cand && rng.chance(event_rate / 2);
    s.ev_record = rng.chance(event_rate);
    s.ev_status = 3'(rng.range(0, 7));
    s.ev_flush_done = rng.chance(event_rate / 4);
    s.cand_level = 5'(rng.range(0, 16));
    s.flushing = rng.chance(30);
    s.busy = rng.chance(50);
    return s;
  endfunction

  // Compare the outputs of the current cycle, just before the edge
  task automatic check(Stimulus s);
    bit [31:0] exp_prdata;
    bit exp_pslverr;
    model.outputs(s, exp_prdata, exp_pslverr);
    if (pready !== s.rst_n) fail($sformatf("pready %b with rst_n %b", pready, s.rst_n));
    if (prdata !== exp_prdata)
      fail($sformatf(
           "prdata %h, expected %h (addr %h write %0d)", prdata, exp_prdata, s.paddr, s.pwrite));
    if (pslverr !== exp_pslverr)
      fail($sformatf(
           "pslverr %b, expected %b (addr %h write %0d)", pslverr, exp_pslverr, s.paddr, s.pwrite));
    if (s.rst_n) begin
      if (irq !== model.irq()) fail($sformatf("irq %b, expected %b", irq, model.irq()));
      if (cfg_active !== model.cfg_active_bus())
        fail($sformatf("cfg_active %h, expected %h", cfg_active, model.cfg_active_bus()));
      if (cfg_gen !== model.generation)
        fail($sformatf("cfg_gen %0d, expected %0d", cfg_gen, model.generation));
      if (flush_req !== model.flush_pending)
        fail($sformatf("flush_req %b, expected %b", flush_req, model.flush_pending));
    end else begin
      if (irq !== 1'b0) fail("irq high in reset");
    end
  endtask

  // One cycle: drive, compare, sample the APB response and step the model
  task automatic run_cycle(Stimulus s);
    drive(s);
    #1;
    check(s);
    seen_prdata  = prdata;
    seen_pready  = pready;
    seen_pslverr = pslverr;
    @(posedge clk);
    model.step(s);
    now++;
  endtask

  task automatic run_cycles(int count, int reset_at);
    for (int i = 0; i < count; i++) begin
      Stimulus s;
      @(negedge clk);
      s = make_stimulus(i < reset_at, i == reset_at - 1);
      if (!s.rst_n && s.psel && s.penable) reset_accesses++;
      if (i == reset_at && s.psel && s.penable) first_cycle_accesses++;
      run_cycle(s);
    end
  endtask

  // One directed cycle with every event input quiet
  task automatic apb_cycle(bit reset_now, bit select, bit enable, bit write, bit [11:0] addr,
                           bit [31:0] wdata);
    Stimulus s = new();
    s.rst_n = !reset_now;
    s.psel = select;
    s.penable = enable;
    s.pwrite = write;
    s.paddr = addr;
    s.pwdata = wdata;
    s.pstrb = write ? 4'hf : 4'h0;
    s.sample_time = time_now;
    @(negedge clk);
    run_cycle(s);
  endtask

  // Setup, then access phases until pready, with rst_n low in the first
  // reset_cycles of them. completed counts the access phases from 1, and is 0
  // if pready never came.
  task automatic apb_transfer(bit write, bit [11:0] addr, bit [31:0] wdata, int reset_cycles,
                              output bit [31:0] data, output bit error, output int completed);
    completed = 0;
    apb_cycle(0, 1, 0, write, addr, wdata);
    do begin
      completed++;
      apb_cycle(completed <= reset_cycles, 1, 1, write, addr, wdata);
    end while (!seen_pready && completed < reset_cycles + 4);
    if (!seen_pready) completed = 0;
    data  = seen_prdata;
    error = seen_pslverr;
    apb_cycle(0, 0, 0, 0, 12'h000, 32'h0);
  endtask

  // A read and a write of CFG held through a two-cycle reset
  task automatic held_through_reset();
    bit [31:0] data;
    bit error;
    int completed;

    apb_transfer(1, ADDR_CFG, CFG_WRITTEN, 0, data, error, completed);

    apb_transfer(0, ADDR_CFG, 32'h0, RESET_CYCLES, data, error, completed);
    if (completed != RESET_CYCLES + 1 || error)
      fail($sformatf("held read ended in access cycle %0d, pslverr %b", completed, error));
    if (data !== CFG_RESET)
      fail($sformatf("held read returned CFG %h, expected %h", data, CFG_RESET));

    apb_transfer(1, ADDR_CFG, CFG_WRITTEN, RESET_CYCLES, data, error, completed);
    if (completed != RESET_CYCLES + 1 || error)
      fail($sformatf("held write ended in access cycle %0d, pslverr %b", completed, error));
    apb_transfer(0, ADDR_CFG, 32'h0, 0, data, error, completed);
    if (data !== CFG_WRITTEN)
      fail($sformatf("CFG %h after a write held through reset, expected %h", data, CFG_WRITTEN));
  endtask

  function automatic void add(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hf);
    transfer_t t;
    t.write = write;
    t.addr  = addr;
    t.data  = data;
    t.strb  = strb;
    script.push_back(t);
  endfunction

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng   = new(longint'(seed));
    model = new();
    model.reset();
    time_now = 48'(rng.word());

    // Random state before the first reset is not compared
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    pstrb = 0;
    pprot = 0;
    sample_time = 0;
    {ev_sample, ev_rate_err, ev_segment, ev_cand, ev_drop, ev_record, ev_flush_done} = '0;
    ev_status = 0;
    cand_level = 0;
    flushing = 0;
    busy = 0;

    // Every register after reset, with accesses during the reset
    for (int a = 0; a < 27; a++) add(0, 12'(a * 4), 0);
    add(0, 12'h06C, 0);
    add(0, 12'hFFC, 0);
    repeat (3) begin
      @(negedge clk);
      rst_n = 0;
    end
    held_through_reset();
    apb_phase = 0;
    run_cycles(400, 6);

    // Commits: each refusal code, then valid ones past a generation wrap
    add(1, 12'h020, 32'h0009_0876);
    add(1, 12'h010, 32'h1);
    add(0, 12'h014, 0);
    add(1, 12'h020, 32'h0009_0172);
    add(1, 12'h010, 32'h1);
    add(0, 12'h014, 0);
    add(1, 12'h020, 32'h0012_0872);
    add(1, 12'h010, 32'h1);
    add(0, 12'h014, 0);
    add(1, 12'h020, 32'h001f_0176);
    add(1, 12'h010, 32'h1);
    add(0, 12'h014, 0);
    for (int g = 0; g < 18; g++) begin
      add(1, 12'h020, {11'd0, 5'(g), 2'd0, 6'(2 + g), 1'b0, 3'(g), 1'b0, 2'(g % 3), 1'b1});
      add(1, 12'h024, 32'(g * 1000));
      add(1, 12'h010, 32'h1);
      add(0, 12'h030, 0);
    end
    // Partial strobes, read-only writes, TIME_LO and TIME_HI, W1C
    add(1, 12'h020, 32'hffff_ffff, 4'b0100);
    add(1, 12'h024, 32'h0000_abcd, 4'b0010);
    add(1, 12'h000, 32'h1234_5678);
    add(1, 12'h030, 32'h1234_5678);
    add(1, 12'h018, 32'h1);
    add(0, 12'h018, 0);
    add(0, 12'h01C, 0);
    add(0, 12'h010, 0);
    add(1, 12'h00C, 32'hff);
    add(1, 12'h008, 32'hff);
    add(1, 12'h010, 32'h7);
    add(1, 12'h010, 32'h6);
    add(1, 12'h010, 32'h3);
    event_rate = 20;
    run_cycles(CYCLES / 2, 0);

    // Dense events for set and clear in one cycle, then a reset in the middle
    event_rate = 60;
    for (int i = 0; i < 200; i++) begin
      add(1, 12'h008, rng.word());
      add(1, 12'h010, 32'h4);
    end
    run_cycles(20_000, 0);
    event_rate = 10;
    add(0, 12'h018, 0);
    run_cycles(CYCLES / 2, 3);

    $display("commits %0d, refusals %0d/%0d/%0d, wraps %0d, clear with event %0d",
             model.commits_passed, model.refusals[1], model.refusals[2], model.refusals[3],
             model.wraps, model.clear_with_event);
    $display("w1c with set %0d, TIME_LO reads %0d, bad address %0d, read-only writes %0d",
             model.w1c_with_set, model.time_lo_reads, model.errors_bad_addr, model.errors_ro_write);
    $display(
        "partial strobes %0d, command combinations %0d, accesses in reset %0d, first cycle %0d",
        model.strobe_partial, model.cmd_combos, reset_accesses, first_cycle_accesses);

    if (model.commits_passed < 18 || model.wraps == 0) fail("too few commits");
    if (model.refusals[1] == 0 || model.refusals[2] == 0 || model.refusals[3] == 0)
      fail("a refusal code was not reached");
    if (model.clear_with_event == 0 || model.w1c_with_set == 0)
      fail("a meeting case was not reached");
    if (model.time_lo_reads == 0 || model.errors_bad_addr == 0 || model.errors_ro_write == 0)
      fail("an access case was not reached");
    if (model.strobe_partial == 0 || model.cmd_combos == 0) fail("a write case was not reached");

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #100_000_000;
    $fatal(1, "timeout");
  end

endmodule
