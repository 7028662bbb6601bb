// We read each symbol as two runs of samples, the part after the advance point
// first and then the advanced part, one ring word at a time. A word is
// requested only when the ring holds its samples and the word buffer has
// room. Its sample indices are formed one word ahead, which keeps the adders
// off the request path, and the unpacker hands on one sample a cycle with its
// offset from the window start.

`include "bss_defs.vh"

module bss_fft_read #(
    parameter OFFSET_W = 11
) (
    input  wire                        clk,
    input  wire                        rst_n,
    // job
    input  wire                        start,
    input  wire                        active,
    input  wire [      `BSS_IDX_W-1:0] job_wstart,
    input  wire [  `BSS_ADVANCE_W-1:0] job_advance,
    output wire                        overrun,
    output wire                        idle,
    // ring read port
    output wire                        ring_rd_req,
    output wire [`BSS_RING_ADDR_W-1:0] ring_rd_addr,
    input  wire                        ring_rd_gnt,
    input  wire                        ring_rd_valid,
    input  wire [`BSS_RING_DATA_W-1:0] ring_rd_data,
    input  wire [      `BSS_IDX_W-1:0] ring_count,
    input  wire [      `BSS_IDX_W-1:0] sample_count,
    input  wire                        seg_change,
    // samples in FFT input order
    output wire                        smp_valid,
    output wire [   `BSS_SAMPLE_W-1:0] smp_data,
    output wire [        OFFSET_W-1:0] smp_offset
);

  localparam IDX_W = `BSS_IDX_W;
  localparam ADV_W = `BSS_ADVANCE_W;
  localparam SAMPLE_W = `BSS_SAMPLE_W;
  localparam WORD_W = `BSS_RING_DATA_W;
  localparam DEPTH = 4;
  localparam PTR_W = 2;
  localparam COUNT_W = 3;
  localparam [OFFSET_W-1:0] SYM_LEN = `BSS_SYM_LEN;
  localparam [OFFSET_W-1:0] RUN_LAST = `BSS_FFT_N - 1;
  localparam [IDX_W-1:0] SAFE = `BSS_RING_SAFE;
  localparam integer SYMBOLS = `BSS_NUM_SYM;
  localparam [1:0] LAST_SYM = SYMBOLS[1:0] - 2'd1;
  localparam SYM_COUNT_W = 10;
  localparam SPAN_LOW_W = 12;
  localparam [SPAN_LOW_W-1:0] SAFE_LOW = SAFE[SPAN_LOW_W-1:0];
  localparam [SPAN_LOW_W-1:0] HELD_LOW = 1;

  reg [      IDX_W-1:0] wstart_reg;
  reg [      ADV_W-1:0] advance_reg;

  // Next word as offsets, one ahead of the pending word
  reg                   ahead_valid_reg;
  reg [            1:0] sym_reg;
  reg                   second_run_reg;
  reg [   OFFSET_W-1:0] lo_reg;
  reg [   OFFSET_W-1:0] hi_reg;
  reg [   OFFSET_W-1:0] run_end_reg;

  // Pending word, low bits of its first sample index
  reg                   pend_valid_reg;
  reg                   pend_pair_reg;
  reg [ SPAN_LOW_W-1:0] sample_lo_reg;

  // Word buffer
  reg [     WORD_W-1:0] word_reg         [0:DEPTH-1];
  reg [      DEPTH-1:0] lane_reg;
  reg [      DEPTH-1:0] pair_reg;
  reg [      PTR_W-1:0] alloc_ptr_reg;
  reg [      PTR_W-1:0] fill_ptr_reg;
  reg [      PTR_W-1:0] head_ptr_reg;
  reg [    COUNT_W-1:0] alloc_count_reg;
  reg [    COUNT_W-1:0] ready_count_reg;
  reg [    COUNT_W-1:0] inflight_reg;

  // Unpacker
  reg                   second_lane_reg;
  reg [SYM_COUNT_W-1:0] sample_index_reg;
  reg                   smp_valid_reg;
  reg [   SAMPLE_W-1:0] smp_data_reg;
  reg [   OFFSET_W-1:0] smp_offset_reg;

  // Next lookahead word
  reg                   next_valid;
  reg [            1:0] next_sym;
  reg                   next_second_run;
  reg [   OFFSET_W-1:0] next_lo;
  reg [   OFFSET_W-1:0] next_hi;
  reg [   OFFSET_W-1:0] next_run_end;
  reg                   base_odd;
  reg [      ADV_W-1:0] base_advance;

  function [OFFSET_W-1:0] symbol_base;
    input [1:0] sym;
    begin
      case (sym)
        2'd0: symbol_base = {OFFSET_W{1'b0}};
        2'd1: symbol_base = SYM_LEN;
        2'd2: symbol_base = SYM_LEN + SYM_LEN;
        default: symbol_base = SYM_LEN + SYM_LEN + SYM_LEN;
      endcase
    end
  endfunction

  wire grant = ring_rd_gnt & ring_rd_req;
  wire [OFFSET_W-1:0] advance_ext = {{(OFFSET_W - ADV_W) {1'b0}}, base_advance};
  wire last_of_run = (hi_reg == run_end_reg);

  always @(*) begin
    base_odd = wstart_reg[0];
    base_advance = advance_reg;
    next_valid = 1'b1;
    next_sym = sym_reg;
    next_second_run = second_run_reg;
    next_lo = hi_reg + 1'b1;
    next_run_end = run_end_reg;
    if (start) begin
      base_odd = job_wstart[0];
      base_advance = job_advance;
      next_sym = 2'd0;
      next_second_run = 1'b0;
      next_lo = {{(OFFSET_W - ADV_W) {1'b0}}, job_advance};
      next_run_end = RUN_LAST;
    end else if (last_of_run) begin
      if (!second_run_reg && advance_reg != {ADV_W{1'b0}}) begin
        next_second_run = 1'b1;
        next_lo = symbol_base(sym_reg);
        next_run_end = symbol_base(sym_reg) + advance_ext - 1'b1;
      end else begin
        next_valid = (sym_reg != LAST_SYM);
        next_sym = sym_reg + 1'b1;
        next_second_run = 1'b0;
        next_lo = symbol_base(sym_reg + 1'b1) + advance_ext;
        next_run_end = symbol_base(sym_reg + 1'b1) + RUN_LAST;
      end
    end

    // A word holds two samples when the run starts it on an even sample
    // and goes on past it
    if (!(base_odd ^ next_lo[0]) && next_lo != next_run_end) begin
      next_hi = next_lo + 1'b1;
    end else begin
      next_hi = next_lo;
    end
  end

  // Lookahead and pending word
  wire load = active & ahead_valid_reg & (~pend_valid_reg | grant);

  always @(posedge clk) begin
    if (!rst_n) begin
      ahead_valid_reg <= 1'b0;
      pend_valid_reg  <= 1'b0;
    end else if (start) begin
      ahead_valid_reg <= 1'b1;
      pend_valid_reg  <= 1'b0;
    end else if (!active) begin
      ahead_valid_reg <= 1'b0;
      pend_valid_reg  <= 1'b0;
    end else begin
      if (load) begin
        ahead_valid_reg <= next_valid;
        pend_valid_reg  <= 1'b1;
      end else if (grant) begin
        pend_valid_reg <= 1'b0;
      end
    end
    if (start) begin
      wstart_reg  <= job_wstart;
      advance_reg <= job_advance;
    end
    if (start || load) begin
      sym_reg        <= next_sym;
      second_run_reg <= next_second_run;
      lo_reg         <= next_lo;
      hi_reg         <= next_hi;
      run_end_reg    <= next_run_end;
    end
    if (load) begin
      sample_lo_reg <= wstart_reg[SPAN_LOW_W-1:0] + {{(SPAN_LOW_W - OFFSET_W) {1'b0}}, lo_reg};
      pend_pair_reg <= (hi_reg != lo_reg);
    end
  end

  // Ring checks
  // The distances to the ring count and the sample count would put two 32-bit
  // subtractions on the request path. Instead we keep each distance less one,
  // against the count of the previous cycle, and add the count's step of this
  // cycle (at most 2 for the ring, 1 for the samples) in the test below.
  // A load only selects between two registered distances. Both are built
  // every cycle, one from the word just loaded and one carried on, so the
  // late load signal never reaches an adder.
  reg              count_low_q_reg;
  reg  [      1:0] ring_low_q_reg;
  reg  [IDX_W-1:0] count_base_reg;
  reg  [IDX_W-1:0] ring_base_reg;
  reg              loaded_reg;
  reg  [IDX_W-1:0] age_new_reg;
  reg  [IDX_W-1:0] age_kept_reg;
  reg  [IDX_W-1:0] ahead_new_reg;
  reg  [IDX_W-1:0] ahead_kept_reg;
  reg              base_from_job_reg;

  wire             count_step = sample_count[0] ^ count_low_q_reg;
  wire [      1:0] ring_step = ring_count[1:0] - ring_low_q_reg;
  wire [IDX_W-1:0] count_step_ext = {{(IDX_W - 1) {1'b0}}, count_step};
  wire [IDX_W-1:0] ring_step_ext = {{(IDX_W - 2) {1'b0}}, ring_step};
  wire [IDX_W-1:0] window_base = base_from_job_reg ? job_wstart : wstart_reg;
  wire [IDX_W-1:0] lo_less = ~{{(IDX_W - OFFSET_W) {1'b0}}, lo_reg};
  wire [IDX_W-1:0] hi_less = ~{{(IDX_W - OFFSET_W) {1'b0}}, hi_reg};
  wire [IDX_W-1:0] age_less = loaded_reg ? age_new_reg : age_kept_reg;
  wire [IDX_W-1:0] ahead_less = loaded_reg ? ahead_new_reg : ahead_kept_reg;

  // The window base comes from the job port while no job runs and from our
  // own copy once it does. The select is a register, because start is late
  // and would otherwise fan out into both 32-bit subtractions. A start can
  // only follow a cycle with neither start nor active.
  always @(posedge clk) begin
    if (!rst_n) begin
      loaded_reg        <= 1'b0;
      base_from_job_reg <= 1'b1;
    end else begin
      loaded_reg        <= load;
      base_from_job_reg <= ~start & ~active;
    end
    count_low_q_reg <= sample_count[0];
    ring_low_q_reg  <= ring_count[1:0];
    count_base_reg  <= sample_count - window_base;
    ring_base_reg   <= ring_count - window_base;
    age_new_reg     <= count_base_reg + lo_less + count_step_ext;
    age_kept_reg    <= age_less + count_step_ext;
    ahead_new_reg   <= ring_base_reg + hi_less + ring_step_ext;
    ahead_kept_reg  <= ahead_less + ring_step_ext;
  end

  // True when base + step + 1 lies in [limit, 2^31). Only the low 12 bits are
  // added, and the high part is checked for its carry with reduction flags.
  function in_span;
    input [IDX_W-1:0] base;
    input [1:0] step;
    input [SPAN_LOW_W-1:0] limit;
    reg [SPAN_LOW_W:0] low_sum;
    reg high_zero;
    reg high_sign;
    begin
      low_sum = {1'b0, base[SPAN_LOW_W-1:0]} + {{(SPAN_LOW_W - 1) {1'b0}}, step} + 1'b1;
      if (low_sum[SPAN_LOW_W]) begin
        high_zero = &base[IDX_W-1:SPAN_LOW_W];
        high_sign = base[IDX_W-1] ^ (&base[IDX_W-2:SPAN_LOW_W]);
      end else begin
        high_zero = ~|base[IDX_W-1:SPAN_LOW_W];
        high_sign = base[IDX_W-1];
      end
      in_span = !high_sign && (!high_zero || low_sum[SPAN_LOW_W-1:0] >= limit);
    end
  endfunction

  wire held = in_span(ahead_less, ring_step, HELD_LOW);
  wire too_old = in_span(age_less, {1'b0, count_step}, SAFE_LOW);
  wire room = (alloc_count_reg != DEPTH[COUNT_W-1:0]);

  // No read goes out in the cycle of a segment change nor in the next one,
  // while the job decides on the registered window check. The overrun waits
  // one cycle too, so a truncation in the same cycle takes precedence.
  reg  seg_change_q_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      seg_change_q_reg <= 1'b0;
    end else begin
      seg_change_q_reg <= seg_change;
    end
  end

  assign overrun = active & pend_valid_reg & too_old & ~seg_change;
  assign ring_rd_req = active & pend_valid_reg & held & ~too_old & room & ~seg_change &
      ~seg_change_q_reg;
  assign ring_rd_addr = sample_lo_reg[`BSS_RING_ADDR_W:1];
  assign idle = (inflight_reg == {COUNT_W{1'b0}});

  // Word buffer
  wire head_ready = (ready_count_reg != {COUNT_W{1'b0}});
  wire emit = active & head_ready;
  wire head_lane = lane_reg[head_ptr_reg] | second_lane_reg;
  wire pop = emit & (~pair_reg[head_ptr_reg] | second_lane_reg);
  wire fill = active & ring_rd_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      inflight_reg <= {COUNT_W{1'b0}};
    end else begin
      inflight_reg <= inflight_reg + {{(COUNT_W - 1) {1'b0}}, grant}
          - {{(COUNT_W - 1) {1'b0}}, ring_rd_valid};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start) begin
      alloc_ptr_reg   <= {PTR_W{1'b0}};
      fill_ptr_reg    <= {PTR_W{1'b0}};
      head_ptr_reg    <= {PTR_W{1'b0}};
      alloc_count_reg <= {COUNT_W{1'b0}};
      ready_count_reg <= {COUNT_W{1'b0}};
      second_lane_reg <= 1'b0;
    end else begin
      if (grant) begin
        alloc_ptr_reg <= alloc_ptr_reg + 1'b1;
      end
      if (fill) begin
        fill_ptr_reg <= fill_ptr_reg + 1'b1;
      end
      if (pop) begin
        head_ptr_reg <= head_ptr_reg + 1'b1;
      end
      alloc_count_reg <= alloc_count_reg + {{(COUNT_W - 1) {1'b0}}, grant}
          - {{(COUNT_W - 1) {1'b0}}, pop};
      ready_count_reg <= ready_count_reg + {{(COUNT_W - 1) {1'b0}}, fill}
          - {{(COUNT_W - 1) {1'b0}}, pop};
      if (emit) begin
        second_lane_reg <= ~pop;
      end
    end
  end

  always @(posedge clk) begin
    if (grant) begin
      lane_reg[alloc_ptr_reg] <= sample_lo_reg[0];
      pair_reg[alloc_ptr_reg] <= pend_pair_reg;
    end
    if (fill) begin
      word_reg[fill_ptr_reg] <= ring_rd_data;
    end
  end

  // Unpacker
  wire [7:0] rotated = sample_index_reg[7:0] + {{(8 - ADV_W) {1'b0}}, advance_reg};

  always @(posedge clk) begin
    if (!rst_n || start) begin
      sample_index_reg <= {SYM_COUNT_W{1'b0}};
      smp_valid_reg    <= 1'b0;
    end else begin
      smp_valid_reg <= emit;
      if (emit) begin
        sample_index_reg <= sample_index_reg + 1'b1;
      end
    end
    if (emit) begin
      smp_data_reg <= head_lane ? word_reg[head_ptr_reg][WORD_W-1:SAMPLE_W]
          : word_reg[head_ptr_reg][SAMPLE_W-1:0];
      smp_offset_reg <= symbol_base(sample_index_reg[9:8]) + {{(OFFSET_W - 8) {1'b0}}, rotated};
    end
  end

  assign smp_valid  = smp_valid_reg;
  assign smp_data   = smp_data_reg;
  assign smp_offset = smp_offset_reg;

endmodule
