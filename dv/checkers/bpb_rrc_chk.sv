// Bound checks on bpb_rrc

`include "bpb_defs.vh"

module bpb_rrc_chk #(
    parameter int STATE_W = 1 + `BPB_TAG_W + `BPB_GEN_W
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           load_start,
    input logic [                         `BPB_CTX_W-1:0] load_ctx,
    input logic [                         `BPB_TAG_W-1:0] load_tag,
    input logic [                         `BPB_GEN_W-1:0] load_gen,
    input logic [                     `BPB_NUM_SLOTS-2:0] comb_use,
    input logic [          (`BPB_NUM_SLOTS-1)*`BPB_N-1:0] comb_mask_flat,
    input logic                                           rp_valid,
    input logic [                        `BPB_WORD_W-1:0] rp_word,
    input logic                                           rp_last,
    input logic                                           cb_wr_en,
    input logic                                           load_done,
    input logic [`BPB_NUM_CTX*`BPB_NUM_SLOTS*STATE_W-1:0] store_state_flat,
    // Internal
    input logic                                           loading_reg,
    input logic                                           s1_valid_reg,
    input logic                                           s2_valid_reg,
    input logic                                           store_wr_reg,
    input logic [                         `BPB_CTX_W-1:0] ctx_reg,
    input logic [                        `BPB_SLOT_W-1:0] own_bank
);

  // Checks hold off until a first reset has been applied, because the design
  // and the registers here start from a random state.
  logic reset_seen;
  wire  armed = rst_n && reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  localparam int SLOTS = `BPB_NUM_SLOTS;
  localparam logic [`BPB_WORD_W-1:0] LAST_WORD = `BPB_WORD_W'(`BPB_WORDS - 1);

  logic [(SLOTS-1)*`BPB_N-1:0] mask_snapshot_reg;
  logic [       `BPB_WORD_W:0] writes_reg;
  logic                        comb_ok;
  logic                        own_valid;

  // Counts and snapshots per load
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_reg <= '0;
    end else if (load_start) begin
      writes_reg <= '0;
    end else if (cb_wr_en) begin
      writes_reg <= writes_reg + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (load_start) begin
      mask_snapshot_reg <= comb_mask_flat;
    end
  end

  // Every combined slot holds tag t - m of the load's generation.
  always_comb begin
    logic [`BPB_TAG_W-1:0] tag;
    logic [   STATE_W-1:0] state;
    int                    entry;
    comb_ok = 1'b1;
    for (int m = 1; m < SLOTS; m++) begin
      tag   = load_tag - `BPB_TAG_W'(m);
      entry = SLOTS * int'(load_ctx) + int'(tag[`BPB_SLOT_W-1:0]);
      state = store_state_flat[STATE_W*entry+:STATE_W];
      if (comb_use[m-1] &&
          !(state[0] && state[`BPB_TAG_W:1] == tag && state[STATE_W-1:`BPB_TAG_W+1] == load_gen)) begin
        comb_ok = 1'b0;
      end
    end
  end

  assign own_valid = store_state_flat[STATE_W*(SLOTS*int'(ctx_reg)+int'(own_bank))];

  // Load sequence
  a_one_load :
  assert property (@(posedge clk) disable iff (!armed) load_start |-> !loading_reg || load_done)
  else $error("%m: load_start while a load runs");

  a_replay_in_load :
  assert property (@(posedge clk) disable iff (!armed) rp_valid |-> loading_reg)
  else $error("%m: replay word outside a load");

  a_replay_last :
  assert property (@(posedge clk) disable iff (!armed) rp_last |-> rp_valid && rp_word == LAST_WORD)
  else $error("%m: rp_last away from word 63");

  a_write_in_load :
  assert property (@(posedge clk) disable iff (!armed) cb_wr_en |-> loading_reg)
  else $error("%m: channel write outside a load");

  a_done_after_all_words :
  assert property (@(posedge clk) disable iff (!armed)
      load_done |-> loading_reg && writes_reg == `BPB_WORDS)
  else $error("%m: load_done after %0d channel words", writes_reg);

  // Store
  a_written_slot_invalid :
  assert property (@(posedge clk) disable iff (!armed) s1_valid_reg && store_wr_reg |-> !own_valid)
  else $error("%m: store slot written while valid");

  a_combined_generation :
  assert property (@(posedge clk) disable iff (!armed) load_start |-> comb_ok)
  else $error("%m: combines a slot that is invalid, of another tag or of another generation");

  a_masks_stable :
  assert property (@(posedge clk) disable iff (!armed) s2_valid_reg |-> comb_mask_flat == mask_snapshot_reg)
  else $error("%m: combining masks changed during a load");

endmodule

bind bpb_rrc bpb_rrc_chk u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .load_start      (load_start),
    .load_ctx        (load_ctx),
    .load_tag        (load_tag),
    .load_gen        (load_gen),
    .comb_use        (comb_use),
    .comb_mask_flat  (comb_mask_flat),
    .rp_valid        (rp_valid),
    .rp_word         (rp_word),
    .rp_last         (rp_last),
    .cb_wr_en        (cb_wr_en),
    .load_done       (load_done),
    .store_state_flat(store_state_flat),
    .loading_reg     (loading_reg),
    .s1_valid_reg    (s1_valid_reg),
    .s2_valid_reg    (s2_valid_reg),
    .store_wr_reg    (store_wr_reg),
    .ctx_reg         (ctx_reg),
    .own_bank        (own_bank)
);
