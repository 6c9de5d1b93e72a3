// Template cross-correlation, peak and first-path search for fine timing.
module fgr_sync_xcorr
  import fgr_pkg::*;
#(
    parameter int NUM_CHAINS = 4
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input fgr_cfg_t                  i_cfg,
    input logic     [TEMPLATE_W-1:0] i_template,

    input logic    i_cs_vld,
    input fgr_cs_t i_cs,

    input logic              i_acq_vld,
    input logic [SLOT_W-1:0] i_acq_slot,
    input logic [SIDX_W-1:0] i_acq_start,
    input logic [       1:0] i_flush,

    output logic              o_tim_vld,
    output logic              o_tim_fail,
    output logic [SLOT_W-1:0] o_tim_slot,
    output logic [SIDX_W-1:0] o_tim,
    output logic [SIDX_W-1:0] o_tim_end,    // sample time U of the result
    output logic [       6:0] o_tim_spread  // samples from the first path to the last path
);

  // SIZES
  localparam int TAPS = 64;
  localparam int Q_W = 10;
  localparam int Q_SHIFT = SAMPLE_W - Q_W;
  localparam int GROUPS = 8;
  localparam int PART_W = Q_W + 1 + 3;
  localparam int R_W = Q_W + 1 + 6;
  localparam int MAG_W = R_W + 1;
  localparam int METRIC_W = 20;
  localparam int HIST = 128;
  localparam int HIST_W = $clog2(HIST);
  localparam int SUM_W = METRIC_W + 6;
  localparam int THR_W = METRIC_W + 4;
  localparam logic [SIDX_W-1:0] SEARCH_END = 63;  // L + 63 completes M(L)
  localparam logic [SIDX_W-1:0] RESULT_END = 65;  // U = L + 65
  localparam logic [CP_W-1:0] SPREAD_MAX = 16;  // trailing margin limit

  typedef logic signed [Q_W-1:0] q_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic [METRIC_W-1:0] metric_t;

  typedef enum logic [1:0] {
    S_IDLE,
    S_WAIT,
    S_CALC,
    S_FAIL
  } state_e;

  // DELAY LINES
  q_t   [NUM_CHAINS-1:0][TAPS-1:0] line_re_r;
  q_t   [NUM_CHAINS-1:0][TAPS-1:0] line_im_r;
  logic                            b_vld_r;
  logic                            b_first_r;
  logic                            b_last_r;
  logic                            b_en_r;
  logic [   CHAIN_W-1:0]           b_chain_r;
  logic [    SIDX_W-1:0]           b_sidx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_re_r <= '0;
      line_im_r <= '0;
      b_vld_r   <= 1'b0;
      b_first_r <= 1'b0;
      b_last_r  <= 1'b0;
      b_en_r    <= 1'b0;
      b_chain_r <= '0;
      b_sidx_r  <= '0;
    end else begin
      b_vld_r <= i_cs_vld;
      if (i_cs_vld) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          if (int'(i_cs.chain) == c) begin
            line_re_r[c][0] <= Q_W'(i_cs.x.re >>> Q_SHIFT);
            for (int k = 1; k < TAPS; k++) line_re_r[c][k] <= line_re_r[c][k-1];
            line_im_r[c][0] <= Q_W'(i_cs.x.im >>> Q_SHIFT);
            for (int k = 1; k < TAPS; k++) line_im_r[c][k] <= line_im_r[c][k-1];
          end
        end
        b_first_r <= i_cs.first;
        b_last_r  <= i_cs.last;
        b_en_r    <= i_cs.en;
        b_chain_r <= i_cs.chain;
        b_sidx_r  <= i_cs.sidx;
      end
    end
  end

  // TAP SUMS
  q_t    [  TAPS-1:0] sel_re;
  q_t    [  TAPS-1:0] sel_im;
  part_t [GROUPS-1:0] part_re;
  part_t [GROUPS-1:0] part_im;

  always_comb begin
    sel_re = line_re_r[0];
    sel_im = line_im_r[0];
    for (int c = 1; c < NUM_CHAINS; c++) begin
      if (int'(b_chain_r) == c) begin
        sel_re = line_re_r[c];
        sel_im = line_im_r[c];
      end
    end
    for (int g = 0; g < GROUPS; g++) begin
      part_t [7:0] level_re;
      part_t [7:0] level_im;
      for (int k = 0; k < 8; k++) begin
        // line entry 63 - t holds sample s + t of the start s = sidx - 63
        part_t a;
        part_t b;
        int    t;
        t = 8 * g + k;
        a = PART_W'(sel_re[TAPS-1-t]);
        b = PART_W'(sel_im[TAPS-1-t]);
        level_re[k] = (i_template[2*t] ? -a : a) + (i_template[2*t+1] ? -b : b);
        level_im[k] = (i_template[2*t] ? -b : b) - (i_template[2*t+1] ? -a : a);
      end
      for (int width = 4; width >= 1; width = width / 2) begin
        for (int i = 0; i < width; i++) begin
          level_re[i] = level_re[2*i] + level_re[2*i+1];
          level_im[i] = level_im[2*i] + level_im[2*i+1];
        end
      end
      part_re[g] = level_re[0];
      part_im[g] = level_im[0];
    end
  end

  logic               p_vld_r;
  logic               p_first_r;
  logic               p_last_r;
  logic               p_en_r;
  logic  [SIDX_W-1:0] p_sidx_r;
  part_t [GROUPS-1:0] part_re_r;
  part_t [GROUPS-1:0] part_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_vld_r   <= 1'b0;
      p_first_r <= 1'b0;
      p_last_r  <= 1'b0;
      p_en_r    <= 1'b0;
      p_sidx_r  <= '0;
      part_re_r <= '0;
      part_im_r <= '0;
    end else begin
      p_vld_r   <= b_vld_r;
      p_first_r <= b_first_r;
      p_last_r  <= b_last_r;
      p_en_r    <= b_en_r;
      p_sidx_r  <= b_sidx_r;
      part_re_r <= part_re;
      part_im_r <= part_im;
    end
  end

  // CORRELATION
  typedef logic signed [R_W-1:0] corr_t;

  corr_t [7:0] tree_re;
  corr_t [7:0] tree_im;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      tree_re[g] = R_W'(part_re_r[g]);
      tree_im[g] = R_W'(part_im_r[g]);
    end
    for (int width = 4; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        tree_re[i] = tree_re[2*i] + tree_re[2*i+1];
        tree_im[i] = tree_im[2*i] + tree_im[2*i+1];
      end
    end
  end

  logic               m_vld_r;
  logic               m_first_r;
  logic               m_last_r;
  logic               m_en_r;
  logic  [SIDX_W-1:0] m_sidx_r;
  corr_t              corr_re_r;
  corr_t              corr_im_r;
  logic  [ MAG_W-1:0] mag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_vld_r   <= 1'b0;
      m_first_r <= 1'b0;
      m_last_r  <= 1'b0;
      m_en_r    <= 1'b0;
      m_sidx_r  <= '0;
      corr_re_r <= '0;
      corr_im_r <= '0;
    end else begin
      m_vld_r   <= p_vld_r;
      m_first_r <= p_first_r;
      m_last_r  <= p_last_r;
      m_en_r    <= p_en_r;
      m_sidx_r  <= p_sidx_r;
      corr_re_r <= tree_re[0];
      corr_im_r <= tree_im[0];
    end
  end

  assign mag = MAG_W'(unsigned'(corr_re_r < 0 ? -corr_re_r : corr_re_r))
             + MAG_W'(unsigned'(corr_im_r < 0 ? -corr_im_r : corr_im_r));

  // METRIC HISTORY
  metric_t              macc_r;
  metric_t              macc_nxt;
  metric_t [  HIST-1:0] hist_r;  // entry j holds M(hist_u - 63 - j)
  logic    [SIDX_W-1:0] hist_u_r;
  logic                 frozen_r;
  logic                 metric_evt;
  state_e               state_r;
  logic    [SIDX_W-1:0] expect_r;  // L, the last start of the search window
  logic    [SLOT_W-1:0] slot_r;
  logic                 freeze_now;

  assign macc_nxt = (m_first_r ? '0 : macc_r) + (m_en_r ? METRIC_W'(mag) : '0);
  assign metric_evt = m_vld_r && m_last_r;
  assign freeze_now = metric_evt && state_r == S_WAIT && !frozen_r
                   && m_sidx_r == expect_r + SEARCH_END;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      macc_r   <= '0;
      hist_r   <= '0;
      hist_u_r <= '0;
    end else begin
      if (m_vld_r) begin
        macc_r <= macc_nxt;
      end
      if (metric_evt && !frozen_r) begin
        hist_r[0] <= macc_nxt;
        for (int j = 1; j < HIST; j++) hist_r[j] <= hist_r[j-1];
        hist_u_r <= m_sidx_r;
      end
    end
  end

  // SEARCH PIPELINE
  metric_t [GROUPS-1:0]             gmax_r;
  logic    [GROUPS-1:0][HIST_W-1:0] gidx_r;
  logic    [GROUPS-1:0][ SUM_W-1:0] gsum_r;
  metric_t                          peak_r;
  logic    [HIST_W-1:0]             peak_idx_r;
  logic    [ SUM_W-1:0]             total_r;
  logic    [  HIST-1:0]             qual_r;
  logic    [  TAPS-1:0]             late_r;  // paths at or after the peak
  logic                             pass_r;
  logic    [HIST_W-1:0]             first_idx_r;
  logic    [HIST_W-1:0]             last_idx_r;
  logic    [       4:0]             calc_r;  // one-hot stage marker

  // Both stages reduce eight candidates as a three-level tree. On equal metrics the
  // higher index wins, which is the earlier start.
  function automatic logic [METRIC_W+HIST_W-1:0] best_of_8(metric_t [7:0] value,
                                                           logic [7:0][HIST_W-1:0] index);
    metric_t [7:0] level_value;
    logic [7:0][HIST_W-1:0] level_index;
    level_value = value;
    level_index = index;
    for (int width = 4; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        if (level_value[2*i+1] >= level_value[2*i]) begin
          level_value[i] = level_value[2*i+1];
          level_index[i] = level_index[2*i+1];
        end else begin
          level_value[i] = level_value[2*i];
          level_index[i] = level_index[2*i];
        end
      end
    end
    return {level_value[0], level_index[0]};
  endfunction

  function automatic logic [SUM_W-1:0] sum_of_8(logic [7:0][SUM_W-1:0] value);
    logic [7:0][SUM_W-1:0] level;
    level = value;
    for (int width = 4; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) level[i] = level[2*i] + level[2*i+1];
    end
    return level[0];
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gmax_r <= '0;
      gidx_r <= '0;
      gsum_r <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        metric_t [7:0]             value;
        logic    [7:0][HIST_W-1:0] index;
        logic    [7:0][ SUM_W-1:0] wide;
        for (int k = 0; k < 8; k++) begin
          value[k] = hist_r[8*g+k];
          index[k] = HIST_W'(unsigned'(8 * g + k));
          wide[k]  = SUM_W'(hist_r[8*g+k]);
        end
        {gmax_r[g], gidx_r[g]} <= best_of_8(value, index);
        gsum_r[g] <= sum_of_8(wide);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peak_r     <= '0;
      peak_idx_r <= '0;
      total_r    <= '0;
    end else begin
      {peak_r, peak_idx_r} <= best_of_8(gmax_r, gidx_r);
      total_r <= sum_of_8(gsum_r);
    end
  end

  logic [THR_W-1:0] threshold;
  logic [SUM_W+1:0] ratio_total;  // three times the sum, TIM_RATIO = 3
  logic [ HIST_W:0] fp_last;
  logic [   CP_W:0] fp_limit;  // index of sp - cp + 1 + backoff
  logic             fp_hold;

  assign threshold = THR_W'(i_cfg.fp_frac) * THR_W'(peak_r);
  assign ratio_total = ((SUM_W + 2)'(total_r) << 1) + (SUM_W + 2)'(total_r);
  assign fp_last = {1'b0, peak_idx_r} + (HIST_W + 1)'(i_cfg.fp_window);
  assign fp_limit  = (CP_W + 1)'(peak_idx_r) + (CP_W + 1)'(i_cfg.cp)
                   - (CP_W + 1)'(i_cfg.backoff) - (CP_W + 1)'(1'b1);
  assign fp_hold = CP_W'(i_cfg.backoff) < i_cfg.cp;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qual_r <= '0;
      late_r <= '0;
      pass_r <= 1'b0;
    end else begin
      for (int j = 0; j < HIST; j++) begin
        qual_r[j] <= ({hist_r[j], 4'b0000} > threshold)
                  && HIST_W'(unsigned'(j)) >= peak_idx_r
                  && (HIST_W + 1)'(unsigned'(j)) <= fp_last;
      end
      for (int j = 0; j < TAPS; j++) begin
        late_r[j] <= ({hist_r[j], 4'b0000} > threshold) && HIST_W'(unsigned'(j)) <= peak_idx_r;
      end
      pass_r <= ((SUM_W + 2)'(peak_r) << 6) > ratio_total;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_idx_r <= '0;
      last_idx_r  <= '0;
    end else begin
      logic [HIST_W-1:0] idx;
      logic [HIST_W-1:0] last;
      idx = '0;
      for (int j = 0; j < HIST; j++) begin
        if (qual_r[j]) idx = HIST_W'(unsigned'(j));
      end

      // a candidate further back than the prefix of the strongest path allows is held there
      first_idx_r <= (fp_hold && (CP_W + 1)'(idx) > fp_limit) ? HIST_W'(fp_limit) : idx;

      // latest start is the lowest index
      last = peak_idx_r;
      for (int j = TAPS - 1; j >= 0; j--) begin
        if (late_r[j]) last = HIST_W'(unsigned'(j));
      end
      last_idx_r <= last;
    end
  end

  // CONTROL
  logic              se_r;
  logic [SIDX_W-1:0] se_u_r;
  logic [  CP_W-1:0] spread;
  logic [SIDX_W-1:0] late_diff;
  logic [SIDX_W-1:0] expect_nxt;

  // The search window ends min(cp, 16) samples after the latest expected body start.
  // A strongest path further behind the first path than that is not looked for.
  assign spread = (i_cfg.cp < SPREAD_MAX) ? i_cfg.cp : SPREAD_MAX;
  assign expect_nxt = i_acq_start + (SIDX_W'(i_cfg.stf_reps) << 4) + SIDX_W'(i_cfg.cp)
                    + SIDX_W'(spread) + SIDX_W'(5'd15);
  assign late_diff = hist_u_r - (expect_r + SEARCH_END);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      se_r   <= 1'b0;
      se_u_r <= '0;
    end else begin
      se_r <= i_cs_vld && i_cs.last;
      if (i_cs_vld && i_cs.last) begin
        se_u_r <= i_cs.sidx;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= S_IDLE;
      expect_r     <= '0;
      slot_r       <= '0;
      frozen_r     <= 1'b0;
      calc_r       <= '0;
      o_tim_vld    <= 1'b0;
      o_tim_fail   <= 1'b0;
      o_tim_slot   <= '0;
      o_tim        <= '0;
      o_tim_end    <= '0;
      o_tim_spread <= '0;
    end else begin
      o_tim_vld  <= 1'b0;
      o_tim_fail <= 1'b0;
      calc_r     <= {calc_r[3:0], freeze_now};

      case (state_r)
        S_WAIT: begin
          if (freeze_now) begin
            frozen_r <= 1'b1;
            state_r  <= S_CALC;
          end else if (!late_diff[SIDX_W-1]) begin
            state_r <= S_FAIL;
          end
        end
        S_CALC: begin
          if (calc_r[4]) begin
            frozen_r     <= 1'b0;
            o_tim_vld    <= pass_r;
            o_tim_fail   <= !pass_r;
            o_tim_slot   <= slot_r;
            o_tim        <= expect_r - SIDX_W'(first_idx_r) - SIDX_W'(i_cfg.backoff);
            o_tim_spread <= 7'(first_idx_r - last_idx_r);
            o_tim_end    <= expect_r + RESULT_END;
            state_r      <= S_IDLE;
          end
        end
        S_FAIL: begin
          if (se_r) begin
            o_tim_fail <= 1'b1;
            o_tim_slot <= slot_r;
            o_tim_end  <= se_u_r;
            state_r    <= S_IDLE;
          end
        end
        S_IDLE: begin
        end
        default: begin
        end
      endcase

      if (state_r != S_IDLE && i_flush[slot_r]) begin
        state_r  <= S_IDLE;
        frozen_r <= 1'b0;
      end

      if (i_acq_vld) begin
        state_r  <= S_WAIT;
        expect_r <= expect_nxt;
        slot_r   <= i_acq_slot;
        frozen_r <= 1'b0;
      end
    end
  end

  // fields that the search does not need
  logic unused;
  assign unused = ^{i_cfg, i_cs.sat, i_cs.clip, i_cs.blank};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_tim_vld, o_tim_fail}))
  else $error("fgr_sync_xcorr: unknown result flag");

  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_tim_vld && o_tim_fail))
  else $error("fgr_sync_xcorr: timing found and failed at once");

  a_freeze_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(frozen_r) |-> ##[1:8] !frozen_r)
  else $error("fgr_sync_xcorr: history frozen too long");
`endif

endmodule
