// Sample input of the SSB synchronizer: input FIFO, sample time, segments,
// the half-band filter and the sample ring.
// Samples are stamped with their segment flag and generation as they enter a
// 4-entry FIFO, which drains at most every other cycle. Each drained sample
// steps the filter delay line, whose pipeline ends in hb_*, and is paired with
// its neighbour into one ring word, and an even sample left without a partner
// for 8 cycles is written alone so that the tail of a stream reaches the ring.
// Ring writes take the macro port ahead of the reads of bss_fft.

`include "bss_defs.vh"

module bss_ingest (
    input  wire                        clk,
    input  wire                        rst_n,
    // Sample stream
    input  wire                        s_axis_tvalid,
    output wire                        s_axis_tready,
    input  wire [   `BSS_SAMPLE_W-1:0] s_axis_tdata,
    input  wire [    `BSS_TUSER_W-1:0] s_axis_tuser,
    // Active generation
    input  wire [      `BSS_GEN_W-1:0] cfg_gen,
    // Filtered samples to bss_pss
    output wire                        hb_valid,
    output wire [2*`BSS_CORR_IN_W-1:0] hb_data,
    output wire [      `BSS_IDX_W-1:0] hb_index,
    output wire                        hb_restart,
    output wire [      `BSS_GEN_W-1:0] hb_gen,
    output wire [    `BSS_TUSER_W-1:0] hb_tag,
    // Ring read port of bss_fft
    input  wire                        ring_rd_req,
    input  wire [`BSS_RING_ADDR_W-1:0] ring_rd_addr,
    output wire                        ring_rd_gnt,
    output wire                        ring_rd_valid,
    output wire [`BSS_RING_DATA_W-1:0] ring_rd_data,
    output wire [      `BSS_IDX_W-1:0] ring_count,
    // Sample time and segments
    output wire [      `BSS_IDX_W-1:0] sample_count,
    output wire                        seg_change,
    output wire [      `BSS_IDX_W-1:0] seg_start,
    output wire [     `BSS_TIME_W-1:0] sample_time,
    // Counter events
    output wire                        ev_sample,
    output wire                        ev_rate_err,
    output wire                        ev_segment
);

  `include "bss_tables.vh"

  localparam SAMPLE_W = `BSS_SAMPLE_W;
  localparam IQ_W = `BSS_IQ_W;
  localparam TUSER_W = `BSS_TUSER_W;
  localparam GEN_W = `BSS_GEN_W;
  localparam IDX_W = `BSS_IDX_W;
  localparam TIME_W = `BSS_TIME_W;
  localparam ADDR_W = `BSS_RING_ADDR_W;
  localparam DATA_W = `BSS_RING_DATA_W;
  localparam WORDS_W = IDX_W - 1;
  localparam LOW_W = 4;
  localparam HIGH_W = TIME_W - LOW_W;
  localparam [LOW_W-1:0] LOW_LAST = {LOW_W{1'b1}};
  localparam Y_W = `BSS_CORR_IN_W;

  // FIFO entry: segment start, generation, tag, sample
  localparam DEPTH = `BSS_IN_FIFO_DEPTH;
  localparam PTR_W = 2;
  localparam COUNT_W = 3;
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH;
  localparam META_W = 1 + GEN_W + TUSER_W;
  localparam ENTRY_W = META_W + SAMPLE_W;

  // Half-band filter, taps symmetric about the centre. The sum stays below
  // 1204 * 2^15 in magnitude and fits 27 bits.
  localparam TAPS = `BSS_HB_LEN;
  localparam CENTRE = `BSS_HB_DELAY;
  localparam ACC_W = 27;
  localparam SHIFT = `BSS_HB_SHIFT;
  localparam OUT_W = ACC_W - SHIFT;
  localparam signed [ACC_W-1:0] TAP_OUTER = `BSS_HB_TAP0;
  localparam signed [ACC_W-1:0] TAP_MIDDLE = `BSS_HB_TAP2;
  localparam signed [ACC_W-1:0] TAP_INNER = `BSS_HB_TAP4;
  localparam signed [ACC_W-1:0] TAP_CENTRE = `BSS_HB_TAP5;
  localparam signed [ACC_W-1:0] ROUND = 1 << (SHIFT - 1);
  // The outer tap (2) and the centre tap (512) leave their products' low bits
  // at zero, so those bits are not registered. Both widths follow the taps.
  localparam OUTER_ZERO_W = 1;
  localparam CENTRE_ZERO_W = 9;
  localparam OUTER_PROD_W = ACC_W - OUTER_ZERO_W;
  localparam CENTRE_PROD_W = ACC_W - CENTRE_ZERO_W;
  localparam signed [OUTER_PROD_W-1:0] TAP_OUTER_HIGH = TAP_OUTER[ACC_W-1:OUTER_ZERO_W];
  localparam signed [CENTRE_PROD_W-1:0] TAP_CENTRE_HIGH = TAP_CENTRE[ACC_W-1:CENTRE_ZERO_W];
  localparam signed [Y_W-1:0] Y_MAX = {1'b0, {(Y_W - 1) {1'b1}}};
  localparam signed [Y_W-1:0] Y_MIN = {1'b1, {(Y_W - 1) {1'b0}}};

  // A window can start up to 12 samples before the first sample of its
  // segment (lag 264 with advance 17). After reset those samples sit in the
  // last six ring words, which we clear so that such a job reads zeros rather
  // than whatever the macro powered up with.
  localparam PRE_SAMPLES = `BSS_ADVANCE_MAX + `BSS_LAG_TO_START - `BSS_LAG_SETTLE;
  localparam CLEAR_W = 3;
  localparam integer PRE_WORDS = (PRE_SAMPLES + 1) / 2;
  localparam [CLEAR_W-1:0] CLEAR_WORDS = PRE_WORDS[CLEAR_W-1:0];

  // Cycles an even sample waits for its partner before it is written alone
  localparam WAIT_W = 4;
  localparam [WAIT_W-1:0] LONE_WAIT = 8;

  // Input FIFO
  reg  [ ENTRY_W-1:0] fifo_reg                                        [0:DEPTH-1];
  reg  [   PTR_W-1:0] wr_ptr_reg;
  reg  [   PTR_W-1:0] rd_ptr_reg;
  reg  [ COUNT_W-1:0] count_reg;
  reg                 popped_reg;

  // Segments and sample time
  reg                 started_reg;
  reg  [ TUSER_W-1:0] last_tuser_reg;
  reg  [   LOW_W-1:0] time_low_reg;
  reg  [  HIGH_W-1:0] time_high_reg;
  reg  [  HIGH_W-1:0] time_high_next_reg;
  reg                 seg_change_reg;
  reg  [   IDX_W-1:0] seg_start_reg;

  // Ring writes
  reg                 held_reg;
  reg  [SAMPLE_W-1:0] even_reg;
  reg  [SAMPLE_W-1:0] odd_reg;
  reg                 write_reg;
  reg  [  WAIT_W-1:0] wait_reg;
  reg                 lone_reg;
  reg  [ WORDS_W-1:0] ring_words_reg;
  reg  [ CLEAR_W-1:0] clear_left_reg;
  reg  [         1:0] rd_pipe_reg;

  // Filter pipeline
  reg                 line_valid_reg;
  reg                 sum_valid_reg;
  reg                 prod_valid_reg;
  reg  [  META_W-1:0] line_meta_reg;
  reg  [  META_W-1:0] sum_meta_reg;
  reg  [  META_W-1:0] prod_meta_reg;
  reg                 hb_valid_reg;
  reg  [   IDX_W-1:0] hb_count_reg;
  reg  [   IDX_W-1:0] hb_index_reg;
  reg  [  META_W-1:0] hb_meta_reg;
  wire [   2*Y_W-1:0] filtered;

  // Acceptance
  wire                full = (count_reg == COUNT_FULL);
  wire                accept = s_axis_tvalid & s_axis_tready;
  wire                tuser_change = (s_axis_tuser != last_tuser_reg);
  wire                restart = ~started_reg | tuser_change;

  assign s_axis_tready = rst_n & ~full;

  // Drain, at most every other cycle for the correlator
  wire                pop = (count_reg != {COUNT_W{1'b0}}) & ~popped_reg;
  wire [ ENTRY_W-1:0] head = fifo_reg[rd_ptr_reg];
  wire [SAMPLE_W-1:0] head_sample = head[SAMPLE_W-1:0];
  wire [  META_W-1:0] head_meta = head[ENTRY_W-1:SAMPLE_W];
  wire                head_restart = head_meta[META_W-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
      popped_reg <= 1'b0;
    end else begin
      if (accept) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      count_reg  <= count_reg + {{(COUNT_W - 1) {1'b0}}, accept} - {{(COUNT_W - 1) {1'b0}}, pop};
      popped_reg <= pop;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      fifo_reg[wr_ptr_reg] <= {restart, cfg_gen, s_axis_tuser, s_axis_tdata};
    end
  end

  // Sample time
  // The handshake only steps a 4-bit low part, and the high part loads a
  // successor computed a cycle ahead, to keep a 48-bit carry chain away from
  // s_axis_tvalid. The low part wraps at most every 16 cycles, long after the
  // successor has caught up.
  wire [TIME_W-1:0] sample_time_now = {time_high_reg, time_low_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      time_low_reg       <= {LOW_W{1'b0}};
      time_high_reg      <= {HIGH_W{1'b0}};
      time_high_next_reg <= {{(HIGH_W - 1) {1'b0}}, 1'b1};
    end else begin
      if (accept) begin
        time_low_reg <= time_low_reg + 1'b1;
      end
      if (accept && time_low_reg == LOW_LAST) begin
        time_high_reg <= time_high_next_reg;
      end
      time_high_next_reg <= time_high_reg + 1'b1;
    end
  end

  // Segments
  // seg_start also loads on the first sample after reset, without a pulse.
  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg    <= 1'b0;
      last_tuser_reg <= {TUSER_W{1'b0}};
      seg_change_reg <= 1'b0;
      seg_start_reg  <= {IDX_W{1'b0}};
    end else begin
      if (accept) begin
        started_reg    <= 1'b1;
        last_tuser_reg <= s_axis_tuser;
      end
      if (accept && restart) begin
        seg_start_reg <= sample_time_now[IDX_W-1:0];
      end
      seg_change_reg <= ev_segment;
    end
  end

  assign ev_sample   = accept;
  assign ev_rate_err = rst_n & s_axis_tvalid & full;
  assign ev_segment  = accept & started_reg & tuser_change;

  // Filter delay line and pair sums
  // A segment start clears the history, since earlier samples count as zero.
  genvar part;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_part
      reg signed [IQ_W-1:0] line_reg[0:TAPS-1];
      reg signed [IQ_W:0] outer_sum_reg;
      reg signed [IQ_W:0] middle_sum_reg;
      reg signed [IQ_W:0] inner_sum_reg;
      reg signed [IQ_W-1:0] centre_reg;
      reg signed [OUTER_PROD_W-1:0] outer_prod_reg;
      reg signed [ACC_W-1:0] middle_prod_reg;
      reg signed [ACC_W-1:0] inner_prod_reg;
      reg signed [CENTRE_PROD_W-1:0] centre_prod_reg;
      reg signed [Y_W-1:0] y_reg;
      integer tap;

      // The bits below the rounding point go in the shift.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [ACC_W-1:0] acc = {outer_prod_reg, {OUTER_ZERO_W{1'b0}}} + middle_prod_reg
          + inner_prod_reg + {centre_prod_reg, {CENTRE_ZERO_W{1'b0}}} + ROUND;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [OUT_W-1:0] shifted = acc[ACC_W-1:SHIFT];
      wire in_range = (shifted[OUT_W-1:Y_W-1] == {(OUT_W - Y_W + 1) {1'b0}})
          | (shifted[OUT_W-1:Y_W-1] == {(OUT_W - Y_W + 1) {1'b1}});

      always @(posedge clk) begin
        if (pop) begin
          line_reg[0] <= head_sample[part*IQ_W+:IQ_W];
          for (tap = 1; tap < TAPS; tap = tap + 1) begin
            line_reg[tap] <= head_restart ? {IQ_W{1'b0}} : line_reg[tap-1];
          end
        end

        if (line_valid_reg) begin
          outer_sum_reg  <= {line_reg[0][IQ_W-1], line_reg[0]}
              + {line_reg[TAPS-1][IQ_W-1], line_reg[TAPS-1]};
          middle_sum_reg <= {line_reg[2][IQ_W-1], line_reg[2]}
              + {line_reg[TAPS-3][IQ_W-1], line_reg[TAPS-3]};
          inner_sum_reg  <= {line_reg[CENTRE-1][IQ_W-1], line_reg[CENTRE-1]}
              + {line_reg[CENTRE+1][IQ_W-1], line_reg[CENTRE+1]};
          centre_reg <= line_reg[CENTRE];
        end

        // Products by constants, left to synthesis as shift-adds
        if (sum_valid_reg) begin
          outer_prod_reg <= {{(OUTER_PROD_W - IQ_W - 1) {outer_sum_reg[IQ_W]}}, outer_sum_reg}
              * TAP_OUTER_HIGH;
          middle_prod_reg <= {{(ACC_W - IQ_W - 1) {middle_sum_reg[IQ_W]}}, middle_sum_reg}
              * TAP_MIDDLE;
          inner_prod_reg <= {{(ACC_W - IQ_W - 1) {inner_sum_reg[IQ_W]}}, inner_sum_reg} * TAP_INNER;
          centre_prod_reg <= {{(CENTRE_PROD_W - IQ_W) {centre_reg[IQ_W-1]}}, centre_reg}
              * TAP_CENTRE_HIGH;
        end

        // Round, shift and saturate
        if (prod_valid_reg) begin
          y_reg <= in_range ? shifted[Y_W-1:0] : shifted[OUT_W-1] ? Y_MIN : Y_MAX;
        end
      end

      assign filtered[part*Y_W+:Y_W] = y_reg;
    end
  endgenerate

  // Filter control and sample metadata
  always @(posedge clk) begin
    if (!rst_n) begin
      line_valid_reg <= 1'b0;
      sum_valid_reg  <= 1'b0;
      prod_valid_reg <= 1'b0;
      hb_valid_reg   <= 1'b0;
      hb_count_reg   <= {IDX_W{1'b0}};
    end else begin
      line_valid_reg <= pop;
      sum_valid_reg  <= line_valid_reg;
      prod_valid_reg <= sum_valid_reg;
      hb_valid_reg   <= prod_valid_reg;
      if (prod_valid_reg) begin
        hb_count_reg <= hb_count_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      line_meta_reg <= head_meta;
    end
    if (line_valid_reg) begin
      sum_meta_reg <= line_meta_reg;
    end
    if (sum_valid_reg) begin
      prod_meta_reg <= sum_meta_reg;
    end
    if (prod_valid_reg) begin
      hb_meta_reg  <= prod_meta_reg;
      hb_index_reg <= hb_count_reg;
    end
  end

  assign hb_valid   = hb_valid_reg;
  assign hb_data    = filtered;
  assign hb_index   = hb_index_reg;
  assign hb_restart = hb_meta_reg[META_W-1];
  assign hb_gen     = hb_meta_reg[GEN_W+TUSER_W-1:TUSER_W];
  assign hb_tag     = hb_meta_reg[TUSER_W-1:0];

  // Ring word assembly
  // The write of a pair goes out in the cycle after its odd sample leaves the
  // FIFO. The next even sample leaves a cycle later at the earliest, so the
  // pair registers are free again.
  // A lone write stores the whole word with a stale odd lane. The sample that
  // lane held is already past the overrun limit and its new sample is not yet
  // counted, so no job can read it before the pair write fixes it. A partner
  // that leaves the FIFO in the cycle the lone write is due cancels it, so the
  // port never takes two sample writes in a row.
  wire clearing = (clear_left_reg != {CLEAR_W{1'b0}});
  wire lone_due = held_reg & ~lone_reg & (wait_reg == LONE_WAIT);
  wire lone_write = lone_due & ~pop & ~write_reg & ~clearing;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg       <= 1'b0;
      write_reg      <= 1'b0;
      wait_reg       <= {WAIT_W{1'b0}};
      lone_reg       <= 1'b0;
      ring_words_reg <= {WORDS_W{1'b0}};
      clear_left_reg <= CLEAR_WORDS;
    end else begin
      if (pop) begin
        held_reg <= ~held_reg;
      end
      write_reg <= pop & held_reg;

      // Wait for the partner
      if (pop && !held_reg) begin
        wait_reg <= {{(WAIT_W - 1) {1'b0}}, 1'b1};
      end else if (held_reg && wait_reg != LONE_WAIT) begin
        wait_reg <= wait_reg + 1'b1;
      end

      // Count the lone sample until its pair is written
      if (write_reg) begin
        lone_reg <= 1'b0;
      end else if (lone_write) begin
        lone_reg <= 1'b1;
      end

      if (write_reg) begin
        ring_words_reg <= ring_words_reg + 1'b1;
      end else if (clearing) begin
        clear_left_reg <= clear_left_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (pop && !held_reg) begin
      even_reg <= head_sample;
    end
    if (pop && held_reg) begin
      odd_reg <= head_sample;
    end
  end

  // Macro port: pair writes, the clear, lone writes, then reads
  wire              word_write = write_reg | lone_write;
  wire              port_write = word_write | clearing;
  wire [ADDR_W-1:0] clear_addr = {ADDR_W{1'b0}} - {{(ADDR_W - CLEAR_W) {1'b0}}, clear_left_reg};
  wire [ADDR_W-1:0] write_addr = word_write ? ring_words_reg[ADDR_W-1:0] : clear_addr;
  wire [ADDR_W-1:0] port_addr = port_write ? write_addr : ring_rd_addr;
  wire [DATA_W-1:0] port_data = {odd_reg, even_reg} & {DATA_W{word_write}};

  assign ring_rd_gnt = rst_n & ring_rd_req & ~port_write;

  bss_ram_ring u_ring (
      .clk    (clk),
      .rst_n  (rst_n),
      .en     (port_write | ring_rd_gnt),
      .we     (port_write),
      .addr   (port_addr),
      .wr_data(port_data),
      .rd_data(ring_rd_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_pipe_reg <= 2'b00;
    end else begin
      rd_pipe_reg <= {rd_pipe_reg[0], ring_rd_gnt};
    end
  end

  assign ring_rd_valid = rd_pipe_reg[1];
  assign ring_count    = {ring_words_reg, lone_reg};
  assign sample_count  = sample_time_now[IDX_W-1:0];
  assign seg_change    = seg_change_reg;
  assign seg_start     = seg_start_reg;
  assign sample_time   = sample_time_now;

endmodule
