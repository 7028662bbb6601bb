// Bound checks on bpb_top records against their jobs, generations and hypotheses

`include "bpb_defs.vh"

module bpb_top_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    s_axis_tvalid,
    input logic                    s_axis_tready,
    input logic [`BPB_TUSER_W-1:0] s_axis_tuser,
    input logic                    s_axis_tlast,
    input logic                    m_axis_tvalid,
    input logic                    m_axis_tready,
    input logic [  `BPB_REC_W-1:0] m_axis_tdata,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [ `BPB_ADDR_W-1:0] paddr,
    input logic [            31:0] pwdata,
    input logic [             3:0] pstrb,
    input logic                    pready,
    // bpb_post result and the pass descriptors of bpb_scd
    input logic                    res_valid,
    input logic                    res_half,
    input logic                    res_accept,
    input logic [  `BPB_RES_W-1:0] res_fields,
    input logic [   `BPB_PD_W-1:0] pd_half0,
    input logic [   `BPB_PD_W-1:0] pd_half1
);

  // Checks hold off until a first reset has been applied, because the design
  // and the registers here start from a random state.
  logic reset_seen;
  wire  armed = rst_n && reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  localparam int CTXS = `BPB_NUM_CTX;
  localparam int DEPTH = 8;
  localparam int PASSES = 32;
  localparam logic [31:0] CFG_BITS = 32'h017F_33FF;

  // Generation of each context, from the register writes
  logic [             31:0] shadow_cfg_reg [CTXS];
  logic [              7:0] shadow_nu_reg  [CTXS];
  logic [   `BPB_GEN_W-1:0] gen_reg        [CTXS];

  // Jobs in flight per context, in acceptance order
  logic [   `BPB_TAG_W-1:0] job_tag_reg    [CTXS] [ DEPTH];
  logic [   `BPB_GEN_W-1:0] job_gen_reg    [CTXS] [ DEPTH];
  logic [              2:0] rd_ptr_reg     [CTXS];
  logic [              2:0] wr_ptr_reg     [CTXS];
  logic [              3:0] count_reg      [CTXS];
  logic                     in_job_reg;

  // Accepted passes per context, the last PASSES of them
  logic                     pass_valid_reg [CTXS] [PASSES];
  logic [   `BPB_TAG_W-1:0] pass_tag_reg   [CTXS] [PASSES];
  logic [   `BPB_GEN_W-1:0] pass_gen_reg   [CTXS] [PASSES];
  logic [   `BPB_HYP_W-1:0] pass_hyp_reg   [CTXS] [PASSES];
  logic [    `BPB_NU_W-1:0] pass_nu_reg    [CTXS] [PASSES];
  logic [   `BPB_SFN_W-1:0] pass_sfn_reg   [CTXS] [PASSES];
  logic [              4:0] pass_ptr_reg   [CTXS];

  // Jobs without a record, read by the testbench
  int                       pending;

  // Register write decode
  logic                     apb_write;
  logic                     ctx_space;
  logic [   `BPB_CTX_W-1:0] wr_ctx;
  logic [              5:0] wr_off;
  logic [             31:0] strobe_bits;
  logic                     commit_applied;

  // Stream and record events
  logic                     first_beat;
  logic [   `BPB_CTX_W-1:0] beat_ctx;
  logic [   `BPB_TAG_W-1:0] beat_tag;
  logic                     rec_fire;
  logic [   `BPB_CTX_W-1:0] rec_ctx;
  logic [   `BPB_TAG_W-1:0] rec_tag;
  logic [   `BPB_GEN_W-1:0] rec_gen;
  logic [`BPB_STATUS_W-1:0] rec_status;
  logic                     rec_known_pass;

  // Accepted pass under its descriptor
  logic [    `BPB_PD_W-1:0] pass_desc;
  logic                     pass_fire;
  logic [   `BPB_CTX_W-1:0] pass_ctx;
  logic [   `BPB_SFN_W-1:0] pass_sfn;
  logic [   `BPB_SFN_W-1:0] pass_oldest;
  logic [              1:0] pass_span;
  logic [              2:0] pass_x;
  logic [              2:0] pass_k;

  function automatic logic cfg_valid(logic [31:0] cfg, logic [7:0] nu);
    logic [1:0] lmax;
    logic [3:0] lsize;
    logic [2:0] depth;
    lmax  = cfg[`BPB_CFG_LMAX];
    lsize = cfg[`BPB_CFG_LSIZE];
    depth = cfg[`BPB_CFG_DEPTH];
    if (cfg[`BPB_CFG_CELL] > `BPB_CELL_MAX) return 1'b0;
    if (lmax == 2'd3) return 1'b0;
    if (lsize == 4'd0 || lsize > `BPB_LIST_MAX) return 1'b0;
    if (depth == 3'd0 || depth > 3'd4) return 1'b0;
    if (nu == 8'd0) return 1'b0;
    if (lmax == `BPB_LMAX_4 && nu[7:4] != 4'd0) return 1'b0;
    if (depth > 3'd1 && $countones(nu) > 1) return 1'b0;
    return 1'b1;
  endfunction

  assign apb_write = psel && penable && pready && pwrite;
  assign ctx_space = paddr >= `BPB_REG_CTX_BASE &&
                     paddr < `BPB_REG_CTX_BASE + `BPB_NUM_CTX * `BPB_REG_CTX_STRIDE;
  assign wr_ctx = 3'(paddr[11:6] - 6'd4);
  assign wr_off = {paddr[5:2], 2'b00};
  assign strobe_bits = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  assign commit_applied = apb_write && ctx_space && wr_off == `BPB_CTX_CMD &&
                          pwdata[`BPB_CMD_COMMIT] && pstrb[0] &&
                          cfg_valid(
      shadow_cfg_reg[wr_ctx], shadow_nu_reg[wr_ctx]
  );

  assign first_beat = s_axis_tvalid && s_axis_tready && !in_job_reg;
  assign beat_ctx = s_axis_tuser[`BPB_TUSER_CTX_MSB:`BPB_TUSER_CTX_LSB];
  assign beat_tag = s_axis_tuser[`BPB_TUSER_TAG_MSB:`BPB_TUSER_TAG_LSB];

  assign rec_fire = m_axis_tvalid && m_axis_tready;
  assign rec_ctx = m_axis_tdata[`BPB_REC_CTX];
  assign rec_tag = m_axis_tdata[`BPB_REC_TAG];
  assign rec_gen = m_axis_tdata[`BPB_REC_GEN];
  assign rec_status = m_axis_tdata[`BPB_REC_STATUS];

  assign pass_desc = res_half ? pd_half1 : pd_half0;
  assign pass_fire = res_valid && res_accept;
  assign pass_ctx = pass_desc[`BPB_PD_CTX];
  assign pass_sfn = res_fields[73-`BPB_RES_LSB:64-`BPB_RES_LSB];
  assign pass_span = pass_desc[`BPB_PD_SPAN];
  assign pass_x = pass_desc[`BPB_PD_HYP_X];
  assign pass_k = pass_desc[`BPB_PD_HYP_K];
  assign pass_oldest = pass_sfn - {7'd0, pass_span, 1'b0};

  always_comb begin
    rec_known_pass = 1'b0;
    for (int p = 0; p < PASSES; p++) begin
      if (pass_valid_reg[rec_ctx][p] && pass_tag_reg[rec_ctx][p] == rec_tag &&
          pass_gen_reg[rec_ctx][p] == rec_gen &&
          pass_hyp_reg[rec_ctx][p] == m_axis_tdata[`BPB_REC_HYP] &&
          pass_nu_reg[rec_ctx][p] == m_axis_tdata[`BPB_REC_NU] &&
          pass_sfn_reg[rec_ctx][p] == m_axis_tdata[`BPB_REC_SFN]) begin
        rec_known_pass = 1'b1;
      end
    end
  end

  always_comb begin
    pending = 0;
    for (int c = 0; c < CTXS; c++) pending += int'(count_reg[c]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_job_reg <= 1'b0;
      for (int c = 0; c < CTXS; c++) begin
        shadow_cfg_reg[c] <= '0;
        shadow_cfg_reg[c][`BPB_CFG_CELL] <= `BPB_RST_CELL;
        shadow_cfg_reg[c][`BPB_CFG_LMAX] <= `BPB_RST_LMAX;
        shadow_cfg_reg[c][`BPB_CFG_LSIZE] <= `BPB_RST_LSIZE;
        shadow_cfg_reg[c][`BPB_CFG_DEPTH] <= `BPB_RST_DEPTH;
        shadow_cfg_reg[c][`BPB_CFG_SEARCH] <= `BPB_RST_SEARCH;
        shadow_nu_reg[c] <= `BPB_RST_NU;
        gen_reg[c] <= '0;
        rd_ptr_reg[c] <= '0;
        wr_ptr_reg[c] <= '0;
        count_reg[c] <= '0;
        pass_ptr_reg[c] <= '0;
        for (int p = 0; p < PASSES; p++) pass_valid_reg[c][p] <= 1'b0;
      end
    end else begin
      if (s_axis_tvalid && s_axis_tready) in_job_reg <= !s_axis_tlast;

      // Shadow copies and the generation
      if (apb_write && ctx_space && wr_off == `BPB_CTX_CFG) begin
        shadow_cfg_reg[wr_ctx] <= ((shadow_cfg_reg[wr_ctx] & ~strobe_bits) |
                                   (pwdata & strobe_bits)) & CFG_BITS;
      end
      if (apb_write && ctx_space && wr_off == `BPB_CTX_NU && pstrb[0]) begin
        shadow_nu_reg[wr_ctx] <= pwdata[7:0];
      end
      if (commit_applied) gen_reg[wr_ctx] <= gen_reg[wr_ctx] + 1'b1;

      // A first beat takes the generation before a commit of the same cycle
      if (first_beat) begin
        job_tag_reg[beat_ctx][wr_ptr_reg[beat_ctx]] <= beat_tag;
        job_gen_reg[beat_ctx][wr_ptr_reg[beat_ctx]] <= gen_reg[beat_ctx];
        wr_ptr_reg[beat_ctx] <= wr_ptr_reg[beat_ctx] + 1'b1;
      end
      if (rec_fire && count_reg[rec_ctx] != 0) rd_ptr_reg[rec_ctx] <= rd_ptr_reg[rec_ctx] + 1'b1;
      for (int c = 0; c < CTXS; c++) begin
        count_reg[c] <= count_reg[c] + 4'(first_beat && beat_ctx == 3'(c)) -
                        4'(rec_fire && rec_ctx == 3'(c) && count_reg[c] != 0);
      end

      if (pass_fire) begin
        pass_valid_reg[pass_ctx][pass_ptr_reg[pass_ctx]] <= 1'b1;
        pass_tag_reg[pass_ctx][pass_ptr_reg[pass_ctx]] <= pass_desc[`BPB_PD_TAG];
        pass_gen_reg[pass_ctx][pass_ptr_reg[pass_ctx]] <= pass_desc[`BPB_PD_GEN];
        pass_hyp_reg[pass_ctx][pass_ptr_reg[pass_ctx]] <= pass_desc[`BPB_PD_HYP];
        pass_nu_reg[pass_ctx][pass_ptr_reg[pass_ctx]] <= pass_desc[`BPB_PD_NU];
        pass_sfn_reg[pass_ctx][pass_ptr_reg[pass_ctx]] <= pass_sfn;
        pass_ptr_reg[pass_ctx] <= pass_ptr_reg[pass_ctx] + 1'b1;
      end
    end
  end

  // One record per accepted job, in acceptance order within a context
  a_job_room :
  assert property (@(posedge clk) disable iff (!armed) first_beat |-> count_reg[beat_ctx] < 4'(DEPTH))
  else $error("%m: more than %0d jobs of context %0d in flight", DEPTH, beat_ctx);

  a_record_of_job :
  assert property (@(posedge clk) disable iff (!armed) rec_fire |-> count_reg[rec_ctx] != 0)
  else $error("%m: record of context %0d, which has no job in flight", rec_ctx);

  a_record_status :
  assert property (@(posedge clk) disable iff (!armed)
      rec_fire |-> rec_status >= `BPB_ST_DECODED && rec_status <= `BPB_ST_MALFORMED)
  else $error("%m: record status %0d", rec_status);

  a_record_tag :
  assert property (@(posedge clk) disable iff (!armed)
      rec_fire && count_reg[rec_ctx] != 0 |-> rec_tag == job_tag_reg[rec_ctx][rd_ptr_reg[rec_ctx]])
  else
    $error(
        "%m: record of context %0d has tag %0d, its job %0d",
        rec_ctx,
        rec_tag,
        job_tag_reg[rec_ctx][rd_ptr_reg[rec_ctx]]
    );

  a_record_generation :
  assert property (@(posedge clk) disable iff (!armed)
      rec_fire && count_reg[rec_ctx] != 0 |-> rec_gen == job_gen_reg[rec_ctx][rd_ptr_reg[rec_ctx]])
  else
    $error(
        "%m: record of context %0d tag %0d has generation %0d, its snapshot %0d",
        rec_ctx,
        rec_tag,
        rec_gen,
        job_gen_reg[rec_ctx][rd_ptr_reg[rec_ctx]]
    );

  // An accepted combined pass decoded an SFN that fits its hypothesis
  a_pass_oldest_sfn :
  assert property (@(posedge clk) disable iff (!armed)
      pass_fire && pass_span != 2'd0 |-> pass_oldest[3:1] == pass_x)
  else
    $error(
        "%m: accepted pass with SFN %0d, S %0d has x %0d, not %0d",
        pass_sfn,
        pass_span,
        pass_x,
        pass_oldest[3:1]
    );

  a_pass_flips :
  assert property (@(posedge clk) disable iff (!armed)
      pass_fire && pass_span != 2'd0 |-> $countones(
      pass_oldest[9:4] ^ pass_sfn[9:4]
  ) == pass_k)
  else $error("%m: accepted pass with SFN %0d, S %0d has k %0d", pass_sfn, pass_span, pass_k);

  // A DECODED record reports one of its job's accepted passes
  a_decoded_pass :
  assert property (@(posedge clk) disable iff (!armed)
      rec_fire && rec_status == `BPB_ST_DECODED |-> rec_known_pass)
  else
    $error(
        "%m: DECODED record of context %0d tag %0d hyp %0d SFN %0d matches no accepted pass",
        rec_ctx,
        rec_tag,
        m_axis_tdata[`BPB_REC_HYP],
        m_axis_tdata[`BPB_REC_SFN]
    );

endmodule

bind bpb_top bpb_top_chk u_bpb_top_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tuser (s_axis_tuser),
    .s_axis_tlast (s_axis_tlast),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .pready       (pready),
    .res_valid    (u_post.res_valid),
    .res_half     (u_post.res_half),
    .res_accept   (u_post.res_accept),
    .res_fields   (u_post.res_fields),
    .pd_half0     (u_scd.pd_half0),
    .pd_half1     (u_scd.pd_half1)
);
