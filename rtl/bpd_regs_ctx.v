// One context of the PDCCH decoder: shadow and active copies, commit check,
// generation and commit status. Firmware writes the shadow copy, and a passing
// COMMIT copies it to the active copy and advances the generation in the cycle
// of the write. The check result is a register recomputed from the shadow copy
// every cycle, so the commit itself only selects on it.
`include "bpd_defs.vh"

module bpd_regs_ctx (
    input  wire                   clk,
    input  wire                   rst_n,
    // shadow write
    input  wire                   wr_en,
    input  wire [            3:0] wr_index,
    input  wire [           31:0] wr_data,
    input  wire [            3:0] wr_strb,
    // commands
    input  wire                   cmd_commit,
    input  wire                   err_clear,
    // register read
    input  wire [            4:0] rd_index,
    output reg  [           31:0] rd_word,
    input  wire                   owned,
    // status
    output wire                   commit_refused,
    output wire                   commit_err,
    // active copy
    output wire                   act_enable,
    output wire [`BPD_NCCE_W-1:0] act_ncce,
    output wire [  `BPD_OS_W-1:0] snapshot
);

  // Word indices within the context
  localparam NUM_WORDS = 10;
  localparam IDX_CFG = 0;
  localparam IDX_IDS = 1;
  localparam IDX_SIZES = 2;
  localparam IDX_RNTI01 = 3;
  localparam IDX_RNTI23 = 4;
  localparam IDX_RNTI_EN = 5;
  localparam IDX_SET0 = 6;
  localparam IDX_SET0_M = 7;
  localparam IDX_SET1 = 8;
  localparam IDX_SET1_M = 9;
  localparam [6:0] STATUS_OFFSET = `BPD_CTX_STATUS;
  localparam [6:0] ACTIVE_OFFSET = `BPD_CTX_ACTIVE;
  localparam [4:0] IDX_STATUS = STATUS_OFFSET[6:2];
  localparam [4:0] IDX_ACTIVE = ACTIVE_OFFSET[6:2];

  // Stored fields of each word, packed from bit 0 up. The other bits of a
  // word have no register; they read as zero and ignore writes.
  localparam CFG_W = 1 + `BPD_CORESET_W + `BPD_LSIZE_W + `BPD_NCCE_W;
  localparam RNTI_EN_W = `BPD_NUM_RNTI;
  localparam SETR_W = 3 + `BPD_NUM_SIZES + `BPD_NUM_RNTI;
  localparam SET_M_W = `BPD_NUM_AL * `BPD_ML_W;

  localparam [`BPD_E_W-1:0] E_PER_CCE = `BPD_E_PER_CCE;
  localparam [`BPD_E_W-1:0] CRC_BITS = `BPD_CRC_W;
  localparam [31:0] RESET_CFG = {16'd0, `BPD_RST_NCCE, `BPD_RST_LSIZE, 4'd0};

  integer index;
  integer set;
  integer level;
  integer size;
  genvar set_gen;
  genvar word_gen;

  function integer fields_width;
    input integer word_index;
    begin
      case (word_index)
        IDX_CFG: fields_width = CFG_W;
        IDX_RNTI_EN: fields_width = RNTI_EN_W;
        IDX_SET0, IDX_SET1: fields_width = SETR_W;
        IDX_SET0_M, IDX_SET1_M: fields_width = SET_M_W;
        default: fields_width = 32;
      endcase
    end
  endfunction

  // Fields of a register word, and back
  function [31:0] word_fields;
    input integer word_index;
    input [31:0] word;
    begin
      word_fields = 32'd0;
      case (word_index)
        IDX_CFG: begin
          word_fields[CFG_W-1:0] = {
            word[`BPD_CFG_NCCE], word[`BPD_CFG_LSIZE], word[`BPD_CFG_CORESET], word[`BPD_CFG_ENABLE]
          };
        end
        IDX_RNTI_EN: word_fields[RNTI_EN_W-1:0] = word[RNTI_EN_W-1:0];
        IDX_SET0, IDX_SET1: begin
          word_fields[SETR_W-1:0] = {
            word[`BPD_SETR_RNTI_MASK],
            word[`BPD_SETR_SIZE_MASK],
            word[`BPD_SETR_SCRAMBLE],
            word[`BPD_SETR_UE],
            word[`BPD_SETR_ENABLE]
          };
        end
        IDX_SET0_M, IDX_SET1_M: word_fields[SET_M_W-1:0] = word[SET_M_W-1:0];
        default: word_fields = word;
      endcase
    end
  endfunction

  function [31:0] fields_word;
    input integer word_index;
    // Bits above the width of the word's fields are not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input [31:0] fields;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      fields_word = 32'd0;
      case (word_index)
        IDX_CFG: begin
          {fields_word[`BPD_CFG_NCCE], fields_word[`BPD_CFG_LSIZE], fields_word[`BPD_CFG_CORESET],
           fields_word[`BPD_CFG_ENABLE]} = fields[CFG_W-1:0];
        end
        IDX_RNTI_EN: fields_word[RNTI_EN_W-1:0] = fields[RNTI_EN_W-1:0];
        IDX_SET0, IDX_SET1: begin
          {fields_word[`BPD_SETR_RNTI_MASK], fields_word[`BPD_SETR_SIZE_MASK],
           fields_word[`BPD_SETR_SCRAMBLE], fields_word[`BPD_SETR_UE],
           fields_word[`BPD_SETR_ENABLE]} = fields[SETR_W-1:0];
        end
        IDX_SET0_M, IDX_SET1_M: fields_word[SET_M_W-1:0] = fields[SET_M_W-1:0];
        default: fields_word = fields;
      endcase
    end
  endfunction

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

  // Shadow and active copies as register words; the fields are stored in
  // g_word[i].shadow_reg and g_word[i].active_reg.
  wire [31:0] shadow[0:NUM_WORDS-1];
  wire [31:0] active[0:NUM_WORDS-1];
  reg [`BPD_GEN_W-1:0] generation_reg;
  reg refused_reg;
  reg [`BPD_CERR_W-1:0] reason_reg;
  reg commit_err_reg;
  reg [`BPD_CERR_W-1:0] check_reg;

  // Commit check on the shadow copy
  wire [`BPD_LSIZE_W-1:0] chk_lsize = shadow[IDX_CFG][`BPD_CFG_LSIZE];
  wire [`BPD_NCCE_W-1:0] chk_ncce = shadow[IDX_CFG][`BPD_CFG_NCCE];
  wire [`BPD_CORESET_W-1:0] chk_coreset = shadow[IDX_CFG][`BPD_CFG_CORESET];
  wire [`BPD_RNTI_W-1:0] chk_ue_rnti = shadow[IDX_IDS][`BPD_IDS_UE_RNTI];
  wire [`BPD_NUM_RNTI-1:0] chk_rnti_en = shadow[IDX_RNTI_EN][`BPD_NUM_RNTI-1:0];
  wire [31:0] chk_sizes = shadow[IDX_SIZES];

  reg range_bad;
  reg size_bad;
  reg level_bad;
  reg rnti_bad;
  reg ue_rnti_bad;
  reg [10:0] job_sum;
  reg [`BPD_A_W-1:0] size_value;
  reg set_enable;
  reg set_ue;
  reg [`BPD_NUM_SIZES-1:0] set_size_mask;
  reg [`BPD_NUM_RNTI-1:0] set_rnti_mask;
  reg [`BPD_ML_W-1:0] level_m;
  reg [2:0] fit_count;
  reg [6:0] level_jobs[0:`BPD_NUM_SETS*`BPD_NUM_AL-1];
  reg [9:0] set_jobs[0:`BPD_NUM_SETS-1];
  reg [`BPD_CERR_W-1:0] check_reason;

  always @(*) begin
    range_bad = (chk_lsize < 4'd1) || (chk_lsize > `BPD_LIST_MAX) || (chk_ncce < 8'd1) ||
        (chk_ncce > `BPD_NCCE_MAX) || (chk_coreset == 2'd3);
    size_bad = 1'b0;
    level_bad = 1'b0;
    rnti_bad = 1'b0;
    ue_rnti_bad = 1'b0;
    level_m = {`BPD_ML_W{1'b0}};
    fit_count = 3'd0;
    for (index = 0; index < `BPD_NUM_SETS * `BPD_NUM_AL; index = index + 1) begin
      level_jobs[index] = 7'd0;
    end

    for (size = 0; size < `BPD_NUM_SIZES; size = size + 1) begin
      size_value = chk_sizes[size*`BPD_A_W+:`BPD_A_W];
      if ((size_value != 8'd0) && ((size_value < `BPD_A_MIN) || (size_value > `BPD_A_MAX))) begin
        size_bad = 1'b1;
      end
    end

    for (set = 0; set < `BPD_NUM_SETS; set = set + 1) begin
      set_enable    = shadow[IDX_SET0+2*set][`BPD_SETR_ENABLE];
      set_ue        = shadow[IDX_SET0+2*set][`BPD_SETR_UE];
      set_size_mask = shadow[IDX_SET0+2*set][`BPD_SETR_SIZE_MASK];
      set_rnti_mask = shadow[IDX_SET0+2*set][`BPD_SETR_RNTI_MASK];
      if (set_enable) begin
        if ((set_rnti_mask & chk_rnti_en) == 4'd0) rnti_bad = 1'b1;
        if (set_ue && (chk_ue_rnti == 16'd0)) ue_rnti_bad = 1'b1;

        for (level = 0; level < `BPD_NUM_AL; level = level + 1) begin
          level_m = shadow[IDX_SET0_M+2*set][level*`BPD_ML_W+:`BPD_ML_W];
          if (level_m > `BPD_ML_MAX) range_bad = 1'b1;
          if ((level_m != 4'd0) && ((9'd1 << level) > {1'b0, chk_ncce})) level_bad = 1'b1;

          // Jobs of this set and AL, M_L times the sizes with K = A + 24 <= E = 108 AL
          fit_count = 3'd0;
          for (size = 0; size < `BPD_NUM_SIZES; size = size + 1) begin
            size_value = chk_sizes[size*`BPD_A_W+:`BPD_A_W];
            if (set_size_mask[size] && (size_value != 8'd0) &&
                ({3'd0, size_value} + CRC_BITS <= (E_PER_CCE << level))) begin
              fit_count = fit_count + 3'd1;
            end
          end
          level_jobs[set*`BPD_NUM_AL+level] = level_m * fit_count;
        end
      end
    end

    // Job count as an adder tree, five terms per set
    for (set = 0; set < `BPD_NUM_SETS; set = set + 1) begin
      set_jobs[set] = ({3'd0, level_jobs[set*`BPD_NUM_AL]} + {3'd0, level_jobs[set*`BPD_NUM_AL+1]}) +
          ({3'd0, level_jobs[set*`BPD_NUM_AL+2]} + {3'd0, level_jobs[set*`BPD_NUM_AL+3]}) +
          {3'd0, level_jobs[set*`BPD_NUM_AL+4]};
    end
    job_sum = {1'b0, set_jobs[0]} + {1'b0, set_jobs[1]};

    if (range_bad) check_reason = `BPD_CERR_RANGE;
    else if (size_bad) check_reason = `BPD_CERR_SIZE;
    else if (level_bad) check_reason = `BPD_CERR_AL;
    else if (rnti_bad) check_reason = `BPD_CERR_RNTI;
    else if (ue_rnti_bad) check_reason = `BPD_CERR_UE_RNTI;
    else if (job_sum > `BPD_JOBS_MAX) check_reason = `BPD_CERR_JOBS;
    else check_reason = `BPD_CERR_NONE;
  end

  // The check is registered, which is safe because the shadow copy changes
  // only in the access phase of an APB write, and APB puts a setup cycle
  // between two access phases. At a COMMIT in cycle T the shadow last changed
  // at the end of cycle T-2 at the latest, so check_reg, loaded at the end of
  // T-1, matches it. The reset configuration passes, so check_reg resets to
  // NONE and holds for a COMMIT in the first cycle after reset.
  always @(posedge clk) begin
    if (!rst_n) begin
      check_reg <= `BPD_CERR_NONE;
    end else begin
      check_reg <= check_reason;
    end
  end

  wire commit_pass = cmd_commit && (check_reg == `BPD_CERR_NONE);
  assign commit_refused = cmd_commit && (check_reg != `BPD_CERR_NONE);

  // Shadow and active copies
  reg [NUM_WORDS-1:0] shadow_wr;

  always @(*) begin
    shadow_wr = {NUM_WORDS{1'b0}};
    for (index = 0; index < NUM_WORDS; index = index + 1) begin
      if (wr_en && (wr_index == index[3:0])) begin
        shadow_wr[index] = 1'b1;
      end
    end
  end

  generate
    for (word_gen = 0; word_gen < NUM_WORDS; word_gen = word_gen + 1) begin : g_word
      localparam WIDTH = fields_width(word_gen);
      localparam [31:0] RESET_FIELDS =
          word_fields(word_gen, (word_gen == IDX_CFG) ? RESET_CFG : 32'd0);

      // Only the fields of a written word are kept.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [31:0] wr_fields = word_fields(word_gen, merge(shadow[word_gen], wr_data, wr_strb));
      /* verilator lint_on UNUSEDSIGNAL */
      reg [WIDTH-1:0] shadow_reg;
      reg [WIDTH-1:0] active_reg;
      wire [31:0] shadow_fields;
      wire [31:0] active_fields;

      always @(posedge clk) begin
        if (!rst_n) begin
          shadow_reg <= RESET_FIELDS[WIDTH-1:0];
          active_reg <= RESET_FIELDS[WIDTH-1:0];
        end else begin
          if (shadow_wr[word_gen]) shadow_reg <= wr_fields[WIDTH-1:0];
          if (commit_pass) active_reg <= shadow_reg;
        end
      end

      assign shadow_fields[WIDTH-1:0] = shadow_reg;
      assign active_fields[WIDTH-1:0] = active_reg;
      if (WIDTH < 32) begin : g_pad
        assign shadow_fields[31:WIDTH] = {(32 - WIDTH) {1'b0}};
        assign active_fields[31:WIDTH] = {(32 - WIDTH) {1'b0}};
      end
      assign shadow[word_gen] = fields_word(word_gen, shadow_fields);
      assign active[word_gen] = fields_word(word_gen, active_fields);
    end
  endgenerate

  // Generation and status
  always @(posedge clk) begin
    if (!rst_n) begin
      generation_reg <= {`BPD_GEN_W{1'b0}};
      refused_reg    <= 1'b0;
      reason_reg     <= `BPD_CERR_NONE;
      commit_err_reg <= 1'b0;
    end else begin
      if (commit_pass) begin
        generation_reg <= generation_reg + 1'b1;
        refused_reg    <= 1'b0;
        reason_reg     <= `BPD_CERR_NONE;
      end else if (commit_refused) begin
        refused_reg <= 1'b1;
        reason_reg  <= check_reg;
      end

      if (commit_refused) begin
        commit_err_reg <= 1'b1;
      end else if (err_clear) begin
        commit_err_reg <= 1'b0;
      end
    end
  end

  // Register read
  wire [31:0] status_word;

  assign status_word[`BPD_STAT_GEN] = generation_reg;
  assign status_word[`BPD_STAT_ERR] = refused_reg;
  assign status_word[7:5] = 3'd0;
  assign status_word[`BPD_STAT_REASON] = reason_reg;
  assign status_word[11] = 1'b0;
  assign status_word[`BPD_STAT_BUSY] = owned;
  assign status_word[31:13] = 19'd0;

  always @(*) begin
    rd_word = 32'd0;
    for (index = 0; index < NUM_WORDS; index = index + 1) begin
      if (rd_index == index[4:0]) rd_word = shadow[index];
      if (rd_index == IDX_ACTIVE + index[4:0]) rd_word = active[index];
    end
    if (rd_index == IDX_STATUS) rd_word = status_word;
  end

  // Snapshot fields of the active copy, first-beat fields left to the slot
  wire [`BPD_SET_W-1:0] act_set[0:`BPD_NUM_SETS-1];

  generate
    for (set_gen = 0; set_gen < `BPD_NUM_SETS; set_gen = set_gen + 1) begin : g_set
      assign act_set[set_gen][`BPD_SET_ENABLE] = active[IDX_SET0+2*set_gen][`BPD_SETR_ENABLE];
      assign act_set[set_gen][`BPD_SET_UE] = active[IDX_SET0+2*set_gen][`BPD_SETR_UE];
      assign act_set[set_gen][`BPD_SET_SCRAMBLE] = active[IDX_SET0+2*set_gen][`BPD_SETR_SCRAMBLE];
      assign act_set[set_gen][`BPD_SET_SIZE_MASK] = active[IDX_SET0+2*set_gen][`BPD_SETR_SIZE_MASK];
      assign act_set[set_gen][`BPD_SET_RNTI_MASK] = active[IDX_SET0+2*set_gen][`BPD_SETR_RNTI_MASK];
      assign act_set[set_gen][`BPD_SET_W-1:`BPD_SET_M_LSB] =
          active[IDX_SET0_M+2*set_gen][`BPD_NUM_AL*`BPD_ML_W-1:0];
    end
  endgenerate

  assign snapshot[`BPD_OS_CTX]     = {`BPD_CTX_W{1'b0}};
  assign snapshot[`BPD_OS_GEN]     = generation_reg;
  assign snapshot[`BPD_OS_TAG]     = {`BPD_TAG_W{1'b0}};
  assign snapshot[`BPD_OS_SLOTNUM] = {`BPD_SLOTNUM_W{1'b0}};
  assign snapshot[`BPD_OS_NID]     = active[IDX_IDS][`BPD_IDS_NID];
  assign snapshot[`BPD_OS_UE_RNTI] = active[IDX_IDS][`BPD_IDS_UE_RNTI];
  assign snapshot[`BPD_OS_NCCE]    = active[IDX_CFG][`BPD_CFG_NCCE];
  assign snapshot[`BPD_OS_CORESET] = active[IDX_CFG][`BPD_CFG_CORESET];
  assign snapshot[`BPD_OS_LSIZE]   = active[IDX_CFG][`BPD_CFG_LSIZE];
  assign snapshot[`BPD_OS_SIZES]   = active[IDX_SIZES];
  assign snapshot[`BPD_OS_RNTIS]   = {active[IDX_RNTI23], active[IDX_RNTI01]};
  assign snapshot[`BPD_OS_RNTI_EN] = active[IDX_RNTI_EN][`BPD_NUM_RNTI-1:0];
  assign snapshot[`BPD_OS_SET0]    = act_set[0];
  assign snapshot[`BPD_OS_SET1]    = act_set[1];

  assign act_enable                = active[IDX_CFG][`BPD_CFG_ENABLE];
  assign act_ncce                  = active[IDX_CFG][`BPD_CFG_NCCE];
  assign commit_err                = commit_err_reg;

endmodule
