// Result order and cancel properties of the formal proof, for simulation

`include "bpd_defs.vh"

module bpd_core_formal_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    ld_done,
    input logic [   `BPD_JD_W-1:0] ld_jd,
    input logic                    cancel_valid,
    input logic [`BPD_NUM_OCC-1:0] cancel_occ,
    input logic                    drop_valid,
    input logic [  `BPD_OCC_W-1:0] drop_slot,
    input logic                    res_valid,
    input logic                    res_ready,
    input logic [   `BPD_JD_W-1:0] res_jd,
    input logic [  `BPD_RES_W-1:0] res_data,
    // internal state
    input logic [             1:0] half_state0,
    input logic [             1:0] half_state1,
    input logic [   `BPD_JD_W-1:0] half_jd0,
    input logic [   `BPD_JD_W-1:0] half_jd1,
    input logic [             1:0] half_cancel,
    input logic                    newest,
    input logic                    run_active,
    input logic                    run_half,
    input logic                    run_cancel,
    input logic                    run_aborted,
    input logic                    dec_busy,
    input logic [             1:0] walk_state,
    input logic                    walk_execute,
    input logic                    walk_execute_leaf,
    input logic                    walk_sum,
    input logic                    walk_rate0,
    input logic                    walk_abort,
    input logic                    walk_leaf_valid,
    input logic                    walk_leaf_wait,
    input logic                    walk_pass_end,
    input logic                    walk_pass_abort,
    input logic                    list_fork,
    input logic                    list_leaf_done,
    input logic                    list_selecting
);

  // Two halves and the result register hold at most three jobs
  localparam int DEPTH = 3;
  localparam int COUNT_W = 2;
  // The specification's 32 cycles from the CMD write. With the write in cycle
  // W, bpd_seq raises cancel_valid in W + 2 and the age is 0 in W + 3, so age
  // 29 is cycle W + 32.
  localparam int STOP_CYCLES = 29;
  // A stopped decode is gone three cycles later: its abort is registered, a
  // loaded half may drop first, and its result shows in the next cycle.
  localparam int LEAVE_CYCLES = STOP_CYCLES + 3;
  localparam int AGE_W = 6;
  localparam logic [`BPD_RES_W-1:0] CANCELLED_RESULT = `BPD_RES_W'(1) << `BPD_RES_CANCELLED;

  // Checks start at the first reset, because the state before it is random
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT
  logic off;

  assign off = rst_n !== 1'b1 || !reset_seen;

  always @(posedge clk) if (rst_n === 1'b0) reset_seen <= 1'b1;

  // Jobs loaded and neither answered nor dropped, oldest first, with the
  // cycles since each was cancelled
  logic [  `BPD_JD_W-1:0] queue_jd       [DEPTH];
  logic [      DEPTH-1:0] queue_cancel;
  logic [      AGE_W-1:0] queue_age      [DEPTH];
  logic [    COUNT_W-1:0] count;
  logic                   held;
  logic                   answer;
  logic                   run_cancel_ref;
  logic [      AGE_W-1:0] run_age;
  logic                   head_cancel;
  logic [  `BPD_JD_W-1:0] head_jd;
  logic                   overflow;
  logic                   drop_found;
  logic [    COUNT_W-1:0] drop_index;
  logic                   late;

  // A result is new when the register was empty or was taken in the cycle before
  assign answer = res_valid && !held;
  assign head_cancel = count != '0 && queue_cancel[0];
  assign head_jd = queue_jd[0];

  // A running job is the oldest one that has no result yet
  assign run_cancel_ref = queue_cancel[answer];
  assign run_age = queue_age[answer];

  // A drop takes the newest cancelled job of its slot, never the one answered
  // in the same cycle
  always_comb begin
    drop_found = 1'b0;
    drop_index = '0;
    late = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (i < int'(count) && !(answer && i == 0) && queue_cancel[i] &&
          queue_jd[i][`BPD_JD_OCC] == drop_slot) begin
        drop_found = 1'b1;
        drop_index = COUNT_W'(i);
      end
      if (i < int'(count) && queue_cancel[i] && queue_age[i] > AGE_W'(LEAVE_CYCLES)) late = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count        <= '0;
      queue_cancel <= '0;
      held         <= 1'b0;
      overflow     <= 1'b0;
    end else begin
      automatic logic [`BPD_JD_W-1:0] jds[DEPTH];
      automatic logic [DEPTH-1:0] cancels;
      automatic logic [AGE_W-1:0] ages[DEPTH];
      automatic int n;
      jds = queue_jd;
      cancels = queue_cancel;
      ages = queue_age;
      n = int'(count);
      for (int i = 0; i < DEPTH; i++) begin
        if (i < n && cancels[i] && ages[i] != '1) ages[i] = ages[i] + 1'b1;
        if (cancel_valid && i < n && cancel_occ[jds[i][`BPD_JD_OCC]]) cancels[i] = 1'b1;
      end
      // The dropped job leaves first, as it is never the answered one
      if (drop_valid && drop_found) begin
        for (int i = 0; i < DEPTH - 1; i++) begin
          if (i >= int'(drop_index)) begin
            jds[i] = jds[i+1];
            cancels[i] = cancels[i+1];
            ages[i] = ages[i+1];
          end
        end
        cancels[DEPTH-1] = 1'b0;
        n = n - 1;
      end
      if (answer && n != 0) begin
        for (int i = 0; i < DEPTH - 1; i++) begin
          jds[i] = jds[i+1];
          cancels[i] = cancels[i+1];
          ages[i] = ages[i+1];
        end
        cancels[DEPTH-1] = 1'b0;
        n = n - 1;
      end
      if (ld_done) begin
        if (n == DEPTH) begin
          overflow <= 1'b1;
        end else begin
          jds[n] = ld_jd;
          cancels[n] = cancel_valid && cancel_occ[ld_jd[`BPD_JD_OCC]];
          ages[n] = '0;
          n = n + 1;
        end
      end
      queue_jd     <= jds;
      queue_cancel <= cancels;
      queue_age    <= ages;
      count        <= COUNT_W'(n);
      held         <= res_valid && !res_ready;
    end
  end

  // verilog_format: off
  a_depth: assert property (@(posedge clk) disable iff (off) !overflow)
    else $error("%m: more than %0d jobs loaded and not answered", DEPTH);

  a_answer_job: assert property (@(posedge clk) disable iff (off) !answer || count != '0)
    else $error("%m: result with no job loaded");

  a_load_order: assert property (@(posedge clk) disable iff (off) !answer || res_jd == head_jd)
    else $error("%m: result is not that of the oldest job not answered");

  a_cancel_result: assert property (@(posedge clk) disable iff (off)
      !answer || res_data[`BPD_RES_CANCELLED] == head_cancel &&
          (!head_cancel || res_data == CANCELLED_RESULT))
    else $error("%m: result CANCELLED %b for a job %s cancelled, data %h",
        res_data[`BPD_RES_CANCELLED], head_cancel ? "that was" : "that was not", res_data);

  a_cancel_stop: assert property (@(posedge clk) disable iff (off)
      !(run_active && dec_busy && run_cancel_ref && run_age >= AGE_W'(STOP_CYCLES)))
    else $error("%m: cancelled decode still running after %0d cycles", run_age);

  // Whatever the consumer does, a cancelled job is answered or dropped soon
  // after a decode would have stopped
  a_cancel_leave: assert property (@(posedge clk) disable iff (off) !late)
    else $error("%m: cancelled job neither answered nor dropped after %0d cycles", LEAVE_CYCLES);

  a_drop_job: assert property (@(posedge clk) disable iff (off) !drop_valid || drop_found)
    else $error("%m: drop of slot %0d without a cancelled job of it", drop_slot);

  // Halves and the result register against the reference, the invariant of
  // the proof. Queue entries past the new result are the halves, a running
  // half first.
  localparam logic [1:0] HALF_FREE = 2'd0;
  localparam logic [1:0] HALF_LOADED = 2'd1;
  localparam logic [1:0] HALF_RUN = 2'd2;

  logic [1:0] half_state[2];
  logic [1:0] taken;
  logic       older;
  logic       queue_ok;
  logic       run_ok;
  logic       walk_ok;
  logic [1:0] leaf_flight;

  // One leaf at most is on its way to the list, and only while the walk waits for it
  localparam logic [1:0] WALK_LEAF = 2'd2;

  assign leaf_flight = 2'(walk_execute && walk_execute_leaf) + 2'(walk_leaf_valid) +
      2'(walk_leaf_wait);

  always_comb begin
    automatic int first = int'(answer);
    half_state[0] = half_state0;
    half_state[1] = half_state1;
    for (int h = 0; h < 2; h++) taken[h] = half_state[h] != HALF_FREE;
    older = half_state[1] == HALF_RUN || half_state[0] != HALF_RUN && taken == 2'b11 && !newest ||
        taken == 2'b10;
    queue_ok = half_state0 != 2'd3 && half_state1 != 2'd3 &&
        !(half_state0 == HALF_RUN && half_state1 == HALF_RUN) &&
        int'(count) == int'(taken[0]) + int'(taken[1]) + first;
    // A job counts its age only from its cancel
    for (int i = 0; i < DEPTH; i++) begin
      if (i < int'(count) && !queue_cancel[i] && queue_age[i] != '0) queue_ok = 1'b0;
    end
    if (answer) begin
      queue_ok = queue_ok && queue_jd[0] == res_jd &&
          queue_cancel[0] == res_data[`BPD_RES_CANCELLED];
    end
    for (int i = 0; i < 2; i++) begin
      automatic logic h = older ^ logic'(i);
      if (first + i < DEPTH && int'(taken[0]) + int'(taken[1]) > i) begin
        queue_ok = queue_ok && queue_jd[first+i] == (h ? half_jd1 : half_jd0) &&
            queue_cancel[first+i] == half_cancel[h];
      end
    end
    run_ok = run_active == (half_state0 == HALF_RUN || half_state1 == HALF_RUN) &&
        (!run_active || half_state[run_half] == HALF_RUN &&
            (!half_cancel[run_half] || run_cancel) && (!run_cancel || half_cancel[run_half]) &&
            (!run_aborted || run_cancel));
    // The walk and the list always answer: a leaf in wait has its answer on
    // the way, and a run whose walk has ended has its pass event or its
    // selection under way.
    walk_ok = (!walk_leaf_wait || list_leaf_done || list_fork) &&
        (!list_fork || walk_leaf_wait) && (!list_leaf_done || walk_leaf_wait) &&
        (!walk_leaf_valid || !walk_leaf_wait) &&
        (run_active ? dec_busy || walk_pass_end || walk_pass_abort || run_aborted ||
             list_selecting : !dec_busy && !walk_pass_end && !walk_pass_abort &&
             !list_selecting && !walk_leaf_wait && !walk_leaf_valid) &&
        (!walk_abort || run_cancel) && (!walk_pass_abort || run_cancel) &&
        dec_busy == (walk_state != 2'd0) &&
        !(list_selecting && (dec_busy || walk_pass_abort || run_aborted)) && (!(walk_pass_end || walk_pass_abort) || !dec_busy) &&
        (dec_busy || !walk_execute && !walk_sum && !walk_rate0 && !walk_leaf_valid &&
            !walk_leaf_wait && !walk_abort) &&
        (walk_state == WALK_LEAF ? leaf_flight <= 2'd1 && (walk_abort || leaf_flight == 2'd1) :
             leaf_flight == 2'd0);
  end

  a_state: assert property (@(posedge clk) disable iff (off) queue_ok && run_ok && walk_ok)
    else $error("%m: halves, result register or walk differ from the reference");
  // verilog_format: on

endmodule

bind bpd_core bpd_core_formal_chk u_formal_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .ld_done     (ld_done),
    .ld_jd       (ld_jd),
    .cancel_valid(cancel_valid),
    .cancel_occ  (cancel_occ),
    .drop_valid  (drop_valid),
    .drop_slot   (drop_slot),
    .res_valid   (res_valid),
    .res_ready   (res_ready),
    .res_jd      (res_jd),
    .res_data    (res_data),
    .half_state0    (state_reg[0]),
    .half_state1    (state_reg[1]),
    .half_jd0       (jd_reg[0]),
    .half_jd1       (jd_reg[1]),
    .half_cancel    (cancel_reg),
    .newest         (newest_reg),
    .run_active     (run_active_reg),
    .run_half       (run_half_reg),
    .run_cancel     (run_cancel_reg),
    .run_aborted    (run_aborted_reg),
    .dec_busy       (dec_busy),
    .walk_state     (u_scd.u_ctrl.state_reg),
    .walk_execute   (u_scd.u_ctrl.x_valid_reg),
    .walk_execute_leaf(u_scd.u_ctrl.x_leaf_reg),
    .walk_sum       (u_scd.u_ctrl.s_valid_reg),
    .walk_rate0     (u_scd.u_ctrl.r0_valid_reg),
    .walk_abort     (u_scd.u_ctrl.abort_reg),
    .walk_leaf_valid(u_scd.u_ctrl.leaf_valid_reg),
    .walk_leaf_wait (u_scd.u_ctrl.leaf_wait_reg),
    .walk_pass_end  (pass_end),
    .walk_pass_abort(pass_abort),
    .list_fork      (u_list.fork_valid_reg),
    .list_leaf_done (leaf_done),
    .list_selecting (sel_busy)
);
