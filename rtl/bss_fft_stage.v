// One radix-2 decimation-in-frequency stage with a delay-feedback line. The
// first half of each block of 2h samples enters the line while the line's
// previous contents leave, and in the second half the stage forms the
// butterflies with the delayed values. One result of each leaves at once and
// the other waits in the line for the next first half. Results that need a
// twiddle pass the multiplier on the way out, so a stored value never waits
// for a product.

`include "bss_defs.vh"

module bss_fft_stage #(
    parameter STAGE = 0,
    parameter IN_W  = `BSS_FFT_DATA_W
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         clear,
    input  wire                         kill,
    input  wire                         in_valid,
    input  wire [           2*IN_W-1:0] in_data,
    output wire                         out_valid,
    output wire [2*`BSS_FFT_DATA_W-1:0] out_data
);

  `include "bss_tables.vh"

  // The first stage keeps the 16-bit corrected samples and its rounded sums
  // in the line and sends its differences out at once, so the line stays 32
  // bits wide. Every later stage sends the sum at once and stores the
  // difference, as a delay-feedback stage usually does.
  localparam FIRST = (STAGE == 0);
  localparam LINE_W = FIRST ? `BSS_IQ_W : `BSS_FFT_DATA_W + 1;
  localparam DATA_W = `BSS_FFT_DATA_W;
  localparam PRE_W = `BSS_FFT_DATA_W + 1;
  localparam TW_W = `BSS_TWIDDLE_W;
  localparam PRODUCT_W = PRE_W + TW_W;
  localparam SUM_W = PRODUCT_W + 1;
  localparam SHIFT = 15;
  localparam [SUM_W-1:0] HALF_LSB = 1 << (SHIFT - 1);
  localparam SPAN = (`BSS_FFT_N / 2) >> STAGE;
  localparam COUNT_W = 8 - STAGE;
  localparam INDEX_W = (COUNT_W > 1) ? COUNT_W - 1 : 1;
  localparam TW_INDEX_W = 7;
  localparam PIPE = (SPAN > 2);
  localparam OUT_LAT = PIPE ? 2 : 1;

  reg        [   COUNT_W-1:0] count_reg;
  reg        [  2*LINE_W-1:0] line_reg                           [0:SPAN-1];

  reg        [     OUT_LAT:0] valid_reg;
  reg signed [     PRE_W-1:0] pre_re_reg;
  reg signed [     PRE_W-1:0] pre_im_reg;
  reg signed [      TW_W-1:0] tw_re_reg;
  reg signed [      TW_W-1:0] tw_im_reg;
  reg                         rotate_reg;
  reg        [  2*DATA_W-1:0] out_data_reg;

  wire       [   INDEX_W-1:0] index;
  wire       [TW_INDEX_W-1:0] tw_step;
  wire                        second_half = count_reg[COUNT_W-1];

  // Position in the half block, and its twiddle j 2^t
  generate
    if (COUNT_W > 1) begin : g_index
      assign index = count_reg[INDEX_W-1:0];
    end else begin : g_single
      assign index = 1'b0;
    end
    if (STAGE == 0) begin : g_step_first
      assign tw_step = index;
    end else if (COUNT_W > 1) begin : g_step
      assign tw_step = {index, {STAGE{1'b0}}};
    end else begin : g_step_last
      assign tw_step = {TW_INDEX_W{1'b0}};
    end
  endgenerate

  function signed [PRE_W-1:0] extend_line;
    input [LINE_W-1:0] value;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < PRE_W; bit_index = bit_index + 1) begin
        extend_line[bit_index] = value[(bit_index<LINE_W)?bit_index : LINE_W-1];
      end
    end
  endfunction

  function signed [PRE_W-1:0] extend_in;
    input [IN_W-1:0] value;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < PRE_W; bit_index = bit_index + 1) begin
        extend_in[bit_index] = value[(bit_index<IN_W)?bit_index : IN_W-1];
      end
    end
  endfunction

  // Butterfly inputs
  wire [2*LINE_W-1:0] line_out = line_reg[index];
  wire signed [PRE_W-1:0] a_re = extend_line(line_out[LINE_W-1:0]);
  wire signed [PRE_W-1:0] a_im = extend_line(line_out[2*LINE_W-1:LINE_W]);
  wire signed [PRE_W-1:0] b_re = extend_in(in_data[IN_W-1:0]);
  wire signed [PRE_W-1:0] b_im = extend_in(in_data[2*IN_W-1:IN_W]);
  wire signed [PRE_W:0] one = 1;

  // The sum of two values keeps its top bit, and the halving drops bit 0.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRE_W:0] sum_re = a_re + b_re + one;
  wire signed [PRE_W:0] sum_im = a_im + b_im + one;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [PRE_W-1:0] half_re = sum_re[PRE_W:1];
  wire signed [PRE_W-1:0] half_im = sum_im[PRE_W:1];
  wire signed [PRE_W-1:0] diff_re = a_re - b_re;
  wire signed [PRE_W-1:0] diff_im = a_im - b_im;

  // Stage step
  reg [2*LINE_W-1:0] line_in;
  reg signed [PRE_W-1:0] pre_re;
  reg signed [PRE_W-1:0] pre_im;
  reg rotate;
  reg [TW_INDEX_W-1:0] tw_index;

  always @(*) begin
    tw_index = {TW_INDEX_W{1'b0}};
    if (!second_half) begin
      line_in  = {b_im[LINE_W-1:0], b_re[LINE_W-1:0]};
      pre_re   = a_re;
      pre_im   = a_im;
      rotate   = !FIRST;
      tw_index = tw_step;
    end else if (FIRST) begin
      line_in  = {half_im[LINE_W-1:0], half_re[LINE_W-1:0]};
      pre_re   = diff_re;
      pre_im   = diff_im;
      rotate   = 1'b1;
      tw_index = tw_step;
    end else begin
      line_in = {diff_im[LINE_W-1:0], diff_re[LINE_W-1:0]};
      pre_re  = half_re;
      pre_im  = half_im;
      rotate  = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      count_reg <= {COUNT_W{1'b0}};
    end else if (in_valid) begin
      count_reg <= count_reg + 1'b1;
    end
    if (in_valid) begin
      line_reg[index] <= line_in;
    end
  end

  // Twiddle product on the way out
  // A stage with more than two twiddles registers its four products and sums
  // them a cycle later. The last two stages multiply by 1 and -j only, which
  // synthesis reduces to shifts, so they keep the single cycle.
  wire [2*TW_W-1:0] twiddle = bss_twiddle(tw_index);
  wire signed [PRODUCT_W-1:0] rr;
  wire signed [PRODUCT_W-1:0] ii;
  wire signed [PRODUCT_W-1:0] ri;
  wire signed [PRODUCT_W-1:0] ir;
  wire rotate_out;
  wire [DATA_W-1:0] pass_re;
  wire [DATA_W-1:0] pass_im;

  generate
    if (PIPE) begin : g_products
      reg signed [PRODUCT_W-1:0] rr_reg;
      reg signed [PRODUCT_W-1:0] ii_reg;
      reg signed [PRODUCT_W-1:0] ri_reg;
      reg signed [PRODUCT_W-1:0] ir_reg;
      reg rotate_out_reg;
      reg [DATA_W-1:0] pass_re_reg;
      reg [DATA_W-1:0] pass_im_reg;

      always @(posedge clk) begin
        rr_reg         <= pre_re_reg * tw_re_reg;
        ii_reg         <= pre_im_reg * tw_im_reg;
        ri_reg         <= pre_re_reg * tw_im_reg;
        ir_reg         <= pre_im_reg * tw_re_reg;
        rotate_out_reg <= rotate_reg;
        pass_re_reg    <= pre_re_reg[DATA_W-1:0];
        pass_im_reg    <= pre_im_reg[DATA_W-1:0];
      end

      assign rr         = rr_reg;
      assign ii         = ii_reg;
      assign ri         = ri_reg;
      assign ir         = ir_reg;
      assign rotate_out = rotate_out_reg;
      assign pass_re    = pass_re_reg;
      assign pass_im    = pass_im_reg;
    end else begin : g_direct
      assign rr         = pre_re_reg * tw_re_reg;
      assign ii         = pre_im_reg * tw_im_reg;
      assign ri         = pre_re_reg * tw_im_reg;
      assign ir         = pre_im_reg * tw_re_reg;
      assign rotate_out = rotate_reg;
      assign pass_re    = pre_re_reg[DATA_W-1:0];
      assign pass_im    = pre_im_reg[DATA_W-1:0];
    end
  endgenerate

  // The rounding shift drops the low bits, and no result needs more than
  // 18 bits, so the top bits of the sums are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] rot_re = rr - ii + $signed(HALF_LSB);
  wire signed [SUM_W-1:0] rot_im = ri + ir + $signed(HALF_LSB);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n || kill) begin
      valid_reg <= {(OUT_LAT + 1) {1'b0}};
    end else begin
      valid_reg <= {valid_reg[OUT_LAT-1:0], in_valid};
    end
  end

  always @(posedge clk) begin
    pre_re_reg <= pre_re;
    pre_im_reg <= pre_im;
    tw_re_reg  <= twiddle[TW_W-1:0];
    tw_im_reg  <= twiddle[2*TW_W-1:TW_W];
    rotate_reg <= rotate;

    if (rotate_out) begin
      out_data_reg <= {rot_im[SHIFT+DATA_W-1:SHIFT], rot_re[SHIFT+DATA_W-1:SHIFT]};
    end else begin
      out_data_reg <= {pass_im, pass_re};
    end
  end

  assign out_valid = valid_reg[OUT_LAT];
  assign out_data  = out_data_reg;

endmodule
