// PBCH DMRS detection on one grid half
// We read the 144 DMRS REs in sequence order, one a cycle, while eight Gold
// generators, one for each i_bar, give the chips of the same RE. Each lane
// despreads, sums groups of four REs and adds the group powers. A scan over the
// eight sums then picks the best and the second best, and the best goes through
// the threshold test against the RE energy and a margin over the second best.

`include "bss_defs.vh"

module bss_dmrs (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        start,
    input  wire                        half,
    input  wire [      `BSS_NID_W-1:0] nid,
    input  wire [   `BSS_THRESH_W-1:0] t_dmrs,
    // The unit interface names this port abort, a common C++ word.
    /* verilator lint_off SYMRSVDWORD */
    input  wire                        abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire                        done,
    output wire [ `BSS_DMRS_RES_W-1:0] result,
    output wire                        rd_en,
    output wire                        rd_half,
    output wire [`BSS_GRID_ADDR_W-1:0] rd_addr,
    input  wire [`BSS_GRID_DATA_W-1:0] rd_data
);

  localparam LANES = 8;
  localparam CHIPS = 8;
  localparam Y_W = `BSS_IQ_W;
  localparam U_W = Y_W + 2;
  localparam G_W = U_W + 2;
  localparam GSQ_W = 2 * G_W - 1;
  localparam P_W = 44;
  localparam YSQ_W = 2 * Y_W;
  localparam E_W = 40;
  localparam D_W = E_W + 3;
  localparam T_W = `BSS_THRESH_W;
  localparam P_LOW_W = P_W / 2;
  localparam P_HIGH_W = P_W - P_LOW_W;
  localparam GSQ_HIGH_W = GSQ_W - P_LOW_W;
  localparam E_LOW_W = E_W / 2;
  localparam E_HIGH_W = E_W - E_LOW_W;
  localparam YSQ_HIGH_W = YSQ_W - E_LOW_W;
  localparam CINIT_W = 31;
  localparam NID_W = `BSS_NID_W;
  localparam ADDR_W = `BSS_GRID_ADDR_W;
  // Offset select 16 loads the generators at c(0) of the sequence.
  localparam [4:0] GOLD_FROM_ZERO = 5'd16;
  localparam [7:0] LAST_RE = `BSS_DMRS_RE - 1;
  localparam [5:0] LAST_MPRIME = 6'd59;
  localparam [5:0] LOW_LAST = 6'd11;
  localparam [5:0] HIGH_FIRST = 6'd48;
  localparam [1:0] SYMBOL_FIRST = 2'd1;
  localparam [1:0] SYMBOL_SSS = 2'd2;
  localparam [1:0] SYMBOL_LAST = 2'd3;
  localparam [2:0] LAST_LANE = 3'd7;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_READ = 3'd1;
  localparam [2:0] ST_DRAIN = 3'd2;
  localparam [2:0] ST_SCAN = 3'd3;
  localparam [2:0] ST_TEST = 3'd4;
  localparam [2:0] ST_RESULT = 3'd5;

  integer i;

  // Job state
  reg [2:0] state_reg;
  reg half_reg;
  reg [NID_W-1:0] nid_reg;
  reg [T_W-1:0] t_dmrs_reg;
  reg load_reg;
  reg [1:0] symbol_reg;
  reg [5:0] mprime_reg;
  reg [7:0] re_count_reg;
  reg [2:0] scan_count_reg;
  reg done_reg;
  wire p_final;
  wire read_last = (re_count_reg == LAST_RE);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      load_reg       <= 1'b0;
      re_count_reg   <= 8'd0;
      scan_count_reg <= 3'd0;
      done_reg       <= 1'b0;
    end else begin
      load_reg <= 1'b0;
      done_reg <= 1'b0;
      if (start) begin
        state_reg    <= ST_READ;
        load_reg     <= 1'b1;
        re_count_reg <= 8'd0;
        symbol_reg   <= SYMBOL_FIRST;
        mprime_reg   <= 6'd0;
      end else if (abort) begin
        state_reg <= ST_IDLE;
      end else begin
        case (state_reg)
          ST_READ: begin
            re_count_reg <= re_count_reg + 8'd1;
            if (symbol_reg == SYMBOL_SSS && mprime_reg == LOW_LAST) begin
              mprime_reg <= HIGH_FIRST;
            end else if (mprime_reg == LAST_MPRIME) begin
              mprime_reg <= 6'd0;
              symbol_reg <= symbol_reg + 2'd1;
            end else begin
              mprime_reg <= mprime_reg + 6'd1;
            end
            if (read_last) begin
              state_reg <= ST_DRAIN;
            end
          end
          ST_DRAIN: begin
            if (p_final) begin
              state_reg      <= ST_SCAN;
              scan_count_reg <= 3'd0;
            end
          end
          ST_SCAN: begin
            scan_count_reg <= scan_count_reg + 3'd1;
            if (scan_count_reg == LAST_LANE) begin
              state_reg <= ST_TEST;
            end
          end
          ST_TEST: begin
            state_reg <= ST_RESULT;
          end
          ST_RESULT: begin
            state_reg <= ST_IDLE;
            done_reg  <= 1'b1;
          end
          default: begin
            state_reg <= ST_IDLE;
          end
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      half_reg   <= half;
      nid_reg    <= nid;
      t_dmrs_reg <= t_dmrs;
    end
  end

  // Grid reads and their tags
  wire reading = (state_reg == ST_READ);
  reg rd_en_reg;
  reg [ADDR_W-1:0] rd_addr_reg;
  reg [1:0] tag_valid_reg;
  reg [1:0] tag_pos_reg[0:1];
  reg [1:0] tag_last_reg;

  always @(posedge clk) begin
    if (!rst_n || abort || start) begin
      rd_en_reg     <= 1'b0;
      tag_valid_reg <= 2'd0;
      tag_last_reg  <= 2'd0;
    end else begin
      rd_en_reg <= reading;
      tag_valid_reg <= {tag_valid_reg[0], rd_en_reg};
      tag_last_reg <= {
        tag_last_reg[0],
        rd_en_reg && (rd_addr_reg[ADDR_W-1:ADDR_W-2] == SYMBOL_LAST)
          && (rd_addr_reg[7:2] == LAST_MPRIME)
      };
    end
  end

  reg [1:0] issue_pos_reg;

  always @(posedge clk) begin
    if (reading) begin
      rd_addr_reg   <= {symbol_reg, mprime_reg, nid_reg[1:0]};
      issue_pos_reg <= re_count_reg[1:0];
    end
    tag_pos_reg[0] <= issue_pos_reg;
    tag_pos_reg[1] <= tag_pos_reg[0];
  end

  // Gold generators, one for each i_bar
  wire data_valid = tag_valid_reg[1];
  wire [1:0] data_pos = tag_pos_reg[1];
  wire gold_step = data_valid && (data_pos == 2'd3);
  wire [LANES*CHIPS-1:0] gold_bits;
  wire [7:0] nid_quarter = nid_reg[NID_W-1:2];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_gold
      localparam [3:0] IBAR_PLUS_ONE = lane + 1;
      wire [11:0] scrambler = IBAR_PLUS_ONE * ({4'd0, nid_quarter} + 12'd1);
      wire [CINIT_W-1:0] cinit = {8'd0, scrambler, 11'd0} + {21'd0, IBAR_PLUS_ONE, 6'd0}
          + {29'd0, nid_reg[1:0]};

      bpb_gold u_gold (
          .clk            (clk),
          .rst_n          (rst_n),
          .load           (load_reg),
          .load_cinit     (cinit),
          .load_offset_sel(GOLD_FROM_ZERO),
          .step           (gold_step),
          .bits           (gold_bits[lane*CHIPS+:CHIPS])
      );
    end
  endgenerate

  // RE with its chips
  reg y_valid_reg;
  reg y_last_reg;
  reg y_group_end_reg;
  reg y_group_first_reg;
  reg signed [Y_W-1:0] y_re_reg;
  reg signed [Y_W-1:0] y_im_reg;
  reg [LANES-1:0] chip_a_reg;
  reg [LANES-1:0] chip_b_reg;

  always @(posedge clk) begin
    if (!rst_n || abort || start) begin
      y_valid_reg <= 1'b0;
      y_last_reg  <= 1'b0;
    end else begin
      y_valid_reg <= data_valid;
      y_last_reg  <= data_valid && tag_last_reg[1];
    end
  end

  always @(posedge clk) begin
    if (data_valid) begin
      y_re_reg          <= rd_data[Y_W-1:0];
      y_im_reg          <= rd_data[2*Y_W-1:Y_W];
      y_group_first_reg <= (data_pos == 2'd0);
      y_group_end_reg   <= (data_pos == 2'd3);
      for (i = 0; i < LANES; i = i + 1) begin
        chip_a_reg[i] <= gold_bits[i*CHIPS+2*data_pos];
        chip_b_reg[i] <= gold_bits[i*CHIPS+2*data_pos+1];
      end
    end
  end

  // Despread and group sums, u = Y (a - jb)
  wire signed [U_W-1:0] y_re_wide = {{(U_W - Y_W) {y_re_reg[Y_W-1]}}, y_re_reg};
  wire signed [U_W-1:0] y_im_wide = {{(U_W - Y_W) {y_im_reg[Y_W-1]}}, y_im_reg};
  reg g_valid_reg;
  reg g_last_reg;
  reg signed [G_W-1:0] g_re_reg[0:LANES-1];
  reg signed [G_W-1:0] g_im_reg[0:LANES-1];
  reg signed [U_W-1:0] u_re[0:LANES-1];
  reg signed [U_W-1:0] u_im[0:LANES-1];

  always @(*) begin
    for (i = 0; i < LANES; i = i + 1) begin
      u_re[i] = (chip_a_reg[i] ? -y_re_wide : y_re_wide) + (chip_b_reg[i] ? -y_im_wide : y_im_wide);
      u_im[i] = (chip_a_reg[i] ? -y_im_wide : y_im_wide) + (chip_b_reg[i] ? y_re_wide : -y_re_wide);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort || start) begin
      g_valid_reg <= 1'b0;
      g_last_reg  <= 1'b0;
    end else begin
      g_valid_reg <= y_valid_reg && y_group_end_reg;
      g_last_reg  <= y_last_reg;
    end
  end

  always @(posedge clk) begin
    if (y_valid_reg) begin
      for (i = 0; i < LANES; i = i + 1) begin
        g_re_reg[i] <= (y_group_first_reg ? {G_W{1'b0}} : g_re_reg[i])
            + {{(G_W - U_W) {u_re[i][U_W-1]}}, u_re[i]};
        g_im_reg[i] <= (y_group_first_reg ? {G_W{1'b0}} : g_im_reg[i])
            + {{(G_W - U_W) {u_im[i][U_W-1]}}, u_im[i]};
      end
    end
  end

  // Group powers
  // A square never sets its sign bit.
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [2*G_W-1:0] g_square_re[0:LANES-1];
  reg signed [2*G_W-1:0] g_square_im[0:LANES-1];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    for (i = 0; i < LANES; i = i + 1) begin
      g_square_re[i] = g_re_reg[i] * g_re_reg[i];
      g_square_im[i] = g_im_reg[i] * g_im_reg[i];
    end
  end
  // The low half of each P takes the low parts of both squares, and the high
  // half takes their high parts and the low half's carry one cycle later.
  reg sq_valid_reg;
  reg sq_last_reg;
  reg [GSQ_W-1:0] sq_re_reg[0:LANES-1];
  reg [GSQ_W-1:0] sq_im_reg[0:LANES-1];
  reg low_valid_reg;
  reg low_last_reg;
  reg [P_LOW_W-1:0] p_low_reg[0:LANES-1];
  reg [1:0] p_carry_reg[0:LANES-1];
  reg [GSQ_HIGH_W-1:0] high_re_reg[0:LANES-1];
  reg [GSQ_HIGH_W-1:0] high_im_reg[0:LANES-1];
  reg [P_HIGH_W-1:0] p_high_reg[0:LANES-1];
  reg [P_LOW_W+1:0] p_low_sum[0:LANES-1];
  reg p_final_reg;

  always @(*) begin
    for (i = 0; i < LANES; i = i + 1) begin
      p_low_sum[i] = {2'b00, p_low_reg[i]} + {2'b00, sq_re_reg[i][P_LOW_W-1:0]}
          + {2'b00, sq_im_reg[i][P_LOW_W-1:0]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort || start) begin
      sq_valid_reg  <= 1'b0;
      sq_last_reg   <= 1'b0;
      low_valid_reg <= 1'b0;
      low_last_reg  <= 1'b0;
      p_final_reg   <= 1'b0;
    end else begin
      sq_valid_reg  <= g_valid_reg;
      sq_last_reg   <= g_valid_reg && g_last_reg;
      low_valid_reg <= sq_valid_reg;
      low_last_reg  <= sq_last_reg;
      p_final_reg   <= low_last_reg;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < LANES; i = i + 1) begin
      if (g_valid_reg) begin
        sq_re_reg[i] <= g_square_re[i][GSQ_W-1:0];
        sq_im_reg[i] <= g_square_im[i][GSQ_W-1:0];
      end
      if (sq_valid_reg) begin
        high_re_reg[i] <= sq_re_reg[i][GSQ_W-1:P_LOW_W];
        high_im_reg[i] <= sq_im_reg[i][GSQ_W-1:P_LOW_W];
      end
      if (start) begin
        p_low_reg[i]   <= {P_LOW_W{1'b0}};
        p_carry_reg[i] <= 2'b00;
        p_high_reg[i]  <= {P_HIGH_W{1'b0}};
      end else begin
        if (sq_valid_reg) begin
          p_low_reg[i]   <= p_low_sum[i][P_LOW_W-1:0];
          p_carry_reg[i] <= p_low_sum[i][P_LOW_W+1:P_LOW_W];
        end
        if (low_valid_reg) begin
          p_high_reg[i] <= p_high_reg[i] + {{(P_HIGH_W - GSQ_HIGH_W) {1'b0}}, high_re_reg[i]}
              + {{(P_HIGH_W - GSQ_HIGH_W) {1'b0}}, high_im_reg[i]}
              + {{(P_HIGH_W - 2) {1'b0}}, p_carry_reg[i]};
        end
      end
    end
  end

  assign p_final = p_final_reg;

  // RE energy, split as the P sums
  reg ysq_valid_reg;
  reg [YSQ_W-1:0] ysq_re_reg;
  reg [YSQ_W-1:0] ysq_im_reg;
  reg ylow_valid_reg;
  reg [E_LOW_W-1:0] energy_low_reg;
  reg [1:0] energy_carry_reg;
  reg [YSQ_HIGH_W-1:0] yhigh_re_reg;
  reg [YSQ_HIGH_W-1:0] yhigh_im_reg;
  reg [E_HIGH_W-1:0] energy_high_reg;
  wire signed [YSQ_W-1:0] y_square_re = y_re_reg * y_re_reg;
  wire signed [YSQ_W-1:0] y_square_im = y_im_reg * y_im_reg;
  wire [E_LOW_W+1:0] energy_low_sum = {2'b00, energy_low_reg}
      + {2'b00, ysq_re_reg[E_LOW_W-1:0]} + {2'b00, ysq_im_reg[E_LOW_W-1:0]};
  wire [E_W-1:0] energy = {energy_high_reg, energy_low_reg};

  always @(posedge clk) begin
    if (!rst_n || abort || start) begin
      ysq_valid_reg    <= 1'b0;
      ylow_valid_reg   <= 1'b0;
      energy_low_reg   <= {E_LOW_W{1'b0}};
      energy_carry_reg <= 2'b00;
      energy_high_reg  <= {E_HIGH_W{1'b0}};
    end else begin
      ysq_valid_reg  <= y_valid_reg;
      ylow_valid_reg <= ysq_valid_reg;
      if (ysq_valid_reg) begin
        energy_low_reg   <= energy_low_sum[E_LOW_W-1:0];
        energy_carry_reg <= energy_low_sum[E_LOW_W+1:E_LOW_W];
      end
      if (ylow_valid_reg) begin
        energy_high_reg <= energy_high_reg + {{(E_HIGH_W - YSQ_HIGH_W) {1'b0}}, yhigh_re_reg}
            + {{(E_HIGH_W - YSQ_HIGH_W) {1'b0}}, yhigh_im_reg}
            + {{(E_HIGH_W - 2) {1'b0}}, energy_carry_reg};
      end
    end
  end

  always @(posedge clk) begin
    if (y_valid_reg) begin
      ysq_re_reg <= y_square_re;
      ysq_im_reg <= y_square_im;
    end
    if (ysq_valid_reg) begin
      yhigh_re_reg <= ysq_re_reg[YSQ_W-1:E_LOW_W];
      yhigh_im_reg <= ysq_im_reg[YSQ_W-1:E_LOW_W];
    end
  end

  // Best and second best, the lowest i_bar of equal sums
  reg [P_W-1:0] scan_reg[0:LANES-1];
  reg [P_W-1:0] best_reg;
  reg [P_W-1:0] second_reg;
  reg [2:0] best_ibar_reg;
  reg second_seen_reg;
  wire scanning = (state_reg == ST_SCAN);
  wire [P_W-1:0] candidate = scan_reg[0];
  wire beats_best = (scan_count_reg == 3'd0) || (candidate > best_reg);
  wire beats_second = !second_seen_reg || (candidate > second_reg);

  always @(posedge clk) begin
    if (p_final_reg) begin
      for (i = 0; i < LANES; i = i + 1) begin
        scan_reg[i] <= {p_high_reg[i], p_low_reg[i]};
      end
    end else if (scanning) begin
      for (i = 0; i < LANES - 1; i = i + 1) begin
        scan_reg[i] <= scan_reg[i+1];
      end
    end
    if (scanning) begin
      if (beats_best) begin
        best_reg      <= candidate;
        best_ibar_reg <= scan_count_reg;
        if (scan_count_reg != 3'd0) begin
          second_reg      <= best_reg;
          second_seen_reg <= 1'b1;
        end else begin
          second_seen_reg <= 1'b0;
        end
      end else if (beats_second) begin
        second_reg      <= candidate;
        second_seen_reg <= 1'b1;
      end
    end
  end

  // Threshold test, 2^16 P(best) > T_dmrs D with D = 8 E + 1
  // The energy is whole a cycle before the last P, so the bound is built in
  // four narrow steps from it while the sums are scanned.
  localparam BOUND_W = T_W + D_W;
  localparam CHUNK_W = 12;
  localparam PART_W = T_W + CHUNK_W;
  localparam TOP_CHUNK_W = D_W - 3 * CHUNK_W;
  localparam TOP_PART_W = T_W + TOP_CHUNK_W;
  localparam PAIR_LOW_W = T_W + 2 * CHUNK_W;
  localparam PAIR_HIGH_W = BOUND_W - 2 * CHUNK_W;
  localparam MERGE_W = PAIR_LOW_W - 2 * CHUNK_W;
  localparam FINAL_W = PAIR_HIGH_W - MERGE_W;

  reg [PART_W-1:0] part_reg[0:2];
  reg [TOP_PART_W-1:0] part_top_reg;
  reg [PAIR_LOW_W-1:0] pair_low_reg;
  reg [PAIR_HIGH_W-1:0] pair_high_reg;
  reg [2*CHUNK_W-1:0] bound_low_reg;
  reg [MERGE_W:0] merge_reg;
  reg [FINAL_W-1:0] final_high_reg;
  reg [BOUND_W-1:0] bound_reg;
  wire [D_W-1:0] denominator = {energy, 3'b001};
  wire [P_W+`BSS_THRESH_FRAC-1:0] scaled_best = {best_reg, {`BSS_THRESH_FRAC{1'b0}}};

  always @(posedge clk) begin
    for (i = 0; i < 3; i = i + 1) begin
      part_reg[i] <= t_dmrs_reg * denominator[i*CHUNK_W+:CHUNK_W];
    end
    part_top_reg   <= t_dmrs_reg * denominator[D_W-1:3*CHUNK_W];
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

  // The best must also clear the second best by an eighth, 8 P(second) <
  // 7 P(best), so that a near tie at low SNR ends NO_DMRS.
  // Both tests take two cycles. The first compares the low halves and forms
  // the low half of 7 P(best) - 8 P(second) with its borrow, and the second
  // finishes the high halves.
  localparam TEST_W = P_W + `BSS_THRESH_FRAC;
  localparam TEST_LOW_W = TEST_W / 2;
  localparam MARGIN_W = P_W + 4;
  localparam MARGIN_LOW_W = MARGIN_W / 2;
  localparam MARGIN_HIGH_W = MARGIN_W - MARGIN_LOW_W;

  reg above_high_reg;
  reg equal_high_reg;
  reg above_low_reg;
  reg margin_low_nonzero_reg;
  reg [1:0] margin_borrow_reg;
  wire [TEST_W-1:0] bound_wide = {{(TEST_W - BOUND_W) {1'b0}}, bound_reg};
  wire [MARGIN_W-1:0] best_eight = {1'b0, best_reg, 3'b000};
  wire [MARGIN_W-1:0] best_one = {4'b0000, best_reg};
  wire [MARGIN_W-1:0] second_eight = {1'b0, second_reg, 3'b000};
  wire [MARGIN_LOW_W+1:0] margin_low = {2'b00, best_eight[MARGIN_LOW_W-1:0]}
      - {2'b00, best_one[MARGIN_LOW_W-1:0]} - {2'b00, second_eight[MARGIN_LOW_W-1:0]};
  wire [MARGIN_HIGH_W-1:0] margin_high = best_eight[MARGIN_W-1:MARGIN_LOW_W]
      - best_one[MARGIN_W-1:MARGIN_LOW_W] - second_eight[MARGIN_W-1:MARGIN_LOW_W]
      + {{(MARGIN_HIGH_W - 2) {margin_borrow_reg[1]}}, margin_borrow_reg};
  wire clear_margin = !margin_high[MARGIN_HIGH_W-1]
      && ((margin_high != {MARGIN_HIGH_W{1'b0}}) || margin_low_nonzero_reg);
  wire above_bound = above_high_reg || (equal_high_reg && above_low_reg);

  always @(posedge clk) begin
    if (state_reg == ST_TEST) begin
      above_high_reg <= scaled_best[TEST_W-1:TEST_LOW_W] > bound_wide[TEST_W-1:TEST_LOW_W];
      equal_high_reg <= scaled_best[TEST_W-1:TEST_LOW_W] == bound_wide[TEST_W-1:TEST_LOW_W];
      above_low_reg <= scaled_best[TEST_LOW_W-1:0] > bound_wide[TEST_LOW_W-1:0];
      margin_low_nonzero_reg <= (margin_low[MARGIN_LOW_W-1:0] != {MARGIN_LOW_W{1'b0}});
      margin_borrow_reg <= margin_low[MARGIN_LOW_W+1:MARGIN_LOW_W];
    end
  end

  // Result
  reg  [`BSS_DMRS_RES_W-1:0] result_reg;
  wire [ `BSS_CMETRIC_W-1:0] best_packed;
  wire [ `BSS_CMETRIC_W-1:0] second_packed;

  bss_compress #(
      .IN_W(P_W)
  ) u_pack_best (
      .value(best_reg),
      .compressed(best_packed)
  );

  bss_compress #(
      .IN_W(P_W)
  ) u_pack_second (
      .value(second_reg),
      .compressed(second_packed)
  );

  always @(posedge clk) begin
    if (state_reg == ST_RESULT) begin
      result_reg                   <= {`BSS_DMRS_RES_W{1'b0}};
      result_reg[`BSS_DMRS_PASS]   <= above_bound && clear_margin;
      result_reg[`BSS_DMRS_IBAR]   <= best_ibar_reg;
      result_reg[`BSS_DMRS_BEST]   <= best_packed;
      result_reg[`BSS_DMRS_SECOND] <= second_packed;
    end
  end

  assign done    = done_reg;
  assign result  = result_reg;
  // The abort masks the read of its own cycle, because bss_seq hands the half
  // back to the FFT at the same edge that raises the abort.
  assign rd_en   = rd_en_reg & ~abort;
  assign rd_half = half_reg;
  assign rd_addr = rd_addr_reg;

endmodule
