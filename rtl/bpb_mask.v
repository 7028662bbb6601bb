// Pass planning for one job at a time. On job_req we read the first 120 chips
// of the cell's Gold sequence into a register, which gives the four first
// scrambling words, and we find the stored periods to combine and the timing
// hypotheses that survive the known SFN bits. Each pass_req then picks its
// hypothesis, writes the pass descriptor with the frozen known bits, and
// encodes the sign masks of the combined periods one per cycle.

`include "bpb_defs.vh"

module bpb_mask (
    input  wire                                                             clk,
    input  wire                                                             rst_n,
    input  wire                                                             job_req,
    // The search mode in job_desc is for the sequencer alone.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                                            `BPB_JD_W-1:0] job_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                                             job_ack,
    output wire [                                      `BPB_PASS_CNT_W-1:0] job_num_hyp,
    input  wire                                                             pass_req,
    input  wire [                                           `BPB_HYP_W-1:0] pass_index,
    input  wire                                                             pass_half,
    output wire                                                             pass_ready,
    output wire [                                            `BPB_NU_W-1:0] pass_nu,
    output wire                                                             pass_store_wr,
    output wire [                                       `BPB_NUM_SLOTS-2:0] comb_use,
    output wire [                            (`BPB_NUM_SLOTS-1)*`BPB_N-1:0] comb_mask_flat,
    output wire                                                             pd_wr_en,
    output wire                                                             pd_wr_half,
    output wire [                                            `BPB_PD_W-1:0] pd_wr_data,
    input  wire [`BPB_NUM_CTX*`BPB_NUM_SLOTS*(1+`BPB_TAG_W+`BPB_GEN_W)-1:0] store_state_flat
);

  `include "bpb_payload_tables.vh"

  localparam COMB_N = `BPB_NUM_SLOTS - 1;
  localparam ENTRY_W = 1 + `BPB_TAG_W + `BPB_GEN_W;
  localparam NU_N = 1 << `BPB_NU_W;
  localparam HYP_X_N = 8;
  localparam HYP_K_N = 7;
  localparam HYP_VEC_W = HYP_X_N * HYP_K_N;
  localparam CNT_W = `BPB_PASS_CNT_W;
  localparam ROW_CNT_W = 3;

  // Bits of the hypothesis tables that can be set, row x from the right. A
  // hypothesis with k above 0 needs x + S >= 8 and so x >= 5. Rows below 5
  // then hold one hypothesis, the rows from 5 up six, and a base is at most
  // the sum of the rows below it (1, 2, 3, 4, 5, 11 and 17). The registers
  // store these bits only.
  localparam [HYP_VEC_W-1:0] HYP_USED = {{3{7'h7f}}, {5{7'h01}}};
  localparam [HYP_X_N*CNT_W-1:0] CNT_USED = {{3{6'h07}}, {5{6'h01}}};
  localparam [HYP_X_N*CNT_W-1:0] BASE_USED = {
    6'h1f, 6'h0f, 6'h07, 6'h07, 6'h03, 6'h03, 6'h01, 6'h00
  };
  localparam [31:0] GOLD_BYTES = (CODE_SEQ_LEN + 7) / 8;
  localparam SEQ_W = 8 * GOLD_BYTES;
  localparam [3:0] GOLD_LAST = GOLD_BYTES[3:0] - 4'd1;
  localparam SCR_W = 4 * `BPB_A;

  // The Gold generator starts at chip 0 with this select value.
  localparam [4:0] GOLD_SEL_ZERO = 5'd16;

  localparam [2:0] PASS_IDLE = 3'd0;
  localparam [2:0] PASS_SELECT = 3'd1;
  localparam [2:0] PASS_BIT = 3'd2;
  localparam [2:0] PASS_DELTA = 3'd3;
  localparam [2:0] PASS_ENC0 = 3'd4;
  localparam [2:0] PASS_ENC1 = 3'd5;
  localparam [2:0] PASS_ENC2 = 3'd6;

  integer                    b;
  integer                    i;
  integer                    j;
  integer                    k;
  integer                    m;
  integer                    v;
  integer                    x;

  // Job descriptor fields
  wire    [  `BPB_CTX_W-1:0] job_ctx = job_desc[`BPB_JD_CTX];
  wire    [  `BPB_TAG_W-1:0] job_tag = job_desc[`BPB_JD_TAG];
  wire    [  `BPB_GEN_W-1:0] job_gen = job_desc[`BPB_JD_GEN];
  wire    [ `BPB_CELL_W-1:0] job_cell = job_desc[`BPB_JD_CELL];
  wire    [ `BPB_LMAX_W-1:0] job_lmax = job_desc[`BPB_JD_LMAX];
  wire    [        NU_N-1:0] job_nu_set = job_desc[`BPB_JD_NU_SET];
  wire    [`BPB_LSIZE_W-1:0] job_lsize = job_desc[`BPB_JD_LSIZE];
  wire    [             2:0] job_depth = job_desc[`BPB_JD_DEPTH];
  wire    [      `BPB_A-1:0] job_kmask = job_desc[`BPB_JD_KMASK];
  wire    [      `BPB_A-1:0] job_kval = job_desc[`BPB_JD_KVAL];
  wire                       job_clear = job_desc[`BPB_JD_CLEAR];
  wire                       job_lmax64 = (job_lmax == `BPB_LMAX_64);

  // SFN bits 9 to 0 of a payload
  function [`BPB_SFN_W-1:0] payload_sfn;
    input [`BPB_A-1:0] payload;
    integer bit_index;
    begin
      payload_sfn = {`BPB_SFN_W{1'b0}};
      for (bit_index = 0; bit_index < 6; bit_index = bit_index + 1) begin
        payload_sfn[9-bit_index] = payload[`BPB_PAY_SFN_HI_FIRST+bit_index];
      end
      for (bit_index = 0; bit_index < 4; bit_index = bit_index + 1) begin
        payload_sfn[3-bit_index] = payload[`BPB_PAY_SFN_LO_FIRST+bit_index];
      end
    end
  endfunction

  // Payload with only its SFN bits set
  function [`BPB_A-1:0] sfn_payload;
    input [`BPB_SFN_W-1:0] sfn;
    integer bit_index;
    begin
      sfn_payload = {`BPB_A{1'b0}};
      for (bit_index = 0; bit_index < 6; bit_index = bit_index + 1) begin
        sfn_payload[`BPB_PAY_SFN_HI_FIRST+bit_index] = sfn[9-bit_index];
      end
      for (bit_index = 0; bit_index < 4; bit_index = bit_index + 1) begin
        sfn_payload[`BPB_PAY_SFN_LO_FIRST+bit_index] = sfn[3-bit_index];
      end
    end
  endfunction

  // Payload interleaving, a'(PAY_POS(j)) = a-bar(j)
  function [`BPB_A-1:0] interleave_payload;
    input [`BPB_A-1:0] payload;
    integer bit_index;
    begin
      interleave_payload = {`BPB_A{1'b0}};
      for (bit_index = 0; bit_index < `BPB_A; bit_index = bit_index + 1) begin
        interleave_payload[PAY_POS[PAY_POS_W*bit_index+:PAY_POS_W]] = payload[bit_index];
      end
    end
  endfunction

  // Number of set bits
  function integer ones;
    input [63:0] bits;
    integer bit_index;
    begin
      ones = 0;
      for (bit_index = 0; bit_index < 64; bit_index = bit_index + 1) begin
        if (bits[bit_index]) begin
          ones = ones + 1;
        end
      end
    end
  endfunction

  localparam HYP_STORED_W = ones({8'd0, HYP_USED});
  localparam CNT_STORED_W = ones({16'd0, CNT_USED});
  localparam BASE_STORED_W = ones({16'd0, BASE_USED});

  // Store state of one context and slot
  function [ENTRY_W-1:0] store_entry;
    input [`BPB_NUM_CTX*`BPB_NUM_SLOTS*ENTRY_W-1:0] state;
    input [`BPB_CTX_W+`BPB_SLOT_W-1:0] index;
    integer entry_index;
    begin
      store_entry = {ENTRY_W{1'b0}};
      for (
          entry_index = 0;
          entry_index < `BPB_NUM_CTX * `BPB_NUM_SLOTS;
          entry_index = entry_index + 1
      ) begin
        if (index == entry_index[`BPB_CTX_W+`BPB_SLOT_W-1:0]) begin
          store_entry = state[ENTRY_W*entry_index+:ENTRY_W];
        end
      end
    end
  endfunction

  // First scrambling word v
  function [`BPB_A-1:0] scr_word;
    input [SCR_W-1:0] words;
    input [1:0] v_index;
    begin
      case (v_index)
        2'd0: scr_word = words[0+:`BPB_A];
        2'd1: scr_word = words[`BPB_A+:`BPB_A];
        2'd2: scr_word = words[2*`BPB_A+:`BPB_A];
        default: scr_word = words[3*`BPB_A+:`BPB_A];
      endcase
    end
  endfunction

  wire [   `BPB_SFN_W-1:0] known_sfn_mask = payload_sfn(job_kmask);
  wire [   `BPB_SFN_W-1:0] known_sfn_value = payload_sfn(job_kval);

  // Registers
  reg                      job_busy_reg;
  reg  [              3:0] gold_count_reg;
  reg  [        SEQ_W-1:0] seq_reg;
  reg                      job_ack_reg;
  reg  [       COMB_N-1:0] comb_use_reg;
  reg  [       COMB_N-1:0] comb_use_next;
  reg  [              1:0] span_reg;
  reg  [              1:0] span_next;
  reg                      nu_one_reg;
  reg  [    `BPB_NU_W-1:0] nu_single_reg;
  reg  [ HYP_STORED_W-1:0] hyp_vec_reg;
  reg  [    HYP_VEC_W-1:0] hyp_vec_next;
  reg  [ CNT_STORED_W-1:0] hyp_cnt_reg;
  reg  [HYP_X_N*CNT_W-1:0] hyp_cnt_next;
  reg  [BASE_STORED_W-1:0] hyp_base_reg;
  reg  [HYP_X_N*CNT_W-1:0] hyp_base_next;
  // As wide as job_num_hyp and the record's pass counts, although at most 23
  // hypotheses leave bit 5 zero.
  reg  [        CNT_W-1:0] num_hyp_reg;
  reg  [        CNT_W-1:0] num_hyp_next;

  reg  [              2:0] pass_state_reg;
  reg  [   `BPB_HYP_W-1:0] pass_index_reg;
  reg                      pass_half_reg;
  reg  [              2:0] sel_x_reg;
  reg  [    ROW_CNT_W-1:0] sel_offset_reg;
  reg  [      HYP_K_N-1:0] sel_row_reg;
  reg  [              2:0] sel_k_reg;
  // Bit 0 of every block (the half-frame bit) and bit 24 of the block for m = 2
  // (SFN bit 1, equal in periods an even number apart) never differ and are
  // never scrambled, so they stay zero. Each block is kept whole as the
  // encoder's input.
  reg  [COMB_N*`BPB_A-1:0] delta_reg;
  reg  [COMB_N*`BPB_N-1:0] mask_reg;
  reg  [    `BPB_NU_W-1:0] pass_nu_reg;
  reg                      pd_wr_en_reg;
  reg                      pass_ready_reg;

  // Gold sequence
  wire [              7:0] gold_bits;

  bpb_gold u_gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .load           (job_req),
      .load_cinit     ({{(31 - `BPB_CELL_W) {1'b0}}, job_cell}),
      .load_offset_sel(GOLD_SEL_ZERO),
      .step           (job_busy_reg),
      .bits           (gold_bits)
  );

  always @(posedge clk) begin
    if (job_busy_reg) begin
      seq_reg <= {gold_bits, seq_reg[SEQ_W-1:8]};
    end
  end

  // First scrambling words, word v in bits 32v + 31:32v
  reg [SCR_W-1:0] scr_words;

  reg [PAY_SEQ_INDEX_W-1:0] seq_index;

  always @(*) begin
    seq_index = {PAY_SEQ_INDEX_W{1'b0}};
    for (v = 0; v < 4; v = v + 1) begin
      for (i = 0; i < `BPB_A; i = i + 1) begin
        if (job_lmax64) begin
          seq_index = PAY_SEQ_INDEX_L64[PAY_SEQ_INDEX_W*(`BPB_A*v+i)+:PAY_SEQ_INDEX_W];
          scr_words[`BPB_A*v+i] = !PAY_UNSCR_L64[i] && seq_reg[seq_index];
        end else begin
          seq_index = PAY_SEQ_INDEX_L8[PAY_SEQ_INDEX_W*(`BPB_A*v+i)+:PAY_SEQ_INDEX_W];
          scr_words[`BPB_A*v+i] = !PAY_UNSCR_L8[i] && seq_reg[seq_index];
        end
      end
    end
  end

  // Stored periods to combine
  reg [ENTRY_W-1:0] entry;
  reg [`BPB_TAG_W-1:0] old_tag;
  reg nu_one;

  always @(*) begin
    nu_one = 1'b0;
    for (x = 0; x < NU_N; x = x + 1) begin
      if (job_nu_set == (1 << x)) begin
        nu_one = 1'b1;
      end
    end
    comb_use_next = {COMB_N{1'b0}};
    span_next = 2'd0;
    entry = {ENTRY_W{1'b0}};
    old_tag = {`BPB_TAG_W{1'b0}};
    for (m = 1; m <= COMB_N; m = m + 1) begin
      old_tag = job_tag - m[`BPB_TAG_W-1:0];
      entry   = store_entry(store_state_flat, {job_ctx, old_tag[`BPB_SLOT_W-1:0]});
      // A marked job empties the store before its first load.
      if (nu_one && !job_clear && m[2:0] < job_depth && entry[0] && entry[`BPB_TAG_W:1] == old_tag
          && entry[ENTRY_W-1:`BPB_TAG_W+1] == job_gen) begin
        comb_use_next[m-1] = 1'b1;
        span_next = m[1:0];
      end
    end
  end

  // Hypotheses, bit 7x + k for x and k, or bit 7 nu with span 0
  reg [3:0] total;
  reg consistent;

  always @(*) begin
    hyp_vec_next = {HYP_VEC_W{1'b0}};
    total = 4'd0;
    consistent = 1'b0;
    for (x = 0; x < HYP_X_N; x = x + 1) begin
      for (k = 0; k < HYP_K_N; k = k + 1) begin
        total = x[3:0] + {2'd0, span_reg};
        if (span_reg == 2'd0) begin
          consistent = (k == 0) && job_nu_set[x];
        end else begin
          consistent = (total < 4'd8) ? (k == 0) : (k >= 1 && k <= 6);
          for (b = 1; b <= 3; b = b + 1) begin
            if (known_sfn_mask[b] && known_sfn_value[b] != total[b-1]) begin
              consistent = 1'b0;
            end
          end
          // The carry clears SFN bits 4 to 2 + k and sets bit 3 + k.
          for (b = 4; b <= 9; b = b + 1) begin
            if (k >= 1 && b <= 2 + k && known_sfn_mask[b] && known_sfn_value[b]) begin
              consistent = 1'b0;
            end
            if (k >= 1 && k <= 5 && b == 3 + k && known_sfn_mask[b] && !known_sfn_value[b]) begin
              consistent = 1'b0;
            end
          end
        end
        hyp_vec_next[HYP_K_N*x+k] = consistent;
      end
    end
  end

  // Hypothesis tables, the stored bits and their full-width views
  reg     [ HYP_STORED_W-1:0] hyp_vec_pack;
  reg     [ CNT_STORED_W-1:0] hyp_cnt_pack;
  reg     [BASE_STORED_W-1:0] hyp_base_pack;
  reg     [    HYP_VEC_W-1:0] hyp_vec;
  reg     [HYP_X_N*CNT_W-1:0] hyp_cnt;
  reg     [HYP_X_N*CNT_W-1:0] hyp_base;
  integer                     pack_index;
  integer                     pack_place;
  integer                     view_index;
  integer                     view_place;

  always @(*) begin
    hyp_vec_pack = {HYP_STORED_W{1'b0}};
    pack_place   = 0;
    for (pack_index = 0; pack_index < HYP_VEC_W; pack_index = pack_index + 1) begin
      if (HYP_USED[pack_index]) begin
        hyp_vec_pack[pack_place] = hyp_vec_next[pack_index];
        pack_place = pack_place + 1;
      end
    end
    hyp_cnt_pack = {CNT_STORED_W{1'b0}};
    pack_place   = 0;
    for (pack_index = 0; pack_index < HYP_X_N * CNT_W; pack_index = pack_index + 1) begin
      if (CNT_USED[pack_index]) begin
        hyp_cnt_pack[pack_place] = hyp_cnt_next[pack_index];
        pack_place = pack_place + 1;
      end
    end
    hyp_base_pack = {BASE_STORED_W{1'b0}};
    pack_place = 0;
    for (pack_index = 0; pack_index < HYP_X_N * CNT_W; pack_index = pack_index + 1) begin
      if (BASE_USED[pack_index]) begin
        hyp_base_pack[pack_place] = hyp_base_next[pack_index];
        pack_place = pack_place + 1;
      end
    end
  end

  always @(*) begin
    hyp_vec = {HYP_VEC_W{1'b0}};
    hyp_cnt = {HYP_X_N * CNT_W{1'b0}};
    hyp_base = {HYP_X_N * CNT_W{1'b0}};
    view_place = 0;
    for (view_index = 0; view_index < HYP_VEC_W; view_index = view_index + 1) begin
      if (HYP_USED[view_index]) begin
        hyp_vec[view_index] = hyp_vec_reg[view_place];
        view_place = view_place + 1;
      end
    end
    view_place = 0;
    for (view_index = 0; view_index < HYP_X_N * CNT_W; view_index = view_index + 1) begin
      if (CNT_USED[view_index]) begin
        hyp_cnt[view_index] = hyp_cnt_reg[view_place];
        view_place = view_place + 1;
      end
    end
    view_place = 0;
    for (view_index = 0; view_index < HYP_X_N * CNT_W; view_index = view_index + 1) begin
      if (BASE_USED[view_index]) begin
        hyp_base[view_index] = hyp_base_reg[view_place];
        view_place = view_place + 1;
      end
    end
  end

  // Survivors per x and where each x starts in pass order
  always @(*) begin
    hyp_cnt_next = {HYP_X_N * CNT_W{1'b0}};
    for (x = 0; x < HYP_X_N; x = x + 1) begin
      for (k = 0; k < HYP_K_N; k = k + 1) begin
        if (hyp_vec[HYP_K_N*x+k]) begin
          hyp_cnt_next[CNT_W*x+:CNT_W] = hyp_cnt_next[CNT_W*x+:CNT_W] + 1'b1;
        end
      end
    end
  end

  always @(*) begin
    hyp_base_next = {HYP_X_N * CNT_W{1'b0}};
    num_hyp_next  = {CNT_W{1'b0}};
    for (x = 0; x < HYP_X_N; x = x + 1) begin
      hyp_base_next[CNT_W*x+:CNT_W] = num_hyp_next;
      num_hyp_next = num_hyp_next + hyp_cnt[CNT_W*x+:CNT_W];
    end
  end

  // Job control
  // The hypothesis registers settle in three cycles from span_reg, long
  // before the fifteen Gold steps end.
  always @(posedge clk) begin
    if (!rst_n) begin
      job_busy_reg   <= 1'b0;
      gold_count_reg <= 4'd0;
      job_ack_reg    <= 1'b0;
      comb_use_reg   <= {COMB_N{1'b0}};
      span_reg       <= 2'd0;
      nu_one_reg     <= 1'b0;
      nu_single_reg  <= {`BPB_NU_W{1'b0}};
      hyp_vec_reg    <= {HYP_STORED_W{1'b0}};
      hyp_cnt_reg    <= {CNT_STORED_W{1'b0}};
      hyp_base_reg   <= {BASE_STORED_W{1'b0}};
      num_hyp_reg    <= {CNT_W{1'b0}};
    end else begin
      job_ack_reg <= 1'b0;
      if (job_req) begin
        job_busy_reg   <= 1'b1;
        gold_count_reg <= 4'd0;
        comb_use_reg   <= comb_use_next;
        span_reg       <= span_next;
        nu_one_reg     <= nu_one;
        for (x = 0; x < NU_N; x = x + 1) begin
          if (job_nu_set[x]) begin
            nu_single_reg <= x[`BPB_NU_W-1:0];
          end
        end
      end else if (job_busy_reg) begin
        gold_count_reg <= gold_count_reg + 4'd1;
        if (gold_count_reg == GOLD_LAST) begin
          job_busy_reg <= 1'b0;
          job_ack_reg  <= 1'b1;
        end
      end
      if (job_busy_reg) begin
        hyp_vec_reg  <= hyp_vec_pack;
        hyp_cnt_reg  <= hyp_cnt_pack;
        hyp_base_reg <= hyp_base_pack;
        num_hyp_reg  <= num_hyp_next;
      end
    end
  end

  // Pass hypothesis: the x whose range holds the index, then the k
  reg [          2:0] sel_x;
  reg [ROW_CNT_W-1:0] sel_offset;
  reg [  HYP_K_N-1:0] sel_row;
  reg [          2:0] sel_k;
  reg [ROW_CNT_W-1:0] seen;

  always @(*) begin
    sel_x = 3'd0;
    sel_offset = {ROW_CNT_W{1'b0}};
    sel_row = {HYP_K_N{1'b0}};
    for (x = 0; x < HYP_X_N; x = x + 1) begin
      if ({1'b0, pass_index_reg} >= hyp_base[CNT_W*x+:CNT_W] && {1'b0, pass_index_reg}
          < hyp_base[CNT_W*x+:CNT_W] + hyp_cnt[CNT_W*x+:CNT_W]) begin
        sel_x = x[2:0];
        sel_offset = pass_index_reg[ROW_CNT_W-1:0] - hyp_base[CNT_W*x+:ROW_CNT_W];
        sel_row = hyp_vec[HYP_K_N*x+:HYP_K_N];
      end
    end
  end

  always @(*) begin
    sel_k = 3'd0;
    seen  = {ROW_CNT_W{1'b0}};
    for (k = 0; k < HYP_K_N; k = k + 1) begin
      if (sel_row_reg[k]) begin
        if (seen == sel_offset_reg) begin
          sel_k = k[2:0];
        end
        seen = seen + 1'b1;
      end
    end
  end

  // Current SFN bits 3 to 1 and the first scrambling v of the pass
  wire [3:0] pass_total = {1'b0, sel_x_reg} + {2'd0, span_reg};
  wire [2:0] pass_cur = pass_total[2:0];
  wire both_v_known = job_kmask[`BPB_PAY_SFN_LO_FIRST+1] && job_kmask[`BPB_PAY_SFN_LO_FIRST+2];
  wire v_known = (span_reg != 2'd0) || both_v_known;
  wire [1:0] pass_v = (span_reg != 2'd0) ? pass_cur[1:0] :
      (both_v_known ? {job_kval[`BPB_PAY_SFN_LO_FIRST+1], job_kval[`BPB_PAY_SFN_LO_FIRST+2]} : 2'd0);

  // Block differences of the combined periods
  reg [COMB_N*`BPB_A-1:0] delta_next;
  reg [3:0] old_total;
  reg [`BPB_SFN_W-1:0] sfn_diff;

  always @(*) begin
    delta_next = {COMB_N * `BPB_A{1'b0}};
    old_total  = 4'd0;
    sfn_diff   = {`BPB_SFN_W{1'b0}};
    for (m = 1; m <= COMB_N; m = m + 1) begin
      old_total = pass_total - m[3:0];
      sfn_diff = {`BPB_SFN_W{1'b0}};
      sfn_diff[3:1] = old_total[2:0] ^ pass_cur;
      if (pass_total >= 4'd8 && old_total < 4'd8) begin
        for (b = 0; b < 6; b = b + 1) begin
          if (b[2:0] < sel_k_reg) begin
            sfn_diff[4+b] = 1'b1;
          end
        end
      end
      if (comb_use_reg[m-1]) begin
        delta_next[`BPB_A*(m-1)+:`BPB_A] = interleave_payload(sfn_payload(sfn_diff)) ^
            scr_word(scr_words, old_total[1:0]) ^ scr_word(scr_words, pass_cur[1:0]);
      end
    end
  end

  // Sign masks, one offset per cycle
  reg  [`BPB_A-1:0] enc_block;
  wire [`BPB_N-1:0] enc_codeword;

  always @(*) begin
    case (pass_state_reg)
      PASS_ENC1: enc_block = delta_reg[`BPB_A+:`BPB_A];
      PASS_ENC2: enc_block = delta_reg[2*`BPB_A+:`BPB_A];
      default:   enc_block = delta_reg[0+:`BPB_A];
    endcase
  end

  bpb_mask_enc u_enc (
      .block   (enc_block),
      .codeword(enc_codeword)
  );

  always @(posedge clk) begin
    case (pass_state_reg)
      PASS_ENC0: mask_reg[0+:`BPB_N] <= enc_codeword;
      PASS_ENC1: mask_reg[`BPB_N+:`BPB_N] <= enc_codeword;
      PASS_ENC2: mask_reg[2*`BPB_N+:`BPB_N] <= enc_codeword;
      default:   ;
    endcase
  end

  // Pass control
  always @(posedge clk) begin
    if (!rst_n) begin
      pass_state_reg <= PASS_IDLE;
      pass_index_reg <= {`BPB_HYP_W{1'b0}};
      pass_half_reg  <= 1'b0;
      sel_x_reg      <= 3'd0;
      sel_offset_reg <= {ROW_CNT_W{1'b0}};
      sel_row_reg    <= {HYP_K_N{1'b0}};
      sel_k_reg      <= 3'd0;
      delta_reg      <= {COMB_N * `BPB_A{1'b0}};
      pass_nu_reg    <= {`BPB_NU_W{1'b0}};
      pd_wr_en_reg   <= 1'b0;
      pass_ready_reg <= 1'b0;
    end else begin
      pd_wr_en_reg   <= 1'b0;
      pass_ready_reg <= 1'b0;
      case (pass_state_reg)
        PASS_SELECT: begin
          sel_x_reg      <= sel_x;
          sel_offset_reg <= sel_offset;
          sel_row_reg    <= sel_row;
          pass_state_reg <= PASS_BIT;
        end
        PASS_BIT: begin
          sel_k_reg      <= sel_k;
          pass_state_reg <= PASS_DELTA;
        end
        PASS_DELTA: begin
          delta_reg      <= delta_next;
          pass_nu_reg    <= (span_reg == 2'd0) ? sel_x_reg : nu_single_reg;
          pd_wr_en_reg   <= 1'b1;
          pass_state_reg <= PASS_ENC0;
        end
        PASS_ENC0: pass_state_reg <= PASS_ENC1;
        PASS_ENC1: pass_state_reg <= PASS_ENC2;
        PASS_ENC2: begin
          pass_ready_reg <= 1'b1;
          pass_state_reg <= PASS_IDLE;
        end
        default:   ;
      endcase
      // A new job drops a pass that is still being prepared.
      if (job_req) begin
        pass_state_reg <= PASS_IDLE;
        pd_wr_en_reg   <= 1'b0;
        pass_ready_reg <= 1'b0;
      end else if (pass_req) begin
        pass_index_reg <= pass_index;
        pass_half_reg  <= pass_half;
        pass_state_reg <= PASS_SELECT;
      end
    end
  end

  // Frozen known bits: payload bit j sits at c(i) with i = PAY_POS(j), which
  // is information bit k = PI_INV(i).
  reg [`BPB_K-1:0] frz_known;
  reg [`BPB_K-1:0] frz_value;
  reg [`BPB_A-1:0] pass_scr;
  reg [`BPB_A-1:0] unscrambled;
  reg [PAY_POS_W-1:0] position;
  reg [`BPB_K_W-1:0] info_bit;

  always @(*) begin
    pass_scr = scr_word(scr_words, pass_v);
    unscrambled = job_lmax64 ? PAY_UNSCR_L64 : PAY_UNSCR_L8;
    frz_known = {`BPB_K{1'b0}};
    frz_value = {`BPB_K{1'b0}};
    position = {PAY_POS_W{1'b0}};
    info_bit = {`BPB_K_W{1'b0}};
    for (j = 0; j < `BPB_A; j = j + 1) begin
      position = PAY_POS[PAY_POS_W*j+:PAY_POS_W];
      info_bit = CODE_PI_INV[`BPB_K_W*position+:`BPB_K_W];
      if (job_kmask[j] && (v_known || unscrambled[position])) begin
        frz_known[info_bit] = 1'b1;
        frz_value[info_bit] = job_kval[j] ^ pass_scr[position];
      end
    end
  end

  // Pass descriptor
  reg [`BPB_PD_W-1:0] descriptor;

  always @(*) begin
    descriptor = {`BPB_PD_W{1'b0}};
    descriptor[`BPB_PD_CTX] = job_ctx;
    descriptor[`BPB_PD_TAG] = job_tag;
    descriptor[`BPB_PD_GEN] = job_gen;
    descriptor[`BPB_PD_NU] = pass_nu_reg;
    descriptor[`BPB_PD_HYP] = pass_index_reg;
    descriptor[`BPB_PD_SPAN] = span_reg;
    if (span_reg != 2'd0) begin
      descriptor[`BPB_PD_HYP_X] = sel_x_reg;
      descriptor[`BPB_PD_HYP_K] = sel_k_reg;
    end
    descriptor[`BPB_PD_CELL] = job_cell;
    descriptor[`BPB_PD_LMAX] = job_lmax;
    descriptor[`BPB_PD_LSIZE] = job_lsize;
    descriptor[`BPB_PD_FRZ_KNOWN] = frz_known;
    descriptor[`BPB_PD_FRZ_VALUE] = frz_value;
    descriptor[`BPB_PD_KMASK] = job_kmask;
    descriptor[`BPB_PD_KVAL] = job_kval;
    descriptor[`BPB_PD_SCR] = scr_words;
  end

  // Outputs
  assign job_ack = job_ack_reg;
  assign job_num_hyp = num_hyp_reg;
  assign pass_ready = pass_ready_reg;
  assign pass_nu = pass_nu_reg;
  assign pass_store_wr = nu_one_reg;
  assign comb_use = comb_use_reg;
  assign comb_mask_flat = mask_reg;
  assign pd_wr_en = pd_wr_en_reg;
  assign pd_wr_half = pass_half_reg;
  assign pd_wr_data = descriptor;

endmodule
