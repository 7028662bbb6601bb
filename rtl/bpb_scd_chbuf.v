// Channel buffer of the decoder, two halves of 512 LLRs in flip-flops, and the pass descriptors
`include "bpb_defs.vh"

module bpb_scd_chbuf (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    cb_wr_en,
    input  wire                                    cb_wr_half,
    input  wire [                 `BPB_WORD_W-1:0] cb_wr_addr,
    input  wire [`BPB_LLRS_PER_BEAT*`BPB_CH_W-1:0] cb_wr_data,
    input  wire                                    pd_wr_en,
    input  wire                                    pd_wr_half,
    input  wire [                   `BPB_PD_W-1:0] pd_wr_data,
    output wire [                   `BPB_PD_W-1:0] pd_half0,
    output wire [                   `BPB_PD_W-1:0] pd_half1,
    input  wire                                    rd_half,
    input  wire [                             3:0] rd_chunk,
    output wire [ `BPB_PE_PER_PATH*`BPB_INT_W-1:0] rd_a,
    output wire [ `BPB_PE_PER_PATH*`BPB_INT_W-1:0] rd_b
);

  localparam WORD_BITS = `BPB_LLRS_PER_BEAT * `BPB_CH_W;

  reg [WORD_BITS-1:0] half0_reg[0:`BPB_WORDS-1];
  reg [WORD_BITS-1:0] half1_reg[0:`BPB_WORDS-1];
  // Descriptors are stored whole. The fields with bits that stay zero say why
  // beside their positions in bpb_defs.vh.
  reg [`BPB_PD_W-1:0] pd_half0_reg;
  reg [`BPB_PD_W-1:0] pd_half1_reg;

  wire [`BPB_WORD_W-1:0] word_a_low;
  wire [`BPB_WORD_W-1:0] word_a_high;
  wire [`BPB_WORD_W-1:0] word_b_low;
  wire [`BPB_WORD_W-1:0] word_b_high;

  // Channel words
  always @(posedge clk) begin
    if (cb_wr_en && !cb_wr_half) begin
      half0_reg[cb_wr_addr] <= cb_wr_data;
    end
    if (cb_wr_en && cb_wr_half) begin
      half1_reg[cb_wr_addr] <= cb_wr_data;
    end
  end

  // Descriptors
  always @(posedge clk) begin
    if (!rst_n) begin
      pd_half0_reg <= {`BPB_PD_W{1'b0}};
      pd_half1_reg <= {`BPB_PD_W{1'b0}};
    end else if (pd_wr_en) begin
      if (pd_wr_half) begin
        pd_half1_reg <= pd_wr_data;
      end else begin
        pd_half0_reg <= pd_wr_data;
      end
    end
  end

  assign pd_half0 = pd_half0_reg;
  assign pd_half1 = pd_half1_reg;

  // Root operands, LLRs 16c to 16c + 15 and 256 + 16c to 256 + 16c + 15
  assign word_a_low = {1'b0, rd_chunk, 1'b0};
  assign word_a_high = {1'b0, rd_chunk, 1'b1};
  assign word_b_low = {1'b1, rd_chunk, 1'b0};
  assign word_b_high = {1'b1, rd_chunk, 1'b1};

  assign rd_a = rd_half ? {half1_reg[word_a_high], half1_reg[word_a_low]}
                        : {half0_reg[word_a_high], half0_reg[word_a_low]};
  assign rd_b = rd_half ? {half1_reg[word_b_high], half1_reg[word_b_low]}
                        : {half0_reg[word_b_high], half0_reg[word_b_low]};

endmodule
