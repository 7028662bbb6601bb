// Documented unit ports watched by the control-path tests

`timescale 1ns / 1ps

interface bpb_probe_if (
    input logic clk
);
  `include "bpb_defs.vh"

  logic                  dec_busy;
  logic                  load_start;
  logic [`BPB_CTX_W-1:0] load_ctx;
  logic [`BPB_TAG_W-1:0] load_tag;
  logic                  load_store_wr;

  // Jobs the bound top-level checker holds without a record
  int                    chk_pending;

  clocking mon_cb @(posedge clk);
    default input #1step;
    input dec_busy, load_start, load_ctx, load_tag, load_store_wr;
  endclocking
endinterface
