// A job reads its four symbols from the sample ring in FFT input order and
// turns each sample back by the coarse offset. The samples run through eight
// delay-feedback stages at one a cycle, and zeros follow the last symbol so
// that its bins drain without a later job. The 240 SSB bins of each symbol go
// to the job's grid half, and done follows once no ring read or bin write of
// the job is outstanding, also after a flush, a truncation or an overrun.

`include "bss_defs.vh"

module bss_fft (
    input  wire                        clk,
    input  wire                        rst_n,
    // jobs
    input  wire                        job_valid,
    output wire                        job_ready,
    input  wire [      `BSS_JOB_W-1:0] job_data,
    input  wire                        flush,
    output wire                        done,
    output wire [   `BSS_FFT_ST_W-1:0] status,
    // ring read port
    output wire                        ring_rd_req,
    output wire [`BSS_RING_ADDR_W-1:0] ring_rd_addr,
    input  wire                        ring_rd_gnt,
    input  wire                        ring_rd_valid,
    input  wire [`BSS_RING_DATA_W-1:0] ring_rd_data,
    input  wire [      `BSS_IDX_W-1:0] ring_count,
    input  wire [      `BSS_IDX_W-1:0] sample_count,
    input  wire                        seg_change,
    input  wire [      `BSS_IDX_W-1:0] seg_start,
    // bin writes
    output wire                        grid_wr_en,
    output wire                        grid_wr_half,
    output wire [`BSS_GRID_ADDR_W-1:0] grid_wr_addr,
    output wire [`BSS_GRID_DATA_W-1:0] grid_wr_data
);

  localparam IDX_W = `BSS_IDX_W;
  localparam IQ_W = `BSS_IQ_W;
  localparam DATA_W = `BSS_FFT_DATA_W;
  localparam OFFSET_W = 11;
  localparam STAGES = 8;
  localparam COUNT_W = 11;
  localparam [IDX_W-1:0] LAST_OFFSET = `BSS_JOB_SPAN - 1;

  // Every symbol of a job feeds 256 samples, and 255 zeros push the last
  // one out. Bin outputs start after 255 fill outputs.
  localparam [COUNT_W-1:0] SAMPLES = `BSS_NUM_SYM * `BSS_FFT_N;
  localparam [COUNT_W-1:0] FILL = `BSS_FFT_N - 1;
  localparam [COUNT_W-1:0] STEPS = SAMPLES + FILL;
  localparam [COUNT_W-1:0] LAST_STEP = STEPS - 1'b1;
  localparam [7:0] CENTER = `BSS_SSB_CENTER;
  localparam [7:0] GAP_FIRST = `BSS_SSB_SC - `BSS_SSB_CENTER;
  localparam integer GAP_END = `BSS_FFT_N - `BSS_SSB_CENTER;
  localparam [7:0] GAP_LAST = GAP_END[7:0] - 8'd1;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_END = 2'd2;

  localparam signed [DATA_W-1:0] MAX_IQ = (1 << (IQ_W - 1)) - 1;
  localparam signed [DATA_W-1:0] MIN_IQ = -(1 << (IQ_W - 1));

  reg  [                 1:0] state_reg;
  reg  [           IDX_W-1:0] wstart_reg;
  reg  [     `BSS_FREQ_W-1:0] coarse_reg;
  reg                         half_reg;
  reg  [   `BSS_FFT_ST_W-1:0] status_reg;
  reg                         done_reg;
  reg  [         COUNT_W-1:0] feed_count_reg;
  reg  [         COUNT_W-1:0] out_count_reg;
  reg                         wr_en_reg;
  reg  [`BSS_GRID_ADDR_W-1:0] wr_addr_reg;
  reg  [`BSS_GRID_DATA_W-1:0] wr_data_reg;

  wire [           IDX_W-1:0] job_wstart = job_data[`BSS_JOB_WSTART];
  wire [  `BSS_ADVANCE_W-1:0] job_advance = job_data[`BSS_JOB_ADVANCE];
  wire                        accept = job_valid & (state_reg == ST_IDLE);
  wire                        running = (state_reg == ST_RUN);

  // Endings
  // The window check of a segment change is registered and the job ends in
  // the next cycle. The reader sends no request in either cycle.
  wire [           IDX_W-1:0] job_distance = seg_start - job_wstart;
  wire [           IDX_W-1:0] run_distance = seg_start - wstart_reg;
  wire                        job_cut = (job_distance <= LAST_OFFSET);
  wire                        run_cut = (run_distance <= LAST_OFFSET);
  wire                        read_overrun;
  wire                        read_idle;
  wire                        last_out;
  reg                         cut_reg;
  wire                        stop_now = running & (flush | cut_reg | read_overrun);

  always @(posedge clk) begin
    if (!rst_n) begin
      cut_reg <= 1'b0;
    end else begin
      cut_reg <= seg_change & (accept ? job_cut : running & run_cut);
    end
  end

  reg [              1:0] state_next;
  reg [`BSS_FFT_ST_W-1:0] status_next;

  always @(*) begin
    state_next  = state_reg;
    status_next = status_reg;
    case (state_reg)
      ST_IDLE: begin
        if (accept) begin
          state_next  = ST_RUN;
          status_next = `BSS_FFT_OK;
          if (flush) begin
            state_next  = ST_END;
            status_next = `BSS_FFT_FLUSHED;
          end
        end
      end
      ST_RUN: begin
        if (cut_reg) begin
          state_next  = ST_END;
          status_next = `BSS_FFT_TRUNCATED;
        end else if (flush) begin
          state_next  = ST_END;
          status_next = `BSS_FFT_FLUSHED;
        end else if (read_overrun) begin
          state_next  = ST_END;
          status_next = `BSS_FFT_OVERRUN;
        end else if (last_out) begin
          state_next = ST_END;
        end
      end
      default: begin
        if (read_idle) begin
          state_next = ST_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg  <= ST_IDLE;
      status_reg <= `BSS_FFT_OK;
      done_reg   <= 1'b0;
    end else begin
      state_reg  <= state_next;
      status_reg <= status_next;
      done_reg   <= (state_reg == ST_END) && (state_next == ST_IDLE);
    end
    if (accept) begin
      wstart_reg <= job_wstart;
      coarse_reg <= job_data[`BSS_JOB_COARSE];
      half_reg   <= job_data[`BSS_JOB_HALF];
    end
  end

  // Ring reads
  wire                     sample_valid;
  wire [`BSS_SAMPLE_W-1:0] sample_data;
  wire [     OFFSET_W-1:0] sample_offset;

  bss_fft_read #(
      .OFFSET_W(OFFSET_W)
  ) u_read (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (accept),
      .active       (running & ~flush),
      .job_wstart   (job_wstart),
      .job_advance  (job_advance),
      .overrun      (read_overrun),
      .idle         (read_idle),
      .ring_rd_req  (ring_rd_req),
      .ring_rd_addr (ring_rd_addr),
      .ring_rd_gnt  (ring_rd_gnt),
      .ring_rd_valid(ring_rd_valid),
      .ring_rd_data (ring_rd_data),
      .ring_count   (ring_count),
      .sample_count (sample_count),
      .seg_change   (seg_change),
      .smp_valid    (sample_valid),
      .smp_data     (sample_data),
      .smp_offset   (sample_offset)
  );

  // Frequency correction
  wire                     nco_valid;
  wire [`BSS_SAMPLE_W-1:0] nco_data;

  bss_fft_nco #(
      .OFFSET_W(OFFSET_W)
  ) u_nco (
      .clk      (clk),
      .rst_n    (rst_n),
      .kill     (~running),
      .coarse   (coarse_reg),
      .in_valid (sample_valid),
      .in_data  (sample_data),
      .in_offset(sample_offset),
      .out_valid(nco_valid),
      .out_data (nco_data)
  );

  // Feed with the drain zeros
  wire drain_valid = running & (feed_count_reg >= SAMPLES) & (feed_count_reg < STEPS);
  wire feed_valid = nco_valid | drain_valid;
  wire [`BSS_SAMPLE_W-1:0] feed_data = nco_valid ? nco_data : {`BSS_SAMPLE_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || accept) begin
      feed_count_reg <= {COUNT_W{1'b0}};
    end else if (feed_valid) begin
      feed_count_reg <= feed_count_reg + 1'b1;
    end
  end

  // FFT stages
  wire [    STAGES:0] stage_valid;
  wire [2*DATA_W-1:0] stage_data  [1:STAGES];

  assign stage_valid[0] = feed_valid;

  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam IN_W = (stage == 0) ? IQ_W : DATA_W;
      wire [2*IN_W-1:0] stage_in;
      if (stage == 0) begin : g_first
        assign stage_in = feed_data;
      end else begin : g_later
        assign stage_in = stage_data[stage];
      end
      bss_fft_stage #(
          .STAGE(stage),
          .IN_W (IN_W)
      ) u_stage (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (accept),
          .kill     (~running),
          .in_valid (stage_valid[stage]),
          .in_data  (stage_in),
          .out_valid(stage_valid[stage+1]),
          .out_data (stage_data[stage+1])
      );
    end
  endgenerate

  // Bin selection
  wire                       out_valid = stage_valid[STAGES];
  wire        [2*DATA_W-1:0] out_data = stage_data[STAGES];
  // Bin outputs of a job number 0 to 1023 after the fill, so the top bit
  // of the step count is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [ COUNT_W-1:0] bin_step = out_count_reg - FILL;
  /* verilator lint_on UNUSEDSIGNAL */
  // The first stage sends the second half block of a symbol ahead of the
  // first, so the position of an output has its top bit flipped.
  wire        [         7:0] position = bin_step[7:0] ^ 8'h80;
  wire        [         7:0] bin;
  wire        [         7:0] subcarrier = bin + CENTER;
  wire                       in_gap = (bin >= GAP_FIRST) & (bin <= GAP_LAST);
  wire                       keep = (out_count_reg >= FILL) & ~in_gap;
  wire signed [  DATA_W-1:0] out_re = out_data[DATA_W-1:0];
  wire signed [  DATA_W-1:0] out_im = out_data[2*DATA_W-1:DATA_W];

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin : g_bitrev
      assign bin[bit_index] = position[7-bit_index];
    end
  endgenerate

  assign last_out = out_valid & (out_count_reg == LAST_STEP);

  function [IQ_W-1:0] sat16;
    input signed [DATA_W-1:0] value;
    begin
      if (value > MAX_IQ) begin
        sat16 = MAX_IQ[IQ_W-1:0];
      end else if (value < MIN_IQ) begin
        sat16 = MIN_IQ[IQ_W-1:0];
      end else begin
        sat16 = value[IQ_W-1:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n || accept) begin
      out_count_reg <= {COUNT_W{1'b0}};
    end else if (out_valid) begin
      out_count_reg <= out_count_reg + 1'b1;
    end
    if (!rst_n) begin
      wr_en_reg <= 1'b0;
    end else begin
      wr_en_reg <= out_valid & keep & running & ~stop_now;
    end
    wr_addr_reg <= {bin_step[9:8], subcarrier};
    wr_data_reg <= {sat16(out_im), sat16(out_re)};
  end

  assign job_ready    = (state_reg == ST_IDLE);
  assign done         = done_reg;
  assign status       = status_reg;
  assign grid_wr_en   = wr_en_reg;
  assign grid_wr_half = half_reg;
  assign grid_wr_addr = wr_addr_reg;
  assign grid_wr_data = wr_data_reg;

endmodule
