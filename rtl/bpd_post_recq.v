// Record queue and m_axis output of the PDCCH decoder
// Every entry is one record beat with its tlast and a few side bits that
// name the record's occasion and kind, so the events of a record are taken
// from its last beat as it leaves.

`include "bpd_defs.vh"

module bpd_post_recq #(
    parameter SIDE_W = 6
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     push,
    input  wire [`BPD_BEAT_W64-1:0] push_data,
    input  wire                     push_last,
    input  wire [       SIDE_W-1:0] push_side,
    output wire                     full,
    // output stream and the beat that leaves
    output wire                     m_axis_tvalid,
    input  wire                     m_axis_tready,
    output wire [`BPD_BEAT_W64-1:0] m_axis_tdata,
    output wire                     m_axis_tlast,
    output wire                     pop,
    output wire [`BPD_BEAT_W64-1:0] pop_data,
    output wire                     pop_last,
    output wire [       SIDE_W-1:0] pop_side
);

  localparam DEPTH = `BPD_REC_QUEUE_BEATS;
  localparam PTR_W = $clog2(`BPD_REC_QUEUE_BEATS);
  localparam ENTRY_W = `BPD_BEAT_W64 + 1 + SIDE_W;
  localparam [PTR_W:0] FULL_COUNT = DEPTH;

  reg [ENTRY_W-1:0] entry_reg[0:DEPTH-1];
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W:0] count_reg;
  reg valid_reg;
  integer index;

  // The output is held low from the first cycle of a reset, before the flops clear.
  wire out_valid = valid_reg & rst_n;
  wire do_pop = out_valid & m_axis_tready;
  wire do_push = push & (count_reg != FULL_COUNT);
  wire [PTR_W:0] count_next = count_reg + {{PTR_W{1'b0}}, do_push} - {{PTR_W{1'b0}}, do_pop};

  // Queue
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_reg <= {PTR_W{1'b0}};
      wr_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {(PTR_W + 1) {1'b0}};
      valid_reg  <= 1'b0;
      for (index = 0; index < DEPTH; index = index + 1) begin
        entry_reg[index] <= {ENTRY_W{1'b0}};
      end
    end else begin
      if (do_push) begin
        entry_reg[wr_ptr_reg] <= {push_side, push_last, push_data};
        wr_ptr_reg            <= wr_ptr_reg + 1'b1;
      end
      if (do_pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      count_reg <= count_next;
      valid_reg <= (count_next != {(PTR_W + 1) {1'b0}});
    end
  end

  wire [ENTRY_W-1:0] head = entry_reg[rd_ptr_reg];

  assign full          = (count_reg == FULL_COUNT);
  assign m_axis_tvalid = out_valid;
  assign m_axis_tdata  = out_valid ? head[`BPD_BEAT_W64-1:0] : {`BPD_BEAT_W64{1'b0}};
  assign m_axis_tlast  = out_valid & head[`BPD_BEAT_W64];
  assign pop           = do_pop;
  assign pop_data      = head[`BPD_BEAT_W64-1:0];
  assign pop_last      = head[`BPD_BEAT_W64];
  assign pop_side      = head[ENTRY_W-1:`BPD_BEAT_W64+1];

endmodule
