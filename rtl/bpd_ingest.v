// Soft-bit input framing and the two CCE buffers.
// A first beat is taken only while an occasion slot and a CCE buffer are
// free, and inside an occasion every offered beat is taken. Beats are clamped
// and written one cycle later at their beat number into the occasion's
// buffer, while the malformed checks collect their flags. occ_end leaves with
// the write of the last beat, so a reader that starts on it finds every beat.

`include "bpd_defs.vh"

module bpd_ingest (
    input  wire                                clk,
    input  wire                                rst_n,
    // Soft-bit stream
    input  wire                                s_axis_tvalid,
    output wire                                s_axis_tready,
    input  wire [        `BPD_BEAT_DATA_W-1:0] s_axis_tdata,
    input  wire [            `BPD_TUSER_W-1:0] s_axis_tuser,
    input  wire                                s_axis_tlast,
    // Active configuration
    input  wire [            `BPD_NUM_CTX-1:0] act_enable,
    input  wire [`BPD_NUM_CTX*`BPD_NCCE_W-1:0] act_ncce_flat,
    // Occasion slots
    input  wire                                occ_slot_avail,
    input  wire [              `BPD_OCC_W-1:0] occ_free_slot,
    output wire                                occ_accept,
    output wire [              `BPD_CTX_W-1:0] occ_accept_ctx,
    output wire [          `BPD_SLOTNUM_W-1:0] occ_accept_slotnum,
    output wire [              `BPD_TAG_W-1:0] occ_accept_tag,
    // Abort
    input  wire                                abort_valid,
    input  wire [              `BPD_CTX_W-1:0] abort_ctx,
    // Occasion events
    output wire                                occ_start,
    output wire [              `BPD_OCC_W-1:0] occ_start_slot,
    output wire                                occ_start_buf,
    output wire                                occ_end,
    output wire [              `BPD_OCC_W-1:0] occ_end_slot,
    output wire [              `BPD_MAL_W-1:0] occ_end_reason,
    output wire                                occ_end_aborted,
    input  wire [       `BPD_NUM_CCE_BUFS-1:0] buf_release,
    // Buffer read
    input  wire                                rd_en,
    input  wire                                rd_buf,
    input  wire [             `BPD_BEAT_W-1:0] rd_addr,
    output wire [        `BPD_BEAT_DATA_W-1:0] rd_data
);

  localparam LLRS = `BPD_LLRS_PER_BEAT;
  localparam LLR_W = `BPD_LLR_IN_W;
  localparam BEAT_BITS = `BPD_BEAT_DATA_W;
  localparam BEAT_W = `BPD_BEAT_W;
  localparam NCCE_W = `BPD_NCCE_W;
  localparam BUFS = `BPD_NUM_CCE_BUFS;
  localparam REASONS = 5;
  localparam [BEAT_W-1:0] BEAT_SATURATED = {BEAT_W{1'b1}};
  localparam [`BPD_SLOTNUM_W-1:0] SLOTNUM_MAX = `BPD_SLOTNUM_MAX;
  localparam [LLR_W-1:0] LLR_MOST_NEGATIVE = {1'b1, {(LLR_W - 1) {1'b0}}};
  localparam [LLR_W-1:0] LLR_CLAMPED = {1'b1, {(LLR_W - 2) {1'b0}}, 1'b1};

  // Flag k - 1 stands for reason code k
  localparam FLAG_DISABLED = 0;
  localparam FLAG_SLOTNUM = 1;
  localparam FLAG_TUSER = 2;
  localparam FLAG_EARLY = 3;
  localparam FLAG_LATE = 4;

  // An early end is only seen on the last beat, which closes the occasion,
  // so its flag is never stored. flags_reg holds the others in code order.
  localparam STORED = REASONS - 1;

  integer                    clamp_llr;

  // Framing state
  reg                        in_occ_reg;
  reg                        aborted_reg;
  reg     [      STORED-1:0] flags_reg;
  reg     [      BEAT_W-1:0] beat_reg;
  reg     [      BEAT_W-1:0] last_index_reg;
  reg     [`BPD_TUSER_W-1:0] tuser_reg;
  reg     [  `BPD_OCC_W-1:0] slot_reg;
  reg                        buf_reg;
  reg     [        BUFS-1:0] buf_owned_reg;

  // Acceptance
  wire    [        BUFS-1:0] buf_free = ~buf_owned_reg;
  wire                       new_buf = ~buf_free[0];

  assign s_axis_tready = rst_n & (in_occ_reg | (occ_slot_avail & (|buf_free)));

  wire beat_fire = s_axis_tvalid & s_axis_tready;
  wire first_beat = beat_fire & ~in_occ_reg;
  wire last_beat = beat_fire & s_axis_tlast;

  // First-beat configuration
  wire [`BPD_CTX_W-1:0] first_ctx = s_axis_tuser[`BPD_TUSER_CTX];
  wire [NCCE_W-1:0] first_ncce = act_ncce_flat[NCCE_W*first_ctx+:NCCE_W];
  wire [BEAT_W-1:0] first_ncce_wide = {{(BEAT_W - NCCE_W) {1'b0}}, first_ncce};
  wire [BEAT_W-1:0] first_last_index = (first_ncce_wide << 3) + first_ncce_wide - 1'b1;

  // Checks of the beat at the input
  wire [BEAT_W-1:0] beat_index = in_occ_reg ? beat_reg : {BEAT_W{1'b0}};
  wire [BEAT_W-1:0] last_index = in_occ_reg ? last_index_reg : first_last_index;
  wire [`BPD_CTX_W-1:0] occ_ctx = in_occ_reg ? tuser_reg[`BPD_TUSER_CTX] : first_ctx;
  wire abort_hit = abort_valid & (abort_ctx == occ_ctx) & (in_occ_reg | first_beat);
  wire aborted_now = (in_occ_reg & aborted_reg) | abort_hit;
  wire in_length = beat_index <= last_index;

  reg [REASONS-1:0] beat_flags;
  reg [REASONS-1:0] flags_now;
  reg [`BPD_MAL_W-1:0] reason_now;
  integer flag;

  always @(*) begin
    beat_flags = {REASONS{1'b0}};
    beat_flags[FLAG_DISABLED] = ~in_occ_reg & ~act_enable[first_ctx];
    beat_flags[FLAG_SLOTNUM] = ~in_occ_reg & (s_axis_tuser[`BPD_TUSER_SLOTNUM] > SLOTNUM_MAX);
    beat_flags[FLAG_TUSER] = in_occ_reg & (s_axis_tuser != tuser_reg);
    beat_flags[FLAG_EARLY] = s_axis_tlast & (beat_index < last_index);
    beat_flags[FLAG_LATE] = ~s_axis_tlast & (beat_index == last_index);
    flags_now = (in_occ_reg ? {flags_reg[STORED-1:FLAG_EARLY], 1'b0, flags_reg[FLAG_EARLY-1:0]} :
        {REASONS{1'b0}}) | beat_flags;
  end

  // Lowest code wins
  always @(*) begin
    reason_now = `BPD_MAL_NONE;
    for (flag = REASONS - 1; flag >= 0; flag = flag - 1) begin
      if (flags_now[flag]) begin
        reason_now = flag[`BPD_MAL_W-1:0] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_occ_reg     <= 1'b0;
      aborted_reg    <= 1'b0;
      flags_reg      <= {STORED{1'b0}};
      beat_reg       <= {BEAT_W{1'b0}};
      last_index_reg <= {BEAT_W{1'b0}};
      tuser_reg      <= {`BPD_TUSER_W{1'b0}};
      slot_reg       <= {`BPD_OCC_W{1'b0}};
      buf_reg        <= 1'b0;
    end else begin
      if (first_beat) begin
        last_index_reg <= first_last_index;
        tuser_reg      <= s_axis_tuser;
        slot_reg       <= occ_free_slot;
        buf_reg        <= new_buf;
      end

      if (last_beat) begin
        in_occ_reg  <= 1'b0;
        aborted_reg <= 1'b0;
        flags_reg   <= {STORED{1'b0}};
      end else if (beat_fire) begin
        in_occ_reg  <= 1'b1;
        aborted_reg <= aborted_now;
        flags_reg   <= {flags_now[REASONS-1:FLAG_EARLY+1], flags_now[FLAG_EARLY-1:0]};
      end else if (in_occ_reg) begin
        aborted_reg <= aborted_now;
      end

      // The count stops at its top so a long malformed occasion never wraps
      // back into the length checks.
      if (beat_fire) begin
        beat_reg <= (beat_index == BEAT_SATURATED) ? BEAT_SATURATED : beat_index + 1'b1;
      end
    end
  end

  // Buffer ownership
  reg [BUFS-1:0] buf_taken;

  always @(*) begin
    buf_taken = {BUFS{1'b0}};
    buf_taken[new_buf] = first_beat;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      buf_owned_reg <= {BUFS{1'b0}};
    end else begin
      buf_owned_reg <= (buf_owned_reg & ~buf_release) | buf_taken;
    end
  end

  // Slot allocation and start
  assign occ_accept = first_beat;
  assign occ_accept_ctx = first_ctx;
  assign occ_accept_slotnum = s_axis_tuser[`BPD_TUSER_SLOTNUM];
  assign occ_accept_tag = s_axis_tuser[`BPD_TUSER_TAG];
  assign occ_start = first_beat;
  assign occ_start_slot = occ_free_slot;
  assign occ_start_buf = new_buf;

  // End, in the cycle of the last write
  reg                  end_reg;
  reg [`BPD_OCC_W-1:0] end_slot_reg;
  reg [`BPD_MAL_W-1:0] end_reason_reg;
  reg                  end_aborted_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      end_reg         <= 1'b0;
      end_slot_reg    <= {`BPD_OCC_W{1'b0}};
      end_reason_reg  <= `BPD_MAL_NONE;
      end_aborted_reg <= 1'b0;
    end else begin
      end_reg <= last_beat;
      if (last_beat) begin
        end_slot_reg    <= in_occ_reg ? slot_reg : occ_free_slot;
        end_reason_reg  <= aborted_now ? `BPD_MAL_NONE : reason_now;
        end_aborted_reg <= aborted_now;
      end
    end
  end

  assign occ_end = end_reg;
  assign occ_end_slot = end_slot_reg;
  assign occ_end_reason = end_reason_reg;
  assign occ_end_aborted = end_aborted_reg;

  // Write stage
  // An aborted occasion stores nothing more, and beats past the expected
  // length are dropped.
  reg                 wr_en_reg;
  reg                 wr_buf_reg;
  reg [   BEAT_W-1:0] wr_addr_reg;
  reg [BEAT_BITS-1:0] wr_data_reg;
  reg [BEAT_BITS-1:0] clamped;

  always @(*) begin
    clamped = s_axis_tdata;
    for (clamp_llr = 0; clamp_llr < LLRS; clamp_llr = clamp_llr + 1) begin
      if (s_axis_tdata[LLR_W*clamp_llr+:LLR_W] == LLR_MOST_NEGATIVE) begin
        clamped[LLR_W*clamp_llr+:LLR_W] = LLR_CLAMPED;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_en_reg <= 1'b0;
    end else begin
      wr_en_reg <= beat_fire & ~aborted_now & in_length;
    end
  end

  always @(posedge clk) begin
    if (beat_fire) begin
      wr_buf_reg  <= in_occ_reg ? buf_reg : new_buf;
      wr_addr_reg <= beat_index;
      wr_data_reg <= clamped;
    end
  end

  // CCE buffers
  reg  [          1:0] rd_buf_pipe_reg;
  wire [BEAT_BITS-1:0] buf_data        [0:BUFS-1];

  genvar b;
  generate
    for (b = 0; b < BUFS; b = b + 1) begin : g_buf
      wire write = wr_en_reg & (wr_buf_reg == b);
      wire read = rd_en & (rd_buf == b);

      bpd_ram_1p u_ram (
          .clk    (clk),
          .rst_n  (rst_n),
          .en     (write | read),
          .we     (write),
          .addr   (write ? wr_addr_reg : rd_addr),
          .wr_data(wr_data_reg),
          .rd_data(buf_data[b])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_buf_pipe_reg <= 2'b00;
    end else begin
      rd_buf_pipe_reg <= {rd_buf_pipe_reg[0], rd_buf};
    end
  end

  assign rd_data = buf_data[rd_buf_pipe_reg[1]];

endmodule
