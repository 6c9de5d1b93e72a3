// Formal harness of the LLR buffer and stream with two burst slots and one marked beat.
module fgr_ctl_out_fv
  import fgr_pkg::*;
  import fgr_regs_pkg::*;
#(
    parameter int DEPTH = 8
) (
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_llr_wr,
    input logic            i_llr_slot,
    input logic            i_mark,
    input logic            i_reserve,
    input logic [TONE_W:0] i_data_tones,
    input logic            i_release,
    input logic [TONE_W:0] i_release_count,
    input logic            i_cur_vld,
    input logic            i_cur_has_slot,
    input logic            i_next_slot,
    input logic            i_rec_ready,
    input logic            i_tready
);

  localparam int TAG_W = 5;
  localparam int LLR_BITS = LLR_PER_BEAT * LLR_W;
  localparam int CREDIT_W = $clog2(DEPTH) + 2;
  localparam int COUNT_W = $clog2(DEPTH) + 2;

  // Counts wrap at 2^TAG_W, which is safe while fewer beats are in flight. f_order
  // checks that bound too.
  logic                               started_r = 1'b0;
  logic [         TAG_W-1:0]          written_r;  // beats written
  logic [         TAG_W-1:0]          sent_r;  // LLR beats sent
  logic [         TAG_W-1:0]          record_r;  // records done
  logic [               2:0]          record_beat_r;
  logic [      CREDIT_W-1:0]          credit_r;  // reserved beats not yet written
  logic                               marked_r;  // the marked beat was written
  logic                               mark_sent_r;
  logic [         TAG_W-1:0]          mark_tag_r;  // its place in write order
  logic                               head_slot_r;  // slot of the oldest burst with a record due
  logic                               head_closed_r;  // that burst writes no more beats
  logic                               next_open_r;  // the other slot has written
  logic [       COUNT_W-1:0]          head_count_r;  // beats of the oldest burst not yet sent
  logic [       COUNT_W-1:0]          next_count_r;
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
  logic                               mark_now;
  logic                               llr_pop;
  logic                               head_write;

  // SOURCES
  // Only the marked beat carries a one, so the proof holds for every beat at once
  // while the buffer keeps a single bit of data.
  assign mark_now = i_llr_wr && i_mark && !marked_r;
  assign llr_bits = LLR_BITS'(mark_now);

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
      .i_llr_slot     (i_llr_slot),
      .i_llr_tone     ('0),
      .i_llr_bits     (llr_bits),
      .i_reserve      (i_reserve),
      .i_data_tones   (i_data_tones),
      .i_release      (i_release),
      .i_release_count(i_release_count),
      .o_room         (room),
      .o_slot_empty   (),
      .i_cur_vld      (i_cur_vld),
      .i_cur_has_slot (i_cur_has_slot),
      .i_cur_slot     (head_slot_r),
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
  assign llr_pop = pop && !tuser;
  assign head_write = i_llr_wr && (i_llr_slot == head_slot_r);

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
      marked_r      <= 1'b0;
      mark_sent_r   <= 1'b0;
      mark_tag_r    <= '0;
      head_slot_r   <= i_next_slot;
      head_closed_r <= 1'b0;
      next_open_r   <= 1'b0;
      head_count_r  <= '0;
      next_count_r  <= '0;
    end else begin
      if (i_llr_wr) begin
        written_r <= written_r + 1'b1;
      end
      if (mark_now) begin
        marked_r   <= 1'b1;
        mark_tag_r <= written_r;
      end
      if (llr_pop) begin
        sent_r <= sent_r + 1'b1;
        if (tdata[0]) begin
          mark_sent_r <= 1'b1;
        end
      end
      if (pop && tuser) begin
        record_beat_r <= record_beat_r + 1'b1;
      end
      credit_r <= credit_r + (i_reserve ? CREDIT_W'(i_data_tones) : '0) - CREDIT_W'(i_llr_wr)
                  - (i_release ? CREDIT_W'(i_release_count) : '0);

      // Bursts in queue order
      if (i_cur_has_slot && i_rec_ready) begin
        head_closed_r <= 1'b1;
      end
      if (i_llr_wr && !head_write) begin
        head_closed_r <= 1'b1;
        next_open_r   <= 1'b1;
      end
      head_count_r <= head_count_r + COUNT_W'(head_write) - COUNT_W'(llr_pop);
      next_count_r <= next_count_r + COUNT_W'(i_llr_wr && !head_write);
      if (rec_done) begin
        record_r <= record_r + 1'b1;
        if (i_cur_has_slot) begin
          head_slot_r   <= (next_open_r || (i_llr_wr && !head_write)) ? !head_slot_r : i_next_slot;
          head_closed_r <= 1'b0;
          next_open_r   <= 1'b0;
          head_count_r  <= next_count_r + COUNT_W'(i_llr_wr && !head_write);
          next_count_r  <= '0;
        end
      end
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

    // The oldest burst stops writing when the next one starts or its record is due.
    assume (!head_write || !head_closed_r);
    assume (!(head_write && i_cur_has_slot && i_rec_ready));
  end

  // The head record changes only when the stream accepts its last beat.
  always_ff @(posedge i_clk) begin
    if (i_rst_n && past_run_r && past_ready_r && !past_done_r) begin
      assume (i_rec_ready);
      assume (i_cur_has_slot == past_has_slot_r);
    end
  end

  // ORDER AND TAGS
  // The checks and the lemmas form one assertion, so that the induction step assumes
  // all of them in the earlier clocks.
  localparam int PTR_W = $clog2(DEPTH);
  localparam int OUT_DEPTH = 4;

  logic [TAG_W-1:0] read_r;  // LLR beats read from the buffer
  logic             mark_pending;
  logic             order_ok;
  logic             lemma_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= '0;
    end else if (u_out.issue_llr) begin
      read_r <= read_r + 1'b1;
    end
  end

  assign mark_pending = marked_r && !mark_sent_r;

  always_comb begin
    order_ok = 1'b1;
    if (llr_pop) begin
      order_ok &= tdata[0] == (mark_pending && sent_r == mark_tag_r);
      order_ok &= sent_r != written_r;
      order_ok &= head_count_r != '0;
    end
    if (pop && tuser) begin
      order_ok &= tdata[TAG_W+2:0] == {record_r, record_beat_r};
      order_ok &= !i_cur_has_slot || head_count_r == '0;
    end
    order_ok &= !marked_r || mark_sent_r ||
                TAG_W'(mark_tag_r - sent_r) < TAG_W'(written_r - sent_r);
    order_ok &= TAG_W'(written_r - sent_r) <= TAG_W'(DEPTH + 4);
  end

  // Buffer and output registers against the harness counts
  always_comb begin
    logic [TAG_W-1:0] index;
    logic [TAG_W-1:0] out_llrs;
    logic [PTR_W-1:0] entry;
    logic [3:0]       out_beats;
    int               head_left;
    int               out_left;
    int               beats_left;
    int               idle_left;
    logic [AXIS_W+1:0] beat;

    lemma_ok = 1'b1;
    lemma_ok &= 2'(u_out.out_tail_r - u_out.out_head_r) == 2'(u_out.out_count_r);
    lemma_ok &= int'(u_out.out_count_r) + int'(u_out.rd_inflight_r) < OUT_DEPTH;
    lemma_ok &= int'(u_out.committed_r) ==
                int'(credit_r) + int'(u_out.stored_r[0]) + int'(u_out.stored_r[1]);
    lemma_ok &= int'(u_out.committed_r) <= DEPTH;
    lemma_ok &= !next_open_r || head_closed_r;
    lemma_ok &= next_open_r || next_count_r == '0;
    lemma_ok &= u_out.wr_ptr_r == PTR_W'(written_r);
    lemma_ok &= u_out.rd_ptr_r == PTR_W'(read_r);
    lemma_ok &= TAG_W'(written_r - read_r) ==
                TAG_W'(u_out.stored_r[0]) + TAG_W'(u_out.stored_r[1]);
    lemma_ok &= TAG_W'(u_out.stored_r[!head_slot_r]) == TAG_W'(next_count_r);
    lemma_ok &= !mark_sent_r || marked_r;

    // entries between the read and write pointers
    for (int i = 0; i < DEPTH; i++) begin
      entry = PTR_W'(i);
      index = read_r + TAG_W'(PTR_W'(entry - u_out.rd_ptr_r));
      if (TAG_W'(index - read_r) < TAG_W'(written_r - read_r)) begin
        lemma_ok &= u_out.u_buffer.g_flop.mem[i][0] == (mark_pending && mark_tag_r == index);
        lemma_ok &= u_out.u_buffer.g_flop.mem[i][LLR_BITS+TONE_W] ==
                    ((TAG_W'(index - read_r) < TAG_W'(u_out.stored_r[head_slot_r]))
                     ? head_slot_r : !head_slot_r);
      end
    end

    // the read in flight
    if (u_out.rd_inflight_r) begin
      lemma_ok &= u_out.rd_entry[0] == (mark_pending && mark_tag_r == TAG_W'(read_r - 1'b1));
      lemma_ok &= u_out.rd_entry[LLR_BITS+TONE_W] == head_slot_r;
    end

    // output registers, oldest first
    out_llrs = '0;
    out_beats = '0;
    for (int j = 0; j < OUT_DEPTH; j++) begin
      beat = u_out.out_r[2'(u_out.out_head_r + 2'(j))];
      if (j < int'(u_out.out_count_r)) begin
        if (!beat[AXIS_W+1]) begin
          lemma_ok &= out_beats == '0;
          lemma_ok &= beat[0] == (mark_pending && mark_tag_r == TAG_W'(sent_r + out_llrs));
          lemma_ok &= !beat[AXIS_W];
          out_llrs = out_llrs + 1'b1;
        end else begin
          lemma_ok &= beat[TAG_W+2:0] == {record_r, 3'(record_beat_r + out_beats)};
          lemma_ok &= beat[AXIS_W] == (3'(record_beat_r + out_beats) == 3'd7);
          out_beats = out_beats + 1'b1;
        end
      end
    end
    lemma_ok &= 4'(record_beat_r) == 4'(u_out.sent_beat_r);
    lemma_ok &= 4'(u_out.rec_beat_r) == 4'(u_out.sent_beat_r) + out_beats;
    lemma_ok &= int'(u_out.rec_beat_r) <= REC_BEATS;

    // ready clocks spent plus beats left plus idle clocks still to come
    head_left = past_has_slot_r ? int'(u_out.stored_r[head_slot_r]) : 0;
    out_left  = int'(u_out.out_count_r);
    beats_left = head_left + int'(u_out.rd_inflight_r) + out_left + REC_BEATS -
                 int'(u_out.rec_beat_r);
    if (head_left != 0) begin
      idle_left = (out_left == 0 && !u_out.rd_inflight_r) ? 2 :
                  (out_left + int'(u_out.rd_inflight_r) == 1) ? 1 : 0;
    end else begin
      idle_left = (out_left == 0) ? 1 : 0;
    end
    lemma_ok &= (u_out.drain_r == '0) || (past_ready_r &&
                int'(u_out.drain_r) + beats_left + idle_left <= u_out.DRAIN_LIMIT);
    lemma_ok &= (u_out.rec_beat_r == '0) || past_ready_r;
    lemma_ok &= (u_out.rec_beat_r == '0) || !past_has_slot_r ||
                (u_out.stored_r[head_slot_r] == '0 && !u_out.rd_inflight_r);
    lemma_ok &= TAG_W'(read_r - sent_r) == out_llrs + TAG_W'(u_out.rd_inflight_r);
    lemma_ok &= TAG_W'(head_count_r) ==
                TAG_W'(u_out.stored_r[head_slot_r]) + TAG_W'(read_r - sent_r);
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && past_run_r) begin
      f_order : assert (order_ok && lemma_ok);
    end
  end

endmodule
