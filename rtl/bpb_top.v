// Beysehir-PBCH top level: unit instances and wiring

`include "bpb_defs.vh"

module bpb_top (
    input  wire                                        clk,
    input  wire                                        rst_n,
    // LLR stream
    input  wire                                        s_axis_tvalid,
    output wire                                        s_axis_tready,
    input  wire [`BPB_LLRS_PER_BEAT*`BPB_LLR_IN_W-1:0] s_axis_tdata,
    input  wire [                    `BPB_TUSER_W-1:0] s_axis_tuser,
    input  wire                                        s_axis_tlast,
    // Records
    output wire                                        m_axis_tvalid,
    input  wire                                        m_axis_tready,
    output wire [                      `BPB_REC_W-1:0] m_axis_tdata,
    output wire                                        m_axis_tlast,
    // APB4
    input  wire                                        psel,
    input  wire                                        penable,
    input  wire                                        pwrite,
    input  wire [                     `BPB_ADDR_W-1:0] paddr,
    input  wire [                                31:0] pwdata,
    input  wire [                                 3:0] pstrb,
    input  wire [                                 2:0] pprot,
    output wire [                                31:0] prdata,
    output wire                                        pready,
    output wire                                        pslverr,
    output wire                                        irq
);

  localparam BEAT_W = `BPB_LLRS_PER_BEAT * `BPB_LLR_IN_W;
  localparam STORE_STATE_W = `BPB_NUM_CTX * `BPB_NUM_SLOTS * (1 + `BPB_TAG_W + `BPB_GEN_W);
  localparam COMB_N = `BPB_NUM_SLOTS - 1;

  // Slots and job events
  wire                                    slot_free;
  wire [                 `BPB_SLOT_W-1:0] alloc_slot;
  wire                                    job_start;
  wire [                  `BPB_CTX_W-1:0] job_start_ctx;
  wire [                  `BPB_TAG_W-1:0] job_start_tag;
  wire [                 `BPB_SLOT_W-1:0] job_start_slot;
  wire                                    job_end;
  wire [                 `BPB_SLOT_W-1:0] job_end_slot;
  wire                                    job_end_malformed;
  wire [    `BPB_NUM_SLOTS*`BPB_JD_W-1:0] slot_desc_flat;
  wire                                    slot_release;
  wire [                 `BPB_SLOT_W-1:0] slot_release_idx;

  // bpb_regs keeps these for its BUSY register, and no other unit needs them.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              `BPB_NUM_SLOTS-1:0] slot_owned;
  wire [                `BPB_NUM_CTX-1:0] ctx_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // Commands and record events
  wire                                    abort_cmd;
  wire [                  `BPB_CTX_W-1:0] abort_ctx;
  wire [                `BPB_NUM_CTX-1:0] store_clear;
  wire                                    rec_fire;
  wire [               `BPB_STATUS_W-1:0] rec_status;
  wire                                    rec_abort_done;

  // Replay
  wire                                    replay_start;
  wire [                 `BPB_SLOT_W-1:0] replay_slot;
  wire [                   `BPB_NU_W-1:0] replay_nu;
  wire [                 `BPB_CELL_W-1:0] replay_cell;
  wire                                    replay_busy;
  wire                                    rp_valid;
  wire [                 `BPB_WORD_W-1:0] rp_word;
  wire [                      BEAT_W-1:0] rp_data_a;
  wire [                      BEAT_W-1:0] rp_data_b;
  wire                                    rp_last;

  // Loads and the period store
  wire                                    load_start;
  wire                                    load_half;
  wire [                  `BPB_CTX_W-1:0] load_ctx;
  wire [                  `BPB_TAG_W-1:0] load_tag;
  wire [                  `BPB_GEN_W-1:0] load_gen;
  wire                                    load_store_wr;
  wire                                    load_done;
  wire [                      COMB_N-1:0] comb_use;
  wire [               COMB_N*`BPB_N-1:0] comb_mask_flat;
  wire [               STORE_STATE_W-1:0] store_state_flat;
  wire [                `BPB_NUM_CTX-1:0] clear_req;
  wire                                    inval_req;
  wire [                  `BPB_CTX_W-1:0] inval_ctx;
  wire [              `BPB_NUM_SLOTS-1:0] inval_slots;

  // Channel buffer
  wire                                    cb_wr_en;
  wire                                    cb_wr_half;
  wire [                 `BPB_WORD_W-1:0] cb_wr_addr;
  wire [`BPB_LLRS_PER_BEAT*`BPB_CH_W-1:0] cb_wr_data;

  // Pass planning and descriptors
  wire                                    job_req;
  wire [                   `BPB_JD_W-1:0] job_desc;
  wire                                    job_ack;
  wire [             `BPB_PASS_CNT_W-1:0] job_num_hyp;
  wire                                    pass_req;
  wire [                  `BPB_HYP_W-1:0] pass_index;
  wire                                    pass_half;
  wire                                    pass_ready;
  wire [                   `BPB_NU_W-1:0] pass_nu;
  wire                                    pass_store_wr;
  wire                                    pd_wr_en;
  wire                                    pd_wr_half;
  wire [                   `BPB_PD_W-1:0] pd_wr_data;
  wire [                   `BPB_PD_W-1:0] pd_half0;
  wire [                   `BPB_PD_W-1:0] pd_half1;

  // Decoder
  wire                                    dec_start;
  wire                                    dec_half;
  wire                                    dec_abort;
  wire                                    dec_busy;
  wire                                    pass_begin;
  wire                                    pass_begin_half;
  wire                                    leaf_valid;
  wire                                    leaf_info;
  wire [                    `BPB_K_W-1:0] leaf_info_idx;
  wire [    `BPB_LIST_MAX*`BPB_INT_W-1:0] leaf_llr_flat;
  wire                                    leaf_done;
  wire [               `BPB_LIST_MAX-1:0] dec_bits;
  wire [   `BPB_LIST_MAX*`BPB_PATH_W-1:0] fork_parent_flat;
  wire [               `BPB_LIST_MAX-1:0] path_active;
  wire                                    r0_valid;
  wire [     `BPB_LIST_MAX*`BPB_PM_W-1:0] r0_sum_flat;
  wire                                    pass_end;

  // Ranking and results
  wire                                    rank_valid;
  wire                                    rank_half;
  wire [                `BPB_LSIZE_W-1:0] rank_count;
  wire [        `BPB_LIST_MAX*`BPB_K-1:0] rank_bits_flat;
  wire [     `BPB_LIST_MAX*`BPB_PM_W-1:0] rank_metric_flat;
  wire                                    rank_ack;
  wire                                    res_valid;
  wire                                    res_half;
  wire                                    res_accept;
  wire [                   `BPB_PM_W-1:0] res_metric;
  wire [                  `BPB_RES_W-1:0] res_fields;

  bpb_regs u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .irq             (irq),
      .slot_free       (slot_free),
      .alloc_slot      (alloc_slot),
      .job_start       (job_start),
      .job_start_ctx   (job_start_ctx),
      .job_start_tag   (job_start_tag),
      .slot_desc_flat  (slot_desc_flat),
      .slot_owned      (slot_owned),
      .slot_release    (slot_release),
      .slot_release_idx(slot_release_idx),
      .abort_cmd       (abort_cmd),
      .abort_ctx       (abort_ctx),
      .store_clear     (store_clear),
      .rec_fire        (rec_fire),
      .rec_status      (rec_status),
      .rec_abort_done  (rec_abort_done),
      .ctx_busy        (ctx_busy)
  );

  bpb_ingest u_ingest (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tuser     (s_axis_tuser),
      .s_axis_tlast     (s_axis_tlast),
      .slot_free        (slot_free),
      .alloc_slot       (alloc_slot),
      .job_start        (job_start),
      .job_start_ctx    (job_start_ctx),
      .job_start_tag    (job_start_tag),
      .job_start_slot   (job_start_slot),
      .job_end          (job_end),
      .job_end_slot     (job_end_slot),
      .job_end_malformed(job_end_malformed),
      .abort_cmd        (abort_cmd),
      .abort_ctx        (abort_ctx),
      .replay_start     (replay_start),
      .replay_slot      (replay_slot),
      .replay_nu        (replay_nu),
      .replay_cell      (replay_cell),
      .replay_busy      (replay_busy),
      .rp_valid         (rp_valid),
      .rp_word          (rp_word),
      .rp_data_a        (rp_data_a),
      .rp_data_b        (rp_data_b),
      .rp_last          (rp_last)
  );

  bpb_rrc u_rrc (
      .clk             (clk),
      .rst_n           (rst_n),
      .load_start      (load_start),
      .load_half       (load_half),
      .load_ctx        (load_ctx),
      .load_tag        (load_tag),
      .load_gen        (load_gen),
      .load_store_wr   (load_store_wr),
      .comb_use        (comb_use),
      .comb_mask_flat  (comb_mask_flat),
      .rp_valid        (rp_valid),
      .rp_word         (rp_word),
      .rp_data_a       (rp_data_a),
      .rp_data_b       (rp_data_b),
      .rp_last         (rp_last),
      .cb_wr_en        (cb_wr_en),
      .cb_wr_half      (cb_wr_half),
      .cb_wr_addr      (cb_wr_addr),
      .cb_wr_data      (cb_wr_data),
      .load_done       (load_done),
      .store_state_flat(store_state_flat),
      .clear_req       (clear_req),
      .inval_req       (inval_req),
      .inval_ctx       (inval_ctx),
      .inval_slots     (inval_slots)
  );

  bpb_mask u_mask (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_req         (job_req),
      .job_desc        (job_desc),
      .job_ack         (job_ack),
      .job_num_hyp     (job_num_hyp),
      .pass_req        (pass_req),
      .pass_index      (pass_index),
      .pass_half       (pass_half),
      .pass_ready      (pass_ready),
      .pass_nu         (pass_nu),
      .pass_store_wr   (pass_store_wr),
      .comb_use        (comb_use),
      .comb_mask_flat  (comb_mask_flat),
      .pd_wr_en        (pd_wr_en),
      .pd_wr_half      (pd_wr_half),
      .pd_wr_data      (pd_wr_data),
      .store_state_flat(store_state_flat)
  );

  bpb_scd u_scd (
      .clk             (clk),
      .rst_n           (rst_n),
      .cb_wr_en        (cb_wr_en),
      .cb_wr_half      (cb_wr_half),
      .cb_wr_addr      (cb_wr_addr),
      .cb_wr_data      (cb_wr_data),
      .pd_wr_en        (pd_wr_en),
      .pd_wr_half      (pd_wr_half),
      .pd_wr_data      (pd_wr_data),
      .pd_half0        (pd_half0),
      .pd_half1        (pd_half1),
      .dec_start       (dec_start),
      .dec_half        (dec_half),
      .dec_abort       (dec_abort),
      .dec_busy        (dec_busy),
      .pass_begin      (pass_begin),
      .pass_begin_half (pass_begin_half),
      .leaf_valid      (leaf_valid),
      .leaf_info       (leaf_info),
      .leaf_info_idx   (leaf_info_idx),
      .leaf_llr_flat   (leaf_llr_flat),
      .leaf_done       (leaf_done),
      .dec_bits        (dec_bits),
      .fork_parent_flat(fork_parent_flat),
      .path_active     (path_active),
      .r0_valid        (r0_valid),
      .r0_sum_flat     (r0_sum_flat),
      .pass_end        (pass_end)
  );

  bpb_list u_list (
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

  bpb_post u_post (
      .clk             (clk),
      .rst_n           (rst_n),
      .rank_valid      (rank_valid),
      .rank_half       (rank_half),
      .rank_count      (rank_count),
      .rank_bits_flat  (rank_bits_flat),
      .rank_metric_flat(rank_metric_flat),
      .rank_ack        (rank_ack),
      .pd_half0        (pd_half0),
      .pd_half1        (pd_half1),
      .res_valid       (res_valid),
      .res_half        (res_half),
      .res_accept      (res_accept),
      .res_metric      (res_metric),
      .res_fields      (res_fields)
  );

  // bpb_seq merges the registers' store clears into clear_req.
  bpb_seq u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_start        (job_start),
      .job_start_ctx    (job_start_ctx),
      .job_start_tag    (job_start_tag),
      .job_start_slot   (job_start_slot),
      .job_end          (job_end),
      .job_end_slot     (job_end_slot),
      .job_end_malformed(job_end_malformed),
      .slot_desc_flat   (slot_desc_flat),
      .slot_release     (slot_release),
      .slot_release_idx (slot_release_idx),
      .abort_cmd        (abort_cmd),
      .abort_ctx        (abort_ctx),
      .store_clear      (store_clear),
      .clear_req        (clear_req),
      .inval_req        (inval_req),
      .inval_ctx        (inval_ctx),
      .inval_slots      (inval_slots),
      .job_req          (job_req),
      .job_desc         (job_desc),
      .job_ack          (job_ack),
      .job_num_hyp      (job_num_hyp),
      .pass_req         (pass_req),
      .pass_index       (pass_index),
      .pass_half        (pass_half),
      .pass_ready       (pass_ready),
      .pass_nu          (pass_nu),
      .pass_store_wr    (pass_store_wr),
      .load_start       (load_start),
      .load_half        (load_half),
      .load_ctx         (load_ctx),
      .load_tag         (load_tag),
      .load_gen         (load_gen),
      .load_store_wr    (load_store_wr),
      .load_done        (load_done),
      .replay_start     (replay_start),
      .replay_slot      (replay_slot),
      .replay_nu        (replay_nu),
      .replay_cell      (replay_cell),
      .replay_busy      (replay_busy),
      .dec_start        (dec_start),
      .dec_half         (dec_half),
      .dec_abort        (dec_abort),
      .dec_busy         (dec_busy),
      .pass_end         (pass_end),
      .res_valid        (res_valid),
      .res_half         (res_half),
      .res_accept       (res_accept),
      .res_metric       (res_metric),
      .res_fields       (res_fields),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tlast     (m_axis_tlast),
      .rec_fire         (rec_fire),
      .rec_status       (rec_status),
      .rec_abort_done   (rec_abort_done)
  );

endmodule
