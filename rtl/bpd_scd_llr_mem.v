// Internal LLRs of one physical path, tree levels 8 down to 0, in flip-flops
`include "bpd_defs.vh"

module bpd_scd_llr_mem (
    input  wire                                   clk,
    input  wire                                   wr_en,
    input  wire [                            3:0] wr_level,
    input  wire [                            3:0] wr_chunk,
    input  wire [`BPD_PE_PER_PATH*`BPD_INT_W-1:0] wr_data,
    input  wire [                            3:0] rd_level,
    input  wire [                            2:0] rd_chunk,
    output reg  [`BPD_PE_PER_PATH*`BPD_INT_W-1:0] rd_a,
    output reg  [`BPD_PE_PER_PATH*`BPD_INT_W-1:0] rd_b,
    output wire [                 `BPD_INT_W-1:0] leaf_llr
);

  localparam W = `BPD_INT_W;
  localparam CHUNK = `BPD_PE_PER_PATH * `BPD_INT_W;

  reg [256*W-1:0] level8_reg;
  reg [128*W-1:0] level7_reg;
  reg [ 64*W-1:0] level6_reg;
  reg [ 32*W-1:0] level5_reg;
  reg [ 16*W-1:0] level4_reg;
  reg [  8*W-1:0] level3_reg;
  reg [  4*W-1:0] level2_reg;
  reg [  2*W-1:0] level1_reg;
  reg [  1*W-1:0] level0_reg;

  // Write port
  always @(posedge clk) begin
    if (wr_en) begin
      case (wr_level)
        4'd8: level8_reg[wr_chunk[3:0]*CHUNK+:CHUNK] <= wr_data;
        4'd7: level7_reg[wr_chunk[2:0]*CHUNK+:CHUNK] <= wr_data;
        4'd6: level6_reg[wr_chunk[1:0]*CHUNK+:CHUNK] <= wr_data;
        4'd5: level5_reg[wr_chunk[0]*CHUNK+:CHUNK] <= wr_data;
        4'd4: level4_reg <= wr_data;
        4'd3: level3_reg <= wr_data[8*W-1:0];
        4'd2: level2_reg <= wr_data[4*W-1:0];
        4'd1: level1_reg <= wr_data[2*W-1:0];
        4'd0: level0_reg <= wr_data[W-1:0];
        default: ;
      endcase
    end
  end

  // Operand pair of chunk c of an operation at rd_level: lane j reads LLRs
  // 16c + j and n + 16c + j, with n = 2^(rd_level - 1). Lanes past n read zero,
  // so the f lanes the node does not use stay at zero.
  always @(*) begin
    rd_a = {CHUNK{1'b0}};
    rd_b = {CHUNK{1'b0}};
    case (rd_level)
      4'd8: begin
        rd_a = level8_reg[{1'b0, rd_chunk[2:0]}*CHUNK+:CHUNK];
        rd_b = level8_reg[{1'b1, rd_chunk[2:0]}*CHUNK+:CHUNK];
      end
      4'd7: begin
        rd_a = level7_reg[{1'b0, rd_chunk[1:0]}*CHUNK+:CHUNK];
        rd_b = level7_reg[{1'b1, rd_chunk[1:0]}*CHUNK+:CHUNK];
      end
      4'd6: begin
        rd_a = level6_reg[{1'b0, rd_chunk[0]}*CHUNK+:CHUNK];
        rd_b = level6_reg[{1'b1, rd_chunk[0]}*CHUNK+:CHUNK];
      end
      4'd5: begin
        rd_a = level5_reg[CHUNK-1:0];
        rd_b = level5_reg[2*CHUNK-1:CHUNK];
      end
      4'd4: begin
        rd_a[8*W-1:0] = level4_reg[8*W-1:0];
        rd_b[8*W-1:0] = level4_reg[16*W-1:8*W];
      end
      4'd3: begin
        rd_a[4*W-1:0] = level3_reg[4*W-1:0];
        rd_b[4*W-1:0] = level3_reg[8*W-1:4*W];
      end
      4'd2: begin
        rd_a[2*W-1:0] = level2_reg[2*W-1:0];
        rd_b[2*W-1:0] = level2_reg[4*W-1:2*W];
      end
      4'd1: begin
        rd_a[W-1:0] = level1_reg[W-1:0];
        rd_b[W-1:0] = level1_reg[2*W-1:W];
      end
      default: ;
    endcase
  end

  assign leaf_llr = level0_reg;

endmodule
