// CA-SCL decoder core of the PDCCH decoder: one bpd_scd and one bpd_list
//
// The front end loads a job into the spare half of the channel buffer and
// frozen descriptor, and the core decodes its halves in load order, starting a
// loaded half as soon as the decode before it has handed over its result. A
// running job that is cancelled stops at the next decode step and ends with
// the CANCELLED bit. A cancelled loaded job, and a stopped one that finds the
// result register held, leave without a result through drop_valid, which
// bpd_seq counts, so a cancelled job never waits for a decode or the consumer.
`include "bpd_defs.vh"

module bpd_core (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      cb_wr_en,
    input  wire [`BPD_CB_ADDR_W-1:0] cb_wr_addr,
    input  wire [`BPD_CB_DATA_W-1:0] cb_wr_data,
    input  wire                      fd_wr_en,
    input  wire [     `BPD_FD_W-1:0] fd_wr_data,
    input  wire                      ld_done,
    input  wire [     `BPD_JD_W-1:0] ld_jd,
    output wire                      ld_ready,
    output wire                      idle,
    input  wire                      cancel_valid,
    input  wire [  `BPD_NUM_OCC-1:0] cancel_occ,
    output wire                      drop_valid,
    output wire [    `BPD_OCC_W-1:0] drop_slot,
    output wire                      res_valid,
    input  wire                      res_ready,
    output wire [     `BPD_JD_W-1:0] res_jd,
    output wire [    `BPD_RES_W-1:0] res_data
);

  localparam PATHS = `BPD_LIST_MAX;

  localparam [1:0] HALF_FREE = 2'd0;
  localparam [1:0] HALF_LOADED = 2'd1;
  localparam [1:0] HALF_RUN = 2'd2;

  // Halves
  reg  [                    1:0] state_reg        [0:1];
  reg  [                    1:0] state_next       [0:1];
  reg  [          `BPD_JD_W-1:0] jd_reg           [0:1];
  reg  [                    1:0] cancel_reg;
  reg                            spare_reg;
  reg                            newest_reg;

  // Running job
  reg                            run_active_reg;
  reg                            run_half_reg;
  reg                            run_cancel_reg;
  reg                            run_aborted_reg;

  // Result
  reg                            res_valid_reg;
  reg  [          `BPD_JD_W-1:0] res_jd_reg;
  reg  [         `BPD_RES_W-1:0] res_data_reg;

  wire [                    1:0] cancel_hit;
  wire [                    1:0] drop_hit;
  wire                           oldest_half;
  wire                           oldest_loaded;
  wire                           start;
  wire                           res_free;
  wire                           run_end;
  wire                           run_finish;
  wire                           run_drop;
  wire                           drop_half;
  wire                           drop;
  wire                           dec_busy;
  wire                           dec_abort;

  // Only K and POS are read here. bpd_scd reads the code length and flags.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          `BPD_FD_W-1:0] fd_half0;
  wire [          `BPD_FD_W-1:0] fd_half1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           `BPD_K_W-1:0] fd_run_k;
  wire [`BPD_K_MAX*`BPD_K_W-1:0] fd_run_pos;
  wire [          `BPD_JD_W-1:0] jd_run;
  wire                           pass_begin;
  wire                           leaf_valid;
  wire                           leaf_info;
  wire [   PATHS*`BPD_INT_W-1:0] leaf_llr_flat;
  wire                           leaf_done;
  wire [              PATHS-1:0] dec_bits;
  wire [  PATHS*`BPD_PATH_W-1:0] fork_parent_flat;
  wire [              PATHS-1:0] path_active;
  wire                           r0_valid;
  wire [    PATHS*`BPD_PM_W-1:0] r0_sum_flat;
  wire                           pass_end;
  wire                           pass_abort;
  wire                           sel_busy;
  wire                           sel_valid;
  wire                           sel_detected;
  wire [    `BPD_RNTI_IDX_W-1:0] sel_rnti_idx;
  wire [          `BPD_PM_W-1:0] sel_metric;
  wire [         `BPD_A_MAX-1:0] sel_payload;

  // Cancel of a loaded or running half
  genvar h;
  generate
    for (h = 0; h < 2; h = h + 1) begin : g_cancel
      assign cancel_hit[h] = cancel_valid && (state_reg[h] != HALF_FREE) &&
          cancel_occ[jd_reg[h][`BPD_JD_OCC]];
      assign drop_hit[h] = (state_reg[h] == HALF_LOADED) && cancel_reg[h];
    end
  endgenerate

  // Oldest loaded half
  assign oldest_half = (state_reg[0] == HALF_LOADED && state_reg[1] == HALF_LOADED) ? ~newest_reg :
      (state_reg[1] == HALF_LOADED);
  assign oldest_loaded = (state_reg[oldest_half] == HALF_LOADED);

  // A run ends with its selected path, or with nothing after an abort, into
  // the result register. Results stay in load order, because a cancelled job
  // that cannot take its turn there leaves without one: a loaded half at once,
  // the newer one first, and a cancelled run while the consumer holds the
  // register. Only one drop goes out per cycle, a loaded half first.
  assign res_free = !res_valid_reg || res_ready;
  assign run_end = run_active_reg && (sel_valid || run_aborted_reg);
  assign run_finish = run_end && res_free;
  assign drop_half = (drop_hit == 2'b11) ? newest_reg : drop_hit[1];
  assign drop = |drop_hit;
  assign run_drop = run_end && !res_free && run_cancel_reg && !drop;
  assign start = !run_active_reg && !dec_busy && !sel_busy && oldest_loaded &&
      !cancel_reg[oldest_half] && !cancel_hit[oldest_half];
  assign dec_abort = run_active_reg && (run_cancel_reg || cancel_hit[run_half_reg]);

  always @(*) begin
    state_next[0] = state_reg[0];
    state_next[1] = state_reg[1];
    if (ld_done) begin
      state_next[spare_reg] = HALF_LOADED;
    end
    if (start) begin
      state_next[oldest_half] = HALF_RUN;
    end
    if (run_finish || run_drop) begin
      state_next[run_half_reg] = HALF_FREE;
    end
    if (drop) begin
      state_next[drop_half] = HALF_FREE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg[0] <= HALF_FREE;
      state_reg[1] <= HALF_FREE;
      cancel_reg   <= 2'b00;
      spare_reg    <= 1'b0;
      newest_reg   <= 1'b0;
    end else begin
      state_reg[0] <= state_next[0];
      state_reg[1] <= state_next[1];
      cancel_reg   <= cancel_reg | cancel_hit;
      if (ld_done) begin
        cancel_reg[spare_reg] <= cancel_valid && cancel_occ[ld_jd[`BPD_JD_OCC]];
        newest_reg <= spare_reg;
      end
      // The spare half moves only when it is taken and the other one is free.
      if (state_next[spare_reg] != HALF_FREE && state_next[~spare_reg] == HALF_FREE) begin
        spare_reg <= ~spare_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (ld_done) begin
      jd_reg[spare_reg] <= ld_jd;
    end
  end

  // Running job
  always @(posedge clk) begin
    if (!rst_n) begin
      run_active_reg  <= 1'b0;
      run_half_reg    <= 1'b0;
      run_cancel_reg  <= 1'b0;
      run_aborted_reg <= 1'b0;
    end else if (start) begin
      run_active_reg  <= 1'b1;
      run_half_reg    <= oldest_half;
      run_cancel_reg  <= 1'b0;
      run_aborted_reg <= 1'b0;
    end else if (run_finish || run_drop) begin
      run_active_reg  <= 1'b0;
      run_cancel_reg  <= 1'b0;
      run_aborted_reg <= 1'b0;
    end else begin
      run_cancel_reg  <= run_cancel_reg || dec_abort;
      run_aborted_reg <= run_aborted_reg || pass_abort;
    end
  end

  // Result register
  always @(posedge clk) begin
    if (!rst_n) begin
      res_valid_reg <= 1'b0;
    end else if (run_finish) begin
      res_valid_reg <= 1'b1;
    end else if (res_ready) begin
      res_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      res_data_reg <= {`BPD_RES_W{1'b0}};
      res_jd_reg   <= {`BPD_JD_W{1'b0}};
    end else if (run_finish) begin
      res_jd_reg   <= jd_run;
      res_data_reg <= {`BPD_RES_W{1'b0}};
      if (run_aborted_reg || dec_abort) begin
        res_data_reg[`BPD_RES_CANCELLED] <= 1'b1;
      end else begin
        res_data_reg[`BPD_RES_DETECTED] <= sel_detected;
        res_data_reg[`BPD_RES_RNTI_IDX] <= sel_rnti_idx;
        res_data_reg[`BPD_RES_METRIC]   <= sel_metric;
        res_data_reg[`BPD_RES_PAYLOAD]  <= sel_payload;
      end
    end
  end

  // Job of the running half
  assign fd_run_k = run_half_reg ? fd_half1[`BPD_FD_K] : fd_half0[`BPD_FD_K];
  assign fd_run_pos = run_half_reg ? fd_half1[`BPD_FD_POS] : fd_half0[`BPD_FD_POS];
  assign jd_run = jd_reg[run_half_reg];

  // Drop to bpd_seq
  assign drop_valid = drop || run_drop;
  assign drop_slot = drop ? jd_reg[drop_half][`BPD_JD_OCC] : jd_run[`BPD_JD_OCC];

  bpd_scd u_scd (
      .clk             (clk),
      .rst_n           (rst_n),
      .cb_wr_en        (cb_wr_en),
      .cb_wr_half      (spare_reg),
      .cb_wr_addr      (cb_wr_addr),
      .cb_wr_data      (cb_wr_data),
      .fd_wr_en        (fd_wr_en),
      .fd_wr_half      (spare_reg),
      .fd_wr_data      (fd_wr_data),
      .fd_half0        (fd_half0),
      .fd_half1        (fd_half1),
      .dec_start       (start),
      .dec_half        (oldest_half),
      .dec_abort       (dec_abort),
      .dec_busy        (dec_busy),
      .pass_begin      (pass_begin),
      .leaf_valid      (leaf_valid),
      .leaf_info       (leaf_info),
      .leaf_llr_flat   (leaf_llr_flat),
      .leaf_done       (leaf_done),
      .dec_bits        (dec_bits),
      .fork_parent_flat(fork_parent_flat),
      .path_active     (path_active),
      .r0_valid        (r0_valid),
      .r0_sum_flat     (r0_sum_flat),
      .pass_end        (pass_end),
      .pass_abort      (pass_abort)
  );

  bpd_list u_list (
      .clk             (clk),
      .rst_n           (rst_n),
      .pass_begin      (pass_begin),
      .job_k           (fd_run_k),
      .job_a           (jd_run[`BPD_JD_A]),
      .job_lsize       (jd_run[`BPD_JD_LSIZE]),
      .job_pos_flat    (fd_run_pos),
      .job_rnti_mask   (jd_run[`BPD_JD_RNTI_MASK]),
      .job_rntis_flat  (jd_run[`BPD_JD_RNTIS]),
      .leaf_valid      (leaf_valid),
      .leaf_info       (leaf_info),
      .leaf_llr_flat   (leaf_llr_flat),
      .r0_valid        (r0_valid),
      .r0_sum_flat     (r0_sum_flat),
      .pass_end        (pass_end),
      .leaf_done       (leaf_done),
      .dec_bits        (dec_bits),
      .fork_parent_flat(fork_parent_flat),
      .path_active     (path_active),
      .sel_busy        (sel_busy),
      .sel_valid       (sel_valid),
      .sel_detected    (sel_detected),
      .sel_rnti_idx    (sel_rnti_idx),
      .sel_metric      (sel_metric),
      .sel_payload     (sel_payload),
      .sel_ack         (run_finish || run_drop)
  );

  assign ld_ready  = (state_reg[spare_reg] == HALF_FREE);
  assign idle      = (state_reg[0] == HALF_FREE) && (state_reg[1] == HALF_FREE);
  assign res_valid = res_valid_reg;
  assign res_jd    = res_jd_reg;
  assign res_data  = res_data_reg;

endmodule
