// Channel buffer and frozen descriptors of the PDCCH decoder core, two halves each, in flip-flops
`include "bpd_defs.vh"

module bpd_scd_chbuf (
    input  wire                                   clk,
    input  wire                                   cb_wr_en,
    input  wire                                   cb_wr_half,
    input  wire [             `BPD_CB_ADDR_W-1:0] cb_wr_addr,
    input  wire [             `BPD_CB_DATA_W-1:0] cb_wr_data,
    input  wire                                   fd_wr_en,
    input  wire                                   fd_wr_half,
    input  wire [                  `BPD_FD_W-1:0] fd_wr_data,
    output wire [                  `BPD_FD_W-1:0] fd_half0,
    output wire [                  `BPD_FD_W-1:0] fd_half1,
    input  wire                                   rd_half,
    input  wire [               `BPD_NCODE_W-1:0] rd_ncode,
    input  wire [                            3:0] rd_chunk,
    output wire [`BPD_PE_PER_PATH*`BPD_INT_W-1:0] rd_a,
    output wire [`BPD_PE_PER_PATH*`BPD_INT_W-1:0] rd_b
);

  localparam WORDS = 1 << `BPD_CB_ADDR_W;

  reg  [`BPD_CB_DATA_W-1:0] half0_reg    [0:WORDS-1];
  reg  [`BPD_CB_DATA_W-1:0] half1_reg    [0:WORDS-1];
  reg  [     `BPD_FD_W-1:0] fd_half0_reg;
  reg  [     `BPD_FD_W-1:0] fd_half1_reg;

  reg  [`BPD_CB_ADDR_W-1:0] upper_base;
  wire [`BPD_CB_ADDR_W-1:0] word_a_low;
  wire [`BPD_CB_ADDR_W-1:0] word_a_high;
  wire [`BPD_CB_ADDR_W-1:0] word_b_low;
  wire [`BPD_CB_ADDR_W-1:0] word_b_high;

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
  // They are written whole before their half is decoded, so they need no reset.
  always @(posedge clk) begin
    if (fd_wr_en && !fd_wr_half) begin
      fd_half0_reg <= fd_wr_data;
    end
    if (fd_wr_en && fd_wr_half) begin
      fd_half1_reg <= fd_wr_data;
    end
  end

  assign fd_half0 = fd_half0_reg;
  assign fd_half1 = fd_half1_reg;

  // Root operands, LLRs 16c to 16c + 15 and N/2 + 16c to N/2 + 16c + 15
  always @(*) begin
    case (rd_ncode)
      `BPD_NCODE_128: upper_base = 6'd8;
      `BPD_NCODE_256: upper_base = 6'd16;
      default: upper_base = 6'd32;
    endcase
  end

  assign word_a_low = {1'b0, rd_chunk, 1'b0};
  assign word_a_high = {1'b0, rd_chunk, 1'b1};
  assign word_b_low = upper_base | {1'b0, rd_chunk, 1'b0};
  assign word_b_high = upper_base | {1'b0, rd_chunk, 1'b1};

  assign rd_a = rd_half ? {half1_reg[word_a_high], half1_reg[word_a_low]}
                        : {half0_reg[word_a_high], half0_reg[word_a_low]};
  assign rd_b = rd_half ? {half1_reg[word_b_high], half1_reg[word_b_low]}
                        : {half0_reg[word_b_high], half0_reg[word_b_low]};

endmodule
