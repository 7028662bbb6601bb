// Case file through bpd_top, every job checked against the bit-exact model

`timescale 1ns / 1ps

module tb_bpd_rate;
  import bpd_model_dec_pkg::*;

  `include "bpd_defs.vh"

  localparam int CTX = 0;
  localparam longint STALL_LIMIT = 2_000_000;

  // 61.44 MHz
  logic clk = 1'b0;
  always #8.138 clk = ~clk;

  logic rst_n = 1'b0;
  logic s_valid = 1'b0, s_ready, s_last = 1'b0;
  logic [71:0] s_data = '0;
  logic [14:0] s_user = '0;
  logic m_valid, m_last;
  logic [63:0] m_data;
  logic psel = 1'b0, penable = 1'b0, pwrite = 1'b0, pready, pslverr, irq;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0, prdata;

  bpd_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_valid),
      .s_axis_tready(s_ready),
      .s_axis_tdata (s_data),
      .s_axis_tuser (s_user),
      .s_axis_tlast (s_last),
      .m_axis_tvalid(m_valid),
      .m_axis_tready(1'b1),
      .m_axis_tdata (m_data),
      .m_axis_tlast (m_last),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (4'hF),
      .pprot        (3'b000),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // Inputs change just after a rising edge and outputs are sampled at the
  // falling edge, so no sample races the design's own updates
  task automatic apb_access(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                            output bit err);
    @(posedge clk);
    #1 psel = 1'b1;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    @(posedge clk);
    #1 penable = 1'b1;
    do @(negedge clk); while (!pready);
    rdata = prdata;
    err = pslverr;
    @(posedge clk);
    #1 psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  function automatic bit [11:0] ctx_reg(bit [6:0] offset);
    return 12'(`BPD_REG_CTX_BASE + `BPD_REG_CTX_STRIDE * CTX + offset);
  endfunction

  task automatic send_occasion(int soft_bits[], bit [14:0] tuser);
    int beats = soft_bits.size() / 12;
    for (int b = 0; b < beats; b++) begin
      #1 s_valid = 1'b1;
      for (int k = 0; k < 12; k++) s_data[6*k+:6] = 6'(soft_bits[12*b+k]);
      s_user = tuser;
      s_last = (b == beats - 1);
      do @(negedge clk); while (!s_ready);
      @(posedge clk);
    end
    #1 s_valid = 1'b0;
    s_last = 1'b0;
  endtask

  // Active configuration as the testbench wrote it
  typedef struct {
    int lsize;
    int ncce;
    int coreset;
    bit [15:0] nid;
    bit [15:0] ue_rnti;
    int size[4];
    bit [15:0] rnti[4];
    bit [3:0] rnti_en;
    bit [31:0] set[2];
    bit [31:0] set_m[2];
  } rate_cfg_t;

  function automatic rate_cfg_t cfg_of(bit [31:0] words[10]);
    rate_cfg_t c;
    c.lsize = int'(words[0][7:4]);
    c.ncce = int'(words[0][15:8]);
    c.coreset = int'(words[0][2:1]);
    c.nid = words[1][15:0];
    c.ue_rnti = words[1][31:16];
    for (int i = 0; i < 4; i++) c.size[i] = int'(words[2][8*i+:8]);
    c.rnti = '{words[3][15:0], words[3][31:16], words[4][15:0], words[4][31:16]};
    c.rnti_en = words[5][3:0];
    c.set = '{words[6], words[8]};
    c.set_m = '{words[7], words[9]};
    return c;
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
  } rate_job_t;

  // Jobs in decode order, TS 38.213 section 10.1 hashing with n_CI = 0
  function automatic void expand(rate_cfg_t c, int slotnum, ref rate_job_t jobs[$]);
    longint ap = (c.coreset == 0) ? 39827 : (c.coreset == 1) ? 39829 : 39839;
    jobs.delete();
    for (int a = 4; a >= 0; a--)
      for (int s = 0; s < 2; s++) begin
        int al = 1 << a;
        int big_m = int'(c.set_m[s][4*a+:4]);
        longint y = 0;
        bit [15:0] scramble_rnti = c.set[s][2] ? c.ue_rnti : 16'h0;
        if (!c.set[s][0] || big_m == 0) continue;
        if (c.set[s][1]) begin
          y = longint'(c.ue_rnti);
          for (int n = 0; n <= slotnum; n++) y = (ap * y) % 65537;
        end
        for (int m = 0; m < big_m; m++)
          for (int i = 0; i < 4; i++) begin
            rate_job_t job;
            bit merged = 0;
            if (!c.set[s][4+i] || c.size[i] == 0 || c.size[i] + 24 > 108 * al) continue;
            job.f = al * int'((y + longint'((m * c.ncce) / (al * big_m))) % (c.ncce / al));
            job.al_code = a;
            job.set = s;
            job.m = m;
            job.size_idx = i;
            job.a = c.size[i];
            job.cinit = 31'((longint'(scramble_rnti) << 16) + longint'(c.nid));
            job.mask = c.set[s][11:8] & c.rnti_en;
            foreach (jobs[j])
              if (!merged && jobs[j].f == job.f && jobs[j].al_code == a && jobs[j].cinit == job.cinit &&
                  jobs[j].a == job.a) begin
                jobs[j].mask |= job.mask;
                merged = 1;
              end
            if (!merged) jobs.push_back(job);
          end
      end
  endfunction

  // An occasion in flight with the model's result for every job
  class rate_occ;
    int index;
    int tag;
    int slotnum;
    rate_cfg_t cfg;
    rate_job_t jobs[$];
    bpd_dec_result_t expected[$];
    bpd_dec_result_t seen[$];
    bit seen_valid[$];
  endclass

  rate_occ open_occs[$];
  bit [63:0] rec_beats[$];
  int failures = 0;
  int occasions = 0;
  int decodes = 0;
  int detections = 0;
  int model_detections = 0;
  longint cycle = 0;
  longint last_progress = 0;

  function automatic void fail(string text);
    failures++;
    $display("MISMATCH %s", text);
  endfunction

  function automatic string payload_hex(bit [139:0] payload);
    return $sformatf("%035h", payload);
  endfunction

  // Model result of every job
  function automatic void predict(rate_occ o, int soft_bits[]);
    foreach (o.jobs[j]) begin
      rate_job_t job = o.jobs[j];
      int e = 108 * (1 << job.al_code);
      int candidate[] = new[e];
      bit [15:0] rntis[4];
      for (int i = 0; i < 4; i++) rntis[i] = o.cfg.rnti[i];
      for (int i = 0; i < e; i++) candidate[i] = soft_bits[108 * job.f + i];
      o.expected.push_back(bpd_decode_job(candidate, job.a, 1 << job.al_code, job.cinit,
                                          o.cfg.lsize, rntis, job.mask));
      o.seen.push_back('{detected: 0, rnti_idx: 0, metric: 0, payload: '0});
      o.seen_valid.push_back(0);
    end
  endfunction

  function automatic int job_of(rate_occ o, bit [255:0] rec);
    foreach (o.jobs[j]) begin
      rate_job_t job = o.jobs[j];
      if (job.al_code == int'(rec[`BPD_DET_AL]) && job.f == int'(rec[`BPD_DET_CCE]) &&
          job.set == int'(rec[`BPD_DET_SET]) && job.m == int'(rec[`BPD_DET_M]) &&
          job.size_idx == int'(rec[`BPD_DET_SIZE_IDX]))
        return j;
    end
    return -1;
  endfunction

  function automatic void on_detection(bit [255:0] rec);
    rate_occ o;
    int j;
    if (open_occs.size() == 0) begin
      fail($sformatf("detection record with no occasion open: %h", rec));
      return;
    end
    o = open_occs[0];
    j = job_of(o, rec);
    if (j < 0 || o.seen_valid[j]) begin
      fail($sformatf("occasion %0d: detection record of no job or twice: %h", o.index, rec));
      return;
    end
    o.seen_valid[j] = 1;
    o.seen[j].detected = 1;
    o.seen[j].rnti_idx = int'(rec[`BPD_DET_RNTI_IDX]);
    o.seen[j].metric = int'(rec[`BPD_DET_METRIC]);
    o.seen[j].payload = rec[64+:140];
    if (int'(rec[`BPD_DET_A]) != o.jobs[j].a)
      fail($sformatf("occasion %0d job %0d: A %0d in the record", o.index, j, rec[`BPD_DET_A]));
    if (rec[`BPD_DET_RNTI] != o.cfg.rnti[o.seen[j].rnti_idx])
      fail($sformatf("occasion %0d job %0d: RNTI value %h in the record", o.index, j,
                     rec[`BPD_DET_RNTI]));
  endfunction

  function automatic void on_occasion(bit [127:0] rec);
    rate_occ o;
    int reported_a[$];
    bit [15:0] reported_rnti[$];
    bit [139:0] reported_payload[$];
    int duplicates = 0;
    if (open_occs.size() == 0) begin
      fail($sformatf("occasion record with no occasion open: %h", rec));
      return;
    end
    o = open_occs.pop_front();
    if (int'(rec[`BPD_REC_TAG]) != o.tag || int'(rec[`BPD_REC_SLOTNUM]) != o.slotnum ||
        int'(rec[`BPD_REC_CTX]) != CTX)
      fail($sformatf("occasion %0d: header %h", o.index, rec[63:0]));
    if (rec[`BPD_OCC_STATUS] != `BPD_ST_COMPLETE)
      fail($sformatf("occasion %0d: status %0d", o.index, rec[`BPD_OCC_STATUS]));
    if (int'(rec[`BPD_OCC_DECODED]) != o.jobs.size())
      fail($sformatf("occasion %0d: %0d decoded, %0d jobs", o.index, rec[`BPD_OCC_DECODED],
                     o.jobs.size()));

    foreach (o.jobs[j]) begin
      rate_job_t job = o.jobs[j];
      bpd_dec_result_t want = o.expected[j];
      bpd_dec_result_t got = o.seen[j];
      bit [15:0] rnti = o.cfg.rnti[want.rnti_idx];
      bit repeated = 0;
      if (want.detected) begin
        model_detections++;
        foreach (reported_a[r])
          if (reported_a[r] == job.a && reported_rnti[r] == rnti && reported_payload[r] == want.payload)
            repeated = 1;
      end

      // A repeat of a reported DCI only shows in the duplicates count
      if (repeated) begin
        duplicates++;
        if (o.seen_valid[j]) fail($sformatf("occasion %0d job %0d: duplicate reported", o.index, j));
        got = want;
      end else begin
        if (want.detected) begin
          reported_a.push_back(job.a);
          reported_rnti.push_back(rnti);
          reported_payload.push_back(want.payload);
        end
        if (got.detected != want.detected || (want.detected &&
            (got.rnti_idx != want.rnti_idx || got.metric != want.metric ||
             got.payload != want.payload)))
          fail($sformatf("occasion %0d job %0d: RTL %0d/%0d/%0d/%s, model %0d/%0d/%0d/%s", o.index, j,
                         got.detected, got.rnti_idx, got.metric, payload_hex(got.payload),
                         want.detected, want.rnti_idx, want.metric, payload_hex(want.payload)));
      end
      decodes++;
      if (got.detected) detections++;
      $display("J %0d %0d %0d %0d %0d %0d %0d %0d %s", o.index, j, 1 << job.al_code, job.f, job.a,
               got.detected, got.rnti_idx, got.metric, payload_hex(got.payload));
    end
    if (int'(rec[`BPD_OCC_DETECTIONS]) != reported_a.size() ||
        int'(rec[`BPD_OCC_DUPLICATES]) != duplicates)
      fail($sformatf("occasion %0d: %0d detections and %0d duplicates, model %0d and %0d", o.index,
                     rec[`BPD_OCC_DETECTIONS], rec[`BPD_OCC_DUPLICATES], reported_a.size(),
                     duplicates));
    occasions++;
  endfunction

  // Records, beat by beat
  initial begin
    forever begin
      @(negedge clk);
      cycle++;
      if (m_valid) begin
        last_progress = cycle;
        rec_beats.push_back(m_data);
        if (m_last) begin
          automatic bit [255:0] rec = '0;
          foreach (rec_beats[b]) if (b < 4) rec[64*b+:64] = rec_beats[b];
          if (rec[`BPD_REC_TYPE] == `BPD_REC_DETECTION && rec_beats.size() == 4) on_detection(rec);
          else if (rec[`BPD_REC_TYPE] == `BPD_REC_OCCASION && rec_beats.size() == 2)
            on_occasion(rec[127:0]);
          else fail($sformatf("record of %0d beats, type %0d", rec_beats.size(), rec[3:0]));
          rec_beats.delete();
        end
      end
    end
  end

  // Watchdog
  initial begin
    forever begin
      @(posedge clk);
      if (open_occs.size() > 0 && cycle - last_progress > STALL_LIMIT) begin
        $display("TEST FAILED: no record for %0d cycles, %0d occasions open", STALL_LIMIT,
                 open_occs.size());
        $fatal(1, "stall");
      end
    end
  end

  // Case file reader and driver
  initial begin
    string path, line;
    int fd, tag;
    rate_cfg_t cfg;

    if (!$value$plusargs("cases=%s", path)) $fatal(1, "no +cases=<file>");
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    tag = 0;
    forever begin
      string token;
      if ($fscanf(fd, "%s", token) != 1) break;
      if (token[0] == "#") begin
        void'($fgets(line, fd));
      end else if (token == "C") begin
        bit [31:0] words[10];
        bit [31:0] status;
        bit err;
        for (int i = 0; i < 10; i++)
          if ($fscanf(fd, "%h", words[i]) != 1) $fatal(1, "%s: bad configuration line", path);
        for (int i = 0; i < 10; i++) begin
          apb_access(1, ctx_reg(7'(4 * i)), words[i], status, err);
          if (err) $fatal(1, "%s: write of word %0d refused", path, i);
        end
        apb_access(1, ctx_reg(`BPD_CTX_CMD), 32'h1, status, err);
        apb_access(0, ctx_reg(`BPD_CTX_STATUS), 32'h0, status, err);
        if (status[4]) $fatal(1, "%s: commit refused, reason %0d", path, status[10:8]);
        cfg = cfg_of(words);
      end else if (token == "O") begin
        automatic rate_occ o = new();
        int soft_bits[];
        o.index = occasions + open_occs.size();
        o.cfg = cfg;
        if ($fscanf(fd, "%d", o.slotnum) != 1) $fatal(1, "%s: bad occasion line", path);
        soft_bits = new[108 * cfg.ncce];
        foreach (soft_bits[i])
          if ($fscanf(fd, "%d", soft_bits[i]) != 1)
            $fatal(1, "%s: occasion %0d short of soft bits", path, o.index);
        expand(cfg, o.slotnum, o.jobs);
        predict(o, soft_bits);
        open_occs.push_back(o);
        last_progress = cycle;
        o.tag = tag;
        send_occasion(soft_bits, {4'(tag), 8'(o.slotnum), 3'(CTX)});
        tag = (tag + 1) % 16;
      end else $fatal(1, "%s: unknown token %s", path, token);
    end
    $fclose(fd);

    while (open_occs.size() > 0) @(posedge clk);
    repeat (10) @(posedge clk);
    $display("occasions %0d, decodes %0d, detections %0d (model %0d), cycles %0d", occasions, decodes,
             detections, model_detections, cycle);
    if (failures == 0) $display("TEST PASSED: RTL and model agree on %0d decodes", decodes);
    else begin
      $display("TEST FAILED: %0d mismatches", failures);
      $fatal(1, "rate test failed");
    end
    $finish;
  end
endmodule
