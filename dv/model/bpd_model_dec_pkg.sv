// Bit-exact reference of the PDCCH decoding chain and its transmit side

package bpd_model_dec_pkg;

  typedef struct {
    bit detected;
    int rnti_idx;
    int metric;
    bit [139:0] payload;
  } bpd_dec_result_t;

  localparam int BPD_M_CRC_W = 24;
  localparam int BPD_M_K_MAX = 164;
  localparam int BPD_M_INT_MAX = 127;
  localparam int BPD_M_PM_MAX = 4095;
  localparam bit [24:0] BPD_M_CRC_POLY = 25'h1B2B117;

  // Largest final path metric of the last bpd_decode call, for coverage
  int bpd_stat_max_metric = 0;

  // TS 38.212 Table 5.4.1.1-1
  localparam int BPD_M_SUBBLOCK[32] = '{
    0, 1, 2, 4, 3, 5, 6, 7, 8, 16, 9, 17, 10, 18, 11, 19,
    12, 20, 13, 21, 14, 22, 15, 23, 24, 25, 26, 28, 27, 29, 30, 31
  };

  // TS 38.212 Table 5.3.1.2-1, least reliable first
  localparam int BPD_M_RELIABILITY[1024] = '{
    0, 1, 2, 4, 8, 16, 32, 3, 5, 64, 9, 6, 17, 10, 18, 128,
    12, 33, 65, 20, 256, 34, 24, 36, 7, 129, 66, 512, 11, 40, 68, 130,
    19, 13, 48, 14, 72, 257, 21, 132, 35, 258, 26, 513, 80, 37, 25, 22,
    136, 260, 264, 38, 514, 96, 67, 41, 144, 28, 69, 42, 516, 49, 74, 272,
    160, 520, 288, 528, 192, 544, 70, 44, 131, 81, 50, 73, 15, 320, 133, 52,
    23, 134, 384, 76, 137, 82, 56, 27, 97, 39, 259, 84, 138, 145, 261, 29,
    43, 98, 515, 88, 140, 30, 146, 71, 262, 265, 161, 576, 45, 100, 640, 51,
    148, 46, 75, 266, 273, 517, 104, 162, 53, 193, 152, 77, 164, 768, 268, 274,
    518, 54, 83, 57, 521, 112, 135, 78, 289, 194, 85, 276, 522, 58, 168, 139,
    99, 86, 60, 280, 89, 290, 529, 524, 196, 141, 101, 147, 176, 142, 530, 321,
    31, 200, 90, 545, 292, 322, 532, 263, 149, 102, 105, 304, 296, 163, 92, 47,
    267, 385, 546, 324, 208, 386, 150, 153, 165, 106, 55, 328, 536, 577, 548, 113,
    154, 79, 269, 108, 578, 224, 166, 519, 552, 195, 270, 641, 523, 275, 580, 291,
    59, 169, 560, 114, 277, 156, 87, 197, 116, 170, 61, 531, 525, 642, 281, 278,
    526, 177, 293, 388, 91, 584, 769, 198, 172, 120, 201, 336, 62, 282, 143, 103,
    178, 294, 93, 644, 202, 592, 323, 392, 297, 770, 107, 180, 151, 209, 284, 648,
    94, 204, 298, 400, 608, 352, 325, 533, 155, 210, 305, 547, 300, 109, 184, 534,
    537, 115, 167, 225, 326, 306, 772, 157, 656, 329, 110, 117, 212, 171, 776, 330,
    226, 549, 538, 387, 308, 216, 416, 271, 279, 158, 337, 550, 672, 118, 332, 579,
    540, 389, 173, 121, 553, 199, 784, 179, 228, 338, 312, 704, 390, 174, 554, 581,
    393, 283, 122, 448, 353, 561, 203, 63, 340, 394, 527, 582, 556, 181, 295, 285,
    232, 124, 205, 182, 643, 562, 286, 585, 299, 354, 211, 401, 185, 396, 344, 586,
    645, 593, 535, 240, 206, 95, 327, 564, 800, 402, 356, 307, 301, 417, 213, 568,
    832, 588, 186, 646, 404, 227, 896, 594, 418, 302, 649, 771, 360, 539, 111, 331,
    214, 309, 188, 449, 217, 408, 609, 596, 551, 650, 229, 159, 420, 310, 541, 773,
    610, 657, 333, 119, 600, 339, 218, 368, 652, 230, 391, 313, 450, 542, 334, 233,
    555, 774, 175, 123, 658, 612, 341, 777, 220, 314, 424, 395, 673, 583, 355, 287,
    183, 234, 125, 557, 660, 616, 342, 316, 241, 778, 563, 345, 452, 397, 403, 207,
    674, 558, 785, 432, 357, 187, 236, 664, 624, 587, 780, 705, 126, 242, 565, 398,
    346, 456, 358, 405, 303, 569, 244, 595, 189, 566, 676, 361, 706, 589, 215, 786,
    647, 348, 419, 406, 464, 680, 801, 362, 590, 409, 570, 788, 597, 572, 219, 311,
    708, 598, 601, 651, 421, 792, 802, 611, 602, 410, 231, 688, 653, 248, 369, 190,
    364, 654, 659, 335, 480, 315, 221, 370, 613, 422, 425, 451, 614, 543, 235, 412,
    343, 372, 775, 317, 222, 426, 453, 237, 559, 833, 804, 712, 834, 661, 808, 779,
    617, 604, 433, 720, 816, 836, 347, 897, 243, 662, 454, 318, 675, 618, 898, 781,
    376, 428, 665, 736, 567, 840, 625, 238, 359, 457, 399, 787, 591, 678, 434, 677,
    349, 245, 458, 666, 620, 363, 127, 191, 782, 407, 436, 626, 571, 465, 681, 246,
    707, 350, 599, 668, 790, 460, 249, 682, 573, 411, 803, 789, 709, 365, 440, 628,
    689, 374, 423, 466, 793, 250, 371, 481, 574, 413, 603, 366, 468, 655, 900, 805,
    615, 684, 710, 429, 794, 252, 373, 605, 848, 690, 713, 632, 482, 806, 427, 904,
    414, 223, 663, 692, 835, 619, 472, 455, 796, 809, 714, 721, 837, 716, 864, 810,
    606, 912, 722, 696, 377, 435, 817, 319, 621, 812, 484, 430, 838, 667, 488, 239,
    378, 459, 622, 627, 437, 380, 818, 461, 496, 669, 679, 724, 841, 629, 351, 467,
    438, 737, 251, 462, 442, 441, 469, 247, 683, 842, 738, 899, 670, 783, 849, 820,
    728, 928, 791, 367, 901, 630, 685, 844, 633, 711, 253, 691, 824, 902, 686, 740,
    850, 375, 444, 470, 483, 415, 485, 905, 795, 473, 634, 744, 852, 960, 865, 693,
    797, 906, 715, 807, 474, 636, 694, 254, 717, 575, 913, 798, 811, 379, 697, 431,
    607, 489, 866, 723, 486, 908, 718, 813, 476, 856, 839, 725, 698, 914, 752, 868,
    819, 814, 439, 929, 490, 623, 671, 739, 916, 463, 843, 381, 497, 930, 821, 726,
    961, 872, 492, 631, 729, 700, 443, 741, 845, 920, 382, 822, 851, 730, 498, 880,
    742, 445, 471, 635, 932, 687, 903, 825, 500, 846, 745, 826, 732, 446, 962, 936,
    475, 853, 867, 637, 907, 487, 695, 746, 828, 753, 854, 857, 504, 799, 255, 964,
    909, 719, 477, 915, 638, 748, 944, 869, 491, 699, 754, 858, 478, 968, 383, 910,
    815, 976, 870, 917, 727, 493, 873, 701, 931, 756, 860, 499, 731, 823, 922, 874,
    918, 502, 933, 743, 760, 881, 494, 702, 921, 501, 876, 847, 992, 447, 733, 827,
    934, 882, 937, 963, 747, 505, 855, 924, 734, 829, 965, 938, 884, 506, 749, 945,
    966, 755, 859, 940, 830, 911, 871, 639, 888, 479, 946, 750, 969, 508, 861, 757,
    970, 919, 875, 862, 758, 948, 977, 923, 972, 761, 877, 952, 495, 703, 935, 978,
    883, 762, 503, 925, 878, 735, 993, 885, 939, 994, 980, 926, 764, 941, 967, 886,
    831, 947, 507, 889, 984, 751, 942, 996, 971, 890, 509, 949, 973, 1000, 892, 950,
    863, 759, 1008, 510, 979, 953, 763, 974, 954, 879, 981, 982, 927, 995, 765, 956,
    887, 985, 997, 986, 943, 891, 998, 766, 511, 988, 1001, 951, 1002, 893, 975, 894,
    1009, 955, 1004, 1010, 957, 983, 958, 987, 1012, 999, 1016, 767, 989, 1003, 990, 1005,
    959, 1011, 1013, 895, 1006, 1014, 1017, 1018, 991, 1020, 1007, 1015, 1019, 1021, 1022, 1023
  };

  // TS 38.212 Table 5.3.1.1-1
  localparam int BPD_M_IL_MAX[164] = '{
    0, 2, 4, 7, 9, 14, 19, 20, 24, 25, 26, 28, 31, 34, 42, 45,
    49, 50, 51, 53, 54, 56, 58, 59, 61, 62, 65, 66, 67, 69, 70, 71,
    72, 76, 77, 81, 82, 83, 87, 88, 89, 91, 93, 95, 98, 101, 104, 106,
    108, 110, 111, 113, 115, 118, 119, 120, 122, 123, 126, 127, 129, 132, 134, 138,
    139, 140, 1, 3, 5, 8, 10, 15, 21, 27, 29, 32, 35, 43, 46, 52,
    55, 57, 60, 63, 68, 73, 78, 84, 90, 92, 94, 96, 99, 102, 105, 107,
    109, 112, 114, 116, 121, 124, 128, 130, 133, 135, 141, 6, 11, 16, 22, 30,
    33, 36, 44, 47, 64, 74, 79, 85, 97, 100, 103, 117, 125, 131, 136, 142,
    12, 17, 23, 37, 48, 75, 80, 86, 137, 143, 13, 18, 38, 144, 39, 145,
    40, 146, 41, 147, 148, 149, 150, 151, 152, 153, 154, 155, 156, 157, 158, 159,
    160, 161, 162, 163
  };

  // Small arithmetic

  function automatic int bpd_sat(input int value, input int limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic int bpd_pm_add(input int metric, input int penalty);
    return (metric + penalty > BPD_M_PM_MAX) ? BPD_M_PM_MAX : metric + penalty;
  endfunction

  function automatic int bpd_abs(input int value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic int bpd_log2_ceil(input int value);
    int result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  function automatic int bpd_f(input int a, input int b);
    int magnitude = (bpd_abs(a) < bpd_abs(b)) ? bpd_abs(a) : bpd_abs(b);
    return ((a < 0) != (b < 0)) ? -magnitude : magnitude;
  endfunction

  function automatic int bpd_g(input int a, input int b, input bit beta);
    return bpd_sat(beta ? b - a : b + a, BPD_M_INT_MAX);
  endfunction

  // CRC-24C remainders, bit i the coefficient of x^i

  function automatic bit [23:0] bpd_x_power_mod(input int j);
    bit [24:0] value = 25'd1;
    for (int step = 0; step < j; step++) begin
      value = value << 1;
      if (value[24]) value = value ^ BPD_M_CRC_POLY;
    end
    return value[23:0];
  endfunction

  function automatic bit [23:0] bpd_crc_ones(input int k);
    bit [23:0] value = '0;
    for (int j = k; j < k + BPD_M_CRC_W; j++) value ^= bpd_x_power_mod(j);
    return value;
  endfunction

  // Gold sequence of TS 38.211 section 5.2.1

  function automatic void bpd_gold(input bit [30:0] cinit, input int length, output bit c[]);
    bit x1[];
    bit x2[];
    int total = length + 1600 + 31;
    x1 = new[total];
    x2 = new[total];
    for (int i = 0; i < 31; i++) begin
      x1[i] = (i == 0);
      x2[i] = cinit[i];
    end
    for (int i = 0; i + 31 < total; i++) begin
      x1[i + 31] = x1[i + 3] ^ x1[i];
      x2[i + 31] = x2[i + 3] ^ x2[i + 2] ^ x2[i + 1] ^ x2[i];
    end
    c = new[length];
    for (int i = 0; i < length; i++) c[i] = x1[i + 1600] ^ x2[i + 1600];
  endfunction

  // Code parameters

  function automatic void bpd_code_params(input int a, input int al, output int n, output int k,
                                          output int e, output int mode);
    int log_e, n1, n2, log_n;
    k = a + BPD_M_CRC_W;
    e = 108 * al;
    log_e = bpd_log2_ceil(e);
    if (8 * e <= 9 * (1 << (log_e - 1)) && 16 * k < 9 * e) n1 = log_e - 1;
    else n1 = log_e;
    n2 = bpd_log2_ceil(8 * k);
    log_n = (n1 < n2) ? n1 : n2;
    if (log_n > 9) log_n = 9;
    if (log_n < 5) log_n = 5;
    n = 1 << log_n;
    if (e >= n) mode = 0;
    else if (16 * k <= 7 * e) mode = 1;
    else mode = 2;
  endfunction

  function automatic int bpd_subblock_index(input int index, input int n);
    int step = n / 32;
    return BPD_M_SUBBLOCK[(32 * index) / n] * step + index % step;
  endfunction

  function automatic void bpd_il_pattern(input int k, output int pattern[164]);
    int count = 0;
    pattern = '{default: 0};
    for (int i = 0; i < BPD_M_K_MAX; i++)
      if (BPD_M_IL_MAX[i] >= BPD_M_K_MAX - k) begin
        pattern[count] = BPD_M_IL_MAX[i] - (BPD_M_K_MAX - k);
        count++;
      end
  endfunction

  // Frozen set

  function automatic void bpd_frozen_set(input int n, input int k, input int e, input int mode,
                                         output bit info[512], output int pos[164]);
    bit prefrozen[512];
    int limit, chosen;
    prefrozen = '{default: 0};
    info = '{default: 0};
    if (mode == 1) begin
      for (int i = 0; i < n - e; i++) prefrozen[bpd_subblock_index(i, n)] = 1;
      if (4 * e >= 3 * n) limit = (3 * n - 2 * e + 3) / 4;
      else limit = (9 * n - 4 * e + 15) / 16;
      for (int i = 0; i < limit; i++) prefrozen[i] = 1;
    end else if (mode == 2) begin
      for (int i = e; i < n; i++) prefrozen[bpd_subblock_index(i, n)] = 1;
    end

    chosen = 0;
    for (int i = 1023; i >= 0 && chosen < k; i--) begin
      int p = BPD_M_RELIABILITY[i];
      if (p < n && !prefrozen[p]) begin
        info[p] = 1;
        chosen++;
      end
    end
    bpd_il_pattern(k, pos);
  endfunction

  // Receive side up to the channel LLRs

  function automatic void bpd_channel_llrs(input int soft_bits[], input int e, input int n, input int mode,
                                           input bit [30:0] cinit, output int ch[512]);
    bit c[];
    int s[];
    int y[512];
    bpd_gold(cinit, e, c);
    s = new[e];
    for (int i = 0; i < e; i++) begin
      int value = (soft_bits[i] < -31) ? -31 : (soft_bits[i] > 31 ? 31 : soft_bits[i]);
      s[i] = c[i] ? -value : value;
    end

    y = '{default: 0};
    if (mode == 0) begin
      for (int i = 0; i < e; i++) y[i % n] += s[i];
      for (int i = 0; i < n; i++) y[i] = bpd_sat(y[i], BPD_M_INT_MAX);
    end else if (mode == 1) begin
      for (int i = n - e; i < n; i++) y[i] = s[i - (n - e)];
    end else begin
      for (int i = 0; i < n; i++) y[i] = (i < e) ? s[i] : BPD_M_INT_MAX;
    end

    ch = '{default: 0};
    for (int i = 0; i < n; i++) ch[bpd_subblock_index(i, n)] = y[i];
  endfunction

  // CA-SCL decoder

  function automatic bpd_dec_result_t bpd_decode(input int ch[512], input int n, input int k, input int a,
                                                 input int list_size, input bit [15:0] rnti[4],
                                                 input bit [3:0] rnti_mask, input bit info[512],
                                                 input int pos[164]);
    // Level l of a path's LLRs and left partial sums sits at offset 2^l
    int alpha[8][512];
    bit beta_left[8][512];
    bit cbits[8][164];
    int metric[8];
    bit [23:0] syndrome[8];
    int alpha_next[8][512];
    bit beta_next[8][512];
    bit cbits_next[8][164];
    int metric_next[8];
    bit [23:0] syndrome_next[8];
    bit [23:0] columns[164];
    int info_before[513];
    int log_n, paths, leaf, info_index;
    bpd_dec_result_t result;

    result.detected = 0;
    result.rnti_idx = 0;
    result.metric = 0;
    result.payload = '0;
    log_n = bpd_log2_ceil(n);
    for (int j = 0; j < k; j++) columns[j] = bpd_x_power_mod(j);
    info_before[0] = 0;
    for (int i = 0; i < n; i++) info_before[i + 1] = info_before[i] + info[i];

    paths = 1;
    metric[0] = 0;
    syndrome[0] = bpd_crc_ones(k);
    cbits[0] = '{default: 0};
    leaf = 0;
    info_index = 0;

    while (leaf < n) begin
      int depth = 0;
      int top;
      bit rate0;

      // Largest all-frozen node starting at this leaf
      for (int t = 1; t < log_n; t++) begin
        if (leaf % (1 << t) != 0) break;
        if (info_before[leaf + (1 << t)] != info_before[leaf]) break;
        depth = t;
      end
      rate0 = depth > 0;

      // LLRs from the top new level down to the node
      if (leaf == 0) top = log_n - 1;
      else begin
        top = 0;
        while (((leaf >> top) & 1) == 0) top++;
      end
      for (int p = 0; p < paths; p++)
        for (int level = top; level >= depth; level--) begin
          int half = 1 << level;
          bit right = leaf[level];
          for (int i = 0; i < half; i++) begin
            int first, second;
            if (level + 1 == log_n) begin
              first = ch[i];
              second = ch[i + half];
            end else begin
              first = alpha[p][2 * half + i];
              second = alpha[p][2 * half + i + half];
            end
            alpha[p][half + i] = right ? bpd_g(first, second, beta_left[p][half + i])
                                       : bpd_f(first, second);
          end
        end

      // Decide
      if (rate0) begin
        for (int p = 0; p < paths; p++) begin
          int penalty = 0;
          for (int i = 0; i < (1 << depth); i++)
            if (alpha[p][(1 << depth) + i] < 0) penalty -= alpha[p][(1 << depth) + i];
          metric[p] = bpd_pm_add(metric[p], penalty);
        end
      end else if (!info[leaf]) begin
        for (int p = 0; p < paths; p++)
          if (alpha[p][1] < 0) metric[p] = bpd_pm_add(metric[p], -alpha[p][1]);
      end else begin
        int target = pos[info_index];
        int order[16];
        int cand_metric[16];
        int count = 2 * paths;
        int survivors = (count < list_size) ? count : list_size;
        if (list_size <= 1) begin
          survivors = 1;
          count = 1;
          order[0] = 0;
          cand_metric[0] = metric[0];
        end else begin
          for (int c = 0; c < count; c++) begin
            int parent = c >> 1;
            cand_metric[c] = c[0] ? bpd_pm_add(metric[parent], bpd_abs(alpha[parent][1]))
                                     : metric[parent];
            order[c] = c;
          end
          // Stable insertion sort keeps ties in candidate order
          for (int c = 1; c < count; c++) begin
            int held = order[c];
            int slot = c;
            while (slot > 0 && cand_metric[order[slot - 1]] > cand_metric[held]) begin
              order[slot] = order[slot - 1];
              slot--;
            end
            order[slot] = held;
          end
        end

        for (int r = 0; r < survivors; r++) begin
          int parent = order[r] >> 1;
          bit decided = (alpha[parent][1] < 0) ^ order[r][0];
          alpha_next[r] = alpha[parent];
          beta_next[r] = beta_left[parent];
          cbits_next[r] = cbits[parent];
          syndrome_next[r] = syndrome[parent];
          metric_next[r] = cand_metric[order[r]];
          cbits_next[r][target] = decided;
          if (decided) syndrome_next[r] ^= columns[k - 1 - target];
        end
        for (int r = 0; r < survivors; r++) begin
          alpha[r] = alpha_next[r];
          beta_left[r] = beta_next[r];
          cbits[r] = cbits_next[r];
          syndrome[r] = syndrome_next[r];
          metric[r] = metric_next[r];
        end
        paths = survivors;
        info_index++;
      end

      // Partial sums back up the tree
      for (int p = 0; p < paths; p++) begin
        bit sums[512];
        int level = depth;
        for (int i = 0; i < (1 << depth); i++) sums[i] = 0;
        if (!rate0 && info[leaf]) sums[0] = cbits[p][pos[info_index - 1]];
        while (level < log_n) begin
          int half = 1 << level;
          if (((leaf >> level) & 1) == 0) begin
            for (int i = 0; i < half; i++) beta_left[p][half + i] = sums[i];
            break;
          end
          for (int i = 0; i < half; i++) begin
            sums[i + half] = sums[i];
            sums[i] = beta_left[p][half + i] ^ sums[i];
          end
          level++;
        end
      end

      leaf += 1 << depth;
    end

    bpd_stat_max_metric = 0;
    for (int p = 0; p < paths; p++)
      if (metric[p] > bpd_stat_max_metric) bpd_stat_max_metric = metric[p];

    // Rank by metric, ties to the lower path
    begin
      int rank[8];
      for (int p = 0; p < paths; p++) rank[p] = p;
      for (int p = 1; p < paths; p++) begin
        int held = rank[p];
        int slot = p;
        while (slot > 0 && metric[rank[slot - 1]] > metric[held]) begin
          rank[slot] = rank[slot - 1];
          slot--;
        end
        rank[slot] = held;
      end
      for (int r = 0; r < paths && !result.detected; r++) begin
        int p = rank[r];
        if (syndrome[p][23:16] != 0) continue;
        for (int i = 0; i < 4; i++)
          if (rnti_mask[i] && syndrome[p][15:0] == rnti[i]) begin
            result.detected = 1;
            result.rnti_idx = i;
            result.metric = metric[p];
            for (int bit_index = 0; bit_index < a; bit_index++)
              result.payload[bit_index] = cbits[p][bit_index];
            break;
          end
      end
    end
    return result;
  endfunction

  function automatic bpd_dec_result_t bpd_decode_job(input int soft_bits[], input int a, input int al,
                                                     input bit [30:0] cinit, input int list_size,
                                                     input bit [15:0] rnti[4], input bit [3:0] rnti_mask);
    int n, k, e, mode;
    bit info[512];
    int pos[164];
    int ch[512];
    bpd_code_params(a, al, n, k, e, mode);
    bpd_frozen_set(n, k, e, mode, info, pos);
    bpd_channel_llrs(soft_bits, e, n, mode, cinit, ch);
    return bpd_decode(ch, n, k, a, list_size, rnti, rnti_mask, info, pos);
  endfunction

  // Transmit side

  function automatic void bpd_crc_attach(input bit [139:0] payload, input int a, input bit [15:0] rnti,
                                         output bit c[164]);
    bit [23:0] register = '0;
    c = '{default: 0};
    for (int i = 0; i < BPD_M_CRC_W + a; i++) begin
      bit data = (i < BPD_M_CRC_W) ? 1'b1 : payload[i - BPD_M_CRC_W];
      bit feedback = register[23] ^ data;
      register = register << 1;
      if (feedback) register ^= BPD_M_CRC_POLY[23:0];
    end
    for (int i = 0; i < a; i++) c[i] = payload[i];
    for (int i = 0; i < BPD_M_CRC_W; i++) c[a + i] = register[23 - i];
    for (int i = 0; i < 16; i++) c[a + 8 + i] ^= rnti[15 - i];
  endfunction

  function automatic void bpd_polar_transform(input int n, inout bit x[512]);
    for (int half = 1; half < n; half *= 2)
      for (int start = 0; start < n; start += 2 * half)
        for (int i = start; i < start + half; i++) x[i] ^= x[i + half];
  endfunction

  function automatic void bpd_encode_dci(input bit [139:0] payload, input int a, input bit [15:0] rnti,
                                         input int al, input bit [30:0] cinit, output bit cw[]);
    int n, k, e, mode, info_index;
    bit info[512];
    int pos[164];
    bit c[164];
    bit x[512];
    bit y[512];
    bit gold[];
    bpd_code_params(a, al, n, k, e, mode);
    bpd_frozen_set(n, k, e, mode, info, pos);
    bpd_crc_attach(payload, a, rnti, c);

    x = '{default: 0};
    info_index = 0;
    for (int i = 0; i < n; i++)
      if (info[i]) begin
        x[i] = c[pos[info_index]];
        info_index++;
      end
    bpd_polar_transform(n, x);
    for (int i = 0; i < n; i++) y[i] = x[bpd_subblock_index(i, n)];

    bpd_gold(cinit, e, gold);
    cw = new[e];
    for (int i = 0; i < e; i++) begin
      bit selected;
      if (mode == 0) selected = y[i % n];
      else if (mode == 1) selected = y[i + n - e];
      else selected = y[i];
      cw[i] = selected ^ gold[i];
    end
  endfunction

  // Soft bits from coded bits

  // xorshift32, so a seed gives the same noise on every simulator
  function automatic real bpd_uniform(inout int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return (real'(state) + 1.0) / 4294967297.0;
  endfunction

  function automatic real bpd_gaussian(inout int unsigned state);
    real u1 = bpd_uniform(state);
    real u2 = bpd_uniform(state);
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  // sigma is in LLR steps, 0 gives exactly +-amplitude
  function automatic void bpd_soft_bits(input bit cw[], input int amplitude, input real sigma,
                                        inout int unsigned state, output int soft_bits[]);
    soft_bits = new[cw.size()];
    if (state == 0) state = 32'h1234_5678;
    for (int i = 0; i < cw.size(); i++) begin
      real value = cw[i] ? -real'(amplitude) : real'(amplitude);
      int quantized;
      if (sigma > 0.0) value += sigma * bpd_gaussian(state);
      quantized = int'($floor(value + 0.5));
      soft_bits[i] = (quantized < -32) ? -32 : (quantized > 31 ? 31 : quantized);
    end
  endfunction

  // Descriptors and results in the shared layouts

  function automatic bit [2343:0] bpd_fd_pack(input int n, input int k, input bit info[512],
                                              input int pos[164]);
    bit [2343:0] fd = '0;
    fd[1:0] = (n == 128) ? 2'd0 : (n == 256 ? 2'd1 : 2'd2);
    fd[9:2] = k[7:0];
    for (int j = 0; j < n; j++) fd[10 + j] = info[j];
    for (int depth = 1; depth <= 8; depth++)
      for (int node = 0; node < (512 >> depth); node++) begin
        bit frozen = ((node << depth) < n);
        for (int j = node << depth; j < ((node + 1) << depth) && j < n; j++)
          if (info[j]) frozen = 0;
        fd[522 + 512 - (1024 >> depth) + node] = frozen;
      end
    for (int index = 0; index < k; index++) fd[1032 + 8 * index +: 8] = pos[index][7:0];
    return fd;
  endfunction

  function automatic bit [163:0] bpd_jd_pack(input int occ, input int job, input int a, input int al,
                                             input bit [30:0] cinit, input bit [3:0] rnti_mask,
                                             input int list_size, input bit [15:0] rnti[4]);
    bit [163:0] jd = '0;
    int n, k, e, mode, al_code;
    bpd_code_params(a, al, n, k, e, mode);
    al_code = bpd_log2_ceil(al);
    jd[1:0] = occ[1:0];
    jd[7:2] = job[5:0];
    jd[19:17] = al_code[2:0];
    jd[33:26] = a[7:0];
    jd[41:34] = k[7:0];
    jd[52:42] = e[10:0];
    jd[54:53] = (n == 128) ? 2'd0 : (n == 256 ? 2'd1 : 2'd2);
    jd[56:55] = mode[1:0];
    jd[87:57] = cinit;
    jd[91:88] = rnti_mask;
    jd[95:92] = list_size[3:0];
    for (int i = 0; i < 4; i++) jd[96 + 16 * i +: 16] = rnti[i];
    return jd;
  endfunction

  function automatic bit [155:0] bpd_res_pack(input bpd_dec_result_t result);
    bit [155:0] res = '0;
    res[0] = result.detected;
    res[2:1] = result.rnti_idx[1:0];
    res[14:3] = result.metric[11:0];
    res[154:15] = result.payload;
    return res;
  endfunction

endpackage
