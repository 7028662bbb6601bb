// Transaction-level reference model of Beysehir-PBCH

`timescale 1ns / 1ps

package bpb_model_pkg;

  `include "bpb_defs.vh"

  localparam int N = `BPB_N;
  localparam int K = `BPB_K;
  localparam int E = `BPB_E;
  localparam int A = `BPB_A;
  localparam int BEATS = `BPB_BEATS;
  localparam int REP = `BPB_REP_LEN;
  localparam int GOLD_LEN = 8 * E;
  localparam int PM_MAX = `BPB_PM_MAX;
  localparam int CH_MAX = `BPB_CH_MAX;
  localparam int LIST_MAX = `BPB_LIST_MAX;
  localparam int NUM_CTX = `BPB_NUM_CTX;
  localparam int NUM_SLOTS = `BPB_NUM_SLOTS;

  typedef enum int {
    END_DECODED   = 1,
    END_CRC_FAIL  = 2,
    END_EXHAUSTED = 3,
    END_ABORTED   = 4,
    END_MALFORMED = 5
  } bpb_ending_e;

  typedef struct packed {
    bit [9:0]  cell_id;
    bit [1:0]  lmax;
    bit [3:0]  lsize;
    bit [2:0]  depth;
    bit        search;
    bit [7:0]  nu;
    bit [31:0] kmask;
    bit [31:0] kval;
  } bpb_cfg_t;

  typedef bit [`BPB_REC_W-1:0] bpb_rec_t;

  // Configuration helpers

  function automatic bpb_cfg_t cfg_reset();
    bpb_cfg_t c;
    c.cell_id = `BPB_RST_CELL;
    c.lmax    = `BPB_RST_LMAX;
    c.lsize   = `BPB_RST_LSIZE;
    c.depth   = `BPB_RST_DEPTH;
    c.search  = `BPB_RST_SEARCH;
    c.nu      = `BPB_RST_NU;
    c.kmask   = '0;
    c.kval    = '0;
    return c;
  endfunction

  function automatic bit [31:0] cfg_word(bpb_cfg_t c);
    bit [31:0] w;
    w = '0;
    w[`BPB_CFG_CELL] = c.cell_id;
    w[`BPB_CFG_LMAX] = c.lmax;
    w[`BPB_CFG_LSIZE] = c.lsize;
    w[`BPB_CFG_DEPTH] = c.depth;
    w[`BPB_CFG_SEARCH] = c.search;
    return w;
  endfunction

  function automatic bpb_cfg_t cfg_from_word(bpb_cfg_t c, bit [31:0] w);
    c.cell_id = w[`BPB_CFG_CELL];
    c.lmax = w[`BPB_CFG_LMAX];
    c.lsize = w[`BPB_CFG_LSIZE];
    c.depth = w[`BPB_CFG_DEPTH];
    c.search = w[`BPB_CFG_SEARCH];
    return c;
  endfunction

  function automatic bit cfg_valid(bpb_cfg_t c);
    int nus;
    nus = $countones(c.nu);
    if (c.cell_id > `BPB_CELL_MAX) return 0;
    if (c.lmax == 2'd3) return 0;
    if (c.lsize == 0 || int'(c.lsize) > LIST_MAX) return 0;
    if (c.depth == 0 || c.depth > 4) return 0;
    if (nus == 0) return 0;
    if (c.lmax == `BPB_LMAX_4 && c.nu[7:4] != 0) return 0;
    if (c.depth > 1 && nus > 1) return 0;
    return 1;
  endfunction

  function automatic int lmax_value(bit [1:0] code);
    case (code)
      `BPB_LMAX_4: return 4;
      `BPB_LMAX_8: return 8;
      default: return 64;
    endcase
  endfunction

  function automatic bit [1:0] lmax_code(int value);
    case (value)
      4: return `BPB_LMAX_4;
      8: return `BPB_LMAX_8;
      default: return `BPB_LMAX_64;
    endcase
  endfunction

  function automatic int sat(int value, int limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic int pm_add(int metric, int value);
    int sum;
    sum = metric + value;
    return (sum > PM_MAX) ? PM_MAX : sum;
  endfunction

  // Payload SFN bit i lives in bit sfn_pos(i) of the payload
  function automatic int sfn_pos(int i);
    return (i >= 4) ? (`BPB_PAY_SFN_HI_FIRST + 9 - i) : (`BPB_PAY_SFN_LO_FIRST + 3 - i);
  endfunction

  function automatic bit [9:0] payload_sfn(bit [31:0] pay);
    bit [9:0] sfn;
    for (int i = 0; i < 10; i++) sfn[i] = pay[sfn_pos(i)];
    return sfn;
  endfunction

  function automatic bit [31:0] put_sfn(bit [31:0] pay, bit [9:0] sfn);
    for (int i = 0; i < 10; i++) pay[sfn_pos(i)] = sfn[i];
    return pay;
  endfunction

  // Known SFN advance by delta periods
  function automatic void advance_known(input bit [31:0] kmask, input bit [31:0] kval,
                                        input int delta, output bit [31:0] mask_out,
                                        output bit [31:0] val_out);
    bit [9:0] known, value, add, known_new, value_new;
    int low;
    bit run;
    mask_out = kmask;
    val_out  = kval;
    delta    = delta % 512;
    if (delta == 0) return;
    known = payload_sfn(kmask);
    value = payload_sfn(kval);
    add   = 10'(2 * delta);
    low   = 0;
    while (!add[low]) low++;
    value_new = value + add;
    run = 1;
    for (int i = 0; i < 10; i++) begin
      if (i < low) known_new[i] = known[i];
      else begin
        known_new[i] = known[i] && run;
        run = run && known[i];
      end
    end
    mask_out = put_sfn(kmask, known_new);
    val_out  = put_sfn(kval, value_new & known_new);
  endfunction

  // Record packing

  function automatic bpb_rec_t record_head(int status, int ctx, int tag, int gen);
    bpb_rec_t r;
    r = '0;
    r[`BPB_REC_STATUS] = 3'(status);
    r[`BPB_REC_CTX]    = 3'(ctx);
    r[`BPB_REC_TAG]    = 9'(tag);
    r[`BPB_REC_GEN]    = 4'(gen);
    return r;
  endfunction

  function automatic bpb_rec_t record_decoded(int ctx, int tag, int gen, int nu, int hyp,
                                              int passes_run, int passes_acc, int metric,
                                              bit [31:0] pay, bit [1:0] lmax);
    bpb_rec_t r;
    bit [5:0] ssb;
    r                       = record_head(END_DECODED, ctx, tag, gen);
    r[`BPB_REC_NU]          = 3'(nu);
    r[`BPB_REC_HYP]         = 5'(hyp);
    r[`BPB_REC_PASSES_RUN]  = 6'(passes_run);
    r[`BPB_REC_PASSES_ACC]  = 6'(passes_acc);
    r[`BPB_REC_METRIC]      = 12'(metric);
    r[`BPB_REC_CELL_BARRED] = pay[`BPB_PAY_BARRED];
    r[`BPB_REC_INTRA_FREQ]  = pay[`BPB_PAY_INTRA];
    r[`BPB_REC_SPARE]       = pay[`BPB_PAY_SPARE];
    r[`BPB_REC_SFN]         = payload_sfn(pay);
    r[`BPB_REC_HRF]         = pay[`BPB_PAY_HRF];
    if (lmax == `BPB_LMAX_64) begin
      ssb = {
        pay[`BPB_PAY_EXTRA_FIRST], pay[`BPB_PAY_EXTRA_FIRST+1], pay[`BPB_PAY_EXTRA_FIRST+2], 3'(nu)
      };
    end else if (lmax == `BPB_LMAX_8) begin
      ssb = 6'(nu & 7);
    end else begin
      ssb = 6'(nu & 3);
    end
    r[`BPB_REC_SSB_INDEX]  = ssb;
    r[`BPB_REC_KSSB_MSB]   = (lmax == `BPB_LMAX_64) ? 1'b0 : pay[`BPB_PAY_EXTRA_FIRST];
    r[`BPB_REC_SCS_COMMON] = pay[`BPB_PAY_SCS];
    for (int i = 0; i < 4; i++) r[86-i] = pay[`BPB_PAY_SSB_SC_FIRST+i];
    r[`BPB_REC_DMRS_TYPEA] = pay[`BPB_PAY_DMRS];
    for (int i = 0; i < 8; i++) r[95-i] = pay[`BPB_PAY_PDCCH_FIRST+i];
    r[`BPB_REC_PAYLOAD] = pay;
    return r;
  endfunction

  function automatic string status_name(int status);
    case (status)
      END_DECODED: return "DECODED";
      END_CRC_FAIL: return "CRC_FAIL";
      END_EXHAUSTED: return "EXHAUSTED";
      END_ABORTED: return "ABORTED";
      END_MALFORMED: return "MALFORMED";
      default: return $sformatf("status %0d", status);
    endcase
  endfunction

  function automatic string record_text(bpb_rec_t r);
    return $sformatf(
        "%s ctx %0d tag %0d gen %0d nu %0d hyp %0d run %0d acc %0d metric %0d sfn %0d payload %08h (%032h)",
        status_name(
            int'(r[`BPB_REC_STATUS])
        ),
        r[`BPB_REC_CTX],
        r[`BPB_REC_TAG],
        r[`BPB_REC_GEN],
        r[`BPB_REC_NU],
        r[`BPB_REC_HYP],
        r[`BPB_REC_PASSES_RUN],
        r[`BPB_REC_PASSES_ACC],
        r[`BPB_REC_METRIC],
        r[`BPB_REC_SFN],
        r[`BPB_REC_PAYLOAD],
        r
    );
  endfunction

  // Gold sequence of one cell, c(0) to c(8 * 864 - 1)
  class bpb_gold;
    bit seq[GOLD_LEN];

    function new(int cell_id);
      bit x1[GOLD_LEN+1600+31];
      bit x2[GOLD_LEN+1600+31];
      for (int n = 0; n < 31; n++) begin
        x1[n] = (n == 0);
        x2[n] = cell_id[n];
      end
      for (int n = 0; n < GOLD_LEN + 1600; n++) begin
        x1[n+31] = x1[n+3] ^ x1[n];
        x2[n+31] = x2[n+3] ^ x2[n+2] ^ x2[n+1] ^ x2[n];
      end
      for (int n = 0; n < GOLD_LEN; n++) seq[n] = x1[n+1600] ^ x2[n+1600];
    endfunction
  endclass

  // Code tables, CRC, scrambling and the polar encoder
  class bpb_code;
    static bit built = 0;
    static int info_pos[K];
    static int pi[K];
    static int pi_inv[K];
    static int info_index[N];
    static int sub_perm[N];
    static int pay_pos[A];
    static bit all_frozen[2*N];
    static bpb_gold gold_cache[int];

    // Tree walk schedule
    static int op_kind[$];
    static int op_level[$];
    static int op_off[$];
    static int rate0_nodes;
    static int single_frozen;

    static function void build();
      int info_list[K] = '{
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
      int pi_head[35] = '{
          0,
          2,
          3,
          5,
          7,
          10,
          11,
          12,
          14,
          15,
          18,
          19,
          21,
          24,
          26,
          30,
          31,
          32,
          1,
          4,
          6,
          8,
          13,
          16,
          20,
          22,
          25,
          27,
          33,
          9,
          17,
          23,
          28,
          34,
          29
      };
      int sub_pattern[32] = '{
          0,
          1,
          2,
          4,
          3,
          5,
          6,
          7,
          8,
          16,
          9,
          17,
          10,
          18,
          11,
          19,
          12,
          20,
          13,
          21,
          14,
          22,
          15,
          23,
          24,
          25,
          26,
          28,
          27,
          29,
          30,
          31
      };
      int g_pattern[A] = '{
          16,
          23,
          18,
          17,
          8,
          30,
          10,
          6,
          24,
          7,
          0,
          5,
          3,
          2,
          1,
          4,
          9,
          11,
          12,
          13,
          14,
          15,
          19,
          20,
          21,
          22,
          25,
          26,
          27,
          28,
          29,
          31
      };
      int j_other;
      int stack_level[$], stack_off[$], stack_state[$];

      if (built) return;

      for (int k = 0; k < K; k++) begin
        info_pos[k] = info_list[k];
        pi[k] = (k < 35) ? pi_head[k] : k;
      end
      for (int k = 0; k < K; k++) pi_inv[pi[k]] = k;
      for (int n = 0; n < N; n++) info_index[n] = -1;
      for (int k = 0; k < K; k++) info_index[info_pos[k]] = k;
      for (int n = 0; n < N; n++) sub_perm[n] = 16 * sub_pattern[n/16] + n % 16;

      // Payload bit j goes to interleaved position pay_pos[j]
      j_other = 14;
      for (int j = 0; j < A; j++) begin
        if (j >= `BPB_PAY_SFN_HI_FIRST && j < `BPB_PAY_SFN_HI_FIRST + 6)
          pay_pos[j] = g_pattern[j-`BPB_PAY_SFN_HI_FIRST];
        else if (j >= `BPB_PAY_SFN_LO_FIRST && j < `BPB_PAY_SFN_LO_FIRST + 4)
          pay_pos[j] = g_pattern[6+j-`BPB_PAY_SFN_LO_FIRST];
        else if (j == `BPB_PAY_HRF) pay_pos[j] = g_pattern[10];
        else if (j >= `BPB_PAY_EXTRA_FIRST) pay_pos[j] = g_pattern[11+j-`BPB_PAY_EXTRA_FIRST];
        else begin
          pay_pos[j] = g_pattern[j_other];
          j_other++;
        end
      end

      // Node id of level d, offset o is (512 >> d) + (o >> d)
      for (int n = 0; n < N; n++) all_frozen[N+n] = (info_index[n] < 0);
      for (int id = N - 1; id >= 1; id--) all_frozen[id] = all_frozen[2*id] && all_frozen[2*id+1];

      // Depth-first schedule: 0 leaf, 1 rate-0, 2 left, 3 right, 4 combine
      rate0_nodes   = 0;
      single_frozen = 0;
      stack_level.push_back(9);
      stack_off.push_back(0);
      stack_state.push_back(0);
      while (stack_level.size() > 0) begin
        int top, d, o, st;
        top = stack_level.size() - 1;
        d   = stack_level[top];
        o   = stack_off[top];
        st  = stack_state[top];
        if (st == 0 && d == 0) begin
          push_op(0, 0, o);
          if (info_index[o] < 0) single_frozen++;
          void'(stack_level.pop_back());
          void'(stack_off.pop_back());
          void'(stack_state.pop_back());
        end else if (st == 0 && all_frozen[(N>>d)+(o>>d)]) begin
          push_op(1, d, o);
          rate0_nodes++;
          void'(stack_level.pop_back());
          void'(stack_off.pop_back());
          void'(stack_state.pop_back());
        end else if (st == 0) begin
          push_op(2, d, o);
          stack_state[top] = 1;
          stack_level.push_back(d - 1);
          stack_off.push_back(o);
          stack_state.push_back(0);
        end else if (st == 1) begin
          push_op(3, d, o);
          stack_state[top] = 2;
          stack_level.push_back(d - 1);
          stack_off.push_back(o + (1 << (d - 1)));
          stack_state.push_back(0);
        end else begin
          push_op(4, d, o);
          void'(stack_level.pop_back());
          void'(stack_off.pop_back());
          void'(stack_state.pop_back());
        end
      end
      built = 1;
    endfunction

    static function void push_op(int kind, int level, int off);
      op_kind.push_back(kind);
      op_level.push_back(level);
      op_off.push_back(off);
    endfunction

    static function bpb_gold gold(int cell_id);
      if (!gold_cache.exists(cell_id)) gold_cache[cell_id] = new(cell_id);
      return gold_cache[cell_id];
    endfunction

    // Interleaved positions skipped by the first scrambling
    static function bit [31:0] unscrambled(bit [1:0] lmax);
      bit [31:0] u;
      u = '0;
      u[pay_pos[`BPB_PAY_SFN_LO_FIRST+1]] = 1;
      u[pay_pos[`BPB_PAY_SFN_LO_FIRST+2]] = 1;
      u[pay_pos[`BPB_PAY_HRF]] = 1;
      if (lmax == `BPB_LMAX_64) begin
        for (int j = `BPB_PAY_EXTRA_FIRST; j < A; j++) u[pay_pos[j]] = 1;
      end
      return u;
    endfunction

    // First scrambling sequence s, bit i = s_i
    static function bit [31:0] first_scrambling(int cell_id, bit [1:0] lmax, int v);
      bpb_gold g;
      bit [31:0] u, s;
      int m, j;
      g = gold(cell_id);
      u = unscrambled(lmax);
      m = (lmax == `BPB_LMAX_64) ? 26 : 29;
      s = '0;
      j = 0;
      for (int i = 0; i < A; i++) begin
        if (!u[i]) begin
          s[i] = g.seq[j+v*m];
          j++;
        end
      end
      return s;
    endfunction

    // v of an interleaved block: SFN bits 2 and 1
    static function int block_v(bit [31:0] block);
      return 2 * block[pay_pos[`BPB_PAY_SFN_LO_FIRST+1]] + block[pay_pos[`BPB_PAY_SFN_LO_FIRST+2]];
    endfunction

    static function bit [31:0] interleave(bit [31:0] pay);
      bit [31:0] block;
      for (int j = 0; j < A; j++) block[pay_pos[j]] = pay[j];
      return block;
    endfunction

    static function bit [31:0] deinterleave(bit [31:0] block);
      bit [31:0] pay;
      for (int j = 0; j < A; j++) pay[j] = block[pay_pos[j]];
      return pay;
    endfunction

    // CRC-24C parity of c_0 to c_31, bit i = c_(32+i)
    static function bit [23:0] crc24c(bit [31:0] c);
      bit [23:0] reg_crc, parity;
      bit fb;
      reg_crc = '0;
      for (int i = 0; i < A; i++) begin
        fb = reg_crc[23] ^ c[i];
        reg_crc = reg_crc << 1;
        if (fb) reg_crc ^= 24'hB2B117;
      end
      for (int i = 0; i < 24; i++) parity[i] = reg_crc[23-i];
      return parity;
    endfunction

    static function bit [55:0] crc_block(bit [31:0] c);
      return {crc24c(c), c};
    endfunction

    // c' in decoder order from c
    static function bit [55:0] to_decoder_order(bit [55:0] c);
      bit [55:0] cp;
      for (int k = 0; k < K; k++) cp[k] = c[pi[k]];
      return cp;
    endfunction

    static function bit [55:0] from_decoder_order(bit [55:0] cp);
      bit [55:0] c;
      for (int k = 0; k < K; k++) c[pi[k]] = cp[k];
      return c;
    endfunction

    // x = u G512 for the information bits c' at their positions
    static function void polar_encode(input bit [55:0] cp, output bit x[N]);
      for (int n = 0; n < N; n++) x[n] = 0;
      for (int k = 0; k < K; k++) x[info_pos[k]] = cp[k];
      for (int len = 1; len < N; len *= 2) begin
        for (int base = 0; base < N; base += 2 * len) begin
          for (int j = 0; j < len; j++) x[base+j] ^= x[base+j+len];
        end
      end
    endfunction

    // Scrambled, CRC-protected block c of a payload
    static function bit [55:0] payload_block(bit [31:0] pay, int cell_id, bit [1:0] lmax);
      bit [31:0] block;
      block = interleave(pay);
      block ^= first_scrambling(cell_id, lmax, block_v(block));
      return crc_block(block);
    endfunction

    // Code bits e_0 to e_863 after PBCH scrambling
    static function void transmit(input bit [31:0] pay, input int cell_id, input bit [1:0] lmax,
                                  input int nu, output bit e[E]);
      bit x[N];
      bpb_gold g;
      polar_encode(to_decoder_order(payload_block(pay, cell_id, lmax)), x);
      g = gold(cell_id);
      for (int k = 0; k < E; k++) e[k] = x[sub_perm[k%N]] ^ g.seq[nu*E+k];
    endfunction
  endclass

  // CRC-aided successive-cancellation list decoder
  class bpb_scl;
    int list_size;
    bit [55:0] frz_known;
    bit [55:0] frz_value;
    int chan[N];

    // Per physical path: alpha level d at 2^d, left partial sums of level d at 2^(d-1)
    int alpha[LIST_MAX][2*N];
    int betal[LIST_MAX][N];
    int beta[LIST_MAX][2*N];
    bit [55:0] bits[LIST_MAX];
    int metric[LIST_MAX];
    int phys[LIST_MAX];
    int num_paths;

    int rank_count;
    bit [55:0] rank_bits[LIST_MAX];
    int rank_metric[LIST_MAX];

    function new();
      bpb_code::build();
    endfunction

    static function int f_op(int a, int b);
      int ma, mb, m;
      ma = (a < 0) ? -a : a;
      mb = (b < 0) ? -b : b;
      m  = (ma < mb) ? ma : mb;
      return ((a < 0) != (b < 0)) ? -m : m;
    endfunction

    static function int g_op(int a, int b, int u);
      return sat((u != 0) ? (b - a) : (b + a), `BPB_INT_MAX);
    endfunction

    function void decode();
      int ops;
      for (int p = 0; p < LIST_MAX; p++) begin
        for (int i = 0; i < N; i++) alpha[p][N+i] = chan[i];
        metric[p] = 0;
        bits[p]   = '0;
        phys[p]   = p;
      end
      num_paths = 1;
      ops = bpb_code::op_kind.size();
      for (int op = 0; op < ops; op++) begin
        int d, o, size, half, ph;
        d = bpb_code::op_level[op];
        o = bpb_code::op_off[op];
        size = 1 << d;
        half = size >> 1;
        case (bpb_code::op_kind[op])
          0: leaf(o);
          1: begin
            for (int p = 0; p < num_paths; p++) begin
              int s;
              ph = phys[p];
              s  = 0;
              for (int i = 0; i < size; i++) begin
                if (alpha[ph][size+i] < 0) s -= alpha[ph][size+i];
                beta[ph][size+i] = 0;
              end
              metric[ph] = pm_add(metric[ph], s);
            end
          end
          2: begin
            for (int p = 0; p < num_paths; p++) begin
              ph = phys[p];
              for (int i = 0; i < half; i++)
              alpha[ph][half+i] = f_op(alpha[ph][size+i], alpha[ph][size+half+i]);
            end
          end
          3: begin
            for (int p = 0; p < num_paths; p++) begin
              ph = phys[p];
              for (int i = 0; i < half; i++) begin
                betal[ph][half+i] = beta[ph][half+i];
                alpha[ph][half+i] =
                    g_op(alpha[ph][size+i], alpha[ph][size+half+i], beta[ph][half+i]);
              end
            end
          end
          default: begin
            for (int p = 0; p < num_paths; p++) begin
              ph = phys[p];
              for (int i = 0; i < half; i++) begin
                beta[ph][size+half+i] = beta[ph][half+i];
                beta[ph][size+i] = betal[ph][half+i] ^ beta[ph][half+i];
              end
            end
          end
        endcase
      end
      rank();
    endfunction

    function void leaf(int o);
      int k;
      k = bpb_code::info_index[o];
      if (k < 0) forced(k, 0);
      else if (frz_known[k]) forced(k, frz_value[k]);
      else fork_paths(k);
    endfunction

    function void forced(int k, bit v);
      for (int p = 0; p < num_paths; p++) begin
        int ph, lambda;
        bit h;
        ph = phys[p];
        lambda = alpha[ph][1];
        h = (lambda < 0);
        if (v != h) metric[ph] = pm_add(metric[ph], h ? -lambda : lambda);
        beta[ph][1] = int'(v);
        if (k >= 0) bits[ph][k] = v;
      end
    endfunction

    function void fork_paths(int k);
      int cand_metric[2*LIST_MAX];
      bit cand_bit[2*LIST_MAX];
      int order[2*LIST_MAX];
      int count, keep;
      int new_phys[LIST_MAX];
      bit taken[LIST_MAX];
      bit in_use[LIST_MAX];
      int free_list[$];

      count = 2 * num_paths;
      for (int p = 0; p < num_paths; p++) begin
        int ph, lambda;
        bit h;
        ph = phys[p];
        lambda = alpha[ph][1];
        h = (lambda < 0);
        cand_metric[2*p] = metric[ph];
        cand_bit[2*p] = h;
        cand_metric[2*p+1] = pm_add(metric[ph], h ? -lambda : lambda);
        cand_bit[2*p+1] = !h;
      end

      // Stable insertion sort on the metric keeps the lower index first on ties
      for (int c = 0; c < count; c++) begin
        int j;
        j = c;
        while (j > 0 && cand_metric[order[j-1]] > cand_metric[c]) begin
          order[j] = order[j-1];
          j--;
        end
        order[j] = c;
      end
      keep = (count < list_size) ? count : list_size;

      // The first survivor of a parent keeps its storage, the others copy it
      for (int p = 0; p < LIST_MAX; p++) begin
        taken[p]  = 0;
        in_use[p] = 0;
      end
      for (int r = 0; r < keep; r++) in_use[phys[order[r]>>1]] = 1;
      for (int ph = 0; ph < LIST_MAX; ph++) if (!in_use[ph]) free_list.push_back(ph);
      for (int r = 0; r < keep; r++) begin
        int parent, src;
        parent = order[r] >> 1;
        src = phys[parent];
        if (!taken[parent]) begin
          new_phys[r]   = src;
          taken[parent] = 1;
        end else begin
          int dst;
          dst = free_list.pop_front();
          new_phys[r] = dst;
          for (int i = 1; i < N; i++) begin
            alpha[dst][i] = alpha[src][i];
            betal[dst][i] = betal[src][i];
          end
          bits[dst] = bits[src];
        end
      end
      for (int r = 0; r < keep; r++) begin
        int ph;
        ph = new_phys[r];
        metric[ph] = cand_metric[order[r]];
        bits[ph][k] = cand_bit[order[r]];
        beta[ph][1] = int'(cand_bit[order[r]]);
      end
      for (int r = 0; r < keep; r++) phys[r] = new_phys[r];
      num_paths = keep;
    endfunction

    function void rank();
      int order[LIST_MAX];
      for (int p = 0; p < num_paths; p++) begin
        int j;
        j = p;
        while (j > 0 && metric[phys[order[j-1]]] > metric[phys[p]]) begin
          order[j] = order[j-1];
          j--;
        end
        order[j] = p;
      end
      rank_count = num_paths;
      for (int r = 0; r < num_paths; r++) begin
        rank_bits[r]   = bits[phys[order[r]]];
        rank_metric[r] = metric[phys[order[r]]];
      end
    endfunction
  endclass

  // Period store of one context
  class bpb_store;
    bit valid[NUM_SLOTS];
    int tag  [NUM_SLOTS];
    int gen  [NUM_SLOTS];
    int data [NUM_SLOTS] [N];

    function void empty();
      for (int s = 0; s < NUM_SLOTS; s++) valid[s] = 0;
    endfunction
  endclass

  // A job as the model tracks it
  class bpb_model_job;
    int id;
    int ctx;
    int tag;
    int gen;
    bpb_cfg_t cfg;
    bit [31:0] kmask;
    bit [31:0] kval;
    bit clear_mark;
    bit [47:0] beats[BEATS];
    int beat_count;
    bit tlast_seen;
    bit malformed;
    longint accept_cycle;
    longint tlast_cycle;

    // Earliest cycle the slot can be released (record left and tlast passed)
    longint release_from;

    // Abort bookkeeping
    int abort_id;
    bit must_abort;

    // Filled by the prediction
    bit predicted;
    bpb_rec_t expected;
    bit ended;
    bpb_rec_t seen;
    longint record_cycle;

    // Span S the prediction used
    int span;

    function new();
      abort_id     = -1;
      beat_count   = 0;
      release_from = -1;
      span         = 0;
    endfunction

    function string text();
      return $sformatf(
          "job %0d (ctx %0d tag %0d gen %0d cell %0d lmax %0d L %0d D %0d nu %02h)",
          id,
          ctx,
          tag,
          gen,
          cfg.cell_id,
          lmax_value(
              cfg.lmax
          ),
          cfg.lsize,
          cfg.depth,
          cfg.nu
      );
    endfunction
  endclass

  // One pass outcome
  typedef struct {
    bit accepted;
    int metric;
    bit [31:0] payload;
    int nu;
  } bpb_pass_t;

  // Decoding of one job against its context's store
  class bpb_decoder;
    bpb_scl scl;
    int soft_bits[E];
    int cur[N];
    int last_passes;
    int last_span;

    // Hypothesis list of the last job
    int hyp_x[$];
    int hyp_k[$];

    function new();
      bpb_code::build();
      scl = new();
    endfunction

    function void load_soft(bpb_model_job job);
      for (int b = 0; b < BEATS; b++) begin
        for (int k = 0; k < 8; k++) begin
          int v;
          v = int'($signed(job.beats[b][6*k+:6]));
          if (v < -`BPB_LLR_IN_MAX) v = -`BPB_LLR_IN_MAX;
          soft_bits[8*b+k] = v;
        end
      end
    endfunction

    // Descramble, rate recovery and sub-block deinterleaving
    function void current_period(int cell_id, int nu);
      bpb_gold g;
      int s[E];
      g = bpb_code::gold(cell_id);
      for (int i = 0; i < E; i++) s[i] = g.seq[nu*E+i] ? -soft_bits[i] : soft_bits[i];
      for (int n = 0; n < N; n++) begin
        int r;
        r = (n < REP) ? s[n] + s[n+N] : s[n];
        cur[bpb_code::sub_perm[n]] = r;
      end
    endfunction

    // Combining mask of the stored period m back under hypothesis (x, k) and span S
    static function void period_mask(input int cell_id, input bit [1:0] lmax, input int span,
                                     input int x, input int k, input int m, output bit mask[N]);
      bit [31:0] diff;
      bit [ 9:0] sfn_diff;
      int y_cur, y_old;
      y_cur = (x + span) % 8;
      y_old = (x + span - m) % 8;
      sfn_diff = '0;
      sfn_diff[3:1] = 3'(y_cur ^ y_old);
      if (x + span >= 8 && x + span - m < 8) begin
        for (int b = 4; b <= 3 + k; b++) sfn_diff[b] = 1;
      end
      diff = bpb_code::interleave(put_sfn('0, sfn_diff));
      diff ^= bpb_code::first_scrambling(
          cell_id, lmax, y_cur & 3
      ) ^ bpb_code::first_scrambling(
          cell_id, lmax, y_old & 3
      );
      bpb_code::polar_encode(bpb_code::to_decoder_order(bpb_code::crc_block(diff)), mask);
    endfunction

    // Hypotheses of span S after pruning by the known SFN of the current period
    function void hypotheses(int span, bit [31:0] kmask, bit [31:0] kval);
      bit [9:0] known, value;
      known = payload_sfn(kmask);
      value = payload_sfn(kval);
      hyp_x.delete();
      hyp_k.delete();
      for (int x = 0; x < 8; x++) begin
        for (int k = 0; k <= 6; k++) begin
          bit [9:0] fixed, want;
          int y;
          if ((x + span < 8) != (k == 0)) continue;
          y = (x + span) % 8;
          fixed = 10'b0000001110;
          want = '0;
          want[3:1] = 3'(y);
          if (k > 0) begin
            for (int b = 4; b <= 2 + k; b++) fixed[b] = 1;
            if (k < 6) begin
              fixed[3+k] = 1;
              want[3+k]  = 1;
            end
          end
          if (((value ^ want) & known & fixed) != 0) continue;
          hyp_x.push_back(x);
          hyp_k.push_back(k);
        end
      end
    endfunction

    // Known bits frozen in the decoder for a pass with v known or not
    static function void frozen_known(input bpb_model_job job, input int cell_id, input bit v_known,
                                      input int v, output bit [55:0] known,
                                      output bit [55:0] value);
      bit [31:0] s, u;
      u = bpb_code::unscrambled(job.cfg.lmax);
      s = bpb_code::first_scrambling(cell_id, job.cfg.lmax, v);
      known = '0;
      value = '0;
      for (int j = 0; j < A; j++) begin
        int i, k;
        if (!job.kmask[j]) continue;
        i = bpb_code::pay_pos[j];
        if (!(u[i] || v_known)) continue;
        k = bpb_code::pi_inv[i];
        known[k] = 1;
        value[k] = job.kval[j] ^ (u[i] ? 1'b0 : s[i]);
      end
    endfunction

    // CRC selection, payload recovery, known-bit and hypothesis checks
    function bpb_pass_t check(bpb_model_job job, int span, int x, int k);
      bpb_pass_t res;
      res.accepted = 0;
      res.metric   = 0;
      res.payload  = '0;
      for (int r = 0; r < scl.rank_count; r++) begin
        bit [55:0] c;
        c = bpb_code::from_decoder_order(scl.rank_bits[r]);
        if (bpb_code::crc24c(c[31:0]) == c[55:32]) begin
          bit [31:0] block;
          block = c[31:0];
          block ^= bpb_code::first_scrambling(
              int'(job.cfg.cell_id), job.cfg.lmax, bpb_code::block_v(block)
          );
          res.payload  = bpb_code::deinterleave(block);
          res.metric   = scl.rank_metric[r];
          res.accepted = ((res.payload ^ job.kval) & job.kmask) == 0;
          if (res.accepted && span > 0) begin
            bit [9:0] sfn, old;
            sfn = payload_sfn(res.payload);
            old = sfn - 10'(2 * span);
            if (old[3:1] != 3'(x)) res.accepted = 0;
            if ($countones((old[9:4] ^ sfn[9:4])) != k) res.accepted = 0;
          end
          return res;
        end
      end
      return res;
    endfunction

    // Predicts the record of a job that reaches its turn, and updates the store
    function bpb_rec_t run(bpb_model_job job, bpb_store store);
      int nus[$];
      int span, use_mask, passes, accepted_count, best;
      bpb_pass_t best_pass;
      int best_hyp, passes_run;
      int slot;
      bit one_nu;

      if (job.clear_mark) store.empty();
      if (job.malformed) return record_head(END_MALFORMED, job.ctx, job.tag, job.gen);

      load_soft(job);
      for (int nu = 0; nu < 8; nu++) if (job.cfg.nu[nu]) nus.push_back(nu);
      one_nu = (nus.size() == 1);

      // Stored periods of this generation within the depth
      span = 0;
      use_mask = 0;
      if (one_nu) begin
        for (int m = 1; m < job.cfg.depth; m++) begin
          int t;
          t = (job.tag - m + 512) % 512;
          if (store.valid[t%4] && store.tag[t%4] == t && store.gen[t%4] == job.gen) begin
            use_mask |= 1 << (m - 1);
            span = m;
          end
        end
      end
      last_span = span;
      job.span  = span;

      if (span == 0) begin
        passes = nus.size();
        hyp_x.delete();
        hyp_k.delete();
      end else begin
        hypotheses(span, job.kmask, job.kval);
        passes = hyp_x.size();
      end
      last_passes = passes;

      accepted_count = 0;
      best = -1;
      passes_run = 0;
      for (int p = 0; p < passes; p++) begin
        int nu, x, k, v;
        bit v_known;
        bpb_pass_t res;
        nu = (span == 0) ? nus[p] : nus[0];
        x  = (span == 0) ? 0 : hyp_x[p];
        k  = (span == 0) ? 0 : hyp_k[p];
        current_period(int'(job.cfg.cell_id), nu);

        // Store write on the first pass
        if (p == 0 && one_nu) begin
          slot = job.tag % 4;
          store.valid[slot] = 0;
          store.data[slot] = cur;
          store.tag[slot] = job.tag;
          store.gen[slot] = job.gen;
          store.valid[slot] = 1;
        end

        for (int j = 0; j < N; j++) scl.chan[j] = cur[j];
        if (span > 0) begin
          for (int m = 1; m <= 3; m++) begin
            bit mask[N];
            int t;
            if (!use_mask[m-1]) continue;
            t = (job.tag - m + 512) % 512;
            period_mask(int'(job.cfg.cell_id), job.cfg.lmax, span, x, k, m, mask);
            for (int j = 0; j < N; j++)
            scl.chan[j] += mask[j] ? -store.data[t%4][j] : store.data[t%4][j];
          end
          for (int j = 0; j < N; j++) scl.chan[j] = sat(scl.chan[j], CH_MAX);
        end

        if (span > 0) begin
          v_known = 1;
          v = ((x + span) % 8) & 3;
        end else begin
          v_known = job.kmask[`BPB_PAY_SFN_LO_FIRST+1] && job.kmask[`BPB_PAY_SFN_LO_FIRST+2];
          v = 2 * job.kval[`BPB_PAY_SFN_LO_FIRST+1] + job.kval[`BPB_PAY_SFN_LO_FIRST+2];
        end
        frozen_known(job, int'(job.cfg.cell_id), v_known, v, scl.frz_known, scl.frz_value);
        scl.list_size = int'(job.cfg.lsize);
        scl.decode();

        res = check(job, span, x, k);
        res.nu = nu;
        passes_run++;
        if (res.accepted) begin
          accepted_count++;
          if (best < 0 || res.metric < best_pass.metric) begin
            best = p;
            best_pass = res;
          end
          if (!job.cfg.search) break;
        end
      end

      if (best >= 0) begin
        return record_decoded(
            job.ctx,
            job.tag,
            job.gen,
            best_pass.nu,
            best,
            passes_run,
            accepted_count,
            best_pass.metric,
            best_pass.payload,
            job.cfg.lmax
        );
      end
      if (passes == 1) begin
        bpb_rec_t r;
        r = record_head(END_CRC_FAIL, job.ctx, job.tag, job.gen);
        r[`BPB_REC_PASSES_RUN] = 6'd1;
        return r;
      end else begin
        bpb_rec_t r;
        r = record_head(END_EXHAUSTED, job.ctx, job.tag, job.gen);
        r[`BPB_REC_PASSES_RUN] = 6'(passes);
        return r;
      end
    endfunction
  endclass

  // Soft-bit stimulus from the model's own transmit chain
  class bpb_tx;
    // Box-Muller normal sample from $urandom
    static function real gauss();
      real u1, u2;
      u1 = (real'($urandom) + 1.0) / 4294967297.0;
      u2 = real'($urandom) / 4294967296.0;
      return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
    endfunction

    static function int quantize(real value);
      int q;
      q = $rtoi($floor(value + 0.5));
      if (q > 31) q = 31;
      if (q < -32) q = -32;
      return q;
    endfunction

    // Beats of a payload at amplitude with Gaussian noise of sigma
    static function void beats(input bit [31:0] pay, input int cell_id, input bit [1:0] lmax,
                               input int nu, input real amplitude, input real sigma,
                               output bit [47:0] out[BEATS]);
      bit e[E];
      bpb_code::transmit(pay, cell_id, lmax, nu, e);
      for (int b = 0; b < BEATS; b++) begin
        out[b] = '0;
        for (int k = 0; k < 8; k++) begin
          real v;
          v = e[8*b+k] ? -amplitude : amplitude;
          if (sigma > 0.0) v += sigma * gauss();
          out[b][6*k+:6] = 6'(quantize(v));
        end
      end
    endfunction

  endclass

  // Observation of one clock edge at the ports
  class bpb_edge;
    bit beat;
    bit tready;
    bit [47:0] tdata;
    bit [11:0] tuser;
    bit tlast;
    bit apb;
    bit apb_write;
    bit [11:0] paddr;
    bit [31:0] pwdata;
    bit [3:0] pstrb;
    bit [31:0] prdata;
    bit pslverr;
    bit record;
    bit m_valid;
    bit m_ready;
    bpb_rec_t rec;
    bit dec_busy;
    longint cycle;
  endclass

  // One abort command: the jobs it may end, its ABORT_DONE window and deadline
  class bpb_abort_cmd;
    int id;
    int ctx;
    longint write_cycle;
    int size;
    int left;
    int aborted;
    longint last_aborted_cycle;
    bit closed;
    longint close_cycle;
    bit status_cleared;
    bit busy_at_write;
    longint step_end_cycle;
    bit backpressured;

    function new();
      last_aborted_cycle = -1;
      step_end_cycle = -1;
      close_cycle = -1;
    endfunction

    // Cycles from the end of the decoder step, or from the write when the
    // decoder was idle, to the last ABORTED record; -1000000 when not measured
    function longint deadline_figure();
      if (aborted == 0 || backpressured || !closed) return -1000000;
      if (!busy_at_write) return last_aborted_cycle - write_cycle;
      if (step_end_cycle < 0) return last_aborted_cycle - close_cycle;
      return last_aborted_cycle - step_end_cycle;
    endfunction
  endclass

  // Registers as a read shows them
  class bpb_reg_image;
    bpb_cfg_t shadow[NUM_CTX];
    bpb_cfg_t active[NUM_CTX];
    int gen[NUM_CTX];
    bit [7:0] commit_err;
    bit clear_pending[NUM_CTX];
    bit pending_unsure[NUM_CTX];
    bit [3:0] irq_status;
    bit [3:0] irq_enable;
    bit [3:0] irq_open;
    bit [31:0] counters[6];
  endclass

  // Whole block: registers, contexts, period stores, job flow
  class bpb_model;
    // A slot is released at most this many cycles after its record and tlast
    localparam int RELEASE_LAG = 76;
    // Cycles from the write of an abort that ends no job to ABORT_DONE
    localparam int NO_JOB_LAG = 2;

    bpb_decoder dec;

    bpb_cfg_t shadow[NUM_CTX];
    bpb_cfg_t active[NUM_CTX];
    int gen[NUM_CTX];
    bit [7:0] commit_err;
    bit ref_valid[NUM_CTX];
    int ref_tag[NUM_CTX];
    bit clear_pending[NUM_CTX];
    bit pending_unsure[NUM_CTX];
    bit [3:0] irq_status;
    bit [3:0] irq_enable;
    bit [3:0] irq_unsure;
    bit [31:0] counters[6];
    bpb_store store[NUM_CTX];

    // A read returns the registers as they were in its setup cycle, so the
    // image after the edge before last answers it
    bpb_reg_image img_old;
    bpb_reg_image img_new;

    // Jobs in flight per context in acceptance order, and all in flight
    bpb_model_job ctx_jobs[NUM_CTX][$];
    bpb_model_job streaming;
    bit [11:0] stream_tuser;
    bit stream_checks;
    int slots_owned;
    int next_id;
    int next_abort;
    bpb_model_job all_jobs[$];

    // Jobs that own a slot or may still own one
    bpb_model_job owners[$];

    // Open abort commands, every command so far, and whether one was seen ended
    bpb_abort_cmd aborts[int];
    bpb_abort_cmd abort_log[$];
    bit abort_fired[int];
    bpb_edge now;

    // Ledger
    int accepted;
    int endings[6];
    string errors[$];
    bpb_model_job finished[$];
    bit check_global_order;

    function new();
      dec = new();
      img_old = new();
      img_new = new();
      for (int c = 0; c < NUM_CTX; c++) store[c] = new();
      check_global_order = 1;
      reset();
    endfunction

    function void reset();
      for (int c = 0; c < NUM_CTX; c++) begin
        shadow[c] = cfg_reset();
        active[c] = cfg_reset();
        gen[c] = 0;
        ref_valid[c] = 0;
        ref_tag[c] = 0;
        clear_pending[c] = 0;
        pending_unsure[c] = 0;
        store[c].empty();
        ctx_jobs[c].delete();
      end
      commit_err = '0;
      irq_status = '0;
      irq_enable = '0;
      irq_unsure = '0;
      for (int i = 0; i < 6; i++) counters[i] = '0;
      streaming   = null;
      slots_owned = 0;
      all_jobs.delete();
      owners.delete();
      aborts.delete();
      abort_fired.delete();
      capture(img_new);
      capture(img_old);
    endfunction

    function void capture(bpb_reg_image img);
      img.shadow = shadow;
      img.active = active;
      img.gen = gen;
      img.commit_err = commit_err;
      img.clear_pending = clear_pending;
      img.pending_unsure = pending_unsure;
      img.irq_status = irq_status;
      img.irq_enable = irq_enable;
      img.irq_open = irq_open();
      img.counters = counters;
    endfunction

    function void error(string text);
      errors.push_back(text);
    endfunction

    function bit irq_expected();
      return |(irq_status & irq_enable);
    endfunction

    // Status bits whose value is open: ABORT_DONE while a command's window
    // is open, or after a clear that met one
    function bit [3:0] irq_open();
      bit [3:0] open;
      open = irq_unsure;
      foreach (aborts[i])
      if (!aborts[i].closed && aborts[i].size > 0) open[`BPB_IRQ_ABORT_DONE] = 1;
      return open;
    endfunction

    function bit irq_known();
      return ((irq_open() & irq_enable) == 0);
    endfunction

    // Slot of a job at a cycle: 2 owned, 1 possibly owned, 0 free. The slot
    // is owned in its release cycle and free from the next, so it may still
    // be owned RELEASE_LAG cycles after its record and tlast.
    function int slot_state(bpb_model_job job, longint cycle);
      if (job.release_from < 0 || job.release_from >= cycle) return 2;
      if (cycle <= job.release_from + longint'(RELEASE_LAG)) return 1;
      return 0;
    endfunction

    // Jobs of a context in flight at a cycle, by the slot rule: 2 some job
    // surely, 1 possibly, 0 none
    function int ctx_state(int c, longint cycle);
      int state;
      state = 0;
      foreach (owners[i]) begin
        if (owners[i].ctx != c) continue;
        if (slot_state(owners[i], cycle) > state) state = slot_state(owners[i], cycle);
      end
      return state;
    endfunction

    // Slots surely and possibly owned as a register read at this edge shows
    // them, one edge late, with the job accepted in the edge before open
    function void busy_bounds(input longint cycle, output bit [7:0] sure, output bit [7:0] open,
                              output int low, output int high);
      sure = '0;
      open = '0;
      low  = 0;
      high = 0;
      foreach (owners[i]) begin
        int state;
        state = slot_state(owners[i], cycle - 1);
        if (state == 2 && owners[i].accept_cycle >= cycle - 1) state = 1;
        if (state == 0) continue;
        high++;
        if (state == 2) begin
          low++;
          sure[owners[i].ctx] = 1;
        end else begin
          open[owners[i].ctx] = 1;
        end
      end
      open &= ~sure;
    endfunction

    function bit slots_settled(longint cycle);
      foreach (owners[i]) if (slot_state(owners[i], cycle) != 0) return 0;
      return 1;
    endfunction

    function void release_check(bpb_model_job job, longint cycle);
      if (job.ended && job.tlast_seen && job.release_from < 0) begin
        job.release_from = cycle;
        slots_owned--;
      end
    endfunction

    function int jobs_in_flight();
      int n;
      n = 0;
      for (int c = 0; c < NUM_CTX; c++) n += ctx_jobs[c].size();
      return n;
    endfunction

    // Context register of an address: context and offset, or -1
    static function int ctx_of(bit [11:0] a, output bit [5:0] off);
      int addr;
      addr = int'(a);
      off  = 6'(addr % int'(`BPB_REG_CTX_STRIDE));
      if (addr < int'(`BPB_REG_CTX_BASE) || addr >= int'(`BPB_REG_CTX_BASE) + NUM_CTX * int'(`BPB_REG_CTX_STRIDE))
        return -1;
      return (addr - int'(`BPB_REG_CTX_BASE)) / int'(`BPB_REG_CTX_STRIDE);
    endfunction

    // Register read prediction with a mask of bits that are not predicted
    function void read_reg(input bpb_reg_image img, input bit [11:0] addr, output bit [31:0] data,
                           output bit slverr, output bit [31:0] mask);
      bit [11:0] a;
      bit [5:0] off;
      int c;
      a = {addr[11:2], 2'b00};
      data = '0;
      slverr = 0;
      mask = '1;
      c = ctx_of(a, off);
      if (c >= 0) begin
        case (off)
          `BPB_CTX_CFG: data = cfg_word(img.shadow[c]);
          `BPB_CTX_NU: data = {24'b0, img.shadow[c].nu};
          `BPB_CTX_KMASK: data = img.shadow[c].kmask;
          `BPB_CTX_KVAL: data = img.shadow[c].kval;
          `BPB_CTX_CMD: data = '0;
          `BPB_CTX_STATUS: begin
            data = {22'b0, img.clear_pending[c], img.commit_err[c], 4'b0, 4'(img.gen[c])};
            if (img.pending_unsure[c]) mask[9] = 0;
          end
          `BPB_CTX_ACT_CFG: data = cfg_word(img.active[c]);
          `BPB_CTX_ACT_NU: data = {24'b0, img.active[c].nu};
          `BPB_CTX_ACT_KMASK: data = img.active[c].kmask;
          `BPB_CTX_ACT_KVAL: data = img.active[c].kval;
          default: slverr = 1;
        endcase
        return;
      end
      case (a)
        `BPB_REG_ID: data = `BPB_ID_VALUE;
        `BPB_REG_VERSION: data = `BPB_VERSION_VALUE;
        `BPB_REG_IRQ_STATUS: begin
          data = {28'b0, img.irq_status};
          mask[3:0] = ~img.irq_open;
        end
        `BPB_REG_IRQ_ENABLE: data = {28'b0, img.irq_enable};
        `BPB_REG_COMMIT_ERR: data = {24'b0, img.commit_err};
        `BPB_REG_CNT_CTRL: data = '0;
        `BPB_REG_BUSY: begin
          bit [7:0] sure, open;
          int low, high;
          busy_bounds(now == null ? 0 : now.cycle, sure, open, low, high);
          data[7:0]  = sure;
          mask[7:0]  = ~open;
          // Slot numbers are free, only their count is checked
          mask[11:8] = 4'b0;
        end
        `BPB_REG_CNT_ACCEPT: data = img.counters[0];
        `BPB_REG_CNT_DECODED: data = img.counters[1];
        `BPB_REG_CNT_CRCFAIL: data = img.counters[2];
        `BPB_REG_CNT_EXHAUST: data = img.counters[3];
        `BPB_REG_CNT_ABORTED: data = img.counters[4];
        `BPB_REG_CNT_MALFORM: data = img.counters[5];
        default: slverr = 1;
      endcase
    endfunction

    function bit writable(bit [11:0] addr);
      bit [11:0] a;
      bit [ 5:0] off;
      a = {addr[11:2], 2'b00};
      if (ctx_of(a, off) >= 0) begin
        return off inside {`BPB_CTX_CFG, `BPB_CTX_NU, `BPB_CTX_KMASK, `BPB_CTX_KVAL, `BPB_CTX_CMD};
      end
      return a inside {`BPB_REG_IRQ_STATUS, `BPB_REG_IRQ_ENABLE, `BPB_REG_COMMIT_ERR,
                       `BPB_REG_CNT_CTRL};
    endfunction

    static function bit [31:0] merge(bit [31:0] old, bit [31:0] wdata, bit [3:0] strb);
      for (int b = 0; b < 4; b++) if (strb[b]) old[8*b+:8] = wdata[8*b+:8];
      return old;
    endfunction

    static function bit [31:0] strobe_mask(bit [3:0] strb);
      return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    endfunction

    // Store clear event of a commit or flush. While a slot of the context may
    // or may not be released yet, the store is emptied now and the next job
    // may carry the mark; both give the same store, because the jobs left
    // have no load that can still validate a slot.
    function void clear_event(int c, longint cycle);
      int state;
      state = ctx_state(c, cycle);
      if (state == 2) begin
        clear_pending[c] = 1;
      end else begin
        store[c].empty();
        if (state == 1 && !clear_pending[c]) begin
          clear_pending[c]  = 1;
          pending_unsure[c] = 1;
        end
      end
    endfunction

    function void abort(int c, longint cycle);
      bpb_abort_cmd cmd;
      cmd = new();
      cmd.id = next_abort++;
      cmd.ctx = c;
      cmd.write_cycle = cycle;
      cmd.busy_at_write = (now != null) && now.dec_busy;
      for (int i = 0; i < ctx_jobs[c].size(); i++) begin
        bpb_model_job job;
        job = ctx_jobs[c][i];
        if (job.abort_id >= 0) continue;
        job.abort_id = cmd.id;
        if (!job.tlast_seen || job.tlast_cycle >= cycle) job.must_abort = 1;
        cmd.size++;
      end
      cmd.left = cmd.size;
      aborts[cmd.id] = cmd;
      abort_log.push_back(cmd);
      abort_fired[cmd.id] = 0;
      if (streaming != null && streaming.ctx == c) stream_checks = 0;
    endfunction

    // ABORT_DONE is set when the last ABORTED record of a command leaves, or
    // NO_JOB_LAG cycles after the write when the command ended no job. With
    // jobs in flight the ports do not show whether their records were queued
    // already, so the bit is open until every job of the command has left. A
    // clear in that window leaves it open until the next clear.
    function void close_aborts(longint cycle, bit aborted_now[int]);
      int done[$];
      foreach (aborts[i]) begin
        bpb_abort_cmd cmd;
        cmd = aborts[i];
        if (cmd.closed || cmd.left > 0) continue;
        if (cmd.aborted == 0 && cycle < cmd.write_cycle + longint'(NO_JOB_LAG)) continue;
        cmd.closed = 1;
        cmd.close_cycle = cycle;
        irq_status[`BPB_IRQ_ABORT_DONE] = 1;
        if (aborted_now.exists(cmd.id) || !cmd.status_cleared) begin
          irq_unsure[`BPB_IRQ_ABORT_DONE] = 0;
        end else begin
          irq_unsure[`BPB_IRQ_ABORT_DONE] = 1;
        end
        done.push_back(cmd.id);
      end
      foreach (done[i]) begin
        aborts.delete(done[i]);
        abort_fired.delete(done[i]);
      end
    endfunction

    function void write_reg(bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb, longint cycle);
      bit [11:0] a;
      bit [31:0] m;
      bit [5:0] off;
      int c;
      a = {addr[11:2], 2'b00};
      m = strobe_mask(strb);
      c = ctx_of(a, off);
      if (c >= 0) begin
        case (off)
          `BPB_CTX_CFG:
          shadow[c] = cfg_from_word(shadow[c], merge(cfg_word(shadow[c]), wdata, strb));
          `BPB_CTX_NU: shadow[c].nu = 8'(merge({24'b0, shadow[c].nu}, wdata, strb));
          `BPB_CTX_KMASK: shadow[c].kmask = merge(shadow[c].kmask, wdata, strb);
          `BPB_CTX_KVAL: shadow[c].kval = merge(shadow[c].kval, wdata, strb);
          `BPB_CTX_CMD: begin
            bit [2:0] cmd;
            cmd = wdata[2:0] & m[2:0];
            if (cmd[`BPB_CMD_ABORT]) abort(c, cycle);
            if (cmd[`BPB_CMD_COMMIT]) begin
              if (cfg_valid(shadow[c])) begin
                active[c] = shadow[c];
                gen[c] = (gen[c] + 1) % 16;
                ref_valid[c] = 0;
                clear_event(c, cycle);
              end else begin
                commit_err[c] = 1;
                irq_status[`BPB_IRQ_COMMIT_ERR] = 1;
              end
            end
            if (cmd[`BPB_CMD_FLUSH]) clear_event(c, cycle);
          end
          default: ;
        endcase
        return;
      end
      case (a)
        `BPB_REG_IRQ_STATUS: begin
          irq_status &= ~(wdata[3:0] & m[3:0]);
          irq_unsure &= ~(wdata[3:0] & m[3:0]);
          if (wdata[`BPB_IRQ_ABORT_DONE] && m[`BPB_IRQ_ABORT_DONE]) begin
            foreach (aborts[i]) if (!aborts[i].closed) aborts[i].status_cleared = 1;
          end
        end
        `BPB_REG_IRQ_ENABLE: irq_enable = 4'(merge({28'b0, irq_enable}, wdata, strb));
        `BPB_REG_COMMIT_ERR: commit_err &= ~(wdata[7:0] & m[7:0]);
        `BPB_REG_CNT_CTRL: if (wdata[0] && strb[0]) for (int i = 0; i < 6; i++) counters[i] = 0;
        default: ;
      endcase
    endfunction

    // First beat: configuration snapshot, known-SFN advance, clear mark
    function bpb_model_job accept(int c, int tag, longint cycle);
      bpb_model_job job;
      job = new();
      job.id = next_id++;
      job.ctx = c;
      job.tag = tag;
      job.gen = gen[c];
      job.cfg = active[c];
      job.accept_cycle = cycle;
      if (!ref_valid[c]) begin
        ref_valid[c] = 1;
        ref_tag[c]   = tag;
      end
      advance_known(active[c].kmask, active[c].kval, (tag - ref_tag[c] + 512) % 512, job.kmask,
                    job.kval);
      job.clear_mark = clear_pending[c];
      clear_pending[c] = 0;
      pending_unsure[c] = 0;
      ctx_jobs[c].push_back(job);
      all_jobs.push_back(job);
      owners.push_back(job);
      slots_owned++;
      accepted++;
      return job;
    endfunction

    function void beat(bit [47:0] tdata, bit [11:0] tuser, bit tlast, longint cycle);
      bpb_model_job job;
      if (streaming == null) begin
        job = accept(
            int'(tuser[`BPB_TUSER_CTX_MSB:`BPB_TUSER_CTX_LSB]),
            int'(tuser[`BPB_TUSER_TAG_MSB:`BPB_TUSER_TAG_LSB]),
            cycle
        );
        streaming = job;
        stream_tuser = tuser;
        stream_checks = 1;
      end
      job = streaming;
      if (stream_checks) begin
        if (tuser != stream_tuser) job.malformed = 1;
        if (tlast && job.beat_count < BEATS - 1) job.malformed = 1;
        if (!tlast && job.beat_count == BEATS - 1) job.malformed = 1;
      end
      if (job.beat_count < BEATS) job.beats[job.beat_count] = tdata;
      job.beat_count++;
      if (tlast) begin
        job.tlast_seen = 1;
        job.tlast_cycle = cycle;
        streaming = null;
        release_check(job, cycle);
      end
    endfunction

    // A record left: match it to the oldest job of its context
    function bpb_model_job record(bpb_rec_t rec, longint cycle, output int aborted_cmd);
      int c, status;
      bpb_model_job job;
      aborted_cmd = -1;
      c = int'(rec[`BPB_REC_CTX]);
      status = int'(rec[`BPB_REC_STATUS]);
      if (ctx_jobs[c].size() == 0) begin
        error($sformatf(
              "cycle %0d: record with no job in flight for ctx %0d: %s", cycle, c, record_text(rec)
              ));
        return null;
      end
      job = ctx_jobs[c].pop_front();
      job.ended = 1;
      job.seen = rec;
      job.record_cycle = cycle;

      // Jobs that no abort touched leave in acceptance order
      if (check_global_order && job.abort_id < 0) begin
        foreach (all_jobs[i]) begin
          if (all_jobs[i] == job) break;
          if (!all_jobs[i].ended && all_jobs[i].abort_id < 0) begin
            error($sformatf(
                  "cycle %0d: %s left before the older %s", cycle, job.text(), all_jobs[i].text()));
            break;
          end
        end
      end
      foreach (all_jobs[i]) begin
        if (all_jobs[i] == job) begin
          all_jobs.delete(i);
          break;
        end
      end

      if (status == END_ABORTED && job.abort_id >= 0) begin
        job.expected = record_head(END_ABORTED, job.ctx, job.tag, job.gen);
        if (job.clear_mark) store[c].empty();
        store[c].valid[job.tag%4] = 0;
        abort_fired[job.abort_id] = 1;
      end else if (job.must_abort) begin
        job.expected = record_head(END_ABORTED, job.ctx, job.tag, job.gen);
      end else if (job.abort_id >= 0 && abort_fired[job.abort_id]) begin
        job.expected = record_head(END_ABORTED, job.ctx, job.tag, job.gen);
      end else begin
        job.expected = dec.run(job, store[c]);
      end
      job.predicted = 1;
      if (job.expected != rec) begin
        string note;
        note = "";
        if (job.abort_id >= 0) begin
          note = $sformatf(", abort command %0d", job.abort_id);
          if (job.must_abort) note = {note, " while streaming"};
          if (abort_fired[job.abort_id]) note = {note, " after an ABORTED record of it"};
          note = {
            note, $sformatf(", %0d beats, tlast at cycle %0d", job.beat_count, job.tlast_cycle)
          };
        end
        error($sformatf(
              "cycle %0d: %s%s\n  expected %s\n  seen     %s",
              cycle,
              job.text(),
              note,
              record_text(
                  job.expected
              ),
              record_text(
                  rec
              )
              ));
      end

      if (job.abort_id >= 0) begin
        bpb_abort_cmd cmd;
        cmd = aborts[job.abort_id];
        cmd.left--;
        if (status == END_ABORTED) begin
          cmd.aborted++;
          cmd.last_aborted_cycle = cycle;
          aborted_cmd = cmd.id;
        end
      end
      release_check(job, cycle);
      if (status >= 1 && status <= 5) endings[status] += 1;
      finished.push_back(job);
      return job;
    endfunction

    // One clock edge, in the order the specification gives for requests that meet
    function bpb_model_job step(bpb_edge e);
      bit [31:0] exp_data, mask;
      bit exp_err, first;
      bit aborted_now[int];
      int status, aborted_cmd;
      bpb_model_job job;
      bpb_reg_image older;

      now = e;
      older = img_old;
      img_old = img_new;
      img_new = older;
      capture(img_new);

      // Decoder step and backpressure of the open abort commands
      foreach (aborts[i]) begin
        bpb_abort_cmd cmd;
        cmd = aborts[i];
        if (cmd.closed) continue;
        if (cmd.busy_at_write && cmd.step_end_cycle < 0 && !e.dec_busy)
          cmd.step_end_cycle = e.cycle;
        if (e.m_valid && !e.m_ready) cmd.backpressured = 1;
      end

      if (e.apb) begin
        if (e.apb_write) begin
          exp_err = !writable(e.paddr);
          if (e.pslverr != exp_err)
            error($sformatf(
                  "cycle %0d: write of %03h pslverr %0d, expected %0d",
                  e.cycle,
                  e.paddr,
                  e.pslverr,
                  exp_err
                  ));
        end else begin
          read_reg(img_old, e.paddr, exp_data, exp_err, mask);
          if (e.pslverr != exp_err || ((e.prdata ^ exp_data) & mask) != 0)
            error($sformatf(
                  "cycle %0d: read of %03h gave %08h pslverr %0d, expected %08h (mask %08h) pslverr %0d",
                  e.cycle,
                  e.paddr,
                  e.prdata,
                  e.pslverr,
                  exp_data,
                  mask,
                  exp_err
                  ));
          if ({e.paddr[11:2], 2'b00} == `BPB_REG_BUSY) begin
            bit [7:0] sure, open;
            int low, high, shown;
            busy_bounds(e.cycle, sure, open, low, high);
            shown = $countones(e.prdata[11:8]);
            if (shown < low || shown > high)
              error($sformatf(
                    "cycle %0d: BUSY shows %0d owned slots, expected %0d to %0d",
                    e.cycle,
                    shown,
                    low,
                    high
                    ));
          end
        end
      end

      // With every slot owned no first beat may be taken
      if (e.tready && streaming == null && slots_owned >= NUM_SLOTS)
        error($sformatf("cycle %0d: s_axis_tready high with all %0d slots owned", e.cycle, NUM_SLOTS
              ));

      // A beat and a record of the edge act before its command
      first = e.beat && (streaming == null);
      if (e.beat) beat(e.tdata, e.tuser, e.tlast, e.cycle);
      job = null;
      status = 0;
      if (e.record) begin
        job = record(e.rec, e.cycle, aborted_cmd);
        status = int'(e.rec[`BPB_REC_STATUS]);
        if (aborted_cmd >= 0) aborted_now[aborted_cmd] = 1;
      end

      // Clears of the write come before the increments of the edge
      if (e.apb && e.apb_write && writable(e.paddr)) write_reg(e.paddr, e.pwdata, e.pstrb, e.cycle);
      if (first) counters[0] += 1;
      if (e.record) begin
        if (status >= 1 && status <= 5) counters[status] += 1;
        irq_status[`BPB_IRQ_RECORD] = 1;
        if (status == END_MALFORMED) irq_status[`BPB_IRQ_MALFORMED] = 1;
      end
      close_aborts(e.cycle, aborted_now);

      // Jobs whose slot is surely free by now
      for (int i = owners.size() - 1; i >= 0; i--)
      if (slot_state(owners[i], e.cycle) == 0) owners.delete(i);
      return job;
    endfunction
  endclass

endpackage
