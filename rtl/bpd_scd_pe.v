// Sixteen min-sum elements of one physical path, with operand and result registers
//
// In the issue cycle the operands are taken from the channel buffer (root) or
// from the LLR memory of the physical path this path points to at the level,
// and registered. The next cycle computes f or g on sixteen lanes and hands the
// result to the path's own LLR memory and to the result register. A third
// cycle adds max(0, -alpha) over the result register for rate-0 nodes.
`include "bpd_defs.vh"

module bpd_scd_pe (
    input  wire                                                 clk,
    input  wire                                                 iss_valid,
    input  wire                                                 iss_root,
    input  wire [                              `BPD_PATH_W-1:0] iss_ptr,
    input  wire [`BPD_LIST_MAX*`BPD_PE_PER_PATH*`BPD_INT_W-1:0] mem_rd_a_flat,
    input  wire [`BPD_LIST_MAX*`BPD_PE_PER_PATH*`BPD_INT_W-1:0] mem_rd_b_flat,
    input  wire [              `BPD_PE_PER_PATH*`BPD_INT_W-1:0] ch_rd_a,
    input  wire [              `BPD_PE_PER_PATH*`BPD_INT_W-1:0] ch_rd_b,
    input  wire [                         `BPD_PE_PER_PATH-1:0] beta_rd,
    input  wire                                                 x_valid,
    input  wire [                                          3:0] x_level,
    input  wire                                                 x_is_g,
    input  wire                                                 x_fwd_a,
    input  wire                                                 x_fwd_b,
    output wire [              `BPD_PE_PER_PATH*`BPD_INT_W-1:0] x_result,
    input  wire                                                 s_valid,
    input  wire                                                 s_rate0,
    input  wire                                                 s_first,
    input  wire [                         `BPD_PE_PER_PATH-1:0] s_lane_mask,
    output wire [                                `BPD_PM_W-1:0] r0_sum
);

  localparam LANES = `BPD_PE_PER_PATH;
  localparam W = `BPD_INT_W;
  localparam CHUNK = LANES * W;
  localparam [`BPD_PM_W:0] PM_LIMIT = `BPD_PM_MAX;
  localparam [W-1:0] LLR_POS_LIMIT = `BPD_INT_MAX;
  localparam [W-1:0] LLR_NEG_LIMIT = -`BPD_INT_MAX;

  reg  [    CHUNK-1:0] operand_a_reg;
  reg  [    CHUNK-1:0] operand_b_reg;
  reg  [    LANES-1:0] operand_beta_reg;
  reg  [    CHUNK-1:0] result_reg;
  reg  [`BPD_PM_W-1:0] r0_sum_reg;

  wire [    CHUNK-1:0] mem_a;
  wire [    CHUNK-1:0] mem_b;
  wire [    CHUNK-1:0] forward_b;
  wire [    CHUNK-1:0] result_next;
  reg  [          3:0] forward_shift;

  // Operand read
  assign mem_a = mem_rd_a_flat[iss_ptr*CHUNK+:CHUNK];
  assign mem_b = mem_rd_b_flat[iss_ptr*CHUNK+:CHUNK];

  always @(posedge clk) begin
    if (iss_valid) begin
      operand_a_reg    <= iss_root ? ch_rd_a : mem_a;
      operand_b_reg    <= iss_root ? ch_rd_b : mem_b;
      operand_beta_reg <= beta_rd;
    end
  end

  // An operation right below its producer reads lanes n to 2n - 1 of the
  // previous result (n = 2^(level-1), modulo 16) before they reach the LLR
  // memory.
  always @(*) begin
    case (x_level)
      4'd1: forward_shift = 4'd1;
      4'd2: forward_shift = 4'd2;
      4'd3: forward_shift = 4'd4;
      4'd4: forward_shift = 4'd8;
      default: forward_shift = 4'd0;
    endcase
  end

  assign forward_b = result_reg >> (forward_shift * W);

  // Min-sum elements
  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      wire [W-1:0] a;
      wire [W-1:0] b;
      wire [W-2:0] magnitude_a;
      wire [W-2:0] magnitude_b;
      wire [W-2:0] magnitude_min;
      wire [W-1:0] f_out;
      wire [  W:0] g_sum;
      wire [W-1:0] g_out;

      assign a = x_fwd_a ? result_reg[g*W+:W] : operand_a_reg[g*W+:W];
      assign b = x_fwd_b ? forward_b[g*W+:W] : operand_b_reg[g*W+:W];

      assign magnitude_a = a[W-1] ? -a[W-2:0] : a[W-2:0];
      assign magnitude_b = b[W-1] ? -b[W-2:0] : b[W-2:0];
      assign magnitude_min = (magnitude_a < magnitude_b) ? magnitude_a : magnitude_b;
      assign f_out = (a[W-1] ^ b[W-1]) ? -{1'b0, magnitude_min} : {1'b0, magnitude_min};

      // Nine-bit sum, saturated to the 8-bit range
      assign g_sum = operand_beta_reg[g] ? ({b[W-1], b} - {a[W-1], a}) : ({b[W-1], b} + {a[W-1], a});
      assign g_out = (!g_sum[W] && g_sum[W-1]) ? LLR_POS_LIMIT :
                     (g_sum[W] && !g_sum[W-1]) ? LLR_NEG_LIMIT :
                     (g_sum[W:W-1] == 2'b11 && g_sum[W-2:0] == {(W - 1) {1'b0}}) ? LLR_NEG_LIMIT :
                     g_sum[W-1:0];

      assign result_next[g*W+:W] = x_is_g ? g_out : f_out;
    end
  endgenerate

  assign x_result = result_next;

  always @(posedge clk) begin
    if (x_valid) begin
      result_reg <= result_next;
    end
  end

  // Rate-0 sum of max(0, -alpha) over the valid lanes, as a balanced tree
  wire [     16*7-1:0] loss;
  wire [      8*8-1:0] sum_pairs;
  wire [      4*9-1:0] sum_quads;
  wire [     2*10-1:0] sum_octets;
  wire [         10:0] chunk_sum;
  wire [  `BPD_PM_W:0] sum_total;
  wire [`BPD_PM_W-1:0] sum_next;

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_loss
      assign loss[g*7+:7] = (s_lane_mask[g] && result_reg[g*W+W-1]) ? -result_reg[g*W+:7] : 7'd0;
    end
    for (g = 0; g < 8; g = g + 1) begin : g_pair
      assign sum_pairs[g*8+:8] = {1'b0, loss[2*g*7+:7]} + {1'b0, loss[(2*g+1)*7+:7]};
    end
    for (g = 0; g < 4; g = g + 1) begin : g_quad
      assign sum_quads[g*9+:9] = {1'b0, sum_pairs[2*g*8+:8]} + {1'b0, sum_pairs[(2*g+1)*8+:8]};
    end
    for (g = 0; g < 2; g = g + 1) begin : g_octet
      assign sum_octets[g*10+:10] = {1'b0, sum_quads[2*g*9+:9]} + {1'b0, sum_quads[(2*g+1)*9+:9]};
    end
  endgenerate

  assign chunk_sum = {1'b0, sum_octets[9:0]} + {1'b0, sum_octets[19:10]};
  assign sum_total = s_first ? {2'b00, chunk_sum} : {1'b0, r0_sum_reg} + {2'b00, chunk_sum};
  assign sum_next  = (sum_total > PM_LIMIT) ? PM_LIMIT[`BPD_PM_W-1:0] : sum_total[`BPD_PM_W-1:0];

  always @(posedge clk) begin
    if (s_valid && s_rate0) begin
      r0_sum_reg <= sum_next[`BPD_PM_W-1:0];
    end
  end

  assign r0_sum = r0_sum_reg;

endmodule
