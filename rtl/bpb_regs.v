// APB4 register file, job slots and statistics of Beysehir-PBCH.
// The APB slave has no wait states and decodes reads combinationally. Each
// context lives in its own bpb_regs_ctx; this level owns the four job slots,
// their configuration snapshots, the counters and the interrupt.
`include "bpb_defs.vh"

module bpb_regs (
    input  wire                                clk,
    input  wire                                rst_n,
    // APB4
    input  wire                                psel,
    input  wire                                penable,
    input  wire                                pwrite,
    // Bits 1:0 of paddr select nothing, accesses are whole words
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [             `BPB_ADDR_W-1:0] paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                        31:0] pwdata,
    input  wire [                         3:0] pstrb,
    input  wire [                         2:0] pprot,
    output reg  [                        31:0] prdata,
    output wire                                pready,
    output reg                                 pslverr,
    output wire                                irq,
    // slots
    output wire                                slot_free,
    output wire [             `BPB_SLOT_W-1:0] alloc_slot,
    input  wire                                job_start,
    input  wire [              `BPB_CTX_W-1:0] job_start_ctx,
    input  wire [              `BPB_TAG_W-1:0] job_start_tag,
    output wire [`BPB_NUM_SLOTS*`BPB_JD_W-1:0] slot_desc_flat,
    output wire [          `BPB_NUM_SLOTS-1:0] slot_owned,
    input  wire                                slot_release,
    input  wire [             `BPB_SLOT_W-1:0] slot_release_idx,
    // commands
    output reg                                 abort_cmd,
    output reg  [              `BPB_CTX_W-1:0] abort_ctx,
    output wire [            `BPB_NUM_CTX-1:0] store_clear,
    // record events
    input  wire                                rec_fire,
    input  wire [           `BPB_STATUS_W-1:0] rec_status,
    input  wire                                rec_abort_done,
    output wire [            `BPB_NUM_CTX-1:0] ctx_busy
);

  localparam NUM_COUNTERS = 6;
  localparam CNT_ACCEPT = 0;
  localparam CNT_DECODED = 1;
  localparam CNT_CRCFAIL = 2;
  localparam CNT_EXHAUST = 3;
  localparam CNT_ABORTED = 4;
  localparam CNT_MALFORM = 5;

  // Register kinds
  localparam KIND_NONE = 3'd0;
  localparam KIND_RO = 3'd1;
  localparam KIND_RW = 3'd2;
  localparam KIND_W1C = 3'd3;
  localparam KIND_WO = 3'd4;

  integer index;
  genvar ctx;

  // APB access phase
  wire access = rst_n && psel && penable;
  wire write_access = access && pwrite;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BPB_ADDR_W-1:0] word_addr = {paddr[`BPB_ADDR_W-1:2], 2'b00};
  wire in_ctx_space = (word_addr >= `BPB_REG_CTX_BASE) &&
                      (word_addr < `BPB_REG_CTX_BASE + `BPB_NUM_CTX * `BPB_REG_CTX_STRIDE);
  wire [`BPB_ADDR_W-1:0] ctx_rel = word_addr - `BPB_REG_CTX_BASE;
  wire [`BPB_CTX_W-1:0] sel_ctx = ctx_rel[8:6];
  wire [5:0] ctx_offset = ctx_rel[5:0];
  /* verilator lint_on UNUSEDSIGNAL */

  assign pready = rst_n;

  // Address decode
  reg [2:0] kind;
  always @(*) begin
    kind = KIND_NONE;
    if (in_ctx_space) begin
      case (ctx_offset)
        `BPB_CTX_CFG, `BPB_CTX_NU, `BPB_CTX_KMASK, `BPB_CTX_KVAL: kind = KIND_RW;
        `BPB_CTX_CMD: kind = KIND_WO;
        `BPB_CTX_STATUS, `BPB_CTX_ACT_CFG, `BPB_CTX_ACT_NU, `BPB_CTX_ACT_KMASK, `BPB_CTX_ACT_KVAL:
        kind = KIND_RO;
        default: kind = KIND_NONE;
      endcase
    end else begin
      case (word_addr)
        `BPB_REG_ID, `BPB_REG_VERSION, `BPB_REG_BUSY, `BPB_REG_CNT_ACCEPT, `BPB_REG_CNT_DECODED,
        `BPB_REG_CNT_CRCFAIL, `BPB_REG_CNT_EXHAUST, `BPB_REG_CNT_ABORTED,
        `BPB_REG_CNT_MALFORM:
        kind = KIND_RO;
        `BPB_REG_IRQ_STATUS, `BPB_REG_COMMIT_ERR: kind = KIND_W1C;
        `BPB_REG_IRQ_ENABLE: kind = KIND_RW;
        `BPB_REG_CNT_CTRL: kind = KIND_WO;
        default: kind = KIND_NONE;
      endcase
    end
  end

  wire global_write = write_access && !in_ctx_space;
  wire ctx_write = write_access && in_ctx_space;
  wire wr_irq_status = global_write && (word_addr == `BPB_REG_IRQ_STATUS);
  wire wr_irq_enable = global_write && (word_addr == `BPB_REG_IRQ_ENABLE);
  wire wr_commit_err = global_write && (word_addr == `BPB_REG_COMMIT_ERR);
  wire wr_cnt_ctrl = global_write && (word_addr == `BPB_REG_CNT_CTRL);
  wire wr_cmd = ctx_write && (ctx_offset == `BPB_CTX_CMD) && pstrb[0];
  wire cmd_commit_any = wr_cmd && pwdata[`BPB_CMD_COMMIT];
  wire cmd_flush_any = wr_cmd && pwdata[`BPB_CMD_FLUSH];
  wire cmd_abort_any = wr_cmd && pwdata[`BPB_CMD_ABORT];

  // Slots
  reg [`BPB_NUM_SLOTS-1:0] owned_reg;
  reg [`BPB_JD_W-1:0] desc_reg[0:`BPB_NUM_SLOTS-1];
  reg [`BPB_SLOT_W-1:0] free_index;
  reg free_found;
  reg [`BPB_NUM_CTX-1:0] busy_vector;

  always @(*) begin
    free_found = 1'b0;
    free_index = {`BPB_SLOT_W{1'b0}};
    for (index = `BPB_NUM_SLOTS - 1; index >= 0; index = index - 1) begin
      if (!owned_reg[index]) begin
        free_found = 1'b1;
        free_index = index[`BPB_SLOT_W-1:0];
      end
    end
  end

  always @(*) begin
    busy_vector = {`BPB_NUM_CTX{1'b0}};
    for (index = 0; index < `BPB_NUM_SLOTS; index = index + 1) begin
      if (owned_reg[index]) begin
        busy_vector[desc_reg[index][`BPB_JD_CTX]] = 1'b1;
      end
    end
  end

  assign slot_free  = rst_n && free_found;
  assign alloc_slot = free_index;
  assign slot_owned = owned_reg;
  assign ctx_busy   = busy_vector;

  // Contexts
  wire [            31:0] shadow_cfg     [0:`BPB_NUM_CTX-1];
  wire [             7:0] shadow_nu      [0:`BPB_NUM_CTX-1];
  wire [            31:0] shadow_kmask   [0:`BPB_NUM_CTX-1];
  wire [            31:0] shadow_kval    [0:`BPB_NUM_CTX-1];
  wire [            31:0] active_cfg     [0:`BPB_NUM_CTX-1];
  wire [             7:0] active_nu      [0:`BPB_NUM_CTX-1];
  wire [            31:0] active_kmask   [0:`BPB_NUM_CTX-1];
  wire [            31:0] active_kval    [0:`BPB_NUM_CTX-1];
  wire [  `BPB_GEN_W-1:0] generation     [0:`BPB_NUM_CTX-1];
  wire [   `BPB_JD_W-1:0] snapshot       [0:`BPB_NUM_CTX-1];
  wire [`BPB_NUM_CTX-1:0] commit_err;
  wire [`BPB_NUM_CTX-1:0] clear_pending;
  wire [`BPB_NUM_CTX-1:0] commit_refused;

  generate
    for (ctx = 0; ctx < `BPB_NUM_CTX; ctx = ctx + 1) begin : g_ctx
      wire selected = ctx_write && (sel_ctx == ctx);
      wire job_hit = job_start && (job_start_ctx == ctx);

      bpb_regs_ctx u_ctx (
          .clk           (clk),
          .rst_n         (rst_n),
          .wr_cfg        (selected && (ctx_offset == `BPB_CTX_CFG)),
          .wr_nu         (selected && (ctx_offset == `BPB_CTX_NU)),
          .wr_kmask      (selected && (ctx_offset == `BPB_CTX_KMASK)),
          .wr_kval       (selected && (ctx_offset == `BPB_CTX_KVAL)),
          .wr_data       (pwdata),
          .wr_strb       (pstrb),
          .cmd_commit    (cmd_commit_any && (sel_ctx == ctx)),
          .cmd_flush     (cmd_flush_any && (sel_ctx == ctx)),
          .job_hit       (job_hit),
          .job_tag       (job_start_tag),
          .busy          (busy_vector[ctx]),
          .err_clear     (wr_commit_err && pstrb[0] && pwdata[ctx]),
          .shadow_cfg    (shadow_cfg[ctx]),
          .shadow_nu     (shadow_nu[ctx]),
          .shadow_kmask  (shadow_kmask[ctx]),
          .shadow_kval   (shadow_kval[ctx]),
          .active_cfg    (active_cfg[ctx]),
          .active_nu     (active_nu[ctx]),
          .active_kmask  (active_kmask[ctx]),
          .active_kval   (active_kval[ctx]),
          .generation    (generation[ctx]),
          .commit_err    (commit_err[ctx]),
          .clear_pending (clear_pending[ctx]),
          .commit_refused(commit_refused[ctx]),
          .store_clear   (store_clear[ctx]),
          .snapshot      (snapshot[ctx])
      );
    end
  endgenerate

  // Slot ownership and snapshots
  // The context field of a snapshot is filled in here, not by the context
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BPB_JD_W-1:0] start_snapshot = snapshot[job_start_ctx];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      owned_reg <= {`BPB_NUM_SLOTS{1'b0}};
    end else begin
      for (index = 0; index < `BPB_NUM_SLOTS; index = index + 1) begin
        if (job_start && (free_index == index[`BPB_SLOT_W-1:0])) begin
          owned_reg[index] <= 1'b1;
        end else if (slot_release && (slot_release_idx == index[`BPB_SLOT_W-1:0])) begin
          owned_reg[index] <= 1'b0;
        end
      end
    end
  end

  // Descriptor contents are only read while the slot is owned, so they carry no reset.
  always @(posedge clk) begin
    for (index = 0; index < `BPB_NUM_SLOTS; index = index + 1) begin
      if (job_start && (free_index == index[`BPB_SLOT_W-1:0])) begin
        desc_reg[index] <= {start_snapshot[`BPB_JD_W-1:`BPB_CTX_W], job_start_ctx};
      end
    end
  end

  generate
    for (ctx = 0; ctx < `BPB_NUM_SLOTS; ctx = ctx + 1) begin : g_desc
      assign slot_desc_flat[ctx*`BPB_JD_W+:`BPB_JD_W] = desc_reg[ctx];
    end
  endgenerate

  // Abort command, combinational so that it names exactly the jobs in flight in the
  // cycle of the write, including one whose first beat is accepted in that cycle.
  always @(*) begin
    abort_cmd = cmd_abort_any;
    abort_ctx = sel_ctx;
  end

  // Counters
  reg  [            31:0] counter_reg                                          [0:NUM_COUNTERS-1];
  reg  [NUM_COUNTERS-1:0] counter_inc;
  wire                    counter_clear = wr_cnt_ctrl && pstrb[0] && pwdata[0];

  always @(*) begin
    counter_inc = {NUM_COUNTERS{1'b0}};
    counter_inc[CNT_ACCEPT] = job_start;
    if (rec_fire) begin
      case (rec_status)
        `BPB_ST_DECODED:   counter_inc[CNT_DECODED] = 1'b1;
        `BPB_ST_CRC_FAIL:  counter_inc[CNT_CRCFAIL] = 1'b1;
        `BPB_ST_EXHAUSTED: counter_inc[CNT_EXHAUST] = 1'b1;
        `BPB_ST_ABORTED:   counter_inc[CNT_ABORTED] = 1'b1;
        `BPB_ST_MALFORMED: counter_inc[CNT_MALFORM] = 1'b1;
        default:           ;
      endcase
    end
  end

  // A clear in the cycle of an increment keeps that increment.
  always @(posedge clk) begin
    for (index = 0; index < NUM_COUNTERS; index = index + 1) begin
      if (!rst_n) begin
        counter_reg[index] <= 32'd0;
      end else if (counter_clear) begin
        counter_reg[index] <= {31'd0, counter_inc[index]};
      end else if (counter_inc[index]) begin
        counter_reg[index] <= counter_reg[index] + 32'd1;
      end
    end
  end

  // Interrupt
  reg [`BPB_IRQ_W-1:0] irq_status_reg;
  reg [`BPB_IRQ_W-1:0] irq_enable_reg;
  reg irq_reg;
  wire [`BPB_IRQ_W-1:0] irq_set;
  wire [`BPB_IRQ_W-1:0] irq_clear = wr_irq_status && pstrb[0] ? pwdata[`BPB_IRQ_W-1:0] :
                                    {`BPB_IRQ_W{1'b0}};

  assign irq_set[`BPB_IRQ_RECORD]     = rec_fire;
  assign irq_set[`BPB_IRQ_COMMIT_ERR] = |commit_refused;
  assign irq_set[`BPB_IRQ_MALFORMED]  = rec_fire && (rec_status == `BPB_ST_MALFORMED);
  assign irq_set[`BPB_IRQ_ABORT_DONE] = rec_abort_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {`BPB_IRQ_W{1'b0}};
      irq_enable_reg <= {`BPB_IRQ_W{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_set;
      if (wr_irq_enable && pstrb[0]) begin
        irq_enable_reg <= pwdata[`BPB_IRQ_W-1:0];
      end
      irq_reg <= |(((irq_status_reg & ~irq_clear) | irq_set) &
                   (wr_irq_enable && pstrb[0] ? pwdata[`BPB_IRQ_W-1:0] : irq_enable_reg));
    end
  end

  assign irq = irq_reg && rst_n;

  // Read data and error
  reg [31:0] ctx_read;
  always @(*) begin
    case (ctx_offset)
      `BPB_CTX_CFG: ctx_read = shadow_cfg[sel_ctx];
      `BPB_CTX_NU: ctx_read = {24'd0, shadow_nu[sel_ctx]};
      `BPB_CTX_KMASK: ctx_read = shadow_kmask[sel_ctx];
      `BPB_CTX_KVAL: ctx_read = shadow_kval[sel_ctx];
      `BPB_CTX_STATUS:
      ctx_read = {22'd0, clear_pending[sel_ctx], commit_err[sel_ctx], 4'd0, generation[sel_ctx]};
      `BPB_CTX_ACT_CFG: ctx_read = active_cfg[sel_ctx];
      `BPB_CTX_ACT_NU: ctx_read = {24'd0, active_nu[sel_ctx]};
      `BPB_CTX_ACT_KMASK: ctx_read = active_kmask[sel_ctx];
      `BPB_CTX_ACT_KVAL: ctx_read = active_kval[sel_ctx];
      default: ctx_read = 32'd0;
    endcase
  end

  reg [31:0] read_value;
  always @(*) begin
    read_value = 32'd0;
    if (in_ctx_space) begin
      read_value = (kind == KIND_WO) ? 32'd0 : ctx_read;
    end else begin
      case (word_addr)
        `BPB_REG_ID:          read_value = `BPB_ID_VALUE;
        `BPB_REG_VERSION:     read_value = `BPB_VERSION_VALUE;
        `BPB_REG_IRQ_STATUS:  read_value = {{(32 - `BPB_IRQ_W) {1'b0}}, irq_status_reg};
        `BPB_REG_IRQ_ENABLE:  read_value = {{(32 - `BPB_IRQ_W) {1'b0}}, irq_enable_reg};
        `BPB_REG_COMMIT_ERR:  read_value = {24'd0, commit_err};
        `BPB_REG_BUSY:        read_value = {20'd0, owned_reg, busy_vector};
        `BPB_REG_CNT_ACCEPT:  read_value = counter_reg[CNT_ACCEPT];
        `BPB_REG_CNT_DECODED: read_value = counter_reg[CNT_DECODED];
        `BPB_REG_CNT_CRCFAIL: read_value = counter_reg[CNT_CRCFAIL];
        `BPB_REG_CNT_EXHAUST: read_value = counter_reg[CNT_EXHAUST];
        `BPB_REG_CNT_ABORTED: read_value = counter_reg[CNT_ABORTED];
        `BPB_REG_CNT_MALFORM: read_value = counter_reg[CNT_MALFORM];
        default:              read_value = 32'd0;
      endcase
    end
  end

  // Reads of the reset state, for an access held through a reset
  localparam [31:0] RESET_CFG = {
    7'd0,
    `BPB_RST_SEARCH,
    1'b0,
    `BPB_RST_DEPTH,
    `BPB_RST_LSIZE,
    2'd0,
    `BPB_RST_LMAX,
    2'd0,
    `BPB_RST_CELL
  };
  reg [31:0] reset_value;
  always @(*) begin
    reset_value = 32'd0;
    if (in_ctx_space) begin
      case (ctx_offset)
        `BPB_CTX_CFG, `BPB_CTX_ACT_CFG: reset_value = RESET_CFG;
        `BPB_CTX_NU, `BPB_CTX_ACT_NU:   reset_value = {24'd0, `BPB_RST_NU};
        default:                        reset_value = 32'd0;
      endcase
    end else if (word_addr == `BPB_REG_ID) begin
      reset_value = `BPB_ID_VALUE;
    end else if (word_addr == `BPB_REG_VERSION) begin
      reset_value = `BPB_VERSION_VALUE;
    end
  end

  // Read data and the error response are registered from the setup phase, so no
  // combinational path runs from paddr to prdata. They are loaded on every
  // cycle with psel high, and from the reset state while rst_n is low, so an
  // access held through a reset returns reset values in the first cycle after it.
  reg  [31:0] read_data_reg;
  reg         read_error_reg;
  wire        read_error = (kind == KIND_NONE) || (pwrite && (kind == KIND_RO));
  always @(posedge clk) begin
    if (psel) begin
      read_error_reg <= read_error;
      if (pwrite || read_error) begin
        read_data_reg <= 32'd0;
      end else if (!rst_n) begin
        read_data_reg <= reset_value;
      end else begin
        read_data_reg <= read_value;
      end
    end
  end

  always @(*) begin
    prdata  = read_data_reg;
    pslverr = access && read_error_reg;
  end

  // pprot carries no meaning for this block
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_pprot = ^pprot;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
