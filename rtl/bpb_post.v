// Pass result check. The ranked paths are taken one per cycle in rank order,
// and the first whose CRC-24C holds is the candidate. We then undo the first
// scrambling with the v the candidate carries and the payload interleaving,
// and accept the candidate when it agrees with every known bit and, for a
// combined pass, with its timing hypothesis. The record fields follow.

`include "bpb_defs.vh"

module bpb_post (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               rank_valid,
    input  wire                               rank_half,
    input  wire [           `BPB_LSIZE_W-1:0] rank_count,
    input  wire [   `BPB_LIST_MAX*`BPB_K-1:0] rank_bits_flat,
    input  wire [`BPB_LIST_MAX*`BPB_PM_W-1:0] rank_metric_flat,
    output wire                               rank_ack,
    // The post check reads the fields it needs, not the whole descriptor.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              `BPB_PD_W-1:0] pd_half0,
    input  wire [              `BPB_PD_W-1:0] pd_half1,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                               res_valid,
    output wire                               res_half,
    output wire                               res_accept,
    output wire [              `BPB_PM_W-1:0] res_metric,
    output wire [             `BPB_RES_W-1:0] res_fields
);

  `include "bpb_payload_tables.vh"

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_CHECK = 2'd1;
  localparam [1:0] ST_UNPACK = 2'd2;
  localparam [1:0] ST_DONE = 2'd3;

  integer i;
  integer j;
  integer k;
  integer r;

  reg [1:0] state_reg;
  reg [`BPB_PATH_W-1:0] rank_index_reg;
  reg half_reg;
  reg found_reg;
  reg [`BPB_A-1:0] block_reg;
  reg [`BPB_PM_W-1:0] metric_reg;
  reg res_accept_reg;
  reg [`BPB_PM_W-1:0] res_metric_reg;
  // Bits 7:3 hold the record's reserved bits and stay zero.
  reg [`BPB_RES_W-1:0] res_fields_reg;

  // Descriptor fields of the half being checked
  wire [`BPB_NU_W-1:0] pass_nu = half_reg ? pd_half1[`BPB_PD_NU] : pd_half0[`BPB_PD_NU];
  wire [1:0] pass_span = half_reg ? pd_half1[`BPB_PD_SPAN] : pd_half0[`BPB_PD_SPAN];
  wire [2:0] pass_x = half_reg ? pd_half1[`BPB_PD_HYP_X] : pd_half0[`BPB_PD_HYP_X];
  wire [2:0] pass_k = half_reg ? pd_half1[`BPB_PD_HYP_K] : pd_half0[`BPB_PD_HYP_K];
  wire [`BPB_LMAX_W-1:0] pass_lmax = half_reg ? pd_half1[`BPB_PD_LMAX] : pd_half0[`BPB_PD_LMAX];
  wire [`BPB_A-1:0] pass_kmask = half_reg ? pd_half1[`BPB_PD_KMASK] : pd_half0[`BPB_PD_KMASK];
  wire [`BPB_A-1:0] pass_kval = half_reg ? pd_half1[`BPB_PD_KVAL] : pd_half0[`BPB_PD_KVAL];
  wire [4*`BPB_A-1:0] pass_scr = half_reg ? pd_half1[`BPB_PD_SCR] : pd_half0[`BPB_PD_SCR];

  // CRC check of the path at rank_index_reg, c(PI(k)) = c'(k)
  reg [`BPB_K-1:0] ranked_bits;
  reg [`BPB_PM_W-1:0] ranked_metric;
  reg [`BPB_K-1:0] block;
  reg [`BPB_CRC_W-1:0] parity;

  always @(*) begin
    ranked_bits   = rank_bits_flat[0+:`BPB_K];
    ranked_metric = rank_metric_flat[0+:`BPB_PM_W];
    for (r = 0; r < `BPB_LIST_MAX; r = r + 1) begin
      if (rank_index_reg == r[`BPB_PATH_W-1:0]) begin
        ranked_bits   = rank_bits_flat[`BPB_K*r+:`BPB_K];
        ranked_metric = rank_metric_flat[`BPB_PM_W*r+:`BPB_PM_W];
      end
    end
    block = {`BPB_K{1'b0}};
    for (k = 0; k < `BPB_K; k = k + 1) begin
      block[CODE_PI[`BPB_K_W*k+:`BPB_K_W]] = ranked_bits[k];
    end
    parity = {`BPB_CRC_W{1'b0}};
    for (i = 0; i < `BPB_A; i = i + 1) begin
      if (block[i]) begin
        parity = parity ^ CODE_CRC_ROW[`BPB_CRC_W*i+:`BPB_CRC_W];
      end
    end
  end

  wire crc_pass = (parity == block[`BPB_K-1:`BPB_A]);
  wire last_rank = ({1'b0, rank_index_reg} + 1'b1 >= rank_count);

  // Payload: v from the unscrambled SFN bits 2 and 1, then descramble
  wire [`BPB_A-1:0] block_payload = block_reg;
  wire [1:0] block_v = {
    block_payload[PAY_POS[PAY_POS_W*(`BPB_PAY_SFN_LO_FIRST+1)+:PAY_POS_W]],
    block_payload[PAY_POS[PAY_POS_W*(`BPB_PAY_SFN_LO_FIRST+2)+:PAY_POS_W]]
  };
  reg [`BPB_A-1:0] scr;
  reg [`BPB_A-1:0] a_prime;
  reg [`BPB_A-1:0] payload;

  always @(*) begin
    case (block_v)
      2'd0: scr = pass_scr[0+:`BPB_A];
      2'd1: scr = pass_scr[`BPB_A+:`BPB_A];
      2'd2: scr = pass_scr[2*`BPB_A+:`BPB_A];
      default: scr = pass_scr[3*`BPB_A+:`BPB_A];
    endcase
    a_prime = block_payload ^ scr;
    for (j = 0; j < `BPB_A; j = j + 1) begin
      payload[j] = a_prime[PAY_POS[PAY_POS_W*j+:PAY_POS_W]];
    end
  end

  // SFN and the hypothesis check
  reg [`BPB_SFN_W-1:0] sfn;
  reg [`BPB_SFN_W-1:0] oldest_sfn;
  reg [           2:0] flips;

  always @(*) begin
    for (j = 0; j < 6; j = j + 1) begin
      sfn[9-j] = payload[`BPB_PAY_SFN_HI_FIRST+j];
    end
    for (j = 0; j < 4; j = j + 1) begin
      sfn[3-j] = payload[`BPB_PAY_SFN_LO_FIRST+j];
    end
    oldest_sfn = sfn - {7'd0, pass_span, 1'b0};
    flips = 3'd0;
    for (j = 4; j < `BPB_SFN_W; j = j + 1) begin
      flips = flips + {2'd0, oldest_sfn[j] ^ sfn[j]};
    end
  end

  wire known_ok = ((payload ^ pass_kval) & pass_kmask) == {`BPB_A{1'b0}};
  wire hyp_ok = (pass_span == 2'd0) || (oldest_sfn[3:1] == pass_x && flips == pass_k);
  wire accept = found_reg && known_ok && hyp_ok;

  // Record bits 127:56
  reg [`BPB_REC_W-1:`BPB_RES_LSB] fields;
  reg [3:0] subcarrier_offset;
  reg [7:0] pdcch_config;

  always @(*) begin
    fields = {`BPB_RES_W{1'b0}};
    fields[`BPB_REC_CELL_BARRED] = payload[`BPB_PAY_BARRED];
    fields[`BPB_REC_INTRA_FREQ] = payload[`BPB_PAY_INTRA];
    fields[`BPB_REC_SPARE] = payload[`BPB_PAY_SPARE];
    fields[`BPB_REC_SFN] = sfn;
    fields[`BPB_REC_HRF] = payload[`BPB_PAY_HRF];
    case (pass_lmax)
      `BPB_LMAX_64: begin
        fields[`BPB_REC_SSB_INDEX] = {
          payload[`BPB_PAY_EXTRA_FIRST],
          payload[`BPB_PAY_EXTRA_FIRST+1],
          payload[`BPB_PAY_EXTRA_FIRST+2],
          pass_nu
        };
      end
      `BPB_LMAX_8: fields[`BPB_REC_SSB_INDEX] = {3'd0, pass_nu};
      default: fields[`BPB_REC_SSB_INDEX] = {4'd0, pass_nu[1:0]};
    endcase
    fields[`BPB_REC_KSSB_MSB]   = (pass_lmax != `BPB_LMAX_64) && payload[`BPB_PAY_EXTRA_FIRST];
    fields[`BPB_REC_SCS_COMMON] = payload[`BPB_PAY_SCS];
    for (j = 0; j < 4; j = j + 1) begin
      subcarrier_offset[3-j] = payload[`BPB_PAY_SSB_SC_FIRST+j];
    end
    for (j = 0; j < 8; j = j + 1) begin
      pdcch_config[7-j] = payload[`BPB_PAY_PDCCH_FIRST+j];
    end
    fields[`BPB_REC_SSB_SC_OFS] = subcarrier_offset;
    fields[`BPB_REC_DMRS_TYPEA] = payload[`BPB_PAY_DMRS];
    fields[`BPB_REC_PDCCH_SIB1] = pdcch_config;
    fields[`BPB_REC_PAYLOAD] = payload;
  end

  // Control
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      rank_index_reg <= {`BPB_PATH_W{1'b0}};
      half_reg       <= 1'b0;
      found_reg      <= 1'b0;
      block_reg      <= {`BPB_A{1'b0}};
      metric_reg     <= {`BPB_PM_W{1'b0}};
      res_accept_reg <= 1'b0;
      res_metric_reg <= {`BPB_PM_W{1'b0}};
      res_fields_reg <= {`BPB_RES_W{1'b0}};
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (rank_valid) begin
            rank_index_reg <= {`BPB_PATH_W{1'b0}};
            half_reg       <= rank_half;
            found_reg      <= 1'b0;
            state_reg      <= ST_CHECK;
          end
        end
        ST_CHECK: begin
          if (crc_pass && {1'b0, rank_index_reg} < rank_count) begin
            found_reg  <= 1'b1;
            block_reg  <= block[`BPB_A-1:0];
            metric_reg <= ranked_metric;
            state_reg  <= ST_UNPACK;
          end else if (last_rank) begin
            state_reg <= ST_UNPACK;
          end else begin
            rank_index_reg <= rank_index_reg + 1'b1;
          end
        end
        ST_UNPACK: begin
          res_accept_reg <= accept;
          res_metric_reg <= accept ? metric_reg : {`BPB_PM_W{1'b0}};
          res_fields_reg <= accept ? fields : {`BPB_RES_W{1'b0}};
          state_reg      <= ST_DONE;
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  assign rank_ack   = (state_reg == ST_DONE);
  assign res_valid  = (state_reg == ST_DONE);
  assign res_half   = half_reg;
  assign res_accept = res_accept_reg;
  assign res_metric = res_metric_reg;
  assign res_fields = res_fields_reg;

endmodule
