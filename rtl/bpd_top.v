// PDCCH blind-search decoder
`include "bpd_defs.vh"

module bpd_top (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        s_axis_tvalid,
    output wire                        s_axis_tready,
    input  wire [`BPD_BEAT_DATA_W-1:0] s_axis_tdata,
    input  wire [    `BPD_TUSER_W-1:0] s_axis_tuser,
    input  wire                        s_axis_tlast,
    output wire                        m_axis_tvalid,
    input  wire                        m_axis_tready,
    output wire [   `BPD_BEAT_W64-1:0] m_axis_tdata,
    output wire                        m_axis_tlast,
    input  wire                        psel,
    input  wire                        penable,
    input  wire                        pwrite,
    input  wire [     `BPD_ADDR_W-1:0] paddr,
    input  wire [                31:0] pwdata,
    input  wire [                 3:0] pstrb,
    input  wire [                 2:0] pprot,
    output wire [                31:0] prdata,
    output wire                        pready,
    output wire                        pslverr,
    output wire                        irq
);

  localparam CORES = `BPD_NUM_CORES;
  localparam OCCS = `BPD_NUM_OCC;
  localparam BUFS = `BPD_NUM_CCE_BUFS;

  // Registers and occasion slots
  wire [            `BPD_NUM_CTX-1:0] act_enable;
  wire [`BPD_NUM_CTX*`BPD_NCCE_W-1:0] act_ncce_flat;
  wire                                occ_slot_avail;
  wire [              `BPD_OCC_W-1:0] occ_free_slot;
  wire                                occ_accept;
  wire [              `BPD_CTX_W-1:0] occ_accept_ctx;
  wire [          `BPD_SLOTNUM_W-1:0] occ_accept_slotnum;
  wire [              `BPD_TAG_W-1:0] occ_accept_tag;
  wire [          OCCS*`BPD_OS_W-1:0] os_flat;
  wire [                    OCCS-1:0] os_owned;
  wire [                    OCCS-1:0] occ_release;
  wire                                abort_valid;
  wire [              `BPD_CTX_W-1:0] abort_ctx;
  wire                                ev_occ_rec;
  wire [           `BPD_STATUS_W-1:0] ev_occ_status;
  wire [                        43:0] ev_occ_counts;
  wire                                ev_det_rec;
  wire                                ev_abort_done;

  // Ingest
  wire                                occ_start;
  wire [              `BPD_OCC_W-1:0] occ_start_slot;
  wire                                occ_start_buf;
  wire                                occ_end;
  wire [              `BPD_OCC_W-1:0] occ_end_slot;
  wire [              `BPD_MAL_W-1:0] occ_end_reason;
  wire                                occ_end_aborted;
  wire [                    BUFS-1:0] buf_release;
  wire                                rd_en;
  wire                                rd_buf;
  wire [             `BPD_BEAT_W-1:0] rd_addr;
  wire [        `BPD_BEAT_DATA_W-1:0] rd_data;

  // Search
  wire                                exp_done;
  wire                                exp_done_buf;
  wire [          `BPD_JOB_CNT_W-1:0] exp_jobs;
  wire [         `BPD_PAIR_CNT_W-1:0] exp_skipped;
  wire [         `BPD_PAIR_CNT_W-1:0] exp_merged;
  wire [    BUFS*`BPD_PAIR_CNT_W-1:0] search_skipped_flat;
  wire [    BUFS*`BPD_PAIR_CNT_W-1:0] search_merged_flat;
  wire [                    BUFS-1:0] exp_cancel;
  wire                                job_rd_buf;
  wire [              `BPD_JOB_W-1:0] job_rd_idx;
  wire [               `BPD_JD_W-1:0] job_rd_jd;

  // Sequencer and front end
  wire                                fe_start;
  wire                                fe_core;
  wire [               `BPD_JD_W-1:0] fe_jd;
  // The sequencer waits on fz_done, so the busy flag is only for checkers.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                                fz_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                                fz_done;
  wire                                rr_done;
  wire [                   CORES-1:0] ld_done;
  wire [                   CORES-1:0] core_ld_ready;
  wire [                   CORES-1:0] core_idle;
  wire                                cancel_valid;
  wire [                    OCCS-1:0] cancel_occ;
  wire [                   CORES-1:0] core_drop;
  wire [        CORES*`BPD_OCC_W-1:0] core_drop_slot_flat;
  wire                                post_occ_push;
  wire [              `BPD_OCC_W-1:0] post_occ_slot;
  wire                                post_info_valid;
  wire [              `BPD_OCC_W-1:0] post_info_slot;
  wire [          `BPD_JOB_CNT_W-1:0] post_info_jobs;
  wire [         `BPD_PAIR_CNT_W-1:0] post_info_skipped;
  wire [         `BPD_PAIR_CNT_W-1:0] post_info_merged;
  wire [              `BPD_MAL_W-1:0] post_info_reason;
  wire [    OCCS*`BPD_PAIR_CNT_W-1:0] live_skipped_flat;
  wire [    OCCS*`BPD_PAIR_CNT_W-1:0] live_merged_flat;
  wire                                job_done;
  wire [              `BPD_OCC_W-1:0] job_done_slot;
  wire                                rec_sent;
  wire [              `BPD_OCC_W-1:0] rec_sent_slot;
  wire                                fd_wr_en;
  wire [               `BPD_FD_W-1:0] fd_wr_data;
  wire                                cb_wr_en;
  wire [          `BPD_CB_ADDR_W-1:0] cb_wr_addr;
  wire [          `BPD_CB_DATA_W-1:0] cb_wr_data;

  // Cores
  wire [                   CORES-1:0] res_valid;
  wire [                   CORES-1:0] res_ready;
  wire [         CORES*`BPD_JD_W-1:0] res_jd_flat;
  wire [        CORES*`BPD_RES_W-1:0] res_data_flat;

  bpd_regs u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq),
      .act_enable        (act_enable),
      .act_ncce_flat     (act_ncce_flat),
      .occ_slot_avail    (occ_slot_avail),
      .occ_free_slot     (occ_free_slot),
      .occ_accept        (occ_accept),
      .occ_accept_ctx    (occ_accept_ctx),
      .occ_accept_slotnum(occ_accept_slotnum),
      .occ_accept_tag    (occ_accept_tag),
      .os_flat           (os_flat),
      .os_owned          (os_owned),
      .occ_release       (occ_release),
      .abort_valid       (abort_valid),
      .abort_ctx         (abort_ctx),
      .ev_occ_rec        (ev_occ_rec),
      .ev_occ_status     (ev_occ_status),
      .ev_occ_counts     (ev_occ_counts),
      .ev_det_rec        (ev_det_rec),
      .ev_abort_done     (ev_abort_done),
      .core_busy         (~core_idle)
  );

  bpd_ingest u_ingest (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_tvalid     (s_axis_tvalid),
      .s_axis_tready     (s_axis_tready),
      .s_axis_tdata      (s_axis_tdata),
      .s_axis_tuser      (s_axis_tuser),
      .s_axis_tlast      (s_axis_tlast),
      .act_enable        (act_enable),
      .act_ncce_flat     (act_ncce_flat),
      .occ_slot_avail    (occ_slot_avail),
      .occ_free_slot     (occ_free_slot),
      .occ_accept        (occ_accept),
      .occ_accept_ctx    (occ_accept_ctx),
      .occ_accept_slotnum(occ_accept_slotnum),
      .occ_accept_tag    (occ_accept_tag),
      .abort_valid       (abort_valid),
      .abort_ctx         (abort_ctx),
      .occ_start         (occ_start),
      .occ_start_slot    (occ_start_slot),
      .occ_start_buf     (occ_start_buf),
      .occ_end           (occ_end),
      .occ_end_slot      (occ_end_slot),
      .occ_end_reason    (occ_end_reason),
      .occ_end_aborted   (occ_end_aborted),
      .buf_release       (buf_release),
      .rd_en             (rd_en),
      .rd_buf            (rd_buf),
      .rd_addr           (rd_addr),
      .rd_data           (rd_data)
  );

  bpd_search u_search (
      .clk              (clk),
      .rst_n            (rst_n),
      .occ_start        (occ_start),
      .occ_start_slot   (occ_start_slot),
      .occ_start_buf    (occ_start_buf),
      .os_flat          (os_flat),
      .exp_done         (exp_done),
      .exp_done_buf     (exp_done_buf),
      .exp_jobs         (exp_jobs),
      .exp_skipped      (exp_skipped),
      .exp_merged       (exp_merged),
      .live_skipped_flat(search_skipped_flat),
      .live_merged_flat (search_merged_flat),
      .exp_cancel       (exp_cancel),
      .job_rd_buf       (job_rd_buf),
      .job_rd_idx       (job_rd_idx),
      .job_rd_jd        (job_rd_jd)
  );

  bpd_seq u_seq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .os_flat              (os_flat),
      .os_owned             (os_owned),
      .abort_valid          (abort_valid),
      .abort_ctx            (abort_ctx),
      .occ_start            (occ_start),
      .occ_start_slot       (occ_start_slot),
      .occ_start_buf        (occ_start_buf),
      .occ_end              (occ_end),
      .occ_end_slot         (occ_end_slot),
      .occ_end_reason       (occ_end_reason),
      .occ_end_aborted      (occ_end_aborted),
      .buf_release          (buf_release),
      .exp_done             (exp_done),
      .exp_done_buf         (exp_done_buf),
      .exp_jobs             (exp_jobs),
      .exp_skipped          (exp_skipped),
      .exp_merged           (exp_merged),
      .exp_live_skipped_flat(search_skipped_flat),
      .exp_live_merged_flat (search_merged_flat),
      .exp_cancel           (exp_cancel),
      .job_rd_buf           (job_rd_buf),
      .job_rd_idx           (job_rd_idx),
      .job_rd_jd            (job_rd_jd),
      .fe_start             (fe_start),
      .fe_core              (fe_core),
      .fe_jd                (fe_jd),
      .fz_done              (fz_done),
      .rr_done              (rr_done),
      .ld_done              (ld_done),
      .core_ld_ready        (core_ld_ready),
      .core_idle            (core_idle),
      .cancel_valid         (cancel_valid),
      .cancel_occ           (cancel_occ),
      .core_drop            (core_drop),
      .core_drop_slot_flat  (core_drop_slot_flat),
      .post_occ_push        (post_occ_push),
      .post_occ_slot        (post_occ_slot),
      .post_info_valid      (post_info_valid),
      .post_info_slot       (post_info_slot),
      .post_info_jobs       (post_info_jobs),
      .post_info_skipped    (post_info_skipped),
      .post_info_merged     (post_info_merged),
      .post_info_reason     (post_info_reason),
      .live_skipped_flat    (live_skipped_flat),
      .live_merged_flat     (live_merged_flat),
      .job_done             (job_done),
      .job_done_slot        (job_done_slot),
      .rec_sent             (rec_sent),
      .rec_sent_slot        (rec_sent_slot),
      .occ_release          (occ_release)
  );

  bpd_frozen u_frozen (
      .clk       (clk),
      .rst_n     (rst_n),
      .fe_start  (fe_start),
      .fe_jd     (fe_jd),
      .fz_busy   (fz_busy),
      .fd_wr_en  (fd_wr_en),
      .fd_wr_data(fd_wr_data),
      .fz_done   (fz_done)
  );

  bpd_rrc u_rrc (
      .clk       (clk),
      .rst_n     (rst_n),
      .fe_start  (fe_start),
      .fe_jd     (fe_jd),
      .rd_en     (rd_en),
      .rd_buf    (rd_buf),
      .rd_addr   (rd_addr),
      .rd_data   (rd_data),
      .cb_wr_en  (cb_wr_en),
      .cb_wr_addr(cb_wr_addr),
      .cb_wr_data(cb_wr_data),
      .rr_done   (rr_done)
  );

  // Cores
  // The front end loads one core at a time, so both write ports fan out to
  // the two cores and fe_core picks the one that takes them.
  genvar core;
  generate
    for (core = 0; core < CORES; core = core + 1) begin : g_core
      wire selected = (fe_core == core[0]);

      bpd_core u_core (
          .clk         (clk),
          .rst_n       (rst_n),
          .cb_wr_en    (cb_wr_en & selected),
          .cb_wr_addr  (cb_wr_addr),
          .cb_wr_data  (cb_wr_data),
          .fd_wr_en    (fd_wr_en & selected),
          .fd_wr_data  (fd_wr_data),
          .ld_done     (ld_done[core]),
          .ld_jd       (fe_jd),
          .ld_ready    (core_ld_ready[core]),
          .idle        (core_idle[core]),
          .cancel_valid(cancel_valid),
          .cancel_occ  (cancel_occ),
          .drop_valid  (core_drop[core]),
          .drop_slot   (core_drop_slot_flat[core*`BPD_OCC_W+:`BPD_OCC_W]),
          .res_valid   (res_valid[core]),
          .res_ready   (res_ready[core]),
          .res_jd      (res_jd_flat[core*`BPD_JD_W+:`BPD_JD_W]),
          .res_data    (res_data_flat[core*`BPD_RES_W+:`BPD_RES_W])
      );
    end
  endgenerate

  bpd_post u_post (
      .clk              (clk),
      .rst_n            (rst_n),
      .os_flat          (os_flat),
      .abort_valid      (abort_valid),
      .abort_ctx        (abort_ctx),
      .res_valid        (res_valid),
      .res_ready        (res_ready),
      .res_jd_flat      (res_jd_flat),
      .res_data_flat    (res_data_flat),
      .post_occ_push    (post_occ_push),
      .post_occ_slot    (post_occ_slot),
      .post_info_valid  (post_info_valid),
      .post_info_slot   (post_info_slot),
      .post_info_jobs   (post_info_jobs),
      .post_info_skipped(post_info_skipped),
      .post_info_merged (post_info_merged),
      .post_info_reason (post_info_reason),
      .live_skipped_flat(live_skipped_flat),
      .live_merged_flat (live_merged_flat),
      .job_done         (job_done),
      .job_done_slot    (job_done_slot),
      .rec_sent         (rec_sent),
      .rec_sent_slot    (rec_sent_slot),
      .ev_occ_rec       (ev_occ_rec),
      .ev_occ_status    (ev_occ_status),
      .ev_occ_counts    (ev_occ_counts),
      .ev_det_rec       (ev_det_rec),
      .ev_abort_done    (ev_abort_done),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tlast     (m_axis_tlast)
  );

endmodule
