// Testbench of bss_fft and bss_grid with a sample ring model and a reference model

`timescale 1ns / 1ps

`include "bss_defs.vh"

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

// Frequency correction and FFT as the interface specification states them
class FftModel;
  static function longint round_away(real value);
    if (value >= 0.0) return longint'($floor(value + 0.5));
    return -longint'($floor(-value + 0.5));
  endfunction

  static function longint sat(longint value, int bits);
    longint high = (longint'(1) << (bits - 1)) - 1;
    longint low = -(longint'(1) << (bits - 1));
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  static function longint part(logic [31:0] word, int upper);
    logic signed [15:0] value = upper ? word[31:16] : word[15:0];
    return longint'(value);
  endfunction

  // One corrected sample, real part in 15:0
  static function logic [31:0] nco(logic [31:0] x, int coarse, int offset);
    longint phase = (longint'(coarse) * longint'(offset)) & ((longint'(1) << 23) - 1);
    longint index = ((phase + 4096) >>> 13) % 1024;
    real angle = 2.0 * 3.14159265358979323846 * real'(index) / 1024.0;
    longint c = round_away(16384.0 * $cos(angle));
    longint d = round_away(16384.0 * $sin(angle));
    longint re = part(x, 0);
    longint im = part(x, 1);
    longint vr = sat((re * c + im * d + 8192) >>> 14, 16);
    longint vi = sat((im * c - re * d + 8192) >>> 14, 16);
    return {vi[15:0], vr[15:0]};
  endfunction

  // Bins of one symbol, bin K at index K, 18-bit parts
  static function void fft(input longint zr_in[256], input longint zi_in[256],
                           output longint br[256], output longint bi[256], ref int overflows);
    longint zr[256];
    longint zi[256];
    zr = zr_in;
    zi = zi_in;
    for (int t = 0; t < 8; t++) begin
      int h = 128 >> t;
      for (int g = 0; g < 256; g += 2 * h) begin
        for (int j = 0; j < h; j++) begin
          longint ar = zr[g+j];
          longint ai = zi[g+j];
          longint er = ar - zr[g+j+h];
          longint ei = ai - zi[g+j+h];
          real angle = 2.0 * 3.14159265358979323846 * real'(j * (1 << t)) / 256.0;
          longint wr = round_away(16384.0 * $cos(angle));
          longint wi = -round_away(16384.0 * $sin(angle));
          zr[g+j]   = (ar + zr[g+j+h] + 1) >>> 1;
          zi[g+j]   = (ai + zi[g+j+h] + 1) >>> 1;
          zr[g+j+h] = (er * wr - ei * wi + 16384) >>> 15;
          zi[g+j+h] = (er * wi + ei * wr + 16384) >>> 15;
          if (zr[g+j] != sat(
                  zr[g+j], 18
              ) || zi[g+j] != sat(
                  zi[g+j], 18
              ) || zr[g+j+h] != sat(
                  zr[g+j+h], 18
              ) || zi[g+j+h] != sat(
                  zi[g+j+h], 18
              ))
            overflows++;
        end
      end
    end
    for (int k = 0; k < 256; k++) begin
      int p = 0;
      for (int b = 0; b < 8; b++) if (k & (1 << b)) p |= 1 << (7 - b);
      br[k] = zr[p];
      bi[k] = zi[p];
    end
  endfunction
endclass

// One job with what the model expects of it
class Job;
  int unsigned        wstart;
  int                 advance;
  int                 coarse;
  bit                 half;
  int                 id;
  // words in read order: first sample, last sample taken
  int unsigned        word_lo         [   $];
  int unsigned        word_hi         [   $];
  int                 next_word;
  int                 accept_time;
  int                 event_time;
  int                 event_status;
  bit                 cut_seen;
  int unsigned        cut_start;
  int                 done_time;
  bit                 sym_ready       [   4];
  logic        [31:0] expected_bins   [1024];
  bit                 written         [1024];
  int                 writes;
  int                 last_write_time;
  bit                 waited;

  function new(int id_in, int unsigned w, int a, int c, bit h);
    id = id_in;
    wstart = w;
    advance = a;
    coarse = c;
    half = h;
    next_word = 0;
    event_time = -1;
    event_status = `BSS_FFT_OK;
    writes = 0;
    last_write_time = -1;
    for (int l = 0; l < 4; l++) begin
      add_run(274 * l + a, 274 * l + 255);
      if (a > 0) add_run(274 * l, 274 * l + a - 1);
    end
  endfunction

  function void add_run(int first, int last);
    int o = first;
    while (o <= last) begin
      int unsigned s = wstart + o;
      int hi = (s[0] == 1'b0 && o < last) ? o + 1 : o;
      word_lo.push_back(s);
      word_hi.push_back(wstart + hi);
      o = hi + 1;
    end
  endfunction

  // An ending seen at a cycle, the earliest one counts, ties by precedence
  function void note_event(int now, int status);
    if (event_time >= 0 && event_time < now) return;
    if (event_time == now && event_status > status) return;
    event_time   = now;
    event_status = status;
  endfunction
endclass

module tb_bss_fft;

  localparam int TIMEOUT_CYCLES = 3_000_000;
  localparam int RING_WORDS = `BSS_RING_SAMPLES / 2;
  localparam int END_DEADLINE = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   now = 0;

  always #5 clk = ~clk;
  always @(posedge clk) now <= now + 1;

  // DUT ports
  logic job_valid = 1'b0;
  wire job_ready;
  logic [`BSS_JOB_W-1:0] job_data = '0;
  logic flush = 1'b0;
  wire done;
  wire [`BSS_FFT_ST_W-1:0] status;
  wire ring_rd_req;
  wire [`BSS_RING_ADDR_W-1:0] ring_rd_addr;
  wire ring_rd_gnt;
  logic ring_rd_valid = 1'b0;
  logic [`BSS_RING_DATA_W-1:0] ring_rd_data = '0;
  logic [31:0] ring_count = '0;
  logic [31:0] sample_count = '0;
  logic seg_change = 1'b0;
  logic [31:0] seg_start = '0;
  wire grid_wr_en;
  wire grid_wr_half;
  wire [`BSS_GRID_ADDR_W-1:0] grid_wr_addr;
  wire [`BSS_GRID_DATA_W-1:0] grid_wr_data;

  logic [`BSS_OWNER_W-1:0] grid_owner[2];
  logic sss_rd_en = 1'b0;
  logic sss_rd_half = 1'b0;
  logic [`BSS_GRID_ADDR_W-1:0] sss_rd_addr = '0;
  wire [`BSS_GRID_DATA_W-1:0] sss_rd_data;
  logic dmrs_rd_en = 1'b0;
  logic dmrs_rd_half = 1'b0;
  logic [`BSS_GRID_ADDR_W-1:0] dmrs_rd_addr = '0;
  wire [`BSS_GRID_DATA_W-1:0] dmrs_rd_data;

  bss_fft dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job_data     (job_data),
      .flush        (flush),
      .done         (done),
      .status       (status),
      .ring_rd_req  (ring_rd_req),
      .ring_rd_addr (ring_rd_addr),
      .ring_rd_gnt  (ring_rd_gnt),
      .ring_rd_valid(ring_rd_valid),
      .ring_rd_data (ring_rd_data),
      .ring_count   (ring_count),
      .sample_count (sample_count),
      .seg_change   (seg_change),
      .seg_start    (seg_start),
      .grid_wr_en   (grid_wr_en),
      .grid_wr_half (grid_wr_half),
      .grid_wr_addr (grid_wr_addr),
      .grid_wr_data (grid_wr_data)
  );

  bss_grid grid (
      .clk         (clk),
      .rst_n       (rst_n),
      .grid_owner0 (grid_owner[0]),
      .grid_owner1 (grid_owner[1]),
      .fft_wr_en   (grid_wr_en),
      .fft_wr_half (grid_wr_half),
      .fft_wr_addr (grid_wr_addr),
      .fft_wr_data (grid_wr_data),
      .sss_rd_en   (sss_rd_en),
      .sss_rd_half (sss_rd_half),
      .sss_rd_addr (sss_rd_addr),
      .sss_rd_data (sss_rd_data),
      .dmrs_rd_en  (dmrs_rd_en),
      .dmrs_rd_half(dmrs_rd_half),
      .dmrs_rd_addr(dmrs_rd_addr),
      .dmrs_rd_data(dmrs_rd_data)
  );

  // Testbench state
  Prng rng;
  int errors = 0;
  int overflows = 0;
  logic [31:0] grid_model[2][1024];
  bit grid_held[2][1024];
  int writes_checked = 0;
  int reads_checked = 0;
  int grants_checked = 0;
  // scenario counts: overrun at the first read and later, flush while
  // reading and while draining, changes that cut and that did not, jobs
  // that waited for samples
  int overrun_first = 0;
  int overrun_later = 0;
  int flush_reading = 0;
  int flush_draining = 0;
  int cut_jobs = 0;
  int uncut_changes = 0;
  int waited_jobs = 0;
  int saturated_bins = 0;
  int job_count = 0;
  Job job;
  Job finished[$];
  int status_count[4];
  int ok_cycles_max = 0;
  int ok_cycles_min = 1 << 30;
  longint ok_cycles_sum = 0;
  int ok_jobs_timed = 0;
  bit timing_phase = 1'b0;

  function automatic void fail(string message);
    errors++;
    $error("t=%0d: %s", now, message);
  endfunction

  // Ring model. Samples arrive one per period cycles (0: none), a word is
  // written when both its samples are in, and the write takes the port.
  logic [63:0] ring[RING_WORDS];
  logic [31:0] samples[int unsigned];
  int period = 0;
  int period_count = 0;
  int stall_percent = 0;
  int content = 0;
  int tone_step = 0;
  int tone_amplitude = 0;
  int unsigned write_queue[$];
  logic port_free = 1'b1;
  logic write_now = 1'b0;
  logic [1:0] rd_pipe_valid = '0;
  logic [63:0] rd_pipe_data[2];
  int unsigned cut_at = 0;
  bit cut_armed = 1'b0;

  // As in the ring unit, nothing is granted in reset
  assign ring_rd_gnt = rst_n & ring_rd_req & port_free;

  function automatic logic [31:0] make_sample(int unsigned index);
    int re;
    int im;
    case (content)
      0: begin
        re = rng.range(-32768, 32767);
        im = rng.range(-32768, 32767);
      end
      1: begin
        // tone_step is the frequency in 2^-24 cycles a sample
        longint turn = (longint'(index) * longint'(tone_step)) & 64'hff_ffff;
        real angle = 2.0 * 3.14159265358979323846 * real'(turn) / 16777216.0;
        re = int'(FftModel::round_away(real'(tone_amplitude) * $cos(angle)));
        im = int'(FftModel::round_away(real'(tone_amplitude) * $sin(angle)));
        re = int'(FftModel::sat(re + rng.range(-64, 64), 16));
        im = int'(FftModel::sat(im + rng.range(-64, 64), 16));
      end
      4: begin
        // a square wave at bin tone_step, which drives the bins beyond
        // 16 bits
        real angle = 2.0 * 3.14159265358979323846 * real'((index * tone_step) % 256) / 256.0;
        re = $cos(angle) >= 0.0 ? 32767 : -32768;
        im = $sin(angle) >= 0.0 ? 32767 : -32768;
      end
      2: begin
        re = rng.chance(50) ? -32768 : 32767;
        im = rng.chance(50) ? -32768 : 32767;
      end
      default: begin
        re = rng.range(-300, 300);
        im = rng.range(-300, 300);
      end
    endcase
    return {im[15:0], re[15:0]};
  endfunction

  // Arrivals and writes run on these, and the DUT sees them one edge later
  int unsigned stored_count;
  int unsigned arrived_count;
  int append_pending = 0;

  function automatic void ring_write(int unsigned s);
    ring[s[11:1]] = {samples[s+1], samples[s]};
    stored_count  = s + 2;
  endfunction

  always @(posedge clk) begin
    int unsigned s;

    // read return, the read sees the ring before this edge's write
    ring_rd_valid <= rd_pipe_valid[1];
    ring_rd_data <= rd_pipe_data[1];
    rd_pipe_valid[1] <= rd_pipe_valid[0];
    rd_pipe_data[1] <= rd_pipe_data[0];
    rd_pipe_valid[0] <= ring_rd_gnt;
    rd_pipe_data[0] <= ring[ring_rd_addr];

    // write that took the port in this cycle
    if (write_now) ring_write(write_queue.pop_front());

    // arrival
    seg_change <= 1'b0;
    if (period > 0) begin
      period_count = period_count + 1;
      if (period_count >= period) begin
        s = arrived_count;
        period_count = 0;
        samples[s] = make_sample(s);
        arrived_count = s + 1;
        if (s[0]) write_queue.push_back(s - 1);
        if (cut_armed && s == cut_at) begin
          seg_change <= 1'b1;
          seg_start  <= s;
          cut_armed = 1'b0;
        end
      end
    end

    // samples stored at once, for windows that are in the ring when their
    // job starts
    if (append_pending > 0) begin
      while (write_queue.size() > 0) ring_write(write_queue.pop_front());
      for (int i = 0; i < append_pending; i++) begin
        s = arrived_count;
        samples[s] = make_sample(s);
        arrived_count = s + 1;
        if (s[0]) ring_write(s - 1);
      end
      append_pending = 0;
    end

    // port for the next cycle
    if (write_queue.size() > 0) begin
      write_now <= 1'b1;
      port_free <= 1'b0;
    end else begin
      write_now <= 1'b0;
      port_free <= !rng.chance(stall_percent);
    end
    sample_count <= arrived_count;
    ring_count   <= stored_count;
  end

  // Symbol expected_bins of a job, once all its samples are in
  function automatic void model_symbol(Job j, int l);
    longint zr[256];
    longint zi[256];
    longint br[256];
    longint bi[256];
    for (int i = 0; i < 256; i++) begin
      int offset = 274 * l + ((i + j.advance) % 256);
      int unsigned s = j.wstart + offset;
      logic [31:0] v;
      if (!samples.exists(s)) begin
        fail($sformatf("job %0d needs sample %0d that never arrived", j.id, s));
        v = '0;
      end else begin
        v = FftModel::nco(samples[s], j.coarse, offset);
      end
      zr[i] = FftModel::part(v, 0);
      zi[i] = FftModel::part(v, 1);
    end
    FftModel::fft(zr, zi, br, bi, overflows);
    for (int k = 0; k < 240; k++) begin
      int bin = (k + 136) % 256;
      longint re = FftModel::sat(br[bin], 16);
      longint im = FftModel::sat(bi[bin], 16);
      if (re != br[bin] || im != bi[bin]) saturated_bins++;
      j.expected_bins[256*l+k] = {im[15:0], re[15:0]};
    end
    j.sym_ready[l] = 1'b1;
  endfunction

  // Monitor of the DUT ports
  always @(posedge clk) begin
    if (rst_n) begin
      // job accept
      if (job_valid && job_ready) begin
        if (job != null) fail("job accepted while another runs");
        job = new(
            job_count,
            job_data[`BSS_JOB_WSTART],
            int'(job_data[`BSS_JOB_ADVANCE]),
            int'($signed(
                job_data[`BSS_JOB_COARSE]
            )),
            job_data[`BSS_JOB_HALF]
        );
        job_count++;
        job.accept_time = now;
        if (flush) job.note_event(now, `BSS_FFT_FLUSHED);
        if (seg_change && (seg_start - job.wstart) <= 32'd1077) begin
          job.note_event(now, `BSS_FFT_TRUNCATED);
          job.cut_seen  = 1'b1;
          job.cut_start = seg_start;
        end
      end else if (job != null) begin
        // endings seen in this cycle
        if (flush && job.writes + int'(grid_wr_en) < 960) job.note_event(now, `BSS_FFT_FLUSHED);
        if (seg_change && (seg_start - job.wstart) <= 32'd1077) begin
          job.note_event(now, `BSS_FFT_TRUNCATED);
          if (!job.cut_seen) begin
            job.cut_seen  = 1'b1;
            job.cut_start = seg_start;
          end
        end
        if (seg_change && (seg_start - job.wstart) > 32'd1077) uncut_changes++;
        if (job.next_word < job.word_lo.size()) begin
          automatic int age = int'(sample_count - job.word_lo[job.next_word]);
          if (age >= `BSS_RING_SAFE) job.note_event(now, `BSS_FFT_OVERRUN);
          if (int'(ring_count - job.word_hi[job.next_word]) <= 0) job.waited = 1'b1;
        end
      end

      // ring reads
      if (ring_rd_req && ring_rd_gnt) begin
        if (job == null) begin
          fail("ring read without a job");
        end else if (job.next_word >= job.word_lo.size()) begin
          fail($sformatf("job %0d reads more than its %0d words", job.id, job.word_lo.size()));
        end else begin
          automatic int unsigned lo = job.word_lo[job.next_word];
          automatic int unsigned hi = job.word_hi[job.next_word];
          if (ring_rd_addr != lo[11:1])
            fail($sformatf(
                 "job %0d word %0d: address %0d, expected %0d",
                 job.id,
                 job.next_word,
                 ring_rd_addr,
                 lo[11:1]
                 ));
          if (int'(ring_count - hi) <= 0)
            fail($sformatf("job %0d reads sample %0d with ring_count %0d", job.id, hi, ring_count));
          if (int'(sample_count - lo) >= `BSS_RING_SAFE)
            fail($sformatf("job %0d reads sample %0d at sample count %0d", job.id, lo, sample_count
                 ));
          if (job.cut_seen && int'(hi - job.cut_start) >= 0)
            fail($sformatf(
                 "job %0d reads sample %0d after a segment change at %0d", job.id, hi, job.cut_start
                 ));
          if (job.event_time >= 0 && job.event_time <= now)
            fail($sformatf("job %0d reads after its ending at t=%0d", job.id, job.event_time));
          job.next_word++;
          grants_checked++;
        end
      end

      // bin writes
      if (grid_wr_en) begin
        if (job == null) begin
          fail("grid write without a job");
        end else begin
          automatic int addr = int'(grid_wr_addr);
          automatic int l = addr / 256;
          if (grid_wr_half != job.half)
            fail($sformatf("job %0d writes half %0d", job.id, grid_wr_half));
          if (addr % 256 >= 240) fail($sformatf("job %0d writes address %0d", job.id, addr));
          // a segment change ends the job one cycle after the change
          if (job.event_time >= 0 && job.event_time + (job.event_status ==
              `BSS_FFT_TRUNCATED ? 1 : 0) < now)
            fail($sformatf("job %0d writes after its ending at t=%0d", job.id, job.event_time));
          if (!job.sym_ready[l]) model_symbol(job, l);
          if (job.written[addr]) fail($sformatf("job %0d writes address %0d twice", job.id, addr));
          else if (grid_wr_data !== job.expected_bins[addr])
            fail($sformatf(
                 "job %0d address %0d: data %08h, expected %08h",
                 job.id,
                 addr,
                 grid_wr_data,
                 job.expected_bins[addr]
                 ));
          job.written[addr] = 1'b1;
          grid_model[grid_wr_half][addr] = grid_wr_data;
          grid_held[grid_wr_half][addr] = 1'b1;
          writes_checked++;
          job.writes++;
          job.last_write_time = now;
        end
      end

      // ending
      if (done) begin
        if (job == null) begin
          fail("done without a job");
        end else begin
          automatic int expected = job.event_status;
          if (status !== expected[1:0])
            fail($sformatf(
                 "job %0d ends with status %0d, expected %0d (event at t=%0d)",
                 job.id,
                 status,
                 expected,
                 job.event_time
                 ));
          if (job.event_time >= 0 && now - job.event_time > END_DEADLINE)
            fail($sformatf("job %0d done %0d cycles after its ending", job.id, now - job.event_time
                 ));
          if (expected == `BSS_FFT_OK && job.writes != 960)
            fail($sformatf("job %0d ends OK after %0d writes", job.id, job.writes));
          if (job.last_write_time >= now) fail("done in the cycle of a write");
          job.done_time = now;
          if (job.waited) waited_jobs++;
          case (expected)
            `BSS_FFT_OVERRUN:
            if (job.next_word == 0) overrun_first++;
            else overrun_later++;
            `BSS_FFT_FLUSHED:
            if (job.next_word < job.word_lo.size()) flush_reading++;
            else flush_draining++;
            `BSS_FFT_TRUNCATED: cut_jobs++;
            default: ;
          endcase
          status_count[status]++;
          if (expected == `BSS_FFT_OK && timing_phase) begin
            automatic int cycles = now - job.accept_time;
            ok_jobs_timed++;
            ok_cycles_sum += cycles;
            if (cycles > ok_cycles_max) ok_cycles_max = cycles;
            if (cycles < ok_cycles_min) ok_cycles_min = cycles;
          end
          finished.push_back(job);
          job = null;
        end
      end
    end
  end

  // Reads every written bin of an ended job back through the grid, as the
  // SSS or the DMRS would, while the FFT fills the other half
  bit half_busy[2];
  Job readback_queue[$];

  always @(negedge clk) begin
    while (finished.size() > 0) begin
      automatic Job j = finished.pop_front();
      if (j.writes > 0) readback_queue.push_back(j);
      else half_busy[j.half] = 1'b0;
    end
  end

  initial begin
    grid_owner[0] = `BSS_OWNER_FFT;
    grid_owner[1] = `BSS_OWNER_FFT;
    forever begin
      Job j;
      bit use_dmrs;
      int addresses[$];
      int issued;
      int tag[2];
      @(negedge clk);
      if (readback_queue.size() == 0) continue;
      j = readback_queue.pop_front();
      use_dmrs = rng.chance(50);
      grid_owner[j.half] = use_dmrs ? `BSS_OWNER_DMRS : `BSS_OWNER_SSS;
      addresses.delete();
      for (int a = 0; a < 1024; a++) if (j.written[a]) addresses.push_back(a);
      issued = 0;
      tag = '{-1, -1};
      while (issued < addresses.size() || tag[0] >= 0 || tag[1] >= 0) begin
        automatic int address = -1;
        if (tag[1] >= 0) begin
          automatic logic [31:0] seen = use_dmrs ? dmrs_rd_data : sss_rd_data;
          if (seen !== j.expected_bins[tag[1]])
            fail($sformatf(
                 "job %0d half %0d address %0d reads %08h, expected %08h",
                 j.id,
                 j.half,
                 tag[1],
                 seen,
                 j.expected_bins[tag[1]]
                 ));
          reads_checked++;
        end
        if (issued < addresses.size() && !rng.chance(10)) begin
          address = addresses[issued];
          issued++;
        end
        sss_rd_en = !use_dmrs && address >= 0;
        dmrs_rd_en = use_dmrs && address >= 0;
        sss_rd_half = j.half;
        dmrs_rd_half = j.half;
        sss_rd_addr = address[9:0];
        dmrs_rd_addr = address[9:0];
        tag[1] = tag[0];
        tag[0] = address;
        @(negedge clk);
      end
      sss_rd_en = 1'b0;
      dmrs_rd_en = 1'b0;
      grid_owner[j.half] = `BSS_OWNER_FFT;
      half_busy[j.half] = 1'b0;
    end
  end

  // Job issue: waits for the half, then offers the job in the next cycle
  task automatic issue(int unsigned w, int a, int c, bit h, int flush_after = -1,
                       bit wait_done = 1'b1);
    int start_count = job_count;
    while (half_busy[h] || !job_ready || job != null) @(negedge clk);
    job_data = '0;
    job_data[`BSS_JOB_WSTART] = w;
    job_data[`BSS_JOB_ADVANCE] = a[4:0];
    job_data[`BSS_JOB_COARSE] = c[15:0];
    job_data[`BSS_JOB_HALF] = h;
    job_valid = 1'b1;
    if (flush_after == 0) flush = 1'b1;
    @(negedge clk);
    job_valid = 1'b0;
    flush = 1'b0;
    if (job_count != start_count + 1) fail("job not taken while job_ready was high");
    half_busy[h] = 1'b1;
    if (flush_after > 0) begin
      repeat (flush_after - 1) @(negedge clk);
      flush = 1'b1;
      @(negedge clk);
      flush = 1'b0;
    end
    if (wait_done) wait_for_idle();
  endtask

  task automatic wait_for_idle();
    while (job != null) @(negedge clk);
  endtask

  // Stores n more samples at the next edge
  task automatic store_ahead(int n);
    append_pending = n;
    @(negedge clk);
  endtask

  function automatic int random_coarse();
    case (rng.range(
        0, 5
    ))
      0: return rng.range(14700, 14800);
      1: return rng.range(-14800, -14700);
      2: return 32767;
      3: return -32768;
      4: return 0;
      default: return rng.range(-32768, 32767);
    endcase
  endfunction

  bit next_half = 1'b0;

  function automatic bit take_half();
    next_half = !next_half;
    return !next_half;
  endfunction

  // Phases
  task automatic phase_advances();
    period = 2;
    stall_percent = 0;
    timing_phase = 1'b1;
    for (int a = 0; a <= `BSS_ADVANCE_MAX; a++) begin
      for (int parity = 0; parity < 2; parity++) begin
        int unsigned w;
        content = rng.range(0, 3);
        store_ahead(1100 + rng.range(0, 200));
        w = sample_count - 1100 - rng.range(0, 100);
        w[0] = parity[0];
        if (sample_count - w < 1078) w = w - 2;
        issue(w, a, random_coarse(), take_half(), -1, 1'b0);
      end
    end
    wait_for_idle();
    timing_phase = 1'b0;
  endtask

  task automatic phase_tones();
    period = 2;
    stall_percent = 5;
    for (int n = 0; n < 12; n++) begin
      int unsigned w;
      int c = random_coarse();
      content = 1;
      // a tone at the coarse offset plus up to 40 subcarriers, often at full
      // scale
      tone_step = 2 * c + rng.range(-40, 40) * 65536;
      tone_amplitude = rng.chance(50) ? 32767 : rng.range(1000, 30000);
      store_ahead(1200);
      w = sample_count - 1100 - rng.range(0, 90);
      issue(w, rng.range(0, 17), c, take_half());
    end
    content = 4;
    for (int n = 0; n < 3; n++) begin
      tone_step = rng.range(0, 255);
      store_ahead(1200);
      issue(sample_count - 1100 - rng.range(0, 90), rng.range(0, 17), 0, take_half());
    end
    content = 2;
    store_ahead(1200);
    issue(sample_count - 1150, rng.range(0, 17), -32768, take_half());
    issue(sample_count - 1120, rng.range(0, 17), 32767, take_half());
    content = 0;
  endtask

  task automatic phase_waiting();
    int periods[3] = '{2, 8, 16};
    stall_percent = 10;
    foreach (periods[p]) begin
      period = periods[p];
      for (int n = 0; n < 2; n++) begin
        content = rng.range(0, 3);
        issue(sample_count + rng.range(-600, 200), rng.range(0, 17), random_coarse(), take_half());
      end
    end
    period = 2;
  endtask

  task automatic phase_overrun();
    period = 2;
    stall_percent = 0;
    // too old at the first read
    for (int n = 0; n < 3; n++) begin
      store_ahead(200);
      issue(sample_count - 4080 - rng.range(0, 40), rng.range(0, 17), random_coarse(), take_half());
    end
    // ages past the limit while the port is mostly taken
    stall_percent = 85;
    for (int n = 0; n < 3; n++) begin
      store_ahead(200);
      issue(sample_count - 3700 - rng.range(0, 200), rng.range(0, 17), random_coarse(),
            take_half());
    end
    // exactly at the limit and one short of it, with no sample arriving
    stall_percent = 0;
    period = 0;
    for (int n = 0; n < 4; n++) begin
      int a = rng.range(0, 17);
      store_ahead(200);
      issue(sample_count - 4079 - (n % 2) - a, a, random_coarse(), take_half());
    end
    period = 2;
  endtask

  task automatic phase_truncation();
    period = 2;
    stall_percent = 10;
    for (int n = 0; n < 9; n++) begin
      int unsigned w = sample_count + rng.range(-300, 100);
      case (n % 3)
        0: cut_at = w - rng.range(1, 50);
        1: cut_at = w + rng.range(0, 1077);
        default: cut_at = w + 1078 + rng.range(0, 50);
      endcase
      if (int'(cut_at - sample_count) < 0) cut_at = sample_count + 2;
      cut_armed = 1'b1;
      issue(w, rng.range(0, 17), random_coarse(), take_half());
      cut_armed = 1'b0;
    end
    // at the very end of the window and right at its start
    for (int n = 0; n < 2; n++) begin
      int unsigned w = sample_count + 10;
      cut_at = n ? w + 1077 : w;
      cut_armed = 1'b1;
      issue(w, rng.range(0, 17), random_coarse(), take_half());
      cut_armed = 1'b0;
    end
  endtask

  task automatic phase_flush();
    period = 2;
    stall_percent = 10;
    for (int n = 0; n < 10; n++) begin
      int when;
      store_ahead(1200);
      case (n % 4)
        0: when = rng.range(1, 1000);
        1: when = rng.range(1040, 1330);
        2: when = 0;
        default: when = rng.range(1, 5);
      endcase
      issue(sample_count - 1100 - rng.range(0, 50), rng.range(0, 17), random_coarse(), take_half(),
            when);
    end
    // while waiting for samples
    issue(sample_count + 100, rng.range(0, 17), random_coarse(), take_half(), rng.range(50, 400));
  endtask

  task automatic phase_random(int count);
    for (int n = 0; n < count; n++) begin
      period = rng.range(0, 3) == 0 ? 8 : 2;
      stall_percent = rng.range(0, 30);
      content = rng.range(0, 3);
      if (rng.chance(70)) store_ahead(rng.range(0, 1300));
      issue(sample_count - rng.range(0, 1500), rng.range(0, 17), random_coarse(), take_half(),
            rng.chance(15) ? rng.range(0, 1400) : -1);
    end
  endtask

  // Job data counts only while job_valid is high, so we keep changing it
  // while each job runs. Its window then lies at least 2^30 samples back,
  // and a read that took its distances from it would end the job OVERRUN.
  task automatic phase_job_port();
    for (int n = 0; n < 8; n++) begin
      int unsigned w;
      period = n < 4 ? 0 : 2;
      stall_percent = n < 4 ? 0 : 10;
      content = rng.range(0, 3);

      // the last job waits for its samples
      if (n < 7) begin
        store_ahead(1200);
        w = sample_count - 1100 - rng.range(0, 50);
      end else begin
        w = sample_count + rng.range(2, 200);
      end
      issue(w, rng.range(0, 17), random_coarse(), take_half(), -1, 1'b0);

      // other jobs on the port
      while (job != null) begin
        job_data = `BSS_JOB_W'({rng.word(), rng.word()});
        job_data[`BSS_JOB_WSTART] = w - 32'h4000_0000 - rng.range(0, 4095);
        @(negedge clk);
      end
    end
    period = 2;
    stall_percent = 0;
  endtask

  // A job offered in the first cycle after a reset. The job before the
  // reset overruns at once, and its window must not reach the new job.
  task automatic phase_reset_offer();
    int unsigned w;
    int start_count;
    bit h;
    period = 2;
    stall_percent = 0;
    store_ahead(200);
    issue(sample_count - 4200 - rng.range(0, 50), 0, random_coarse(), take_half());
    store_ahead(1200);
    while (readback_queue.size() != 0 || half_busy[0] || half_busy[1]) @(negedge clk);

    rst_n = 1'b0;
    repeat (3) @(negedge clk);

    // offered with the release
    w = sample_count - 1100 - rng.range(0, 50);
    h = take_half();
    start_count = job_count;
    job_data = '0;
    job_data[`BSS_JOB_WSTART] = w;
    job_data[`BSS_JOB_ADVANCE] = 5'(rng.range(0, 17));
    job_data[`BSS_JOB_COARSE] = 16'(random_coarse());
    job_data[`BSS_JOB_HALF] = h;
    job_valid = 1'b1;
    rst_n = 1'b1;
    @(negedge clk);
    job_valid = 1'b0;
    if (job_count != start_count + 1) fail("job offered with the reset release not taken");
    half_busy[h] = 1'b1;
    wait_for_idle();
  endtask

  // Reads of a half that another client owns reach no macro, and the grid
  // checker counts them
  task automatic phase_foreign();
    int seen_enable = 0;
    grid.u_chk.allow_foreign = 1'b1;
    grid_owner[0] = `BSS_OWNER_DMRS;
    grid_owner[1] = `BSS_OWNER_SSS;
    for (int n = 0; n < 8; n++) begin
      sss_rd_en = n % 2 == 0;
      sss_rd_half = 1'b0;
      dmrs_rd_en = n % 2 == 1;
      dmrs_rd_half = 1'b1;
      sss_rd_addr = 10'(n);
      dmrs_rd_addr = 10'(n);
      #1;
      if (grid.ram_en != 2'b00) seen_enable++;
      @(negedge clk);
    end
    sss_rd_en = 1'b0;
    dmrs_rd_en = 1'b0;
    grid_owner[0] = `BSS_OWNER_FFT;
    grid_owner[1] = `BSS_OWNER_FFT;
    @(negedge clk);
    grid.u_chk.allow_foreign = 1'b0;
    if (seen_enable != 0) fail($sformatf("%0d foreign reads reached a macro", seen_enable));
    if (grid.u_chk.foreign_count != 8)
      fail($sformatf("grid checker flagged %0d of 8 foreign reads", grid.u_chk.foreign_count));
  endtask

  // One client owns both halves and reads them in random order
  task automatic phase_both_halves();
    int tag_half[2] = '{-1, -1};
    int tag_addr[2];
    for (int client = 0; client < 2; client++) begin
      grid_owner[0] = client ? `BSS_OWNER_DMRS : `BSS_OWNER_SSS;
      grid_owner[1] = grid_owner[0];
      for (int n = 0; n < 400; n++) begin
        int half = rng.range(0, 1);
        int addr = rng.range(0, 1023);
        bit read = n < 398 && grid_held[half][addr];
        if (tag_half[1] >= 0) begin
          logic [31:0] seen;
          seen = client ? dmrs_rd_data : sss_rd_data;
          if (seen !== grid_model[tag_half[1]][tag_addr[1]])
            fail($sformatf(
                 "half %0d address %0d reads %08h, expected %08h",
                 tag_half[1],
                 tag_addr[1],
                 seen,
                 grid_model[tag_half[1]][tag_addr[1]]
                 ));
          reads_checked++;
        end
        sss_rd_en = read && client == 0;
        dmrs_rd_en = read && client == 1;
        sss_rd_half = half[0];
        dmrs_rd_half = half[0];
        sss_rd_addr = addr[9:0];
        dmrs_rd_addr = addr[9:0];
        tag_half[1] = tag_half[0];
        tag_addr[1] = tag_addr[0];
        tag_half[0] = read ? half : -1;
        tag_addr[0] = addr;
        @(negedge clk);
      end
    end
    sss_rd_en = 1'b0;
    dmrs_rd_en = 1'b0;
    grid_owner[0] = `BSS_OWNER_FFT;
    grid_owner[1] = `BSS_OWNER_FFT;
  endtask

  // Watchdog
  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

  initial begin
    automatic longint unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng = new(seed);
    // sample indices start close to the 32-bit wrap, so windows cross it
    arrived_count = 32'hffff_f000 + (rng.range(0, 255) << 1);
    stored_count = arrived_count;
    seg_start = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    store_ahead(2000);

    phase_advances();
    $display("t=%0d: phase_advances done, %0d errors", now, errors);
    phase_tones();
    $display("t=%0d: phase_tones done, %0d errors", now, errors);
    phase_waiting();
    $display("t=%0d: phase_waiting done, %0d errors", now, errors);
    phase_overrun();
    $display("t=%0d: phase_overrun done, %0d errors", now, errors);
    phase_truncation();
    $display("t=%0d: phase_truncation done, %0d errors", now, errors);
    phase_flush();
    $display("t=%0d: phase_flush done, %0d errors", now, errors);
    phase_random(150);
    $display("t=%0d: phase_random done, %0d errors", now, errors);
    phase_job_port();
    $display("t=%0d: phase_job_port done, %0d errors", now, errors);
    phase_reset_offer();
    $display("t=%0d: phase_reset_offer done, %0d errors", now, errors);

    wait_for_idle();
    while (readback_queue.size() != 0 || half_busy[0] || half_busy[1]) @(negedge clk);
    repeat (5) @(negedge clk);
    phase_both_halves();
    $display("t=%0d: phase_both_halves done, %0d errors", now, errors);
    phase_foreign();
    $display("t=%0d: phase_foreign done, %0d errors", now, errors);
    if (overflows != 0) fail($sformatf("%0d model stage values beyond 18 bits", overflows));
    errors += dut.u_chk.error_count + grid.u_chk.error_count;
    $display("jobs %0d: ok %0d, overrun %0d, truncated %0d, flushed %0d", job_count,
             status_count[0], status_count[1], status_count[2], status_count[3]);
    $display("ring reads %0d, bin writes %0d, grid reads %0d checked", grants_checked,
             writes_checked, reads_checked);
    $display(
        "cycles from accept to done, all samples stored: min %0d, mean %0d, max %0d (%0d jobs)",
        ok_cycles_min, int'(ok_cycles_sum / (ok_jobs_timed > 0 ? ok_jobs_timed : 1)),
        ok_cycles_max, ok_jobs_timed);
    $display("overrun at the first read %0d, later %0d; flush while reading %0d, draining %0d",
             overrun_first, overrun_later, flush_reading, flush_draining);
    $display("jobs cut %0d, changes that cut nothing %0d, jobs that waited for samples %0d",
             cut_jobs, uncut_changes, waited_jobs);
    $display("bins saturated to 16 bits %0d", saturated_bins);
    if (overrun_first == 0 || overrun_later == 0 || flush_reading == 0 || flush_draining == 0 ||
        cut_jobs == 0 || uncut_changes == 0 || waited_jobs == 0 || saturated_bins == 0)
      fail("a scenario was never reached");
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
  end

endmodule
