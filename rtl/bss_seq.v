// Job sequencer of the SSB synchronizer
// We hold one candidate at a time and issue it as a job to the FFT on a free
// grid half. Every job keeps a track on its half until its record is built,
// so at most two jobs are in flight and their records follow candidate order.
// A flush ends everything whose record has not entered the record queue, and
// the records of killed FFT jobs leave without waiting for the FFT to drain.

`include "bss_defs.vh"

module bss_seq (
    input  wire                         clk,
    input  wire                         rst_n,
    // candidate queue of bss_peak
    input  wire                         cand_valid,
    output wire                         cand_ready,
    input  wire [      `BSS_CAND_W-1:0] cand_data,
    input  wire [`BSS_CAND_LEVEL_W-1:0] cand_level,
    input  wire                         seg_change,
    input  wire [       `BSS_IDX_W-1:0] seg_start,
    input  wire                         flush_req,
    // FFT
    output wire                         job_valid,
    input  wire                         job_ready,
    output wire [       `BSS_JOB_W-1:0] job_data,
    output wire                         fft_flush,
    input  wire                         fft_done,
    input  wire [    `BSS_FFT_ST_W-1:0] fft_status,
    output wire [     `BSS_OWNER_W-1:0] grid_owner0,
    output wire [     `BSS_OWNER_W-1:0] grid_owner1,
    // SSS and DMRS
    output wire                         sss_start,
    output wire                         sss_half,
    output wire [                  1:0] sss_nid2,
    output wire [    `BSS_THRESH_W-1:0] sss_t_sss,
    output wire                         sss_abort,
    input  wire                         sss_done,
    input  wire [   `BSS_SSS_RES_W-1:0] sss_result,
    output wire                         dmrs_start,
    output wire                         dmrs_half,
    output wire [       `BSS_NID_W-1:0] dmrs_nid,
    output wire [    `BSS_THRESH_W-1:0] dmrs_t_dmrs,
    output wire                         dmrs_abort,
    input  wire                         dmrs_done,
    input  wire [  `BSS_DMRS_RES_W-1:0] dmrs_result,
    // records
    output wire                         m_axis_tvalid,
    input  wire                         m_axis_tready,
    output wire [  `BSS_REC_BEAT_W-1:0] m_axis_tdata,
    output wire                         m_axis_tlast,
    // events and status
    output wire                         ev_record,
    output wire [    `BSS_STATUS_W-1:0] ev_status,
    output wire                         ev_flush_done,
    output wire                         flushing,
    output wire                         busy
);

  localparam CAND_W = `BSS_CAND_W;
  localparam IDX_W = `BSS_IDX_W;
  localparam LEVEL_W = `BSS_CAND_LEVEL_W;
  localparam STATUS_W = `BSS_STATUS_W;
  localparam OWNER_W = `BSS_OWNER_W;
  localparam SSS_W = `BSS_SSS_RES_W;
  localparam DMRS_W = `BSS_DMRS_RES_W;
  localparam NID_W = `BSS_NID_W;
  localparam BEAT_W = `BSS_REC_BEAT_W;
  localparam [IDX_W-1:0] SPAN_LAST = `BSS_JOB_SPAN - 1;
  localparam SPAN_LOW_W = 11;
  localparam SPAN_HIGH_W = IDX_W - SPAN_LOW_W;

  // Track states, one track per grid half
  localparam TRK_W = 3;
  localparam [TRK_W-1:0] TRK_FFT = 3'd0;
  localparam [TRK_W-1:0] TRK_WAIT = 3'd1;
  localparam [TRK_W-1:0] TRK_SSS = 3'd2;
  localparam [TRK_W-1:0] TRK_DMRS = 3'd3;
  localparam [TRK_W-1:0] TRK_END = 3'd4;

  // FFT engine states
  localparam FFT_W = 2;
  localparam [FFT_W-1:0] FFT_IDLE = 2'd0;
  localparam [FFT_W-1:0] FFT_OFFER = 2'd1;
  localparam [FFT_W-1:0] FFT_RUN = 2'd2;

  // Back-end states
  localparam BE_W = 2;
  localparam [BE_W-1:0] BE_IDLE = 2'd0;
  localparam [BE_W-1:0] BE_SSS = 2'd1;
  localparam [BE_W-1:0] BE_DMRS = 2'd2;

  localparam [STATUS_W-1:0] ST_DETECTED = `BSS_ST_DETECTED;
  localparam [STATUS_W-1:0] ST_NO_SSS = `BSS_ST_NO_SSS;
  localparam [STATUS_W-1:0] ST_NO_DMRS = `BSS_ST_NO_DMRS;
  localparam [STATUS_W-1:0] ST_OVERRUN = `BSS_ST_OVERRUN;
  localparam [STATUS_W-1:0] ST_TRUNCATED = `BSS_ST_TRUNCATED;
  localparam [STATUS_W-1:0] ST_FLUSHED = `BSS_ST_FLUSHED;

  integer h;

  // Held candidate
  reg hold_valid_reg;
  reg [CAND_W-1:0] hold_cand_reg;
  reg [IDX_W-1:0] hold_w_reg;
  reg hold_trunc_reg;
  reg hold_flush_reg;
  reg hold_late_reg;
  reg [IDX_W-1:0] late_start_reg;
  reg [SPAN_HIGH_W-1:0] hold_w_next_reg;

  // Tracks
  reg [1:0] trk_valid_reg;
  reg [TRK_W-1:0] trk_state_reg[0:1];
  reg [STATUS_W-1:0] trk_status_reg[0:1];
  reg [CAND_W-1:0] trk_cand_reg[0:1];
  reg [SSS_W-1:0] trk_sss_reg[0:1];
  reg [DMRS_W-1:0] trk_dmrs_reg[0:1];
  reg [NID_W-1:0] trk_nid_reg[0:1];
  reg trk_head_reg;
  reg last_half_reg;

  // FFT engine
  reg [FFT_W-1:0] fft_state_reg;
  reg fft_half_reg;
  reg [`BSS_JOB_W-1:0] job_data_reg;
  reg [SPAN_HIGH_W-1:0] job_w_next_reg;
  reg fft_kill_reg;
  reg fft_flush_sent_reg;
  reg fft_flush_reg;

  // Back end
  reg [BE_W-1:0] be_state_reg;
  reg be_half_reg;
  reg sss_start_reg;
  reg sss_half_reg;
  reg [1:0] sss_nid2_reg;
  reg [`BSS_THRESH_W-1:0] sss_t_sss_reg;
  reg sss_abort_reg;
  reg dmrs_start_reg;
  reg dmrs_half_reg;
  reg [NID_W-1:0] dmrs_nid_reg;
  reg [`BSS_THRESH_W-1:0] dmrs_t_dmrs_reg;
  reg dmrs_abort_reg;

  // Flush
  reg [LEVEL_W-1:0] flush_count_reg;
  reg flushing_reg;

  wire recq_full;
  wire recq_flushed;

  // Candidate intake
  assign cand_ready = rst_n & ~hold_valid_reg;
  wire cand_take = cand_valid & cand_ready;

  wire [LEVEL_W-1:0] flush_base = flush_req ? cand_level : flush_count_reg;
  wire take_flushed = cand_take & (flush_base != {LEVEL_W{1'b0}});
  wire [LEVEL_W-1:0] flush_count_next = flush_base - {{(LEVEL_W - 1) {1'b0}}, take_flushed};

  // (c - w) mod 2^32 <= SPAN_LAST
  // Only the low 11 bits are subtracted. The high part of the difference is
  // zero when the high part of c equals that of w, or that plus one after a
  // borrow. We register the high part of w plus one along with w, so no carry
  // runs all 32 bits.
  function in_span;
    input [IDX_W-1:0] start;
    input [IDX_W-1:0] w;
    input [SPAN_HIGH_W-1:0] w_next;
    reg [SPAN_LOW_W:0] low_dist;
    reg high_zero;
    begin
      low_dist = {1'b0, start[SPAN_LOW_W-1:0]} - {1'b0, w[SPAN_LOW_W-1:0]};
      high_zero = low_dist[SPAN_LOW_W] ? (start[IDX_W-1:SPAN_LOW_W] == w_next) :
          (start[IDX_W-1:SPAN_LOW_W] == w[IDX_W-1:SPAN_LOW_W]);
      in_span = high_zero && (low_dist[SPAN_LOW_W-1:0] <= SPAN_LAST[SPAN_LOW_W-1:0]);
    end
  endfunction

  // Window start w and its high part plus one
  wire [IDX_W-1:0] cand_timing = cand_data[`BSS_CAND_TIMING];
  wire [SPAN_LOW_W:0] cand_w_low = {1'b0, cand_timing[SPAN_LOW_W-1:0]} -
      {{(SPAN_LOW_W + 1 - `BSS_ADVANCE_W) {1'b0}}, cand_data[`BSS_CAND_ADVANCE]};
  wire [SPAN_HIGH_W-1:0] cand_timing_high = cand_timing[IDX_W-1:SPAN_LOW_W];
  wire [SPAN_HIGH_W-1:0] cand_w_high = cand_w_low[SPAN_LOW_W] ? cand_timing_high - 1'b1 :
      cand_timing_high;
  wire [SPAN_HIGH_W-1:0] cand_w_next = cand_w_low[SPAN_LOW_W] ? cand_timing_high :
      cand_timing_high + 1'b1;
  wire [IDX_W-1:0] cand_w = {cand_w_high, cand_w_low[SPAN_LOW_W-1:0]};

  // Segment marks of the held candidate and of an offered job. A change in
  // the cycle a candidate is taken is checked one cycle later against the
  // latched start, so each compare sees a registered window start.
  wire hold_seg_hit = hold_valid_reg & seg_change & in_span(seg_start, hold_w_reg, hold_w_next_reg);
  wire hold_late_hit = hold_valid_reg & hold_late_reg &
      in_span(late_start_reg, hold_w_reg, hold_w_next_reg);
  wire offer_seg_hit = (fft_state_reg == FFT_OFFER) & ~fft_kill_reg & seg_change &
      in_span(seg_start, job_data_reg[`BSS_JOB_WSTART], job_w_next_reg);

  // Job issue
  wire hold_marked = hold_trunc_reg | hold_flush_reg | hold_seg_hit | hold_late_hit | flush_req;
  wire [1:0] half_free = ~trk_valid_reg;
  wire issue = hold_valid_reg & ~hold_marked & (fft_state_reg == FFT_IDLE) & (|half_free);
  wire issue_half = (&half_free) ? ~last_half_reg : half_free[1];
  wire job_take = (fft_state_reg == FFT_OFFER) & job_ready;
  wire fft_end = (fft_state_reg == FFT_RUN) & fft_done;
  wire fft_live_end = fft_end & ~fft_kill_reg;
  wire fft_ok = (fft_status == `BSS_FFT_OK);

  reg [STATUS_W-1:0] fft_end_status;
  always @(*) begin
    case (fft_status)
      `BSS_FFT_OVERRUN:   fft_end_status = ST_OVERRUN;
      `BSS_FFT_TRUNCATED: fft_end_status = ST_TRUNCATED;
      default:            fft_end_status = ST_FLUSHED;
    endcase
  end

  // Back-end pick, the older of the halves waiting for it
  wire head = trk_head_reg;
  wire head_waits = trk_valid_reg[head] & (trk_state_reg[head] == TRK_WAIT);
  wire other_waits = trk_valid_reg[~head] & (trk_state_reg[~head] == TRK_WAIT);
  wire be_pick = head_waits ? head : ~head;
  // An aborted SSS or DMRS is idle four cycles after the abort, and the next
  // start waits at least five for a new FFT job, so no extra gap is kept.
  wire be_start = (be_state_reg == BE_IDLE) & (head_waits | other_waits) & ~flush_req;
  wire sss_end = (be_state_reg == BE_SSS) & sss_done;
  wire dmrs_end = (be_state_reg == BE_DMRS) & dmrs_done;
  wire sss_pass = sss_result[`BSS_SSS_PASS];
  wire dmrs_pass = dmrs_result[`BSS_DMRS_PASS];
  wire [`BSS_NID1_W-1:0] sss_nid1 = sss_result[`BSS_SSS_NID1];
  wire [1:0] be_nid2 = trk_cand_reg[be_half_reg][`BSS_CAND_NID2];
  wire [NID_W-1:0] sss_nid = {sss_nid1, 1'b0} + {1'b0, sss_nid1} + {{(NID_W - 2) {1'b0}}, be_nid2};

  // Record build, in candidate order and never in the cycle of a flush
  wire head_final = trk_valid_reg[head] & (trk_state_reg[head] == TRK_END);
  wire hold_final = hold_valid_reg & ~(|trk_valid_reg) & (hold_trunc_reg | hold_flush_reg);
  wire build_ok = ~flush_req & ~recq_full;
  wire trk_build = build_ok & head_final;
  wire hold_build = build_ok & hold_final;
  wire build = trk_build | hold_build;

  // The record leaves out the thresholds, advance and mark of the candidate
  // and the pass bits, which the status already carries.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CAND_W-1:0] rec_cand = trk_build ? trk_cand_reg[head] : hold_cand_reg;
  wire [SSS_W-1:0] rec_sss = trk_sss_reg[head];
  wire [DMRS_W-1:0] rec_dmrs = trk_dmrs_reg[head];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NID_W-1:0] rec_nid = trk_nid_reg[head];
  wire [STATUS_W-1:0] rec_status = trk_build ? trk_status_reg[head] :
      hold_flush_reg ? ST_FLUSHED : ST_TRUNCATED;

  wire rec_has_sss = (rec_status == ST_NO_SSS) | (rec_status == ST_NO_DMRS) |
      (rec_status == ST_DETECTED);
  wire rec_has_dmrs = (rec_status == ST_NO_DMRS) | (rec_status == ST_DETECTED);
  wire rec_detected = (rec_status == ST_DETECTED);
  wire rec_lmax4 = (rec_cand[`BSS_CAND_LMAX] == `BSS_LMAX_4);
  wire [`BSS_IBAR_W-1:0] rec_ibar = rec_dmrs[`BSS_DMRS_IBAR];

  reg [BEAT_W-1:0] beat0;
  reg [BEAT_W-1:0] beat1;
  always @(*) begin
    beat0 = {BEAT_W{1'b0}};
    beat1 = {BEAT_W{1'b0}};

    // Candidate fields
    beat0[`BSS_REC_STATUS] = rec_status;
    beat0[`BSS_REC_GEN] = rec_cand[`BSS_CAND_GEN];
    beat0[`BSS_REC_TAG] = rec_cand[`BSS_CAND_TAG];
    beat0[`BSS_REC_LMAX] = rec_cand[`BSS_CAND_LMAX];
    beat0[`BSS_REC_NID2] = rec_cand[`BSS_CAND_NID2];
    beat0[`BSS_REC_CAND_NUM] = rec_cand[`BSS_CAND_NUM];
    beat0[`BSS_REC_TIMING] = rec_cand[`BSS_CAND_TIMING];
    beat0[`BSS_REC_COARSE] = rec_cand[`BSS_CAND_COARSE];
    beat1[`BSS_REC_PSS_METRIC] = rec_cand[`BSS_CAND_PSS_METRIC];
    beat1[`BSS_REC_PSS_ENERGY] = rec_cand[`BSS_CAND_PSS_ENERGY];

    // SSS tried
    if (rec_has_sss) begin
      beat1[`BSS_REC_SSS_METRIC] = rec_sss[`BSS_SSS_METRIC];
      beat1[`BSS_REC_SSS_NORM]   = rec_sss[`BSS_SSS_NORM];
      beat1[`BSS_REC_SSS_POWER]  = rec_sss[`BSS_SSS_POWER];
    end

    // SSS passed, DMRS tried
    if (rec_has_dmrs) begin
      beat0[`BSS_REC_NID1] = rec_sss[`BSS_SSS_NID1];
      beat0[`BSS_REC_NID] = rec_nid;
      beat0[`BSS_REC_FINE] = rec_sss[`BSS_SSS_FINE];
      beat1[`BSS_REC_SSS_COH] = rec_sss[`BSS_SSS_COH];
      beat1[`BSS_REC_DMRS_BEST] = rec_dmrs[`BSS_DMRS_BEST];
      beat1[`BSS_REC_DMRS_SECOND] = rec_dmrs[`BSS_DMRS_SECOND];
    end

    // Detected
    if (rec_detected) begin
      beat0[`BSS_REC_IBAR] = rec_ibar;
      beat0[`BSS_REC_ISSB] = rec_lmax4 ? {1'b0, rec_ibar[1:0]} : rec_ibar;
      beat0[`BSS_REC_NHF]  = rec_lmax4 & rec_ibar[2];
    end
  end

  // Held candidate
  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
      hold_trunc_reg <= 1'b0;
      hold_flush_reg <= 1'b0;
      hold_late_reg  <= 1'b0;
    end else begin
      if (cand_take) begin
        hold_valid_reg <= 1'b1;
        hold_trunc_reg <= cand_data[`BSS_CAND_TRUNC];
        hold_flush_reg <= take_flushed;
        hold_late_reg  <= seg_change;
      end else begin
        if (issue | hold_build) begin
          hold_valid_reg <= 1'b0;
        end
        hold_trunc_reg <= hold_trunc_reg | hold_seg_hit | hold_late_hit;
        hold_flush_reg <= hold_flush_reg | (flush_req & hold_valid_reg);
        hold_late_reg  <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (cand_take) begin
      hold_cand_reg   <= cand_data;
      hold_w_reg      <= cand_w;
      hold_w_next_reg <= cand_w_next;
      late_start_reg  <= seg_start;
    end
  end

  // FFT engine
  always @(posedge clk) begin
    if (!rst_n) begin
      fft_state_reg      <= FFT_IDLE;
      fft_half_reg       <= 1'b0;
      fft_kill_reg       <= 1'b0;
      fft_flush_sent_reg <= 1'b0;
      fft_flush_reg      <= 1'b0;
      last_half_reg      <= 1'b1;
    end else begin
      fft_flush_reg <= 1'b0;
      case (fft_state_reg)
        FFT_IDLE: begin
          if (issue) begin
            fft_state_reg      <= FFT_OFFER;
            fft_half_reg       <= issue_half;
            last_half_reg      <= issue_half;
            fft_kill_reg       <= 1'b0;
            fft_flush_sent_reg <= 1'b0;
          end
        end
        FFT_OFFER: begin
          if (job_take) begin
            fft_state_reg <= FFT_RUN;
          end
          fft_kill_reg <= fft_kill_reg | offer_seg_hit | flush_req;
        end
        FFT_RUN: begin
          if (fft_done) begin
            fft_state_reg <= FFT_IDLE;
          end else if ((fft_kill_reg | flush_req) & ~fft_flush_sent_reg) begin
            fft_flush_reg      <= 1'b1;
            fft_flush_sent_reg <= 1'b1;
          end
          fft_kill_reg <= fft_kill_reg | (flush_req & ~fft_done);
        end
        default: fft_state_reg <= FFT_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      job_data_reg <= {
        issue_half, hold_cand_reg[`BSS_CAND_COARSE], hold_cand_reg[`BSS_CAND_ADVANCE], hold_w_reg
      };
      job_w_next_reg <= hold_w_next_reg;
    end
  end

  // Back end
  always @(posedge clk) begin
    if (!rst_n) begin
      be_state_reg   <= BE_IDLE;
      be_half_reg    <= 1'b0;
      sss_start_reg  <= 1'b0;
      sss_abort_reg  <= 1'b0;
      dmrs_start_reg <= 1'b0;
      dmrs_abort_reg <= 1'b0;
    end else begin
      sss_start_reg  <= 1'b0;
      sss_abort_reg  <= 1'b0;
      dmrs_start_reg <= 1'b0;
      dmrs_abort_reg <= 1'b0;
      case (be_state_reg)
        BE_IDLE: begin
          if (be_start) begin
            be_state_reg  <= BE_SSS;
            be_half_reg   <= be_pick;
            sss_start_reg <= 1'b1;
          end
        end
        BE_SSS: begin
          if (flush_req) begin
            be_state_reg  <= BE_IDLE;
            sss_abort_reg <= ~sss_done;
          end else if (sss_done) begin
            be_state_reg   <= sss_pass ? BE_DMRS : BE_IDLE;
            dmrs_start_reg <= sss_pass;
          end
        end
        BE_DMRS: begin
          if (flush_req) begin
            be_state_reg   <= BE_IDLE;
            dmrs_abort_reg <= ~dmrs_done;
          end else if (dmrs_done) begin
            be_state_reg <= BE_IDLE;
          end
        end
        default: be_state_reg <= BE_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (be_start) begin
      sss_half_reg  <= be_pick;
      sss_nid2_reg  <= trk_cand_reg[be_pick][`BSS_CAND_NID2];
      sss_t_sss_reg <= trk_cand_reg[be_pick][`BSS_CAND_T_SSS];
    end
    if (sss_end) begin
      dmrs_half_reg   <= be_half_reg;
      dmrs_nid_reg    <= sss_nid;
      dmrs_t_dmrs_reg <= trk_cand_reg[be_half_reg][`BSS_CAND_T_DMRS];
    end
  end

  // Track control
  reg [1:0] trk_valid_next;
  always @(*) begin
    trk_valid_next = trk_valid_reg;
    if (trk_build) trk_valid_next[head] = 1'b0;
    if (issue) trk_valid_next[issue_half] = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      trk_valid_reg <= 2'b00;
      trk_head_reg  <= 1'b0;
      for (h = 0; h < 2; h = h + 1) begin
        trk_state_reg[h]  <= TRK_END;
        trk_status_reg[h] <= {STATUS_W{1'b0}};
      end
    end else begin
      trk_valid_reg <= trk_valid_next;
      if (trk_valid_next[0] ^ trk_valid_next[1]) begin
        trk_head_reg <= trk_valid_next[1];
      end
      for (h = 0; h < 2; h = h + 1) begin
        if (issue && issue_half == h[0]) begin
          trk_state_reg[h]  <= TRK_FFT;
          trk_status_reg[h] <= {STATUS_W{1'b0}};
        end else if (flush_req && trk_valid_reg[h]) begin
          trk_state_reg[h]  <= TRK_END;
          trk_status_reg[h] <= ST_FLUSHED;
        end else begin
          case (trk_state_reg[h])
            TRK_FFT: begin
              if (offer_seg_hit && fft_half_reg == h[0]) begin
                trk_state_reg[h]  <= TRK_END;
                trk_status_reg[h] <= ST_TRUNCATED;
              end else if (fft_live_end && fft_half_reg == h[0]) begin
                trk_state_reg[h]  <= fft_ok ? TRK_WAIT : TRK_END;
                trk_status_reg[h] <= fft_end_status;
              end
            end
            TRK_WAIT: begin
              if (be_start && be_pick == h[0]) begin
                trk_state_reg[h] <= TRK_SSS;
              end
            end
            TRK_SSS: begin
              if (sss_end) begin
                trk_state_reg[h]  <= sss_pass ? TRK_DMRS : TRK_END;
                trk_status_reg[h] <= ST_NO_SSS;
              end
            end
            TRK_DMRS: begin
              if (dmrs_end) begin
                trk_state_reg[h]  <= TRK_END;
                trk_status_reg[h] <= dmrs_pass ? ST_DETECTED : ST_NO_DMRS;
              end
            end
            default: trk_state_reg[h] <= TRK_END;
          endcase
        end
      end
    end
  end

  // Track data
  always @(posedge clk) begin
    for (h = 0; h < 2; h = h + 1) begin
      if (issue && issue_half == h[0]) begin
        trk_cand_reg[h] <= hold_cand_reg;
        trk_sss_reg[h]  <= {SSS_W{1'b0}};
        trk_dmrs_reg[h] <= {DMRS_W{1'b0}};
        trk_nid_reg[h]  <= {NID_W{1'b0}};
      end else begin
        if (sss_end && be_half_reg == h[0]) begin
          trk_sss_reg[h] <= sss_result;
          trk_nid_reg[h] <= sss_nid;
        end
        if (dmrs_end && be_half_reg == h[0]) begin
          trk_dmrs_reg[h] <= dmrs_result;
        end
      end
    end
  end

  // Flush progress: a flush ends once none of what it marked is left
  wire hold_flushed = hold_valid_reg & hold_flush_reg;
  wire trk0_flushed = trk_valid_reg[0] & (trk_state_reg[0] == TRK_END) &
      (trk_status_reg[0] == ST_FLUSHED);
  wire trk1_flushed = trk_valid_reg[1] & (trk_state_reg[1] == TRK_END) &
      (trk_status_reg[1] == ST_FLUSHED);
  wire flush_pending = (flush_count_reg != {LEVEL_W{1'b0}}) | hold_flushed | trk0_flushed |
      trk1_flushed | recq_flushed;
  wire flush_done = flushing_reg & ~flush_pending;

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_count_reg <= {LEVEL_W{1'b0}};
      flushing_reg    <= 1'b0;
    end else begin
      flush_count_reg <= flush_count_next;
      flushing_reg    <= flush_req | (flushing_reg & flush_pending);
    end
  end

  // Record queue
  bss_seq_recq u_recq (
      .clk           (clk),
      .rst_n         (rst_n),
      .push          (build),
      .push_record   ({beat1, beat0}),
      .push_status   (rec_status),
      .full          (recq_full),
      .flushed_queued(recq_flushed),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tlast  (m_axis_tlast),
      .ev_record     (ev_record),
      .ev_status     (ev_status)
  );

  // Grid owners follow the back-end tracks
  wire [OWNER_W-1:0] owner0 = (trk_valid_reg[0] & (trk_state_reg[0] == TRK_SSS)) ?
      `BSS_OWNER_SSS : (trk_valid_reg[0] & (trk_state_reg[0] == TRK_DMRS)) ?
      `BSS_OWNER_DMRS : `BSS_OWNER_FFT;
  wire [OWNER_W-1:0] owner1 = (trk_valid_reg[1] & (trk_state_reg[1] == TRK_SSS)) ?
      `BSS_OWNER_SSS : (trk_valid_reg[1] & (trk_state_reg[1] == TRK_DMRS)) ?
      `BSS_OWNER_DMRS : `BSS_OWNER_FFT;

  assign job_valid     = rst_n & (fft_state_reg == FFT_OFFER);
  assign job_data      = job_data_reg;
  assign fft_flush     = fft_flush_reg;
  assign grid_owner0   = owner0;
  assign grid_owner1   = owner1;
  assign sss_start     = sss_start_reg;
  assign sss_half      = sss_half_reg;
  assign sss_nid2      = sss_nid2_reg;
  assign sss_t_sss     = sss_t_sss_reg;
  assign sss_abort     = sss_abort_reg;
  assign dmrs_start    = dmrs_start_reg;
  assign dmrs_half     = dmrs_half_reg;
  assign dmrs_nid      = dmrs_nid_reg;
  assign dmrs_t_dmrs   = dmrs_t_dmrs_reg;
  assign dmrs_abort    = dmrs_abort_reg;
  assign ev_flush_done = flush_done;
  assign flushing      = flushing_reg;
  assign busy          = (fft_state_reg != FFT_IDLE) | (|trk_valid_reg);

endmodule
