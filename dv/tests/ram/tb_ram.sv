// Self-checking testbench for the RAM wrappers on the macro models

/* verilator lint_off DECLFILENAME */

// Drives one two-port RAM and compares every cycle of rd_data with a
// reference array. rd_data must show the word read two edges earlier and hold
// it until the next read returns.
module ram_2p_bench #(
    parameter int WIDTH = 32,
    parameter int RANDOM_CYCLES = 3000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   error_count
);

  localparam int DEPTH = 256;

  logic             wr_en = 1'b0;
  logic [      7:0] wr_addr = '0;
  logic [WIDTH-1:0] wr_data = '0;
  logic             rd_en = 1'b0;
  logic [      7:0] rd_addr = '0;
  logic [WIDTH-1:0] rd_data;

  logic [WIDTH-1:0] reference    [DEPTH];
  logic [WIDTH-1:0] stage1_data, stage2_data, expected;
  logic stage1_valid = 1'b0;
  logic stage2_valid = 1'b0;
  logic have_expected = 1'b0;
  int   read_count = 0;

  bpb_ram_2p #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    return WIDTH'({$urandom, $urandom});
  endfunction

  // Check what the last edge made visible, then drive the next cycle.
  task automatic step(input logic write, input logic [7:0] waddr, input logic read,
                      input logic [7:0] raddr);
    @(negedge clk);
    stage2_valid = stage1_valid;
    stage2_data  = stage1_data;
    stage1_valid = rd_en;
    stage1_data  = reference[rd_addr];
    if (wr_en) begin
      reference[wr_addr] = wr_data;
    end
    if (stage2_valid) begin
      expected      = stage2_data;
      have_expected = 1'b1;
      read_count++;
    end
    if (stage2_valid && $isunknown(expected)) begin
      error_count++;
      $error("%m: the stimulus read a word that was never written");
    end
    if (have_expected && rd_data !== expected) begin
      error_count++;
      $error("%m: rd_data %h, expected %h", rd_data, expected);
    end
    wr_en   = write;
    wr_addr = waddr;
    wr_data = random_word();
    rd_en   = read;
    rd_addr = raddr;
  endtask

  initial begin : run
    logic [7:0] raddr, waddr;
    int seed;
    done        = 1'b0;
    error_count = 0;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed + WIDTH));
    end
    wait (rst_n);

    // Fill, reading back the word written two cycles before
    for (int index = 0; index < DEPTH + 2; index++) begin
      step(index < DEPTH, 8'(index), index >= 2, 8'(index - 2));
    end

    // Random traffic on both ports, never on one word at once
    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      waddr = 8'($urandom);
      raddr = 8'($urandom);
      if (raddr == waddr) begin
        raddr = raddr + 8'd1;
      end
      step(($urandom % 3) != 0, waddr, ($urandom % 3) != 0, raddr);
    end

    // Idle cycles, over which the last word must hold
    for (int cycle = 0; cycle < 8; cycle++) begin
      step(1'b0, 8'd0, 1'b0, 8'd0);
    end

    if (read_count < DEPTH) begin
      error_count++;
      $error("%m: only %0d reads were checked", read_count);
    end
    $display("%m: %0d reads checked, %0d errors", read_count, error_count);
    done = 1'b1;
  end

endmodule

