// Framing properties of the formal proof, for simulation

`include "bpb_defs.vh"

module bpb_ingest_formal_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    s_axis_tvalid,
    input logic                    s_axis_tready,
    input logic [`BPB_TUSER_W-1:0] s_axis_tuser,
    input logic                    s_axis_tlast,
    input logic                    slot_free,
    input logic [ `BPB_SLOT_W-1:0] alloc_slot,
    input logic                    job_start,
    input logic [  `BPB_CTX_W-1:0] job_start_ctx,
    input logic [  `BPB_TAG_W-1:0] job_start_tag,
    input logic [ `BPB_SLOT_W-1:0] job_start_slot,
    input logic                    job_end,
    input logic [ `BPB_SLOT_W-1:0] job_end_slot,
    input logic                    job_end_malformed,
    input logic                    abort_cmd,
    input logic [  `BPB_CTX_W-1:0] abort_ctx,
    input logic                    wr_en,
    input logic                    wr_bank_b,
    input logic [             7:0] wr_addr,
    // internal state
    input logic                    in_job,
    input logic                    drain,
    input logic                    bad_state,
    input logic [ `BPB_BEAT_W-1:0] beat_state,
    input logic [ `BPB_SLOT_W-1:0] slot_state,
    input logic [`BPB_TUSER_W-1:0] tuser_state
);

  localparam int LAST_BEAT = `BPB_BEATS - 1;

  // Checks start at the first reset, because the state before it is random
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT
  logic off;

  assign off = rst_n !== 1'b1 || !reset_seen;

  always @(posedge clk) if (rst_n === 1'b0) reset_seen <= 1'b1;


  // Reference of the job on the stream
  logic                    open;
  logic [             7:0] count;
  logic [`BPB_TUSER_W-1:0] first_tuser;
  logic [ `BPB_SLOT_W-1:0] job_slot;
  logic                    bad;
  logic                    aborted;
  logic                    beat;
  logic [             7:0] index;
  logic [`BPB_TUSER_W-1:0] tuser_now;
  logic [ `BPB_SLOT_W-1:0] slot_now;
  logic                    abort_now;
  logic                    tuser_changed;
  logic                    short_job;
  logic                    long_job;
  logic                    malformed;
  logic                    write_due;
  logic [ `BPB_SLOT_W-1:0] write_slot;
  logic [ `BPB_BEAT_W-1:0] write_beat;

  assign beat = rst_n && s_axis_tvalid && s_axis_tready;
  assign index = open ? count : 8'd0;
  assign tuser_now = open ? first_tuser : s_axis_tuser;
  assign slot_now = open ? job_slot : alloc_slot;
  assign abort_now = abort_cmd && abort_ctx == tuser_now[`BPB_TUSER_CTX_MSB:`BPB_TUSER_CTX_LSB];
  assign tuser_changed = open && s_axis_tuser != first_tuser;
  assign short_job = s_axis_tlast && index < 8'(LAST_BEAT);
  assign long_job = !s_axis_tlast && index == 8'(LAST_BEAT);
  assign malformed = !(aborted && open) && !abort_now &&
      (bad && open || tuser_changed || short_job);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open    <= 1'b0;
      count   <= '0;
      bad     <= 1'b0;
      aborted <= 1'b0;
    end else begin
      if (beat && !open) begin
        first_tuser <= s_axis_tuser;
        job_slot    <= alloc_slot;
      end
      if (beat) begin
        open    <= !s_axis_tlast;
        count   <= (index == 8'hFF) ? index : index + 8'd1;
        bad     <= !s_axis_tlast && (bad && open || tuser_changed || long_job);
        aborted <= !s_axis_tlast && (aborted && open || abort_now);
      end else if (open) begin
        aborted <= aborted || abort_now;
      end
    end
    write_due  <= beat && !(aborted && open) && !abort_now && index < 8'(`BPB_BEATS);
    write_slot <= slot_now;
    write_beat <= index[`BPB_BEAT_W-1:0];
  end

  // verilog_format: off
  a_one_start: assert property (@(posedge clk) disable iff (off) job_start == (beat && !open))
    else $error("%m: job_start %b, first beat %b", job_start, beat && !open);

  a_start_slot: assert property (@(posedge clk) disable iff (off)
      job_start |-> slot_free && job_start_slot == alloc_slot &&
          job_start_ctx == s_axis_tuser[`BPB_TUSER_CTX_MSB:`BPB_TUSER_CTX_LSB] &&
          job_start_tag == s_axis_tuser[`BPB_TUSER_TAG_MSB:`BPB_TUSER_TAG_LSB])
    else $error("%m: job_start without a free slot or with the wrong slot, context or tag");

  a_one_end: assert property (@(posedge clk) disable iff (off) job_end == (beat && s_axis_tlast))
    else $error("%m: job_end %b, tlast beat %b", job_end, beat && s_axis_tlast);

  a_end_slot: assert property (@(posedge clk) disable iff (off)
      job_end |-> job_end_slot == slot_now)
    else $error("%m: job_end names slot %0d, the job holds %0d", job_end_slot, slot_now);

  a_ready_in_job: assert property (@(posedge clk) disable iff (off) open |-> s_axis_tready)
    else $error("%m: tready low inside a job");

  a_malformed: assert property (@(posedge clk) disable iff (off)
      job_end |-> job_end_malformed == malformed)
    else $error("%m: job_end_malformed %b, expected %b", job_end_malformed, malformed);

  a_writes: assert property (@(posedge clk) disable iff (off) wr_en == write_due)
    else $error("%m: job buffer write %b, expected %b", wr_en, write_due);

  a_write_place: assert property (@(posedge clk) disable iff (off)
      wr_en |-> wr_addr == {write_slot, write_beat[`BPB_WORD_W-1:0]} &&
          wr_bank_b == (write_beat >= `BPB_BANK_A_BEATS))
    else $error("%m: beat %0d of slot %0d written at %h", write_beat, write_slot, wr_addr);
  // Framing state against the reference, the invariant of the proof
  a_state: assert property (@(posedge clk) disable iff (off)
      in_job == open && (open ?
          slot_state == job_slot && tuser_state == first_tuser && bad_state == bad &&
              drain == aborted && beat_state == (count > 8'(`BPB_BEATS) ?
                  `BPB_BEAT_W'(`BPB_BEATS) : count[`BPB_BEAT_W-1:0]) :
          !bad_state && !drain))
    else $error("%m: framing state differs from the reference of the job on the stream");
  // verilog_format: on

endmodule

bind bpb_ingest bpb_ingest_formal_chk u_formal_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_tvalid    (s_axis_tvalid),
    .s_axis_tready    (s_axis_tready),
    .s_axis_tuser     (s_axis_tuser),
    .s_axis_tlast     (s_axis_tlast),
    .slot_free        (slot_free),
    .alloc_slot       (alloc_slot),
    .job_start        (job_start),
    .job_start_ctx    (job_start_ctx),
    .job_start_tag    (job_start_tag),
    .job_start_slot   (job_start_slot),
    .job_end          (job_end),
    .job_end_slot     (job_end_slot),
    .job_end_malformed(job_end_malformed),
    .abort_cmd        (abort_cmd),
    .abort_ctx        (abort_ctx),
    .wr_en            (wr_en_reg),
    .wr_bank_b        (wr_bank_b_reg),
    .wr_addr          (wr_addr_reg),
    .in_job           (in_job_reg),
    .drain            (drain_reg),
    .bad_state        (bad_reg),
    .beat_state       (beat_reg),
    .slot_state       (slot_reg),
    .tuser_state      (tuser_reg)
);
