// Self-checking testbench of the path list

`include "bpb_defs.vh"

// The lint does not follow class members read through handles, and it
// counts the upper bits of int indices as unused, so those two lints are off
// for this file.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */

module tb_list;

  localparam int PATHS = `BPB_LIST_MAX;
  localparam int K = `BPB_K;
  localparam int PM_MAX = `BPB_PM_MAX;
  localparam int PM_W = `BPB_PM_W;
  localparam int INT_W = `BPB_INT_W;
  localparam int PATH_W = `BPB_PATH_W;
  localparam int PASSES = 150;
  localparam int CYCLE_LIMIT = 2_000_000;
  localparam int LEAF_TIMEOUT = 32;
  localparam int FORCED_LATENCY_MAX = 1;
  localparam int FORK_LATENCY_MAX = 4;

  typedef enum int {
    EV_FROZEN,
    EV_INFO,
    EV_RATE0
  } event_kind_e;

  // Latency classes
  typedef enum int {
    LAT_FROZEN,
    LAT_KNOWN,
    LAT_INFO
  } latency_class_e;

  typedef struct {
    event_kind_e kind;
    int          k;
    int          llr[PATHS];
    int          rate0_sum[PATHS];
  } tree_event_t;

  // Information positions of the code, I(0) to I(55)
  // verilog_format: off
  localparam int INFO_POSITIONS[K] = '{
      247, 253, 254, 255, 367, 375, 379, 381, 382, 383, 415, 431, 439, 441,
      443, 444, 445, 446, 447, 463, 469, 470, 471, 473, 474, 475, 476, 477,
      478, 479, 483, 485, 486, 487, 489, 490, 491, 492, 493, 494, 495, 497,
      498, 499, 500, 501, 502, 503, 504, 505, 506, 507, 508, 509, 510, 511
  };
  // verilog_format: on

  // Reference model of the list rules
  class list_model;
    int unsigned metric[PATHS];
    bit [K-1:0] bits[PATHS];
    int count;
    int list_size;

    static function int unsigned saturate(int unsigned value);
      return (value > PM_MAX) ? PM_MAX : value;
    endfunction

    function void begin_pass(int size);
      list_size = size;
      count = 1;
      foreach (metric[p]) begin
        metric[p] = 0;
        bits[p]   = '0;
      end
    endfunction

    // A frozen or known leaf: every path takes bit value.
    function void forced(bit info, int k, bit value, int llr[PATHS]);
      for (int p = 0; p < count; p++) begin
        bit hard = llr[p] < 0;
        if (value != hard) begin
          metric[p] = saturate(metric[p] + $unsigned(llr[p] < 0 ? -llr[p] : llr[p]));
        end
      end
      if (info) begin
        foreach (bits[p]) begin
          bits[p][k] = value;
        end
      end
    endfunction

    // Any other information leaf. Candidates are put in order by insertion.
    function void branch(int k, int llr[PATHS], output int parent[PATHS],
                         output bit bit_out[PATHS]);
      int unsigned cand_metric[$];
      int cand_index[$];
      int unsigned next_metric[PATHS];
      bit [K-1:0] next_bits[PATHS];
      int survivors;
      for (int c = 0; c < 2 * count; c++) begin
        int p = c / 2;
        int unsigned m = metric[p];
        int at;
        if (c % 2 == 1) begin
          m = saturate(m + $unsigned(llr[p] < 0 ? -llr[p] : llr[p]));
        end
        at = cand_metric.size();
        while (at > 0 && (cand_metric[at-1] > m ||
                          (cand_metric[at-1] == m && cand_index[at-1] > c))) begin
          at--;
        end
        cand_metric.insert(at, m);
        cand_index.insert(at, c);
      end
      survivors = (2 * count < list_size) ? 2 * count : list_size;
      // A slot past the last survivor keeps its own index as parent, which is
      // this design's choice for paths that are not active.
      for (int r = 0; r < PATHS; r++) begin
        parent[r] = r;
        bit_out[r] = 1'b0;
        next_metric[r] = 0;
        next_bits[r] = '0;
      end
      for (int r = 0; r < survivors; r++) begin
        int p = cand_index[r] / 2;
        bit hard = llr[p] < 0;
        parent[r] = p;
        bit_out[r] = hard ^ (cand_index[r] % 2 == 1);
        next_metric[r] = cand_metric[r];
        next_bits[r] = bits[p];
        next_bits[r][k] = bit_out[r];
      end
      metric = next_metric;
      bits   = next_bits;
      count  = survivors;
    endfunction

    function void rate0(int sum[PATHS]);
      for (int p = 0; p < count; p++) begin
        metric[p] = saturate(metric[p] + $unsigned(sum[p]));
      end
    endfunction

    // Final ranking by repeated selection of the smallest (metric, index).
    function void rank(output int order[PATHS]);
      bit taken[PATHS];
      foreach (taken[p]) begin
        taken[p] = 1'b0;
        order[p] = -1;
      end
      for (int r = 0; r < count; r++) begin
        int best = -1;
        for (int p = 0; p < count; p++) begin
          if (!taken[p] && (best < 0 || metric[p] < metric[best])) begin
            best = p;
          end
        end
        taken[best] = 1'b1;
        order[r] = best;
      end
    endfunction
  endclass

  // Ranked result expected from one pass
  class ranking;
    int pass_number;
    bit half;
    int count;
    int unsigned metric[PATHS];
    bit [K-1:0] bits[PATHS];
  endclass

  // Random stimulus of one pass
  class pass_plan;
    int list_size;
    bit half;
    bit [`BPB_PD_W-1:0] desc;
    bit [`BPB_PD_W-1:0] other_desc;
    bit [K-1:0] known;
    bit [K-1:0] value;
    int llr_style;
    int sum_style;
    bit code_order;
    bit abort;
    int abort_at;
    tree_event_t events[$];

    function int random_llr();
      int pick;
      case (llr_style)
        0: return int'($urandom_range(6)) - 3;
        1: return int'($urandom_range(254)) - 127;
        2: begin
          pick = $urandom_range(5);
          case (pick)
            0: return -127;
            1: return 127;
            2: return 0;
            3: return -1;
            4: return 1;
            default: return int'($urandom_range(254)) - 127;
          endcase
        end
        default: begin
          pick = $urandom_range(9);
          if (pick < 2) return 0;
          if (pick < 4) return ($urandom_range(1) != 0) ? 127 : -127;
          if (pick < 7) return int'($urandom_range(10)) - 5;
          return int'($urandom_range(254)) - 127;
        end
      endcase
    endfunction

    function int random_sum();
      case (sum_style)
        0: return $urandom_range(3);
        1: return $urandom_range(300);
        2: return ($urandom_range(3) == 0) ? PM_MAX : $urandom_range(PM_MAX);
        default: return ($urandom_range(1) != 0) ? $urandom_range(PM_MAX) : $urandom_range(20);
      endcase
    endfunction

    function tree_event_t make_event(event_kind_e kind, int k);
      tree_event_t ev;
      ev.kind = kind;
      ev.k = k;
      foreach (ev.llr[p]) begin
        ev.llr[p] = random_llr();
        ev.rate0_sum[p] = random_sum();
      end
      return ev;
    endfunction

    function bit all_frozen(int start, int size);
      foreach (INFO_POSITIONS[k]) begin
        if (INFO_POSITIONS[k] >= start && INFO_POSITIONS[k] < start + size) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    function int info_index(int position);
      foreach (INFO_POSITIONS[k]) begin
        if (INFO_POSITIONS[k] == position) begin
          return k;
        end
      end
      return -1;
    endfunction

    // Depth-first walk of the code tree, one event per rate-0 node or leaf
    function void walk(int start, int size);
      if (all_frozen(start, size)) begin
        events.push_back(make_event(size > 1 ? EV_RATE0 : EV_FROZEN, 0));
      end else if (size == 1) begin
        events.push_back(make_event(EV_INFO, info_index(start)));
      end else begin
        walk(start, size / 2);
        walk(start + size / 2, size / 2);
      end
    endfunction

    function void build(int pass_number);
      int density;
      int length;
      int pick;
      pick = $urandom_range(9);
      list_size = (pick < 3) ? PATHS : int'($urandom_range(PATHS - 1)) + 1;
      half = 1'($urandom_range(1));
      for (int w = 0; w < `BPB_PD_W; w += 32) begin
        desc[w+:32] = $urandom;
        other_desc[w+:32] = $urandom;
      end
      density = $urandom_range(9);
      for (int k = 0; k < K; k++) begin
        case (density)
          0, 1, 2: known[k] = 1'b0;
          3, 4, 5: known[k] = $urandom_range(9) == 0;
          6, 7: known[k] = 1'($urandom_range(1));
          8: known[k] = $urandom_range(9) != 0;
          default: known[k] = 1'b1;
        endcase
        value[k] = 1'($urandom_range(1));
      end
      desc[`BPB_PD_LSIZE] = `BPB_LSIZE_W'(list_size);
      desc[`BPB_PD_FRZ_KNOWN] = known;
      desc[`BPB_PD_FRZ_VALUE] = value;
      // The other half disagrees in every field the list reads.
      other_desc[`BPB_PD_LSIZE] = `BPB_LSIZE_W'((list_size % PATHS) + 1);
      other_desc[`BPB_PD_FRZ_KNOWN] = ~known;
      other_desc[`BPB_PD_FRZ_VALUE] = ~value;
      llr_style = $urandom_range(3);
      sum_style = $urandom_range(3);
      code_order = (pass_number % 4) != 3;
      events.delete();
      if (code_order) begin
        walk(0, `BPB_N);
      end else begin
        length = $urandom_range(1, 160);
        for (int e = 0; e < length; e++) begin
          pick = $urandom_range(9);
          if (pick < 2) begin
            events.push_back(make_event(EV_FROZEN, 0));
          end else if (pick < 3) begin
            events.push_back(make_event(EV_RATE0, 0));
          end else begin
            events.push_back(make_event(EV_INFO, $urandom_range(K - 1)));
          end
        end
      end
      // An abort is placed at an information leaf where one is left. The
      // last pass is never aborted, because no pass_begin would follow it.
      abort = pass_number < PASSES - 1 && $urandom_range(9) == 0;
      abort_at = $urandom_range(events.size() - 1);
      for (int e = abort_at; e < events.size(); e++) begin
        if (events[e].kind == EV_INFO) begin
          abort_at = e;
          break;
        end
      end
    endfunction
  endclass

  // DUT
  logic clk;
  logic rst_n = 1'b0;
  logic pass_begin = 1'b0;
  logic pass_begin_half = 1'b0;
  logic [`BPB_PD_W-1:0] pd_half0 = '0;
  logic [`BPB_PD_W-1:0] pd_half1 = '0;
  logic leaf_valid = 1'b0;
  logic leaf_info = 1'b0;
  logic [`BPB_K_W-1:0] leaf_info_idx = '0;
  logic [PATHS*INT_W-1:0] leaf_llr_flat = '0;
  logic r0_valid = 1'b0;
  logic [PATHS*PM_W-1:0] r0_sum_flat = '0;
  logic pass_end = 1'b0;
  logic leaf_done;
  logic [PATHS-1:0] dec_bits;
  logic [PATHS*PATH_W-1:0] fork_parent_flat;
  logic [PATHS-1:0] path_active;
  logic rank_valid;
  logic rank_half;
  logic [`BPB_LSIZE_W-1:0] rank_count;
  logic [PATHS*K-1:0] rank_bits_flat;
  logic [PATHS*PM_W-1:0] rank_metric_flat;
  logic rank_ack = 1'b0;

  bpb_list u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .pass_begin      (pass_begin),
      .pass_begin_half (pass_begin_half),
      .pd_half0        (pd_half0),
      .pd_half1        (pd_half1),
      .leaf_valid      (leaf_valid),
      .leaf_info       (leaf_info),
      .leaf_info_idx   (leaf_info_idx),
      .leaf_llr_flat   (leaf_llr_flat),
      .r0_valid        (r0_valid),
      .r0_sum_flat     (r0_sum_flat),
      .pass_end        (pass_end),
      .leaf_done       (leaf_done),
      .dec_bits        (dec_bits),
      .fork_parent_flat(fork_parent_flat),
      .path_active     (path_active),
      .rank_valid      (rank_valid),
      .rank_half       (rank_half),
      .rank_count      (rank_count),
      .rank_bits_flat  (rank_bits_flat),
      .rank_metric_flat(rank_metric_flat),
      .rank_ack        (rank_ack)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Run state
  list_model model;
  ranking expected_rankings[$];
  int cycle = 0;
  int pass_number = 0;
  int event_number = 0;
  bit leaf_waiting = 1'b0;
  int leaf_sent_cycle = 0;
  int leaf_latency = 0;
  int ack_delay = 0;
  bit ack_this_cycle = 1'b0;
  bit current_half = 1'b0;
  int leaf_count[3];
  int latency_min[3][PATHS+1];
  int latency_max[3][PATHS+1];
  int latency_total[3][PATHS+1];
  int latency_count[3][PATHS+1];
  int tie_forks = 0;
  int saturated_metrics = 0;
  int rankings_checked = 0;
  int held_rank_begins = 0;
  int ack_with_end = 0;
  int aborted_forks = 0;

  function automatic string path_list(int values[PATHS]);
    string text = "";
    foreach (values[p]) begin
      text = {text, $sformatf(" %0d", values[p])};
    end
    return text;
  endfunction

  function automatic bit thermometer_matches(logic [PATHS-1:0] active, int count);
    return active == PATHS'((1 << count) - 1);
  endfunction

  // Checks the held ranking against the oldest expected one and acknowledges it.
  task automatic take_ranking();
    ranking want;
    if (expected_rankings.size() == 0) begin
      $fatal(1, "cycle %0d: rank_valid with no pass ended", cycle);
    end
    want = expected_rankings.pop_front();
    if (rank_half !== want.half || rank_count !== `BPB_LSIZE_W'(want.count)) begin
      $fatal(1, "pass %0d ranking: half %0d count %0d, expected half %0d count %0d",
             want.pass_number, rank_half, rank_count, want.half, want.count);
    end
    for (int r = 0; r < want.count; r++) begin
      if (rank_metric_flat[r*PM_W+:PM_W] !== PM_W'(want.metric[r]) ||
          rank_bits_flat[r*K+:K] !== want.bits[r]) begin
        $fatal(1, "pass %0d rank %0d of %0d: metric %0d bits %h, expected metric %0d bits %h",
               want.pass_number, r, want.count, rank_metric_flat[r*PM_W+:PM_W],
               rank_bits_flat[r*K+:K], want.metric[r], want.bits[r]);
      end
    end
    rankings_checked++;
    rank_ack = 1'b1;
    ack_this_cycle = 1'b1;
    ack_delay = ($urandom_range(3) == 0) ? $urandom_range(400) : $urandom_range(6);
  endtask

  // Inputs that no pulse qualifies carry noise, and the descriptor of the
  // other half may be rewritten for the next pass at any time.
  task automatic scramble_idle_inputs();
    pass_begin_half = 1'($urandom_range(1));
    leaf_info = 1'($urandom_range(1));
    leaf_info_idx = `BPB_K_W'($urandom);
    leaf_llr_flat = {$urandom, $urandom};
    r0_sum_flat = {$urandom, $urandom, $urandom};
    if ($urandom_range(49) == 0) begin
      for (int w = 0; w < `BPB_PD_W; w += 32) begin
        if (current_half) begin
          pd_half0[w+:32] = $urandom;
        end else begin
          pd_half1[w+:32] = $urandom;
        end
      end
    end
  endtask

  // One clock cycle: pulses fall, outputs are sampled after the edge, and the
  // ranking may be acknowledged.
  task automatic next_cycle();
    @(negedge clk);
    cycle++;
    pass_begin = 1'b0;
    leaf_valid = 1'b0;
    r0_valid = 1'b0;
    pass_end = 1'b0;
    rank_ack = 1'b0;
    ack_this_cycle = 1'b0;
    scramble_idle_inputs();
    if (cycle > CYCLE_LIMIT) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
    if (leaf_done === 1'b1) begin
      if (!leaf_waiting) begin
        $fatal(1, "cycle %0d pass %0d: leaf_done with no leaf waiting", cycle, pass_number);
      end
      leaf_waiting = 1'b0;
      leaf_latency = cycle - leaf_sent_cycle;
    end else if (leaf_done !== 1'b0) begin
      $fatal(1, "cycle %0d: leaf_done unknown", cycle);
    end
    if (leaf_waiting && cycle - leaf_sent_cycle > LEAF_TIMEOUT) begin
      $fatal(1, "watchdog: pass %0d event %0d has no leaf_done after %0d cycles", pass_number,
             event_number, LEAF_TIMEOUT);
    end
    if (rank_valid === 1'b1) begin
      if (ack_delay == 0) begin
        take_ranking();
      end else begin
        ack_delay--;
      end
    end
  endtask

  task automatic wait_leaf_done();
    while (leaf_waiting) begin
      next_cycle();
    end
  endtask

  task automatic idle_gap();
    int gap = $urandom_range(3) == 0 ? $urandom_range(1, 3) : 0;
    repeat (gap) next_cycle();
  endtask

  task automatic record_latency(latency_class_e kind, int size);
    int limit = (kind == LAT_INFO) ? FORK_LATENCY_MAX : FORCED_LATENCY_MAX;
    if (leaf_latency > limit) begin
      $fatal(1, "pass %0d event %0d: leaf answered after %0d cycles, limit %0d", pass_number,
             event_number, leaf_latency, limit);
    end
    leaf_count[kind]++;
    latency_count[kind][size]++;
    latency_total[kind][size] += leaf_latency;
    if (latency_count[kind][size] == 1 || leaf_latency < latency_min[kind][size]) begin
      latency_min[kind][size] = leaf_latency;
    end
    if (leaf_latency > latency_max[kind][size]) begin
      latency_max[kind][size] = leaf_latency;
    end
  endtask

  task automatic drive_leaf(tree_event_t ev);
    leaf_valid = 1'b1;
    leaf_info = ev.kind == EV_INFO;
    leaf_info_idx = `BPB_K_W'(ev.kind == EV_INFO ? ev.k : $urandom_range(63));
    foreach (ev.llr[p]) begin
      leaf_llr_flat[p*INT_W+:INT_W] = INT_W'(ev.llr[p]);
    end
    leaf_waiting = 1'b1;
    leaf_sent_cycle = cycle;
  endtask

  // Frozen and known leaves
  task automatic run_forced(tree_event_t ev, bit known, bit value);
    int parent_seen[PATHS];
    bit identity;
    bit shape_ok;
    drive_leaf(ev);
    model.forced(ev.kind == EV_INFO, ev.k, value, ev.llr);
    next_cycle();
    wait_leaf_done();
    record_latency(known ? LAT_KNOWN : LAT_FROZEN, model.list_size);
    identity = 1'b1;
    foreach (parent_seen[p]) begin
      parent_seen[p] = int'(fork_parent_flat[p*PATH_W+:PATH_W]);
      identity &= parent_seen[p] == p;
    end
    shape_ok = thermometer_matches(path_active, model.count);
    if (dec_bits !== {PATHS{value}} || !shape_ok || !identity) begin
      $display("pass %0d event %0d: %s leaf k %0d, L %0d, P %0d, llr%s", pass_number, event_number,
               known ? "known" : "frozen", ev.k, model.list_size, model.count, path_list(ev.llr));
      $display("  seen dec_bits %b, parents%s, path_active %b", dec_bits, path_list(parent_seen),
               path_active);
      $fatal(1, "expected dec_bits %b, identity parents, %0d active paths", {PATHS{value}},
             model.count);
    end
  endtask

  // Information leaves that fork
  task automatic run_fork(tree_event_t ev);
    int parent_want[PATHS];
    bit bit_want[PATHS];
    int parent_seen[PATHS];
    int size = model.list_size;
    int parents_before = model.count;
    int before_metric[PATHS];
    bit shape_ok;
    foreach (before_metric[p]) begin
      before_metric[p] = int'(model.metric[p]);
    end
    drive_leaf(ev);
    model.branch(ev.k, ev.llr, parent_want, bit_want);
    for (int r = 1; r < model.count; r++) begin
      if (model.metric[r] == model.metric[r-1]) begin
        tie_forks++;
        break;
      end
    end
    next_cycle();
    wait_leaf_done();
    record_latency(LAT_INFO, size);
    foreach (parent_seen[p]) begin
      parent_seen[p] = int'(fork_parent_flat[p*PATH_W+:PATH_W]);
    end
    shape_ok = thermometer_matches(path_active, model.count);
    for (int r = 0; r < PATHS; r++) begin
      bit bit_ok = r >= model.count || dec_bits[r] === bit_want[r];
      if (!bit_ok || parent_seen[r] != parent_want[r] || !shape_ok) begin
        $display("pass %0d event %0d: fork at k %0d, L %0d, P %0d, metrics%s, llr%s", pass_number,
                 event_number, ev.k, size, parents_before, path_list(before_metric), path_list(
                 ev.llr));
        $display("  path %0d seen bit %b, parent %0d, path_active %b", r, dec_bits[r],
                 parent_seen[r], path_active);
        $fatal(1, "expected bit %b, parent %0d, %0d active paths", bit_want[r], parent_want[r],
               model.count);
      end
    end
  endtask

  task automatic run_rate0(tree_event_t ev);
    r0_valid = 1'b1;
    foreach (ev.rate0_sum[p]) begin
      r0_sum_flat[p*PM_W+:PM_W] = PM_W'(ev.rate0_sum[p]);
    end
    model.rate0(ev.rate0_sum);
    next_cycle();
  endtask

  task automatic begin_pass(pass_plan plan);
    pass_begin = 1'b1;
    pass_begin_half = plan.half;
    if (plan.half) begin
      pd_half1 = plan.desc;
      pd_half0 = plan.other_desc;
    end else begin
      pd_half0 = plan.desc;
      pd_half1 = plan.other_desc;
    end
    if (rank_valid === 1'b1 && !ack_this_cycle) begin
      held_rank_begins++;
    end
    current_half = plan.half;
    model.begin_pass(plan.list_size);
  endtask

  // Ends the pass. A held ranking is either acknowledged in this same cycle
  // or waited for.
  task automatic end_pass(pass_plan plan);
    ranking want = new();
    int order[PATHS];
    while (rank_valid === 1'b1 && !ack_this_cycle) begin
      if ($urandom_range(1) == 0) begin
        take_ranking();
        ack_with_end++;
      end else begin
        next_cycle();
      end
    end
    model.rank(order);
    want.pass_number = pass_number;
    want.half = plan.half;
    want.count = model.count;
    for (int r = 0; r < model.count; r++) begin
      want.metric[r] = model.metric[order[r]];
      want.bits[r]   = model.bits[order[r]];
      if (want.metric[r] == PM_MAX) begin
        saturated_metrics++;
      end
    end
    expected_rankings.push_back(want);
    pass_end = 1'b1;
  endtask

  task automatic run_pass(pass_plan plan);
    begin_pass(plan);
    next_cycle();
    idle_gap();
    for (event_number = 0; event_number < plan.events.size(); event_number++) begin
      tree_event_t ev = plan.events[event_number];
      if (plan.abort && event_number == plan.abort_at) begin
        // An aborted pass is followed by the next pass_begin at once. Where
        // that meets a fork in its stage, the fork must never be answered.
        if (ev.kind == EV_INFO && !plan.known[ev.k] && plan.list_size > 1) begin
          drive_leaf(ev);
          next_cycle();
          leaf_waiting = 1'b0;
          aborted_forks++;
        end
        return;
      end
      case (ev.kind)
        EV_FROZEN: run_forced(ev, 1'b0, 1'b0);
        EV_RATE0:  run_rate0(ev);
        default: begin
          if (plan.known[ev.k]) begin
            run_forced(ev, 1'b1, plan.value[ev.k]);
          end else begin
            run_fork(ev);
          end
        end
      endcase
      idle_gap();
    end
    end_pass(plan);
    if ($urandom_range(3) != 0) begin
      next_cycle();
    end
  endtask

  int seed;

  initial begin : main
    pass_plan plan;
    int rate0_count;
    int frozen_count;
    int info_count;
    string text;
    string seed_text;
    real mean;
    // Without +seed the simulator's own seed drives the stimulus.
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
      seed_text = $sformatf("seed %0d", seed);
    end else begin
      seed_text = "simulator seed";
    end
    model = new();
    plan  = new();
    foreach (latency_min[kind, size]) begin
      latency_min[kind][size]   = 0;
      latency_max[kind][size]   = 0;
      latency_total[kind][size] = 0;
      latency_count[kind][size] = 0;
    end
    foreach (leaf_count[kind]) begin
      leaf_count[kind] = 0;
    end

    // The walk must give the tree the specification describes.
    plan.walk(0, `BPB_N);
    rate0_count  = 0;
    frozen_count = 0;
    info_count   = 0;
    foreach (plan.events[e]) begin
      case (plan.events[e].kind)
        EV_RATE0:  rate0_count++;
        EV_FROZEN: frozen_count++;
        default:   info_count++;
      endcase
    end
    if (rate0_count != 29 || frozen_count != 18 || info_count != K) begin
      $fatal(1, "code tree walk gave %0d rate-0 nodes, %0d frozen and %0d information leaves",
             rate0_count, frozen_count, info_count);
    end

    // Reset
    repeat (4) @(negedge clk);
    if (rank_valid !== 1'b0 || leaf_done !== 1'b0) begin
      $fatal(1, "rank_valid or leaf_done not low in reset");
    end
    rst_n = 1'b1;
    next_cycle();

    for (pass_number = 0; pass_number < PASSES; pass_number++) begin
      plan.build(pass_number);
      run_pass(plan);
    end

    // Drain the last ranking
    while (expected_rankings.size() != 0) begin
      next_cycle();
    end
    repeat (4) next_cycle();
    if (leaf_waiting || rank_valid !== 1'b0) begin
      $fatal(1, "run ended with a leaf or a ranking outstanding");
    end

    $display("%s: %0d passes, %0d frozen, %0d known and %0d information leaves,", seed_text,
             PASSES, leaf_count[LAT_FROZEN], leaf_count[LAT_KNOWN], leaf_count[LAT_INFO]);
    $display("  %0d forks with tied survivors, %0d saturated ranked metrics, %0d rankings,",
             tie_forks, saturated_metrics, rankings_checked);
    $display("  %0d passes begun with a ranking held, %0d acks with pass_end, %0d dropped forks",
             held_rank_begins, ack_with_end, aborted_forks);
    $display("answer latency in cycles (min/max/mean) by list size:");
    for (int size = 1; size <= PATHS; size++) begin
      text = $sformatf("  L=%0d", size);
      foreach (leaf_count[kind]) begin
        if (latency_count[kind][size] == 0) begin
          text = {text, "     -/-/-   "};
        end else begin
          mean = real'(latency_total[kind][size]) / real'(latency_count[kind][size]);
          text = {
            text,
            $sformatf("  %0d/%0d/%0.2f", latency_min[kind][size], latency_max[kind][size], mean)
          };
        end
      end
      $display("%s   (frozen, known, information)", text);
    end
    if (rankings_checked < PASSES / 2 || tie_forks == 0 || leaf_count[LAT_INFO] < 1000) begin
      $fatal(1, "stimulus too weak: %0d rankings, %0d tied forks, %0d information leaves",
             rankings_checked, tie_forks, leaf_count[LAT_INFO]);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
