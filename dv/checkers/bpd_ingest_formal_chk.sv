// CCE buffer ownership properties of the formal proof, for simulation

`include "bpd_defs.vh"

module bpd_ingest_formal_chk (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         s_axis_tvalid,
    input logic                         s_axis_tready,
    input logic                         s_axis_tlast,
    input logic                         occ_start,
    input logic                         occ_start_buf,
    input logic                         occ_end,
    input logic [`BPD_NUM_CCE_BUFS-1:0] buf_release,
    input logic                         rd_en,
    input logic                         rd_buf,
    // internal state
    input logic                         in_occ,
    input logic                         stream_buf,
    input logic [`BPD_NUM_CCE_BUFS-1:0] buf_owned,
    input logic                         wr_en,
    input logic                         wr_buf
);

  localparam int BUFS = `BPD_NUM_CCE_BUFS;

  // Checks start at the first reset, because the state before it is random
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT
  logic off;

  assign off = rst_n !== 1'b1 || !reset_seen;

  always @(posedge clk) if (rst_n === 1'b0) reset_seen <= 1'b1;

  // Buffers and the occasion on the stream
  logic            beat;
  logic            open;
  logic            open_buf;
  logic            beat_buf;
  logic            ending;
  logic            ending_buf;
  logic            write_due;
  logic            write_buf;
  logic [BUFS-1:0] owned;
  logic [BUFS-1:0] ended;

  assign beat = s_axis_tvalid && s_axis_tready;
  assign beat_buf = open ? open_buf : occ_start_buf;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open      <= 1'b0;
      open_buf  <= 1'b0;
      ending    <= 1'b0;
      write_due <= 1'b0;
      owned     <= '0;
      ended     <= '0;
    end else begin
      if (beat) begin
        open     <= !s_axis_tlast;
        open_buf <= beat_buf;
      end
      ending    <= beat && s_axis_tlast;
      write_due <= beat;
      for (int b = 0; b < BUFS; b++) begin
        if (occ_start && occ_start_buf == b) begin
          owned[b] <= 1'b1;
          ended[b] <= 1'b0;
        end else begin
          if (buf_release[b]) owned[b] <= 1'b0;
          if (occ_end && ending_buf == b) ended[b] <= 1'b1;
        end
      end
    end
    if (beat) begin
      ending_buf <= beat_buf;
      write_buf  <= beat_buf;
    end
  end

  for (genvar b = 0; b < BUFS; b++) begin : g_buf
    // verilog_format: off
    a_release_ended: assert property (@(posedge clk) disable iff (off)
        !buf_release[b] || owned[b] && ended[b])
      else $error("%m: buffer %0d released while free or before its occasion's tlast", b);
    // verilog_format: on
  end

  // verilog_format: off
  a_start_free: assert property (@(posedge clk) disable iff (off)
      !occ_start || !owned[occ_start_buf])
    else $error("%m: occasion started in buffer %0d, which is owned", occ_start_buf);

  a_write_streaming: assert property (@(posedge clk) disable iff (off)
      !wr_en || write_due && wr_buf == write_buf && owned[wr_buf] && !ended[wr_buf])
    else $error("%m: buffer %0d written outside the occasion that streams into it", wr_buf);

  a_read_ended: assert property (@(posedge clk) disable iff (off)
      !rd_en || owned[rd_buf] && ended[rd_buf])
    else $error("%m: buffer %0d read while free or before its occasion's tlast", rd_buf);

  a_end_once: assert property (@(posedge clk) disable iff (off)
      !occ_end || ending && owned[ending_buf] && !ended[ending_buf])
    else $error("%m: occ_end without a tlast beat, or twice for one occasion");

  // Ownership state against the reference, the invariant of the proof
  a_state: assert property (@(posedge clk) disable iff (off)
      buf_owned == owned && in_occ == open && (!open || stream_buf == open_buf &&
          owned[open_buf] && !ended[open_buf]))
    else $error("%m: buffer ownership or framing state differs from the reference");
  // verilog_format: on

endmodule

bind bpd_ingest bpd_ingest_formal_chk u_formal_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tlast (s_axis_tlast),
    .occ_start    (occ_start),
    .occ_start_buf(occ_start_buf),
    .occ_end      (occ_end),
    .buf_release  (buf_release),
    .rd_en        (rd_en),
    .rd_buf       (rd_buf),
    .in_occ       (in_occ_reg),
    .stream_buf   (buf_reg),
    .buf_owned    (buf_owned_reg),
    .wr_en        (wr_en_reg),
    .wr_buf       (wr_buf_reg)
);
