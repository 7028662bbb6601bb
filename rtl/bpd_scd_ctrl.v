// Tree walk, pipeline control, path pointers and the leaf handshake of bpd_scd
//
// The walk keeps the operation being issued as the level it reads and the
// first leaf of the child it computes, and forms the next operation from the
// frozen descriptor while the current one issues: an f into the child, or,
// after a leaf or a rate-0 child, a g into the right sibling of the lowest
// left-child ancestor. Every chunk is registered (issue), computed and written
// (execute), and summed for rate-0 nodes (sum). After a leaf the walk waits
// for leaf_done, then copies the parents' level pointers into the new paths.
`include "bpd_defs.vh"

module bpd_scd_ctrl (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 dec_start,
    input  wire                                 dec_half,
    input  wire                                 dec_abort,
    output wire                                 dec_busy,
    output wire                                 fd_half,
    input  wire [             `BPD_NCODE_W-1:0] fd_ncode,
    input  wire [             `BPD_N_MAX - 1:0] fd_info,
    input  wire [             `BPD_N_MAX - 3:0] fd_r0,
    output wire                                 pass_begin,
    output wire                                 leaf_valid,
    output wire                                 leaf_info,
    input  wire                                 leaf_done,
    input  wire [`BPD_LIST_MAX*`BPD_PATH_W-1:0] fork_parent_flat,
    input  wire [            `BPD_LIST_MAX-1:0] path_active,
    output wire                                 r0_valid,
    output wire                                 pass_end,
    output wire                                 pass_abort,
    output wire [            `BPD_LIST_MAX-1:0] active,
    output wire                                 rd_half,
    output wire [             `BPD_NCODE_W-1:0] rd_ncode,
    output wire                                 iss_valid,
    output wire                                 iss_root,
    output wire [                          3:0] iss_level,
    output wire [                          3:0] iss_chunk,
    output wire [`BPD_LIST_MAX*`BPD_PATH_W-1:0] iss_ptr_flat,
    output wire                                 x_valid,
    output wire [                          3:0] x_level,
    output wire [                          3:0] x_chunk,
    output wire                                 x_is_g,
    output wire                                 x_fwd_a,
    output wire                                 x_fwd_b,
    output wire                                 s_valid,
    output wire                                 s_rate0,
    output wire                                 s_first,
    output wire [         `BPD_PE_PER_PATH-1:0] s_lane_mask,
    output wire                                 upd_en,
    output wire [`BPD_LIST_MAX*`BPD_PATH_W-1:0] upd_src_flat,
    output wire [                          3:0] upd_start,
    output wire [                          3:0] upd_target
);

  localparam PATHS = `BPD_LIST_MAX;
  localparam PW = `BPD_PATH_W;
  localparam PTR_W = 8 * PW;
  localparam POS_W = `BPD_N_W;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_LEAF = 2'd2;
  localparam [1:0] ST_END = 2'd3;

  // Rate-0 flag of the node of 2^level leaves that starts at leaf pos
  function r0_flag;
    input [`BPD_N_MAX-3:0] flags;
    input [3:0] level;
    input [POS_W-1:1] pos;
    begin
      case (level)
        4'd1: r0_flag = flags[{1'b0, pos[8:1]}];
        4'd2: r0_flag = flags[9'd256+{2'b0, pos[8:2]}];
        4'd3: r0_flag = flags[9'd384+{3'b0, pos[8:3]}];
        4'd4: r0_flag = flags[9'd448+{4'b0, pos[8:4]}];
        4'd5: r0_flag = flags[9'd480+{5'b0, pos[8:5]}];
        4'd6: r0_flag = flags[9'd496+{6'b0, pos[8:6]}];
        4'd7: r0_flag = flags[9'd504+{7'b0, pos[8:7]}];
        4'd8: r0_flag = flags[9'd508+{8'b0, pos[8]}];
        default: r0_flag = 1'b0;
      endcase
    end
  endfunction

  // Trailing zeros of a nonzero leaf count
  function [3:0] trailing_zeros;
    input [POS_W:0] value;
    integer n;
    begin
      trailing_zeros = 4'd9;
      for (n = POS_W - 1; n >= 0; n = n - 1) begin
        if (value[n]) begin
          trailing_zeros = n[3:0];
        end
      end
    end
  endfunction

  reg     [                 1:0] state_reg;
  reg     [                 1:0] state_next;
  reg                            busy_reg;
  reg                            busy_next;
  reg                            half_reg;
  reg     [    `BPD_NCODE_W-1:0] ncode_reg;
  reg                            abort_reg;
  reg                            abort_next;
  reg     [                 3:0] chunk_reg;
  reg     [                 3:0] chunk_next;
  reg                            load_op;
  reg     [           PTR_W-1:0] ptr_reg         [0:PATHS-1];
  reg     [           PATHS-1:0] active_reg;
  reg                            pass_begin_reg;
  reg                            pass_end_reg;
  reg                            pass_end_next;
  reg                            pass_abort_reg;
  reg                            pass_abort_next;
  reg                            leaf_valid_reg;
  reg                            leaf_wait_reg;
  reg                            leaf_info_reg;
  reg                            r0_valid_reg;

  // Operation being issued
  reg     [                 3:0] op_level_reg;
  reg     [           POS_W-1:0] op_pos_reg;
  reg     [             POS_W:0] op_end_reg;
  reg                            op_is_g_reg;
  reg                            op_leaf_reg;
  reg                            op_info_reg;
  reg                            op_rate0_reg;

  reg                            x_valid_reg;
  reg     [                 3:0] x_level_reg;
  reg     [                 3:0] x_chunk_reg;
  reg                            x_is_g_reg;
  reg                            x_fwd_a_reg;
  reg                            x_fwd_b_reg;
  reg                            x_rate0_reg;
  reg                            x_leaf_reg;
  reg                            x_info_reg;
  reg                            x_first_reg;
  reg                            x_last_reg;

  reg                            s_valid_reg;
  reg     [`BPD_PE_PER_PATH-1:1] s_lane_mask_reg;
  reg                            s_rate0_reg;
  reg                            s_first_reg;
  reg                            s_last_reg;

  wire                           idle;
  wire    [    `BPD_NCODE_W-1:0] walk_ncode;
  wire    [                 3:0] root_level;
  wire    [             POS_W:0] code_length;
  wire    [                 3:0] child_level;
  wire    [                 3:0] write_level;
  wire    [                 2:0] read_slot;
  wire                           terminal;
  wire    [                 3:0] up_level;
  wire                           walk_last;
  reg     [                 3:0] last_chunk;
  wire                           chunk_done;
  wire                           issue;
  wire                           leaf_accept;
  wire                           abort_any;
  wire                           quiet;
  wire                           fork_apply;
  wire                           rate0_apply;
  reg     [`BPD_PE_PER_PATH-1:1] lane_mask;

  // Next operation
  reg     [                 3:0] next_level;
  reg     [           POS_W-1:0] next_op_pos;
  reg                            next_is_g;
  reg     [             POS_W:0] next_end;
  reg                            next_leaf;
  reg                            next_info;
  reg                            next_rate0;
  // Levels 0 and 9 to 15 have no rate-0 flag and read zero
  wire    [                15:0] rate0_at_end;
  wire    [                15:0] rate0_at_pos;

  integer                        path;

  // Walk position
  assign idle = (state_reg == ST_IDLE);
  assign walk_ncode = idle ? fd_ncode : ncode_reg;
  assign root_level = 4'd7 + {2'b00, walk_ncode};
  assign code_length = {{POS_W{1'b0}}, 1'b1} << root_level;
  assign child_level = op_level_reg - 4'd1;
  assign write_level = child_level;
  assign read_slot = op_level_reg[2:0] - 3'd1;
  assign terminal = op_leaf_reg || op_rate0_reg;
  assign up_level = trailing_zeros(op_end_reg);
  assign walk_last = (op_end_reg == code_length);

  // Rate-0 flags of the nodes of every level that start at the end of the
  // current child or at its first leaf, looked up side by side so that the
  // level only selects among them
  genvar level;
  generate
    for (level = 0; level < 16; level = level + 1) begin : g_rate0
      if (level >= 1 && level <= 8) begin : g_flag
        assign rate0_at_end[level] = r0_flag(fd_r0, level, op_end_reg[POS_W-1:1]);
        assign rate0_at_pos[level] = r0_flag(fd_r0, level, op_pos_reg[POS_W-1:1]);
      end else begin : g_none
        assign rate0_at_end[level] = 1'b0;
        assign rate0_at_pos[level] = 1'b0;
      end
    end
  endgenerate

  // Next operation, with the end of its child (first leaf plus width)
  always @(*) begin
    if (idle) begin
      next_level  = root_level;
      next_op_pos = {POS_W{1'b0}};
      next_is_g   = 1'b0;
      next_end    = code_length >> 1;
      next_leaf   = 1'b0;
      next_info   = 1'b0;
      next_rate0  = r0_flag(fd_r0, root_level - 4'd1, {(POS_W - 1) {1'b0}});
    end else if (terminal) begin
      next_level  = up_level + 4'd1;
      next_op_pos = op_end_reg[POS_W-1:0];
      next_is_g   = 1'b1;
      next_end    = op_end_reg + ({{POS_W{1'b0}}, 1'b1} << up_level);
      next_leaf   = (up_level == 4'd0);
      next_info   = fd_info[op_end_reg[POS_W-1:0]];
      next_rate0  = (up_level != 4'd0) && (up_level <= 4'd8) && rate0_at_end[up_level];
    end else begin
      next_level  = op_level_reg - 4'd1;
      next_op_pos = op_pos_reg;
      next_is_g   = 1'b0;
      next_end    = {1'b0, op_pos_reg} + ({{POS_W{1'b0}}, 1'b1} << (op_level_reg - 4'd2));
      next_leaf   = (op_level_reg == 4'd2);
      next_info   = fd_info[op_pos_reg];
      next_rate0  = (op_level_reg >= 4'd3) && rate0_at_pos[op_level_reg-4'd2];
    end
  end

  always @(*) begin
    case (op_level_reg)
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
  assign rate0_apply = issue && chunk_done && op_rate0_reg;

  // The walk stops once no leaf is waiting for its answer and the pipeline
  // holds no chunk that could still raise an event.
  assign quiet = !x_valid_reg && !s_valid_reg && !r0_valid_reg && !leaf_valid_reg &&
      (!leaf_wait_reg || leaf_done);

  // Walk
  always @(*) begin
    state_next      = state_reg;
    busy_next       = busy_reg;
    abort_next      = abort_reg;
    chunk_next      = chunk_reg;
    load_op         = 1'b0;
    pass_end_next   = 1'b0;
    pass_abort_next = 1'b0;
    case (state_reg)
      ST_IDLE: begin
        if (dec_start) begin
          state_next = ST_RUN;
          busy_next  = 1'b1;
          abort_next = dec_abort;
          chunk_next = 4'd0;
          load_op    = 1'b1;
        end
      end
      ST_RUN, ST_LEAF: begin
        if (dec_abort) begin
          abort_next = 1'b1;
        end
        if (abort_reg) begin
          if (quiet) begin
            state_next      = ST_IDLE;
            busy_next       = 1'b0;
            abort_next      = 1'b0;
            pass_abort_next = 1'b1;
          end
        end else if (issue) begin
          if (!chunk_done) begin
            chunk_next = chunk_reg + 4'd1;
          end else if (op_leaf_reg) begin
            state_next = ST_LEAF;
          end else if (op_rate0_reg && walk_last) begin
            state_next = ST_END;
          end else begin
            chunk_next = 4'd0;
            load_op    = 1'b1;
          end
        end else if (leaf_accept) begin
          if (walk_last) begin
            state_next = ST_END;
          end else begin
            state_next = ST_RUN;
            chunk_next = 4'd0;
            load_op    = 1'b1;
          end
        end
      end
      default: begin
        // The last rate-0 sum must reach the metrics before pass_end.
        if (quiet) begin
          state_next      = ST_IDLE;
          busy_next       = 1'b0;
          abort_next      = 1'b0;
          pass_end_next   = !abort_any;
          pass_abort_next = abort_any;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      busy_reg       <= 1'b0;
      abort_reg      <= 1'b0;
      chunk_reg      <= 4'd0;
      half_reg       <= 1'b0;
      ncode_reg      <= `BPD_NCODE_512;
      pass_end_reg   <= 1'b0;
      pass_abort_reg <= 1'b0;
      op_level_reg   <= 4'd0;
      op_pos_reg     <= {POS_W{1'b0}};
      op_end_reg     <= {(POS_W + 1) {1'b0}};
      op_is_g_reg    <= 1'b0;
      op_leaf_reg    <= 1'b0;
      op_info_reg    <= 1'b0;
      op_rate0_reg   <= 1'b0;
    end else begin
      state_reg      <= state_next;
      busy_reg       <= busy_next;
      abort_reg      <= abort_next;
      chunk_reg      <= chunk_next;
      pass_end_reg   <= pass_end_next;
      pass_abort_reg <= pass_abort_next;
      if (idle && dec_start) begin
        half_reg  <= dec_half;
        ncode_reg <= fd_ncode;
      end
      if (load_op) begin
        op_level_reg <= next_level;
        op_pos_reg   <= next_op_pos;
        op_end_reg   <= next_end;
        op_is_g_reg  <= next_is_g;
        op_leaf_reg  <= next_leaf;
        op_info_reg  <= next_info && next_leaf;
        op_rate0_reg <= next_rate0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_begin_reg <= 1'b0;
    end else begin
      pass_begin_reg <= idle && dec_start;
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
    end else if (idle && dec_start) begin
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
      assign iss_ptr_flat[p*PW+:PW] = iss_root ? {PW{1'b0}} : ptr_reg[p][read_slot*PW+:PW];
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

  // An f reads the node its predecessor has just produced, so a node of one
  // chunk comes from the result register, and the upper half of a node of
  // two chunks too.
  always @(posedge clk) begin
    if (issue) begin
      x_level_reg <= op_level_reg;
      x_chunk_reg <= chunk_reg;
      x_is_g_reg  <= op_is_g_reg;
      x_fwd_a_reg <= !op_is_g_reg && (op_level_reg <= 4'd4);
      x_fwd_b_reg <= !op_is_g_reg && (op_level_reg <= 4'd5);
      x_rate0_reg <= op_rate0_reg;
      x_leaf_reg  <= op_leaf_reg;
      x_info_reg  <= op_info_reg;
      x_first_reg <= (chunk_reg == 4'd0);
      x_last_reg  <= chunk_done;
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
      leaf_info_reg  <= 1'b0;
    end else begin
      leaf_valid_reg <= x_valid_reg && x_leaf_reg && !abort_any;
      r0_valid_reg   <= s_valid_reg && s_rate0_reg && s_last_reg && !abort_any;
      if (leaf_valid_reg) begin
        leaf_wait_reg <= 1'b1;
      end else if (leaf_wait_reg && leaf_done) begin
        leaf_wait_reg <= 1'b0;
      end
      if (x_valid_reg && x_leaf_reg) begin
        leaf_info_reg <= x_info_reg;
      end
    end
  end

  // Outputs
  assign dec_busy    = busy_reg;
  assign fd_half     = idle ? dec_half : half_reg;
  assign pass_begin  = pass_begin_reg;
  assign leaf_valid  = leaf_valid_reg;
  assign leaf_info   = leaf_info_reg;
  assign r0_valid    = r0_valid_reg;
  assign pass_end    = pass_end_reg;
  assign pass_abort  = pass_abort_reg;
  assign active      = active_reg;
  assign rd_half     = half_reg;
  assign rd_ncode    = ncode_reg;

  assign iss_valid   = issue;
  assign iss_root    = (op_level_reg == 4'd7 + {2'b00, ncode_reg});
  assign iss_level   = op_level_reg;
  assign iss_chunk   = chunk_reg;

  assign x_valid     = x_valid_reg;
  assign x_level     = x_level_reg;
  assign x_chunk     = x_chunk_reg;
  assign x_is_g      = x_is_g_reg;
  assign x_fwd_a     = x_fwd_a_reg;
  assign x_fwd_b     = x_fwd_b_reg;

  assign s_valid     = s_valid_reg;
  assign s_rate0     = s_rate0_reg;
  assign s_first     = s_first_reg;
  assign s_lane_mask = {s_lane_mask_reg, 1'b1};

  // Partial-sum updates: a leaf answer with the parents as sources, or the
  // last chunk of a rate-0 node with every path as its own source. Both land
  // at the level of the next node of the walk.
  genvar q;
  generate
    for (q = 0; q < PATHS; q = q + 1) begin : g_src
      assign upd_src_flat[q*PW+:PW] = fork_apply ? fork_parent_flat[q*PW+:PW] : q[PW-1:0];
    end
  endgenerate

  assign upd_en     = fork_apply || rate0_apply;
  assign upd_start  = fork_apply ? 4'd0 : write_level;
  assign upd_target = up_level;

endmodule
