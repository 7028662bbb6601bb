// Record queue and m_axis output of the SSB synchronizer
// Every entry holds a whole record, both beats, with its status for the
// record events. The events follow the last beat of a record by one cycle.

`include "bss_defs.vh"

module bss_seq_recq (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         push,
    input  wire [2*`BSS_REC_BEAT_W-1:0] push_record,
    input  wire [    `BSS_STATUS_W-1:0] push_status,
    output wire                         full,
    output wire                         flushed_queued,
    output wire                         m_axis_tvalid,
    input  wire                         m_axis_tready,
    output wire [  `BSS_REC_BEAT_W-1:0] m_axis_tdata,
    output wire                         m_axis_tlast,
    output wire                         ev_record,
    output wire [    `BSS_STATUS_W-1:0] ev_status
);

  localparam DEPTH = `BSS_REC_QUEUE_DEPTH;
  localparam PTR_W = 2;
  localparam BEAT_W = `BSS_REC_BEAT_W;
  localparam REC_W = 2 * `BSS_REC_BEAT_W;
  localparam STATUS_W = `BSS_STATUS_W;
  localparam [PTR_W:0] FULL_COUNT = DEPTH;
  localparam [STATUS_W-1:0] ST_FLUSHED = `BSS_ST_FLUSHED;

  reg [REC_W-1:0] record_reg[0:DEPTH-1];
  reg [STATUS_W-1:0] status_reg[0:DEPTH-1];
  reg [DEPTH-1:0] flushed_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W:0] count_reg;
  reg beat_reg;
  reg ev_record_reg;
  reg [STATUS_W-1:0] ev_status_reg;

  // The output is held low from the first cycle of a reset, before the flops clear
  wire out_valid = rst_n & (count_reg != {(PTR_W + 1) {1'b0}});
  wire beat_take = out_valid & m_axis_tready;
  wire do_pop = beat_take & beat_reg;
  wire do_push = push & (count_reg != FULL_COUNT);
  wire [PTR_W:0] count_next = count_reg + {{PTR_W{1'b0}}, do_push} - {{PTR_W{1'b0}}, do_pop};

  // Queue control
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_reg  <= {PTR_W{1'b0}};
      wr_ptr_reg  <= {PTR_W{1'b0}};
      count_reg   <= {(PTR_W + 1) {1'b0}};
      beat_reg    <= 1'b0;
      flushed_reg <= {DEPTH{1'b0}};
    end else begin
      if (do_pop) begin
        flushed_reg[rd_ptr_reg] <= 1'b0;
        rd_ptr_reg              <= rd_ptr_reg + 1'b1;
      end
      if (do_push) begin
        flushed_reg[wr_ptr_reg] <= (push_status == ST_FLUSHED);
        wr_ptr_reg              <= wr_ptr_reg + 1'b1;
      end
      if (beat_take) begin
        beat_reg <= ~beat_reg;
      end
      count_reg <= count_next;
    end
  end

  // Entries
  always @(posedge clk) begin
    if (do_push) begin
      record_reg[wr_ptr_reg] <= push_record;
      status_reg[wr_ptr_reg] <= push_status;
    end
  end

  // Record events
  always @(posedge clk) begin
    if (!rst_n) begin
      ev_record_reg <= 1'b0;
      ev_status_reg <= {STATUS_W{1'b0}};
    end else begin
      ev_record_reg <= do_pop;
      if (do_pop) begin
        ev_status_reg <= status_reg[rd_ptr_reg];
      end
    end
  end

  wire [ REC_W-1:0] head = record_reg[rd_ptr_reg];
  wire [BEAT_W-1:0] head_beat = beat_reg ? head[REC_W-1:BEAT_W] : head[BEAT_W-1:0];

  assign full           = (count_reg == FULL_COUNT);
  assign flushed_queued = |flushed_reg;
  assign m_axis_tvalid  = out_valid;
  assign m_axis_tdata   = out_valid ? head_beat : {BEAT_W{1'b0}};
  assign m_axis_tlast   = out_valid & beat_reg;
  assign ev_record      = ev_record_reg;
  assign ev_status      = ev_status_reg;

endmodule
