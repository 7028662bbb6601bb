// Bound checks on bpd_rrc

`include "bpd_defs.vh"

module bpd_rrc_chk (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      fe_start,
    input logic [     `BPD_JD_W-1:0] fe_jd,
    input logic                      rr_done,
    input logic                      rd_en,
    input logic                      rd_buf,
    input logic [   `BPD_BEAT_W-1:0] rd_addr,
    input logic                      cb_wr_en,
    input logic [`BPD_CB_ADDR_W-1:0] cb_wr_addr
);

  // Checks hold off until a first reset has been applied, because the design
  // and the registers here start from a random state.
  logic reset_seen;
  wire  armed = rst_n && reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  localparam int WORDS_MAX = 1 << `BPD_CB_ADDR_W;

  logic                   busy_reg;
  logic [  WORDS_MAX-1:0] written_reg;
  logic [            7:0] writes_reg;
  logic [            7:0] words;
  logic [  `BPD_JD_W-1:0] jd_reg;
  logic [`BPD_BEAT_W-1:0] first_beat;
  logic [`BPD_BEAT_W-1:0] beats;

  // Job tracking
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_reg    <= 1'b0;
      written_reg <= '0;
      writes_reg  <= '0;
    end else begin
      if (fe_start) begin
        busy_reg    <= 1'b1;
        written_reg <= '0;
        writes_reg  <= '0;
      end else begin
        if (rr_done) busy_reg <= 1'b0;
        if (cb_wr_en) begin
          written_reg[cb_wr_addr] <= 1'b1;
          writes_reg <= writes_reg + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fe_start) jd_reg <= fe_jd;
  end

  always_comb begin
    case (jd_reg[`BPD_JD_NCODE])
      `BPD_NCODE_128: words = 8'd16;
      `BPD_NCODE_256: words = 8'd32;
      default: words = 8'd64;
    endcase
    first_beat = `BPD_BEAT_W'(`BPD_BEATS_PER_CCE * int'(jd_reg[`BPD_JD_CCE]));
    beats = `BPD_BEAT_W'(`BPD_BEATS_PER_CCE << jd_reg[`BPD_JD_AL]);
  end

  // Job sequence
  a_start_idle :
  assert property (@(posedge clk) disable iff (!armed) fe_start |-> !busy_reg)
  else $error("%m: fe_start while a job runs");

  a_done_in_job :
  assert property (@(posedge clk) disable iff (!armed) rr_done |-> busy_reg)
  else $error("%m: rr_done without a job");

  a_done_after_all_words :
  assert property (@(posedge clk) disable iff (!armed) rr_done |-> writes_reg == words)
  else $error("%m: rr_done after %0d channel words", writes_reg);

  a_jd_held :
  assert property (@(posedge clk) disable iff (!armed) busy_reg |-> fe_jd == jd_reg)
  else $error("%m: fe_jd changed during a job");

  // Buffer reads stay inside the candidate
  a_read_in_job :
  assert property (@(posedge clk) disable iff (!armed) rd_en |-> busy_reg)
  else $error("%m: buffer read outside a job");

  a_read_in_candidate :
  assert property (@(posedge clk) disable iff (!armed)
      rd_en |-> rd_buf == jd_reg[`BPD_JD_BUF] && rd_addr >= first_beat &&
      rd_addr < first_beat + beats)
  else $error("%m: read of beat %0d outside the candidate", rd_addr);

  // Channel words
  a_write_in_job :
  assert property (@(posedge clk) disable iff (!armed) cb_wr_en |-> busy_reg)
  else $error("%m: channel write outside a job");

  a_word_in_code :
  assert property (@(posedge clk) disable iff (!armed) cb_wr_en |-> 8'(cb_wr_addr) < words)
  else $error("%m: channel word %0d beyond the code length", cb_wr_addr);

  a_word_once :
  assert property (@(posedge clk) disable iff (!armed) cb_wr_en |-> !written_reg[cb_wr_addr])
  else $error("%m: channel word %0d written twice", cb_wr_addr);

endmodule

bind bpd_rrc bpd_rrc_chk u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .fe_start  (fe_start),
    .fe_jd     (fe_jd),
    .rr_done   (rr_done),
    .rd_en     (rd_en),
    .rd_buf    (rd_buf),
    .rd_addr   (rd_addr),
    .cb_wr_en  (cb_wr_en),
    .cb_wr_addr(cb_wr_addr)
);
