// Vectoring CORDIC of the SSB synchronizer, shared by the peak picker and the SSS unit.
// A request is taken every cycle, client A first, and its angle comes out
// BSS_CORDIC_LAT cycles later with a_done or b_done. Two pipeline stages bring
// the 40-bit vector down to 14 bits and into the right half plane, and 14
// more stages run one micro-rotation each.
`include "bss_defs.vh"

module bss_cordic (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        a_valid,
    input  wire [`BSS_CORDIC_IN_W-1:0] a_x,
    input  wire [`BSS_CORDIC_IN_W-1:0] a_y,
    output wire                        a_done,
    input  wire                        b_valid,
    output wire                        b_ready,
    input  wire [`BSS_CORDIC_IN_W-1:0] b_x,
    input  wire [`BSS_CORDIC_IN_W-1:0] b_y,
    output wire                        b_done,
    output wire [    `BSS_ANGLE_W-1:0] angle
);

  `include "bss_tables.vh"

  localparam IN_W = `BSS_CORDIC_IN_W;
  localparam ANGLE_W = `BSS_ANGLE_W;
  localparam STEPS = `BSS_CORDIC_STEPS;
  localparam NORM_W = 14;
  localparam ROT_W = 18;
  localparam SHIFT_W = 5;
  localparam ROT_STAGES = STEPS;
  // Request to done, read by the bound checker and the testbenches
  /* verilator lint_off UNUSEDPARAM */
  localparam BSS_CORDIC_LAT = 3 + ROT_STAGES;
  /* verilator lint_on UNUSEDPARAM */

  localparam [ANGLE_W-1:0] ANGLE_PI = 16'h8000;

  integer stage;
  integer rotate_stage;

  // Micro-rotation angles
  function [ANGLE_W-1:0] atan_step;
    input integer step;
    begin
      case (step)
        0: atan_step = `BSS_ATAN0;
        1: atan_step = `BSS_ATAN1;
        2: atan_step = `BSS_ATAN2;
        3: atan_step = `BSS_ATAN3;
        4: atan_step = `BSS_ATAN4;
        5: atan_step = `BSS_ATAN5;
        6: atan_step = `BSS_ATAN6;
        7: atan_step = `BSS_ATAN7;
        8: atan_step = `BSS_ATAN8;
        9: atan_step = `BSS_ATAN9;
        10: atan_step = `BSS_ATAN10;
        11: atan_step = `BSS_ATAN11;
        12: atan_step = `BSS_ATAN12;
        default: atan_step = `BSS_ATAN13;
      endcase
    end
  endfunction

  // Input stage
  assign b_ready = !a_valid;

  wire take_b = b_valid && !a_valid;

  reg in_valid_reg;
  reg in_client_reg;
  reg [IN_W-1:0] in_x_reg;
  reg [IN_W-1:0] in_y_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= a_valid || take_b;
    end
    in_client_reg <= !a_valid;
    in_x_reg <= a_valid ? a_x : b_x;
    in_y_reg <= a_valid ? a_y : b_y;
  end

  // Normalization shift
  // The shift follows from the highest bit in which either part differs from
  // its sign, because X >> s fits 14 bits exactly when bits 39:13+s agree.
  wire [IN_W-1:0] x_magnitude = in_x_reg ^ {IN_W{in_x_reg[IN_W-1]}};
  wire [IN_W-1:0] y_magnitude = in_y_reg ^ {IN_W{in_y_reg[IN_W-1]}};
  wire [IN_W-1:0] magnitude = x_magnitude | y_magnitude;

  reg [SHIFT_W-1:0] shift;
  integer bit_index;

  always @(*) begin
    shift = {SHIFT_W{1'b0}};
    for (bit_index = NORM_W - 1; bit_index < IN_W - 1; bit_index = bit_index + 1) begin
      if (magnitude[bit_index]) begin
        shift = bit_index[SHIFT_W-1:0] - (NORM_W[SHIFT_W-1:0] - 5'd2);
      end
    end
  end

  reg norm_valid_reg;
  reg norm_client_reg;
  reg norm_zero_reg;
  reg [SHIFT_W-1:0] norm_shift_reg;
  reg [IN_W-1:0] norm_x_reg;
  reg [IN_W-1:0] norm_y_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      norm_valid_reg <= 1'b0;
    end else begin
      norm_valid_reg <= in_valid_reg;
    end
    norm_client_reg <= in_client_reg;
    norm_zero_reg <= (in_x_reg == {IN_W{1'b0}}) && (in_y_reg == {IN_W{1'b0}});
    norm_shift_reg <= shift;
    norm_x_reg <= in_x_reg;
    norm_y_reg <= in_y_reg;
  end

  // Shift and half plane
  // Above bit 13 the shifted parts only repeat their sign
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IN_W-1:0] x_shifted = $signed(norm_x_reg) >>> norm_shift_reg;
  wire [IN_W-1:0] y_shifted = $signed(norm_y_reg) >>> norm_shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [ROT_W-1:0] x_norm = x_shifted[ROT_W-1:0];
  wire signed [ROT_W-1:0] y_norm = y_shifted[ROT_W-1:0];
  wire left_half = x_norm[ROT_W-1];

  // Rotation pipeline, entry 0 after the half-plane step
  reg [ROT_STAGES:0] rot_valid_reg;
  reg [ROT_STAGES:0] rot_client_reg;
  reg [ROT_STAGES:0] rot_zero_reg;
  reg signed [ROT_W-1:0] rot_x_reg[0:ROT_STAGES];
  reg signed [ROT_W-1:0] rot_y_reg[0:ROT_STAGES];
  reg rot_left_reg;
  reg [ANGLE_W-1:0] rot_z_reg[1:ROT_STAGES];
  reg [ANGLE_W-1:0] stage_z[0:ROT_STAGES-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      rot_valid_reg[0] <= 1'b0;
    end else begin
      rot_valid_reg[0] <= norm_valid_reg;
    end
    rot_client_reg[0] <= norm_client_reg;
    rot_zero_reg[0] <= norm_zero_reg;
    rot_x_reg[0] <= left_half ? -x_norm : x_norm;
    rot_y_reg[0] <= left_half ? -y_norm : y_norm;
    rot_left_reg <= left_half;
  end

  // The angle enters as 0 or pi, so only its top bit is registered.
  always @(*) begin
    stage_z[0] = rot_left_reg ? ANGLE_PI : {ANGLE_W{1'b0}};
    for (rotate_stage = 1; rotate_stage < ROT_STAGES; rotate_stage = rotate_stage + 1) begin
      stage_z[rotate_stage] = rot_z_reg[rotate_stage];
    end
  end

  // One micro-rotation per stage
  reg signed [ROT_W-1:0] next_x[0:ROT_STAGES-1];
  reg signed [ROT_W-1:0] next_y[0:ROT_STAGES-1];
  reg [ANGLE_W-1:0] next_z[0:ROT_STAGES-1];

  always @(*) begin
    for (rotate_stage = 0; rotate_stage < ROT_STAGES; rotate_stage = rotate_stage + 1) begin
      if (!rot_y_reg[rotate_stage][ROT_W-1]) begin
        next_x[rotate_stage] = rot_x_reg[rotate_stage] + (rot_y_reg[rotate_stage] >>> rotate_stage);
        next_y[rotate_stage] = rot_y_reg[rotate_stage] - (rot_x_reg[rotate_stage] >>> rotate_stage);
        next_z[rotate_stage] = stage_z[rotate_stage] + atan_step(rotate_stage);
      end else begin
        next_x[rotate_stage] = rot_x_reg[rotate_stage] - (rot_y_reg[rotate_stage] >>> rotate_stage);
        next_y[rotate_stage] = rot_y_reg[rotate_stage] + (rot_x_reg[rotate_stage] >>> rotate_stage);
        next_z[rotate_stage] = stage_z[rotate_stage] - atan_step(rotate_stage);
      end
    end
  end

  always @(posedge clk) begin
    for (stage = 0; stage < ROT_STAGES; stage = stage + 1) begin
      if (!rst_n) begin
        rot_valid_reg[stage+1] <= 1'b0;
      end else begin
        rot_valid_reg[stage+1] <= rot_valid_reg[stage];
      end
      rot_client_reg[stage+1] <= rot_client_reg[stage];
      rot_zero_reg[stage+1] <= rot_zero_reg[stage];
      rot_x_reg[stage+1] <= next_x[stage];
      rot_y_reg[stage+1] <= next_y[stage];
      rot_z_reg[stage+1] <= next_z[stage];
    end
  end

  // Results
  wire done = rot_valid_reg[ROT_STAGES];

  assign a_done = done && !rot_client_reg[ROT_STAGES];
  assign b_done = done && rot_client_reg[ROT_STAGES];
  assign angle  = rot_zero_reg[ROT_STAGES] ? {ANGLE_W{1'b0}} : rot_z_reg[ROT_STAGES];

endmodule
