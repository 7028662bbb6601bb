// Testbench of bpb_regs

`include "bpb_defs.vh"

interface tb_regs_if (
    input logic clk
);
  logic                                rst_n;
  logic                                psel;
  logic                                penable;
  logic                                pwrite;
  logic [             `BPB_ADDR_W-1:0] paddr;
  logic [                        31:0] pwdata;
  logic [                         3:0] pstrb;
  logic [                         2:0] pprot;
  logic [                        31:0] prdata;
  logic                                pready;
  logic                                pslverr;
  logic                                irq;
  logic                                slot_free;
  logic [             `BPB_SLOT_W-1:0] alloc_slot;
  logic                                job_start;
  logic [              `BPB_CTX_W-1:0] job_start_ctx;
  logic [              `BPB_TAG_W-1:0] job_start_tag;
  logic [`BPB_NUM_SLOTS*`BPB_JD_W-1:0] slot_desc_flat;
  logic [          `BPB_NUM_SLOTS-1:0] slot_owned;
  logic                                slot_release;
  logic [             `BPB_SLOT_W-1:0] slot_release_idx;
  logic                                abort_cmd;
  logic [              `BPB_CTX_W-1:0] abort_ctx;
  logic [            `BPB_NUM_CTX-1:0] store_clear;
  logic                                rec_fire;
  logic [           `BPB_STATUS_W-1:0] rec_status;
  logic                                rec_abort_done;
  logic [            `BPB_NUM_CTX-1:0] ctx_busy;
endinterface

// Inputs of one cycle, as the block samples them
typedef struct packed {
  logic                     rst_n;
  logic                     psel;
  logic                     penable;
  logic                     pwrite;
  logic [`BPB_ADDR_W-1:0]   paddr;
  logic [31:0]              pwdata;
  logic [3:0]               pstrb;
  logic                     job_start;
  logic [`BPB_CTX_W-1:0]    job_ctx;
  logic [`BPB_TAG_W-1:0]    job_tag;
  logic                     slot_release;
  logic [`BPB_SLOT_W-1:0]   release_idx;
  logic                     rec_fire;
  logic [`BPB_STATUS_W-1:0] rec_status;
  logic                     rec_abort_done;
} regs_in_t;

