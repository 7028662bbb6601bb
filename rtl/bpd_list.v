// Path list of the PDCCH decoder core
//
// bpd_list holds the metric, the decided payload bits and the CRC syndrome of
// up to eight paths and answers every leaf of bpd_scd with the bit and parent
// of each new path. A forced leaf (frozen, or any leaf at L = 1) is answered
// in the next cycle. A fork registers the metrics of its 16 candidates, then
// ranks them and moves the survivors into place in the following cycle. After
// pass_end the same rank network orders the paths, and the first one whose
// syndrome matches an RNTI of the job is held as the result until sel_ack.
`include "bpd_defs.vh"

module bpd_list (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 pass_begin,
    input  wire [                 `BPD_K_W-1:0] job_k,
    input  wire [                 `BPD_A_W-1:0] job_a,
    input  wire [             `BPD_LSIZE_W-1:0] job_lsize,
    input  wire [      `BPD_K_MAX*`BPD_K_W-1:0] job_pos_flat,
    input  wire [            `BPD_NUM_RNTI-1:0] job_rnti_mask,
    input  wire [`BPD_NUM_RNTI*`BPD_RNTI_W-1:0] job_rntis_flat,
    input  wire                                 leaf_valid,
    input  wire                                 leaf_info,
    input  wire [ `BPD_LIST_MAX*`BPD_INT_W-1:0] leaf_llr_flat,
    input  wire                                 r0_valid,
    input  wire [  `BPD_LIST_MAX*`BPD_PM_W-1:0] r0_sum_flat,
    input  wire                                 pass_end,
    output wire                                 leaf_done,
    output wire [            `BPD_LIST_MAX-1:0] dec_bits,
    output wire [`BPD_LIST_MAX*`BPD_PATH_W-1:0] fork_parent_flat,
    output wire [            `BPD_LIST_MAX-1:0] path_active,
    output wire                                 sel_busy,
    output wire                                 sel_valid,
    output wire                                 sel_detected,
    output wire [          `BPD_RNTI_IDX_W-1:0] sel_rnti_idx,
    output wire [                `BPD_PM_W-1:0] sel_metric,
    output wire [               `BPD_A_MAX-1:0] sel_payload,
    input  wire                                 sel_ack
);

  // The list reads only the CRC tables of the shared file.
  /* verilator lint_off UNUSEDPARAM */
  `include "bpd_tables.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PATHS = `BPD_LIST_MAX;
  localparam CANDS = 2 * PATHS;
  localparam PATH_W = `BPD_PATH_W;
  localparam CAND_W = PATH_W + 1;
  localparam PM_W = `BPD_PM_W;
  localparam INT_W = `BPD_INT_W;
  localparam A_MAX = `BPD_A_MAX;
  localparam K_W = `BPD_K_W;
  localparam CRC_W = `BPD_CRC_W;
  localparam RNTI_W = `BPD_RNTI_W;
  localparam RNTIS = `BPD_NUM_RNTI;
  localparam LSIZE_W = `BPD_LSIZE_W;
  localparam [PM_W-1:0] PM_MAX = `BPD_PM_MAX;
  localparam [LSIZE_W-1:0] ONE_PATH = 1;
  localparam [K_W-1:0] K_LAST = `BPD_K_MAX - 1;

  // Pass state
  reg  [              LSIZE_W-1:0] list_size_reg;
  reg  [              LSIZE_W-1:0] count_reg;
  reg  [           PATHS*PM_W-1:0] metric_reg;
  reg  [          PATHS*A_MAX-1:0] bits_reg;
  reg  [          PATHS*CRC_W-1:0] synd_reg;

  // Next information bit: payload position, its one-hot payload bit and CRC column
  reg  [                  K_W-1:0] info_count_reg;
  reg  [                  K_W-1:0] pos_reg;
  reg  [                A_MAX-1:0] onehot_reg;
  reg  [                CRC_W-1:0] column_reg;

  // Fork stage
  reg                              fork_valid_reg;
  reg  [                PATHS-1:0] hard_reg;
  reg  [           PATHS*PM_W-1:0] sum_reg;

  // Answer
  reg                              leaf_done_reg;
  reg  [                PATHS-1:0] dec_bits_reg;
  reg  [         PATHS*PATH_W-1:0] parent_reg;

  // Selection
  reg                              rank_stage_reg;
  reg                              pick_stage_reg;
  reg                              hold_reg;
  reg  [         PATHS*PATH_W-1:0] final_rank_reg;
  reg  [                PATHS-1:0] final_pass_reg;
  reg  [PATHS*`BPD_RNTI_IDX_W-1:0] final_idx_reg;
  reg                              sel_detected_reg;
  reg  [      `BPD_RNTI_IDX_W-1:0] sel_rnti_idx_reg;
  reg  [                 PM_W-1:0] sel_metric_reg;
  reg  [                A_MAX-1:0] sel_payload_reg;

  wire [                PATHS-1:0] active;
  wire [                PATHS-1:0] slot_open;
  wire [         PATHS*PATH_W-1:0] identity_parent;

  genvar p;
  genvar r;
  genvar c;
  generate
    for (p = 0; p < PATHS; p = p + 1) begin : g_path_const
      assign active[p] = count_reg > p;
      assign slot_open[p] = list_size_reg > p;
      assign identity_parent[p*PATH_W+:PATH_W] = p;
    end
  endgenerate

  // Leaf kind
  wire leaf_forced = ~leaf_info | (list_size_reg == ONE_PATH);
  wire forced_fire = leaf_valid & leaf_forced;
  wire fork_fire = leaf_valid & ~leaf_forced;

  // Information bit lookup
  // The count moves when an information leaf is answered, and the position
  // and column follow one and two cycles later. The next information leaf
  // cannot reach the list sooner than three cycles after the answer.
  wire [K_W-1:0] column_index = job_k - 8'd1 - pos_reg;

  // Every 8-bit count reads inside this table, and counts past K read zero.
  localparam POS_ENTRIES = 1 << K_W;
  wire [POS_ENTRIES*K_W-1:0] pos_table = {{(POS_ENTRIES - `BPD_K_MAX) * K_W{1'b0}}, job_pos_flat};

  always @(posedge clk) begin
    if (pass_begin) begin
      info_count_reg <= {K_W{1'b0}};
    end else if ((forced_fire && leaf_info) || fork_valid_reg) begin
      info_count_reg <= info_count_reg + 8'd1;
    end
  end

  always @(posedge clk) begin
    pos_reg <= pos_table[info_count_reg*K_W+:K_W];
    onehot_reg <= (pos_reg < job_a) ? {{(A_MAX - 1) {1'b0}}, 1'b1} << pos_reg : {A_MAX{1'b0}};
    column_reg <= (column_index <= K_LAST) ? BPD_CRC_COL[column_index*CRC_W+:CRC_W] : {CRC_W{1'b0}};
  end

  // Metric adders
  // One saturating adder per path serves the forced leaf, the fork's second
  // candidate and the rate-0 sum, because bpd_scd never sends two of these in
  // one cycle.
  wire [PATHS-1:0] hard;
  wire [PATHS-1:0] forced_bits;
  wire [PATHS*PM_W-1:0] sum;
  wire [PATHS*PM_W-1:0] event_metric;
  wire [PATHS*A_MAX-1:0] event_bits;
  wire [PATHS*CRC_W-1:0] event_synd;

  generate
    for (p = 0; p < PATHS; p = p + 1) begin : g_path
      wire [INT_W-1:0] llr = leaf_llr_flat[p*INT_W+:INT_W];
      wire [INT_W-1:0] llr_magnitude = llr[INT_W-1] ? (~llr + 1'b1) : llr;
      wire [PM_W-1:0] metric = metric_reg[p*PM_W+:PM_W];
      wire [PM_W-1:0] addend = r0_valid ? r0_sum_flat[p*PM_W+:PM_W] :
          {{(PM_W - INT_W) {1'b0}}, llr_magnitude};
      wire [PM_W:0] raw_sum = {1'b0, metric} + {1'b0, addend};
      wire add = active[p] & (r0_valid | (forced_fire & (forced_bits[p] != hard[p])));
      wire [A_MAX-1:0] path_bits = bits_reg[p*A_MAX+:A_MAX];
      wire [CRC_W-1:0] path_synd = synd_reg[p*CRC_W+:CRC_W];
      wire info_one = forced_fire & leaf_info & forced_bits[p];

      assign hard[p] = llr[INT_W-1];
      assign forced_bits[p] = leaf_info & hard[p];
      assign sum[p*PM_W+:PM_W] = raw_sum[PM_W] ? PM_MAX : raw_sum[PM_W-1:0];
      assign event_metric[p*PM_W+:PM_W] = add ? sum[p*PM_W+:PM_W] : metric;
      assign event_bits[p*A_MAX+:A_MAX] = info_one ? (path_bits | onehot_reg) : path_bits;
      assign event_synd[p*CRC_W+:CRC_W] = info_one ? (path_synd ^ column_reg) : path_synd;
    end
  endgenerate

  // Candidate ranks
  // Candidate 2p keeps the hard decision of path p at its metric, and
  // candidate 2p + 1 takes the other bit at the saturated sum.
  wire [  CANDS*PM_W-1:0] cand_metric;
  wire [CANDS*CAND_W-1:0] cand_rank;
  wire [PATHS*PATH_W-1:0] path_rank;

  generate
    for (p = 0; p < PATHS; p = p + 1) begin : g_cand
      assign cand_metric[2*p*PM_W+:PM_W] = metric_reg[p*PM_W+:PM_W];
      assign cand_metric[(2*p+1)*PM_W+:PM_W] = sum_reg[p*PM_W+:PM_W];
    end
  endgenerate

  bpb_list_sort u_sort (
      .cand_metric_flat(cand_metric),
      .path_active     (active),
      .cand_rank_flat  (cand_rank),
      .path_rank_flat  (path_rank)
  );

  // Fork survivors
  // Slot r takes the candidate of rank r when r is below the list size. A
  // slot that takes nothing keeps its own index as parent.
  wire [PATHS*PM_W-1:0] slot_metric;
  wire [PATHS*PATH_W-1:0] slot_parent;
  wire [PATHS-1:0] slot_bit;
  wire [PATHS*A_MAX-1:0] fork_bits;
  wire [PATHS*CRC_W-1:0] fork_synd;
  wire [LSIZE_W:0] double_count = {count_reg, 1'b0};
  wire [LSIZE_W-1:0] fork_count = (double_count > {1'b0, list_size_reg}) ?
      list_size_reg : double_count[LSIZE_W-1:0];

  generate
    for (r = 0; r < PATHS; r = r + 1) begin : g_slot
      localparam [CAND_W-1:0] CAND_SLOT = r;
      localparam [PATH_W-1:0] PATH_SLOT = r;
      wire [CANDS-1:0] hit;
      wire [PATHS-1:0] take;
      reg [PM_W-1:0] metric;
      reg [PATH_W-1:0] parent;
      reg bit_value;
      reg [A_MAX-1:0] parent_bits;
      reg [CRC_W-1:0] parent_synd;
      integer n;

      for (c = 0; c < CANDS; c = c + 1) begin : g_hit
        assign hit[c] = active[c/2] & slot_open[r] & (cand_rank[c*CAND_W+:CAND_W] == CAND_SLOT);
      end
      for (p = 0; p < PATHS; p = p + 1) begin : g_take
        assign take[p] = hit[2*p] | hit[2*p+1];
      end

      always @* begin
        metric = {PM_W{1'b0}};
        bit_value = 1'b0;
        parent = {PATH_W{1'b0}};
        parent_bits = {A_MAX{1'b0}};
        parent_synd = {CRC_W{1'b0}};
        for (n = 0; n < PATHS; n = n + 1) begin
          metric = metric | ({PM_W{hit[2*n]}} & cand_metric[2*n*PM_W+:PM_W]) |
              ({PM_W{hit[2*n+1]}} & cand_metric[(2*n+1)*PM_W+:PM_W]);
          bit_value = bit_value | (hit[2*n] & hard_reg[n]) | (hit[2*n+1] & ~hard_reg[n]);
          parent = parent | ({PATH_W{take[n]}} & n[PATH_W-1:0]);
          parent_bits = parent_bits | ({A_MAX{take[n]}} & bits_reg[n*A_MAX+:A_MAX]);
          parent_synd = parent_synd | ({CRC_W{take[n]}} & synd_reg[n*CRC_W+:CRC_W]);
        end
        if (~|take) begin
          parent = PATH_SLOT;
        end
      end

      assign slot_metric[r*PM_W+:PM_W] = metric;
      assign slot_parent[r*PATH_W+:PATH_W] = parent;
      assign slot_bit[r] = bit_value;
      assign fork_bits[r*A_MAX+:A_MAX] = bit_value ? (parent_bits | onehot_reg) : parent_bits;
      assign fork_synd[r*CRC_W+:CRC_W] = bit_value ? (parent_synd ^ column_reg) : parent_synd;
    end
  endgenerate

  // Pass state
  always @(posedge clk) begin
    if (!rst_n) begin
      list_size_reg <= ONE_PATH;
      count_reg <= ONE_PATH;
    end else if (pass_begin) begin
      list_size_reg <= job_lsize;
      count_reg <= ONE_PATH;
    end else if (fork_valid_reg) begin
      count_reg <= fork_count;
    end
  end

  // Path metrics, decided bits and syndromes
  // These are set at pass_begin and need no reset.
  always @(posedge clk) begin
    if (pass_begin) begin
      metric_reg <= {(PATHS * PM_W) {1'b0}};
      bits_reg   <= {(PATHS * A_MAX) {1'b0}};
      synd_reg   <= {PATHS{BPD_CRC_ONES[job_k*CRC_W+:CRC_W]}};
    end else if (fork_valid_reg) begin
      metric_reg <= slot_metric;
      bits_reg   <= fork_bits;
      synd_reg   <= fork_synd;
    end else begin
      metric_reg <= event_metric;
      bits_reg   <= event_bits;
      synd_reg   <= event_synd;
    end
  end

  // Fork stage
  always @(posedge clk) begin
    if (!rst_n) begin
      fork_valid_reg <= 1'b0;
    end else begin
      fork_valid_reg <= fork_fire;
    end
  end

  // The candidate registers load at every leaf. Only a fork reads them.
  always @(posedge clk) begin
    if (leaf_valid) begin
      hard_reg <= hard;
      sum_reg  <= sum;
    end
  end

  // Leaf answer
  always @(posedge clk) begin
    if (!rst_n) begin
      leaf_done_reg <= 1'b0;
    end else begin
      leaf_done_reg <= ~pass_begin & (forced_fire | fork_valid_reg);
    end
  end

  always @(posedge clk) begin
    if (fork_valid_reg) begin
      dec_bits_reg <= slot_bit;
      parent_reg   <= slot_parent;
    end else if (forced_fire) begin
      dec_bits_reg <= forced_bits;
      parent_reg   <= identity_parent;
    end
  end

  // Final ranking and RNTI test of every path
  wire [PATHS-1:0] path_pass;
  wire [PATHS*`BPD_RNTI_IDX_W-1:0] path_idx;

  generate
    for (p = 0; p < PATHS; p = p + 1) begin : g_test
      wire [CRC_W-1:0] synd = synd_reg[p*CRC_W+:CRC_W];
      wire [RNTIS-1:0] match;
      reg [`BPD_RNTI_IDX_W-1:0] idx;
      integer n;

      for (r = 0; r < RNTIS; r = r + 1) begin : g_match
        assign match[r] = job_rnti_mask[r] & (synd[RNTI_W-1:0] == job_rntis_flat[r*RNTI_W+:RNTI_W]);
      end

      always @* begin
        idx = {`BPD_RNTI_IDX_W{1'b0}};
        for (n = RNTIS - 1; n >= 0; n = n - 1) begin
          if (match[n]) begin
            idx = n[`BPD_RNTI_IDX_W-1:0];
          end
        end
      end

      assign path_pass[p] = active[p] & (synd[CRC_W-1:RNTI_W] == {(CRC_W - RNTI_W) {1'b0}}) & |match;
      assign path_idx[p*`BPD_RNTI_IDX_W+:`BPD_RNTI_IDX_W] = idx;
    end
  endgenerate

  // The detection is the passing path that no passing path ranks ahead of
  wire [PATHS-1:0] win;

  generate
    for (p = 0; p < PATHS; p = p + 1) begin : g_win
      wire [PATHS-1:0] beaten;
      for (r = 0; r < PATHS; r = r + 1) begin : g_beat
        if (r == p) begin : g_self
          assign beaten[r] = 1'b0;
        end else begin : g_other
          assign beaten[r] = final_pass_reg[r] &
              (final_rank_reg[r*PATH_W+:PATH_W] < final_rank_reg[p*PATH_W+:PATH_W]);
        end
      end
      assign win[p] = final_pass_reg[p] & ~|beaten;
    end
  endgenerate

  reg [PM_W-1:0] win_metric;
  reg [A_MAX-1:0] win_bits;
  reg [`BPD_RNTI_IDX_W-1:0] win_idx;
  integer m;

  always @* begin
    win_metric = {PM_W{1'b0}};
    win_bits = {A_MAX{1'b0}};
    win_idx = {`BPD_RNTI_IDX_W{1'b0}};
    for (m = 0; m < PATHS; m = m + 1) begin
      win_metric = win_metric | ({PM_W{win[m]}} & metric_reg[m*PM_W+:PM_W]);
      win_bits = win_bits | ({A_MAX{win[m]}} & bits_reg[m*A_MAX+:A_MAX]);
      win_idx = win_idx | ({`BPD_RNTI_IDX_W{win[m]}} & final_idx_reg[m*`BPD_RNTI_IDX_W+:`BPD_RNTI_IDX_W]);
    end
  end

  // Selection stages and the held result
  always @(posedge clk) begin
    if (!rst_n) begin
      rank_stage_reg <= 1'b0;
      pick_stage_reg <= 1'b0;
      hold_reg <= 1'b0;
    end else begin
      rank_stage_reg <= pass_end;
      pick_stage_reg <= rank_stage_reg;
      if (pick_stage_reg) begin
        hold_reg <= 1'b1;
      end else if (sel_ack) begin
        hold_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rank_stage_reg) begin
      final_rank_reg <= path_rank;
      final_pass_reg <= path_pass;
      final_idx_reg  <= path_idx;
    end
  end

  always @(posedge clk) begin
    if (pick_stage_reg) begin
      sel_detected_reg <= |final_pass_reg;
      sel_rnti_idx_reg <= win_idx;
      sel_metric_reg   <= win_metric;
      sel_payload_reg  <= win_bits;
    end
  end

  assign leaf_done = leaf_done_reg;
  assign dec_bits = dec_bits_reg;
  assign fork_parent_flat = parent_reg;
  assign path_active = active;
  assign sel_busy = pass_end | rank_stage_reg | pick_stage_reg | hold_reg;
  assign sel_valid = hold_reg;
  assign sel_detected = sel_detected_reg;
  assign sel_rnti_idx = sel_rnti_idx_reg;
  assign sel_metric = sel_metric_reg;
  assign sel_payload = sel_payload_reg;

endmodule
