`include "bpb_defs.vh"

// The path list holds the metric and the decided information bits of up to
// eight paths and answers every leaf of bpb_scd with the bit and parent of
// each new path. A forced leaf (frozen, known, or any leaf at L = 1) is
// answered in the next cycle. A fork registers the metrics of its 16
// candidates, then ranks them and moves the survivors into place in the
// following cycle. At pass_end the same rank network and selection copy the
// paths in ranked order into registers of their own, which bpb_post reads
// while the next pass runs.
module bpb_list (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 pass_begin,
    input  wire                                 pass_begin_half,
    // Only the list size and the known bits of a descriptor are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                `BPB_PD_W-1:0] pd_half0,
    input  wire [                `BPB_PD_W-1:0] pd_half1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                 leaf_valid,
    input  wire                                 leaf_info,
    input  wire [                 `BPB_K_W-1:0] leaf_info_idx,
    input  wire [ `BPB_LIST_MAX*`BPB_INT_W-1:0] leaf_llr_flat,
    input  wire                                 r0_valid,
    input  wire [  `BPB_LIST_MAX*`BPB_PM_W-1:0] r0_sum_flat,
    input  wire                                 pass_end,
    output wire                                 leaf_done,
    output wire [            `BPB_LIST_MAX-1:0] dec_bits,
    output wire [`BPB_LIST_MAX*`BPB_PATH_W-1:0] fork_parent_flat,
    output wire [            `BPB_LIST_MAX-1:0] path_active,
    output wire                                 rank_valid,
    output wire                                 rank_half,
    output wire [             `BPB_LSIZE_W-1:0] rank_count,
    output wire [     `BPB_LIST_MAX*`BPB_K-1:0] rank_bits_flat,
    output wire [  `BPB_LIST_MAX*`BPB_PM_W-1:0] rank_metric_flat,
    input  wire                                 rank_ack
);

  localparam PATHS = `BPB_LIST_MAX;
  localparam CANDS = 2 * PATHS;
  localparam PATH_W = `BPB_PATH_W;
  localparam CAND_W = PATH_W + 1;
  localparam PM_W = `BPB_PM_W;
  localparam INT_W = `BPB_INT_W;
  localparam K = `BPB_K;
  localparam K_W = `BPB_K_W;
  localparam LSIZE_W = `BPB_LSIZE_W;
  localparam [PM_W-1:0] PM_MAX = `BPB_PM_MAX;
  localparam [LSIZE_W-1:0] ONE_PATH = 1;

  // Pass state
  reg                     half_reg;
  reg  [     LSIZE_W-1:0] list_size_reg;
  reg  [     LSIZE_W-1:0] count_reg;
  reg  [  PATHS*PM_W-1:0] metric_reg;
  reg  [     PATHS*K-1:0] bits_reg;

  // Fork stage
  reg                     fork_valid_reg;
  reg  [         K_W-1:0] fork_idx_reg;
  reg  [       PATHS-1:0] hard_reg;
  reg  [  PATHS*PM_W-1:0] sum_reg;

  // Answer and ranked result
  reg                     leaf_done_reg;
  reg  [       PATHS-1:0] dec_bits_reg;
  reg  [PATHS*PATH_W-1:0] parent_reg;
  reg                     rank_valid_reg;
  reg                     rank_half_reg;
  reg  [     LSIZE_W-1:0] rank_count_reg;
  reg  [     PATHS*K-1:0] rank_bits_reg;
  reg  [  PATHS*PM_W-1:0] rank_metric_reg;

  wire [       PATHS-1:0] active;
  wire [       PATHS-1:0] slot_open;
  wire [PATHS*PATH_W-1:0] identity_parent;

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

  // Descriptor fields
  // The list size comes from the half named at pass_begin, and the known
  // bits from the descriptor of the running pass, which bpb_seq keeps until
  // bpb_post has reported the pass.
  wire [LSIZE_W-1:0] begin_list_size = pass_begin_half ?
      pd_half1[`BPB_PD_LSIZE] : pd_half0[`BPB_PD_LSIZE];
  wire [K-1:0] frz_known = half_reg ? pd_half1[`BPB_PD_FRZ_KNOWN] : pd_half0[`BPB_PD_FRZ_KNOWN];
  wire [K-1:0] frz_value = half_reg ? pd_half1[`BPB_PD_FRZ_VALUE] : pd_half0[`BPB_PD_FRZ_VALUE];

  // Leaf kind
  // An index past the last information bit decodes to no bit, so it is
  // neither known nor written.
  wire [K-1:0] leaf_onehot = {{(K - 1) {1'b0}}, 1'b1} << leaf_info_idx;
  wire known_leaf = leaf_info & |(frz_known & leaf_onehot);
  wire known_value = |(frz_value & leaf_onehot);
  wire leaf_forced = ~leaf_info | known_leaf | (list_size_reg == ONE_PATH);
  wire forced_fire = leaf_valid & leaf_forced;
  wire fork_fire = leaf_valid & ~leaf_forced;

  // Metric adders
  // One saturating adder per path serves the forced leaf, the fork's second
  // candidate and the rate-0 sum, because bpb_scd never sends two of these in
  // one cycle.
  wire [PATHS-1:0] hard;
  wire [PATHS-1:0] forced_bits;
  wire [PATHS*PM_W-1:0] sum;
  wire [PATHS*PM_W-1:0] event_metric;
  wire [PATHS*K-1:0] event_bits;

  generate
    for (p = 0; p < PATHS; p = p + 1) begin : g_path
      wire [INT_W-1:0] llr = leaf_llr_flat[p*INT_W+:INT_W];
      wire [INT_W-1:0] llr_magnitude = llr[INT_W-1] ? (~llr + 1'b1) : llr;
      wire [PM_W-1:0] metric = metric_reg[p*PM_W+:PM_W];
      wire [PM_W-1:0] addend = r0_valid ? r0_sum_flat[p*PM_W+:PM_W] :
          {{(PM_W - INT_W) {1'b0}}, llr_magnitude};
      wire [PM_W:0] raw_sum = {1'b0, metric} + {1'b0, addend};
      wire add = active[p] & (r0_valid | (forced_fire & (forced_bits[p] != hard[p])));
      wire [K-1:0] path_bits = bits_reg[p*K+:K];

      assign hard[p] = llr[INT_W-1];
      assign forced_bits[p] = leaf_info & (known_leaf ? known_value : hard[p]);
      assign sum[p*PM_W+:PM_W] = raw_sum[PM_W] ? PM_MAX : raw_sum[PM_W-1:0];
      assign event_metric[p*PM_W+:PM_W] = add ? sum[p*PM_W+:PM_W] : metric;
      assign event_bits[p*K+:K] = (forced_fire & leaf_info) ?
          (path_bits & ~leaf_onehot) | (leaf_onehot & {K{forced_bits[p]}}) : path_bits;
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

  // Selection
  // Slot r takes the candidate of rank r when r is below the list size, or
  // at pass_end the even candidate of the path of rank r. A slot that takes
  // nothing keeps its own index as parent.
  wire [PATHS*PM_W-1:0] slot_metric;
  wire [PATHS*PATH_W-1:0] slot_parent;
  wire [PATHS-1:0] slot_bit;
  wire [PATHS*K-1:0] slot_bits;
  wire [PATHS*K-1:0] fork_bits;
  wire [K-1:0] fork_onehot = {{(K - 1) {1'b0}}, 1'b1} << fork_idx_reg;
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
      reg [K-1:0] parent_bits;
      integer n;

      for (c = 0; c < CANDS; c = c + 1) begin : g_hit
        if (c % 2 == 0) begin : g_even
          assign hit[c] = active[c/2] & (pass_end ? path_rank[(c/2)*PATH_W+:PATH_W] == PATH_SLOT :
              slot_open[r] & (cand_rank[c*CAND_W+:CAND_W] == CAND_SLOT));
        end else begin : g_odd
          assign hit[c] = active[c/2] & ~pass_end & slot_open[r] &
              (cand_rank[c*CAND_W+:CAND_W] == CAND_SLOT);
        end
      end
      for (p = 0; p < PATHS; p = p + 1) begin : g_take
        assign take[p] = hit[2*p] | hit[2*p+1];
      end

      always @* begin
        metric = {PM_W{1'b0}};
        bit_value = 1'b0;
        parent = {PATH_W{1'b0}};
        parent_bits = {K{1'b0}};
        for (n = 0; n < PATHS; n = n + 1) begin
          metric = metric | ({PM_W{hit[2*n]}} & cand_metric[2*n*PM_W+:PM_W]) |
              ({PM_W{hit[2*n+1]}} & cand_metric[(2*n+1)*PM_W+:PM_W]);
          bit_value = bit_value | (hit[2*n] & hard_reg[n]) | (hit[2*n+1] & ~hard_reg[n]);
          parent = parent | ({PATH_W{take[n]}} & n[PATH_W-1:0]);
          parent_bits = parent_bits | ({K{take[n]}} & bits_reg[n*K+:K]);
        end
        if (~|take) begin
          parent = PATH_SLOT;
        end
      end

      assign slot_metric[r*PM_W+:PM_W] = metric;
      assign slot_parent[r*PATH_W+:PATH_W] = parent;
      assign slot_bit[r] = bit_value;
      assign slot_bits[r*K+:K] = parent_bits;
      assign fork_bits[r*K+:K] = (parent_bits & ~fork_onehot) | (fork_onehot & {K{bit_value}});
    end
  endgenerate

  // Pass state
  always @(posedge clk) begin
    if (!rst_n) begin
      half_reg <= 1'b0;
      list_size_reg <= ONE_PATH;
      count_reg <= ONE_PATH;
    end else if (pass_begin) begin
      half_reg <= pass_begin_half;
      list_size_reg <= begin_list_size;
      count_reg <= ONE_PATH;
    end else if (fork_valid_reg) begin
      count_reg <= fork_count;
    end
  end

  // Path metrics and decided bits
  // These are cleared at pass_begin and need no reset.
  always @(posedge clk) begin
    if (pass_begin) begin
      metric_reg <= {(PATHS * PM_W) {1'b0}};
      bits_reg   <= {(PATHS * K) {1'b0}};
    end else if (fork_valid_reg) begin
      metric_reg <= slot_metric;
      bits_reg   <= fork_bits;
    end else begin
      metric_reg <= event_metric;
      bits_reg   <= event_bits;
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

  // The candidate registers load at every leaf so that their enable does not
  // wait for the known-bit lookup. Only a fork reads them.
  always @(posedge clk) begin
    if (leaf_valid) begin
      fork_idx_reg <= leaf_info_idx;
      hard_reg <= hard;
      sum_reg <= sum;
    end
  end

  // Leaf answer
  // A fork still in its stage when pass_begin comes, which only an aborted
  // pass can leave, is dropped unanswered.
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

  // Ranked result
  always @(posedge clk) begin
    if (!rst_n) begin
      rank_valid_reg <= 1'b0;
    end else if (pass_end) begin
      rank_valid_reg <= 1'b1;
    end else if (rank_ack) begin
      rank_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pass_end) begin
      rank_half_reg   <= half_reg;
      rank_count_reg  <= count_reg;
      rank_bits_reg   <= slot_bits;
      rank_metric_reg <= slot_metric;
    end
  end

  assign leaf_done = leaf_done_reg;
  assign dec_bits = dec_bits_reg;
  assign fork_parent_flat = parent_reg;
  assign path_active = active;
  assign rank_valid = rank_valid_reg;
  assign rank_half = rank_half_reg;
  assign rank_count = rank_count_reg;
  assign rank_bits_flat = rank_bits_reg;
  assign rank_metric_flat = rank_metric_reg;

endmodule
