// Formal wrapper of bpb_ingest: job framing on s_axis

`include "bpb_defs.vh"

module ingest_props (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        s_axis_tvalid,
    input logic [`BPB_LLRS_PER_BEAT*`BPB_LLR_IN_W-1:0] s_axis_tdata,
    input logic [                    `BPB_TUSER_W-1:0] s_axis_tuser,
    input logic                                        s_axis_tlast,
    input logic                                        slot_free,
    input logic [                     `BPB_SLOT_W-1:0] alloc_slot,
    input logic                                        abort_cmd,
    input logic [                      `BPB_CTX_W-1:0] abort_ctx,
    input logic                                        replay_start,
    input logic [                     `BPB_SLOT_W-1:0] replay_slot,
    input logic [                       `BPB_NU_W-1:0] replay_nu,
    input logic [                     `BPB_CELL_W-1:0] replay_cell
);

  localparam int LAST_BEAT = `BPB_BEATS - 1;

  logic                                        s_axis_tready;
  logic                                        job_start;
  logic [                      `BPB_CTX_W-1:0] job_start_ctx;
  logic [                      `BPB_TAG_W-1:0] job_start_tag;
  logic [                     `BPB_SLOT_W-1:0] job_start_slot;
  logic                                        job_end;
  logic [                     `BPB_SLOT_W-1:0] job_end_slot;
  logic                                        job_end_malformed;
  logic                                        replay_busy;
  logic                                        rp_valid;
  logic [                     `BPB_WORD_W-1:0] rp_word;
  logic [`BPB_LLRS_PER_BEAT*`BPB_LLR_IN_W-1:0] rp_data_a;
  logic [`BPB_LLRS_PER_BEAT*`BPB_LLR_IN_W-1:0] rp_data_b;
  logic                                        rp_last;

  bpb_ingest u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .s_axis_tdata     (s_axis_tdata),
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
      .replay_start     (replay_start),
      .replay_slot      (replay_slot),
      .replay_nu        (replay_nu),
      .replay_cell      (replay_cell),
      .replay_busy      (replay_busy),
      .rp_valid         (rp_valid),
      .rp_word          (rp_word),
      .rp_data_a        (rp_data_a),
      .rp_data_b        (rp_data_b),
      .rp_last          (rp_last)
  );

  // Start in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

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
  logic                    abort_now;
  logic                    tuser_changed;
  logic                    short_job;
  logic                    long_job;
  logic [ `BPB_SLOT_W-1:0] slot_now;

  assign beat = rst_n && s_axis_tvalid && s_axis_tready;
  assign index = open ? count : 8'd0;
  assign tuser_now = open ? first_tuser : s_axis_tuser;
  assign slot_now = open ? job_slot : alloc_slot;
  assign abort_now = abort_cmd && abort_ctx == tuser_now[`BPB_TUSER_CTX_MSB:`BPB_TUSER_CTX_LSB];
  assign tuser_changed = open && s_axis_tuser != first_tuser;
  assign short_job = s_axis_tlast && index < 8'(LAST_BEAT);
  assign long_job = !s_axis_tlast && index == 8'(LAST_BEAT);

  always @(posedge clk) begin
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
  end

  // Buffer writes expected from the beat of the previous cycle
  logic                   write_due;
  logic [`BPB_SLOT_W-1:0] write_slot;
  logic [`BPB_BEAT_W-1:0] write_beat;

  always @(posedge clk) begin
    write_due  <= beat && !(aborted && open) && !abort_now && index < 8'(`BPB_BEATS);
    write_slot <= slot_now;
    write_beat <= index[`BPB_BEAT_W-1:0];
  end

  always @(*) begin
    if (started && rst_n) begin
      // One job_start per job, at its first beat, on a free slot
      assert (job_start == (beat && !open));
      if (job_start) begin
        assert (slot_free);
        assert (job_start_slot == alloc_slot);
        assert (job_start_ctx == s_axis_tuser[`BPB_TUSER_CTX_MSB:`BPB_TUSER_CTX_LSB]);
        assert (job_start_tag == s_axis_tuser[`BPB_TUSER_TAG_MSB:`BPB_TUSER_TAG_LSB]);
      end
      // One job_end per job, at its tlast, naming the job's slot
      assert (job_end == (beat && s_axis_tlast));
      if (job_end) assert (job_end_slot == slot_now);
      // tready never falls inside a job
      if (open) assert (s_axis_tready);
      // Malformed exactly for the three conditions, unless an abort drains the job
      if (job_end) begin
        assert (job_end_malformed == (!(aborted && open) && !abort_now &&
                                      (bad && open || tuser_changed || short_job)));
      end
      // Beats past 107 and beats of a draining job are not written
      assert (u_dut.wr_en_reg == (started && write_due));
      if (u_dut.wr_en_reg) begin
        assert (u_dut.wr_addr_reg == {write_slot, write_beat[`BPB_WORD_W-1:0]});
        assert (u_dut.wr_bank_b_reg == (write_beat >= `BPB_BANK_A_BEATS));
      end
      // Framing state against the reference
      assert (u_dut.in_job_reg == open);
      if (open) begin
        assert (u_dut.slot_reg == job_slot);
        assert (u_dut.tuser_reg == first_tuser);
        assert (u_dut.beat_reg == ((count > 8'(`BPB_BEATS)) ? `BPB_BEAT_W'(`BPB_BEATS) :
                                  count[`BPB_BEAT_W-1:0]));
        assert (u_dut.bad_reg == bad);
        assert (u_dut.drain_reg == aborted);
      end else begin
        assert (!u_dut.bad_reg);
        assert (!u_dut.drain_reg);
      end
    end
  end

endmodule
