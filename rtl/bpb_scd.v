// Successive-cancellation datapath for up to eight list paths
//
// bpb_scd walks the code tree of one channel-buffer half depth first, sixteen
// f or g lanes per path per cycle, and hands every leaf and rate-0 node to
// bpb_list. Paths read each tree level through a per-path pointer and always
// write their own copy, so a fork copies pointers and partial sums, never LLRs.
`include "bpb_defs.vh"

module bpb_scd (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    cb_wr_en,
    input  wire                                    cb_wr_half,
    input  wire [                 `BPB_WORD_W-1:0] cb_wr_addr,
    input  wire [`BPB_LLRS_PER_BEAT*`BPB_CH_W-1:0] cb_wr_data,
    input  wire                                    pd_wr_en,
    input  wire                                    pd_wr_half,
    input  wire [                   `BPB_PD_W-1:0] pd_wr_data,
    output wire [                   `BPB_PD_W-1:0] pd_half0,
    output wire [                   `BPB_PD_W-1:0] pd_half1,
    input  wire                                    dec_start,
    input  wire                                    dec_half,
    input  wire                                    dec_abort,
    output wire                                    dec_busy,
    output wire                                    pass_begin,
    output wire                                    pass_begin_half,
    output wire                                    leaf_valid,
    output wire                                    leaf_info,
    output wire [                    `BPB_K_W-1:0] leaf_info_idx,
    output wire [    `BPB_LIST_MAX*`BPB_INT_W-1:0] leaf_llr_flat,
    input  wire                                    leaf_done,
    input  wire [               `BPB_LIST_MAX-1:0] dec_bits,
    input  wire [   `BPB_LIST_MAX*`BPB_PATH_W-1:0] fork_parent_flat,
    input  wire [               `BPB_LIST_MAX-1:0] path_active,
    output wire                                    r0_valid,
    output wire [     `BPB_LIST_MAX*`BPB_PM_W-1:0] r0_sum_flat,
    output wire                                    pass_end
);

  localparam PATHS = `BPB_LIST_MAX;
  localparam LANES = `BPB_PE_PER_PATH;
  localparam CHUNK = LANES * `BPB_INT_W;

  wire [            PATHS-1:0] active;
  wire                         rd_half;
  wire                         iss_valid;
  wire [                  3:0] iss_level;
  wire [                  3:0] iss_chunk;
  wire [PATHS*`BPB_PATH_W-1:0] iss_ptr_flat;
  wire                         x_valid;
  wire [                  3:0] x_level;
  wire [                  3:0] x_chunk;
  wire                         x_is_g;
  wire                         x_fwd_a;
  wire                         x_fwd_b;
  wire                         s_valid;
  wire                         s_rate0;
  wire                         s_first;
  wire [            LANES-1:0] s_lane_mask;
  wire                         upd_en;
  wire [PATHS*`BPB_PATH_W-1:0] upd_src_flat;
  wire [                  3:0] upd_start;
  wire [                  3:0] upd_target;
  wire [            CHUNK-1:0] ch_rd_a;
  wire [            CHUNK-1:0] ch_rd_b;
  wire [      PATHS*CHUNK-1:0] mem_rd_a_flat;
  wire [      PATHS*CHUNK-1:0] mem_rd_b_flat;
  wire [      PATHS*LANES-1:0] beta_rd_flat;

  bpb_scd_ctrl u_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .dec_start       (dec_start),
      .dec_half        (dec_half),
      .dec_abort       (dec_abort),
      .dec_busy        (dec_busy),
      .pass_begin      (pass_begin),
      .pass_begin_half (pass_begin_half),
      .leaf_valid      (leaf_valid),
      .leaf_info       (leaf_info),
      .leaf_info_idx   (leaf_info_idx),
      .leaf_done       (leaf_done),
      .fork_parent_flat(fork_parent_flat),
      .path_active     (path_active),
      .r0_valid        (r0_valid),
      .pass_end        (pass_end),
      .active          (active),
      .rd_half         (rd_half),
      .iss_valid       (iss_valid),
      .iss_level       (iss_level),
      .iss_chunk       (iss_chunk),
      .iss_ptr_flat    (iss_ptr_flat),
      .x_valid         (x_valid),
      .x_level         (x_level),
      .x_chunk         (x_chunk),
      .x_is_g          (x_is_g),
      .x_fwd_a         (x_fwd_a),
      .x_fwd_b         (x_fwd_b),
      .s_valid         (s_valid),
      .s_rate0         (s_rate0),
      .s_first         (s_first),
      .s_lane_mask     (s_lane_mask),
      .upd_en          (upd_en),
      .upd_src_flat    (upd_src_flat),
      .upd_start       (upd_start),
      .upd_target      (upd_target)
  );

  bpb_scd_chbuf u_chbuf (
      .clk       (clk),
      .rst_n     (rst_n),
      .cb_wr_en  (cb_wr_en),
      .cb_wr_half(cb_wr_half),
      .cb_wr_addr(cb_wr_addr),
      .cb_wr_data(cb_wr_data),
      .pd_wr_en  (pd_wr_en),
      .pd_wr_half(pd_wr_half),
      .pd_wr_data(pd_wr_data),
      .pd_half0  (pd_half0),
      .pd_half1  (pd_half1),
      .rd_half   (rd_half),
      .rd_chunk  (iss_chunk),
      .rd_a      (ch_rd_a),
      .rd_b      (ch_rd_b)
  );

  bpb_scd_psum u_psum (
      .clk         (clk),
      .rd_level    (iss_level),
      .rd_chunk    (iss_chunk),
      .beta_rd_flat(beta_rd_flat),
      .upd_en      (upd_en),
      .upd_src_flat(upd_src_flat),
      .upd_bits    (dec_bits),
      .upd_start   (upd_start),
      .upd_target  (upd_target)
  );

  // One LLR memory and one set of min-sum elements per physical path
  genvar p;
  generate
    for (p = 0; p < PATHS; p = p + 1) begin : g_path
      wire [     CHUNK-1:0] result;
      wire [`BPB_INT_W-1:0] leaf_llr;
      wire [ `BPB_PM_W-1:0] r0_sum;

      bpb_scd_llr_mem u_llr_mem (
          .clk     (clk),
          .wr_en   (x_valid),
          .wr_level(x_level - 4'd1),
          .wr_chunk(x_chunk),
          .wr_data (result),
          .rd_level(iss_level),
          .rd_chunk(iss_chunk[2:0]),
          .rd_a    (mem_rd_a_flat[p*CHUNK+:CHUNK]),
          .rd_b    (mem_rd_b_flat[p*CHUNK+:CHUNK]),
          .leaf_llr(leaf_llr)
      );

      bpb_scd_pe u_pe (
          .clk          (clk),
          .iss_valid    (iss_valid),
          .iss_level    (iss_level),
          .iss_ptr      (iss_ptr_flat[p*`BPB_PATH_W+:`BPB_PATH_W]),
          .mem_rd_a_flat(mem_rd_a_flat),
          .mem_rd_b_flat(mem_rd_b_flat),
          .ch_rd_a      (ch_rd_a),
          .ch_rd_b      (ch_rd_b),
          .beta_rd      (beta_rd_flat[p*LANES+:LANES]),
          .x_valid      (x_valid),
          .x_level      (x_level),
          .x_is_g       (x_is_g),
          .x_fwd_a      (x_fwd_a),
          .x_fwd_b      (x_fwd_b),
          .x_result     (result),
          .s_valid      (s_valid),
          .s_rate0      (s_rate0),
          .s_first      (s_first),
          .s_lane_mask  (s_lane_mask),
          .r0_sum       (r0_sum)
      );

      // Paths that are not active show zero
      assign leaf_llr_flat[p*`BPB_INT_W+:`BPB_INT_W] = active[p] ? leaf_llr : {`BPB_INT_W{1'b0}};
      assign r0_sum_flat[p*`BPB_PM_W+:`BPB_PM_W] = active[p] ? r0_sum : {`BPB_PM_W{1'b0}};
    end
  endgenerate

endmodule
