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

  reg                     sq_valid_reg;
  reg                     sq_last_reg;
  reg         [ SQ_W-1:0] sq_re_reg;
  reg         [ SQ_W-1:0] sq_im_reg;
  reg                     pair_valid_reg;
  reg                     pair_last_reg;
  reg         [ SQ_W-1:0] pair_reg;
  reg                     total_valid_reg;
  reg         [SUM_W-1:0] total_reg;
  wire signed [ SQ_W-1:0] square_re = $signed(in_re) * $signed(in_re);
  wire signed [ SQ_W-1:0] square_im = $signed(in_im) * $signed(in_im);

  // Control
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      sq_valid_reg    <= 1'b0;
      sq_last_reg     <= 1'b0;
      pair_valid_reg  <= 1'b0;
      pair_last_reg   <= 1'b0;
      total_valid_reg <= 1'b0;
      total_reg       <= {SUM_W{1'b0}};
    end else begin
      sq_valid_reg    <= in_valid;
      sq_last_reg     <= in_valid && in_last;
      pair_valid_reg  <= sq_valid_reg;
      pair_last_reg   <= sq_last_reg;
      total_valid_reg <= pair_last_reg;
      if (pair_valid_reg) begin
        total_reg <= total_reg + {{(SUM_W - SQ_W) {1'b0}}, pair_reg};
      end
    end
  end

  // Squares and their sum
  // Both squares are at most 2^(2 IN_W - 2), so their sum fits 2 IN_W bits.
  always @(posedge clk) begin
    if (in_valid) begin
      sq_re_reg <= square_re;
      sq_im_reg <= square_im;
    end
    if (sq_valid_reg) begin
      pair_reg <= sq_re_reg + sq_im_reg;
    end
  end

  assign total_valid = total_valid_reg;
  assign total       = total_reg;

endmodule
