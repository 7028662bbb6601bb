// The grid buffer holds two halves of 1,024 bins, one macro each. Each half
// takes the accesses of the client that owns it and ignores the others, and a
// client's read data comes from the half it named two cycles earlier.

`include "bss_defs.vh"

module bss_grid (
    input  wire                        clk,
    input  wire                        rst_n,
    // ownership
    input  wire [    `BSS_OWNER_W-1:0] grid_owner0,
    input  wire [    `BSS_OWNER_W-1:0] grid_owner1,
    // FFT bin writes
    input  wire                        fft_wr_en,
    input  wire                        fft_wr_half,
    input  wire [`BSS_GRID_ADDR_W-1:0] fft_wr_addr,
    input  wire [`BSS_GRID_DATA_W-1:0] fft_wr_data,
    // SSS reads
    input  wire                        sss_rd_en,
    input  wire                        sss_rd_half,
    input  wire [`BSS_GRID_ADDR_W-1:0] sss_rd_addr,
    output wire [`BSS_GRID_DATA_W-1:0] sss_rd_data,
    // DMRS reads
    input  wire                        dmrs_rd_en,
    input  wire                        dmrs_rd_half,
    input  wire [`BSS_GRID_ADDR_W-1:0] dmrs_rd_addr,
    output wire [`BSS_GRID_DATA_W-1:0] dmrs_rd_data
);

  localparam HALVES = 2;
  localparam ADDR_W = `BSS_GRID_ADDR_W;
  localparam DATA_W = `BSS_GRID_DATA_W;

  wire    [`BSS_OWNER_W-1:0] owner         [0:HALVES-1];
  reg     [      HALVES-1:0] ram_en;
  reg     [      HALVES-1:0] ram_we;
  reg     [      ADDR_W-1:0] ram_addr      [0:HALVES-1];
  wire    [      DATA_W-1:0] ram_rd_data   [0:HALVES-1];
  reg     [             1:0] sss_half_reg;
  reg     [             1:0] dmrs_half_reg;

  integer                    half;

  assign owner[0] = grid_owner0;
  assign owner[1] = grid_owner1;

  // Ownership multiplexers
  always @(*) begin
    for (half = 0; half < HALVES; half = half + 1) begin
      ram_en[half]   = 1'b0;
      ram_we[half]   = 1'b0;
      ram_addr[half] = fft_wr_addr;
      case (owner[half])
        `BSS_OWNER_FFT: begin
          ram_en[half]   = fft_wr_en & (fft_wr_half == half[0]);
          ram_we[half]   = 1'b1;
          ram_addr[half] = fft_wr_addr;
        end
        `BSS_OWNER_SSS: begin
          ram_en[half]   = sss_rd_en & (sss_rd_half == half[0]);
          ram_addr[half] = sss_rd_addr;
        end
        `BSS_OWNER_DMRS: begin
          ram_en[half]   = dmrs_rd_en & (dmrs_rd_half == half[0]);
          ram_addr[half] = dmrs_rd_addr;
        end
        default: begin
          ram_en[half] = 1'b0;
        end
      endcase
    end
  end

  bss_ram_grid u_half0 (
      .clk    (clk),
      .rst_n  (rst_n),
      .en     (ram_en[0]),
      .we     (ram_we[0]),
      .addr   (ram_addr[0]),
      .wr_data(fft_wr_data),
      .rd_data(ram_rd_data[0])
  );

  bss_ram_grid u_half1 (
      .clk    (clk),
      .rst_n  (rst_n),
      .en     (ram_en[1]),
      .we     (ram_we[1]),
      .addr   (ram_addr[1]),
      .wr_data(fft_wr_data),
      .rd_data(ram_rd_data[1])
  );

  // Read data steering
  always @(posedge clk) begin
    sss_half_reg  <= {sss_half_reg[0], sss_rd_half};
    dmrs_half_reg <= {dmrs_half_reg[0], dmrs_rd_half};
  end

  assign sss_rd_data  = ram_rd_data[sss_half_reg[1]];
  assign dmrs_rd_data = ram_rd_data[dmrs_half_reg[1]];

endmodule
