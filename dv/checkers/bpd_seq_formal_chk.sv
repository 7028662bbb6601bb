// Buffer and slot release properties of the formal proof, for simulation

`include "bpd_defs.vh"

module bpd_seq_formal_chk (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                occ_start,
    input logic [              `BPD_OCC_W-1:0] occ_start_slot,
    input logic                                occ_start_buf,
    input logic                                occ_end,
    input logic [              `BPD_OCC_W-1:0] occ_end_slot,
    input logic [              `BPD_MAL_W-1:0] occ_end_reason,
    input logic                                occ_end_aborted,
    input logic [       `BPD_NUM_CCE_BUFS-1:0] buf_release,
    input logic [ `BPD_NUM_OCC*`BPD_OS_W-1:0] os_flat,
    input logic                                abort_valid,
    input logic [              `BPD_CTX_W-1:0] abort_ctx,
    input logic [            `BPD_NUM_OCC-1:0] occ_release,
    input logic                                exp_done,
    input logic                                exp_done_buf,
    input logic [          `BPD_JOB_CNT_W-1:0] exp_jobs,
    input logic                                job_rd_buf,
    input logic                                fe_start,
    input logic [               `BPD_JD_W-1:0] fe_jd,
    input logic                                fz_done,
    input logic                                rr_done,
    input logic [          `BPD_NUM_CORES-1:0] ld_done,
    input logic [          `BPD_NUM_CORES-1:0] core_drop,
    input logic [`BPD_NUM_CORES*`BPD_OCC_W-1:0] core_drop_slot_flat,
    input logic                                job_done,
    input logic [              `BPD_OCC_W-1:0] job_done_slot,
    input logic                                rec_sent,
    input logic [              `BPD_OCC_W-1:0] rec_sent_slot,
    // internal state
    input logic [            `BPD_NUM_OCC-1:0] active_state,
    input logic [            `BPD_NUM_OCC-1:0] ended_state,
    input logic [            `BPD_NUM_OCC-1:0] malformed_state,
    input logic [            `BPD_NUM_OCC-1:0] aborted_state,
    input logic [            `BPD_NUM_OCC-1:0] expanded_state,
    input logic [            `BPD_NUM_OCC-1:0] recorded_state,
    input logic [            `BPD_NUM_OCC-1:0] buf_held_state,
    input logic [            `BPD_NUM_OCC-1:0] buf_state,
    input logic [`BPD_NUM_OCC*`BPD_JOB_CNT_W-1:0] jobs_flat,
    input logic [`BPD_NUM_OCC*`BPD_JOB_CNT_W-1:0] issued_flat,
    input logic [`BPD_NUM_OCC*`BPD_JOB_CNT_W-1:0] outstanding_flat,
    input logic                                fe_busy_state,
    input logic [              `BPD_OCC_W-1:0] fe_slot_state,
    input logic                                fz_seen_state,
    input logic                                rr_seen_state,
    input logic [`BPD_NUM_OCC*`BPD_NUM_OCC-1:0] older_state,
    input logic                                abort_state,
    input logic [              `BPD_CTX_W-1:0] abort_ctx_state
);

  localparam int SLOTS = `BPD_NUM_OCC;
  localparam int BUFS = `BPD_NUM_CCE_BUFS;
  localparam int CNT_W = `BPD_JOB_CNT_W;
  localparam int OCC_W = `BPD_OCC_W;

  // Checks start at the first reset, because the state before it is random
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT
  logic off;

  assign off = rst_n !== 1'b1 || !reset_seen;

  always @(posedge clk) if (rst_n === 1'b0) reset_seen <= 1'b1;

  // Occasions by slot
  logic [SLOTS-1:0] live;
  logic [SLOTS-1:0] ended;
  logic [SLOTS-1:0] malformed;
  logic [SLOTS-1:0] aborted;
  logic [SLOTS-1:0] expanded;
  logic [SLOTS-1:0] recorded;
  logic [SLOTS-1:0] slot_buf;
  logic [CNT_W-1:0] jobs      [SLOTS];
  logic [CNT_W-1:0] issued    [SLOTS];
  logic [CNT_W-1:0] in_cores  [SLOTS];

  // Buffers and their owners
  logic [ BUFS-1:0] held;
  logic [OCC_W-1:0] owner     [ BUFS];

  // Front-end job
  logic             fe_busy;
  logic             fz_seen;
  logic             rr_seen;
  logic [OCC_W-1:0] fe_slot;
  logic             fe_buf;
  logic             rd_buf_last;
  logic             started_last;
  logic [OCC_W-1:0] started_slot;
  logic             fe_finish;

  // Abort, taken one cycle after the CMD write
  logic             abort_last;
  logic [`BPD_CTX_W-1:0] abort_ctx_last;
  logic [SLOTS-1:0] abort_hit;
  logic [SLOTS-1:0] aborted_now;

  assign fe_finish = fe_busy && (fz_seen || fz_done) && (rr_seen || rr_done);

  // Jobs of a slot that the cores drop in this cycle
  function automatic logic [CNT_W-1:0] dropped(int slot);
    dropped = '0;
    for (int c = 0; c < `BPD_NUM_CORES; c++) begin
      if (core_drop[c] && core_drop_slot_flat[c*OCC_W+:OCC_W] == slot) dropped = dropped + 1'b1;
    end
  endfunction

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      abort_hit[s] = abort_last && live[s] && !recorded[s] &&
          os_flat[s*`BPD_OS_W+:`BPD_CTX_W] == abort_ctx_last;
    end
    aborted_now = aborted | abort_hit;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live       <= '0;
      ended      <= '0;
      malformed  <= '0;
      aborted    <= '0;
      expanded   <= '0;
      recorded   <= '0;
      held       <= '0;
      fe_busy    <= 1'b0;
      fe_slot    <= '0;
      fz_seen    <= 1'b0;
      rr_seen    <= 1'b0;
      abort_last <= 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        jobs[s]     <= '0;
        issued[s]   <= '0;
        in_cores[s] <= '0;
      end
    end else begin
      abort_last <= abort_valid;
      for (int s = 0; s < SLOTS; s++) begin
        if (occ_start && occ_start_slot == s) begin
          live[s]      <= 1'b1;
          ended[s]     <= 1'b0;
          malformed[s] <= 1'b0;
          aborted[s]   <= 1'b0;
          expanded[s]  <= 1'b0;
          recorded[s]  <= 1'b0;
          slot_buf[s]  <= occ_start_buf;
          jobs[s]      <= '0;
          issued[s]    <= '0;
        end else begin
          if (occ_release[s]) live[s] <= 1'b0;
          if (abort_hit[s]) aborted[s] <= 1'b1;
          if (occ_end && occ_end_slot == s && live[s]) begin
            ended[s] <= 1'b1;
            if (!occ_end_aborted && occ_end_reason != `BPD_MAL_NONE) malformed[s] <= 1'b1;
          end
          if (exp_done && live[s] && !expanded[s] && slot_buf[s] == exp_done_buf &&
              held[exp_done_buf] && owner[exp_done_buf] == s) begin
            expanded[s] <= 1'b1;
            jobs[s]     <= exp_jobs;
          end
          if (fe_start && fe_jd[`BPD_JD_OCC] == s) issued[s] <= issued[s] + 1'b1;
          if (rec_sent && rec_sent_slot == s) recorded[s] <= 1'b1;
        end
        in_cores[s] <= in_cores[s] + CNT_W'(ld_done != '0 && fe_slot == s) -
            CNT_W'(job_done && job_done_slot == s) - dropped(s);
      end
      for (int b = 0; b < BUFS; b++) begin
        if (occ_start && occ_start_buf == b) begin
          held[b]  <= 1'b1;
          owner[b] <= occ_start_slot;
        end else if (buf_release[b]) begin
          held[b] <= 1'b0;
        end
      end
      if (fe_start) begin
        fe_busy <= 1'b1;
        fz_seen <= 1'b0;
        rr_seen <= 1'b0;
        fe_slot <= fe_jd[`BPD_JD_OCC];
        fe_buf  <= rd_buf_last;
      end else if (fe_finish) begin
        fe_busy <= 1'b0;
      end else begin
        if (fz_done) fz_seen <= 1'b1;
        if (rr_done) rr_seen <= 1'b1;
      end
    end
    abort_ctx_last <= abort_ctx;
    rd_buf_last    <= job_rd_buf;
    started_last   <= rst_n && occ_start;
    started_slot   <= occ_start_slot;
  end

  // No read of a buffer can remain once its occasion has passed tlast and is
  // malformed, aborted, or has issued all its jobs and its front-end job has
  // finished reading.
  logic [BUFS-1:0] reading;
  logic [BUFS-1:0] read_over;
  logic [BUFS-1:0] read_over_last;
  logic [BUFS-1:0] release_wait;

  always_comb begin
    for (int b = 0; b < BUFS; b++) begin
      automatic logic [OCC_W-1:0] o = owner[b];
      reading[b] = fe_busy && fe_buf == b && !rr_seen;
      read_over[b] = held[b] && live[o] && slot_buf[o] == b && ended[o] && !reading[b] &&
          (malformed[o] || aborted_now[o] || expanded[o] && issued[o] == jobs[o]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_over_last <= '0;
      release_wait   <= '0;
    end else begin
      read_over_last <= read_over;
      release_wait   <= read_over & ~buf_release;
    end
  end

  // Jobs of a slot in the front end, on the way to a core, or in the cores
  // and bpd_post
  logic [SLOTS-1:0] slot_quiet;
  logic [SLOTS-1:0] slot_done;
  logic [SLOTS-1:0] slot_wait;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_quiet[s] = in_cores[s] == '0 && !(fe_busy && fe_slot == s) &&
          !(ld_done != '0 && fe_slot == s);
      for (int b = 0; b < BUFS; b++) begin
        if (held[b] && owner[b] == s) slot_quiet[s] = 1'b0;
      end
      slot_done[s] = live[s] && ended[s] && recorded[s] && slot_quiet[s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) slot_wait <= '0;
    else slot_wait <= slot_done & ~occ_release;
  end

  // A job starts only for the occasion that owns the buffer it reads, and
  // only for a job that its occasion still has
  logic             issue_ok;
  logic [OCC_W-1:0] issue_slot;

  always_comb begin
    issue_slot = fe_jd[`BPD_JD_OCC];
    issue_ok = held[rd_buf_last] && owner[rd_buf_last] == issue_slot && ended[issue_slot] &&
        expanded[issue_slot] && !malformed[issue_slot] && !aborted[issue_slot] &&
        issued[issue_slot] < jobs[issue_slot];
  end

  // verilog_format: off
  for (genvar b = 0; b < BUFS; b++) begin : g_buf
    a_release_once: assert property (@(posedge clk) disable iff (off)
        !buf_release[b] || held[b] && read_over_last[b])
      else $error("%m: buffer %0d released while free or while a read can remain", b);

    a_release_bound: assert property (@(posedge clk) disable iff (off)
        !(release_wait[b] && read_over[b]) || buf_release[b])
      else $error("%m: buffer %0d not released although no read can remain", b);
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    a_slot_release: assert property (@(posedge clk) disable iff (off)
        !occ_release[s] || live[s] && ended[s] && recorded[s] && slot_quiet[s])
      else $error("%m: slot %0d freed before its tlast, its record or its last job", s);

    a_slot_bound: assert property (@(posedge clk) disable iff (off)
        !(slot_wait[s] && slot_done[s]) || occ_release[s])
      else $error("%m: slot %0d not freed after its tlast, its record and its last job", s);
  end

  a_start_free: assert property (@(posedge clk) disable iff (off)
      !occ_start || !held[occ_start_buf] && !live[occ_start_slot])
    else $error("%m: occasion started in an owned buffer or slot");

  a_issue_owner: assert property (@(posedge clk) disable iff (off) !fe_start || issue_ok)
    else $error("%m: job started for a buffer its occasion does not own, or past its last job");

  // Slot and front-end state against the reference, the invariant of the proof
  logic             state_ok;
  logic [SLOTS-1:0] slot_ok;

  always_comb begin
    state_ok = active_state == (live & ~occ_release) && abort_state == abort_last &&
        (!abort_last || abort_ctx_state == abort_ctx_last) &&
        fe_busy_state == (fe_busy || fe_start) &&
        fe_slot_state == fe_jd[`BPD_JD_OCC] &&
        (fe_start || fe_slot_state == fe_slot) &&
        (!fe_busy || fe_start || fz_seen_state == fz_seen && rr_seen_state == rr_seen) &&
        (ld_done == '0 || !fe_busy_state);
    if (fe_busy) begin
      state_ok = state_ok && (rr_seen || held[fe_buf] && owner[fe_buf] == fe_slot) &&
          live[fe_slot] && slot_buf[fe_slot] == fe_buf && ended[fe_slot] && expanded[fe_slot] && !malformed[fe_slot] && issued[fe_slot] != '0;
    end
    // The age matrix orders the live slots
    for (int i = 0; i < SLOTS; i++) begin
      for (int k = 0; k < SLOTS; k++) begin
        if (i != k && live[i] && live[k]) begin
          state_ok = state_ok && older_state[i*SLOTS+k] != older_state[k*SLOTS+i];
          for (int j = 0; j < SLOTS; j++) begin
            if (j != i && j != k && live[j] && older_state[i*SLOTS+j] && older_state[j*SLOTS+k]) begin
              state_ok = state_ok && older_state[i*SLOTS+k];
            end
          end
        end
      end
    end
    for (int b = 0; b < BUFS; b++) begin
      if (held[b]) state_ok = state_ok && live[owner[b]] && slot_buf[owner[b]] == b;
    end
    for (int s = 0; s < SLOTS; s++) begin
      automatic logic [CNT_W-1:0] issuing = CNT_W'(fe_start && fe_jd[`BPD_JD_OCC] == s);
      automatic logic [CNT_W-1:0] in_front = CNT_W'(fe_busy_state && fe_slot_state == s);
      automatic logic [CNT_W-1:0] loading = CNT_W'(ld_done != '0 && fe_slot_state == s);
      automatic logic owns = held[slot_buf[s]] && owner[slot_buf[s]] == s;
      if (live[s]) begin
        slot_ok[s] = ended_state[s] == ended[s] &&
            malformed_state[s] == malformed[s] && aborted_state[s] == aborted[s] &&
            expanded_state[s] == expanded[s] && recorded_state[s] == recorded[s] &&
            buf_state[s] == slot_buf[s] &&
            buf_held_state[s] == (owns && !buf_release[slot_buf[s]]) &&
            (!expanded[s] || jobs_flat[s*CNT_W+:CNT_W] == jobs[s]) &&
            issued_flat[s*CNT_W+:CNT_W] == issued[s] + issuing &&
            {1'b0, outstanding_flat[s*CNT_W+:CNT_W]} ==
                {1'b0, in_cores[s]} + {1'b0, in_front} + {1'b0, loading} &&
            outstanding_flat[s*CNT_W+:CNT_W] <= issued_flat[s*CNT_W+:CNT_W] &&
            (!expanded[s] || issued[s] + issuing <= jobs[s]) &&
            (expanded[s] || issued[s] + issuing == '0) && (!malformed[s] || ended[s]) &&
            (owns || ended[s] && !(fe_busy && fe_slot == s && !rr_seen) &&
                (malformed[s] || aborted[s] || expanded[s] && issued[s] + issuing == jobs[s]));
      end else begin
        slot_ok[s] = !buf_held_state[s] && in_cores[s] == '0 && in_front == '0 && loading == '0;
      end
    end
  end

  a_state: assert property (@(posedge clk) disable iff (off) state_ok && slot_ok == '1)
    else $error("%m: slot or front-end state differs from the reference");
  // verilog_format: on

endmodule

bind bpd_seq bpd_seq_formal_chk u_formal_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .occ_start      (occ_start),
    .occ_start_slot (occ_start_slot),
    .occ_start_buf  (occ_start_buf),
    .occ_end        (occ_end),
    .occ_end_slot   (occ_end_slot),
    .occ_end_reason (occ_end_reason),
    .occ_end_aborted(occ_end_aborted),
    .buf_release    (buf_release),
    .os_flat        (os_flat),
    .abort_valid    (abort_valid),
    .abort_ctx      (abort_ctx),
    .occ_release    (occ_release),
    .exp_done       (exp_done),
    .exp_done_buf   (exp_done_buf),
    .exp_jobs       (exp_jobs),
    .job_rd_buf     (job_rd_buf),
    .fe_start       (fe_start),
    .fe_jd          (fe_jd),
    .fz_done        (fz_done),
    .rr_done        (rr_done),
    .ld_done        (ld_done),
    .core_drop      (core_drop),
    .core_drop_slot_flat(core_drop_slot_flat),
    .job_done       (job_done),
    .job_done_slot  (job_done_slot),
    .rec_sent       (rec_sent),
    .rec_sent_slot  (rec_sent_slot),
    .active_state   (active_reg),
    .ended_state    (ended_reg),
    .malformed_state(malformed_reg),
    .aborted_state  (aborted_reg),
    .expanded_state (expanded_reg),
    .recorded_state (rec_sent_reg),
    .buf_held_state (buf_held_reg),
    .buf_state      (buf_reg),
    .jobs_flat      ({jobs_reg[3], jobs_reg[2], jobs_reg[1], jobs_reg[0]}),
    .issued_flat    ({issued_reg[3], issued_reg[2], issued_reg[1], issued_reg[0]}),
    .outstanding_flat({outstanding_reg[3], outstanding_reg[2], outstanding_reg[1],
                      outstanding_reg[0]}),
    .fe_busy_state  (fe_busy_reg),
    .fe_slot_state  (fe_slot_reg),
    .fz_seen_state  (fz_seen_reg),
    .rr_seen_state  (rr_seen_reg),
    .older_state    (older_reg),
    .abort_state    (abort_q_reg),
    .abort_ctx_state(abort_ctx_q_reg)
);