// Outputs of one cycle
typedef struct packed {
  logic                                pready;
  logic                                pslverr;
  logic [31:0]                         prdata;
  logic                                irq;
  logic                                slot_free;
  logic [`BPB_SLOT_W-1:0]              alloc_slot;
  logic [`BPB_NUM_SLOTS-1:0]           slot_owned;
  logic [`BPB_NUM_SLOTS*`BPB_JD_W-1:0] slot_desc_flat;
  logic [`BPB_NUM_CTX-1:0]             ctx_busy;
  logic                                abort_cmd;
  logic [`BPB_CTX_W-1:0]               abort_ctx;
  logic [`BPB_NUM_CTX-1:0]             store_clear;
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
  REG_CFG,
  REG_NU,
  REG_KMASK,
  REG_KVAL,
  REG_CMD,
  REG_STATUS,
  REG_ACT_CFG,
  REG_ACT_NU,
  REG_ACT_KMASK,
  REG_ACT_KVAL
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
    $display("tb_regs: cycle %0d [%s]: %s", cycle, test, message);
    $fatal(1, "tb_regs: FAIL");
  endfunction
endclass

// Reference model of the register file, stepped at every rising edge
class RegsModel;
  localparam logic [31:0] CFG_FIELDS = 32'h017F_33FF;
  localparam int COUNTERS = 6;

  logic [            31:0] shadow_cfg    [`BPB_NUM_CTX];
  logic [             7:0] shadow_nu     [`BPB_NUM_CTX];
  logic [            31:0] shadow_kmask  [`BPB_NUM_CTX];
  logic [            31:0] shadow_kval   [`BPB_NUM_CTX];
  logic [            31:0] active_cfg    [`BPB_NUM_CTX];
  logic [             7:0] active_nu     [`BPB_NUM_CTX];
  logic [            31:0] active_kmask  [`BPB_NUM_CTX];
  logic [            31:0] active_kval   [`BPB_NUM_CTX];
  logic [  `BPB_GEN_W-1:0] generation    [`BPB_NUM_CTX];
  bit                      commit_err    [`BPB_NUM_CTX];
  bit                      clear_pending [`BPB_NUM_CTX];
  bit                      ref_valid     [`BPB_NUM_CTX];
  logic [  `BPB_TAG_W-1:0] ref_tag       [`BPB_NUM_CTX];
  logic [  `BPB_IRQ_W-1:0] irq_status;
  logic [  `BPB_IRQ_W-1:0] irq_enable;
  logic [            31:0] counter       [COUNTERS];
  bit                      owned         [`BPB_NUM_SLOTS];
  logic [   `BPB_JD_W-1:0] desc          [`BPB_NUM_SLOTS];

  // Events seen, for the summary
  int                      commits_applied;
  int                      commits_refused;
  int                      clears_at_once;
  int                      clears_deferred;
  int                      marked_jobs;
  int                      advanced_jobs;
  int                      aborts;
  int                      full_cycles;
  int                      counter_clear_hits;
  int                      irq_set_over_clear;
  int                      idle_pending_clears;

  function new();
    reset();
  endfunction

  static function logic [31:0] pack_cfg(int cell_id, int lmax, int list_size, int depth, int search);
    logic [31:0] cfg;
    cfg = '0;
    cfg[`BPB_CFG_CELL] = `BPB_CELL_W'(cell_id);
    cfg[`BPB_CFG_LMAX] = `BPB_LMAX_W'(lmax);
    cfg[`BPB_CFG_LSIZE] = `BPB_LSIZE_W'(list_size);
    cfg[`BPB_CFG_DEPTH] = 3'(depth);
    cfg[`BPB_CFG_SEARCH] = search[0];
    return cfg;
  endfunction

  static function logic [31:0] reset_cfg();
    return pack_cfg(`BPB_RST_CELL, `BPB_RST_LMAX, `BPB_RST_LSIZE, `BPB_RST_DEPTH, `BPB_RST_SEARCH);
  endfunction

  function void reset();
    for (int c = 0; c < `BPB_NUM_CTX; c++) begin
      shadow_cfg[c]    = reset_cfg();
      shadow_nu[c]     = `BPB_RST_NU;
      shadow_kmask[c]  = '0;
      shadow_kval[c]   = '0;
      active_cfg[c]    = reset_cfg();
      active_nu[c]     = `BPB_RST_NU;
      active_kmask[c]  = '0;
      active_kval[c]   = '0;
      generation[c]    = '0;
      commit_err[c]    = 1'b0;
      clear_pending[c] = 1'b0;
      ref_valid[c]     = 1'b0;
      ref_tag[c]       = '0;
    end
    irq_status = '0;
    irq_enable = '0;
    for (int k = 0; k < COUNTERS; k++) counter[k] = '0;
    for (int s = 0; s < `BPB_NUM_SLOTS; s++) begin
      owned[s] = 1'b0;
      desc[s]  = '0;
    end
  endfunction

  static function logic [31:0] byte_mask(logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  // Commit refusal rules
  static function bit config_valid(logic [31:0] cfg, logic [7:0] nu);
    int cell_id;
    int lmax;
    int list_size;
    int depth;
    cell_id = int'(cfg[`BPB_CFG_CELL]);
    lmax = int'(cfg[`BPB_CFG_LMAX]);
    list_size = int'(cfg[`BPB_CFG_LSIZE]);
    depth = int'(cfg[`BPB_CFG_DEPTH]);
    if (cell_id > `BPB_CELL_MAX) return 1'b0;
    if (lmax == 3) return 1'b0;
    if (list_size == 0 || list_size > 8) return 1'b0;
    if (depth == 0 || depth > 4) return 1'b0;
    if (nu == 0) return 1'b0;
    if (lmax == 0 && nu[7:4] != 0) return 1'b0;
    if (depth > 1 && $countones(nu) > 1) return 1'b0;
    return 1'b1;
  endfunction

  // Payload position of SFN bit i
  static function int sfn_position(int i);
    return i >= 4 ? 10 - i : 27 - i;
  endfunction

  static function logic [31:0] sfn_field_mask();
    logic [31:0] mask;
    mask = '0;
    for (int i = 0; i < `BPB_SFN_W; i++) mask[sfn_position(i)] = 1'b1;
    return mask;
  endfunction

  static function logic [31:0] encode_sfn(int sfn);
    logic [31:0] bits;
    bits = '0;
    for (int i = 0; i < `BPB_SFN_W; i++) bits[sfn_position(i)] = sfn[i];
    return bits;
  endfunction

  // Known SFN of a job delta periods after the reference period
  static function void advance_known(input logic [31:0] mask, input logic [31:0] value,
                                     input logic [`BPB_TAG_W-1:0] delta,
                                     output logic [31:0] mask_out, output logic [31:0] value_out);
    logic [`BPB_SFN_W-1:0] known;
    logic [`BPB_SFN_W-1:0] sfn;
    logic [`BPB_SFN_W-1:0] step;
    logic [`BPB_SFN_W-1:0] advanced;
    int                    lowest;
    bit                    keep;
    mask_out  = mask;
    value_out = value & mask;
    if (delta == 0) return;
    for (int i = 0; i < `BPB_SFN_W; i++) begin
      known[i] = mask[sfn_position(i)];
      sfn[i]   = value[sfn_position(i)] & known[i];
    end
    step = {delta, 1'b0};
    lowest = 0;
    while (!step[lowest]) lowest++;
    advanced = sfn + step;
    for (int i = 0; i < `BPB_SFN_W; i++) begin
      keep = known[i];
      for (int j = lowest; j < i; j++) begin
        if (!known[j]) keep = 1'b0;
      end
      mask_out[sfn_position(i)]  = keep;
      value_out[sfn_position(i)] = keep & advanced[i];
    end
  endfunction

  static function void decode(input logic [`BPB_ADDR_W-1:0] paddr, output reg_kind_e kind,
                              output int index);
    logic [`BPB_ADDR_W-1:0] addr;
    int                     ctx_end;
    addr = {paddr[`BPB_ADDR_W-1:2], 2'b00};
    ctx_end = `BPB_REG_CTX_BASE + `BPB_NUM_CTX * `BPB_REG_CTX_STRIDE;
    kind = REG_NONE;
    index = 0;
    if (addr < `BPB_REG_CTX_BASE) begin
      case (addr)
        `BPB_REG_ID: kind = REG_ID;
        `BPB_REG_VERSION: kind = REG_VERSION;
        `BPB_REG_IRQ_STATUS: kind = REG_IRQ_STATUS;
        `BPB_REG_IRQ_ENABLE: kind = REG_IRQ_ENABLE;
        `BPB_REG_COMMIT_ERR: kind = REG_COMMIT_ERR;
        `BPB_REG_CNT_CTRL: kind = REG_CNT_CTRL;
        `BPB_REG_BUSY: kind = REG_BUSY;
        `BPB_REG_CNT_ACCEPT, `BPB_REG_CNT_DECODED, `BPB_REG_CNT_CRCFAIL, `BPB_REG_CNT_EXHAUST,
        `BPB_REG_CNT_ABORTED, `BPB_REG_CNT_MALFORM: begin
          kind  = REG_COUNTER;
          index = (int'(addr) - `BPB_REG_CNT_ACCEPT) / 4;
        end
        default: kind = REG_NONE;
      endcase
    end else if (int'(addr) < ctx_end) begin
      index = (int'(addr) - `BPB_REG_CTX_BASE) / `BPB_REG_CTX_STRIDE;
      case (addr[5:0])
        `BPB_CTX_CFG: kind = REG_CFG;
        `BPB_CTX_NU: kind = REG_NU;
        `BPB_CTX_KMASK: kind = REG_KMASK;
        `BPB_CTX_KVAL: kind = REG_KVAL;
        `BPB_CTX_CMD: kind = REG_CMD;
        `BPB_CTX_STATUS: kind = REG_STATUS;
        `BPB_CTX_ACT_CFG: kind = REG_ACT_CFG;
        `BPB_CTX_ACT_NU: kind = REG_ACT_NU;
        `BPB_CTX_ACT_KMASK: kind = REG_ACT_KMASK;
        `BPB_CTX_ACT_KVAL: kind = REG_ACT_KVAL;
        default: kind = REG_NONE;
      endcase
    end
  endfunction

  static function bit read_only(reg_kind_e kind);
    case (kind)
      REG_ID, REG_VERSION, REG_BUSY, REG_COUNTER, REG_STATUS, REG_ACT_CFG, REG_ACT_NU,
      REG_ACT_KMASK, REG_ACT_KVAL:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function logic [`BPB_NUM_CTX-1:0] busy_contexts();
    logic [`BPB_NUM_CTX-1:0] busy;
    busy = '0;
    for (int s = 0; s < `BPB_NUM_SLOTS; s++) begin
      if (owned[s]) busy[desc[s][`BPB_JD_CTX]] = 1'b1;
    end
    return busy;
  endfunction

  function logic [31:0] read_value(reg_kind_e kind, int index);
    logic [31:0] value;
    value = '0;
    case (kind)
      REG_ID: value = `BPB_ID_VALUE;
      REG_VERSION: value = `BPB_VERSION_VALUE;
      REG_IRQ_STATUS: value[`BPB_IRQ_W-1:0] = irq_status;
      REG_IRQ_ENABLE: value[`BPB_IRQ_W-1:0] = irq_enable;
      REG_COMMIT_ERR: for (int c = 0; c < `BPB_NUM_CTX; c++) value[c] = commit_err[c];
      REG_BUSY: begin
        value[`BPB_NUM_CTX-1:0] = busy_contexts();
        for (int s = 0; s < `BPB_NUM_SLOTS; s++) value[8+s] = owned[s];
      end
      REG_COUNTER: value = counter[index];
      REG_CFG: value = shadow_cfg[index];
      REG_NU: value[7:0] = shadow_nu[index];
      REG_KMASK: value = shadow_kmask[index];
      REG_KVAL: value = shadow_kval[index];
      REG_STATUS: begin
        value[`BPB_GEN_W-1:0] = generation[index];
        value[8] = commit_err[index];
        value[9] = clear_pending[index];
      end
      REG_ACT_CFG: value = active_cfg[index];
      REG_ACT_NU: value[7:0] = active_nu[index];
      REG_ACT_KMASK: value = active_kmask[index];
      REG_ACT_KVAL: value = active_kval[index];
      default: value = '0;
    endcase
    return value;
  endfunction

  // Descriptor of a job that starts now, taken ahead of this cycle's command
  function logic [`BPB_JD_W-1:0] snapshot(int ctx, logic [`BPB_TAG_W-1:0] tag);
    logic [ `BPB_JD_W-1:0] jd;
    logic [`BPB_TAG_W-1:0] delta;
    logic [          31:0] kmask;
    logic [          31:0] kval;
    jd = '0;
    jd[`BPB_JD_CTX] = `BPB_CTX_W'(ctx);
    jd[`BPB_JD_TAG] = tag;
    jd[`BPB_JD_GEN] = generation[ctx];
    jd[`BPB_JD_CELL] = active_cfg[ctx][`BPB_CFG_CELL];
    jd[`BPB_JD_LMAX] = active_cfg[ctx][`BPB_CFG_LMAX];
    jd[`BPB_JD_NU_SET] = active_nu[ctx];
    jd[`BPB_JD_LSIZE] = active_cfg[ctx][`BPB_CFG_LSIZE];
    jd[`BPB_JD_DEPTH] = active_cfg[ctx][`BPB_CFG_DEPTH];
    jd[`BPB_JD_SEARCH] = active_cfg[ctx][`BPB_CFG_SEARCH];
    delta = ref_valid[ctx] ? tag - ref_tag[ctx] : '0;
    advance_known(active_kmask[ctx], active_kval[ctx], delta, kmask, kval);
    jd[`BPB_JD_KMASK] = kmask;
    jd[`BPB_JD_KVAL] = kval;
    jd[`BPB_JD_CLEAR] = clear_pending[ctx];
    return jd;
  endfunction

  function bit any_free();
    for (int s = 0; s < `BPB_NUM_SLOTS; s++) if (!owned[s]) return 1'b1;
    return 1'b0;
  endfunction

  bit          held_error;
  logic [31:0] held_data;

  function void step(input regs_in_t in, output regs_out_t out);
    reg_kind_e               kind;
    int                      index;
    bit                      access;
    bit                      writing;
    bit                      error;
    logic [            31:0] mask;
    logic [`BPB_NUM_CTX-1:0] busy;
    logic [`BPB_NUM_CTX-1:0] busy_now;
    int                      alloc;
    bit                      commit;
    bit                      flush;
    bit                      abort;
    bit                      applied;
    logic [  `BPB_IRQ_W-1:0] irq_set;
    logic [  `BPB_IRQ_W-1:0] irq_clear;

    out = '0;
    out.pready = in.rst_n;
    decode(in.paddr, kind, index);
    error = kind == REG_NONE || (in.pwrite && read_only(kind));
    if (!in.rst_n) begin
      reset();
      // Read data is taken in the setup phase, from the reset state in reset
      if (in.psel) begin
        held_error = error;
        held_data = (in.pwrite || error) ? '0 : read_value(kind, index);
      end
      return;
    end

    // Outputs of this cycle; read data and error come from the setup phase
    access = in.psel && in.penable;
    writing = access && in.pwrite;
    mask = byte_mask(in.pstrb);
    out.pslverr = access && held_error;
    if (access && !in.pwrite && !held_error) out.prdata = held_data;
    if (in.psel) begin
      held_error = error;
      held_data = (in.pwrite || error) ? '0 : read_value(kind, index);
    end

    busy = busy_contexts();
    alloc = 0;
    for (int s = `BPB_NUM_SLOTS - 1; s >= 0; s--) begin
      if (!owned[s]) begin
        out.slot_free = 1'b1;
        alloc = s;
      end
    end
    out.alloc_slot = `BPB_SLOT_W'(alloc);
    for (int s = 0; s < `BPB_NUM_SLOTS; s++) begin
      out.slot_owned[s] = owned[s];
      out.slot_desc_flat[s*`BPB_JD_W+:`BPB_JD_W] = owned[s] ? desc[s] : '0;
    end
    if (!out.slot_free) full_cycles++;
    out.ctx_busy = busy;
    out.irq = |(irq_status & irq_enable);

    commit = writing && kind == REG_CMD && in.pstrb[0] && in.pwdata[`BPB_CMD_COMMIT];
    flush = writing && kind == REG_CMD && in.pstrb[0] && in.pwdata[`BPB_CMD_FLUSH];
    abort = writing && kind == REG_CMD && in.pstrb[0] && in.pwdata[`BPB_CMD_ABORT];
    applied = commit && config_valid(shadow_cfg[index], shadow_nu[index]);
    out.abort_cmd = abort;
    out.abort_ctx = abort ? `BPB_CTX_W'(index) : '0;
    busy_now = busy;
    if (in.job_start) busy_now[in.job_ctx] = 1'b1;
    if ((applied || flush) && !busy_now[index]) out.store_clear[index] = 1'b1;
    if (abort) aborts++;

    // A first beat goes ahead of this cycle's command
    if (in.job_start) begin
      desc[alloc]  = snapshot(int'(in.job_ctx), in.job_tag);
      owned[alloc] = 1'b1;
      if (ref_valid[in.job_ctx] && in.job_tag != ref_tag[in.job_ctx] &&
          (active_kmask[in.job_ctx] & sfn_field_mask()) != 0) begin
        advanced_jobs++;
      end
      if (!ref_valid[in.job_ctx]) begin
        ref_valid[in.job_ctx] = 1'b1;
        ref_tag[in.job_ctx]   = in.job_tag;
      end
      if (clear_pending[in.job_ctx]) marked_jobs++;
      clear_pending[in.job_ctx] = 1'b0;
    end
    if (in.slot_release) owned[in.release_idx] = 1'b0;

    // Commands: the abort needs nothing here, then the commit, then the flush
    irq_set = '0;
    if (commit) begin
      if (applied) begin
        active_cfg[index]   = shadow_cfg[index];
        active_nu[index]    = shadow_nu[index];
        active_kmask[index] = shadow_kmask[index];
        active_kval[index]  = shadow_kval[index];
        generation[index]   = generation[index] + 1'b1;
        ref_valid[index]    = 1'b0;
        commits_applied++;
      end else begin
        commit_err[index] = 1'b1;
        irq_set[`BPB_IRQ_COMMIT_ERR] = 1'b1;
        commits_refused++;
      end
    end
    if (applied || flush) begin
      if (busy_now[index]) begin
        clear_pending[index] = 1'b1;
        clears_deferred++;
      end else begin
        if (clear_pending[index]) idle_pending_clears++;
        clears_at_once++;
      end
    end

    // Counters: the clear goes first, so that an increment in the same cycle is kept
    if (writing && kind == REG_CNT_CTRL && in.pstrb[0] && in.pwdata[0]) begin
      if (in.job_start || in.rec_fire) counter_clear_hits++;
      for (int k = 0; k < COUNTERS; k++) counter[k] = '0;
    end
    if (in.job_start) counter[0]++;
    if (in.rec_fire && in.rec_status >= `BPB_ST_DECODED && in.rec_status <= `BPB_ST_MALFORMED) begin
      counter[in.rec_status]++;
    end

    // Interrupts: a set wins over a clear in the same cycle
    if (in.rec_fire) irq_set[`BPB_IRQ_RECORD] = 1'b1;
    if (in.rec_fire && in.rec_status == `BPB_ST_MALFORMED) irq_set[`BPB_IRQ_MALFORMED] = 1'b1;
    if (in.rec_abort_done) irq_set[`BPB_IRQ_ABORT_DONE] = 1'b1;
    irq_clear = '0;
    if (writing && kind == REG_IRQ_STATUS) irq_clear = in.pwdata[`BPB_IRQ_W-1:0] & mask[`BPB_IRQ_W-1:0];
    if ((irq_clear & irq_set & irq_status) != 0) irq_set_over_clear++;
    irq_status = (irq_status & ~irq_clear) | irq_set;

    // Register writes
    if (writing && !error) begin
      case (kind)
        REG_IRQ_ENABLE:
        irq_enable = (irq_enable & ~mask[`BPB_IRQ_W-1:0]) | (in.pwdata[`BPB_IRQ_W-1:0] & mask[`BPB_IRQ_W-1:0]);
        REG_COMMIT_ERR:
        for (int c = 0; c < `BPB_NUM_CTX; c++) begin
          if (in.pwdata[c] && mask[c]) commit_err[c] = 1'b0;
        end
        REG_CFG: shadow_cfg[index] = ((shadow_cfg[index] & ~mask) | (in.pwdata & mask)) & CFG_FIELDS;
        REG_NU: shadow_nu[index] = (shadow_nu[index] & ~mask[7:0]) | (in.pwdata[7:0] & mask[7:0]);
        REG_KMASK: shadow_kmask[index] = (shadow_kmask[index] & ~mask) | (in.pwdata & mask);
        REG_KVAL: shadow_kval[index] = (shadow_kval[index] & ~mask) | (in.pwdata & mask);
        default: ;
      endcase
    end
  endfunction
endclass

// APB4 requester. Tasks start and return just after a falling edge.
class ApbMaster;
  virtual tb_regs_if bus;
  Prng               prng;
  int                transfers;

  function new(virtual tb_regs_if bus_handle, Prng numbers);
    bus       = bus_handle;
    prng      = numbers;
    transfers = 0;
  endfunction

  function void idle();
    bus.psel    = 1'b0;
    bus.penable = 1'b0;
    bus.pwrite  = prng.chance(50);
    bus.paddr   = `BPB_ADDR_W'(prng.word());
    bus.pwdata  = prng.word();
    bus.pstrb   = 4'(prng.word());
    bus.pprot   = 3'(prng.word());
  endfunction

  // Setup phase now, access phase from the next falling edge until pready
  task transfer(input bit write, input logic [`BPB_ADDR_W-1:0] addr, input logic [31:0] data,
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
    if (err !== 1'b0 && err !== 1'b1) Check::fail($sformatf("pslverr %b at %h", err, addr));
    transfers++;
    @(negedge bus.clk);
    idle();
  endtask

  task write(input logic [`BPB_ADDR_W-1:0] addr, input logic [31:0] data,
             input logic [3:0] strb = 4'hF, input bit expect_err = 1'b0);
    logic [31:0] rdata;
    logic        err;
    transfer(1'b1, addr, data, strb, rdata, err);
    if (err !== expect_err) begin
      Check::fail($sformatf("write %h = %h strobes %b: pslverr %b, expected %b", addr, data, strb,
                            err, expect_err));
    end
  endtask

  task read(input logic [`BPB_ADDR_W-1:0] addr, output logic [31:0] data,
            input bit expect_err = 1'b0);
    logic err;
    transfer(1'b0, addr, '0, 4'h0, data, err);
    if (err !== expect_err) begin
      Check::fail($sformatf("read %h: pslverr %b, expected %b", addr, err, expect_err));
    end
  endtask

  task read_expect(input logic [`BPB_ADDR_W-1:0] addr, input logic [31:0] expected,
                   input string name);
    logic [31:0] data;
    read(addr, data);
    if (data !== expected) begin
      Check::fail($sformatf("%s (%h) reads %h, expected %h", name, addr, data, expected));
    end
  endtask
endclass

module tb_regs;

  localparam int CYCLE_LIMIT = 400_000;
  localparam int RANDOM_TRANSFERS = 12_000;
  localparam logic [31:0] CFG_FIELDS = 32'h017F_33FF;
  localparam logic [31:0] RESET_CFG = 32'h0018_1000;

  // Clock, bus and DUT
  logic clk = 1'b0;
  always #5 clk = ~clk;

  tb_regs_if bus (.clk(clk));

  bpb_regs u_dut (
      .clk             (clk),
      .rst_n           (bus.rst_n),
      .psel            (bus.psel),
      .penable         (bus.penable),
      .pwrite          (bus.pwrite),
      .paddr           (bus.paddr),
      .pwdata          (bus.pwdata),
      .pstrb           (bus.pstrb),
      .pprot           (bus.pprot),
      .prdata          (bus.prdata),
      .pready          (bus.pready),
      .pslverr         (bus.pslverr),
      .irq             (bus.irq),
      .slot_free       (bus.slot_free),
      .alloc_slot      (bus.alloc_slot),
      .job_start       (bus.job_start),
      .job_start_ctx   (bus.job_start_ctx),
      .job_start_tag   (bus.job_start_tag),
      .slot_desc_flat  (bus.slot_desc_flat),
      .slot_owned      (bus.slot_owned),
      .slot_release    (bus.slot_release),
      .slot_release_idx(bus.slot_release_idx),
      .abort_cmd       (bus.abort_cmd),
      .abort_ctx       (bus.abort_ctx),
      .store_clear     (bus.store_clear),
      .rec_fire        (bus.rec_fire),
      .rec_status      (bus.rec_status),
      .rec_abort_done  (bus.rec_abort_done),
      .ctx_busy        (bus.ctx_busy)
  );

  Prng      prng;
  RegsModel model;
  ApbMaster apb;
  int       seed;
  int       cycle = 0;

  function automatic void fail(string message);
    Check::fail(message);
  endfunction

  // Addresses
  function automatic logic [`BPB_ADDR_W-1:0] ctx_addr(int ctx, logic [5:0] offset);
    return `BPB_ADDR_W'(`BPB_REG_CTX_BASE + ctx * `BPB_REG_CTX_STRIDE) + `BPB_ADDR_W'(offset);
  endfunction

  function automatic string describe_addr(logic [`BPB_ADDR_W-1:0] addr);
    reg_kind_e kind;
    int        index;
    RegsModel::decode(addr, kind, index);
    if (kind >= REG_CFG) return $sformatf("%h (ctx %0d %s)", addr, index, kind.name());
    return $sformatf("%h (%s)", addr, kind.name());
  endfunction

  // Job descriptor fields, for messages
  function automatic string describe_desc(logic [`BPB_JD_W-1:0] got, logic [`BPB_JD_W-1:0] want);
    string text;
    text = "";
    if (got[`BPB_JD_CTX] !== want[`BPB_JD_CTX])
      text = {text, $sformatf(" ctx %0d/%0d", got[`BPB_JD_CTX], want[`BPB_JD_CTX])};
    if (got[`BPB_JD_TAG] !== want[`BPB_JD_TAG])
      text = {text, $sformatf(" tag %0d/%0d", got[`BPB_JD_TAG], want[`BPB_JD_TAG])};
    if (got[`BPB_JD_GEN] !== want[`BPB_JD_GEN])
      text = {text, $sformatf(" gen %0d/%0d", got[`BPB_JD_GEN], want[`BPB_JD_GEN])};
    if (got[`BPB_JD_CELL] !== want[`BPB_JD_CELL])
      text = {text, $sformatf(" cell %0d/%0d", got[`BPB_JD_CELL], want[`BPB_JD_CELL])};
    if (got[`BPB_JD_LMAX] !== want[`BPB_JD_LMAX])
      text = {text, $sformatf(" lmax %0d/%0d", got[`BPB_JD_LMAX], want[`BPB_JD_LMAX])};
    if (got[`BPB_JD_NU_SET] !== want[`BPB_JD_NU_SET])
      text = {text, $sformatf(" nu %h/%h", got[`BPB_JD_NU_SET], want[`BPB_JD_NU_SET])};
    if (got[`BPB_JD_LSIZE] !== want[`BPB_JD_LSIZE])
      text = {text, $sformatf(" lsize %0d/%0d", got[`BPB_JD_LSIZE], want[`BPB_JD_LSIZE])};
    if (got[`BPB_JD_DEPTH] !== want[`BPB_JD_DEPTH])
      text = {text, $sformatf(" depth %0d/%0d", got[`BPB_JD_DEPTH], want[`BPB_JD_DEPTH])};
    if (got[`BPB_JD_SEARCH] !== want[`BPB_JD_SEARCH])
      text = {text, $sformatf(" search %b/%b", got[`BPB_JD_SEARCH], want[`BPB_JD_SEARCH])};
    if (got[`BPB_JD_KMASK] !== want[`BPB_JD_KMASK])
      text = {text, $sformatf(" kmask %h/%h", got[`BPB_JD_KMASK], want[`BPB_JD_KMASK])};
    if (got[`BPB_JD_KVAL] !== want[`BPB_JD_KVAL])
      text = {text, $sformatf(" kval %h/%h", got[`BPB_JD_KVAL], want[`BPB_JD_KVAL])};
    if (got[`BPB_JD_CLEAR] !== want[`BPB_JD_CLEAR])
      text = {text, $sformatf(" clear %b/%b", got[`BPB_JD_CLEAR], want[`BPB_JD_CLEAR])};
    return {text, " (seen/expected)"};
  endfunction

  // Monitor: every output against the model, every cycle
  int clear_pulses[`BPB_NUM_CTX];
  int abort_pulses[`BPB_NUM_CTX];
  int first_cycles_after_reset = 0;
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
    in.job_start = bus.job_start;
    in.job_ctx = bus.job_start_ctx;
    in.job_tag = bus.job_start_tag;
    in.slot_release = bus.slot_release;
    in.release_idx = bus.slot_release_idx;
    in.rec_fire = bus.rec_fire;
    in.rec_status = bus.rec_status;
    in.rec_abort_done = bus.rec_abort_done;
    return in;
  endfunction

  function automatic void compare(regs_in_t in, regs_out_t want);
    string access;
    if (in.pwrite) begin
      access = $sformatf("write %s = %h strobes %b", describe_addr(in.paddr), in.pwdata, in.pstrb);
    end else begin
      access = $sformatf("read %s", describe_addr(in.paddr));
    end
    if (bus.pready !== want.pready) fail($sformatf("pready %b with rst_n %b", bus.pready, in.rst_n));
    if (!in.rst_n) begin
      if (bus.irq !== 1'b0) fail($sformatf("irq %b in reset", bus.irq));
      if (bus.abort_cmd !== 1'b0) fail("abort_cmd in reset");
      if (bus.store_clear !== '0) fail($sformatf("store_clear %b in reset", bus.store_clear));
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
      fail($sformatf("pslverr outside an access phase (psel %b penable %b)", in.psel, in.penable));
    end
    if (bus.irq !== want.irq) fail($sformatf("irq %b, expected %b", bus.irq, want.irq));

    // Slots
    if (bus.slot_owned !== want.slot_owned) begin
      fail($sformatf("slot_owned %b, expected %b", bus.slot_owned, want.slot_owned));
    end
    if (bus.ctx_busy !== want.ctx_busy) begin
      fail($sformatf("ctx_busy %b, expected %b", bus.ctx_busy, want.ctx_busy));
    end
    if (bus.slot_free !== want.slot_free) begin
      fail($sformatf("slot_free %b, expected %b (owned %b)", bus.slot_free, want.slot_free,
                     want.slot_owned));
    end
    if (want.slot_free && bus.alloc_slot !== want.alloc_slot) begin
      fail($sformatf("alloc_slot %0d, expected %0d (owned %b)", bus.alloc_slot, want.alloc_slot,
                     want.slot_owned));
    end
    for (int s = 0; s < `BPB_NUM_SLOTS; s++) begin
      logic [`BPB_JD_W-1:0] got;
      logic [`BPB_JD_W-1:0] expected;
      got = bus.slot_desc_flat[s*`BPB_JD_W+:`BPB_JD_W];
      expected = want.slot_desc_flat[s*`BPB_JD_W+:`BPB_JD_W];
      if (want.slot_owned[s] && got !== expected) begin
        fail($sformatf("slot %0d descriptor:%s", s, describe_desc(got, expected)));
      end
    end

    // Commands
    if (bus.abort_cmd !== want.abort_cmd) begin
      fail($sformatf("abort_cmd %b, expected %b (psel %b penable %b, %s)", bus.abort_cmd,
                     want.abort_cmd, in.psel, in.penable, access));
    end
    if (want.abort_cmd && bus.abort_ctx !== want.abort_ctx) begin
      fail($sformatf("abort_ctx %0d, expected %0d", bus.abort_ctx, want.abort_ctx));
    end
    if (bus.store_clear !== want.store_clear) begin
      fail($sformatf("store_clear %b, expected %b (psel %b penable %b, %s; job_start %b ctx %0d; ctx_busy %b)",
                     bus.store_clear, want.store_clear, in.psel, in.penable, access, in.job_start,
                     in.job_ctx, want.ctx_busy));
    end
  endfunction

  always @(posedge clk) begin
    regs_in_t  in;
    regs_out_t want;
    in = sample_inputs();
    model.step(in, want);
    compare(in, want);
    for (int c = 0; c < `BPB_NUM_CTX; c++) begin
      if (bus.store_clear[c] === 1'b1) clear_pulses[c]++;
      if (bus.abort_cmd === 1'b1 && bus.abort_ctx == c) abort_pulses[c]++;
    end
    if (in.rst_n && in_reset_before && in.psel && in.penable) first_cycles_after_reset++;
    in_reset_before = !in.rst_n;
    cycle++;
    Check::cycle = cycle;
    if (cycle > CYCLE_LIMIT) fail($sformatf("watchdog: %0d cycles", CYCLE_LIMIT));
  end

  // Job and record events
  int last_job_slot;

  task automatic clear_events();
    bus.job_start = 1'b0;
    bus.job_start_ctx = `BPB_CTX_W'(prng.word());
    bus.job_start_tag = `BPB_TAG_W'(prng.word());
    bus.slot_release = 1'b0;
    bus.slot_release_idx = `BPB_SLOT_W'(prng.word());
    bus.rec_fire = 1'b0;
    bus.rec_status = `BPB_STATUS_W'(prng.word());
    bus.rec_abort_done = 1'b0;
  endtask

  task automatic start_job(int ctx, int tag);
    if (!model.any_free()) fail("stimulus: job start with every slot owned");
    last_job_slot = int'(bus.alloc_slot);
    bus.job_start = 1'b1;
    bus.job_start_ctx = `BPB_CTX_W'(ctx);
    bus.job_start_tag = `BPB_TAG_W'(tag);
    @(negedge clk);
    bus.job_start = 1'b0;
    bus.job_start_ctx = `BPB_CTX_W'(prng.word());
    bus.job_start_tag = `BPB_TAG_W'(prng.word());
  endtask

  task automatic release_slot(int slot);
    if (!model.owned[slot]) fail($sformatf("stimulus: release of free slot %0d", slot));
    bus.slot_release = 1'b1;
    bus.slot_release_idx = `BPB_SLOT_W'(slot);
    @(negedge clk);
    bus.slot_release = 1'b0;
    bus.slot_release_idx = `BPB_SLOT_W'(prng.word());
  endtask

  task automatic fire_record(int status, bit abort_done = 1'b0);
    bus.rec_fire = 1'b1;
    bus.rec_status = `BPB_STATUS_W'(status);
    bus.rec_abort_done = abort_done;
    @(negedge clk);
    bus.rec_fire = 1'b0;
    bus.rec_status = `BPB_STATUS_W'(prng.word());
    bus.rec_abort_done = 1'b0;
  endtask

  task automatic release_all();
    for (int s = 0; s < `BPB_NUM_SLOTS; s++) begin
      if (model.owned[s]) release_slot(s);
    end
    @(negedge clk);
  endtask

  // A write whose access phase meets a first beat
  task automatic write_with_job(logic [`BPB_ADDR_W-1:0] addr, logic [31:0] data, int ctx, int tag);
    fork
      apb.write(addr, data);
      begin
        @(negedge clk);
        start_job(ctx, tag);
      end
    join
  endtask

  function automatic logic [`BPB_JD_W-1:0] slot_desc(int slot);
    return bus.slot_desc_flat[slot*`BPB_JD_W+:`BPB_JD_W];
  endfunction

  task automatic expect_desc(int slot, string name, logic [`BPB_JD_W-1:0] expected);
    if (slot_desc(slot) !== expected) begin
      fail($sformatf("%s, slot %0d:%s", name, slot, describe_desc(slot_desc(slot), expected)));
    end
  endtask

  function automatic logic [`BPB_JD_W-1:0] make_desc(int ctx, int tag, int generation,
                                                      logic [31:0] cfg, logic [7:0] nu,
                                                      logic [31:0] kmask, logic [31:0] kval,
                                                      bit clear);
    logic [`BPB_JD_W-1:0] jd;
    jd = '0;
    jd[`BPB_JD_CTX] = `BPB_CTX_W'(ctx);
    jd[`BPB_JD_TAG] = `BPB_TAG_W'(tag);
    jd[`BPB_JD_GEN] = `BPB_GEN_W'(generation);
    jd[`BPB_JD_CELL] = cfg[9:0];
    jd[`BPB_JD_LMAX] = cfg[13:12];
    jd[`BPB_JD_NU_SET] = nu;
    jd[`BPB_JD_LSIZE] = cfg[19:16];
    jd[`BPB_JD_DEPTH] = cfg[22:20];
    jd[`BPB_JD_SEARCH] = cfg[24];
    jd[`BPB_JD_KMASK] = kmask;
    jd[`BPB_JD_KVAL] = kval & kmask;
    jd[`BPB_JD_CLEAR] = clear;
    return jd;
  endfunction

  // Reset
  task automatic apply_reset(int cycles = 3);
    bus.rst_n = 1'b0;
    clear_events();
    repeat (cycles) @(negedge clk);
    bus.rst_n = 1'b1;
  endtask

  task automatic begin_test(string name);
    Check::test = name;
    $display("tb_regs: %s", name);
    apply_reset();
  endtask

  task automatic configure(int ctx, logic [31:0] cfg, logic [7:0] nu, logic [31:0] kmask,
                           logic [31:0] kval);
    apb.write(ctx_addr(ctx, `BPB_CTX_CFG), cfg);
    apb.write(ctx_addr(ctx, `BPB_CTX_NU), {24'b0, nu});
    apb.write(ctx_addr(ctx, `BPB_CTX_KMASK), kmask);
    apb.write(ctx_addr(ctx, `BPB_CTX_KVAL), kval);
  endtask

  task automatic command(int ctx, logic [2:0] bits);
    apb.write(ctx_addr(ctx, `BPB_CTX_CMD), {29'b0, bits});
  endtask

  task automatic read_status(int ctx, output logic [31:0] status);
    apb.read(ctx_addr(ctx, `BPB_CTX_STATUS), status);
  endtask

  // Every mapped register, read through the monitor
  task automatic read_all();
    logic [31:0] data;
    for (int addr = 0; addr < 'h38; addr += 4) begin
      if (addr != 'h1C) apb.read(`BPB_ADDR_W'(addr), data);
    end
    for (int c = 0; c < `BPB_NUM_CTX; c++) begin
      for (int offset = 0; offset <= 'h24; offset += 4) apb.read(ctx_addr(c, 6'(offset)), data);
    end
  endtask

  // Reset values and access kinds
  task automatic test_reset_values();
    begin_test("reset_values");
    apb.read_expect(`BPB_REG_ID, 32'h4250_4348, "ID");
    apb.read_expect(`BPB_REG_VERSION, 32'h0001_0000, "VERSION");
    apb.read_expect(`BPB_REG_IRQ_STATUS, 32'h0, "IRQ_STATUS");
    apb.read_expect(`BPB_REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE");
    apb.read_expect(`BPB_REG_COMMIT_ERR, 32'h0, "COMMIT_ERR");
    apb.read_expect(`BPB_REG_CNT_CTRL, 32'h0, "CNT_CTRL");
    apb.read_expect(`BPB_REG_BUSY, 32'h0, "BUSY");
    for (int k = 0; k < 6; k++) begin
      apb.read_expect(`BPB_ADDR_W'(`BPB_REG_CNT_ACCEPT + 4 * k), 32'h0, "counter");
    end
    for (int c = 0; c < `BPB_NUM_CTX; c++) begin
      apb.read_expect(ctx_addr(c, `BPB_CTX_CFG), RESET_CFG, "CFG");
      apb.read_expect(ctx_addr(c, `BPB_CTX_NU), 32'h1, "NU");
      apb.read_expect(ctx_addr(c, `BPB_CTX_KMASK), 32'h0, "KMASK");
      apb.read_expect(ctx_addr(c, `BPB_CTX_KVAL), 32'h0, "KVAL");
      apb.read_expect(ctx_addr(c, `BPB_CTX_CMD), 32'h0, "CMD");
      apb.read_expect(ctx_addr(c, `BPB_CTX_STATUS), 32'h0, "STATUS");
      apb.read_expect(ctx_addr(c, `BPB_CTX_ACT_CFG), RESET_CFG, "ACT_CFG");
      apb.read_expect(ctx_addr(c, `BPB_CTX_ACT_NU), 32'h1, "ACT_NU");
      apb.read_expect(ctx_addr(c, `BPB_CTX_ACT_KMASK), 32'h0, "ACT_KMASK");
      apb.read_expect(ctx_addr(c, `BPB_CTX_ACT_KVAL), 32'h0, "ACT_KVAL");
    end

    // A job ahead of any configuration takes the reset configuration
    start_job(4, 300);
    @(negedge clk);
    expect_desc(last_job_slot, "job on reset configuration",
                make_desc(4, 300, 0, RESET_CFG, 8'h01, '0, '0, 1'b0));
  endtask

  localparam int KIND_RO = 0;
  localparam int KIND_RW = 1;
  localparam int KIND_W1C = 2;
  localparam int KIND_WO = 3;

  // Access kinds of the register table, in offset order
  localparam int GLOBAL_OFFSETS[13] = '{
      'h000, 'h004, 'h008, 'h00C, 'h010, 'h014, 'h018, 'h020, 'h024, 'h028, 'h02C, 'h030, 'h034
  };
  localparam int GLOBAL_KINDS[13] = '{
      KIND_RO, KIND_RO, KIND_W1C, KIND_RW, KIND_W1C, KIND_WO, KIND_RO, KIND_RO, KIND_RO, KIND_RO,
      KIND_RO, KIND_RO, KIND_RO
  };
  localparam int CONTEXT_KINDS[10] = '{
      KIND_RW, KIND_RW, KIND_RW, KIND_RW, KIND_WO, KIND_RO, KIND_RO, KIND_RO, KIND_RO, KIND_RO
  };
  localparam logic [31:0] CONTEXT_FIELDS[10] = '{
      CFG_FIELDS, 32'hFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 0, 0, 0, 0, 0, 0
  };
  localparam int UNMAPPED[20] = '{
      'h01C, 'h038, 'h03C, 'h040, 'h080, 'h0FC, 'h128, 'h12C, 'h138, 'h13C, 'h168, 'h2E8, 'h2FC,
      'h300, 'h304, 'h3FC, 'h400, 'h7FC, 'h800, 'hFFC
  };

  task automatic check_access(logic [`BPB_ADDR_W-1:0] addr, int kind, logic [31:0] fields);
    logic [31:0] data;
    logic [31:0] old_value;
    logic [31:0] after;
    apb.read(addr, old_value);
    data = prng.word();
    if (addr == `BPB_REG_CNT_CTRL) data[0] = 1'b0;
    if (kind == KIND_WO && addr != `BPB_REG_CNT_CTRL) data[2:0] = 3'(prng.range(0, 3));
    apb.write(addr, data, 4'hF, kind == KIND_RO);
    apb.read(addr, after);
    case (kind)
      KIND_RO:
      if (after !== old_value) begin
        fail($sformatf("write to read-only %h changed it from %h to %h", addr, old_value, after));
      end
      KIND_RW:
      if (after !== (data & fields)) fail($sformatf("%h reads %h after writing %h", addr, after, data));
      KIND_W1C:
      if ((after & data) !== '0) begin
        fail($sformatf("%h reads %h after writing ones %h", addr, after, data));
      end
      default: if (after !== '0) fail($sformatf("write-only %h reads %h", addr, after));
    endcase
  endtask

  task automatic test_access_kinds();
    logic [31:0] data;
    logic [`BPB_ADDR_W-1:0] addr;
    reg_kind_e kind;
    int index;
    int unmapped[$];

    begin_test("access_kinds");

    // Some state first, so that read-only registers are not all zero
    start_job(1, 10);
    fire_record(`BPB_ST_DECODED);
    configure(1, RegsModel::pack_cfg(77, 2, 4, 1, 1), 8'h20, 32'h0F00_007E, 32'h0200_0030);
    command(1, 3'b001);

    for (int pass = 0; pass < 2; pass++) begin
      for (int g = 0; g < 13; g++) begin
        check_access(`BPB_ADDR_W'(GLOBAL_OFFSETS[g]), GLOBAL_KINDS[g], 32'hF);
      end
      for (int c = 0; c < `BPB_NUM_CTX; c++) begin
        for (int r = 0; r < 10; r++) begin
          check_access(ctx_addr(c, 6'(4 * r)), CONTEXT_KINDS[r], CONTEXT_FIELDS[r]);
        end
      end
    end

    // Unmapped addresses
    foreach (UNMAPPED[u]) unmapped.push_back(UNMAPPED[u]);
    repeat (30) begin
      int candidate;
      candidate = prng.range(0, 'hFFF);
      RegsModel::decode(`BPB_ADDR_W'(candidate), kind, index);
      if (kind == REG_NONE) unmapped.push_back(candidate);
    end
    foreach (unmapped[u]) begin
      addr = `BPB_ADDR_W'(unmapped[u]) | `BPB_ADDR_W'(prng.range(0, 3));
      apb.read(addr, data, 1'b1);
      if (data !== '0) fail($sformatf("unmapped %h reads %h", addr, data));
      apb.write(addr, 32'hFFFF_FFFF, 4'hF, 1'b1);
      apb.write(addr, prng.word(), 4'(prng.word()), 1'b1);
    end
    read_all();

    // Address bits 1:0 select nothing
    for (int low = 0; low < 4; low++) begin
      apb.read_expect(`BPB_ADDR_W'(low), 32'h4250_4348, "ID at an unaligned address");
      apb.write(ctx_addr(6, `BPB_CTX_KMASK) | `BPB_ADDR_W'(low), 32'h1111_1111 * (low + 1));
      apb.read_expect(ctx_addr(6, `BPB_CTX_KMASK) | `BPB_ADDR_W'(3 - low), 32'h1111_1111 * (low + 1),
                      "KMASK written at an unaligned address");
    end
  endtask

  // Byte strobes
  task automatic test_strobes();
    logic [`BPB_ADDR_W-1:0] addr;
    logic [31:0] fields;
    logic [31:0] old_value;
    logic [31:0] data;
    logic [31:0] expected;
    logic [31:0] mask;
    logic [31:0] status;
    int pulses;

    begin_test("strobes");
    for (int r = 0; r < 5; r++) begin
      case (r)
        0: begin addr = ctx_addr(2, `BPB_CTX_CFG); fields = CFG_FIELDS; end
        1: begin addr = ctx_addr(3, `BPB_CTX_NU); fields = 32'hFF; end
        2: begin addr = ctx_addr(4, `BPB_CTX_KMASK); fields = 32'hFFFF_FFFF; end
        3: begin addr = ctx_addr(7, `BPB_CTX_KVAL); fields = 32'hFFFF_FFFF; end
        default: begin addr = `BPB_REG_IRQ_ENABLE; fields = 32'hF; end
      endcase
      for (int strb = 0; strb < 16; strb++) begin
        apb.read(addr, old_value);
        data = prng.word();
        apb.write(addr, data, 4'(strb));
        mask = RegsModel::byte_mask(4'(strb));
        expected = ((old_value & ~mask) | (data & mask)) & fields;
        apb.read_expect(addr, expected, $sformatf("after a write with strobes %b", 4'(strb)));
      end
    end

    // Strobes on the one-byte commands and clears
    apb.write(ctx_addr(5, `BPB_CTX_CFG), 32'hFFFF_FFFF);
    apb.write(ctx_addr(5, `BPB_CTX_CMD), 32'h0000_0001, 4'b1110);
    read_status(5, status);
    if (status !== 32'h0) fail($sformatf("commit with strobe 0 low acted, STATUS %h", status));
    apb.write(ctx_addr(5, `BPB_CTX_CMD), 32'h0000_0001, 4'b0001);
    read_status(5, status);
    if (status !== 32'h100) fail($sformatf("refused commit left STATUS %h", status));
    apb.write(`BPB_REG_COMMIT_ERR, 32'hFFFF_FFFF, 4'b1110);
    apb.read_expect(`BPB_REG_COMMIT_ERR, 32'h20, "COMMIT_ERR after a clear with strobe 0 low");
    apb.write(`BPB_REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'b1110);
    apb.read_expect(`BPB_REG_IRQ_STATUS, 32'h2, "IRQ_STATUS after a clear with strobe 0 low");
    apb.write(`BPB_REG_COMMIT_ERR, 32'h0000_0020, 4'b0001);
    apb.write(`BPB_REG_IRQ_STATUS, 32'h0000_0002, 4'b0001);
    apb.read_expect(`BPB_REG_COMMIT_ERR, 32'h0, "COMMIT_ERR after a clear");
    apb.read_expect(`BPB_REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after a clear");
    start_job(0, 1);
    apb.write(`BPB_REG_CNT_CTRL, 32'h0000_0001, 4'b1110);
    apb.read_expect(`BPB_REG_CNT_ACCEPT, 32'h1, "CNT_ACCEPTED after a clear with strobe 0 low");
    apb.write(`BPB_REG_CNT_CTRL, 32'hFFFF_FFFE, 4'hF);
    apb.read_expect(`BPB_REG_CNT_ACCEPT, 32'h1, "CNT_ACCEPTED after CNT_CTRL with bit 0 low");
    apb.write(`BPB_REG_CNT_CTRL, 32'h0000_0001, 4'b0001);
    apb.read_expect(`BPB_REG_CNT_ACCEPT, 32'h0, "CNT_ACCEPTED after a clear");
    pulses = abort_pulses[0];
    apb.write(ctx_addr(0, `BPB_CTX_CMD), 32'h0000_0004, 4'b1110);
    if (abort_pulses[0] != pulses) fail("abort with strobe 0 low pulsed abort_cmd");
  endtask

  // Commit rules: cell_id, lmax, list_size, depth, nu set, and whether the commit is applied
  localparam int RULES = 25;
  localparam int RULE_TABLE[RULES][6] = '{
      '{1007, 1, 8, 1, 'h01, 1}, '{1008, 1, 8, 1, 'h01, 0}, '{1023, 1, 8, 1, 'h01, 0},
      '{0, 0, 8, 1, 'h01, 1}, '{0, 2, 8, 1, 'h01, 1}, '{0, 3, 8, 1, 'h01, 0},
      '{5, 1, 0, 1, 'h01, 0}, '{5, 1, 1, 1, 'h01, 1}, '{5, 1, 9, 1, 'h01, 0},
      '{5, 1, 15, 1, 'h01, 0}, '{5, 1, 4, 0, 'h01, 0}, '{5, 1, 4, 4, 'h01, 1},
      '{5, 1, 4, 5, 'h01, 0}, '{5, 1, 4, 7, 'h01, 0}, '{5, 1, 4, 1, 'h00, 0},
      '{5, 0, 4, 1, 'h0F, 1}, '{5, 0, 4, 1, 'h10, 0}, '{5, 0, 4, 1, 'h81, 0},
      '{5, 1, 4, 1, 'hF0, 1}, '{5, 2, 4, 1, 'hFF, 1}, '{5, 1, 4, 2, 'h03, 0},
      '{5, 2, 4, 3, 'h80, 1}, '{5, 1, 4, 4, 'h11, 0}, '{5, 0, 4, 2, 'h08, 1},
      '{1008, 3, 0, 0, 'h00, 0}
  };

  // Commit refusal rules, one row at a time
  task automatic test_commit_rules();
    logic [31:0] cfg;
    logic [ 7:0] nu;
    logic [31:0] status;
    logic [31:0] active;
    bit valid;
    int ctx;
    int generation;

    begin_test("commit_rules");
    for (int r = 0; r < RULES; r++) begin
      ctx = r % `BPB_NUM_CTX;
      cfg = RegsModel::pack_cfg(RULE_TABLE[r][0], RULE_TABLE[r][1], RULE_TABLE[r][2],
                                RULE_TABLE[r][3], r % 2);
      nu = 8'(RULE_TABLE[r][4]);
      valid = RULE_TABLE[r][5] != 0;
      apb.write(ctx_addr(ctx, `BPB_CTX_CFG), cfg | (32'hFE80_CC00 & prng.word()));
      apb.write(ctx_addr(ctx, `BPB_CTX_NU), {24'(prng.word()), nu});
      read_status(ctx, status);
      generation = int'(status[3:0]);
      apb.read(ctx_addr(ctx, `BPB_CTX_ACT_CFG), active);
      command(ctx, 3'b001);
      read_status(ctx, status);
      if (valid) begin
        if (status !== 32'((generation + 1) % 16)) begin
          fail($sformatf("rule %0d: valid commit left STATUS %h, generation was %0d", r, status,
                         generation));
        end
        apb.read_expect(ctx_addr(ctx, `BPB_CTX_ACT_CFG), cfg, $sformatf("rule %0d ACT_CFG", r));
        apb.read_expect(ctx_addr(ctx, `BPB_CTX_ACT_NU), {24'b0, nu},
                        $sformatf("rule %0d ACT_NU", r));
        apb.read_expect(`BPB_REG_COMMIT_ERR, 32'h0, $sformatf("rule %0d COMMIT_ERR", r));
        apb.read_expect(`BPB_REG_IRQ_STATUS, 32'h0, $sformatf("rule %0d IRQ_STATUS", r));
      end else begin
        if (status !== (32'h100 | 32'(generation))) begin
          fail($sformatf("rule %0d: refused commit left STATUS %h, generation was %0d", r, status,
                         generation));
        end
        apb.read_expect(ctx_addr(ctx, `BPB_CTX_ACT_CFG), active, $sformatf("rule %0d ACT_CFG", r));
        apb.read_expect(`BPB_REG_COMMIT_ERR, 32'(1 << ctx), $sformatf("rule %0d COMMIT_ERR", r));
        apb.read_expect(`BPB_REG_IRQ_STATUS, 32'h2, $sformatf("rule %0d IRQ_STATUS", r));
        apb.write(`BPB_REG_COMMIT_ERR, 32'(1 << ctx));
        apb.write(`BPB_REG_IRQ_STATUS, 32'h2);
        read_status(ctx, status);
        if (status[8] !== 1'b0) fail($sformatf("rule %0d: STATUS bit 8 stays after the clear", r));
      end
    end

    // The error bit is sticky over a later good commit
    configure(3, RegsModel::pack_cfg(1, 1, 8, 1, 0), 8'h00, '0, '0);
    command(3, 3'b001);
    apb.write(ctx_addr(3, `BPB_CTX_NU), 32'h1);
    command(3, 3'b001);
    read_status(3, status);
    if (status[8] !== 1'b1) fail($sformatf("good commit cleared the refusal, STATUS %h", status));
  endtask

  // Generation increment and wrap
  task automatic test_generation();
    logic [31:0] status;
    logic [31:0] cfg;
    begin_test("generation");
    for (int k = 1; k <= 18; k++) begin
      cfg = RegsModel::pack_cfg(k * 50, k % 3, 1 + k % 8, 1, k % 2);
      apb.write(ctx_addr(6, `BPB_CTX_CFG), cfg);
      command(6, 3'b001);
      read_status(6, status);
      if (status !== 32'(k % 16)) fail($sformatf("after %0d commits STATUS %h", k, status));
      start_job(6, k);
      @(negedge clk);
      expect_desc(last_job_slot, $sformatf("job after %0d commits", k),
                  make_desc(6, k, k % 16, cfg, 8'h01, '0, '0, 1'b0));
      release_slot(last_job_slot);
    end
    read_status(5, status);
    if (status !== 32'h0) fail($sformatf("commits of context 6 changed STATUS of 5 to %h", status));
  endtask

  // Shadow writes stay out of the active copy and of jobs until a commit
  task automatic test_shadow();
    logic [31:0] cfg_a;
    logic [31:0] cfg_b;
    begin_test("shadow");
    cfg_a = RegsModel::pack_cfg(321, 0, 3, 2, 1);
    cfg_b = RegsModel::pack_cfg(999, 2, 7, 1, 0);
    configure(1, cfg_a, 8'h04, 32'h0020_0001, 32'hFFFF_FFFF);
    command(1, 3'b001);
    configure(1, cfg_b, 8'h0B, 32'h8000_0000, 32'h8000_0000);
    apb.read_expect(ctx_addr(1, `BPB_CTX_ACT_CFG), cfg_a, "ACT_CFG after shadow writes");
    apb.read_expect(ctx_addr(1, `BPB_CTX_ACT_NU), 32'h04, "ACT_NU after shadow writes");
    apb.read_expect(ctx_addr(1, `BPB_CTX_ACT_KMASK), 32'h0020_0001, "ACT_KMASK after shadow writes");
    apb.read_expect(ctx_addr(1, `BPB_CTX_ACT_KVAL), 32'hFFFF_FFFF, "ACT_KVAL after shadow writes");
    apb.read_expect(ctx_addr(1, `BPB_CTX_CFG), cfg_b, "CFG after shadow writes");
    start_job(1, 40);
    @(negedge clk);
    expect_desc(last_job_slot, "job before the commit",
                make_desc(1, 40, 1, cfg_a, 8'h04, 32'h0020_0001, 32'hFFFF_FFFF, 1'b0));

    // Shadow write in the cycle of a first beat
    write_with_job(ctx_addr(1, `BPB_CTX_KMASK), 32'h0000_0100, 1, 41);
    @(negedge clk);
    expect_desc(last_job_slot, "job meeting a shadow write",
                make_desc(1, 41, 1, cfg_a, 8'h04, 32'h0020_0001, 32'hFFFF_FFFF, 1'b0));
    release_all();
    command(1, 3'b001);
    apb.read_expect(ctx_addr(1, `BPB_CTX_ACT_CFG), cfg_b, "ACT_CFG after the commit");
    apb.read_expect(ctx_addr(1, `BPB_CTX_ACT_KMASK), 32'h0000_0100, "ACT_KMASK after the commit");
    start_job(1, 42);
    @(negedge clk);
    expect_desc(last_job_slot, "job after the commit",
                make_desc(1, 42, 2, cfg_b, 8'h0B, 32'h0000_0100, 32'h8000_0000, 1'b0));
  endtask

  // Snapshot when a commit meets the first beat
  task automatic test_snapshot_same_cycle();
    logic [31:0] cfg_a;
    logic [31:0] cfg_b;
    int first;
    begin_test("snapshot_same_cycle");
    cfg_a = RegsModel::pack_cfg(17, 1, 2, 3, 0);
    cfg_b = RegsModel::pack_cfg(18, 2, 5, 1, 1);
    configure(2, cfg_a, 8'h40, 32'h00E0_0000, 32'h00A0_0000);
    command(2, 3'b001);
    configure(2, cfg_b, 8'h81, 32'h0000_0001, 32'h0000_0001);
    write_with_job(ctx_addr(2, `BPB_CTX_CMD), 32'h1, 2, 500);
    first = last_job_slot;
    @(negedge clk);
    expect_desc(first, "job meeting a commit",
                make_desc(2, 500, 1, cfg_a, 8'h40, 32'h00E0_0000, 32'h00A0_0000, 1'b0));
    start_job(2, 501);
    @(negedge clk);
    expect_desc(last_job_slot, "job after a commit met a first beat",
                make_desc(2, 501, 2, cfg_b, 8'h81, 32'h0000_0001, 32'h0000_0001, 1'b1));
    expect_desc(first, "earlier job after later traffic",
                make_desc(2, 500, 1, cfg_a, 8'h40, 32'h00E0_0000, 32'h00A0_0000, 1'b0));

    // Another context's first beat in the cycle of a commit
    configure(3, cfg_a, 8'h02, '0, '0);
    write_with_job(ctx_addr(3, `BPB_CTX_CMD), 32'h1, 5, 9);
    @(negedge clk);
    expect_desc(last_job_slot, "other context meeting a commit",
                make_desc(5, 9, 0, RESET_CFG, 8'h01, '0, '0, 1'b0));
  endtask

  // Known SFN bits advanced by the tag difference
  task automatic test_known_sfn();
    logic [31:0] mask_all;
    logic [31:0] mask_hole;
    begin_test("known_sfn");
    mask_all = 32'h0F00_007E;
    if (RegsModel::sfn_field_mask() !== mask_all) fail("SFN field positions");
    if (RegsModel::encode_sfn(100) !== 32'h0200_0030) fail("SFN 100 encoding");

    // SFN 100, every bit known
    configure(3, RESET_CFG, 8'h01, mask_all, 32'h0200_0030);
    command(3, 3'b001);
    start_job(3, 50);
    @(negedge clk);
    expect_desc(last_job_slot, "first job after the commit (delta 0)",
                make_desc(3, 50, 1, RESET_CFG, 8'h01, mask_all, 32'h0200_0030, 1'b0));
    start_job(3, 51);
    @(negedge clk);
    expect_desc(last_job_slot, "delta 1 gives SFN 102",
                make_desc(3, 51, 1, RESET_CFG, 8'h01, mask_all, 32'h0600_0030, 1'b0));
    start_job(3, 50);
    @(negedge clk);
    expect_desc(last_job_slot, "delta 0 again",
                make_desc(3, 50, 1, RESET_CFG, 8'h01, mask_all, 32'h0200_0030, 1'b0));
    release_all();

    // SFN 101 with bit 1 unknown, two other known bits and values outside the mask
    mask_hole = 32'h0B20_007F;
    configure(3, RESET_CFG, 8'h01, mask_hole, 32'h8E20_0030);
    command(3, 3'b001);
    start_job(3, 7);
    @(negedge clk);
    expect_desc(last_job_slot, "bit 1 unknown, delta 0",
                make_desc(3, 7, 2, RESET_CFG, 8'h01, mask_hole, 32'h0A20_0030, 1'b0));
    start_job(3, 8);
    @(negedge clk);
    expect_desc(last_job_slot, "bit 1 unknown, delta 1 keeps only bit 0",
                make_desc(3, 8, 2, RESET_CFG, 8'h01, 32'h0820_0001, 32'h0820_0000, 1'b0));
    release_all();

    // Tag wrap: t0 511, t 0, SFN 1023 becomes 1
    configure(3, RESET_CFG, 8'h01, mask_all, 32'h0F00_007E);
    command(3, 3'b001);
    start_job(3, 511);
    start_job(3, 0);
    @(negedge clk);
    expect_desc(last_job_slot, "tag wrap, SFN 1023 plus 2",
                make_desc(3, 0, 3, RESET_CFG, 8'h01, mask_all, 32'h0800_0000, 1'b0));
    release_all();

    // A commit meeting the first beat: that job is measured from the old reference
    configure(3, RESET_CFG, 8'h01, mask_all, 32'h0200_0030);
    write_with_job(ctx_addr(3, `BPB_CTX_CMD), 32'h1, 3, 2);
    @(negedge clk);
    expect_desc(last_job_slot, "job meeting a commit, old reference tag 511",
                make_desc(3, 2, 3, RESET_CFG, 8'h01, mask_all, RegsModel::encode_sfn(5), 1'b0));
    start_job(3, 300);
    @(negedge clk);
    expect_desc(last_job_slot, "first job after a commit that met a first beat",
                make_desc(3, 300, 4, RESET_CFG, 8'h01, mask_all, 32'h0200_0030, 1'b1));
    start_job(3, 301);
    @(negedge clk);
    expect_desc(last_job_slot, "new reference after the commit",
                make_desc(3, 301, 4, RESET_CFG, 8'h01, mask_all, 32'h0600_0030, 1'b0));
    release_all();

    // A flush or a refused commit keeps the reference
    command(3, 3'b010);
    apb.write(ctx_addr(3, `BPB_CTX_NU), 32'h0);
    command(3, 3'b001);
    start_job(3, 305);
    @(negedge clk);
    expect_desc(last_job_slot, "reference kept over a flush and a refused commit",
                make_desc(3, 305, 4, RESET_CFG, 8'h01, mask_all, RegsModel::encode_sfn(110), 1'b0));
  endtask

  // Clear pending and store_clear
  task automatic test_clear_pending();
    logic [31:0] status;
    int pulses;
    begin_test("clear_pending");

    // Idle context: at once
    pulses = clear_pulses[5];
    command(5, 3'b010);
    if (clear_pulses[5] != pulses + 1) fail("flush of an idle context gave no store_clear");
    command(5, 3'b001);
    if (clear_pulses[5] != pulses + 2) fail("commit of an idle context gave no store_clear");
    apb.write(ctx_addr(5, `BPB_CTX_NU), 32'h0);
    command(5, 3'b001);
    if (clear_pulses[5] != pulses + 2) fail("refused commit gave store_clear");
    read_status(5, status);
    if (status[9] !== 1'b0) fail("clear pending after an idle flush");
    apb.write(ctx_addr(5, `BPB_CTX_NU), 32'h1);

    // Busy context: the next job takes the mark
    start_job(5, 20);
    start_job(4, 20);
    command(5, 3'b010);
    if (clear_pulses[5] != pulses + 2) fail("flush of a busy context gave store_clear");
    read_status(5, status);
    if (status[9] !== 1'b1) fail($sformatf("flush of a busy context, STATUS %h", status));
    release_slot(0);
    read_status(5, status);
    if (status[9] !== 1'b1) fail("clear pending lost at the slot release");
    start_job(5, 21);
    @(negedge clk);
    expect_desc(last_job_slot, "next job takes the mark",
                make_desc(5, 21, 1, RESET_CFG, 8'h01, '0, '0, 1'b1));
    read_status(5, status);
    if (status[9] !== 1'b0) fail("clear pending stays after the marked job");
    start_job(5, 22);
    @(negedge clk);
    expect_desc(last_job_slot, "the job after the marked one",
                make_desc(5, 22, 1, RESET_CFG, 8'h01, '0, '0, 1'b0));

    // Another context being busy does not matter
    pulses = clear_pulses[6];
    command(6, 3'b010);
    if (clear_pulses[6] != pulses + 1) fail("flush of idle context 6 gave no store_clear");
    release_all();

    // Flush in the cycle of a first beat
    pulses = clear_pulses[6];
    write_with_job(ctx_addr(6, `BPB_CTX_CMD), 32'h2, 6, 100);
    if (clear_pulses[6] != pulses) fail("flush meeting a first beat gave store_clear");
    @(negedge clk);
    expect_desc(last_job_slot, "job meeting a flush",
                make_desc(6, 100, 0, RESET_CFG, 8'h01, '0, '0, 1'b0));
    read_status(6, status);
    if (status[9] !== 1'b1) fail("flush meeting a first beat left no clear pending");
    start_job(6, 101);
    @(negedge clk);
    expect_desc(last_job_slot, "job after a flush met a first beat",
                make_desc(6, 101, 0, RESET_CFG, 8'h01, '0, '0, 1'b1));
    release_all();

    // Commit in the cycle of a first beat, with a pending mark taken by that job
    start_job(7, 1);
    command(7, 3'b010);
    release_all();
    pulses = clear_pulses[7];
    apb.write(ctx_addr(7, `BPB_CTX_CFG), RegsModel::pack_cfg(3, 1, 8, 1, 0));
    write_with_job(ctx_addr(7, `BPB_CTX_CMD), 32'h1, 7, 2);
    if (clear_pulses[7] != pulses) fail("commit meeting a first beat gave store_clear");
    @(negedge clk);
    expect_desc(last_job_slot, "job meeting a commit takes the earlier mark",
                make_desc(7, 2, 0, RESET_CFG, 8'h01, '0, '0, 1'b1));
    read_status(7, status);
    if (status !== 32'h201) fail($sformatf("commit meeting a first beat, STATUS %h", status));
    start_job(7, 3);
    @(negedge clk);
    expect_desc(last_job_slot, "job after a commit met a first beat",
                make_desc(7, 3, 1, RegsModel::pack_cfg(3, 1, 8, 1, 0), 8'h01, '0, '0, 1'b1));

    // Flush in the cycle of the last slot release still counts as busy
    release_slot(0);
    pulses = clear_pulses[7];
    fork
      command(7, 3'b010);
      begin
        @(negedge clk);
        release_slot(1);
      end
    join
    if (clear_pulses[7] != pulses) fail("flush meeting the release of the last slot gave store_clear");
    read_status(7, status);
    if (status[9] !== 1'b1) fail("flush meeting the release of the last slot left no clear pending");

    // Flush and commit together give one clear
    pulses = clear_pulses[0];
    command(0, 3'b011);
    if (clear_pulses[0] != pulses + 1) fail("commit with flush gave no single store_clear");
  endtask

  // Clear of an idle context whose mark is still pending. Whether a clear done at once drops
  // the mark is left open, and we expect it to stay, which costs the next job one redundant
  // clear.
  task automatic test_idle_pending_clear();
    logic [31:0] status;
    int pulses;
    begin_test("idle_pending_clear");
    start_job(2, 1);
    command(2, 3'b010);
    release_all();
    pulses = clear_pulses[2];
    command(2, 3'b010);
    if (clear_pulses[2] != pulses + 1) fail("flush of an idle context with a pending mark gave no store_clear");
    read_status(2, status);
    if (status !== 32'h200) fail($sformatf("idle flush with a mark pending left STATUS %h", status));
    start_job(2, 2);
    @(negedge clk);
    expect_desc(last_job_slot, "job after an idle flush with a mark pending",
                make_desc(2, 2, 0, RESET_CFG, 8'h01, '0, '0, 1'b1));
  endtask

  // Abort pulses
  task automatic test_abort();
    int pulses;
    begin_test("abort");
    for (int c = 0; c < `BPB_NUM_CTX; c++) begin
      pulses = abort_pulses[c];
      command(c, 3'b100);
      if (abort_pulses[c] != pulses + 1) fail($sformatf("abort of context %0d gave %0d pulses", c,
                                                      abort_pulses[c] - pulses));
    end
    pulses = abort_pulses[4];
    start_job(4, 3);
    apb.write(ctx_addr(4, `BPB_CTX_CFG), RegsModel::pack_cfg(900, 0, 2, 1, 1));
    apb.write(ctx_addr(4, `BPB_CTX_CMD), 32'hFFFF_FFFF);
    if (abort_pulses[4] != pulses + 1) fail("abort with commit and flush gave no abort_cmd");
    write_with_job(ctx_addr(4, `BPB_CTX_CMD), 32'h4, 4, 4);
    if (abort_pulses[4] != pulses + 2) fail("abort meeting a first beat gave no abort_cmd");
    apb.write(ctx_addr(4, `BPB_CTX_STATUS), 32'h4, 4'hF, 1'b1);
    apb.write(ctx_addr(4, `BPB_CTX_CMD) + `BPB_ADDR_W'('h20), 32'h4, 4'hF, 1'b1);
    if (abort_pulses[4] != pulses + 2) fail("abort_cmd from a write elsewhere");
  endtask

  // Slot allocation order and release
  task automatic test_slots();
    begin_test("slots");
    @(negedge clk);
    for (int k = 0; k < 4; k++) begin
      if (bus.slot_free !== 1'b1 || bus.alloc_slot !== `BPB_SLOT_W'(k)) begin
        fail($sformatf("before job %0d: slot_free %b alloc_slot %0d", k, bus.slot_free,
                       bus.alloc_slot));
      end
      start_job(k == 3 ? 1 : 2 * k, k);
    end
    if (bus.slot_free !== 1'b0) fail("slot_free with four jobs");
    apb.read_expect(`BPB_REG_BUSY, 32'h0000_0F17, "BUSY with four jobs");
    release_slot(2);
    if (bus.alloc_slot !== 2'd2 || bus.slot_free !== 1'b1) fail("slot 2 not offered after its release");
    apb.read_expect(`BPB_REG_BUSY, 32'h0000_0B07, "BUSY after releasing slot 2");
    start_job(3, 9);
    if (bus.slot_owned !== 4'hF) fail("slot 2 not taken again");
    release_slot(3);
    release_slot(0);
    if (bus.alloc_slot !== 2'd0) fail($sformatf("alloc_slot %0d with slots 0 and 3 free", bus.alloc_slot));
    start_job(0, 10);
    if (bus.alloc_slot !== 2'd3) fail($sformatf("alloc_slot %0d with slot 3 free", bus.alloc_slot));

    // Release and start in one cycle
    fork
      start_job(6, 11);
      release_slot(1);
    join
    if (bus.slot_owned !== 4'b1101) fail($sformatf("slot_owned %b after start and release together",
                                                  bus.slot_owned));
    fork
      start_job(6, 12);
      release_slot(2);
    join
    if (bus.slot_owned !== 4'b1011) fail($sformatf("slot_owned %b after start and release together",
                                                  bus.slot_owned));
    release_all();
    apb.read_expect(`BPB_REG_BUSY, 32'h0, "BUSY with no job");
  endtask

  // Counters
  task automatic test_counters();
    int counts[6];
    begin_test("counters");
    foreach (counts[k]) counts[k] = 0;
    for (int k = 0; k < 40; k++) begin
      int  status;
      int  ctx;
      int  slot;
      bit  job;
      bit  record;
      status = prng.range(1, 5);
      ctx = prng.range(0, 7);
      job = prng.chance(50) && model.any_free();
      record = prng.chance(70);
      slot = -1;
      if (prng.chance(30)) begin
        for (int s = `BPB_NUM_SLOTS - 1; s >= 0; s--) if (model.owned[s]) slot = s;
      end
      if (job) counts[0]++;
      if (record) counts[status]++;
      fork
        if (job) start_job(ctx, k);
        if (record) fire_record(status);
        if (slot >= 0) release_slot(slot);
      join
      if (!job && !record && slot < 0) @(negedge clk);
    end
    for (int k = 0; k < 6; k++) begin
      apb.read_expect(`BPB_ADDR_W'(`BPB_REG_CNT_ACCEPT + 4 * k), 32'(counts[k]), "counter");
    end

    // A clear meeting increments
    release_all();
    fork
      apb.write(`BPB_REG_CNT_CTRL, 32'h1);
      begin
        @(negedge clk);
        fork
          start_job(0, 1);
          fire_record(`BPB_ST_CRC_FAIL);
        join
      end
    join
    apb.read_expect(`BPB_REG_CNT_ACCEPT, 32'h1, "CNT_ACCEPTED after a clear meeting a job");
    apb.read_expect(`BPB_REG_CNT_CRCFAIL, 32'h1, "CNT_CRC_FAIL after a clear meeting a record");
    apb.read_expect(`BPB_REG_CNT_DECODED, 32'h0, "CNT_DECODED after a clear");
    apb.read_expect(`BPB_REG_CNT_MALFORM, 32'h0, "CNT_MALFORM after a clear");

    // A read in the cycle of an increment sees the old value
    fork
      apb.read_expect(`BPB_REG_CNT_ABORTED, 32'h0, "CNT_ABORTED read meeting its increment");
      begin
        @(negedge clk);
        fire_record(`BPB_ST_ABORTED);
      end
    join
    apb.read_expect(`BPB_REG_CNT_ABORTED, 32'h1, "CNT_ABORTED");
  endtask

  // Interrupts
  task automatic test_irq();
    begin_test("irq");
    fire_record(`BPB_ST_DECODED);
    if (bus.irq !== 1'b0) fail("irq with every enable low");
    apb.read_expect(`BPB_REG_IRQ_STATUS, 32'h1, "IRQ_STATUS after a record");
    apb.write(`BPB_REG_IRQ_ENABLE, 32'h1);
    if (bus.irq !== 1'b1) fail("irq low in the cycle after the enable");
    apb.write(`BPB_REG_IRQ_STATUS, 32'h1);
    if (bus.irq !== 1'b0) fail("irq high after the clear");

    // Registered: high in the cycle after the event
    bus.rec_fire = 1'b1;
    bus.rec_status = `BPB_ST_EXHAUSTED;
    #1;
    if (bus.irq !== 1'b0) fail("irq high in the cycle of the record");
    @(negedge clk);
    bus.rec_fire = 1'b0;
    if (bus.irq !== 1'b1) fail("irq low in the cycle after the record");

    // Set wins over a clear in the same cycle
    fork
      apb.write(`BPB_REG_IRQ_STATUS, 32'hF);
      begin
        @(negedge clk);
        fire_record(`BPB_ST_DECODED);
      end
    join
    apb.read_expect(`BPB_REG_IRQ_STATUS, 32'h1, "IRQ_STATUS after a clear meeting a set");
    if (bus.irq !== 1'b1) fail("irq low after a clear meeting a set");

    // Each source
    apb.write(`BPB_REG_IRQ_STATUS, 32'hF);
    fire_record(`BPB_ST_MALFORMED);
    apb.read_expect(`BPB_REG_IRQ_STATUS, 32'h5, "IRQ_STATUS after a MALFORMED record");
    fire_record(`BPB_ST_ABORTED, 1'b1);
    apb.read_expect(`BPB_REG_IRQ_STATUS, 32'hD, "IRQ_STATUS after the last ABORTED record");
    apb.write(`BPB_REG_IRQ_STATUS, 32'hF);
    bus.rec_abort_done = 1'b1;
    @(negedge clk);
    bus.rec_abort_done = 1'b0;
    apb.read_expect(`BPB_REG_IRQ_STATUS, 32'h8, "IRQ_STATUS after abort done alone");
    apb.write(ctx_addr(0, `BPB_CTX_NU), 32'h0);
    command(0, 3'b001);
    apb.read_expect(`BPB_REG_IRQ_STATUS, 32'hA, "IRQ_STATUS after a refused commit");
    for (int bit_index = 0; bit_index < 4; bit_index++) begin
      apb.write(`BPB_REG_IRQ_ENABLE, 32'(1 << bit_index));
      if (bus.irq !== (bit_index == 1 || bit_index == 3)) begin
        fail($sformatf("irq %b with enable bit %0d and status A", bus.irq, bit_index));
      end
    end
    apb.write(`BPB_REG_IRQ_ENABLE, 32'hF);
    apb.write(`BPB_REG_IRQ_STATUS, 32'h8);
    if (bus.irq !== 1'b1) fail("irq low with COMMIT_ERR pending");
    apb.write(`BPB_REG_IRQ_STATUS, 32'h2);
    if (bus.irq !== 1'b0) fail("irq high with IRQ_STATUS empty");
    apb.write(`BPB_REG_COMMIT_ERR, 32'h1);
  endtask

  // Random traffic
  bit traffic_done;
  int next_tag[`BPB_NUM_CTX];
  int resets_done;

  function automatic logic [31:0] random_cfg();
    logic [31:0] cfg;
    if (prng.chance(85)) begin
      cfg = RegsModel::pack_cfg(prng.chance(10) ? `BPB_CELL_MAX : prng.range(0, `BPB_CELL_MAX),
                                prng.range(0, 2), prng.range(1, 8),
                                prng.chance(60) ? 1 : prng.range(2, 4), prng.range(0, 1));
      if (prng.chance(30)) cfg |= prng.word() & ~CFG_FIELDS;
    end else begin
      cfg = prng.word();
    end
    return cfg;
  endfunction

  function automatic logic [31:0] random_nu(int ctx);
    logic [7:0] nu;
    int lmax;
    lmax = int'(model.shadow_cfg[ctx][`BPB_CFG_LMAX]);
    case (prng.range(0, 9))
      0: nu = '0;
      1: nu = 8'(prng.word());
      2, 3: nu = 8'(prng.word()) & (lmax == 0 ? 8'h0F : 8'hFF);
      default: nu = 8'(1 << prng.range(0, lmax == 0 ? 3 : 7));
    endcase
    return {prng.chance(20) ? 24'(prng.word()) : 24'b0, nu};
  endfunction

  function automatic logic [31:0] random_known();
    case (prng.range(0, 3))
      0: return RegsModel::sfn_field_mask();
      1: return RegsModel::sfn_field_mask() & prng.word();
      2: return prng.word();
      default: return RegsModel::sfn_field_mask() | (prng.word() & prng.word());
    endcase
  endfunction

  task automatic random_transfer();
    int pick;
    int ctx;
    logic [`BPB_ADDR_W-1:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    logic [31:0] rdata;
    logic err;
    bit write;
    reg_kind_e kind;
    int index;

    ctx = prng.chance(50) ? prng.range(0, 1) : prng.range(0, 7);
    strb = prng.chance(85) ? 4'hF : 4'(prng.word());
    write = 1'b1;
    data = prng.word();
    pick = prng.range(0, 99);
    if (pick < 12) begin
      addr = ctx_addr(ctx, `BPB_CTX_CFG);
      data = random_cfg();
    end else if (pick < 18) begin
      addr = ctx_addr(ctx, `BPB_CTX_NU);
      data = random_nu(ctx);
    end else if (pick < 24) begin
      addr = ctx_addr(ctx, prng.chance(50) ? `BPB_CTX_KMASK : `BPB_CTX_KVAL);
      data = random_known();
    end else if (pick < 40) begin
      addr = ctx_addr(ctx, `BPB_CTX_CMD);
      case (prng.range(0, 9))
        0, 1, 2, 3, 4: data = 32'h1;
        5, 6: data = 32'h2;
        7: data = 32'h4;
        default: data = prng.word();
      endcase
      if (prng.chance(20)) data[31:3] = 29'(prng.word());
      if (prng.chance(85)) strb[0] = 1'b1;
    end else if (pick < 68) begin
      write = 1'b0;
      do begin
        addr = prng.chance(30) ? `BPB_ADDR_W'(4 * prng.range(0, 13))
                               : ctx_addr(prng.range(0, 7), 6'(4 * prng.range(0, 9)));
        RegsModel::decode(addr, kind, index);
      end while (kind == REG_NONE);
    end else if (pick < 73) begin
      write = prng.chance(50);
      do begin
        addr = `BPB_ADDR_W'(prng.word());
        RegsModel::decode(addr, kind, index);
      end while (kind != REG_NONE);
    end else if (pick < 78) begin
      do begin
        addr = prng.chance(30) ? `BPB_ADDR_W'(4 * prng.range(0, 13))
                               : ctx_addr(prng.range(0, 7), 6'(4 * prng.range(5, 9)));
        RegsModel::decode(addr, kind, index);
      end while (!RegsModel::read_only(kind));
    end else if (pick < 85) begin
      addr = `BPB_REG_IRQ_STATUS;
      data = prng.chance(50) ? 32'hF : prng.word();
    end else if (pick < 89) begin
      addr = `BPB_REG_IRQ_ENABLE;
    end else if (pick < 94) begin
      addr = `BPB_REG_COMMIT_ERR;
      data = prng.chance(50) ? 32'hFF : prng.word();
    end else if (pick < 96) begin
      addr = `BPB_REG_CNT_CTRL;
    end else begin
      write = 1'b0;
      addr = prng.chance(50) ? ctx_addr(ctx, `BPB_CTX_STATUS) : `BPB_REG_BUSY;
    end
    addr = addr | `BPB_ADDR_W'(prng.range(0, 3));
    apb.transfer(write, addr, data, strb, rdata, err);
    if (prng.chance(40)) repeat (prng.range(1, 4)) @(negedge clk);
  endtask

  task automatic drive_random_apb(int transfers);
    for (int k = 0; k < transfers; k++) random_transfer();
    traffic_done = 1'b1;
  endtask

  // One negedge per loop: resets, jobs, releases and records
  task automatic drive_random_events(int resets, int reset_gap);
    int job_percent;
    int release_percent;
    int record_percent;
    int reset_left;
    int reset_wait;
    int phase_left;
    int owned_slots[$];
    reset_wait = prng.range(reset_gap / 2, reset_gap * 3 / 2);
    reset_left = 0;
    phase_left = 0;
    job_percent = 10;
    release_percent = 10;
    record_percent = 10;
    while (!traffic_done) begin
      @(negedge clk);
      clear_events();
      if (phase_left == 0) begin
        phase_left = prng.range(50, 600);
        job_percent = prng.range(0, 40);
        release_percent = prng.range(0, 40);
        record_percent = prng.range(0, 60);
      end
      phase_left--;
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) bus.rst_n = 1'b1;
        continue;
      end
      if (resets_done < resets && reset_wait == 0) begin
        bus.rst_n = 1'b0;
        reset_left = prng.range(1, 4);
        reset_wait = prng.range(reset_gap / 2, reset_gap * 3 / 2);
        resets_done++;
        continue;
      end
      if (reset_wait > 0) reset_wait--;
      owned_slots.delete();
      for (int s = 0; s < `BPB_NUM_SLOTS; s++) if (model.owned[s]) owned_slots.push_back(s);
      if (owned_slots.size() < `BPB_NUM_SLOTS && prng.chance(job_percent)) begin
        int ctx;
        ctx = prng.chance(60) ? prng.range(0, 2) : prng.range(0, 7);
        if (prng.chance(10)) next_tag[ctx] = prng.range(0, 511);
        else next_tag[ctx] = (next_tag[ctx] + prng.range(0, 3)) % 512;
        bus.job_start = 1'b1;
        bus.job_start_ctx = `BPB_CTX_W'(ctx);
        bus.job_start_tag = `BPB_TAG_W'(next_tag[ctx]);
      end
      if (owned_slots.size() > 0 && prng.chance(release_percent)) begin
        bus.slot_release = 1'b1;
        bus.slot_release_idx = `BPB_SLOT_W'(owned_slots[prng.range(0, owned_slots.size() - 1)]);
      end
      if (prng.chance(record_percent)) begin
        bus.rec_fire = 1'b1;
        bus.rec_status = `BPB_STATUS_W'(prng.range(1, 5));
        bus.rec_abort_done = bus.rec_status == `BPB_ST_ABORTED && prng.chance(50);
      end else if (prng.chance(1)) begin
        bus.rec_abort_done = 1'b1;
      end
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
    int aborts_before;
    int clears_before;
    begin_test("reset_traffic");
    resets_done = 0;
    run_random(600, 2, 500);
    if (resets_done == 0) fail("no reset in the random traffic");

    // Busy state with irq high, then a reset that meets a held access and a job
    release_all();
    apb.write(`BPB_REG_IRQ_ENABLE, 32'hF);
    fire_record(`BPB_ST_MALFORMED);
    start_job(1, 5);
    configure(4, RegsModel::pack_cfg(9, 0, 1, 1, 1), 8'h02, 32'h7E, 32'h0);
    command(4, 3'b001);
    if (bus.irq !== 1'b1) fail("irq low before the reset");

    // Setup in the first reset cycle, access held through the reset
    fork
      apb.transfer(1'b1, ctx_addr(0, `BPB_CTX_KMASK), 32'hCAFE_F00D, 4'hF, rdata, err);
      begin
        bus.rst_n = 1'b0;
        clear_events();
        repeat (4) @(negedge clk);
        bus.rst_n = 1'b1;
        start_job(2, 77);
      end
    join
    if (err !== 1'b0) fail("access held through the reset ended with pslverr");
    @(negedge clk);
    expect_desc(0, "job in the first cycle after reset",
                make_desc(2, 77, 0, RESET_CFG, 8'h01, '0, '0, 1'b0));
    apb.read_expect(ctx_addr(0, `BPB_CTX_KMASK), 32'hCAFE_F00D, "KMASK written across the reset");
    apb.read_expect(ctx_addr(4, `BPB_CTX_ACT_CFG), RESET_CFG, "ACT_CFG after reset");
    apb.read_expect(ctx_addr(4, `BPB_CTX_STATUS), 32'h0, "STATUS after reset");
    apb.read_expect(`BPB_REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after reset");
    apb.read_expect(`BPB_REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after reset");
    apb.read_expect(`BPB_REG_CNT_ACCEPT, 32'h1, "CNT_ACCEPTED after reset and one job");
    apb.read_expect(`BPB_REG_BUSY, 32'h0000_0104, "BUSY after reset and one job");

    // Setup in the last reset cycle, access in the first cycle after it
    aborts_before = abort_pulses[3];
    clears_before = clear_pulses[3];
    bus.rst_n = 1'b0;
    clear_events();
    repeat (2) @(negedge clk);
    fork
      apb.transfer(1'b1, ctx_addr(3, `BPB_CTX_CMD), 32'h7, 4'hF, rdata, err);
      begin
        @(negedge clk);
        bus.rst_n = 1'b1;
      end
    join
    if (err !== 1'b0) fail("command in the first cycle after reset ended with pslverr");
    if (abort_pulses[3] != aborts_before + 1 || clear_pulses[3] != clears_before + 1) begin
      fail("command in the first cycle after reset lost");
    end
    apb.read_expect(ctx_addr(3, `BPB_CTX_STATUS), 32'h1, "STATUS after a commit right after reset");
    fork
      apb.read_expect(`BPB_REG_ID, 32'h4250_4348, "ID read in the first cycle after reset");
      begin
        bus.rst_n = 1'b0;
        @(negedge clk);
        bus.rst_n = 1'b1;
      end
    join
    // More reads held through a one-cycle reset, each returning its reset value
    start_job(6, 12);
    fork
      apb.read_expect(`BPB_REG_CNT_ACCEPT, 32'h0, "CNT_ACCEPTED read through a reset");
      begin
        bus.rst_n = 1'b0;
        @(negedge clk);
        bus.rst_n = 1'b1;
      end
    join
    fork
      apb.read_expect(`BPB_REG_VERSION, `BPB_VERSION_VALUE, "VERSION read through a reset");
      begin
        bus.rst_n = 1'b0;
        @(negedge clk);
        bus.rst_n = 1'b1;
      end
    join
    fork
      apb.read_expect(ctx_addr(5, `BPB_CTX_ACT_CFG), RESET_CFG, "ACT_CFG read through a reset");
      begin
        bus.rst_n = 1'b0;
        @(negedge clk);
        bus.rst_n = 1'b1;
      end
    join
    if (first_cycles_after_reset < 3) fail("fewer than three accesses in a first cycle after reset");
  endtask

  // Long random run
  task automatic test_random();
    begin_test("random");
    resets_done = 0;
    run_random(RANDOM_TRANSFERS, 3, 9000);
    $display("tb_regs: random: %0d commits applied, %0d refused, %0d clears at once, %0d deferred, %0d marked jobs",
             model.commits_applied, model.commits_refused, model.clears_at_once,
             model.clears_deferred, model.marked_jobs);
    $display("tb_regs: random: %0d advanced snapshots, %0d aborts, %0d full-slot cycles, %0d resets",
             model.advanced_jobs, model.aborts, model.full_cycles, resets_done);
    $display("tb_regs: random: %0d counter clears meeting an increment, %0d IRQ sets meeting a clear",
             model.counter_clear_hits, model.irq_set_over_clear);
    if (model.commits_applied < 100 || model.commits_refused < 20 || model.clears_at_once < 20 ||
        model.clears_deferred < 20 || model.marked_jobs < 20 || model.advanced_jobs < 20 ||
        model.aborts < 20 || model.full_cycles < 100 || resets_done < 1) begin
      fail("random traffic missed a case");
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_regs: seed %0d", seed);
    prng  = new(longint'(seed));
    model = new();
    apb   = new(bus, prng);
    foreach (clear_pulses[c]) begin
      clear_pulses[c] = 0;
      abort_pulses[c] = 0;
      next_tag[c] = 0;
    end
    bus.rst_n = 1'b0;
    apb.idle();
    clear_events();
    repeat (3) @(negedge clk);

    test_reset_values();
    test_access_kinds();
    test_strobes();
    test_commit_rules();
    test_generation();
    test_shadow();
    test_snapshot_same_cycle();
    test_known_sfn();
    test_clear_pending();
    test_idle_pending_clear();
    test_abort();
    test_slots();
    test_counters();
    test_irq();
    test_reset_traffic();
    test_random();

    $display("tb_regs: %0d APB transfers, %0d cycles", apb.transfers, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
