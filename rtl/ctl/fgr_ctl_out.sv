// LLR elastic buffer, status-record insertion and AXI4-Stream output.
module fgr_ctl_out
  import fgr_pkg::*;
  import fgr_regs_pkg::*;
#(
    parameter int DEPTH = LLR_BUF_DEPTH  // reduced only by the formal harness
) (
    input logic i_clk,
    input logic i_rst_n,

    // LLR BEATS AND ROOM
    input  logic                               i_llr_wr,
    input  logic [      SLOT_W-1:0]            i_llr_slot,
    input  logic [      TONE_W-1:0]            i_llr_tone,
    input  logic [LLR_PER_BEAT-1:0][LLR_W-1:0] i_llr_bits,
    input  logic                               i_reserve,
    input  logic [        TONE_W:0]            i_data_tones,
    input  logic                               i_release,
    input  logic [        TONE_W:0]            i_release_count,
    output logic [      TONE_W+1:0]            o_room,
    output logic [             1:0]            o_slot_empty,

    // RECORD AT THE HEAD OF THE QUEUE
    input  logic                             i_cur_vld,
    input  logic                             i_cur_has_slot,
    input  logic [   SLOT_W-1:0]             i_cur_slot,
    input  logic                             i_rec_ready,
    input  logic [REC_BEATS-1:0][AXIS_W-1:0] i_rec_beats,
    output logic                             o_rec_done,

    // AXI4-STREAM
    output logic              o_tvalid,
    input  logic              i_tready,
    output logic [AXIS_W-1:0] o_tdata,
    output logic              o_tuser,
    output logic              o_tlast
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int CNT_W = PTR_W + 1;
  localparam int LLR_BITS = LLR_PER_BEAT * LLR_W;
  localparam int ENTRY_BITS = SLOT_W + TONE_W + LLR_BITS;
  localparam int OUT_DEPTH = 4;
  localparam int OUT_PTR_W = 2;
  localparam int BEAT_W = AXIS_W + 2;
  localparam int REC_CNT_W = $clog2(REC_BEATS + 1);
  localparam logic [TONE_W+1:0] ROOM_FULL = (TONE_W + 2)'(DEPTH);

  // BUFFER STATE
  logic [     PTR_W-1:0]             wr_ptr_r;
  logic [     PTR_W-1:0]             rd_ptr_r;
  logic [           1:0][ CNT_W-1:0] stored_r;  // beats in the buffer, per slot
  logic [     CNT_W-1:0]             committed_r;  // reserved plus stored
  logic                              rd_inflight_r;
  logic [ REC_CNT_W-1:0]             rec_beat_r;

  // OUTPUT FIFO
  logic [ OUT_DEPTH-1:0][BEAT_W-1:0] out_r;
  logic [ OUT_PTR_W-1:0]             out_head_r;
  logic [ OUT_PTR_W-1:0]             out_tail_r;
  logic [   OUT_PTR_W:0]             out_count_r;

  // RAM
  logic [ENTRY_BITS-1:0]             wr_entry;
  logic [ENTRY_BITS-1:0]             rd_entry;
  logic                              issue_llr;
  logic [ENTRY_BITS-1:0]             unused_port_a;

  assign wr_entry = {i_llr_slot, i_llr_tone, i_llr_bits};

  fgr_ram_2p #(
      .DEPTH  (DEPTH),
      .WIDTH  (ENTRY_BITS),
      .A_READ (1'b0),
      .B_WRITE(1'b0)
  ) u_buffer (
      .i_clk    (i_clk),
      .i_a_en   (i_llr_wr),
      .i_a_we   (1'b1),
      .i_a_addr (wr_ptr_r),
      .i_a_wdata(wr_entry),
      .o_a_rdata(unused_port_a),
      .i_b_en   (issue_llr),
      .i_b_we   (1'b0),
      .i_b_addr (rd_ptr_r),
      .i_b_wdata('0),
      .o_b_rdata(rd_entry)
  );

  // ISSUE
  logic space;
  logic llr_avail;
  logic issue_rec;
  logic pop;
  logic push;
  logic [BEAT_W-1:0] push_beat;
  logic rec_last;

  assign space = (int'(out_count_r) + int'(rd_inflight_r)) < OUT_DEPTH - 1;
  assign llr_avail = i_cur_vld && i_cur_has_slot && (stored_r[i_cur_slot] != '0) &&
                     (rec_beat_r == '0);
  assign issue_llr = space && llr_avail;
  assign issue_rec = space && !llr_avail && i_cur_vld && i_rec_ready && !rd_inflight_r &&
                     (int'(rec_beat_r) < REC_BEATS) &&
                     (!i_cur_has_slot || (stored_r[i_cur_slot] == '0));
  assign rec_last = int'(rec_beat_r) == REC_BEATS - 1;

  always_comb begin
    push      = rd_inflight_r || issue_rec;
    push_beat = '0;
    if (rd_inflight_r) begin
      push_beat = {1'b0, 1'b0, (AXIS_W - TONE_W - LLR_BITS)'(0), rd_entry[TONE_W+LLR_BITS-1:0]};
    end else begin
      push_beat = {1'b1, rec_last, i_rec_beats[rec_beat_r[REC_CNT_W-2:0]]};
    end
  end

  assign pop        = o_tvalid && i_tready;
  assign o_rec_done = pop && out_r[out_head_r][AXIS_W+1] && out_r[out_head_r][AXIS_W];

  // POINTERS AND COUNTS
  logic [SLOT_W-1:0] wr_slot;

  assign wr_slot = i_llr_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r      <= '0;
      rd_ptr_r      <= '0;
      stored_r      <= '0;
      committed_r   <= '0;
      rd_inflight_r <= 1'b0;
      rec_beat_r    <= '0;
    end else begin
      if (i_llr_wr) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (issue_llr) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      for (int s = 0; s < 2; s++) begin
        stored_r[s] <= stored_r[s] + CNT_W'(i_llr_wr && (int'(wr_slot) == s))
                       - CNT_W'(issue_llr && (int'(i_cur_slot) == s));
      end
      committed_r <= committed_r + (i_reserve ? i_data_tones : '0)
                     - CNT_W'(issue_llr) - (i_release ? i_release_count : '0);
      rd_inflight_r <= issue_llr;
      if (o_rec_done) begin
        rec_beat_r <= '0;
      end else if (issue_rec) begin
        rec_beat_r <= rec_beat_r + 1'b1;
      end
    end
  end

  assign o_room = ROOM_FULL - (TONE_W + 2)'(committed_r);

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      o_slot_empty[s] = stored_r[s] == '0;
    end
  end

  // OUTPUT REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r       <= '0;
      out_head_r  <= '0;
      out_tail_r  <= '0;
      out_count_r <= '0;
    end else begin
      if (push) begin
        out_r[out_tail_r] <= push_beat;
        out_tail_r        <= out_tail_r + 1'b1;
      end
      if (pop) begin
        out_head_r <= out_head_r + 1'b1;
      end
      out_count_r <= out_count_r + (OUT_PTR_W + 1)'(push) - (OUT_PTR_W + 1)'(pop);
    end
  end

  assign o_tvalid = i_rst_n && (out_count_r != '0);
  assign o_tdata  = i_rst_n ? out_r[out_head_r][AXIS_W-1:0] : '0;
  assign o_tlast  = i_rst_n && out_r[out_head_r][AXIS_W];
  assign o_tuser  = i_rst_n && out_r[out_head_r][AXIS_W+1];

  // ASSERTIONS
`ifndef SYNTHESIS
`define FGR_CTL_OUT_CHECKS
`elsif FORMAL
`define FGR_CTL_OUT_CHECKS
`endif

`ifdef FGR_CTL_OUT_CHECKS
  // Record beats seen on the stream
  logic [REC_CNT_W-1:0] sent_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_beat_r <= '0;
    end else if (pop && o_tuser) begin
      sent_beat_r <= o_tlast ? '0 : sent_beat_r + 1'b1;
    end
  end

  // Ready clocks while the head record waits
  localparam int DRAIN_LIMIT = DEPTH + REC_BEATS + OUT_DEPTH;
  localparam int DRAIN_W = $clog2(DRAIN_LIMIT + 2);
  logic [DRAIN_W-1:0] drain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !(i_cur_vld && i_rec_ready) || o_rec_done) begin
      drain_r <= '0;
    end else if (i_tready && (int'(drain_r) <= DRAIN_LIMIT)) begin
      drain_r <= drain_r + 1'b1;
    end
  end
`endif

`ifndef SYNTHESIS
  a_tvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_tvalid && !i_tready) |=> o_tvalid);

  a_tdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_tvalid && !i_tready) |=> ($stable(
      o_tdata
  ) && $stable(
      o_tuser
  ) && $stable(
      o_tlast
  )));

  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push |-> (int'(out_count_r) < OUT_DEPTH || pop));

  a_committed_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(committed_r) <= DEPTH);

  a_write_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_llr_wr |-> (int'(stored_r[0]) + int'(stored_r[1]) < DEPTH));

  a_read_slot_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_inflight_r |-> rd_entry[ENTRY_BITS-1-:SLOT_W] == $past(
      i_cur_slot
  ));

  a_reserve_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_reserve |-> (o_room >= (TONE_W + 2)'(i_data_tones)));

  a_record_last_closes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_tvalid && o_tlast) |-> o_tuser);

  a_record_unbroken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tvalid && (sent_beat_r != '0)) |-> o_tuser);

  a_record_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tvalid && o_tuser) |-> (o_tlast == (int'(sent_beat_r) == REC_BEATS - 1)));

  a_record_drains :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(drain_r) <= DRAIN_LIMIT);
`endif

`ifdef FORMAL
  // Same checks for SymbiYosys, which takes immediate assertions only
  logic              past_run_r;
  logic              stall_r;
  logic [BEAT_W-1:0] stall_beat_r;
  logic [SLOT_W-1:0] read_slot_r;

  always_ff @(posedge i_clk) begin
    past_run_r   <= i_rst_n;
    stall_r      <= o_tvalid && !i_tready;
    stall_beat_r <= {o_tuser, o_tlast, o_tdata};
    read_slot_r  <= i_cur_slot;
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      if (past_run_r && stall_r) begin
        f_tvalid_held : assert (o_tvalid);
        f_tdata_stable : assert ({o_tuser, o_tlast, o_tdata} == stall_beat_r);
      end
      if (past_run_r && rd_inflight_r) begin
        f_read_slot_matches : assert (rd_entry[ENTRY_BITS-1-:SLOT_W] == read_slot_r);
      end
      f_out_no_overflow : assert (!push || int'(out_count_r) < OUT_DEPTH || pop);
      f_out_count_bounded : assert (int'(out_count_r) <= OUT_DEPTH);
      f_committed_bounded : assert (int'(committed_r) <= DEPTH);
      f_write_has_room : assert (!i_llr_wr || int'(stored_r[0]) + int'(stored_r[1]) < DEPTH);
      f_record_last_closes : assert (!(o_tvalid && o_tlast) || o_tuser);
      f_record_unbroken : assert (!(o_tvalid && (sent_beat_r != '0)) || o_tuser);
      f_record_length :
      assert (!(o_tvalid && o_tuser) || (o_tlast == (int'(sent_beat_r) == REC_BEATS - 1)));
      f_record_drains : assert (int'(drain_r) <= DRAIN_LIMIT);
    end
  end
`endif

endmodule
