// Testbench of bpd_regs

`include "bpd_defs.vh"

interface tb_bpd_regs_if (
    input logic clk
);
  logic                                rst_n;
  logic                                psel;
  logic                                penable;
  logic                                pwrite;
  logic [             `BPD_ADDR_W-1:0] paddr;
  logic [                        31:0] pwdata;
  logic [                         3:0] pstrb;
  logic [                         2:0] pprot;
  logic [                        31:0] prdata;
  logic                                pready;
  logic                                pslverr;
  logic                                irq;
  logic [            `BPD_NUM_CTX-1:0] act_enable;
  logic [`BPD_NUM_CTX*`BPD_NCCE_W-1:0] act_ncce_flat;
  logic                                occ_slot_avail;
  logic [              `BPD_OCC_W-1:0] occ_free_slot;
  logic                                occ_accept;
  logic [              `BPD_CTX_W-1:0] occ_accept_ctx;
  logic [          `BPD_SLOTNUM_W-1:0] occ_accept_slotnum;
  logic [              `BPD_TAG_W-1:0] occ_accept_tag;
  logic [  `BPD_NUM_OCC*`BPD_OS_W-1:0] os_flat;
  logic [            `BPD_NUM_OCC-1:0] os_owned;
  logic [            `BPD_NUM_OCC-1:0] occ_release;
  logic                                abort_valid;
  logic [              `BPD_CTX_W-1:0] abort_ctx;
  logic                                ev_occ_rec;
  logic [           `BPD_STATUS_W-1:0] ev_occ_status;
  logic [                        43:0] ev_occ_counts;
  logic                                ev_det_rec;
  logic                                ev_abort_done;
  logic [          `BPD_NUM_CORES-1:0] core_busy;
endinterface

