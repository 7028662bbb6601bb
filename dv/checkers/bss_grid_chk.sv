// Bound checks on bss_grid

`include "bss_defs.vh"

module bss_grid_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic [`BSS_OWNER_W-1:0] grid_owner0,
    input logic [`BSS_OWNER_W-1:0] grid_owner1,
    input logic                    fft_wr_en,
    input logic                    fft_wr_half,
    input logic                    sss_rd_en,
    input logic                    sss_rd_half,
    input logic                    dmrs_rd_en,
    input logic                    dmrs_rd_half
);

  // Checks hold off until a first reset has been applied.
  logic reset_seen;
  wire  armed = rst_n && reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  int error_count = 0;

  // A testbench that makes foreign accesses on purpose sets allow_foreign
  // and reads the count instead of taking failures.
  bit allow_foreign = 1'b0;
  int foreign_count = 0;

  function automatic void foreign_access(string message);
    if (allow_foreign) foreign_count++;
    else report_failure(message);
  endfunction

  function automatic void report_failure(string message);
    error_count++;
    $error("%m: %s", message);
  endfunction

  function automatic logic [`BSS_OWNER_W-1:0] owner_of(logic half);
    return half ? grid_owner1 : grid_owner0;
  endfunction

  // An access to a half that the client does not own is ignored by the
  // grid, and always a fault of the sequencing.
  a_fft_owner :
  assert property (@(posedge clk) disable iff (!armed) fft_wr_en |-> owner_of(
      fft_wr_half
  ) == `BSS_OWNER_FFT)
  else foreign_access("FFT write to a half it does not own");

  a_sss_owner :
  assert property (@(posedge clk) disable iff (!armed) sss_rd_en |-> owner_of(
      sss_rd_half
  ) == `BSS_OWNER_SSS)
  else foreign_access("SSS read of a half it does not own");

  a_dmrs_owner :
  assert property (@(posedge clk) disable iff (!armed) dmrs_rd_en |-> owner_of(
      dmrs_rd_half
  ) == `BSS_OWNER_DMRS)
  else foreign_access("DMRS read of a half it does not own");

  a_owner_code :
  assert property (@(posedge clk) disable iff (!armed) grid_owner0 != 2'd3 && grid_owner1 != 2'd3)
  else report_failure("undefined grid owner");

  a_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {grid_owner0, grid_owner1, fft_wr_en, sss_rd_en, dmrs_rd_en}
  ))
  else report_failure("unknown grid control input");

endmodule

bind bss_grid bss_grid_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .grid_owner0 (grid_owner0),
    .grid_owner1 (grid_owner1),
    .fft_wr_en   (fft_wr_en),
    .fft_wr_half (fft_wr_half),
    .sss_rd_en   (sss_rd_en),
    .sss_rd_half (sss_rd_half),
    .dmrs_rd_en  (dmrs_rd_en),
    .dmrs_rd_half(dmrs_rd_half)
);
