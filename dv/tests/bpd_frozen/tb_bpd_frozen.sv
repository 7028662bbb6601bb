// Self-checking testbench of bpd_frozen against the transmit chain's frozen sets

`include "bpd_defs.vh"

// Case classes sit in the testbench file, and Verilator does not see their
// members used through handles, nor driven by $sscanf.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
module tb_bpd_frozen;

  localparam int N_MAX = `BPD_N_MAX;
  localparam int K_MAX = `BPD_K_MAX;
  localparam int R0_W = N_MAX - 2;
  localparam int NUM_AL = `BPD_NUM_AL;
  localparam int NUM_A = `BPD_A_MAX - `BPD_A_MIN + 1;
  localparam int TIMEOUT_CYCLES = 200_000;
  localparam int WAIT_LIMIT = 160;
  localparam string CASES_DEFAULT = "dv/tests/cases/bpd_frozen.txt";

  logic                 clk;
  logic                 rst_n;
  logic                 fe_start;
  logic [`BPD_JD_W-1:0] fe_jd;
  logic                 fz_busy;
  logic                 fz_done;
  logic                 fd_wr_en;
  logic [`BPD_FD_W-1:0] fd_wr_data;

  bpd_frozen u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .fe_start  (fe_start),
      .fe_jd     (fe_jd),
      .fz_busy   (fz_busy),
      .fz_done   (fz_done),
      .fd_wr_en  (fd_wr_en),
      .fd_wr_data(fd_wr_data)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Watchdog
  initial begin : watchdog
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $display("tb_bpd_frozen: time-out after %0d cycles", TIMEOUT_CYCLES);
    $fatal(1, "TEST FAILED");
  end

  function automatic void fail(string what);
    $display("tb_bpd_frozen: MISMATCH %s", what);
    $fatal(1, "TEST FAILED");
  endfunction

  // One line of the case file
  class frozen_case;
    int a;
    int al;
    int n;
    int k;
    int e;
    int mode;
    bit [N_MAX-1:0] info;
    int pos[$];

    function string text();
      return $sformatf("A %0d AL %0d (N %0d K %0d E %0d mode %0d)", a, al, n, k, e, mode);
    endfunction

    // Code parameters as the receive chain's rules give them
    function void check_parameters(string where);
      int exp_n = (al == 1) ? 128 : (al == 2) ? 256 : 512;
      int exp_e = `BPD_E_PER_CCE * al;
      int exp_mode;
      if (exp_e >= exp_n) exp_mode = int'(`BPD_MODE_REPEAT);
      else if (16 * (a + `BPD_CRC_W) <= 7 * exp_e) exp_mode = int'(`BPD_MODE_PUNCTURE);
      else exp_mode = int'(`BPD_MODE_SHORTEN);
      if (n != exp_n || e != exp_e || k != a + `BPD_CRC_W || mode != exp_mode) begin
        fail($sformatf(
             "%s: %s, the rules give N %0d K %0d E %0d mode %0d",
             where,
             text(),
             exp_n,
             a + `BPD_CRC_W,
             exp_e,
             exp_mode
             ));
      end
      if (pos.size() != k) fail($sformatf("%s: %0d positions for K %0d", where, pos.size(), k));
    endfunction

    function bit [`BPD_NCODE_W-1:0] ncode();
      return (n == 128) ? `BPD_NCODE_128 : (n == 256) ? `BPD_NCODE_256 : `BPD_NCODE_512;
    endfunction

    // Job descriptor with random values in the fields bpd_frozen does not read
    function bit [`BPD_JD_W-1:0] descriptor();
      bit [`BPD_JD_W-1:0] jd;
      for (int b = 0; b < `BPD_JD_W; b += 32) jd[b+:32] = $urandom;
      jd[`BPD_JD_A] = `BPD_A_W'(a);
      jd[`BPD_JD_AL] = `BPD_AL_W'($clog2(al));
      jd[`BPD_JD_K] = `BPD_K_W'(k);
      jd[`BPD_JD_E] = `BPD_E_W'(e);
      jd[`BPD_JD_NCODE] = ncode();
      jd[`BPD_JD_MODE] = `BPD_MODE_W'(mode);
      return jd;
    endfunction

    // Rate-0 flags of the information set, level d at 512 - (1024 >> d)
    function bit [R0_W-1:0] rate0();
      bit [R0_W-1:0] flags = '0;
      for (int d = 1; d <= 8; d++) begin
        for (int i = 0; i < (N_MAX >> d); i++) begin
          flags[N_MAX-((2*N_MAX)>>d)+i] = 1'b1;
          for (int leaf = i << d; leaf < (i + 1) << d; leaf++) begin
            if (info[leaf]) flags[N_MAX-((2*N_MAX)>>d)+i] = 1'b0;
          end
        end
      end
      return flags;
    endfunction
  endclass

  // Case file reading
  function automatic int hex_digit(byte c);
    if (c >= "0" && c <= "9") return int'(c) - int'("0");
    if (c >= "a" && c <= "f") return int'(c) - int'("a") + 10;
    if (c >= "A" && c <= "F") return int'(c) - int'("A") + 10;
    return -1;
  endfunction

  function automatic frozen_case parse_line(string line, string where);
    frozen_case fc = new();
    string info_text;
    string pos_text;
    int value;
    bit in_number;
    if ($sscanf(
            line,
            "%d %d %d %d %d %d %s %s",
            fc.a,
            fc.al,
            fc.n,
            fc.k,
            fc.e,
            fc.mode,
            info_text,
            pos_text
        ) != 8) begin
      fail($sformatf("%s: unreadable line", where));
    end
    if (info_text.len() != fc.n / 4)
      fail($sformatf("%s: %0d INFO digits for N %0d", where, info_text.len(), fc.n));
    fc.info = '0;
    for (int c = 0; c < info_text.len(); c++) begin
      int digit = hex_digit(info_text[c]);
      if (digit < 0) fail($sformatf("%s: INFO digit '%s'", where, info_text.substr(c, c)));
      fc.info[4*(info_text.len()-1-c)+:4] = 4'(digit);
    end
    value = 0;
    in_number = 1'b0;
    for (int c = 0; c <= pos_text.len(); c++) begin
      if (c == pos_text.len() || pos_text[c] == ",") begin
        if (!in_number) fail($sformatf("%s: empty position in POS", where));
        fc.pos.push_back(value);
        value = 0;
        in_number = 1'b0;
      end else if (pos_text[c] >= "0" && pos_text[c] <= "9") begin
        value = 10 * value + int'(pos_text[c]) - int'("0");
        in_number = 1'b1;
      end else begin
        fail($sformatf("%s: POS character '%s'", where, pos_text.substr(c, c)));
      end
    end
    fc.check_parameters(where);
    return fc;
  endfunction

  function automatic void read_cases(string path, ref frozen_case cases[$]);
    int fd;
    int line_no = 0;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    while ($fgets(
        line, fd
    ) > 0) begin
      line_no++;
      if (line.len() > 0 && line[line.len()-1] == "\n") line = line.substr(0, line.len() - 2);
      if (line.len() == 0 || line[0] == "#") continue;
      cases.push_back(parse_line(line, $sformatf("%s:%0d", path, line_no)));
    end
    $fclose(fd);
  endfunction

  // Descriptor capture
  bit [`BPD_FD_W-1:0] captured;
  int writes;
  int dones;

  always @(posedge clk) begin
    if (rst_n && fd_wr_en) begin
      captured <= fd_wr_data;
      writes   <= writes + 1;
    end
    if (rst_n && fz_done) dones <= dones + 1;
  end

  // Cycles from fe_start to fz_done for each N
  int cycles_min[3] = '{1 << 30, 1 << 30, 1 << 30};
  int cycles_max[3] = '{0, 0, 0};
  int mode_count[3] = '{0, 0, 0};

  task automatic run_case(frozen_case fc);
    int cycles = 0;
    int writes_before = writes;
    int dones_before = dones;
    bit [`BPD_FD_W-1:0] fd;
    int index = int'(fc.ncode());
    @(negedge clk);
    if (fz_busy) fail({"fz_busy before the start of ", fc.text()});
    fe_jd = fc.descriptor();
    fe_start = 1'b1;
    @(negedge clk);
    fe_start = 1'b0;
    cycles   = 1;
    while (!fz_done) begin
      if (cycles > WAIT_LIMIT) fail({"no fz_done for ", fc.text()});
      if (!fz_busy) fail({"fz_busy low during ", fc.text()});
      @(negedge clk);
      cycles++;
    end
    @(negedge clk);
    if (writes != writes_before + 1 || dones != dones_before + 1) begin
      fail($sformatf(
           "%0d writes and %0d fz_done for %s",
           writes - writes_before,
           dones - dones_before,
           fc.text()
           ));
    end
    cycles_min[index] = (cycles < cycles_min[index]) ? cycles : cycles_min[index];
    cycles_max[index] = (cycles > cycles_max[index]) ? cycles : cycles_max[index];
    mode_count[fc.mode]++;

    fd = captured;
    if (fd[`BPD_FD_NCODE] != fc.ncode() || int'(fd[`BPD_FD_K]) != fc.k) begin
      fail($sformatf("NCODE %0d K %0d for %s", fd[`BPD_FD_NCODE], fd[`BPD_FD_K], fc.text()));
    end
    if (fd[`BPD_FD_INFO] != fc.info) begin
      for (int p = 0; p < N_MAX; p++) begin
        if (fd[`BPD_FD_INFO_LSB+p] != fc.info[p]) begin
          fail($sformatf("INFO bit %0d is %0d for %s", p, fd[`BPD_FD_INFO_LSB+p], fc.text()));
        end
      end
    end
    if (fd[`BPD_FD_R0] != fc.rate0()) begin
      for (int b = 0; b < R0_W; b++) begin
        if (fd[`BPD_FD_R0_LSB+b] != fc.rate0() [b]) begin
          fail($sformatf("rate-0 bit %0d is %0d for %s", b, fd[`BPD_FD_R0_LSB+b], fc.text()));
        end
      end
    end
    // Slots at and above K are zero.
    for (int k = 0; k < K_MAX; k++) begin
      int expected = (k < fc.k) ? fc.pos[k] : 0;
      if (int'(fd[`BPD_FD_POS_LSB+8*k+:8]) != expected) begin
        fail($sformatf(
             "POS %0d is %0d, expected %0d, for %s",
             k,
             fd[`BPD_FD_POS_LSB+8*k+:8],
             expected,
             fc.text()
             ));
      end
    end
  endtask

  // A reset in the middle of a job ends it quietly.
  task automatic reset_mid_job(frozen_case fc);
    @(negedge clk);
    fe_jd = fc.descriptor();
    fe_start = 1'b1;
    @(negedge clk);
    fe_start = 1'b0;
    repeat ($urandom_range(1, 60)) @(negedge clk);
    rst_n = 1'b0;
    repeat (2) begin
      #1;
      if (fd_wr_en || fz_done || fz_busy) fail("output asserted during reset");
      @(negedge clk);
    end
    rst_n = 1'b1;
    repeat (4) begin
      if (fd_wr_en || fz_done || fz_busy) fail("output asserted after a reset in mid-job");
      @(negedge clk);
    end
  endtask

  initial begin : main
    int seed;
    string path;
    frozen_case cases[$];
    int seen[NUM_A][NUM_AL];
    int skipped;
    int wanted;
    int order[$];
    fe_start = 1'b0;
    fe_jd = '0;
    rst_n = 1'b0;
    if ($value$plusargs("seed=%d", seed)) begin
      process::self().srandom(seed);
      $display("tb_bpd_frozen: seed %0d", seed);
    end else begin
      $display("tb_bpd_frozen: the simulator's own seed");
    end
    if (!$value$plusargs("cases=%s", path)) path = CASES_DEFAULT;
    skipped = 0;
    read_cases(path, cases);

    // Every (A, AL) with K <= E once
    foreach (seen[a, l]) seen[a][l] = 0;
    foreach (cases[c]) seen[cases[c].a-`BPD_A_MIN][$clog2(cases[c].al)]++;
    for (int a = `BPD_A_MIN; a <= `BPD_A_MAX; a++) begin
      for (int l = 0; l < NUM_AL; l++) begin
        wanted = (a + `BPD_CRC_W <= `BPD_E_PER_CCE * (1 << l)) ? 1 : 0;
        if (wanted == 0) skipped++;
        if (seen[a-`BPD_A_MIN][l] != wanted) begin
          fail($sformatf(
               "%s has %0d lines for A %0d AL %0d, expected %0d",
               path,
               seen[a-`BPD_A_MIN][l],
               a,
               1 << l,
               wanted
               ));
        end
      end
    end
    $display("tb_bpd_frozen: %0d cases from %s, %0d pairs skipped with K > E", cases.size(), path,
             skipped);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // File order first, back to back, then a shuffled pass with gaps
    foreach (cases[c]) run_case(cases[c]);
    foreach (cases[c]) order.push_back(c);
    order.shuffle();
    foreach (order[c]) begin
      repeat ($urandom_range(3)) @(negedge clk);
      if ($urandom_range(99) == 0) reset_mid_job(cases[order[c]]);
      run_case(cases[order[c]]);
    end
    reset_mid_job(cases[0]);
    run_case(cases[0]);

    $display("tb_bpd_frozen: %0d jobs checked (repetition %0d, puncturing %0d, shortening %0d)",
             2 * cases.size() + 1, mode_count[0], mode_count[1], mode_count[2]);
    for (int i = 0; i < 3; i++) begin
      $display("tb_bpd_frozen: N = %0d: fe_start to fz_done %0d to %0d cycles", 128 << i,
               cycles_min[i], cycles_max[i]);
    end
    // Some simulators go on after an assertion error.
    if (u_dut.u_chk.error_count != 0)
      fail($sformatf("%0d checker assertion failures", u_dut.u_chk.error_count));
    $display("TEST PASSED");
    $finish;
  end

endmodule
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
