// SSB synchronizer
`include "bss_defs.vh"

module bss_top (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_axis_tvalid,
    output wire                       s_axis_tready,
    input  wire [  `BSS_SAMPLE_W-1:0] s_axis_tdata,
    input  wire [   `BSS_TUSER_W-1:0] s_axis_tuser,
    output wire                       m_axis_tvalid,
    input  wire                       m_axis_tready,
    output wire [`BSS_REC_BEAT_W-1:0] m_axis_tdata,
    output wire                       m_axis_tlast,
    input  wire                       psel,
    input  wire                       penable,
    input  wire                       pwrite,
    input  wire [    `BSS_ADDR_W-1:0] paddr,
    input  wire [               31:0] pwdata,
    input  wire [                3:0] pstrb,
    input  wire [                2:0] pprot,
    output wire [               31:0] prdata,
    output wire                       pready,
    output wire                       pslverr,
    output wire                       irq
);

  localparam CORR_BUS_W = `BSS_NUM_NID2 * 2 * `BSS_CORR_W;

  // Registers
  wire [           `BSS_CFG_W-1:0] cfg_active;
  wire [           `BSS_GEN_W-1:0] cfg_gen;
  wire                             flush_req;

  // Ingest
  wire                             hb_valid;
  wire [  2*`BSS_CORR_IN_W-1:0]    hb_data;
  wire [           `BSS_IDX_W-1:0] hb_index;
  wire                             hb_restart;
  wire [           `BSS_GEN_W-1:0] hb_gen;
  wire [         `BSS_TUSER_W-1:0] hb_tag;
  wire                             ring_rd_req;
  wire [      `BSS_RING_ADDR_W-1:0] ring_rd_addr;
  wire                             ring_rd_gnt;
  wire                             ring_rd_valid;
  wire [      `BSS_RING_DATA_W-1:0] ring_rd_data;
  wire [           `BSS_IDX_W-1:0] ring_count;
  wire [           `BSS_IDX_W-1:0] sample_count;
  wire                             seg_change;
  wire [           `BSS_IDX_W-1:0] seg_start;
  wire [          `BSS_TIME_W-1:0] sample_time;
  wire                             ev_sample;
  wire                             ev_rate_err;
  wire                             ev_segment;

  // Correlator
  wire                             corr_valid;
  wire [           `BSS_IDX_W-1:0] corr_index;
  wire                             corr_tested;
  wire                             corr_restart;
  wire [           `BSS_GEN_W-1:0] corr_gen;
  wire [         `BSS_TUSER_W-1:0] corr_tag;
  wire [           CORR_BUS_W-1:0] corr_c1;
  wire [           CORR_BUS_W-1:0] corr_c2;
  wire [        `BSS_ENERGY_W-1:0] corr_energy;

  // Peak picker and CORDIC
  wire                             peak_cordic_valid;
  wire [      `BSS_CORDIC_IN_W-1:0] peak_cordic_x;
  wire [      `BSS_CORDIC_IN_W-1:0] peak_cordic_y;
  wire                             peak_cordic_done;
  wire                             sss_cordic_valid;
  wire                             sss_cordic_ready;
  wire [      `BSS_CORDIC_IN_W-1:0] sss_cordic_x;
  wire [      `BSS_CORDIC_IN_W-1:0] sss_cordic_y;
  wire                             sss_cordic_done;
  wire [         `BSS_ANGLE_W-1:0] cordic_angle;
  wire                             cand_valid;
  wire                             cand_ready;
  wire [          `BSS_CAND_W-1:0] cand_data;
  wire [    `BSS_CAND_LEVEL_W-1:0] cand_level;
  wire                             ev_cand;
  wire                             ev_drop;

  // Sequencer
  wire                             job_valid;
  wire                             job_ready;
  wire [           `BSS_JOB_W-1:0] job_data;
  wire                             fft_flush;
  wire                             fft_done;
  wire [        `BSS_FFT_ST_W-1:0] fft_status;
  wire [         `BSS_OWNER_W-1:0] grid_owner0;
  wire [         `BSS_OWNER_W-1:0] grid_owner1;
  wire                             sss_start;
  wire                             sss_half;
  wire [                      1:0] sss_nid2;
  wire [        `BSS_THRESH_W-1:0] sss_t_sss;
  wire                             sss_abort;
  wire                             sss_done;
  wire [       `BSS_SSS_RES_W-1:0] sss_result;
  wire                             dmrs_start;
  wire                             dmrs_half;
  wire [           `BSS_NID_W-1:0] dmrs_nid;
  wire [        `BSS_THRESH_W-1:0] dmrs_t_dmrs;
  wire                             dmrs_abort;
  wire                             dmrs_done;
  wire [      `BSS_DMRS_RES_W-1:0] dmrs_result;
  wire                             ev_record;
  wire [        `BSS_STATUS_W-1:0] ev_status;
  wire                             ev_flush_done;
  wire                             flushing;
  wire                             busy;

  // Grid buffer
  wire                             grid_wr_en;
  wire                             grid_wr_half;
  wire [      `BSS_GRID_ADDR_W-1:0] grid_wr_addr;
  wire [      `BSS_GRID_DATA_W-1:0] grid_wr_data;
  wire                             sss_rd_en;
  wire                             sss_rd_half;
  wire [      `BSS_GRID_ADDR_W-1:0] sss_rd_addr;
  wire [      `BSS_GRID_DATA_W-1:0] sss_rd_data;
  wire                             dmrs_rd_en;
  wire                             dmrs_rd_half;
  wire [      `BSS_GRID_ADDR_W-1:0] dmrs_rd_addr;
  wire [      `BSS_GRID_DATA_W-1:0] dmrs_rd_data;

  bss_regs u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq),
      .cfg_active   (cfg_active),
      .cfg_gen      (cfg_gen),
      .flush_req    (flush_req),
      .sample_time  (sample_time),
      .ev_sample    (ev_sample),
      .ev_rate_err  (ev_rate_err),
      .ev_segment   (ev_segment),
      .ev_cand      (ev_cand),
      .ev_drop      (ev_drop),
      .ev_record    (ev_record),
      .ev_status    (ev_status),
      .ev_flush_done(ev_flush_done),
      .cand_level   (cand_level),
      .flushing     (flushing),
      .busy         (busy)
  );

  bss_ingest u_ingest (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .cfg_gen      (cfg_gen),
      .hb_valid     (hb_valid),
      .hb_data      (hb_data),
      .hb_index     (hb_index),
      .hb_restart   (hb_restart),
      .hb_gen       (hb_gen),
      .hb_tag       (hb_tag),
      .ring_rd_req  (ring_rd_req),
      .ring_rd_addr (ring_rd_addr),
      .ring_rd_gnt  (ring_rd_gnt),
      .ring_rd_valid(ring_rd_valid),
      .ring_rd_data (ring_rd_data),
      .ring_count   (ring_count),
      .sample_count (sample_count),
      .seg_change   (seg_change),
      .seg_start    (seg_start),
      .sample_time  (sample_time),
      .ev_sample    (ev_sample),
      .ev_rate_err  (ev_rate_err),
      .ev_segment   (ev_segment)
  );

  bss_pss u_pss (
      .clk         (clk),
      .rst_n       (rst_n),
      .hb_valid    (hb_valid),
      .hb_data     (hb_data),
      .hb_index    (hb_index),
      .hb_restart  (hb_restart),
      .hb_gen      (hb_gen),
      .hb_tag      (hb_tag),
      .corr_valid  (corr_valid),
      .corr_index  (corr_index),
      .corr_tested (corr_tested),
      .corr_restart(corr_restart),
      .corr_gen    (corr_gen),
      .corr_tag    (corr_tag),
      .corr_c1     (corr_c1),
      .corr_c2     (corr_c2),
      .corr_energy (corr_energy)
  );

  bss_peak u_peak (
      .clk         (clk),
      .rst_n       (rst_n),
      .corr_valid  (corr_valid),
      .corr_index  (corr_index),
      .corr_tested (corr_tested),
      .corr_restart(corr_restart),
      .corr_gen    (corr_gen),
      .corr_tag    (corr_tag),
      .corr_c1     (corr_c1),
      .corr_c2     (corr_c2),
      .corr_energy (corr_energy),
      .cfg_active  (cfg_active),
      .cfg_gen     (cfg_gen),
      .cordic_valid(peak_cordic_valid),
      .cordic_x    (peak_cordic_x),
      .cordic_y    (peak_cordic_y),
      .cordic_done (peak_cordic_done),
      .cordic_angle(cordic_angle),
      .seg_change  (seg_change),
      .seg_start   (seg_start),
      .cand_valid  (cand_valid),
      .cand_ready  (cand_ready),
      .cand_data   (cand_data),
      .cand_level  (cand_level),
      .ev_cand     (ev_cand),
      .ev_drop     (ev_drop)
  );

  bss_cordic u_cordic (
      .clk    (clk),
      .rst_n  (rst_n),
      .a_valid(peak_cordic_valid),
      .a_x    (peak_cordic_x),
      .a_y    (peak_cordic_y),
      .a_done (peak_cordic_done),
      .b_valid(sss_cordic_valid),
      .b_ready(sss_cordic_ready),
      .b_x    (sss_cordic_x),
      .b_y    (sss_cordic_y),
      .b_done (sss_cordic_done),
      .angle  (cordic_angle)
  );

  bss_seq u_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .cand_valid   (cand_valid),
      .cand_ready   (cand_ready),
      .cand_data    (cand_data),
      .cand_level   (cand_level),
      .seg_change   (seg_change),
      .seg_start    (seg_start),
      .flush_req    (flush_req),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job_data     (job_data),
      .fft_flush    (fft_flush),
      .fft_done     (fft_done),
      .fft_status   (fft_status),
      .grid_owner0  (grid_owner0),
      .grid_owner1  (grid_owner1),
      .sss_start    (sss_start),
      .sss_half     (sss_half),
      .sss_nid2     (sss_nid2),
      .sss_t_sss    (sss_t_sss),
      .sss_abort    (sss_abort),
      .sss_done     (sss_done),
      .sss_result   (sss_result),
      .dmrs_start   (dmrs_start),
      .dmrs_half    (dmrs_half),
      .dmrs_nid     (dmrs_nid),
      .dmrs_t_dmrs  (dmrs_t_dmrs),
      .dmrs_abort   (dmrs_abort),
      .dmrs_done    (dmrs_done),
      .dmrs_result  (dmrs_result),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .ev_record    (ev_record),
      .ev_status    (ev_status),
      .ev_flush_done(ev_flush_done),
      .flushing     (flushing),
      .busy         (busy)
  );

  bss_fft u_fft (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job_data     (job_data),
      .flush        (fft_flush),
      .done         (fft_done),
      .status       (fft_status),
      .ring_rd_req  (ring_rd_req),
      .ring_rd_addr (ring_rd_addr),
      .ring_rd_gnt  (ring_rd_gnt),
      .ring_rd_valid(ring_rd_valid),
      .ring_rd_data (ring_rd_data),
      .ring_count   (ring_count),
      .sample_count (sample_count),
      .seg_change   (seg_change),
      .seg_start    (seg_start),
      .grid_wr_en   (grid_wr_en),
      .grid_wr_half (grid_wr_half),
      .grid_wr_addr (grid_wr_addr),
      .grid_wr_data (grid_wr_data)
  );

  bss_grid u_grid (
      .clk         (clk),
      .rst_n       (rst_n),
      .grid_owner0 (grid_owner0),
      .grid_owner1 (grid_owner1),
      .fft_wr_en   (grid_wr_en),
      .fft_wr_half (grid_wr_half),
      .fft_wr_addr (grid_wr_addr),
      .fft_wr_data (grid_wr_data),
      .sss_rd_en   (sss_rd_en),
      .sss_rd_half (sss_rd_half),
      .sss_rd_addr (sss_rd_addr),
      .sss_rd_data (sss_rd_data),
      .dmrs_rd_en  (dmrs_rd_en),
      .dmrs_rd_half(dmrs_rd_half),
      .dmrs_rd_addr(dmrs_rd_addr),
      .dmrs_rd_data(dmrs_rd_data)
  );

  bss_sss u_sss (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (sss_start),
      .half        (sss_half),
      .nid2        (sss_nid2),
      .t_sss       (sss_t_sss),
      .abort       (sss_abort),
      .done        (sss_done),
      .result      (sss_result),
      .rd_en       (sss_rd_en),
      .rd_half     (sss_rd_half),
      .rd_addr     (sss_rd_addr),
      .rd_data     (sss_rd_data),
      .cordic_valid(sss_cordic_valid),
      .cordic_ready(sss_cordic_ready),
      .cordic_x    (sss_cordic_x),
      .cordic_y    (sss_cordic_y),
      .cordic_done (sss_cordic_done),
      .cordic_angle(cordic_angle)
  );

  bss_dmrs u_dmrs (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (dmrs_start),
      .half   (dmrs_half),
      .nid    (dmrs_nid),
      .t_dmrs (dmrs_t_dmrs),
      .abort  (dmrs_abort),
      .done   (dmrs_done),
      .result (dmrs_result),
      .rd_en  (dmrs_rd_en),
      .rd_half(dmrs_rd_half),
      .rd_addr(dmrs_rd_addr),
      .rd_data(dmrs_rd_data)
  );

endmodule
