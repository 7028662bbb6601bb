// Transaction-level model of bss_top: candidates and their records, bit for bit

package bss_model_pkg;

  `include "bss_defs.vh"
  `include "bss_tables.vh"

  // Configuration in force for one sample, with its generation
  typedef struct {
    bit enable;
    int lmax;
    int mask;
    int window;
    int advance;
    longint t_pss;
    longint t_sss;
    longint t_dmrs;
    int gen;
  } bss_cfg_t;

  function automatic bss_cfg_t cfg_from_regs(bit [31:0] cfg, bit [31:0] t_pss, bit [31:0] t_sss,
                                             bit [31:0] t_dmrs, int gen);
    bss_cfg_t c;
    c.enable = cfg[`BSS_CFGR_ENABLE];
    c.lmax = int'(cfg[`BSS_CFGR_LMAX]);
    c.mask = int'(cfg[`BSS_CFGR_NID2_MASK]);
    c.window = int'(cfg[`BSS_CFGR_WINDOW]);
    c.advance = int'(cfg[`BSS_CFGR_ADVANCE]);
    c.t_pss = longint'(t_pss[15:0]);
    c.t_sss = longint'(t_sss[15:0]);
    c.t_dmrs = longint'(t_dmrs[15:0]);
    c.gen = gen & 15;
    return c;
  endfunction

  // One PSS report
  typedef struct {
    int nid2;
    longint lag;
    longint report;
    bit [31:0] timing;
    int coarse;
    longint metric;
    longint energy;
    bss_cfg_t cfg;
    int tag;
    bit trunc;
  } bss_cand_t;

  // Fields of one record before packing
  typedef struct {
    int status;
    int n_hf;
    int nid1;
    int nid;
    int ibar;
    int issb;
    int fine;
    longint sss_metric;
    longint sss_norm;
    longint sss_power;
    longint sss_coh;
    longint dmrs_best;
    longint dmrs_second;
  } bss_result_t;

  typedef struct {
    bit [127:0] beat0;
    bit [127:0] beat1;
  } bss_rec_t;

  // Arithmetic helpers
  function automatic longint sat(longint v, int bits);
    longint hi = (longint'(1) <<< (bits - 1)) - 1;
    longint lo = -(longint'(1) <<< (bits - 1));
    if (v > hi) return hi;
    if (v < lo) return lo;
    return v;
  endfunction

  function automatic bit [15:0] compress(longint unsigned v);
    int e = 0;
    while ((v >> e) >= 1024) e++;
    return {6'(e), 10'(v >> e)};
  endfunction

  function automatic int atan_step(int i);
    int table_atan[14] = '{8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};
    return table_atan[i];
  endfunction

  function automatic int cordic(longint x_in, longint y_in);
    longint x, y, xn, yn;
    int z, s;
    if (x_in == 0 && y_in == 0) return 0;
    s = 0;
    while ((x_in >>> s) < -8192 || (x_in >>> s) > 8191 || (y_in >>> s) < -8192 ||
           (y_in >>> s) > 8191)
      s++;
    x = x_in >>> s;
    y = y_in >>> s;
    z = 0;
    if (x < 0) begin
      x = -x;
      y = -y;
      z = -32768;
    end
    for (int i = 0; i < 14; i++) begin
      if (y >= 0) begin
        xn = x + (y >>> i);
        yn = y - (x >>> i);
        z += atan_step(i);
      end else begin
        xn = x - (y >>> i);
        yn = y + (x >>> i);
        z -= atan_step(i);
      end
      x = xn;
      y = yn;
    end
    return int'(16'(z) ^ 16'h8000) - 32768;
  endfunction

  function automatic int nco_sin(int idx);
    idx = idx & 1023;
    if (idx <= 256) return int'(signed'(bss_nco_sin(9'(idx))));
    if (idx < 512) return int'(signed'(bss_nco_sin(9'(512 - idx))));
    return -nco_sin(idx - 512);
  endfunction

  // Gold sequence of TS 38.211 5.2.1, first len bits after Nc
  function automatic void gold(int unsigned c_init, int len, ref bit c[]);
    bit x1[], x2[];
    int total = 1600 + len + 31;
    x1 = new[total];
    x2 = new[total];
    for (int n = 0; n < 31; n++) begin
      x1[n] = (n == 0);
      x2[n] = c_init[n];
    end
    for (int n = 0; n + 31 < total; n++) begin
      x1[n+31] = x1[n+3] ^ x1[n];
      x2[n+31] = x2[n+3] ^ x2[n+2] ^ x2[n+1] ^ x2[n];
    end
    c = new[len];
    for (int n = 0; n < len; n++) c[n] = x1[n+1600] ^ x2[n+1600];
  endfunction

  function automatic int unsigned dmrs_cinit(int nid, int ibar);
    return (1 << 11) * (ibar + 1) * (nid / 4 + 1) + (1 << 6) * (ibar + 1) + (nid % 4);
  endfunction

  // DMRS subcarrier and symbol of RE m
  function automatic void dmrs_re(int nid, int m, output int sym, output int k);
    int v = nid % 4;
    if (m < 60) begin
      sym = 1;
      k = 4 * m + v;
    end else if (m < 72) begin
      sym = 2;
      k = 4 * (m - 60) + v;
    end else if (m < 84) begin
      sym = 2;
      k = 4 * (m - 72 + 48) + v;
    end else begin
      sym = 3;
      k = 4 * (m - 84) + v;
    end
  endfunction

  function automatic int pss_d(int nid2, int n);
    bit [126:0] seq = bss_pss_seq(2'(nid2));
    return seq[n] ? -1 : 1;
  endfunction

  function automatic int sss_d(int nid1, int nid2, int n);
    bit [126:0] x0 = `BSS_SSS_X0;
    bit [126:0] x1 = `BSS_SSS_X1;
    int m0 = 15 * (nid1 / 112) + 5 * nid2;
    int m1 = nid1 % 112;
    return (x0[(n+m0)%127] ? -1 : 1) * (x1[(n+m1)%127] ? -1 : 1);
  endfunction

  class bss_model;
    // Accepted samples, indexed by sample index
    int x_re[$];
    int x_im[$];
    int y_re[$];
    int y_im[$];
    longint seg_first;
    int seg_tag;
    longint seg_starts[$];

    // Correlator taps
    int q_re[3][128];
    int q_im[3][128];

    // Peak searches
    bit open[3];
    longint best_lag[3];
    longint best_metric[3];
    longint best_energy[3];
    longint best_c1_re[3], best_c1_im[3], best_c2_re[3], best_c2_im[3];
    bss_cfg_t best_cfg[3];
    int best_tag[3];
    int prev_gen;
    longint prev_seg;

    // Reports in order, and those whose record can be computed
    bss_cand_t cands[$];
    int passes;

    function new();
      bit [767:0] taps;
      for (int u = 0; u < 3; u++) begin
        taps = bss_pss_taps(2'(u));
        for (int k = 0; k < 128; k++) begin
          q_re[u][k] = int'(signed'(taps[6*k+:3]));
          q_im[u][k] = int'(signed'(taps[6*k+3+:3]));
        end
      end
      reset();
    endfunction

    function void reset();
      x_re.delete();
      x_im.delete();
      y_re.delete();
      y_im.delete();
      seg_starts.delete();
      cands.delete();
      seg_first = 0;
      seg_tag = -1;
      prev_gen = -1;
      prev_seg = -1;
      passes = 0;
      foreach (open[u]) open[u] = 0;
    endfunction

    function longint count();
      return longint'(x_re.size());
    endfunction

    // One accepted sample with its tuser and the configuration of its generation
    function void add_sample(int i_in, int q_in, int tuser, bss_cfg_t cfg);
      longint n = count();
      if (n == 0 || tuser != seg_tag) begin
        seg_first = n;
        seg_tag = tuser;
        seg_starts.push_back(n);
        foreach (cands[c])
          if (!cands[c].trunc && 32'(n - wstart(cands[c])) <= 1077)
            cands[c].trunc = 1;
      end
      x_re.push_back(i_in);
      x_im.push_back(q_in);
      filter(n);
      lag(n, cfg);
    endfunction

    function void filter(longint n);
      int h[11] = '{2, 0, -45, 0, 299, 512, 299, 0, -45, 0, 2};
      longint acc_re = 0, acc_im = 0;
      for (int j = 0; j < 11; j++)
        if (n - j >= seg_first) begin
          acc_re += h[j] * x_re[n-j];
          acc_im += h[j] * x_im[n-j];
        end
      y_re.push_back(int'(sat((acc_re + 16384) >>> 15, 10)));
      y_im.push_back(int'(sat((acc_im + 16384) >>> 15, 10)));
    endfunction

    function void lag(longint n, bss_cfg_t cfg);
      longint c1_re[3], c1_im[3], c2_re[3], c2_im[3];
      longint energy = 0;
      bit settled = (n - seg_first >= 264);

      // Restart on a new segment or generation
      if (seg_first != prev_seg || cfg.gen != prev_gen) foreach (open[u]) open[u] = 0;
      prev_seg = seg_first;
      prev_gen = cfg.gen;
      if (!settled || !cfg.enable) return;

      // Half correlations and window energy
      for (int u = 0; u < 3; u++) begin
        c1_re[u] = 0;
        c1_im[u] = 0;
        c2_re[u] = 0;
        c2_im[u] = 0;
      end
      for (int k = 0; k < 128; k++) begin
        longint yr = y_re[n-254+2*k];
        longint yi = y_im[n-254+2*k];
        energy += yr * yr + yi * yi;
        for (int u = 0; u < 3; u++) begin
          longint re = yr * q_re[u][k] + yi * q_im[u][k];
          longint im = yi * q_re[u][k] - yr * q_im[u][k];
          if (k < 64) begin
            c1_re[u] += re;
            c1_im[u] += im;
          end else begin
            c2_re[u] += re;
            c2_im[u] += im;
          end
        end
      end

      // Detection test and peak search per sequence
      for (int u = 0; u < 3; u++) begin
        longint metric;
        bit pass;
        if (!cfg.mask[u]) continue;
        metric = c1_re[u] * c1_re[u] + c1_im[u] * c1_im[u] + c2_re[u] * c2_re[u] +
            c2_im[u] * c2_im[u];
        pass = energy >= 256 && 16 * metric > cfg.t_pss * energy;
        if (pass) passes++;
        if (pass && (!open[u] || metric > best_metric[u])) begin
          open[u] = 1;
          best_lag[u] = n;
          best_metric[u] = metric;
          best_energy[u] = energy;
          best_c1_re[u] = c1_re[u];
          best_c1_im[u] = c1_im[u];
          best_c2_re[u] = c2_re[u];
          best_c2_im[u] = c2_im[u];
          best_cfg[u] = cfg;
          best_tag[u] = seg_tag;
        end
        if (open[u] && n == best_lag[u] + cfg.window) begin
          bss_cand_t c;
          c.nid2 = u;
          c.lag = best_lag[u];
          c.report = n;
          c.timing = 32'(best_lag[u] - 259);
          c.coarse = cordic(best_c2_re[u] * best_c1_re[u] + best_c2_im[u] * best_c1_im[u],
                            best_c2_im[u] * best_c1_re[u] - best_c2_re[u] * best_c1_im[u]);
          c.metric = best_metric[u];
          c.energy = best_energy[u];
          c.cfg = best_cfg[u];
          c.tag = best_tag[u];
          c.trunc = 0;
          cands.push_back(c);
          open[u] = 0;
        end
      end
    endfunction

    // Window start and whether every sample of the job has arrived
    function longint wstart(bss_cand_t c);
      return longint'(signed'(c.timing)) - c.cfg.advance;
    endfunction

    function bit complete(bss_cand_t c);
      return c.trunc || count() > wstart(c) + 1077;
    endfunction

    // FFT of one symbol of a job, bins of the SSB subcarriers
    function void symbol(bss_cand_t c, int l, ref longint y_out_re[240], ref longint y_out_im[240]);
      longint z_re[256], z_im[256];
      longint w = wstart(c);
      longint ul = longint'(signed'(c.timing)) + 274 * l;
      int a = c.cfg.advance;

      // Window and NCO
      for (int i = 0; i < 256; i++) begin
        longint s = ul - a + ((i + a) % 256);
        longint xr = (s >= 0) ? x_re[s] : 0;
        longint xi = (s >= 0) ? x_im[s] : 0;
        longint phi = (longint'(c.coarse) * (s - w)) & ((longint'(1) << 23) - 1);
        int idx = int'(((phi + 4096) >> 13) & 1023);
        longint cs = nco_sin(idx + 256);
        longint sn = nco_sin(idx);
        z_re[i] = sat((xr * cs + xi * sn + 8192) >>> 14, 16);
        z_im[i] = sat((xi * cs - xr * sn + 8192) >>> 14, 16);
      end

      // Eight DIF stages
      for (int t = 0; t < 8; t++) begin
        int h = 128 >> t;
        for (int g = 0; g < 256; g += 2 * h)
          for (int j = 0; j < h; j++) begin
            longint ar = z_re[g+j], ai = z_im[g+j];
            longint br = z_re[g+j+h], bi = z_im[g+j+h];
            longint er = ar - br, ei = ai - bi;
            bit [31:0] tw = bss_twiddle(7'(j << t));
            longint wr = longint'(signed'(tw[15:0]));
            longint wi = longint'(signed'(tw[31:16]));
            z_re[g+j] = (ar + br + 1) >>> 1;
            z_im[g+j] = (ai + bi + 1) >>> 1;
            z_re[g+j+h] = (er * wr - ei * wi + 16384) >>> 15;
            z_im[g+j+h] = (er * wi + ei * wr + 16384) >>> 15;
          end
      end

      // Bin selection
      for (int k = 0; k < 240; k++) begin
        int bin = (k - 120) & 255;
        int pos = 0;
        for (int b = 0; b < 8; b++) pos |= ((bin >> b) & 1) << (7 - b);
        y_out_re[k] = sat(z_re[pos], 16);
        y_out_im[k] = sat(z_im[pos], 16);
      end
    endfunction

    // Back end of one job from its grid
    function bss_result_t detect(bss_cand_t c, ref longint g_re[4][240], ref longint g_im[4][240]);
      bss_result_t r;
      longint h_re[127], h_im[127], hs_re[127], hs_im[127], zr[127], zi[127];
      longint best_s = -1, a_best_re = 0, a_best_im = 0, norm = 0, power = 0, coh = 0;
      longint p_all[8];
      int best = 0, theta, nid, nid2 = c.nid2;
      r = '{default: 0};

      // SSS against every N_ID1
      for (int n = 0; n < 127; n++) begin
        h_re[n] = g_re[0][56+n] * pss_d(nid2, n);
        h_im[n] = g_im[0][56+n] * pss_d(nid2, n);
      end
      for (int n = 0; n < 127; n++) begin
        hs_re[n] = 0;
        hs_im[n] = 0;
        for (int j = -2; j <= 2; j++)
          if (n + j >= 0 && n + j <= 126) begin
            hs_re[n] += h_re[n+j];
            hs_im[n] += h_im[n+j];
          end
        zr[n] = sat((g_re[2][56+n] * hs_re[n] + g_im[2][56+n] * hs_im[n]) >>> 7, 16);
        zi[n] = sat((g_im[2][56+n] * hs_re[n] - g_re[2][56+n] * hs_im[n]) >>> 7, 16);
        norm += zr[n] * zr[n] + zi[n] * zi[n];
        power += g_re[2][56+n] * g_re[2][56+n] + g_im[2][56+n] * g_im[2][56+n];
      end
      for (int nid1 = 0; nid1 < 336; nid1++) begin
        longint ar = 0, ai = 0, s;
        for (int n = 0; n < 127; n++) begin
          int d = sss_d(nid1, nid2, n);
          ar += zr[n] * d;
          ai += zi[n] * d;
        end
        s = ar * ar + ai * ai;
        if (s > best_s) begin
          best_s = s;
          best = nid1;
          a_best_re = ar;
          a_best_im = ai;
        end
      end
      r.sss_metric = best_s;
      r.sss_norm = norm;
      r.sss_power = power;
      if (!((longint'(1) << 16) * best_s > c.cfg.t_sss * (127 * norm + 1))) begin
        r.status = `BSS_ST_NO_SSS;
        return r;
      end

      // Fine offset and coherent power
      r.nid1 = best;
      nid = 3 * best + nid2;
      r.nid = nid;
      theta = cordic(a_best_re, a_best_im);
      r.fine = int'((longint'(theta) * 15308 + 32768) >>> 16);
      for (int n = 0; n < 127; n++) begin
        int d = sss_d(best, nid2, n);
        h_re[n] = g_re[2][56+n] * d;
        h_im[n] = g_im[2][56+n] * d;
      end
      for (int n = 0; n < 127; n++) begin
        longint sr = 0, si = 0;
        for (int j = -2; j <= 2; j++)
          if (n + j >= 0 && n + j <= 126) begin
            sr += h_re[n+j];
            si += h_im[n+j];
          end
        coh += sr * sr + si * si;
      end
      r.sss_coh = coh;

      // DMRS against every i_bar
      begin
        longint dsum = 0, dnorm;
        int second;
        for (int m = 0; m < 144; m++) begin
          int sym, k;
          dmrs_re(nid, m, sym, k);
          dsum += g_re[sym][k] * g_re[sym][k] + g_im[sym][k] * g_im[sym][k];
        end
        dnorm = 8 * dsum + 1;
        for (int ib = 0; ib < 8; ib++) begin
          bit cs[];
          longint total = 0;
          gold(dmrs_cinit(nid, ib), 288, cs);
          for (int grp = 0; grp < 36; grp++) begin
            longint gr = 0, gi = 0;
            for (int m = 4 * grp; m < 4 * grp + 4; m++) begin
              int sym, k;
              longint av = cs[2*m] ? -1 : 1;
              longint bv = cs[2*m+1] ? -1 : 1;
              dmrs_re(nid, m, sym, k);
              gr += g_re[sym][k] * av + g_im[sym][k] * bv;
              gi += g_im[sym][k] * av - g_re[sym][k] * bv;
            end
            total += gr * gr + gi * gi;
          end
          p_all[ib] = total;
        end
        best = 0;
        for (int ib = 1; ib < 8; ib++) if (p_all[ib] > p_all[best]) best = ib;
        second = (best == 0) ? 1 : 0;
        for (int ib = 0; ib < 8; ib++)
          if (ib != best && p_all[ib] > p_all[second]) second = ib;
        r.dmrs_best = p_all[best];
        r.dmrs_second = p_all[second];
        if ($test$plusargs("show_dmrs"))
          $display("  model DMRS timing %0d: T_dmrs %0d P %p, D %0d, 2^16 P(best) %0d, T_dmrs D %0d", c.timing, c.cfg.t_dmrs,
                   p_all, dnorm, (longint'(1) << 16) * p_all[best], c.cfg.t_dmrs * dnorm);
        if (!((longint'(1) << 16) * p_all[best] > c.cfg.t_dmrs * dnorm &&
              8 * p_all[second] < 7 * p_all[best])) begin
          r.status = `BSS_ST_NO_DMRS;
          return r;
        end
        r.status = `BSS_ST_DETECTED;
        r.ibar = best;
        r.issb = (c.cfg.lmax == 0) ? best % 4 : best;
        r.n_hf = (c.cfg.lmax == 0) ? best / 4 : 0;
      end
      return r;
    endfunction

    // Result of a job that runs to its end
    function bss_result_t run_job(bss_cand_t c);
      longint g_re[4][240], g_im[4][240];
      longint col_re[240], col_im[240];
      bss_result_t r = '{default: 0};
      if (c.trunc) begin
        r.status = `BSS_ST_TRUNCATED;
        return r;
      end
      for (int l = 0; l < 4; l++) begin
        symbol(c, l, col_re, col_im);
        for (int k = 0; k < 240; k++) begin
          g_re[l][k] = col_re[k];
          g_im[l][k] = col_im[k];
        end
      end
      return detect(c, g_re, g_im);
    endfunction
  endclass

  // Record of a candidate with its number and result
  function automatic bss_rec_t pack_record(bss_cand_t c, int number, bss_result_t r);
    bss_rec_t rec;
    int st = r.status;
    rec.beat0 = '0;
    rec.beat1 = '0;
    rec.beat0[`BSS_REC_STATUS] = 3'(st);
    rec.beat0[`BSS_REC_GEN] = 4'(c.cfg.gen);
    rec.beat0[`BSS_REC_TAG] = 4'(c.tag);
    rec.beat0[`BSS_REC_LMAX] = 2'(c.cfg.lmax);
    rec.beat0[`BSS_REC_NID2] = 2'(c.nid2);
    rec.beat0[`BSS_REC_CAND_NUM] = 16'(number);
    rec.beat0[`BSS_REC_TIMING] = c.timing;
    rec.beat0[`BSS_REC_COARSE] = 16'(c.coarse);
    rec.beat1[`BSS_REC_PSS_METRIC] = compress(c.metric);
    rec.beat1[`BSS_REC_PSS_ENERGY] = compress(c.energy);
    if (st == `BSS_ST_NO_SSS || st == `BSS_ST_NO_DMRS || st == `BSS_ST_DETECTED) begin
      rec.beat1[`BSS_REC_SSS_METRIC] = compress(r.sss_metric);
      rec.beat1[`BSS_REC_SSS_NORM] = compress(r.sss_norm);
      rec.beat1[`BSS_REC_SSS_POWER] = compress(r.sss_power);
    end
    if (st == `BSS_ST_NO_DMRS || st == `BSS_ST_DETECTED) begin
      rec.beat0[`BSS_REC_NID1] = 9'(r.nid1);
      rec.beat0[`BSS_REC_NID] = 10'(r.nid);
      rec.beat0[`BSS_REC_FINE] = 16'(r.fine);
      rec.beat1[`BSS_REC_SSS_COH] = compress(r.sss_coh);
      rec.beat1[`BSS_REC_DMRS_BEST] = compress(r.dmrs_best);
      rec.beat1[`BSS_REC_DMRS_SECOND] = compress(r.dmrs_second);
    end
    if (st == `BSS_ST_DETECTED) begin
      rec.beat0[`BSS_REC_IBAR] = 3'(r.ibar);
      rec.beat0[`BSS_REC_ISSB] = 3'(r.issb);
      rec.beat0[`BSS_REC_NHF] = 1'(r.n_hf);
    end
    return rec;
  endfunction

  // Candidate fields only, for the endings that carry nothing else
  function automatic bss_rec_t short_record(bss_cand_t c, int number, int status);
    bss_result_t r = '{default: 0};
    r.status = status;
    return pack_record(c, number, r);
  endfunction

endpackage
