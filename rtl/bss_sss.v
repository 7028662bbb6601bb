// SSS detection on one grid half
// We read the PSS and SSS symbols interleaved, smooth the PSS channel estimate
// over five subcarriers and form Z for the SSS subcarriers, which the
// correlator takes in three passes over the 336 N_ID1 hypotheses. The best
// hypothesis goes to the shared CORDIC for the fine offset and through the
// threshold test, and a test that passes starts one more pass over the SSS
// symbol for the coherent power.

`include "bss_defs.vh"

module bss_sss (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        start,
    input  wire                        half,
    input  wire [                 1:0] nid2,
    input  wire [   `BSS_THRESH_W-1:0] t_sss,
    // The unit interface names this port abort, a common C++ word.
    /* verilator lint_off SYMRSVDWORD */
    input  wire                        abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire                        done,
    output wire [  `BSS_SSS_RES_W-1:0] result,
    output wire                        rd_en,
    output wire                        rd_half,
    output wire [`BSS_GRID_ADDR_W-1:0] rd_addr,
    input  wire [`BSS_GRID_DATA_W-1:0] rd_data,
    output wire                        cordic_valid,
    input  wire                        cordic_ready,
    output wire [`BSS_CORDIC_IN_W-1:0] cordic_x,
    output wire [`BSS_CORDIC_IN_W-1:0] cordic_y,
    input  wire                        cordic_done,
    input  wire [    `BSS_ANGLE_W-1:0] cordic_angle
);

  localparam SEQ_LEN = `BSS_SEQ_LEN;
  localparam Y_W = `BSS_IQ_W;
  localparam H_W = Y_W + 1;
  localparam HS_W = H_W + 3;
  localparam PROD_W = Y_W + HS_W;
  localparam DOT_W = PROD_W + 1;
  localparam HS_LOW_W = 10;
  localparam HS_HIGH_W = HS_W - HS_LOW_W;
  localparam LOW_PROD_W = Y_W + HS_LOW_W + 1;
  localparam HIGH_PROD_W = Y_W + HS_HIGH_W;
  localparam LOW_DOT_W = LOW_PROD_W + 1;
  localparam HIGH_DOT_W = HIGH_PROD_W + 1;
  localparam Z_W = `BSS_SSS_Z_W;
  localparam Z_SHIFT = `BSS_SSS_Z_SHIFT;
  localparam ACC_W = 23;
  localparam METRIC_W = 2 * ACC_W;
  localparam POWER_W = 40;
  localparam COH_W = 48;
  localparam NORM_W = METRIC_W;
  localparam T_W = `BSS_THRESH_W;
  localparam CIN_W = `BSS_CORDIC_IN_W;
  localparam FREQ_W = `BSS_FREQ_W;
  localparam NID1_W = `BSS_NID1_W;
  localparam ADDR_W = `BSS_GRID_ADDR_W;
  localparam [ADDR_W-1:0] PSS_BASE = `BSS_SEQ_SC_FIRST;
  localparam [ADDR_W-1:0] SSS_BASE = 2 * `BSS_FFT_N + `BSS_SEQ_SC_FIRST;
  localparam [7:0] ZPASS_LAST = 2 * SEQ_LEN + 1;
  localparam [7:0] PUSH_LAST = SEQ_LEN + 1;
  localparam [7:0] READ_LAST = SEQ_LEN - 1;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_ZPASS = 3'd1;
  localparam [2:0] ST_SEARCH = 3'd2;
  localparam [2:0] ST_TEST = 3'd3;
  localparam [2:0] ST_COH = 3'd4;
  localparam [2:0] ST_FINISH = 3'd5;

  integer k;

  // Job state
  reg [2:0] state_reg;
  reg half_reg;
  reg [1:0] nid2_reg;
  reg [T_W-1:0] t_sss_reg;
  reg [7:0] slot_reg;
  reg [7:0] push_count_reg;
  reg [6:0] y2_count_reg;
  reg [SEQ_LEN-1:0] chip_a_reg;
  reg [SEQ_LEN-1:0] chip_b_reg;
  reg window_clear_reg;

  wire best_valid;
  wire [METRIC_W-1:0] best_metric;
  wire [ACC_W-1:0] best_re;
  wire [ACC_W-1:0] best_im;
  wire [NID1_W-1:0] best_nid1;
  wire norm_valid;
  wire [POWER_W-1:0] norm_total;
  // The SSS power is complete long before the best hypothesis.
  /* verilator lint_off UNUSEDSIGNAL */
  wire power_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [POWER_W-1:0] power_total;
  wire coh_valid;
  wire [COH_W-1:0] coh_total;

  reg test_done_reg;
  reg test_pass_reg;
  reg fine_done_reg;
  reg coh_done_reg;
  reg done_reg;

  wire zpass = (state_reg == ST_ZPASS);
  wire cpass = (state_reg == ST_COH);
  wire slot_y2 = zpass && (slot_reg >= 8'd3) && slot_reg[0];
  wire slot_push = (zpass && !slot_y2) || cpass;
  wire push_read = (push_count_reg <= READ_LAST);
  wire [ADDR_W-1:0] push_base = zpass ? PSS_BASE : SSS_BASE;
  wire zpass_end = zpass && (slot_reg == ZPASS_LAST);
  wire cpass_end = cpass && (push_count_reg == PUSH_LAST);
  wire finish = (state_reg == ST_FINISH) && fine_done_reg && coh_done_reg;

  wire [SEQ_LEN-1:0] pss_chips;
  wire [SEQ_LEN-1:0] best_x0_chips;
  wire [SEQ_LEN-1:0] best_x1_chips;

  bss_sss_chips u_chips (
      .id2 (start ? nid2 : nid2_reg),
      .nid1(best_nid1),
      .pss (pss_chips),
      .x0  (best_x0_chips),
      .x1  (best_x1_chips)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= ST_IDLE;
      slot_reg         <= 8'd0;
      push_count_reg   <= 8'd0;
      y2_count_reg     <= 7'd0;
      window_clear_reg <= 1'b0;
      done_reg         <= 1'b0;
    end else begin
      window_clear_reg <= 1'b0;
      done_reg         <= 1'b0;
      if (start) begin
        state_reg        <= ST_ZPASS;
        slot_reg         <= 8'd0;
        push_count_reg   <= 8'd0;
        y2_count_reg     <= 7'd0;
        window_clear_reg <= 1'b1;
      end else if (abort) begin
        state_reg <= ST_IDLE;
      end else begin
        if (zpass || cpass) begin
          slot_reg <= slot_reg + 8'd1;
          if (slot_push) begin
            push_count_reg <= push_count_reg + 8'd1;
          end
          if (slot_y2) begin
            y2_count_reg <= y2_count_reg + 7'd1;
          end
        end
        case (state_reg)
          ST_ZPASS: begin
            if (zpass_end) begin
              state_reg <= ST_SEARCH;
            end
          end
          ST_SEARCH: begin
            if (best_valid) begin
              state_reg <= ST_TEST;
            end
          end
          ST_TEST: begin
            if (test_done_reg) begin
              state_reg        <= test_pass_reg ? ST_COH : ST_FINISH;
              slot_reg         <= 8'd0;
              push_count_reg   <= 8'd0;
              window_clear_reg <= 1'b1;
            end
          end
          ST_COH: begin
            if (cpass_end) begin
              state_reg <= ST_FINISH;
            end
          end
          ST_FINISH: begin
            if (finish) begin
              state_reg <= ST_IDLE;
              done_reg  <= 1'b1;
            end
          end
          default: begin
            state_reg <= ST_IDLE;
          end
        endcase
      end
    end
  end

  // Job parameters and chip sequences
  // The PSS pass signs with d_PSS alone, so chip_b stays zero there.
  always @(posedge clk) begin
    if (start) begin
      half_reg   <= half;
      nid2_reg   <= nid2;
      t_sss_reg  <= t_sss;
      chip_a_reg <= pss_chips;
      chip_b_reg <= {SEQ_LEN{1'b0}};
    end else if (state_reg == ST_TEST) begin
      chip_a_reg <= best_x0_chips;
      chip_b_reg <= best_x1_chips;
    end else if (slot_push) begin
      chip_a_reg <= {chip_a_reg[0], chip_a_reg[SEQ_LEN-1:1]};
      chip_b_reg <= {chip_b_reg[0], chip_b_reg[SEQ_LEN-1:1]};
    end
  end

  // Grid reads and their tags
  reg rd_en_reg;
  reg [ADDR_W-1:0] rd_addr_reg;
  reg [2:0] tag_valid_reg;
  reg [2:0] tag_read_reg;
  reg [2:0] tag_emit_reg;
  reg [2:0] tag_sign_reg;
  reg [2:0] tag_y2_reg;
  reg [2:0] tag_coh_reg;
  wire issue = slot_push || slot_y2;
  wire issue_read = slot_y2 || (slot_push && push_read);

  always @(posedge clk) begin
    if (!rst_n || abort || start) begin
      rd_en_reg     <= 1'b0;
      tag_valid_reg <= 3'd0;
    end else begin
      rd_en_reg     <= issue_read;
      tag_valid_reg <= {tag_valid_reg[1:0], issue};
    end
  end

  always @(posedge clk) begin
    if (slot_y2) begin
      rd_addr_reg <= SSS_BASE + {3'd0, y2_count_reg};
    end else begin
      rd_addr_reg <= push_base + {2'd0, push_count_reg};
    end
    tag_read_reg <= {tag_read_reg[1:0], issue_read};
    tag_emit_reg <= {tag_emit_reg[1:0], slot_push && (push_count_reg >= 8'd2)};
    tag_sign_reg <= {tag_sign_reg[1:0], chip_a_reg[0] ^ chip_b_reg[0]};
    tag_y2_reg   <= {tag_y2_reg[1:0], slot_y2};
    tag_coh_reg  <= {tag_coh_reg[1:0], cpass};
  end

  // Five-tap window
  // A window sum is taken in the cycle after each push that completes one.
  // In the PSS pass the SSS read of the same n returns in that very cycle.
  wire data_valid = tag_valid_reg[2];
  wire data_push = data_valid && !tag_y2_reg[2];
  wire signed [Y_W-1:0] data_re = rd_data[Y_W-1:0];
  wire signed [Y_W-1:0] data_im = rd_data[2*Y_W-1:Y_W];
  wire signed [H_W-1:0] push_re = tag_read_reg[2] ? {data_re[Y_W-1], data_re} : {H_W{1'b0}};
  wire signed [H_W-1:0] push_im = tag_read_reg[2] ? {data_im[Y_W-1], data_im} : {H_W{1'b0}};

  reg signed [H_W-1:0] win_re_reg[0:4];
  reg signed [H_W-1:0] win_im_reg[0:4];
  reg sum_take_reg;
  reg sum_coh_reg;
  reg signed [HS_W-1:0] win_sum_re;
  reg signed [HS_W-1:0] win_sum_im;

  always @(*) begin
    win_sum_re = {HS_W{1'b0}};
    win_sum_im = {HS_W{1'b0}};
    for (k = 0; k < 5; k = k + 1) begin
      win_sum_re = win_sum_re + {{(HS_W - H_W) {win_re_reg[k][H_W-1]}}, win_re_reg[k]};
      win_sum_im = win_sum_im + {{(HS_W - H_W) {win_im_reg[k][H_W-1]}}, win_im_reg[k]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort || start) begin
      sum_take_reg <= 1'b0;
      sum_coh_reg  <= 1'b0;
    end else begin
      sum_take_reg <= data_push && tag_emit_reg[2];
      sum_coh_reg  <= data_push && tag_emit_reg[2] && tag_coh_reg[2];
    end
  end

  always @(posedge clk) begin
    if (window_clear_reg) begin
      for (k = 0; k < 5; k = k + 1) begin
        win_re_reg[k] <= {H_W{1'b0}};
        win_im_reg[k] <= {H_W{1'b0}};
      end
    end else if (data_push) begin
      win_re_reg[0] <= tag_sign_reg[2] ? -push_re : push_re;
      win_im_reg[0] <= tag_sign_reg[2] ? -push_im : push_im;
      for (k = 1; k < 5; k = k + 1) begin
        win_re_reg[k] <= win_re_reg[k-1];
        win_im_reg[k] <= win_im_reg[k-1];
      end
    end
  end

  // Z = sat16((Y2 conj(hs)) >> 7)
  reg z0_valid_reg;
  reg [6:0] z_count_reg;
  reg z0_last_reg;
  reg signed [Y_W-1:0] y2_re_reg;
  reg signed [Y_W-1:0] y2_im_reg;
  reg signed [HS_W-1:0] hs_re_reg;
  reg signed [HS_W-1:0] hs_im_reg;
  reg z1_valid_reg;
  reg z1_last_reg;
  reg signed [LOW_PROD_W-1:0] prod_rr_low_reg;
  reg signed [LOW_PROD_W-1:0] prod_ii_low_reg;
  reg signed [LOW_PROD_W-1:0] prod_ir_low_reg;
  reg signed [LOW_PROD_W-1:0] prod_ri_low_reg;
  reg signed [HIGH_PROD_W-1:0] prod_rr_high_reg;
  reg signed [HIGH_PROD_W-1:0] prod_ii_high_reg;
  reg signed [HIGH_PROD_W-1:0] prod_ir_high_reg;
  reg signed [HIGH_PROD_W-1:0] prod_ri_high_reg;
  reg z2_valid_reg;
  reg z2_last_reg;
  reg signed [LOW_DOT_W-1:0] dot_re_low_reg;
  reg signed [LOW_DOT_W-1:0] dot_im_low_reg;
  reg signed [HIGH_DOT_W-1:0] dot_re_high_reg;
  reg signed [HIGH_DOT_W-1:0] dot_im_high_reg;
  reg z3_valid_reg;
  reg z3_last_reg;
  reg signed [Z_W-1:0] z_re_reg;
  reg signed [Z_W-1:0] z_im_reg;
  wire z_take = sum_take_reg && !sum_coh_reg;

  // The products are split at bit 10 of hs, with an unsigned low part, and
  // the two halves of each sum meet only in front of the saturation.
  wire signed [HS_LOW_W:0] hs_re_low = {1'b0, hs_re_reg[HS_LOW_W-1:0]};
  wire signed [HS_LOW_W:0] hs_im_low = {1'b0, hs_im_reg[HS_LOW_W-1:0]};
  wire signed [HS_HIGH_W-1:0] hs_re_high = hs_re_reg[HS_W-1:HS_LOW_W];
  wire signed [HS_HIGH_W-1:0] hs_im_high = hs_im_reg[HS_W-1:HS_LOW_W];
  wire signed [DOT_W-1:0] dot_re =
      {{(DOT_W - HIGH_DOT_W - HS_LOW_W) {dot_re_high_reg[HIGH_DOT_W-1]}}, dot_re_high_reg,
        {HS_LOW_W{1'b0}}} + {{(DOT_W - LOW_DOT_W) {dot_re_low_reg[LOW_DOT_W-1]}}, dot_re_low_reg};
  wire signed [DOT_W-1:0] dot_im =
      {{(DOT_W - HIGH_DOT_W - HS_LOW_W) {dot_im_high_reg[HIGH_DOT_W-1]}}, dot_im_high_reg,
        {HS_LOW_W{1'b0}}} + {{(DOT_W - LOW_DOT_W) {dot_im_low_reg[LOW_DOT_W-1]}}, dot_im_low_reg};

  always @(posedge clk) begin
    if (!rst_n || abort || start) begin
      z0_valid_reg <= 1'b0;
      z_count_reg  <= 7'd0;
      z1_valid_reg <= 1'b0;
      z2_valid_reg <= 1'b0;
      z3_valid_reg <= 1'b0;
      z0_last_reg  <= 1'b0;
      z1_last_reg  <= 1'b0;
      z2_last_reg  <= 1'b0;
      z3_last_reg  <= 1'b0;
    end else begin
      z0_valid_reg <= z_take;
      z0_last_reg  <= z_take && (z_count_reg == READ_LAST[6:0]);
      if (z_take) begin
        z_count_reg <= z_count_reg + 7'd1;
      end
      z1_valid_reg <= z0_valid_reg;
      z1_last_reg  <= z0_last_reg;
      z2_valid_reg <= z1_valid_reg;
      z2_last_reg  <= z1_last_reg;
      z3_valid_reg <= z2_valid_reg;
      z3_last_reg  <= z2_last_reg;
    end
  end

  always @(posedge clk) begin
    if (z_take) begin
      y2_re_reg <= data_re;
      y2_im_reg <= data_im;
      hs_re_reg <= win_sum_re;
      hs_im_reg <= win_sum_im;
    end
    if (z0_valid_reg) begin
      prod_rr_low_reg  <= y2_re_reg * hs_re_low;
      prod_ii_low_reg  <= y2_im_reg * hs_im_low;
      prod_ir_low_reg  <= y2_im_reg * hs_re_low;
      prod_ri_low_reg  <= y2_re_reg * hs_im_low;
      prod_rr_high_reg <= y2_re_reg * hs_re_high;
      prod_ii_high_reg <= y2_im_reg * hs_im_high;
      prod_ir_high_reg <= y2_im_reg * hs_re_high;
      prod_ri_high_reg <= y2_re_reg * hs_im_high;
    end
    if (z1_valid_reg) begin
      dot_re_low_reg  <= {prod_rr_low_reg[LOW_PROD_W-1], prod_rr_low_reg}
          + {prod_ii_low_reg[LOW_PROD_W-1], prod_ii_low_reg};
      dot_im_low_reg  <= {prod_ir_low_reg[LOW_PROD_W-1], prod_ir_low_reg}
          - {prod_ri_low_reg[LOW_PROD_W-1], prod_ri_low_reg};
      dot_re_high_reg <= {prod_rr_high_reg[HIGH_PROD_W-1], prod_rr_high_reg}
          + {prod_ii_high_reg[HIGH_PROD_W-1], prod_ii_high_reg};
      dot_im_high_reg <= {prod_ir_high_reg[HIGH_PROD_W-1], prod_ir_high_reg}
          - {prod_ri_high_reg[HIGH_PROD_W-1], prod_ri_high_reg};
    end
    if (z2_valid_reg) begin
      z_re_reg <= saturate(dot_re >>> Z_SHIFT);
      z_im_reg <= saturate(dot_im >>> Z_SHIFT);
    end
  end

  // Clamp to the 16-bit signed range
  // The top bits of a shifted dot product only decide the clamp.
  /* verilator lint_off UNUSEDSIGNAL */
  function [Z_W-1:0] saturate;
    input [DOT_W-1:0] value;
    reg high;
    reg low;
    begin
      high = !value[DOT_W-1] && (|value[DOT_W-2:Z_W-1]);
      low  = value[DOT_W-1] && !(&value[DOT_W-2:Z_W-1]);
      if (high) begin
        saturate = {1'b0, {(Z_W - 1) {1'b1}}};
      end else if (low) begin
        saturate = {1'b1, {(Z_W - 1) {1'b0}}};
      end else begin
        saturate = value[Z_W-1:0];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Correlator
  bss_sss_corr #(
      .ACC_W   (ACC_W),
      .METRIC_W(METRIC_W)
  ) u_corr (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .abort      (abort),
      .id2        (nid2),
      .z_valid    (z3_valid_reg),
      .z_data     ({z_im_reg, z_re_reg}),
      .best_valid (best_valid),
      .best_metric(best_metric),
      .best_re    (best_re),
      .best_im    (best_im),
      .best_nid1  (best_nid1)
  );

  // Energies
  wire energy_clear = abort || start;
  wire gs_valid = sum_coh_reg;

  bss_sss_energy #(
      .IN_W (Z_W),
      .SUM_W(POWER_W)
  ) u_norm (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (energy_clear),
      .in_valid   (z3_valid_reg),
      .in_last    (z3_last_reg),
      .in_re      (z_re_reg),
      .in_im      (z_im_reg),
      .total_valid(norm_valid),
      .total      (norm_total)
  );

  bss_sss_energy #(
      .IN_W (Y_W),
      .SUM_W(POWER_W)
  ) u_power (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (energy_clear),
      .in_valid   (z0_valid_reg),
      .in_last    (z0_last_reg),
      .in_re      (y2_re_reg),
      .in_im      (y2_im_reg),
      .total_valid(power_valid),
      .total      (power_total)
  );

  reg signed [HS_W-1:0] gs_re_reg;
  reg signed [HS_W-1:0] gs_im_reg;
  reg gs_valid_reg;
  reg gs_last_reg;
  reg [7:0] gs_count_reg;

  always @(posedge clk) begin
    if (!rst_n || abort || start) begin
      gs_valid_reg <= 1'b0;
      gs_last_reg  <= 1'b0;
      gs_count_reg <= 8'd0;
    end else begin
      gs_valid_reg <= gs_valid;
      gs_last_reg  <= gs_valid && (gs_count_reg == READ_LAST);
      if (gs_valid) begin
        gs_count_reg <= gs_count_reg + 8'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (gs_valid) begin
      gs_re_reg <= win_sum_re;
      gs_im_reg <= win_sum_im;
    end
  end

  bss_sss_energy #(
      .IN_W (HS_W),
      .SUM_W(COH_W)
  ) u_coh (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (energy_clear),
      .in_valid   (gs_valid_reg),
      .in_last    (gs_last_reg),
      .in_re      (gs_re_reg),
      .in_im      (gs_im_reg),
      .total_valid(coh_valid),
      .total      (coh_total)
  );

  // Threshold test, 2^16 S(best) > T_sss (127 N + 1)
  // The normalizer is ready a few cycles after the first pass, long before the
  // best hypothesis, so the bound is built in four narrow steps from it. The
  // compare is split into two halves to keep the carry chain short.
  localparam BOUND_W = T_W + NORM_W;
  localparam CHUNK_W = 12;
  localparam PART_W = T_W + CHUNK_W;
  localparam TOP_CHUNK_W = NORM_W - 3 * CHUNK_W;
  localparam TOP_PART_W = T_W + TOP_CHUNK_W;
  localparam PAIR_LOW_W = T_W + 2 * CHUNK_W;
  localparam PAIR_HIGH_W = BOUND_W - 2 * CHUNK_W;
  localparam MERGE_W = PAIR_LOW_W - 2 * CHUNK_W;
  localparam FINAL_W = PAIR_HIGH_W - MERGE_W;
  localparam CMP_LOW_W = BOUND_W / 2;

  reg [NORM_W-1:0] norm_reg;
  reg [METRIC_W-1:0] metric_reg;
  reg [1:0] test_stage_reg;
  reg [PART_W-1:0] part_reg[0:2];
  reg [TOP_PART_W-1:0] part_top_reg;
  reg [PAIR_LOW_W-1:0] pair_low_reg;
  reg [PAIR_HIGH_W-1:0] pair_high_reg;
  reg [2*CHUNK_W-1:0] bound_low_reg;
  reg [MERGE_W:0] merge_reg;
  reg [FINAL_W-1:0] final_high_reg;
  reg [BOUND_W-1:0] bound_reg;
  reg above_high_reg;
  reg equal_high_reg;
  reg above_low_reg;
  wire [BOUND_W-1:0] scaled_metric = {metric_reg, {`BSS_THRESH_FRAC{1'b0}}};

  always @(posedge clk) begin
    if (!rst_n || abort || start) begin
      test_stage_reg <= 2'd0;
      test_done_reg  <= 1'b0;
      test_pass_reg  <= 1'b0;
    end else begin
      test_stage_reg <= {test_stage_reg[0], best_valid};
      if (test_stage_reg[1]) begin
        test_done_reg <= 1'b1;
      end
      if (test_done_reg && state_reg == ST_TEST) begin
        test_done_reg <= 1'b0;
      end
      if (test_stage_reg[1]) begin
        test_pass_reg <= above_high_reg || (equal_high_reg && above_low_reg);
      end
    end
  end

  // 127 N + 1 in two steps, the low half first, so that no carry runs the
  // whole width in one cycle. The test reads it hundreds of cycles later.
  localparam NORM_LOW_W = NORM_W / 2;
  localparam NORM_HIGH_W = NORM_W - NORM_LOW_W;
  wire [NORM_LOW_W-1:0] norm_low_times_128 = {norm_total[NORM_LOW_W-8:0], 7'b0000000};
  reg [POWER_W-1:NORM_LOW_W-7] norm_n_reg;
  reg [NORM_LOW_W+1:0] norm_low_reg;
  reg norm_step_reg;
  wire [NORM_W-1:NORM_LOW_W-7] norm_n = {{(NORM_W - POWER_W) {1'b0}}, norm_n_reg};
  wire [NORM_HIGH_W-1:0] norm_high_times_128 = norm_n[NORM_W-8:NORM_LOW_W-7];
  wire [NORM_HIGH_W-1:0] norm_carry = {{(NORM_HIGH_W - 2) {norm_low_reg[NORM_LOW_W+1]}},
                                       norm_low_reg[NORM_LOW_W+1:NORM_LOW_W]};

  always @(posedge clk) begin
    if (!rst_n) begin
      norm_step_reg <= 1'b0;
    end else begin
      norm_step_reg <= norm_valid;
    end
  end

  always @(posedge clk) begin
    if (norm_valid) begin
      norm_n_reg   <= norm_total[POWER_W-1:NORM_LOW_W-7];
      norm_low_reg <= {2'b00, norm_low_times_128}
          - {2'b00, norm_total[NORM_LOW_W-1:0]} + 1'b1;
    end
    if (norm_step_reg) begin
      norm_reg <= {norm_high_times_128 - norm_n[NORM_W-1:NORM_LOW_W]
                       + norm_carry, norm_low_reg[NORM_LOW_W-1:0]};
    end
    if (best_valid) begin
      metric_reg <= best_metric;
    end
  end

  // Partial products, pair sums, merge
  always @(posedge clk) begin
    for (k = 0; k < 3; k = k + 1) begin
      part_reg[k] <= t_sss_reg * norm_reg[k*CHUNK_W+:CHUNK_W];
    end
    part_top_reg   <= t_sss_reg * norm_reg[NORM_W-1:3*CHUNK_W];
    pair_low_reg   <= {{(PAIR_LOW_W - PART_W) {1'b0}}, part_reg[0]}
        + {part_reg[1], {CHUNK_W{1'b0}}};
    pair_high_reg  <= {{(PAIR_HIGH_W - PART_W) {1'b0}}, part_reg[2]}
        + {part_top_reg, {CHUNK_W{1'b0}}};
    bound_low_reg  <= pair_low_reg[2*CHUNK_W-1:0];
    merge_reg      <= {1'b0, pair_low_reg[PAIR_LOW_W-1:2*CHUNK_W]}
        + {1'b0, pair_high_reg[MERGE_W-1:0]};
    final_high_reg <= pair_high_reg[PAIR_HIGH_W-1:MERGE_W];
    bound_reg      <= {final_high_reg + {{(FINAL_W - 1) {1'b0}}, merge_reg[MERGE_W]},
                       merge_reg[MERGE_W-1:0], bound_low_reg};
  end

  // Compare halves, then join
  always @(posedge clk) begin
    if (test_stage_reg[0]) begin
      above_high_reg <= scaled_metric[BOUND_W-1:CMP_LOW_W] > bound_reg[BOUND_W-1:CMP_LOW_W];
      equal_high_reg <= scaled_metric[BOUND_W-1:CMP_LOW_W] == bound_reg[BOUND_W-1:CMP_LOW_W];
      above_low_reg  <= scaled_metric[CMP_LOW_W-1:0] > bound_reg[CMP_LOW_W-1:0];
    end
  end

  // Coherent power
  always @(posedge clk) begin
    if (!rst_n || abort || start) begin
      coh_done_reg <= 1'b0;
    end else if (state_reg == ST_TEST && test_done_reg && !test_pass_reg) begin
      coh_done_reg <= 1'b1;
    end else if (coh_valid) begin
      coh_done_reg <= 1'b1;
    end
  end

  // CORDIC client B
  // A request of an aborted job is still taken and its answer dropped, so a
  // later job never sees a stale angle.
  reg cordic_need_reg;
  reg cordic_req_reg;
  reg cordic_req_stale_reg;
  reg cordic_wait_reg;
  reg [1:0] stale_count_reg;
  reg [CIN_W-1:0] cordic_x_reg;
  reg [CIN_W-1:0] cordic_y_reg;
  wire fine_valid;
  wire [FREQ_W-1:0] fine;
  wire cordic_take = cordic_req_reg && cordic_ready;
  wire cordic_issue = cordic_need_reg && !cordic_req_reg;
  wire stale_done = cordic_done && (stale_count_reg != 2'd0);
  wire own_done = cordic_done && !stale_done && cordic_wait_reg;
  wire stale_take = cordic_take && (cordic_req_stale_reg || abort);
  wire stale_abort = abort && cordic_wait_reg && !own_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      cordic_need_reg      <= 1'b0;
      cordic_req_reg       <= 1'b0;
      cordic_req_stale_reg <= 1'b0;
      cordic_wait_reg      <= 1'b0;
      stale_count_reg      <= 2'd0;
      fine_done_reg        <= 1'b0;
    end else begin
      stale_count_reg <= stale_count_reg + {1'b0, stale_take} + {1'b0, stale_abort}
          - {1'b0, stale_done};
      if (abort || start) begin
        cordic_need_reg <= 1'b0;
        cordic_wait_reg <= 1'b0;
        fine_done_reg   <= 1'b0;
      end else begin
        if (best_valid) begin
          cordic_need_reg <= 1'b1;
        end else if (cordic_issue) begin
          cordic_need_reg <= 1'b0;
        end
        if (cordic_take) begin
          cordic_wait_reg <= !cordic_req_stale_reg;
        end else if (own_done) begin
          cordic_wait_reg <= 1'b0;
        end
        if (fine_valid) begin
          fine_done_reg <= 1'b1;
        end
      end
      if (cordic_issue && !abort && !start) begin
        cordic_req_reg       <= 1'b1;
        cordic_req_stale_reg <= 1'b0;
      end else if (cordic_take) begin
        cordic_req_reg <= 1'b0;
      end else if (abort && cordic_req_reg) begin
        cordic_req_stale_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (cordic_issue) begin
      cordic_x_reg <= {{(CIN_W - ACC_W) {best_re[ACC_W-1]}}, best_re};
      cordic_y_reg <= {{(CIN_W - ACC_W) {best_im[ACC_W-1]}}, best_im};
    end
  end

  bss_sss_fine u_fine (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (energy_clear),
      .angle_valid(own_done),
      .angle      (cordic_angle),
      .fine_valid (fine_valid),
      .fine       (fine)
  );

  // Result
  reg [`BSS_SSS_RES_W-1:0] result_reg;
  reg [NID1_W-1:0] nid1_reg;
  wire [`BSS_CMETRIC_W-1:0] metric_packed;
  wire [`BSS_CMETRIC_W-1:0] norm_packed;
  wire [`BSS_CMETRIC_W-1:0] power_packed;
  wire [`BSS_CMETRIC_W-1:0] coh_packed;

  always @(posedge clk) begin
    if (best_valid) begin
      nid1_reg <= best_nid1;
    end
  end

  bss_compress #(
      .IN_W(METRIC_W)
  ) u_pack_metric (
      .value(metric_reg),
      .compressed(metric_packed)
  );

  bss_compress #(
      .IN_W(POWER_W)
  ) u_pack_norm (
      .value(norm_total),
      .compressed(norm_packed)
  );

  bss_compress #(
      .IN_W(POWER_W)
  ) u_pack_power (
      .value(power_total),
      .compressed(power_packed)
  );

  bss_compress #(
      .IN_W(COH_W)
  ) u_pack_coh (
      .value(coh_total),
      .compressed(coh_packed)
  );

  always @(posedge clk) begin
    if (finish) begin
      result_reg                  <= {`BSS_SSS_RES_W{1'b0}};
      result_reg[`BSS_SSS_PASS]   <= test_pass_reg;
      result_reg[`BSS_SSS_NID1]   <= nid1_reg;
      result_reg[`BSS_SSS_FINE]   <= fine;
      result_reg[`BSS_SSS_METRIC] <= metric_packed;
      result_reg[`BSS_SSS_NORM]   <= norm_packed;
      result_reg[`BSS_SSS_POWER]  <= power_packed;
      result_reg[`BSS_SSS_COH]    <= test_pass_reg ? coh_packed : {`BSS_CMETRIC_W{1'b0}};
    end
  end

  assign done         = done_reg;
  assign result       = result_reg;
  // The abort masks the read of its own cycle, because bss_seq hands the half
  // back to the FFT at the same edge that raises the abort.
  assign rd_en        = rd_en_reg & ~abort;
  assign rd_half      = half_reg;
  assign rd_addr      = rd_addr_reg;
  assign cordic_valid = cordic_req_reg;
  assign cordic_x     = cordic_x_reg;
  assign cordic_y     = cordic_y_reg;

endmodule
