// Polar codeword of a 32-bit block c0 to c31. Its CRC-24C (zero start) is
// appended, and the 56 bits are input interleaved, placed at the information
// positions and multiplied by G_512, all in one combinational cone.

`include "bpb_defs.vh"

module bpb_mask_enc (
    input  wire [`BPB_A-1:0] block,
    output reg  [`BPB_N-1:0] codeword
);

  `include "bpb_payload_tables.vh"

  reg     [`BPB_CRC_W-1:0] parity;
  reg     [    `BPB_K-1:0] crc_block;
  reg     [    `BPB_N-1:0] u;

  integer                  i;
  integer                  k;
  integer                  stage;

  // CRC-24C, XOR of the parity of every set bit
  always @(*) begin
    parity = {`BPB_CRC_W{1'b0}};
    for (i = 0; i < `BPB_A; i = i + 1) begin
      if (block[i]) begin
        parity = parity ^ CODE_CRC_ROW[`BPB_CRC_W*i+:`BPB_CRC_W];
      end
    end
    crc_block = {parity, block};
  end

  // Input interleaving and placement
  always @(*) begin
    u = {`BPB_N{1'b0}};
    for (k = 0; k < `BPB_K; k = k + 1) begin
      u[CODE_INFO_POS[`BPB_N_W*k+:`BPB_N_W]] = crc_block[CODE_PI[`BPB_K_W*k+:`BPB_K_W]];
    end
  end

  // Polar transform, nine butterfly stages
  always @(*) begin
    codeword = u;
    for (stage = 0; stage < `BPB_N_W; stage = stage + 1) begin
      for (i = 0; i < `BPB_N; i = i + 1) begin
        if (!i[stage]) begin
          codeword[i] = codeword[i] ^ codeword[i+(1<<stage)];
        end
      end
    end
  end

endmodule
