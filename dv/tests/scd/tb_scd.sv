// Unit testbench of bpb_scd against a successive-cancellation list reference
`include "bpb_defs.vh"

module tb_scd;

  // The reference and the list emulation keep their state in class members and
  // blocking assignments, which Verilator's usage and style checks do not
  // follow, so these warnings are waived for the testbench.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int N = 512;
  localparam int K = 56;
  localparam int PATHS = 8;
  localparam int PM_MAX = 4095;
  localparam int LLR_MAX = 127;

  // Information positions of the interface specification, ascending
  localparam int INFO_SET[K] = '{
      247,
      253,
      254,
      255,
      367,
      375,
      379,
      381,
      382,
      383,
      415,
      431,
      439,
      441,
      443,
      444,
      445,
      446,
      447,
      463,
      469,
      470,
      471,
      473,
      474,
      475,
      476,
      477,
      478,
      479,
      483,
      485,
      486,
      487,
      489,
      490,
      491,
      492,
      493,
      494,
      495,
      497,
      498,
      499,
      500,
      501,
      502,
      503,
      504,
      505,
      506,
      507,
      508,
      509,
      510,
      511
  };

  typedef enum int {
    EV_FROZEN,
    EV_INFO,
    EV_RATE0
  } event_kind_e;

  // One event offered to the list: a leaf with the LLR of every path, or a
  // rate-0 node with the sum of every path
  class scd_event;
    event_kind_e kind;
    int info_index;
    int level;
    int node;
    int paths;
    int value[PATHS];
  endclass

  // List rules: candidates, metrics, tie-break and survivor numbering
  class list_rule;

    static function int add_metric(int metric, int increment);
      return (metric + increment > PM_MAX) ? PM_MAX : metric + increment;
    endfunction

    static function int magnitude(int value);
      return (value < 0) ? -value : value;
    endfunction

    // A forced leaf keeps every path and adds |llr| where the bit disagrees
    // with the hard decision.
    static function void decide(
        input int paths, input int list_size, input bit forced, input bit forced_value,
        input int metric[PATHS], input int llr[PATHS], output int survivors,
        output int parent[PATHS], output bit bits[PATHS], output int new_metric[PATHS]);
      int cand_metric[2*PATHS];
      bit cand_bit[2*PATHS];
      bit taken[2*PATHS];
      int best;
      for (int p = 0; p < PATHS; p++) begin
        parent[p] = p;
        bits[p] = 1'b0;
        new_metric[p] = metric[p];
      end
      if (forced) begin
        survivors = paths;
        for (int p = 0; p < paths; p++) begin
          bit hard = llr[p] < 0;
          bits[p] = forced_value;
          new_metric[p] = (hard != forced_value) ? add_metric(metric[p], magnitude(llr[p])) :
              metric[p];
        end
        return;
      end
      for (int p = 0; p < paths; p++) begin
        bit hard = llr[p] < 0;
        cand_metric[2*p] = metric[p];
        cand_bit[2*p] = hard;
        cand_metric[2*p+1] = add_metric(metric[p], magnitude(llr[p]));
        cand_bit[2*p+1] = !hard;
        taken[2*p] = 1'b0;
        taken[2*p+1] = 1'b0;
      end
      survivors = (2 * paths < list_size) ? 2 * paths : list_size;
      for (int r = 0; r < survivors; r++) begin
        best = -1;
        for (int c = 0; c < 2 * paths; c++) begin
          if (!taken[c] && (best < 0 || cand_metric[c] < cand_metric[best])) begin
            best = c;
          end
        end
        taken[best] = 1'b1;
        parent[r] = best / 2;
        bits[r] = cand_bit[best];
        new_metric[r] = cand_metric[best];
      end
    endfunction

  endclass

  // Reference SC list decoder. Every path keeps its own LLRs for all levels and
  // its decided bits, and a fork copies the whole path. Partial sums are
  // re-encoded from the decided bits wherever a g operation needs them.
  class scd_reference;
    int channel[N];
    int list_size;
    bit frz_known[K];
    bit frz_value[K];

    bit frozen[N];
    int info_of[N];

    int paths;
    int alpha[PATHS][9][256];
    bit u[PATHS][N];
    int metric[PATHS];
    scd_event events[$];

    function new();
      for (int i = 0; i < N; i++) begin
        frozen[i]  = 1'b1;
        info_of[i] = -1;
      end
      for (int k = 0; k < K; k++) begin
        frozen[INFO_SET[k]]  = 1'b0;
        info_of[INFO_SET[k]] = k;
      end
    endfunction

    static function int f_op(int a, int b);
      int m = (list_rule::magnitude(
          a
      ) < list_rule::magnitude(
          b
      )) ? list_rule::magnitude(
          a
      ) : list_rule::magnitude(
          b
      );
      return ((a < 0) != (b < 0)) ? -m : m;
    endfunction

    static function int g_op(int a, int b, bit beta);
      int s = beta ? b - a : b + a;
      if (s > LLR_MAX) s = LLR_MAX;
      if (s < -LLR_MAX) s = -LLR_MAX;
      return s;
    endfunction

    function int read_alpha(int p, int level, int i);
      return (level == 9) ? channel[i] : alpha[p][level][i];
    endfunction

    function bit all_frozen(int level, int node);
      for (int i = node << level; i < (node + 1) << level; i++) begin
        if (!frozen[i]) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Partial sums of a node: the polar transform of its decided bits
    function void encode(int p, int first, int size, output bit beta[256]);
      for (int i = 0; i < size; i++) beta[i] = u[p][first+i];
      for (int span = 1; span < size; span = span * 2) begin
        for (int start = 0; start < size; start += 2 * span) begin
          for (int i = start; i < start + span; i++) beta[i] ^= beta[i+span];
        end
      end
    endfunction

    function void run();
      paths = 1;
      events.delete();
      for (int p = 0; p < PATHS; p++) begin
        metric[p] = 0;
        for (int i = 0; i < N; i++) u[p][i] = 1'b0;
      end
      visit(9, 0);
    endfunction

    function void visit(int level, int node);
      int half_size;
      bit beta[256];
      if (level == 0) begin
        leaf(node);
        return;
      end
      if (all_frozen(level, node)) begin
        rate0(level, node);
        return;
      end
      half_size = 1 << (level - 1);
      for (int p = 0; p < paths; p++) begin
        for (int i = 0; i < half_size; i++) begin
          alpha[p][level-1][i] = f_op(read_alpha(p, level, i), read_alpha(p, level, i + half_size));
        end
      end
      visit(level - 1, 2 * node);
      for (int p = 0; p < paths; p++) begin
        encode(p, 2 * node * half_size, half_size, beta);
        for (int i = 0; i < half_size; i++) begin
          alpha[p][level-1][i] =
              g_op(read_alpha(p, level, i), read_alpha(p, level, i + half_size), beta[i]);
        end
      end
      visit(level - 1, 2 * node + 1);
    endfunction

    function void rate0(int level, int node);
      scd_event ev = new();
      ev.kind = EV_RATE0;
      ev.info_index = 0;
      ev.level = level;
      ev.node = node;
      ev.paths = paths;
      for (int p = 0; p < PATHS; p++) ev.value[p] = 0;
      for (int p = 0; p < paths; p++) begin
        int sum = 0;
        for (int i = 0; i < (1 << level); i++) begin
          if (alpha[p][level][i] < 0) sum -= alpha[p][level][i];
        end
        ev.value[p] = (sum > PM_MAX) ? PM_MAX : sum;
        metric[p]   = list_rule::add_metric(metric[p], ev.value[p]);
      end
      events.push_back(ev);
    endfunction

    function void leaf(int position);
      scd_event ev = new();
      int llr[PATHS];
      int parent[PATHS];
      bit bits[PATHS];
      int new_metric[PATHS];
      int survivors;
      int k = info_of[position];
      bit forced = frozen[position] || frz_known[k<0?0 : k];
      bit forced_value = frozen[position] ? 1'b0 : frz_value[k<0?0 : k];
      int old_alpha[PATHS][9][256];
      bit old_u[PATHS][N];

      ev.kind = frozen[position] ? EV_FROZEN : EV_INFO;
      ev.info_index = frozen[position] ? 0 : k;
      ev.level = 0;
      ev.node = position;
      ev.paths = paths;
      for (int p = 0; p < PATHS; p++) begin
        llr[p] = (p < paths) ? alpha[p][0][0] : 0;
        ev.value[p] = llr[p];
      end
      events.push_back(ev);

      list_rule::decide(paths, list_size, forced, forced_value, metric, llr, survivors, parent,
                        bits, new_metric);
      old_alpha = alpha;
      old_u = u;
      for (int r = 0; r < survivors; r++) begin
        alpha[r] = old_alpha[parent[r]];
        u[r] = old_u[parent[r]];
        u[r][position] = bits[r];
        metric[r] = new_metric[r];
      end
      paths = survivors;
    endfunction

  endclass

  localparam int W = `BPB_INT_W;
  localparam int PW = `BPB_PATH_W;
  localparam longint PASS_LIMIT = 4000;
  localparam longint WATCHDOG_CYCLES = 400000;
  localparam longint PERF_LIMIT = 1000;

  logic                                    clk;
  logic                                    rst_n = 1'b0;
  logic                                    cb_wr_en = 1'b0;
  logic                                    cb_wr_half = 1'b0;
  logic [                 `BPB_WORD_W-1:0] cb_wr_addr = '0;
  logic [`BPB_LLRS_PER_BEAT*`BPB_CH_W-1:0] cb_wr_data = '0;
  logic                                    pd_wr_en = 1'b0;
  logic                                    pd_wr_half = 1'b0;
  logic [                   `BPB_PD_W-1:0] pd_wr_data = '0;
  logic [                   `BPB_PD_W-1:0] pd_half0;
  logic [                   `BPB_PD_W-1:0] pd_half1;
  logic                                    dec_start = 1'b0;
  logic                                    dec_half = 1'b0;
  logic                                    dec_abort = 1'b0;
  logic                                    dec_busy;
  logic                                    pass_begin;
  logic                                    pass_begin_half;
  logic                                    leaf_valid;
  logic                                    leaf_info;
  logic [                    `BPB_K_W-1:0] leaf_info_idx;
  logic [                     PATHS*W-1:0] leaf_llr_flat;
  logic                                    leaf_done;
  logic [                       PATHS-1:0] dec_bits;
  logic [                    PATHS*PW-1:0] fork_parent_flat;
  logic [                       PATHS-1:0] path_active;
  logic                                    r0_valid;
  logic [             PATHS*`BPB_PM_W-1:0] r0_sum_flat;
  logic                                    pass_end;

  always begin
    clk = 1'b0;
    #5;
    clk = 1'b1;
    #5;
  end

  bpb_scd u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cb_wr_en        (cb_wr_en),
      .cb_wr_half      (cb_wr_half),
      .cb_wr_addr      (cb_wr_addr),
      .cb_wr_data      (cb_wr_data),
      .pd_wr_en        (pd_wr_en),
      .pd_wr_half      (pd_wr_half),
      .pd_wr_data      (pd_wr_data),
      .pd_half0        (pd_half0),
      .pd_half1        (pd_half1),
      .dec_start       (dec_start),
      .dec_half        (dec_half),
      .dec_abort       (dec_abort),
      .dec_busy        (dec_busy),
      .pass_begin      (pass_begin),
      .pass_begin_half (pass_begin_half),
      .leaf_valid      (leaf_valid),
      .leaf_info       (leaf_info),
      .leaf_info_idx   (leaf_info_idx),
      .leaf_llr_flat   (leaf_llr_flat),
      .leaf_done       (leaf_done),
      .dec_bits        (dec_bits),
      .fork_parent_flat(fork_parent_flat),
      .path_active     (path_active),
      .r0_valid        (r0_valid),
      .r0_sum_flat     (r0_sum_flat),
      .pass_end        (pass_end)
  );

  // Test data per half
  int channel[2][N];
  logic [`BPB_PD_W-1:0] descriptor[2];

  // Cycle count and watchdog
  longint cycle;

  always @(posedge clk) begin
    cycle <= rst_n ? cycle + 1 : 0;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // List emulation

  scd_reference expected;
  bit           emulating;
  bit           aborting;
  bit           pass_ended = 1'b0;
  bit           fixed_timing = 1'b0;
  int           emu_paths;
  int           emu_list_size;
  int           emu_metric            [PATHS];
  bit           emu_u                 [PATHS] [N];
  bit           emu_half;
  int           event_count;
  bit           answer_pending = 1'b0;
  int           answer_wait;
  int           answer_survivors;
  int           answer_parent         [PATHS];
  bit           answer_bits           [PATHS];
  int           answer_position;
  int           leaf_positions        [    $];
  longint       start_cycle;
  longint       end_cycle;

  function automatic int llr_of(int p);
    return int'($signed(leaf_llr_flat[p*W+:W]));
  endfunction

  function automatic int sum_of(int p);
    return int'(r0_sum_flat[p*`BPB_PM_W+:`BPB_PM_W]);
  endfunction

  task automatic fail(input string what);
    $display("FAIL: %s (cycle %0d, event %0d)", what, cycle, event_count);
    $fatal(1);
  endtask

  function automatic string event_name(scd_event ev);
    case (ev.kind)
      EV_FROZEN: return $sformatf("frozen leaf u%0d", ev.node);
      EV_INFO:   return $sformatf("info leaf u%0d (k %0d)", ev.node, ev.info_index);
      default:   return $sformatf("rate-0 level %0d node %0d", ev.level, ev.node);
    endcase
  endfunction

  task automatic emu_leaf();
    scd_event ev;
    int llr[PATHS];
    int new_metric[PATHS];
    bit forced;
    bit forced_value;
    logic [K-1:0] known;
    logic [K-1:0] known_value;
    if (!emulating || aborting) fail("leaf_valid outside a pass or after an abort");
    if (answer_pending) fail("leaf_valid while a leaf is unanswered");
    if (expected.events.size() == 0) fail("leaf_valid after the last expected event");
    ev = expected.events.pop_front();
    if (ev.kind == EV_RATE0) begin
      fail($sformatf("leaf_valid where %s was expected", event_name(ev)));
    end
    if (leaf_info !== (ev.kind == EV_INFO)) begin
      fail($sformatf("leaf_info %0b at %s", leaf_info, event_name(ev)));
    end
    if (ev.kind == EV_INFO && leaf_info_idx !== ev.info_index[`BPB_K_W-1:0]) begin
      fail($sformatf("leaf_info_idx %0d at %s", leaf_info_idx, event_name(ev)));
    end
    if (ev.paths != emu_paths)
      fail($sformatf("path count %0d, reference %0d", emu_paths, ev.paths));
    for (int p = 0; p < PATHS; p++) begin
      llr[p] = (p < emu_paths) ? llr_of(p) : 0;
      if (p < emu_paths && llr[p] != ev.value[p]) begin
        fail($sformatf(
             "%s path %0d: lambda %0d, reference %0d", event_name(ev), p, llr[p], ev.value[p]));
      end
    end
    known = descriptor[emu_half][`BPB_PD_FRZ_KNOWN];
    known_value = descriptor[emu_half][`BPB_PD_FRZ_VALUE];
    forced = (ev.kind == EV_FROZEN);
    forced_value = 1'b0;
    if (ev.kind == EV_INFO && known[ev.info_index]) begin
      forced = 1'b1;
      forced_value = known_value[ev.info_index];
    end
    list_rule::decide(emu_paths, emu_list_size, forced, forced_value, emu_metric, llr,
                      answer_survivors, answer_parent, answer_bits, new_metric);
    emu_metric = new_metric;
    answer_position = ev.node;
    answer_pending = 1'b1;
    if (fixed_timing) begin
      answer_wait = (ev.kind == EV_INFO) ? 4 : 1;
    end else begin
      answer_wait = $urandom_range(1, 6);
    end
    event_count++;
  endtask

  task automatic emu_rate0();
    scd_event ev;
    if (!emulating || aborting) fail("r0_valid outside a pass or after an abort");
    if (answer_pending) fail("r0_valid while a leaf is unanswered");
    if (expected.events.size() == 0) fail("r0_valid after the last expected event");
    ev = expected.events.pop_front();
    if (ev.kind != EV_RATE0) fail($sformatf("r0_valid where %s was expected", event_name(ev)));
    for (int p = 0; p < emu_paths; p++) begin
      if (sum_of(p) != ev.value[p]) begin
        fail($sformatf(
             "%s path %0d: sum %0d, reference %0d", event_name(ev), p, sum_of(p), ev.value[p]));
      end
      emu_metric[p] = list_rule::add_metric(emu_metric[p], sum_of(p));
    end
    event_count++;
  endtask

  // Answer with the new paths, which take their decided bits from the parents
  task automatic emu_answer();
    bit old_u[PATHS][N];
    logic [PATHS-1:0] bits_out;
    logic [PATHS*PW-1:0] parents_out;
    old_u = emu_u;
    for (int r = 0; r < PATHS; r++) begin
      if (r < answer_survivors) begin
        emu_u[r] = old_u[answer_parent[r]];
        emu_u[r][answer_position] = answer_bits[r];
        bits_out[r] = answer_bits[r];
        parents_out[r*PW+:PW] = answer_parent[r][PW-1:0];
      end else begin
        // Paths that stay inactive get arbitrary answers
        bits_out[r] = 1'($urandom_range(0, 1));
        parents_out[r*PW+:PW] = PW'($urandom_range(0, PATHS - 1));
      end
    end
    leaf_done <= 1'b1;
    dec_bits <= bits_out;
    fork_parent_flat <= parents_out;
    path_active <= PATHS'((1 << answer_survivors) - 1);
    emu_paths = answer_survivors;
    answer_pending = 1'b0;
  endtask

  task automatic emu_pass_end();
    if (!emulating || aborting) fail("pass_end outside a pass or after an abort");
    if (answer_pending) fail("pass_end while a leaf is unanswered");
    if (expected.events.size() != 0) begin
      fail($sformatf("pass_end with %0d events outstanding", expected.events.size()));
    end
    if (emu_paths != expected.paths) begin
      fail($sformatf("final path count %0d, reference %0d", emu_paths, expected.paths));
    end
    for (int p = 0; p < emu_paths; p++) begin
      if (emu_metric[p] != expected.metric[p]) begin
        fail($sformatf(
             "final metric of path %0d: %0d, reference %0d", p, emu_metric[p], expected.metric[p]));
      end
      for (int i = 0; i < N; i++) begin
        if (emu_u[p][i] != expected.u[p][i]) begin
          fail($sformatf(
               "final bit u%0d of path %0d: %0b, reference %0b", i, p, emu_u[p][i], expected.u[p][i]
               ));
        end
      end
    end
    end_cycle  = cycle;
    emulating  = 1'b0;
    pass_ended = 1'b1;
  endtask

  always @(posedge clk) begin
    if (!rst_n || leaf_done) begin
      leaf_done <= 1'b0;
      dec_bits <= PATHS'($urandom);
      fork_parent_flat <= (PATHS * PW)'({$urandom, $urandom});
      path_active <= PATHS'($urandom);
    end
    if (rst_n) begin
      if (pass_begin) begin
        if (emulating) fail("pass_begin inside a pass");
        if (pass_begin_half !== emu_half) fail("pass_begin_half differs from dec_half");
        emulating   = 1'b1;
        emu_paths   = 1;
        event_count = 0;
        for (int p = 0; p < PATHS; p++) begin
          emu_metric[p] = 0;
          for (int i = 0; i < N; i++) emu_u[p][i] = 1'b0;
        end
      end
      if (leaf_valid && r0_valid) fail("leaf_valid and r0_valid in one cycle");
      if (leaf_valid) emu_leaf();
      if (r0_valid) emu_rate0();
      if (pass_end) emu_pass_end();
      if (answer_pending) begin
        answer_wait--;
        if (answer_wait == 0) emu_answer();
      end
      // Events sampled at this edge still belong to the pass
      if (dec_abort && dec_busy) aborting = 1'b1;
    end
  end

  // Stimulus

  task automatic load_half(input bit half);
    for (int word = 0; word < `BPB_WORDS; word++) begin
      logic [`BPB_LLRS_PER_BEAT*`BPB_CH_W-1:0] data;
      for (int i = 0; i < `BPB_LLRS_PER_BEAT; i++) begin
        data[i*`BPB_CH_W+:`BPB_CH_W] = `BPB_CH_W'(channel[half][8*word+i]);
      end
      @(posedge clk);
      cb_wr_en   <= 1'b1;
      cb_wr_half <= half;
      cb_wr_addr <= `BPB_WORD_W'(word);
      cb_wr_data <= data;
    end
    @(posedge clk);
    cb_wr_en   <= 1'b0;
    cb_wr_data <= '0;
  endtask

  // Random descriptor with list size and known information bits
  task automatic write_descriptor(input bit half, input int list_size, input int known_in_8);
    logic [`BPB_PD_W-1:0] pd;
    logic [K-1:0] known;
    for (int i = 0; i < `BPB_PD_W; i += 32) pd[i+:32] = $urandom;
    pd[`BPB_PD_LSIZE] = `BPB_LSIZE_W'(list_size);
    for (int k = 0; k < K; k++) known[k] = $urandom_range(0, 7) < known_in_8;
    pd[`BPB_PD_FRZ_KNOWN] = known;
    descriptor[half] = pd;
    @(posedge clk);
    pd_wr_en   <= 1'b1;
    pd_wr_half <= half;
    pd_wr_data <= pd;
    @(posedge clk);
    pd_wr_en <= 1'b0;
    @(posedge clk);
    if ((half ? pd_half1 : pd_half0) !== pd) fail("descriptor read back differs");
  endtask

  function automatic int list_size_of(bit half);
    return int'(descriptor[half][`BPB_PD_LSIZE]);
  endfunction

  // Start a pass on a half and build its reference. A back-to-back start
  // raises dec_start in the first cycle dec_busy is low.
  task automatic start_pass(input bit half, input bit back_to_back = 1'b0);
    logic [K-1:0] known;
    logic [K-1:0] known_value;
    expected = new();
    expected.channel = channel[half];
    expected.list_size = list_size_of(half);
    known = descriptor[half][`BPB_PD_FRZ_KNOWN];
    known_value = descriptor[half][`BPB_PD_FRZ_VALUE];
    for (int k = 0; k < K; k++) begin
      expected.frz_known[k] = known[k];
      expected.frz_value[k] = known_value[k];
    end
    expected.run();
    emu_half = half;
    emu_list_size = list_size_of(half);
    aborting = 1'b0;
    pass_ended = 1'b0;
    if (back_to_back) begin
      while (dec_busy) @(negedge clk);
      dec_start = 1'b1;
      dec_half = half;
      start_cycle = cycle - 1;
      @(negedge clk);
      dec_start = 1'b0;
    end else begin
      while (dec_busy) @(posedge clk);
      @(posedge clk);
      dec_start <= 1'b1;
      dec_half  <= half;
      start_cycle = cycle;
      @(posedge clk);
      dec_start <= 1'b0;
    end
  endtask

  task automatic wait_pass_end(input string name);
    longint limit = cycle + PASS_LIMIT;
    while (!pass_ended) begin
      @(negedge clk);
      if (cycle > limit) fail($sformatf("%s: no pass_end within %0d cycles", name, PASS_LIMIT));
    end
    if (dec_busy) fail($sformatf("%s: dec_busy still high after pass_end", name));
    $display("%-28s L=%0d  %0d cycles, %0d events, final paths %0d", name, expected.list_size,
             end_cycle - start_cycle, event_count, expected.paths);
  endtask

  task automatic run_pass(input bit half, input string name);
    start_pass(half);
    wait_pass_end(name);
  endtask

  // Channel patterns
  function automatic void fill_random(bit half, int limit);
    for (int i = 0; i < N; i++) channel[half][i] = $urandom_range(0, 2 * limit) - limit;
  endfunction

  function automatic void fill_constant(bit half, int value);
    for (int i = 0; i < N; i++) channel[half][i] = value;
  endfunction

  function automatic void fill_full_scale(bit half);
    for (int i = 0; i < N; i++) channel[half][i] = ($urandom_range(0, 1) == 1) ? LLR_MAX : -LLR_MAX;
  endfunction

  // Channel that gives the node (level, node) the LLRs in target. A left
  // child passes through f with 127 beside it, a right child through g with
  // 0 beside it, which needs zero partial sums on the way.
  function automatic void fill_for_node(bit half, int level, int node, int target[]);
    int values[$];
    int parent[$];
    values = target;
    for (int d = level; d < 9; d++) begin
      bit right = ((node >> (d - level)) & 1) != 0;
      parent.delete();
      for (int i = 0; i < values.size(); i++) parent.push_back(right ? 0 : LLR_MAX);
      for (int i = 0; i < values.size(); i++) parent.push_back(values[i]);
      values = parent;
    end
    for (int i = 0; i < N; i++) channel[half][i] = values[i];
  endfunction

  function automatic int reference_sum(int level, int node);
    foreach (expected.events[e]) begin
      if (expected.events[e].kind == EV_RATE0 && expected.events[e].level == level &&
          expected.events[e].node == node) begin
        return expected.events[e].value[0];
      end
    end
    return -1;
  endfunction

  task automatic directed_pass(input bit half, input int list_size, input string name);
    load_half(half);
    write_descriptor(half, list_size, 1);
    run_pass(half, name);
  endtask

  // Abort a pass at a chosen point and check that the unit goes idle with no
  // further events. The point is a cycle count (ABORT_AT_CYCLE) or the cycle
  // of the n-th leaf_valid, the n-th leaf_done, or the cycle after it.
  typedef enum int {
    ABORT_AT_CYCLE,
    ABORT_AT_LEAF,
    ABORT_AT_ANSWER,
    ABORT_AFTER_ANSWER
  } abort_point_e;

  task automatic abort_pass(input bit half, input abort_point_e point, input int count);
    longint abort_cycle;
    longint limit;
    int seen = 0;
    start_pass(half);
    forever begin
      @(negedge clk);
      if (pass_ended) fail("pass ended before the abort");
      case (point)
        ABORT_AT_CYCLE: seen++;
        ABORT_AT_LEAF: seen += int'(leaf_valid);
        default: seen += int'(leaf_done);
      endcase
      if (seen == count) break;
    end
    if (point == ABORT_AFTER_ANSWER) @(negedge clk);
    dec_abort   = 1'b1;
    abort_cycle = cycle;
    @(negedge clk);
    dec_abort = 1'b0;
    limit = cycle + 20;
    while (dec_busy || answer_pending) begin
      @(negedge clk);
      if (cycle > limit) fail("dec_busy still high 20 cycles after the abort");
    end
    $display("%-28s L=%0d  idle %0d cycles after the abort", $sformatf("abort %s %0d",
                                                                       point.name(), count),
             expected.list_size, cycle - abort_cycle);
    repeat (20) @(posedge clk);
    emulating = 1'b0;
  endtask

  int seed;
  bit half;
  bit next;
  int list_size;
  int target[];
  int sum;

  initial begin
    // Without +seed the simulator's own seed applies
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
      $display("tb_scd seed %0d", seed);
    end else begin
      $display("tb_scd seed of the simulator");
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Directed channels
    fill_constant(0, 0);
    directed_pass(0, 8, "all zero");
    fill_constant(1, LLR_MAX);
    directed_pass(1, 8, "all +127");
    fill_constant(0, -LLR_MAX);
    directed_pass(0, 8, "all -127");
    fill_full_scale(1);
    directed_pass(1, 8, "full scale");

    // Size-2 rate-0 node at u244..u245 with inputs -100 and -90
    target = new[2];
    target[0] = -100;
    target[1] = -90;
    fill_for_node(0, 1, 122, target);
    load_half(0);
    write_descriptor(0, $urandom_range(1, 8), 0);
    start_pass(0);
    sum = reference_sum(1, 122);
    if (sum != 190) fail($sformatf("reference sum of the size-2 node is %0d, not 190", sum));
    wait_pass_end("rate-0 -100 -90");

    // Rate-0 node u0..u127 at -127, whose sum saturates
    target = new[128];
    foreach (target[i]) target[i] = -LLR_MAX;
    fill_for_node(1, 7, 0, target);
    load_half(1);
    write_descriptor(1, 8, 0);
    start_pass(1);
    sum = reference_sum(7, 0);
    if (sum != PM_MAX) fail($sformatf("reference sum of the 128-leaf node is %0d", sum));
    wait_pass_end("rate-0 saturated");

    // Random channels, every list size, with known bits
    for (list_size = 1; list_size <= PATHS; list_size++) begin
      half = list_size[0];
      fill_random(half, LLR_MAX);
      load_half(half);
      write_descriptor(half, list_size, 1);
      run_pass(half, $sformatf("random %0d", list_size));
    end

    // Small LLRs, where zero leaf LLRs and metric ties are common
    for (int n = 0; n < 4; n++) begin
      fill_random(0, 20);
      directed_pass(0, $urandom_range(1, 8), "random small");
    end

    // Ping-pong: load the other half while one decodes, start it at once
    fill_random(0, LLR_MAX);
    load_half(0);
    write_descriptor(0, 8, 0);
    for (int n = 0; n < 4; n++) begin
      half = n[0];
      next = !half;
      start_pass(half, n > 0);
      fill_random(next, (n == 2) ? 30 : LLR_MAX);
      fork
        begin
          load_half(next);
          write_descriptor(next, $urandom_range(1, 8), 0);
        end
      join
      if (!dec_busy) fail("ping-pong load did not overlap the decode");
      wait_pass_end($sformatf("ping-pong %0d", n));
    end

    // Aborts at chosen points, each followed by a full pass
    for (int n = 0; n < 8; n++) begin
      fill_random(1, LLR_MAX);
      load_half(1);
      write_descriptor(1, $urandom_range(1, 8), 1);
      case (n % 4)
        0: abort_pass(1, ABORT_AT_CYCLE, $urandom_range(1, 600));
        1: abort_pass(1, ABORT_AT_LEAF, $urandom_range(1, 70));
        2: abort_pass(1, ABORT_AT_ANSWER, $urandom_range(1, 70));
        default: abort_pass(1, ABORT_AFTER_ANSWER, $urandom_range(1, 70));
      endcase
      run_pass(1, "after abort");
    end

    // Cycle count with leaves answered in 4 cycles (information) and 1 (frozen)
    fixed_timing = 1'b1;
    for (int n = 0; n < 2; n++) begin
      list_size = (n == 0) ? 8 : 1;
      fill_random(0, LLR_MAX);
      load_half(0);
      write_descriptor(0, list_size, 0);
      run_pass(0, $sformatf("timing L=%0d", list_size));
      if (end_cycle - start_cycle > PERF_LIMIT) begin
        fail($sformatf("pass took %0d cycles, limit %0d", end_cycle - start_cycle, PERF_LIMIT));
      end
    end
    fixed_timing = 1'b0;

    repeat (10) @(posedge clk);
    $display("TEST PASSED");
    $finish;
  end

endmodule
