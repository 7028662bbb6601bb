// Candidate queue of the peak picker, 16 descriptors in flops.
// A new candidate takes its number here and is dropped when the queue is
// full. Every stored descriptor gets its truncation mark in the cycle of a
// segment change whose start lies within its job's samples.
`include "bss_defs.vh"

module bss_peak_queue (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         in_valid,
    input  wire [      `BSS_CAND_W-1:0] in_data,
    input  wire                         seg_change,
    input  wire [       `BSS_IDX_W-1:0] seg_start,
    output wire                         cand_valid,
    input  wire                         cand_ready,
    output wire [      `BSS_CAND_W-1:0] cand_data,
    output wire [`BSS_CAND_LEVEL_W-1:0] cand_level,
    output wire                         ev_cand,
    output wire                         ev_drop
);

  localparam CAND_W = `BSS_CAND_W;
  localparam IDX_W = `BSS_IDX_W;
  localparam DEPTH = `BSS_CAND_QUEUE_DEPTH;
  localparam PTR_W = 4;
  localparam LEVEL_W = `BSS_CAND_LEVEL_W;
  localparam NUM_W = `BSS_CAND_NUM_W;
  localparam [IDX_W-1:0] LAST_OFFSET = `BSS_JOB_SPAN - 1;
  localparam [IDX_W-1:0] LAG_TO_START = `BSS_LAG_TO_START;
  localparam [LEVEL_W-1:0] FULL_LEVEL = DEPTH;

  integer entry;

  // Whether a segment starting at start cuts the job of a candidate of an
  // earlier lag, start - timing + advance in (259 + advance, 1077]
  // Only the low 11 bits go through the full sum. The high parts give a zero
  // high offset when they differ by the carry of the low part, so no carry
  // runs all 32 bits.
  localparam SPAN_LOW_W = 11;
  localparam SPAN_HIGH_W = IDX_W - SPAN_LOW_W;
  localparam ADVANCE_W = `BSS_ADVANCE_W;
  localparam [SPAN_HIGH_W-1:0] HIGH_ONE = 1;

  function spans;
    input [IDX_W-1:0] start;
    input [IDX_W-1:0] timing;
    input [ADVANCE_W-1:0] advance;
    reg [SPAN_LOW_W+1:0] low;
    reg [SPAN_HIGH_W-1:0] high;
    reg high_zero;
    begin
      low = {2'b00, start[SPAN_LOW_W-1:0]} - {2'b00, timing[SPAN_LOW_W-1:0]}
          + {{(SPAN_LOW_W + 2 - ADVANCE_W) {1'b0}}, advance};
      high = start[IDX_W-1:SPAN_LOW_W] - timing[IDX_W-1:SPAN_LOW_W];
      case (low[SPAN_LOW_W+1:SPAN_LOW_W])
        2'b00:   high_zero = (high == {SPAN_HIGH_W{1'b0}});
        2'b01:   high_zero = (high == {SPAN_HIGH_W{1'b1}});
        default: high_zero = (high == HIGH_ONE);
      endcase
      spans = high_zero && (low[SPAN_LOW_W-1:0] <= LAST_OFFSET[SPAN_LOW_W-1:0]) &&
          (low[SPAN_LOW_W-1:0] > LAG_TO_START[SPAN_LOW_W-1:0]
              + {{(SPAN_LOW_W - ADVANCE_W) {1'b0}}, advance});
    end
  endfunction

  reg [CAND_W-1:0] entry_reg[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [LEVEL_W-1:0] level_reg;
  reg [NUM_W-1:0] number_reg;

  wire full = (level_reg == FULL_LEVEL);
  wire push = in_valid && !full;
  wire pop = cand_valid && cand_ready;

  // New descriptor with its number and mark
  reg [CAND_W-1:0] new_entry;

  always @(*) begin
    new_entry = in_data;
    new_entry[`BSS_CAND_NUM] = number_reg;
    new_entry[`BSS_CAND_TRUNC] = in_data[`BSS_CAND_TRUNC] ||
        (seg_change && spans(seg_start, in_data[`BSS_CAND_TIMING], in_data[`BSS_CAND_ADVANCE]));
  end

  // Storage and marks
  always @(posedge clk) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (push && (wr_ptr_reg == entry[PTR_W-1:0])) begin
        entry_reg[entry] <= new_entry;
      end else if (seg_change && spans(
              seg_start, entry_reg[entry][`BSS_CAND_TIMING], entry_reg[entry][`BSS_CAND_ADVANCE]
          )) begin
        entry_reg[entry] <= {1'b1, entry_reg[entry][CAND_W-2:0]};
      end
    end
  end

  // Pointers, level and number
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      level_reg  <= {LEVEL_W{1'b0}};
      number_reg <= {NUM_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
        number_reg <= number_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      if (push && !pop) begin
        level_reg <= level_reg + 1'b1;
      end else if (pop && !push) begin
        level_reg <= level_reg - 1'b1;
      end
    end
  end

  assign cand_valid = (level_reg != {LEVEL_W{1'b0}});
  assign cand_data  = entry_reg[rd_ptr_reg];
  assign cand_level = level_reg;
  assign ev_cand    = push;
  assign ev_drop    = in_valid && full;

endmodule
