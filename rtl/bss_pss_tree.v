// Adder tree of one PSS half correlation
// The tree sums qr·a + qi·b over the 64 taps of one half of one sequence, so
// it gives the real part of the half correlation when a and b are the real
// and imaginary samples, and the imaginary part when they are the imaginary
// and the inverted real samples. A negative tap inverts its term instead of
// negating it, and the root adds back the constant that the inversions and the
// inverted real samples take off. The tree is registered after four levels
// and at the root.

`include "bss_defs.vh"

// A tree reads only the multiples of the samples that its own taps select,
// and synthesis drops the rest.
/* verilator lint_off UNUSEDSIGNAL */
module bss_pss_tree #(
    parameter NID2 = 0,
    parameter HALF = 0
) (
    input  wire                                         clk,
    input  wire [    `BSS_HALF_TAPS*`BSS_CORR_IN_W-1:0] tap_a,
    input  wire [`BSS_HALF_TAPS*(`BSS_CORR_IN_W+2)-1:0] tap_a3,
    input  wire [    `BSS_HALF_TAPS*`BSS_CORR_IN_W-1:0] tap_b,
    input  wire [`BSS_HALF_TAPS*(`BSS_CORR_IN_W+2)-1:0] tap_b3,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                         root_imag,
    output wire [                      `BSS_CORR_W-1:0] root
);

  `include "bss_tables.vh"

  localparam IN_W = `BSS_CORR_IN_W;
  localparam LEAF_W = IN_W + 2;
  localparam SLOTS = `BSS_HALF_TAPS;
  localparam LEAVES = 2 * SLOTS;
  localparam TAP_W = `BSS_TAP_W;
  localparam CORR_W = `BSS_CORR_W;
  localparam MID_COUNT = LEAVES / 16;
  localparam MID_W = LEAF_W + 4;
  localparam [2*TAP_W*`BSS_TAPS-1:0] TAPS = bss_pss_taps(NID2);

  // Value of one tap part, -3 to 3
  function integer tap_part;
    input integer tap;
    input integer imag;
    integer field;
    begin
      field = {{(32 - TAP_W) {1'b0}}, TAPS[(2*tap+imag)*TAP_W+:TAP_W]};
      tap_part = (field >= (1 << (TAP_W - 1))) ? field - (1 << TAP_W) : field;
    end
  endfunction

  // Root correction: one for every inverted term, and in the imaginary pass
  // the sum of the imaginary taps, for the inverted real samples
  function integer correction;
    input integer imag_pass;
    integer slot;
    integer part;
    begin
      correction = 0;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        for (part = 0; part < 2; part = part + 1) begin
          if (tap_part(HALF * SLOTS + slot, part) < 0) begin
            correction = correction + 1;
          end
        end
        if (imag_pass != 0) begin
          correction = correction + tap_part(HALF * SLOTS + slot, 1);
        end
      end
    end
  endfunction

  localparam integer CORRECTION_REAL = correction(0);
  localparam integer CORRECTION_IMAG = correction(1);
  localparam [31:0] CORRECTION_REAL_BITS = CORRECTION_REAL;
  localparam [31:0] CORRECTION_IMAG_BITS = CORRECTION_IMAG;
  localparam [CORR_W-1:0] OFFSET_REAL = CORRECTION_REAL_BITS[CORR_W-1:0];
  localparam [CORR_W-1:0] OFFSET_IMAG = CORRECTION_IMAG_BITS[CORR_W-1:0];

  wire        [          LEAVES*LEAF_W-1:0] leaves;
  wire        [  (LEAVES/2)*(LEAF_W+1)-1:0] level1;
  wire        [  (LEAVES/4)*(LEAF_W+2)-1:0] level2;
  wire        [  (LEAVES/8)*(LEAF_W+3)-1:0] level3;
  wire        [        MID_COUNT*MID_W-1:0] level4;
  wire        [(MID_COUNT/2)*(MID_W+1)-1:0] level5;
  wire        [(MID_COUNT/4)*(MID_W+2)-1:0] level6;
  wire signed [                 CORR_W-1:0] root_left;
  wire signed [                 CORR_W-1:0] root_right;
  wire        [                 CORR_W-1:0] offset;

  reg         [        MID_COUNT*MID_W-1:0] mid_reg;
  reg         [                 CORR_W-1:0] root_reg;

  genvar slot;
  genvar part;

  // Leaves
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      for (part = 0; part < 2; part = part + 1) begin : g_part
        localparam integer COEF = tap_part(HALF * SLOTS + slot, part);
        localparam integer MAGNITUDE = (COEF < 0) ? -COEF : COEF;

        wire [LEAF_W-1:0] scaled;

        if (MAGNITUDE == 0) begin : g_zero
          assign scaled = {LEAF_W{1'b0}};
        end else if (MAGNITUDE == 3) begin : g_three
          assign scaled = (part == 0) ? tap_a3[slot*LEAF_W+:LEAF_W] : tap_b3[slot*LEAF_W+:LEAF_W];
        end else begin : g_shift
          wire [IN_W-1:0] single = (part == 0) ? tap_a[slot*IN_W+:IN_W] : tap_b[slot*IN_W+:IN_W];

          assign scaled = (MAGNITUDE == 1) ? {{2{single[IN_W-1]}}, single} :
              {single[IN_W-1], single, 1'b0};
        end

        // Inversion, its +1 is in the root offset
        if (COEF < 0) begin : g_invert
          assign leaves[(2*slot+part)*LEAF_W+:LEAF_W] = ~scaled;
        end else begin : g_keep
          assign leaves[(2*slot+part)*LEAF_W+:LEAF_W] = scaled;
        end
      end
    end
  endgenerate

  // Levels 1 to 4
  bss_pss_level #(
      .COUNT(LEAVES),
      .IN_W (LEAF_W)
  ) u_level1 (
      .terms(leaves),
      .sums (level1)
  );

  bss_pss_level #(
      .COUNT(LEAVES / 2),
      .IN_W (LEAF_W + 1)
  ) u_level2 (
      .terms(level1),
      .sums (level2)
  );

  bss_pss_level #(
      .COUNT(LEAVES / 4),
      .IN_W (LEAF_W + 2)
  ) u_level3 (
      .terms(level2),
      .sums (level3)
  );

  bss_pss_level #(
      .COUNT(LEAVES / 8),
      .IN_W (LEAF_W + 3)
  ) u_level4 (
      .terms(level3),
      .sums (level4)
  );

  always @(posedge clk) begin
    mid_reg <= level4;
  end

  // Levels 5 to 7 and the offset
  bss_pss_level #(
      .COUNT(MID_COUNT),
      .IN_W (MID_W)
  ) u_level5 (
      .terms(mid_reg),
      .sums (level5)
  );

  bss_pss_level #(
      .COUNT(MID_COUNT / 2),
      .IN_W (MID_W + 1)
  ) u_level6 (
      .terms(level5),
      .sums (level6)
  );

  assign root_left = {level6[MID_W+1], level6[MID_W+1:0]};
  assign root_right = {level6[2*MID_W+3], level6[2*MID_W+3:MID_W+2]};
  assign offset = root_imag ? OFFSET_IMAG : OFFSET_REAL;

  always @(posedge clk) begin
    root_reg <= root_left + root_right + offset;
  end

  assign root = root_reg;

endmodule
