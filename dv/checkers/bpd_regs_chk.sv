// Bound checks on bpd_regs and its contexts

`include "bpd_defs.vh"

module bpd_regs_chk (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              psel,
    input logic                              penable,
    input logic                              pwrite,
    input logic                              pready,
    input logic                              pslverr,
    input logic                              irq,
    input logic [            `BPD_IRQ_W-1:0] irq_status,
    input logic [            `BPD_IRQ_W-1:0] irq_enable,
    input logic                              occ_slot_avail,
    input logic [            `BPD_OCC_W-1:0] occ_free_slot,
    input logic                              occ_accept,
    input logic [`BPD_NUM_OCC*`BPD_OS_W-1:0] os_flat,
    input logic [          `BPD_NUM_OCC-1:0] os_owned,
    input logic [          `BPD_NUM_OCC-1:0] occ_release,
    input logic                              abort_valid
);

  // Checks hold off until a first reset, because the design and the
  // registers here start from a random state.
  logic reset_seen;
  wire  armed = rst_n && reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  logic [`BPD_NUM_OCC-1:0] below_free;
  wire                     access = psel && penable;

  assign below_free = (`BPD_NUM_OCC'(1) << occ_free_slot) - 1'b1;

  // APB
  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!armed) access |-> pready)
  else $error("%m: pready low in an access phase");

  a_pready_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !pready)
  else $error("%m: pready high in reset");

  a_irq_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !irq)
  else $error("%m: irq high in reset");

  a_pslverr_in_access :
  assert property (@(posedge clk) disable iff (!armed) pslverr |-> access)
  else $error("%m: pslverr outside an access phase");

  // The registered commit check relies on a setup phase between accesses
  a_access_gap :
  assert property (@(posedge clk) disable iff (!armed) access |=> !(psel && penable))
  else $error("%m: two access phases back to back");

  a_abort_in_write :
  assert property (@(posedge clk) disable iff (!armed) abort_valid |-> access && pwrite)
  else $error("%m: abort_valid outside an APB write");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {pready, pslverr, irq, occ_slot_avail, os_owned, abort_valid}
  ))
  else $error("%m: unknown control output");

  // Interrupt
  a_irq_level :
  assert property (@(posedge clk) disable iff (!armed) irq == |(irq_status & irq_enable))
  else $error("%m: irq %b with status %b and enable %b", irq, irq_status, irq_enable);

  // Occasion slots
  a_avail_when_free :
  assert property (@(posedge clk) disable iff (!armed) occ_slot_avail == !(&os_owned))
  else $error("%m: occ_slot_avail %b with os_owned %b", occ_slot_avail, os_owned);

  a_accept_when_avail :
  assert property (@(posedge clk) disable iff (!armed) occ_accept |-> occ_slot_avail)
  else $error("%m: occ_accept with every slot owned");

  a_capture_free :
  assert property (@(posedge clk) disable iff (!armed) occ_accept |-> !os_owned[occ_free_slot])
  else $error("%m: capture into owned slot %0d", occ_free_slot);

  a_free_lowest :
  assert property (@(posedge clk) disable iff (!armed)
      occ_slot_avail |-> (os_owned & below_free) == below_free)
  else $error("%m: occ_free_slot %0d with a lower slot free (owned %b)", occ_free_slot, os_owned);

  a_accept_owns :
  assert property (@(posedge clk) disable iff (!armed) occ_accept |=> os_owned[$past(
      occ_free_slot
  )])
  else $error("%m: accepted slot not owned after the first beat");

  a_release_owned :
  assert property (@(posedge clk) disable iff (!armed) (occ_release & ~os_owned) == '0)
  else $error("%m: release %b of a free slot (owned %b)", occ_release, os_owned);

  generate
    for (genvar slot = 0; slot < `BPD_NUM_OCC; slot++) begin : g_slot
      a_snapshot_stable :
      assert property (@(posedge clk) disable iff (!armed) os_owned[slot] && $past(
          os_owned[slot]
      ) |-> $stable(
          os_flat[slot*`BPD_OS_W+:`BPD_OS_W]
      ))
      else $error("%m: snapshot of owned slot %0d changed", slot);

      a_release_frees :
      assert property (@(posedge clk) disable iff (!armed) occ_release[slot] |=> !os_owned[slot])
      else $error("%m: released slot %0d still owned", slot);
    end
  endgenerate

endmodule

// Generation and active copy of one context
module bpd_regs_ctx_chk (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 cmd_commit,
    input logic                 commit_refused,
    input logic [`BPD_OS_W-1:0] snapshot
);

  logic reset_seen;
  wire  armed = rst_n && reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  wire commit_pass = cmd_commit && !commit_refused;

  a_refused_is_commit :
  assert property (@(posedge clk) disable iff (!armed) commit_refused |-> cmd_commit)
  else $error("%m: commit_refused without a COMMIT");

  // The first cycle after reset has no past inside the reset-free window
  a_generation_on_pass :
  assert property (@(posedge clk) disable iff (!armed) $past(
      rst_n
  ) && $changed(
      snapshot[`BPD_OS_GEN]
  ) |-> $past(
      commit_pass
  ))
  else $error("%m: generation changed without a passing commit");

  a_generation_step :
  assert property (@(posedge clk) disable iff (!armed)
      commit_pass |=> snapshot[`BPD_OS_GEN] == $past(
      snapshot[`BPD_OS_GEN]
  ) + 1'b1)
  else $error("%m: passing commit did not advance the generation by one");

  a_active_on_pass :
  assert property (@(posedge clk) disable iff (!armed) $past(
      rst_n
  ) && !$past(
      commit_pass
  ) |-> $stable(
      snapshot
  ))
  else $error("%m: active copy changed without a passing commit");

endmodule

bind bpd_regs bpd_regs_chk u_regs_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .pready        (pready),
    .pslverr       (pslverr),
    .irq           (irq),
    .irq_status    (irq_status_reg),
    .irq_enable    (irq_enable_reg),
    .occ_slot_avail(occ_slot_avail),
    .occ_free_slot (occ_free_slot),
    .occ_accept    (occ_accept),
    .os_flat       (os_flat),
    .os_owned      (os_owned),
    .occ_release   (occ_release),
    .abort_valid   (abort_valid)
);

bind bpd_regs_ctx bpd_regs_ctx_chk u_ctx_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cmd_commit    (cmd_commit),
    .commit_refused(commit_refused),
    .snapshot      (snapshot)
);
