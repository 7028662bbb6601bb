// Unit ports of bpd_top that show where an occasion is inside the block

`timescale 1ns / 1ps

interface bpd_probe_if (
    input logic clk
);
  `include "bpd_defs.vh"

  // bpd_ingest to bpd_search and bpd_seq
  logic                                   occ_start;
  logic [                 `BPD_OCC_W-1:0] occ_start_slot;
  logic                                   occ_start_buf;

  // bpd_search to bpd_seq
  logic                                   exp_done;
  logic                                   exp_done_buf;

  // bpd_seq to the front end and the cores
  logic                                   fe_start;
  logic [                  `BPD_JD_W-1:0] fe_jd;
  logic [             `BPD_NUM_CORES-1:0] ld_done;

  // Core results into bpd_post
  logic [             `BPD_NUM_CORES-1:0] res_valid;
  logic [             `BPD_NUM_CORES-1:0] res_ready;
  logic [`BPD_NUM_CORES*`BPD_JD_W-1:0]    res_jd_flat;

  // Record queue of bpd_post
  logic                                   recq_full;

  clocking mon_cb @(posedge clk);
    default input #1step;
    input occ_start, occ_start_slot, occ_start_buf, exp_done, exp_done_buf;
    input fe_start, fe_jd, ld_done, res_valid, res_ready, res_jd_flat, recq_full;
  endclocking
endinterface
