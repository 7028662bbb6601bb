// Partial sums of the eight physical paths
//
// Every path keeps beta of the last finished left child at each level 0 to 8
// (2^d bits at level d, 511 bits in all). When a leaf or a rate-0 node
// finishes, its sums are folded upwards through the stored left siblings,
// beta = [beta_L xor beta_R, beta_R], and land at the level of its first
// ancestor that is a left child. At a leaf every path starts from a copy of
// its parent's sums, so a fork copies them whole.
`include "bpd_defs.vh"

module bpd_scd_psum (
    input  wire                                      clk,
    input  wire [                               3:0] rd_level,
    input  wire [                               3:0] rd_chunk,
    output wire [`BPD_LIST_MAX*`BPD_PE_PER_PATH-1:0] beta_rd_flat,
    input  wire                                      upd_en,
    input  wire [     `BPD_LIST_MAX*`BPD_PATH_W-1:0] upd_src_flat,
    input  wire [                 `BPD_LIST_MAX-1:0] upd_bits,
    input  wire [                               3:0] upd_start,
    input  wire [                               3:0] upd_target
);

  localparam PATHS = `BPD_LIST_MAX;
  localparam LANES = `BPD_PE_PER_PATH;
  localparam BETA_W = `BPD_N_MAX - 1;

  reg [BETA_W-1:0] beta_reg[0:PATHS-1];

  genvar p;
  genvar k;
  generate
    for (p = 0; p < PATHS; p = p + 1) begin : g_path
      wire [BETA_W-1:0] source;
      wire [BETA_W-1:0] fold;
      reg  [BETA_W-1:0] beta_next;
      reg  [ LANES-1:0] read_bits;

      assign source  = beta_reg[upd_src_flat[p*`BPD_PATH_W+:`BPD_PATH_W]];

      // Level k of fold is the finished node's beta seen from level k. Levels
      // up to the node's own are zero, except the leaf bit itself.
      assign fold[0] = (upd_start == 4'd0) ? upd_bits[p] : 1'b0;
      for (k = 1; k < 9; k = k + 1) begin : g_fold
        assign fold[(2<<(k-1))-1+:(1<<k)] =
            (upd_start >= k) ? {(1 << k) {1'b0}}
                             : {fold[(1<<(k-1))-1+:(1<<(k-1))],
                                source[(1<<(k-1))-1+:(1<<(k-1))] ^ fold[(1<<(k-1))-1+:(1<<(k-1))]};
      end

      always @(*) begin
        beta_next = source;
        case (upd_target)
          4'd0: beta_next[0] = fold[0];
          4'd1: beta_next[2:1] = fold[2:1];
          4'd2: beta_next[6:3] = fold[6:3];
          4'd3: beta_next[14:7] = fold[14:7];
          4'd4: beta_next[30:15] = fold[30:15];
          4'd5: beta_next[62:31] = fold[62:31];
          4'd6: beta_next[126:63] = fold[126:63];
          4'd7: beta_next[254:127] = fold[254:127];
          4'd8: beta_next[510:255] = fold[510:255];
          default: ;
        endcase
      end

      always @(posedge clk) begin
        if (upd_en) begin
          beta_reg[p] <= beta_next;
        end
      end

      // Left-child sums for a g operation at rd_level, chunk rd_chunk
      always @(*) begin
        read_bits = {LANES{1'b0}};
        case (rd_level)
          4'd9: read_bits = beta_reg[p][255+rd_chunk*16+:16];
          4'd8: read_bits = beta_reg[p][127+rd_chunk[2:0]*16+:16];
          4'd7: read_bits = beta_reg[p][63+rd_chunk[1:0]*16+:16];
          4'd6: read_bits = beta_reg[p][31+rd_chunk[0]*16+:16];
          4'd5: read_bits = beta_reg[p][30:15];
          4'd4: read_bits[7:0] = beta_reg[p][14:7];
          4'd3: read_bits[3:0] = beta_reg[p][6:3];
          4'd2: read_bits[1:0] = beta_reg[p][2:1];
          4'd1: read_bits[0] = beta_reg[p][0];
          default: ;
        endcase
      end

      assign beta_rd_flat[p*LANES+:LANES] = read_bits;
    end
  endgenerate

endmodule
