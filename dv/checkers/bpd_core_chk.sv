// Handshake and bound checks on the PDCCH decoder core
`include "bpd_defs.vh"

module bpd_core_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    cb_wr_en,
    input logic                    fd_wr_en,
    input logic                    ld_done,
    input logic [   `BPD_JD_W-1:0] ld_jd,
    input logic                    ld_ready,
    input logic                    idle,
    input logic                    cancel_valid,
    input logic [`BPD_NUM_OCC-1:0] cancel_occ,
    input logic                    drop_valid,
    input logic [  `BPD_OCC_W-1:0] drop_slot,
    input logic                    res_valid,
    input logic                    res_ready,
    input logic [   `BPD_JD_W-1:0] res_jd,
    input logic [  `BPD_RES_W-1:0] res_data
);

  // Checks hold off until a first reset has been applied, because the design
  // and the registers here start from a random state.
  logic reset_seen;
  wire  armed = rst_n && reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Two halves and the result register
  localparam int OUTSTANDING_MAX = 3;
  localparam int CANCEL_CYCLES = 32;

  // Jobs loaded and not yet answered, in load order. A job is answered when
  // its result first shows, or when it is dropped. Each keeps the cycles since
  // its cancel.
  logic [`BPD_JD_W-1:0] job_jd         [OUTSTANDING_MAX+1];
  logic                 job_cancelled  [OUTSTANDING_MAX+1];
  int                   job_age        [OUTSTANDING_MAX+1];
  int                   job_count;
  logic                 held;
  logic                 answer;
  logic                 head_cancelled;
  logic [`BPD_JD_W-1:0] head_jd;
  int                   drop_index;
  int                   oldest_age;

  assign answer = res_valid && !held;
  assign head_cancelled = (job_count != 0) && job_cancelled[0];
  assign head_jd = job_jd[0];

  // A drop takes the newest cancelled job of its slot, never one answered now
  always_comb begin
    drop_index = -1;
    for (int i = 0; i < OUTSTANDING_MAX; i++) begin
      if (i < job_count && !(answer && i == 0) && job_cancelled[i] &&
          job_jd[i][`BPD_JD_OCC] == drop_slot) begin
        drop_index = i;
      end
    end
    oldest_age = 0;
    for (int i = 0; i < OUTSTANDING_MAX; i++) begin
      if (i < job_count && job_cancelled[i] && job_age[i] > oldest_age) oldest_age = job_age[i];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_count <= 0;
      held <= 1'b0;
    end else begin
      automatic int count = job_count;
      automatic logic [`BPD_JD_W-1:0] jds[OUTSTANDING_MAX+1] = job_jd;
      automatic logic cancels[OUTSTANDING_MAX+1] = job_cancelled;
      automatic int ages[OUTSTANDING_MAX+1] = job_age;
      for (int i = 0; i < OUTSTANDING_MAX; i++) begin
        if (i < count && cancels[i]) ages[i]++;
      end
      if (cancel_valid) begin
        for (int i = 0; i < OUTSTANDING_MAX; i++) begin
          if (i < count && cancel_occ[jds[i][`BPD_JD_OCC]]) cancels[i] = 1'b1;
        end
      end
      // The drop first, as it never takes the entry that the answer takes
      for (int i = 0; i < OUTSTANDING_MAX; i++) begin
        if (drop_valid && drop_index >= 0 && i >= drop_index) begin
          jds[i] = jds[i+1];
          cancels[i] = cancels[i+1];
          ages[i] = ages[i+1];
        end
      end
      if (drop_valid && drop_index >= 0) count--;
      if (answer && count != 0) begin
        for (int i = 0; i < OUTSTANDING_MAX; i++) begin
          jds[i] = jds[i+1];
          cancels[i] = cancels[i+1];
          ages[i] = ages[i+1];
        end
        count--;
      end
      if (ld_done && count <= OUTSTANDING_MAX) begin
        jds[count] = ld_jd;
        cancels[count] = cancel_valid && cancel_occ[ld_jd[`BPD_JD_OCC]];
        ages[count] = 0;
        count++;
      end
      job_count <= count;
      job_jd <= jds;
      job_cancelled <= cancels;
      job_age <= ages;
      held <= res_valid && !res_ready;
    end
  end

  // Load port
  a_load_when_ready :
  assert property (@(posedge clk) disable iff (!armed) ld_done |-> ld_ready)
  else $error("%m: ld_done while ld_ready is low");

  a_write_when_ready :
  assert property (@(posedge clk) disable iff (!armed) cb_wr_en || fd_wr_en |-> ld_ready)
  else $error("%m: spare-half write while ld_ready is low");

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!armed) job_count <= OUTSTANDING_MAX)
  else $error("%m: %0d jobs outstanding", job_count);

  // Results
  a_result_has_job :
  assert property (@(posedge clk) disable iff (!armed) answer |-> job_count != 0)
  else $error("%m: result with no job loaded");

  a_result_in_load_order :
  assert property (@(posedge clk) disable iff (!armed) answer && job_count != 0 |-> res_jd == head_jd)
  else $error("%m: result descriptor is not the oldest loaded job");

  a_result_stable :
  assert property (@(posedge clk) disable iff (!armed)
      res_valid && !res_ready |=> res_valid && $stable(
      res_jd
  ) && $stable(
      res_data
  ))
  else $error("%m: result changed while held");

  a_cancelled_not_detected :
  assert property (@(posedge clk) disable iff (!armed)
      res_valid && res_data[`BPD_RES_CANCELLED] |-> !res_data[`BPD_RES_DETECTED])
  else $error("%m: cancelled result reports a detection");

  a_cancelled_result :
  assert property (@(posedge clk) disable iff (!armed)
      answer && head_cancelled |-> res_data[`BPD_RES_CANCELLED])
  else $error("%m: result of a cancelled job without CANCELLED");

  // Drops
  a_drop_cancelled :
  assert property (@(posedge clk) disable iff (!armed) drop_valid |-> drop_index >= 0)
  else $error("%m: drop of slot %0d without a cancelled job of it", drop_slot);

  a_cancel_bound :
  assert property (@(posedge clk) disable iff (!armed) oldest_age <= CANCEL_CYCLES)
  else $error("%m: cancelled job neither answered nor dropped for %0d cycles", oldest_age);

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!armed) idle |-> ld_ready)
  else $error("%m: idle core not ready for a load");

  // Control outputs
  a_known_controls :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {ld_ready, idle, res_valid, drop_valid}
  ))
  else $error("%m: unknown control output");

  a_known_result :
  assert property (@(posedge clk) disable iff (!armed) res_valid |-> !$isunknown(
      {res_jd, res_data}
  ))
  else $error("%m: unknown result");

endmodule

bind bpd_core bpd_core_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .cb_wr_en    (cb_wr_en),
    .fd_wr_en    (fd_wr_en),
    .ld_done     (ld_done),
    .ld_jd       (ld_jd),
    .ld_ready    (ld_ready),
    .idle        (idle),
    .cancel_valid(cancel_valid),
    .cancel_occ  (cancel_occ),
    .drop_valid  (drop_valid),
    .drop_slot   (drop_slot),
    .res_valid   (res_valid),
    .res_ready   (res_ready),
    .res_jd      (res_jd),
    .res_data    (res_data)
);
