// Bound checks on bpd_frozen

`include "bpd_defs.vh"

// The checks read the code fields of the job descriptor only.
/* verilator lint_off UNUSEDSIGNAL */
module bpd_frozen_chk #(
    parameter int LATENCY_MAX = 128
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 fe_start,
    input logic [`BPD_JD_W-1:0] fe_jd,
    input logic                 fz_busy,
    input logic                 fz_done,
    input logic                 fd_wr_en,
    input logic [`BPD_FD_W-1:0] fd_wr_data
);

  // Checks hold off until a first reset has been applied, because the design
  // and the registers here start from a random state.
  logic reset_seen;
  wire  armed = rst_n && reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  localparam int N_MAX = `BPD_N_MAX;
  localparam int K_MAX = `BPD_K_MAX;
  localparam int R0_W = N_MAX - 2;

  // Failures are counted as well, so that a testbench can refuse to pass
  // in a simulator that goes on after an assertion error.
  int error_count = 0;

  function automatic void report_failure(string message);
    error_count++;
    $error("%m: %s", message);
  endfunction

  // Job state
  logic job_pending;
  logic written;
  int   job_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_pending <= 1'b0;
      written <= 1'b0;
      job_wait <= 0;
    end else begin
      job_wait <= job_pending ? job_wait + 1 : 0;
      if (fd_wr_en) written <= 1'b1;
      if (fz_done) job_pending <= 1'b0;
      if (fe_start) begin
        job_pending <= 1'b1;
        written <= 1'b0;
      end
    end
  end

  // Job fields
  logic [`BPD_NCODE_W-1:0] jd_ncode;
  logic [    `BPD_K_W-1:0] jd_k;
  logic [    `BPD_E_W-1:0] jd_e;
  logic [ `BPD_MODE_W-1:0] jd_mode;
  int                      code_n;

  assign jd_ncode = fe_jd[`BPD_JD_NCODE];
  assign jd_k = fe_jd[`BPD_JD_K];
  assign jd_e = fe_jd[`BPD_JD_E];
  assign jd_mode = fe_jd[`BPD_JD_MODE];
  assign code_n = 128 << int'(jd_ncode);

  // Descriptor fields
  logic [N_MAX-1:0] info;
  logic [ R0_W-1:0] rate0;
  int               info_count;
  int               info_above_n;
  int               rate0_bad_child;
  int               rate0_missing;
  int               pos_bad;
  logic [K_MAX-1:0] pos_seen;

  assign info  = fd_wr_data[`BPD_FD_INFO];
  assign rate0 = fd_wr_data[`BPD_FD_R0];

  // Offset of level d in the rate-0 field
  function automatic int level_offset(int d);
    return N_MAX - ((2 * N_MAX) >> d);
  endfunction

  always_comb begin
    info_count   = 0;
    info_above_n = 0;
    for (int p = 0; p < N_MAX; p++) begin
      if (info[p]) begin
        info_count++;
        if (p >= code_n) info_above_n++;
      end
    end

    // A rate-0 node has rate-0 children (frozen leaves at level 1), and a
    // node whose children are both rate-0 carries the flag too.
    rate0_bad_child = 0;
    rate0_missing   = 0;
    for (int d = 1; d <= 8; d++) begin
      for (int i = 0; i < (N_MAX >> d); i++) begin
        logic left;
        logic right;
        if (d == 1) begin
          left  = !info[2*i];
          right = !info[2*i+1];
        end else begin
          left  = rate0[level_offset(d-1)+2*i];
          right = rate0[level_offset(d-1)+2*i+1];
        end
        if (rate0[level_offset(d)+i] && !(left && right)) rate0_bad_child++;
        if (!rate0[level_offset(d)+i] && left && right) rate0_missing++;
      end
    end

    // Payload positions form a permutation of 0 to K - 1.
    pos_bad  = 0;
    pos_seen = '0;
    for (int k = 0; k < K_MAX; k++) begin
      int position;
      position = int'(fd_wr_data[`BPD_FD_POS_LSB+8*k+:8]);
      if (k < int'(jd_k)) begin
        if (position >= int'(jd_k) || pos_seen[position]) pos_bad++;
        else pos_seen[position] = 1'b1;
      end
    end
  end

  // Job descriptor as bpd_search forms it
  a_jd_legal :
  assert property (@(posedge clk) disable iff (!armed)
      fe_start |-> jd_ncode <= `BPD_NCODE_512 && jd_k >= `BPD_A_MIN + `BPD_CRC_W &&
      jd_k <= `BPD_K_MAX && int'(jd_k) <= int'(jd_e) &&
      (jd_mode == `BPD_MODE_REPEAT && int'(jd_e) >= code_n ||
       jd_mode == `BPD_MODE_PUNCTURE && int'(jd_e) < code_n && 4 * int'(jd_e) >= 3 * code_n ||
       jd_mode == `BPD_MODE_SHORTEN && int'(jd_e) < code_n))
  else
    report_failure(
        $sformatf(
        "job N %0d K %0d E %0d mode %0d outside the frozen rules", code_n, jd_k, jd_e, jd_mode));

  a_jd_stable :
  assert property (@(posedge clk) disable iff (!armed) job_pending |-> $stable(fe_jd))
  else report_failure("fe_jd changed before fz_done");

  // Handshake
  a_start_idle :
  assert property (@(posedge clk) disable iff (!armed) fe_start |-> !job_pending)
  else report_failure("fe_start while a job is pending");

  a_busy :
  assert property (@(posedge clk) disable iff (!armed) fz_busy == job_pending)
  else report_failure($sformatf("fz_busy %0d with job pending %0d", fz_busy, job_pending));

  a_write_once :
  assert property (@(posedge clk) disable iff (!armed) fd_wr_en |-> job_pending && !written)
  else report_failure("descriptor write outside a job, or twice");

  a_done_once :
  assert property (@(posedge clk) disable iff (!armed) fz_done |-> job_pending && written && !fd_wr_en)
  else report_failure("fz_done without a job, before the write, or twice");

  a_latency :
  assert property (@(posedge clk) disable iff (!armed) job_wait < LATENCY_MAX)
  else report_failure($sformatf("no fz_done %0d cycles after fe_start", LATENCY_MAX));

  // Descriptor
  a_fields :
  assert property (@(posedge clk) disable iff (!armed)
      fd_wr_en |-> fd_wr_data[`BPD_FD_NCODE] == jd_ncode && fd_wr_data[`BPD_FD_K] == jd_k)
  else report_failure("descriptor N or K differs from the job");

  a_info_count :
  assert property (@(posedge clk) disable iff (!armed) fd_wr_en |-> info_count == int'(jd_k))
  else report_failure($sformatf("%0d information bits for K %0d", info_count, jd_k));

  a_info_below_n :
  assert property (@(posedge clk) disable iff (!armed) fd_wr_en |-> info_above_n == 0)
  else report_failure($sformatf("%0d information bits at or above N %0d", info_above_n, code_n));

  a_rate0_children :
  assert property (@(posedge clk) disable iff (!armed) fd_wr_en |-> rate0_bad_child == 0)
  else report_failure($sformatf("%0d rate-0 flags over an information leaf", rate0_bad_child));

  a_rate0_complete :
  assert property (@(posedge clk) disable iff (!armed) fd_wr_en |-> rate0_missing == 0)
  else report_failure($sformatf("%0d all-frozen nodes without their rate-0 flag", rate0_missing));

  a_pos_permutation :
  assert property (@(posedge clk) disable iff (!armed) fd_wr_en |-> pos_bad == 0)
  else report_failure($sformatf("%0d payload positions out of range or repeated", pos_bad));

  // Known values
  a_controls_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown({fz_busy, fz_done, fd_wr_en}))
  else report_failure("control output unknown");

  a_descriptor_known :
  assert property (@(posedge clk) disable iff (!armed) fd_wr_en |-> !$isunknown(fd_wr_data))
  else report_failure("descriptor with unknown bits");

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind bpd_frozen bpd_frozen_chk u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .fe_start  (fe_start),
    .fe_jd     (fe_jd),
    .fz_busy   (fz_busy),
    .fz_done   (fz_done),
    .fd_wr_en  (fd_wr_en),
    .fd_wr_data(fd_wr_data)
);
