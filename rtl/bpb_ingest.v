// LLR stream input, job buffer and descrambling replay.
// Beats of a job are clamped and written into bank A (beats 0 to 63) or bank B
// (beats 64 to 107) of the job buffer at word {slot, beat mod 64}, while the
// framing and tuser checks run. A replay reads both banks in step for 64
// cycles and descrambles the words with two Gold generators, one at nu * 864
// and one 512 chips further on.

`include "bpb_defs.vh"

module bpb_ingest (
    input  wire                                        clk,
    input  wire                                        rst_n,
    // LLR stream
    input  wire                                        s_axis_tvalid,
    output wire                                        s_axis_tready,
    input  wire [`BPB_LLRS_PER_BEAT*`BPB_LLR_IN_W-1:0] s_axis_tdata,
    input  wire [                    `BPB_TUSER_W-1:0] s_axis_tuser,
    input  wire                                        s_axis_tlast,
    // Slot allocation
    input  wire                                        slot_free,
    input  wire [                     `BPB_SLOT_W-1:0] alloc_slot,
    // Job events
    output wire                                        job_start,
    output wire [                      `BPB_CTX_W-1:0] job_start_ctx,
    output wire [                      `BPB_TAG_W-1:0] job_start_tag,
    output wire [                     `BPB_SLOT_W-1:0] job_start_slot,
    output wire                                        job_end,
    output wire [                     `BPB_SLOT_W-1:0] job_end_slot,
    output wire                                        job_end_malformed,
    input  wire                                        abort_cmd,
    input  wire [                      `BPB_CTX_W-1:0] abort_ctx,
    // Replay
    input  wire                                        replay_start,
    input  wire [                     `BPB_SLOT_W-1:0] replay_slot,
    input  wire [                       `BPB_NU_W-1:0] replay_nu,
    input  wire [                     `BPB_CELL_W-1:0] replay_cell,
    output wire                                        replay_busy,
    output wire                                        rp_valid,
    output wire [                     `BPB_WORD_W-1:0] rp_word,
    output wire [`BPB_LLRS_PER_BEAT*`BPB_LLR_IN_W-1:0] rp_data_a,
    output wire [`BPB_LLRS_PER_BEAT*`BPB_LLR_IN_W-1:0] rp_data_b,
    output wire                                        rp_last
);

  localparam LLRS = `BPB_LLRS_PER_BEAT;
  localparam LLR_W = `BPB_LLR_IN_W;
  localparam BEAT_BITS = LLRS * LLR_W;
  localparam LOW_BITS = 32;
  localparam HIGH_BITS = BEAT_BITS - LOW_BITS;
  localparam ADDR_W = `BPB_SLOT_W + `BPB_WORD_W;
  localparam [`BPB_BEAT_W-1:0] LAST_BEAT = `BPB_BEATS - 1;
  localparam [`BPB_BEAT_W-1:0] PAST_BEATS = `BPB_BEATS;
  localparam [`BPB_BEAT_W-1:0] BANK_B_FIRST = `BPB_BANK_A_BEATS;
  localparam integer LAST_WORD_INDEX = `BPB_WORDS - 1;
  localparam [`BPB_WORD_W-1:0] LAST_WORD = LAST_WORD_INDEX[`BPB_WORD_W-1:0];
  localparam [`BPB_WORD_W-1:0] BANK_B_WORDS = `BPB_BANK_B_BEATS;
  localparam [LLR_W-1:0] LLR_MOST_NEGATIVE = {1'b1, {(LLR_W - 1) {1'b0}}};
  localparam [LLR_W-1:0] LLR_CLAMPED = {1'b1, {(LLR_W - 2) {1'b0}}, 1'b1};
  localparam [4:0] SEL_BANK_B = 5'd8;

  integer clamp_llr;
  integer llr;

  // Stream framing
  reg in_job_reg;
  reg drain_reg;
  reg bad_reg;
  reg [`BPB_BEAT_W-1:0] beat_reg;
  reg [`BPB_SLOT_W-1:0] slot_reg;
  reg [`BPB_TUSER_W-1:0] tuser_reg;

  wire beat_fire = s_axis_tvalid & s_axis_tready;
  wire first_beat = beat_fire & ~in_job_reg;
  wire last_beat = beat_fire & s_axis_tlast;
  wire [`BPB_BEAT_W-1:0] beat_index = in_job_reg ? beat_reg : {`BPB_BEAT_W{1'b0}};
  wire [`BPB_SLOT_W-1:0] beat_slot = in_job_reg ? slot_reg : alloc_slot;
  wire [`BPB_CTX_W-1:0]   job_ctx = in_job_reg ? tuser_reg[`BPB_TUSER_CTX_MSB:`BPB_TUSER_CTX_LSB] :
      s_axis_tuser[`BPB_TUSER_CTX_MSB:`BPB_TUSER_CTX_LSB];
  wire abort_hit = abort_cmd & (abort_ctx == job_ctx);
  wire drain_now = (in_job_reg & drain_reg) | abort_hit;
  wire tuser_changed = in_job_reg & (s_axis_tuser != tuser_reg);
  wire short_job = s_axis_tlast & (beat_index < LAST_BEAT);
  wire long_job = ~s_axis_tlast & (beat_index == LAST_BEAT);

  assign s_axis_tready = rst_n & (in_job_reg | slot_free);

  assign job_start = first_beat;
  assign job_start_ctx = s_axis_tuser[`BPB_TUSER_CTX_MSB:`BPB_TUSER_CTX_LSB];
  assign job_start_tag = s_axis_tuser[`BPB_TUSER_TAG_MSB:`BPB_TUSER_TAG_LSB];
  assign job_start_slot = alloc_slot;

  assign job_end = last_beat;
  assign job_end_slot = beat_slot;
  assign job_end_malformed = ~drain_now & (bad_reg | tuser_changed | short_job);

  always @(posedge clk) begin
    if (!rst_n) begin
      in_job_reg <= 1'b0;
      drain_reg  <= 1'b0;
      bad_reg    <= 1'b0;
      beat_reg   <= {`BPB_BEAT_W{1'b0}};
      slot_reg   <= {`BPB_SLOT_W{1'b0}};
      tuser_reg  <= {`BPB_TUSER_W{1'b0}};
    end else begin
      if (first_beat) begin
        slot_reg  <= alloc_slot;
        tuser_reg <= s_axis_tuser;
      end

      if (last_beat) begin
        in_job_reg <= 1'b0;
        drain_reg  <= 1'b0;
        bad_reg    <= 1'b0;
      end else if (beat_fire) begin
        in_job_reg <= 1'b1;
        drain_reg  <= drain_now;
        bad_reg    <= bad_reg | tuser_changed | long_job;
      end else if (in_job_reg) begin
        drain_reg <= drain_now;
      end

      if (beat_fire) begin
        beat_reg <= (beat_index == PAST_BEATS) ? PAST_BEATS : beat_index + 1'b1;
      end
    end
  end

  // Job buffer write stage
  reg                 wr_en_reg;
  reg                 wr_bank_b_reg;
  reg [   ADDR_W-1:0] wr_addr_reg;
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
      wr_en_reg <= beat_fire & ~drain_now & (beat_index < PAST_BEATS);
    end
  end

  always @(posedge clk) begin
    if (beat_fire) begin
      wr_bank_b_reg <= beat_index >= BANK_B_FIRST;
      wr_addr_reg   <= {beat_slot, beat_index[`BPB_WORD_W-1:0]};
      wr_data_reg   <= clamped;
    end
  end

  // Replay control
  reg                    busy_reg;
  reg                    launch_reg;
  reg  [`BPB_SLOT_W-1:0] rd_slot_reg;
  reg  [  `BPB_NU_W-1:0] nu_reg;
  reg  [`BPB_CELL_W-1:0] cell_reg;
  reg                    rd_active_reg;
  reg  [`BPB_WORD_W-1:0] rd_word_reg;
  reg                    flight_valid_reg;
  reg  [`BPB_WORD_W-1:0] flight_word_reg;
  reg                    out_valid_reg;
  reg  [`BPB_WORD_W-1:0] out_word_reg;
  reg                    rp_valid_reg;
  reg  [`BPB_WORD_W-1:0] rp_word_reg;
  reg                    rp_last_reg;

  wire                   replay_accept = replay_start & ~busy_reg;
  wire [     ADDR_W-1:0] rd_addr = {rd_slot_reg, rd_word_reg};
  wire                   rd_b = rd_active_reg & (rd_word_reg < BANK_B_WORDS);

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg         <= 1'b0;
      launch_reg       <= 1'b0;
      rd_slot_reg      <= {`BPB_SLOT_W{1'b0}};
      nu_reg           <= {`BPB_NU_W{1'b0}};
      cell_reg         <= {`BPB_CELL_W{1'b0}};
      rd_active_reg    <= 1'b0;
      rd_word_reg      <= {`BPB_WORD_W{1'b0}};
      flight_valid_reg <= 1'b0;
      flight_word_reg  <= {`BPB_WORD_W{1'b0}};
      out_valid_reg    <= 1'b0;
      out_word_reg     <= {`BPB_WORD_W{1'b0}};
      rp_valid_reg     <= 1'b0;
      rp_word_reg      <= {`BPB_WORD_W{1'b0}};
      rp_last_reg      <= 1'b0;
    end else begin
      if (replay_accept) begin
        busy_reg    <= 1'b1;
        rd_slot_reg <= replay_slot;
        nu_reg      <= replay_nu;
        cell_reg    <= replay_cell;
      end else if (rp_last_reg) begin
        busy_reg <= 1'b0;
      end
      launch_reg <= replay_accept;

      if (replay_accept) begin
        rd_active_reg <= 1'b1;
        rd_word_reg   <= {`BPB_WORD_W{1'b0}};
      end else if (rd_active_reg) begin
        rd_active_reg <= rd_word_reg != LAST_WORD;
        rd_word_reg   <= rd_word_reg + 1'b1;
      end

      flight_valid_reg <= rd_active_reg;
      flight_word_reg  <= rd_word_reg;
      out_valid_reg    <= flight_valid_reg;
      out_word_reg     <= flight_word_reg;
      rp_valid_reg     <= out_valid_reg;
      rp_word_reg      <= out_word_reg;
      rp_last_reg      <= out_valid_reg & (out_word_reg == LAST_WORD);
    end
  end

  // Job buffer banks
  wire [BEAT_BITS-1:0] bank_a_data;
  wire [BEAT_BITS-1:0] bank_b_data;

  bpb_ram_2p #(
      .WIDTH(LOW_BITS)
  ) u_bank_a_low (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en_reg & ~wr_bank_b_reg),
      .wr_addr(wr_addr_reg),
      .wr_data(wr_data_reg[LOW_BITS-1:0]),
      .rd_en  (rd_active_reg),
      .rd_addr(rd_addr),
      .rd_data(bank_a_data[LOW_BITS-1:0])
  );

  bpb_ram_2p #(
      .WIDTH(HIGH_BITS)
  ) u_bank_a_high (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en_reg & ~wr_bank_b_reg),
      .wr_addr(wr_addr_reg),
      .wr_data(wr_data_reg[BEAT_BITS-1:LOW_BITS]),
      .rd_en  (rd_active_reg),
      .rd_addr(rd_addr),
      .rd_data(bank_a_data[BEAT_BITS-1:LOW_BITS])
  );

  bpb_ram_2p #(
      .WIDTH(LOW_BITS)
  ) u_bank_b_low (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en_reg & wr_bank_b_reg),
      .wr_addr(wr_addr_reg),
      .wr_data(wr_data_reg[LOW_BITS-1:0]),
      .rd_en  (rd_b),
      .rd_addr(rd_addr),
      .rd_data(bank_b_data[LOW_BITS-1:0])
  );

  bpb_ram_2p #(
      .WIDTH(HIGH_BITS)
  ) u_bank_b_high (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en_reg & wr_bank_b_reg),
      .wr_addr(wr_addr_reg),
      .wr_data(wr_data_reg[BEAT_BITS-1:LOW_BITS]),
      .rd_en  (rd_b),
      .rd_addr(rd_addr),
      .rd_data(bank_b_data[BEAT_BITS-1:LOW_BITS])
  );

  // Descrambling
  // Both generators load in the first read cycle and step from the cycle the
  // first word leaves the RAM, so their chips line up with the data.
  wire [LLRS-1:0] chips_a;
  wire [LLRS-1:0] chips_b;

  bpb_gold u_gold_a (
      .clk            (clk),
      .rst_n          (rst_n),
      .load           (launch_reg),
      .load_cinit     ({{(31 - `BPB_CELL_W) {1'b0}}, cell_reg}),
      .load_offset_sel({{(5 - `BPB_NU_W) {1'b0}}, nu_reg}),
      .step           (out_valid_reg),
      .bits           (chips_a)
  );

  bpb_gold u_gold_b (
      .clk            (clk),
      .rst_n          (rst_n),
      .load           (launch_reg),
      .load_cinit     ({{(31 - `BPB_CELL_W) {1'b0}}, cell_reg}),
      .load_offset_sel(SEL_BANK_B | {{(5 - `BPB_NU_W) {1'b0}}, nu_reg}),
      .step           (out_valid_reg),
      .bits           (chips_b)
  );

  reg [BEAT_BITS-1:0] descrambled_a;
  reg [BEAT_BITS-1:0] descrambled_b;
  reg [BEAT_BITS-1:0] rp_data_a_reg;
  reg [BEAT_BITS-1:0] rp_data_b_reg;

  always @(*) begin
    for (llr = 0; llr < LLRS; llr = llr + 1) begin
      descrambled_a[LLR_W*llr+:LLR_W] = chips_a[llr] ? -bank_a_data[LLR_W*llr+:LLR_W] :
          bank_a_data[LLR_W*llr+:LLR_W];
      descrambled_b[LLR_W*llr+:LLR_W] = chips_b[llr] ? -bank_b_data[LLR_W*llr+:LLR_W] :
          bank_b_data[LLR_W*llr+:LLR_W];
    end
  end

  // Bank B was not read past word 43, so those words leave as zero.
  always @(posedge clk) begin
    if (out_valid_reg) begin
      rp_data_a_reg <= descrambled_a;
      rp_data_b_reg <= (out_word_reg < BANK_B_WORDS) ? descrambled_b : {BEAT_BITS{1'b0}};
    end
  end

  assign replay_busy = busy_reg;
  assign rp_valid = rp_valid_reg;
  assign rp_word = rp_word_reg;
  assign rp_data_a = rp_data_a_reg;
  assign rp_data_b = rp_data_b_reg;
  assign rp_last = rp_last_reg;

endmodule
