// SSS correlation over the 336 N_ID1 hypotheses of one N_ID2
// The Z values of a job arrive once, one every two cycles, and are kept in a
// small RAM. 112 accumulators take one hypothesis group floor(N1 / 112) per
// pass over Z, the first pass straight from the input and two more from the
// RAM. At the end of a pass the sums move to a shift register, which drains
// two hypotheses a cycle through the square stages into the running best while
// the next pass accumulates.

`include "bss_defs.vh"

module bss_sss_corr #(
    parameter ACC_W    = 23,
    parameter METRIC_W = 46
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      start,
    // The unit interface names this port abort, a common C++ word.
    /* verilator lint_off SYMRSVDWORD */
    input  wire                      abort,
    /* verilator lint_on SYMRSVDWORD */
    input  wire [               1:0] id2,
    input  wire                      z_valid,
    input  wire [2*`BSS_SSS_Z_W-1:0] z_data,
    output wire                      best_valid,
    output wire [      METRIC_W-1:0] best_metric,
    output wire [         ACC_W-1:0] best_re,
    output wire [         ACC_W-1:0] best_im,
    output wire [   `BSS_NID1_W-1:0] best_nid1
);

  // The table functions name their argument nid2, like a port of bss_sss.
  /* verilator lint_off VARHIDDEN */
  `include "bss_tables.vh"
  /* verilator lint_on VARHIDDEN */

  localparam SEQ_LEN = `BSS_SEQ_LEN;
  localparam Z_W = `BSS_SSS_Z_W;
  localparam W_W = Z_W + 1;
  localparam HYP = 112;
  localparam NID1_W = `BSS_NID1_W;
  localparam [6:0] LAST_N = SEQ_LEN - 1;
  localparam LANES = 2;
  localparam [6:0] LAST_DRAIN = HYP / LANES - 1;
  localparam [NID1_W-1:0] LAST_PAIR = `BSS_NID1_NUM - LANES;
  localparam [5:0] M0_STEP = 6'd15;
  localparam [SEQ_LEN-1:0] SEQ_X0 = `BSS_SSS_X0;
  localparam [SEQ_LEN-1:0] SEQ_X1 = `BSS_SSS_X1;

  integer j;

  // Bit k of the result is bit (k + shift) mod 127 of value
  // The upper copy only feeds the wrap of the lower one.
  /* verilator lint_off UNUSEDSIGNAL */
  function [SEQ_LEN-1:0] rotate_seq;
    input [SEQ_LEN-1:0] value;
    input [6:0] shift;
    reg [2*SEQ_LEN-1:0] doubled;
    begin
      doubled = {value, value} >> shift;
      rotate_seq = doubled[SEQ_LEN-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Z store
  reg  [      6:0] wr_count_reg;
  reg              rd_active_reg;
  reg  [      6:0] rd_count_reg;
  reg              rd_second_reg;
  reg  [      1:0] rd_pending_reg;
  wire [2*Z_W-1:0] ram_rd_data;
  wire             store_last = z_valid && (wr_count_reg == LAST_N);

  always @(posedge clk) begin
    if (!rst_n || abort || start) begin
      wr_count_reg   <= 7'd0;
      rd_active_reg  <= 1'b0;
      rd_count_reg   <= 7'd0;
      rd_second_reg  <= 1'b0;
      rd_pending_reg <= 2'b00;
    end else begin
      if (z_valid) begin
        wr_count_reg <= wr_count_reg + 7'd1;
      end
      if (store_last) begin
        rd_active_reg <= 1'b1;
      end else if (rd_active_reg) begin
        rd_count_reg <= (rd_count_reg == LAST_N) ? 7'd0 : rd_count_reg + 7'd1;
        if (rd_count_reg == LAST_N) begin
          rd_second_reg <= 1'b1;
          rd_active_reg <= !rd_second_reg;
        end
      end
      rd_pending_reg <= {rd_pending_reg[0], rd_active_reg};
    end
  end

  bss_ram_sss u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (z_valid),
      .wr_addr({1'b0, wr_count_reg}),
      .wr_data(z_data),
      .rd_en  (rd_active_reg),
      .rd_addr({1'b0, rd_count_reg}),
      .rd_data(ram_rd_data)
  );

  // Term in, x0 chip applied
  wire                      in_valid = z_valid || rd_pending_reg[1];
  wire        [  2*Z_W-1:0] in_data = z_valid ? z_data : ram_rd_data;
  wire signed [    W_W-1:0] in_re = {in_data[Z_W-1], in_data[Z_W-1:0]};
  wire signed [    W_W-1:0] in_im = {in_data[2*Z_W-1], in_data[2*Z_W-1:Z_W]};

  reg         [        6:0] term_count_reg;
  reg         [        5:0] m0_reg;
  reg         [SEQ_LEN-1:0] x0_reg;
  reg                       a_valid_reg;
  reg                       a_first_reg;
  reg                       a_last_reg;
  reg signed  [    W_W-1:0] w_re_reg;
  reg signed  [    W_W-1:0] w_im_reg;
  reg signed  [    W_W-1:0] w_neg_re_reg;
  reg signed  [    W_W-1:0] w_neg_im_reg;
  wire                      term_last = (term_count_reg == LAST_N);
  wire        [        5:0] m0_start = {4'd0, id2} + {2'd0, id2, 2'd0};

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      term_count_reg <= 7'd0;
      a_valid_reg    <= 1'b0;
    end else if (start) begin
      term_count_reg <= 7'd0;
      a_valid_reg    <= 1'b0;
      m0_reg         <= m0_start;
      x0_reg         <= rotate_seq(SEQ_X0, {1'b0, m0_start});
    end else begin
      a_valid_reg <= in_valid;
      if (in_valid) begin
        term_count_reg <= term_last ? 7'd0 : term_count_reg + 7'd1;
        if (term_last) begin
          m0_reg <= m0_reg + M0_STEP;
          x0_reg <= rotate_seq(SEQ_X0, {1'b0, m0_reg + M0_STEP});
        end else begin
          x0_reg <= {x0_reg[0], x0_reg[SEQ_LEN-1:1]};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      a_first_reg  <= (term_count_reg == 7'd0);
      a_last_reg   <= term_last;
      w_re_reg     <= x0_reg[0] ? -in_re : in_re;
      w_im_reg     <= x0_reg[0] ? -in_im : in_im;
      w_neg_re_reg <= x0_reg[0] ? in_re : -in_re;
      w_neg_im_reg <= x0_reg[0] ? in_im : -in_im;
    end
  end

  // Accumulators, x1 chip applied
  reg [SEQ_LEN-1:0] x1_reg;
  reg signed [ACC_W-1:0] acc_re_reg[0:HYP-1];
  reg signed [ACC_W-1:0] acc_im_reg[0:HYP-1];
  reg snap_load_reg;
  wire signed [ACC_W-1:0] term_re = {{(ACC_W - W_W) {w_re_reg[W_W-1]}}, w_re_reg};
  wire signed [ACC_W-1:0] term_im = {{(ACC_W - W_W) {w_im_reg[W_W-1]}}, w_im_reg};
  wire signed [ACC_W-1:0] term_neg_re = {{(ACC_W - W_W) {w_neg_re_reg[W_W-1]}}, w_neg_re_reg};
  wire signed [ACC_W-1:0] term_neg_im = {{(ACC_W - W_W) {w_neg_im_reg[W_W-1]}}, w_neg_im_reg};

  always @(posedge clk) begin
    if (!rst_n || abort || start) begin
      x1_reg        <= SEQ_X1;
      snap_load_reg <= 1'b0;
    end else begin
      snap_load_reg <= a_valid_reg && a_last_reg;
      if (a_valid_reg) begin
        x1_reg <= {x1_reg[0], x1_reg[SEQ_LEN-1:1]};
      end
    end
  end

  always @(posedge clk) begin
    if (a_valid_reg) begin
      for (j = 0; j < HYP; j = j + 1) begin
        acc_re_reg[j] <= (a_first_reg ? {ACC_W{1'b0}} : acc_re_reg[j])
            + (x1_reg[j] ? term_neg_re : term_re);
        acc_im_reg[j] <= (a_first_reg ? {ACC_W{1'b0}} : acc_im_reg[j])
            + (x1_reg[j] ? term_neg_im : term_im);
      end
    end
  end

  // Drain of a finished pass, two hypotheses a cycle
  // Lane 0 carries the even m1 and lane 1 the odd one.
  reg signed [ACC_W-1:0] snap_re_reg[0:HYP-1];
  reg signed [ACC_W-1:0] snap_im_reg[0:HYP-1];
  reg drain_active_reg;
  reg [6:0] drain_count_reg;

  always @(posedge clk) begin
    if (!rst_n || abort || start) begin
      drain_active_reg <= 1'b0;
      drain_count_reg  <= 7'd0;
    end else if (snap_load_reg) begin
      drain_active_reg <= 1'b1;
      drain_count_reg  <= 7'd0;
    end else if (drain_active_reg) begin
      drain_count_reg <= drain_count_reg + 7'd1;
      if (drain_count_reg == LAST_DRAIN) begin
        drain_active_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (snap_load_reg) begin
      for (j = 0; j < HYP; j = j + 1) begin
        snap_re_reg[j] <= acc_re_reg[j];
        snap_im_reg[j] <= acc_im_reg[j];
      end
    end else if (drain_active_reg) begin
      for (j = 0; j < HYP - LANES; j = j + 1) begin
        snap_re_reg[j] <= snap_re_reg[j+LANES];
        snap_im_reg[j] <= snap_im_reg[j+LANES];
      end
    end
  end

  // Squares and metrics of both lanes
  // Each part a is split as aH 2^12 + aL, so a^2 = aH^2 2^24 + aH aL 2^13 +
  // aL^2. The three products are registered, then summed as a low and a high
  // half with the low carry added one cycle later, so no carry runs all 46
  // bits in one cycle.
  localparam PART_LOW_W = 12;
  localparam PART_HIGH_W = ACC_W - PART_LOW_W;
  localparam LL_W = 2 * PART_LOW_W;
  localparam HL_W = PART_HIGH_W + PART_LOW_W;
  localparam HH_W = 2 * PART_HIGH_W - 1;
  localparam CROSS_SHIFT = PART_LOW_W + 1;
  localparam CROSS_LOW_W = LL_W - CROSS_SHIFT;
  localparam METRIC_HIGH_W = METRIC_W - LL_W;

  reg sq_valid_reg;
  reg [LL_W-1:0] sq_ll_reg[0:2*LANES-1];
  reg signed [HL_W-1:0] sq_hl_reg[0:2*LANES-1];
  reg [HH_W-1:0] sq_hh_reg[0:2*LANES-1];
  reg signed [ACC_W-1:0] sq_a_re_reg[0:LANES-1];
  reg signed [ACC_W-1:0] sq_a_im_reg[0:LANES-1];
  reg low_valid_reg;
  reg [LL_W-1:0] low_reg[0:LANES-1];
  reg [1:0] low_carry_reg[0:LANES-1];
  reg [METRIC_HIGH_W-1:0] high_part_reg[0:LANES-1];
  reg signed [ACC_W-1:0] low_a_re_reg[0:LANES-1];
  reg signed [ACC_W-1:0] low_a_im_reg[0:LANES-1];
  reg sum_valid_reg;
  reg [METRIC_W-1:0] sum_reg[0:LANES-1];
  reg odd_low_wins_reg;
  reg signed [ACC_W-1:0] sum_a_re_reg[0:LANES-1];
  reg signed [ACC_W-1:0] sum_a_im_reg[0:LANES-1];
  // A square of the high part never sets its sign bit.
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [2*PART_HIGH_W-1:0] square_hh[0:2*LANES-1];
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [ACC_W-1:0] part[0:2*LANES-1];
  reg [PART_LOW_W-1:0] part_low[0:2*LANES-1];
  reg signed [PART_HIGH_W-1:0] part_high[0:2*LANES-1];
  reg [LL_W+1:0] low_sum[0:LANES-1];
  reg [METRIC_HIGH_W-1:0] high_sum[0:LANES-1];

  // Parts 2 j and 2 j + 1 are the real and imaginary parts of lane j.
  always @(*) begin
    for (j = 0; j < LANES; j = j + 1) begin
      part[2*j]   = snap_re_reg[j];
      part[2*j+1] = snap_im_reg[j];
    end
    for (j = 0; j < 2 * LANES; j = j + 1) begin
      part_low[j]  = part[j][PART_LOW_W-1:0];
      part_high[j] = part[j][ACC_W-1:PART_LOW_W];
      square_hh[j] = part_high[j] * part_high[j];
    end
    for (j = 0; j < LANES; j = j + 1) begin
      low_sum[j] = {2'b00, sq_ll_reg[2*j]} + {2'b00, sq_ll_reg[2*j+1]}
          + {2'b00, sq_hl_reg[2*j][CROSS_LOW_W-1:0], {CROSS_SHIFT{1'b0}}}
          + {2'b00, sq_hl_reg[2*j+1][CROSS_LOW_W-1:0], {CROSS_SHIFT{1'b0}}};
      high_sum[j] = {{(METRIC_HIGH_W - HH_W) {1'b0}}, sq_hh_reg[2*j]}
          + {{(METRIC_HIGH_W - HH_W) {1'b0}}, sq_hh_reg[2*j+1]}
          + {{(METRIC_HIGH_W - HL_W + CROSS_LOW_W) {sq_hl_reg[2*j][HL_W-1]}},
             sq_hl_reg[2*j][HL_W-1:CROSS_LOW_W]}
          + {{(METRIC_HIGH_W - HL_W + CROSS_LOW_W) {sq_hl_reg[2*j+1][HL_W-1]}},
             sq_hl_reg[2*j+1][HL_W-1:CROSS_LOW_W]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort || start) begin
      sq_valid_reg  <= 1'b0;
      low_valid_reg <= 1'b0;
      sum_valid_reg <= 1'b0;
    end else begin
      sq_valid_reg  <= drain_active_reg;
      low_valid_reg <= sq_valid_reg;
      sum_valid_reg <= low_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (drain_active_reg) begin
      for (j = 0; j < 2 * LANES; j = j + 1) begin
        sq_ll_reg[j] <= part_low[j] * part_low[j];
        sq_hl_reg[j] <= part_high[j] * $signed({1'b0, part_low[j]});
        sq_hh_reg[j] <= square_hh[j][HH_W-1:0];
      end
      for (j = 0; j < LANES; j = j + 1) begin
        sq_a_re_reg[j] <= snap_re_reg[j];
        sq_a_im_reg[j] <= snap_im_reg[j];
      end
    end
    if (sq_valid_reg) begin
      for (j = 0; j < LANES; j = j + 1) begin
        low_reg[j]       <= low_sum[j][LL_W-1:0];
        low_carry_reg[j] <= low_sum[j][LL_W+1:LL_W];
        high_part_reg[j] <= high_sum[j];
        low_a_re_reg[j]  <= sq_a_re_reg[j];
        low_a_im_reg[j]  <= sq_a_im_reg[j];
      end
    end
    if (low_valid_reg) begin
      for (j = 0; j < LANES; j = j + 1) begin
        sum_reg[j] <= {high_part_reg[j] + {{(METRIC_HIGH_W - 2) {1'b0}}, low_carry_reg[j]},
                       low_reg[j]};
        sum_a_re_reg[j] <= low_a_re_reg[j];
        sum_a_im_reg[j] <= low_a_im_reg[j];
      end
      odd_low_wins_reg <= (low_reg[1] > low_reg[0]);
    end
  end

  // Better of the pair, lane 0 on a tie
  reg pick_valid_reg;
  reg [METRIC_W-1:0] pick_metric_reg;
  reg signed [ACC_W-1:0] pick_re_reg;
  reg signed [ACC_W-1:0] pick_im_reg;
  reg pick_odd_reg;
  wire [METRIC_HIGH_W-1:0] sum_high_0 = sum_reg[0][METRIC_W-1:LL_W];
  wire [METRIC_HIGH_W-1:0] sum_high_1 = sum_reg[1][METRIC_W-1:LL_W];
  wire odd_wins = (sum_high_1 > sum_high_0) || ((sum_high_1 == sum_high_0) && odd_low_wins_reg);

  always @(posedge clk) begin
    if (!rst_n || abort || start) begin
      pick_valid_reg <= 1'b0;
    end else begin
      pick_valid_reg <= sum_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (sum_valid_reg) begin
      pick_metric_reg <= odd_wins ? sum_reg[1] : sum_reg[0];
      pick_re_reg     <= odd_wins ? sum_a_re_reg[1] : sum_a_re_reg[0];
      pick_im_reg     <= odd_wins ? sum_a_im_reg[1] : sum_a_im_reg[0];
      pick_odd_reg    <= odd_wins;
    end
  end

  // Running best, the lowest N1 of equal metrics
  reg [NID1_W-2:0] pair_reg;
  reg [METRIC_W-1:0] best_metric_reg;
  reg signed [ACC_W-1:0] best_re_reg;
  reg signed [ACC_W-1:0] best_im_reg;
  reg [NID1_W-1:0] best_nid1_reg;
  reg best_valid_reg;
  wire take = (pair_reg == {(NID1_W - 1) {1'b0}}) || (pick_metric_reg > best_metric_reg);

  always @(posedge clk) begin
    if (!rst_n || abort || start) begin
      pair_reg       <= {(NID1_W - 1) {1'b0}};
      best_valid_reg <= 1'b0;
    end else begin
      best_valid_reg <= pick_valid_reg && (pair_reg == LAST_PAIR[NID1_W-1:1]);
      if (pick_valid_reg) begin
        pair_reg <= pair_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (pick_valid_reg && take) begin
      best_metric_reg <= pick_metric_reg;
      best_re_reg     <= pick_re_reg;
      best_im_reg     <= pick_im_reg;
      best_nid1_reg   <= {pair_reg, pick_odd_reg};
    end
  end

  assign best_valid  = best_valid_reg;
  assign best_metric = best_metric_reg;
  assign best_re     = best_re_reg;
  assign best_im     = best_im_reg;
  assign best_nid1   = best_nid1_reg;

endmodule
