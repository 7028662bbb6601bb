// Successive-cancellation datapath of the PDCCH decoder core for up to eight list paths
//
// bpd_scd walks the code tree of one channel-buffer half depth first, for N =
// 128, 256 or 512 as its frozen descriptor says, sixteen f or g lanes per path
// per cycle, and hands every leaf and rate-0 node to bpd_list. Paths read each
// tree level through a per-path pointer and always write their own copy, so a
// fork copies pointers and partial sums, never LLRs.
`include "bpd_defs.vh"

module bpd_scd (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 cb_wr_en,
    input  wire                                 cb_wr_half,
    input  wire [           `BPD_CB_ADDR_W-1:0] cb_wr_addr,
    input  wire [           `BPD_CB_DATA_W-1:0] cb_wr_data,
    input  wire                                 fd_wr_en,
    input  wire                                 fd_wr_half,
    input  wire [                `BPD_FD_W-1:0] fd_wr_data,
    output wire [                `BPD_FD_W-1:0] fd_half0,
    output wire [                `BPD_FD_W-1:0] fd_half1,
    input  wire                                 dec_start,
    input  wire                                 dec_half,
    input  wire                                 dec_abort,
    output wire                                 dec_busy,
    output wire                                 pass_begin,
    output wire                                 leaf_valid,
    output wire                                 leaf_info,
    output wire [ `BPD_LIST_MAX*`BPD_INT_W-1:0] leaf_llr_flat,
    input  wire                                 leaf_done,
    input  wire [            `BPD_LIST_MAX-1:0] dec_bits,
    input  wire [`BPD_LIST_MAX*`BPD_PATH_W-1:0] fork_parent_flat,
    input  wire [            `BPD_LIST_MAX-1:0] path_active,
    output wire                                 r0_valid,
    output wire [  `BPD_LIST_MAX*`BPD_PM_W-1:0] r0_sum_flat,
    output wire                                 pass_end,
    output wire                                 pass_abort
);

  localparam PATHS = `BPD_LIST_MAX;
  localparam LANES = `BPD_PE_PER_PATH;
  localparam CHUNK = LANES * `BPD_INT_W;

  wire [            PATHS-1:0] active;
  wire                         fd_half;
  wire [     `BPD_NCODE_W-1:0] walk_ncode;
  wire [       `BPD_N_MAX-1:0] walk_info;
  wire [       `BPD_N_MAX-3:0] walk_r0;
  wire                         rd_half;
  wire [     `BPD_NCODE_W-1:0] rd_ncode;
  wire                         iss_valid;
  wire                         iss_root;
  wire [                  3:0] iss_level;
  wire [                  3:0] iss_chunk;
  wire [PATHS*`BPD_PATH_W-1:0] iss_ptr_flat;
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
  wire [PATHS*`BPD_PATH_W-1:0] upd_src_flat;
  wire [                  3:0] upd_start;
  wire [                  3:0] upd_target;
  wire [            CHUNK-1:0] ch_rd_a;
  wire [            CHUNK-1:0] ch_rd_b;
  wire [      PATHS*CHUNK-1:0] mem_rd_a_flat;
  wire [      PATHS*CHUNK-1:0] mem_rd_b_flat;
  wire [      PATHS*LANES-1:0] beta_rd_flat;

  // The walk reads the code length and flags of its own half. POS and K
  // belong to bpd_list.
  assign walk_ncode = fd_half ? fd_half1[`BPD_FD_NCODE] : fd_half0[`BPD_FD_NCODE];
  assign walk_info = fd_half ? fd_half1[`BPD_FD_INFO] : fd_half0[`BPD_FD_INFO];
  assign walk_r0 = fd_half ? fd_half1[`BPD_FD_R0] : fd_half0[`BPD_FD_R0];

  bpd_scd_ctrl u_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .dec_start       (dec_start),
      .dec_half        (dec_half),
      .dec_abort       (dec_abort),
      .dec_busy        (dec_busy),
      .fd_half         (fd_half),
      .fd_ncode        (walk_ncode),
      .fd_info         (walk_info),
      .fd_r0           (walk_r0),
      .pass_begin      (pass_begin),
      .leaf_valid      (leaf_valid),
      .leaf_info       (leaf_info),
      .leaf_done       (leaf_done),
      .fork_parent_flat(fork_parent_flat),
      .path_active     (path_active),
      .r0_valid        (r0_valid),
      .pass_end        (pass_end),
      .pass_abort      (pass_abort),
      .active          (active),
      .rd_half         (rd_half),
      .rd_ncode        (rd_ncode),
      .iss_valid       (iss_valid),
      .iss_root        (iss_root),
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

  bpd_scd_chbuf u_chbuf (
      .clk       (clk),
      .cb_wr_en  (cb_wr_en),
      .cb_wr_half(cb_wr_half),
      .cb_wr_addr(cb_wr_addr),
      .cb_wr_data(cb_wr_data),
      .fd_wr_en  (fd_wr_en),
      .fd_wr_half(fd_wr_half),
      .fd_wr_data(fd_wr_data),
      .fd_half0  (fd_half0),
      .fd_half1  (fd_half1),
      .rd_half   (rd_half),
      .rd_ncode  (rd_ncode),
      .rd_chunk  (iss_chunk),
      .rd_a      (ch_rd_a),
      .rd_b      (ch_rd_b)
  );

  bpd_scd_psum u_psum (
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
      wire [`BPD_INT_W-1:0] leaf_llr;
      wire [ `BPD_PM_W-1:0] r0_sum;

      bpd_scd_llr_mem u_llr_mem (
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

      bpd_scd_pe u_pe (
          .clk          (clk),
          .iss_valid    (iss_valid),
          .iss_root     (iss_root),
          .iss_ptr      (iss_ptr_flat[p*`BPD_PATH_W+:`BPD_PATH_W]),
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
      assign leaf_llr_flat[p*`BPD_INT_W+:`BPD_INT_W] = active[p] ? leaf_llr : {`BPD_INT_W{1'b0}};
      assign r0_sum_flat[p*`BPD_PM_W+:`BPD_PM_W] = active[p] ? r0_sum : {`BPD_PM_W{1'b0}};
    end
  endgenerate

endmodule
