// Formal wrapper of bpb_list: the fork step against the candidate order

`include "bpb_defs.vh"

module list_props (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                pass_begin,
    input logic                                pass_begin_half,
    input logic [               `BPB_PD_W-1:0] pd_half0,
    input logic [               `BPB_PD_W-1:0] pd_half1,
    input logic                                leaf_valid,
    input logic                                leaf_info,
    input logic [                `BPB_K_W-1:0] leaf_info_idx,
    input logic [`BPB_LIST_MAX*`BPB_INT_W-1:0] leaf_llr_flat,
    input logic                                r0_valid,
    input logic [ `BPB_LIST_MAX*`BPB_PM_W-1:0] r0_sum_flat,
    input logic                                pass_end,
    input logic                                rank_ack,
    input logic [             `BPB_PATH_W-1:0] check_slot,
    input logic [                `BPB_K_W-1:0] check_bit
);

  localparam int PATHS = `BPB_LIST_MAX;
  localparam int CANDS = 2 * PATHS;
  localparam int PM_W = `BPB_PM_W;
  localparam int INT_W = `BPB_INT_W;
  localparam int PATH_W = `BPB_PATH_W;
  localparam int K = `BPB_K;
  localparam int LSIZE_W = `BPB_LSIZE_W;

  logic                    leaf_done;
  logic [       PATHS-1:0] dec_bits;
  logic [PATHS*PATH_W-1:0] fork_parent_flat;
  logic [       PATHS-1:0] path_active;
  logic                    rank_valid;
  logic                    rank_half;
  logic [     LSIZE_W-1:0] rank_count;
  logic [     PATHS*K-1:0] rank_bits_flat;
  logic [  PATHS*PM_W-1:0] rank_metric_flat;

  bpb_list u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .pass_begin      (pass_begin),
      .pass_begin_half (pass_begin_half),
      .pd_half0        (pd_half0),
      .pd_half1        (pd_half1),
      .leaf_valid      (leaf_valid),
      .leaf_info       (leaf_info),
      .leaf_info_idx   (leaf_info_idx),
      .leaf_llr_flat   (leaf_llr_flat),
      .r0_valid        (r0_valid),
      .r0_sum_flat     (r0_sum_flat),
      .pass_end        (pass_end),
      .leaf_done       (leaf_done),
      .dec_bits        (dec_bits),
      .fork_parent_flat(fork_parent_flat),
      .path_active     (path_active),
      .rank_valid      (rank_valid),
      .rank_half       (rank_half),
      .rank_count      (rank_count),
      .rank_bits_flat  (rank_bits_flat),
      .rank_metric_flat(rank_metric_flat),
      .rank_ack        (rank_ack)
  );

  // The fork step starts from any state the list can hold between leaves:
  // one to L active paths, L from 1 to 8, no fork in its stage, any metrics
  // and decided bits. The invariant task shows every reachable state is one
  // of these, so the fork step is proved for all of them.
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
`ifdef FORK_STEP
  always @(*) begin
    assume (rst_n);
    if (!started) begin
      assume (u_dut.list_size_reg >= 1 && u_dut.list_size_reg <= PATHS);
      assume (u_dut.count_reg >= 1 && u_dut.count_reg <= u_dut.list_size_reg);
      assume (!u_dut.fork_valid_reg);
    end
  end
`else
  always @(*) assume (rst_n == started);
`endif

  // bpb_scd rules: one leaf at a time and events only inside a pass. The
  // LLRs and rate-0 sums of inactive paths are left free, as is the most
  // negative LLR code, because bpb_list must cope with them.
`ifdef FORK_STEP
  logic pass_seen = 1'b1;
  logic leaf_pending = 1'b0;
