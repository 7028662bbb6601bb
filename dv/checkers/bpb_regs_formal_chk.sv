// Slot, counter and store-clear properties of the formal proof, for simulation

`include "bpb_defs.vh"

module bpb_regs_formal_chk (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                psel,
    input logic                                penable,
    input logic                                pwrite,
    input logic [             `BPB_ADDR_W-1:0] paddr,
    input logic [                        31:0] pwdata,
    input logic [                         3:0] pstrb,
    input logic                                slot_free,
    input logic [             `BPB_SLOT_W-1:0] alloc_slot,
    input logic                                job_start,
    input logic [              `BPB_CTX_W-1:0] job_start_ctx,
    input logic [              `BPB_TAG_W-1:0] job_start_tag,
    input logic [`BPB_NUM_SLOTS*`BPB_JD_W-1:0] slot_desc_flat,
    input logic [          `BPB_NUM_SLOTS-1:0] slot_owned,
    input logic                                slot_release,
    input logic [             `BPB_SLOT_W-1:0] slot_release_idx,
    input logic                                rec_fire,
    input logic [           `BPB_STATUS_W-1:0] rec_status,
    input logic [            `BPB_NUM_CTX-1:0] ctx_busy,
    input logic [            `BPB_NUM_CTX-1:0] clear_pending,
    input logic [              `BPB_GEN_W-1:0] generation      [`BPB_NUM_CTX],
    input logic [                        31:0] counter_flat    [           6]
);

  localparam int SLOTS = `BPB_NUM_SLOTS;
  localparam int CTXS = `BPB_NUM_CTX;

  // Checks start at the first reset, because the state before it is random
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT
  logic off;

  assign off = rst_n !== 1'b1 || !reset_seen;

  always @(posedge clk) if (rst_n === 1'b0) reset_seen <= 1'b1;

  logic [`BPB_JD_W-1:0] desc[SLOTS];
  logic [`BPB_SLOT_W-1:0] start_slot;
  logic [`BPB_JD_W-1:0] start_desc;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) desc[s] = slot_desc_flat[s*`BPB_JD_W+:`BPB_JD_W];
    start_desc = desc[start_slot];
  end

  logic                  start_mark;
  logic [`BPB_GEN_W-1:0] start_gen;

  always_ff @(posedge clk) begin
    start_slot <= alloc_slot;
    start_mark <= clear_pending[job_start_ctx];
    start_gen  <= generation[job_start_ctx];
  end

  // Reference of slot ownership
  logic [SLOTS-1:0] model_owned;
  logic [`BPB_CTX_W-1:0] model_ctx[SLOTS];
  logic [`BPB_TAG_W-1:0] model_tag[SLOTS];
  logic [CTXS-1:0] owners;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_owned <= '0;
    end else begin
      if (slot_release) model_owned[slot_release_idx] <= 1'b0;
      if (job_start) begin
        model_owned[alloc_slot] <= 1'b1;
        model_ctx[alloc_slot]   <= job_start_ctx;
        model_tag[alloc_slot]   <= job_start_tag;
      end
    end
  end

  always_comb begin
    owners = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (model_owned[s]) owners[model_ctx[s]] = 1'b1;
    end
  end

  // Counters: each one from its events since the last clear, and accepted
  // minus endings as the jobs in flight since then
  logic [ 5:0] count_inc;
  logic        counter_clear;
  logic [31:0] model_count   [6];
  logic [31:0] model_started;
  logic [31:0] model_ended;
  logic [31:0] model_base;
  logic [31:0] in_flight;
  logic [31:0] balance;

  assign counter_clear = psel && penable && pwrite && pstrb[0] && pwdata[0] &&
      {paddr[`BPB_ADDR_W-1:2], 2'b00} == `BPB_REG_CNT_CTRL;
  assign in_flight = model_started - model_ended;
  assign balance = counter_flat[0] - counter_flat[1] - counter_flat[2] - counter_flat[3] -
      counter_flat[4] - counter_flat[5];

  always_comb begin
    count_inc    = '0;
    count_inc[0] = job_start;
    for (int k = 1; k < 6; k++) count_inc[k] = rec_fire && rec_status == 3'(k);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_started <= '0;
      model_ended   <= '0;
      model_base    <= '0;
      for (int k = 0; k < 6; k++) model_count[k] <= '0;
    end else begin
      model_started <= model_started + 32'(count_inc[0]);
      model_ended   <= model_ended + 32'(|count_inc[5:1]);
      if (counter_clear) model_base <= in_flight;
      for (int k = 0; k < 6; k++) begin
        model_count[k] <= counter_clear ? 32'(count_inc[k]) : model_count[k] + 32'(count_inc[k]);
      end
    end
  end

  // verilog_format: off
  // Neighbour rules
  m_start_free: assume property (@(posedge clk) disable iff (off) job_start |-> slot_free)
    else $error("%m: job_start with no free slot");

  m_release_owned: assume property (@(posedge clk) disable iff (off)
      slot_release |-> slot_owned[slot_release_idx])
    else $error("%m: release of slot %0d, which is free", slot_release_idx);

  // Exclusive ownership
  a_start_on_free: assert property (@(posedge clk) disable iff (off)
      job_start |-> !slot_owned[alloc_slot])
    else $error("%m: job_start on owned slot %0d", alloc_slot);

  a_alloc_free: assert property (@(posedge clk) disable iff (off)
      slot_free == !(&slot_owned) && (slot_free -> !slot_owned[alloc_slot]))
    else $error("%m: slot_free %b alloc_slot %0d owned %b", slot_free, alloc_slot, slot_owned);

  a_owned_model: assert property (@(posedge clk) disable iff (off) slot_owned == model_owned)
    else $error("%m: slot_owned %b, expected %b from starts and releases", slot_owned, model_owned);

  a_busy_owners: assert property (@(posedge clk) disable iff (off) ctx_busy == owners)
    else $error("%m: ctx_busy %b, owners %b", ctx_busy, owners);

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    a_desc_held: assert property (@(posedge clk) disable iff (off)
        slot_owned[s] && !(slot_release && slot_release_idx == s) ##1 rst_n |->
            $stable(slot_desc_flat[s*`BPB_JD_W+:`BPB_JD_W]))
      else $error("%m: descriptor of owned slot %0d changed", s);

    a_desc_job: assert property (@(posedge clk) disable iff (off)
        slot_owned[s] |-> desc[s][`BPB_JD_CTX] == model_ctx[s] &&
                          desc[s][`BPB_JD_TAG] == model_tag[s])
      else $error("%m: descriptor of slot %0d does not name its job", s);
  end

  a_desc_snapshot: assert property (@(posedge clk) disable iff (off)
      job_start ##1 rst_n |-> start_desc[`BPB_JD_CTX] == $past(job_start_ctx) &&
          start_desc[`BPB_JD_TAG] == $past(job_start_tag) &&
          start_desc[`BPB_JD_GEN] == start_gen && start_desc[`BPB_JD_CLEAR] == start_mark)
    else $error("%m: new descriptor lacks the job's context, tag, generation or clear mark");

  // Counters
  for (genvar k = 0; k < 6; k++) begin : g_counter
    a_counter: assert property (@(posedge clk) disable iff (off)
        counter_flat[k] == model_count[k])
      else $error("%m: counter %0d reads %0d, expected %0d", k, counter_flat[k], model_count[k]);
  end

  a_balance: assert property (@(posedge clk) disable iff (off) balance == in_flight - model_base)
    else $error("%m: accepted minus endings %0d, jobs in flight since the clear %0d",
                balance, in_flight - model_base);
  // verilog_format: on

endmodule

// Store clear of one context
module bpb_regs_ctx_formal_chk (
    input logic clk,
    input logic rst_n,
    input logic clear_event,
    input logic job_hit,
    input logic busy,
    input logic store_clear,
    input logic clear_pending
);

  // Checks start at the first reset, because the state before it is random
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT
  logic off;

  assign off = rst_n !== 1'b1 || !reset_seen;

  always @(posedge clk) if (rst_n === 1'b0) reset_seen <= 1'b1;

  // verilog_format: off
  a_clear_idle: assert property (@(posedge clk) disable iff (off)
      store_clear |-> clear_event && !busy && !job_hit)
    else $error("%m: store_clear with a job in flight or no clear event");

  a_clear_now: assert property (@(posedge clk) disable iff (off)
      clear_event && !busy && !job_hit |-> store_clear)
    else $error("%m: clear of an idle context not applied at once");

  a_clear_pending: assert property (@(posedge clk) disable iff (off)
      clear_event && (busy || job_hit) ##1 rst_n |-> clear_pending)
    else $error("%m: clear of a context in flight not left pending");

  a_pending_taken: assert property (@(posedge clk) disable iff (off)
      clear_pending ##1 rst_n && !clear_pending |-> $past(job_hit))
    else $error("%m: clear pending dropped without a job taking it");

  a_pending_set: assert property (@(posedge clk) disable iff (off)
      !clear_pending ##1 rst_n && clear_pending |-> $past(clear_event && (busy || job_hit)))
    else $error("%m: clear pending raised without a clear event");
  // verilog_format: on

endmodule

bind bpb_regs bpb_regs_formal_chk u_formal_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .paddr           (paddr),
    .pwdata          (pwdata),
    .pstrb           (pstrb),
    .slot_free       (slot_free),
    .alloc_slot      (alloc_slot),
    .job_start       (job_start),
    .job_start_ctx   (job_start_ctx),
    .job_start_tag   (job_start_tag),
    .slot_desc_flat  (slot_desc_flat),
    .slot_owned      (slot_owned),
    .slot_release    (slot_release),
    .slot_release_idx(slot_release_idx),
    .rec_fire        (rec_fire),
    .rec_status      (rec_status),
    .ctx_busy        (ctx_busy),
    .clear_pending   (clear_pending),
    .generation      (generation),
    .counter_flat    (counter_reg)
);

bind bpb_regs_ctx bpb_regs_ctx_formal_chk u_formal_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear_event  (clear_event),
    .job_hit      (job_hit),
    .busy         (busy),
    .store_clear  (store_clear),
    .clear_pending(clear_pending_reg)
);
