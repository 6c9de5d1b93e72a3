// Template cross-correlation, peak and first-path search for fine timing.
module fgr_sync_xcorr
  import fgr_pkg::*;
#(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input fgr_cfg_t                  i_cfg,
    input logic     [TEMPLATE_W-1:0] i_template,

    input logic    i_cs_vld,
    input fgr_cs_t i_cs,

    input logic                i_acq_vld,
    input logic [  SLOT_W-1:0] i_acq_slot,
    input logic [  SIDX_W-1:0] i_acq_start,
    input logic [NTRAIN_W-1:0] i_acq_ntrain,
    input logic [         1:0] i_flush,

    output logic              o_tim_vld,
    output logic              o_tim_fail,
    output logic              o_tim_withdraw,  // o_tim_fail withdraws a reported timing
    output logic [SLOT_W-1:0] o_tim_slot,
    output logic [SIDX_W-1:0] o_tim,
    output logic [SIDX_W-1:0] o_tim_end,    // sample time U of the result
    output logic [       6:0] o_tim_spread  // samples from the first path to the last path
);

  // SIZES
  localparam int TAPS = 64;
  localparam int TAPS_LOG2 = 6;
  localparam int Q_W = 10;
  localparam int Q_SHIFT = SAMPLE_W - Q_W;
  localparam int U_W = Q_W + 1;
  localparam int GROUPS = 8;
  localparam int PART_W = Q_W + 1 + 3;
  localparam int R_W = Q_W + 1 + 6;
  localparam int MAG_W = R_W + 1;
  localparam int METRIC_W = 20;
  localparam int ENERGY_W = 16;  // 64 taps of |a| + |b| <= 1022
  localparam int HIST = 128;
  localparam int HIST_W = $clog2(HIST);
  localparam int CNT_W = HIST_W - 1;  // position in a peak window
  localparam int SPAN_W = HIST_W;  // position in the span of both windows
  localparam logic [CNT_W-1:0] LAST_POS_MAX = 39;  // start L - 24, the last path's limit
  localparam logic [SPAN_W-1:0] LATE_FIRST = 24;  // the late window starts 24 after the early
  localparam logic [SPAN_W-1:0] EARLY_LAST = 63;
  localparam logic [CNT_W-1:0] EARLY_POS_MIN = 40;  // E - 8 lies here less min(cp, 16)
  localparam int SUM_W = METRIC_W + 6;
  localparam int THR_W = METRIC_W + 4;
  localparam logic [SIDX_W-1:0] SEARCH_END = 63;  // L + 63 completes M(L)
  localparam logic [SIDX_W-1:0] RESULT_END = 65;  // U = L + 65
  localparam logic [CP_W-1:0] SPREAD_MAX = 16;  // trailing margin limit
  localparam logic [SIDX_W-1:0] LATE_MARGIN = 39;  // latest expected body start, 15, plus 24
  localparam logic [SIDX_W-1:0] EARLY_SHIFT = 24;  // late window end less early window end
  localparam int PRIOR_BASE = 63;  // history index of M(s - 64) when M(s) arrives
  localparam int PRIOR_NEAR_BASE = 39;  // history index of M(s - 40) when M(s) arrives
  localparam logic [CNT_W-1:0] PRIOR_NEAR_LAST = 39;  // early start L1 - 24 reads M(L1 - 64)
  localparam int DECIDE_AHEAD = 23;  // first early decision point is L1 - 23
  localparam int PART_P_W = METRIC_W / 2;  // halves of P in the product n·P
  localparam int PRIOR_FAR_LAST = 23;  // M(s - 64) enters the prior sum up to start L1 - 40
  localparam int MRING_AW = FFT_LOG2_MAX + 2;  // metric ring of 2·RING words
  localparam int SINCE_W = MRING_AW + 1;
  localparam int BACK_WIDE = 2;  // the late window's repeat spans 2 starts either side
  localparam int BACK_N = 2 * BACK_WIDE + 1;
  localparam int RING_AFTER = TAPS - 2 - BACK_WIDE;  // metrics before the first exact read
  localparam logic [CNT_W:0] GUARD_SKIP = 3;  // starts after a late peak left out

  typedef logic signed [U_W-1:0] pair_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic [METRIC_W-1:0] metric_t;

  // A tap keeps u = a + b and v = a - b of the reduced sample (a, b). Both have the
  // same parity, so the LSB of v is not stored.
  typedef struct packed {
    pair_t          u;
    logic [U_W-2:0] v_hi;
  } tap_t;

  typedef enum logic [1:0] {
    S_IDLE,
    S_WAIT,
    S_CALC,
    S_FAIL
  } state_e;

  // DELAY LINES
  // Not reset. A search reads only metrics of samples that arrived after reset.
  tap_t  [NUM_CHAINS-1:0][TAPS-1:0] line_r;
  pair_t                            in_a;
  pair_t                            in_b;
  tap_t                             in_tap;
  logic                             b_vld_r;
  logic                             b_first_r;
  logic                             b_last_r;
  logic                             b_en_r;
  logic  [   CHAIN_W-1:0]           b_chain_r;
  logic  [    SIDX_W-1:0]           b_sidx_r;

  // A reduced -512 is taken as -511, so that eight taps of the same sign and a full
  // correlation stay inside their 14 and 17 bits.
  function automatic pair_t reduce(logic signed [Q_W-1:0] top);
    logic signed [Q_W-1:0] q;
    q = top;
    q[0] = q[0] || q == {1'b1, {(Q_W - 1) {1'b0}}};
    return U_W'(q);
  endfunction

  assign in_a        = reduce(i_cs.x.re[SAMPLE_W-1:Q_SHIFT]);
  assign in_b        = reduce(i_cs.x.im[SAMPLE_W-1:Q_SHIFT]);
  assign in_tap.u    = in_a + in_b;
  assign in_tap.v_hi = (U_W - 1)'((in_a - in_b) >>> 1);

  always_ff @(posedge i_clk) begin
    if (i_cs_vld) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (int'(i_cs.chain) == c) begin
          line_r[c] <= {line_r[c][TAPS-2:0], in_tap};
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_vld_r   <= 1'b0;
      b_first_r <= 1'b0;
      b_last_r  <= 1'b0;
      b_en_r    <= 1'b0;
      b_chain_r <= '0;
      b_sidx_r  <= '0;
    end else begin
      b_vld_r <= i_cs_vld;
      if (i_cs_vld) begin
        b_first_r <= i_cs.first;
        b_last_r  <= i_cs.last;
        b_en_r    <= i_cs.en;
        b_chain_r <= i_cs.chain;
        b_sidx_r  <= i_cs.sidx;
      end
    end
  end

  // SAMPLE ENERGY
  // Each chain keeps the sum of |a| + |b| = max(|u|, |v|) over its 64 taps as a running
  // sum. The delay line has no reset, so until 64 beats have entered after reset the tap
  // that drops off is not taken away.
  typedef logic [ENERGY_W-1:0] energy_t;

  function automatic logic [U_W-2:0] tap_energy(tap_t entry);
    pair_t u;
    pair_t v;
    u = entry.u;
    v = {entry.v_hi, u[0]};
    u = u < 0 ? -u : u;
    v = v < 0 ? -v : v;
    return (U_W - 1)'(u > v ? u : v);
  endfunction

  energy_t [NUM_CHAINS-1:0] energy_r;
  logic    [NUM_CHAINS-1:0] filled_r;  // 64 beats since reset
  logic    [NUM_CHAINS-1:0][TAPS_LOG2-1:0] fill_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      energy_r <= '0;
      filled_r <= '0;
      fill_r   <= '0;
    end else if (i_cs_vld) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (int'(i_cs.chain) == c) begin
          energy_r[c] <= energy_r[c] + ENERGY_W'(tap_energy(in_tap))
                       - (filled_r[c] ? ENERGY_W'(tap_energy(line_r[c][TAPS-1])) : '0);
          fill_r[c] <= fill_r[c] + TAPS_LOG2'(1);
          if (&fill_r[c]) filled_r[c] <= 1'b1;
        end
      end
    end
  end

  // TAP SUMS
  // With tap signs sr, si the real term a·sr + b·si is ±u when sr = si and ±v
  // otherwise, and the imaginary term is the other one. A negative term is taken as
  // its complement, and the group adds one for each.
  typedef struct packed {
    part_t re;
    part_t im;
  } term_t;

  function automatic term_t tap_term(tap_t entry, logic [1:0] sign);
    logic  neg_re;
    logic  neg_im;
    logic  same;
    pair_t u;
    pair_t v;
    neg_re = sign[0];
    neg_im = !sign[1];
    same = sign[0] == sign[1];
    u = entry.u;
    v = {entry.v_hi, u[0]};
    tap_term.re = PART_W'(pair_t'((same ? u : v) ^ {U_W{neg_re}})) + PART_W'(neg_re);
    tap_term.im = PART_W'(pair_t'((same ? v : u) ^ {U_W{neg_im}})) + PART_W'(neg_im);
  endfunction

  // Sum of taps 8g to 8g+7, with tap t read from line entry top - t. A tap beyond the
  // line is left out.
  function automatic term_t group_sum(tap_t [TAPS-1:0] line, logic [TEMPLATE_W-1:0] template,
                                      int g, int top);
    term_t sum;
    sum = '0;
    for (int k = 0; k < 8; k++) begin
      int    t;
      term_t term;
      t = 8 * g + k;
      if (t <= top) begin
        term   = tap_term(line[top-t], template[2*t+:2]);
        sum.re = sum.re + term.re;
        sum.im = sum.im + term.im;
      end
    end
    return sum;
  endfunction

  part_t [GROUPS-1:0] part_re;
  part_t [GROUPS-1:0] part_im;

  if (NUM_CHAINS > 1) begin : g_taps_full
    tap_t [TAPS-1:0] sel_line;

    always_comb begin
      sel_line = line_r[0];
      for (int c = 1; c < NUM_CHAINS; c++) begin
        if (int'(b_chain_r) == c) sel_line = line_r[c];
      end
      // line entry 63 - t holds sample s + t of the start s = sidx - 63
      for (int g = 0; g < GROUPS; g++) begin
        term_t sum;
        sum        = group_sum(sel_line, i_template, g, TAPS - 1);
        part_re[g] = sum.re;
        part_im[g] = sum.im;
      end
    end

  end else begin : g_taps_shared
    // Beats of one chain are at least four clocks apart, so the 63 older taps of the
    // next start are summed two groups a clock while the line still holds them, and
    // only the newest tap is added when its beat has been shifted in.
    // The turn of each group pair has its own registered select, one per half, so
    // that no shared select fans out over all the tap muxes.
    logic  [       1:0]      step_r;  // second and third clock after a beat
    logic  [       3:0][1:0] turn_r;  // group pair p, half h sums in this clock
    part_t [GROUPS-1:0]      held_re_r;
    part_t [GROUPS-1:0]      held_im_r;
    term_t                   newest;

    assign newest = tap_term(line_r[0][0], i_template[2*(TAPS-1)+:2]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        step_r    <= '0;
        turn_r    <= '0;
        held_re_r <= '0;
        held_im_r <= '0;
      end else begin
        step_r <= {step_r[0], b_vld_r};
        turn_r <= {{2{step_r[1]}}, {2{step_r[0]}}, {2{b_vld_r}}, {2{i_cs_vld}}};

        // before the shift, line entry 62 - t holds sample s + t of the next start
        for (int h = 0; h < 2; h++) begin
          tap_t  [7:0]      taps;
          logic  [7:0][1:0] signs;
          term_t            sum;
          taps  = '0;
          signs = '0;
          for (int p = 0; p < 4; p++) begin
            for (int k = 0; k < 8; k++) begin
              int t;
              t = 16 * p + 8 * h + k;
              if (t <= TAPS - 2 && turn_r[p][h]) begin
                taps[k]  = taps[k] | line_r[0][TAPS-2-t];
                signs[k] = signs[k] | i_template[2*t+:2];
              end
            end
          end
          sum = '0;
          for (int k = 0; k < 8; k++) begin
            term_t term;
            term   = tap_term(taps[k], signs[k]);
            sum.re = sum.re + term.re;
            sum.im = sum.im + term.im;
          end
          for (int p = 0; p < 4; p++) begin
            if (turn_r[p][h]) begin
              held_re_r[2*p+h] <= sum.re;
              held_im_r[2*p+h] <= sum.im;
            end
          end
        end
      end
    end

    always_comb begin
      part_re = held_re_r;
      part_im = held_im_r;
      part_re[GROUPS-1] = held_re_r[GROUPS-1] + newest.re;
      part_im[GROUPS-1] = held_im_r[GROUPS-1] + newest.im;
    end

`ifndef SYNTHESIS
    a_beat_spacing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_cs_vld |-> !(b_vld_r || step_r[0] || step_r[1]))
    else $error("fgr_sync_xcorr: beats of the chain less than four clocks apart");
`endif
  end

  logic               p_vld_r;
  logic               p_first_r;
  logic               p_last_r;
  logic               p_en_r;
  logic  [SIDX_W-1:0] p_sidx_r;
  energy_t            p_energy_r;
  part_t [GROUPS-1:0] part_re_r;
  part_t [GROUPS-1:0] part_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_vld_r    <= 1'b0;
      p_first_r  <= 1'b0;
      p_last_r   <= 1'b0;
      p_en_r     <= 1'b0;
      p_sidx_r   <= '0;
      p_energy_r <= '0;
      part_re_r  <= '0;
      part_im_r  <= '0;
    end else begin
      p_vld_r    <= b_vld_r;
      p_first_r  <= b_first_r;
      p_last_r   <= b_last_r;
      p_en_r     <= b_en_r;
      p_sidx_r   <= b_sidx_r;
      p_energy_r <= energy_r[0];
      for (int c = 1; c < NUM_CHAINS; c++) begin
        if (int'(b_chain_r) == c) p_energy_r <= energy_r[c];
      end
      part_re_r  <= part_re;
      part_im_r  <= part_im;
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
  energy_t            m_energy_r;
  corr_t              corr_re_r;
  corr_t              corr_im_r;
  logic  [ MAG_W-1:0] mag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_vld_r    <= 1'b0;
      m_first_r  <= 1'b0;
      m_last_r   <= 1'b0;
      m_en_r     <= 1'b0;
      m_sidx_r   <= '0;
      m_energy_r <= '0;
      corr_re_r  <= '0;
      corr_im_r  <= '0;
    end else begin
      m_vld_r    <= p_vld_r;
      m_first_r  <= p_first_r;
      m_last_r   <= p_last_r;
      m_en_r     <= p_en_r;
      m_sidx_r   <= p_sidx_r;
      m_energy_r <= p_energy_r;
      corr_re_r  <= tree_re[0];
      corr_im_r  <= tree_im[0];
    end
  end

  assign mag = MAG_W'(unsigned'(corr_re_r < 0 ? -corr_re_r : corr_re_r))
             + MAG_W'(unsigned'(corr_im_r < 0 ? -corr_im_r : corr_im_r));

  // METRIC HISTORY
  metric_t              macc_r;
  metric_t              macc_nxt;
  metric_t              eacc_r;  // energy Q(s) over the enabled chains
  metric_t              eacc_nxt;
  metric_t [  HIST-1:0] hist_r;  // entry j holds M(hist_u - 63 - j), not reset
  logic    [SIDX_W-1:0] hist_u_r;
  logic                 frozen_r;
  logic                 metric_evt;
  state_e               state_r;
  logic    [       4:0] calc_r;  // one-hot stage marker of a window decision
  logic    [SIDX_W-1:0] expect_r;  // L, the last start of the late window
  logic    [SLOT_W-1:0] slot_r;
  logic                 started_r;  // M(L-63) has been taken
  logic                 late_r;  // the early window was not taken
  logic                 early_pass_r;  // the early window passed the peak ratio
  logic    [HIST_W-1:0] early_first_idx_r;  // history index of the early first path
  logic    [HIST_W-1:0] early_last_idx_r;  // history index of the early last path
  logic    [SIDX_W-1:0] early_end;  // last start of the early window
  logic    [SIDX_W-1:0] window_end;  // last start of the window under evaluation
  logic                 window_first;
  logic                 window_next;
  logic                 freeze_now;
  logic    [SIDX_W-1:0] ahead;  // L1 less the arriving start
  logic                 decide_ahead;  // the arriving start is an early decision point before L1
  logic                 ahead_r;  // the decision under way is before L1
  logic    [SIDX_W-1:0] decide_end_r;  // L of the decision under way
  logic    [ CNT_W-1:0] decide_pos_r;  // position of L in its window

  assign early_end = expect_r - EARLY_SHIFT;
  assign window_end = late_r ? expect_r : early_end;
  assign macc_nxt = (m_first_r ? '0 : macc_r) + (m_en_r ? METRIC_W'(mag) : '0);
  assign eacc_nxt = (m_first_r ? '0 : eacc_r) + (m_en_r ? METRIC_W'(m_energy_r) : '0);
  assign metric_evt = m_vld_r && m_last_r && state_r == S_WAIT && !frozen_r;
  assign window_first = metric_evt && !started_r && m_sidx_r == early_end;
  assign window_next = metric_evt && started_r;
  assign ahead = early_end + SEARCH_END - m_sidx_r;
  assign decide_ahead = !late_r && ahead != '0 && ahead <= SIDX_W'(DECIDE_AHEAD);
  assign freeze_now = window_next && (m_sidx_r == window_end + SEARCH_END || decide_ahead);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_r      <= 1'b0;
      decide_end_r <= '0;
      decide_pos_r <= '0;
    end else if (freeze_now) begin
      ahead_r      <= decide_ahead;
      decide_end_r <= m_sidx_r - SEARCH_END;
      decide_pos_r <= CNT_W'(TAPS - 1) - CNT_W'(decide_ahead ? ahead : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      macc_r   <= '0;
      eacc_r   <= '0;
      hist_u_r <= '0;
    end else begin
      if (m_vld_r) begin
        macc_r <= macc_nxt;
        eacc_r <= eacc_nxt;
      end
      if (m_vld_r && m_last_r && !frozen_r) begin
        hist_u_r <= m_sidx_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (m_vld_r && m_last_r && !frozen_r) begin
      hist_r <= {hist_r[HIST-2:0], macc_nxt};
    end
  end

  // PEAK WINDOWS
  // The span of a search holds the early window (starts L-87 to L-24) and the late window
  // (L-63 to L). Each window follows its peak, sum and last path as the metrics arrive.
  // After the strongest path has arrived the peak no longer changes, so a later start is
  // compared with the final threshold. The last path is not taken past L-24 in either
  // window, because those starts lie past any path of a body at E + 15 and their
  // sidelobes would only shorten the prefix correlation.
  logic                 win_vld_r;
  logic                 win_first_r;  // first start of the late window
  logic                 early_first_r;
  metric_t              win_value_r;
  metric_t              win_prior_r;  // M(s - 64) for the start s of win_value_r
  metric_t              win_prior_near_r;  // M(s - 40)
  metric_t              early_prior_in;
  metric_t              win_repeat_r;  // largest M(s - N - cp + i), i = -1..1
  metric_t              win_repeat_wide_r;  // the same over i = -2..2
  metric_t              win_energy_r;  // Q(s)
  metric_t              repeat_value;
  logic    [SPAN_W-1:0] span_r;  // position of win_value_r in the span
  logic    [SPAN_W-1:0] span_nxt;
  logic    [ CNT_W-1:0] win_pos;  // position in the late window
  logic    [ CNT_W-1:0] early_pos;
  logic    [ THR_W-1:0] scaled_value;
  logic                 in_late;
  logic                 in_early;

  // late window
  metric_t              peak_r;
  logic    [ SUM_W-1:0] total_r;
  logic    [ CNT_W-1:0] peak_pos_r;
  logic    [ CNT_W-1:0] last_pos_r;
  metric_t              threshold_r;  // 16·M > fp_frac·P exactly when M > threshold_r
  metric_t              prior_r;  // largest M of the 88 starts before the window
  metric_t              repeat_r;  // repeat of the peak over 1 start either side
  metric_t              repeat_wide_r;  // over 2 starts either side

  // early window
  metric_t              early_peak_r;
  logic    [ SUM_W-1:0] early_total_r;
  logic    [ CNT_W-1:0] early_peak_pos_r;
  logic    [ CNT_W-1:0] early_last_pos_r;
  metric_t              early_threshold_r;
  metric_t              early_prior_r;  // largest M of the 64 starts before the window
  metric_t              early_repeat_r;
  metric_t              early_energy_r;  // Q at the peak
  logic    [ SUM_W-1:0] prior_sum_r;  // S0, the sum of M over L1 - 127 to L1 - 64

  assign scaled_value = THR_W'(i_cfg.fp_frac) * THR_W'(win_value_r);
  assign span_nxt     = window_first ? '0 : span_r + SPAN_W'(1'b1);
  assign win_pos      = CNT_W'(span_r - LATE_FIRST);
  assign early_pos    = CNT_W'(span_r);
  assign in_late      = win_vld_r && span_r >= LATE_FIRST;
  assign in_early     = win_vld_r && span_r <= EARLY_LAST;

  // The early window's prior also takes M(s - 40) over its first 40 starts, so that P0 is
  // complete at the first decision point and not only at L1.
  assign early_prior_in = (early_pos <= PRIOR_NEAR_LAST && win_prior_near_r > win_prior_r)
                        ? win_prior_near_r : win_prior_r;

  // The late window's prior starts include those of the early window, so a body that the
  // early window turned down for its own prior still rules out a lower late peak.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prior_r <= '0;
    end else if (win_vld_r && (early_first_r || win_prior_r > prior_r)) begin
      prior_r <= win_prior_r;
    end
  end

  // METRIC RING
  // Every metric also goes into a ring that reaches two symbol periods back at every N,
  // written when it is produced and read one and two periods back in the next two
  // clocks. The reads fetch the newest start of the next start's span, so the span of
  // each period is kept in registers as the starts go by. A start before the first
  // sample time after reset reads as 0, because the delay lines held old samples then.
  logic                          metric_end;
  logic    [  SIDX_W-1:0]        period;  // N + cp
  logic    [ SINCE_W-1:0]        since_r;  // metrics produced since reset, saturating
  logic    [  SIDX_W-1:0]        ring_next_r;  // newest start of the next start's span
  logic    [         1:0]        ring_read_r;  // reads one and two periods back
  logic    [         1:0]        ring_take_r;  // read data of one and two periods back
  logic    [         1:0]        ring_ok_r;  // the start read lies after reset
  logic    [         1:0]        ring_ok_nxt;
  logic    [  SIDX_W-1:0]        ring_back;
  logic                          ring_en;
  logic    [MRING_AW-1:0]        ring_addr;
  metric_t                       ring_rdata;
  metric_t [         1:0][BACK_N-1:0] back_r;  // entry i holds M(s - k·period + 2 - i)
  logic                          two_back_r;  // n_train >= 3, also two periods back
  logic                          repeat_on_r;  // n_train >= 2
  logic    [         1:0][SIDX_W-1:0] back_base_r;  // A + k·period - 2, first start after A
  logic    [         1:0][SIDX_W-1:0] back_base_nxt;
  logic    [         1:0][SIDX_W-1:0] back_after;  // next start less the base, entries from A on
  metric_t                       repeat_wide;  // over 2 starts either side, for the late window

  assign metric_end = m_vld_r && m_last_r;
  assign period = (SIDX_W'(1'b1) << i_cfg.fft_log2) + SIDX_W'(i_cfg.cp);
  assign ring_back = ring_read_r[1] ? period << 1 : period;
  assign ring_en = metric_end || ring_read_r != '0;
  assign ring_addr = metric_end ? MRING_AW'(m_sidx_r - SEARCH_END)
                                : MRING_AW'(ring_next_r - ring_back);

  // the start s + 3 - k·period read next lies at or after r when k·period + 60 metrics preceded
  assign ring_ok_nxt[0] = {1'b0, since_r} >= (SINCE_W + 1)'(period) + (SINCE_W + 1)'(RING_AFTER);
  assign ring_ok_nxt[1] = {1'b0, since_r}
                        >= (SINCE_W + 1)'(period << 1) + (SINCE_W + 1)'(RING_AFTER);

  fgr_ram_1p #(
      .DEPTH(1 << MRING_AW),
      .WIDTH(METRIC_W)
  ) u_metric_ring (
      .i_clk  (i_clk),
      .i_en   (ring_en),
      .i_we   (metric_end),
      .i_addr (ring_addr),
      .i_wdata(macc_nxt),
      .o_rdata(ring_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_r     <= '0;
      ring_next_r <= '0;
      ring_read_r <= '0;
      ring_take_r <= '0;
      ring_ok_r   <= '0;
      back_r      <= '0;
      two_back_r  <= 1'b0;
      repeat_on_r <= 1'b0;
      back_base_r <= '0;
    end else begin
      ring_read_r <= {ring_read_r[0], metric_end};
      ring_take_r <= ring_read_r;
      if (metric_end) begin
        if (!(&since_r)) since_r <= since_r + SINCE_W'(1'b1);
        ring_next_r <= m_sidx_r - SEARCH_END + SIDX_W'(BACK_WIDE + 1);
        ring_ok_r   <= ring_ok_nxt;
        for (int k = 0; k < 2; k++) begin
          back_r[k][BACK_N-1:1] <= back_r[k][BACK_N-2:0];
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (ring_take_r[k]) back_r[k][0] <= ring_ok_r[k] ? ring_rdata : '0;
      end
      if (i_acq_vld) begin
        two_back_r     <= i_acq_ntrain >= NTRAIN_W'(3);
        repeat_on_r    <= i_acq_ntrain >= NTRAIN_W'(2);
      end
      back_base_r <= back_base_nxt;
    end
  end

  // The repeat of the arriving start s is the largest of M(s - N - cp + i), over
  // i = -1..1 and over i = -2..2, and with three or more training symbols also of
  // M(s - 2·(N + cp) + i). Starts before A read as 0, because whatever lies there comes
  // before the burst, such as the training of a previous burst with the same tone map.
  // One training symbol has nothing after it to repeat, so its repeat stays 0.
  // Both maxima are trees over the masked entries, to keep the path short.
  localparam int CAND_N = 2 * BACK_N;
  localparam int TREE_LEVELS = $clog2(CAND_N);

  function automatic metric_t max_tree(metric_t [CAND_N-1:0] value);
    metric_t [CAND_N-1:0] level;
    int count;
    level = value;
    count = CAND_N;
    for (int depth = 0; depth < TREE_LEVELS; depth++) begin
      for (int j = 0; j < CAND_N; j++) begin
        if (2 * j + 1 < count) level[j] = (level[2*j] > level[2*j+1]) ? level[2*j] : level[2*j+1];
        else if (2 * j < count) level[j] = level[2*j];
      end
      count = (count + 1) / 2;
    end
    return level[0];
  endfunction

  metric_t [CAND_N-1:0] wide_cand;
  metric_t [CAND_N-1:0] near_cand;
  logic    [       1:0][BACK_N-1:0] back_ok_nxt;
  logic    [       1:0][BACK_N-1:0] back_ok_r;  // entry i lies at or after A, for m_sidx_r

  // The entries' places against A are found a clock ahead from the metric's next index, so
  // only the maxima remain in the clock that takes the repeat.
  always_comb begin
    back_base_nxt[0] = i_acq_vld ? i_acq_start + period - SIDX_W'(BACK_WIDE) : back_base_r[0];
    back_base_nxt[1] = i_acq_vld ? i_acq_start + (period << 1) - SIDX_W'(BACK_WIDE)
                                 : back_base_r[1];
    for (int k = 0; k < 2; k++) begin
      back_after[k] = p_sidx_r - SEARCH_END - back_base_nxt[k];
      for (int i = 0; i < BACK_N; i++) begin
        back_ok_nxt[k][i] = !back_after[k][SIDX_W-1] && back_after[k] >= SIDX_W'(i);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      back_ok_r <= '0;
    end else begin
      back_ok_r <= back_ok_nxt;
    end
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < BACK_N; i++) begin
        wide_cand[k*BACK_N+i] = '0;
        if (repeat_on_r && (k == 0 || two_back_r) && back_ok_r[k][i]) begin
          wide_cand[k*BACK_N+i] = back_r[k][i];
        end
        near_cand[k*BACK_N+i] = (i >= BACK_WIDE - 1 && i <= BACK_WIDE + 1) ?
            wide_cand[k*BACK_N+i] : '0;
      end
    end
    repeat_wide  = max_tree(wide_cand);
    repeat_value = max_tree(near_cand);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_vld_r         <= 1'b0;
      win_first_r       <= 1'b0;
      early_first_r     <= 1'b0;
      win_value_r       <= '0;
      win_prior_r       <= '0;
      win_prior_near_r  <= '0;
      win_repeat_r      <= '0;
      win_repeat_wide_r <= '0;
      win_energy_r      <= '0;
      span_r            <= '0;
    end else begin
      win_vld_r     <= window_first || window_next;
      win_first_r   <= window_next && span_nxt == LATE_FIRST;
      early_first_r <= window_first;
      if (window_first || window_next) begin
        win_value_r       <= macc_nxt;
        win_prior_r       <= hist_r[PRIOR_BASE];
        win_prior_near_r  <= hist_r[PRIOR_NEAR_BASE];
        win_repeat_r      <= repeat_value;
        win_repeat_wide_r <= repeat_wide;
        win_energy_r      <= eacc_nxt;
        span_r            <= span_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peak_r        <= '0;
      total_r       <= '0;
      peak_pos_r    <= '0;
      last_pos_r    <= '0;
      threshold_r   <= '0;
      repeat_r      <= '0;
      repeat_wide_r <= '0;
    end else if (in_late) begin
      total_r <= (win_first_r ? '0 : total_r) + SUM_W'(win_value_r);
      if (win_first_r || win_value_r > peak_r) begin
        peak_r        <= win_value_r;
        peak_pos_r    <= win_pos;
        last_pos_r    <= win_pos;
        threshold_r   <= METRIC_W'(scaled_value >> 4);
        repeat_r      <= win_repeat_r;
        repeat_wide_r <= win_repeat_wide_r;
      end else if (win_value_r > threshold_r && win_pos <= LAST_POS_MAX) begin
        last_pos_r <= win_pos;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      early_peak_r      <= '0;
      early_total_r     <= '0;
      early_peak_pos_r  <= '0;
      early_last_pos_r  <= '0;
      early_threshold_r <= '0;
      early_prior_r     <= '0;
      early_repeat_r    <= '0;
      early_energy_r    <= '0;
      prior_sum_r       <= '0;
    end else if (in_early) begin
      early_total_r <= (early_first_r ? '0 : early_total_r) + SUM_W'(win_value_r);
      // M(s - 64) of the first 24 starts and M(s - 40) of the first 40 cover S0 once
      prior_sum_r <= (early_first_r ? '0 : prior_sum_r)
                   + (early_pos <= CNT_W'(PRIOR_FAR_LAST) ? SUM_W'(win_prior_r) : '0)
                   + (early_pos <= PRIOR_NEAR_LAST ? SUM_W'(win_prior_near_r) : '0);
      if (early_first_r || early_prior_in > early_prior_r) begin
        early_prior_r <= early_prior_in;
      end
      if (early_first_r || win_value_r > early_peak_r) begin
        early_peak_r      <= win_value_r;
        early_peak_pos_r  <= early_pos;
        early_last_pos_r  <= early_pos;
        early_threshold_r <= METRIC_W'(scaled_value >> 4);
        early_repeat_r    <= win_repeat_r;
        early_energy_r    <= win_energy_r;
      end else if (win_value_r > early_threshold_r) begin
        early_last_pos_r <= early_pos;
      end
    end
  end

  // FIRST PATH
  // The history is compared with the threshold in two halves on one row of comparators,
  // the older half in the clock after the peak is known and the newer half in the next.
  localparam int HALF = HIST / 2;

  logic [  HALF-1:0]             older_hit_r;
  logic [  HALF-1:0]             half_hit;
  logic                          older_turn;
  logic [HIST_W-1:0]             peak_idx_r;
  logic [HIST_W-1:0]             last_idx_r;
  logic [  HIST_W:0]             fp_last_r;
  logic                          pass_r;
  logic                          clear_r;
  logic [  HIST-1:0]             qual_r;
  logic [HIST_W-1:0]             first_idx_r;
  logic [HIST_W-1:0]             peak_idx;
  logic [ SUM_W+3:0]             total_wide;
  logic [ SUM_W+3:0]             ratio_total;  // sum times 4·TIM_RATIO
  logic [    CP_W:0]             fp_limit;  // index of sp - cp + 1 + backoff
  logic                          fp_hold;
  logic [HIST_W-1:0]             qual_idx;
  logic [  HIST-1:0][HIST_W-1:0] qual_index;
  logic [  HIST-1:0]             qual_found;
  metric_t                       sel_peak;
  logic [     SUM_W-1:0]         sel_total;
  logic [     CNT_W-1:0]         sel_peak_pos;
  logic [     CNT_W-1:0]         sel_last_pos;
  metric_t                       sel_threshold;
  logic [ SUM_W+3:0]             prior_ratio;  // r·S0
  logic                          early_stands;  // 256·R > r·S0
  logic                          early_similar;
  logic                          early_repeated;
  logic                          late_repeated;
  logic                          pass_now;
  logic                          clear_now;
  logic                          early_clear;
  logic                          early_coherent;
  logic                          early_take;
  logic                          early_rules;  // the early peak rules out the late window
  logic                          late_ok;
  logic                          fallback_ok;
  logic [      CP_W-1:0]         spread;  // min(cp, 16)
  logic [     CNT_W-1:0]         ahead_count;  // n, the starts up to a decision before L1
  logic [PART_P_W+CNT_W-1:0]     ahead_low_r;  // n times the low half of P
  logic [  PART_P_W-1:0]         ahead_high_r;  // high half of P
  logic [PART_P_W+CNT_W-1:0]     ahead_high;  // n times the high half
  logic [METRIC_W+CNT_W-1:0]     ahead_peak_r;  // n·P
  logic                          ahead_pass;
  logic                          ahead_back;  // sp <= L - min(cp, 16)
  logic                          early_good;
  logic                          ahead_coherent;  // 3·P > 2·Q(sp)

  // window under evaluation
  assign sel_peak      = late_r ? peak_r : early_peak_r;
  assign sel_total     = late_r ? total_r : early_total_r;
  assign sel_peak_pos  = late_r ? peak_pos_r : early_peak_pos_r;
  assign sel_last_pos  = late_r ? last_pos_r : early_last_pos_r;
  assign sel_threshold = late_r ? threshold_r : early_threshold_r;

  assign peak_idx = HIST_W'(decide_pos_r - sel_peak_pos);
  // TIM_RATIO is 3 where the template covers the whole body (N = 64) and 2.75 beyond it,
  // because there the metric away from the peak is that of random data, not of the body's
  // own cyclic shifts, and a four-tap channel leaves the peak near three times the mean.
  assign total_wide = (SUM_W + 4)'(sel_total);
  assign ratio_total = (total_wide << 3) + (total_wide << 1)
                     + ((i_cfg.fft_log2 == 4'd6) ? total_wide << 1 : total_wide);
  assign fp_limit    = (CP_W + 1)'(peak_idx_r) + (CP_W + 1)'(i_cfg.cp)
                     - (CP_W + 1)'(i_cfg.backoff) - (CP_W + 1)'(1'b1);
  assign fp_hold = CP_W'(i_cfg.backoff) < i_cfg.cp;
  assign pass_now = ((SUM_W + 4)'(sel_peak) << 8) > ratio_total;

  // A peak is clear when no older start of the history reaches 1.25 times it and it is
  // not repeated. A start that det places late can leave the body in the history and a
  // later training symbol or a sidelobe in the window, and such a peak is never taken.
  // The margin is there because at 6 dB the short training's own metric can come close
  // to a faded body's peak.
  function automatic logic is_clear(metric_t peak, metric_t prior, logic repeated);
    return {1'b0, prior, 2'b0} < {3'b0, peak} + {1'b0, peak, 2'b0} && !repeated;
  endfunction

  // REPEATED PEAK
  // A peak that a start one symbol period earlier (or two) reaches 2/3 of is a later
  // training symbol after a late start. The late window also looks 2 starts either side
  // at 3/4, because the cover splits training symbol 1's metric into lobes beside each
  // path. A wider span meets the short training's metric, which peaks every 16 starts. The early window's repeat starts lie in the
  // short training for a true body, so it is turned down on that height only when the
  // repeat also stands out of S0 as step 2 asks of a peak, and at N >= 128 only at 4/5.
  assign prior_ratio   = ({4'b0, prior_sum_r} << 3) + ({4'b0, prior_sum_r} << 1)
                       + ((i_cfg.fft_log2 == 4'd6) ? {4'b0, prior_sum_r} << 1 : {4'b0, prior_sum_r});
  assign early_stands  = (SUM_W + 4)'({early_repeat_r, 8'b0}) > prior_ratio;
  assign early_similar = (i_cfg.fft_log2 == 4'd6)
                       ? {2'b0, early_repeat_r, 1'b0} + {3'b0, early_repeat_r}
                         >= {2'b0, early_peak_r, 1'b0}
                       : {1'b0, early_repeat_r, 2'b0} + {3'b0, early_repeat_r}
                         >= {1'b0, early_peak_r, 2'b0};
  assign early_repeated = early_repeat_r >= early_peak_r || (early_stands && early_similar);
  assign late_repeated  = {1'b0, repeat_r, 1'b0} + {2'b0, repeat_r} >= {1'b0, peak_r, 1'b0}
                        || {1'b0, repeat_wide_r, 2'b0}
                           >= {2'b0, peak_r, 1'b0} + {3'b0, peak_r};

  assign clear_now   = late_r ? is_clear(peak_r, prior_r, late_repeated)
                              : is_clear(early_peak_r, early_prior_r, early_repeated);
  assign early_clear = is_clear(early_peak_r, early_prior_r, early_repeated);

  // Before L1 the window holds n = pos(L) + 1 starts, and step 2 reads 4·n·P > r·ΣM. The
  // product is formed from the peak before M(L), in two halves of P in two clocks, so that
  // no multiplier operand exceeds 10 bits. A new peak at L gives sp = L, which is never
  // taken before L1, so the older peak is the one that matters.
  assign ahead_count = decide_pos_r + CNT_W'(1);
  assign ahead_high  = ahead_count * ahead_high_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_low_r  <= '0;
      ahead_high_r <= '0;
      ahead_peak_r <= '0;
    end else begin
      ahead_low_r  <= ahead_count * early_peak_r[PART_P_W-1:0];
      ahead_high_r <= early_peak_r[METRIC_W-1:PART_P_W];
      ahead_peak_r <= {ahead_high, {PART_P_W{1'b0}}} + (METRIC_W + CNT_W)'(ahead_low_r);
    end
  end

  assign ahead_pass = (SUM_W + 4)'({ahead_peak_r, 2'b0}) > ratio_total;

  // The early window is taken at once when its peak is at E - 8 or later and coherent.
  // A far-early start can put a partial overlap there, and the guard withdraws it. Before
  // L1 the peak must also lie min(cp, 16) starts back, so that no stronger path of its
  // spread is still to come, and it must reach 2/3 of Q, because the body of a start
  // placed far early may not have arrived yet to outweigh such an overlap.
  assign early_coherent = {early_peak_r, 1'b0} > {1'b0, early_energy_r};
  assign ahead_coherent = {1'b0, early_peak_r, 1'b0} + {2'b0, early_peak_r}
                        > {1'b0, early_energy_r, 1'b0};
  assign ahead_back = {1'b0, early_peak_pos_r} + (CNT_W + 1)'(spread) <= {1'b0, decide_pos_r};
  assign early_good = clear_now && early_peak_pos_r >= EARLY_POS_MIN - CNT_W'(spread);
  assign early_take = ahead_r ? ahead_pass && ahead_back && ahead_coherent && early_good
                              : pass_now && early_coherent && early_good;

  // A coherent early peak before the late window's first start and of at least 8/9 of the
  // late one keeps the late window out. At N = 64 a later training symbol can reach 0.9
  // of the body's peak despite its cover.
  // After the late window the early peak stands in only when it is clear, coherent and
  // at least as high as the late one, so that it never wins with the short training over
  // a body too weak to pass.
  assign early_rules = late_r && early_coherent && {1'b0, early_peak_pos_r} < LATE_FIRST
                     && {4'b0, early_peak_r} + {1'b0, early_peak_r, 3'b0} >= {1'b0, peak_r, 3'b0};
  assign late_ok = pass_r && clear_r && !early_rules;
  assign fallback_ok = early_pass_r && early_clear && early_coherent && early_peak_r >= peak_r;

  always_comb begin
    for (int j = 0; j < HALF; j++) begin
      half_hit[j] = (older_turn ? hist_r[j+HALF] : hist_r[j]) > sel_threshold;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      older_hit_r <= '0;
      peak_idx_r  <= '0;
      last_idx_r  <= '0;
      fp_last_r   <= '0;
      pass_r      <= 1'b0;
      clear_r     <= 1'b0;
      qual_r      <= '0;
    end else begin
      if (older_turn) begin
        older_hit_r <= half_hit;
      end
      peak_idx_r <= peak_idx;
      last_idx_r <= HIST_W'(decide_pos_r - sel_last_pos);
      fp_last_r  <= {1'b0, peak_idx} + (HIST_W + 1)'(i_cfg.fp_window);
      pass_r     <= pass_now;
      clear_r    <= clear_now;
      for (int j = 0; j < HIST; j++) begin
        qual_r[j] <= (j < HALF ? half_hit[j] : older_hit_r[j-HALF])
                  && HIST_W'(unsigned'(j)) >= peak_idx_r
                  && (HIST_W + 1)'(unsigned'(j)) <= fp_last_r;
      end
    end
  end

  // highest qualifying index, the earliest start, as a tree of pairs
  always_comb begin
    qual_found = qual_r;
    for (int j = 0; j < HIST; j++) qual_index[j] = HIST_W'(unsigned'(j));
    for (int width = HIST / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        qual_index[i] = qual_found[2*i+1] ? qual_index[2*i+1] : qual_index[2*i];
        qual_found[i] = qual_found[2*i+1] || qual_found[2*i];
      end
    end
    qual_idx = qual_found[0] ? qual_index[0] : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_idx_r <= '0;
    end else begin
      // a candidate further back than the prefix of the strongest path allows is held there
      first_idx_r <= (fp_hold && (CP_W + 1)'(qual_idx) > fp_limit) ? HIST_W'(fp_limit) : qual_idx;
    end
  end

  // GUARD
  // The taken peak is reported at once, and the guard then compares a set of later
  // starts with it and withdraws the timing when one trips. After an early take the set
  // runs from the end of the body's own spread, sp + min(cp, 16) + 1, up to training
  // symbol 1 (sp + N + cp - 4 at N = 64, sp + 83 otherwise), where the body of a
  // far-early start lies behind a partial overlap. After the late window it is L2 + 1 to
  // L2 + 32. A late peak at the window's end can be the body's first path with a
  // stronger path just beyond L2, so the starts up to sp + GUARD_SKIP are left out when
  // the late window is taken. No partial overlap lies that close before a body.
  // Collection starts at the window's freeze, because the first start after the window
  // can arrive before the decision. Starts of an early set inside the early window are
  // not collected, because none of them exceeds P.
  localparam int GUARD_W = METRIC_W + 4;
  localparam int GOFF_W = 7;
  localparam int NEAR_W = GOFF_W + 2;
  localparam logic [GOFF_W-1:0] LATE_GUARD_LEN = 32;
  localparam logic [GOFF_W-1:0] OPEN_GUARD_LEN = 127;  // until the early window is decided
  localparam logic [GOFF_W-1:0] EARLY_GUARD_LAST = 83;  // sp + 83
  localparam logic [GOFF_W-1:0] EARLY_GUARD_LAST_64 = 60;  // sp + N + cp - 4 at N = 64

  logic                  guard_run_r;  // starts of the set still to come
  logic                  guard_act_r;  // timing reported, a withdrawal can follow
  logic                  guard_early_r;  // the set follows the early window
  logic                  guard_far_on_r;  // starts near sp are left out
  logic    [ SLOT_W-1:0] guard_slot_r;
  logic    [ SIDX_W-1:0] guard_base_r;  // sample end before the set's first start
  logic    [ GOFF_W-1:0] guard_len_r;
  logic    [        1:0] guard_shift_r;  // M is scaled by 2 << guard_shift_r
  logic    [GUARD_W-1:0] guard_limit_r;
  metric_t               guard_max_r;
  metric_t               guard_far_r;  // largest M after the starts near sp
  logic    [ SIDX_W-1:0] guard_diff;
  logic    [ GOFF_W-1:0] guard_offset;  // s - L of the arriving start
  logic                  guard_in;
  logic    [ NEAR_W-1:0] guard_near_last;
  logic                  guard_near;
  metric_t               guard_sel;
  logic    [GUARD_W-1:0] guard_scaled;
  logic                  guard_over;
  logic                  guard_kill;
  logic                  guard_withdraw;
  logic                  search_done;  // the search reports in the next clock
  logic                  guard_open;
  logic                  late_arm;
  logic                  early_arm;
  logic    [ GOFF_W-1:0] early_len;
  logic    [ GOFF_W-1:0] early_back;  // L - sp of an early take
  metric_t               taken_peak;
  logic    [GUARD_W-1:0] late_limit;

  assign guard_diff      = m_sidx_r - guard_base_r;
  assign guard_offset    = guard_diff[GOFF_W-1:0];
  assign guard_in        = guard_run_r && m_vld_r && m_last_r
                         && guard_diff[SIDX_W-1:GOFF_W] == '0
                         && guard_offset != '0 && guard_offset <= guard_len_r;
  assign guard_near_last = guard_early_r
                         ? NEAR_W'(early_peak_pos_r) + NEAR_W'(spread)
                         : NEAR_W'(peak_pos_r) + NEAR_W'(GUARD_SKIP);
  assign guard_near      = NEAR_W'(guard_offset)
                         + (guard_early_r ? NEAR_W'(decide_pos_r) : NEAR_W'(TAPS - 1))
                         <= guard_near_last;
  assign guard_sel       = guard_far_on_r ? guard_far_r : guard_max_r;
  assign guard_scaled    = GUARD_W'({guard_sel, 1'b0}) << guard_shift_r;
  assign guard_over      = guard_scaled >= guard_limit_r;
  assign guard_kill      = i_flush[guard_slot_r] || (i_acq_vld && i_acq_slot == guard_slot_r);
  assign guard_withdraw  = guard_act_r && guard_over && !search_done && !guard_kill;

  // 2·M >= 3·P at N = 64 and after an early take, 8·M >= 9·P otherwise
  assign taken_peak = late_ok ? peak_r : early_peak_r;
  assign late_limit = (i_cfg.fft_log2 == 4'd6)
                    ? {4'b0, taken_peak} + {3'b0, taken_peak, 1'b0}
                    : {4'b0, taken_peak} + {1'b0, taken_peak, 3'b0};
  assign guard_open = freeze_now && !i_acq_vld && !guard_act_r;
  assign late_arm   = state_r == S_CALC && calc_r[4] && late_r && (late_ok || fallback_ok);
  assign early_arm  = state_r == S_CALC && calc_r[4] && !late_r;

  // the last start less L
  assign early_back = GOFF_W'(decide_pos_r - early_peak_pos_r);
  assign early_len  = (i_cfg.fft_log2 == 4'd6)
                    ? EARLY_GUARD_LAST_64 + GOFF_W'(i_cfg.cp) - early_back
                    : EARLY_GUARD_LAST - early_back;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      guard_run_r    <= 1'b0;
      guard_act_r    <= 1'b0;
      guard_early_r  <= 1'b0;
      guard_far_on_r <= 1'b0;
      guard_slot_r   <= '0;
      guard_base_r   <= '0;
      guard_len_r    <= '0;
      guard_shift_r  <= '0;
      guard_limit_r  <= '0;
      guard_max_r    <= '0;
      guard_far_r    <= '0;
    end else begin
      // starts of the set
      if (guard_in) begin
        if (macc_nxt > guard_max_r) guard_max_r <= macc_nxt;
        if (!guard_near && macc_nxt > guard_far_r) guard_far_r <= macc_nxt;
        if (guard_offset == guard_len_r) guard_run_r <= 1'b0;
      end

      // withdrawal, or the end of the set without one
      if (guard_withdraw || (guard_act_r && !guard_run_r && !guard_over) || guard_kill) begin
        guard_act_r <= 1'b0;
        guard_run_r <= 1'b0;
      end

      // a new search or a flush before the decision drops the collection
      if (!guard_act_r && (i_acq_vld || (state_r != S_IDLE && i_flush[slot_r]))) begin
        guard_run_r <= 1'b0;
      end

      // window complete, collect the starts after it
      if (guard_open) begin
        guard_run_r   <= 1'b1;
        guard_early_r <= !late_r;
        guard_slot_r  <= slot_r;
        guard_base_r  <= m_sidx_r;
        guard_len_r   <= late_r ? LATE_GUARD_LEN : OPEN_GUARD_LEN;
        guard_max_r   <= '0;
        guard_far_r   <= '0;
      end

      if (state_r == S_CALC && calc_r[4] && late_r && !(late_ok || fallback_ok)) begin
        guard_run_r <= 1'b0;
      end
      if (late_arm) begin
        guard_act_r    <= 1'b1;
        guard_far_on_r <= late_ok;
        guard_shift_r  <= (i_cfg.fft_log2 == 4'd6) ? 2'd0 : 2'd2;
        guard_limit_r  <= late_limit;
      end
      if (early_arm) begin
        guard_act_r    <= 1'b1;
        guard_far_on_r <= 1'b1;
        guard_len_r    <= early_len;
        guard_shift_r  <= 2'd0;
        guard_limit_r  <= {4'b0, early_peak_r} + {3'b0, early_peak_r, 1'b0};
      end
    end
  end

  // CONTROL
  logic              se_r;
  logic [SIDX_W-1:0] se_u_r;
  logic [SIDX_W-1:0] late_diff;
  logic [SIDX_W-1:0] start_diff;
  logic [SIDX_W-1:0] expect_nxt;

  assign older_turn = calc_r[1];
  assign search_done = (state_r == S_CALC && calc_r[4]) || (state_r == S_FAIL && se_r);

  // Each window ends min(cp, 16) samples after the latest body start it expects, E + 15
  // for the early window and E + 39 for the late one. The late window is needed when a
  // CW before the burst moves det's start up to 34 samples early, so that the early
  // window ends before the body and finds the short training's own correlation.
  assign spread = (i_cfg.cp < SPREAD_MAX) ? i_cfg.cp : SPREAD_MAX;
  assign expect_nxt = i_acq_start + (SIDX_W'(i_cfg.stf_reps) << 4) + SIDX_W'(i_cfg.cp)
                    + SIDX_W'(spread) + LATE_MARGIN;
  assign late_diff = hist_u_r - (expect_r + SEARCH_END);
  assign start_diff = hist_u_r - early_end;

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
      state_r           <= S_IDLE;
      started_r         <= 1'b0;
      expect_r          <= '0;
      slot_r            <= '0;
      frozen_r          <= 1'b0;
      late_r            <= 1'b0;
      early_pass_r      <= 1'b0;
      early_first_idx_r <= '0;
      early_last_idx_r  <= '0;
      calc_r            <= '0;
      o_tim_vld         <= 1'b0;
      o_tim_fail        <= 1'b0;
      o_tim_withdraw    <= 1'b0;
      o_tim_slot        <= '0;
      o_tim             <= '0;
      o_tim_end         <= '0;
      o_tim_spread      <= '0;
    end else begin
      o_tim_vld      <= 1'b0;
      o_tim_fail     <= 1'b0;
      o_tim_withdraw <= 1'b0;
      calc_r         <= {calc_r[3:0], freeze_now};

      // a decision point before L1 that does not take the window ends its pipeline here
      if (state_r == S_CALC && calc_r[2] && ahead_r && !early_take) begin
        calc_r[3] <= 1'b0;
      end

      case (state_r)
        S_WAIT: begin
          // the whole peak window must arrive after i_acq_vld
          if (window_first) begin
            started_r <= 1'b1;
          end
          if (freeze_now) begin
            frozen_r <= 1'b1;
            state_r  <= S_CALC;
          end else if (!late_diff[SIDX_W-1] || (!started_r && !start_diff[SIDX_W-1])) begin
            state_r <= S_FAIL;
          end
        end
        S_CALC: begin
          // A turned-down early window releases the history after its last read, in the
          // clock before the next sample end can come, and its first path is still formed
          // from the registered hits.
          if (calc_r[2] && !late_r && !early_take) begin
            frozen_r <= 1'b0;
            state_r  <= S_WAIT;
            if (!ahead_r) begin
              late_r       <= 1'b1;
              early_pass_r <= pass_now;
            end
          end
          if (calc_r[4] && !late_r) begin
            frozen_r     <= 1'b0;
            o_tim_vld    <= 1'b1;
            o_tim_slot   <= slot_r;
            o_tim        <= decide_end_r - SIDX_W'(first_idx_r) - SIDX_W'(i_cfg.backoff);
            o_tim_spread <= 7'(first_idx_r - last_idx_r);
            o_tim_end    <= decide_end_r + RESULT_END;
            state_r      <= S_IDLE;
          end
          if (calc_r[4] && late_r) begin
            frozen_r   <= 1'b0;
            o_tim_slot <= slot_r;
            o_tim_end  <= window_end + RESULT_END;
            state_r    <= S_IDLE;
            if (late_ok) begin
              o_tim_vld    <= 1'b1;
              o_tim        <= window_end - SIDX_W'(first_idx_r) - SIDX_W'(i_cfg.backoff);
              o_tim_spread <= 7'(first_idx_r - last_idx_r);
            end else if (fallback_ok) begin
              o_tim_vld    <= 1'b1;
              o_tim        <= early_end - SIDX_W'(early_first_idx_r) - SIDX_W'(i_cfg.backoff);
              o_tim_spread <= 7'(early_first_idx_r - early_last_idx_r);
            end else begin
              o_tim_fail <= 1'b1;
            end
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

      // withdrawal of a reported timing, never in a clock of a search result
      if (guard_withdraw) begin
        o_tim_fail     <= 1'b1;
        o_tim_withdraw <= 1'b1;
        o_tim_slot     <= guard_slot_r;
      end

      if (state_r != S_IDLE && i_flush[slot_r]) begin
        state_r  <= S_IDLE;
        frozen_r <= 1'b0;
      end

      // early result
      if (state_r == S_WAIT && calc_r[3]) begin
        early_last_idx_r <= last_idx_r;
      end
      if (state_r == S_WAIT && calc_r[4]) begin
        early_first_idx_r <= first_idx_r;
      end

      if (i_acq_vld) begin
        state_r <= S_WAIT;
        started_r <= 1'b0;
        late_r <= 1'b0;
        early_pass_r <= 1'b0;
        expect_r <= expect_nxt;
        slot_r <= i_acq_slot;
        frozen_r <= 1'b0;
      end
    end
  end

  // signals that a build does not use
  logic unused;
  assign unused = ^{i_cfg, i_cs.sat, i_cs.clip, i_cs.blank, b_chain_r};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_tim_vld, o_tim_fail}))
  else $error("fgr_sync_xcorr: unknown result flag");

  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_tim_vld && o_tim_fail))
  else $error("fgr_sync_xcorr: timing found and failed at once");

  a_early_no_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      frozen_r && !late_r && (calc_r[0] || calc_r[1] || calc_r[2]) |-> !(m_vld_r && m_last_r))
  else $error("fgr_sync_xcorr: metric dropped while the early window was evaluated");

  a_energy_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p_vld_r |-> p_energy_r <= ENERGY_W'(TAPS * 1022))
  else $error("fgr_sync_xcorr: sample energy out of range");

  a_guard_far_within :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) guard_far_r <= guard_max_r)
  else $error("fgr_sync_xcorr: guard maximum after the late peak above the whole maximum");

  a_guard_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) late_arm || early_arm |-> !guard_act_r)
  else $error("fgr_sync_xcorr: timing reported while the guard of the previous one runs");

  // every withdrawal follows a timing of its slot, and at most one per timing
  logic [1:0] reported_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reported_r <= '0;
    end else begin
      for (int t = 0; t < 2; t++) begin
        if ((o_tim_withdraw && int'(o_tim_slot) == t) || i_flush[t]
            || (i_acq_vld && int'(i_acq_slot) == t)) begin
          reported_r[t] <= 1'b0;
        end
        if (o_tim_vld && int'(o_tim_slot) == t) reported_r[t] <= 1'b1;
      end
    end
  end

  a_withdraw_after_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tim_withdraw |-> o_tim_fail && reported_r[o_tim_slot])
  else $error("fgr_sync_xcorr: withdrawal without a timing of its slot");

  a_ahead_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      early_arm && ahead_r |-> ahead_back && decide_pos_r >= CNT_W'(TAPS - 1 - DECIDE_AHEAD))
  else $error("fgr_sync_xcorr: early take before L1 with its peak too late or too few starts");

  a_ring_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      metric_end |-> ##1 !metric_end [* 3])
  else $error("fgr_sync_xcorr: metrics less than four clocks apart for the metric ring");

  a_ring_reach :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acq_vld |-> (period << 1) + SIDX_W'(2) <= SIDX_W'(1 << MRING_AW))
  else $error("fgr_sync_xcorr: two symbol periods exceed the metric ring");

  a_late_not_repeated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) late_arm && late_ok |-> !late_repeated)
  else $error("fgr_sync_xcorr: late window taken on a repeated peak");

  a_early_not_repeated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      early_arm || (late_arm && !late_ok) |-> !early_repeated)
  else $error("fgr_sync_xcorr: early window taken on a repeated peak");

  a_freeze_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(frozen_r) |-> ##[1:8] !frozen_r)
  else $error("fgr_sync_xcorr: history frozen too long");
`endif

endmodule
