// Bound checks on bpb_ingest

`include "bpb_defs.vh"

module bpb_ingest_chk (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        s_axis_tvalid,
    input logic                                        s_axis_tready,
    input logic [`BPB_LLRS_PER_BEAT*`BPB_LLR_IN_W-1:0] s_axis_tdata,
    input logic [                    `BPB_TUSER_W-1:0] s_axis_tuser,
    input logic                                        s_axis_tlast,
    input logic                                        slot_free,
    input logic [                     `BPB_SLOT_W-1:0] alloc_slot,
    input logic                                        job_start,
    input logic [                     `BPB_SLOT_W-1:0] job_start_slot,
    input logic                                        job_end,
    input logic [                     `BPB_SLOT_W-1:0] job_end_slot,
    input logic                                        replay_start,
    input logic                                        replay_busy,
    input logic                                        rp_valid,
    input logic [                     `BPB_WORD_W-1:0] rp_word,
    input logic                                        rp_last
);

  // Checks hold off until a first reset has been applied, because the design
  // and the registers here start from a random state.
  logic reset_seen;
  wire  armed = rst_n && reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  localparam logic [`BPB_WORD_W-1:0] LAST_WORD = `BPB_WORD_W'(`BPB_WORDS - 1);

  logic                   beat_fire;
  logic                   open_reg;
  logic [`BPB_SLOT_W-1:0] open_slot_reg;
  logic [  `BPB_WORD_W:0] words_reg;

  assign beat_fire = s_axis_tvalid && s_axis_tready;

  // Job and replay tracking
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg      <= 1'b0;
      open_slot_reg <= '0;
      words_reg     <= '0;
    end else begin
      if (beat_fire) begin
        open_reg <= !s_axis_tlast;
        if (!open_reg) begin
          open_slot_reg <= alloc_slot;
        end
      end
      if (replay_start) begin
        words_reg <= '0;
      end else if (rp_valid) begin
        words_reg <= words_reg + 1'b1;
      end
    end
  end

  // Stream rules
  a_valid_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(s_axis_tvalid))
  else $error("%m: tvalid unknown");

  a_beat_known :
  assert property (@(posedge clk) disable iff (!armed) s_axis_tvalid |-> !$isunknown(
      {s_axis_tdata, s_axis_tuser, s_axis_tlast}
  ))
  else $error("%m: beat with unknown data, tuser or tlast");

  a_valid_held :
  assert property (@(posedge clk) disable iff (!armed)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid)
  else $error("%m: tvalid withdrawn before its handshake");

  a_beat_held :
  assert property (@(posedge clk) disable iff (!armed) s_axis_tvalid && !s_axis_tready |=> $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tuser
  ) && $stable(
      s_axis_tlast
  ))
  else $error("%m: beat changed before its handshake");

  a_ready_low_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !s_axis_tready)
  else $error("%m: tready high in reset");

  a_ready_in_job :
  assert property (@(posedge clk) disable iff (!armed) open_reg |-> s_axis_tready)
  else $error("%m: tready low inside a job");

  a_ready_between_jobs :
  assert property (@(posedge clk) disable iff (!armed) !open_reg |-> s_axis_tready == slot_free)
  else $error("%m: tready differs from slot_free before a first beat");

  // Job events
  a_start_at_first_beat :
  assert property (@(posedge clk) disable iff (!armed) job_start == (beat_fire && !open_reg))
  else $error("%m: job_start without a first beat, or a first beat without job_start");

  a_start_slot :
  assert property (@(posedge clk) disable iff (!armed) job_start |-> job_start_slot == alloc_slot)
  else $error("%m: job_start_slot differs from alloc_slot");

  a_end_at_tlast :
  assert property (@(posedge clk) disable iff (!armed) job_end == (beat_fire && s_axis_tlast))
  else $error("%m: job_end without tlast, or tlast without job_end");

  a_one_end_per_start :
  assert property (@(posedge clk) disable iff (!armed) job_end |-> open_reg || job_start)
  else $error("%m: job_end of no started job");

  a_end_slot :
  assert property (@(posedge clk) disable iff (!armed)
      job_end |-> job_end_slot == (open_reg ? open_slot_reg : job_start_slot))
  else $error("%m: job_end_slot differs from the job's slot");

  // Replay
  a_replay_idle :
  assert property (@(posedge clk) disable iff (!armed) replay_start |-> !replay_busy)
  else $error("%m: replay_start while a replay runs");

  a_replay_begins :
  assert property (@(posedge clk) disable iff (!armed)
      replay_start |-> ##[1:8] (rp_valid && rp_word == '0))
  else $error("%m: replay did not begin");

  a_replay_steps :
  assert property (@(posedge clk) disable iff (!armed)
      rp_valid && !rp_last |=> rp_valid && rp_word == $past(
      rp_word
  ) + 1'b1)
  else $error("%m: replay stalled or skipped a word");

  a_replay_last :
  assert property (@(posedge clk) disable iff (!armed) rp_last |-> rp_valid && rp_word == LAST_WORD)
  else $error("%m: rp_last away from word 63");

  a_replay_length :
  assert property (@(posedge clk) disable iff (!armed) rp_last |-> words_reg == `BPB_WORDS - 1)
  else $error("%m: replay of %0d words", words_reg + 1);

  a_replay_inside :
  assert property (@(posedge clk) disable iff (!armed) rp_valid |-> replay_busy)
  else $error("%m: rp_valid outside a replay");

endmodule

bind bpb_ingest bpb_ingest_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .s_axis_tdata  (s_axis_tdata),
    .s_axis_tuser  (s_axis_tuser),
    .s_axis_tlast  (s_axis_tlast),
    .slot_free     (slot_free),
    .alloc_slot    (alloc_slot),
    .job_start     (job_start),
    .job_start_slot(job_start_slot),
    .job_end       (job_end),
    .job_end_slot  (job_end_slot),
    .replay_start  (replay_start),
    .replay_busy   (replay_busy),
    .rp_valid      (rp_valid),
    .rp_word       (rp_word),
    .rp_last       (rp_last)
);
