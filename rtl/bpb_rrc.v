// Rate recovery, sub-block deinterleaving, period store and combining.
// Each replay word is folded (soft bits j and j + 512 added for j < 352) and
// lands on codeword word 2 * P(w / 2) + (w mod 2). The stored periods of that
// word are read from the other three store banks, negated under the pass's
// masks, added and saturated once into the channel buffer, while the folded
// word itself can be written into the bank of the job's own tag.

`include "bpb_defs.vh"

module bpb_rrc (
    input  wire                                                             clk,
    input  wire                                                             rst_n,
    // Load request
    input  wire                                                             load_start,
    input  wire                                                             load_half,
    input  wire [                                           `BPB_CTX_W-1:0] load_ctx,
    input  wire [                                           `BPB_TAG_W-1:0] load_tag,
    input  wire [                                           `BPB_GEN_W-1:0] load_gen,
    input  wire                                                             load_store_wr,
    input  wire [                                       `BPB_NUM_SLOTS-2:0] comb_use,
    input  wire [                            (`BPB_NUM_SLOTS-1)*`BPB_N-1:0] comb_mask_flat,
    // Replay
    input  wire                                                             rp_valid,
    input  wire [                                          `BPB_WORD_W-1:0] rp_word,
    input  wire [                     `BPB_LLRS_PER_BEAT*`BPB_LLR_IN_W-1:0] rp_data_a,
    input  wire [                     `BPB_LLRS_PER_BEAT*`BPB_LLR_IN_W-1:0] rp_data_b,
    input  wire                                                             rp_last,
    // Channel buffer
    output wire                                                             cb_wr_en,
    output wire                                                             cb_wr_half,
    output wire [                                          `BPB_WORD_W-1:0] cb_wr_addr,
    output wire [                         `BPB_LLRS_PER_BEAT*`BPB_CH_W-1:0] cb_wr_data,
    output wire                                                             load_done,
    // Store state
    output wire [`BPB_NUM_CTX*`BPB_NUM_SLOTS*(1+`BPB_TAG_W+`BPB_GEN_W)-1:0] store_state_flat,
    input  wire [                                         `BPB_NUM_CTX-1:0] clear_req,
    input  wire                                                             inval_req,
    input  wire [                                           `BPB_CTX_W-1:0] inval_ctx,
    input  wire [                                       `BPB_NUM_SLOTS-1:0] inval_slots
);

  localparam LLRS = `BPB_LLRS_PER_BEAT;
  localparam IN_W = `BPB_LLR_IN_W;
  localparam ST_W = `BPB_STORE_W;
  localparam CH_W = `BPB_CH_W;
  localparam SUM_W = CH_W + 1;
  localparam SLOTS = `BPB_NUM_SLOTS;
  localparam COMB = SLOTS - 1;
  localparam SLOT_W = `BPB_SLOT_W;
  localparam WORD_W = `BPB_WORD_W;
  localparam STATE_W = 1 + `BPB_TAG_W + `BPB_GEN_W;
  localparam RAM_W = 64;
  localparam RAM_ADDR_W = 9;
  localparam integer REP_WORDS_INT = `BPB_REP_LEN / LLRS;
  localparam [WORD_W-1:0] REP_WORDS = REP_WORDS_INT[WORD_W-1:0];
  localparam integer CH_MAX_INT = `BPB_CH_MAX;
  localparam signed [SUM_W-1:0] SUM_MAX = CH_MAX_INT[SUM_W-1:0];
  localparam signed [SUM_W-1:0] SUM_MIN = -CH_MAX_INT[SUM_W-1:0];

  integer bank;
  integer fold_llr;
  integer llr;
  integer bank_index;
  integer ctx_index;
  integer slot_index;
  integer entry;

  // Sub-block interleaver pattern of TS 38.212 section 5.4.1.1
  function [4:0] subblock_pattern;
    input [4:0] index;
    begin
      case (index)
        5'd0: subblock_pattern = 5'd0;
        5'd1: subblock_pattern = 5'd1;
        5'd2: subblock_pattern = 5'd2;
        5'd3: subblock_pattern = 5'd4;
        5'd4: subblock_pattern = 5'd3;
        5'd5: subblock_pattern = 5'd5;
        5'd6: subblock_pattern = 5'd6;
        5'd7: subblock_pattern = 5'd7;
        5'd8: subblock_pattern = 5'd8;
        5'd9: subblock_pattern = 5'd16;
        5'd10: subblock_pattern = 5'd9;
        5'd11: subblock_pattern = 5'd17;
        5'd12: subblock_pattern = 5'd10;
        5'd13: subblock_pattern = 5'd18;
        5'd14: subblock_pattern = 5'd11;
        5'd15: subblock_pattern = 5'd19;
        5'd16: subblock_pattern = 5'd12;
        5'd17: subblock_pattern = 5'd20;
        5'd18: subblock_pattern = 5'd13;
        5'd19: subblock_pattern = 5'd21;
        5'd20: subblock_pattern = 5'd14;
        5'd21: subblock_pattern = 5'd22;
        5'd22: subblock_pattern = 5'd15;
        5'd23: subblock_pattern = 5'd23;
        5'd24: subblock_pattern = 5'd24;
        5'd25: subblock_pattern = 5'd25;
        5'd26: subblock_pattern = 5'd26;
        5'd27: subblock_pattern = 5'd28;
        5'd28: subblock_pattern = 5'd27;
        5'd29: subblock_pattern = 5'd29;
        5'd30: subblock_pattern = 5'd30;
        default: subblock_pattern = 5'd31;
      endcase
    end
  endfunction

  // Load parameters
  reg loading_reg;
  reg half_reg;
  reg [`BPB_CTX_W-1:0] ctx_reg;
  reg [`BPB_TAG_W-1:0] tag_reg;
  reg [`BPB_GEN_W-1:0] gen_reg;
  reg store_wr_reg;
  reg kill_reg;
  reg [SLOTS-1:0] bank_use_reg;
  reg [SLOT_W*SLOTS-1:0] bank_offset_reg;
  reg done_reg;

  reg [SLOTS-1:0] bank_use;
  reg [SLOT_W*SLOTS-1:0] bank_offset;
  reg [SLOT_W-1:0] offset;

  wire [SLOT_W-1:0] own_bank = tag_reg[SLOT_W-1:0];
  wire inval_own = inval_req & (inval_ctx == ctx_reg) & inval_slots[own_bank];
  wire inval_new = inval_req & (inval_ctx == load_ctx) & inval_slots[load_tag[SLOT_W-1:0]];

  // The stored period of tag t - m sits in bank (t - m) mod 4, so bank b holds
  // offset m = (t - b) mod 4. The job's own bank is offset 0, which is never
  // combined.
  wire [SLOTS-1:0] use_by_offset = {comb_use, 1'b0};

  always @(*) begin
    for (bank = 0; bank < SLOTS; bank = bank + 1) begin
      offset = load_tag[SLOT_W-1:0] - bank[SLOT_W-1:0];
      bank_use[bank] = use_by_offset[offset];
      bank_offset[SLOT_W*bank+:SLOT_W] = offset;
    end
  end

  // Stage 1: fold and deinterleave
  reg                        s1_valid_reg;
  reg                        s1_last_reg;
  reg        [   WORD_W-1:0] s1_addr_reg;
  reg        [LLRS*ST_W-1:0] s1_llr_reg;
  reg        [LLRS*ST_W-1:0] folded;
  reg signed [     ST_W-1:0] fold_a;
  reg signed [     ST_W-1:0] fold_b;

  wire                       rp_take = rp_valid & loading_reg;
  wire                       fold_word = rp_word < REP_WORDS;
  wire       [   WORD_W-1:0] cw_addr = {subblock_pattern(rp_word[WORD_W-1:1]), rp_word[0]};

  always @(*) begin
    for (fold_llr = 0; fold_llr < LLRS; fold_llr = fold_llr + 1) begin
      fold_a = {rp_data_a[IN_W*fold_llr+IN_W-1], rp_data_a[IN_W*fold_llr+:IN_W]};
      fold_b = {rp_data_b[IN_W*fold_llr+IN_W-1], rp_data_b[IN_W*fold_llr+:IN_W]};
      folded[ST_W*fold_llr+:ST_W] = fold_word ? fold_a + fold_b : fold_a;
    end
  end

  // Stages 2 and 3: store read in flight, masks selected
  reg                     s2_valid_reg;
  reg                     s2_last_reg;
  reg     [   WORD_W-1:0] s2_addr_reg;
  reg     [LLRS*ST_W-1:0] s2_llr_reg;
  reg                     s3_valid_reg;
  reg                     s3_last_reg;
  reg     [   WORD_W-1:0] s3_addr_reg;
  reg     [LLRS*ST_W-1:0] s3_llr_reg;
  reg     [COMB*LLRS-1:0] s3_mask_reg;
  reg     [COMB*LLRS-1:0] mask_word;

  integer                 m;

  always @(*) begin
    for (m = 0; m < COMB; m = m + 1) begin
      mask_word[LLRS*m+:LLRS] = comb_mask_flat[`BPB_N*m+LLRS*s2_addr_reg+:LLRS];
    end
  end

  // Stage 4: channel word
  reg                 cb_wr_en_reg;
  reg                 cb_last_reg;
  reg [   WORD_W-1:0] cb_wr_addr_reg;
  reg [LLRS*CH_W-1:0] cb_wr_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      loading_reg     <= 1'b0;
      half_reg        <= 1'b0;
      ctx_reg         <= {`BPB_CTX_W{1'b0}};
      tag_reg         <= {`BPB_TAG_W{1'b0}};
      gen_reg         <= {`BPB_GEN_W{1'b0}};
      store_wr_reg    <= 1'b0;
      kill_reg        <= 1'b0;
      bank_use_reg    <= {SLOTS{1'b0}};
      bank_offset_reg <= {SLOT_W * SLOTS{1'b0}};
      done_reg        <= 1'b0;
      s1_valid_reg    <= 1'b0;
      s1_last_reg     <= 1'b0;
      s2_valid_reg    <= 1'b0;
      s2_last_reg     <= 1'b0;
      s3_valid_reg    <= 1'b0;
      s3_last_reg     <= 1'b0;
      cb_wr_en_reg    <= 1'b0;
      cb_last_reg     <= 1'b0;
    end else begin
      if (load_start) begin
        loading_reg     <= 1'b1;
        half_reg        <= load_half;
        ctx_reg         <= load_ctx;
        tag_reg         <= load_tag;
        gen_reg         <= load_gen;
        store_wr_reg    <= load_store_wr;
        kill_reg        <= inval_new;
        bank_use_reg    <= bank_use;
        bank_offset_reg <= bank_offset;
      end else begin
        if (done_reg) begin
          loading_reg <= 1'b0;
        end
        // A clear or invalidation that reaches the slot while it is written
        // means its job was aborted or its store emptied, so the slot must
        // stay invalid when the write ends.
        if (loading_reg & (clear_req[ctx_reg] | inval_own)) begin
          kill_reg <= 1'b1;
        end
      end
      done_reg     <= cb_wr_en_reg & cb_last_reg;

      s1_valid_reg <= rp_take;
      s1_last_reg  <= rp_take & rp_last;
      s2_valid_reg <= s1_valid_reg;
      s2_last_reg  <= s1_last_reg;
      s3_valid_reg <= s2_valid_reg;
      s3_last_reg  <= s2_last_reg;
      cb_wr_en_reg <= s3_valid_reg;
      cb_last_reg  <= s3_last_reg;
    end
  end

  always @(posedge clk) begin
    if (rp_take) begin
      s1_addr_reg <= cw_addr;
      s1_llr_reg  <= folded;
    end
    if (s1_valid_reg) begin
      s2_addr_reg <= s1_addr_reg;
      s2_llr_reg  <= s1_llr_reg;
    end
    if (s2_valid_reg) begin
      s3_addr_reg <= s2_addr_reg;
      s3_llr_reg  <= s2_llr_reg;
      s3_mask_reg <= mask_word;
    end
  end

  // Period store banks
  wire [     RAM_W-1:0] store_wr_data = {{(RAM_W - LLRS * ST_W) {1'b0}}, s1_llr_reg};
  wire [RAM_ADDR_W-1:0] store_addr = {ctx_reg, s1_addr_reg};
  wire [     RAM_W-1:0] bank_rd_data                                                 [0:SLOTS-1];

  genvar g;

  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_bank
      wire write = store_wr_reg & (own_bank == g);

      bpb_ram_1p u_bank (
          .clk    (clk),
          .rst_n  (rst_n),
          .en     (s1_valid_reg & (write | bank_use_reg[g])),
          .we     (write),
          .addr   (store_addr),
          .wr_data(store_wr_data),
          .wr_mask({RAM_W{1'b1}}),
          .rd_data(bank_rd_data[g])
      );
    end
  endgenerate

  // Combining
  wire       [SLOTS*LLRS-1:0] mask_by_offset = {s3_mask_reg, {LLRS{1'b0}}};

  // The sum of the current value and three stored ones needs nine bits and is
  // saturated only once, at the end.
  reg signed [      ST_W-1:0] stored;
  reg signed [     SUM_W-1:0] sum;
  reg        [ LLRS*CH_W-1:0] combined;
  reg        [    SLOT_W-1:0] stored_offset;

  always @(*) begin
    for (llr = 0; llr < LLRS; llr = llr + 1) begin
      sum = $signed({{(SUM_W - ST_W) {s3_llr_reg[ST_W*llr+ST_W-1]}}, s3_llr_reg[ST_W*llr+:ST_W]});
      for (bank_index = 0; bank_index < SLOTS; bank_index = bank_index + 1) begin
        stored_offset = bank_offset_reg[SLOT_W*bank_index+:SLOT_W];
        stored = $signed(bank_rd_data[bank_index][ST_W*llr+:ST_W]);
        if (bank_use_reg[bank_index]) begin
          if (mask_by_offset[LLRS*stored_offset+llr]) begin
            sum = sum - $signed({{(SUM_W - ST_W) {stored[ST_W-1]}}, stored});
          end else begin
            sum = sum + $signed({{(SUM_W - ST_W) {stored[ST_W-1]}}, stored});
          end
        end
      end
      if (sum > SUM_MAX) begin
        sum = SUM_MAX;
      end else if (sum < SUM_MIN) begin
        sum = SUM_MIN;
      end
      combined[CH_W*llr+:CH_W] = sum[CH_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (s3_valid_reg) begin
      cb_wr_addr_reg <= s3_addr_reg;
      cb_wr_data_reg <= combined;
    end
  end

  // Store state
  // An entry keeps valid, tag bits 8:2 and generation. Slot s only ever holds
  // tags whose bits 1:0 are s, so those bits come from the slot index.
  localparam ENTRY_W = STATE_W - SLOT_W;

  reg [ENTRY_W-1:0] state_reg[0:`BPB_NUM_CTX*SLOTS-1];
  reg [ENTRY_W-1:0] state_next[0:`BPB_NUM_CTX*SLOTS-1];

  wire finish = cb_wr_en_reg & cb_last_reg & store_wr_reg & ~kill_reg;

  always @(*) begin
    for (ctx_index = 0; ctx_index < `BPB_NUM_CTX; ctx_index = ctx_index + 1) begin
      for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
        state_next[SLOTS*ctx_index+slot_index] = state_reg[SLOTS*ctx_index+slot_index];
        if (load_start & load_store_wr & (load_ctx == ctx_index[`BPB_CTX_W-1:0]) &
            (load_tag[SLOT_W-1:0] == slot_index[SLOT_W-1:0])) begin
          state_next[SLOTS*ctx_index+slot_index][0] = 1'b0;
        end
        if (finish & (ctx_reg == ctx_index[`BPB_CTX_W-1:0]) & (own_bank == slot_index[SLOT_W-1:0])) begin
          state_next[SLOTS*ctx_index+slot_index] = {gen_reg, tag_reg[`BPB_TAG_W-1:SLOT_W], 1'b1};
        end
        if (clear_req[ctx_index] | (inval_req & (inval_ctx == ctx_index[`BPB_CTX_W-1:0]) & inval_slots[slot_index])) begin
          state_next[SLOTS*ctx_index+slot_index][0] = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < `BPB_NUM_CTX * SLOTS; entry = entry + 1) begin
      if (!rst_n) begin
        state_reg[entry] <= {ENTRY_W{1'b0}};
      end else begin
        state_reg[entry] <= state_next[entry];
      end
    end
  end

  genvar s;

  generate
    for (s = 0; s < `BPB_NUM_CTX * SLOTS; s = s + 1) begin : g_state
      localparam integer SLOT_INT = s % SLOTS;
      localparam [SLOT_W-1:0] SLOT = SLOT_INT[SLOT_W-1:0];
      wire [ENTRY_W-1:0] entry_bits = state_reg[s];

      assign store_state_flat[STATE_W*s+:STATE_W] = {entry_bits[ENTRY_W-1:1], SLOT, entry_bits[0]};
    end
  endgenerate

  assign cb_wr_en   = cb_wr_en_reg;
  assign cb_wr_half = half_reg;
  assign cb_wr_addr = cb_wr_addr_reg;
  assign cb_wr_data = cb_wr_data_reg;
  assign load_done  = done_reg;

endmodule
