// Schedule walk, pipeline control, path pointers and the leaf handshake of bpb_scd
//
// The walk issues one chunk of an f or g operation per cycle from the generated
// schedule. Every chunk is registered (issue), computed and written (execute),
// and summed for rate-0 nodes (sum). After a leaf operation the walk waits for
// leaf_done, then copies the parents' level pointers into the new paths and
// goes on with the next step.
`include "bpb_defs.vh"

module bpb_scd_ctrl (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 dec_start,
    input  wire                                 dec_half,
    input  wire                                 dec_abort,
    output wire                                 dec_busy,
    output wire                                 pass_begin,
    output wire                                 pass_begin_half,
    output wire                                 leaf_valid,
    output wire                                 leaf_info,
    output wire [                 `BPB_K_W-1:0] leaf_info_idx,
    input  wire                                 leaf_done,
    input  wire [`BPB_LIST_MAX*`BPB_PATH_W-1:0] fork_parent_flat,
    input  wire [            `BPB_LIST_MAX-1:0] path_active,
    output wire                                 r0_valid,
    output wire                                 pass_end,
    output wire [            `BPB_LIST_MAX-1:0] active,
    output wire                                 rd_half,
    output wire                                 iss_valid,
    output wire [                          3:0] iss_level,
    output wire [                          3:0] iss_chunk,
    output wire [`BPB_LIST_MAX*`BPB_PATH_W-1:0] iss_ptr_flat,
    output wire                                 x_valid,
    output wire [                          3:0] x_level,
    output wire [                          3:0] x_chunk,
    output wire                                 x_is_g,
    output wire                                 x_fwd_a,
    output wire                                 x_fwd_b,
    output wire                                 s_valid,
    output wire                                 s_rate0,
    output wire                                 s_first,
    output wire [         `BPB_PE_PER_PATH-1:0] s_lane_mask,
    output wire                                 upd_en,
    output wire [`BPB_LIST_MAX*`BPB_PATH_W-1:0] upd_src_flat,
    output wire [                          3:0] upd_start,
    output wire [                          3:0] upd_target
);

  `include "bpb_scd_sched.vh"

  localparam PATHS = `BPB_LIST_MAX;
  localparam PW = `BPB_PATH_W;
  localparam PTR_W = 8 * PW;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_LEAF = 2'd2;
  localparam [1:0] ST_END = 2'd3;

  reg     [                 1:0] state_reg;
  reg     [                 1:0] state_next;
  reg                            busy_reg;
  reg                            busy_next;
  reg                            half_reg;
  reg                            abort_reg;
  reg                            abort_next;
  reg     [ `BPB_SCD_STEP_W-1:0] step_reg;
  reg     [ `BPB_SCD_STEP_W-1:0] step_next;
  reg     [   `BPB_SCD_OP_W-1:0] op_reg;
  reg     [   `BPB_SCD_OP_W-1:0] op_next;
  reg     [                 3:0] chunk_reg;
  reg     [                 3:0] chunk_next;
  reg     [           PTR_W-1:0] ptr_reg           [0:PATHS-1];
  reg     [           PATHS-1:0] active_reg;
  reg                            pass_begin_reg;
  reg                            pass_end_reg;
  reg                            pass_end_next;
  reg                            leaf_valid_reg;
  reg                            leaf_wait_reg;
  reg                            leaf_info_reg;
  reg     [        `BPB_K_W-1:0] leaf_info_idx_reg;
  reg                            r0_valid_reg;

  reg                            x_valid_reg;
  reg     [                 3:0] x_level_reg;
  reg     [                 3:0] x_chunk_reg;
  reg                            x_is_g_reg;
  reg                            x_fwd_a_reg;
  reg                            x_fwd_b_reg;
  reg                            x_rate0_reg;
  reg                            x_leaf_reg;
  reg                            x_info_reg;
  reg     [        `BPB_K_W-1:0] x_info_idx_reg;
  reg                            x_first_reg;
  reg                            x_last_reg;

  reg                            s_valid_reg;
  reg     [`BPB_PE_PER_PATH-1:1] s_lane_mask_reg;
  reg                            s_rate0_reg;
  reg                            s_first_reg;
  reg                            s_last_reg;

  wire    [                 3:0] op_level;
  wire    [                 3:0] write_level;
  wire    [                 2:0] read_slot;
  reg     [                 3:0] last_chunk;
  wire                           chunk_done;
  wire                           issue;
  wire                           leaf_accept;
  wire                           abort_any;
  wire                           quiet;
  wire                           fork_apply;
  wire                           rate0_apply;
  reg     [`BPB_PE_PER_PATH-1:1] lane_mask;

  integer                        path;

  // Current operation
  assign op_level    = op_reg[`BPB_SCD_OP_LEVEL];
  assign write_level = op_level - 4'd1;
  assign read_slot   = op_level[2:0] - 3'd1;

  always @(*) begin
    case (op_level)
      4'd9: last_chunk = 4'd15;
      4'd8: last_chunk = 4'd7;
      4'd7: last_chunk = 4'd3;
      4'd6: last_chunk = 4'd1;
      default: last_chunk = 4'd0;
    endcase
  end

  assign issue = (state_reg == ST_RUN) && !abort_reg;
  assign chunk_done = (chunk_reg == last_chunk);
  assign leaf_accept = (state_reg == ST_LEAF) && leaf_wait_reg && leaf_done;
  assign abort_any = abort_reg || dec_abort;
  assign fork_apply = leaf_accept && !abort_reg;
  assign rate0_apply = issue && chunk_done && op_reg[`BPB_SCD_OP_RATE0];

  // The walk stops for an abort once no leaf is waiting for its answer and
  // the pipeline holds no chunk that could still raise an event.
  assign quiet = !x_valid_reg && !s_valid_reg && !leaf_valid_reg && (!leaf_wait_reg || leaf_done);

  // Walk
  always @(*) begin
    state_next    = state_reg;
    busy_next     = busy_reg;
    abort_next    = abort_reg;
    step_next     = step_reg;
    op_next       = op_reg;
    chunk_next    = chunk_reg;
    pass_end_next = 1'b0;
    case (state_reg)
      ST_IDLE: begin
        if (dec_start) begin
          state_next = ST_RUN;
          busy_next  = 1'b1;
          abort_next = dec_abort;
          step_next  = {`BPB_SCD_STEP_W{1'b0}};
          op_next    = sched_entry({`BPB_SCD_STEP_W{1'b0}});
          chunk_next = 4'd0;
        end
      end
      ST_RUN, ST_LEAF: begin
        if (dec_abort) begin
          abort_next = 1'b1;
        end
        if (abort_reg) begin
          if (quiet) begin
            state_next = ST_IDLE;
            busy_next  = 1'b0;
            abort_next = 1'b0;
          end
        end else if (issue) begin
          if (!chunk_done) begin
            chunk_next = chunk_reg + 4'd1;
          end else if (op_reg[`BPB_SCD_OP_LEAF]) begin
            state_next = ST_LEAF;
          end else begin
            step_next  = step_reg + 1'b1;
            op_next    = sched_entry(step_reg + 1'b1);
            chunk_next = 4'd0;
          end
        end else if (leaf_accept) begin
          if (op_reg[`BPB_SCD_OP_LAST]) begin
            state_next    = ST_END;
            pass_end_next = 1'b1;
          end else begin
            state_next = ST_RUN;
            step_next  = step_reg + 1'b1;
            op_next    = sched_entry(step_reg + 1'b1);
            chunk_next = 4'd0;
          end
        end
      end
      default: begin
        state_next = ST_IDLE;
        busy_next  = 1'b0;
        abort_next = 1'b0;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= ST_IDLE;
      busy_reg     <= 1'b0;
      abort_reg    <= 1'b0;
      step_reg     <= {`BPB_SCD_STEP_W{1'b0}};
      op_reg       <= {`BPB_SCD_OP_W{1'b0}};
      chunk_reg    <= 4'd0;
      half_reg     <= 1'b0;
      pass_end_reg <= 1'b0;
    end else begin
      state_reg    <= state_next;
      busy_reg     <= busy_next;
      abort_reg    <= abort_next;
      step_reg     <= step_next;
      op_reg       <= op_next;
      chunk_reg    <= chunk_next;
      pass_end_reg <= pass_end_next;
      if (state_reg == ST_IDLE && dec_start) begin
        half_reg <= dec_half;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_begin_reg <= 1'b0;
    end else begin
      pass_begin_reg <= (state_reg == ST_IDLE) && dec_start;
    end
  end

  // Level pointers and active paths. An operation points every path at its
  // own copy of the level it writes, and a leaf answer gives each new path
  // its parent's pointers.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (path = 0; path < PATHS; path = path + 1) begin
        ptr_reg[path] <= {8{path[PW-1:0]}};
      end
      active_reg <= {{(PATHS - 1) {1'b0}}, 1'b1};
    end else if (state_reg == ST_IDLE && dec_start) begin
      for (path = 0; path < PATHS; path = path + 1) begin
        ptr_reg[path] <= {8{path[PW-1:0]}};
      end
      active_reg <= {{(PATHS - 1) {1'b0}}, 1'b1};
    end else if (fork_apply) begin
      for (path = 0; path < PATHS; path = path + 1) begin
        ptr_reg[path] <= ptr_reg[fork_parent_flat[path*PW+:PW]];
      end
      active_reg <= path_active;
    end else if (issue && chunk_reg == 4'd0 && write_level != 4'd0) begin
      for (path = 0; path < PATHS; path = path + 1) begin
        ptr_reg[path][(write_level-4'd1)*PW+:PW] <= path[PW-1:0];
      end
    end
  end

  genvar p;
  generate
    for (p = 0; p < PATHS; p = p + 1) begin : g_ptr
      assign iss_ptr_flat[p*PW+:PW] = (op_level == 4'd9) ? {PW{1'b0}} : ptr_reg[p][read_slot*PW+:PW];
    end
  endgenerate

  // Execute stage
  always @(posedge clk) begin
    if (!rst_n) begin
      x_valid_reg <= 1'b0;
    end else begin
      x_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      x_level_reg    <= op_level;
      x_chunk_reg    <= chunk_reg;
      x_is_g_reg     <= op_reg[`BPB_SCD_OP_IS_G];
      x_fwd_a_reg    <= op_reg[`BPB_SCD_OP_FWD_A];
      x_fwd_b_reg    <= op_reg[`BPB_SCD_OP_FWD_B];
      x_rate0_reg    <= op_reg[`BPB_SCD_OP_RATE0];
      x_leaf_reg     <= op_reg[`BPB_SCD_OP_LEAF];
      x_info_reg     <= op_reg[`BPB_SCD_OP_INFO];
      x_info_idx_reg <= op_reg[`BPB_SCD_OP_INFO_IDX];
      x_first_reg    <= (chunk_reg == 4'd0);
      x_last_reg     <= chunk_done;
    end
  end

  // Sum stage
  always @(posedge clk) begin
    if (!rst_n) begin
      s_valid_reg <= 1'b0;
    end else begin
      s_valid_reg <= x_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (x_valid_reg) begin
      s_lane_mask_reg <= lane_mask;
      s_rate0_reg <= x_rate0_reg;
      s_first_reg <= x_first_reg;
      s_last_reg <= x_last_reg;
    end
  end

  // Lanes 15 to 1 of the sum. Lane 0 sums at every level.
  always @(*) begin
    case (x_level_reg)
      4'd1: lane_mask = 15'h0000;
      4'd2: lane_mask = 15'h0001;
      4'd3: lane_mask = 15'h0007;
      4'd4: lane_mask = 15'h007f;
      default: lane_mask = 15'h7fff;
    endcase
  end

  // Events to the list unit
  always @(posedge clk) begin
    if (!rst_n) begin
      leaf_valid_reg <= 1'b0;
      leaf_wait_reg  <= 1'b0;
      r0_valid_reg   <= 1'b0;
    end else begin
      leaf_valid_reg <= x_valid_reg && x_leaf_reg && !abort_any;
      r0_valid_reg   <= s_valid_reg && s_rate0_reg && s_last_reg && !abort_any;
      if (leaf_valid_reg) begin
        leaf_wait_reg <= 1'b1;
      end else if (leaf_wait_reg && leaf_done) begin
        leaf_wait_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      leaf_info_reg     <= 1'b0;
      leaf_info_idx_reg <= {`BPB_K_W{1'b0}};
    end else if (x_valid_reg && x_leaf_reg) begin
      leaf_info_reg     <= x_info_reg;
      leaf_info_idx_reg <= x_info_idx_reg;
    end
  end

  // Outputs
  assign dec_busy        = busy_reg;
  assign pass_begin      = pass_begin_reg;
  assign pass_begin_half = half_reg;
  assign leaf_valid      = leaf_valid_reg;
  assign leaf_info       = leaf_info_reg;
  assign leaf_info_idx   = leaf_info_idx_reg;
  assign r0_valid        = r0_valid_reg;
  assign pass_end        = pass_end_reg;
  assign active          = active_reg;
  assign rd_half         = half_reg;

  assign iss_valid       = issue;
  assign iss_level       = op_level;
  assign iss_chunk       = chunk_reg;

  assign x_valid         = x_valid_reg;
  assign x_level         = x_level_reg;
  assign x_chunk         = x_chunk_reg;
  assign x_is_g          = x_is_g_reg;
  assign x_fwd_a         = x_fwd_a_reg;
  assign x_fwd_b         = x_fwd_b_reg;

  assign s_valid         = s_valid_reg;
  assign s_rate0         = s_rate0_reg;
  assign s_first         = s_first_reg;
  assign s_lane_mask     = {s_lane_mask_reg, 1'b1};

  // Partial-sum updates: a leaf answer with the parents as sources, or the
  // last chunk of a rate-0 node with every path as its own source.
  genvar q;
  generate
    for (q = 0; q < PATHS; q = q + 1) begin : g_src
      assign upd_src_flat[q*PW+:PW] = fork_apply ? fork_parent_flat[q*PW+:PW] : q[PW-1:0];
    end
  endgenerate

  assign upd_en     = fork_apply || rate0_apply;
  assign upd_start  = fork_apply ? 4'd0 : write_level;
  assign upd_target = op_reg[`BPB_SCD_OP_BETA_LEVEL];

endmodule
