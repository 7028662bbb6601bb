// Peak picker of the SSB synchronizer.
// Each lag runs through three stages: the metrics and the threshold product,
// their sums, and then the detection test with the three peak searches. A
// report waits in its sequence's slot until the CORDIC takes P = C2 conj(C1),
// and the angle that comes back completes the candidate for the queue.
`include "bss_defs.vh"

module bss_peak (
    input  wire                                   clk,
    input  wire                                   rst_n,
    // lags of bss_pss
    input  wire                                   corr_valid,
    input  wire [                 `BSS_IDX_W-1:0] corr_index,
    input  wire                                   corr_tested,
    input  wire                                   corr_restart,
    input  wire [                 `BSS_GEN_W-1:0] corr_gen,
    input  wire [               `BSS_TUSER_W-1:0] corr_tag,
    input  wire [`BSS_NUM_NID2*2*`BSS_CORR_W-1:0] corr_c1,
    input  wire [`BSS_NUM_NID2*2*`BSS_CORR_W-1:0] corr_c2,
    input  wire [              `BSS_ENERGY_W-1:0] corr_energy,
    // configuration of bss_regs
    input  wire [                 `BSS_CFG_W-1:0] cfg_active,
    input  wire [                 `BSS_GEN_W-1:0] cfg_gen,
    // CORDIC, client A
    output wire                                   cordic_valid,
    output wire [           `BSS_CORDIC_IN_W-1:0] cordic_x,
    output wire [           `BSS_CORDIC_IN_W-1:0] cordic_y,
    input  wire                                   cordic_done,
    input  wire [               `BSS_ANGLE_W-1:0] cordic_angle,
    // segments of bss_ingest
    input  wire                                   seg_change,
    input  wire [                 `BSS_IDX_W-1:0] seg_start,
    // candidates
    output wire                                   cand_valid,
    input  wire                                   cand_ready,
    output wire [                `BSS_CAND_W-1:0] cand_data,
    output wire [          `BSS_CAND_LEVEL_W-1:0] cand_level,
    output wire                                   ev_cand,
    output wire                                   ev_drop
);

  localparam SEQS = `BSS_NUM_NID2;
  localparam IDX_W = `BSS_IDX_W;
  localparam GEN_W = `BSS_GEN_W;
  localparam TAG_W = `BSS_TUSER_W;
  localparam PART_W = `BSS_CORR_W;
  localparam CPLX_W = 2 * PART_W;
  localparam ALL_W = SEQS * CPLX_W;
  localparam ENERGY_W = `BSS_ENERGY_W;
  localparam METRIC_W = `BSS_METRIC_W;
  localparam HALF_W = METRIC_W - 1;
  localparam THRESH_W = `BSS_THRESH_W;
  localparam TEST_W = METRIC_W + `BSS_T_PSS_FRAC;
  localparam CMETRIC_W = `BSS_CMETRIC_W;
  localparam CAND_W = `BSS_CAND_W;
  localparam IN_W = `BSS_CORDIC_IN_W;
  localparam PROD_W = 2 * PART_W;
  localparam WINDOW_W = `BSS_WINDOW_W;
  localparam ADVANCE_W = `BSS_ADVANCE_W;
  localparam LMAX_W = `BSS_LMAX_W;
  localparam [IDX_W-1:0] LAG_TO_START = `BSS_LAG_TO_START;
  localparam [IDX_W-1:0] LAST_OFFSET = `BSS_JOB_SPAN - 1;
  localparam [ENERGY_W-1:0] ENERGY_FLOOR = `BSS_ENERGY_FLOOR;

  // The energy product is formed in two halves of the energy
  localparam E_LO_W = 14;
  localparam E_HI_W = ENERGY_W - E_LO_W;
  localparam TE_LO_W = E_LO_W + THRESH_W;
  localparam TE_HI_W = E_HI_W + THRESH_W;

  // P in two halves of C1
  localparam C1_LOW_W = 9;
  localparam C1_HIGH_W = PART_W - C1_LOW_W;
  localparam LOW_SUM_W = PART_W + C1_LOW_W + 1;
  localparam HIGH_SUM_W = PART_W + C1_HIGH_W + 1;

  // Search configuration carried with a lag: enable, mask, W, then the
  // snapshot fields Lmax, advance, T_sss, T_dmrs and generation
  localparam SNAP_W = LMAX_W + ADVANCE_W + 2 * THRESH_W + GEN_W;
  localparam LCFG_W = 1 + SEQS + WINDOW_W + SNAP_W;

  // Candidate fields before the angle: sequence, timing, compressed metric
  // and energy, snapshot, tag and mark
  localparam INFO_W = 2 + IDX_W + 2 * CMETRIC_W + SNAP_W + TAG_W + 1;
  localparam INFO_TIMING_MSB = INFO_W - 3;
  localparam INFO_ADVANCE_MSB = TAG_W + SNAP_W - LMAX_W;
  localparam FIFO_DEPTH = 16;
  localparam FIFO_PTR_W = 4;

  integer part_index;
  integer square_index;
  integer metric_index;
  integer search_index;
  integer best_index;
  integer report_index;
  integer issue_index;
  integer slot_index;
  integer info_index;

  // Index arithmetic modulo 2^32
  // The range checks below subtract only the low 11 bits in full, which hold
  // every offset they accept. The high parts give a zero high offset when they
  // differ by the carry of the low part, so no carry runs all 32 bits.
  localparam SPAN_LOW_W = 11;
  localparam SPAN_HIGH_W = IDX_W - SPAN_LOW_W;
  localparam [SPAN_HIGH_W-1:0] HIGH_ONE = 1;

  // start - timing + advance lies in (259 + advance, 1077]
  function spans;
    input [IDX_W-1:0] start;
    input [IDX_W-1:0] timing;
    input [ADVANCE_W-1:0] advance;
    reg [SPAN_LOW_W+1:0] low;
    reg [SPAN_HIGH_W-1:0] high;
    reg high_zero;
    begin
      low = {2'b00, start[SPAN_LOW_W-1:0]} - {2'b00, timing[SPAN_LOW_W-1:0]}
          + {{(SPAN_LOW_W + 2 - ADVANCE_W) {1'b0}}, advance};
      high = start[IDX_W-1:SPAN_LOW_W] - timing[IDX_W-1:SPAN_LOW_W];
      case (low[SPAN_LOW_W+1:SPAN_LOW_W])
        2'b00:   high_zero = (high == {SPAN_HIGH_W{1'b0}});
        2'b01:   high_zero = (high == {SPAN_HIGH_W{1'b1}});
        default: high_zero = (high == HIGH_ONE);
      endcase
      spans = high_zero && (low[SPAN_LOW_W-1:0] <= LAST_OFFSET[SPAN_LOW_W-1:0]) &&
          (low[SPAN_LOW_W-1:0] > LAG_TO_START[SPAN_LOW_W-1:0]
              + {{(SPAN_LOW_W - ADVANCE_W) {1'b0}}, advance});
    end
  endfunction

  // The low part of start - first, with a flag for a zero high part, from
  // the high part of first plus one registered beside first
  function [SPAN_LOW_W:0] near_offset;
    input [IDX_W-1:0] start;
    input [IDX_W-1:0] first;
    input [SPAN_HIGH_W-1:0] first_next;
    reg [SPAN_LOW_W:0] low;
    begin
      low = {1'b0, start[SPAN_LOW_W-1:0]} - {1'b0, first[SPAN_LOW_W-1:0]};
      near_offset[SPAN_LOW_W] = low[SPAN_LOW_W] ? (start[IDX_W-1:SPAN_LOW_W] == first_next) :
          (start[IDX_W-1:SPAN_LOW_W] == first[IDX_W-1:SPAN_LOW_W]);
      near_offset[SPAN_LOW_W-1:0] = low[SPAN_LOW_W-1:0];
    end
  endfunction

  function is_before;
    input [IDX_W-1:0] first;
    input [IDX_W-1:0] second;
    reg [IDX_W-1:0] difference;
    begin
      difference = first - second;
      is_before  = difference[IDX_W-1];
    end
  endfunction

  // Search configuration, loaded on a new generation stamp
  reg loaded_reg;
  reg [GEN_W-1:0] stamp_reg;
  reg [LCFG_W-1:0] search_cfg_reg;
  reg [THRESH_W-1:0] t_pss_reg;

  wire stamp_change = !loaded_reg || (corr_gen != stamp_reg);
  wire [LCFG_W-1:0] active_cfg = {
    cfg_active[`BSS_CFG_ENABLE],
    cfg_active[`BSS_CFG_NID2_MASK],
    cfg_active[`BSS_CFG_WINDOW],
    cfg_active[`BSS_CFG_LMAX],
    cfg_active[`BSS_CFG_ADVANCE],
    cfg_active[`BSS_CFG_T_SSS],
    cfg_active[`BSS_CFG_T_DMRS],
    cfg_gen
  };
  wire [LCFG_W-1:0] lag_cfg = stamp_change ? active_cfg : search_cfg_reg;
  wire [THRESH_W-1:0] lag_t_pss = stamp_change ? cfg_active[`BSS_CFG_T_PSS] : t_pss_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      loaded_reg <= 1'b0;
    end else if (corr_valid) begin
      loaded_reg <= 1'b1;
    end
    if (corr_valid) begin
      stamp_reg <= corr_gen;
      search_cfg_reg <= lag_cfg;
      t_pss_reg <= lag_t_pss;
    end
  end

  // Stage 1: squares and the threshold product
  reg signed [PART_W-1:0] part_re1[0:SEQS-1];
  reg signed [PART_W-1:0] part_im1[0:SEQS-1];
  reg signed [PART_W-1:0] part_re2[0:SEQS-1];
  reg signed [PART_W-1:0] part_im2[0:SEQS-1];
  reg signed [PROD_W-1:0] square_1[0:SEQS-1];
  reg signed [PROD_W-1:0] square_2[0:SEQS-1];

  always @(*) begin
    for (part_index = 0; part_index < SEQS; part_index = part_index + 1) begin
      part_re1[part_index] = corr_c1[part_index*CPLX_W+:PART_W];
      part_im1[part_index] = corr_c1[part_index*CPLX_W+PART_W+:PART_W];
      part_re2[part_index] = corr_c2[part_index*CPLX_W+:PART_W];
      part_im2[part_index] = corr_c2[part_index*CPLX_W+PART_W+:PART_W];
      square_1[part_index] = part_re1[part_index] * part_re1[part_index] + part_im1[part_index] * part_im1[part_index];
      square_2[part_index] = part_re2[part_index] * part_re2[part_index] + part_im2[part_index] * part_im2[part_index];
    end
  end

  reg s1_valid_reg;
  reg [IDX_W-1:0] s1_index_reg;
  reg s1_tested_reg;
  reg s1_restart_reg;
  reg [TAG_W-1:0] s1_tag_reg;
  reg [LCFG_W-1:0] s1_cfg_reg;
  reg [ALL_W-1:0] s1_c1_reg;
  reg [ALL_W-1:0] s1_c2_reg;
  reg [ENERGY_W-1:0] s1_energy_reg;
  reg [HALF_W-1:0] s1_square1_reg[0:SEQS-1];
  reg [HALF_W-1:0] s1_square2_reg[0:SEQS-1];
  reg [TE_LO_W-1:0] s1_te_lo_reg;
  reg [TE_HI_W-1:0] s1_te_hi_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= corr_valid;
    end
    s1_index_reg <= corr_index;
    s1_tested_reg <= corr_tested;
    s1_restart_reg <= corr_restart || stamp_change;
    s1_tag_reg <= corr_tag;
    s1_cfg_reg <= lag_cfg;
    s1_c1_reg <= corr_c1;
    s1_c2_reg <= corr_c2;
    s1_energy_reg <= corr_energy;
    for (square_index = 0; square_index < SEQS; square_index = square_index + 1) begin
      s1_square1_reg[square_index] <= square_1[square_index][HALF_W-1:0];
      s1_square2_reg[square_index] <= square_2[square_index][HALF_W-1:0];
    end
    s1_te_lo_reg <= corr_energy[E_LO_W-1:0] * lag_t_pss;
    s1_te_hi_reg <= corr_energy[ENERGY_W-1:E_LO_W] * lag_t_pss;
  end

  // Stage 2: metrics and T_pss E
  wire [ADVANCE_W-1:0] s1_advance = s1_cfg_reg[SNAP_W-LMAX_W-1-:ADVANCE_W];

  reg s2_valid_reg;
  reg [IDX_W-1:0] s2_index_reg;
  reg [IDX_W-1:0] s2_timing_reg;
  reg [IDX_W-1:0] s2_window_reg;
  reg s2_tested_reg;
  reg s2_restart_reg;
  reg [TAG_W-1:0] s2_tag_reg;
  reg [LCFG_W-1:0] s2_cfg_reg;
  reg [ALL_W-1:0] s2_c1_reg;
  reg [ALL_W-1:0] s2_c2_reg;
  reg [ENERGY_W-1:0] s2_energy_reg;
  reg s2_floor_reg;
  reg [METRIC_W-1:0] s2_metric_reg[0:SEQS-1];
  reg [TEST_W-1:0] s2_te_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
    s2_index_reg <= s1_index_reg;
    s2_timing_reg <= s1_index_reg - LAG_TO_START;
    s2_window_reg <= s1_index_reg - (LAG_TO_START + {{(IDX_W - ADVANCE_W) {1'b0}}, s1_advance});
    s2_tested_reg <= s1_tested_reg;
    s2_restart_reg <= s1_restart_reg;
    s2_tag_reg <= s1_tag_reg;
    s2_cfg_reg <= s1_cfg_reg;
    s2_c1_reg <= s1_c1_reg;
    s2_c2_reg <= s1_c2_reg;
    s2_energy_reg <= s1_energy_reg;
    s2_floor_reg <= (s1_energy_reg >= ENERGY_FLOOR);
    for (metric_index = 0; metric_index < SEQS; metric_index = metric_index + 1) begin
      s2_metric_reg[metric_index] <= {1'b0, s1_square1_reg[metric_index]} + {1'b0, s1_square2_reg[metric_index]};
    end
    s2_te_reg <= {s1_te_hi_reg, {E_LO_W{1'b0}}} + {{(TEST_W - TE_LO_W) {1'b0}}, s1_te_lo_reg};
  end

  // Stage 3: detection test and peak searches
  wire lag_enable = s2_cfg_reg[LCFG_W-1];
  wire [SEQS-1:0] lag_mask = s2_cfg_reg[LCFG_W-2-:SEQS];
  wire [WINDOW_W-1:0] lag_window = s2_cfg_reg[SNAP_W+:WINDOW_W];
  wire [SNAP_W-1:0] lag_snapshot = s2_cfg_reg[SNAP_W-1:0];

  reg [SEQS-1:0] open_reg;
  reg [IDX_W-1:0] best_timing_reg[0:SEQS-1];
  reg [IDX_W-1:0] best_window_reg[0:SEQS-1];
  reg [METRIC_W-1:0] best_metric_reg[0:SEQS-1];
  reg [ENERGY_W-1:0] best_energy_reg[0:SEQS-1];
  reg [CPLX_W-1:0] best_c1_reg[0:SEQS-1];
  reg [CPLX_W-1:0] best_c2_reg[0:SEQS-1];

  reg [SEQS-1:0] pass;
  reg [SEQS-1:0] still_open;
  reg [SEQS-1:0] take_lag;
  reg [SEQS-1:0] report;
  reg [SPAN_HIGH_W-1:0] best_timing_next_reg[0:SEQS-1];
  reg [SPAN_HIGH_W-1:0] best_window_next_reg[0:SEQS-1];
  reg [SPAN_LOW_W:0] distance[0:SEQS-1];

  always @(*) begin
    for (search_index = 0; search_index < SEQS; search_index = search_index + 1) begin
      pass[search_index] = s2_valid_reg && s2_tested_reg && lag_enable && lag_mask[search_index] && s2_floor_reg &&
          ({s2_metric_reg[search_index], {`BSS_T_PSS_FRAC{1'b0}}} > s2_te_reg);
      still_open[search_index] = open_reg[search_index] && !s2_restart_reg;
      distance[search_index] = near_offset(s2_timing_reg, best_timing_reg[search_index],
                                           best_timing_next_reg[search_index]);
      take_lag[search_index] = pass[search_index] && (!still_open[search_index] || (s2_metric_reg[search_index] > best_metric_reg[search_index]));
      report[search_index] = s2_valid_reg && still_open[search_index] && !take_lag[search_index] &&
          (distance[search_index] == {1'b1, {(SPAN_LOW_W - WINDOW_W) {1'b0}}, lag_window});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= {SEQS{1'b0}};
    end else if (s2_valid_reg) begin
      open_reg <= (still_open & ~report) | take_lag;
    end
    for (best_index = 0; best_index < SEQS; best_index = best_index + 1) begin
      if (take_lag[best_index]) begin
        best_timing_reg[best_index] <= s2_timing_reg;
        best_window_reg[best_index] <= s2_window_reg;
        best_timing_next_reg[best_index] <= s2_timing_reg[IDX_W-1:SPAN_LOW_W] + HIGH_ONE;
        best_window_next_reg[best_index] <= s2_window_reg[IDX_W-1:SPAN_LOW_W] + HIGH_ONE;
        best_metric_reg[best_index] <= s2_metric_reg[best_index];
        best_energy_reg[best_index] <= s2_energy_reg;
        best_c1_reg[best_index] <= s2_c1_reg[best_index*CPLX_W+:CPLX_W];
        best_c2_reg[best_index] <= s2_c2_reg[best_index*CPLX_W+:CPLX_W];
      end
    end
  end

  // Segment start pending for reports
  // A report made between a segment change and the arrival of that segment's
  // first lag belongs to the old segment, so it is checked against the start
  // the pulse gave. The first start is kept when two pulses come before it.
  reg seg_pend_reg;
  reg [IDX_W-1:0] seg_pend_start_reg;

  wire pend_reached = s2_valid_reg && !is_before(s2_index_reg, seg_pend_start_reg);
  wire pend_done = seg_pend_reg && pend_reached;
  wire new_reached = s2_valid_reg && !is_before(s2_index_reg, seg_start);
  wire check_pend = seg_pend_reg && !pend_reached;
  wire [IDX_W-1:0] check_start = seg_pend_reg ? seg_pend_start_reg : seg_start;

  always @(posedge clk) begin
    if (!rst_n) begin
      seg_pend_reg <= 1'b0;
    end else if (seg_change && (!seg_pend_reg || pend_done)) begin
      seg_pend_reg <= !new_reached;
    end else if (pend_done) begin
      seg_pend_reg <= 1'b0;
    end
    if (seg_change && (!seg_pend_reg || pend_done)) begin
      seg_pend_start_reg <= seg_start;
    end
  end

  // Report slots, one per sequence
  wire [CMETRIC_W-1:0] best_metric_packed[0:SEQS-1];
  wire [CMETRIC_W-1:0] best_energy_packed[0:SEQS-1];

  genvar seq;
  generate
    for (seq = 0; seq < SEQS; seq = seq + 1) begin : g_compress
      bss_compress #(
          .IN_W(METRIC_W)
      ) u_metric (
          .value(best_metric_reg[seq]),
          .compressed(best_metric_packed[seq])
      );

      bss_compress #(
          .IN_W(ENERGY_W)
      ) u_energy (
          .value(best_energy_reg[seq]),
          .compressed(best_energy_packed[seq])
      );
    end
  endgenerate

  reg [SEQS-1:0] slot_valid_reg;
  // A slot's sequence is its index, so the slots leave out the sequence field.
  reg [INFO_W-3:0] slot_info_reg[0:SEQS-1];
  reg [INFO_W-1:0] slot_info[0:SEQS-1];
  reg [CPLX_W-1:0] slot_c1_reg[0:SEQS-1];
  reg [CPLX_W-1:0] slot_c2_reg[0:SEQS-1];

  // A start at or before the lag gives an offset of at most 259 + a
  wire [SPAN_LOW_W-1:0] lag_lead = LAG_TO_START[SPAN_LOW_W-1:0] +
      {{(SPAN_LOW_W - ADVANCE_W) {1'b0}}, lag_snapshot[SNAP_W-LMAX_W-1-:ADVANCE_W]};
  reg [SPAN_LOW_W:0] pend_offset[0:SEQS-1];
  reg [SPAN_LOW_W:0] pulse_offset[0:SEQS-1];
  reg [SEQS-1:0] pend_hit;
  reg [SEQS-1:0] pulse_hit;
  reg [SEQS-1:0] report_mark;
  reg [INFO_W-1:0] report_info[0:SEQS-1];

  always @(*) begin
    for (report_index = 0; report_index < SEQS; report_index = report_index + 1) begin
      pend_offset[report_index] = near_offset(check_start, best_window_reg[report_index],
                                              best_window_next_reg[report_index]);
      pulse_offset[report_index] = near_offset(seg_start, best_window_reg[report_index],
                                               best_window_next_reg[report_index]);
      pend_hit[report_index] = pend_offset[report_index][SPAN_LOW_W] &&
          (pend_offset[report_index][SPAN_LOW_W-1:0] <= LAST_OFFSET[SPAN_LOW_W-1:0]) &&
          (pend_offset[report_index][SPAN_LOW_W-1:0] > lag_lead);
      pulse_hit[report_index] = pulse_offset[report_index][SPAN_LOW_W] &&
          (pulse_offset[report_index][SPAN_LOW_W-1:0] <= LAST_OFFSET[SPAN_LOW_W-1:0]) &&
          (pulse_offset[report_index][SPAN_LOW_W-1:0] > lag_lead);
      report_mark[report_index] = (check_pend && pend_hit[report_index]) ||
          (seg_change && pulse_hit[report_index]);
      report_info[report_index] = {
        report_index[1:0],
        best_timing_reg[report_index],
        best_metric_packed[report_index],
        best_energy_packed[report_index],
        lag_snapshot,
        s2_tag_reg,
        report_mark[report_index]
      };
    end
  end

  // Issue, lowest sequence first
  reg [1:0] issue_seq;
  wire issue = |slot_valid_reg;

  always @(*) begin
    issue_seq = 2'd0;
    for (issue_index = SEQS - 1; issue_index >= 0; issue_index = issue_index - 1) begin
      if (slot_valid_reg[issue_index]) issue_seq = issue_index[1:0];
    end
  end

  wire [SEQS-1:0] issue_hot = issue ? ({{(SEQS - 1) {1'b0}}, 1'b1} << issue_seq) : {SEQS{1'b0}};

  always @(*) begin
    for (info_index = 0; info_index < SEQS; info_index = info_index + 1) begin
      slot_info[info_index] = {info_index[1:0], slot_info_reg[info_index]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg <= {SEQS{1'b0}};
    end else begin
      slot_valid_reg <= (slot_valid_reg & ~issue_hot) | report;
    end
    for (slot_index = 0; slot_index < SEQS; slot_index = slot_index + 1) begin
      if (report[slot_index]) begin
        slot_info_reg[slot_index] <= report_info[slot_index][INFO_W-3:0];
        slot_c1_reg[slot_index]   <= best_c1_reg[slot_index];
        slot_c2_reg[slot_index]   <= best_c2_reg[slot_index];
      end else if (mark_now(slot_info[slot_index], seg_change, seg_start)) begin
        slot_info_reg[slot_index] <= {slot_info_reg[slot_index][INFO_W-3:1], 1'b1};
      end
    end
  end

  // Mark of an entry after a possible pulse, from its mark, timing and advance
  /* verilator lint_off UNUSEDSIGNAL */
  function mark_now;
    input [INFO_W-1:0] info;
    input pulse;
    input [IDX_W-1:0] start;
    begin
      mark_now = info[0] ||
          (pulse && spans(start, info[INFO_TIMING_MSB-:IDX_W], info[INFO_ADVANCE_MSB-:ADVANCE_W]));
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Request stage: P = C2 conj(C1)
  reg x1_valid_reg;
  reg [INFO_W-1:0] x1_info_reg;
  reg [CPLX_W-1:0] x1_c1_reg;
  reg [CPLX_W-1:0] x1_c2_reg;

  wire [INFO_W-1:0] issue_info = slot_info[issue_seq];

  always @(posedge clk) begin
    if (!rst_n) begin
      x1_valid_reg <= 1'b0;
    end else begin
      x1_valid_reg <= issue;
    end
    x1_info_reg <= {issue_info[INFO_W-1:1], mark_now(issue_info, seg_change, seg_start)};
    x1_c1_reg   <= slot_c1_reg[issue_seq];
    x1_c2_reg   <= slot_c2_reg[issue_seq];
  end

  wire signed [PART_W-1:0] x1_re1 = x1_c1_reg[PART_W-1:0];
  wire signed [PART_W-1:0] x1_im1 = x1_c1_reg[CPLX_W-1:PART_W];
  wire signed [PART_W-1:0] x1_re2 = x1_c2_reg[PART_W-1:0];
  wire signed [PART_W-1:0] x1_im2 = x1_c2_reg[CPLX_W-1:PART_W];

  // Products of the C1 halves, joined a cycle later
  // We split each part of C1 into a signed high half and an unsigned low half,
  // and each register adds the two products of one half. That keeps the carry
  // chains of this cycle and the next near 30 bits, which the slow corner needs.
  wire signed [C1_LOW_W:0] x1_re1_low = {1'b0, x1_re1[C1_LOW_W-1:0]};
  wire signed [C1_LOW_W:0] x1_im1_low = {1'b0, x1_im1[C1_LOW_W-1:0]};
  wire signed [C1_HIGH_W-1:0] x1_re1_high = x1_re1[PART_W-1:C1_LOW_W];
  wire signed [C1_HIGH_W-1:0] x1_im1_high = x1_im1[PART_W-1:C1_LOW_W];

  reg x2_valid_reg;
  reg signed [LOW_SUM_W-1:0] re_low_reg;
  reg signed [HIGH_SUM_W-1:0] re_high_reg;
  reg signed [LOW_SUM_W-1:0] im_low_reg;
  reg signed [HIGH_SUM_W-1:0] im_high_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      x2_valid_reg <= 1'b0;
    end else begin
      x2_valid_reg <= x1_valid_reg;
    end
    re_low_reg  <= x1_re2 * x1_re1_low + x1_im2 * x1_im1_low;
    re_high_reg <= x1_re2 * x1_re1_high + x1_im2 * x1_im1_high;
    im_low_reg  <= x1_im2 * x1_re1_low - x1_re2 * x1_im1_low;
    im_high_reg <= x1_im2 * x1_re1_high - x1_re2 * x1_im1_high;
  end

  wire signed [IN_W-1:0] re_low_wide = {{(IN_W - LOW_SUM_W) {re_low_reg[LOW_SUM_W-1]}}, re_low_reg};
  wire signed [IN_W-1:0] im_low_wide = {{(IN_W - LOW_SUM_W) {im_low_reg[LOW_SUM_W-1]}}, im_low_reg};
  wire signed [IN_W-1:0] re_high_wide = {
    {(IN_W - HIGH_SUM_W - C1_LOW_W) {re_high_reg[HIGH_SUM_W-1]}}, re_high_reg, {C1_LOW_W{1'b0}}
  };
  wire signed [IN_W-1:0] im_high_wide = {
    {(IN_W - HIGH_SUM_W - C1_LOW_W) {im_high_reg[HIGH_SUM_W-1]}}, im_high_reg, {C1_LOW_W{1'b0}}
  };
  wire signed [IN_W-1:0] product_re = re_high_wide + re_low_wide;
  wire signed [IN_W-1:0] product_im = im_high_wide + im_low_wide;

  reg cordic_valid_reg;
  reg [IN_W-1:0] cordic_x_reg;
  reg [IN_W-1:0] cordic_y_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cordic_valid_reg <= 1'b0;
    end else begin
      cordic_valid_reg <= x2_valid_reg;
    end
    cordic_x_reg <= product_re;
    cordic_y_reg <= product_im;
  end

  assign cordic_valid = cordic_valid_reg;
  assign cordic_x = cordic_x_reg;
  assign cordic_y = cordic_y_reg;

  // Candidates waiting for their angle
  reg [INFO_W-1:0] wait_info_reg[0:FIFO_DEPTH-1];
  reg [FIFO_PTR_W-1:0] wait_wr_reg;
  reg [FIFO_PTR_W-1:0] wait_rd_reg;

  integer slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_wr_reg <= {FIFO_PTR_W{1'b0}};
      wait_rd_reg <= {FIFO_PTR_W{1'b0}};
    end else begin
      if (x1_valid_reg) wait_wr_reg <= wait_wr_reg + 1'b1;
      if (cordic_done) wait_rd_reg <= wait_rd_reg + 1'b1;
    end
    for (slot = 0; slot < FIFO_DEPTH; slot = slot + 1) begin
      if (x1_valid_reg && (wait_wr_reg == slot[FIFO_PTR_W-1:0])) begin
        wait_info_reg[slot] <= {
          x1_info_reg[INFO_W-1:1], mark_now(x1_info_reg, seg_change, seg_start)
        };
      end else if (mark_now(wait_info_reg[slot], seg_change, seg_start)) begin
        wait_info_reg[slot] <= {wait_info_reg[slot][INFO_W-1:1], 1'b1};
      end
    end
  end

  // Candidate descriptor
  wire [INFO_W-1:0] done_info = wait_info_reg[wait_rd_reg];
  wire [SNAP_W-1:0] done_snapshot = done_info[TAG_W+1+:SNAP_W];
  reg  [CAND_W-1:0] new_cand;

  always @(*) begin
    new_cand = {CAND_W{1'b0}};
    new_cand[`BSS_CAND_NID2] = done_info[INFO_W-1-:2];
    new_cand[`BSS_CAND_TIMING] = done_info[INFO_W-3-:IDX_W];
    new_cand[`BSS_CAND_COARSE] = cordic_angle;
    new_cand[`BSS_CAND_PSS_METRIC] = done_info[INFO_W-3-IDX_W-:CMETRIC_W];
    new_cand[`BSS_CAND_PSS_ENERGY] = done_info[INFO_W-3-IDX_W-CMETRIC_W-:CMETRIC_W];
    {new_cand[`BSS_CAND_LMAX], new_cand[`BSS_CAND_ADVANCE], new_cand[`BSS_CAND_T_SSS],
     new_cand[`BSS_CAND_T_DMRS], new_cand[`BSS_CAND_GEN]} = done_snapshot;
    new_cand[`BSS_CAND_TAG] = done_info[TAG_W:1];
    new_cand[`BSS_CAND_TRUNC] = done_info[0];
  end

  bss_peak_queue u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (cordic_done),
      .in_data   (new_cand),
      .seg_change(seg_change),
      .seg_start (seg_start),
      .cand_valid(cand_valid),
      .cand_ready(cand_ready),
      .cand_data (cand_data),
      .cand_level(cand_level),
      .ev_cand   (ev_cand),
      .ev_drop   (ev_drop)
  );

endmodule