`else
  logic pass_seen;
  logic leaf_pending;
`endif
  logic [LSIZE_W-1:0] begin_list_size;

  assign begin_list_size = pass_begin_half ? pd_half1[`BPB_PD_LSIZE] : pd_half0[`BPB_PD_LSIZE];

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_seen    <= 1'b0;
      leaf_pending <= 1'b0;
    end else if (pass_begin) begin
      pass_seen    <= 1'b1;
      leaf_pending <= 1'b0;
    end else if (leaf_valid) begin
      leaf_pending <= 1'b1;
    end else if (leaf_done) begin
      leaf_pending <= 1'b0;
    end
  end

  always @(*) begin
    if (pass_begin) assume (begin_list_size >= 1 && begin_list_size <= PATHS);
    if (pass_begin) assume (!leaf_valid && !r0_valid);
    assume (!(leaf_valid && r0_valid));
    if (leaf_valid || r0_valid || pass_end) assume (pass_seen && (!leaf_pending || leaf_done));
    if (leaf_valid && leaf_info) assume (leaf_info_idx < K);
    if (pass_end) assume (!rank_valid || rank_ack);
    if (rank_ack) assume (rank_valid);
  end

  // Candidates of a fork as the specification builds them, taken when the leaf is offered
`ifdef FORK_STEP
  logic fork_open = 1'b0;
`else
  logic fork_open;
`endif
  logic [    PM_W-1:0] cand_metric[CANDS];
  logic [   PATHS-1:0] cand_hard;
  logic [ LSIZE_W-1:0] fork_paths;
  logic [ LSIZE_W-1:0] fork_size;
  logic [`BPB_K_W-1:0] fork_index;
  logic [       K-1:0] fork_bits  [PATHS];

  always @(posedge clk) begin
    if (!rst_n || pass_begin) begin
      fork_open <= 1'b0;
    end else if (u_dut.fork_fire) begin
      fork_open  <= 1'b1;
      fork_paths <= u_dut.count_reg;
      fork_size  <= u_dut.list_size_reg;
      fork_index <= leaf_info_idx;
      for (int p = 0; p < PATHS; p++) begin
        logic [INT_W-1:0] llr;
        logic [INT_W-1:0] magnitude;
        logic [PM_W:0] sum;
        llr = leaf_llr_flat[p*INT_W+:INT_W];
        magnitude = llr[INT_W-1] ? -llr : llr;
        sum = {1'b0, u_dut.metric_reg[p*PM_W+:PM_W]} + (PM_W + 1)'(magnitude);
        cand_metric[2*p] <= u_dut.metric_reg[p*PM_W+:PM_W];
        cand_metric[2*p+1] <= sum > `BPB_PM_MAX ? PM_W'(`BPB_PM_MAX) : sum[PM_W-1:0];
        cand_hard[p] <= llr[INT_W-1];
        fork_bits[p] <= u_dut.bits_reg[p*K+:K];
      end
    end else if (leaf_done) begin
      fork_open <= 1'b0;
    end
  end

  // Survivors after the fork
  logic [LSIZE_W-1:0] survivors;
  logic [ PATH_W-1:0] parent    [PATHS];
  logic [   PATH_W:0] chosen    [PATHS];
  logic [   PM_W-1:0] new_metric[PATHS];

  assign survivors = (2 * fork_paths > fork_size) ? fork_size : LSIZE_W'(2 * fork_paths);

  always @(*) begin
    for (int r = 0; r < PATHS; r++) begin
      parent[r] = fork_parent_flat[r*PATH_W+:PATH_W];
      chosen[r] = {parent[r], dec_bits[r] != cand_hard[parent[r]]};
      new_metric[r] = u_dut.metric_reg[r*PM_W+:PM_W];
    end
  end

  // Reachable states between leaves
  always @(*) begin
    if (started && rst_n) begin
      assert (u_dut.list_size_reg >= 1 && u_dut.list_size_reg <= PATHS);
      assert (u_dut.count_reg >= 1 && u_dut.count_reg <= u_dut.list_size_reg);
      if (!leaf_pending) assert (!u_dut.fork_valid_reg);
    end
  end

