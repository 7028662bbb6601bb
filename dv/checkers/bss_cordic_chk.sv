// Bound checks on bss_cordic

`include "bss_defs.vh"

module bss_cordic_chk #(
    parameter int LAT = 10
) (
    input logic clk,
    input logic rst_n,
    input logic a_valid,
    input logic a_done,
    input logic b_valid,
    input logic b_ready,
    input logic b_done
);

  // Checks hold off until a first reset has been applied, because the design
  // and the registers here start from a random state.
  logic reset_seen;
  wire  armed = rst_n && reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Requests taken, newest in bit 0
  logic [LAT-1:0] a_taken;
  logic [LAT-1:0] b_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_taken <= '0;
      b_taken <= '0;
    end else begin
      a_taken <= {a_taken[LAT-2:0], a_valid};
      b_taken <= {b_taken[LAT-2:0], b_valid && b_ready};
    end
  end

  a_b_ready :
  assert property (@(posedge clk) disable iff (!armed) b_ready == !a_valid)
  else $error("%m: b_ready %b with a_valid %b", b_ready, a_valid);

  a_a_latency :
  assert property (@(posedge clk) disable iff (!armed) a_done == a_taken[LAT-1])
  else $error("%m: a_done %b, expected %b after %0d cycles", a_done, a_taken[LAT-1], LAT);

  a_b_latency :
  assert property (@(posedge clk) disable iff (!armed) b_done == b_taken[LAT-1])
  else $error("%m: b_done %b, expected %b after %0d cycles", b_done, b_taken[LAT-1], LAT);

  a_one_done :
  assert property (@(posedge clk) disable iff (!armed) !(a_done && b_done))
  else $error("%m: a_done and b_done together");

  a_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown({a_done, b_done, b_ready}))
  else $error("%m: unknown control output");

endmodule

bind bss_cordic bss_cordic_chk #(
    .LAT(BSS_CORDIC_LAT)
) u_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .a_valid(a_valid),
    .a_done (a_done),
    .b_valid(b_valid),
    .b_ready(b_ready),
    .b_done (b_done)
);
