// APB4 registers, configuration commit, counters and interrupt of the SSB synchronizer.
// The slave has no wait states, and pready is low only in reset, so an access
// held through a reset completes in the first cycle after it. A commit checks
// the shadow configuration and copies it to the active one in the cycle of the
// CMD write. The counters and interrupt bits follow the event pulses of the other units.
`include "bss_defs.vh"

module bss_regs (
    input  wire                         clk,
    input  wire                         rst_n,
    // APB4
    input  wire                         psel,
    input  wire                         penable,
    input  wire                         pwrite,
    // Bits 1:0 of paddr select nothing, accesses are whole words
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      `BSS_ADDR_W-1:0] paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    // No register has a field above bit 20, so byte 3 is never written
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                 31:0] pwdata,
    input  wire [                  3:0] pstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    // pprot carries no meaning for this block
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                  2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [                 31:0] prdata,
    output wire                         pready,
    output wire                         pslverr,
    output wire                         irq,
    // configuration
    output wire [       `BSS_CFG_W-1:0] cfg_active,
    output wire [       `BSS_GEN_W-1:0] cfg_gen,
    output wire                         flush_req,
    // events and state of the other units
    input  wire [      `BSS_TIME_W-1:0] sample_time,
    input  wire                         ev_sample,
    input  wire                         ev_rate_err,
    input  wire                         ev_segment,
    input  wire                         ev_cand,
    input  wire                         ev_drop,
    input  wire                         ev_record,
    input  wire [    `BSS_STATUS_W-1:0] ev_status,
    input  wire                         ev_flush_done,
    input  wire [`BSS_CAND_LEVEL_W-1:0] cand_level,
    input  wire                         flushing,
    input  wire                         busy
);

  localparam ADDR_W = `BSS_ADDR_W;
  localparam GEN_W = `BSS_GEN_W;
  localparam IRQ_W = `BSS_IRQ_W;
  localparam CNT_W = `BSS_CNT_W;
  localparam THRESH_W = `BSS_THRESH_W;
  localparam LMAX_W = `BSS_LMAX_W;
  localparam WINDOW_W = `BSS_WINDOW_W;
  localparam ADVANCE_W = `BSS_ADVANCE_W;
  localparam REASON_W = `BSS_REASON_W;
  localparam SEQS = `BSS_NUM_NID2;
  localparam TIME_HI_W = `BSS_TIME_W - 32;

  // Counters
  localparam NUM_COUNTERS = `BSS_NUM_COUNTERS;
  localparam CNT_SAMPLES = 0;
  localparam CNT_CAND = 1;
  localparam CNT_DROP = 2;
  localparam CNT_DETECTED = 3;
  localparam CNT_NO_SSS = 4;
  localparam CNT_NO_DMRS = 5;
  localparam CNT_OVERRUN = 6;
  localparam CNT_TRUNC = 7;
  localparam CNT_FLUSHED = 8;
  localparam CNT_RATE_ERR = 9;
  localparam CNT_SEGMENTS = 10;

  // Register kinds
  localparam KIND_NONE = 2'd0;
  localparam KIND_RO = 2'd1;
  localparam KIND_RW = 2'd2;
  localparam KIND_WO = 2'd3;

  localparam [LMAX_W-1:0] LMAX_BAD = 2'd3;
  localparam [WINDOW_W-1:0] WINDOW_MIN = `BSS_WINDOW_MIN;
  localparam [ADVANCE_W-1:0] ADVANCE_MAX = `BSS_ADVANCE_MAX;

  integer index;

  // APB access phase, ignored in reset
  wire access = rst_n && psel && penable;
  wire [ADDR_W-1:0] word_addr = {paddr[ADDR_W-1:2], 2'b00};

  assign pready = rst_n;

  // Address decode
  reg [1:0] kind;

  always @(*) begin
    case (word_addr)
      `BSS_REG_ID, `BSS_REG_VERSION, `BSS_REG_STATUS, `BSS_REG_TIME_LO, `BSS_REG_TIME_HI,
      `BSS_REG_CFG_ACT, `BSS_REG_T_PSS_ACT, `BSS_REG_T_SSS_ACT, `BSS_REG_T_DMRS_ACT,
      `BSS_REG_CNT_SAMPLES, `BSS_REG_CNT_CAND, `BSS_REG_CNT_DROP, `BSS_REG_CNT_DETECTED,
      `BSS_REG_CNT_NO_SSS, `BSS_REG_CNT_NO_DMRS, `BSS_REG_CNT_OVERRUN, `BSS_REG_CNT_TRUNC,
      `BSS_REG_CNT_FLUSHED, `BSS_REG_CNT_RATE_ERR, `BSS_REG_CNT_SEGMENTS:
      kind = KIND_RO;
      `BSS_REG_IRQ_STATUS, `BSS_REG_IRQ_ENABLE, `BSS_REG_CFG, `BSS_REG_T_PSS, `BSS_REG_T_SSS,
      `BSS_REG_T_DMRS:
      kind = KIND_RW;
      `BSS_REG_CMD: kind = KIND_WO;
      default: kind = KIND_NONE;
    endcase
  end

  wire access_error = (kind == KIND_NONE) || (pwrite && (kind == KIND_RO));
  wire write_ok = access && pwrite && !access_error;
  wire read_ok = access && !pwrite && !access_error;

  wire wr_irq_status = write_ok && (word_addr == `BSS_REG_IRQ_STATUS) && pstrb[0];
  wire wr_irq_enable = write_ok && (word_addr == `BSS_REG_IRQ_ENABLE) && pstrb[0];
  wire wr_cmd = write_ok && (word_addr == `BSS_REG_CMD) && pstrb[0];
  wire wr_cfg = write_ok && (word_addr == `BSS_REG_CFG);
  wire wr_t_pss = write_ok && (word_addr == `BSS_REG_T_PSS);
  wire wr_t_sss = write_ok && (word_addr == `BSS_REG_T_SSS);
  wire wr_t_dmrs = write_ok && (word_addr == `BSS_REG_T_DMRS);
  wire rd_time_lo = read_ok && (word_addr == `BSS_REG_TIME_LO);

  wire cmd_commit = wr_cmd && pwdata[`BSS_CMD_COMMIT];
  wire cmd_flush = wr_cmd && pwdata[`BSS_CMD_FLUSH];
  wire cmd_clear = wr_cmd && pwdata[`BSS_CMD_CLEAR];

  // Byte-wise write of a 16-bit threshold
  function [THRESH_W-1:0] write_half;
    input [THRESH_W-1:0] old_value;
    input [THRESH_W-1:0] new_value;
    input [1:0] strobe;
    begin
      write_half[7:0]  = strobe[0] ? new_value[7:0] : old_value[7:0];
      write_half[15:8] = strobe[1] ? new_value[15:8] : old_value[15:8];
    end
  endfunction

  // Shadow configuration
  reg shadow_enable_reg;
  reg [LMAX_W-1:0] shadow_lmax_reg;
  reg [SEQS-1:0] shadow_mask_reg;
  reg [WINDOW_W-1:0] shadow_window_reg;
  reg [ADVANCE_W-1:0] shadow_advance_reg;
  reg [THRESH_W-1:0] shadow_t_pss_reg;
  reg [THRESH_W-1:0] shadow_t_sss_reg;
  reg [THRESH_W-1:0] shadow_t_dmrs_reg;

  localparam [31:0] RST_CFG = `BSS_RST_CFG;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_enable_reg  <= RST_CFG[`BSS_CFGR_ENABLE];
      shadow_lmax_reg    <= RST_CFG[`BSS_CFGR_LMAX];
      shadow_mask_reg    <= RST_CFG[`BSS_CFGR_NID2_MASK];
      shadow_window_reg  <= RST_CFG[`BSS_CFGR_WINDOW];
      shadow_advance_reg <= RST_CFG[`BSS_CFGR_ADVANCE];
      shadow_t_pss_reg   <= `BSS_RST_T_PSS;
      shadow_t_sss_reg   <= `BSS_RST_T_SSS;
      shadow_t_dmrs_reg  <= `BSS_RST_T_DMRS;
    end else begin
      if (wr_cfg && pstrb[0]) begin
        shadow_enable_reg <= pwdata[`BSS_CFGR_ENABLE];
        shadow_lmax_reg   <= pwdata[`BSS_CFGR_LMAX];
        shadow_mask_reg   <= pwdata[`BSS_CFGR_NID2_MASK];
      end
      if (wr_cfg && pstrb[1]) begin
        shadow_window_reg <= pwdata[`BSS_CFGR_WINDOW];
      end
      if (wr_cfg && pstrb[2]) begin
        shadow_advance_reg <= pwdata[`BSS_CFGR_ADVANCE];
      end
      if (wr_t_pss) shadow_t_pss_reg <= write_half(shadow_t_pss_reg, pwdata[15:0], pstrb[1:0]);
      if (wr_t_sss) shadow_t_sss_reg <= write_half(shadow_t_sss_reg, pwdata[15:0], pstrb[1:0]);
      if (wr_t_dmrs) shadow_t_dmrs_reg <= write_half(shadow_t_dmrs_reg, pwdata[15:0], pstrb[1:0]);
    end
  end

  wire [31:0] shadow_cfg_word;

  assign shadow_cfg_word[`BSS_CFGR_ENABLE] = shadow_enable_reg;
  assign shadow_cfg_word[3] = 1'b0;
  assign shadow_cfg_word[`BSS_CFGR_LMAX] = shadow_lmax_reg;
  assign shadow_cfg_word[`BSS_CFGR_NID2_MASK] = shadow_mask_reg;
  assign shadow_cfg_word[7] = 1'b0;
  assign shadow_cfg_word[`BSS_CFGR_WINDOW] = shadow_window_reg;
  assign shadow_cfg_word[15:14] = 2'd0;
  assign shadow_cfg_word[`BSS_CFGR_ADVANCE] = shadow_advance_reg;
  assign shadow_cfg_word[31:21] = 11'd0;

  // Commit check, lowest code first
  reg [REASON_W-1:0] check_reason;

  always @(*) begin
    if (shadow_lmax_reg == LMAX_BAD) begin
      check_reason = `BSS_REASON_LMAX;
    end else if (shadow_window_reg < WINDOW_MIN) begin
      check_reason = `BSS_REASON_WINDOW;
    end else if (shadow_advance_reg > ADVANCE_MAX) begin
      check_reason = `BSS_REASON_ADVANCE;
    end else begin
      check_reason = {REASON_W{1'b0}};
    end
  end

  wire commit_pass = cmd_commit && (check_reason == {REASON_W{1'b0}});
  wire commit_refuse = cmd_commit && (check_reason != {REASON_W{1'b0}});

  // Active configuration and generation
  reg [31:0] active_cfg_word_reg;
  reg [THRESH_W-1:0] active_t_pss_reg;
  reg [THRESH_W-1:0] active_t_sss_reg;
  reg [THRESH_W-1:0] active_t_dmrs_reg;
  reg [GEN_W-1:0] gen_reg;
  reg refused_reg;
  reg [REASON_W-1:0] reason_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_cfg_word_reg <= RST_CFG;
      active_t_pss_reg    <= `BSS_RST_T_PSS;
      active_t_sss_reg    <= `BSS_RST_T_SSS;
      active_t_dmrs_reg   <= `BSS_RST_T_DMRS;
      gen_reg             <= {GEN_W{1'b0}};
      refused_reg         <= 1'b0;
      reason_reg          <= {REASON_W{1'b0}};
    end else if (commit_pass) begin
      active_cfg_word_reg <= shadow_cfg_word;
      active_t_pss_reg    <= shadow_t_pss_reg;
      active_t_sss_reg    <= shadow_t_sss_reg;
      active_t_dmrs_reg   <= shadow_t_dmrs_reg;
      gen_reg             <= gen_reg + 1'b1;
      refused_reg         <= 1'b0;
      reason_reg          <= {REASON_W{1'b0}};
    end else if (commit_refuse) begin
      refused_reg <= 1'b1;
      reason_reg  <= check_reason;
    end
  end

  assign cfg_active[`BSS_CFG_ENABLE] = active_cfg_word_reg[`BSS_CFGR_ENABLE];
  assign cfg_active[`BSS_CFG_LMAX] = active_cfg_word_reg[`BSS_CFGR_LMAX];
  assign cfg_active[`BSS_CFG_NID2_MASK] = active_cfg_word_reg[`BSS_CFGR_NID2_MASK];
  assign cfg_active[`BSS_CFG_WINDOW] = active_cfg_word_reg[`BSS_CFGR_WINDOW];
  assign cfg_active[`BSS_CFG_ADVANCE] = active_cfg_word_reg[`BSS_CFGR_ADVANCE];
  assign cfg_active[`BSS_CFG_T_PSS] = active_t_pss_reg;
  assign cfg_active[`BSS_CFG_T_SSS] = active_t_sss_reg;
  assign cfg_active[`BSS_CFG_T_DMRS] = active_t_dmrs_reg;
  assign cfg_gen = gen_reg;

  // Flush request
  reg flush_req_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_req_reg <= 1'b0;
    end else begin
      flush_req_reg <= cmd_flush;
    end
  end

  assign flush_req = flush_req_reg;

  // Sample time latch
  reg [TIME_HI_W-1:0] time_hi_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      time_hi_reg <= {TIME_HI_W{1'b0}};
    end else if (rd_time_lo) begin
      time_hi_reg <= sample_time[`BSS_TIME_W-1:32];
    end
  end

  // Counter events
  wire record_detected = ev_record && (ev_status == `BSS_ST_DETECTED);
  wire record_no_sss = ev_record && (ev_status == `BSS_ST_NO_SSS);
  wire record_no_dmrs = ev_record && (ev_status == `BSS_ST_NO_DMRS);
  wire record_overrun = ev_record && (ev_status == `BSS_ST_OVERRUN);
  wire record_trunc = ev_record && (ev_status == `BSS_ST_TRUNCATED);
  wire record_flushed = ev_record && (ev_status == `BSS_ST_FLUSHED);

  wire [NUM_COUNTERS-1:0] count_event;

  assign count_event[CNT_SAMPLES]  = ev_sample;
  assign count_event[CNT_CAND]     = ev_cand;
  assign count_event[CNT_DROP]     = ev_drop;
  assign count_event[CNT_DETECTED] = record_detected;
  assign count_event[CNT_NO_SSS]   = record_no_sss;
  assign count_event[CNT_NO_DMRS]  = record_no_dmrs;
  assign count_event[CNT_OVERRUN]  = record_overrun;
  assign count_event[CNT_TRUNC]    = record_trunc;
  assign count_event[CNT_FLUSHED]  = record_flushed;
  assign count_event[CNT_RATE_ERR] = ev_rate_err;
  assign count_event[CNT_SEGMENTS] = ev_segment;

  // Delayed counter clear
  //
  // We apply a clear at the end of the cycle after the CMD write to keep the
  // APB inputs off the counters, which are too wide to be loaded from them in
  // one cycle. The counters then restart from the events of the write cycle
  // and of the cycle after it. No access phase can fall in that cycle, so a
  // read sees the same value as with an immediate clear.
  reg clear_pending_reg;
  reg [NUM_COUNTERS-1:0] clear_event_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_pending_reg <= 1'b0;
      clear_event_reg   <= {NUM_COUNTERS{1'b0}};
    end else begin
      clear_pending_reg <= cmd_clear;
      clear_event_reg   <= count_event;
    end
  end

  // Counters
  reg [CNT_W-1:0] counter_reg[0:NUM_COUNTERS-1];

  always @(posedge clk) begin
    for (index = 0; index < NUM_COUNTERS; index = index + 1) begin
      if (!rst_n) begin
        counter_reg[index] <= {CNT_W{1'b0}};
      end else if (clear_pending_reg) begin
        counter_reg[index] <= {{(CNT_W - 1) {1'b0}}, clear_event_reg[index]} +
            {{(CNT_W - 1) {1'b0}}, count_event[index]};
      end else if (count_event[index]) begin
        counter_reg[index] <= counter_reg[index] + 1'b1;
      end
    end
  end

  // Interrupt, a set wins over a clear in the same cycle
  reg  [IRQ_W-1:0] irq_status_reg;
  reg  [IRQ_W-1:0] irq_enable_reg;
  wire [IRQ_W-1:0] irq_set;
  wire [IRQ_W-1:0] irq_clear = wr_irq_status ? pwdata[IRQ_W-1:0] : {IRQ_W{1'b0}};

  assign irq_set[`BSS_IRQ_RECORD]     = ev_record;
  assign irq_set[`BSS_IRQ_DETECTED]   = record_detected;
  assign irq_set[`BSS_IRQ_DROP]       = ev_drop;
  assign irq_set[`BSS_IRQ_OVERRUN]    = record_overrun;
  assign irq_set[`BSS_IRQ_TRUNCATED]  = record_trunc;
  assign irq_set[`BSS_IRQ_RATE_ERR]   = ev_rate_err;
  assign irq_set[`BSS_IRQ_COMMIT_ERR] = commit_refuse;
  assign irq_set[`BSS_IRQ_FLUSH_DONE] = ev_flush_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_enable_reg <= {IRQ_W{1'b0}};
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_set;
      if (wr_irq_enable) irq_enable_reg <= pwdata[IRQ_W-1:0];
    end
  end

  assign irq = rst_n && |(irq_status_reg & irq_enable_reg);

  // Read data
  wire [31:0] status_word;

  assign status_word[`BSS_STAT_GEN] = gen_reg;
  assign status_word[`BSS_STAT_REFUSED] = refused_reg;
  assign status_word[`BSS_STAT_REASON] = reason_reg;
  assign status_word[7] = 1'b0;
  assign status_word[`BSS_STAT_FLUSHING] = flushing;
  assign status_word[`BSS_STAT_BUSY] = busy;
  assign status_word[15:10] = 6'd0;
  assign status_word[`BSS_STAT_CAND_LEVEL] = cand_level;
  assign status_word[31:21] = 11'd0;

  reg [31:0] read_value;

  always @(*) begin
    case (word_addr)
      `BSS_REG_ID:           read_value = `BSS_ID_VALUE;
      `BSS_REG_VERSION:      read_value = `BSS_VERSION_VALUE;
      `BSS_REG_IRQ_STATUS:   read_value = {{(32 - IRQ_W) {1'b0}}, irq_status_reg};
      `BSS_REG_IRQ_ENABLE:   read_value = {{(32 - IRQ_W) {1'b0}}, irq_enable_reg};
      `BSS_REG_STATUS:       read_value = status_word;
      `BSS_REG_TIME_LO:      read_value = sample_time[31:0];
      `BSS_REG_TIME_HI:      read_value = {{(32 - TIME_HI_W) {1'b0}}, time_hi_reg};
      `BSS_REG_CFG:          read_value = shadow_cfg_word;
      `BSS_REG_T_PSS:        read_value = {16'd0, shadow_t_pss_reg};
      `BSS_REG_T_SSS:        read_value = {16'd0, shadow_t_sss_reg};
      `BSS_REG_T_DMRS:       read_value = {16'd0, shadow_t_dmrs_reg};
      `BSS_REG_CFG_ACT:      read_value = active_cfg_word_reg;
      `BSS_REG_T_PSS_ACT:    read_value = {16'd0, active_t_pss_reg};
      `BSS_REG_T_SSS_ACT:    read_value = {16'd0, active_t_sss_reg};
      `BSS_REG_T_DMRS_ACT:   read_value = {16'd0, active_t_dmrs_reg};
      `BSS_REG_CNT_SAMPLES:  read_value = counter_reg[CNT_SAMPLES];
      `BSS_REG_CNT_CAND:     read_value = counter_reg[CNT_CAND];
      `BSS_REG_CNT_DROP:     read_value = counter_reg[CNT_DROP];
      `BSS_REG_CNT_DETECTED: read_value = counter_reg[CNT_DETECTED];
      `BSS_REG_CNT_NO_SSS:   read_value = counter_reg[CNT_NO_SSS];
      `BSS_REG_CNT_NO_DMRS:  read_value = counter_reg[CNT_NO_DMRS];
      `BSS_REG_CNT_OVERRUN:  read_value = counter_reg[CNT_OVERRUN];
      `BSS_REG_CNT_TRUNC:    read_value = counter_reg[CNT_TRUNC];
      `BSS_REG_CNT_FLUSHED:  read_value = counter_reg[CNT_FLUSHED];
      `BSS_REG_CNT_RATE_ERR: read_value = counter_reg[CNT_RATE_ERR];
      `BSS_REG_CNT_SEGMENTS: read_value = counter_reg[CNT_SEGMENTS];
      default:               read_value = 32'd0;
    endcase
  end

  assign prdata  = read_ok ? read_value : 32'd0;
  assign pslverr = access && access_error;

endmodule
