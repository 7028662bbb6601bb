// Bound checks on bpd_ingest

`include "bpd_defs.vh"

module bpd_ingest_chk (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         s_axis_tvalid,
    input logic                         s_axis_tready,
    input logic [ `BPD_BEAT_DATA_W-1:0] s_axis_tdata,
    input logic [     `BPD_TUSER_W-1:0] s_axis_tuser,
    input logic                         s_axis_tlast,
    input logic                         occ_slot_avail,
    input logic [       `BPD_OCC_W-1:0] occ_free_slot,
    input logic                         occ_accept,
    input logic                         occ_start,
    input logic [       `BPD_OCC_W-1:0] occ_start_slot,
    input logic                         occ_start_buf,
    input logic                         occ_end,
    input logic [       `BPD_OCC_W-1:0] occ_end_slot,
    input logic [       `BPD_MAL_W-1:0] occ_end_reason,
    input logic                         occ_end_aborted,
    input logic [`BPD_NUM_CCE_BUFS-1:0] buf_release,
    input logic                         rd_en,
    input logic                         rd_buf,
    // Internal
    input logic                         wr_en_reg,
    input logic                         wr_buf_reg
);

  // Checks hold off until a first reset has been applied, because the design
  // and the registers here start from a random state.
  logic reset_seen;
  wire  armed = rst_n && reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  localparam int BUFS = `BPD_NUM_CCE_BUFS;

  logic                  beat_fire;
  logic                  open_reg;
  logic                  ending_reg;
  logic [`BPD_OCC_W-1:0] open_slot_reg;
  logic                  open_buf_reg;
  logic [      BUFS-1:0] owned_reg;
  logic [      BUFS-1:0] streaming_reg;
  logic [      BUFS-1:0] streaming;

  assign beat_fire = s_axis_tvalid && s_axis_tready;

  // Occasion and buffer tracking
  // A buffer streams from its first beat to the occ_end that follows its
  // tlast, and is owned from the first beat to its release.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg      <= 1'b0;
      ending_reg    <= 1'b0;
      open_slot_reg <= '0;
      open_buf_reg  <= 1'b0;
      owned_reg     <= '0;
      streaming_reg <= '0;
    end else begin
      if (beat_fire) begin
        open_reg <= !s_axis_tlast;
      end
      ending_reg <= beat_fire && s_axis_tlast;
      if (occ_start) begin
        open_slot_reg <= occ_start_slot;
        open_buf_reg  <= occ_start_buf;
      end
      owned_reg <= (owned_reg & ~buf_release) | (occ_start ? BUFS'(1) << occ_start_buf : '0);
      streaming_reg <= (streaming_reg & ~(occ_end ? BUFS'(1) << open_buf_reg : '0)) |
          (occ_start ? BUFS'(1) << occ_start_buf : '0);
    end
  end

  assign streaming = streaming_reg;

  // Stream rules
  a_beat_known :
  assert property (@(posedge clk) disable iff (!armed) s_axis_tvalid |-> !$isunknown(
      {s_axis_tdata, s_axis_tuser, s_axis_tlast}
  ))
  else $error("%m: beat with unknown data, tuser or tlast");

  a_ready_low_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !s_axis_tready)
  else $error("%m: tready high in reset");

  a_ready_in_occasion :
  assert property (@(posedge clk) disable iff (!armed) open_reg |-> s_axis_tready)
  else $error("%m: tready low inside an occasion");

  a_ready_needs_slot :
  assert property (@(posedge clk) disable iff (!armed) !open_reg && s_axis_tready |-> occ_slot_avail)
  else $error("%m: tready high before a first beat with no slot free");

  a_ready_needs_buffer :
  assert property (@(posedge clk) disable iff (!armed) !open_reg && s_axis_tready |-> owned_reg != '1)
  else $error("%m: tready high before a first beat with no buffer free");

  // Occasion events
  a_start_at_first_beat :
  assert property (@(posedge clk) disable iff (!armed)
      occ_start == (beat_fire && !open_reg) && occ_accept == occ_start)
  else $error("%m: occ_start or occ_accept without a first beat, or a first beat without them");

  a_start_slot :
  assert property (@(posedge clk) disable iff (!armed) occ_start |-> occ_start_slot == occ_free_slot)
  else $error("%m: occ_start_slot differs from occ_free_slot");

  a_start_free_buffer :
  assert property (@(posedge clk) disable iff (!armed) occ_start |-> !owned_reg[occ_start_buf])
  else $error("%m: occasion started in an owned buffer");

  a_end_after_tlast :
  assert property (@(posedge clk) disable iff (!armed) occ_end == ending_reg)
  else $error("%m: occ_end not in the cycle after a consumed tlast");

  a_one_end_per_start :
  assert property (@(posedge clk) disable iff (!armed) occ_end |-> streaming_reg[open_buf_reg])
  else $error("%m: occ_end of no started occasion");

  a_end_slot :
  assert property (@(posedge clk) disable iff (!armed) occ_end |-> occ_end_slot == open_slot_reg)
  else $error("%m: occ_end_slot differs from the occasion's slot");

  a_aborted_not_malformed :
  assert property (@(posedge clk) disable iff (!armed)
      occ_end && occ_end_aborted |-> occ_end_reason == `BPD_MAL_NONE)
  else $error("%m: aborted occasion also reports a malformed reason");

  a_reason_known :
  assert property (@(posedge clk) disable iff (!armed) occ_end |-> occ_end_reason <= `BPD_MAL_LATE)
  else $error("%m: reason code %0d out of range", occ_end_reason);

  // Buffer ownership
  a_write_streaming :
  assert property (@(posedge clk) disable iff (!armed) wr_en_reg |-> streaming[wr_buf_reg])
  else $error("%m: buffer %0d written outside its occasion", wr_buf_reg);

  a_read_after_tlast :
  assert property (@(posedge clk) disable iff (!armed)
      rd_en |-> owned_reg[rd_buf] && !streaming[rd_buf])
  else $error("%m: buffer %0d read while free or streaming", rd_buf);

  a_no_read_write_clash :
  assert property (@(posedge clk) disable iff (!armed)
      !(rd_en && wr_en_reg && rd_buf == wr_buf_reg))
  else $error("%m: buffer %0d read and written in one cycle", rd_buf);

  a_release_owned :
  assert property (@(posedge clk) disable iff (!armed)
      buf_release != '0 |-> (buf_release & ~owned_reg) == '0)
  else $error("%m: release of a free buffer");

  a_release_not_streaming :
  assert property (@(posedge clk) disable iff (!armed)
      buf_release != '0 |-> (buf_release & streaming) == '0)
  else $error("%m: release of a buffer that streams");

  // Coverage of the framing outcomes
  c_malformed :
  cover property (@(posedge clk) disable iff (!armed) occ_end && occ_end_reason != `BPD_MAL_NONE);

  c_aborted :
  cover property (@(posedge clk) disable iff (!armed) occ_end && occ_end_aborted);

  c_both_owned :
  cover property (@(posedge clk) disable iff (!armed) owned_reg == '1);

endmodule

bind bpd_ingest bpd_ingest_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axis_tvalid  (s_axis_tvalid),
    .s_axis_tready  (s_axis_tready),
    .s_axis_tdata   (s_axis_tdata),
    .s_axis_tuser   (s_axis_tuser),
    .s_axis_tlast   (s_axis_tlast),
    .occ_slot_avail (occ_slot_avail),
    .occ_free_slot  (occ_free_slot),
    .occ_accept     (occ_accept),
    .occ_start      (occ_start),
    .occ_start_slot (occ_start_slot),
    .occ_start_buf  (occ_start_buf),
    .occ_end        (occ_end),
    .occ_end_slot   (occ_end_slot),
    .occ_end_reason (occ_end_reason),
    .occ_end_aborted(occ_end_aborted),
    .buf_release    (buf_release),
    .rd_en          (rd_en),
    .rd_buf         (rd_buf),
    .wr_en_reg      (wr_en_reg),
    .wr_buf_reg     (wr_buf_reg)
);
