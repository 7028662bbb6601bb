// This unit turns each job sample back by the coarse offset. The phase comes
// from the sample's offset to the window start, so samples can come in any
// order. The quarter-wave table and its symmetry give sine and cosine, and
// the rotation rounds and saturates to 16 bits.

`include "bss_defs.vh"

module bss_fft_nco #(
    parameter OFFSET_W = 11
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     kill,
    input  wire [  `BSS_FREQ_W-1:0] coarse,
    input  wire                     in_valid,
    input  wire [`BSS_SAMPLE_W-1:0] in_data,
    input  wire [     OFFSET_W-1:0] in_offset,
    output wire                     out_valid,
    output wire [`BSS_SAMPLE_W-1:0] out_data
);

  `include "bss_tables.vh"

  localparam IQ_W = `BSS_IQ_W;
  localparam PHASE_W = `BSS_NCO_PHASE_W;
  localparam INDEX_W = `BSS_NCO_INDEX_W;
  localparam PRODUCT_W = 2 * IQ_W;
  localparam SUM_W = PRODUCT_W + 1;
  localparam SHIFT = 14;
  localparam [SUM_W-1:0] HALF_LSB = 1 << (SHIFT - 1);
  localparam ROUND_W = SUM_W - SHIFT;
  localparam TABLE_ADDR_W = 9;
  localparam [INDEX_W-1:0] QUARTER = 1 << (INDEX_W - 2);
  localparam [TABLE_ADDR_W:0] HALF_TURN = 1 << (INDEX_W - 1);
  localparam STAGES = 5;
  localparam signed [ROUND_W-1:0] MAX_IQ = (1 << (IQ_W - 1)) - 1;
  localparam signed [ROUND_W-1:0] MIN_IQ = -(1 << (IQ_W - 1));

  reg        [       STAGES-1:0] valid_reg;
  reg        [`BSS_SAMPLE_W-1:0] sample_reg   [0:STAGES-2];

  reg        [      PHASE_W-1:0] phase_reg;
  reg        [ TABLE_ADDR_W-1:0] sin_addr_reg;
  reg        [ TABLE_ADDR_W-1:0] cos_addr_reg;
  reg                            sin_neg_reg;
  reg                            cos_neg_reg;
  reg signed [         IQ_W-1:0] cos_reg;
  reg signed [         IQ_W-1:0] sin_reg;
  reg signed [    PRODUCT_W-1:0] re_cos_reg;
  reg signed [    PRODUCT_W-1:0] im_sin_reg;
  reg signed [    PRODUCT_W-1:0] im_cos_reg;
  reg signed [    PRODUCT_W-1:0] re_sin_reg;
  reg        [`BSS_SAMPLE_W-1:0] out_data_reg;

  integer                        stage;

  function [TABLE_ADDR_W-1:0] fold;
    input [TABLE_ADDR_W-1:0] index;
    reg [TABLE_ADDR_W:0] folded;
    begin
      folded = {1'b0, index};
      if (folded > {1'b0, QUARTER[TABLE_ADDR_W-1:0]}) begin
        folded = HALF_TURN - folded;
      end
      fold = folded[TABLE_ADDR_W-1:0];
    end
  endfunction

  function signed [IQ_W-1:0] sat16;
    input signed [ROUND_W-1:0] value;
    begin
      if (value > MAX_IQ) begin
        sat16 = MAX_IQ[IQ_W-1:0];
      end else if (value < MIN_IQ) begin
        sat16 = MIN_IQ[IQ_W-1:0];
      end else begin
        sat16 = value[IQ_W-1:0];
      end
    end
  endfunction

  // Phase, offset times coarse, modulo one turn. The index keeps the top
  // bits of the rounded phase and the rotation drops the low bits of its sums.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [IQ_W+OFFSET_W:0] phase_full = $signed(coarse) * $signed({1'b0, in_offset});

  wire [PHASE_W:0] phase_round = {1'b0, phase_reg} + (1 << (PHASE_W - INDEX_W - 1));
  wire [INDEX_W-1:0] sin_index = phase_round[PHASE_W-1:PHASE_W-INDEX_W];
  wire [INDEX_W-1:0] cos_index = sin_index + QUARTER;

  wire signed [SUM_W-1:0] re_sum = re_cos_reg + im_sin_reg + $signed(HALF_LSB);
  wire signed [SUM_W-1:0] im_sum = im_cos_reg - re_sin_reg + $signed(HALF_LSB);
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [ROUND_W-1:0] re_round = re_sum[SUM_W-1:SHIFT];
  wire signed [ROUND_W-1:0] im_round = im_sum[SUM_W-1:SHIFT];

  wire signed [IQ_W-1:0] x_re = sample_reg[2][IQ_W-1:0];
  wire signed [IQ_W-1:0] x_im = sample_reg[2][2*IQ_W-1:IQ_W];

  always @(posedge clk) begin
    if (!rst_n || kill) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    sample_reg[0] <= in_data;
    for (stage = 1; stage < STAGES - 2; stage = stage + 1) begin
      sample_reg[stage] <= sample_reg[stage-1];
    end

    phase_reg <= phase_full[PHASE_W-1:0];

    sin_addr_reg <= fold(sin_index[TABLE_ADDR_W-1:0]);
    cos_addr_reg <= fold(cos_index[TABLE_ADDR_W-1:0]);
    sin_neg_reg <= sin_index[INDEX_W-1];
    cos_neg_reg <= cos_index[INDEX_W-1];

    sin_reg <= sin_neg_reg ? -$signed(
        bss_nco_sin(sin_addr_reg)
    ) : $signed(
        bss_nco_sin(sin_addr_reg)
    );
    cos_reg <= cos_neg_reg ? -$signed(
        bss_nco_sin(cos_addr_reg)
    ) : $signed(
        bss_nco_sin(cos_addr_reg)
    );

    re_cos_reg <= x_re * cos_reg;
    im_sin_reg <= x_im * sin_reg;
    im_cos_reg <= x_im * cos_reg;
    re_sin_reg <= x_re * sin_reg;

    out_data_reg <= {sat16(im_round), sat16(re_round)};
  end

  assign out_valid = valid_reg[STAGES-1];
  assign out_data  = out_data_reg;

endmodule
