// Reference model of the PBCH payload chain for the mask and post testbenches

// Integers that index tables use only their low bits, and the class is named
// for what it models.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */

package pbch_ref_pkg;

  localparam int N = 512;
  localparam int K = 56;
  localparam int A = 32;
  localparam int CRC_W = 24;
  localparam int NC = 1600;
  localparam int SFN_W = 10;

  // Lmax codes of the configuration
  localparam int LMAX_4 = 0;
  localparam int LMAX_8 = 1;
  localparam int LMAX_64 = 2;

  // TS 38.212 Table 7.1.1-1
  localparam int PATTERN[A] = '{
      16, 23, 18, 17, 8, 30, 10, 6, 24, 7, 0, 5, 3, 2, 1, 4,
      9, 11, 12, 13, 14, 15, 19, 20, 21, 22, 25, 26, 27, 28, 29, 31
  };

  // Input interleaver for K = 56 as the specification lists it, identity from
  // k = 35 on
  localparam int PI_HEAD_N = 35;
  localparam int PI_HEAD[PI_HEAD_N] = '{
      0, 2, 3, 5, 7, 10, 11, 12, 14, 15, 18, 19, 21, 24, 26, 30, 31, 32,
      1, 4, 6, 8, 13, 16, 20, 22, 25, 27, 33, 9, 17, 23, 28, 34, 29
  };

  // Information positions as the specification lists them
  localparam int INFO[K] = '{
      247, 253, 254, 255, 367, 375, 379, 381, 382, 383, 415, 431, 439, 441,
      443, 444, 445, 446, 447, 463, 469, 470, 471, 473, 474, 475, 476, 477,
      478, 479, 483, 485, 486, 487, 489, 490, 491, 492, 493, 494, 495, 497,
      498, 499, 500, 501, 502, 503, 504, 505, 506, 507, 508, 509, 510, 511
  };

  // CRC-24C generator without its D^24 term
  localparam bit [CRC_W-1:0] CRC24C_POLY = 24'hB2_B117;

  class pbch_ref;

    static bit [N-1:0] g_row[K];
    static bit rows_built = 1'b0;

    static function int pi(int k);
      return (k < PI_HEAD_N) ? PI_HEAD[k] : k;
    endfunction

    // Where payload bit i lands after the interleaving of TS 38.212 7.1.1
    static function int payload_position(int i);
      int j_sfn = 0;
      int j_other = 14;
      int j_ssb = 11;
      for (int n = 0; n < A; n++) begin
        int j;
        if ((n >= 1 && n <= 6) || (n >= 24 && n <= 27)) begin
          j = j_sfn;
          j_sfn++;
        end else if (n == 28) begin
          j = 10;
        end else if (n >= 29) begin
          j = j_ssb;
          j_ssb++;
        end else begin
          j = j_other;
          j_other++;
        end
        if (n == i) return PATTERN[j];
      end
      return -1;
    endfunction

    static function bit [A-1:0] interleave(bit [A-1:0] payload);
      bit [A-1:0] block = '0;
      for (int i = 0; i < A; i++) block[payload_position(i)] = payload[i];
      return block;
    endfunction

    static function bit [A-1:0] deinterleave(bit [A-1:0] block);
      bit [A-1:0] payload;
      for (int i = 0; i < A; i++) payload[i] = block[payload_position(i)];
      return payload;
    endfunction

    // TS 38.211 section 5.2.1
    static function void gold(int c_init, int length, ref bit seq[]);
      bit x1[];
      bit x2[];
      int total = NC + length + 31;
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
      seq = new[length];
      for (int n = 0; n < length; n++) seq[n] = x1[n+NC] ^ x2[n+NC];
    endfunction

    static function bit unscrambled(int position, int lmax);
      if (position == PATTERN[7] || position == PATTERN[8] || position == PATTERN[10]) return 1'b1;
      if (lmax == LMAX_64 && (position == PATTERN[11] || position == PATTERN[12] ||
                              position == PATTERN[13]))
        return 1'b1;
      return 1'b0;
    endfunction

    // First scrambling sequence s of TS 38.212 section 7.1.2
    static function bit [A-1:0] first_scrambling(int cell_id, int lmax, int v);
      bit seq[];
      bit [A-1:0] s = '0;
      int m = (lmax == LMAX_64) ? A - 6 : A - 3;
      int j = 0;
      gold(cell_id, 4 * A, seq);
      for (int i = 0; i < A; i++) begin
        if (!unscrambled(i, lmax)) begin
          s[i] = seq[j+v*m];
          j++;
        end
      end
      return s;
    endfunction

    // Parity bits p0 to p23 of TS 38.212 section 5.1, register starting at 0
    static function bit [CRC_W-1:0] crc24c(bit [A-1:0] block);
      bit [CRC_W-1:0] state = '0;
      bit [CRC_W-1:0] parity;
      for (int i = 0; i < A; i++) begin
        bit feedback = block[i] ^ state[CRC_W-1];
        state = state << 1;
        if (feedback) state = state ^ CRC24C_POLY;
      end
      for (int t = 0; t < CRC_W; t++) parity[t] = state[CRC_W-1-t];
      return parity;
    endfunction

    // Block c of a payload: interleave, scramble with its own v, append CRC
    static function bit [K-1:0] block_of(bit [A-1:0] payload, int cell_id, int lmax);
      bit [A-1:0] a_prime = interleave(payload);
      int v = 2 * a_prime[PATTERN[7]] + a_prime[PATTERN[8]];
      bit [A-1:0] c = a_prime ^ first_scrambling(cell_id, lmax, v);
      return {crc24c(c), c};
    endfunction

    static function bit [K-1:0] interleave_input(bit [K-1:0] c);
      bit [K-1:0] c_prime;
      for (int k = 0; k < K; k++) c_prime[k] = c[pi(k)];
      return c_prime;
    endfunction

    static function bit [K-1:0] deinterleave_input(bit [K-1:0] c_prime);
      bit [K-1:0] c;
      for (int k = 0; k < K; k++) c[pi(k)] = c_prime[k];
      return c;
    endfunction

    // Row I(k) of G_512: x_j gets u_i when the bits of j are a subset of i
    static function void build_rows();
      for (int k = 0; k < K; k++) begin
        for (int j = 0; j < N; j++) g_row[k][j] = ((INFO[k] & j) == j);
      end
      rows_built = 1'b1;
    endfunction

    static function bit [N-1:0] polar_encode(bit [K-1:0] c);
      bit [K-1:0] c_prime = interleave_input(c);
      bit [N-1:0] x = '0;
      if (!rows_built) build_rows();
      for (int k = 0; k < K; k++) if (c_prime[k]) x = x ^ g_row[k];
      return x;
    endfunction

    static function bit [N-1:0] encode(bit [A-1:0] payload, int cell_id, int lmax);
      return polar_encode(block_of(payload, cell_id, lmax));
    endfunction

    // SFN bits 9 to 0 of a payload and back
    static function bit [SFN_W-1:0] sfn_of(bit [A-1:0] payload);
      bit [SFN_W-1:0] sfn;
      for (int b = 0; b < 6; b++) sfn[9-b] = payload[1+b];
      for (int b = 0; b < 4; b++) sfn[3-b] = payload[24+b];
      return sfn;
    endfunction

    static function bit [A-1:0] with_sfn(bit [A-1:0] payload, bit [SFN_W-1:0] sfn);
      for (int b = 0; b < 6; b++) payload[1+b] = sfn[9-b];
      for (int b = 0; b < 4; b++) payload[24+b] = sfn[3-b];
      return payload;
    endfunction

    // A current SFN fits hypothesis (x, k) of span S when the oldest period,
    // 2S frames earlier, has SFN bits 3 to 1 equal to x and k of its bits 9
    // to 4 differ from the current ones.
    static function bit sfn_fits(bit [SFN_W-1:0] sfn, int span, int x, int k);
      bit [SFN_W-1:0] oldest = sfn - SFN_W'(2 * span);
      return int'(oldest[3:1]) == x && $countones(oldest[9:4] ^ sfn[9:4]) == k;
    endfunction

    static function bit sfn_known_ok(bit [SFN_W-1:0] sfn, bit [A-1:0] kmask, bit [A-1:0] kval);
      bit [SFN_W-1:0] known_mask = sfn_of(kmask);
      bit [SFN_W-1:0] known_value = sfn_of(kval);
      return ((sfn ^ known_value) & known_mask) == '0;
    endfunction

    // A hypothesis survives when some current SFN fits it and the known bits.
    static function bit hypothesis_alive(int span, int x, int k, bit [A-1:0] kmask,
                                         bit [A-1:0] kval);
      for (int sfn = 0; sfn < 1024; sfn++) begin
        if (sfn_fits(SFN_W'(sfn), span, x, k) && sfn_known_ok(SFN_W'(sfn), kmask, kval)) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Some current SFN of hypothesis (x, k), drawn at random
    static function bit [SFN_W-1:0] sfn_for(int span, int x, int k);
      int start = $urandom_range(1023);
      for (int n = 0; n < 1024; n++) begin
        bit [SFN_W-1:0] sfn = SFN_W'(start + n);
        if (sfn_fits(sfn, span, x, k)) return sfn;
      end
      $fatal(1, "pbch_ref: no SFN fits span %0d, x %0d, k %0d", span, x, k);
      return '0;
    endfunction

    // Record bits 127:56 of a decoded payload
    static function bit [127:56] record_fields(bit [A-1:0] payload, int nu, int lmax);
      bit [127:0] record = '0;
      bit [SFN_W-1:0] sfn = sfn_of(payload);
      record[56] = payload[21];
      record[57] = payload[22];
      record[58] = payload[23];
      record[73:64] = sfn;
      record[74] = payload[28];
      if (lmax == LMAX_64) record[80:75] = {payload[29], payload[30], payload[31], nu[2:0]};
      else if (lmax == LMAX_8) record[80:75] = {3'd0, nu[2:0]};
      else record[80:75] = {4'd0, nu[1:0]};
      record[81] = (lmax != LMAX_64) && payload[29];
      record[82] = payload[7];
      record[86:83] = {payload[8], payload[9], payload[10], payload[11]};
      record[87] = payload[12];
      for (int b = 0; b < 8; b++) record[95-b] = payload[13+b];
      record[127:96] = payload;
      return record[127:56];
    endfunction

  endclass

endpackage

/* verilator lint_on DECLFILENAME */
/* verilator lint_on UNUSEDSIGNAL */
