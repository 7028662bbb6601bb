// Chip sequences of the SSS search: d_PSS for the channel estimate, and the
// two m-sequences of the best hypothesis, rotated to its m0 and m1

`include "bss_defs.vh"

module bss_sss_chips (
    input  wire [             1:0] id2,
    input  wire [ `BSS_NID1_W-1:0] nid1,
    output wire [`BSS_SEQ_LEN-1:0] pss,
    output wire [`BSS_SEQ_LEN-1:0] x0,
    output wire [`BSS_SEQ_LEN-1:0] x1
);

  // The table functions name their argument nid2, like a port of bss_sss.
  /* verilator lint_off VARHIDDEN */
  `include "bss_tables.vh"
  /* verilator lint_on VARHIDDEN */

  localparam SEQ_LEN = `BSS_SEQ_LEN;
  localparam NID1_W = `BSS_NID1_W;
  localparam [NID1_W-1:0] GROUP_SIZE = 112;
  localparam [NID1_W-1:0] GROUP2_FIRST = 224;
  localparam [5:0] M0_STEP = 6'd15;
  localparam [SEQ_LEN-1:0] SEQ_X0 = `BSS_SSS_X0;
  localparam [SEQ_LEN-1:0] SEQ_X1 = `BSS_SSS_X1;

  // Bit k of the result is bit (k + shift) mod 127 of value
  // The upper copy only feeds the wrap of the lower one.
  /* verilator lint_off UNUSEDSIGNAL */
  function [SEQ_LEN-1:0] rotate_seq;
    input [SEQ_LEN-1:0] value;
    input [6:0] shift;
    reg [2*SEQ_LEN-1:0] doubled;
    begin
      doubled = {value, value} >> shift;
      rotate_seq = doubled[SEQ_LEN-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Group floor(N1 / 112) and m1 without a divider
  wire [1:0] group = (nid1 >= GROUP2_FIRST) ? 2'd2 : (nid1 >= GROUP_SIZE) ? 2'd1 : 2'd0;
  wire [NID1_W-1:0] group_base = (group == 2'd2) ? GROUP2_FIRST :
      (group == 2'd1) ? GROUP_SIZE : {NID1_W{1'b0}};
  // m1 is at most 111.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NID1_W-1:0] m1 = nid1 - group_base;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [5:0] m0 = {4'd0, id2} + {2'd0, id2, 2'd0} + (group[1] ? {M0_STEP[4:0], 1'b0} : 6'd0)
      + (group[0] ? M0_STEP : 6'd0);

  assign pss = bss_pss_seq(id2);
  assign x0  = rotate_seq(SEQ_X0, {1'b0, m0});
  assign x1  = rotate_seq(SEQ_X1, m1[6:0]);

endmodule
