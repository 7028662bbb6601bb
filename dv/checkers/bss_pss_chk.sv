// Bound checks on bss_pss

`include "bss_defs.vh"

module bss_pss_chk #(
    parameter int LATENCY = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    hb_valid,
    input logic [  `BSS_IDX_W-1:0] hb_index,
    input logic                    hb_restart,
    input logic [  `BSS_GEN_W-1:0] hb_gen,
    input logic [`BSS_TUSER_W-1:0] hb_tag,
    input logic                    corr_valid,
    input logic [  `BSS_IDX_W-1:0] corr_index,
    input logic                    corr_restart,
    input logic [  `BSS_GEN_W-1:0] corr_gen,
    input logic [`BSS_TUSER_W-1:0] corr_tag,
    input logic [             8:0] age,
    input logic [             3:0] stage
);

  localparam int ID_W = `BSS_IDX_W + `BSS_GEN_W + `BSS_TUSER_W;

  // Checks hold off until a first reset has been applied, because the design
  // and the registers here start from a random state.
  logic reset_seen;
  wire  armed = rst_n && reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  int error_count = 0;

  function automatic void report_failure(string message);
    error_count++;
    $error("%m: %s", message);
  endfunction

  // Samples in flight, oldest at the top
  logic [LATENCY-1:0] flight_valid;
  logic [LATENCY-1:0] flight_restart;
  logic [ID_W-1:0] flight_id[LATENCY];
  logic started;
  int outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_valid <= '0;
      started <= 1'b0;
      outstanding <= 0;
    end else begin
      flight_valid   <= {flight_valid[LATENCY-2:0], hb_valid};
      flight_restart <= {flight_restart[LATENCY-2:0], hb_restart || !started};
      flight_id[0]   <= {hb_index, hb_gen, hb_tag};
      for (int s = 1; s < LATENCY; s++) flight_id[s] <= flight_id[s-1];
      if (hb_valid) started <= 1'b1;
      outstanding <= outstanding + int'(hb_valid) - int'(corr_valid);
    end
  end

  // Input rate
  a_input_spacing :
  assert property (@(posedge clk) disable iff (!armed) hb_valid |=> !hb_valid)
  else report_failure("hb_valid in two cycles in a row");

  // One lag per sample, in order, at a fixed latency
  a_one_lag :
  assert property (@(posedge clk) disable iff (!armed) corr_valid == flight_valid[LATENCY-1])
  else report_failure($sformatf("corr_valid not %0d cycles after its hb_valid", LATENCY));

  a_no_lag_without_sample :
  assert property (@(posedge clk) disable iff (!armed) corr_valid |-> outstanding > 0)
  else report_failure("corr_valid without a sample in flight");

  a_outstanding :
  assert property (@(posedge clk) disable iff (!armed) outstanding >= 0 && outstanding <= 2)
  else report_failure("more than two samples in flight");

  a_lag_fields :
  assert property (@(posedge clk) disable iff (!armed) corr_valid |->
      {corr_index, corr_gen, corr_tag} == flight_id[LATENCY-1])
  else report_failure("corr_index, corr_gen or corr_tag not those of the sample");

  a_lag_restart :
  assert property (@(posedge clk) disable iff (!armed) corr_valid |->
      corr_restart == flight_restart[LATENCY-1])
  else report_failure("corr_restart not that of the sample");

  // Internal state
  a_age_bound :
  assert property (@(posedge clk) disable iff (!armed) age <= 9'(`BSS_LAG_SETTLE + 1))
  else report_failure("segment age past its limit");

  a_stage_spacing :
  assert property (@(posedge clk) disable iff (!armed) (stage & (stage >> 1)) == '0)
  else report_failure("two samples in adjacent pipeline stages");

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !corr_valid)
  else report_failure("corr_valid in the cycle after reset");

  a_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(corr_valid))
  else report_failure("corr_valid unknown");

endmodule

bind bss_pss bss_pss_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .hb_valid    (hb_valid),
    .hb_index    (hb_index),
    .hb_restart  (hb_restart),
    .hb_gen      (hb_gen),
    .hb_tag      (hb_tag),
    .corr_valid  (corr_valid),
    .corr_index  (corr_index),
    .corr_restart(corr_restart),
    .corr_gen    (corr_gen),
    .corr_tag    (corr_tag),
    .age         (age_reg),
    .stage       (stage_reg)
);