// Drives the single-port RAM with reads, writes under random bit masks and
// idle cycles, and checks rd_data every cycle as above.
module ram_1p_bench #(
    parameter int RANDOM_CYCLES = 4000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   error_count
);

  localparam int DEPTH = 512;

  logic        en = 1'b0;
  logic        we = 1'b0;
  logic [ 8:0] addr = '0;
  logic [63:0] wr_data = '0;
  logic [63:0] wr_mask = '0;
  logic [63:0] rd_data;

  logic [63:0] reference    [DEPTH];
  logic [63:0] stage1_data, stage2_data, expected;
  logic stage1_valid = 1'b0;
  logic stage2_valid = 1'b0;
  logic have_expected = 1'b0;
  int   read_count = 0;
  int   masked_write_count = 0;

  bpb_ram_1p u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .en     (en),
      .we     (we),
      .addr   (addr),
      .wr_data(wr_data),
      .wr_mask(wr_mask),
      .rd_data(rd_data)
  );

  task automatic step(input logic enable, input logic write, input logic [8:0] address,
                      input logic [63:0] mask);
    @(negedge clk);
    stage2_valid = stage1_valid;
    stage2_data  = stage1_data;
    stage1_valid = en && !we;
    stage1_data  = reference[addr];
    if (en && we) begin
      reference[addr] = (reference[addr] & ~wr_mask) | (wr_data & wr_mask);
    end
    if (stage2_valid) begin
      expected      = stage2_data;
      have_expected = 1'b1;
      read_count++;
    end
    if (stage2_valid && $isunknown(expected)) begin
      error_count++;
      $error("%m: the stimulus read a word that was never written");
    end
    if (have_expected && rd_data !== expected) begin
      error_count++;
      $error("%m: rd_data %h, expected %h", rd_data, expected);
    end
    en      = enable;
    we      = write;
    addr    = address;
    wr_data = {$urandom, $urandom};
    wr_mask = mask;
  endtask

  initial begin : run
    logic [63:0] mask;
    int seed;
    done        = 1'b0;
    error_count = 0;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed + 1));
    end
    wait (rst_n);

    // Fill every word in full
    for (int index = 0; index < DEPTH; index++) begin
      step(1'b1, 1'b1, 9'(index), '1);
    end

    // Reads, masked writes and idle cycles
    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      case ($urandom % 4)
        0: mask = '1;
        1: mask = 64'hFFFF_FFFF_0000_0000;
        default: mask = {$urandom, $urandom};
      endcase
      // Writes come in a third of the cycles, idles in a sixth
      case ($urandom % 6)
        0, 1: begin
          step(1'b1, 1'b1, 9'($urandom), mask);
          if (mask != '1) begin
            masked_write_count++;
          end
        end
        2: step(1'b0, 1'b0, 9'($urandom), mask);
        default: step(1'b1, 1'b0, 9'($urandom), mask);
      endcase
    end

    // A read, then idle cycles and a write, over which the read word must hold
    step(1'b1, 1'b0, 9'd5, '0);
    for (int cycle = 0; cycle < 4; cycle++) begin
      step(1'b0, 1'b0, 9'd0, '0);
    end
    step(1'b1, 1'b1, 9'd6, '1);
    for (int cycle = 0; cycle < 4; cycle++) begin
      step(1'b0, 1'b0, 9'd0, '0);
    end

    if (read_count < DEPTH || masked_write_count < DEPTH) begin
      error_count++;
      $error("%m: only %0d reads and %0d masked writes", read_count, masked_write_count);
    end
    $display("%m: %0d reads checked after %0d masked writes, %0d errors", read_count,
             masked_write_count, error_count);
    done = 1'b1;
  end

endmodule

module tb_ram;

  localparam int TIMEOUT_CYCLES = 20000;

  logic clk;
  logic rst_n = 1'b0;
  logic done_32, done_16, done_8, done_1p;
  int errors_32, errors_16, errors_8, errors_1p;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  end

  ram_2p_bench #(
      .WIDTH(32)
  ) u_bench_32 (
      .clk        (clk),
      .rst_n      (rst_n),
      .done       (done_32),
      .error_count(errors_32)
  );

  ram_2p_bench #(
      .WIDTH(16)
  ) u_bench_16 (
      .clk        (clk),
      .rst_n      (rst_n),
      .done       (done_16),
      .error_count(errors_16)
  );

  // No macro has this width, so the wrapper builds it from flip-flops.
  ram_2p_bench #(
      .WIDTH(8)
  ) u_bench_8 (
      .clk        (clk),
      .rst_n      (rst_n),
      .done       (done_8),
      .error_count(errors_8)
  );

  ram_1p_bench u_bench_1p (
      .clk        (clk),
      .rst_n      (rst_n),
      .done       (done_1p),
      .error_count(errors_1p)
  );

  initial begin
    fork
      wait (done_32 && done_16 && done_8 && done_1p);
      begin
        repeat (TIMEOUT_CYCLES) @(posedge clk);
        $fatal(1, "tb_ram: time-out after %0d cycles", TIMEOUT_CYCLES);
      end
    join_any
    if (errors_32 + errors_16 + errors_8 + errors_1p != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
