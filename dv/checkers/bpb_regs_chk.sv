// Bound checks on bpb_regs

`include "bpb_defs.vh"

module bpb_regs_chk (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                psel,
    input logic                                penable,
    input logic                                pwrite,
    input logic                                pready,
    input logic                                pslverr,
    input logic                                irq,
    input logic                                slot_free,
    input logic [             `BPB_SLOT_W-1:0] alloc_slot,
    input logic                                job_start,
    input logic [              `BPB_CTX_W-1:0] job_start_ctx,
    input logic [`BPB_NUM_SLOTS*`BPB_JD_W-1:0] slot_desc_flat,
    input logic [          `BPB_NUM_SLOTS-1:0] slot_owned,
    input logic                                slot_release,
    input logic [             `BPB_SLOT_W-1:0] slot_release_idx,
    input logic                                abort_cmd,
    input logic [            `BPB_NUM_CTX-1:0] store_clear,
    input logic [            `BPB_NUM_CTX-1:0] ctx_busy
);

  // Checks hold off until a first reset has been applied, because the design
  // and the registers here start from a random state.
  logic reset_seen;
  wire  armed = rst_n && reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  logic [`BPB_NUM_CTX-1:0]   owners;
  logic [`BPB_NUM_SLOTS-1:0] below_alloc;
  logic                      write_access;

  // Contexts that own a slot, from the descriptors
  always_comb begin
    owners = '0;
    for (int s = 0; s < `BPB_NUM_SLOTS; s++) begin
      if (slot_owned[s]) owners[slot_desc_flat[s*`BPB_JD_W+:`BPB_CTX_W]] = 1'b1;
    end
  end

  assign below_alloc  = (`BPB_NUM_SLOTS'(1) << alloc_slot) - 1'b1;
  assign write_access = psel && penable && pwrite;

  // APB
  a_pready_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !pready)
  else $error("%m: pready high in reset");

  a_pready_out_of_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) rst_n |-> pready)
  else $error("%m: pready low out of reset");

  a_pslverr_in_access :
  assert property (@(posedge clk) disable iff (!armed) pslverr |-> psel && penable)
  else $error("%m: pslverr outside an access phase");

  a_irq_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !irq)
  else $error("%m: irq high in reset");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!armed)
      !$isunknown({pready, pslverr, irq, slot_free, slot_owned, ctx_busy, abort_cmd, store_clear}))
  else $error("%m: unknown control output");

  // Slots
  a_start_when_free :
  assert property (@(posedge clk) disable iff (!armed) job_start |-> slot_free)
  else $error("%m: job_start with every slot owned");

  a_free_when_any :
  assert property (@(posedge clk) disable iff (!armed) slot_free == !(&slot_owned))
  else $error("%m: slot_free %b with slot_owned %b", slot_free, slot_owned);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!armed) slot_free |-> !slot_owned[alloc_slot])
  else $error("%m: alloc_slot %0d is owned", alloc_slot);

  a_alloc_lowest :
  assert property (@(posedge clk) disable iff (!armed)
      slot_free |-> (slot_owned & below_alloc) == below_alloc)
  else $error("%m: alloc_slot %0d with a lower slot free (owned %b)", alloc_slot, slot_owned);

  a_start_takes_slot :
  assert property (@(posedge clk) disable iff (!armed) job_start |=> slot_owned[$past(alloc_slot)])
  else $error("%m: slot of a job_start not owned after it");

  a_release_owned :
  assert property (@(posedge clk) disable iff (!armed) slot_release |-> slot_owned[slot_release_idx])
  else $error("%m: release of free slot %0d", slot_release_idx);

  a_release_frees :
  assert property (@(posedge clk) disable iff (!armed)
      slot_release |=> !slot_owned[$past(slot_release_idx)])
  else $error("%m: released slot still owned");

  a_busy_is_owner :
  assert property (@(posedge clk) disable iff (!armed) ctx_busy == owners)
  else $error("%m: ctx_busy %b, slot owners %b", ctx_busy, owners);

  // Commands
  a_clear_when_idle :
  assert property (@(posedge clk) disable iff (!armed) (store_clear & ctx_busy) == '0)
  else $error("%m: store_clear %b while ctx_busy %b", store_clear, ctx_busy);

  a_clear_not_starting :
  assert property (@(posedge clk) disable iff (!armed) job_start |-> !store_clear[job_start_ctx])
  else $error("%m: store_clear of context %0d in the cycle of its first beat", job_start_ctx);

  a_clear_in_write :
  assert property (@(posedge clk) disable iff (!armed) |store_clear |-> write_access)
  else $error("%m: store_clear outside an APB write");

  a_abort_in_write :
  assert property (@(posedge clk) disable iff (!armed) abort_cmd |-> write_access)
  else $error("%m: abort_cmd outside an APB write");

endmodule

bind bpb_regs bpb_regs_chk u_regs_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .pready          (pready),
    .pslverr         (pslverr),
    .irq             (irq),
    .slot_free       (slot_free),
    .alloc_slot      (alloc_slot),
    .job_start       (job_start),
    .job_start_ctx   (job_start_ctx),
    .slot_desc_flat  (slot_desc_flat),
    .slot_owned      (slot_owned),
    .slot_release    (slot_release),
    .slot_release_idx(slot_release_idx),
    .abort_cmd       (abort_cmd),
    .store_clear     (store_clear),
    .ctx_busy        (ctx_busy)
);
