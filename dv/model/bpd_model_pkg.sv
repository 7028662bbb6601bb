// Transaction-level model of bpd_top above the decode of one job

package bpd_model_pkg;
  import bpd_model_dec_pkg::*;

  `include "bpd_defs.vh"

  // Ten configuration words of a context, word i in bits 32i + 31 : 32i
  typedef bit [319:0] bpd_cfg_t;

  localparam int CFG_WORDS = 10;

  // Writable bits of each configuration word
  function automatic bit [31:0] cfg_word_mask(int i);
    case (i)
      0: return 32'h0000_FFF7;
      5: return 32'h0000_000F;
      6, 8: return 32'h0000_0FF7;
      7, 9: return 32'h000F_FFFF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic bpd_cfg_t cfg_reset_value();
    bpd_cfg_t c = '0;
    c[`BPD_CFG_LSIZE] = `BPD_RST_LSIZE;
    c[`BPD_CFG_NCCE] = `BPD_RST_NCCE;
    return c;
  endfunction

  // Field access
  function automatic bit [31:0] cfg_word(bpd_cfg_t c, int i);
    return c[32*i+:32];
  endfunction

  function automatic bit cfg_enable(bpd_cfg_t c);
    return c[`BPD_CFG_ENABLE];
  endfunction

  function automatic int cfg_coreset(bpd_cfg_t c);
    return int'(c[2:1]);
  endfunction

  function automatic int cfg_lsize(bpd_cfg_t c);
    return int'(c[7:4]);
  endfunction

  function automatic int cfg_ncce(bpd_cfg_t c);
    return int'(c[15:8]);
  endfunction

  function automatic bit [15:0] cfg_nid(bpd_cfg_t c);
    return c[32+:16];
  endfunction

  function automatic bit [15:0] cfg_ue_rnti(bpd_cfg_t c);
    return c[48+:16];
  endfunction

  function automatic int cfg_size(bpd_cfg_t c, int i);
    return int'(c[64+8*i+:8]);
  endfunction

  function automatic bit [15:0] cfg_rnti(bpd_cfg_t c, int i);
    return c[96+16*i+:16];
  endfunction

  function automatic bit [3:0] cfg_rnti_en(bpd_cfg_t c);
    return c[160+:4];
  endfunction

  function automatic bit [31:0] cfg_set(bpd_cfg_t c, int s);
    return c[192+64*s+:32];
  endfunction

  function automatic int cfg_m(bpd_cfg_t c, int s, int al_code);
    return int'(c[224+64*s+4*al_code+:4]);
  endfunction

  function automatic bit [3:0] set_size_mask(bpd_cfg_t c, int s);
    bit [31:0] w = cfg_set(c, s);
    return w[`BPD_SETR_SIZE_MASK];
  endfunction

  function automatic bit [3:0] set_rnti_mask(bpd_cfg_t c, int s);
    bit [31:0] w = cfg_set(c, s);
    return w[`BPD_SETR_RNTI_MASK];
  endfunction

  // Builder for tests, one field at a time
  class bpd_ctx_cfg;
    bit enable = 1;
    int coreset = 0;
    int lsize = 8;
    int ncce = 16;
    bit [15:0] nid = 16'h0101;
    bit [15:0] ue_rnti = 16'h4601;
    int size[4] = '{40, 0, 0, 0};
    bit [15:0] rnti[4] = '{16'hFFFF, 16'h0000, 16'h0000, 16'h0000};
    bit [3:0] rnti_en = 4'b0001;
    bit set_en[2] = '{1, 0};
    bit set_ue[2] = '{0, 0};
    bit set_scramble[2] = '{0, 0};
    bit [3:0] set_sizes[2] = '{4'b0001, 4'b0001};
    bit [3:0] set_rntis[2] = '{4'b0001, 4'b0001};
    int m[2][5];

    function new();
      foreach (m[s, a]) m[s][a] = 0;
    endfunction

    function bpd_cfg_t pack();
      bpd_cfg_t c = '0;
      c[0] = enable;
      c[2:1] = 2'(coreset);
      c[7:4] = 4'(lsize);
      c[15:8] = 8'(ncce);
      c[32+:16] = nid;
      c[48+:16] = ue_rnti;
      for (int i = 0; i < 4; i++) c[64+8*i+:8] = 8'(size[i]);
      for (int i = 0; i < 4; i++) c[96+16*i+:16] = rnti[i];
      c[160+:4] = rnti_en;
      for (int s = 0; s < 2; s++) begin
        c[192+64*s] = set_en[s];
        c[192+64*s+1] = set_ue[s];
        c[192+64*s+2] = set_scramble[s];
        c[192+64*s+4+:4] = set_sizes[s];
        c[192+64*s+8+:4] = set_rntis[s];
        for (int a = 0; a < 5; a++) c[224+64*s+4*a+:4] = 4'(m[s][a]);
      end
      return c;
    endfunction

    function bpd_ctx_cfg copy();
      copy = new();
      copy.enable = enable;
      copy.coreset = coreset;
      copy.lsize = lsize;
      copy.ncce = ncce;
      copy.nid = nid;
      copy.ue_rnti = ue_rnti;
      copy.size = size;
      copy.rnti = rnti;
      copy.rnti_en = rnti_en;
      copy.set_en = set_en;
      copy.set_ue = set_ue;
      copy.set_scramble = set_scramble;
      copy.set_sizes = set_sizes;
      copy.set_rntis = set_rntis;
      copy.m = m;
    endfunction
  endclass

  // Commit check, lowest reason first
  function automatic int commit_check(bpd_cfg_t c);
    bit range_bad = 0, size_bad = 0, al_bad = 0, rnti_bad = 0, ue_bad = 0;
    int jobs = 0;
    int ncce = cfg_ncce(c);

    if (cfg_lsize(c) < 1 || cfg_lsize(c) > 8 || ncce < 1 || ncce > 135 || cfg_coreset(c) == 3)
      range_bad = 1;
    for (int i = 0; i < 4; i++)
      if (cfg_size(c, i) != 0 && (cfg_size(c, i) < 12 || cfg_size(c, i) > 140)) size_bad = 1;
    for (int s = 0; s < 2; s++) begin
      bit [31:0] w = cfg_set(c, s);
      if (!w[`BPD_SETR_ENABLE]) continue;
      for (int a = 0; a < 5; a++) begin
        int m = cfg_m(c, s, a);
        if (m > 8) range_bad = 1;
        if (m > 0 && (1 << a) > ncce) al_bad = 1;
        for (int i = 0; i < 4; i++)
          if (w[4+i] && cfg_size(c, i) != 0 && cfg_size(c, i) + 24 <= 108 * (1 << a)) jobs += m;
      end
      if ((w[`BPD_SETR_RNTI_MASK] & cfg_rnti_en(c)) == 0) rnti_bad = 1;
      if (w[`BPD_SETR_UE] && cfg_ue_rnti(c) == 0) ue_bad = 1;
    end

    if (range_bad) return `BPD_CERR_RANGE;
    if (size_bad) return `BPD_CERR_SIZE;
    if (al_bad) return `BPD_CERR_AL;
    if (rnti_bad) return `BPD_CERR_RNTI;
    if (ue_bad) return `BPD_CERR_UE_RNTI;
    if (jobs > 64) return `BPD_CERR_JOBS;
    return `BPD_CERR_NONE;
  endfunction

  // Y(n_s) of TS 38.213 section 10.1
  function automatic longint hash_y(bit [15:0] ue_rnti, int coreset, int slotnum);
    longint y = longint'(ue_rnti);
    longint ap = (coreset == 0) ? 39827 : (coreset == 1) ? 39829 : 39839;
    for (int n = 0; n <= slotnum; n++) y = (ap * y) % 65537;
    return y;
  endfunction

  function automatic int first_cce(longint y, int al, int m, int big_m, int ncce);
    int per = ncce / al;
    if (per == 0) return 0;
    return al * int'((y + longint'((m * ncce) / (al * big_m))) % per);
  endfunction

  typedef struct {
    int f;
    int al_code;
    int set;
    int m;
    int size_idx;
    int a;
    bit [30:0] cinit;
    bit [3:0] mask;
  } bpd_job_t;

  // Jobs of one occasion, with the counts after every pair for aborted records
  class bpd_expansion;
    bpd_job_t jobs[$];
    int skipped;
    int merged;
    int pair_skipped[$];
    int pair_merged[$];
    int pair_jobs[$];

    function new(bpd_cfg_t c, int slotnum);
      int ncce = cfg_ncce(c);
      skipped = 0;
      merged = 0;
      pair_skipped.push_back(0);
      pair_merged.push_back(0);
      pair_jobs.push_back(0);
      for (int a = 4; a >= 0; a--) begin
        for (int s = 0; s < 2; s++) begin
          bit [31:0] w = cfg_set(c, s);
          int big_m = cfg_m(c, s, a);
          longint y;
          bit [15:0] scr_rnti;
          if (!w[`BPD_SETR_ENABLE] || big_m == 0) continue;
          y = w[`BPD_SETR_UE] ? hash_y(cfg_ue_rnti(c), cfg_coreset(c), slotnum) : 0;
          scr_rnti = w[`BPD_SETR_SCRAMBLE] ? cfg_ue_rnti(c) : 16'h0;
          for (int m = 0; m < big_m; m++) begin
            for (int i = 0; i < 4; i++) begin
              bpd_job_t job;
              int found = -1;
              if (!w[4+i] || cfg_size(c, i) == 0) continue;
              job.f = first_cce(y, 1 << a, m, big_m, ncce);
              job.al_code = a;
              job.set = s;
              job.m = m;
              job.size_idx = i;
              job.a = cfg_size(c, i);
              job.cinit = 31'((longint'(scr_rnti) << 16) + longint'(cfg_nid(c)));
              job.mask = w[`BPD_SETR_RNTI_MASK] & cfg_rnti_en(c);
              if (job.a + 24 > 108 * (1 << a)) skipped++;
              else begin
                foreach (jobs[j])
                  if (found < 0 && jobs[j].f == job.f && jobs[j].al_code == a &&
                      jobs[j].cinit == job.cinit && jobs[j].a == job.a)
                    found = j;
                if (found >= 0) begin
                  jobs[found].mask |= job.mask;
                  merged++;
                end else jobs.push_back(job);
              end
              pair_skipped.push_back(skipped);
              pair_merged.push_back(merged);
              pair_jobs.push_back(jobs.size());
            end
          end
        end
      end
    endfunction
  endclass

  // Record layouts
  function automatic bit [63:0] rec_header(bit [3:0] kind, int ctx, bit [3:0] gen, bit [3:0] tag,
                                           bit [7:0] slotnum);
    bit [63:0] h = '0;
    h[`BPD_REC_TYPE] = kind;
    h[`BPD_REC_CTX] = 3'(ctx);
    h[`BPD_REC_GEN] = gen;
    h[`BPD_REC_TAG] = tag;
    h[`BPD_REC_SLOTNUM] = slotnum;
    return h;
  endfunction

  function automatic bit [127:0] occ_record(bit [63:0] header, int status, int reason,
                                            int decoded, int skipped, int merged, int dets,
                                            int dups, int overflow);
    bit [127:0] r = '0;
    r[63:0] = header;
    r[`BPD_REC_TYPE] = `BPD_REC_OCCASION;
    r[`BPD_OCC_STATUS] = 2'(status);
    r[`BPD_OCC_MAL_REASON] = 3'(reason);
    r[`BPD_OCC_DECODED] = 7'(decoded);
    r[`BPD_OCC_SKIPPED] = 9'(skipped);
    r[`BPD_OCC_MERGED] = 9'(merged);
    r[`BPD_OCC_DETECTIONS] = 5'(dets);
    r[`BPD_OCC_DUPLICATES] = 7'(dups);
    r[`BPD_OCC_OVERFLOW] = 7'(overflow);
    return r;
  endfunction

  // One accepted occasion, as the ports showed it, with its expected records
  class bpd_occ;
    int id;
    int ctx;
    bit [3:0] gen;
    bit [3:0] tag;
    bit [7:0] slotnum;
    bit [14:0] tuser;
    bpd_cfg_t snap;
    longint first_cycle;
    longint last_cycle;

    // Framing
    int beats;
    int expected_beats;
    bit ended;
    bit tuser_bad;
    bit early;
    bit late;
    int reason;
    int llrs[$];

    // Abort
    bit aborted;
    bit aborted_streaming;
    bit must_abort;
    longint abort_cycle;
    bit abort_deadline;

    // Expectation
    bpd_expansion expansion;
    bit predicted;
    bit [255:0] det_expected[$];
    int det_job[$];
    int decoded;
    int dets;
    int dups;
    int overflow;
    int det_upto[$];
    int dup_upto[$];
    int ovf_upto[$];
    bit [127:0] occ_expected;

    // Progress inside the block, as the testbench's probe saw it
    int slot;
    int buffer;
    bit expanded;
    int issued;
    int loaded;
    int handed;
    int abort_phase;

    // Ledger
    int det_seen;
    longint det_cycle[$];
    bit closed;
    int status_seen;
    longint close_cycle;

    function bit [63:0] header(bit [3:0] kind);
      return rec_header(kind, ctx, gen, tag, slotnum);
    endfunction

    // Framing verdict at tlast
    function void finish_framing();
      if (!cfg_enable(snap)) reason = `BPD_MAL_DISABLED;
      else if (slotnum > 159) reason = `BPD_MAL_SLOTNUM;
      else if (tuser_bad) reason = `BPD_MAL_TUSER;
      else if (early) reason = `BPD_MAL_EARLY;
      else if (late) reason = `BPD_MAL_LATE;
      else reason = `BPD_MAL_NONE;
    endfunction

    // Jobs, decodes, retire, duplicates and overflow
    function void predict();
      bit [15:0] rntis[4];
      bit [255:0] reported[$];
      bit [139:0] rep_payload[$];
      int rep_a[$];
      bit [15:0] rep_rnti[$];
      predicted = 1;
      decoded = 0;
      dets = 0;
      dups = 0;
      overflow = 0;
      det_upto = '{0};
      dup_upto = '{0};
      ovf_upto = '{0};
      for (int i = 0; i < 4; i++) rntis[i] = cfg_rnti(snap, i);

      if (reason != 0) begin
        occ_expected = occ_record(header(`BPD_REC_OCCASION), `BPD_ST_MALFORMED, reason, 0, 0, 0,
                                  0, 0, 0);
        return;
      end

      foreach (expansion.jobs[j]) begin
        bpd_job_t job = expansion.jobs[j];
        int e = 108 * (1 << job.al_code);
        int s[] = new[e];
        bpd_dec_result_t res;
        foreach (s[i]) begin
          s[i] = llrs[108*job.f+i];
          if (s[i] < -31) s[i] = -31;
        end
        res = bpd_decode_job(s, job.a, 1 << job.al_code, job.cinit, cfg_lsize(snap), rntis,
                             job.mask);
        decoded++;
        if (res.detected) begin
          bit [15:0] value = rntis[res.rnti_idx];
          bit dup = 0;
          bit [139:0] payload = '0;
          for (int i = 0; i < job.a; i++) payload[i] = res.payload[i];
          foreach (rep_a[r])
            if (rep_a[r] == job.a && rep_rnti[r] == value && rep_payload[r] == payload) dup = 1;
          if (dup) dups++;
          else if (rep_a.size() >= 16) overflow++;
          else begin
            bit [255:0] rec = '0;
            rec[63:0] = header(`BPD_REC_DETECTION);
            rec[`BPD_DET_AL] = 3'(job.al_code);
            rec[`BPD_DET_CCE] = 8'(job.f);
            rec[`BPD_DET_SET] = 1'(job.set);
            rec[`BPD_DET_M] = 3'(job.m);
            rec[`BPD_DET_SIZE_IDX] = 2'(job.size_idx);
            rec[`BPD_DET_RNTI_IDX] = 2'(res.rnti_idx);
            rec[`BPD_DET_A] = 8'(job.a);
            rec[`BPD_DET_METRIC] = 12'(res.metric);
            rec[64+:140] = payload;
            rec[`BPD_DET_RNTI] = value;
            rep_a.push_back(job.a);
            rep_rnti.push_back(value);
            rep_payload.push_back(payload);
            det_expected.push_back(rec);
            det_job.push_back(j);
            dets++;
          end
        end
        det_upto.push_back(dets);
        dup_upto.push_back(dups);
        ovf_upto.push_back(overflow);
      end
      occ_expected = occ_record(header(`BPD_REC_OCCASION), `BPD_ST_COMPLETE, 0, decoded,
                                expansion.skipped, expansion.merged, dets, dups, overflow);
    endfunction

    // Counts that an ABORTED record may carry, empty string when allowed
    function string check_aborted(bit [127:0] rec);
      int f_decoded = int'(rec[`BPD_OCC_DECODED]);
      int f_skipped = int'(rec[`BPD_OCC_SKIPPED]);
      int f_merged = int'(rec[`BPD_OCC_MERGED]);
      int f_dets = int'(rec[`BPD_OCC_DETECTIONS]);
      int f_dups = int'(rec[`BPD_OCC_DUPLICATES]);
      int f_ovf = int'(rec[`BPD_OCC_OVERFLOW]);
      int pair = -1;
      bit [127:0] hdr_only = rec;

      hdr_only[127:64] = '0;
      if (hdr_only != occ_record(header(`BPD_REC_OCCASION), `BPD_ST_ABORTED, 0, 0, 0, 0, 0, 0, 0))
        return "header, status or reason of an ABORTED record";
      if (rec[127:108] != 0) return "unlisted bits set in an ABORTED record";
      if (f_dets != det_seen)
        return $sformatf("detections %0d but %0d detection records seen", f_dets, det_seen);

      // Search progress, any prefix of the pair order
      if (expansion == null) begin
        if (f_skipped != 0 || f_merged != 0) return "search counts with no search";
        pair = 0;
      end else
        foreach (expansion.pair_skipped[p])
          if (pair < 0 && expansion.pair_skipped[p] == f_skipped &&
              expansion.pair_merged[p] == f_merged && (f_decoded <= expansion.pair_jobs[p]))
            pair = p;
      if (pair < 0)
        return $sformatf("skipped %0d and merged %0d match no point of the search", f_skipped,
                         f_merged);

      // Retire progress, a prefix of the jobs
      if (!predicted || reason != 0) begin
        if (f_decoded != 0 || f_dups != 0 || f_ovf != 0) return "decode counts with no decode";
        return "";
      end
      if (f_decoded > decoded) return "more jobs decoded than the occasion has";
      if (det_upto[f_decoded] != f_dets || dup_upto[f_decoded] != f_dups ||
          ovf_upto[f_decoded] != f_ovf)
        return $sformatf(
            "decoded %0d needs detections %0d duplicates %0d overflow %0d",
            f_decoded,
            det_upto[f_decoded],
            dup_upto[f_decoded],
            ovf_upto[f_decoded]
        );
      return "";
    endfunction
  endclass

  // Registers, contexts and generations
  class bpd_model;
    bpd_cfg_t shadow[8];
    bpd_cfg_t active[8];
    bit [3:0] gen[8];
    bit status_err[8];
    bit [2:0] status_reason[8];
    bit [7:0] commit_err;
    bit [4:0] irq_enable;
    int commits_refused;

    function new();
      reset();
    endfunction

    function void reset();
      for (int c = 0; c < 8; c++) begin
        shadow[c] = cfg_reset_value();
        active[c] = cfg_reset_value();
        gen[c] = 0;
        status_err[c] = 0;
        status_reason[c] = 0;
      end
      commit_err = 0;
      irq_enable = 0;
    endfunction

    // Address decode
    static function bit mapped(bit [11:0] addr, output bit readable, output bit writable);
      bit [11:0] a = {addr[11:2], 2'b00};
      readable = 0;
      writable = 0;
      if (a <= 12'h018) begin
        readable = 1;
        writable = (a == 12'h008 || a == 12'h00C || a == 12'h010 || a == 12'h014);
        return 1;
      end
      if (a >= 12'h020 && a <= 12'h044) begin
        readable = 1;
        return 1;
      end
      if (a >= 12'h100 && a < 12'h500) begin
        bit [6:0] off = a[6:0];
        if (off <= 7'h24) begin
          readable = 1;
          writable = 1;
          return 1;
        end
        if (off == 7'h28) begin
          readable = 1;
          writable = 1;
          return 1;
        end
        if (off == 7'h2C || (off >= 7'h40 && off <= 7'h64)) begin
          readable = 1;
          return 1;
        end
      end
      return 0;
    endfunction

    // Expected read data; check_mask clears the bits that depend on timing
    function void read_expect(bit [11:0] addr, output bit [31:0] data, output bit [31:0] check_mask,
                              output bit err);
      bit rd, wr;
      bit [11:0] a = {addr[11:2], 2'b00};
      data = 0;
      check_mask = 32'hFFFF_FFFF;
      err = !mapped(addr, rd, wr);
      if (err) return;
      if (a < 12'h100) begin
        case (a)
          12'h000: data = `BPD_ID_VALUE;
          12'h004: data = `BPD_VERSION_VALUE;
          12'h00C: data = {27'b0, irq_enable};
          12'h010: data = {24'b0, commit_err};
          12'h014: data = 0;
          default: check_mask = 0;
        endcase
      end else begin
        int c = (a - 12'h100) >> 7;
        bit [6:0] off = a[6:0];
        if (off <= 7'h24) data = cfg_word(shadow[c], off >> 2);
        else if (off == 7'h28) data = 0;
        else if (off == 7'h2C) begin
          data = {21'b0, status_reason[c], 3'b0, status_err[c], gen[c]};
          check_mask = 32'hFFFF_EFFF;
        end else data = cfg_word(active[c], (off - 7'h40) >> 2);
      end
    endfunction

    // Register write; returns the commands for the scoreboard
    function void write(bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb, output bit err,
                        output int cmd_ctx, output bit do_commit, output bit do_abort,
                        output int refused_reason, output bit clear_counters,
                        output bit [4:0] irq_clear);
      bit rd, wr;
      bit [11:0] a = {addr[11:2], 2'b00};
      bit [31:0] bytes;
      for (int b = 0; b < 4; b++) bytes[8*b+:8] = strb[b] ? 8'hFF : 8'h00;
      cmd_ctx = -1;
      do_commit = 0;
      do_abort = 0;
      refused_reason = 0;
      clear_counters = 0;
      irq_clear = 0;
      err = !mapped(addr, rd, wr) || !wr;
      if (err) return;
      if (a < 12'h100) begin
        case (a)
          12'h008: irq_clear = wdata[4:0] & bytes[4:0];
          12'h00C: irq_enable = (irq_enable & ~bytes[4:0]) | (wdata[4:0] & bytes[4:0]);
          12'h010: commit_err &= ~(wdata[7:0] & bytes[7:0]);
          12'h014: clear_counters = wdata[0] & strb[0];
          default: ;
        endcase
      end else begin
        int c = (a - 12'h100) >> 7;
        bit [6:0] off = a[6:0];
        if (off <= 7'h24) begin
          int i = off >> 2;
          bit [31:0] keep = ~(bytes & cfg_word_mask(i));
          shadow[c][32*i+:32] = (shadow[c][32*i+:32] & keep) | (wdata & bytes & cfg_word_mask(i));
        end else if (strb[0]) begin
          cmd_ctx = c;
          do_abort = wdata[`BPD_CMD_ABORT];
          do_commit = wdata[`BPD_CMD_COMMIT];
          if (do_commit) begin
            refused_reason = commit_check(shadow[c]);
            if (refused_reason == 0) begin
              active[c] = shadow[c];
              gen[c] = gen[c] + 1;
              status_err[c] = 0;
              status_reason[c] = 0;
            end else begin
              status_err[c] = 1;
              status_reason[c] = 3'(refused_reason);
              commit_err[c] = 1;
              commits_refused++;
            end
          end
        end
      end
    endfunction
  endclass

endpackage