`ifdef FORK_STEP
  // The rank network is cut out and its outputs left free, except that the
  // ranks of the 2P candidates of active paths are distinct and cover 0 to
  // 2P - 1. The list_sort proof shows that the network ranks by (metric,
  // index), so a survivor of rank r is the r-th candidate in that order.
  logic [PATH_W:0] rank[CANDS];
  logic [PATH_W:0] rank_seen[CANDS];

  // Ranks as the selection saw them
  always @(posedge clk) begin
    if (u_dut.fork_valid_reg) begin
      for (int i = 0; i < CANDS; i++) rank_seen[i] <= rank[i];
    end
  end

  always @(*) begin
    for (int i = 0; i < CANDS; i++) rank[i] = u_dut.cand_rank[i*(PATH_W+1)+:PATH_W+1];
    for (int i = 0; i < CANDS; i++) begin
      if (u_dut.active[i/2]) begin
        assume (rank[i] < 2 * u_dut.count_reg);
        for (int j = 0; j < CANDS; j++) begin
          if (u_dut.active[j/2] && j != i) assume (rank[i] != rank[j]);
        end
      end
    end
    for (int r = 0; r < CANDS; r++) begin
      logic taken;
      taken = 1'b0;
      for (int i = 0; i < CANDS; i++) begin
        if (u_dut.active[i/2] && rank[i] == (PATH_W + 1)'(r)) taken = 1'b1;
      end
      if (r < 2 * u_dut.count_reg) assume (taken);
    end
  end

  // The selection's inputs as it saw them
  logic [PM_W-1:0] seen_metric[CANDS];
  logic [PATHS-1:0] seen_hard;
  logic [K-1:0] seen_bits[PATHS];
  logic [PATH_W:0] seen_chosen;

  always @(posedge clk) begin
    if (u_dut.fork_valid_reg) begin
      for (int c = 0; c < CANDS; c++) seen_metric[c] <= u_dut.cand_metric[c*PM_W+:PM_W];
      for (int p = 0; p < PATHS; p++) seen_bits[p] <= u_dut.bits_reg[p*K+:K];
      seen_hard <= u_dut.hard_reg;
    end
  end

  assign seen_chosen = {parent[check_slot], dec_bits[check_slot] != seen_hard[parent[check_slot]]};

  always @(*) begin
    // The network ranks the candidates of the specification
    if (started && u_dut.fork_valid_reg && fork_open) begin
      assert (u_dut.hard_reg == cand_hard);
`ifdef CHECK_CANDIDATES
      for (int c = 0; c < CANDS; c++) begin
        if (c / 2 < fork_paths) assert (u_dut.cand_metric[c*PM_W+:PM_W] == cand_metric[c]);
      end
`endif
    end
    if (started && fork_open && leaf_done) begin
`ifdef CHECK_RANKS
      assert (path_active == PATHS'((1 << survivors) - 1));
      for (int r = 0; r < PATHS; r++) begin
        if (r < survivors) begin
          // Survivor r is the candidate of rank r
          assert (parent[r] < fork_paths);
          assert (rank_seen[chosen[r]] == (PATH_W + 1)'(r));
        end
      end
`endif
      // with its metric and decided bits, checked at one free slot and bit
      if (check_slot < survivors) begin
`ifdef CHECK_METRIC
        assert (new_metric[check_slot] == seen_metric[seen_chosen]);
`endif
`ifdef CHECK_BITS
        assert (u_dut.bits_reg[check_slot*K+check_bit] ==
                ((check_bit == fork_index) ? dec_bits[check_slot] :
                                             seen_bits[parent[check_slot]][check_bit]));
`endif
      end
    end
  end

  // The slot and bit under check are chosen once
  logic [  PATH_W-1:0] past_check_slot;
  logic [`BPB_K_W-1:0] past_check_bit;

  always @(posedge clk) begin
    past_check_slot <= check_slot;
    past_check_bit  <= check_bit;
  end

  always @(*) begin
    assume (check_bit < K);
    if (started) assume (check_slot == past_check_slot && check_bit == past_check_bit);
  end

  // With L = 1 an information leaf keeps the smaller candidate, the hard
  // decision at an unchanged metric.
  logic            single_open = 1'b0;
  logic            single_hard;
  logic [PM_W-1:0] single_metric;

  always @(posedge clk) begin
    single_open <= u_dut.forced_fire && leaf_info && !u_dut.known_leaf &&
        u_dut.list_size_reg == LSIZE_W'(1);
    single_hard <= leaf_llr_flat[INT_W-1];
    single_metric <= u_dut.metric_reg[PM_W-1:0];
  end

  always @(*) begin
    if (started && single_open && leaf_done) begin
      assert (path_active == PATHS'(1));
      assert (dec_bits[0] == single_hard);
      assert (parent[0] == '0);
      assert (new_metric[0] == single_metric);
    end
  end
`endif

endmodule
