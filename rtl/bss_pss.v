// PSS correlator of the SSB synchronizer
// Every filtered sample shifts into a 255-deep delay line, and the 128 samples
// at even distance from the newest make up one lag for all three sequences.
// We spend the two cycles of a sample in six shared adder trees, one per
// sequence and half, with the real parts in the first pass and the imaginary
// parts in the second. The window energy is a running sum per sample parity.
// A lag leaves four cycles after its sample came in.

`include "bss_defs.vh"

module bss_pss (
    input  wire                                   clk,
    input  wire                                   rst_n,
    // filtered samples
    input  wire                                   hb_valid,
    input  wire [           2*`BSS_CORR_IN_W-1:0] hb_data,
    input  wire [                 `BSS_IDX_W-1:0] hb_index,
    input  wire                                   hb_restart,
    input  wire [                 `BSS_GEN_W-1:0] hb_gen,
    input  wire [               `BSS_TUSER_W-1:0] hb_tag,
    // lags
    output wire                                   corr_valid,
    output wire [                 `BSS_IDX_W-1:0] corr_index,
    output wire                                   corr_tested,
    output wire                                   corr_restart,
    output wire [                 `BSS_GEN_W-1:0] corr_gen,
    output wire [               `BSS_TUSER_W-1:0] corr_tag,
    output wire [`BSS_NUM_NID2*2*`BSS_CORR_W-1:0] corr_c1,
    output wire [`BSS_NUM_NID2*2*`BSS_CORR_W-1:0] corr_c2,
    output wire [              `BSS_ENERGY_W-1:0] corr_energy
);

  localparam IN_W = `BSS_CORR_IN_W;
  localparam SAMPLE_W = 2 * IN_W;
  localparam TRIPLE_W = IN_W + 2;
  localparam TAPS = `BSS_TAPS;
  localparam HALF_TAPS = `BSS_HALF_TAPS;
  localparam LINE_LEN = 2 * TAPS - 1;
  localparam CORR_W = `BSS_CORR_W;
  localparam NUM_NID2 = `BSS_NUM_NID2;
  localparam SQUARE_W = 2 * IN_W;
  localparam ENERGY_W = `BSS_ENERGY_W;
  localparam IDX_W = `BSS_IDX_W;
  localparam GEN_W = `BSS_GEN_W;
  localparam TAG_W = `BSS_TUSER_W;

  // Samples in the segment, counting the newest, held at the first tested count
  localparam AGE_W = 9;
  localparam [AGE_W-1:0] AGE_TESTED = `BSS_LAG_SETTLE + 1;

  // Lag pipeline, one bit a cycle: real pass, imaginary pass, imaginary root,
  // output
  localparam STAGES = 4;
  localparam STAGE_IMAG = 1;
  localparam STAGE_ROOT_IMAG = 2;
  localparam STAGE_OUT = 3;

  // Delay line, position d holds y(n - d)
  reg [LINE_LEN*SAMPLE_W-1:0] line_reg;

  // Segment age and lag pipeline
  reg [AGE_W-1:0] age_reg;
  reg [STAGES-1:0] stage_reg;

  // Sample fields, as taken and at the output
  reg [IDX_W-1:0] in_index_reg;
  reg [GEN_W-1:0] in_gen_reg;
  reg [TAG_W-1:0] in_tag_reg;
  reg in_restart_reg;
  reg in_tested_reg;
  reg [IDX_W-1:0] out_index_reg;
  reg [GEN_W-1:0] out_gen_reg;
  reg [TAG_W-1:0] out_tag_reg;
  reg out_restart_reg;
  reg out_tested_reg;

  // Window energy: partial_*_reg hold the energy of a lag less its oldest
  // sample, which is what the lag two samples later starts from
  reg [SQUARE_W-1:0] square_reg;
  reg [ENERGY_W-1:0] energy_reg;
  reg [ENERGY_W-1:0] partial_new_reg;
  reg [ENERGY_W-1:0] partial_old_reg;

  // Real pass roots, held for the output cycle
  reg [NUM_NID2*2*CORR_W-1:0] real_hold_reg;

  wire [ENERGY_W-1:0] square_wide = {{(ENERGY_W - SQUARE_W) {1'b0}}, square_reg};

  wire imag_pass = stage_reg[STAGE_IMAG];
  wire segment_start = hb_restart | (age_reg == {AGE_W{1'b0}});
  wire [AGE_W-1:0] age_next;

  wire [TAPS*IN_W-1:0] tap_a;
  wire [TAPS*IN_W-1:0] tap_b;
  wire [TAPS*TRIPLE_W-1:0] tap_a3;
  wire [TAPS*TRIPLE_W-1:0] tap_b3;
  wire [NUM_NID2*2*CORR_W-1:0] roots;

  wire oldest_in_segment = (age_reg > LINE_LEN - 1);
  wire [   SAMPLE_W-1:0] oldest = oldest_in_segment ? line_reg[(LINE_LEN-1)*SAMPLE_W+:SAMPLE_W] :
      {SAMPLE_W{1'b0}};
  wire [SAMPLE_W-1:0] squared = imag_pass ? oldest : line_reg[SAMPLE_W-1:0];
  wire signed [IN_W-1:0] square_re = squared[IN_W-1:0];
  wire signed [IN_W-1:0] square_im = squared[SAMPLE_W-1:IN_W];

  genvar tap;
  genvar nid2;
  genvar half;

  // Delay line
  always @(posedge clk) begin
    if (hb_valid) begin
      line_reg <= {line_reg[(LINE_LEN-1)*SAMPLE_W-1:0], hb_data};
    end
  end

  // Segment age
  // The first sample after reset starts a segment also without hb_restart.
  assign age_next = segment_start ? {{(AGE_W - 1) {1'b0}}, 1'b1} :
      (age_reg == AGE_TESTED) ? AGE_TESTED : age_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      age_reg   <= {AGE_W{1'b0}};
      stage_reg <= {STAGES{1'b0}};
    end else begin
      if (hb_valid) begin
        age_reg <= age_next;
      end
      stage_reg <= {stage_reg[STAGES-2:0], hb_valid};
    end
  end

  // Sample fields
  always @(posedge clk) begin
    if (hb_valid) begin
      in_index_reg   <= hb_index;
      in_gen_reg     <= hb_gen;
      in_tag_reg     <= hb_tag;
      in_restart_reg <= segment_start;
      in_tested_reg  <= (age_next == AGE_TESTED);
    end
    if (imag_pass) begin
      out_index_reg   <= in_index_reg;
      out_gen_reg     <= in_gen_reg;
      out_tag_reg     <= in_tag_reg;
      out_restart_reg <= in_restart_reg;
      out_tested_reg  <= in_tested_reg;
    end
  end

  // Taps
  // Tap k reads position 254 - 2k. Positions that lie before the segment
  // start read as zero, which stands in for clearing the line on a restart.
  // The imaginary pass swaps the parts and inverts the real one.
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_tap
      localparam POSITION = LINE_LEN - 1 - 2 * tap;

      wire in_segment = (age_reg > POSITION);
      wire [IN_W-1:0] re = in_segment ? line_reg[POSITION*SAMPLE_W+:IN_W] : {IN_W{1'b0}};
      wire [IN_W-1:0] im = in_segment ? line_reg[POSITION*SAMPLE_W+IN_W+:IN_W] : {IN_W{1'b0}};
      wire signed [IN_W-1:0] a = imag_pass ? im : re;
      wire signed [IN_W-1:0] b = imag_pass ? ~re : im;
      wire signed [TRIPLE_W-1:0] a3 = {a[IN_W-1], a, 1'b0} + {{2{a[IN_W-1]}}, a};
      wire signed [TRIPLE_W-1:0] b3 = {b[IN_W-1], b, 1'b0} + {{2{b[IN_W-1]}}, b};

      assign tap_a[tap*IN_W+:IN_W] = a;
      assign tap_b[tap*IN_W+:IN_W] = b;
      assign tap_a3[tap*TRIPLE_W+:TRIPLE_W] = a3;
      assign tap_b3[tap*TRIPLE_W+:TRIPLE_W] = b3;
    end
  endgenerate

  // Trees, one per sequence and half
  generate
    for (nid2 = 0; nid2 < NUM_NID2; nid2 = nid2 + 1) begin : g_nid2
      for (half = 0; half < 2; half = half + 1) begin : g_half
        bss_pss_tree #(
            .NID2(nid2),
            .HALF(half)
        ) u_tree (
            .clk      (clk),
            .tap_a    (tap_a[half*HALF_TAPS*IN_W+:HALF_TAPS*IN_W]),
            .tap_a3   (tap_a3[half*HALF_TAPS*TRIPLE_W+:HALF_TAPS*TRIPLE_W]),
            .tap_b    (tap_b[half*HALF_TAPS*IN_W+:HALF_TAPS*IN_W]),
            .tap_b3   (tap_b3[half*HALF_TAPS*TRIPLE_W+:HALF_TAPS*TRIPLE_W]),
            .root_imag(stage_reg[STAGE_ROOT_IMAG]),
            .root     (roots[(2*nid2+half)*CORR_W+:CORR_W])
        );
      end

      // Real part in the low half
      assign corr_c1[nid2*2*CORR_W+:2*CORR_W] = {
        roots[(2*nid2)*CORR_W+:CORR_W], real_hold_reg[(2*nid2)*CORR_W+:CORR_W]
      };
      assign corr_c2[nid2*2*CORR_W+:2*CORR_W] = {
        roots[(2*nid2+1)*CORR_W+:CORR_W], real_hold_reg[(2*nid2+1)*CORR_W+:CORR_W]
      };
    end
  endgenerate

  always @(posedge clk) begin
    real_hold_reg <= roots;
  end

  // Window energy
  // The real pass squares the newest sample and the imaginary pass the
  // oldest, which the lag two samples later no longer holds.
  always @(posedge clk) begin
    square_reg <= square_re * square_re + square_im * square_im;
    if (imag_pass) begin
      energy_reg <= (in_restart_reg ? {ENERGY_W{1'b0}} : partial_old_reg) + square_wide;
    end
    if (stage_reg[STAGE_ROOT_IMAG]) begin
      partial_new_reg <= energy_reg - square_wide;
      partial_old_reg <= out_restart_reg ? {ENERGY_W{1'b0}} : partial_new_reg;
    end
  end

  // Outputs
  assign corr_valid = stage_reg[STAGE_OUT];
  assign corr_index = out_index_reg;
  assign corr_tested = out_tested_reg;
  assign corr_restart = out_restart_reg;
  assign corr_gen = out_gen_reg;
  assign corr_tag = out_tag_reg;
  assign corr_energy = energy_reg;

endmodule
