// Testbench of bpd_search against a reference of the candidate hashing and job rules

// Lint waivers: the monitor updates the reference state with blocking
// assignments on purpose, testbench variables start from their declaration
// values, the classes share this file, and Verilator does not see class
// members written through handles.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */

`timescale 1ns / 1ps

`include "bpd_defs.vh"

// Random numbers drawn alike in every simulator
class Prng;
  local longint unsigned state;

  function new(longint unsigned seed);
    longint unsigned z;
    z = seed ^ 64'h5851_f42d_4c95_7f2d;
    z = (z ^ (z >> 33)) * 64'hff51_afd7_ed55_8ccd;
    z = (z ^ (z >> 33)) * 64'hc4ce_b9fe_1a85_ec53;
    state = z ^ (z >> 33);
  endfunction

  function int unsigned word();
    longint unsigned z;
    state = state + 64'h9e37_79b9_7f4a_7c15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    z = z ^ (z >> 31);
    return z[31:0];
  endfunction

  function int range(int low, int high);
    return low + int'(word() % unsigned'(high - low + 1));
  endfunction

  function bit chance(int percent);
    return range(0, 99) < percent;
  endfunction
endclass

// Configuration snapshot of one occasion
class OccCfg;
  int ctx;
  int gen;
  int tag;
  int slotnum;
  int nid;
  int ue_rnti;
  int ncce;
  int coreset;
  int lsize;
  int sizes[4];
  int rntis[4];
  int rnti_en;
  bit set_en[2];
  bit set_ue[2];
  bit set_scramble[2];
  int set_size_mask[2];
  int set_rnti_mask[2];
  int ml[2][5];

  function logic [`BPD_OS_W-1:0] pack();
    logic [`BPD_OS_W-1:0] os;
    logic [`BPD_SET_W-1:0] set;
    logic [4*`BPD_A_W-1:0] size_word;
    logic [4*`BPD_RNTI_W-1:0] rnti_word;
    os = '0;
    os[`BPD_OS_CTX] = `BPD_CTX_W'(ctx);
    os[`BPD_OS_GEN] = `BPD_GEN_W'(gen);
    os[`BPD_OS_TAG] = `BPD_TAG_W'(tag);
    os[`BPD_OS_SLOTNUM] = `BPD_SLOTNUM_W'(slotnum);
    os[`BPD_OS_NID] = 16'(nid);
    os[`BPD_OS_UE_RNTI] = 16'(ue_rnti);
    os[`BPD_OS_NCCE] = `BPD_NCCE_W'(ncce);
    os[`BPD_OS_CORESET] = `BPD_CORESET_W'(coreset);
    os[`BPD_OS_LSIZE] = `BPD_LSIZE_W'(lsize);
    os[`BPD_OS_RNTI_EN] = 4'(rnti_en);
    for (int i = 0; i < 4; i++) begin
      size_word[8*i+:8]   = 8'(sizes[i]);
      rnti_word[16*i+:16] = 16'(rntis[i]);
    end
    os[`BPD_OS_SIZES] = size_word;
    os[`BPD_OS_RNTIS] = rnti_word;
    for (int s = 0; s < 2; s++) begin
      set = '0;
      set[`BPD_SET_ENABLE] = set_en[s];
      set[`BPD_SET_UE] = set_ue[s];
      set[`BPD_SET_SCRAMBLE] = set_scramble[s];
      set[`BPD_SET_SIZE_MASK] = 4'(set_size_mask[s]);
      set[`BPD_SET_RNTI_MASK] = 4'(set_rnti_mask[s]);
      for (int a = 0; a < 5; a++) set[`BPD_SET_M_LSB+4*a+:4] = 4'(ml[s][a]);
      os[`BPD_OS_SETS_LSB+`BPD_SET_W*s+:`BPD_SET_W] = set;
    end
    return os;
  endfunction
endclass

// One job of the reference
class RefJob;
  int cce;
  int al;
  int set;
  int m;
  int size;
  int a;
  longint cinit;
  int mask;
endclass

// Reference expansion of one occasion
class Expansion;
  OccCfg cfg;
  RefJob jobs[$];
  int skipped;
  int merged;
  int pairs;
  int cross_set_merges;
  int y;
endclass

module tb_bpd_search;

  localparam int OS_W = `BPD_OS_W;
  localparam int JD_W = `BPD_JD_W;
  localparam int OCCS = `BPD_NUM_OCC;
  localparam int BUFS = `BPD_NUM_CCE_BUFS;
  localparam int PAIR_W = `BPD_PAIR_CNT_W;
  localparam int TIMEOUT_CYCLES = 400_000;
  localparam int DONE_WAIT = 2000;
  localparam int SINGLE_OCCASIONS = 400;
  localparam int QUEUED_OCCASIONS = 60;
  localparam int CANCEL_ROUNDS = 60;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = ~clk;

  // DUT ports
  logic                      occ_start = 1'b0;
  logic [    `BPD_OCC_W-1:0] occ_start_slot = '0;
  logic                      occ_start_buf = 1'b0;
  logic [     OCCS*OS_W-1:0] os_flat = '0;
  logic                      exp_done;
  logic                      exp_done_buf;
  logic [`BPD_JOB_CNT_W-1:0] exp_jobs;
  logic [        PAIR_W-1:0] exp_skipped;
  logic [        PAIR_W-1:0] exp_merged;
  logic [   BUFS*PAIR_W-1:0] live_skipped_flat;
  logic [   BUFS*PAIR_W-1:0] live_merged_flat;
  logic [          BUFS-1:0] exp_cancel = '0;
  logic                      job_rd_buf = 1'b0;
  logic [    `BPD_JOB_W-1:0] job_rd_idx = '0;
  logic [          JD_W-1:0] job_rd_jd;

  bpd_search u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .occ_start        (occ_start),
      .occ_start_slot   (occ_start_slot),
      .occ_start_buf    (occ_start_buf),
      .os_flat          (os_flat),
      .exp_done         (exp_done),
      .exp_done_buf     (exp_done_buf),
      .exp_jobs         (exp_jobs),
      .exp_skipped      (exp_skipped),
      .exp_merged       (exp_merged),
      .live_skipped_flat(live_skipped_flat),
      .live_merged_flat (live_merged_flat),
      .exp_cancel       (exp_cancel),
      .job_rd_buf       (job_rd_buf),
      .job_rd_idx       (job_rd_idx),
      .job_rd_jd        (job_rd_jd)
  );

  Prng prng;
  int  seed;

  function automatic void fail(string message);
    $display("tb_bpd_search: cycle %0d: %s", cycle, message);
    $display("TEST FAILED");
    $fatal(1, "tb_bpd_search: FAIL");
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > TIMEOUT_CYCLES) fail($sformatf("time-out after %0d cycles", TIMEOUT_CYCLES));
  end

  // Reference, from the hashing of TS 38.213 section 10.1 and the job rules
  function automatic int hash_y(OccCfg cfg);
    longint y;
    longint a;
    a = cfg.coreset == 0 ? 39827 : cfg.coreset == 1 ? 39829 : 39839;
    y = longint'(cfg.ue_rnti);
    for (int n = 0; n <= cfg.slotnum; n++) y = (a * y) % 65537;
    return int'(y);
  endfunction

  function automatic Expansion expand(OccCfg cfg);
    Expansion exp;
    RefJob job;
    int level;
    int ml;
    int y;
    int cce;
    int k;
    int e;
    longint cinit;
    int mask;
    bit merged;
    exp = new();
    exp.cfg = cfg;
    exp.y = hash_y(cfg);
    for (int al = 4; al >= 0; al--) begin
      level = 1 << al;
      for (int s = 0; s < 2; s++) begin
        ml = cfg.ml[s][al];
        if (!cfg.set_en[s] || ml == 0) continue;
        y = cfg.set_ue[s] ? exp.y : 0;
        for (int m = 0; m < ml; m++) begin
          cce = level * ((y + (m * cfg.ncce) / (level * ml)) % (cfg.ncce / level));
          for (int i = 0; i < 4; i++) begin
            if (!cfg.set_size_mask[s][i] || cfg.sizes[i] == 0) continue;
            exp.pairs++;
            k = cfg.sizes[i] + 24;
            e = 108 * level;
            if (k > e) begin
              exp.skipped++;
              continue;
            end
            cinit = (((cfg.set_scramble[s] ? longint'(cfg.ue_rnti) : longint'(0)) << 16) + longint'(cfg.nid)) %
                (longint'(1) << 31);
            mask = cfg.set_rnti_mask[s] & cfg.rnti_en;
            merged = 1'b0;
            foreach (exp.jobs[j]) begin
              if (!merged && exp.jobs[j].cce == cce && exp.jobs[j].al == al &&
                  exp.jobs[j].cinit == cinit && exp.jobs[j].a == cfg.sizes[i]) begin
                exp.jobs[j].mask |= mask;
                if (exp.jobs[j].set != s) exp.cross_set_merges++;
                merged = 1'b1;
              end
            end
            if (merged) begin
              exp.merged++;
              continue;
            end
            job = new();
            job.cce = cce;
            job.al = al;
            job.set = s;
            job.m = m;
            job.size = i;
            job.a = cfg.sizes[i];
            job.cinit = cinit;
            job.mask = mask;
            exp.jobs.push_back(job);
          end
        end
      end
    end
    return exp;
  endfunction

  function automatic logic [JD_W-1:0] expected_jd(Expansion exp, int idx, int slot, int buffer);
    logic [JD_W-1:0] jd;
    RefJob job;
    int level;
    int k;
    int e;
    int n;
    int mode;
    job = exp.jobs[idx];
    level = 1 << job.al;
    k = job.a + 24;
    e = 108 * level;
    n = level == 1 ? 128 : level == 2 ? 256 : 512;
    if (e >= n) mode = 0;
    else if (16 * k <= 7 * e) mode = 1;
    else mode = 2;
    jd = '0;
    jd[`BPD_JD_OCC] = `BPD_OCC_W'(slot);
    jd[`BPD_JD_JOB] = `BPD_JOB_W'(idx);
    jd[`BPD_JD_BUF] = 1'(buffer);
    jd[`BPD_JD_CCE] = 8'(job.cce);
    jd[`BPD_JD_AL] = 3'(job.al);
    jd[`BPD_JD_SET] = 1'(job.set);
    jd[`BPD_JD_M] = 3'(job.m);
    jd[`BPD_JD_SIZE_IDX] = 2'(job.size);
    jd[`BPD_JD_A] = 8'(job.a);
    jd[`BPD_JD_K] = 8'(k);
    jd[`BPD_JD_E] = 11'(e);
    jd[`BPD_JD_NCODE] = level == 1 ? `BPD_NCODE_128 : level == 2 ? `BPD_NCODE_256 : `BPD_NCODE_512;
    jd[`BPD_JD_MODE] = mode == 0 ? `BPD_MODE_REPEAT : mode == 1 ? `BPD_MODE_PUNCTURE :
        `BPD_MODE_SHORTEN;
    jd[`BPD_JD_CINIT] = 31'(job.cinit);
    jd[`BPD_JD_RNTI_MASK] = 4'(job.mask);
    jd[`BPD_JD_LSIZE] = 4'(exp.cfg.lsize);
    for (int i = 0; i < 4; i++) jd[`BPD_JD_RNTIS_LSB+16*i+:16] = 16'(exp.cfg.rntis[i]);
    jd[`BPD_JD_CTX]  = 3'(exp.cfg.ctx);
    jd[`BPD_JD_LAST] = idx == exp.jobs.size() - 1;
    return jd;
  endfunction

  // Configurations that pass the commit check
  function automatic int unskipped(OccCfg cfg);
    int count;
    count = 0;
    for (int s = 0; s < 2; s++) begin
      if (!cfg.set_en[s]) continue;
      for (int al = 0; al < 5; al++) begin
        for (int i = 0; i < 4; i++) begin
          if (cfg.set_size_mask[s][i] && cfg.sizes[i] != 0 && cfg.sizes[i] + 24 <= 108 << al) begin
            count += cfg.ml[s][al];
          end
        end
      end
    end
    return count;
  endfunction

  function automatic int random_size();
    return prng.chance(30) ? prng.range(85, 140) : prng.range(12, 140);
  endfunction

  // Kinds: 0 random, 1 overlapping sets, 2 N_CCE of 1 with M_1 = 8, 3 the
  // largest occasion, 4 UE RNTI whose c_init equals the unscrambled one
  function automatic OccCfg make_cfg(int kind);
    OccCfg cfg;
    int pick;
    int s;
    int al;
    cfg = new();
    cfg.ctx = prng.range(0, 7);
    cfg.gen = prng.range(0, 15);
    cfg.tag = prng.range(0, 15);
    pick = prng.range(0, 9);
    cfg.slotnum = pick == 0 ? 0 : pick == 1 ? 159 : prng.range(0, 159);
    cfg.nid = prng.range(0, 65535);
    cfg.ue_rnti = prng.range(1, 65535);
    pick = prng.range(0, 7);
    cfg.ncce = pick == 0 ? 1 : pick == 1 ? 16 : pick == 2 ? 135 : prng.range(1, 135);
    cfg.coreset = prng.range(0, 2);
    cfg.lsize = prng.range(1, 8);
    for (int i = 0; i < 4; i++) begin
      cfg.sizes[i] = prng.chance(20) ? 0 : random_size();
      cfg.rntis[i] = prng.range(0, 65535);
    end
    if (prng.chance(30)) cfg.sizes[prng.range(0, 3)] = cfg.sizes[prng.range(0, 3)];
    cfg.rnti_en = prng.range(1, 15);
    for (s = 0; s < 2; s++) begin
      cfg.set_en[s] = prng.chance(75);
      cfg.set_ue[s] = prng.chance(50);
      cfg.set_scramble[s] = prng.chance(50);
      cfg.set_size_mask[s] = prng.range(0, 15);
      cfg.set_rnti_mask[s] = prng.range(1, 15);
      if ((cfg.set_rnti_mask[s] & cfg.rnti_en) == 0) cfg.set_rnti_mask[s] |= cfg.rnti_en;
      for (al = 0; al < 5; al++) begin
        if (!cfg.set_en[s]) cfg.ml[s][al] = prng.range(0, 15);
        else if ((1 << al) > cfg.ncce || prng.chance(40)) cfg.ml[s][al] = 0;
        else cfg.ml[s][al] = prng.range(1, 8);
      end
    end

    case (kind)
      1: begin
        cfg.set_en[0] = 1'b1;
        cfg.set_en[1] = 1'b1;
        cfg.set_ue[1] = prng.chance(70) ? cfg.set_ue[0] : !cfg.set_ue[0];
        cfg.set_scramble[1] = prng.chance(70) ? cfg.set_scramble[0] : !cfg.set_scramble[0];
        cfg.set_size_mask[1] = prng.chance(50) ? cfg.set_size_mask[0] : prng.range(0, 15);
        for (al = 0; al < 5; al++) begin
          if ((1 << al) > cfg.ncce) cfg.ml[0][al] = 0;
          else if (cfg.ml[0][al] > 8) cfg.ml[0][al] = prng.range(0, 8);
          cfg.ml[1][al] = prng.chance(70) ?
              cfg.ml[0][al] : ((1 << al) > cfg.ncce ? 0 : prng.range(0, 8));
        end
      end
      2: begin
        cfg.ncce = 1;
        s = prng.range(0, 1);
        cfg.set_en[s] = 1'b1;
        for (int t = 0; t < 2; t++) begin
          for (al = 0; al < 5; al++) if (cfg.set_en[t]) cfg.ml[t][al] = 0;
        end
        cfg.ml[s][0] = 8;
        if (cfg.set_en[1-s]) cfg.ml[1-s][0] = prng.range(0, 8);
        cfg.sizes[prng.range(0, 3)] = prng.range(12, 84);
        cfg.set_size_mask[s] = 15;
      end
      3: begin
        cfg.ncce = 135;
        cfg.slotnum = 159;
        for (int i = 0; i < 4; i++) cfg.sizes[i] = prng.range(85, 140);
        for (s = 0; s < 2; s++) begin
          cfg.set_en[s] = 1'b1;
          cfg.set_ue[s] = 1'b1;
          cfg.set_size_mask[s] = 15;
          for (al = 0; al < 5; al++) cfg.ml[s][al] = al <= 1 ? 8 : 0;
        end
      end
      4: begin
        cfg.ue_rnti = 32'h8000;
        cfg.set_en[0] = 1'b1;
        cfg.set_en[1] = 1'b1;
        cfg.set_scramble[0] = 1'b1;
        cfg.set_scramble[1] = 1'b0;
        cfg.set_ue[1] = cfg.set_ue[0];
        cfg.set_size_mask[1] = cfg.set_size_mask[0];
        for (al = 0; al < 5; al++) begin
          if ((1 << al) > cfg.ncce) cfg.ml[0][al] = 0;
          else if (cfg.ml[0][al] > 8) cfg.ml[0][al] = 8;
          cfg.ml[1][al] = cfg.ml[0][al];
        end
      end
      default: ;
    endcase

    for (s = 0; s < 2; s++) begin
      if (cfg.set_en[s] && (cfg.set_rnti_mask[s] & cfg.rnti_en) == 0) begin
        cfg.set_rnti_mask[s] |= cfg.rnti_en;
      end
    end
    while (unskipped(
        cfg
    ) > `BPD_JOBS_MAX) begin
      s  = prng.range(0, 1);
      al = prng.range(0, 4);
      if (cfg.set_en[s] && cfg.ml[s][al] > 0) cfg.ml[s][al]--;
    end
    return cfg;
  endfunction

  // Stimulus and monitor state
  Expansion pending                [BUFS];
  int       pending_slot           [BUFS];
  bit       pending_live           [BUFS];
  int       start_cycle            [BUFS];
  int       done_cycle             [BUFS];
  int       done_count             [BUFS];
  int       last_live_skipped      [BUFS];
  int       last_live_merged       [BUFS];
  bit       slot_used              [OCCS];
  int       largest_cycles = 0;
  int       largest_pairs = 0;

  // Coverage of the corner cases
  int       count_jobs = 0;
  int       count_skipped = 0;
  int       count_merged = 0;
  int       count_cross_merges = 0;
  int       count_empty = 0;
  int       count_full = 0;
  int       count_cancels = 0;
  int       count_late_cancels = 0;
  int       count_restarts = 0;
  int       count_queued = 0;
  int       count_coreset          [   3];
  int       count_slot_edges = 0;
  int       count_modes            [   3];

  always @(posedge clk) begin
    int skipped;
    int merged;
    if (rst_n) begin
      for (int b = 0; b < BUFS; b++) begin
        skipped = int'(live_skipped_flat[PAIR_W*b+:PAIR_W]);
        merged  = int'(live_merged_flat[PAIR_W*b+:PAIR_W]);
        if (pending_live[b]) begin
          if (skipped < last_live_skipped[b] || merged < last_live_merged[b] ||
              skipped > pending[b].skipped || merged > pending[b].merged) begin
            fail($sformatf(
                 "buffer %0d live counts %0d/%0d, expected up to %0d/%0d",
                 b,
                 skipped,
                 merged,
                 pending[b].skipped,
                 pending[b].merged
                 ));
          end
        end
        last_live_skipped[b] = skipped;
        last_live_merged[b]  = merged;
      end
      if (exp_done) begin
        int b;
        b = int'(exp_done_buf);
        if (!pending_live[b]) fail($sformatf("exp_done for buffer %0d with none expected", b));
        if (int'(exp_jobs) != pending[b].jobs.size() || int'(exp_skipped) != pending[b].skipped ||
            int'(exp_merged) != pending[b].merged) begin
          fail($sformatf(
               "buffer %0d: %0d jobs, %0d skipped, %0d merged, expected %0d %0d %0d",
               b,
               exp_jobs,
               exp_skipped,
               exp_merged,
               pending[b].jobs.size(),
               pending[b].skipped,
               pending[b].merged
               ));
        end
        if (int'(live_skipped_flat[PAIR_W*b+:PAIR_W]) != pending[b].skipped ||
            int'(live_merged_flat[PAIR_W*b+:PAIR_W]) != pending[b].merged) begin
          fail($sformatf("buffer %0d live counts differ from exp_done", b));
        end
        pending_live[b] = 1'b0;
        done_cycle[b]   = cycle;
        done_count[b]++;
      end
    end
  end

  // Starts an expansion from the current negedge. The slot copies its
  // snapshot at the occ_start edge, so the cycle of occ_start shows junk.
  task automatic start(int buffer, Expansion exp);
    int slot;
    do slot = prng.range(0, OCCS - 1); while (slot_used[slot]);
    slot_used[slot] = 1'b1;
    pending[buffer] = exp;
    pending_slot[buffer] = slot;
    occ_start = 1'b1;
    occ_start_buf = 1'(buffer);
    occ_start_slot = `BPD_OCC_W'(slot);
    os_flat[OS_W*slot+:OS_W] = OS_W'({
      prng.word(),
      prng.word(),
      prng.word(),
      prng.word(),
      prng.word(),
      prng.word(),
      prng.word(),
      prng.word()
    });
    @(negedge clk);
    pending_live[buffer] = 1'b1;
    last_live_skipped[buffer] = 0;
    last_live_merged[buffer] = 0;
    start_cycle[buffer] = cycle;
    occ_start = 1'b0;
    os_flat[OS_W*slot+:OS_W] = exp.cfg.pack();
    count_coreset[exp.cfg.coreset]++;
    if (exp.cfg.slotnum == 0 || exp.cfg.slotnum == 159) count_slot_edges++;
  endtask

  task automatic wait_done(int buffer, int count_before);
    int waited;
    waited = 0;
    while (done_count[buffer] == count_before) begin
      @(negedge clk);
      waited++;
      if (waited > DONE_WAIT) fail($sformatf("no exp_done for buffer %0d", buffer));
    end
  endtask

  // Reads every descriptor of a finished buffer, one a cycle
  task automatic read_jobs(int buffer);
    Expansion exp;
    logic [JD_W-1:0] want;
    exp = pending[buffer];
    foreach (exp.jobs[j]) begin
      job_rd_buf = 1'(buffer);
      job_rd_idx = `BPD_JOB_W'(j);
      #1;
      want = expected_jd(exp, j, pending_slot[buffer], buffer);
      if (job_rd_jd !== want) begin
        fail($sformatf(
             "buffer %0d job %0d: descriptor\n  %h, expected\n  %h (diff %h)",
             buffer,
             j,
             job_rd_jd,
             want,
             job_rd_jd ^ want
             ));
      end
      count_modes[int'(want[`BPD_JD_MODE])]++;
      @(negedge clk);
    end
    job_rd_idx = `BPD_JOB_W'(prng.word());
    count_jobs += exp.jobs.size();
    count_skipped += exp.skipped;
    count_merged += exp.merged;
    count_cross_merges += exp.cross_set_merges;
    if (exp.jobs.size() == 0) count_empty++;
    if (exp.skipped + exp.merged + exp.jobs.size() != exp.pairs) fail("reference lost a pair");
    slot_used[pending_slot[buffer]] = 1'b0;
  endtask

  function automatic Expansion random_expansion();
    int pick;
    pick = prng.range(0, 19);
    return expand(make_cfg(pick < 12 ? 0 : pick < 15 ? 1 : pick < 17 ? 2 : pick < 18 ? 3 : 4));
  endfunction

  // Expansions one after the other
  task automatic run_single(Expansion exp, int buffer);
    int done_before;
    int cycles;
    done_before = done_count[buffer];
    start(buffer, exp);
    wait_done(buffer, done_before);
    cycles = done_cycle[buffer] - start_cycle[buffer] + 1;
    if (exp.pairs > largest_pairs || (exp.pairs == largest_pairs && cycles > largest_cycles)) begin
      largest_pairs  = exp.pairs;
      largest_cycles = cycles;
    end
    if (exp.jobs.size() == `BPD_JOBS_MAX) count_full++;
    repeat (prng.range(0, 3)) @(negedge clk);
    read_jobs(buffer);
  endtask

  // A second start while the first expands, read back while the other runs
  task automatic run_queued();
    Expansion first;
    Expansion second;
    int done_before0;
    int done_before1;
    int buffer;
    buffer = prng.range(0, 1);
    first = random_expansion();
    second = random_expansion();
    done_before0 = done_count[buffer];
    done_before1 = done_count[1-buffer];
    start(buffer, first);
    repeat (prng.range(0, 200)) @(negedge clk);
    if (pending_live[buffer]) count_queued++;
    start(1 - buffer, second);
    wait_done(buffer, done_before0);
    read_jobs(buffer);
    wait_done(1 - buffer, done_before1);
    if (done_cycle[1-buffer] <= done_cycle[buffer]) fail("queued expansion ended first");
    read_jobs(1 - buffer);
  endtask

  // Cancels of a running or a waiting expansion
  task automatic run_cancel();
    Expansion first;
    Expansion second;
    int buffer;
    int victim;
    int done_before;
    int settle;
    buffer = prng.range(0, 1);
    first = random_expansion();
    second = random_expansion();
    done_before = done_count[1-buffer];
    start(buffer, first);
    repeat (prng.range(0, 150)) @(negedge clk);
    if (prng.chance(50)) begin
      start(1 - buffer, second);
      repeat (prng.range(0, 200)) @(negedge clk);
    end
    victim = prng.chance(70) ? buffer : 1 - buffer;
    if (!pending_live[victim]) return_after_drain(buffer);
    else begin
      exp_cancel[victim]   = 1'b1;
      pending_live[victim] = 1'b0;
      @(negedge clk);
      exp_cancel = '0;
      count_cancels++;
      slot_used[pending_slot[victim]] = 1'b0;
      if (pending_live[1-victim]) begin
        wait_done(1 - victim, done_count[1-victim]);
        read_jobs(1 - victim);
      end
      settle = 700;
      done_before = done_count[victim];
      repeat (settle) @(negedge clk);
      if (done_count[victim] != done_before) fail("exp_done after a cancel");
      for (int b = 0; b < BUFS; b++) if (pending_live[b]) fail("expansion left open");
    end
  endtask

  // A running buffer cancelled and restarted in one cycle while the other
  // waits. The largest occasion keeps the first one running long enough.
  task automatic run_restart();
    int buffer;
    int done_before;
    buffer = prng.range(0, 1);
    start(buffer, expand(make_cfg(3)));
    start(1 - buffer, random_expansion());
    repeat (prng.range(1, 100)) @(negedge clk);
    exp_cancel[buffer] = 1'b1;
    pending_live[buffer] = 1'b0;
    slot_used[pending_slot[buffer]] = 1'b0;
    done_before = done_count[buffer];
    start(buffer, random_expansion());
    exp_cancel = '0;
    count_cancels++;
    count_restarts++;
    wait_done(1 - buffer, done_count[1-buffer]);
    read_jobs(1 - buffer);
    wait_done(buffer, done_before);
    if (done_cycle[buffer] <= done_cycle[1-buffer])
      fail("restarted buffer overtook the waiting one");
    read_jobs(buffer);
  endtask

  // The same occasion again, with a cancel from two cycles ahead of its
  // exp_done to one cycle after it. A cancel in the exp_done cycle withdraws it.
  task automatic run_cancel_at_done();
    Expansion exp;
    int buffer;
    int length;
    int done_before;
    exp = random_expansion();
    buffer = prng.range(0, 1);
    run_single(exp, buffer);
    length = done_cycle[buffer] - start_cycle[buffer];
    for (int offset = -2; offset <= 1; offset++) begin
      done_before = done_count[buffer];
      start(buffer, exp);
      repeat (length + offset) @(negedge clk);
      if (pending_live[buffer]) begin
        exp_cancel[buffer]   = 1'b1;
        pending_live[buffer] = 1'b0;
        @(negedge clk);
        exp_cancel = '0;
        count_late_cancels++;
        slot_used[pending_slot[buffer]] = 1'b0;
        repeat (20) @(negedge clk);
        if (done_count[buffer] != done_before) fail("exp_done after a late cancel");
      end else begin
        read_jobs(buffer);
      end
    end
  endtask

  // Both expansions ended before the cancel: read back what is left
  task automatic return_after_drain(int buffer);
    for (int b = 0; b < BUFS; b++) begin
      while (pending_live[b]) @(negedge clk);
    end
    for (int b = 0; b < BUFS; b++) begin
      if (slot_used[pending_slot[b]] && pending[b] != null) read_jobs(b);
    end
  endtask

  // Test sequence
  initial begin
    Expansion exp;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    prng = new(longint'(seed));
    $display("tb_bpd_search: seed %0d", seed);
    for (int s = 0; s < OCCS; s++) slot_used[s] = 1'b0;
    for (int b = 0; b < BUFS; b++) begin
      pending_live[b] = 1'b0;
      pending[b] = null;
      done_count[b] = 0;
    end
    os_flat = (OCCS * OS_W)'({prng.word(), prng.word(), prng.word(), prng.word()});

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Every configuration kind with both buffers, then the largest occasion
    for (int k = 0; k < SINGLE_OCCASIONS; k++) begin
      exp = random_expansion();
      run_single(exp, prng.range(0, 1));
      pending[0] = null;
      pending[1] = null;
    end
    run_single(expand(make_cfg(3)), 0);
    pending[0] = null;

    for (int k = 0; k < QUEUED_OCCASIONS; k++) begin
      run_queued();
      pending[0] = null;
      pending[1] = null;
    end

    for (int k = 0; k < CANCEL_ROUNDS; k++) begin
      run_cancel();
      pending[0] = null;
      pending[1] = null;
      for (int s = 0; s < OCCS; s++) slot_used[s] = 1'b0;
    end

    for (int k = 0; k < 8; k++) begin
      run_restart();
      pending[0] = null;
      pending[1] = null;
    end

    for (int k = 0; k < 4; k++) begin
      run_cancel_at_done();
      pending[0] = null;
      pending[1] = null;
    end

    // A final expansion after the cancels
    run_single(random_expansion(), 1);

    $display("tb_bpd_search: %0d jobs, %0d skipped, %0d merged (%0d across sets), %0d empty",
             count_jobs, count_skipped, count_merged, count_cross_merges, count_empty);
    $display(
        "tb_bpd_search: %0d occasions of 64 jobs, %0d queued starts, %0d cancels (%0d late, %0d restarts)",
        count_full, count_queued, count_cancels, count_late_cancels, count_restarts);
    $display("tb_bpd_search: modes repeat %0d, puncture %0d, shorten %0d", count_modes[0],
             count_modes[1], count_modes[2]);
    $display("tb_bpd_search: largest occasion %0d pairs in %0d cycles from occ_start to exp_done",
             largest_pairs, largest_cycles);
    if (count_skipped == 0 || count_merged == 0 || count_cross_merges == 0 || count_empty == 0 ||
        count_full == 0 || count_queued == 0 || count_cancels < 10 || count_restarts == 0 || count_slot_edges == 0 ||
        count_coreset[0] == 0 || count_coreset[1] == 0 || count_coreset[2] == 0 ||
        count_modes[0] == 0 || count_modes[1] == 0 || count_modes[2] == 0) begin
      fail("thin coverage");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
