// Behavioural model of the 256 x 32 two-port SRAM macro for simulation
// The BIST pins are not modelled beyond a check that BIST_EN is held low.
/* verilator lint_off UNUSEDSIGNAL */
module RM_IHPSG13_2P_256x32_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 7:0] A_ADDR,
    input  wire [31:0] A_DIN,
    input  wire [31:0] A_BM,
    input  wire        A_DLY,
    output wire [31:0] A_DOUT,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 7:0] A_BIST_ADDR,
    input  wire [31:0] A_BIST_DIN,
    input  wire [31:0] A_BIST_BM,
    input  wire        B_CLK,
    input  wire        B_MEN,
    input  wire        B_WEN,
    input  wire        B_REN,
    input  wire [ 7:0] B_ADDR,
    input  wire [31:0] B_DIN,
    input  wire [31:0] B_BM,
    input  wire        B_DLY,
    output wire [31:0] B_DOUT,
    input  wire        B_BIST_CLK,
    input  wire        B_BIST_EN,
    input  wire        B_BIST_MEN,
    input  wire        B_BIST_WEN,
    input  wire        B_BIST_REN,
    input  wire [ 7:0] B_BIST_ADDR,
    input  wire [31:0] B_BIST_DIN,
    input  wire [31:0] B_BIST_BM
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam WIDTH = 32;
  localparam DEPTH = 256;

  // Both ports write the array from their own clocks, as the macro does.
  /* verilator lint_off MULTIDRIVEN */
  reg     [WIDTH-1:0] memory                   [0:DEPTH-1];
  reg                 written                  [0:DEPTH-1];
  /* verilator lint_on MULTIDRIVEN */
  reg     [WIDTH-1:0] a_dout_reg;
  reg     [WIDTH-1:0] b_dout_reg;
  reg                 allow_blind_read;
  integer             index;

  wire                a_write = A_MEN && A_WEN;
  wire                b_write = B_MEN && B_WEN;
  wire                a_read = A_MEN && A_REN;
  wire                b_read = B_MEN && B_REN;

  assign A_DOUT = a_dout_reg;
  assign B_DOUT = b_dout_reg;

  initial begin
    allow_blind_read = $test$plusargs("ram_allow_unwritten_read");
    for (index = 0; index < DEPTH; index = index + 1) begin
      written[index] = 1'b0;
    end
  end

  // The datasheet shows no output after a write without a read, so the model
  // makes it unknown there.

  // Port A
  always @(posedge A_CLK) begin
    if (A_BIST_EN !== 1'b0 || A_DLY !== 1'b1) begin
      $error("%m: BIST_EN must be 0 and DLY 1 (BIST_EN=%b DLY=%b)", A_BIST_EN, A_DLY);
    end
    if (a_write) begin
      memory[A_ADDR]  <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
      written[A_ADDR] <= 1'b1;
    end
    if (a_read) begin
      if (!written[A_ADDR] && !a_write && !allow_blind_read) begin
        $error("%m: port A reads word %0d before it was written", A_ADDR);
      end
      if (b_write && B_CLK === 1'b1 && B_ADDR == A_ADDR) begin
        a_dout_reg <= {WIDTH{1'bx}};
      end else if (a_write) begin
        a_dout_reg <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
      end else begin
        a_dout_reg <= memory[A_ADDR];
      end
    end else if (a_write) begin
      a_dout_reg <= {WIDTH{1'bx}};
    end
  end

  // Port B
  always @(posedge B_CLK) begin
    if (B_BIST_EN !== 1'b0 || B_DLY !== 1'b1) begin
      $error("%m: BIST_EN must be 0 and DLY 1 (BIST_EN=%b DLY=%b)", B_BIST_EN, B_DLY);
    end
    if (b_write) begin
      memory[B_ADDR]  <= (memory[B_ADDR] & ~B_BM) | (B_DIN & B_BM);
      written[B_ADDR] <= 1'b1;
    end
    if (b_read) begin
      if (!written[B_ADDR] && !b_write && !allow_blind_read) begin
        $error("%m: port B reads word %0d before it was written", B_ADDR);
      end
      if (a_write && A_CLK === 1'b1 && A_ADDR == B_ADDR) begin
        b_dout_reg <= {WIDTH{1'bx}};
      end else if (b_write) begin
        b_dout_reg <= (memory[B_ADDR] & ~B_BM) | (B_DIN & B_BM);
      end else begin
        b_dout_reg <= memory[B_ADDR];
      end
    end else if (b_write) begin
      b_dout_reg <= {WIDTH{1'bx}};
    end
  end

endmodule
