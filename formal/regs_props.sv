// Formal wrapper of bpb_regs: slots, counters and store clears

`include "bpb_defs.vh"

module regs_props (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     psel,
    input logic                     penable,
    input logic                     pwrite,
    input logic [  `BPB_ADDR_W-1:0] paddr,
    input logic [             31:0] pwdata,
    input logic [              3:0] pstrb,
    input logic [              2:0] pprot,
    input logic                     job_start,
    input logic [   `BPB_CTX_W-1:0] job_start_ctx,
    input logic [   `BPB_TAG_W-1:0] job_start_tag,
    input logic                     slot_release,
    input logic [  `BPB_SLOT_W-1:0] slot_release_idx,
    input logic                     rec_fire,
    input logic [`BPB_STATUS_W-1:0] rec_status,
    input logic                     rec_abort_done
);

  localparam int SLOTS = `BPB_NUM_SLOTS;
  localparam int CTXS = `BPB_NUM_CTX;

  logic [               31:0] prdata;
  logic                       pready;
  logic                       pslverr;
  logic                       irq;
  logic                       slot_free;
  logic [    `BPB_SLOT_W-1:0] alloc_slot;
  logic [SLOTS*`BPB_JD_W-1:0] slot_desc_flat;
  logic [          SLOTS-1:0] slot_owned;
  logic                       abort_cmd;
  logic [     `BPB_CTX_W-1:0] abort_ctx;
  logic [           CTXS-1:0] store_clear;
  logic [           CTXS-1:0] ctx_busy;

  bpb_regs u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .irq             (irq),
      .slot_free       (slot_free),
      .alloc_slot      (alloc_slot),
      .job_start       (job_start),
      .job_start_ctx   (job_start_ctx),
      .job_start_tag   (job_start_tag),
      .slot_desc_flat  (slot_desc_flat),
      .slot_owned      (slot_owned),
      .slot_release    (slot_release),
      .slot_release_idx(slot_release_idx),
      .abort_cmd       (abort_cmd),
      .abort_ctx       (abort_ctx),
      .store_clear     (store_clear),
      .rec_fire        (rec_fire),
      .rec_status      (rec_status),
      .rec_abort_done  (rec_abort_done),
      .ctx_busy        (ctx_busy)
  );

  // Start in reset
  logic started = 1'b0;
  logic past_run = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(posedge clk) past_run <= rst_n;
  always @(*) if (!started) assume (!rst_n);

  // Neighbours: bpb_ingest starts a job only when a slot is free, and
  // bpb_seq releases only owned slots.
  always @(*) begin
    if (rst_n) begin
      assume (!job_start || slot_free);
      assume (!slot_release || slot_owned[slot_release_idx]);
    end
  end

  // Reference of slot ownership
  logic [SLOTS-1:0] model_owned;
  logic [`BPB_CTX_W-1:0] model_ctx[SLOTS];
  logic [`BPB_TAG_W-1:0] model_tag[SLOTS];
  logic [`BPB_JD_W-1:0] past_desc[SLOTS];
  logic [SLOTS-1:0] past_keep;
  logic [`BPB_JD_W-1:0] desc[SLOTS];

  always @(*) begin
    for (int s = 0; s < SLOTS; s++) desc[s] = slot_desc_flat[s*`BPB_JD_W+:`BPB_JD_W];
  end

  always @(posedge clk) begin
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
    for (int s = 0; s < SLOTS; s++) begin
      past_desc[s] <= desc[s];
      past_keep[s] <= rst_n && slot_owned[s] &&
          !(slot_release && slot_release_idx == s[`BPB_SLOT_W-1:0]);
    end
  end

  // Counters: accepted minus endings is the jobs in flight, counted from
  // the last CNT_CTRL clear.
  logic [31:0] model_started;
  logic [31:0] model_ended;
  logic [31:0] model_base;
  logic        ending;
  logic        counter_clear;
  logic [31:0] endings_sum;
  logic [31:0] in_flight;

  assign ending = rec_fire && rec_status >= `BPB_ST_DECODED && rec_status <= `BPB_ST_MALFORMED;
  assign counter_clear = rst_n && psel && penable && pwrite && pstrb[0] && pwdata[0] &&
      {paddr[`BPB_ADDR_W-1:2], 2'b00} == `BPB_REG_CNT_CTRL;
  assign in_flight = model_started - model_ended;
  assign endings_sum = u_dut.counter_reg[1] + u_dut.counter_reg[2] + u_dut.counter_reg[3] +
      u_dut.counter_reg[4] + u_dut.counter_reg[5];

  always @(posedge clk) begin
    if (!rst_n) begin
      model_started <= '0;
      model_ended   <= '0;
      model_base    <= '0;
    end else begin
      model_started <= model_started + 32'(job_start);
      model_ended   <= model_ended + 32'(ending);
      if (counter_clear) model_base <= in_flight;
    end
  end

`ifdef CHECK_SLOTS
  // Slots
  always @(*) begin
    if (started && rst_n) begin
      // A first beat takes a free slot, and every owned slot has one job
      if (job_start) assert (!slot_owned[alloc_slot]);
      if (slot_free) assert (!slot_owned[alloc_slot]);
      assert (slot_free == !(&slot_owned));
      // Started slots become owned, released slots free, and nothing else changes them
      assert (slot_owned == model_owned);
      for (int s = 0; s < SLOTS; s++) begin
        if (past_keep[s]) assert (desc[s] == past_desc[s]);
        if (slot_owned[s]) begin
          assert (desc[s][`BPB_JD_CTX] == model_ctx[s]);
          assert (desc[s][`BPB_JD_TAG] == model_tag[s]);
        end
      end
      for (int c = 0; c < CTXS; c++) begin
        logic owner;
        owner = 1'b0;
        for (int s = 0; s < SLOTS; s++) begin
          if (model_owned[s] && model_ctx[s] == c[`BPB_CTX_W-1:0]) owner = 1'b1;
        end
        assert (ctx_busy[c] == owner);
      end
    end
  end

