// TS 38.211 section 5.2.1 Gold sequence, eight chips per cycle.
// A load puts both 31-chip shift registers straight at position n0 + 1600
// from constant jump-ahead tables, so there is no 1600-chip run-in. Each step
// then advances the windows by eight chips, and bits shows the eight chips
// at the current position.
module bpb_gold (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        load,
    input  wire [30:0] load_cinit,
    input  wire [ 4:0] load_offset_sel,
    input  wire        step,
    output wire [ 7:0] bits
);

  `include "bpb_gold_tables.vh"

  localparam REG_W = 31;
  localparam STEP = 8;

  reg [REG_W-1:0] x1_reg;
  reg [REG_W-1:0] x2_reg;
  reg [REG_W-1:0] x1_next;
  reg [REG_W-1:0] x2_next;
  reg [REG_W-1:0] x2_start;
  reg [REG_W-1:0] x1_stepped;
  reg [REG_W-1:0] x2_stepped;
  wire [REG_W*REG_W-1:0] x2_matrix;

  integer row;
  integer chip;

  // x2 start state
  assign x2_matrix = gold_x2_matrix(load_offset_sel);

  always @(*) begin
    for (row = 0; row < REG_W; row = row + 1) begin
      x2_start[row] = ^(x2_matrix[REG_W*row+:REG_W] & load_cinit);
    end
  end

  // Advance by eight chips
  // Bit k of a window is chip n + k. The new chips n + 31 to n + 38 only need
  // chips up to n + 10, so all eight come from the current window.
  always @(*) begin
    x1_stepped = x1_reg >> STEP;
    x2_stepped = x2_reg >> STEP;
    for (chip = 0; chip < STEP; chip = chip + 1) begin
      x1_stepped[REG_W-STEP+chip] = x1_reg[chip+3] ^ x1_reg[chip];
      x2_stepped[REG_W-STEP+chip] = x2_reg[chip+3] ^ x2_reg[chip+2] ^ x2_reg[chip+1] ^ x2_reg[chip];
    end
  end

  always @(*) begin
    x1_next = x1_reg;
    x2_next = x2_reg;
    if (load) begin
      x1_next = gold_x1_start(load_offset_sel);
      x2_next = x2_start;
    end else if (step) begin
      x1_next = x1_stepped;
      x2_next = x2_stepped;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      x1_reg <= {REG_W{1'b0}};
      x2_reg <= {REG_W{1'b0}};
    end else begin
      x1_reg <= x1_next;
      x2_reg <= x2_next;
    end
  end

  assign bits = x1_reg[STEP-1:0] ^ x2_reg[STEP-1:0];

endmodule
