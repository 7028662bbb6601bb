// Bound checks on bss_regs

`include "bss_defs.vh"

module bss_regs_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [          31:0] prdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  irq,
    input logic [`BSS_IRQ_W-1:0] irq_status,
    input logic [`BSS_IRQ_W-1:0] irq_enable,
    input logic [`BSS_GEN_W-1:0] cfg_gen,
    input logic                  cmd_commit,
    input logic                  cmd_flush,
    input logic                  flush_req
);

  logic reset_seen;
  wire  armed = rst_n && reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  wire read_access = psel && penable && !pwrite;

  // APB
  a_pready_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !pready)
  else $error("%m: pready high in reset");

  a_pready_out_of_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) rst_n |-> pready)
  else $error("%m: pready low out of reset");

  a_reset_quiet :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> prdata == 32'd0 && !pslverr
      && !irq)
  else $error("%m: prdata, pslverr or irq active in reset");

  a_pslverr_in_access :
  assert property (@(posedge clk) disable iff (!armed) pslverr |-> psel && penable)
  else $error("%m: pslverr outside an access phase");

  a_prdata_in_read :
  assert property (@(posedge clk) disable iff (!armed) !read_access |-> prdata == 32'd0)
  else $error("%m: prdata %h outside a read access", prdata);

  // Interrupt
  a_irq_level :
  assert property (@(posedge clk) disable iff (!armed) irq == |(irq_status & irq_enable))
  else $error("%m: irq %b with status %b and enable %b", irq, irq_status, irq_enable);

  // Commands
  a_generation_step :
  assert property (@(posedge clk) disable iff (!armed) 1'b1 |=> cfg_gen == $past(
      cfg_gen
  ) || ($past(
      cmd_commit
  ) && cfg_gen == $past(
      cfg_gen
  ) + 1'b1))
  else $error("%m: generation moved from %0d to %0d", $past(cfg_gen), cfg_gen);

  a_flush_pulse :
  assert property (@(posedge clk) disable iff (!armed) 1'b1 |=> flush_req == $past(cmd_flush))
  else $error("%m: flush_req does not follow the FLUSH write");

  a_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {pready, pslverr, irq, flush_req, cfg_gen}
  ))
  else $error("%m: unknown control output");

endmodule

bind bss_regs bss_regs_chk u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .psel      (psel),
    .penable   (penable),
    .pwrite    (pwrite),
    .prdata    (prdata),
    .pready    (pready),
    .pslverr   (pslverr),
    .irq       (irq),
    .irq_status(irq_status_reg),
    .irq_enable(irq_enable_reg),
    .cfg_gen   (cfg_gen),
    .cmd_commit(cmd_commit),
    .cmd_flush (cmd_flush),
    .flush_req (flush_req)
);
