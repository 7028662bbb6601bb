// One context's shadow and active configuration, generation and clear state.
// Writes land in the shadow copy; a commit checks the shadow and copies it to the
// active copy in the same cycle. The snapshot output is what a job of this context
// takes at its first beat, with the known SFN bits advanced to the job's tag.
`include "bpb_defs.vh"

module bpb_regs_ctx (
    input  wire                  clk,
    input  wire                  rst_n,
    // shadow writes
    input  wire                  wr_cfg,
    input  wire                  wr_nu,
    input  wire                  wr_kmask,
    input  wire                  wr_kval,
    input  wire [          31:0] wr_data,
    input  wire [           3:0] wr_strb,
    // commands
    input  wire                  cmd_commit,
    input  wire                  cmd_flush,
    // first beat of a job of this context
    input  wire                  job_hit,
    input  wire [`BPB_TAG_W-1:0] job_tag,
    input  wire                  busy,
    // error clear from COMMIT_ERR
    input  wire                  err_clear,
    // register views
    output wire [          31:0] shadow_cfg,
    output wire [           7:0] shadow_nu,
    output wire [          31:0] shadow_kmask,
    output wire [          31:0] shadow_kval,
    output wire [          31:0] active_cfg,
    output wire [           7:0] active_nu,
    output wire [          31:0] active_kmask,
    output wire [          31:0] active_kval,
    output wire [`BPB_GEN_W-1:0] generation,
    output wire                  commit_err,
    output wire                  clear_pending,
    // events
    output wire                  commit_refused,
    output wire                  store_clear,
    // snapshot for a job starting now
    output wire [ `BPB_JD_W-1:0] snapshot
);

  // CFG keeps its fields only, search, depth, list size, Lmax and cell in this
  // order. The reserved bits of the register read as zero.
  localparam CFG_W = 1 + 3 + `BPB_LSIZE_W + `BPB_LMAX_W + `BPB_CELL_W;
  localparam [CFG_W-1:0] RESET_CFG = {
    `BPB_RST_SEARCH, `BPB_RST_DEPTH, `BPB_RST_LSIZE, `BPB_RST_LMAX, `BPB_RST_CELL
  };

  reg [     CFG_W-1:0] shadow_cfg_reg;
  reg [           7:0] shadow_nu_reg;
  reg [          31:0] shadow_kmask_reg;
  reg [          31:0] shadow_kval_reg;
  reg [     CFG_W-1:0] active_cfg_reg;
  reg [           7:0] active_nu_reg;
  reg [          31:0] active_kmask_reg;
  reg [          31:0] active_kval_reg;
  reg [`BPB_GEN_W-1:0] generation_reg;
  reg                  commit_err_reg;
  reg                  clear_pending_reg;
  reg [`BPB_TAG_W-1:0] ref_tag_reg;
  reg                  ref_pending_reg;

  // CFG fields of a register word, and back
  function [CFG_W-1:0] cfg_fields;
    // The reserved bits of a written word are dropped.
    /* verilator lint_off UNUSEDSIGNAL */
    input [31:0] word;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      cfg_fields = {
        word[`BPB_CFG_SEARCH],
        word[`BPB_CFG_DEPTH],
        word[`BPB_CFG_LSIZE],
        word[`BPB_CFG_LMAX],
        word[`BPB_CFG_CELL]
      };
    end
  endfunction

  function [31:0] cfg_word;
    input [CFG_W-1:0] fields;
    begin
      cfg_word = 32'd0;
      {cfg_word[`BPB_CFG_SEARCH], cfg_word[`BPB_CFG_DEPTH], cfg_word[`BPB_CFG_LSIZE],
       cfg_word[`BPB_CFG_LMAX], cfg_word[`BPB_CFG_CELL]} = fields;
    end
  endfunction

  wire [31:0] shadow_cfg_word = cfg_word(shadow_cfg_reg);
  wire [31:0] active_cfg_word = cfg_word(active_cfg_reg);

  // Byte-lane merge
  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] strobe;
    integer lane;
    begin
      for (lane = 0; lane < 4; lane = lane + 1) begin
        merge[lane*8+:8] = strobe[lane] ? new_value[lane*8+:8] : old_value[lane*8+:8];
      end
    end
  endfunction

  // Commit check
  wire [`BPB_CELL_W-1:0] chk_cell = shadow_cfg_word[`BPB_CFG_CELL];
  wire [`BPB_LMAX_W-1:0] chk_lmax = shadow_cfg_word[`BPB_CFG_LMAX];
  wire [`BPB_LSIZE_W-1:0] chk_lsize = shadow_cfg_word[`BPB_CFG_LSIZE];
  wire [2:0] chk_depth = shadow_cfg_word[`BPB_CFG_DEPTH];
  wire [3:0] nu_count;
  wire nu_multi = (nu_count > 4'd1);

  assign nu_count = {3'd0, shadow_nu_reg[0]} + {3'd0, shadow_nu_reg[1]} +
                    {3'd0, shadow_nu_reg[2]} + {3'd0, shadow_nu_reg[3]} +
                    {3'd0, shadow_nu_reg[4]} + {3'd0, shadow_nu_reg[5]} +
                    {3'd0, shadow_nu_reg[6]} + {3'd0, shadow_nu_reg[7]};

  wire shadow_valid = (chk_cell <= `BPB_CELL_MAX) &&
                      (chk_lmax != 2'd3) &&
                      (chk_lsize >= 4'd1) && (chk_lsize <= `BPB_LIST_MAX) &&
                      (chk_depth >= 3'd1) && (chk_depth <= 3'd4) &&
                      (shadow_nu_reg != 8'd0) &&
                      !((chk_lmax == `BPB_LMAX_4) && (shadow_nu_reg[7:4] != 4'd0)) &&
                      !((chk_depth > 3'd1) && nu_multi);

  wire commit_apply = cmd_commit && shadow_valid;
  assign commit_refused = cmd_commit && !shadow_valid;

  // Store clear: at once when idle, otherwise handed to the next job
  wire clear_event = commit_apply || cmd_flush;
  wire in_flight = busy || job_hit;
  assign store_clear = clear_event && !in_flight;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_cfg_reg    <= RESET_CFG;
      shadow_nu_reg     <= `BPB_RST_NU;
      shadow_kmask_reg  <= 32'd0;
      shadow_kval_reg   <= 32'd0;
      active_cfg_reg    <= RESET_CFG;
      active_nu_reg     <= `BPB_RST_NU;
      active_kmask_reg  <= 32'd0;
      active_kval_reg   <= 32'd0;
      generation_reg    <= {`BPB_GEN_W{1'b0}};
      commit_err_reg    <= 1'b0;
      clear_pending_reg <= 1'b0;
      ref_tag_reg       <= {`BPB_TAG_W{1'b0}};
      ref_pending_reg   <= 1'b1;
    end else begin
      // Shadow writes
      if (wr_cfg) shadow_cfg_reg <= cfg_fields(merge(shadow_cfg_word, wr_data, wr_strb));
      if (wr_nu) shadow_nu_reg <= (wr_strb[0] ? wr_data[7:0] : shadow_nu_reg);
      if (wr_kmask) shadow_kmask_reg <= merge(shadow_kmask_reg, wr_data, wr_strb);
      if (wr_kval) shadow_kval_reg <= merge(shadow_kval_reg, wr_data, wr_strb);

      // Commit
      if (commit_apply) begin
        active_cfg_reg   <= shadow_cfg_reg;
        active_nu_reg    <= shadow_nu_reg;
        active_kmask_reg <= shadow_kmask_reg;
        active_kval_reg  <= shadow_kval_reg;
        generation_reg   <= generation_reg + 1'b1;
      end

      if (commit_refused) begin
        commit_err_reg <= 1'b1;
      end else if (err_clear) begin
        commit_err_reg <= 1'b0;
      end

      // The first beat of this cycle is ahead of the command, so it takes the old
      // pending bit and a clear raised now stays pending for the next job.
      if (clear_event && in_flight) begin
        clear_pending_reg <= 1'b1;
      end else if (job_hit) begin
        clear_pending_reg <= 1'b0;
      end

      // Known-SFN reference tag
      if (job_hit && ref_pending_reg) begin
        ref_tag_reg <= job_tag;
      end
      if (commit_apply) begin
        ref_pending_reg <= 1'b1;
      end else if (job_hit) begin
        ref_pending_reg <= 1'b0;
      end
    end
  end

  // Known SFN advance
  wire [`BPB_TAG_W-1:0] tag_delta = ref_pending_reg ? {`BPB_TAG_W{1'b0}} : job_tag - ref_tag_reg;
  wire [`BPB_SFN_W-1:0] sfn_add = {tag_delta, 1'b0};
  wire [`BPB_SFN_W-1:0] sfn_mask;
  wire [`BPB_SFN_W-1:0] sfn_value;
  wire [`BPB_SFN_W-1:0] sfn_sum;
  reg  [`BPB_SFN_W-1:0] sfn_mask_adv;
  wire [          31:0] kval_known = active_kval_reg & active_kmask_reg;
  reg  [          31:0] snap_kmask;
  reg  [          31:0] snap_kval;

  // SFN bits 9..4 sit at payload bits 1..6, bits 3..0 at 24..27
  assign sfn_mask = {
    active_kmask_reg[1],
    active_kmask_reg[2],
    active_kmask_reg[3],
    active_kmask_reg[4],
    active_kmask_reg[5],
    active_kmask_reg[6],
    active_kmask_reg[24],
    active_kmask_reg[25],
    active_kmask_reg[26],
    active_kmask_reg[27]
  };
  assign sfn_value = {
    kval_known[1],
    kval_known[2],
    kval_known[3],
    kval_known[4],
    kval_known[5],
    kval_known[6],
    kval_known[24],
    kval_known[25],
    kval_known[26],
    kval_known[27]
  };
  assign sfn_sum = sfn_value + sfn_add;

  // A bit stays known when every bit from the lowest set bit of the addend up to it
  // is known, because only then is its carry in known.
  integer bit_index;
  reg carry_known;
  reg addend_zero;
  always @(*) begin
    carry_known = 1'b1;
    addend_zero = 1'b1;
    for (bit_index = 0; bit_index < `BPB_SFN_W; bit_index = bit_index + 1) begin
      addend_zero = addend_zero & ~sfn_add[bit_index];
      sfn_mask_adv[bit_index] = sfn_mask[bit_index] & carry_known;
      carry_known = carry_known & (sfn_mask[bit_index] | addend_zero);
    end
  end

  always @(*) begin
    snap_kmask = active_kmask_reg;
    snap_kval = kval_known;
    {snap_kmask[1], snap_kmask[2], snap_kmask[3], snap_kmask[4], snap_kmask[5],
     snap_kmask[6], snap_kmask[24], snap_kmask[25], snap_kmask[26], snap_kmask[27]} = sfn_mask_adv;
    {snap_kval[1], snap_kval[2], snap_kval[3], snap_kval[4], snap_kval[5],
     snap_kval[6], snap_kval[24], snap_kval[25], snap_kval[26], snap_kval[27]} =
        sfn_sum & sfn_mask_adv;
  end

  // Snapshot
  assign snapshot[`BPB_JD_CTX]    = {`BPB_CTX_W{1'b0}};
  assign snapshot[`BPB_JD_TAG]    = job_tag;
  assign snapshot[`BPB_JD_GEN]    = generation_reg;
  assign snapshot[`BPB_JD_CELL]   = active_cfg_word[`BPB_CFG_CELL];
  assign snapshot[`BPB_JD_LMAX]   = active_cfg_word[`BPB_CFG_LMAX];
  assign snapshot[`BPB_JD_NU_SET] = active_nu_reg;
  assign snapshot[`BPB_JD_LSIZE]  = active_cfg_word[`BPB_CFG_LSIZE];
  assign snapshot[`BPB_JD_DEPTH]  = active_cfg_word[`BPB_CFG_DEPTH];
  assign snapshot[`BPB_JD_SEARCH] = active_cfg_word[`BPB_CFG_SEARCH];
  assign snapshot[`BPB_JD_KMASK]  = snap_kmask;
  assign snapshot[`BPB_JD_KVAL]   = snap_kval;
  assign snapshot[`BPB_JD_CLEAR]  = clear_pending_reg;

  // Register views
  assign shadow_cfg               = shadow_cfg_word;
  assign shadow_nu                = shadow_nu_reg;
  assign shadow_kmask             = shadow_kmask_reg;
  assign shadow_kval              = shadow_kval_reg;
  assign active_cfg               = active_cfg_word;
  assign active_nu                = active_nu_reg;
  assign active_kmask             = active_kmask_reg;
  assign active_kval              = active_kval_reg;
  assign generation               = generation_reg;
  assign commit_err               = commit_err_reg;
  assign clear_pending            = clear_pending_reg;

endmodule
