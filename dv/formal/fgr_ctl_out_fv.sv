// Formal harness of the LLR buffer and stream with tagged beats and a small buffer.
module fgr_ctl_out_fv
  import fgr_pkg::*;
  import fgr_regs_pkg::*;
#(
    parameter int DEPTH = 8
) (
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_llr_wr,
    input logic            i_reserve,
    input logic [TONE_W:0] i_data_tones,
    input logic            i_release,
    input logic [TONE_W:0] i_release_count,
    input logic            i_cur_vld,
    input logic            i_cur_has_slot,
    input logic            i_rec_ready,
    input logic            i_tready
);

  localparam int TAG_W = 5;
  localparam int LLR_BITS = LLR_PER_BEAT * LLR_W;
  localparam int CREDIT_W = $clog2(DEPTH) + 2;

  logic                               started_r = 1'b0;
  logic [         TAG_W-1:0]          written_r;  // tag of the next LLR beat written
  logic [         TAG_W-1:0]          sent_r;  // tag of the next LLR beat expected out
  logic [         TAG_W-1:0]          record_r;  // tag of the record at the head
  logic [               2:0]          record_beat_r;
  logic [      CREDIT_W-1:0]          credit_r;  // reserved beats not yet written
  logic                               past_run_r;
  logic                               past_ready_r;
  logic                               past_has_slot_r;
  logic                               past_done_r;

  logic [LLR_PER_BEAT-1:0][LLR_W-1:0] llr_bits;
  logic [   REC_BEATS-1:0][AXIS_W-1:0] rec_beats;
  logic [        TONE_W+1:0]          room;
  logic                               rec_done;
  logic                               tvalid;
  logic [          AXIS_W-1:0]        tdata;
  logic                               tuser;
  logic                               tlast;
  logic                               pop;

  // TAGGED SOURCES
  assign llr_bits = LLR_BITS'(written_r);

  always_comb begin
    for (int b = 0; b < REC_BEATS; b++) begin
      rec_beats[b] = {record_r, 3'(b)};
    end
  end

  fgr_ctl_out #(
      .DEPTH(DEPTH)
  ) u_out (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_llr_wr       (i_llr_wr),
      .i_llr_slot     (1'b0),
      .i_llr_tone     ('0),
      .i_llr_bits     (llr_bits),
      .i_reserve      (i_reserve),
      .i_data_tones   (i_data_tones),
      .i_release      (i_release),
      .i_release_count(i_release_count),
      .o_room         (room),
      .i_cur_vld      (i_cur_vld),
      .i_cur_has_slot (i_cur_has_slot),
      .i_cur_slot     (1'b0),
      .i_rec_ready    (i_rec_ready),
      .i_rec_beats    (rec_beats),
      .o_rec_done     (rec_done),
      .o_tvalid       (tvalid),
      .i_tready       (i_tready),
      .o_tdata        (tdata),
      .o_tuser        (tuser),
      .o_tlast        (tlast)
  );

  assign pop = tvalid && i_tready;

  // SCOREBOARD
  always_ff @(posedge i_clk) begin
    started_r       <= 1'b1;
    past_run_r      <= i_rst_n;
    past_ready_r    <= i_rec_ready;
    past_has_slot_r <= i_cur_has_slot;
    past_done_r     <= rec_done;
    if (!i_rst_n) begin
      written_r     <= '0;
      sent_r        <= '0;
      record_r      <= '0;
      record_beat_r <= '0;
      credit_r      <= '0;
    end else begin
      if (i_llr_wr) begin
        written_r <= written_r + 1'b1;
      end
      if (pop && !tuser) begin
        sent_r <= sent_r + 1'b1;
      end
      if (pop && tuser) begin
        record_beat_r <= record_beat_r + 1'b1;
      end
      if (rec_done) begin
        record_r <= record_r + 1'b1;
      end
      credit_r <= credit_r + (i_reserve ? CREDIT_W'(i_data_tones) : '0) - CREDIT_W'(i_llr_wr)
                  - (i_release ? CREDIT_W'(i_release_count) : '0);
    end
  end

  // ENVIRONMENT
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (!i_reserve || (int'(i_data_tones) <= DEPTH && room >= (TONE_W + 2)'(i_data_tones)));
    assume (!i_llr_wr || credit_r != '0);
    assume (!i_release || int'(i_release_count) + int'(i_llr_wr) <= int'(credit_r));
    assume (!i_rec_ready || i_cur_vld);
  end

  // The head record changes only when the stream accepts its last beat.
  always_ff @(posedge i_clk) begin
    if (i_rst_n && past_run_r && past_ready_r && !past_done_r) begin
      assume (i_rec_ready);
      assume (i_cur_has_slot == past_has_slot_r);
    end
  end

  // ORDER AND TAGS
`ifdef FGR_FV_ORDER
  always_ff @(posedge i_clk) begin
    if (i_rst_n && past_run_r) begin
      if (pop && !tuser) begin
        f_llr_in_order : assert (tdata[TAG_W-1:0] == sent_r);
        f_llr_was_written : assert (sent_r != written_r);
      end
      if (pop && tuser) begin
        f_record_in_order : assert (tdata[TAG_W+2:0] == {record_r, record_beat_r});
      end
      f_in_flight_bounded : assert (TAG_W'(written_r - sent_r) <= TAG_W'(DEPTH + 4));
    end
  end
`endif

endmodule
