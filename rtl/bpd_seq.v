// Occasion and job sequencer of the PDCCH decoder
// Each occasion slot keeps its occasion's progress, and an age matrix keeps
// the acceptance order. The oldest slot that still has jobs to issue feeds the
// front end one job at a time, and the core that gets it is chosen when the
// job starts. Buffers, slots, aborts and the outcome reports to bpd_post all
// follow from the per-slot flags.

`include "bpd_defs.vh"

module bpd_seq (
    input  wire                                         clk,
    input  wire                                         rst_n,
    // occasions from bpd_ingest
    input  wire                                         occ_start,
    input  wire [                       `BPD_OCC_W-1:0] occ_start_slot,
    input  wire                                         occ_start_buf,
    input  wire                                         occ_end,
    input  wire [                       `BPD_OCC_W-1:0] occ_end_slot,
    input  wire [                       `BPD_MAL_W-1:0] occ_end_reason,
    input  wire                                         occ_end_aborted,
    output wire [                `BPD_NUM_CCE_BUFS-1:0] buf_release,
    // slots and abort of bpd_regs
    input  wire [           `BPD_NUM_OCC*`BPD_OS_W-1:0] os_flat,
    input  wire [                     `BPD_NUM_OCC-1:0] os_owned,
    input  wire                                         abort_valid,
    input  wire [                       `BPD_CTX_W-1:0] abort_ctx,
    output wire [                     `BPD_NUM_OCC-1:0] occ_release,
    // expansion and job table of bpd_search
    input  wire                                         exp_done,
    input  wire                                         exp_done_buf,
    input  wire [                   `BPD_JOB_CNT_W-1:0] exp_jobs,
    input  wire [                  `BPD_PAIR_CNT_W-1:0] exp_skipped,
    input  wire [                  `BPD_PAIR_CNT_W-1:0] exp_merged,
    input  wire [`BPD_NUM_CCE_BUFS*`BPD_PAIR_CNT_W-1:0] exp_live_skipped_flat,
    input  wire [`BPD_NUM_CCE_BUFS*`BPD_PAIR_CNT_W-1:0] exp_live_merged_flat,
    output wire [                `BPD_NUM_CCE_BUFS-1:0] exp_cancel,
    output wire                                         job_rd_buf,
    output wire [                       `BPD_JOB_W-1:0] job_rd_idx,
    input  wire [                        `BPD_JD_W-1:0] job_rd_jd,
    // front end
    output wire                                         fe_start,
    output wire                                         fe_core,
    output wire [                        `BPD_JD_W-1:0] fe_jd,
    input  wire                                         fz_done,
    input  wire                                         rr_done,
    // cores
    output wire [                   `BPD_NUM_CORES-1:0] ld_done,
    input  wire [                   `BPD_NUM_CORES-1:0] core_ld_ready,
    input  wire [                   `BPD_NUM_CORES-1:0] core_idle,
    output wire                                         cancel_valid,
    output wire [                     `BPD_NUM_OCC-1:0] cancel_occ,
    input  wire [                   `BPD_NUM_CORES-1:0] core_drop,
    input  wire [        `BPD_NUM_CORES*`BPD_OCC_W-1:0] core_drop_slot_flat,
    // bpd_post
    output wire                                         post_occ_push,
    output wire [                       `BPD_OCC_W-1:0] post_occ_slot,
    output wire                                         post_info_valid,
    output wire [                       `BPD_OCC_W-1:0] post_info_slot,
    output wire [                   `BPD_JOB_CNT_W-1:0] post_info_jobs,
    output wire [                  `BPD_PAIR_CNT_W-1:0] post_info_skipped,
    output wire [                  `BPD_PAIR_CNT_W-1:0] post_info_merged,
    output wire [                       `BPD_MAL_W-1:0] post_info_reason,
    output wire [     `BPD_NUM_OCC*`BPD_PAIR_CNT_W-1:0] live_skipped_flat,
    output wire [     `BPD_NUM_OCC*`BPD_PAIR_CNT_W-1:0] live_merged_flat,
    input  wire                                         job_done,
    input  wire [                       `BPD_OCC_W-1:0] job_done_slot,
    input  wire                                         rec_sent,
    input  wire [                       `BPD_OCC_W-1:0] rec_sent_slot
);

  localparam SLOTS = `BPD_NUM_OCC;
  localparam CORES = `BPD_NUM_CORES;
  localparam BUFS = `BPD_NUM_CCE_BUFS;
  localparam CNT_W = `BPD_JOB_CNT_W;
  localparam PAIR_W = `BPD_PAIR_CNT_W;
  localparam OCC_W = `BPD_OCC_W;
  localparam JD_W = `BPD_JD_W;
  localparam DROPS_W = $clog2(CORES + 1);
  // A core's ld_ready and idle may be registered, so they are trusted again
  // only from the third cycle after its ld_done.
  localparam [1:0] SETTLE_CYCLES = 2'd2;

  integer                   s;
  integer                   j;

  // Slot state
  reg     [      SLOTS-1:0] active_reg;
  reg     [      SLOTS-1:0] ended_reg;
  reg     [      SLOTS-1:0] expanded_reg;
  reg     [      SLOTS-1:0] malformed_reg;
  reg     [      SLOTS-1:0] aborted_reg;
  reg     [      SLOTS-1:0] info_sent_reg;
  reg     [      SLOTS-1:0] rec_sent_reg;
  reg     [      SLOTS-1:0] buf_held_reg;
  reg     [      SLOTS-1:0] buf_reg;
  reg     [ `BPD_MAL_W-1:0] reason_reg                            [0:SLOTS-1];
  reg     [      CNT_W-1:0] jobs_reg                              [0:SLOTS-1];
  reg     [      CNT_W-1:0] issued_reg                            [0:SLOTS-1];
  reg     [      CNT_W-1:0] outstanding_reg                       [0:SLOTS-1];
  reg     [     PAIR_W-1:0] skipped_reg                           [0:SLOTS-1];
  reg     [     PAIR_W-1:0] merged_reg                            [0:SLOTS-1];
  // older_reg[SLOTS * i + k] is set when slot i was accepted before slot k
  reg     [SLOTS*SLOTS-1:0] older_reg;

  // Front end
  reg                       fe_busy_reg;
  reg                       fe_core_reg;
  reg     [      OCC_W-1:0] fe_slot_reg;
  reg     [       JD_W-1:0] fe_jd_reg;
  reg                       fz_seen_reg;
  reg                       rr_seen_reg;
  reg                       fe_start_reg;
  reg     [      CORES-1:0] ld_done_reg;
  reg     [            1:0] settle_reg;

  // Registered outputs
  reg     [       BUFS-1:0] buf_release_reg;
  reg     [       BUFS-1:0] exp_cancel_reg;
  reg     [      SLOTS-1:0] occ_release_reg;
  reg                       cancel_valid_reg;
  reg     [      SLOTS-1:0] cancel_occ_reg;
  reg                       push_reg;
  reg     [      OCC_W-1:0] push_slot_reg;
  reg                       info_valid_reg;
  reg     [      OCC_W-1:0] info_slot_reg;
  reg     [      CNT_W-1:0] info_jobs_reg;
  reg     [     PAIR_W-1:0] info_skipped_reg;
  reg     [     PAIR_W-1:0] info_merged_reg;
  reg     [ `BPD_MAL_W-1:0] info_reason_reg;

  // Abort, one cycle after the CMD write so that a first beat of the write
  // cycle already owns its slot and snapshot
  reg                       abort_q_reg;
  reg     [ `BPD_CTX_W-1:0] abort_ctx_q_reg;

  reg     [      SLOTS-1:0] abort_hit;
  reg     [      SLOTS-1:0] start_hit;
  reg     [      SLOTS-1:0] end_hit;
  reg     [      SLOTS-1:0] exp_hit;
  reg     [      SLOTS-1:0] ready;
  reg     [      SLOTS-1:0] pending;
  reg     [      SLOTS-1:0] head;
  reg     [      SLOTS-1:0] fe_reading;
  reg     [      SLOTS-1:0] buf_free;
  reg     [      SLOTS-1:0] slot_free;
  reg     [      SLOTS-1:0] info_ready;
  reg     [      SLOTS-1:0] info_pick;
  reg     [      SLOTS-1:0] cancel_search;
  reg     [      OCC_W-1:0] head_slot;
  reg     [      OCC_W-1:0] info_slot;
  wire    [    DROPS_W-1:0] core_drops                            [0:SLOTS-1];

  wire    [      SLOTS-1:0] aborted_now = aborted_reg | abort_hit;

  // Slot events
  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      abort_hit[s] = abort_q_reg && active_reg[s] && os_owned[s] && !rec_sent_reg[s]
          && (os_flat[s*`BPD_OS_W+:`BPD_CTX_W] == abort_ctx_q_reg);
      start_hit[s] = occ_start && (occ_start_slot == s[OCC_W-1:0]);
      end_hit[s] = occ_end && (occ_end_slot == s[OCC_W-1:0]) && active_reg[s];
      exp_hit[s] = exp_done && buf_held_reg[s] && !expanded_reg[s] && (buf_reg[s] == exp_done_buf);
    end
  end

  // Cancelled jobs that the cores drop without a result
  function [DROPS_W-1:0] drops_of;
    input [CORES-1:0] drop;
    input [CORES*OCC_W-1:0] drop_slot_flat;
    input [OCC_W-1:0] slot;
    integer core;
    begin
      drops_of = {DROPS_W{1'b0}};
      for (core = 0; core < CORES; core = core + 1) begin
        if (drop[core] && (drop_slot_flat[core*OCC_W+:OCC_W] == slot)) begin
          drops_of = drops_of + 1'b1;
        end
      end
    end
  endfunction

  // Issue order
  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      ready[s] = expanded_reg[s] && ended_reg[s] && !malformed_reg[s] && info_sent_reg[s];
      pending[s] = active_reg[s] && !aborted_now[s] && !(ended_reg[s] && malformed_reg[s])
          && !(ready[s] && (issued_reg[s] == jobs_reg[s]));
    end
    for (s = 0; s < SLOTS; s = s + 1) begin
      head[s] = pending[s];
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (pending[j] && older_reg[j*SLOTS+s]) head[s] = 1'b0;
      end
    end
    head_slot = {OCC_W{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (head[s]) head_slot = s[OCC_W-1:0];
    end
  end

  // Core choice, an idle core first and core 0 on a tie
  wire [CORES-1:0] core_avail = (settle_reg == 2'd0) ? core_ld_ready : {CORES{1'b0}};
  wire [CORES-1:0] core_fresh = core_avail & core_idle;
  wire choose_core = core_fresh[0] ? 1'b0 : core_fresh[1] ? 1'b1 : !core_avail[0];

  wire issue = (|head) && ready[head_slot] && !fe_busy_reg && (|core_avail);
  // The issued count reaches 64 only when nothing is left to read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CNT_W-1:0] head_issued = issued_reg[head_slot];
  /* verilator lint_on UNUSEDSIGNAL */

  assign job_rd_buf = buf_reg[head_slot];
  assign job_rd_idx = head_issued[`BPD_JOB_W-1:0];

  // The slot and job number of the descriptor are ours, whatever the table holds.
  reg [JD_W-1:0] issue_jd;
  always @(*) begin
    issue_jd              = job_rd_jd;
    issue_jd[`BPD_JD_OCC] = head_slot;
    issue_jd[`BPD_JD_JOB] = job_rd_idx;
  end

  // Front-end completion
  wire fz_now = fz_seen_reg || fz_done;
  wire rr_now = rr_seen_reg || rr_done;
  wire fe_finish = fe_busy_reg && fz_now && rr_now;
  wire fe_drop = fe_finish && aborted_now[fe_slot_reg];
  wire fe_load = fe_finish && !fe_drop;

  // Releases and reports
  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      fe_reading[s] = fe_busy_reg && (fe_slot_reg == s[OCC_W-1:0]) && !rr_seen_reg;
      buf_free[s] = buf_held_reg[s] && ended_reg[s] && !fe_reading[s]
          && (aborted_now[s] || malformed_reg[s]
              || (expanded_reg[s] && (issued_reg[s] == jobs_reg[s])));
      slot_free[s] = active_reg[s] && rec_sent_reg[s] && ended_reg[s] && !buf_held_reg[s]
          && (outstanding_reg[s] == {CNT_W{1'b0}}) && !(fe_busy_reg && (fe_slot_reg == s[OCC_W-1:0]));
      info_ready[s] = active_reg[s] && ended_reg[s] && !info_sent_reg[s] && !aborted_now[s]
          && (malformed_reg[s] || expanded_reg[s]);
      // A malformed or aborted occasion stops its expansion, unless the
      // expansion ends in this very cycle.
      cancel_search[s] = buf_held_reg[s] && !expanded_reg[s] && !exp_hit[s]
          && ((abort_hit[s] && !aborted_reg[s])
              || (end_hit[s] && !aborted_now[s] && !occ_end_aborted
                  && (occ_end_reason != `BPD_MAL_NONE)));
    end
    info_pick = {SLOTS{1'b0}};
    info_slot = {OCC_W{1'b0}};
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (info_ready[s]) begin
        info_pick = {SLOTS{1'b0}};
        info_pick[s] = 1'b1;
        info_slot = s[OCC_W-1:0];
      end
    end
  end

  // Slot state
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg    <= {SLOTS{1'b0}};
      ended_reg     <= {SLOTS{1'b0}};
      expanded_reg  <= {SLOTS{1'b0}};
      malformed_reg <= {SLOTS{1'b0}};
      aborted_reg   <= {SLOTS{1'b0}};
      info_sent_reg <= {SLOTS{1'b0}};
      rec_sent_reg  <= {SLOTS{1'b0}};
      buf_held_reg  <= {SLOTS{1'b0}};
      buf_reg       <= {SLOTS{1'b0}};
      older_reg     <= {SLOTS * SLOTS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        reason_reg[s]      <= `BPD_MAL_NONE;
        jobs_reg[s]        <= {CNT_W{1'b0}};
        issued_reg[s]      <= {CNT_W{1'b0}};
        outstanding_reg[s] <= {CNT_W{1'b0}};
        skipped_reg[s]     <= {PAIR_W{1'b0}};
        merged_reg[s]      <= {PAIR_W{1'b0}};
      end
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (start_hit[s]) begin
          active_reg[s]      <= 1'b1;
          ended_reg[s]       <= 1'b0;
          expanded_reg[s]    <= 1'b0;
          malformed_reg[s]   <= 1'b0;
          aborted_reg[s]     <= 1'b0;
          info_sent_reg[s]   <= 1'b0;
          rec_sent_reg[s]    <= 1'b0;
          buf_held_reg[s]    <= 1'b1;
          buf_reg[s]         <= occ_start_buf;
          reason_reg[s]      <= `BPD_MAL_NONE;
          jobs_reg[s]        <= {CNT_W{1'b0}};
          issued_reg[s]      <= {CNT_W{1'b0}};
          outstanding_reg[s] <= {CNT_W{1'b0}};
          skipped_reg[s]     <= {PAIR_W{1'b0}};
          merged_reg[s]      <= {PAIR_W{1'b0}};
          for (j = 0; j < SLOTS; j = j + 1) begin
            older_reg[s*SLOTS+j] <= 1'b0;
            if (j != s) older_reg[j*SLOTS+s] <= 1'b1;
          end
        end else begin
          if (abort_hit[s]) aborted_reg[s] <= 1'b1;

          if (end_hit[s]) begin
            ended_reg[s] <= 1'b1;
            if (!occ_end_aborted && (occ_end_reason != `BPD_MAL_NONE)) begin
              malformed_reg[s] <= 1'b1;
              reason_reg[s]    <= occ_end_reason;
            end
          end

          // Counts so far follow the buffer until the expansion ends or the
          // occasion is aborted.
          if (exp_hit[s]) begin
            expanded_reg[s] <= 1'b1;
            jobs_reg[s]     <= exp_jobs;
            skipped_reg[s]  <= exp_skipped;
            merged_reg[s]   <= exp_merged;
          end else if (buf_held_reg[s] && !expanded_reg[s] && !aborted_now[s]) begin
            skipped_reg[s] <= exp_live_skipped_flat[buf_reg[s]*PAIR_W+:PAIR_W];
            merged_reg[s]  <= exp_live_merged_flat[buf_reg[s]*PAIR_W+:PAIR_W];
          end

          if (info_pick[s]) info_sent_reg[s] <= 1'b1;
          if (issue && head[s]) issued_reg[s] <= issued_reg[s] + 1'b1;

          outstanding_reg[s] <= outstanding_reg[s]
              + {{(CNT_W - 1) {1'b0}}, issue && head[s]}
              - {{(CNT_W - 1) {1'b0}}, job_done && (job_done_slot == s[OCC_W-1:0])}
              - {{(CNT_W - 1) {1'b0}}, fe_drop && (fe_slot_reg == s[OCC_W-1:0])}
              - {{(CNT_W - DROPS_W) {1'b0}}, core_drops[s]};

          if (rec_sent && (rec_sent_slot == s[OCC_W-1:0])) rec_sent_reg[s] <= 1'b1;
          if (buf_free[s]) buf_held_reg[s] <= 1'b0;
          if (slot_free[s]) active_reg[s] <= 1'b0;
        end
      end
    end
  end

  // Front end
  always @(posedge clk) begin
    if (!rst_n) begin
      fe_busy_reg  <= 1'b0;
      fe_core_reg  <= 1'b0;
      fe_slot_reg  <= {OCC_W{1'b0}};
      fe_jd_reg    <= {JD_W{1'b0}};
      fz_seen_reg  <= 1'b0;
      rr_seen_reg  <= 1'b0;
      fe_start_reg <= 1'b0;
      ld_done_reg  <= {CORES{1'b0}};
      settle_reg   <= 2'd0;
    end else begin
      fe_start_reg <= issue;
      ld_done_reg  <= {CORES{1'b0}};
      if (issue) begin
        fe_busy_reg <= 1'b1;
        fe_core_reg <= choose_core;
        fe_slot_reg <= head_slot;
        fe_jd_reg   <= issue_jd;
        fz_seen_reg <= 1'b0;
        rr_seen_reg <= 1'b0;
      end else if (fe_busy_reg) begin
        if (fz_done) fz_seen_reg <= 1'b1;
        if (rr_done) rr_seen_reg <= 1'b1;
        if (fe_finish) fe_busy_reg <= 1'b0;
      end
      if (fe_load) begin
        ld_done_reg[fe_core_reg] <= 1'b1;
        settle_reg <= SETTLE_CYCLES;
      end else if (settle_reg != 2'd0) begin
        settle_reg <= settle_reg - 2'd1;
      end
    end
  end

  // Outputs to the neighbours
  always @(posedge clk) begin
    if (!rst_n) begin
      abort_q_reg      <= 1'b0;
      abort_ctx_q_reg  <= {`BPD_CTX_W{1'b0}};
      buf_release_reg  <= {BUFS{1'b0}};
      exp_cancel_reg   <= {BUFS{1'b0}};
      occ_release_reg  <= {SLOTS{1'b0}};
      cancel_valid_reg <= 1'b0;
      cancel_occ_reg   <= {SLOTS{1'b0}};
      push_reg         <= 1'b0;
      push_slot_reg    <= {OCC_W{1'b0}};
      info_valid_reg   <= 1'b0;
      info_slot_reg    <= {OCC_W{1'b0}};
      info_jobs_reg    <= {CNT_W{1'b0}};
      info_skipped_reg <= {PAIR_W{1'b0}};
      info_merged_reg  <= {PAIR_W{1'b0}};
      info_reason_reg  <= `BPD_MAL_NONE;
    end else begin
      abort_q_reg      <= abort_valid;
      abort_ctx_q_reg  <= abort_ctx;
      cancel_valid_reg <= |abort_hit;
      cancel_occ_reg   <= abort_hit;
      occ_release_reg  <= slot_free;
      push_reg         <= occ_start;
      push_slot_reg    <= occ_start_slot;
      buf_release_reg  <= {BUFS{1'b0}};
      exp_cancel_reg   <= {BUFS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (buf_free[s]) buf_release_reg[buf_reg[s]] <= 1'b1;
        if (cancel_search[s]) exp_cancel_reg[buf_reg[s]] <= 1'b1;
      end
      info_valid_reg <= |info_pick;
      info_slot_reg  <= info_slot;
      if (malformed_reg[info_slot]) begin
        info_jobs_reg    <= {CNT_W{1'b0}};
        info_skipped_reg <= {PAIR_W{1'b0}};
        info_merged_reg  <= {PAIR_W{1'b0}};
        info_reason_reg  <= reason_reg[info_slot];
      end else begin
        info_jobs_reg    <= jobs_reg[info_slot];
        info_skipped_reg <= skipped_reg[info_slot];
        info_merged_reg  <= merged_reg[info_slot];
        info_reason_reg  <= `BPD_MAL_NONE;
      end
    end
  end

  genvar g;

  // Continuous, so the count is known from time zero even when no core ever
  // drops, where an always block would wait for an input event and stay unknown
  // in a four-state simulation
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_core_drops
      assign core_drops[g] = drops_of(core_drop, core_drop_slot_flat, g[OCC_W-1:0]);
    end
  endgenerate
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_live
      assign live_skipped_flat[g*PAIR_W+:PAIR_W] = skipped_reg[g];
      assign live_merged_flat[g*PAIR_W+:PAIR_W]  = merged_reg[g];
    end
  endgenerate

  assign buf_release       = buf_release_reg;
  assign exp_cancel        = exp_cancel_reg;
  assign occ_release       = occ_release_reg;
  assign fe_start          = fe_start_reg;
  assign fe_core           = fe_core_reg;
  assign fe_jd             = fe_jd_reg;
  assign ld_done           = ld_done_reg;
  assign cancel_valid      = cancel_valid_reg;
  assign cancel_occ        = cancel_occ_reg;
  assign post_occ_push     = push_reg;
  assign post_occ_slot     = push_slot_reg;
  assign post_info_valid   = info_valid_reg;
  assign post_info_slot    = info_slot_reg;
  assign post_info_jobs    = info_jobs_reg;
  assign post_info_skipped = info_skipped_reg;
  assign post_info_merged  = info_merged_reg;
  assign post_info_reason  = info_reason_reg;

endmodule
