// Sum of |x|^2 over a pass of the SSS search, squares and sum in their own stages

module bss_sss_energy #(
    parameter IN_W  = 16,
    parameter SUM_W = 40
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             in_valid,
    input  wire             in_last,
    input  wire [ IN_W-1:0] in_re,
    input  wire [ IN_W-1:0] in_im,
    output wire             total_valid,
    output wire [SUM_W-1:0] total
);

  localparam SQ_W = 2 * IN_W;
  localparam LOW_W = SUM_W / 2;
  localparam HIGH_W = SUM_W - LOW_W;
  localparam SQ_HIGH_W = SQ_W - LOW_W;

  reg                     sq_valid_reg;
  reg                     sq_last_reg;
  reg         [ SQ_W-1:0] sq_re_reg;
  reg         [ SQ_W-1:0] sq_im_reg;
  reg                     low_valid_reg;
  reg                     low_last_reg;
  reg                     total_valid_reg;
  reg         [LOW_W-1:0] low_reg;
  reg         [      1:0] carry_reg;
  reg [SQ_HIGH_W-1:0] high_re_reg;
  reg [SQ_HIGH_W-1:0] high_im_reg;
  reg [HIGH_W-1:0] high_reg;
  wire signed [ SQ_W-1:0] square_re = $signed(in_re) * $signed(in_re);
  wire signed [ SQ_W-1:0] square_im = $signed(in_im) * $signed(in_im);
  wire [LOW_W+1:0] low_sum = {2'b00, low_reg} + {2'b00, sq_re_reg[LOW_W-1:0]}
      + {2'b00, sq_im_reg[LOW_W-1:0]};

  // Control and split sum
  // The low half takes the low parts of both squares, and the high half takes
  // their high parts and the low half's carry one cycle later, so no carry
  // runs the full width in one cycle. The total is whole in the same cycle as
  // total_valid.
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      sq_valid_reg    <= 1'b0;
      sq_last_reg     <= 1'b0;
      low_valid_reg   <= 1'b0;
      low_last_reg    <= 1'b0;
      total_valid_reg <= 1'b0;
      low_reg         <= {LOW_W{1'b0}};
      carry_reg       <= 2'b00;
      high_reg        <= {HIGH_W{1'b0}};
    end else begin
      sq_valid_reg    <= in_valid;
      sq_last_reg     <= in_valid && in_last;
      low_valid_reg   <= sq_valid_reg;
      low_last_reg    <= sq_last_reg;
      total_valid_reg <= low_last_reg;
      if (sq_valid_reg) begin
        low_reg   <= low_sum[LOW_W-1:0];
        carry_reg <= low_sum[LOW_W+1:LOW_W];
      end
      if (low_valid_reg) begin
        high_reg <= high_reg + {{(HIGH_W - SQ_HIGH_W) {1'b0}}, high_re_reg}
            + {{(HIGH_W - SQ_HIGH_W) {1'b0}}, high_im_reg} + {{(HIGH_W - 2) {1'b0}}, carry_reg};
      end
    end
  end

  // Squares
  always @(posedge clk) begin
    if (in_valid) begin
      sq_re_reg <= square_re;
      sq_im_reg <= square_im;
    end
    if (sq_valid_reg) begin
      high_re_reg <= sq_re_reg[SQ_W-1:LOW_W];
      high_im_reg <= sq_im_reg[SQ_W-1:LOW_W];
    end
  end

  assign total_valid = total_valid_reg;
  assign total       = {high_reg, low_reg};

endmodule
