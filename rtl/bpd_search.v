// Search-space expansion of an occasion into blind-decode jobs
// We first compute Y of the UE-specific hashing with one multiply-mod step a
// cycle and reduce it modulo floor(N_CCE / L) for every AL with bit-serial
// remainders. The (candidate, size) pairs then run through a short hashing
// pipeline at one a cycle, whose last stage skips a pair, merges it into an
// earlier entry or appends it to the buffer's job table. A descriptor is
// formed from an entry and the slot's snapshot at the read.

`include "bpd_defs.vh"

module bpd_search (
    input  wire                                         clk,
    input  wire                                         rst_n,
    input  wire                                         occ_start,
    input  wire [                       `BPD_OCC_W-1:0] occ_start_slot,
    input  wire                                         occ_start_buf,
    input  wire [           `BPD_NUM_OCC*`BPD_OS_W-1:0] os_flat,
    output wire                                         exp_done,
    output wire                                         exp_done_buf,
    output wire [                   `BPD_JOB_CNT_W-1:0] exp_jobs,
    output wire [                  `BPD_PAIR_CNT_W-1:0] exp_skipped,
    output wire [                  `BPD_PAIR_CNT_W-1:0] exp_merged,
    output wire [`BPD_NUM_CCE_BUFS*`BPD_PAIR_CNT_W-1:0] live_skipped_flat,
    output wire [`BPD_NUM_CCE_BUFS*`BPD_PAIR_CNT_W-1:0] live_merged_flat,
    input  wire [                `BPD_NUM_CCE_BUFS-1:0] exp_cancel,
    input  wire                                         job_rd_buf,
    input  wire [                       `BPD_JOB_W-1:0] job_rd_idx,
    output wire [                        `BPD_JD_W-1:0] job_rd_jd
);

  localparam BUFS = `BPD_NUM_CCE_BUFS;
  localparam JOBS = `BPD_JOBS_MAX;
  localparam OS_W = `BPD_OS_W;
  localparam SET_W = `BPD_SET_W;
  localparam NCCE_W = `BPD_NCCE_W;
  localparam AL_W = `BPD_AL_W;
  localparam A_W = `BPD_A_W;
  localparam K_W = `BPD_K_W;
  localparam E_W = `BPD_E_W;
  localparam ML_W = `BPD_ML_W;
  localparam M_W = `BPD_M_W;
  localparam SIZES = `BPD_NUM_SIZES;
  localparam SIZE_IDX_W = `BPD_SIZE_IDX_W;
  localparam RNTIS = `BPD_NUM_RNTI;
  localparam JOB_W = `BPD_JOB_W;
  localparam CNT_W = `BPD_JOB_CNT_W;
  localparam PAIR_W = `BPD_PAIR_CNT_W;

  // Hashing arithmetic: Y lies in 0 to 65536, so it needs 17 bits
  localparam Y_W = 17;
  localparam PROD_W = 32;
  localparam STEP_W = `BPD_SLOTNUM_W + 1;
  localparam BIT_W = 5;
  localparam [Y_W-1:0] HASH_D = `BPD_HASH_D;
  localparam [15:0] HASH_A0 = `BPD_HASH_A0;
  localparam [15:0] HASH_A1 = `BPD_HASH_A1;
  localparam [15:0] HASH_A2 = `BPD_HASH_A2;
  localparam integer HASH_SQ0_INT = (`BPD_HASH_A0 * `BPD_HASH_A0) % `BPD_HASH_D;
  localparam integer HASH_SQ1_INT = (`BPD_HASH_A1 * `BPD_HASH_A1) % `BPD_HASH_D;
  localparam integer HASH_SQ2_INT = (`BPD_HASH_A2 * `BPD_HASH_A2) % `BPD_HASH_D;
  localparam [15:0] HASH_SQ0 = HASH_SQ0_INT[15:0];
  localparam [15:0] HASH_SQ1 = HASH_SQ1_INT[15:0];
  localparam [15:0] HASH_SQ2 = HASH_SQ2_INT[15:0];
  localparam [BIT_W-1:0] LAST_BIT = Y_W - 1;
  localparam [AL_W-1:0] AL_TOP = `BPD_AL_16;
  localparam KEY_W = `BPD_CINIT_W - `BPD_RNTI_W;

  // m * N_CCE is below 8 * 135, and the quotient by M_L below 256
  localparam NUM_W = 10;
  localparam QUOT_W = 8;
  localparam QUOT_SPLIT = 4;

  // Search groups, AL 16 set 0 first and AL 1 set 1 last
  localparam GROUPS = 2 * `BPD_NUM_AL;
  localparam GROUP_W = 4;

  // Code parameters
  localparam [E_W-1:0] E_PER_CCE = `BPD_E_PER_CCE;
  localparam [K_W-1:0] CRC_LEN = `BPD_CRC_W;
  localparam LEN_W = 10;
  localparam [LEN_W-1:0] N_MIN = 128;
  localparam MODE_CMP_W = 14;

  // Job table entry
  localparam ENT_CCE_LSB = 0;
  localparam ENT_AL_LSB = ENT_CCE_LSB + NCCE_W;
  localparam ENT_SET = ENT_AL_LSB + AL_W;
  localparam ENT_M_LSB = ENT_SET + 1;
  localparam ENT_SIZE_LSB = ENT_M_LSB + M_W;
  localparam ENT_MASK_LSB = ENT_SIZE_LSB + SIZE_IDX_W;
  localparam ENT_W = ENT_MASK_LSB + RNTIS;

  // Engine states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_START = 3'd1;
  localparam [2:0] ST_Y = 3'd2;
  localparam [2:0] ST_MOD = 3'd3;
  localparam [2:0] ST_PAIRS = 3'd4;
  localparam [2:0] ST_DRAIN = 3'd5;

  integer                         b;
  integer                         j;
  integer                         k;
  integer                         l;
  integer                         g;

  reg     [                  2:0] state_reg;
  reg                             run_buf_reg;
  reg     [             BUFS-1:0] wait_reg;
  reg                             wait_order_reg;
  reg     [       `BPD_OCC_W-1:0] slot_reg                              [       0:BUFS-1];
  reg     [           STEP_W-1:0] steps_reg;
  reg     [            BIT_W-1:0] bit_reg;
  reg     [              Y_W-1:0] y_reg;
  reg     [           NCCE_W-1:0] ymod_reg                              [0:`BPD_NUM_AL-1];
  reg                             done_reg;
  reg                             done_buf_reg;

  // Pair generator
  reg     [          GROUP_W-1:0] group_reg;
  reg     [              M_W-1:0] m_reg;
  reg     [            NUM_W-1:0] num_reg;
  reg     [            SIZES-1:0] size_left_reg;

  // Hashing pipeline
  reg                             p1_valid_reg;
  reg     [             AL_W-1:0] p1_al_reg;
  reg                             p1_set_reg;
  reg     [              M_W-1:0] p1_m_reg;
  reg     [       SIZE_IDX_W-1:0] p1_size_reg;
  reg     [             ML_W-1:0] p1_ml_reg;
  reg     [             ML_W-2:0] p1_rem_reg;
  reg     [       QUOT_SPLIT-1:0] p1_num_reg;
  reg     [QUOT_W-QUOT_SPLIT-1:0] p1_quot_reg;
  reg                             p2_valid_reg;
  reg     [             AL_W-1:0] p2_al_reg;
  reg                             p2_set_reg;
  reg     [              M_W-1:0] p2_m_reg;
  reg     [       SIZE_IDX_W-1:0] p2_size_reg;
  reg     [           QUOT_W-1:0] p2_quot_reg;
  reg                             p3_valid_reg;
  reg     [             AL_W-1:0] p3_al_reg;
  reg                             p3_set_reg;
  reg     [              M_W-1:0] p3_m_reg;
  reg     [       SIZE_IDX_W-1:0] p3_size_reg;
  reg     [           NCCE_W-1:0] p3_cce_reg;
  reg                             p3_skip_reg;
  reg     [            SIZES-1:0] p3_same_a_reg;
  reg     [            RNTIS-1:0] p3_mask_reg;

  // Job tables and counts, one per buffer
  reg     [            ENT_W-1:0] entry_reg                             [  0:BUFS*JOBS-1];
  reg     [        BUFS*JOBS-1:0] filled_reg;
  reg     [            CNT_W-1:0] jobs_reg                              [       0:BUFS-1];
  reg     [           PAIR_W-1:0] skipped_reg                           [       0:BUFS-1];
  reg     [           PAIR_W-1:0] merged_reg                            [       0:BUFS-1];

  // Snapshot of the running occasion
  wire    [       `BPD_OCC_W-1:0] run_slot = slot_reg[run_buf_reg];
  // Each path reads only the snapshot fields that it needs.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [             OS_W-1:0] run_os = os_flat[run_slot*OS_W+:OS_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [           NCCE_W-1:0] ncce = run_os[`BPD_OS_NCCE];
  wire    [   `BPD_CORESET_W-1:0] coreset = run_os[`BPD_OS_CORESET];
  wire    [   `BPD_SLOTNUM_W-1:0] slotnum = run_os[`BPD_OS_SLOTNUM];
  wire    [      `BPD_RNTI_W-1:0] ue_rnti = run_os[`BPD_OS_UE_RNTI];
  wire    [        SIZES*A_W-1:0] sizes = run_os[`BPD_OS_SIZES];
  wire    [            RNTIS-1:0] rnti_en = run_os[`BPD_OS_RNTI_EN];
  wire    [            SET_W-1:0] set_cfg                               [            0:1];

  assign set_cfg[0] = run_os[`BPD_OS_SET0];
  assign set_cfg[1] = run_os[`BPD_OS_SET1];

  // Per-set configuration
  reg [        1:0] set_en;
  reg [        1:0] set_ue;
  reg [        1:0] set_scramble;
  reg [2*SIZES-1:0] set_sizes;
  reg [2*RNTIS-1:0] set_mask;
  reg [  SIZES-1:0] size_used;

  always @(*) begin
    for (k = 0; k < SIZES; k = k + 1) begin
      size_used[k] = (sizes[A_W*k+:A_W] != {A_W{1'b0}});
    end
    for (k = 0; k < 2; k = k + 1) begin
      set_en[k] = set_cfg[k][`BPD_SET_ENABLE];
      set_ue[k] = set_cfg[k][`BPD_SET_UE];
      set_scramble[k] = set_cfg[k][`BPD_SET_SCRAMBLE];
      set_sizes[SIZES*k+:SIZES] = set_cfg[k][`BPD_SET_SIZE_MASK] & size_used;
      set_mask[RNTIS*k+:RNTIS] = set_cfg[k][`BPD_SET_RNTI_MASK] & rnti_en;
    end
  end

  // Scrambling keys of the two sets: c_init keeps 15 bits of n_RNTI
  wire [  KEY_W-1:0] key0 = set_scramble[0] ? ue_rnti[KEY_W-1:0] : {KEY_W{1'b0}};
  wire [  KEY_W-1:0] key1 = set_scramble[1] ? ue_rnti[KEY_W-1:0] : {KEY_W{1'b0}};
  wire               keys_equal = (key0 == key1);

  wire               need_y = |(set_en & set_ue);

  // Live groups and the walk over them
  reg  [ GROUPS-1:0] group_live;
  reg  [   ML_W-1:0] group_ml                                                    [0:GROUPS-1];
  reg                first_found;
  reg  [GROUP_W-1:0] first_group;
  reg                next_found;
  reg  [GROUP_W-1:0] next_group;
  reg  [   ML_W-1:0] pair_ml;

  always @(*) begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_ml[g] = set_cfg[g%2][`BPD_SET_M_LSB+ML_W*(`BPD_NUM_AL-1-g/2)+:ML_W];
      group_live[g] = set_en[g%2] && (group_ml[g] != {ML_W{1'b0}}) &&
          (set_sizes[SIZES*(g%2)+:SIZES] != {SIZES{1'b0}});
    end
    pair_ml = {ML_W{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      if (group_reg == g[GROUP_W-1:0]) pair_ml = group_ml[g];
    end
    first_found = 1'b0;
    first_group = {GROUP_W{1'b0}};
    next_found  = 1'b0;
    next_group  = {GROUP_W{1'b0}};
    for (g = GROUPS - 1; g >= 0; g = g - 1) begin
      if (group_live[g]) begin
        first_found = 1'b1;
        first_group = g[GROUP_W-1:0];
      end
      if (group_live[g] && (g[GROUP_W-1:0] > group_reg)) begin
        next_found = 1'b1;
        next_group = g[GROUP_W-1:0];
      end
    end
  end

  // Current pair
  wire pair_set = group_reg[0];
  wire [AL_W-1:0] pair_al = AL_TOP - group_reg[GROUP_W-1:1];
  wire [SIZES-1:0] size_rest = size_left_reg & (size_left_reg - 1'b1);
  wire [SIZES-1:1] size_onehot = size_left_reg[SIZES-1:1] & ~size_rest[SIZES-1:1];
  wire [SIZE_IDX_W-1:0] pair_size = {
    size_onehot[3] | size_onehot[2], size_onehot[3] | size_onehot[1]
  };
  wire last_m = ({1'b0, m_reg} + 1'b1 == pair_ml);
  wire [SIZES-1:0] first_sizes = set_sizes[SIZES*first_group[0]+:SIZES];
  wire [SIZES-1:0] next_sizes = set_sizes[SIZES*next_group[0]+:SIZES];

  // Cancel of the running expansion, and starts
  wire cancel_run = (state_reg != ST_IDLE) &&
      (exp_cancel[run_buf_reg] || (occ_start && (occ_start_buf == run_buf_reg)));
  reg [BUFS-1:0] wait_live;
  reg [BUFS-1:0] wait_next;
  reg [BUFS-1:0] start_hit;

  always @(*) begin
    for (b = 0; b < BUFS; b = b + 1) begin
      start_hit[b] = occ_start && (occ_start_buf == b[0]);
      wait_live[b] = wait_reg[b] && !exp_cancel[b] && !start_hit[b];
    end
  end

  wire take = (state_reg == ST_IDLE) && (wait_live != {BUFS{1'b0}});
  wire take_buf = (wait_live[0] && wait_live[1]) ? wait_order_reg : wait_live[1];

  always @(*) begin
    for (b = 0; b < BUFS; b = b + 1) begin
      wait_next[b] = start_hit[b] || (wait_live[b] && !(take && (take_buf == b[0])));
    end
  end

  // Multiply-mod steps, 2^16 = -1 modulo 65537. The multiply and the fold
  // take a cycle each, so we step by A_p^2 mod 65537 every two cycles, which
  // keeps one step of A_p a cycle. One step by A_p ends an odd count.
  reg [15:0] hash_a;
  reg [15:0] hash_sq;
  reg [15:0] mult_reg;
  reg mult_sq_reg;
  reg fold_phase_reg;
  reg [PROD_W-1:0] product_reg;

  always @(*) begin
    case (coreset)
      2'd0: begin
        hash_a  = HASH_A0;
        hash_sq = HASH_SQ0;
      end
      2'd1: begin
        hash_a  = HASH_A1;
        hash_sq = HASH_SQ1;
      end
      default: begin
        hash_a  = HASH_A2;
        hash_sq = HASH_SQ2;
      end
    endcase
  end

  wire [PROD_W-1:0] product = {{(PROD_W - Y_W) {1'b0}}, y_reg} * {{(PROD_W - 16) {1'b0}}, mult_reg};
  wire [Y_W:0] fold = {2'b00, product_reg[15:0]} - {2'b00, product_reg[31:16]};
  wire [STEP_W-1:0] steps_after = steps_reg - {{(STEP_W - 2) {1'b0}}, mult_sq_reg, !mult_sq_reg};
  wire more_squares = (steps_after[STEP_W-1:1] != {(STEP_W - 1) {1'b0}});
  wire [Y_W-1:0] y_step = fold[Y_W] ? fold[Y_W-1:0] + HASH_D : fold[Y_W-1:0];

  // Remainder steps of Y by floor(N_CCE / L) for every AL
  reg [NCCE_W-1:0] ymod_step[0:`BPD_NUM_AL-1];
  reg [NCCE_W:0] ymod_trial;
  reg [NCCE_W-1:0] al_ncce;

  always @(*) begin
    for (l = 0; l < `BPD_NUM_AL; l = l + 1) begin
      al_ncce = ncce >> l;
      ymod_trial = {ymod_reg[l], y_reg[Y_W-1]};
      ymod_step[l] = (ymod_trial >= {1'b0, al_ncce}) ? ymod_trial[NCCE_W-1:0] - al_ncce :
          ymod_trial[NCCE_W-1:0];
    end
  end

  // Engine
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      run_buf_reg    <= 1'b0;
      wait_reg       <= {BUFS{1'b0}};
      wait_order_reg <= 1'b0;
      steps_reg      <= {STEP_W{1'b0}};
      bit_reg        <= {BIT_W{1'b0}};
      y_reg          <= {Y_W{1'b0}};
      mult_reg       <= HASH_A0;
      mult_sq_reg    <= 1'b0;
      fold_phase_reg <= 1'b0;
      product_reg    <= {PROD_W{1'b0}};
      done_reg       <= 1'b0;
      done_buf_reg   <= 1'b0;
      group_reg      <= {GROUP_W{1'b0}};
      m_reg          <= {M_W{1'b0}};
      num_reg        <= {NUM_W{1'b0}};
      size_left_reg  <= {SIZES{1'b0}};
      for (b = 0; b < BUFS; b = b + 1) begin
        slot_reg[b] <= {`BPD_OCC_W{1'b0}};
      end
      for (l = 0; l < `BPD_NUM_AL; l = l + 1) begin
        ymod_reg[l] <= {NCCE_W{1'b0}};
      end
    end else begin
      done_reg <= 1'b0;
      wait_reg <= wait_next;
      if (occ_start) begin
        slot_reg[occ_start_buf] <= occ_start_slot;
        wait_order_reg <= wait_next[~occ_start_buf] ? ~occ_start_buf : occ_start_buf;
      end

      case (state_reg)
        ST_IDLE: begin
          if (take) begin
            run_buf_reg <= take_buf;
            state_reg   <= ST_START;
          end
        end

        // The snapshot is read from here on, two cycles after occ_start at
        // the earliest, because the slot copies it at the occ_start edge.
        ST_START: begin
          y_reg          <= {1'b0, ue_rnti};
          steps_reg      <= {1'b0, slotnum} + 1'b1;
          mult_reg       <= (slotnum != {`BPD_SLOTNUM_W{1'b0}}) ? hash_sq : hash_a;
          mult_sq_reg    <= (slotnum != {`BPD_SLOTNUM_W{1'b0}});
          fold_phase_reg <= 1'b0;
          if (need_y) begin
            state_reg <= ST_Y;
          end else begin
            state_reg <= first_found ? ST_PAIRS : ST_DRAIN;
          end
          group_reg     <= first_group;
          m_reg         <= {M_W{1'b0}};
          num_reg       <= {NUM_W{1'b0}};
          size_left_reg <= first_sizes;
        end

        ST_Y: begin
          fold_phase_reg <= !fold_phase_reg;
          if (!fold_phase_reg) begin
            product_reg <= product;
          end else begin
            y_reg       <= y_step;
            steps_reg   <= steps_after;
            mult_reg    <= more_squares ? hash_sq : hash_a;
            mult_sq_reg <= more_squares;
            if (steps_after == {STEP_W{1'b0}}) begin
              state_reg <= ST_MOD;
              bit_reg   <= LAST_BIT;
              for (l = 0; l < `BPD_NUM_AL; l = l + 1) begin
                ymod_reg[l] <= {NCCE_W{1'b0}};
              end
            end
          end
        end

        ST_MOD: begin
          y_reg   <= y_reg << 1;
          bit_reg <= bit_reg - 1'b1;
          for (l = 0; l < `BPD_NUM_AL; l = l + 1) begin
            ymod_reg[l] <= ymod_step[l];
          end
          if (bit_reg == {BIT_W{1'b0}}) begin
            state_reg <= first_found ? ST_PAIRS : ST_DRAIN;
          end
        end

        ST_PAIRS: begin
          if (size_rest != {SIZES{1'b0}}) begin
            size_left_reg <= size_rest;
          end else if (!last_m) begin
            m_reg         <= m_reg + 1'b1;
            num_reg       <= num_reg + {{(NUM_W - NCCE_W) {1'b0}}, ncce};
            size_left_reg <= set_sizes[SIZES*pair_set+:SIZES];
          end else if (next_found) begin
            group_reg     <= next_group;
            m_reg         <= {M_W{1'b0}};
            num_reg       <= {NUM_W{1'b0}};
            size_left_reg <= next_sizes;
          end else begin
            state_reg <= ST_DRAIN;
          end
        end

        ST_DRAIN: begin
          if (!p1_valid_reg && !p2_valid_reg && !p3_valid_reg) begin
            state_reg    <= ST_IDLE;
            done_reg     <= 1'b1;
            done_buf_reg <= run_buf_reg;
          end
        end

        default: state_reg <= ST_IDLE;
      endcase

      if (cancel_run) begin
        state_reg <= ST_IDLE;
        done_reg  <= 1'b0;
      end
    end
  end

  // Stage 1: x = floor(m * N_CCE / L), upper quotient bits by M_L
  wire [NUM_W-1:0] pair_num = num_reg >> pair_al;
  reg [ML_W-1:0] div1_trial;
  reg [ML_W-2:0] div1_rem;
  reg [QUOT_W-QUOT_SPLIT-1:0] div1_quot;

  always @(*) begin
    div1_rem = {1'b0, pair_num[NUM_W-1:QUOT_W]};
    for (k = QUOT_W - 1; k >= QUOT_SPLIT; k = k - 1) begin
      div1_trial = {div1_rem, pair_num[k]};
      div1_quot[k-QUOT_SPLIT] = (div1_trial >= pair_ml);
      div1_rem = div1_quot[k-QUOT_SPLIT] ? div1_trial[ML_W-2:0] - pair_ml[ML_W-2:0] :
          div1_trial[ML_W-2:0];
    end
  end

  // Stage 2: lower quotient bits
  reg [ML_W-1:0] div2_trial;
  reg [ML_W-2:0] div2_rem;
  reg [QUOT_SPLIT-1:0] div2_quot;

  always @(*) begin
    div2_rem = p1_rem_reg;
    for (k = QUOT_SPLIT - 1; k >= 0; k = k - 1) begin
      div2_trial = {div2_rem, p1_num_reg[k]};
      div2_quot[k] = (div2_trial >= p1_ml_reg);
      div2_rem = div2_quot[k] ? div2_trial[ML_W-2:0] - p1_ml_reg[ML_W-2:0] : div2_trial[ML_W-2:0];
    end
  end

  // Stage 3: first CCE, skip rule and merge keys
  wire [NCCE_W-1:0] p2_ncce_al = ncce >> p2_al_reg;
  reg  [NCCE_W-1:0] p2_ymod;

  always @(*) begin
    p2_ymod = {NCCE_W{1'b0}};
    for (l = 0; l < `BPD_NUM_AL; l = l + 1) begin
      if (set_ue[p2_set_reg] && (p2_al_reg == l[AL_W-1:0])) p2_ymod = ymod_reg[l];
    end
  end

  wire [NCCE_W:0] p2_sum = {1'b0, p2_ymod} + {1'b0, p2_quot_reg};
  wire [NCCE_W-1:0] p2_hash = (p2_sum >= {1'b0, p2_ncce_al}) ? p2_sum[NCCE_W-1:0] - p2_ncce_al :
      p2_sum[NCCE_W-1:0];
  wire [NCCE_W-1:0] p2_cce = p2_hash << p2_al_reg;
  wire [A_W-1:0] p2_a = sizes[A_W*p2_size_reg+:A_W];
  wire [E_W-1:0] p2_e = E_PER_CCE << p2_al_reg;
  wire [E_W-1:0] p2_k = {{(E_W - A_W) {1'b0}}, p2_a} + {{(E_W - K_W) {1'b0}}, CRC_LEN};
  reg [SIZES-1:0] p2_same_a;

  always @(*) begin
    for (k = 0; k < SIZES; k = k + 1) begin
      p2_same_a[k] = (sizes[A_W*k+:A_W] == p2_a);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
      p2_valid_reg <= 1'b0;
      p3_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= (state_reg == ST_PAIRS) && !cancel_run;
      p2_valid_reg <= p1_valid_reg && !cancel_run;
      p3_valid_reg <= p2_valid_reg && !cancel_run;
    end
  end

  always @(posedge clk) begin
    p1_al_reg     <= pair_al;
    p1_set_reg    <= pair_set;
    p1_m_reg      <= m_reg;
    p1_size_reg   <= pair_size;
    p1_ml_reg     <= pair_ml;
    p1_rem_reg    <= div1_rem;
    p1_num_reg    <= pair_num[QUOT_SPLIT-1:0];
    p1_quot_reg   <= div1_quot;

    p2_al_reg     <= p1_al_reg;
    p2_set_reg    <= p1_set_reg;
    p2_m_reg      <= p1_m_reg;
    p2_size_reg   <= p1_size_reg;
    p2_quot_reg   <= {p1_quot_reg, div2_quot};

    p3_al_reg     <= p2_al_reg;
    p3_set_reg    <= p2_set_reg;
    p3_m_reg      <= p2_m_reg;
    p3_size_reg   <= p2_size_reg;
    p3_cce_reg    <= p2_cce;
    p3_skip_reg   <= (p2_k > p2_e);
    p3_same_a_reg <= p2_same_a;
    p3_mask_reg   <= set_mask[RNTIS*p2_set_reg+:RNTIS];
  end

  // Stage 4: compare with the earlier jobs of the occasion. At most one
  // entry can match, because a second equal pair would have merged.
  reg [ JOBS-1:0] match;
  reg [ENT_W-1:0] compared;

  always @(*) begin
    for (j = 0; j < JOBS; j = j + 1) begin
      compared = entry_reg[JOBS*run_buf_reg+j];
      match[j] = filled_reg[JOBS*run_buf_reg+j] &&
          (compared[ENT_CCE_LSB+:NCCE_W] == p3_cce_reg) &&
          (compared[ENT_AL_LSB+:AL_W] == p3_al_reg) &&
          p3_same_a_reg[compared[ENT_SIZE_LSB+:SIZE_IDX_W]] &&
          ((compared[ENT_SET] == p3_set_reg) || keys_equal);
    end
  end

  wire [CNT_W-1:0] run_jobs = jobs_reg[run_buf_reg];
  wire pair_skip = p3_valid_reg && p3_skip_reg;
  wire pair_merge = p3_valid_reg && !p3_skip_reg && (match != {JOBS{1'b0}});
  wire pair_append = p3_valid_reg && !p3_skip_reg && (match == {JOBS{1'b0}}) &&
      (run_jobs != JOBS[CNT_W-1:0]);
  wire [JOB_W-1:0] append_idx = run_jobs[JOB_W-1:0];
  wire [ENT_W-1:0] new_entry = {
    p3_mask_reg, p3_size_reg, p3_m_reg, p3_set_reg, p3_al_reg, p3_cce_reg
  };

  // Job tables hold data only; filled_reg says which entries count.
  always @(posedge clk) begin
    for (j = 0; j < JOBS; j = j + 1) begin
      if (pair_merge && match[j]) begin
        entry_reg[JOBS*run_buf_reg+j][ENT_MASK_LSB+:RNTIS] <=
            entry_reg[JOBS*run_buf_reg+j][ENT_MASK_LSB+:RNTIS] | p3_mask_reg;
      end
    end
    if (pair_append) begin
      entry_reg[{run_buf_reg, append_idx}] <= new_entry;
    end
  end

  // Counts, cleared by the start of the buffer's next occasion
  always @(posedge clk) begin
    if (!rst_n) begin
      filled_reg <= {(BUFS * JOBS) {1'b0}};
      for (b = 0; b < BUFS; b = b + 1) begin
        jobs_reg[b]    <= {CNT_W{1'b0}};
        skipped_reg[b] <= {PAIR_W{1'b0}};
        merged_reg[b]  <= {PAIR_W{1'b0}};
      end
    end else begin
      if (pair_skip) begin
        skipped_reg[run_buf_reg] <= skipped_reg[run_buf_reg] + 1'b1;
      end
      if (pair_merge) begin
        merged_reg[run_buf_reg] <= merged_reg[run_buf_reg] + 1'b1;
      end
      if (pair_append) begin
        jobs_reg[run_buf_reg] <= run_jobs + 1'b1;
        filled_reg[{run_buf_reg, append_idx}] <= 1'b1;
      end
      for (b = 0; b < BUFS; b = b + 1) begin
        if (start_hit[b]) begin
          jobs_reg[b]    <= {CNT_W{1'b0}};
          skipped_reg[b] <= {PAIR_W{1'b0}};
          merged_reg[b]  <= {PAIR_W{1'b0}};
          filled_reg[JOBS*b+:JOBS] <= {JOBS{1'b0}};
        end
      end
    end
  end

  // A cancel or a new start in the cycle of exp_done still withdraws it.
  assign exp_done = done_reg && !exp_cancel[done_buf_reg] && !start_hit[done_buf_reg];
  assign exp_done_buf = done_buf_reg;
  assign exp_jobs = jobs_reg[done_buf_reg];
  assign exp_skipped = skipped_reg[done_buf_reg];
  assign exp_merged = merged_reg[done_buf_reg];
  assign live_skipped_flat = {skipped_reg[1], skipped_reg[0]};
  assign live_merged_flat = {merged_reg[1], merged_reg[0]};

  // Descriptor read
  wire [ENT_W-1:0] rd_entry = entry_reg[{job_rd_buf, job_rd_idx}];
  wire [`BPD_OCC_W-1:0] rd_slot = slot_reg[job_rd_buf];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OS_W-1:0] rd_os = os_flat[rd_slot*OS_W+:OS_W];
  wire [`BPD_RNTI_W-1:0] rd_ue_rnti = rd_os[`BPD_OS_UE_RNTI];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [AL_W-1:0] rd_al = rd_entry[ENT_AL_LSB+:AL_W];
  wire rd_set = rd_entry[ENT_SET];
  wire [SIZE_IDX_W-1:0] rd_size = rd_entry[ENT_SIZE_LSB+:SIZE_IDX_W];
  wire rd_scramble = rd_set ? rd_os[`BPD_OS_SETS_LSB+SET_W+`BPD_SET_SCRAMBLE] :
      rd_os[`BPD_OS_SETS_LSB+`BPD_SET_SCRAMBLE];
  wire [SIZES*A_W-1:0] rd_sizes = rd_os[`BPD_OS_SIZES];
  wire [A_W-1:0] rd_a = rd_sizes[A_W*rd_size+:A_W];
  wire [K_W-1:0] rd_k = rd_a + CRC_LEN;
  wire [E_W-1:0] rd_e = E_PER_CCE << rd_al;
  wire [`BPD_NCODE_W-1:0] rd_ncode = (rd_al == `BPD_AL_1) ? `BPD_NCODE_128 :
      (rd_al == `BPD_AL_2) ? `BPD_NCODE_256 : `BPD_NCODE_512;
  wire [LEN_W-1:0] rd_n = N_MIN << rd_ncode;
  wire [MODE_CMP_W-1:0] rd_k16 = {{(MODE_CMP_W - K_W - 4) {1'b0}}, rd_k, 4'b0000};
  wire [MODE_CMP_W-1:0] rd_e7 = {rd_e, 3'b000} - {{(MODE_CMP_W - E_W) {1'b0}}, rd_e};
  reg [`BPD_MODE_W-1:0] rd_mode;

  always @(*) begin
    if (rd_e >= {{(E_W - LEN_W) {1'b0}}, rd_n}) begin
      rd_mode = `BPD_MODE_REPEAT;
    end else if (rd_k16 <= rd_e7) begin
      rd_mode = `BPD_MODE_PUNCTURE;
    end else begin
      rd_mode = `BPD_MODE_SHORTEN;
    end
  end

  wire [KEY_W-1:0] rd_key = rd_scramble ? rd_ue_rnti[KEY_W-1:0] : {KEY_W{1'b0}};
  wire [CNT_W-1:0] rd_jobs = jobs_reg[job_rd_buf];
  wire rd_last = ({1'b0, job_rd_idx} + 1'b1 == rd_jobs);
  reg [`BPD_JD_W-1:0] rd_jd;

  always @(*) begin
    rd_jd                    = {`BPD_JD_W{1'b0}};
    rd_jd[`BPD_JD_OCC]       = rd_slot;
    rd_jd[`BPD_JD_JOB]       = job_rd_idx;
    rd_jd[`BPD_JD_BUF]       = job_rd_buf;
    rd_jd[`BPD_JD_CCE]       = rd_entry[ENT_CCE_LSB+:NCCE_W];
    rd_jd[`BPD_JD_AL]        = rd_al;
    rd_jd[`BPD_JD_SET]       = rd_set;
    rd_jd[`BPD_JD_M]         = rd_entry[ENT_M_LSB+:M_W];
    rd_jd[`BPD_JD_SIZE_IDX]  = rd_size;
    rd_jd[`BPD_JD_A]         = rd_a;
    rd_jd[`BPD_JD_K]         = rd_k;
    rd_jd[`BPD_JD_E]         = rd_e;
    rd_jd[`BPD_JD_NCODE]     = rd_ncode;
    rd_jd[`BPD_JD_MODE]      = rd_mode;
    rd_jd[`BPD_JD_CINIT]     = {rd_key, rd_os[`BPD_OS_NID]};
    rd_jd[`BPD_JD_RNTI_MASK] = rd_entry[ENT_MASK_LSB+:RNTIS];
    rd_jd[`BPD_JD_LSIZE]     = rd_os[`BPD_OS_LSIZE];
    rd_jd[`BPD_JD_RNTIS]     = rd_os[`BPD_OS_RNTIS];
    rd_jd[`BPD_JD_CTX]       = rd_os[`BPD_OS_CTX];
    rd_jd[`BPD_JD_LAST]      = rd_last;
  end

  assign job_rd_jd = rd_jd;

endmodule
