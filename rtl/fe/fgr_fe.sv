// Front end: chain alignment, DC removal, flags, gain-step blanking and blind IQ correction.
module fgr_fe
  import fgr_pkg::*;
#(
    parameter int NUM_CHAINS = 4
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  fgr_cfg_t                              i_cfg,
    input  logic      [NUM_CHAINS-1:0]            i_adc_stb,
    input  logic      [NUM_CHAINS-1:0][ADC_W-1:0] i_adc_i,
    input  logic      [NUM_CHAINS-1:0][ADC_W-1:0] i_adc_q,
    input  logic      [NUM_CHAINS-1:0][AGC_W-1:0] i_agc_gain,
    input  logic                                  i_hold,
    input  logic                                  i_iq_freeze,
    output logic                                  o_agc_hold,
    output logic                                  o_cs_vld,
    output fgr_cs_t                               o_cs,
    output logic      [NUM_CHAINS-1:0]            o_adc_ovr,
    output logic      [NUM_CHAINS-1:0]            o_gain_step,
    output fgr_cplx_t [NUM_CHAINS-1:0]            o_iq_w
);

  // CONSTANTS
  localparam int CLIP_CODE = 1792;
  localparam int DC_FRAC = 15;
  localparam int DC_W = SAMPLE_W + DC_FRAC;
  localparam int SNAP_LOG2 = 6;  // DC snapshot period, 64 sample times
  localparam int AGE_W = 16;  // tracker updates since blanking, saturating
  localparam int WIN_LEN = 46;  // DC window, three 16-sample boxes in series
  localparam int COPY_LEN = 64;  // held samples before a disarmed tracker takes the held value
  localparam int HELD_CNT_W = 7;
  localparam int WIN_CNT_W = 6;
  localparam int WIN_SHIFT = 6;  // weights sum to 2^12, codes are 2^-18 of dc
  localparam int SUM_W = 24;
  localparam int SQ_W = 30;  // y^2 with |y| < 2^15
  localparam int POW_W = 32;
  localparam int PW_SHIFT = 4;
  localparam int FLOOR_FRAC = 16;
  localparam int FLOOR_W = POW_W + FLOOR_FRAC;
  localparam int FLOOR_DOWN = 6;
  localparam int FLOOR_UP = 16;
  localparam int GATE_SHIFT = 3;
  localparam logic [FLOOR_W-1:0] FLOOR_MIN = FLOOR_W'(256) << FLOOR_FRAC;
  localparam int MOM_FRAC = 14;
  localparam int MOM_SHIFT = 18;
  localparam int MOM_W = SQ_W + MOM_FRAC + 2;
  localparam int NORM_W = 16;  // normalized power, [2^15, 2^16)
  localparam int NORM_TOP = 15;
  localparam int M2N_W = 18;
  localparam int WA_W = 32;
  localparam int WA_FRAC = 30;
  localparam int G_W = 35;
  localparam logic [4:0] STEP_BASE = 5'd9;
  localparam int MUL_A_W = SAMPLE_W;
  localparam int MUL_B_W = SAMPLE_W + 1;
  localparam int MUL_P_W = MUL_A_W + MUL_B_W;
  localparam int PROD_W = 2 * SAMPLE_W;

  // The small build issues a beat at most every four clocks, so four consecutive stages share
  // one multiplier there. The large build has one multiplier per stage.
  localparam bit SHARED = NUM_CHAINS == 1;
  localparam int NUM_SLOTS = 8;
  localparam int SLOT_II = 0;  // into stage 3, yI^2
  localparam int SLOT_QQ = 1;  // into stage 4, yQ^2
  localparam int SLOT_IQ = 2;  // into stage 5, yI yQ
  localparam int SLOT_WPR = 3;  // into stage 6, wq re times Pn
  localparam int SLOT_WPI = 4;  // into stage 7, wq im times Pn
  localparam int SLOT_C0 = 5;  // into stage 8, wpI (yI - yQ)
  localparam int SLOT_C1 = 6;  // into stage 9, yQ (wpI + wpQ)
  localparam int SLOT_C2 = 7;  // into stage 10, yI (wpQ - wpI)

  typedef logic [ADC_W-1:0] code_t;
  typedef logic signed [SAMPLE_W-1:0] smp_t;
  typedef logic signed [WA_W-1:0] wa_t;
  typedef logic signed [MUL_P_W-1:0] prod_t;

  // flags of a beat in flight; its sample time is counted again at the output
  typedef struct packed {
    logic [CHAIN_W-1:0] chain;
    logic               first;
    logic               last;
    logic               en;
    logic               sat;
    logic               clip;
    logic               blank;
  } beat_t;

  // DC window position of a beat in flight
  typedef struct packed {
    logic on;
    logic first;
    logic tap13;
    logic tap29;
    logic last;
  } win_t;

  // PIPELINE
  beat_t s1_beat, s2_r, s3_r, s4_r, s5_r, s6_r, s7_r, s8_r, s9_r, s10_r, s11_r;
  logic [SIDX_W-1:0] s1_sidx;
  win_t s2_win_r, s3_win_r;
  logic s4_load_r;
  logic s1_pop;
  logic s1_vld, s2_vld_r, s3_vld_r, s4_vld_r, s5_vld_r, s6_vld_r;
  logic s7_vld_r, s8_vld_r, s9_vld_r, s10_vld_r, s11_vld_r;
  code_t s1_i, s1_q;
  smp_t s2_yi_r, s2_yq_r, s3_yi_r, s3_yq_r, s4_yi_r, s4_yq_r, s5_yi_r, s5_yq_r;
  smp_t s6_yi_r, s6_yq_r, s7_yi_r, s7_yq_r, s8_yi_r, s8_yq_r, s9_yi_r, s9_yq_r;
  smp_t s10_yi_r, s10_yq_r;
  smp_t s2_si_r, s2_sq_r;  // previous beat's codes, for the tracker
  logic s2_track_r, s2_prev_en_r, s2_prev_free_r, s2_clear_r, s2_copy_r;
  logic [SQ_W:0] s3_ii_r, s4_ii_r, s5_ii_r, s4_qq_r, s5_qq_r;
  logic signed [SQ_W:0] s5_iq_r;
  logic [POW_W-1:0] s5_pw_r;
  logic [MOM_W:0] s3_p_r;
  logic signed [MOM_W:0] s3_m2r_r, s3_m2i_r;
  logic [5:0] s3_lead_r;
  logic [NORM_W-1:0] s4_pn_r, s5_pn_r, s6_pn_r;
  logic signed [M2N_W-1:0] s4_m2r_r, s4_m2i_r, s5_m2r_r, s5_m2i_r, s6_m2r_r, s6_m2i_r;
  logic signed [M2N_W-1:0] s7_m2r_r, s7_m2i_r;
  logic s4_zero_r, s5_zero_r, s6_zero_r, s7_zero_r;
  smp_t s5_wq_re_r, s5_wq_im_r, s6_wq_im_r;
  prod_t s6_wpr_r, s7_wpr_r, s7_wpi_r;
  smp_t s7_cw_re_r, s7_cw_im_r, s8_cw_re_r, s8_cw_im_r, s9_cw_re_r, s9_cw_im_r;
  smp_t s8_wp_re_r, s8_wp_im_r, s9_wp_re_r, s9_wp_im_r;
  prod_t s8_common_r, s9_common_r, s10_common_r, s9_by_q_r, s10_by_q_r, s10_by_i_r;
  logic signed [SAMPLE_W-1:0] s11_x_re_r, s11_x_im_r;

  // PER-CHAIN STATE
  logic signed [   DC_W-1:0] dc_i_r                                           [NUM_CHAINS];
  logic signed [   DC_W-1:0] dc_q_r                                           [NUM_CHAINS];
  logic signed [   DC_W-1:0] snap_i_r                                         [NUM_CHAINS][2];
  logic signed [   DC_W-1:0] snap_q_r                                         [NUM_CHAINS][2];
  logic signed [   DC_W-1:0] held_i_r                                         [NUM_CHAINS];
  logic signed [   DC_W-1:0] held_q_r                                         [NUM_CHAINS];
  logic                      quiet_r                                          [NUM_CHAINS];
  smp_t                      prev_si_r                                        [NUM_CHAINS];
  smp_t                      prev_sq_r                                        [NUM_CHAINS];
  logic                      prev_track_r                                     [NUM_CHAINS];
  logic                      prev_en_r                                        [NUM_CHAINS];
  logic                      prev_free_r                                      [NUM_CHAINS];
  logic                      armed_r                                          [NUM_CHAINS];
  logic        [HELD_CNT_W-1:0] held_cnt_r                                    [NUM_CHAINS];
  logic                      hold_prev_r                                      [NUM_CHAINS];
  logic        [  AGE_W-1:0] age_r                                            [NUM_CHAINS];
  logic                      win_on_r                                         [NUM_CHAINS];
  logic        [WIN_CNT_W-1:0] win_cnt_r                                      [NUM_CHAINS];
  logic signed [  SUM_W-1:0] sum1_i_r                                         [NUM_CHAINS];
  logic signed [  SUM_W-1:0] sum1_q_r                                         [NUM_CHAINS];
  logic signed [  SUM_W-1:0] sum2_i_r                                         [NUM_CHAINS];
  logic signed [  SUM_W-1:0] sum2_q_r                                         [NUM_CHAINS];
  logic signed [  SUM_W-1:0] sum3_i_r                                         [NUM_CHAINS];
  logic signed [  SUM_W-1:0] sum3_q_r                                         [NUM_CHAINS];
  logic signed [  SUM_W-1:0] tap13_i_r                                        [NUM_CHAINS];
  logic signed [  SUM_W-1:0] tap13_q_r                                        [NUM_CHAINS];
  logic signed [  SUM_W-1:0] tap29_i_r                                        [NUM_CHAINS];
  logic signed [  SUM_W-1:0] tap29_q_r                                        [NUM_CHAINS];
  logic signed [   DC_W-1:0] s4_mean_i;
  logic signed [   DC_W-1:0] s4_mean_q;
  logic        [  POW_W-1:0] pw_r                                             [NUM_CHAINS];
  logic        [FLOOR_W-1:0] floor_r                                          [NUM_CHAINS];
  logic        [  MOM_W-1:0] m_ii_r                                           [NUM_CHAINS];
  logic        [  MOM_W-1:0] m_qq_r                                           [NUM_CHAINS];
  logic signed [  MOM_W-1:0] m_iq_r                                           [NUM_CHAINS];
  wa_t                       wa_re_r                                          [NUM_CHAINS];
  wa_t                       wa_im_r                                          [NUM_CHAINS];
  smp_t                      wp_re_r                                          [NUM_CHAINS];
  smp_t                      wp_im_r                                          [NUM_CHAINS];

  logic        [        6:0] freeze_pipe_r;  // i_iq_freeze at issue, by stage
  logic                      hold_r;
  logic        [ SIDX_W-1:0] out_sidx_r;
  logic                      out_vld_r;
  fgr_cs_t                   out_r;

  // MULTIPLIER SLOTS
  logic signed [MUL_A_W-1:0] mul_a[NUM_SLOTS];
  logic signed [MUL_B_W-1:0] mul_b[NUM_SLOTS];
  logic      [NUM_SLOTS-1:0] mul_vld;
  prod_t                     mul_p[NUM_SLOTS];

  // STAGE 1: ALIGNMENT
  fgr_fe_align #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_align (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_chain_mask(i_cfg.chain_mask[NUM_CHAINS-1:0]),
      .i_blank_len (i_cfg.blank_len),
      .i_adc_stb   (i_adc_stb),
      .i_adc_i     (i_adc_i),
      .i_adc_q     (i_adc_q),
      .i_agc_gain  (i_agc_gain),
      .o_adc_ovr   (o_adc_ovr),
      .o_gain_step (o_gain_step),
      .o_vld       (s1_vld),
      .o_sidx      (s1_sidx),
      .o_chain     (s1_beat.chain),
      .o_first     (s1_beat.first),
      .o_last      (s1_beat.last),
      .o_en        (s1_beat.en),
      .o_pop       (s1_pop),
      .o_blank     (s1_beat.blank),
      .o_i         (s1_i),
      .o_q         (s1_q)
  );

  assign s1_beat.sat  = 1'b0;
  assign s1_beat.clip = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) hold_r <= 1'b0;
    else hold_r <= i_hold;
  end

  // The register still holds its old value in the first clock of reset, so it is gated to keep
  // the output low in every reset clock.
  assign o_agc_hold = hold_r && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) freeze_pipe_r <= '0;
    else freeze_pipe_r <= {freeze_pipe_r[5:0], i_iq_freeze};
  end

  // VALID PIPELINE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      {s2_vld_r, s3_vld_r, s4_vld_r, s5_vld_r, s6_vld_r} <= '0;
      {s7_vld_r, s8_vld_r, s9_vld_r, s10_vld_r, s11_vld_r} <= '0;
    end else begin
      {s2_vld_r, s3_vld_r, s4_vld_r, s5_vld_r, s6_vld_r} <=
          {s1_vld, s2_vld_r, s3_vld_r, s4_vld_r, s5_vld_r};
      {s7_vld_r, s8_vld_r, s9_vld_r, s10_vld_r, s11_vld_r} <=
          {s6_vld_r, s7_vld_r, s8_vld_r, s9_vld_r, s10_vld_r};
    end
  end

  // Flags and samples carry no reset, because every use is qualified by the valid pipeline.
  always_ff @(posedge i_clk) begin
    {s3_r, s4_r, s5_r, s6_r, s7_r, s8_r, s9_r, s10_r, s11_r} <=
        {s2_r, s3_r, s4_r, s5_r, s6_r, s7_r, s8_r, s9_r, s10_r};
    {s3_yi_r, s4_yi_r, s5_yi_r, s6_yi_r, s7_yi_r, s8_yi_r, s9_yi_r, s10_yi_r} <=
        {s2_yi_r, s3_yi_r, s4_yi_r, s5_yi_r, s6_yi_r, s7_yi_r, s8_yi_r, s9_yi_r};
    {s3_yq_r, s4_yq_r, s5_yq_r, s6_yq_r, s7_yq_r, s8_yq_r, s9_yq_r, s10_yq_r} <=
        {s2_yq_r, s3_yq_r, s4_yq_r, s5_yq_r, s6_yq_r, s7_yq_r, s8_yq_r, s9_yq_r};
  end

  // STAGE 2: HOLD, SCALING, FLAGS AND DC REMOVAL
  // A held beat removes the chain's held estimate and a free beat the tracker. A settled chain's
  // first held beat takes the older snapshot, 65 to 128 sample times old, because the detector
  // triggers 20 to 40 samples into the short training. A chain less than one time constant past
  // a gain step may still have the old gain's offset in both snapshots, so its hold takes the
  // tracker and opens the DC window instead.
  smp_t s1_si, s1_sq, s1_di, s1_dq;
  logic signed [DC_W-1:0] s1_dc_i, s1_dc_q, s1_held_i, s1_held_q, s1_rm_i, s1_rm_q;
  logic s1_hold, s1_start, s1_restore, s1_snap;
  smp_t s1_prev_si, s1_prev_sq;
  logic s1_prev_track, s1_prev_en, s1_prev_free;
  logic [AGE_W-1:0] s1_age, s1_settled_age;
  logic [HELD_CNT_W-1:0] s1_held_cnt;
  logic s1_win_first, s1_window;
  logic [WIN_CNT_W-1:0] s1_win_cnt;
  logic signed [SUM_W-1:0] s1_sum1_i, s1_sum1_q;

  always_comb begin
    s1_hold        = hold_r;
    s1_snap        = s1_sidx[SNAP_LOG2-1:0] == '0;
    s1_settled_age = AGE_W'(1) << i_cfg.dc_shift;
    s1_start       = 1'b0;
    s1_restore     = 1'b0;
    s1_win_first   = 1'b0;
    s1_window      = 1'b0;
    s1_win_cnt     = '0;
    s1_age         = '0;
    s1_sum1_i      = '0;
    s1_sum1_q      = '0;
    s1_dc_i        = '0;
    s1_dc_q        = '0;
    s1_held_i      = '0;
    s1_held_q      = '0;
    s1_prev_si     = '0;
    s1_prev_sq     = '0;
    s1_prev_track  = 1'b0;
    s1_prev_en     = 1'b0;
    s1_prev_free   = 1'b0;
    s1_held_cnt    = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (s1_beat.chain == c[CHAIN_W-1:0]) begin
        s1_age       = age_r[c];
        s1_start     = s1_pop && s1_hold && !hold_prev_r[c];
        s1_restore   = s1_start && (age_r[c] >= s1_settled_age);
        s1_held_cnt  = s1_start ? '0 : held_cnt_r[c];
        s1_win_first = s1_start && (age_r[c] < s1_settled_age) && !s1_beat.blank;
        s1_window    = s1_win_first
                       || (s1_pop && s1_hold && !s1_start && win_on_r[c] && !s1_beat.blank);
        if (!s1_win_first) begin
          s1_win_cnt = win_cnt_r[c];
          s1_sum1_i  = sum1_i_r[c];
          s1_sum1_q  = sum1_q_r[c];
        end
        s1_prev_si    = prev_si_r[c];
        s1_prev_sq    = prev_sq_r[c];
        s1_prev_track = s1_pop && prev_track_r[c];
        s1_prev_en    = prev_en_r[c];
        s1_prev_free  = prev_free_r[c];
        s1_dc_i       = dc_i_r[c];
        s1_dc_q       = dc_q_r[c];
        if (s1_restore) begin
          s1_held_i = snap_i_r[c][1];
          s1_held_q = snap_q_r[c][1];
        end else if (s1_start) begin
          s1_held_i = dc_i_r[c];
          s1_held_q = dc_q_r[c];
        end else begin
          s1_held_i = held_i_r[c];
          s1_held_q = held_q_r[c];
        end
      end
    end
    s1_rm_i = s1_hold ? s1_held_i : s1_dc_i;
    s1_rm_q = s1_hold ? s1_held_q : s1_dc_q;
    s1_sum1_i = s1_sum1_i + SUM_W'($signed(s1_i));
    s1_sum1_q = s1_sum1_q + SUM_W'($signed(s1_q));
    s1_si = smp_t'($signed(s1_i)) <<< 3;
    s1_sq = smp_t'($signed(s1_q)) <<< 3;
    s1_di = smp_t'((s1_rm_i + DC_W'(1 << (DC_FRAC - 1))) >>> DC_FRAC);
    s1_dq = smp_t'((s1_rm_q + DC_W'(1 << (DC_FRAC - 1))) >>> DC_FRAC);
  end

  function automatic logic is_rail(code_t code);
    return (code == 12'h800) || (code == 12'h7FF);
  endfunction

  function automatic logic is_clip(code_t code);
    logic signed [ADC_W-1:0] value;
    value = $signed(code);
    return (value >= ADC_W'(CLIP_CODE)) || (value <= -ADC_W'(CLIP_CODE));
  endfunction

  always_ff @(posedge i_clk) begin
    s2_r       <= s1_beat;
    s2_r.sat   <= s1_beat.en && (is_rail(s1_i) || is_rail(s1_q));
    s2_r.clip  <= s1_beat.en && (is_clip(s1_i) || is_clip(s1_q));
    s2_r.blank <= s1_beat.en && s1_beat.blank;
    s2_yi_r    <= s1_si - s1_di;
    s2_yq_r    <= s1_sq - s1_dq;
    s2_si_r    <= s1_prev_si;
    s2_sq_r    <= s1_prev_sq;
    s2_prev_en_r   <= s1_prev_en;
    s2_prev_free_r <= s1_prev_free;
    s2_win_r   <= '{
        on: s1_vld && s1_window,
        first: s1_win_first,
        tap13: s1_win_cnt == WIN_CNT_W'(13),
        tap29: s1_win_cnt == WIN_CNT_W'(29),
        last: s1_win_cnt == WIN_CNT_W'(WIN_LEN - 1)
    };
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_track_r <= 1'b0;
      s2_clear_r <= 1'b0;
      s2_copy_r  <= 1'b0;
    end else begin
      s2_track_r <= s1_vld && s1_prev_track;
      s2_clear_r <= s1_vld && s1_pop && s1_beat.blank;
      s2_copy_r  <= s1_vld && s1_pop && s1_hold && (s1_held_cnt == HELD_CNT_W'(COPY_LEN - 1));
    end
  end

  // Every chain of the build runs its tracker, snapshots and window on each beat that pops a
  // sample, enabled or not, so a chain that a mask change enables starts settled.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        snap_i_r[c]    <= '{default: '0};
        snap_q_r[c]    <= '{default: '0};
        held_i_r[c]    <= '0;
        held_q_r[c]    <= '0;
        hold_prev_r[c]  <= 1'b0;
        prev_si_r[c]    <= '0;
        prev_sq_r[c]    <= '0;
        prev_track_r[c] <= 1'b0;
        prev_en_r[c]    <= 1'b0;
        prev_free_r[c]  <= 1'b0;
        held_cnt_r[c]   <= '0;
        age_r[c]        <= '0;
        win_on_r[c]    <= 1'b0;
        win_cnt_r[c]   <= '0;
        sum1_i_r[c]    <= '0;
        sum1_q_r[c]    <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (s4_vld_r && s4_load_r && (s4_r.chain == c[CHAIN_W-1:0])) begin
          held_i_r[c] <= s4_mean_i;
          held_q_r[c] <= s4_mean_q;
          snap_i_r[c] <= '{s4_mean_i, s4_mean_i};
          snap_q_r[c] <= '{s4_mean_q, s4_mean_q};
          age_r[c]    <= '1;
        end else if (s1_vld && s1_pop && (s1_beat.chain == c[CHAIN_W-1:0])) begin
          hold_prev_r[c]  <= s1_hold;
          prev_si_r[c]    <= s1_si;
          prev_sq_r[c]    <= s1_sq;
          prev_track_r[c] <= !s1_beat.blank;
          prev_en_r[c]    <= s1_beat.en;
          prev_free_r[c]  <= !s1_hold;
          held_i_r[c]     <= s1_held_i;
          held_q_r[c]     <= s1_held_q;
          if (s1_restore) begin
            snap_i_r[c][0] <= s1_held_i;
            snap_q_r[c][0] <= s1_held_q;
          end else if (s1_snap && !s1_hold) begin
            snap_i_r[c] <= '{s1_dc_i, snap_i_r[c][0]};
            snap_q_r[c] <= '{s1_dc_q, snap_q_r[c][0]};
          end
          if (s1_beat.blank) age_r[c] <= '0;
          else if (!s1_hold && (s1_age != '1)) age_r[c] <= s1_age + 1'b1;
          win_on_r[c] <= s1_window && (s1_win_cnt != WIN_CNT_W'(WIN_LEN - 1));
          if (s1_hold && (s1_held_cnt != HELD_CNT_W'(COPY_LEN))) begin
            held_cnt_r[c] <= s1_held_cnt + 1'b1;
          end
          if (s1_window) begin
            win_cnt_r[c] <= s1_win_cnt + 1'b1;
            sum1_i_r[c]  <= s1_sum1_i;
            sum1_q_r[c]  <= s1_sum1_q;
          end
        end
      end
    end
  end

  // DC TRACKER
  // Each beat takes the step of the chain's previous beat, whose signal gate is known by then, so
  // the first sample of a strong burst stays out. An armed tracker steps on quiet beats only, held
  // or not, so other stations' bursts leave no error in it and rejected triggers cannot freeze
  // one. A blanked beat disarms it, because an offset jump at a gain step makes every beat loud.
  // A disarmed tracker takes the held value at the 64th sample of a hold, which a rejected
  // trigger never reaches.
  logic signed [DC_W-1:0] s2_dc_i, s2_dc_q;
  logic signed [DC_W:0] s2_ei, s2_eq;
  logic s2_step;

  always_comb begin
    s2_dc_i = '0;
    s2_dc_q = '0;
    s2_step = 1'b0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (s2_r.chain == c[CHAIN_W-1:0]) begin
        s2_dc_i = dc_i_r[c];
        s2_dc_q = dc_q_r[c];
        s2_step = s2_track_r
                  && (quiet_r[c] || !s2_prev_en_r || (s2_prev_free_r && !armed_r[c]));
      end
    end
    s2_ei = ((DC_W + 1)'(s2_si_r) <<< DC_FRAC) - (DC_W + 1)'(s2_dc_i);
    s2_eq = ((DC_W + 1)'(s2_sq_r) <<< DC_FRAC) - (DC_W + 1)'(s2_dc_q);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        dc_i_r[c] <= '0;
        dc_q_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (s2_vld_r && s2_copy_r && !armed_r[c] && (s2_r.chain == c[CHAIN_W-1:0])) begin
          dc_i_r[c] <= held_i_r[c];
          dc_q_r[c] <= held_q_r[c];
        end else if (s2_step && (s2_r.chain == c[CHAIN_W-1:0])) begin
          dc_i_r[c] <= s2_dc_i + DC_W'(s2_ei >>> i_cfg.dc_shift);
          dc_q_r[c] <= s2_dc_q + DC_W'(s2_eq >>> i_cfg.dc_shift);
        end
      end
    end
  end

  // DC WINDOW
  // Three running sums of the codes form a cubic-weighted mean over 46 held beats, the weights
  // being three 16-sample boxes in series. It sees whole short-training periods, where bin 0 is
  // empty, and leaks little of the training's tones under CFO. Sums wrap, which is exact because
  // the result fits SUM_W bits. Each sum is written one stage after the one it adds, and the
  // mean is loaded in stage 4, before the chain's next beat reads dc.
  logic signed [SUM_W-1:0] s2_sum2_i, s2_sum2_q, s3_sum3_i, s3_sum3_q;
  logic signed [SUM_W-1:0] s4_diff_i, s4_diff_q, s4_comb_i, s4_comb_q;

  always_comb begin
    s2_sum2_i = '0;
    s2_sum2_q = '0;
    s3_sum3_i = '0;
    s3_sum3_q = '0;
    s4_diff_i = '0;
    s4_diff_q = '0;
    s4_comb_i = '0;
    s4_comb_q = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (s2_r.chain == c[CHAIN_W-1:0]) begin
        s2_sum2_i = (s2_win_r.first ? '0 : sum2_i_r[c]) + sum1_i_r[c];
        s2_sum2_q = (s2_win_r.first ? '0 : sum2_q_r[c]) + sum1_q_r[c];
      end
      if (s3_r.chain == c[CHAIN_W-1:0]) begin
        s3_sum3_i = (s3_win_r.first ? '0 : sum3_i_r[c]) + sum2_i_r[c];
        s3_sum3_q = (s3_win_r.first ? '0 : sum3_q_r[c]) + sum2_q_r[c];
      end
      if (s4_r.chain == c[CHAIN_W-1:0]) begin
        s4_diff_i = tap13_i_r[c] - tap29_i_r[c];
        s4_diff_q = tap13_q_r[c] - tap29_q_r[c];
        s4_comb_i = sum3_i_r[c] + (s4_diff_i <<< 1) + s4_diff_i;
        s4_comb_q = sum3_q_r[c] + (s4_diff_q <<< 1) + s4_diff_q;
      end
    end
    s4_mean_i = DC_W'(s4_comb_i) <<< WIN_SHIFT;
    s4_mean_q = DC_W'(s4_comb_q) <<< WIN_SHIFT;
  end

  always_ff @(posedge i_clk) begin
    s3_win_r <= s2_win_r;
    s4_load_r <= s3_win_r.on && s3_win_r.last;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        sum2_i_r[c]  <= '0;
        sum2_q_r[c]  <= '0;
        sum3_i_r[c]  <= '0;
        sum3_q_r[c]  <= '0;
        tap13_i_r[c] <= '0;
        tap13_q_r[c] <= '0;
        tap29_i_r[c] <= '0;
        tap29_q_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (s2_vld_r && s2_win_r.on && (s2_r.chain == c[CHAIN_W-1:0])) begin
          sum2_i_r[c] <= s2_sum2_i;
          sum2_q_r[c] <= s2_sum2_q;
        end
        if (s3_vld_r && s3_win_r.on && (s3_r.chain == c[CHAIN_W-1:0])) begin
          sum3_i_r[c] <= s3_sum3_i;
          sum3_q_r[c] <= s3_sum3_q;
          if (s3_win_r.tap13) begin
            tap13_i_r[c] <= s3_sum3_i;
            tap13_q_r[c] <= s3_sum3_q;
          end
          if (s3_win_r.tap29) begin
            tap29_i_r[c] <= s3_sum3_i;
            tap29_q_r[c] <= s3_sum3_q;
          end
        end
      end
    end
  end

  // STAGE 3: yI^2 AND THE MOMENTS OF EARLIER BEATS
  // The coefficient update reads the moments here, after the previous beat of the chain wrote
  // them three stages on and before this beat does, so it always uses the moments as they were
  // before this beat.
  logic [MOM_W-1:0] s2_ii_mom, s2_qq_mom;
  logic signed [MOM_W-1:0] s2_iq_mom;
  logic [MOM_W:0] s2_p;
  logic [5:0] s2_lead;

  always_comb begin
    s2_ii_mom = '0;
    s2_qq_mom = '0;
    s2_iq_mom = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (s2_r.chain == c[CHAIN_W-1:0]) begin
        s2_ii_mom = m_ii_r[c];
        s2_qq_mom = m_qq_r[c];
        s2_iq_mom = m_iq_r[c];
      end
    end
    s2_p = (MOM_W + 1)'(s2_ii_mom) + (MOM_W + 1)'(s2_qq_mom);
    s2_lead = '0;
    for (int b = 0; b <= MOM_W; b++) begin
      if (s2_p[b]) s2_lead = b[5:0];
    end
  end

  assign mul_vld[SLOT_II] = s2_vld_r;
  assign mul_a[SLOT_II]   = s2_yi_r;
  assign mul_b[SLOT_II]   = MUL_B_W'(s2_yi_r);

  always_ff @(posedge i_clk) begin
    s3_ii_r   <= (SQ_W + 1)'(mul_p[SLOT_II]);
    s3_p_r    <= s2_p;
    s3_m2r_r  <= $signed({1'b0, s2_ii_mom}) - $signed({1'b0, s2_qq_mom});
    s3_m2i_r  <= (MOM_W + 1)'(s2_iq_mom) <<< 1;
    s3_lead_r <= s2_lead;
  end

  // STAGE 4: yQ^2 AND NORMALIZATION
  // One right shift serves both directions. The moments are first moved up by NORM_TOP bits, so
  // the shift lead brings the leading one of P to bit NORM_TOP.
  localparam int WIDE_W = MOM_W + 1 + NORM_TOP;
  logic [WIDE_W-1:0] s3_p_wide;
  logic signed [WIDE_W-1:0] s3_m2r_wide, s3_m2i_wide;

  always_comb begin
    s3_p_wide   = WIDE_W'(s3_p_r) << NORM_TOP;
    s3_m2r_wide = WIDE_W'(s3_m2r_r) <<< NORM_TOP;
    s3_m2i_wide = WIDE_W'(s3_m2i_r) <<< NORM_TOP;
  end

  assign mul_vld[SLOT_QQ] = s3_vld_r;
  assign mul_a[SLOT_QQ]   = s3_yq_r;
  assign mul_b[SLOT_QQ]   = MUL_B_W'(s3_yq_r);

  always_ff @(posedge i_clk) begin
    s4_ii_r   <= s3_ii_r;
    s4_qq_r   <= (SQ_W + 1)'(mul_p[SLOT_QQ]);
    s4_pn_r   <= NORM_W'(s3_p_wide >> s3_lead_r);
    s4_m2r_r  <= M2N_W'(s3_m2r_wide >>> s3_lead_r);
    s4_m2i_r  <= M2N_W'(s3_m2i_wide >>> s3_lead_r);
    s4_zero_r <= s3_p_r == '0;
  end

  // STAGE 5: yI yQ AND SHORT POWER AVERAGE
  logic [POW_W-1:0] s4_pw_old;
  logic [POW_W-1:0] s4_p;
  logic signed [POW_W:0] s4_pw_diff;
  logic [POW_W-1:0] s4_pw_new;
  smp_t s4_wq_re, s4_wq_im;

  always_comb begin
    s4_pw_old = '0;
    s4_wq_re  = '0;
    s4_wq_im  = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (s4_r.chain == c[CHAIN_W-1:0]) begin
        s4_pw_old = pw_r[c];
        s4_wq_re  = smp_t'(wa_re_r[c] >>> (WA_FRAC - 15));
        s4_wq_im  = smp_t'(wa_im_r[c] >>> (WA_FRAC - 15));
      end
    end
    s4_p = POW_W'(s4_ii_r) + POW_W'(s4_qq_r);
    s4_pw_diff = $signed({1'b0, s4_p}) - $signed({1'b0, s4_pw_old});
    s4_pw_new = s4_pw_old + $unsigned(POW_W'(s4_pw_diff >>> PW_SHIFT));
  end

  assign mul_vld[SLOT_IQ] = s4_vld_r;
  assign mul_a[SLOT_IQ]   = s4_yi_r;
  assign mul_b[SLOT_IQ]   = MUL_B_W'(s4_yq_r);

  always_ff @(posedge i_clk) begin
    s5_ii_r    <= s4_ii_r;
    s5_qq_r    <= s4_qq_r;
    s5_iq_r    <= (SQ_W + 1)'(mul_p[SLOT_IQ]);
    s5_pw_r    <= s4_pw_new;
    s5_pn_r    <= s4_pn_r;
    s5_m2r_r   <= s4_m2r_r;
    s5_m2i_r   <= s4_m2i_r;
    s5_zero_r  <= s4_zero_r;
    s5_wq_re_r <= s4_wq_re;
    s5_wq_im_r <= s4_wq_im;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CHAINS; c++) pw_r[c] <= '0;
    end else begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (s4_vld_r && s4_r.en && !s4_r.blank && (s4_r.chain == c[CHAIN_W-1:0])) begin
          pw_r[c] <= s4_pw_new;
        end
      end
    end
  end

  // STAGE 6: GATE, FLOOR, MOMENTS AND wq re TIMES Pn
  logic [FLOOR_W-1:0] s5_floor_old;
  logic [FLOOR_W-1:0] s5_pw_wide;
  logic [FLOOR_W+1:0] s5_target;
  logic [FLOOR_W+1:0] s5_cap;
  logic [FLOOR_W-1:0] s5_floor_new;
  logic s5_gate;
  logic s5_free;
  logic [MOM_W-1:0] s5_ii_old, s5_qq_old;
  logic signed [MOM_W-1:0] s5_iq_old;
  logic signed [MOM_W:0] s5_ii_diff, s5_qq_diff, s5_iq_diff;
  logic s5_update;

  always_comb begin
    s5_floor_old = '0;
    s5_ii_old    = '0;
    s5_qq_old    = '0;
    s5_iq_old    = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (s5_r.chain == c[CHAIN_W-1:0]) begin
        s5_floor_old = floor_r[c];
        s5_ii_old    = m_ii_r[c];
        s5_qq_old    = m_qq_r[c];
        s5_iq_old    = m_iq_r[c];
      end
    end

    s5_pw_wide = FLOOR_W'(s5_pw_r) << FLOOR_FRAC;
    s5_gate = ({3'b000, s5_pw_wide} > ({3'b000, s5_floor_old} << GATE_SHIFT));
    s5_cap = (FLOOR_W + 2)'(s5_floor_old >> FLOOR_FRAC) << (FLOOR_FRAC + 2);
    s5_target = ((FLOOR_W + 2)'(s5_pw_wide) < s5_cap) ? (FLOOR_W + 2)'(s5_pw_wide) : s5_cap;
    if (s5_pw_wide < s5_floor_old) begin
      s5_floor_new = s5_floor_old - ((s5_floor_old - s5_pw_wide) >> FLOOR_DOWN);
    end else begin
      s5_floor_new = FLOOR_W'((FLOOR_W + 2)'(s5_floor_old)
                              + ((s5_target - (FLOOR_W + 2)'(s5_floor_old)) >> FLOOR_UP));
    end
    if (s5_floor_new < FLOOR_MIN) s5_floor_new = FLOOR_MIN;

    s5_free    = s5_vld_r && s5_r.en && !s5_r.blank;
    s5_update  = s5_free && s5_gate;
    s5_ii_diff = $signed({1'b0, MOM_W'(s5_ii_r) << MOM_FRAC}) - $signed({1'b0, s5_ii_old});
    s5_qq_diff = $signed({1'b0, MOM_W'(s5_qq_r) << MOM_FRAC}) - $signed({1'b0, s5_qq_old});
    s5_iq_diff = ((MOM_W + 1)'(s5_iq_r) <<< MOM_FRAC) - (MOM_W + 1)'(s5_iq_old);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        floor_r[c] <= '1;
        quiet_r[c] <= 1'b1;
        armed_r[c] <= 1'b0;
        m_ii_r[c]  <= '0;
        m_qq_r[c]  <= '0;
        m_iq_r[c]  <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (s5_free && (s5_r.chain == c[CHAIN_W-1:0])) begin
          floor_r[c] <= s5_floor_new;
          quiet_r[c] <= !s5_gate;
        end

        // A blanked beat disarms the tracker in stage 2, never in the clock of a stage 5 of the
        // same chain.
        if (s2_vld_r && s2_clear_r && (s2_r.chain == c[CHAIN_W-1:0])) armed_r[c] <= 1'b0;
        else if (s5_free && !s5_gate && (s5_r.chain == c[CHAIN_W-1:0])) armed_r[c] <= 1'b1;
        if (s5_update && (s5_r.chain == c[CHAIN_W-1:0])) begin
          m_ii_r[c] <= s5_ii_old + $unsigned(MOM_W'(s5_ii_diff >>> MOM_SHIFT));
          m_qq_r[c] <= s5_qq_old + $unsigned(MOM_W'(s5_qq_diff >>> MOM_SHIFT));
          m_iq_r[c] <= s5_iq_old + MOM_W'(s5_iq_diff >>> MOM_SHIFT);
        end
      end
    end
  end

  assign mul_vld[SLOT_WPR] = s5_vld_r;
  assign mul_a[SLOT_WPR]   = s5_wq_re_r;
  assign mul_b[SLOT_WPR]   = $signed({1'b0, s5_pn_r});

  always_ff @(posedge i_clk) begin
    s6_wpr_r   <= mul_p[SLOT_WPR];
    s6_wq_im_r <= s5_wq_im_r;
    s6_pn_r    <= s5_pn_r;
    s6_m2r_r   <= s5_m2r_r;
    s6_m2i_r   <= s5_m2i_r;
    s6_zero_r  <= s5_zero_r;
  end

  // STAGE 7: wq im TIMES Pn
  // The correction takes the applied w here, after the previous beat of the chain wrote it three
  // stages on and before this beat does.
  smp_t s6_cw_re, s6_cw_im;

  always_comb begin
    s6_cw_re = '0;
    s6_cw_im = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (s6_r.chain == c[CHAIN_W-1:0]) begin
        s6_cw_re = wp_re_r[c];
        s6_cw_im = wp_im_r[c];
      end
    end
  end

  assign mul_vld[SLOT_WPI] = s6_vld_r;
  assign mul_a[SLOT_WPI]   = s6_wq_im_r;
  assign mul_b[SLOT_WPI]   = $signed({1'b0, s6_pn_r});

  always_ff @(posedge i_clk) begin
    s7_wpr_r  <= s6_wpr_r;
    s7_wpi_r  <= mul_p[SLOT_WPI];
    s7_cw_re_r <= s6_cw_re;
    s7_cw_im_r <= s6_cw_im;
    s7_m2r_r  <= s6_m2r_r;
    s7_m2i_r  <= s6_m2i_r;
    s7_zero_r <= s6_zero_r;
  end

  // STAGE 8: COEFFICIENT UPDATE
  // The applied w is written back two stages later, so that o_iq_w changes ten clocks after the
  // issue.
  logic signed [G_W-1:0] s7_g_re, s7_g_im;
  logic signed [G_W:0] s7_wn_re, s7_wn_im;
  wa_t s7_wa_re, s7_wa_im, s7_wsat_re, s7_wsat_im;
  smp_t s7_wp_re, s7_wp_im;
  logic [4:0] s7_shift;
  logic s7_apply;

  function automatic wa_t clamp_w(logic signed [G_W:0] value);
    if (value > (G_W + 1)'((1 << WA_FRAC) - 1)) return wa_t'((1 << WA_FRAC) - 1);
    if (value < -(G_W + 1)'(1 << WA_FRAC)) return -wa_t'(1 << WA_FRAC);
    return wa_t'(value);
  endfunction

  always_comb begin
    s7_wa_re = '0;
    s7_wa_im = '0;
    s7_wp_re = '0;
    s7_wp_im = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (s7_r.chain == c[CHAIN_W-1:0]) begin
        s7_wa_re = wa_re_r[c];
        s7_wa_im = wa_im_r[c];
        s7_wp_re = wp_re_r[c];
        s7_wp_im = wp_im_r[c];
      end
    end
    s7_shift = {1'b0, i_cfg.iq_mu} + STEP_BASE;
    s7_g_re  = (G_W'(s7_m2r_r) <<< 15) + (G_W'(s7_wpr_r) <<< 1);
    s7_g_im  = (G_W'(s7_m2i_r) <<< 15) + (G_W'(s7_wpi_r) <<< 1);
    s7_wn_re = (G_W + 1)'(s7_wa_re) - (G_W + 1)'(s7_g_re >>> s7_shift);
    s7_wn_im = (G_W + 1)'(s7_wa_im) - (G_W + 1)'(s7_g_im >>> s7_shift);
    if (s7_zero_r) begin
      s7_wsat_re = s7_wa_re;
      s7_wsat_im = s7_wa_im;
    end else begin
      s7_wsat_re = clamp_w(s7_wn_re);
      s7_wsat_im = clamp_w(s7_wn_im);
    end
    s7_apply = !freeze_pipe_r[6];
    if (s7_apply) begin
      s7_wp_re = smp_t'(s7_wsat_re >>> (WA_FRAC - 15));
      s7_wp_im = smp_t'(s7_wsat_im >>> (WA_FRAC - 15));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        wa_re_r[c] <= '0;
        wa_im_r[c] <= '0;
        wp_re_r[c] <= '0;
        wp_im_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (s7_vld_r && s7_r.en && (s7_r.chain == c[CHAIN_W-1:0])) begin
          wa_re_r[c] <= s7_wsat_re;
          wa_im_r[c] <= s7_wsat_im;
        end
        if (s9_vld_r && s9_r.en && (s9_r.chain == c[CHAIN_W-1:0])) begin
          wp_re_r[c] <= s9_wp_re_r;
          wp_im_r[c] <= s9_wp_im_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    s8_wp_re_r <= s7_wp_re;
    s8_wp_im_r <= s7_wp_im;
  end

  // STAGES 8 TO 10: CORRECTION PRODUCTS
  // Three multiplies give w·conj(y). With k = wpI (yI - yQ), the real part is k + yQ (wpI + wpQ)
  // and the imaginary part is k + yI (wpQ - wpI).
  assign mul_vld[SLOT_C0] = s7_vld_r;
  assign mul_a[SLOT_C0]   = s7_cw_re_r;
  assign mul_b[SLOT_C0]   = MUL_B_W'(s7_yi_r) - MUL_B_W'(s7_yq_r);

  always_ff @(posedge i_clk) begin
    s8_common_r <= mul_p[SLOT_C0];
    s8_cw_re_r  <= s7_cw_re_r;
    s8_cw_im_r  <= s7_cw_im_r;
  end

  assign mul_vld[SLOT_C1] = s8_vld_r;
  assign mul_a[SLOT_C1]   = s8_yq_r;
  assign mul_b[SLOT_C1]   = MUL_B_W'(s8_cw_re_r) + MUL_B_W'(s8_cw_im_r);

  always_ff @(posedge i_clk) begin
    s9_common_r <= s8_common_r;
    s9_by_q_r   <= mul_p[SLOT_C1];
    s9_cw_re_r  <= s8_cw_re_r;
    s9_cw_im_r  <= s8_cw_im_r;
    s9_wp_re_r  <= s8_wp_re_r;
    s9_wp_im_r  <= s8_wp_im_r;
  end

  assign mul_vld[SLOT_C2] = s9_vld_r;
  assign mul_a[SLOT_C2]   = s9_yi_r;
  assign mul_b[SLOT_C2]   = MUL_B_W'(s9_cw_im_r) - MUL_B_W'(s9_cw_re_r);

  always_ff @(posedge i_clk) begin
    s10_common_r <= s9_common_r;
    s10_by_q_r   <= s9_by_q_r;
    s10_by_i_r   <= mul_p[SLOT_C2];
  end

  // STAGE 11: ROUNDING AND SATURATION
  logic signed [PROD_W:0] s10_sum_re, s10_sum_im;
  logic signed [SAMPLE_W+2:0] s10_z_re, s10_z_im;

  function automatic smp_t sat16(logic signed [SAMPLE_W+2:0] value);
    if (value > (SAMPLE_W + 3)'(32767)) return smp_t'(32767);
    if (value < -(SAMPLE_W + 3)'(32768)) return smp_t'(-32768);
    return smp_t'(value);
  endfunction

  always_comb begin
    s10_sum_re = (PROD_W + 1)'(s10_common_r) + (PROD_W + 1)'(s10_by_q_r) + (PROD_W + 1)'(1 << 14);
    s10_sum_im = (PROD_W + 1)'(s10_common_r) + (PROD_W + 1)'(s10_by_i_r) + (PROD_W + 1)'(1 << 14);
    s10_z_re   = (SAMPLE_W + 3)'(s10_yi_r) + (SAMPLE_W + 3)'(s10_sum_re >>> 15);
    s10_z_im   = (SAMPLE_W + 3)'(s10_yq_r) + (SAMPLE_W + 3)'(s10_sum_im >>> 15);
  end

  always_ff @(posedge i_clk) begin
    s11_x_re_r <= sat16(s10_z_re);
    s11_x_im_r <= sat16(s10_z_im);
  end

  // MULTIPLIERS
  if (SHARED) begin : g_shared
    // Stages 2 to 5 and 6 to 9 each hold at most one beat at a time.
    localparam int NUM_UNITS = 2;
    localparam int UNIT_OF[NUM_SLOTS] = '{0, 0, 0, 0, 1, 1, 1, 1};
    logic signed [MUL_A_W-1:0] unit_a[NUM_UNITS];
    logic signed [MUL_B_W-1:0] unit_b[NUM_UNITS];
    prod_t unit_p[NUM_UNITS];

    always_comb begin
      for (int u = 0; u < NUM_UNITS; u++) begin
        unit_a[u] = '0;
        unit_b[u] = '0;
      end
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (mul_vld[s]) begin
          unit_a[UNIT_OF[s]] = mul_a[s];
          unit_b[UNIT_OF[s]] = mul_b[s];
        end
      end
      for (int u = 0; u < NUM_UNITS; u++) unit_p[u] = unit_a[u] * unit_b[u];
      for (int s = 0; s < NUM_SLOTS; s++) mul_p[s] = unit_p[UNIT_OF[s]];
    end
  end else begin : g_direct
    // Only the shared units select by the stage valids.
    logic unused_vld;
    assign unused_vld = ^mul_vld;

    always_comb begin
      for (int s = 0; s < NUM_SLOTS; s++) mul_p[s] = mul_a[s] * mul_b[s];
    end
  end

  // Beats leave in issue order and every sample time has NUM_CHAINS of them, so the output
  // counts sample times itself instead of carrying sidx down the pipeline.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_vld_r  <= 1'b0;
      out_r      <= '0;
      out_sidx_r <= '0;
    end else begin
      out_vld_r   <= s11_vld_r;
      out_r.sidx  <= out_sidx_r;
      out_r.chain <= s11_r.chain;
      out_r.first <= s11_r.first;
      out_r.last  <= s11_r.last;
      out_r.en    <= s11_r.en;
      out_r.sat   <= s11_r.sat;
      out_r.clip  <= s11_r.clip;
      out_r.blank <= s11_r.blank;
      if (s11_r.en && !s11_r.blank) begin
        out_r.x.re <= s11_x_re_r;
        out_r.x.im <= s11_x_im_r;
      end else begin
        out_r.x <= '0;
      end
      if (s11_vld_r && s11_r.last) out_sidx_r <= out_sidx_r + 1'b1;
    end
  end

  assign o_cs_vld = out_vld_r;
  assign o_cs = out_r;

  always_comb begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      o_iq_w[c].re = wp_re_r[c];
      o_iq_w[c].im = wp_im_r[c];
    end
  end

  // UNUSED INPUTS
  // The configuration record is shared, so only some of its fields are read here.
  logic unused_ok;
  assign unused_ok = ^{i_cfg};

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_assert
    a_w_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wa_re_r[c] >= -wa_t'(1 << WA_FRAC)) && (wa_re_r[c] < wa_t'(1 << WA_FRAC))
      && (wa_im_r[c] >= -wa_t'(1 << WA_FRAC)) && (wa_im_r[c] < wa_t'(1 << WA_FRAC)));
    a_floor_min :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) floor_r[c] >= FLOOR_MIN);
    // Held beats keep the held estimate, and an armed tracker does not step on a loud beat.
    logic signed [DC_W-1:0] held_i_before, held_q_before, dc_i_before, dc_q_before;
    logic held_beat, loud_beat;
    always_ff @(posedge i_clk) begin
      held_beat     <= s1_vld && s1_pop && (s1_beat.chain == c[CHAIN_W-1:0]) && s1_hold
                       && hold_prev_r[c];
      loud_beat     <= s2_vld_r && (s2_r.chain == c[CHAIN_W-1:0]) && !quiet_r[c]
                       && s2_prev_en_r && armed_r[c];
      held_i_before <= held_i_r[c];
      held_q_before <= held_q_r[c];
      dc_i_before   <= dc_i_r[c];
      dc_q_before   <= dc_q_r[c];
    end
    a_dc_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_beat |-> (held_i_r[c] == held_i_before) && (held_q_r[c] == held_q_before));
    a_dc_loud :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      loud_beat |-> (dc_i_r[c] == dc_i_before) && (dc_q_r[c] == dc_q_before));
  end

  // The shared multipliers and the per-chain loops rely on beats of one chain being at least
  // four clocks apart.
  if (SHARED) begin : g_assert_shared
    a_unit0_one_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $countones({s2_vld_r, s3_vld_r, s4_vld_r, s5_vld_r}) <= 1);
    a_unit1_one_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $countones({s6_vld_r, s7_vld_r, s8_vld_r, s9_vld_r}) <= 1);
  end

  // The sample time counted at the output follows the one issued.
  logic [SIDX_W-1:0] sidx_pipe[12];
  always_ff @(posedge i_clk) begin
    sidx_pipe[0] <= s1_sidx;
    for (int k = 1; k < 12; k++) sidx_pipe[k] <= sidx_pipe[k-1];
  end

  a_sidx_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cs_vld |-> o_cs.sidx == sidx_pipe[10]);
  a_first_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cs_vld && o_cs.first |-> o_cs.chain == '0);
  a_beats_consecutive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cs_vld && !o_cs.last |=> o_cs_vld && (o_cs.chain == $past(
      o_cs.chain
  ) + 1'b1));
  a_disabled_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cs_vld && !o_cs.en |-> o_cs.x == '0);
  a_no_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_cs_vld, o_adc_ovr, o_gain_step, o_agc_hold}
  ) && (!o_cs_vld || !$isunknown(
      o_cs
  )));
`endif

endmodule
