// Queue of the two tone-buffer halves that eq owns, with each symbol's flush, increment and step.
module fgr_eq_queue
  import fgr_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic        [           1:0]   i_flush,
    input  logic                           i_fe_first,
    input  logic        [    SIDX_W-1:0]   i_fe_sidx,
    input  logic signed [     NCO_W-1:0]   i_nco_inc,
    input  logic                           i_win_data,
    input  logic        [    SLOT_W-1:0]   i_win_slot,
    input  logic        [    NSYM_W-1:0]   i_win_idx,
    input  logic        [    SIDX_W-1:0]   i_win_wend,
    input  logic                           i_ncorr_vld,
    input  logic        [    SLOT_W-1:0]   i_ncorr_slot,
    input  logic signed [   ANGLE_W-1:0]   i_ncorr_dphase,
    input  logic                           i_push,
    input  logic                           i_pp,
    input  fgr_tag_t                       i_tag,
    input  logic                           i_pop,
    output logic                           o_vld,
    output logic                           o_pp,
    output logic                           o_flushed,
    output fgr_tag_t                       o_tag,
    output logic signed [     NCO_W-1:0]   o_inc,
    output logic signed [   ANGLE_W-1:0]   o_step,
    output logic                           o_flush_hit
);

  // NCO INCREMENT BY SAMPLE TIME
  // i_nco_inc shows the increment of sample time u from the clock after the first front-end
  // beat of u, so the pair is registered one clock apart and only changes are kept.
  logic                           first_r;
  logic        [SIDX_W-1:0]       first_sidx_r;
  logic signed [ NCO_W-1:0]       inc_cur_r;
  logic signed [ NCO_W-1:0]       inc_prev_r;
  logic        [SIDX_W-1:0]       change_r;  // first sample time of inc_cur_r
  logic        [SIDX_W-1:0]       change_prev_r;  // first sample time of inc_prev_r
  logic        [       1:0]       changes_r;  // changes since reset, up to 2
  logic                           change_now;

  assign change_now = first_r && (i_nco_inc != inc_cur_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r       <= 1'b0;
      first_sidx_r  <= '0;
      inc_cur_r     <= '0;
      inc_prev_r    <= '0;
      change_r      <= '0;
      change_prev_r <= '0;
      changes_r     <= '0;
    end else begin
      first_r <= i_fe_first;
      if (i_fe_first) begin
        first_sidx_r <= i_fe_sidx;
      end
      if (change_now) begin
        inc_prev_r    <= inc_cur_r;
        inc_cur_r     <= i_nco_inc;
        change_prev_r <= change_r;
        change_r      <= first_sidx_r;
        if (changes_r != 2'd2) begin
          changes_r <= changes_r + 1'b1;
        end
      end
    end
  end

  // WINDOW INCREMENTS
  logic signed [NCO_W-1:0]       win_inc;
  logic signed [NCO_W-1:0]       inc_tab_r[2][4];
  logic                          win_after_now;
  logic                          win_after_cur;
  logic                          win_after_prev;

  assign win_after_now  = $signed(i_win_wend - first_sidx_r) >= 0;
  assign win_after_cur  = $signed(i_win_wend - change_r) >= 0;
  assign win_after_prev = $signed(i_win_wend - change_prev_r) >= 0;

  always_comb begin
    if (change_now && win_after_now) begin
      win_inc = i_nco_inc;
    end else if (win_after_cur) begin
      win_inc = inc_cur_r;
    end else begin
      win_inc = inc_prev_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < 2; s++) begin
        for (int i = 0; i < 4; i++) begin
          inc_tab_r[s][i] <= '0;
        end
      end
    end else if (i_win_data) begin
      inc_tab_r[i_win_slot][i_win_idx[1:0]] <= win_inc;
    end
  end

  // CARRIER LOOP STEPS
  // Only a correction in the clock after a data window of its slot is kept, because cfo applies
  // it before that slot's next window. The summed tail of a burst comes later and turns nothing.
  logic                          win_data_r;
  logic        [ SLOT_W-1:0]     win_slot_r;
  logic        [        1:0]     win_addr_r;
  logic signed [ANGLE_W-1:0]     step_tab_r[2][4];
  logic                          step_take;

  assign step_take = i_ncorr_vld && win_data_r && (i_ncorr_slot == win_slot_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_data_r <= 1'b0;
      win_slot_r <= '0;
      win_addr_r <= '0;
      for (int s = 0; s < 2; s++) begin
        for (int i = 0; i < 4; i++) begin
          step_tab_r[s][i] <= '0;
        end
      end
    end else begin
      win_data_r <= i_win_data;
      if (i_win_data) begin
        win_slot_r <= i_win_slot;
        win_addr_r <= i_win_idx[1:0];
      end
      if (step_take) begin
        step_tab_r[win_slot_r][win_addr_r] <= i_ncorr_dphase;
      end
      if (i_win_data) begin
        step_tab_r[i_win_slot][i_win_idx[1:0]] <= '0;
      end
    end
  end

  // HALVES
  logic                          [1:0] q_vld_r;
  logic                          [1:0] q_pp_r;
  logic                          [1:0] q_flushed_r;
  fgr_tag_t                      [1:0] q_tag_r;
  logic signed       [NCO_W-1:0]       q_inc_r     [2];
  logic                          [1:0] q_flush_hit;
  logic signed       [NCO_W-1:0]       push_inc;
  logic signed     [ANGLE_W-1:0]       q_step_r    [2];
  logic signed     [ANGLE_W-1:0]       push_step;

  assign push_inc  = inc_tab_r[i_tag.slot][i_tag.idx[1:0]];
  assign push_step = step_tab_r[i_tag.slot][i_tag.idx[1:0]];

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      q_flush_hit[i] = q_vld_r[i] && i_flush[q_tag_r[i].slot];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_vld_r     <= '0;
      q_pp_r      <= '0;
      q_flushed_r <= '0;
      q_tag_r     <= '0;
      q_inc_r[0]  <= '0;
      q_inc_r[1]  <= '0;
      q_step_r[0] <= '0;
      q_step_r[1] <= '0;
    end else begin
      if (i_pop) begin
        q_vld_r     <= {1'b0, q_vld_r[1]};
        q_pp_r      <= {1'b0, q_pp_r[1]};
        q_flushed_r <= {1'b0, q_flushed_r[1] || q_flush_hit[1]};
        q_tag_r[0]  <= q_tag_r[1];
        q_inc_r[0]  <= q_inc_r[1];
        q_step_r[0] <= q_step_r[1];
        if (i_push) begin
          if (q_vld_r[1]) begin
            q_vld_r[1]     <= 1'b1;
            q_pp_r[1]      <= i_pp;
            q_flushed_r[1] <= 1'b0;
            q_tag_r[1]     <= i_tag;
            q_inc_r[1]     <= push_inc;
            q_step_r[1]    <= push_step;
          end else begin
            q_vld_r[0]     <= 1'b1;
            q_pp_r[0]      <= i_pp;
            q_flushed_r[0] <= 1'b0;
            q_tag_r[0]     <= i_tag;
            q_inc_r[0]     <= push_inc;
            q_step_r[0]    <= push_step;
          end
        end
      end else begin
        q_flushed_r <= q_flushed_r | q_flush_hit;
        if (i_push) begin
          if (q_vld_r[0]) begin
            q_vld_r[1]     <= 1'b1;
            q_pp_r[1]      <= i_pp;
            q_flushed_r[1] <= 1'b0;
            q_tag_r[1]     <= i_tag;
            q_inc_r[1]     <= push_inc;
            q_step_r[1]    <= push_step;
          end else begin
            q_vld_r[0]     <= 1'b1;
            q_pp_r[0]      <= i_pp;
            q_flushed_r[0] <= 1'b0;
            q_tag_r[0]     <= i_tag;
            q_inc_r[0]     <= push_inc;
            q_step_r[0]    <= push_step;
          end
        end
      end
    end
  end

  // HEAD
  assign o_vld = q_vld_r[0];
  assign o_pp = q_pp_r[0];
  assign o_flushed = q_flushed_r[0];
  assign o_tag = q_tag_r[0];
  assign o_inc = q_inc_r[0];
  assign o_step = q_step_r[0];
  assign o_flush_hit = q_flush_hit[0];

  // ASSERTIONS
`ifndef SYNTHESIS
  // data index that last wrote each table entry, kept for the check below only
  logic [NSYM_W-1:0] tab_idx_r[2][4];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < 2; s++) begin
        for (int i = 0; i < 4; i++) begin
          tab_idx_r[s][i] <= '1;
        end
      end
    end else if (i_win_data) begin
      tab_idx_r[i_win_slot][i_win_idx[1:0]] <= i_win_idx;
    end
  end

  a_queue_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !(q_vld_r[1] && !i_pop))
  else $error("fgr_eq_queue: third owned tone-buffer half announced");

  a_window_inc_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_win_data && !win_after_cur && (changes_r == 2'd2)) |-> win_after_prev)
  else $error("fgr_eq_queue: NCO increment changed twice after a data window's last sample");

  a_window_inc_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_push && !i_tag.train) |-> (tab_idx_r[i_tag.slot][i_tag.idx[1:0]] == i_tag.idx))
  else $error("fgr_eq_queue: data symbol announced after its window's table entry was reused");
`endif

endmodule
