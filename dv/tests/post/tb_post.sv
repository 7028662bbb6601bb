// Self-checking testbench of bpb_post against the payload chain reference

`include "bpb_defs.vh"

// Stimulus classes sit in the testbench file, and Verilator does not see
// their members used through handles.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
module tb_post;

  import pbch_ref_pkg::*;

  localparam int PATHS = `BPB_LIST_MAX;
  localparam int PM_W = `BPB_PM_W;
  localparam int CASES = 3000;
  localparam int TIMEOUT_CYCLES = 200_000;
  localparam int WAIT_LIMIT = 32;

  logic                      clk;
  logic                      rst_n;
  logic                      rank_valid;
  logic                      rank_half;
  logic [  `BPB_LSIZE_W-1:0] rank_count;
  logic [       PATHS*K-1:0] rank_bits_flat;
  logic [    PATHS*PM_W-1:0] rank_metric_flat;
  logic                      rank_ack;
  logic [     `BPB_PD_W-1:0] pd_half0;
  logic [     `BPB_PD_W-1:0] pd_half1;
  logic                      res_valid;
  logic                      res_half;
  logic                      res_accept;
  logic [          PM_W-1:0] res_metric;
  logic [    `BPB_RES_W-1:0] res_fields;

  bpb_post u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rank_valid      (rank_valid),
      .rank_half       (rank_half),
      .rank_count      (rank_count),
      .rank_bits_flat  (rank_bits_flat),
      .rank_metric_flat(rank_metric_flat),
      .rank_ack        (rank_ack),
      .pd_half0        (pd_half0),
      .pd_half1        (pd_half1),
      .res_valid       (res_valid),
      .res_half        (res_half),
      .res_accept      (res_accept),
      .res_metric      (res_metric),
      .res_fields      (res_fields)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Watchdog
  initial begin : watchdog
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $fatal(1, "tb_post: time-out after %0d cycles", TIMEOUT_CYCLES);
  end

  // One ranked set with its pass descriptor and the predicted result
  class post_case;
    bit half;
    int cell_id;
    int lmax;
    int nu;
    int span;
    int x;
    int k;
    bit [A-1:0] kmask;
    bit [A-1:0] kval;
    bit [A-1:0] scr[4];
    bit [A-1:0] payload;
    int count;
    bit [K-1:0] ranked[PATHS];
    bit [PM_W-1:0] metric[PATHS];

    int candidate;
    bit known_ok;
    bit hyp_ok;
    bit accept;
    bit [PM_W-1:0] expected_metric;
    bit [127:56] expected_fields;

    function void draw();
      bit [K-1:0] truth;
      int truth_rank;
      half = 1'($urandom_range(1));
      cell_id = $urandom_range(`BPB_CELL_MAX);
      lmax = $urandom_range(LMAX_64);
      nu = $urandom_range(lmax == LMAX_4 ? 3 : 7);
      span = ($urandom_range(9) < 4) ? 0 : $urandom_range(1, 3);
      x = 0;
      k = 0;
      if (span > 0) begin
        x = $urandom_range(7);
        k = (x + span < 8) ? 0 : $urandom_range(1, 6);
      end
      payload = $urandom;
      if (span > 0 && $urandom_range(9) < 7) payload = pbch_ref::with_sfn(payload, pbch_ref::sfn_for(span, x, k));
      case ($urandom_range(5))
        0: kmask = '0;
        1: kmask = pbch_ref::with_sfn('0, '1);
        2: kmask = '1;
        default: kmask = $urandom & $urandom;
      endcase
      case ($urandom_range(9))
        0: kval = $urandom;
        1: begin
          int flip = $urandom_range(A - 1);
          kval = payload;
          kval[flip] = !kval[flip];
        end
        default: kval = payload;
      endcase
      for (int v = 0; v < 4; v++) scr[v] = pbch_ref::first_scrambling(cell_id, lmax, v);

      // Ranked paths: the transmitted block somewhere, or nowhere
      truth = pbch_ref::interleave_input(pbch_ref::block_of(payload, cell_id, lmax));
      count = $urandom_range(1, PATHS);
      truth_rank = ($urandom_range(9) == 0) ? PATHS : $urandom_range(count - 1);
      for (int r = 0; r < PATHS; r++) begin
        metric[r] = PM_W'($urandom);
        case ($urandom_range(7))
          0: ranked[r] = K'({$urandom, $urandom});
          1: ranked[r] = pbch_ref::interleave_input(pbch_ref::block_of($urandom, cell_id, lmax));
          2: ranked[r] = '0;
          default: begin
            ranked[r] = truth;
            repeat ($urandom_range(1, 3)) begin
              int flip = $urandom_range(K - 1);
              ranked[r][flip] = !ranked[r][flip];
            end
          end
        endcase
        if (r == truth_rank) ranked[r] = truth;
      end
    endfunction

    function bit [`BPB_PD_W-1:0] descriptor();
      bit [`BPB_PD_W-1:0] pd;
      for (int n = 0; n < `BPB_PD_W; n += 32) pd[n+:32] = $urandom;
      pd[`BPB_PD_NU] = `BPB_NU_W'(nu);
      pd[`BPB_PD_SPAN] = 2'(span);
      pd[`BPB_PD_HYP_X] = 3'(x);
      pd[`BPB_PD_HYP_K] = 3'(k);
      pd[`BPB_PD_CELL] = `BPB_CELL_W'(cell_id);
      pd[`BPB_PD_LMAX] = `BPB_LMAX_W'(lmax);
      pd[`BPB_PD_KMASK] = kmask;
      pd[`BPB_PD_KVAL] = kval;
      pd[`BPB_PD_SCR] = {scr[3], scr[2], scr[1], scr[0]};
      return pd;
    endfunction

    function void predict();
      bit [K-1:0] c;
      bit [A-1:0] decoded;
      bit [SFN_W-1:0] sfn;
      bit [SFN_W-1:0] oldest;
      int v;
      candidate = -1;
      for (int r = 0; r < count && candidate < 0; r++) begin
        c = pbch_ref::deinterleave_input(ranked[r]);
        if (pbch_ref::crc24c(c[A-1:0]) == c[K-1:A]) candidate = r;
      end
      accept = 1'b0;
      known_ok = 1'b0;
      hyp_ok = 1'b0;
      expected_metric = '0;
      expected_fields = '0;
      if (candidate < 0) return;
      c = pbch_ref::deinterleave_input(ranked[candidate]);
      v = 2 * c[PATTERN[7]] + c[PATTERN[8]];
      decoded = pbch_ref::deinterleave(c[A-1:0] ^ pbch_ref::first_scrambling(cell_id, lmax, v));
      known_ok = ((decoded ^ kval) & kmask) == '0;
      sfn = pbch_ref::sfn_of(decoded);
      oldest = sfn - SFN_W'(2 * span);
      hyp_ok = (span == 0) || (int'(oldest[3:1]) == x && $countones(oldest[9:4] ^ sfn[9:4]) == k);
      accept = known_ok && hyp_ok;
      if (accept) begin
        expected_metric = metric[candidate];
        expected_fields = pbch_ref::record_fields(decoded, nu, lmax);
      end
    endfunction
  endclass

  // Statistics
  int accepted = 0;
  int no_candidate = 0;
  int known_rejects = 0;
  int hyp_rejects = 0;
  int late_candidates = 0;
  int latency_min = 1 << 30;
  int latency_max = 0;

  function automatic void fail(string what);
    $display("tb_post: MISMATCH %s", what);
    $fatal(1, "tb_post: FAIL");
  endfunction

  task automatic apply(post_case pc);
    rank_valid = 1'b1;
    rank_half = pc.half;
    rank_count = `BPB_LSIZE_W'(pc.count);
    for (int r = 0; r < PATHS; r++) begin
      rank_bits_flat[K*r+:K] = pc.ranked[r];
      rank_metric_flat[PM_W*r+:PM_W] = pc.metric[r];
    end
    if (pc.half) begin
      pd_half1 = pc.descriptor();
      for (int n = 0; n < `BPB_PD_W; n += 32) pd_half0[n+:32] = $urandom;
    end else begin
      pd_half0 = pc.descriptor();
      for (int n = 0; n < `BPB_PD_W; n += 32) pd_half1[n+:32] = $urandom;
    end
  endtask

  // Drive a set from the current negedge and check the result at rank_ack.
  task automatic run_case(post_case pc);
    int latency = 0;
    int results = 0;
    string where;
    apply(pc);
    forever begin
      @(negedge clk);
      latency++;
      if (res_valid) results++;
      if (rank_ack) break;
      if (latency > WAIT_LIMIT) fail("no rank_ack");
    end
    latency_min = (latency < latency_min) ? latency : latency_min;
    latency_max = (latency > latency_max) ? latency : latency_max;
    where = $sformatf("half %0d count %0d candidate %0d cell %0d lmax %0d nu %0d span %0d x %0d k %0d kmask %h kval %h payload %h",
                      pc.half, pc.count, pc.candidate, pc.cell_id, pc.lmax, pc.nu, pc.span, pc.x, pc.k,
                      pc.kmask, pc.kval, pc.payload);
    if (results != 1 || !res_valid) fail({"res_valid is not one pulse with rank_ack, ", where});
    if (res_half != pc.half) fail({"res_half wrong, ", where});
    if (res_accept != pc.accept) fail($sformatf("res_accept %0d, expected %0d, %s", res_accept, pc.accept, where));
    if (res_metric != pc.expected_metric) begin
      fail($sformatf("res_metric %0d, expected %0d, %s", res_metric, pc.expected_metric, where));
    end
    if (res_fields != pc.expected_fields) begin
      fail($sformatf("res_fields %h, expected %h, %s", res_fields, pc.expected_fields, where));
    end
    if (pc.accept) accepted++;
    else if (pc.candidate < 0) no_candidate++;
    else if (!pc.known_ok) known_rejects++;
    else hyp_rejects++;
    if (pc.candidate > 0) late_candidates++;
  endtask

  initial begin : main
    int seed;
    post_case pc;
    rank_valid = 1'b0;
    rank_half = 1'b0;
    rank_count = '0;
    rank_bits_flat = '0;
    rank_metric_flat = '0;
    pd_half0 = '0;
    pd_half1 = '0;
    rst_n = 1'b0;
    if ($value$plusargs("seed=%d", seed)) begin
      process::self().srandom(seed);
      $display("tb_post: seed %0d", seed);
    end else begin
      $display("tb_post: the simulator's own seed");
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int n = 0; n < CASES; n++) begin
      pc = new();
      pc.draw();
      pc.predict();
      run_case(pc);
      // rank_valid falls after the handshake unless the next set follows at once.
      if ($urandom_range(3) != 0) begin
        @(negedge clk);
        rank_valid = 1'b0;
        rank_bits_flat = 'x;
        repeat ($urandom_range(2)) @(negedge clk);
      end else begin
        @(negedge clk);
      end
    end

    $display("tb_post: %0d sets, %0d accepted, %0d without a CRC pass, %0d known-bit and %0d hypothesis rejects, %0d candidates below rank 0",
             CASES, accepted, no_candidate, known_rejects, hyp_rejects, late_candidates);
    $display("tb_post: rank_valid to res_valid %0d to %0d cycles", latency_min, latency_max);
    if (accepted == 0 || no_candidate == 0 || known_rejects == 0 || hyp_rejects == 0 || late_candidates == 0) begin
      fail("a result class was never seen");
    end
    // Some simulators go on after an assertion error.
    if (u_dut.u_chk.error_count != 0) fail($sformatf("%0d checker assertion failures", u_dut.u_chk.error_count));
    $display("TEST PASSED");
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
