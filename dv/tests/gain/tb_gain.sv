// Records of a case file from the bit-exact model alone, jobs in file order

`timescale 1ns / 1ps

module tb_gain;
  import bpb_model_pkg::*;

  `include "bpb_defs.vh"

  // Model state per context
  bpb_decoder dec;
  bpb_store store[NUM_CTX];
  bpb_cfg_t active[NUM_CTX];
  int gen[NUM_CTX];
  bit ref_valid[NUM_CTX];
  int ref_tag[NUM_CTX];

  // A commit with no job in flight empties the store at once
  function automatic void commit(int ctx, bpb_cfg_t cfg);
    active[ctx] = cfg;
    gen[ctx] = (gen[ctx] + 1) % 16;
    ref_valid[ctx] = 0;
    store[ctx].empty();
  endfunction

  function automatic bpb_rec_t decode(int ctx, int tag, bit [47:0] beats[$]);
    bpb_model_job job;
    job = new();
    job.ctx = ctx;
    job.tag = tag;
    job.gen = gen[ctx];
    job.cfg = active[ctx];
    if (!ref_valid[ctx]) begin
      ref_valid[ctx] = 1;
      ref_tag[ctx]   = tag;
    end
    advance_known(active[ctx].kmask, active[ctx].kval, (tag - ref_tag[ctx] + 512) % 512, job.kmask,
                  job.kval);
    job.clear_mark = 0;
    job.malformed  = (beats.size() != BEATS);
    job.beat_count = beats.size();
    for (int b = 0; b < BEATS && b < beats.size(); b++) job.beats[b] = beats[b];
    return dec.run(job, store[ctx]);
  endfunction

  initial begin
    string path, line;
    int fd, line_no, jobs, count;
    bit pending;
    int ctx, tag, cell_id, lmax, nu, sfn, hrf;
    bit [31:0] payload;
    bit [47:0] beats[$];

    if (!$value$plusargs("cases=%s", path)) $fatal(1, "no +cases=<file>");
    dec = new();
    for (int c = 0; c < NUM_CTX; c++) begin
      store[c]     = new();
      active[c]    = cfg_reset();
      gen[c]       = 0;
      ref_valid[c] = 0;
      store[c].empty();
    end

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    line_no = 0;
    jobs = 0;
    pending = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      line_no++;
      if (line.len() == 0 || line[0] == "#" || line == "\n") continue;
      if (!pending && line[0] == "C") begin
        bpb_cfg_t cfg;
        int c, cell_number, lm, lsize, depth, search;
        bit [31:0] nu_set, kmask, kval;
        if ($sscanf(
                line,
                "C %d %d %d %h %d %d %d %h %h",
                c,
                cell_number,
                lm,
                nu_set,
                lsize,
                depth,
                search,
                kmask,
                kval
            ) != 9 || !(lm inside {4, 8, 64}))
          $fatal(1, "%s:%0d: expected a C line", path, line_no);
        cfg = cfg_reset();
        cfg.cell_id = 10'(cell_number);
        cfg.lmax = lmax_code(lm);
        cfg.nu = 8'(nu_set);
        cfg.lsize = 4'(lsize);
        cfg.depth = 3'(depth);
        cfg.search = 1'(search);
        cfg.kmask = kmask;
        cfg.kval = kval;
        if (!cfg_valid(cfg)) $fatal(1, "%s:%0d: the commit would be refused", path, line_no);
        commit(c, cfg);
        continue;
      end
      if (!pending) begin
        if ($sscanf(
                line,
                "J %d %d %d %d %d %d %d %h %d",
                ctx,
                tag,
                cell_id,
                lmax,
                nu,
                sfn,
                hrf,
                payload,
                count
            ) != 9 || count < 1)
          $fatal(1, "%s:%0d: expected a J line", path, line_no);
        pending = 1;
        continue;
      end
      if (line.len() < 13 * count - 1)
        $fatal(1, "%s:%0d: expected %0d beats", path, line_no, count);
      beats.delete();
      for (int b = 0; b < count; b++) begin
        bit [47:0] value;
        if ($sscanf(line.substr(13 * b, 13 * b + 11), "%h", value) != 1)
          $fatal(1, "%s:%0d: beat %0d unreadable", path, line_no, b);
        beats.push_back(value);
      end
      pending = 0;
      jobs++;
      $display("record %s", record_text(decode(ctx, tag, beats)));
    end
    $fclose(fd);
    if (pending) $fatal(1, "%s: J line without beats at the end", path);
    $display("%0d jobs decoded by the model", jobs);
    $finish;
  end
endmodule
