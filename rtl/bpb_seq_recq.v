// Record queue and m_axis output
// The queue holds slot numbers in push order. A record's fields stay in its
// job slot until the slot is released, which is after the record has left,
// so an entry only needs to name the slot.

`include "bpb_defs.vh"

module bpb_seq_recq (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire                                      push,
    input  wire [                   `BPB_SLOT_W-1:0] push_slot,
    output wire                                      full,
    output wire [                   `BPB_SLOT_W-1:0] head_slot,
    // record fields of each slot
    input  wire [  `BPB_NUM_SLOTS*`BPB_STATUS_W-1:0] status_flat,
    input  wire [     `BPB_NUM_SLOTS*`BPB_CTX_W-1:0] ctx_flat,
    input  wire [     `BPB_NUM_SLOTS*`BPB_TAG_W-1:0] tag_flat,
    input  wire [     `BPB_NUM_SLOTS*`BPB_GEN_W-1:0] gen_flat,
    input  wire [      `BPB_NUM_SLOTS*`BPB_NU_W-1:0] nu_flat,
    input  wire [     `BPB_NUM_SLOTS*`BPB_HYP_W-1:0] hyp_flat,
    input  wire [`BPB_NUM_SLOTS*`BPB_PASS_CNT_W-1:0] run_flat,
    input  wire [`BPB_NUM_SLOTS*`BPB_PASS_CNT_W-1:0] acc_flat,
    input  wire [      `BPB_NUM_SLOTS*`BPB_PM_W-1:0] metric_flat,
    input  wire [     `BPB_NUM_SLOTS*`BPB_RES_W-1:0] fields_flat,
    input  wire [                `BPB_NUM_SLOTS-1:0] abort_last,
    // output stream and record events
    output wire                                      m_axis_tvalid,
    input  wire                                      m_axis_tready,
    output wire [                    `BPB_REC_W-1:0] m_axis_tdata,
    output wire                                      m_axis_tlast,
    output wire                                      rec_fire,
    output wire [                 `BPB_STATUS_W-1:0] rec_status,
    output wire                                      rec_abort_done
);

  localparam DEPTH = `BPB_REC_QUEUE_DEPTH;
  localparam PTR_W = $clog2(`BPB_REC_QUEUE_DEPTH);
  localparam [PTR_W:0] FULL_COUNT = DEPTH;

  reg [`BPB_SLOT_W-1:0] entry_reg[0:DEPTH-1];
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W:0] count_reg;
  reg valid_reg;
  integer index;

  // The output is held low from the first cycle of a reset, before the flops clear.
  wire out_valid = valid_reg & rst_n;
  wire pop = out_valid & m_axis_tready;
  wire [PTR_W:0] count_next = count_reg + {{PTR_W{1'b0}}, push} - {{PTR_W{1'b0}}, pop};

  // Queue
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_reg <= {PTR_W{1'b0}};
      wr_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {(PTR_W + 1) {1'b0}};
      valid_reg  <= 1'b0;
      for (index = 0; index < DEPTH; index = index + 1) begin
        entry_reg[index] <= {`BPB_SLOT_W{1'b0}};
      end
    end else begin
      if (push) begin
        entry_reg[wr_ptr_reg] <= push_slot;
        wr_ptr_reg            <= wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      count_reg <= count_next;
      valid_reg <= (count_next != {(PTR_W + 1) {1'b0}});
    end
  end

  assign full      = (count_reg == FULL_COUNT);
  assign head_slot = entry_reg[rd_ptr_reg];

  // Record of the head slot
  wire [`BPB_STATUS_W-1:0] status = status_flat[head_slot*`BPB_STATUS_W+:`BPB_STATUS_W];
  wire decoded = (status == `BPB_ST_DECODED);
  wire counted = decoded || (status == `BPB_ST_CRC_FAIL) || (status == `BPB_ST_EXHAUSTED);
  reg [`BPB_REC_W-1:0] record;

  always @(*) begin
    record                  = {`BPB_REC_W{1'b0}};
    record[`BPB_REC_STATUS] = status;
    record[`BPB_REC_CTX]    = ctx_flat[head_slot*`BPB_CTX_W+:`BPB_CTX_W];
    record[`BPB_REC_TAG]    = tag_flat[head_slot*`BPB_TAG_W+:`BPB_TAG_W];
    record[`BPB_REC_GEN]    = gen_flat[head_slot*`BPB_GEN_W+:`BPB_GEN_W];
    if (counted) begin
      record[`BPB_REC_PASSES_RUN] = run_flat[head_slot*`BPB_PASS_CNT_W+:`BPB_PASS_CNT_W];
    end
    if (decoded) begin
      record[`BPB_REC_NU]               = nu_flat[head_slot*`BPB_NU_W+:`BPB_NU_W];
      record[`BPB_REC_HYP]              = hyp_flat[head_slot*`BPB_HYP_W+:`BPB_HYP_W];
      record[`BPB_REC_PASSES_ACC]       = acc_flat[head_slot*`BPB_PASS_CNT_W+:`BPB_PASS_CNT_W];
      record[`BPB_REC_METRIC]           = metric_flat[head_slot*`BPB_PM_W+:`BPB_PM_W];
      record[`BPB_REC_W-1:`BPB_RES_LSB] = fields_flat[head_slot*`BPB_RES_W+:`BPB_RES_W];
    end
  end

  assign m_axis_tvalid  = out_valid;
  assign m_axis_tdata   = out_valid ? record : {`BPB_REC_W{1'b0}};
  assign m_axis_tlast   = 1'b1;
  assign rec_fire       = pop;
  assign rec_status     = status;
  assign rec_abort_done = pop & abort_last[head_slot];

endmodule
