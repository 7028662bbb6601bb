// Behavioural model of the 1024 x 32 single-port SRAM macro for simulation
// The BIST pins are not modelled beyond a check that BIST_EN is held low.
/* verilator lint_off UNUSEDSIGNAL */
module RM_IHPSG13_1P_1024x32_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [9:0] A_ADDR,
    input  wire [31:0] A_DIN,
    input  wire [31:0] A_BM,
    input  wire        A_DLY,
    output wire [31:0] A_DOUT,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [9:0] A_BIST_ADDR,
    input  wire [31:0] A_BIST_DIN,
    input  wire [31:0] A_BIST_BM
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam WIDTH = 32;
  localparam DEPTH = 1024;

  reg     [WIDTH-1:0] memory                 [0:DEPTH-1];
  reg                 written                [0:DEPTH-1];
  reg     [WIDTH-1:0] dout_reg;
  reg                 allow_blind_read;
  integer             index;

  wire                write = A_MEN && A_WEN;
  wire                read = A_MEN && A_REN;
  wire    [WIDTH-1:0] merged;

  assign merged = (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
  assign A_DOUT = dout_reg;

  initial begin
    allow_blind_read = $test$plusargs("ram_allow_unwritten_read");
    for (index = 0; index < DEPTH; index = index + 1) begin
      written[index] = 1'b0;
    end
  end

  // The datasheet shows no output after a write without a read, so the model
  // makes it unknown there.
  always @(posedge A_CLK) begin
    if (A_BIST_EN !== 1'b0 || A_DLY !== 1'b1) begin
      $error("%m: BIST_EN must be 0 and DLY 1 (BIST_EN=%b DLY=%b)", A_BIST_EN, A_DLY);
    end
    if (write) begin
      memory[A_ADDR]  <= merged;
      written[A_ADDR] <= 1'b1;
    end
    if (read) begin
      if (!written[A_ADDR] && !write && !allow_blind_read) begin
        $error("%m: reads word %0d before it was written", A_ADDR);
      end
      dout_reg <= write ? merged : memory[A_ADDR];
    end else if (write) begin
      dout_reg <= {WIDTH{1'bx}};
    end
  end

endmodule
