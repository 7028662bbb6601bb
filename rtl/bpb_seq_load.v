// Load side of the job sequencer
// We take one job at a time in acceptance order. At its turn a marked job
// empties its context's store, then bpb_mask counts its hypotheses, and each
// pass is prepared, replayed and loaded into a free channel-buffer half
// strictly in pass order. The job is left once it has ended or all its passes
// are loaded, and only then may the next job take its turn.

`include "bpb_defs.vh"

module bpb_seq_load (
    input  wire                       clk,
    input  wire                       rst_n,
    // next job in acceptance order
    input  wire                       turn_valid,
    input  wire [    `BPB_SLOT_W-1:0] turn_slot,
    input  wire                       turn_skip,
    input  wire                       turn_malformed,
    input  wire                       turn_mark,
    input  wire                       turn_block,
    output reg                        turn_take,
    output reg                        turn_bad,
    output reg                        turn_clear,
    // state of the job being loaded and of the halves
    input  wire [ `BPB_NUM_SLOTS-1:0] job_over,
    input  wire [                1:0] half_free,
    input  wire [                1:0] half_cancel,
    output wire                       loading,
    output wire [    `BPB_SLOT_W-1:0] slot,
    output wire                       half,
    output wire [      `BPB_NU_W-1:0] nu,
    // half events
    output reg                        claim,
    output wire                       claim_half,
    output wire [     `BPB_HYP_W-1:0] claim_hyp,
    output wire                       claim_last,
    output reg                        cancel,
    output reg                        load_go,
    output wire                       load_go_store_wr,
    output reg                        load_fin,
    // bpb_mask
    output wire                       job_req,
    input  wire                       job_ack,
    input  wire [`BPB_PASS_CNT_W-1:0] job_num_hyp,
    output wire                       pass_req,
    output wire [     `BPB_HYP_W-1:0] pass_index,
    input  wire                       pass_ready,
    input  wire [      `BPB_NU_W-1:0] pass_nu,
    input  wire                       pass_store_wr,
    // bpb_rrc and bpb_ingest
    output wire                       load_start,
    output wire                       load_store_wr,
    input  wire                       load_done,
    output wire                       replay_start,
    input  wire                       replay_busy
);

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_TURN = 3'd1;
  localparam [2:0] ST_JOB = 3'd2;
  localparam [2:0] ST_PASS = 3'd3;
  localparam [2:0] ST_PREP = 3'd4;
  localparam [2:0] ST_START = 3'd5;
  localparam [2:0] ST_WAIT = 3'd6;

  reg  [                2:0] state_reg;
  reg  [                2:0] state_next;
  reg  [    `BPB_SLOT_W-1:0] slot_reg;
  // As wide as the record's pass counts, although at most 23 hypotheses leave
  // bit 5 zero.
  reg  [`BPB_PASS_CNT_W-1:0] num_reg;
  reg  [`BPB_PASS_CNT_W-1:0] pass_reg;
  reg                        half_reg;
  reg  [      `BPB_NU_W-1:0] nu_reg;
  reg                        store_wr_reg;
  reg                        job_req_reg;
  reg                        pass_req_reg;
  reg                        load_start_reg;
  reg                        replay_start_reg;
  reg                        over_reg;

  // The job's slot can be released and taken by a new job while bpb_mask
  // still plans the ended one, so we keep the ending in over_reg.
  wire                       over = over_reg | job_over[slot_reg];
  wire                       free_half = ~half_free[0];
  wire                       all_loaded = (pass_reg == num_reg);
  wire                       first_pass = (pass_reg == {`BPB_PASS_CNT_W{1'b0}});

  // Turns and passes
  always @(*) begin
    state_next = state_reg;
    turn_take  = 1'b0;
    turn_bad   = 1'b0;
    turn_clear = 1'b0;
    claim      = 1'b0;
    cancel     = 1'b0;
    load_go    = 1'b0;
    load_fin   = 1'b0;
    case (state_reg)
      ST_IDLE: begin
        if (turn_valid && !turn_block) begin
          turn_take = 1'b1;
          if (turn_skip) begin
            state_next = ST_IDLE;
          end else if (turn_malformed) begin
            turn_bad   = 1'b1;
            turn_clear = turn_mark;
          end else if (turn_mark) begin
            turn_clear = 1'b1;
            state_next = ST_TURN;
          end else begin
            state_next = ST_JOB;
          end
        end
      end
      ST_TURN: begin
        state_next = over ? ST_IDLE : ST_JOB;
      end
      ST_JOB: begin
        if (job_ack) begin
          state_next = ST_PASS;
        end
      end
      ST_PASS: begin
        if (over || all_loaded) begin
          state_next = ST_IDLE;
        end else if (|half_free) begin
          claim      = 1'b1;
          state_next = ST_PREP;
        end
      end
      ST_PREP: begin
        if (pass_ready) begin
          if (half_cancel[half_reg]) begin
            cancel     = 1'b1;
            state_next = ST_PASS;
          end else begin
            load_go    = 1'b1;
            state_next = ST_START;
          end
        end
      end
      ST_START: begin
        if (!replay_busy) begin
          state_next = ST_WAIT;
        end
      end
      ST_WAIT: begin
        if (load_done) begin
          load_fin   = 1'b1;
          state_next = ST_PASS;
        end
      end
      default: begin
        state_next = ST_IDLE;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= ST_IDLE;
      slot_reg         <= {`BPB_SLOT_W{1'b0}};
      num_reg          <= {`BPB_PASS_CNT_W{1'b0}};
      pass_reg         <= {`BPB_PASS_CNT_W{1'b0}};
      half_reg         <= 1'b0;
      nu_reg           <= {`BPB_NU_W{1'b0}};
      store_wr_reg     <= 1'b0;
      job_req_reg      <= 1'b0;
      pass_req_reg     <= 1'b0;
      load_start_reg   <= 1'b0;
      replay_start_reg <= 1'b0;
      over_reg         <= 1'b0;
    end else begin
      state_reg        <= state_next;
      job_req_reg      <= (state_next == ST_JOB) && (state_reg != ST_JOB);
      pass_req_reg     <= claim;
      load_start_reg   <= load_go;
      replay_start_reg <= (state_reg == ST_START) && !replay_busy;
      if (state_reg == ST_IDLE && turn_take) begin
        slot_reg <= turn_slot;
      end
      if (state_reg == ST_IDLE) begin
        over_reg <= 1'b0;
      end else if (job_over[slot_reg]) begin
        over_reg <= 1'b1;
      end
      if (state_reg == ST_JOB && job_ack) begin
        num_reg  <= job_num_hyp;
        pass_reg <= {`BPB_PASS_CNT_W{1'b0}};
      end
      if (claim) begin
        half_reg <= free_half;
      end
      if (load_go) begin
        nu_reg       <= pass_nu;
        store_wr_reg <= load_go_store_wr;
      end
      if (cancel || load_fin) begin
        pass_reg <= pass_reg + 1'b1;
      end
    end
  end

  assign loading          = (state_reg == ST_START) || (state_reg == ST_WAIT);
  assign slot             = slot_reg;
  assign half             = half_reg;
  assign claim_half       = free_half;
  assign nu               = nu_reg;
  assign claim_hyp        = pass_reg[`BPB_HYP_W-1:0];
  assign claim_last       = (pass_reg + 1'b1 == num_reg);
  assign load_go_store_wr = pass_store_wr && first_pass;

  assign job_req          = job_req_reg;
  assign pass_req         = pass_req_reg;
  assign pass_index       = pass_reg[`BPB_HYP_W-1:0];
  assign load_start       = load_start_reg;
  assign load_store_wr    = store_wr_reg;
  assign replay_start     = replay_start_reg;

endmodule
