// Bound checks on the RAM wrappers

/* verilator lint_off DECLFILENAME */

module bpb_ram_2p_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       wr_en,
    input logic [7:0] wr_addr,
    input logic       rd_en,
    input logic [7:0] rd_addr
);

  // The enables come from registers with a synchronous reset, which stay
  // unknown until the first edge in reset, so their check starts two edges in.
  logic [1:0] edge_count;

  initial edge_count = 2'd0;

  always @(posedge clk) begin
    if (edge_count != 2'd2) begin
      edge_count <= edge_count + 2'd1;
    end
  end

  // The macro has no conflict handling between its ports. The wrapper keeps
  // both ports idle in reset, where the enables can still be random.
  a_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en && rd_en |-> wr_addr != rd_addr)
  else $error("%m: read and write of word %0d in one cycle", wr_addr);

  // Every 8-bit address lies in the 256 words, so a known one is in range.
  a_wr_addr_known :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> !$isunknown(wr_addr))
  else $error("%m: write address unknown");

  a_rd_addr_known :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> !$isunknown(rd_addr))
  else $error("%m: read address unknown");

  a_enables_known :
  assert property (@(posedge clk) disable iff (edge_count != 2'd2) !$isunknown({wr_en, rd_en}))
  else $error("%m: enable unknown");

endmodule

module bpb_ram_1p_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        en,
    input logic        we,
    input logic [ 8:0] addr,
    input logic [63:0] wr_mask
);

  logic [1:0] edge_count;

  initial edge_count = 2'd0;

  always @(posedge clk) begin
    if (edge_count != 2'd2) begin
      edge_count <= edge_count + 2'd1;
    end
  end

  // Every 9-bit address lies in the 512 words, so a known one is in range.
  a_access_known :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> !$isunknown({we, addr}))
  else $error("%m: access with unknown write enable or address");

  a_mask_known :
  assert property (@(posedge clk) disable iff (!rst_n) en && we |-> !$isunknown(wr_mask))
  else $error("%m: write with unknown bit mask");

  a_enable_known :
  assert property (@(posedge clk) disable iff (edge_count != 2'd2) !$isunknown(en))
  else $error("%m: enable unknown");

endmodule

bind bpb_ram_2p bpb_ram_2p_chk u_bpb_ram_2p_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);

bind bpb_ram_1p bpb_ram_1p_chk u_bpb_ram_1p_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .en     (en),
    .we     (we),
    .addr   (addr),
    .wr_mask(wr_mask)
);
