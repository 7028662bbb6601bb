// Self test of the PDCCH decoder model against the Python transmit chain

`timescale 1ns / 1ps

module tb_bpd_model;
  import bpd_model_dec_pkg::*;

  `include "bpd_tables.vh"

  int failures = 0;
  int checks = 0;

  task automatic expect_true(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      $display("FAIL: %s", what);
    end
  endtask

  function automatic int hex_digit(byte ch);
    if (ch >= "0" && ch <= "9") return ch - "0";
    if (ch >= "a" && ch <= "f") return ch - "a" + 10;
    if (ch >= "A" && ch <= "F") return ch - "A" + 10;
    return -1;
  endfunction

  // Bit i of the hex number, the last digit holding bits 3:0
  function automatic bit hex_bit(string text, int index);
    int digit = text.len() - 1 - index / 4;
    if (digit < 0) return 0;
    return hex_digit(text[digit]) >> (index % 4);
  endfunction

  // Skip comment lines, return 0 at the end of the file
  function automatic bit next_record(int fd);
    int ch;
    forever begin
      ch = $fgetc(fd);
      while (ch == " " || ch == "\n" || ch == "\r" || ch == "\t") ch = $fgetc(fd);
      if (ch == -1) return 0;
      if (ch != "#") begin
        void'($ungetc(ch, fd));
        return 1;
      end
      while (ch != "\n" && ch != -1) ch = $fgetc(fd);
    end
  endfunction

  // Tables of the RTL against the model's own computation

  task automatic check_tables();
    int order[512];
    int count;
    int pattern[164];
    for (int size = 128; size <= 512; size *= 2) begin
      count = 0;
      for (int i = 1023; i >= 0; i--)
        if (BPD_M_RELIABILITY[i] < size) begin
          order[count] = BPD_M_RELIABILITY[i];
          count++;
        end
      for (int i = 0; i < size; i++) begin
        int table_value = (size == 128) ? int'(BPD_REL_128[9 * i +: 9])
                        : (size == 256) ? int'(BPD_REL_256[9 * i +: 9]) : int'(BPD_REL_512[9 * i +: 9]);
        expect_true(table_value == order[i], $sformatf("reliability N=%0d entry %0d", size, i));
      end
    end
    bpd_il_pattern(164, pattern);
    for (int i = 0; i < 164; i++)
      expect_true(int'(BPD_IL_MAX[8 * i +: 8]) == pattern[i], $sformatf("interleaver entry %0d", i));
    for (int i = 0; i < 32; i++)
      expect_true(int'(BPD_SUBBLOCK[5 * i +: 5]) == BPD_M_SUBBLOCK[i], $sformatf("sub-block entry %0d", i));
    for (int j = 0; j < 164; j++)
      expect_true(BPD_CRC_COL[24 * j +: 24] == bpd_x_power_mod(j), $sformatf("CRC column %0d", j));
    for (int k = 0; k <= 164; k++)
      expect_true(BPD_CRC_ONES[24 * k +: 24] == bpd_crc_ones(k), $sformatf("CRC ones K=%0d", k));
  endtask

  // Frozen sets against the Python file

  task automatic check_frozen_file(string path);
    int fd, lines;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      expect_true(0, {"cannot open ", path});
      return;
    end
    lines = 0;
    while (next_record(fd)) begin
      int a, al, n, k, e, mode, my_n, my_k, my_e, my_mode;
      string info_text, pos_text;
      bit info[512];
      int pos[164];
      int field, value, index;
      bit pos_ok;
      if ($fscanf(fd, "%d %d %d %d %d %d %s %s", a, al, n, k, e, mode, info_text, pos_text) != 8) break;
      lines++;
      bpd_code_params(a, al, my_n, my_k, my_e, my_mode);
      expect_true(my_n == n && my_k == k && my_e == e && my_mode == mode,
                  $sformatf("code parameters A=%0d AL=%0d", a, al));
      bpd_frozen_set(n, k, e, mode, info, pos);
      for (int j = 0; j < n; j++)
        if (info[j] != hex_bit(info_text, j)) begin
          expect_true(0, $sformatf("information set A=%0d AL=%0d position %0d", a, al, j));
          break;
        end
      pos_ok = 1;
      index = 0;
      value = 0;
      for (int c = 0; c <= pos_text.len(); c++) begin
        if (c == pos_text.len() || pos_text[c] == ",") begin
          if (index >= k || pos[index] != value) pos_ok = 0;
          index++;
          value = 0;
        end else value = value * 10 + (pos_text[c] - "0");
      end
      field = index;
      expect_true(pos_ok && field == k, $sformatf("payload positions A=%0d AL=%0d", a, al));
    end
    $fclose(fd);
    expect_true(lines == 591 - 2, $sformatf("frozen file has %0d lines", lines));
  endtask

  // Encoded candidates of the Python chain

  task automatic check_tx_file(string path);
    int fd, cases, noisy_ok, noisy_total;
    bit [15:0] rntis[4];
    fd = $fopen(path, "r");
    if (fd == 0) begin
      expect_true(0, {"cannot open ", path});
      return;
    end
    cases = 0;
    noisy_ok = 0;
    noisy_total = 0;
    while (next_record(fd)) begin
      int a, al, n, k, e, mode, my_n, my_k, my_e, my_mode;
      bit [15:0] rnti;
      bit [30:0] cinit;
      bit [139:0] payload;
      string noise, coded_text;
      int soft_bits[];
      bit cw[];
      bit coded_ok;
      bpd_dec_result_t result;
      if ($fscanf(fd, "%d %d %d %d %d %d %h %h %s %h %s", a, al, n, k, e, mode, rnti, cinit, noise,
                  payload, coded_text) != 11) break;
      soft_bits = new[e];
      for (int i = 0; i < e; i++) void'($fscanf(fd, "%d", soft_bits[i]));
      cases++;

      bpd_code_params(a, al, my_n, my_k, my_e, my_mode);
      expect_true(my_n == n && my_k == k && my_e == e && my_mode == mode,
                  $sformatf("case %0d parameters", cases));

      bpd_encode_dci(payload, a, rnti, al, cinit, cw);
      coded_ok = cw.size() == e;
      for (int i = 0; i < e && coded_ok; i++) if (cw[i] != hex_bit(coded_text, i)) coded_ok = 0;
      expect_true(coded_ok, $sformatf("case %0d SV encoder equals Python, A=%0d AL=%0d", cases, a, al));

      // Decoys far from the sent RNTI, because a list path with one CRC bit
      // flipped legitimately passes under an RNTI one bit away
      rntis[0] = rnti ^ 16'h5a5a;
      rntis[1] = rnti ^ 16'hc3c3;
      rntis[2] = rnti;
      rntis[3] = rnti ^ 16'h0ff0;
      if (noise == "-") begin
        foreach (rntis[i]) begin
          int list_size = (i == 0) ? 1 : 8;
          result = bpd_decode_job(soft_bits, a, al, cinit, list_size, rntis, 4'b1111);
          expect_true(result.detected && result.rnti_idx == 2 && result.payload == payload &&
                      result.metric == 0,
                      $sformatf("case %0d noiseless decode L=%0d A=%0d AL=%0d mode %0d: det %0d idx %0d metric %0d",
                                cases, list_size, a, al, mode, result.detected, result.rnti_idx,
                                result.metric));
        end
        result = bpd_decode_job(soft_bits, a, al, cinit, 8, rntis, 4'b1011);
        expect_true(!result.detected, $sformatf("case %0d no detection without its RNTI", cases));
      end else begin
        noisy_total++;
        result = bpd_decode_job(soft_bits, a, al, cinit, 8, rntis, 4'b1111);
        if (result.detected) begin
          expect_true(result.rnti_idx == 2 && result.payload == payload,
                      $sformatf("case %0d noisy detection is the sent DCI", cases));
          if (result.rnti_idx == 2 && result.payload == payload) noisy_ok++;
        end
        $display("case %0d A=%0d AL=%0d Es/N0 %s: detected %0d metric %0d", cases, a, al, noise,
                 result.detected, result.metric);
      end
    end
    $fclose(fd);
    $display("tx cases %0d, noisy decoded %0d of %0d", cases, noisy_ok, noisy_total);
    expect_true(cases >= 24, "enough tx cases");
    expect_true(noisy_ok >= noisy_total - 2, "noisy cases mostly decode");
  endtask

  // SV chain round trips

  task automatic check_roundtrips();
    int unsigned state = 32'd12345;
    int als[5] = '{1, 2, 4, 8, 16};
    bit [15:0] rntis[4];
    for (int trial = 0; trial < 40; trial++) begin
      int al = als[trial % 5];
      int a_max = (al == 1) ? 84 : 140;
      int a = 12 + int'($urandom(trial) % (a_max - 11));
      bit [139:0] payload = '0;
      bit [30:0] cinit = 31'($urandom);
      bit cw[];
      int soft_bits[];
      bpd_dec_result_t result;
      for (int i = 0; i < a; i++) payload[i] = $urandom_range(0, 1);
      for (int i = 0; i < 4; i++) rntis[i] = 16'($urandom);
      bpd_encode_dci(payload, a, rntis[trial % 4], al, cinit, cw);
      bpd_soft_bits(cw, 10, 0.0, state, soft_bits);
      result = bpd_decode_job(soft_bits, a, al, cinit, 4, rntis, 4'b1111);
      expect_true(result.detected && result.rnti_idx == trial % 4 && result.payload == payload,
                  $sformatf("round trip %0d A=%0d AL=%0d", trial, a, al));
    end
  endtask

  initial begin
    automatic string frozen_path = "dv/tests/cases/bpd_frozen.txt";
    automatic string tx_path = "dv/tests/cases/bpd_tx.txt";
    void'($value$plusargs("frozen=%s", frozen_path));
    void'($value$plusargs("cases=%s", tx_path));
    check_tables();
    check_frozen_file(frozen_path);
    check_tx_file(tx_path);
    check_roundtrips();
    if (failures == 0) $display("TEST PASSED: %0d checks", checks);
    else begin
      $display("TEST FAILED: %0d of %0d checks", failures, checks);
      $fatal(1, "model self test failed");
    end
    $finish;
  end

endmodule
