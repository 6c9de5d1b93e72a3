// Training tones wait here until the residual phase of their symbol is known.
module fgr_est_hold
  import fgr_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_active,
    input  logic                      i_plan_vld,
    input  logic                      i_burst_start,
    input  logic                      i_take,
    input  logic                      i_ready,
    input  fgr_tone_t                 i_tone,
    input  fgr_tmap_t                 i_tm,
    input  logic                      i_tph_vld,
    input  logic        [NTRAIN_W-1:0] i_tph_idx,
    input  logic signed [ ANGLE_W-1:0] i_tph,
    output logic                      o_idle,
    output logic                      o_tone_vld,
    output fgr_tone_t                 o_tone,
    output fgr_tmap_t                 o_tm,
    output logic signed [ ANGLE_W-1:0] o_phase
);

  localparam int HOLD_DEPTH = 128;
  localparam int HOLD_W = $bits(fgr_tone_t) + $bits(fgr_tmap_t);
  localparam int HOLD_CW = $clog2(HOLD_DEPTH + 1);
  localparam logic [7:0] HOLD_WAIT_MAX = 8'd255;

  // PHASES
  logic [3:0][ANGLE_W-1:0] tph_r;
  logic [            3:0] tph_seen_r;  // phase written since the plan
  logic [            3:0] tph_free_r;  // released without its phase
  logic [            3:0] tph_known;

  always_comb begin
    tph_known = tph_seen_r | tph_free_r;
    if (i_tph_vld) begin
      tph_known[i_tph_idx[1:0]] = 1'b1;
    end
  end

  // QUEUE
  // When the queue would overflow, or its head has waited HOLD_WAIT_MAX clocks, the head's
  // symbol is released with the phase it has, so that a missing phase cannot stall the burst.
  logic                    direct;
  logic                    hold_push;
  logic                    hold_pop;
  logic                    hold_full;
  logic                    hold_empty;
  logic      [HOLD_CW-1:0] hold_count;
  logic      [ HOLD_W-1:0] hold_rdata;
  fgr_tone_t               hold_head;
  fgr_tmap_t               hold_head_tm;
  logic      [        1:0] head_idx;
  logic                    head_known;
  logic                    hold_release;
  logic      [        7:0] hold_wait_r;
  logic      [       15:0] late_tones_r;  // tones accumulated before their phase
  logic                    late_r;
  logic      [        1:0] out_idx;

  assign direct = (hold_count == '0) && tph_known[i_tone.tag.idx[1:0]] && i_ready;
  assign hold_push = i_take && !direct;
  assign o_idle = (hold_count == '0);

  assign {hold_head, hold_head_tm} = hold_rdata;
  assign head_idx = hold_head.tag.idx[1:0];
  assign head_known = tph_known[head_idx];
  assign hold_release = i_active && !hold_empty && !head_known &&
      ((hold_full && hold_push) || (hold_wait_r == HOLD_WAIT_MAX));
  // A missing phase may be released, missing weights are always waited for.
  assign hold_pop = !hold_empty && (!i_active || ((head_known || hold_release) && i_ready));

  assign o_tone_vld = i_active && (hold_pop || (i_take && direct));
  assign o_tone = hold_pop ? hold_head : i_tone;
  assign o_tm = hold_pop ? hold_head_tm : i_tm;
  assign out_idx = o_tone.tag.idx[1:0];
  assign o_phase = (i_tph_vld && (i_tph_idx[1:0] == out_idx)) ? i_tph : tph_r[out_idx];

  fgr_fifo #(
      .WIDTH(HOLD_W),
      .DEPTH(HOLD_DEPTH)
  ) u_hold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (hold_push),
      .i_wdata({i_tone, i_tm}),
      .i_pop  (hold_pop),
      .o_rdata(hold_rdata),
      .o_full (hold_full),
      .o_empty(hold_empty),
      .o_count(hold_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tph_r <= '0;
      tph_seen_r <= 4'b0001;
      tph_free_r <= '0;
      hold_wait_r <= '0;
      late_tones_r <= '0;
      late_r <= 1'b0;
    end else begin
      if (i_plan_vld) begin
        tph_r <= '0;
      end
      if (i_tph_vld) begin
        tph_r[i_tph_idx[1:0]] <= i_tph;
      end

      if (i_plan_vld) begin
        tph_seen_r <= 4'b0001;
        tph_free_r <= '0;
      end else begin
        if (i_tph_vld) begin
          tph_seen_r[i_tph_idx[1:0]] <= 1'b1;
        end
        if (hold_release) begin
          tph_free_r[head_idx] <= 1'b1;
        end
      end

      if (hold_pop || o_idle) begin
        hold_wait_r <= '0;
      end else if (hold_wait_r != HOLD_WAIT_MAX) begin
        hold_wait_r <= hold_wait_r + 1'b1;
      end

      if (i_burst_start) begin
        late_r <= 1'b0;
      end else if (o_tone_vld && hold_pop && !tph_seen_r[head_idx] &&
                   !(i_tph_vld && i_tph_idx[1:0] == head_idx)) begin
        late_r <= 1'b1;
        late_tones_r <= (late_tones_r == 16'hFFFF) ? late_tones_r : late_tones_r + 1'b1;
      end
    end
  end

  logic unused_ok;
  assign unused_ok = ^{i_tph_idx, late_tones_r, late_r};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_hold_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_take && !hold_push) |-> o_idle)
  else $error("fgr_est_hold: training tone passed the phase hold queue");

  a_hold_weights :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_active && !i_ready |-> !hold_full)
  else $error("fgr_est_hold: queue filled while the burst weights were computed");

  a_hold_head_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_full |-> !hold_empty)
  else $error("fgr_est_hold: phase hold queue full without a readable head");
`endif

endmodule
