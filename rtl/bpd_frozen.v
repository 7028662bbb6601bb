// Frozen descriptor of one job. On fe_start we walk the reliability sequence
// of the job's N, eight entries a cycle, pass over the pre-frozen positions of
// the rate matching, and take the next positions until K are taken. Side by
// side we walk the input interleaver pattern four entries a cycle and pack the
// payload positions. The information flags are kept in reliability order and
// put into position order by fixed wiring, and the rate-0 flags follow from
// them by an AND tree, so the whole descriptor is written in one cycle.

`include "bpd_defs.vh"

module bpd_frozen (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 fe_start,
    // Only the code fields of the job descriptor matter here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`BPD_JD_W-1:0] fe_jd,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                 fz_busy,
    output wire                 fz_done,
    output wire                 fd_wr_en,
    output wire [`BPD_FD_W-1:0] fd_wr_data
);

  // The shared tables also hold the CRC columns and the forward sub-block
  // pattern, which other units use.
  /* verilator lint_off UNUSEDPARAM */
  `include "bpd_tables.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N_MAX = `BPD_N_MAX;
  localparam N_W = `BPD_N_W;
  localparam K_W = `BPD_K_W;
  localparam K_MAX = `BPD_K_MAX;
  localparam REL_LANES = 8;
  localparam REL_GROUPS = N_MAX / REL_LANES;
  localparam GROUP_W = 6;
  localparam IL_LANES = 4;
  localparam IL_LAST = (K_MAX + IL_LANES - 1) / IL_LANES - 1;
  localparam LANE_CNT_W = 4;
  localparam CYCLE_W = 7;
  localparam SUB_W = 5;
  localparam R0_W = N_MAX - 2;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_WRITE = 2'd2;
  localparam [1:0] ST_DONE = 2'd3;

  localparam [CYCLE_W-1:0] IL_LAST_CYCLE = IL_LAST[CYCLE_W-1:0];
  localparam [K_W-1:0] K_MAX_VALUE = K_MAX;

  // The interleaver pattern padded to 256 entries, so that a lookup with any
  // chunk index stays inside the table. Chunks past the last are never taken.
  localparam IL_PADDED_N = IL_LANES << GROUP_W;
  localparam [IL_PADDED_N*K_W-1:0] IL_PADDED = {{(IL_PADDED_N - K_MAX) * K_W{1'b0}}, BPD_IL_MAX};

  integer j;
  integer r;
  integer d;
  integer i;
  integer s;

  // Job fields. An E of 1024 or more only comes with repetition, which needs
  // no limit, so the top bit of E is not used.
  wire [`BPD_NCODE_W-1:0] jd_ncode = fe_jd[`BPD_JD_NCODE];
  wire [K_W-1:0] jd_k = fe_jd[`BPD_JD_K];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BPD_E_W-1:0] jd_e = fe_jd[`BPD_JD_E];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`BPD_MODE_W-1:0] jd_mode = fe_jd[`BPD_JD_MODE];

  // Code length and the pre-freeze limits of the job
  // N is a multiple of 128, and the four low bits of the last group are
  // always ones.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [N_W:0] jd_n;
  reg [GROUP_W-1:0] jd_last_group;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    case (jd_ncode)
      `BPD_NCODE_128: begin
        jd_n = 10'd128;
        jd_last_group = 6'd15;
      end
      `BPD_NCODE_256: begin
        jd_n = 10'd256;
        jd_last_group = 6'd31;
      end
      default: begin
        jd_n = 10'd512;
        jd_last_group = 6'd63;
      end
    endcase
  end

  // Puncturing freezes J(n) for n < N - E and the positions below
  // 3N/4 - floor(E/2). Shortening freezes J(n) for n >= E. Both limits are
  // taken mod 512, which is exact because E < N in these modes. E is a
  // multiple of 108, so the limits of J(n) are multiples of four and the low
  // limit is even; only their upper bits are kept.
  wire [N_W-1:2] puncture_count = jd_n[N_W-1:2] - jd_e[N_W-1:2];
  wire [N_W-1:1] low_count = jd_n[N_W-1:1] - jd_n[N_W:3] - jd_e[N_W:2];

  // Control
  reg [1:0] state_reg;
  reg [CYCLE_W-1:0] cycle_reg;
  reg walk_valid_reg;
  reg il_valid_reg;
  reg [K_W:0] room_reg;
  reg [K_W-1:0] pos_count_reg;

  // Job parameters
  reg [`BPD_NCODE_W-1:0] ncode_reg;
  reg [K_W-1:0] k_reg;
  // The last group is N / 8 - 1, whose four low bits are ones.
  reg [GROUP_W-1:4] last_group_reg;
  reg puncture_reg;
  reg shorten_reg;
  reg [N_W-1:2] limit_reg;
  reg [N_W-1:1] low_reg;
  reg [K_W-1:0] il_base_reg;

  // Pipeline and results
  reg [REL_LANES-1:0] eligible_reg;
  reg [GROUP_W-1:0] walk_group_reg;
  reg [IL_LANES*K_W-1:0] il_values_reg;
  reg [2:0] il_keep_reg;
  reg [N_MAX-1:0] taken_reg;
  reg [K_MAX*K_W-1:0] pos_reg;

  wire start = fe_start && state_reg == ST_IDLE;
  wire running = state_reg == ST_RUN;
  wire [GROUP_W-1:0] walk_group = cycle_reg[GROUP_W-1:0];
  wire walk_active = running && cycle_reg <= {1'b0, last_group_reg, 4'hF};
  wire il_active = running && cycle_reg <= IL_LAST_CYCLE;
  wire [GROUP_W-1:0] il_chunk = cycle_reg[GROUP_W-1:0];

  // Reliability walk, stage 1: position and pre-freeze of each lane
  reg [N_W-1:0] rank;
  reg [N_W-1:0] position;
  reg [N_W-1:0] sub_position;
  reg pre_frozen;
  reg [REL_LANES-1:0] eligible;

  always @(*) begin
    eligible = {REL_LANES{1'b0}};
    for (j = 0; j < REL_LANES; j = j + 1) begin
      rank = {walk_group, j[2:0]};
      case (ncode_reg)
        `BPD_NCODE_128: begin
          position = BPD_REL_128[N_W*rank[6:0]+:N_W];
          sub_position = {2'd0, BPD_SUBBLOCK_INV[SUB_W*position[6:2]+:SUB_W], position[1:0]};
        end
        `BPD_NCODE_256: begin
          position = BPD_REL_256[N_W*rank[7:0]+:N_W];
          sub_position = {1'd0, BPD_SUBBLOCK_INV[SUB_W*position[7:3]+:SUB_W], position[2:0]};
        end
        default: begin
          position = BPD_REL_512[N_W*rank+:N_W];
          sub_position = {BPD_SUBBLOCK_INV[SUB_W*position[8:4]+:SUB_W], position[3:0]};
        end
      endcase
      pre_frozen = (puncture_reg &&
          (sub_position < {limit_reg, 2'b00} || position < {low_reg, 1'b0})) ||
          (shorten_reg && sub_position >= {limit_reg, 2'b00});
      eligible[j] = !pre_frozen;
    end
  end

  // Reliability walk, stage 2: take eligible lanes while room is left
  reg [LANE_CNT_W-1:0] eligible_before;
  reg [ REL_LANES-1:0] take;
  reg [LANE_CNT_W-1:0] take_count;

  always @(*) begin
    eligible_before = {LANE_CNT_W{1'b0}};
    take = {REL_LANES{1'b0}};
    take_count = {LANE_CNT_W{1'b0}};
    for (j = 0; j < REL_LANES; j = j + 1) begin
      if (eligible_reg[j] && {5'd0, eligible_before} < room_reg) begin
        take[j] = 1'b1;
        take_count = take_count + 1'b1;
      end
      eligible_before = eligible_before + {3'd0, eligible_reg[j]};
    end
  end

  // Interleaver walk, stage 1: keep entries >= 164 - K and pack them
  reg [K_W-1:0] il_entry;
  reg [IL_LANES*K_W-1:0] il_values;
  reg [2:0] il_keep;

  always @(*) begin
    il_values = {IL_LANES * K_W{1'b0}};
    il_keep   = 3'd0;
    for (j = 0; j < IL_LANES; j = j + 1) begin
      il_entry = IL_PADDED[K_W*{il_chunk, j[1:0]}+:K_W];
      if (il_entry >= il_base_reg) begin
        il_values[K_W*il_keep[1:0]+:K_W] = il_entry - il_base_reg;
        il_keep = il_keep + 3'd1;
      end
    end
  end

  // Control and counters
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      cycle_reg <= {CYCLE_W{1'b0}};
      walk_valid_reg <= 1'b0;
      il_valid_reg <= 1'b0;
      room_reg <= {(K_W + 1) {1'b0}};
      pos_count_reg <= {K_W{1'b0}};
    end else begin
      walk_valid_reg <= walk_active;
      il_valid_reg   <= il_active;
      case (state_reg)
        ST_IDLE: begin
          if (fe_start) begin
            state_reg <= ST_RUN;
            cycle_reg <= {CYCLE_W{1'b0}};
            room_reg <= {1'b0, jd_k};
            pos_count_reg <= {K_W{1'b0}};
          end
        end
        ST_RUN: begin
          cycle_reg <= cycle_reg + 1'b1;
          // The last stage-2 cycle follows the longer of the two walks.
          if (!walk_active && !il_active) begin
            state_reg <= ST_WRITE;
          end
        end
        ST_WRITE: state_reg <= ST_DONE;
        default:  state_reg <= ST_IDLE;
      endcase
      if (walk_valid_reg) begin
        room_reg <= room_reg - {5'd0, take_count};
      end
      if (il_valid_reg) begin
        pos_count_reg <= pos_count_reg + {5'd0, il_keep_reg};
      end
    end
  end

  // Job parameters
  always @(posedge clk) begin
    if (start) begin
      ncode_reg <= jd_ncode;
      k_reg <= jd_k;
      last_group_reg <= jd_last_group[GROUP_W-1:4];
      puncture_reg <= jd_mode == `BPD_MODE_PUNCTURE;
      shorten_reg <= jd_mode == `BPD_MODE_SHORTEN;
      limit_reg <= jd_mode == `BPD_MODE_PUNCTURE ? puncture_count : jd_e[N_W-1:2];
      low_reg <= low_count;
      il_base_reg <= K_MAX_VALUE - jd_k;
    end
  end

  // Walk pipelines
  always @(posedge clk) begin
    eligible_reg <= eligible;
    walk_group_reg <= walk_group;
    il_values_reg <= il_values;
    il_keep_reg <= il_keep;
    if (walk_valid_reg) begin
      taken_reg[REL_LANES*walk_group_reg+:REL_LANES] <= take;
    end
  end

  // Payload positions, slot pos_count + i gets packed entry i
  reg [K_MAX-1:0] pos_first;

  always @(*) begin
    for (s = 0; s < K_MAX; s = s + 1) begin
      pos_first[s] = pos_count_reg == s[K_W-1:0];
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < K_MAX; s = s + 1) begin
      if (start) begin
        pos_reg[K_W*s+:K_W] <= {K_W{1'b0}};
      end else if (il_valid_reg) begin
        for (i = 0; i < IL_LANES; i = i + 1) begin
          if (i < il_keep_reg && s >= i && pos_first[s-i]) begin
            pos_reg[K_W*s+:K_W] <= il_values_reg[K_W*i+:K_W];
          end
        end
      end
    end
  end

  // Information flags in position order, zero at and above N
  reg [N_MAX-1:0] info;

  always @(*) begin
    info = {N_MAX{1'b0}};
    case (ncode_reg)
      `BPD_NCODE_128: begin
        for (r = 0; r < 128; r = r + 1) begin
          info[BPD_REL_128[N_W*r+:N_W]] = taken_reg[r];
        end
      end
      `BPD_NCODE_256: begin
        for (r = 0; r < 256; r = r + 1) begin
          info[BPD_REL_256[N_W*r+:N_W]] = taken_reg[r];
        end
      end
      default: begin
        for (r = 0; r < REL_GROUPS * REL_LANES; r = r + 1) begin
          info[BPD_REL_512[N_W*r+:N_W]] = taken_reg[r];
        end
      end
    endcase
  end

  // Rate-0 flags, level d at offset 512 - (1024 >> d)
  reg [R0_W-1:0] rate0;

  always @(*) begin
    rate0 = {R0_W{1'b0}};
    for (i = 0; i < N_MAX / 2; i = i + 1) begin
      rate0[i] = !info[2*i] && !info[2*i+1];
    end
    for (d = 2; d <= 8; d = d + 1) begin
      for (i = 0; i < (N_MAX >> d); i = i + 1) begin
        rate0[N_MAX-(2*N_MAX>>d)+i] = rate0[N_MAX-(4*N_MAX>>d)+2*i] &&
            rate0[N_MAX-(4*N_MAX>>d)+2*i+1];
      end
    end
  end

  // Outputs, held low from the first cycle of a reset
  assign fz_busy = rst_n && state_reg != ST_IDLE;
  assign fd_wr_en = rst_n && state_reg == ST_WRITE;
  assign fz_done = rst_n && state_reg == ST_DONE;

  assign fd_wr_data[`BPD_FD_NCODE] = ncode_reg;
  assign fd_wr_data[`BPD_FD_K] = k_reg;
  assign fd_wr_data[`BPD_FD_INFO] = info;
  assign fd_wr_data[`BPD_FD_R0] = rate0;
  assign fd_wr_data[`BPD_FD_POS] = pos_reg;

endmodule
