// Self-checking testbench of bpb_mask against the payload chain reference

`include "bpb_defs.vh"

// Stimulus classes sit in the testbench file, and Verilator does not see
// their members used through handles.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
module tb_mask;

  import pbch_ref_pkg::*;

  localparam int COMB_N = `BPB_NUM_SLOTS - 1;
  localparam int ENTRY_W = 1 + `BPB_TAG_W + `BPB_GEN_W;
  localparam int STATE_W = `BPB_NUM_CTX * `BPB_NUM_SLOTS * ENTRY_W;
  localparam int JOBS = 200;
  localparam int TIMEOUT_CYCLES = 400_000;
  localparam int WAIT_LIMIT = 64;

  logic                          clk;
  logic                          rst_n;
  logic                          job_req;
  logic [         `BPB_JD_W-1:0] job_desc;
  logic                          job_ack;
  logic [   `BPB_PASS_CNT_W-1:0] job_num_hyp;
  logic                          pass_req;
  logic [        `BPB_HYP_W-1:0] pass_index;
  logic                          pass_half;
  logic                          pass_ready;
  logic [         `BPB_NU_W-1:0] pass_nu;
  logic                          pass_store_wr;
  logic [            COMB_N-1:0] comb_use;
  logic [     COMB_N*`BPB_N-1:0] comb_mask_flat;
  logic                          pd_wr_en;
  logic                          pd_wr_half;
  logic [         `BPB_PD_W-1:0] pd_wr_data;
  logic [           STATE_W-1:0] store_state_flat;

  bpb_mask u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_req         (job_req),
      .job_desc        (job_desc),
      .job_ack         (job_ack),
      .job_num_hyp     (job_num_hyp),
      .pass_req        (pass_req),
      .pass_index      (pass_index),
      .pass_half       (pass_half),
      .pass_ready      (pass_ready),
      .pass_nu         (pass_nu),
      .pass_store_wr   (pass_store_wr),
      .comb_use        (comb_use),
      .comb_mask_flat  (comb_mask_flat),
      .pd_wr_en        (pd_wr_en),
      .pd_wr_half      (pd_wr_half),
      .pd_wr_data      (pd_wr_data),
      .store_state_flat(store_state_flat)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Watchdog
  initial begin : watchdog
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $fatal(1, "tb_mask: time-out after %0d cycles", TIMEOUT_CYCLES);
  end

  // One job: its stimulus and what the specification predicts for it
  class mask_job;
    int ctx;
    int tag;
    int gen;
    int cell_id;
    int lmax;
    int lsize;
    int depth;
    bit search;
    bit clear;
    bit [7:0] nu_set;
    bit [A-1:0] kmask;
    bit [A-1:0] kval;
    bit [STATE_W-1:0] store_state;

    int span;
    bit [COMB_N-1:0] comb;
    int hyp_x[$];
    int hyp_k[$];
    bit [A-1:0] scr[4];

    function void draw();
      bit combine = ($urandom_range(99) < 60);
      ctx = $urandom_range(`BPB_NUM_CTX - 1);
      tag = $urandom_range(511);
      gen = $urandom_range(15);
      case ($urandom_range(9))
        0: cell_id = 0;
        1: cell_id = `BPB_CELL_MAX;
        default: cell_id = $urandom_range(`BPB_CELL_MAX);
      endcase
      lmax = $urandom_range(LMAX_64);
      lsize = $urandom_range(1, `BPB_LIST_MAX);
      search = 1'($urandom_range(1));
      clear = ($urandom_range(9) == 0);
      if (combine) begin
        nu_set = 8'(1 << $urandom_range(lmax == LMAX_4 ? 3 : 7));
        depth = $urandom_range(2, 4);
      end else begin
        do begin
          nu_set = 8'($urandom);
          if (lmax == LMAX_4) nu_set[7:4] = 4'd0;
        end while (nu_set == 8'd0);
        depth = $urandom_range(1, 4);
      end
      draw_known();
      draw_store(combine);
    endfunction

    function void draw_known();
      bit [A-1:0] all_sfn = sfn_bits();
      case ($urandom_range(7))
        0: kmask = '0;
        1: kmask = $urandom & $urandom;
        2: kmask = all_sfn;
        3: kmask = all_sfn & $urandom;
        4: kmask = v_bits();
        5: kmask = '1;
        6: kmask = $urandom | v_bits();
        default: kmask = $urandom;
      endcase
      kval = $urandom;
    endfunction

    // SFN bits 2 and 1, which give the first scrambling v
    function bit [A-1:0] v_bits();
      bit [A-1:0] bits = '0;
      bits[25] = 1'b1;
      bits[26] = 1'b1;
      return bits;
    endfunction

    function bit [A-1:0] sfn_bits();
      return pbch_ref::with_sfn('0, '1);
    endfunction

    function void draw_store(bit combine);
      for (int n = 0; n < STATE_W; n += 32) store_state[n+:32] = $urandom;
      if (combine) begin
        for (int m = 1; m <= COMB_N; m++) begin
          int old_tag = (tag - m) & 511;
          int index = `BPB_NUM_SLOTS * ctx + (old_tag & 3);
          bit [ENTRY_W-1:0] entry = {4'(gen), 9'(old_tag), 1'b1};
          case ($urandom_range(9))
            0: entry[0] = 1'b0;
            1: entry[ENTRY_W-1-:4] = 4'(gen + $urandom_range(1, 15));
            2: entry[9:1] = 9'(old_tag + $urandom_range(1, 3) * 4);
            default: ;
          endcase
          store_state[ENTRY_W*index+:ENTRY_W] = entry;
        end
      end
    endfunction

    function bit [`BPB_JD_W-1:0] descriptor();
      bit [`BPB_JD_W-1:0] jd = '0;
      jd[`BPB_JD_CTX] = `BPB_CTX_W'(ctx);
      jd[`BPB_JD_TAG] = `BPB_TAG_W'(tag);
      jd[`BPB_JD_GEN] = `BPB_GEN_W'(gen);
      jd[`BPB_JD_CELL] = `BPB_CELL_W'(cell_id);
      jd[`BPB_JD_LMAX] = `BPB_LMAX_W'(lmax);
      jd[`BPB_JD_NU_SET] = nu_set;
      jd[`BPB_JD_LSIZE] = `BPB_LSIZE_W'(lsize);
      jd[`BPB_JD_DEPTH] = 3'(depth);
      jd[`BPB_JD_SEARCH] = search;
      jd[`BPB_JD_KMASK] = kmask;
      jd[`BPB_JD_KVAL] = kval;
      jd[`BPB_JD_CLEAR] = clear;
      return jd;
    endfunction

    // Combined periods, hypotheses and scrambling words
    function void predict();
      bit one_nu = ($countones(nu_set) == 1);
      comb = '0;
      span = 0;
      for (int m = 1; m <= COMB_N; m++) begin
        int old_tag = (tag - m) & 511;
        bit [ENTRY_W-1:0] entry = store_state[ENTRY_W*(`BPB_NUM_SLOTS*ctx+(old_tag&3))+:ENTRY_W];
        if (one_nu && !clear && m <= depth - 1 && entry[0] && int'(entry[9:1]) == old_tag &&
            int'(entry[ENTRY_W-1-:4]) == gen) begin
          comb[m-1] = 1'b1;
          span = m;
        end
      end
      hyp_x.delete();
      hyp_k.delete();
      if (span == 0) begin
        for (int nu = 0; nu < 8; nu++) begin
          if (nu_set[nu]) begin
            hyp_x.push_back(nu);
            hyp_k.push_back(0);
          end
        end
      end else begin
        for (int x = 0; x < 8; x++) begin
          for (int k = 0; k <= 6; k++) begin
            if (pbch_ref::hypothesis_alive(span, x, k, kmask, kval)) begin
              hyp_x.push_back(x);
              hyp_k.push_back(k);
            end
          end
        end
      end
      for (int v = 0; v < 4; v++) scr[v] = pbch_ref::first_scrambling(cell_id, lmax, v);
    endfunction

    function int single_nu();
      for (int nu = 0; nu < 8; nu++) if (nu_set[nu]) return nu;
      return 0;
    endfunction
  endclass

  // Checks
  int error_count = 0;
  int checked_passes = 0;
  int combined_passes = 0;
  int frozen_bits = 0;
  int job_latency_min = 1 << 30;
  int job_latency_max = 0;
  int pass_latency_min = 1 << 30;
  int pass_latency_max = 0;
  int span_count[4] = '{0, 0, 0, 0};
  int dropped_passes = 0;

  function automatic void fail(string what);
    $display("tb_mask: MISMATCH %s", what);
    $fatal(1, "tb_mask: FAIL");
  endfunction

  function automatic string job_text(mask_job job);
    return $sformatf("ctx %0d tag %0d gen %0d cell_id %0d lmax %0d nu_set %b depth %0d clear %0d kmask %h kval %h",
                     job.ctx, job.tag, job.gen, job.cell_id, job.lmax, job.nu_set, job.depth, job.clear,
                     job.kmask, job.kval);
  endfunction

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic start_job(mask_job job);
    int latency = 0;
    @(negedge clk);
    job_desc = job.descriptor();
    store_state_flat = job.store_state;
    job_req = 1'b1;
    @(negedge clk);
    job_req = 1'b0;
    latency = 1;
    while (!job_ack) begin
      if (latency > WAIT_LIMIT) fail({"no job_ack for ", job_text(job)});
      if (pass_ready || pd_wr_en) fail({"a dropped pass went on after job_req of ", job_text(job)});
      @(negedge clk);
      latency++;
    end
    job_latency_min = (latency < job_latency_min) ? latency : job_latency_min;
    job_latency_max = (latency > job_latency_max) ? latency : job_latency_max;
    if (int'(job_num_hyp) != job.hyp_x.size()) begin
      fail($sformatf("job_num_hyp %0d, expected %0d (span %0d), %s", job_num_hyp, job.hyp_x.size(),
                     job.span, job_text(job)));
    end
  endtask

  task automatic run_pass(mask_job job, int index);
    bit half = 1'($urandom_range(1));
    int latency = 0;
    int writes = 0;
    bit [`BPB_PD_W-1:0] pd = '0;
    bit [`BPB_PD_W-1:0] expected_pd = '0;
    bit [K-1:0] frz_known = '0;
    bit [K-1:0] frz_value = '0;
    int x = job.hyp_x[index];
    int k = job.hyp_k[index];
    int nu = (job.span == 0) ? x : job.single_nu();
    bit v_known;
    int v;
    string where;

    @(negedge clk);
    pass_req = 1'b1;
    pass_index = `BPB_HYP_W'(index);
    pass_half = half;
    // Other contexts' store entries may change at any time.
    for (int slot = 0; slot < `BPB_NUM_SLOTS; slot++) begin
      int other = (job.ctx + 1 + $urandom_range(`BPB_NUM_CTX - 2)) % `BPB_NUM_CTX;
      store_state_flat[ENTRY_W*(`BPB_NUM_SLOTS*other+slot)+:ENTRY_W] = ENTRY_W'($urandom);
    end
    @(negedge clk);
    pass_req = 1'b0;
    pass_index = 'x;
    pass_half = 1'bx;
    latency = 1;
    forever begin
      if (pd_wr_en) begin
        writes++;
        pd = pd_wr_data;
        if (pd_wr_half != half) fail("descriptor written to the wrong half");
      end
      if (pass_ready) break;
      if (latency > WAIT_LIMIT) fail("no pass_ready");
      @(negedge clk);
      latency++;
    end
    pass_latency_min = (latency < pass_latency_min) ? latency : pass_latency_min;
    pass_latency_max = (latency > pass_latency_max) ? latency : pass_latency_max;
    where = $sformatf("pass %0d (x %0d k %0d span %0d) of %s", index, x, k, job.span, job_text(job));
    if (writes != 1) fail($sformatf("%0d descriptor writes in %s", writes, where));

    // Pass outputs
    if (int'(pass_nu) != nu) fail($sformatf("pass_nu %0d, expected %0d in %s", pass_nu, nu, where));
    if (pass_store_wr != ($countones(job.nu_set) == 1)) fail({"pass_store_wr in ", where});
    if (comb_use != job.comb) fail($sformatf("comb_use %b, expected %b in %s", comb_use, job.comb, where));

    // Frozen known bits
    v_known = (job.span > 0) || (job.kmask[25] && job.kmask[26]);
    v = (job.span > 0) ? ((x + job.span) & 3) : (2 * job.kval[25] + job.kval[26]);
    for (int j = 0; j < A; j++) begin
      int position = pbch_ref::payload_position(j);
      int info_bit = 0;
      for (int n = 0; n < K; n++) if (pbch_ref::pi(n) == position) info_bit = n;
      if (job.kmask[j] && pbch_ref::unscrambled(position, job.lmax)) begin
        frz_known[info_bit] = 1'b1;
        frz_value[info_bit] = job.kval[j];
      end else if (job.kmask[j] && v_known) begin
        frz_known[info_bit] = 1'b1;
        frz_value[info_bit] = job.kval[j] ^ job.scr[v][position];
      end
    end
    frozen_bits += $countones(frz_known);

    // Descriptor
    expected_pd[`BPB_PD_CTX] = `BPB_CTX_W'(job.ctx);
    expected_pd[`BPB_PD_TAG] = `BPB_TAG_W'(job.tag);
    expected_pd[`BPB_PD_GEN] = `BPB_GEN_W'(job.gen);
    expected_pd[`BPB_PD_NU] = `BPB_NU_W'(nu);
    expected_pd[`BPB_PD_HYP] = `BPB_HYP_W'(index);
    expected_pd[`BPB_PD_SPAN] = 2'(job.span);
    expected_pd[`BPB_PD_HYP_X] = 3'((job.span > 0) ? x : 0);
    expected_pd[`BPB_PD_HYP_K] = 3'((job.span > 0) ? k : 0);
    expected_pd[`BPB_PD_CELL] = `BPB_CELL_W'(job.cell_id);
    expected_pd[`BPB_PD_LMAX] = `BPB_LMAX_W'(job.lmax);
    expected_pd[`BPB_PD_LSIZE] = `BPB_LSIZE_W'(job.lsize);
    expected_pd[`BPB_PD_FRZ_KNOWN] = frz_known;
    expected_pd[`BPB_PD_FRZ_VALUE] = frz_value;
    expected_pd[`BPB_PD_KMASK] = job.kmask;
    expected_pd[`BPB_PD_KVAL] = job.kval;
    expected_pd[`BPB_PD_SCR] = {job.scr[3], job.scr[2], job.scr[1], job.scr[0]};
    if (pd[`BPB_PD_SCR] != expected_pd[`BPB_PD_SCR]) begin
      fail($sformatf("scrambling words %h, expected %h in %s", pd[`BPB_PD_SCR], expected_pd[`BPB_PD_SCR],
                     where));
    end
    if (pd[`BPB_PD_FRZ_KNOWN] != frz_known || pd[`BPB_PD_FRZ_VALUE] != frz_value) begin
      fail($sformatf("frozen bits %h/%h, expected %h/%h in %s", pd[`BPB_PD_FRZ_KNOWN],
                     pd[`BPB_PD_FRZ_VALUE], frz_known, frz_value, where));
    end
    if (pd != expected_pd) fail($sformatf("descriptor %h, expected %h in %s", pd, expected_pd, where));

    // Masks: the difference of two full encodings of the periods
    if (job.span > 0) begin
      bit [SFN_W-1:0] sfn = pbch_ref::sfn_for(job.span, x, k);
      bit [A-1:0] payload = pbch_ref::with_sfn($urandom, sfn);
      bit [N-1:0] current = pbch_ref::encode(payload, job.cell_id, job.lmax);
      combined_passes++;
      for (int m = 1; m <= COMB_N; m++) begin
        bit [N-1:0] expected_mask = '0;
        if (job.comb[m-1]) begin
          expected_mask = current ^ pbch_ref::encode(pbch_ref::with_sfn(payload, sfn - SFN_W'(2 * m)),
                                                     job.cell_id, job.lmax);
        end
        if (comb_mask_flat[N*(m-1)+:N] != expected_mask) begin
          fail($sformatf("mask of offset %0d wrong (SFN %0d) in %s\n  seen     %h\n  expected %h", m, sfn,
                         where, comb_mask_flat[N*(m-1)+:N], expected_mask));
        end
      end
    end else if (comb_mask_flat != '0) begin
      fail({"mask of a pass without combining is not zero in ", where});
    end
    checked_passes++;
    span_count[job.span]++;
  endtask

  // Pass orders: all in order, stop early, or any order with repeats
  task automatic run_job(mask_job job);
    int count = job.hyp_x.size();
    int order[$];
    case ($urandom_range(3))
      0: begin
        int stop = $urandom_range(count - 1);
        for (int n = 0; n <= stop; n++) order.push_back(n);
      end
      1: begin
        repeat ($urandom_range(1, count)) order.push_back($urandom_range(count - 1));
      end
      default: for (int n = 0; n < count; n++) order.push_back(n);
    endcase
    start_job(job);
    idle($urandom_range(2));
    foreach (order[n]) begin
      run_pass(job, order[n]);
      idle($urandom_range(3));
    end
    // Now and then a pass is left unfinished, and the next job_req drops it.
    if ($urandom_range(9) == 0) begin
      @(negedge clk);
      pass_req = 1'b1;
      pass_index = '0;
      pass_half = 1'($urandom_range(1));
      @(negedge clk);
      pass_req = 1'b0;
      idle($urandom_range(1));
      dropped_passes++;
    end
  endtask

  initial begin : main
    int seed;
    mask_job job;
    job_req = 1'b0;
    job_desc = '0;
    pass_req = 1'b0;
    pass_index = '0;
    pass_half = 1'b0;
    store_state_flat = '0;
    rst_n = 1'b0;
    if ($value$plusargs("seed=%d", seed)) begin
      process::self().srandom(seed);
      $display("tb_mask: seed %0d", seed);
    end else begin
      $display("tb_mask: the simulator's own seed");
    end
    pbch_ref::build_rows();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int n = 0; n < JOBS; n++) begin
      job = new();
      job.draw();
      job.predict();
      run_job(job);
      // A reset now and then, between jobs
      if ($urandom_range(49) == 0) begin
        @(negedge clk);
        rst_n = 1'b0;
        idle(2);
        rst_n = 1'b1;
      end
    end

    $display("tb_mask: %0d jobs, %0d passes (%0d combined; span 0/1/2/3: %0d/%0d/%0d/%0d), %0d frozen bits",
             JOBS, checked_passes, combined_passes, span_count[0], span_count[1], span_count[2],
             span_count[3], frozen_bits);
    $display("tb_mask: %0d passes dropped by the next job_req", dropped_passes);
    $display("tb_mask: job_req to job_ack %0d to %0d cycles, pass_req to pass_ready %0d to %0d cycles",
             job_latency_min, job_latency_max, pass_latency_min, pass_latency_max);
    if (span_count[1] == 0 || span_count[2] == 0 || span_count[3] == 0) fail("a span was never combined");
    // Some simulators go on after an assertion error.
    if (u_dut.u_chk.error_count != 0) fail($sformatf("%0d checker assertion failures", u_dut.u_chk.error_count));
    $display("TEST PASSED");
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