`endif

`ifdef CHECK_COUNTERS
  // Each counter against its events since the last clear
  logic [31:0] model_count[6];
  logic [ 5:0] count_inc;

  always @(*) begin
    count_inc    = '0;
    count_inc[0] = job_start;
    for (int k = 1; k < 6; k++) begin
      count_inc[k] = rec_fire && rec_status == 3'(k);
    end
  end

  always @(posedge clk) begin
    for (int k = 0; k < 6; k++) begin
      if (!rst_n) model_count[k] <= '0;
      else if (counter_clear) model_count[k] <= 32'(count_inc[k]);
      else model_count[k] <= model_count[k] + 32'(count_inc[k]);
    end
  end

  always @(*) begin
    if (started && rst_n) begin
      for (int k = 0; k < 6; k++) assert (u_dut.counter_reg[k] == model_count[k]);
    end
  end
`endif

`ifdef CHECK_BALANCE
  logic [31:0] balance_dut;
  logic [31:0] balance_model;
  assign balance_dut   = u_dut.counter_reg[0] - endings_sum;
  assign balance_model = in_flight - model_base;
  always @(*) begin
    if (started && rst_n) assert (balance_dut[`BALANCE_W-1:0] == balance_model[`BALANCE_W-1:0]);
  end
`endif

`ifdef CHECK_CLEARS
  // Store clears of each context
  for (genvar c = 0; c < CTXS; c++) begin : g_ctx
    logic clear_event;
    logic job_hit;
    logic busy;
    logic pending;
    logic past_set;
    logic past_hit;
    logic past_pending;
    logic [`BPB_GEN_W-1:0] past_gen;
    logic past_start;

    assign clear_event = u_dut.g_ctx[c].u_ctx.clear_event;
    assign pending = u_dut.g_ctx[c].u_ctx.clear_pending_reg;
    assign job_hit = job_start && job_start_ctx == c;
    assign busy = ctx_busy[c];

    always @(posedge clk) begin
      past_set     <= rst_n && clear_event && (busy || job_hit);
      past_hit     <= rst_n && job_hit;
      past_pending <= pending;
      past_gen     <= u_dut.g_ctx[c].u_ctx.generation_reg;
    end

    always @(*) begin
      if (started && rst_n) begin
        // Emptied at once only when the context has no job in flight
        if (store_clear[c]) assert (clear_event && !busy && !job_hit);
        if (clear_event && !busy && !job_hit) assert (store_clear[c]);
        // Otherwise the next job takes the mark
        if (past_set) assert (pending);
        if (past_run && past_pending && !pending) assert (past_hit);
        if (past_run && !past_pending && pending) assert (past_set);
      end
    end
  end

`endif

`ifdef CHECK_SLOTS
  // A new descriptor carries the job's context, tag, generation and clear mark
  logic                   past_start;
  logic [`BPB_SLOT_W-1:0] past_alloc;
  logic [ `BPB_CTX_W-1:0] past_ctx;
  logic [ `BPB_TAG_W-1:0] past_tag;
  logic                   past_mark;
  logic [ `BPB_GEN_W-1:0] past_gen;

  always @(posedge clk) begin
    past_start <= rst_n && job_start;
    past_alloc <= alloc_slot;
    past_ctx   <= job_start_ctx;
    past_tag   <= job_start_tag;
    past_mark  <= u_dut.clear_pending[job_start_ctx];
    past_gen   <= u_dut.generation[job_start_ctx];
  end

  always @(*) begin
    if (started && rst_n && past_start) begin
      assert (desc[past_alloc][`BPB_JD_CTX] == past_ctx);
      assert (desc[past_alloc][`BPB_JD_TAG] == past_tag);
      assert (desc[past_alloc][`BPB_JD_GEN] == past_gen);
      assert (desc[past_alloc][`BPB_JD_CLEAR] == past_mark);
    end
  end
`endif

endmodule