// Inputs of one cycle, as the block samples them
typedef struct packed {
  logic                      rst_n;
  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic [`BPD_ADDR_W-1:0]    paddr;
  logic [31:0]               pwdata;
  logic [3:0]                pstrb;
  logic                      occ_accept;
  logic [`BPD_CTX_W-1:0]     accept_ctx;
  logic [`BPD_SLOTNUM_W-1:0] accept_slotnum;
  logic [`BPD_TAG_W-1:0]     accept_tag;
  logic [`BPD_NUM_OCC-1:0]   occ_release;
  logic                      ev_occ_rec;
  logic [`BPD_STATUS_W-1:0]  ev_occ_status;
  logic [43:0]               ev_occ_counts;
  logic                      ev_det_rec;
  logic                      ev_abort_done;
  logic [`BPD_NUM_CORES-1:0] core_busy;
} regs_in_t;

// Outputs of one cycle
typedef struct packed {
  logic                                pready;
  logic                                pslverr;
  logic [31:0]                         prdata;
  logic                                irq;
  logic [`BPD_NUM_CTX-1:0]             act_enable;
  logic [`BPD_NUM_CTX*`BPD_NCCE_W-1:0] act_ncce_flat;
  logic                                occ_slot_avail;
  logic [`BPD_OCC_W-1:0]               occ_free_slot;
  logic [`BPD_NUM_OCC-1:0]             os_owned;
  logic [`BPD_NUM_OCC*`BPD_OS_W-1:0]   os_flat;
  logic                                abort_valid;
  logic [`BPD_CTX_W-1:0]               abort_ctx;
} regs_out_t;

typedef enum int {
  REG_NONE,
  REG_ID,
  REG_VERSION,
  REG_IRQ_STATUS,
  REG_IRQ_ENABLE,
  REG_COMMIT_ERR,
  REG_CNT_CTRL,
  REG_BUSY,
  REG_COUNTER,
  REG_SHADOW,
  REG_CMD,
  REG_STATUS,
  REG_ACTIVE
} reg_kind_e;

// Reproducible random numbers, alike in every simulator
class Prng;
  local longint unsigned state;

  function new(longint unsigned seed);
    state = seed * 64'h2545_f491_4f6c_dd1d + 64'h1405_7b7e_f767_814f;
  endfunction

  function int unsigned word();
    longint unsigned z;
    state = state + 64'h9e37_79b9_7f4a_7c15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return 32'(z ^ (z >> 31));
  endfunction

  function int range(int low, int high);
    return low + int'(word() % unsigned'(high - low + 1));
  endfunction

  function bit chance(int percent);
    return range(0, 99) < percent;
  endfunction
endclass

// Failure report shared by the classes and the module
class Check;
  static int    cycle = 0;
  static string test = "start";

  static function void fail(string message);
    $display("tb_bpd_regs: cycle %0d [%s]: %s", cycle, test, message);
    $display("TEST FAILED");
    $fatal(1, "tb_bpd_regs: FAIL");
  endfunction
endclass

// Reference model of the register file, stepped at every rising edge
class RegsModel;
  localparam int WORDS = 10;
  localparam int COUNTERS = 10;
  localparam logic [31:0] RESET_CFG = 32'h0000_0180;

  logic [31:0] shadow[`BPD_NUM_CTX][WORDS];
  logic [31:0] active[`BPD_NUM_CTX][WORDS];
  logic [`BPD_GEN_W-1:0] generation[`BPD_NUM_CTX];
  bit refused[`BPD_NUM_CTX];
  logic [`BPD_CERR_W-1:0] reason[`BPD_NUM_CTX];
  logic [`BPD_NUM_CTX-1:0] commit_err;
  logic [`BPD_IRQ_W-1:0] irq_status;
  logic [`BPD_IRQ_W-1:0] irq_enable;
  logic [31:0] counter[COUNTERS];
  bit owned[`BPD_NUM_OCC];
  logic [`BPD_OS_W-1:0] os[`BPD_NUM_OCC];

  // Events seen, for the summary and coverage
  int commits_passed;
  int commits_refused;
  int refusals[8];
  int aborts;
  int accepts;
  int full_cycles;
  int counter_clear_hits;
  int irq_set_over_clear;
  int commit_accept_hits;

  function new();
    reset();
  endfunction

  function void reset();
    for (int c = 0; c < `BPD_NUM_CTX; c++) begin
      for (int w = 0; w < WORDS; w++) begin
        shadow[c][w] = (w == 0) ? RESET_CFG : 32'd0;
        active[c][w] = (w == 0) ? RESET_CFG : 32'd0;
      end
      generation[c] = '0;
      refused[c] = 1'b0;
      reason[c] = '0;
    end
    commit_err = '0;
    irq_status = '0;
    irq_enable = '0;
    foreach (counter[i]) counter[i] = '0;
    foreach (owned[s]) owned[s] = 1'b0;
  endfunction

  // Implemented bits of a context word
  static function logic [31:0] word_mask(int word);
    case (word)
      0: return 32'h0000_FFF7;
      5: return 32'h0000_000F;
      6, 8: return 32'h0000_0FF7;
      7, 9: return 32'h000F_FFFF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  static function logic [31:0] byte_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  static function void decode(input logic [`BPD_ADDR_W-1:0] paddr, output reg_kind_e kind,
                              output int ctx, output int word);
    int addr;
    int offset;
    addr = int'(paddr) & ~3;
    kind = REG_NONE;
    ctx  = 0;
    word = 0;
    if (addr >= 'h100 && addr < 'h500) begin
      ctx = (addr - 'h100) / 'h80;
      offset = (addr - 'h100) % 'h80;
      if (offset <= 'h24) begin
        kind = REG_SHADOW;
        word = offset / 4;
      end else if (offset == 'h28) begin
        kind = REG_CMD;
      end else if (offset == 'h2C) begin
        kind = REG_STATUS;
      end else if (offset >= 'h40 && offset <= 'h64) begin
        kind = REG_ACTIVE;
        word = (offset - 'h40) / 4;
      end
    end else begin
      case (addr)
        'h000: kind = REG_ID;
        'h004: kind = REG_VERSION;
        'h008: kind = REG_IRQ_STATUS;
        'h00C: kind = REG_IRQ_ENABLE;
        'h010: kind = REG_COMMIT_ERR;
        'h014: kind = REG_CNT_CTRL;
        'h018: kind = REG_BUSY;
        default: begin
          if (addr >= 'h020 && addr <= 'h044) begin
            kind = REG_COUNTER;
            word = (addr - 'h020) / 4;
          end
        end
      endcase
    end
  endfunction

  static function bit read_only(reg_kind_e kind);
    return kind inside {REG_ID, REG_VERSION, REG_BUSY, REG_COUNTER, REG_STATUS, REG_ACTIVE};
  endfunction

  // Commit check, straight from the rules: lowest failing reason
  static function logic [`BPD_CERR_W-1:0] check(logic [31:0] cfg[WORDS]);
    int lsize;
    int ncce;
    int coreset;
    int ue_rnti;
    int rnti_en;
    int jobs;
    bit range_bad;
    bit size_bad;
    bit al_bad;
    bit rnti_bad;
    bit ue_bad;
    lsize = int'(cfg[0][7:4]);
    ncce = int'(cfg[0][15:8]);
    coreset = int'(cfg[0][2:1]);
    ue_rnti = int'(cfg[1][31:16]);
    rnti_en = int'(cfg[5][3:0]);
    range_bad = lsize < 1 || lsize > 8 || ncce < 1 || ncce > 135 || coreset == 3;
    size_bad = 1'b0;
    al_bad = 1'b0;
    rnti_bad = 1'b0;
    ue_bad = 1'b0;
    jobs = 0;
    for (int i = 0; i < 4; i++) begin
      int a;
      a = int'(cfg[2][8*i+:8]);
      if (a != 0 && (a < 12 || a > 140)) size_bad = 1'b1;
    end
    for (int s = 0; s < 2; s++) begin
      logic [31:0] set_reg;
      logic [31:0] m_reg;
      set_reg = cfg[6+2*s];
      m_reg   = cfg[7+2*s];
      if (!set_reg[0]) continue;
      if ((set_reg[11:8] & 4'(rnti_en)) == 0) rnti_bad = 1'b1;
      if (set_reg[1] && ue_rnti == 0) ue_bad = 1'b1;
      for (int l = 0; l < 5; l++) begin
        int m;
        int al;
        m  = int'(m_reg[4*l+:4]);
        al = 1 << l;
        if (m > 8) range_bad = 1'b1;
        if (m > 0 && al > ncce) al_bad = 1'b1;
        for (int i = 0; i < 4; i++) begin
          int a;
          a = int'(cfg[2][8*i+:8]);
          if (a != 0 && set_reg[4+i] && a + 24 <= 108 * al) jobs += m;
        end
      end
    end
    if (range_bad) return `BPD_CERR_RANGE;
    if (size_bad) return `BPD_CERR_SIZE;
    if (al_bad) return `BPD_CERR_AL;
    if (rnti_bad) return `BPD_CERR_RNTI;
    if (ue_bad) return `BPD_CERR_UE_RNTI;
    if (jobs > 64) return `BPD_CERR_JOBS;
    return `BPD_CERR_NONE;
  endfunction

  // Snapshot of a context's active copy, as a first beat would take it
  function logic [`BPD_OS_W-1:0] snapshot(int ctx, int slotnum, int tag);
    logic [`BPD_OS_W-1:0] value;
    logic [63:0] rntis;
    value = '0;
    value[`BPD_OS_CTX] = `BPD_CTX_W'(ctx);
    value[`BPD_OS_GEN] = generation[ctx];
    value[`BPD_OS_TAG] = `BPD_TAG_W'(tag);
    value[`BPD_OS_SLOTNUM] = `BPD_SLOTNUM_W'(slotnum);
    value[`BPD_OS_NID] = active[ctx][1][15:0];
    value[`BPD_OS_UE_RNTI] = active[ctx][1][31:16];
    value[`BPD_OS_NCCE] = active[ctx][0][15:8];
    value[`BPD_OS_CORESET] = active[ctx][0][2:1];
    value[`BPD_OS_LSIZE] = active[ctx][0][7:4];
    value[`BPD_OS_SIZES] = active[ctx][2];
    for (int i = 0; i < `BPD_NUM_RNTI; i++) rntis[16*i+:16] = active[ctx][3+i/2][16*(i%2)+:16];
    value[`BPD_OS_RNTIS]   = rntis;
    value[`BPD_OS_RNTI_EN] = active[ctx][5][3:0];
    for (int s = 0; s < 2; s++) begin
      int base;
      base = `BPD_OS_SETS_LSB + s * `BPD_SET_W;
      value[base+0] = active[ctx][6+2*s][0];
      value[base+1] = active[ctx][6+2*s][1];
      value[base+2] = active[ctx][6+2*s][2];
      value[base+3+:4] = active[ctx][6+2*s][7:4];
      value[base+7+:4] = active[ctx][6+2*s][11:8];
      for (int l = 0; l < 5; l++) value[base+`BPD_SET_M_LSB+4*l+:4] = active[ctx][7+2*s][4*l+:4];
    end
    return value;
  endfunction

  function int free_slot();
    for (int s = 0; s < `BPD_NUM_OCC; s++) if (!owned[s]) return s;
    return -1;
  endfunction

  function bit ctx_owned(int ctx);
    for (int s = 0; s < `BPD_NUM_OCC; s++) begin
      if (owned[s] && int'(os[s][`BPD_OS_CTX]) == ctx) return 1'b1;
    end
    return 1'b0;
  endfunction

  function logic [31:0] read_value(reg_kind_e kind, int ctx, int word,
                                   logic [`BPD_NUM_CORES-1:0] core_busy);
    logic [31:0] value;
    value = '0;
    case (kind)
      REG_ID: value = 32'h4250_4443;
      REG_VERSION: value = 32'h0001_0000;
      REG_IRQ_STATUS: value = 32'(irq_status);
      REG_IRQ_ENABLE: value = 32'(irq_enable);
      REG_COMMIT_ERR: value = 32'(commit_err);
      REG_BUSY: begin
        for (int s = 0; s < `BPD_NUM_OCC; s++) value[s] = owned[s];
        value[9:8] = core_busy;
      end
      REG_COUNTER: value = counter[word];
      REG_SHADOW: value = shadow[ctx][word];
      REG_ACTIVE: value = active[ctx][word];
      REG_STATUS: begin
        value[3:0] = generation[ctx];
        value[4] = refused[ctx];
        value[10:8] = reason[ctx];
        value[12] = ctx_owned(ctx);
      end
      default: value = '0;
    endcase
    return value;
  endfunction

  // One clock edge: outputs before the edge, then the state after it
  function void step(input regs_in_t in, output regs_out_t out);
    reg_kind_e kind;
    int ctx;
    int word;
    bit access;
    bit error;
    bit write_ok;
    logic [31:0] wmask;
    logic [`BPD_IRQ_W-1:0] irq_set;
    logic [`BPD_IRQ_W-1:0] irq_clear;
    logic [31:0] add[COUNTERS];
    int accept_slot;
    logic [`BPD_OS_W-1:0] accept_os;
    bit commit;
    bit commit_pass;
    logic [`BPD_CERR_W-1:0] commit_reason;
    logic [`BPD_NUM_CTX-1:0] err_clear;

    out = '0;
    out.pready = in.rst_n;
    if (!in.rst_n) begin
      reset();
      return;
    end

    decode(in.paddr, kind, ctx, word);
    access = in.psel && in.penable;
    error = (kind == REG_NONE) || (in.pwrite && read_only(kind));
    write_ok = access && in.pwrite && !error;
    wmask = byte_mask(in.pstrb);
    out.pslverr = access && error;
    if (access && !in.pwrite && !error) out.prdata = read_value(kind, ctx, word, in.core_busy);
    out.irq = |(irq_status & irq_enable);
    for (int c = 0; c < `BPD_NUM_CTX; c++) begin
      out.act_enable[c] = active[c][0][0];
      out.act_ncce_flat[c*`BPD_NCCE_W+:`BPD_NCCE_W] = active[c][0][15:8];
    end
    accept_slot = free_slot();
    out.occ_slot_avail = accept_slot >= 0;
    out.occ_free_slot = out.occ_slot_avail ? `BPD_OCC_W'(accept_slot) : '0;
    for (int s = 0; s < `BPD_NUM_OCC; s++) begin
      out.os_owned[s] = owned[s];
      out.os_flat[s*`BPD_OS_W+:`BPD_OS_W] = os[s];
    end
    commit = write_ok && kind == REG_CMD && in.pstrb[0] && in.pwdata[0];
    out.abort_valid = write_ok && kind == REG_CMD && in.pstrb[0] && in.pwdata[1];
    out.abort_ctx = out.abort_valid ? `BPD_CTX_W'(ctx) : '0;
    if (!out.occ_slot_avail) full_cycles++;
    if (out.abort_valid) aborts++;

    // Slots, with the snapshot of the state before any write of this edge
    if (in.occ_accept) begin
      if (accept_slot < 0) Check::fail("stimulus: occ_accept with every slot owned");
      accept_os = snapshot(int'(in.accept_ctx), int'(in.accept_slotnum), int'(in.accept_tag));
      accepts++;
      if (commit && ctx == int'(in.accept_ctx)) commit_accept_hits++;
    end
    for (int s = 0; s < `BPD_NUM_OCC; s++) begin
      if (in.occ_release[s]) begin
        if (!owned[s]) Check::fail($sformatf("stimulus: release of free slot %0d", s));
        owned[s] = 1'b0;
      end
    end
    if (in.occ_accept) begin
      owned[accept_slot] = 1'b1;
      os[accept_slot] = accept_os;
    end

    // Commit on the shadow as it stands before this write
    commit_pass   = 1'b0;
    commit_reason = '0;
    if (commit) begin
      commit_reason = check(shadow[ctx]);
      commit_pass   = commit_reason == `BPD_CERR_NONE;
      refusals[commit_reason]++;
      if (commit_pass) begin
        commits_passed++;
        for (int w = 0; w < WORDS; w++) active[ctx][w] = shadow[ctx][w];
        generation[ctx] = generation[ctx] + 1'b1;
        refused[ctx] = 1'b0;
        reason[ctx] = '0;
      end else begin
        commits_refused++;
        refused[ctx] = 1'b1;
        reason[ctx]  = commit_reason;
      end
    end

    // Register writes
    err_clear = '0;
    irq_clear = '0;
    if (write_ok) begin
      case (kind)
        REG_SHADOW: begin
          shadow[ctx][word] = ((shadow[ctx][word] & ~wmask) | (in.pwdata & wmask)) &
              word_mask(word);
        end
        REG_IRQ_STATUS: if (in.pstrb[0]) irq_clear = in.pwdata[`BPD_IRQ_W-1:0];
        REG_IRQ_ENABLE: if (in.pstrb[0]) irq_enable = in.pwdata[`BPD_IRQ_W-1:0];
        REG_COMMIT_ERR: if (in.pstrb[0]) err_clear = in.pwdata[`BPD_NUM_CTX-1:0];
        default: ;
      endcase
    end
    for (int c = 0; c < `BPD_NUM_CTX; c++) begin
      if (commit && !commit_pass && c == ctx) commit_err[c] = 1'b1;
      else if (err_clear[c]) commit_err[c] = 1'b0;
    end

    // Counters
    foreach (add[i]) add[i] = '0;
    add[0] = 32'(in.occ_accept);
    add[5] = 32'(in.ev_det_rec);
    if (in.ev_occ_rec) begin
      add[1] = 32'(in.ev_occ_status == `BPD_ST_COMPLETE);
      add[2] = 32'(in.ev_occ_status == `BPD_ST_ABORTED);
      add[3] = 32'(in.ev_occ_status == `BPD_ST_MALFORMED);
      add[4] = 32'(in.ev_occ_counts[6:0]);
      add[6] = 32'(in.ev_occ_counts[15:7]);
      add[7] = 32'(in.ev_occ_counts[24:16]);
      add[8] = 32'(in.ev_occ_counts[36:30]);
      add[9] = 32'(in.ev_occ_counts[43:37]);
    end
    if (write_ok && kind == REG_CNT_CTRL && in.pstrb[0] && in.pwdata[0]) begin
      foreach (add[i]) if (add[i] != 0) counter_clear_hits++;
      foreach (counter[i]) counter[i] = add[i];
    end else begin
      foreach (counter[i]) counter[i] = counter[i] + add[i];
    end

    // Interrupt
    irq_set = '0;
    irq_set[`BPD_IRQ_RECORD] = in.ev_occ_rec;
    irq_set[`BPD_IRQ_COMMIT_ERR] = commit && !commit_pass;
    irq_set[`BPD_IRQ_MALFORMED] = in.ev_occ_rec && in.ev_occ_status == `BPD_ST_MALFORMED;
    irq_set[`BPD_IRQ_ABORT_DONE] = in.ev_abort_done;
    irq_set[`BPD_IRQ_OVERFLOW] = in.ev_occ_rec && in.ev_occ_counts[43:37] != 0;
    if ((irq_set & irq_clear) != 0) irq_set_over_clear++;
    irq_status = (irq_status & ~irq_clear) | irq_set;
  endfunction
endclass

// APB4 requester. Tasks start and return just after a falling edge.
class ApbDriver;
  virtual tb_bpd_regs_if bus;
  Prng                   prng;
  int                    transfers;

  function new(virtual tb_bpd_regs_if bus_handle, Prng numbers);
    bus       = bus_handle;
    prng      = numbers;
    transfers = 0;
  endfunction

  function void idle();
    bus.psel    = 1'b0;
    bus.penable = 1'b0;
    bus.pwrite  = prng.chance(50);
    bus.paddr   = `BPD_ADDR_W'(prng.word());
    bus.pwdata  = prng.word();
    bus.pstrb   = 4'(prng.word());
    bus.pprot   = 3'(prng.word());
  endfunction

  // Setup phase now, access phase from the next falling edge until pready
  task transfer(input bit write, input logic [`BPD_ADDR_W-1:0] addr, input logic [31:0] data,
                input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    bus.psel    = 1'b1;
    bus.penable = 1'b0;
    bus.pwrite  = write;
    bus.paddr   = addr;
    bus.pwdata  = write ? data : prng.word();
    bus.pstrb   = write ? strb : 4'b0000;
    bus.pprot   = 3'(prng.word());
    @(negedge bus.clk);
    bus.penable = 1'b1;
    do @(posedge bus.clk); while (bus.pready !== 1'b1);
    rdata = bus.prdata;
    err   = bus.pslverr;
    transfers++;
    @(negedge bus.clk);
    idle();
  endtask

  task write(input logic [`BPD_ADDR_W-1:0] addr, input logic [31:0] data,
             input logic [3:0] strb = 4'hF, input bit expect_err = 1'b0);
    logic [31:0] rdata;
    logic        err;
    transfer(1'b1, addr, data, strb, rdata, err);
    if (err !== expect_err) begin
      Check::fail(
          $sformatf(
          "write %h = %h strobes %b: pslverr %b, expected %b", addr, data, strb, err, expect_err));
    end
  endtask

  task read(input logic [`BPD_ADDR_W-1:0] addr, output logic [31:0] data,
            input bit expect_err = 1'b0);
    logic err;
    transfer(1'b0, addr, '0, 4'h0, data, err);
    if (err !== expect_err) begin
      Check::fail($sformatf("read %h: pslverr %b, expected %b", addr, err, expect_err));
    end
  endtask

  task read_expect(input logic [`BPD_ADDR_W-1:0] addr, input logic [31:0] expected,
                   input string name);
    logic [31:0] data;
    read(addr, data);
    if (data !== expected) begin
      Check::fail($sformatf("%s (%h) reads %h, expected %h", name, addr, data, expected));
    end
  endtask
endclass

module tb_bpd_regs;

  localparam int CYCLE_LIMIT = 400_000;
  localparam int RANDOM_TRANSFERS = 12_000;
  localparam logic [31:0] RESET_CFG = 32'h0000_0180;

  // Context word indices
  localparam int W_CFG = 0;
  localparam int W_IDS = 1;
  localparam int W_SIZES = 2;
  localparam int W_RNTI01 = 3;
  localparam int W_RNTI23 = 4;
  localparam int W_RNTI_EN = 5;
  localparam int W_SET0 = 6;
  localparam int W_SET0_M = 7;
  localparam int W_SET1 = 8;
  localparam int W_SET1_M = 9;

  // Clock, bus and DUT
  logic clk = 1'b0;
  always #5 clk = ~clk;

  tb_bpd_regs_if bus (.clk(clk));

  bpd_regs u_dut (
      .clk               (clk),
      .rst_n             (bus.rst_n),
      .psel              (bus.psel),
      .penable           (bus.penable),
      .pwrite            (bus.pwrite),
      .paddr             (bus.paddr),
      .pwdata            (bus.pwdata),
      .pstrb             (bus.pstrb),
      .pprot             (bus.pprot),
      .prdata            (bus.prdata),
      .pready            (bus.pready),
      .pslverr           (bus.pslverr),
      .irq               (bus.irq),
      .act_enable        (bus.act_enable),
      .act_ncce_flat     (bus.act_ncce_flat),
      .occ_slot_avail    (bus.occ_slot_avail),
      .occ_free_slot     (bus.occ_free_slot),
      .occ_accept        (bus.occ_accept),
      .occ_accept_ctx    (bus.occ_accept_ctx),
      .occ_accept_slotnum(bus.occ_accept_slotnum),
      .occ_accept_tag    (bus.occ_accept_tag),
      .os_flat           (bus.os_flat),
      .os_owned          (bus.os_owned),
      .occ_release       (bus.occ_release),
      .abort_valid       (bus.abort_valid),
      .abort_ctx         (bus.abort_ctx),
      .ev_occ_rec        (bus.ev_occ_rec),
      .ev_occ_status     (bus.ev_occ_status),
      .ev_occ_counts     (bus.ev_occ_counts),
      .ev_det_rec        (bus.ev_det_rec),
      .ev_abort_done     (bus.ev_abort_done),
      .core_busy         (bus.core_busy)
  );

  Prng      prng;
  RegsModel model;
  ApbDriver apb;
  int       seed;
  int       cycle = 0;

  function automatic void fail(string message);
    Check::fail(message);
  endfunction

  task automatic begin_test(string name);
    Check::test = name;
    $display("tb_bpd_regs: cycle %0d: %s", cycle, name);
  endtask

  function automatic logic [`BPD_ADDR_W-1:0] ctx_addr(int ctx, int offset);
    return `BPD_ADDR_W'(`BPD_REG_CTX_BASE + ctx * `BPD_REG_CTX_STRIDE + offset);
  endfunction

  function automatic logic [`BPD_OS_W-1:0] slot_os(int slot);
    return bus.os_flat[slot*`BPD_OS_W+:`BPD_OS_W];
  endfunction

  // Monitor: every output against the model, every cycle
  int abort_pulses[`BPD_NUM_CTX];
  int last_abort_cycle;
  int first_cycle_accesses = 0;
  bit in_reset_before = 1'b1;

  function automatic regs_in_t sample_inputs();
    regs_in_t in;
    in.rst_n = bus.rst_n;
    in.psel = bus.psel;
    in.penable = bus.penable;
    in.pwrite = bus.pwrite;
    in.paddr = bus.paddr;
    in.pwdata = bus.pwdata;
    in.pstrb = bus.pstrb;
    in.occ_accept = bus.occ_accept;
    in.accept_ctx = bus.occ_accept_ctx;
    in.accept_slotnum = bus.occ_accept_slotnum;
    in.accept_tag = bus.occ_accept_tag;
    in.occ_release = bus.occ_release;
    in.ev_occ_rec = bus.ev_occ_rec;
    in.ev_occ_status = bus.ev_occ_status;
    in.ev_occ_counts = bus.ev_occ_counts;
    in.ev_det_rec = bus.ev_det_rec;
    in.ev_abort_done = bus.ev_abort_done;
    in.core_busy = bus.core_busy;
    return in;
  endfunction

  function automatic void compare(regs_in_t in, regs_out_t want);
    string access;
    access = $sformatf("%s %h = %h strobes %b", in.pwrite ? "write" : "read", in.paddr, in.pwdata,
                       in.pstrb);
    if (bus.pready !== want.pready)
      fail($sformatf("pready %b with rst_n %b", bus.pready, in.rst_n));
    if (!in.rst_n) begin
      if (bus.irq !== 1'b0) fail("irq high in reset");
      if (bus.abort_valid !== 1'b0) fail("abort_valid in reset");
      if (bus.occ_slot_avail !== 1'b0) fail("occ_slot_avail in reset");
      return;
    end

    // APB
    if (in.psel && in.penable) begin
      if (bus.pslverr !== want.pslverr) begin
        fail($sformatf("%s: pslverr %b, expected %b", access, bus.pslverr, want.pslverr));
      end
      if (!in.pwrite && bus.prdata !== want.prdata) begin
        fail($sformatf("%s: prdata %h, expected %h", access, bus.prdata, want.prdata));
      end
    end else if (bus.pslverr !== 1'b0) begin
      fail("pslverr outside an access phase");
    end
    if (bus.irq !== want.irq) fail($sformatf("irq %b, expected %b", bus.irq, want.irq));
    if (bus.abort_valid !== want.abort_valid) begin
      fail($sformatf("abort_valid %b, expected %b (%s)", bus.abort_valid, want.abort_valid, access
           ));
    end
    if (want.abort_valid && bus.abort_ctx !== want.abort_ctx) begin
      fail($sformatf("abort_ctx %0d, expected %0d", bus.abort_ctx, want.abort_ctx));
    end

    // Active copy
    if (bus.act_enable !== want.act_enable) begin
      fail($sformatf("act_enable %b, expected %b", bus.act_enable, want.act_enable));
    end
    if (bus.act_ncce_flat !== want.act_ncce_flat) begin
      fail($sformatf("act_ncce_flat %h, expected %h", bus.act_ncce_flat, want.act_ncce_flat));
    end

    // Slots
    if (bus.os_owned !== want.os_owned) begin
      fail($sformatf("os_owned %b, expected %b", bus.os_owned, want.os_owned));
    end
    if (bus.occ_slot_avail !== want.occ_slot_avail) begin
      fail($sformatf("occ_slot_avail %b, expected %b", bus.occ_slot_avail, want.occ_slot_avail));
    end
    if (want.occ_slot_avail && bus.occ_free_slot !== want.occ_free_slot) begin
      fail($sformatf(
           "occ_free_slot %0d, expected %0d (owned %b)",
           bus.occ_free_slot,
           want.occ_free_slot,
           want.os_owned
           ));
    end
    for (int s = 0; s < `BPD_NUM_OCC; s++) begin
      if (want.os_owned[s] && slot_os(s) !== want.os_flat[s*`BPD_OS_W+:`BPD_OS_W]) begin
        fail(
            $sformatf(
            "slot %0d snapshot %h, expected %h", s, slot_os(s), want.os_flat[s*`BPD_OS_W+:`BPD_OS_W]
            ));
      end
    end
  endfunction

  always @(posedge clk) begin
    regs_in_t  in;
    regs_out_t want;
    in = sample_inputs();
    model.step(in, want);
    compare(in, want);
    if (bus.abort_valid === 1'b1 && bus.rst_n === 1'b1) begin
      abort_pulses[bus.abort_ctx]++;
      last_abort_cycle = cycle;
    end
    if (in.rst_n && in_reset_before && in.psel && in.penable) first_cycle_accesses++;
    in_reset_before = !in.rst_n;
    cycle++;
    Check::cycle = cycle;
    if (cycle > CYCLE_LIMIT) fail($sformatf("watchdog: %0d cycles", CYCLE_LIMIT));
  end

  // Occasion and record events, each for one cycle from a falling edge
  task automatic clear_events();
    bus.occ_accept = 1'b0;
    bus.occ_accept_ctx = `BPD_CTX_W'(prng.word());
    bus.occ_accept_slotnum = `BPD_SLOTNUM_W'(prng.word());
    bus.occ_accept_tag = `BPD_TAG_W'(prng.word());
    bus.occ_release = '0;
    bus.ev_occ_rec = 1'b0;
    bus.ev_occ_status = `BPD_STATUS_W'(prng.word());
    bus.ev_occ_counts = 44'({prng.word(), prng.word()});
    bus.ev_det_rec = 1'b0;
    bus.ev_abort_done = 1'b0;
  endtask

  function automatic void drive_accept(int ctx, int slotnum, int tag);
    if (model.free_slot() < 0) fail("stimulus: accept with every slot owned");
    bus.occ_accept = 1'b1;
    bus.occ_accept_ctx = `BPD_CTX_W'(ctx);
    bus.occ_accept_slotnum = `BPD_SLOTNUM_W'(slotnum);
    bus.occ_accept_tag = `BPD_TAG_W'(tag);
  endfunction

  function automatic logic [43:0] pack_counts(int decoded, int skipped, int merged, int detections,
                                              int duplicates, int overflow);
    logic [`BPD_OCCREC_W-1:0] record;
    record = '0;
    record[`BPD_OCC_DECODED] = 7'(decoded);
    record[`BPD_OCC_SKIPPED] = 9'(skipped);
    record[`BPD_OCC_MERGED] = 9'(merged);
    record[`BPD_OCC_DETECTIONS] = 5'(detections);
    record[`BPD_OCC_DUPLICATES] = 7'(duplicates);
    record[`BPD_OCC_OVERFLOW] = 7'(overflow);
    return record[107:64];
  endfunction

  function automatic void drive_record(int status, logic [43:0] counts);
    bus.ev_occ_rec = 1'b1;
    bus.ev_occ_status = `BPD_STATUS_W'(status);
    bus.ev_occ_counts = counts;
  endfunction

  task automatic accept(int ctx, int slotnum, int tag, output int slot);
    slot = model.free_slot();
    drive_accept(ctx, slotnum, tag);
    @(negedge clk);
    clear_events();
  endtask

  task automatic release_slots(logic [`BPD_NUM_OCC-1:0] slots);
    bus.occ_release = slots;
    @(negedge clk);
    clear_events();
  endtask

  task automatic send_record(int status, logic [43:0] counts);
    drive_record(status, counts);
    @(negedge clk);
    clear_events();
  endtask

  task automatic release_all();
    logic [`BPD_NUM_OCC-1:0] slots;
    for (int s = 0; s < `BPD_NUM_OCC; s++) slots[s] = model.owned[s];
    if (slots != 0) release_slots(slots);
  endtask

  // Every register against the model
  task automatic read_all();
    logic [31:0] data;
    for (int a = 0; a < 'h48; a += 4) apb.read(`BPD_ADDR_W'(a), data, a == 'h1C);
    for (int c = 0; c < `BPD_NUM_CTX; c++) begin
      for (int o = 0; o <= 'h2C; o += 4) apb.read(ctx_addr(c, o), data);
      for (int o = 'h40; o <= 'h64; o += 4) apb.read(ctx_addr(c, o), data);
    end
  endtask

  // Configurations
  typedef logic [31:0] cfg_t[10];

  function automatic logic [31:0] cfg_word(int enable, int coreset, int lsize, int ncce);
    logic [31:0] value;
    value = '0;
    value[`BPD_CFG_ENABLE] = enable[0];
    value[`BPD_CFG_CORESET] = 2'(coreset);
    value[`BPD_CFG_LSIZE] = 4'(lsize);
    value[`BPD_CFG_NCCE] = 8'(ncce);
    return value;
  endfunction

  function automatic logic [31:0] set_word(int enable, int ue, int scramble, int size_mask,
                                           int rnti_mask);
    logic [31:0] value;
    value = '0;
    value[`BPD_SETR_ENABLE] = enable[0];
    value[`BPD_SETR_UE] = ue[0];
    value[`BPD_SETR_SCRAMBLE] = scramble[0];
    value[`BPD_SETR_SIZE_MASK] = 4'(size_mask);
    value[`BPD_SETR_RNTI_MASK] = 4'(rnti_mask);
    return value;
  endfunction

  function automatic logic [31:0] m_word(int m1, int m2, int m4, int m8, int m16);
    return {12'd0, 4'(m16), 4'(m8), 4'(m4), 4'(m2), 4'(m1)};
  endfunction

  // A configuration that passes: 4 jobs at AL 4 and 8 of size 40
  function automatic cfg_t base_cfg();
    cfg_t cfg;
    cfg[W_CFG] = cfg_word(1, 1, 8, 16);
    cfg[W_IDS] = 32'h1234_0155;
    cfg[W_SIZES] = 32'd40;
    cfg[W_RNTI01] = 32'h4321_FFFF;
    cfg[W_RNTI23] = 32'h0000_0000;
    cfg[W_RNTI_EN] = 32'h1;
    cfg[W_SET0] = set_word(1, 0, 0, 4'b0001, 4'b0001);
    cfg[W_SET0_M] = m_word(0, 0, 2, 2, 0);
    cfg[W_SET1] = 32'h0;
    cfg[W_SET1_M] = 32'h0;
    return cfg;
  endfunction

  task automatic load_cfg(int ctx, cfg_t cfg);
    for (int w = 0; w < 10; w++) apb.write(ctx_addr(ctx, 4 * w), cfg[w]);
  endtask

  function automatic logic [31:0] status_word(int generation, int refused, int reason, int owned);
    return 32'(generation) | (32'(refused) << 4) | (32'(reason) << 8) | (32'(owned) << 12);
  endfunction

  // Load, commit, and check the outcome against an expected reason
  task automatic commit_expect(int ctx, cfg_t cfg, int reason, string name);
    logic [31:0] status;
    logic [31:0] active_cfg;
    logic [31:0] commit_err;
    int generation;
    if (RegsModel::check(cfg) != `BPD_CERR_W'(reason)) begin
      fail($sformatf("%s: model reason %0d, test expects %0d", name, RegsModel::check(cfg), reason
           ));
    end
    load_cfg(ctx, cfg);
    apb.read(ctx_addr(ctx, `BPD_CTX_STATUS), status);
    apb.read(ctx_addr(ctx, `BPD_CTX_ACTIVE), active_cfg);
    generation = int'(status[3:0]);
    apb.write(ctx_addr(ctx, `BPD_CTX_CMD), 32'h1);
    if (reason == 0) begin
      apb.read_expect(ctx_addr(ctx, `BPD_CTX_STATUS), status_word(
                      (generation + 1) % 16, 0, 0, int'(status[12])), name);
      apb.read_expect(ctx_addr(ctx, `BPD_CTX_ACTIVE), cfg[W_CFG], {name, ": active CFG"});
    end else begin
      apb.read_expect(ctx_addr(ctx, `BPD_CTX_STATUS), status_word(
                      generation, 1, reason, int'(status[12])), name);
      apb.read_expect(ctx_addr(ctx, `BPD_CTX_ACTIVE), active_cfg, {name, ": active CFG kept"});
      apb.read(`BPD_REG_COMMIT_ERR, commit_err);
      if (!commit_err[ctx]) fail($sformatf("%s: COMMIT_ERR bit %0d clear", name, ctx));
      apb.write(`BPD_REG_COMMIT_ERR, 32'(1) << ctx);
    end
  endtask

  // Reset values of every register
  task automatic test_reset_values();
    begin_test("reset_values");
    apb.read_expect(`BPD_REG_ID, 32'h4250_4443, "ID");
    apb.read_expect(`BPD_REG_VERSION, 32'h0001_0000, "VERSION");
    apb.read_expect(`BPD_REG_IRQ_STATUS, 32'h0, "IRQ_STATUS");
    apb.read_expect(`BPD_REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE");
    apb.read_expect(`BPD_REG_COMMIT_ERR, 32'h0, "COMMIT_ERR");
    apb.read_expect(`BPD_REG_CNT_CTRL, 32'h0, "CNT_CTRL");
    apb.read_expect(`BPD_REG_BUSY, 32'h0, "BUSY");
    for (int a = 'h20; a <= 'h44; a += 4) apb.read_expect(`BPD_ADDR_W'(a), 32'h0, "counter");
    for (int c = 0; c < `BPD_NUM_CTX; c++) begin
      for (int w = 0; w < 10; w++) begin
        apb.read_expect(ctx_addr(c, 4 * w), w == 0 ? RESET_CFG : 32'h0, "shadow");
        apb.read_expect(ctx_addr(c, 'h40 + 4 * w), w == 0 ? RESET_CFG : 32'h0, "active");
      end
      apb.read_expect(ctx_addr(c, `BPD_CTX_CMD), 32'h0, "CMD");
      apb.read_expect(ctx_addr(c, `BPD_CTX_STATUS), 32'h0, "STATUS");
    end
    if (bus.act_enable !== '0) fail("act_enable after reset");
    if (bus.act_ncce_flat !== {`BPD_NUM_CTX{8'd1}}) fail("act_ncce_flat after reset");
  endtask

  // Every word address, read and written, and the errors
  task automatic test_address_map();
    logic [31:0] data;
    logic err;
    int mapped;
    int errors;
    reg_kind_e kind;
    int ctx;
    int word;
    begin_test("address_map");
    mapped = 0;
    errors = 0;
    for (int a = 0; a < 4096; a += 4) begin
      apb.transfer(1'b0, `BPD_ADDR_W'(a + prng.range(0, 3)), '0, 4'h0, data, err);
      if (err) begin
        errors++;
        if (data !== 32'h0) fail($sformatf("read %h with pslverr returns %h", a, data));
      end else begin
        mapped++;
      end
    end
    if (mapped != 17 + 8 * 22)
      fail($sformatf("%0d mapped words, expected %0d", mapped, 17 + 8 * 22));

    // Writes to unmapped and read-only words change nothing
    for (int a = 0; a < 4096; a += 4) begin
      RegsModel::decode(`BPD_ADDR_W'(a), kind, ctx, word);
      if (kind == REG_NONE || RegsModel::read_only(kind)) begin
        apb.write(`BPD_ADDR_W'(a), prng.chance(50) ? 32'hFFFF_FFFF : prng.word(), 4'hF, 1'b1);
      end
    end
    apb.read_expect(`BPD_REG_CNT_OCC, 32'h0, "CNT_OCC after writes to read-only words");
    apb.read_expect(ctx_addr(5, 'h40), RESET_CFG, "active CFG after writes to read-only words");
    apb.read_expect(ctx_addr(5, `BPD_CTX_STATUS), 32'h0, "STATUS after writes to read-only words");
    read_all();
  endtask

  // Read and write of every writable register
  task automatic test_read_write();
    logic [31:0] data;
    begin_test("read_write");
    for (int c = 0; c < `BPD_NUM_CTX; c++) begin
      for (int w = 0; w < 10; w++) begin
        data = prng.word();
        apb.write(ctx_addr(c, 4 * w), data);
        apb.read_expect(ctx_addr(c, 4 * w), data & RegsModel::word_mask(w), "shadow read back");
        apb.write(ctx_addr(c, 4 * w), 32'hFFFF_FFFF);
        apb.read_expect(ctx_addr(c, 4 * w), RegsModel::word_mask(w), "shadow all ones");
        apb.read_expect(ctx_addr(c, 'h40 + 4 * w), w == 0 ? RESET_CFG : 32'h0,
                        "active copy untouched by a shadow write");
      end
    end
    apb.write(`BPD_REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    apb.read_expect(`BPD_REG_IRQ_ENABLE, 32'h1F, "IRQ_ENABLE all ones");
    apb.write(`BPD_REG_IRQ_ENABLE, 32'h0000_0015);
    apb.read_expect(`BPD_REG_IRQ_ENABLE, 32'h15, "IRQ_ENABLE");
    apb.write(`BPD_REG_IRQ_ENABLE, 32'h0);
    apb.write(`BPD_REG_CNT_CTRL, 32'h0);
    apb.read_expect(`BPD_REG_CNT_CTRL, 32'h0, "CNT_CTRL reads zero");
    for (int c = 0; c < `BPD_NUM_CTX; c++) load_cfg(c, base_cfg());
  endtask

  // Byte strobes on every kind of register
  task automatic test_strobes();
    logic [31:0] expected;
    logic [31:0] data;
    logic [ 3:0] strb;
    begin_test("strobes");
    for (int k = 0; k < 64; k++) begin
      int c;
      int w;
      c = prng.range(0, 7);
      w = prng.range(0, 9);
      apb.write(ctx_addr(c, 4 * w), 32'hA5A5_5A5A);
      strb = 4'(k);
      data = prng.word();
      apb.write(ctx_addr(c, 4 * w), data, strb);
      expected = (32'hA5A5_5A5A & ~RegsModel::byte_mask(strb)) |
          (data & RegsModel::byte_mask(strb));
      apb.read_expect(ctx_addr(c, 4 * w), expected & RegsModel::word_mask(w), "strobed write");
    end
    apb.write(`BPD_REG_IRQ_ENABLE, 32'h1F, 4'b1110);
    apb.read_expect(`BPD_REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE without byte 0");
    apb.write(`BPD_REG_IRQ_ENABLE, 32'hFFFF_FF1F, 4'b0001);
    apb.read_expect(`BPD_REG_IRQ_ENABLE, 32'h1F, "IRQ_ENABLE byte 0");
    apb.write(`BPD_REG_IRQ_ENABLE, 32'h0);

    // Commands and clears without byte 0 do nothing
    for (int c = 0; c < `BPD_NUM_CTX; c++) load_cfg(c, base_cfg());
    apb.write(ctx_addr(4, `BPD_CTX_CMD), 32'h3, 4'b1110);
    apb.read_expect(ctx_addr(4, `BPD_CTX_STATUS), 32'h0, "CMD without byte 0");
    if (abort_pulses[4] != 0) fail("abort from a CMD write without byte 0");
    apb.write(ctx_addr(4, `BPD_CTX_CMD), 32'h1, 4'b0001);
    apb.read_expect(ctx_addr(4, `BPD_CTX_STATUS), 32'h1, "CMD byte 0");
    send_record(`BPD_ST_COMPLETE, pack_counts(3, 0, 0, 0, 0, 0));
    apb.write(`BPD_REG_CNT_CTRL, 32'h1, 4'b1110);
    apb.read_expect(`BPD_REG_CNT_DECODES, 32'h3, "CNT_CTRL without byte 0");
    apb.write(`BPD_REG_IRQ_STATUS, 32'h1F, 4'b1110);
    apb.read_expect(`BPD_REG_IRQ_STATUS, 32'h1, "IRQ_STATUS clear without byte 0");
    apb.write(`BPD_REG_IRQ_STATUS, 32'h1F, 4'b0001);
    apb.read_expect(`BPD_REG_IRQ_STATUS, 32'h0, "IRQ_STATUS clear");
    apb.write(`BPD_REG_CNT_CTRL, 32'h1, 4'b0001);
    apb.read_expect(`BPD_REG_CNT_DECODES, 32'h0, "CNT_CTRL byte 0");
  endtask

  // Every refusal reason alone, then the priority
  task automatic test_commit_reasons();
    cfg_t cfg;
    begin_test("commit_reasons");
    commit_expect(1, base_cfg(), 0, "base configuration");

    // RANGE
    cfg = base_cfg();
    cfg[W_CFG] = cfg_word(1, 1, 0, 16);
    commit_expect(1, cfg, 1, "list size 0");
    cfg[W_CFG] = cfg_word(1, 1, 9, 16);
    commit_expect(1, cfg, 1, "list size 9");
    cfg[W_CFG] = cfg_word(1, 1, 1, 0);
    cfg[W_SET0_M] = 32'h0;
    commit_expect(1, cfg, 1, "N_CCE 0");
    cfg[W_CFG] = cfg_word(1, 1, 1, 136);
    commit_expect(1, cfg, 1, "N_CCE 136");
    cfg[W_CFG] = cfg_word(1, 1, 1, 135);
    commit_expect(1, cfg, 0, "N_CCE 135");
    cfg = base_cfg();
    cfg[W_CFG] = cfg_word(1, 3, 8, 16);
    commit_expect(1, cfg, 1, "CORESET index 3");
    cfg = base_cfg();
    cfg[W_SET0_M] = m_word(0, 0, 2, 2, 9);
    commit_expect(1, cfg, 1, "M_L 9 in an enabled set");
    cfg = base_cfg();
    cfg[W_SET1] = set_word(0, 1, 0, 4'hF, 4'h0);
    cfg[W_SET1_M] = m_word(15, 15, 15, 15, 15);
    commit_expect(1, cfg, 0, "disabled set ignored");

    // SIZE
    cfg = base_cfg();
    cfg[W_SIZES] = 32'h0B00_0028;
    commit_expect(1, cfg, 2, "size 11 unused by any set");
    cfg[W_SIZES] = 32'h008D_0028;
    commit_expect(1, cfg, 2, "size 141");
    cfg[W_SIZES] = 32'h0C8C_0028;
    commit_expect(1, cfg, 0, "sizes 12 and 140");

    // AL
    cfg = base_cfg();
    cfg[W_CFG] = cfg_word(1, 0, 4, 8);
    cfg[W_SET0_M] = m_word(0, 0, 0, 0, 1);
    commit_expect(1, cfg, 3, "AL 16 with N_CCE 8");
    cfg[W_SET0_M] = m_word(0, 0, 0, 1, 0);
    commit_expect(1, cfg, 0, "AL 8 with N_CCE 8");
    cfg[W_CFG] = cfg_word(1, 0, 4, 1);
    cfg[W_SET0_M] = m_word(1, 1, 0, 0, 0);
    commit_expect(1, cfg, 3, "AL 2 with N_CCE 1");

    // RNTI
    cfg = base_cfg();
    cfg[W_SET0] = set_word(1, 0, 0, 4'b0001, 4'b0010);
    commit_expect(1, cfg, 4, "RNTI mask names a disabled RNTI");
    cfg[W_RNTI_EN] = 32'h2;
    commit_expect(1, cfg, 0, "RNTI mask names an enabled RNTI");
    cfg[W_SET1]   = set_word(1, 0, 0, 4'b0001, 4'b0000);
    cfg[W_SET1_M] = m_word(0, 0, 1, 0, 0);
    commit_expect(1, cfg, 4, "empty RNTI mask in set 1");

    // UE_RNTI
    cfg = base_cfg();
    cfg[W_SET0] = set_word(1, 1, 1, 4'b0001, 4'b0001);
    cfg[W_IDS] = 32'h0000_0155;
    commit_expect(1, cfg, 5, "UE-specific set with UE RNTI 0");
    cfg[W_IDS] = 32'h0001_0155;
    commit_expect(1, cfg, 0, "UE-specific set with UE RNTI 1");
    cfg[W_SET0] = set_word(1, 0, 1, 4'b0001, 4'b0001);
    cfg[W_IDS]  = 32'h0000_0155;
    commit_expect(1, cfg, 0, "common set with UE RNTI 0");

    // JOBS: 64 passes, 65 is refused, and K > E is not counted
    cfg = base_cfg();
    cfg[W_CFG] = cfg_word(1, 2, 8, 135);
    cfg[W_SIZES] = 32'h2828_2828;
    cfg[W_SET0] = set_word(1, 0, 0, 4'hF, 4'h1);
    cfg[W_SET0_M] = m_word(8, 8, 0, 0, 0);
    commit_expect(1, cfg, 0, "64 jobs");
    cfg[W_SET1]   = set_word(1, 0, 0, 4'b0100, 4'h1);
    cfg[W_SET1_M] = m_word(0, 0, 0, 0, 1);
    commit_expect(1, cfg, 6, "65 jobs");
    cfg[W_SET1] = set_word(1, 0, 0, 4'b0000, 4'h1);
    commit_expect(1, cfg, 0, "set with an empty size mask");
    cfg[W_SIZES]  = 32'h0000_5555;
    cfg[W_SET0]   = set_word(1, 0, 0, 4'b0011, 4'h1);
    cfg[W_SET0_M] = m_word(8, 8, 8, 8, 8);
    cfg[W_SET1]   = 32'h0;
    commit_expect(1, cfg, 0, "size 85 skipped at AL 1, 64 jobs");
    cfg[W_SIZES] = 32'h0000_5455;
    commit_expect(1, cfg, 6, "size 84 fits AL 1, 72 jobs");
    cfg[W_SIZES]  = 32'h5400_0000;
    cfg[W_SET0]   = set_word(1, 0, 0, 4'hF, 4'h1);
    cfg[W_SET0_M] = m_word(8, 8, 8, 8, 8);
    cfg[W_SET1]   = set_word(1, 0, 0, 4'b1000, 4'h1);
    cfg[W_SET1_M] = m_word(8, 8, 8, 8, 8);
    commit_expect(1, cfg, 6, "two sets of 40 jobs");
    cfg[W_SET1_M] = m_word(8, 8, 8, 0, 0);
    commit_expect(1, cfg, 0, "two sets of 40 and 24 jobs");

    // Priority: every reason, then one fewer at a time
    cfg = base_cfg();
    cfg[W_CFG] = cfg_word(1, 0, 0, 4);
    cfg[W_SIZES] = 32'h5454_540B;
    cfg[W_IDS] = 32'h0000_0155;
    cfg[W_RNTI_EN] = 32'h0;
    cfg[W_SET0] = set_word(1, 1, 0, 4'hE, 4'h1);
    cfg[W_SET0_M] = m_word(8, 8, 0, 0, 0);
    cfg[W_SET1] = set_word(1, 1, 0, 4'hE, 4'h1);
    cfg[W_SET1_M] = m_word(8, 8, 8, 0, 1);
    commit_expect(1, cfg, 1, "all reasons");
    cfg[W_CFG] = cfg_word(1, 0, 8, 4);
    commit_expect(1, cfg, 2, "all but RANGE");
    cfg[W_SIZES] = 32'h5454_5400;
    commit_expect(1, cfg, 3, "all but RANGE and SIZE");
    cfg[W_SET1_M] = m_word(8, 8, 8, 0, 0);
    commit_expect(1, cfg, 4, "RNTI, UE_RNTI and JOBS");
    cfg[W_RNTI_EN] = 32'h1;
    commit_expect(1, cfg, 5, "UE_RNTI and JOBS");
    cfg[W_IDS] = 32'h8000_0155;
    commit_expect(1, cfg, 6, "JOBS");
    cfg[W_SET1_M] = m_word(0, 0, 0, 0, 0);
    commit_expect(1, cfg, 0, "none");

    // A refused commit leaves COMMIT_ERR until cleared, a passing one clears STATUS
    cfg[W_CFG] = cfg_word(1, 3, 8, 4);
    load_cfg(2, cfg);
    apb.write(ctx_addr(2, `BPD_CTX_CMD), 32'h1);
    apb.read_expect(`BPD_REG_COMMIT_ERR, 32'h4, "COMMIT_ERR after a refusal");
    if (model.irq_status[`BPD_IRQ_COMMIT_ERR] !== 1'b1) fail("IRQ COMMIT_ERR not set");
    apb.read_expect(`BPD_REG_IRQ_STATUS, 32'h2, "IRQ_STATUS after a refusal");
    cfg[W_CFG] = cfg_word(1, 2, 8, 4);
    apb.write(ctx_addr(2, 0), cfg[W_CFG]);
    apb.write(ctx_addr(2, `BPD_CTX_CMD), 32'h1);
    apb.read_expect(ctx_addr(2, `BPD_CTX_STATUS), 32'h1, "STATUS after a passing commit");
    apb.read_expect(`BPD_REG_COMMIT_ERR, 32'h4, "COMMIT_ERR kept by a passing commit");
    apb.write(`BPD_REG_COMMIT_ERR, 32'hFB);
    apb.read_expect(`BPD_REG_COMMIT_ERR, 32'h4, "COMMIT_ERR other bits cleared");
    apb.write(`BPD_REG_COMMIT_ERR, 32'h4);
    apb.read_expect(`BPD_REG_COMMIT_ERR, 32'h0, "COMMIT_ERR cleared");
    apb.write(`BPD_REG_IRQ_STATUS, 32'h1F);
  endtask

  // Generation wraps after 16 commits
  task automatic test_generation();
    logic [31:0] status;
    int start;
    begin_test("generation");
    load_cfg(3, base_cfg());
    apb.read(ctx_addr(3, `BPD_CTX_STATUS), status);
    start = int'(status[3:0]);
    for (int k = 1; k <= 16; k++) begin
      apb.write(ctx_addr(3, 4), 32'h1234_0000 + 32'(k));
      apb.write(ctx_addr(3, `BPD_CTX_CMD), 32'h1);
      apb.read_expect(ctx_addr(3, `BPD_CTX_STATUS), 32'((start + k) % 16), "generation");
      apb.read_expect(ctx_addr(3, 'h44), 32'h1234_0000 + 32'(k), "active IDS");
    end
  endtask

  // A COMMIT write whose access phase meets a first beat of the same context
  task automatic test_commit_first_beat();
    cfg_t cfg;
    int slot;
    int generation;
    logic [`BPD_OS_W-1:0] os;
    begin_test("commit_first_beat");
    release_all();
    cfg = base_cfg();
    load_cfg(6, cfg);
    apb.write(ctx_addr(6, `BPD_CTX_CMD), 32'h1);
    generation = int'(model.generation[6]);
    apb.write(ctx_addr(6, 0), cfg_word(1, 2, 3, 99));
    fork
      apb.write(ctx_addr(6, `BPD_CTX_CMD), 32'h1);
      begin
        @(negedge clk);
        accept(6, 77, 9, slot);
      end
    join
    os = slot_os(slot);
    if (int'(os[`BPD_OS_GEN]) != generation || int'(os[`BPD_OS_NCCE]) != 16 ||
        int'(os[`BPD_OS_LSIZE]) != 8 || int'(os[`BPD_OS_CORESET]) != 1) begin
      fail($sformatf(
           "first beat with a COMMIT took gen %0d N_CCE %0d", os[`BPD_OS_GEN], os[`BPD_OS_NCCE]));
    end
    if (int'(os[`BPD_OS_SLOTNUM]) != 77 || int'(os[`BPD_OS_TAG]) != 9 || int'(os[`BPD_OS_CTX]) != 6)
    begin
      fail("first-beat fields of the snapshot");
    end
    if (model.commit_accept_hits == 0) fail("commit and first beat did not meet");
    accept(6, 78, 10, slot);
    os = slot_os(slot);
    if (int'(os[`BPD_OS_GEN]) != (generation + 1) % 16 || int'(os[`BPD_OS_NCCE]) != 99) begin
      fail("next first beat did not take the commit");
    end

    // A shadow write meeting a first beat has no effect on it
    fork
      apb.write(ctx_addr(6, 0), cfg_word(1, 0, 1, 5));
      begin
        @(negedge clk);
        accept(6, 79, 11, slot);
      end
    join
    os = slot_os(slot);
    if (int'(os[`BPD_OS_NCCE]) != 99) fail("shadow write reached a first beat");
    release_all();
  endtask

  // Abort command, alone and with a COMMIT
  task automatic test_abort();
    int   pulses_before[`BPD_NUM_CTX];
    int   slot;
    int   generation;
    cfg_t cfg;
    begin_test("abort");
    pulses_before = abort_pulses;
    for (int c = 0; c < `BPD_NUM_CTX; c++) begin
      apb.write(ctx_addr(c, `BPD_CTX_CMD), 32'h2);
      if (abort_pulses[c] != pulses_before[c] + 1)
        fail($sformatf("no abort pulse for context %0d", c));
      if (last_abort_cycle != cycle - 1) fail("abort pulse not in the write cycle");
    end
    pulses_before = abort_pulses;
    apb.read_expect(ctx_addr(2, `BPD_CTX_CMD), 32'h0, "CMD read");
    apb.write(ctx_addr(2, `BPD_CTX_CMD), 32'hFFFF_FFFC);
    apb.write(ctx_addr(2, `BPD_CTX_CMD + 'h80 * 8), 32'h2, 4'hF, 1'b1);
    if (abort_pulses != pulses_before) fail("abort from a read or a write without bit 1");

    // COMMIT and ABORT in one write: the abort pulse meets the commit, and a
    // first beat in that cycle keeps the old configuration
    cfg = base_cfg();
    load_cfg(5, cfg);
    apb.write(ctx_addr(5, `BPD_CTX_CMD), 32'h1);
    generation = int'(model.generation[5]);
    apb.write(ctx_addr(5, 0), cfg_word(1, 0, 2, 50));
    fork
      apb.write(ctx_addr(5, `BPD_CTX_CMD), 32'h3);
      begin
        @(negedge clk);
        accept(5, 3, 4, slot);
      end
    join
    if (abort_pulses[5] != pulses_before[5] + 1) fail("no abort pulse from COMMIT and ABORT");
    if (int'(slot_os(
            slot
        ) [`BPD_OS_NCCE]) != 16 || int'(slot_os(
            slot
        ) [`BPD_OS_GEN]) != generation) begin
      fail("first beat in the COMMIT and ABORT write took the new configuration");
    end
    apb.read_expect(ctx_addr(5, `BPD_CTX_STATUS), status_word((generation + 1) % 16, 0, 0, 1),
                    "STATUS after COMMIT and ABORT");

    // With a refused commit the abort still goes out
    apb.write(ctx_addr(5, 0), cfg_word(1, 3, 2, 50));
    apb.write(ctx_addr(5, `BPD_CTX_CMD), 32'h3);
    if (abort_pulses[5] != pulses_before[5] + 2) fail("no abort pulse with a refused commit");
    apb.read_expect(ctx_addr(5, `BPD_CTX_STATUS), status_word((generation + 1) % 16, 1, 1, 1),
                    "STATUS after a refused COMMIT with ABORT");
    apb.write(`BPD_REG_COMMIT_ERR, 32'hFF);
    apb.write(`BPD_REG_IRQ_STATUS, 32'h1F);
    release_all();
  endtask

  // Slot allocation, release, STATUS bit 12 and BUSY
  task automatic test_slots();
    int slot;
    begin_test("slots");
    release_all();
    for (int k = 0; k < `BPD_NUM_OCC; k++) begin
      if (bus.occ_slot_avail !== 1'b1 || int'(bus.occ_free_slot) != k) begin
        fail($sformatf("free slot %0d, expected %0d", bus.occ_free_slot, k));
      end
      accept(k + 1, 10 + k, k, slot);
    end
    if (bus.occ_slot_avail !== 1'b0) fail("slot available with four owned");
    bus.core_busy = 2'b10;
    apb.read_expect(`BPD_REG_BUSY, 32'h0000_020F, "BUSY with four slots");
    apb.read_expect(ctx_addr(2, `BPD_CTX_STATUS), 32'h1000 | 32'(model.generation[2]),
                    "STATUS of a context with an occasion");
    apb.read_expect(ctx_addr(0, `BPD_CTX_STATUS), 32'(model.generation[0]),
                    "STATUS of a context without one");
    release_slots(4'b0010);
    if (int'(bus.occ_free_slot) != 1) fail("slot 1 not free after its release");
    apb.read_expect(ctx_addr(2, `BPD_CTX_STATUS), 32'(model.generation[2]), "STATUS after release");
    release_slots(4'b0101);
    if (int'(bus.occ_free_slot) != 0) fail("lowest free slot after releasing 0 and 2");

    // Release and accept in the same cycle: the accept takes the lowest free slot
    drive_accept(7, 159, 15);
    bus.occ_release = 4'b1000;
    @(negedge clk);
    clear_events();
    if (bus.os_owned !== 4'b0001)
      fail($sformatf("owned %b after release and accept", bus.os_owned));
    accept(7, 0, 0, slot);
    accept(7, 1, 1, slot);
    accept(7, 2, 2, slot);
    if (slot != 3 || bus.os_owned !== 4'b1111) fail("fill after release and accept");
    bus.core_busy = 2'b01;
    apb.read_expect(`BPD_REG_BUSY, 32'h0000_010F, "BUSY with core 0");
    apb.read_expect(ctx_addr(7, `BPD_CTX_STATUS), 32'h1000 | 32'(model.generation[7]),
                    "STATUS of a context with three occasions");
    release_slots(4'b1111);
    bus.core_busy = 2'b00;
    apb.read_expect(`BPD_REG_BUSY, 32'h0, "BUSY idle");
  endtask

  // Counters from the events, sums, and the clear against an increment
  task automatic test_counters();
    int slot;
    logic [31:0] data;
    begin_test("counters");
    release_all();
    apb.write(`BPD_REG_CNT_CTRL, 32'h1);
    accept(0, 1, 1, slot);
    accept(0, 2, 2, slot);
    send_record(`BPD_ST_COMPLETE, pack_counts(5, 2, 3, 4, 6, 0));
    send_record(`BPD_ST_ABORTED, pack_counts(1, 9, 8, 1, 0, 7));
    send_record(`BPD_ST_MALFORMED, pack_counts(0, 0, 0, 0, 0, 0));
    send_record(`BPD_ST_COMPLETE, pack_counts(127, 511, 511, 31, 127, 127));
    for (int k = 0; k < 3; k++) begin
      bus.ev_det_rec = 1'b1;
      @(negedge clk);
      clear_events();
    end
    apb.read_expect(`BPD_REG_CNT_OCC, 2, "CNT_OCC");
    apb.read_expect(`BPD_REG_CNT_COMPLETE, 2, "CNT_COMPLETE");
    apb.read_expect(`BPD_REG_CNT_ABORTED, 1, "CNT_ABORTED");
    apb.read_expect(`BPD_REG_CNT_MALFORM, 1, "CNT_MALFORM");
    apb.read_expect(`BPD_REG_CNT_DECODES, 133, "CNT_DECODES");
    apb.read_expect(`BPD_REG_CNT_DETECT, 3, "CNT_DETECT");
    apb.read_expect(`BPD_REG_CNT_SKIPPED, 522, "CNT_SKIPPED");
    apb.read_expect(`BPD_REG_CNT_MERGED, 522, "CNT_MERGED");
    apb.read_expect(`BPD_REG_CNT_DUPLIC, 133, "CNT_DUPLIC");
    apb.read_expect(`BPD_REG_CNT_OVERFLOW, 134, "CNT_OVERFLOW");

    // Clear in the cycle of an increment leaves the increment
    fork
      apb.write(`BPD_REG_CNT_CTRL, 32'h1);
      begin
        @(negedge clk);
        drive_accept(1, 5, 5);
        drive_record(`BPD_ST_ABORTED, pack_counts(4, 5, 6, 0, 7, 8));
        bus.ev_det_rec = 1'b1;
        @(negedge clk);
        clear_events();
      end
    join
    apb.read_expect(`BPD_REG_CNT_OCC, 1, "CNT_OCC cleared with an increment");
    apb.read_expect(`BPD_REG_CNT_COMPLETE, 0, "CNT_COMPLETE cleared");
    apb.read_expect(`BPD_REG_CNT_ABORTED, 1, "CNT_ABORTED cleared with an increment");
    apb.read_expect(`BPD_REG_CNT_MALFORM, 0, "CNT_MALFORM cleared");
    apb.read_expect(`BPD_REG_CNT_DECODES, 4, "CNT_DECODES cleared with a sum");
    apb.read_expect(`BPD_REG_CNT_DETECT, 1, "CNT_DETECT cleared with an increment");
    apb.read_expect(`BPD_REG_CNT_SKIPPED, 5, "CNT_SKIPPED cleared with a sum");
    apb.read_expect(`BPD_REG_CNT_MERGED, 6, "CNT_MERGED cleared with a sum");
    apb.read_expect(`BPD_REG_CNT_DUPLIC, 7, "CNT_DUPLIC cleared with a sum");
    apb.read_expect(`BPD_REG_CNT_OVERFLOW, 8, "CNT_OVERFLOW cleared with a sum");
    apb.write(`BPD_REG_CNT_CTRL, 32'hFFFF_FFFE);
    apb.read(`BPD_REG_CNT_OCC, data);
    if (data != 1) fail("CNT_CTRL without bit 0 cleared the counters");
    if (model.counter_clear_hits < 8) fail("clear did not meet the increments");
    apb.write(`BPD_REG_IRQ_STATUS, 32'h1F);
    release_all();
  endtask

  // Interrupt sources, enables and the clear against a set
  task automatic test_irq();
    cfg_t cfg;
    begin_test("irq");
    apb.write(`BPD_REG_IRQ_STATUS, 32'h1F);
    apb.write(`BPD_REG_IRQ_ENABLE, 32'h0);
    send_record(`BPD_ST_COMPLETE, pack_counts(1, 0, 0, 0, 0, 0));
    apb.read_expect(`BPD_REG_IRQ_STATUS, 32'h01, "RECORD");
    if (bus.irq !== 1'b0) fail("irq with nothing enabled");
    send_record(`BPD_ST_MALFORMED, pack_counts(0, 0, 0, 0, 0, 0));
    apb.read_expect(`BPD_REG_IRQ_STATUS, 32'h05, "MALFORMED");
    bus.ev_abort_done = 1'b1;
    @(negedge clk);
    clear_events();
    apb.read_expect(`BPD_REG_IRQ_STATUS, 32'h0D, "ABORT_DONE");
    send_record(`BPD_ST_ABORTED, pack_counts(0, 0, 0, 0, 0, 1));
    apb.read_expect(`BPD_REG_IRQ_STATUS, 32'h1D, "OVERFLOW");
    cfg = base_cfg();
    cfg[W_CFG] = cfg_word(1, 0, 9, 4);
    load_cfg(0, cfg);
    apb.write(ctx_addr(0, `BPD_CTX_CMD), 32'h1);
    apb.read_expect(`BPD_REG_IRQ_STATUS, 32'h1F, "COMMIT_ERR");
    for (int b = 0; b < `BPD_IRQ_W; b++) begin
      apb.write(`BPD_REG_IRQ_ENABLE, 32'(1) << b);
      if (bus.irq !== 1'b1) fail($sformatf("irq low with bit %0d enabled and set", b));
    end
    apb.write(`BPD_REG_IRQ_STATUS, 32'h0F);
    if (bus.irq !== 1'b1) fail("irq low with OVERFLOW set and enabled");
    apb.write(`BPD_REG_IRQ_STATUS, 32'h10);
    if (bus.irq !== 1'b0) fail("irq high after the clear");

    // A set in the cycle of its clear wins, other bits still clear
    apb.write(`BPD_REG_IRQ_ENABLE, 32'h1F);
    send_record(`BPD_ST_MALFORMED, pack_counts(0, 0, 0, 0, 0, 0));
    fork
      apb.write(`BPD_REG_IRQ_STATUS, 32'h1F);
      begin
        @(negedge clk);
        drive_record(`BPD_ST_COMPLETE, pack_counts(0, 0, 0, 0, 0, 3));
        @(negedge clk);
        clear_events();
      end
    join
    apb.read_expect(`BPD_REG_IRQ_STATUS, 32'h11, "set against a clear");
    if (bus.irq !== 1'b1) fail("irq low after a set against a clear");
    fork
      apb.write(`BPD_REG_IRQ_STATUS, 32'h1F);
      begin
        @(negedge clk);
        bus.ev_abort_done = 1'b1;
        @(negedge clk);
        clear_events();
      end
    join
    apb.read_expect(`BPD_REG_IRQ_STATUS, 32'h08, "ABORT_DONE against a clear");
    apb.write(ctx_addr(0, `BPD_CTX_CMD), 32'h1);
    apb.read_expect(`BPD_REG_IRQ_STATUS, 32'h0A, "COMMIT_ERR with ABORT_DONE");
    apb.write(`BPD_REG_IRQ_STATUS, 32'h02);
    apb.read_expect(`BPD_REG_IRQ_STATUS, 32'h08, "COMMIT_ERR cleared after its set");
    apb.write(`BPD_REG_IRQ_STATUS, 32'h1F);
    if (bus.irq !== 1'b0) fail("irq high with IRQ_STATUS empty");
    apb.write(`BPD_REG_IRQ_ENABLE, 32'h0);
    apb.write(`BPD_REG_COMMIT_ERR, 32'hFF);
    if (model.irq_set_over_clear < 2) fail("no IRQ set met its clear");
  endtask

  // Random traffic
  bit traffic_done;
  int resets_done;

  function automatic logic [31:0] random_shadow(int word);
    case (word)
      W_CFG: begin
        if (prng.chance(80)) begin
          return cfg_word(
              prng.range(
                  0, 1
              ),
              prng.chance(
                  90
              ) ? prng.range(
                  0, 2
              ) : 3,
              prng.chance(
                  90
              ) ? prng.range(
                  1, 8
              ) : prng.range(
                  0, 15
              ),
              prng.chance(
                  90
              ) ? prng.range(
                  1, 135
              ) : prng.range(
                  0, 255)
          );
        end
        return prng.word();
      end
      W_SIZES: begin
        logic [31:0] value;
        for (int i = 0; i < 4; i++) begin
          case (prng.range(
              0, 9
          ))
            0: value[8*i+:8] = 8'd0;
            1: value[8*i+:8] = 8'(prng.word());
            default: value[8*i+:8] = 8'(prng.range(12, 140));
          endcase
        end
        return value;
      end
      W_IDS: return prng.chance(15) ? (prng.word() & 32'h0000_FFFF) : prng.word();
      W_RNTI_EN: return prng.chance(80) ? 32'(prng.range(1, 15)) : prng.word();
      W_SET0, W_SET1: begin
        return set_word(
            prng.chance(
                70
            ),
            prng.range(
                0, 1
            ),
            prng.range(
                0, 1
            ),
            prng.range(
                0, 15
            ),
            prng.chance(
                90
            ) ? prng.range(
                1, 15) : 0
        ) | (prng.chance(
            10
        ) ? prng.word() : 0);
      end
      W_SET0_M, W_SET1_M: begin
        return prng.chance(85) ? m_word(prng.range(0, 3), prng.range(0, 3), prng.range(0, 2),
                                        prng.range(0, 2), prng.range(0, 1)) : prng.word();
      end
      default: return prng.word();
    endcase
  endfunction

  task automatic random_transfer();
    int pick;
    int ctx;
    int word;
    logic [`BPD_ADDR_W-1:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    logic [31:0] rdata;
    logic err;
    bit write;

    ctx   = prng.chance(50) ? prng.range(0, 1) : prng.range(0, 7);
    strb  = prng.chance(85) ? 4'hF : 4'(prng.word());
    write = 1'b1;
    data  = prng.word();
    pick  = prng.range(0, 99);
    if (pick < 30) begin
      word = prng.range(0, 9);
      addr = ctx_addr(ctx, 4 * word);
      data = random_shadow(word);
    end else if (pick < 45) begin
      addr = ctx_addr(ctx, `BPD_CTX_CMD);
      case (prng.range(
          0, 9
      ))
        0, 1, 2, 3, 4: data = 32'h1;
        5, 6: data = 32'h2;
        7: data = 32'h3;
        default: data = prng.word();
      endcase
      if (prng.chance(85)) strb[0] = 1'b1;
    end else if (pick < 70) begin
      write = 1'b0;
      addr = prng.chance(30) ? `BPD_ADDR_W'(4 * prng.range(0, 17)) :
          ctx_addr(prng.range(0, 7), 4 * prng.range(0, 31));
    end else if (pick < 75) begin
      write = prng.chance(50);
      addr  = `BPD_ADDR_W'(prng.word());
    end else if (pick < 83) begin
      addr = `BPD_REG_IRQ_STATUS;
      data = prng.chance(50) ? 32'h1F : prng.word();
    end else if (pick < 87) begin
      addr = `BPD_REG_IRQ_ENABLE;
    end else if (pick < 93) begin
      addr = `BPD_REG_COMMIT_ERR;
      data = prng.chance(50) ? 32'hFF : prng.word();
    end else if (pick < 96) begin
      addr = `BPD_REG_CNT_CTRL;
    end else begin
      addr = prng.chance(50) ? ctx_addr(ctx, 'h40 + 4 * prng.range(0, 9)) : `BPD_REG_BUSY;
    end
    addr = addr | `BPD_ADDR_W'(prng.range(0, 3));
    apb.transfer(write, addr, data, strb, rdata, err);
    if (prng.chance(40)) repeat (prng.range(1, 4)) @(negedge clk);
  endtask

  task automatic drive_random_apb(int transfers);
    for (int k = 0; k < transfers; k++) random_transfer();
    traffic_done = 1'b1;
  endtask

  // One falling edge per loop: resets, first beats, releases and records
  task automatic drive_random_events(int resets, int reset_gap);
    int accept_percent;
    int release_percent;
    int record_percent;
    int reset_left;
    int reset_wait;
    int phase_left;
    reset_wait = prng.range(reset_gap / 2, reset_gap * 3 / 2);
    reset_left = 0;
    phase_left = 0;
    accept_percent = 10;
    release_percent = 10;
    record_percent = 10;
    while (!traffic_done) begin
      @(negedge clk);
      clear_events();
      if (phase_left == 0) begin
        phase_left = prng.range(50, 600);
        accept_percent = prng.range(0, 40);
        release_percent = prng.range(0, 40);
        record_percent = prng.range(0, 60);
        bus.core_busy = 2'(prng.word());
      end
      phase_left--;
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) bus.rst_n = 1'b1;
        continue;
      end
      if (resets_done < resets && reset_wait == 0) begin
        bus.rst_n  = 1'b0;
        reset_left = prng.range(1, 4);
        reset_wait = prng.range(reset_gap / 2, reset_gap * 3 / 2);
        resets_done++;
        continue;
      end
      if (reset_wait > 0) reset_wait--;
      if (model.free_slot() >= 0 && prng.chance(accept_percent)) begin
        drive_accept(prng.chance(60) ? prng.range(0, 1) : prng.range(0, 7), prng.range(0, 255),
                     prng.range(0, 15));
      end
      for (int s = 0; s < `BPD_NUM_OCC; s++) begin
        if (model.owned[s] && prng.chance(release_percent / 2)) bus.occ_release[s] = 1'b1;
      end
      if (prng.chance(record_percent)) begin
        drive_record(prng.range(1, 3), {prng.word(), prng.word()} & (prng.chance(50) ? pack_counts(
                     127, 511, 511, 31, 127, 0) : pack_counts(127, 511, 511, 31, 127, 127)));
      end
      bus.ev_det_rec = prng.chance(record_percent);
      bus.ev_abort_done = prng.chance(2);
    end
    @(negedge clk);
    clear_events();
    bus.rst_n = 1'b1;
  endtask

  task automatic run_random(int transfers, int resets, int reset_gap);
    traffic_done = 1'b0;
    fork
      drive_random_apb(transfers);
      drive_random_events(resets, reset_gap);
    join
    read_all();
  endtask

  // Reset in the middle of traffic, and accesses around the reset
  task automatic test_reset_traffic();
    logic [31:0] rdata;
    logic err;
    int slot;
    int pulses_before;
    begin_test("reset_traffic");
    resets_done = 0;
    run_random(800, 3, 400);
    if (resets_done == 0) fail("no reset in the random traffic");

    // State everywhere, then a reset held across an access and a first beat after it
    apb.write(`BPD_REG_IRQ_ENABLE, 32'h1F);
    send_record(`BPD_ST_MALFORMED, pack_counts(1, 1, 1, 0, 1, 1));
    load_cfg(4, base_cfg());
    apb.write(ctx_addr(4, `BPD_CTX_CMD), 32'h1);
    if (model.free_slot() >= 0) accept(4, 1, 1, slot);
    if (bus.irq !== 1'b1) fail("irq low pulses_before the reset");
    fork
      apb.transfer(1'b1, ctx_addr(0, `BPD_CTX_IDS), 32'hCAFE_F00D, 4'hF, rdata, err);
      begin
        bus.rst_n = 1'b0;
        clear_events();
        repeat (3) @(negedge clk);
        bus.rst_n = 1'b1;
        accept(2, 33, 3, slot);
      end
    join
    if (err !== 1'b0) fail("access held through the reset ended with pslverr");
    if (slot != 0 || int'(slot_os(
            0
        ) [`BPD_OS_NCCE]) != 1 || int'(slot_os(
            0
        ) [`BPD_OS_GEN]) != 0) begin
      fail("first beat in the first cycle after reset");
    end
    apb.read_expect(ctx_addr(0, `BPD_CTX_IDS), 32'hCAFE_F00D,
                    "IDS written in the first cycle after reset");
    apb.read_expect(ctx_addr(4, 'h40), RESET_CFG, "active CFG after reset");
    apb.read_expect(ctx_addr(4, `BPD_CTX_STATUS), 32'h0, "STATUS after reset");
    apb.read_expect(`BPD_REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after reset");
    apb.read_expect(`BPD_REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after reset");
    apb.read_expect(`BPD_REG_CNT_OCC, 32'h1, "CNT_OCC after reset and one first beat");
    apb.read_expect(`BPD_REG_BUSY, 32'(bus.core_busy) << 8 | 32'h1, "BUSY after reset");

    // Setup in the last reset cycle, access in the first cycle after it
    pulses_before = abort_pulses[3];
    bus.rst_n = 1'b0;
    repeat (2) @(negedge clk);
    fork
      apb.transfer(1'b1, ctx_addr(3, `BPD_CTX_CMD), 32'h3, 4'hF, rdata, err);
      begin
        @(negedge clk);
        bus.rst_n = 1'b1;
      end
    join
    if (err !== 1'b0) fail("command in the first cycle after reset ended with pslverr");
    if (abort_pulses[3] != pulses_before + 1) fail("abort in the first cycle after reset lost");
    apb.read_expect(ctx_addr(3, `BPD_CTX_STATUS), 32'h1, "commit in the first cycle after reset");
    bus.rst_n = 1'b0;
    @(negedge clk);
    fork
      apb.read_expect(`BPD_REG_ID, 32'h4250_4443, "ID read in the first cycle after reset");
      begin
        @(negedge clk);
        bus.rst_n = 1'b1;
      end
    join
    if (first_cycle_accesses < 3) fail("fewer than three accesses in a first cycle after reset");
  endtask

  // Long random run
  task automatic test_random();
    begin_test("random");
    resets_done = 0;
    run_random(RANDOM_TRANSFERS, 2, 12000);
    $display("tb_bpd_regs: random: %0d commits passed, %0d refused, %0d aborts, %0d first beats",
             model.commits_passed, model.commits_refused, model.aborts, model.accepts);
    $display("tb_bpd_regs: random: refusals by reason %0d %0d %0d %0d %0d %0d", model.refusals[1],
             model.refusals[2], model.refusals[3], model.refusals[4], model.refusals[5],
             model.refusals[6]);
    $display(
        "tb_bpd_regs: random: %0d full-slot cycles, %0d counter clears on an increment, %0d IRQ sets on a clear, %0d commits on a first beat",
        model.full_cycles, model.counter_clear_hits, model.irq_set_over_clear,
        model.commit_accept_hits);
    if (model.commits_passed < 100 || model.commits_refused < 50 || model.aborts < 50 ||
        model.full_cycles < 100 || resets_done < 1) begin
      fail("random traffic missed a case");
    end
    for (int r = 1; r <= 6; r++)
      if (model.refusals[r] == 0) fail($sformatf("reason %0d never seen", r));
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_bpd_regs: seed %0d", seed);
    prng  = new(longint'(seed));
    model = new();
    apb   = new(bus, prng);
    foreach (abort_pulses[c]) abort_pulses[c] = 0;
    bus.rst_n = 1'b0;
    bus.core_busy = 2'b00;
    apb.idle();
    clear_events();
    repeat (3) @(negedge clk);
    bus.rst_n = 1'b1;

    test_reset_values();
    test_address_map();
    test_read_write();
    test_strobes();
    test_commit_reasons();
    test_generation();
    test_commit_first_beat();
    test_abort();
    test_slots();
    test_counters();
    test_irq();
    test_reset_traffic();
    test_random();

    $display("tb_bpd_regs: %0d APB transfers, %0d cycles", apb.transfers, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
