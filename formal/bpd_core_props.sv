// Formal wrapper of bpd_core with its datapath cut away

`include "bpd_defs.vh"

// The longest cancel-to-stop time that the cover task reaches
`ifndef COVER_STOP_AGE
`define COVER_STOP_AGE 6'd2
`endif

module bpd_core_props (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      cb_wr_en,
    input logic [`BPD_CB_ADDR_W-1:0] cb_wr_addr,
    input logic [`BPD_CB_DATA_W-1:0] cb_wr_data,
    input logic                      fd_wr_en,
    input logic [     `BPD_FD_W-1:0] fd_wr_data,
    input logic                      ld_done,
    input logic [     `BPD_JD_W-1:0] ld_jd,
    input logic                      cancel_valid,
    input logic [  `BPD_NUM_OCC-1:0] cancel_occ,
    input logic                      res_ready
);

  logic                  ld_ready;
  logic                  idle;
  logic                  res_valid;
  logic [ `BPD_JD_W-1:0] res_jd;
  logic [`BPD_RES_W-1:0] res_data;

  bpd_core u_core (
      .clk         (clk),
      .rst_n       (rst_n),
      .cb_wr_en    (cb_wr_en),
      .cb_wr_addr  (cb_wr_addr),
      .cb_wr_data  (cb_wr_data),
      .fd_wr_en    (fd_wr_en),
      .fd_wr_data  (fd_wr_data),
      .ld_done     (ld_done),
      .ld_jd       (ld_jd),
      .ld_ready    (ld_ready),
      .idle        (idle),
      .cancel_valid(cancel_valid),
      .cancel_occ  (cancel_occ),
      .res_valid   (res_valid),
      .res_ready   (res_ready),
      .res_jd      (res_jd),
      .res_data    (res_data)
  );

  // Start in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // bpd_seq loads only a free spare half. Of the descriptor only the slot,
  // the job number and the list size are kept, the list size from 1 to 8,
  // because the other fields are data to the core.
  logic [`BPD_JD_W-1:0] jd_used;

  always @(*) begin
    jd_used = '0;
    jd_used[`BPD_JD_OCC] = '1;
    jd_used[`BPD_JD_JOB] = '1;
    jd_used[`BPD_JD_LSIZE] = '1;
    if (ld_done) assume (ld_ready);
    assume ((ld_jd & ~jd_used) == '0);
    assume (ld_jd[`BPD_JD_LSIZE] >= 1 && ld_jd[`BPD_JD_LSIZE] <= `BPD_LIST_MAX);
  end

  // The checker's own reset flag follows the start, so its assertions hold in
  // every induction step
  always @(*) assert (u_core.u_formal_chk.reset_seen == started);

  // Reachability of the cancel cases and of a full core, in the cover task
  logic walk_cut;

  always @(posedge clk) begin
    if (!rst_n || u_core.u_formal_chk.answer) walk_cut <= 1'b0;
    else if (u_core.dec_abort && u_core.dec_busy) walk_cut <= 1'b1;
  end

  always @(*) begin
    if (started && rst_n) begin
      cover (u_core.u_formal_chk.answer && !u_core.u_formal_chk.head_cancel);
      cover (u_core.u_formal_chk.answer && u_core.u_formal_chk.head_cancel && walk_cut);
      cover (u_core.u_formal_chk.answer && u_core.u_formal_chk.head_cancel && !walk_cut);
      cover (u_core.u_formal_chk.count == 2'd2 && res_valid && !u_core.u_formal_chk.answer);
      cover (u_core.u_formal_chk.run_cancel_ref && u_core.dec_busy &&
             u_core.u_formal_chk.run_age == `COVER_STOP_AGE);
      cover (u_core.drop && u_core.run_active_reg && !u_core.run_cancel_reg);
      cover (u_core.run_drop);
    end
  end

endmodule
