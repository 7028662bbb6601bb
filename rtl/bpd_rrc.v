// Candidate read, descrambling, rate recovery and sub-block deinterleaving.
// The candidate's beats are read two in every three cycles and regrouped into
// eight soft bits a cycle, which is the rate of the Gold generator. Each group
// is written, two quads of four, into a flip-flop buffer indexed by the rate
// recovered position n, and repetition adds into what an earlier pass left.
// Once the last group is in, the channel words are read out in codeword order
// through the inverse of the sub-block pattern.

`include "bpd_defs.vh"

module bpd_rrc (
    input  wire                        clk,
    input  wire                        rst_n,
    // Job
    input  wire                        fe_start,
    // Only the buffer, CCE, AL, E, code length, mode and c_init are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       `BPD_JD_W-1:0] fe_jd,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                        rr_done,
    // CCE buffer read
    output wire                        rd_en,
    output wire                        rd_buf,
    output wire [     `BPD_BEAT_W-1:0] rd_addr,
    input  wire [`BPD_BEAT_DATA_W-1:0] rd_data,
    // Channel buffer write
    output wire                        cb_wr_en,
    output wire [  `BPD_CB_ADDR_W-1:0] cb_wr_addr,
    output wire [  `BPD_CB_DATA_W-1:0] cb_wr_data
);

  localparam IN_W = `BPD_LLR_IN_W;
  localparam CH_W = `BPD_CH_W;
  localparam BEAT_W = `BPD_BEAT_W;
  localparam LANES = `BPD_CB_LLRS;
  localparam QUAD = 4;
  localparam QUAD_BITS = QUAD * CH_W;
  localparam QUADS = `BPD_N_MAX / QUAD;
  localparam QUAD_W = 7;
  localparam GROUP_W = 8;
  localparam BEATS_W = 8;
  localparam QCOUNT_W = 9;
  localparam WORD_W = `BPD_CB_ADDR_W;
  localparam SUM_W = CH_W + 1;
  localparam integer CH_MAX_INT = `BPD_CH_MAX;
  localparam signed [SUM_W-1:0] SUM_MAX = CH_MAX_INT[SUM_W-1:0];
  localparam signed [SUM_W-1:0] SUM_MIN = -CH_MAX_INT[SUM_W-1:0];
  localparam [CH_W-1:0] LLR_SHORTENED = CH_MAX_INT[CH_W-1:0];
  localparam [1:0] PHASE_LOW = 2'd0;
  localparam [1:0] PHASE_MIXED = 2'd1;
  localparam [1:0] PHASE_HELD = 2'd2;

  integer lane;

  // Source block of codeword block j under the pattern of TS 38.212 section
  // 5.4.1.1, that is the inverse of P
  function [4:0] subblock_source;
    input [4:0] block;
    begin
      case (block)
        5'd3: subblock_source = 5'd4;
        5'd4: subblock_source = 5'd3;
        5'd9: subblock_source = 5'd10;
        5'd10: subblock_source = 5'd12;
        5'd11: subblock_source = 5'd14;
        5'd12: subblock_source = 5'd16;
        5'd13: subblock_source = 5'd18;
        5'd14: subblock_source = 5'd20;
        5'd15: subblock_source = 5'd22;
        5'd16: subblock_source = 5'd9;
        5'd17: subblock_source = 5'd11;
        5'd18: subblock_source = 5'd13;
        5'd19: subblock_source = 5'd15;
        5'd20: subblock_source = 5'd17;
        5'd21: subblock_source = 5'd19;
        5'd22: subblock_source = 5'd21;
        5'd27: subblock_source = 5'd28;
        5'd28: subblock_source = 5'd27;
        default: subblock_source = block;
      endcase
    end
  endfunction

  // Job parameters
  reg buf_reg;
  reg [BEAT_W-1:0] base_addr_reg;
  reg [BEATS_W-1:0] beats_reg;
  reg [GROUP_W-1:0] last_group_reg;
  reg [QCOUNT_W-1:0] e_quads_reg;
  reg [QUAD_W-1:0] quad_mask_reg;
  reg [QUAD_W-1:0] punct_quads_reg;
  // A pass is N / 8 groups, 16, 32 or 64, so only bits 6:4 are kept.
  reg [GROUP_W-2:4] pass_groups_reg;
  reg [WORD_W-1:0] last_word_reg;
  reg [`BPD_NCODE_W-1:0] ncode_reg;
  reg [`BPD_MODE_W-1:0] mode_reg;

  wire [`BPD_NCCE_W-1:0] jd_cce = fe_jd[`BPD_JD_CCE];
  wire [`BPD_AL_W-1:0] jd_al = fe_jd[`BPD_JD_AL];
  wire [`BPD_E_W-1:0] jd_e = fe_jd[`BPD_JD_E];
  wire [`BPD_NCODE_W-1:0] jd_ncode = fe_jd[`BPD_JD_NCODE];
  wire [BEAT_W-1:0] jd_cce_wide = {{(BEAT_W - `BPD_NCCE_W) {1'b0}}, jd_cce};
  wire [QUAD_W:0] jd_n_quads = (jd_ncode == `BPD_NCODE_128) ? 8'd32 :
      (jd_ncode == `BPD_NCODE_256) ? 8'd64 : 8'd128;
  wire [QUAD_W-1:0] jd_punct_quads = jd_n_quads[QUAD_W-1:0] - jd_e[QUAD_W+1:2];

  always @(posedge clk) begin
    if (!rst_n) begin
      buf_reg         <= 1'b0;
      base_addr_reg   <= {BEAT_W{1'b0}};
      beats_reg       <= {BEATS_W{1'b0}};
      last_group_reg  <= {GROUP_W{1'b0}};
      e_quads_reg     <= {QCOUNT_W{1'b0}};
      quad_mask_reg   <= {QUAD_W{1'b0}};
      punct_quads_reg <= {QUAD_W{1'b0}};
      pass_groups_reg <= {(GROUP_W - 5) {1'b0}};
      last_word_reg   <= {WORD_W{1'b0}};
      ncode_reg       <= `BPD_NCODE_128;
      mode_reg        <= `BPD_MODE_REPEAT;
    end else if (fe_start) begin
      buf_reg         <= fe_jd[`BPD_JD_BUF];
      base_addr_reg   <= (jd_cce_wide << 3) + jd_cce_wide;
      beats_reg       <= 8'd9 << jd_al;
      last_group_reg  <= jd_e[`BPD_E_W-1:3] - {{(GROUP_W - 1) {1'b0}}, jd_e[2:0] == 3'd0};
      e_quads_reg     <= jd_e[QCOUNT_W+1:2];
      quad_mask_reg   <= jd_n_quads[QUAD_W-1:0] - 1'b1;
      punct_quads_reg <= jd_punct_quads;
      pass_groups_reg <= jd_n_quads[QUAD_W:5];
      last_word_reg   <= jd_n_quads[QUAD_W-1:1] - 1'b1;
      ncode_reg       <= jd_ncode;
      mode_reg        <= fe_jd[`BPD_JD_MODE];
    end
  end

  // Read issue
  // A pair of beats gives three groups: beat 2p lanes 0 to 7, beat 2p lanes
  // 8 to 11 with beat 2p + 1 lanes 0 to 3, then beat 2p + 1 lanes 4 to 11.
  reg issue_reg;
  reg [GROUP_W-1:0] issue_group_reg;
  reg [1:0] issue_phase_reg;
  reg [BEATS_W-1:0] issue_beat_reg;

  wire issue_last = issue_reg & (issue_group_reg == last_group_reg);
  wire issue_read = issue_reg & (issue_phase_reg != PHASE_HELD) & (issue_beat_reg < beats_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_reg       <= 1'b0;
      issue_group_reg <= {GROUP_W{1'b0}};
      issue_phase_reg <= PHASE_LOW;
      issue_beat_reg  <= {BEATS_W{1'b0}};
    end else if (fe_start) begin
      issue_reg       <= 1'b1;
      issue_group_reg <= {GROUP_W{1'b0}};
      issue_phase_reg <= PHASE_LOW;
      issue_beat_reg  <= {BEATS_W{1'b0}};
    end else if (issue_reg) begin
      issue_reg       <= ~issue_last;
      issue_group_reg <= issue_group_reg + 1'b1;
      issue_phase_reg <= (issue_phase_reg == PHASE_HELD) ? PHASE_LOW : issue_phase_reg + 1'b1;
      if (issue_read) begin
        issue_beat_reg <= issue_beat_reg + 1'b1;
      end
    end
  end

  assign rd_en   = issue_read;
  assign rd_buf  = buf_reg;
  assign rd_addr = base_addr_reg + {{(BEAT_W - BEATS_W) {1'b0}}, issue_beat_reg};

  // Read latency, two cycles
  reg               flight_valid_reg;
  reg [        1:0] flight_phase_reg;
  reg [GROUP_W-1:0] flight_group_reg;
  reg               flight_last_reg;
  reg               data_valid_reg;
  reg [        1:0] data_phase_reg;
  reg [GROUP_W-1:0] data_group_reg;
  reg               data_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      flight_valid_reg <= 1'b0;
      data_valid_reg   <= 1'b0;
    end else begin
      flight_valid_reg <= issue_reg & ~fe_start;
      data_valid_reg   <= flight_valid_reg & ~fe_start;
    end
    flight_phase_reg <= issue_phase_reg;
    flight_group_reg <= issue_group_reg;
    flight_last_reg  <= issue_last;
    data_phase_reg   <= flight_phase_reg;
    data_group_reg   <= flight_group_reg;
    data_last_reg    <= flight_last_reg;
  end

  // Regrouping and descrambling
  wire [     LANES-1:0] chips;
  reg  [LANES*IN_W-1:0] held_reg;
  reg  [LANES*IN_W-1:0] group;
  reg  [LANES*IN_W-1:0] descrambled;
  reg                   soft_valid_reg;
  reg                   soft_last_reg;
  reg  [LANES*IN_W-1:0] soft_reg;

  localparam HALF_BITS = QUAD * IN_W;

  always @(*) begin
    case (data_phase_reg)
      PHASE_LOW: group = rd_data[LANES*IN_W-1:0];
      PHASE_MIXED: group = {rd_data[HALF_BITS-1:0], held_reg[HALF_BITS-1:0]};
      default: group = held_reg;
    endcase
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      descrambled[IN_W*lane+:IN_W] = chips[lane] ? -group[IN_W*lane+:IN_W] : group[IN_W*lane+:IN_W];
    end
  end

  always @(posedge clk) begin
    if (data_valid_reg) begin
      if (data_phase_reg == PHASE_LOW) begin
        held_reg <= {{HALF_BITS{1'b0}}, rd_data[`BPD_BEAT_DATA_W-1:LANES*IN_W]};
      end else begin
        held_reg <= rd_data[`BPD_BEAT_DATA_W-1:HALF_BITS];
      end
    end
  end

  bpb_gold u_gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .load           (fe_start),
      .load_cinit     (fe_jd[`BPD_JD_CINIT]),
      .load_offset_sel(5'd0),
      .step           (data_valid_reg),
      .bits           (chips)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      soft_valid_reg <= 1'b0;
    end else begin
      soft_valid_reg <= data_valid_reg & ~fe_start;
    end
    soft_last_reg <= data_last_reg;
    soft_reg      <= descrambled;
  end

  // Rate recovery into the position buffer
  // Quad n / 4 of the buffer holds y(n) to y(n + 3). Punctured and shortened
  // positions are never written and are substituted at the read-out.
  reg [QUAD_BITS-1:0] position_quad[0:QUADS-1];

  // The quads a group writes are worked out a stage ahead, from the group
  // entering the descrambler, so that the read-modify-write of the buffer
  // starts from registers.
  wire [QCOUNT_W-1:0] data_quad = {data_group_reg, 1'b0};
  wire repeating = mode_reg == `BPD_MODE_REPEAT;
  wire puncturing = mode_reg == `BPD_MODE_PUNCTURE;
  wire [QUAD_W-1:0] quad_offset = puncturing ? punct_quads_reg : {QUAD_W{1'b0}};
  reg [QUAD_W-1:0] target_low_reg;
  reg [QUAD_W-1:0] target_high_reg;
  reg high_valid_reg;
  reg adding_reg;

  always @(posedge clk) begin
    target_low_reg  <= (data_quad[QUAD_W-1:0] + quad_offset) & quad_mask_reg;
    target_high_reg <= (data_quad[QUAD_W-1:0] + quad_offset + 1'b1) & quad_mask_reg;
    high_valid_reg  <= (data_quad + 1'b1) < e_quads_reg;
    adding_reg      <= repeating & (data_group_reg >= {1'b0, pass_groups_reg, 4'd0});
  end

  reg [QUAD_BITS-1:0] write_low;
  reg [QUAD_BITS-1:0] write_high;
  reg [2*QUAD_BITS-1:0] earlier;
  reg [2*QUAD_BITS-1:0] recovered;
  reg signed [SUM_W-1:0] sum;
  reg signed [SUM_W-1:0] soft_value;

  always @(*) begin
    earlier = {position_quad[target_high_reg], position_quad[target_low_reg]};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      soft_value = {{(SUM_W - IN_W) {soft_reg[IN_W*lane+IN_W-1]}}, soft_reg[IN_W*lane+:IN_W]};
      sum = soft_value;
      if (adding_reg) begin
        sum = soft_value + {earlier[CH_W*lane+CH_W-1], earlier[CH_W*lane+:CH_W]};
      end
      if (sum > SUM_MAX) begin
        sum = SUM_MAX;
      end else if (sum < SUM_MIN) begin
        sum = SUM_MIN;
      end
      recovered[CH_W*lane+:CH_W] = sum[CH_W-1:0];
    end
    write_low  = recovered[QUAD_BITS-1:0];
    write_high = recovered[2*QUAD_BITS-1:QUAD_BITS];
  end

  always @(posedge clk) begin
    if (soft_valid_reg) begin
      position_quad[target_low_reg] <= write_low;
      if (high_valid_reg) begin
        position_quad[target_high_reg] <= write_high;
      end
    end
  end

  // Read-out in codeword order
  reg               out_reg;
  reg  [WORD_W-1:0] out_word_reg;
  reg  [QUAD_W-1:0] source_low;
  reg  [QUAD_W-1:0] source_high;

  wire              out_last = out_reg & (out_word_reg == last_word_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      out_reg      <= 1'b0;
      out_word_reg <= {WORD_W{1'b0}};
    end else if (fe_start) begin
      out_reg      <= 1'b0;
      out_word_reg <= {WORD_W{1'b0}};
    end else if (soft_valid_reg & soft_last_reg) begin
      out_reg      <= 1'b1;
      out_word_reg <= {WORD_W{1'b0}};
    end else if (out_reg) begin
      out_reg      <= ~out_last;
      out_word_reg <= out_word_reg + 1'b1;
    end
  end

  always @(*) begin
    case (ncode_reg)
      `BPD_NCODE_128: begin
        source_low  = {2'b00, subblock_source({out_word_reg[3:0], 1'b0})};
        source_high = {2'b00, subblock_source({out_word_reg[3:0], 1'b1})};
      end
      `BPD_NCODE_256: begin
        source_low  = {1'b0, subblock_source(out_word_reg[4:0]), 1'b0};
        source_high = {1'b0, subblock_source(out_word_reg[4:0]), 1'b1};
      end
      default: begin
        source_low  = {subblock_source(out_word_reg[5:1]), out_word_reg[0], 1'b0};
        source_high = {subblock_source(out_word_reg[5:1]), out_word_reg[0], 1'b1};
      end
    endcase
  end

  function [QUAD_BITS-1:0] channel_quad;
    input [QUAD_W-1:0] source;
    input [QUAD_BITS-1:0] stored;
    begin
      if (mode_reg == `BPD_MODE_PUNCTURE && source < punct_quads_reg) begin
        channel_quad = {QUAD_BITS{1'b0}};
      end else if (mode_reg == `BPD_MODE_SHORTEN && {2'b00, source} >= e_quads_reg) begin
        channel_quad = {QUAD{LLR_SHORTENED}};
      end else begin
        channel_quad = stored;
      end
    end
  endfunction

  reg                      cb_wr_en_reg;
  reg [        WORD_W-1:0] cb_wr_addr_reg;
  reg [`BPD_CB_DATA_W-1:0] cb_wr_data_reg;
  reg                      last_write_reg;
  reg                      done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cb_wr_en_reg   <= 1'b0;
      last_write_reg <= 1'b0;
      done_reg       <= 1'b0;
    end else begin
      cb_wr_en_reg   <= out_reg & ~fe_start;
      last_write_reg <= out_last & ~fe_start;
      done_reg       <= last_write_reg & ~fe_start;
    end
    cb_wr_addr_reg <= out_word_reg;
    cb_wr_data_reg <= {
      channel_quad(source_high, position_quad[source_high]),
      channel_quad(source_low, position_quad[source_low])
    };
  end

  assign cb_wr_en = cb_wr_en_reg;
  assign cb_wr_addr = cb_wr_addr_reg;
  assign cb_wr_data = cb_wr_data_reg;
  assign rr_done = done_reg;

endmodule
