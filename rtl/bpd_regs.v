// APB4 register file, occasion slots, counters and interrupt of the PDCCH decoder.
// The slave has no wait states, and reads and writes act in the access phase.
// Each context sits in its own bpd_regs_ctx. This level decodes the address,
// owns the four occasion slots with their first-beat snapshots, and keeps the
// counters and the interrupt.
`include "bpd_defs.vh"

module bpd_regs (
    input  wire                                clk,
    input  wire                                rst_n,
    // APB4
    input  wire                                psel,
    input  wire                                penable,
    input  wire                                pwrite,
    // Bits 1:0 of paddr select nothing, accesses are whole words
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [             `BPD_ADDR_W-1:0] paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                        31:0] pwdata,
    input  wire [                         3:0] pstrb,
    // pprot carries no meaning for this block
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                         2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [                        31:0] prdata,
    output wire                                pready,
    output wire                                pslverr,
    output wire                                irq,
    // active configuration
    output wire [            `BPD_NUM_CTX-1:0] act_enable,
    output wire [`BPD_NUM_CTX*`BPD_NCCE_W-1:0] act_ncce_flat,
    // occasion slots
    output wire                                occ_slot_avail,
    output wire [              `BPD_OCC_W-1:0] occ_free_slot,
    input  wire                                occ_accept,
    input  wire [              `BPD_CTX_W-1:0] occ_accept_ctx,
    input  wire [          `BPD_SLOTNUM_W-1:0] occ_accept_slotnum,
    input  wire [              `BPD_TAG_W-1:0] occ_accept_tag,
    output wire [  `BPD_NUM_OCC*`BPD_OS_W-1:0] os_flat,
    output wire [            `BPD_NUM_OCC-1:0] os_owned,
    input  wire [            `BPD_NUM_OCC-1:0] occ_release,
    // abort command
    output wire                                abort_valid,
    output wire [              `BPD_CTX_W-1:0] abort_ctx,
    // record events
    input  wire                                ev_occ_rec,
    input  wire [           `BPD_STATUS_W-1:0] ev_occ_status,
    input  wire [                        43:0] ev_occ_counts,
    input  wire                                ev_det_rec,
    input  wire                                ev_abort_done,
    input  wire [          `BPD_NUM_CORES-1:0] core_busy
);

  // Counters
  localparam NUM_COUNTERS = 10;
  localparam CNT_OCC = 0;
  localparam CNT_COMPLETE = 1;
  localparam CNT_ABORTED = 2;
  localparam CNT_MALFORM = 3;
  localparam CNT_DECODES = 4;
  localparam CNT_DETECT = 5;
  localparam CNT_SKIPPED = 6;
  localparam CNT_MERGED = 7;
  localparam CNT_DUPLIC = 8;
  localparam CNT_OVERFLOW = 9;

  // Register kinds
  localparam KIND_NONE = 2'd0;
  localparam KIND_RO = 2'd1;
  localparam KIND_RW = 2'd2;
  localparam KIND_WO = 2'd3;

  localparam [`BPD_ADDR_W-1:0] CTX_END = `BPD_REG_CTX_BASE + `BPD_NUM_CTX * `BPD_REG_CTX_STRIDE;

  integer index;
  genvar ctx;
  genvar slot;

  // APB access phase
  wire access = rst_n && psel && penable;
  wire write_access = access && pwrite;

  // The address is registered in the setup phase, so that the decode and the
  // read multiplexer start from a register rather than from the port, whose
  // input delay left the read path too little of the cycle. APB holds paddr
  // from setup to access, so the access still sees its own address. The
  // register also takes a setup phase in the last cycle of a reset, because
  // an access may follow in the first cycle after it.
  reg [`BPD_ADDR_W-1:2] addr_reg;

  always @(posedge clk) begin
    if (psel && !penable) begin
      addr_reg <= paddr[`BPD_ADDR_W-1:2];
    end
  end

  wire [`BPD_ADDR_W-1:0] word_addr = {addr_reg, 2'b00};
  wire in_ctx_space = (word_addr >= `BPD_REG_CTX_BASE) && (word_addr < CTX_END);
  // Bits 11:10 of the offset are zero inside the context space.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BPD_ADDR_W-1:0] ctx_rel = word_addr - `BPD_REG_CTX_BASE;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`BPD_CTX_W-1:0] sel_ctx = ctx_rel[9:7];
  wire [6:0] ctx_offset = ctx_rel[6:0];
  wire [4:0] ctx_word = ctx_offset[6:2];

  assign pready = rst_n;

  // Address decode
  reg [1:0] kind;
  always @(*) begin
    kind = KIND_NONE;
    if (in_ctx_space) begin
      if (ctx_offset <= `BPD_CTX_SET1_M) begin
        kind = KIND_RW;
      end else if (ctx_offset == `BPD_CTX_CMD) begin
        kind = KIND_WO;
      end else if (ctx_offset == `BPD_CTX_STATUS) begin
        kind = KIND_RO;
      end else if ((ctx_offset >= `BPD_CTX_ACTIVE) &&
                   (ctx_offset <= `BPD_CTX_ACTIVE + `BPD_CTX_SET1_M)) begin
        kind = KIND_RO;
      end
    end else begin
      case (word_addr)
        `BPD_REG_ID, `BPD_REG_VERSION, `BPD_REG_BUSY, `BPD_REG_CNT_OCC, `BPD_REG_CNT_COMPLETE,
        `BPD_REG_CNT_ABORTED, `BPD_REG_CNT_MALFORM, `BPD_REG_CNT_DECODES, `BPD_REG_CNT_DETECT,
        `BPD_REG_CNT_SKIPPED, `BPD_REG_CNT_MERGED, `BPD_REG_CNT_DUPLIC, `BPD_REG_CNT_OVERFLOW:
        kind = KIND_RO;
        `BPD_REG_IRQ_STATUS, `BPD_REG_IRQ_ENABLE, `BPD_REG_COMMIT_ERR: kind = KIND_RW;
        `BPD_REG_CNT_CTRL: kind = KIND_WO;
        default: kind = KIND_NONE;
      endcase
    end
  end

  wire access_error = (kind == KIND_NONE) || (pwrite && (kind == KIND_RO));
  wire write_ok = write_access && !access_error;
  wire global_write = write_ok && !in_ctx_space;
  wire ctx_write = write_ok && in_ctx_space;
  wire wr_irq_status = global_write && (word_addr == `BPD_REG_IRQ_STATUS) && pstrb[0];
  wire wr_irq_enable = global_write && (word_addr == `BPD_REG_IRQ_ENABLE) && pstrb[0];
  wire wr_commit_err = global_write && (word_addr == `BPD_REG_COMMIT_ERR) && pstrb[0];
  wire wr_cnt_ctrl = global_write && (word_addr == `BPD_REG_CNT_CTRL) && pstrb[0];
  wire wr_shadow = ctx_write && (kind == KIND_RW);
  wire wr_cmd = ctx_write && (ctx_offset == `BPD_CTX_CMD) && pstrb[0];
  wire cmd_commit = wr_cmd && pwdata[`BPD_CMD_COMMIT];

  // Abort is combinational, so that it names every occasion accepted up to and
  // including the cycle of the write. A COMMIT in the same write reaches only
  // the occasions that start later, which gives the order abort, then commit.
  assign abort_valid = wr_cmd && pwdata[`BPD_CMD_ABORT];
  assign abort_ctx   = sel_ctx;

  // Occasion slots
  reg [`BPD_NUM_OCC-1:0] owned_reg;
  reg [`BPD_OS_W-1:0] os_reg[0:`BPD_NUM_OCC-1];
  reg [`BPD_OCC_W-1:0] free_index;
  reg [`BPD_NUM_CTX-1:0] ctx_owned;
  wire [  `BPD_NUM_OCC-1:0] capture = {`BPD_NUM_OCC{occ_accept}} &
      ({{(`BPD_NUM_OCC - 1) {1'b0}}, 1'b1} << free_index);

  always @(*) begin
    free_index = {`BPD_OCC_W{1'b0}};
    for (index = `BPD_NUM_OCC - 1; index >= 0; index = index - 1) begin
      if (!owned_reg[index]) free_index = index[`BPD_OCC_W-1:0];
    end
  end

  always @(*) begin
    ctx_owned = {`BPD_NUM_CTX{1'b0}};
    for (index = 0; index < `BPD_NUM_OCC; index = index + 1) begin
      if (owned_reg[index]) ctx_owned[os_reg[index][`BPD_OS_CTX]] = 1'b1;
    end
  end

  assign occ_slot_avail = rst_n && !(&owned_reg);
  assign occ_free_slot  = free_index;
  assign os_owned       = owned_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      owned_reg <= {`BPD_NUM_OCC{1'b0}};
    end else begin
      owned_reg <= (owned_reg & ~occ_release) | capture;
    end
  end

  // Contexts
  wire [            31:0] ctx_rd_word    [0:`BPD_NUM_CTX-1];
  wire [   `BPD_OS_W-1:0] ctx_snapshot   [0:`BPD_NUM_CTX-1];
  wire [`BPD_NUM_CTX-1:0] commit_refused;
  wire [`BPD_NUM_CTX-1:0] commit_err;

  generate
    for (ctx = 0; ctx < `BPD_NUM_CTX; ctx = ctx + 1) begin : g_ctx
      wire selected = (sel_ctx == ctx);

      bpd_regs_ctx u_ctx (
          .clk           (clk),
          .rst_n         (rst_n),
          .wr_en         (wr_shadow && selected),
          .wr_index      (ctx_word[3:0]),
          .wr_data       (pwdata),
          .wr_strb       (pstrb),
          .cmd_commit    (cmd_commit && selected),
          .err_clear     (wr_commit_err && pwdata[ctx]),
          .rd_index      (ctx_word),
          .rd_word       (ctx_rd_word[ctx]),
          .owned         (ctx_owned[ctx]),
          .commit_refused(commit_refused[ctx]),
          .commit_err    (commit_err[ctx]),
          .act_enable    (act_enable[ctx]),
          .act_ncce      (act_ncce_flat[ctx*`BPD_NCCE_W+:`BPD_NCCE_W]),
          .snapshot      (ctx_snapshot[ctx])
      );
    end
  endgenerate

  // Snapshot of the accepted occasion. The context copies update at the same
  // edge as the slot, so a COMMIT in this cycle is not seen by the snapshot.
  reg [`BPD_OS_W-1:0] accept_snapshot;
  always @(*) begin
    accept_snapshot                  = ctx_snapshot[occ_accept_ctx];
    accept_snapshot[`BPD_OS_CTX]     = occ_accept_ctx;
    accept_snapshot[`BPD_OS_TAG]     = occ_accept_tag;
    accept_snapshot[`BPD_OS_SLOTNUM] = occ_accept_slotnum;
  end

  // Snapshot contents are read only while the slot is owned, so they carry no reset
  always @(posedge clk) begin
    for (index = 0; index < `BPD_NUM_OCC; index = index + 1) begin
      if (capture[index]) os_reg[index] <= accept_snapshot;
    end
  end

  generate
    for (slot = 0; slot < `BPD_NUM_OCC; slot = slot + 1) begin : g_os
      assign os_flat[slot*`BPD_OS_W+:`BPD_OS_W] = os_reg[slot];
    end
  endgenerate

  // Record events, placed at their record bit positions. Only the count fields
  // of the word are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BPD_OCCREC_W-1:0] ev_record = {20'd0, ev_occ_counts, 64'd0};
  /* verilator lint_on UNUSEDSIGNAL */
  wire ev_complete = ev_occ_rec && (ev_occ_status == `BPD_ST_COMPLETE);
  wire ev_aborted = ev_occ_rec && (ev_occ_status == `BPD_ST_ABORTED);
  wire ev_malformed = ev_occ_rec && (ev_occ_status == `BPD_ST_MALFORMED);

  // Counters
  reg [31:0] counter_reg[0:NUM_COUNTERS-1];
  reg [31:0] counter_add[0:NUM_COUNTERS-1];
  wire counter_clear = wr_cnt_ctrl && pwdata[0];

  always @(*) begin
    for (index = 0; index < NUM_COUNTERS; index = index + 1) begin
      counter_add[index] = 32'd0;
    end
    counter_add[CNT_OCC]      = {31'd0, occ_accept};
    counter_add[CNT_COMPLETE] = {31'd0, ev_complete};
    counter_add[CNT_ABORTED]  = {31'd0, ev_aborted};
    counter_add[CNT_MALFORM]  = {31'd0, ev_malformed};
    counter_add[CNT_DETECT]   = {31'd0, ev_det_rec};
    if (ev_occ_rec) begin
      counter_add[CNT_DECODES]  = {25'd0, ev_record[`BPD_OCC_DECODED]};
      counter_add[CNT_SKIPPED]  = {23'd0, ev_record[`BPD_OCC_SKIPPED]};
      counter_add[CNT_MERGED]   = {23'd0, ev_record[`BPD_OCC_MERGED]};
      counter_add[CNT_DUPLIC]   = {25'd0, ev_record[`BPD_OCC_DUPLICATES]};
      counter_add[CNT_OVERFLOW] = {25'd0, ev_record[`BPD_OCC_OVERFLOW]};
    end
  end

  // A clear in the cycle of an increment keeps that increment
  always @(posedge clk) begin
    for (index = 0; index < NUM_COUNTERS; index = index + 1) begin
      if (!rst_n) begin
        counter_reg[index] <= 32'd0;
      end else if (counter_clear) begin
        counter_reg[index] <= counter_add[index];
      end else begin
        counter_reg[index] <= counter_reg[index] + counter_add[index];
      end
    end
  end

  // Interrupt, a set wins over a clear in the same cycle
  reg  [`BPD_IRQ_W-1:0] irq_status_reg;
  reg  [`BPD_IRQ_W-1:0] irq_enable_reg;
  wire [`BPD_IRQ_W-1:0] irq_set;
  wire [`BPD_IRQ_W-1:0] irq_clear = wr_irq_status ? pwdata[`BPD_IRQ_W-1:0] : {`BPD_IRQ_W{1'b0}};

  assign irq_set[`BPD_IRQ_RECORD]     = ev_occ_rec;
  assign irq_set[`BPD_IRQ_COMMIT_ERR] = |commit_refused;
  assign irq_set[`BPD_IRQ_MALFORMED]  = ev_malformed;
  assign irq_set[`BPD_IRQ_ABORT_DONE] = ev_abort_done;
  assign irq_set[`BPD_IRQ_OVERFLOW]   = ev_occ_rec && (ev_record[`BPD_OCC_OVERFLOW] != 7'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {`BPD_IRQ_W{1'b0}};
      irq_enable_reg <= {`BPD_IRQ_W{1'b0}};
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_set;
      if (wr_irq_enable) irq_enable_reg <= pwdata[`BPD_IRQ_W-1:0];
    end
  end

  assign irq = rst_n && |(irq_status_reg & irq_enable_reg);

  // Read data, zero outside a read access and on an error
  reg [31:0] read_value;
  always @(*) begin
    read_value = 32'd0;
    if (in_ctx_space) begin
      read_value = ctx_rd_word[sel_ctx];
    end else begin
      case (word_addr)
        `BPD_REG_ID:           read_value = `BPD_ID_VALUE;
        `BPD_REG_VERSION:      read_value = `BPD_VERSION_VALUE;
        `BPD_REG_IRQ_STATUS:   read_value = {{(32 - `BPD_IRQ_W) {1'b0}}, irq_status_reg};
        `BPD_REG_IRQ_ENABLE:   read_value = {{(32 - `BPD_IRQ_W) {1'b0}}, irq_enable_reg};
        `BPD_REG_COMMIT_ERR:   read_value = {{(32 - `BPD_NUM_CTX) {1'b0}}, commit_err};
        `BPD_REG_BUSY:         read_value = {22'd0, core_busy, 4'd0, owned_reg};
        `BPD_REG_CNT_OCC:      read_value = counter_reg[CNT_OCC];
        `BPD_REG_CNT_COMPLETE: read_value = counter_reg[CNT_COMPLETE];
        `BPD_REG_CNT_ABORTED:  read_value = counter_reg[CNT_ABORTED];
        `BPD_REG_CNT_MALFORM:  read_value = counter_reg[CNT_MALFORM];
        `BPD_REG_CNT_DECODES:  read_value = counter_reg[CNT_DECODES];
        `BPD_REG_CNT_DETECT:   read_value = counter_reg[CNT_DETECT];
        `BPD_REG_CNT_SKIPPED:  read_value = counter_reg[CNT_SKIPPED];
        `BPD_REG_CNT_MERGED:   read_value = counter_reg[CNT_MERGED];
        `BPD_REG_CNT_DUPLIC:   read_value = counter_reg[CNT_DUPLIC];
        `BPD_REG_CNT_OVERFLOW: read_value = counter_reg[CNT_OVERFLOW];
        default:               read_value = 32'd0;
      endcase
    end
  end

  assign prdata  = (access && !pwrite && !access_error && (kind != KIND_WO)) ? read_value : 32'd0;
  assign pslverr = access && access_error;

endmodule
