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
  localparam logic [5:0] NORM_TOP = 6'd15;
  localparam int M2N_W = 18;
  localparam int WA_W = 32;
  localparam int WA_FRAC = 30;
  localparam int G_W = 35;
  localparam logic [4:0] STEP_BASE = 5'd9;
  localparam int PROD_W = 2 * SAMPLE_W;

  typedef logic [ADC_W-1:0] code_t;
  typedef logic signed [SAMPLE_W-1:0] smp_t;
  typedef logic signed [WA_W-1:0] wa_t;

  // common fields of a beat in flight
  typedef struct packed {
    logic [SIDX_W-1:0]  sidx;
    logic [CHAIN_W-1:0] chain;
    logic               first;
    logic               last;
    logic               en;
    logic               sat;
    logic               clip;
    logic               blank;
  } beat_t;

  // PIPELINE
  beat_t s1_beat, s2_r, s3_r, s4_r, s5_r, s6_r, s7_r, s8_r, s9_r, s10_r;
  logic s1_vld, s2_vld_r, s3_vld_r, s4_vld_r, s5_vld_r;
  logic s6_vld_r, s7_vld_r, s8_vld_r, s9_vld_r, s10_vld_r;
  code_t s1_i, s1_q;
  smp_t s2_yi_r, s2_yq_r;
  smp_t s3_yi_r, s3_yq_r;
  smp_t s4_yi_r, s4_yq_r;
  smp_t s5_yi_r, s5_yq_r;
  smp_t s6_yi_r, s6_yq_r;
  smp_t s7_yi_r, s7_yq_r;
  smp_t s8_yi_r, s8_yq_r;
  smp_t s9_yi_r, s9_yq_r;
  smp_t s10_yi_r, s10_yq_r;
  logic [SQ_W:0] s3_ii_r, s3_qq_r;
  logic signed [SQ_W:0] s3_iq_r;
  logic [SQ_W:0] s4_ii_r, s4_qq_r;
  logic signed [   SQ_W:0] s4_iq_r;
  logic        [POW_W-1:0] s4_pw_r;
  logic [SQ_W:0] s5_ii_r, s5_qq_r;
  logic signed [ SQ_W:0] s5_iq_r;
  logic                  s5_gate_r;
  logic        [MOM_W:0] s6_p_r;
  logic signed [MOM_W:0] s6_m2r_r, s6_m2i_r;
  logic        [MOM_W:0] s7_p_r;
  logic signed [MOM_W:0] s7_m2r_r, s7_m2i_r;
  logic        [    5:0] s7_lead_r;
  logic [NORM_W-1:0] s8_pn_r;
  logic signed [M2N_W-1:0] s8_m2r_r, s8_m2i_r;
  logic s8_zero_r;
  logic signed [NORM_W+SAMPLE_W:0] s9_wpr_r, s9_wpi_r;
  logic signed [M2N_W-1:0] s9_m2r_r, s9_m2i_r;
  logic s9_zero_r;
  logic signed [PROD_W:0] s11_common_r, s11_by_q_r, s11_by_i_r;
  beat_t s11_r;
  logic  s11_vld_r;
  smp_t s11_yi_r, s11_yq_r;

  // PER-CHAIN STATE
  logic signed [   DC_W-1:0] dc_i_r                                           [NUM_CHAINS];
  logic signed [   DC_W-1:0] dc_q_r                                           [NUM_CHAINS];
  logic        [  POW_W-1:0] pw_r                                             [NUM_CHAINS];
  logic        [FLOOR_W-1:0] floor_r                                          [NUM_CHAINS];
  logic        [  MOM_W-1:0] m_ii_r                                           [NUM_CHAINS];
  logic        [  MOM_W-1:0] m_qq_r                                           [NUM_CHAINS];
  logic signed [  MOM_W-1:0] m_iq_r                                           [NUM_CHAINS];
  wa_t                       wa_re_r                                          [NUM_CHAINS];
  wa_t                       wa_im_r                                          [NUM_CHAINS];
  smp_t                      wp_re_r                                          [NUM_CHAINS];
  smp_t                      wp_im_r                                          [NUM_CHAINS];

  logic        [        8:0] freeze_pipe_r;  // i_iq_freeze at issue, by stage
  logic                      hold_r;
  logic                      out_vld_r;
  fgr_cs_t                   out_r;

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
      .o_sidx      (s1_beat.sidx),
      .o_chain     (s1_beat.chain),
      .o_first     (s1_beat.first),
      .o_last      (s1_beat.last),
      .o_en        (s1_beat.en),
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
    else freeze_pipe_r <= {freeze_pipe_r[7:0], i_iq_freeze};
  end

  // STAGE 2: SCALING, FLAGS AND DC REMOVAL
  smp_t s1_si, s1_sq, s1_di, s1_dq;
  logic signed [DC_W-1:0] s1_dc_i, s1_dc_q;
  logic signed [DC_W:0] s1_ei, s1_eq;

  always_comb begin
    s1_dc_i = '0;
    s1_dc_q = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (s1_beat.chain == c[CHAIN_W-1:0]) begin
        s1_dc_i = dc_i_r[c];
        s1_dc_q = dc_q_r[c];
      end
    end
    s1_si = smp_t'($signed(s1_i)) <<< 3;
    s1_sq = smp_t'($signed(s1_q)) <<< 3;
    s1_di = smp_t'((s1_dc_i + DC_W'(1 << (DC_FRAC - 1))) >>> DC_FRAC);
    s1_dq = smp_t'((s1_dc_q + DC_W'(1 << (DC_FRAC - 1))) >>> DC_FRAC);
    s1_ei = ((DC_W + 1)'(s1_si) <<< DC_FRAC) - (DC_W + 1)'(s1_dc_i);
    s1_eq = ((DC_W + 1)'(s1_sq) <<< DC_FRAC) - (DC_W + 1)'(s1_dc_q);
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
    if (!i_rst_n) begin
      s2_vld_r <= 1'b0;
      s2_r     <= '0;
      s2_yi_r  <= '0;
      s2_yq_r  <= '0;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        dc_i_r[c] <= '0;
        dc_q_r[c] <= '0;
      end
    end else begin
      s2_vld_r   <= s1_vld;
      s2_r       <= s1_beat;
      s2_r.sat   <= s1_beat.en && (is_rail(s1_i) || is_rail(s1_q));
      s2_r.clip  <= s1_beat.en && (is_clip(s1_i) || is_clip(s1_q));
      s2_r.blank <= s1_beat.en && s1_beat.blank;
      s2_yi_r    <= s1_si - s1_di;
      s2_yq_r    <= s1_sq - s1_dq;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (s1_vld && s1_beat.en && !s1_beat.blank && (s1_beat.chain == c[CHAIN_W-1:0])) begin
          dc_i_r[c] <= s1_dc_i + DC_W'(s1_ei >>> i_cfg.dc_shift);
          dc_q_r[c] <= s1_dc_q + DC_W'(s1_eq >>> i_cfg.dc_shift);
        end
      end
    end
  end

  // STAGE 3: SQUARES
  logic signed [SQ_W:0] s2_ii, s2_qq;

  assign s2_ii = s2_yi_r * s2_yi_r;
  assign s2_qq = s2_yq_r * s2_yq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_vld_r <= 1'b0;
      s3_r     <= '0;
      s3_yi_r  <= '0;
      s3_yq_r  <= '0;
      s3_ii_r  <= '0;
      s3_qq_r  <= '0;
      s3_iq_r  <= '0;
    end else begin
      s3_vld_r <= s2_vld_r;
      s3_r     <= s2_r;
      s3_yi_r  <= s2_yi_r;
      s3_yq_r  <= s2_yq_r;
      s3_ii_r  <= $unsigned(s2_ii);
      s3_qq_r  <= $unsigned(s2_qq);
      s3_iq_r  <= (SQ_W + 1)'(s2_yi_r * s2_yq_r);
    end
  end

  // STAGE 4: SHORT POWER AVERAGE
  logic [POW_W-1:0] s3_pw_old;
  logic [POW_W-1:0] s3_p;
  logic signed [POW_W:0] s3_pw_diff;
  logic [POW_W-1:0] s3_pw_new;

  always_comb begin
    s3_pw_old = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (s3_r.chain == c[CHAIN_W-1:0]) s3_pw_old = pw_r[c];
    end
    s3_p = POW_W'(s3_ii_r) + POW_W'(s3_qq_r);
    s3_pw_diff = $signed({1'b0, s3_p}) - $signed({1'b0, s3_pw_old});
    s3_pw_new = s3_pw_old + $unsigned(POW_W'(s3_pw_diff >>> PW_SHIFT));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_vld_r <= 1'b0;
      s4_r     <= '0;
      s4_yi_r  <= '0;
      s4_yq_r  <= '0;
      s4_ii_r  <= '0;
      s4_qq_r  <= '0;
      s4_iq_r  <= '0;
      s4_pw_r  <= '0;
      for (int c = 0; c < NUM_CHAINS; c++) pw_r[c] <= '0;
    end else begin
      s4_vld_r <= s3_vld_r;
      s4_r     <= s3_r;
      s4_yi_r  <= s3_yi_r;
      s4_yq_r  <= s3_yq_r;
      s4_ii_r  <= s3_ii_r;
      s4_qq_r  <= s3_qq_r;
      s4_iq_r  <= s3_iq_r;
      s4_pw_r  <= s3_pw_new;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (s3_vld_r && s3_r.en && !s3_r.blank && (s3_r.chain == c[CHAIN_W-1:0])) begin
          pw_r[c] <= s3_pw_new;
        end
      end
    end
  end

  // STAGE 5: SIGNAL GATE AND FLOOR
  logic [FLOOR_W-1:0] s4_floor_old;
  logic [FLOOR_W-1:0] s4_pw_wide;
  logic [FLOOR_W+1:0] s4_target;
  logic [FLOOR_W+1:0] s4_cap;
  logic [FLOOR_W-1:0] s4_floor_new;
  logic               s4_gate;

  always_comb begin
    s4_floor_old = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (s4_r.chain == c[CHAIN_W-1:0]) s4_floor_old = floor_r[c];
    end
    s4_pw_wide = FLOOR_W'(s4_pw_r) << FLOOR_FRAC;
    s4_gate = ({3'b000, s4_pw_wide} > ({3'b000, s4_floor_old} << GATE_SHIFT));
    s4_cap = (FLOOR_W + 2)'(s4_floor_old >> FLOOR_FRAC) << (FLOOR_FRAC + 2);
    s4_target = ((FLOOR_W + 2)'(s4_pw_wide) < s4_cap) ? (FLOOR_W + 2)'(s4_pw_wide) : s4_cap;
    if (s4_pw_wide < s4_floor_old) begin
      s4_floor_new = s4_floor_old - ((s4_floor_old - s4_pw_wide) >> FLOOR_DOWN);
    end else begin
      s4_floor_new = FLOOR_W'((FLOOR_W + 2)'(s4_floor_old)
                              + ((s4_target - (FLOOR_W + 2)'(s4_floor_old)) >> FLOOR_UP));
    end
    if (s4_floor_new < FLOOR_MIN) s4_floor_new = FLOOR_MIN;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_vld_r  <= 1'b0;
      s5_r      <= '0;
      s5_yi_r   <= '0;
      s5_yq_r   <= '0;
      s5_ii_r   <= '0;
      s5_qq_r   <= '0;
      s5_iq_r   <= '0;
      s5_gate_r <= 1'b0;
      for (int c = 0; c < NUM_CHAINS; c++) floor_r[c] <= '1;
    end else begin
      s5_vld_r  <= s4_vld_r;
      s5_r      <= s4_r;
      s5_yi_r   <= s4_yi_r;
      s5_yq_r   <= s4_yq_r;
      s5_ii_r   <= s4_ii_r;
      s5_qq_r   <= s4_qq_r;
      s5_iq_r   <= s4_iq_r;
      s5_gate_r <= s4_gate;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (s4_vld_r && s4_r.en && !s4_r.blank && (s4_r.chain == c[CHAIN_W-1:0])) begin
          floor_r[c] <= s4_floor_new;
        end
      end
    end
  end

  // STAGE 6: MOMENTS AND THEIR COMBINATION
  logic [MOM_W-1:0] s5_ii_old, s5_qq_old;
  logic signed [MOM_W-1:0] s5_iq_old;
  logic signed [MOM_W:0] s5_ii_diff, s5_qq_diff, s5_iq_diff;
  logic s5_update;
  logic [MOM_W-1:0] s5_ii_new, s5_qq_new;
  logic signed [MOM_W-1:0] s5_iq_new;

  always_comb begin
    s5_ii_old = '0;
    s5_qq_old = '0;
    s5_iq_old = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (s5_r.chain == c[CHAIN_W-1:0]) begin
        s5_ii_old = m_ii_r[c];
        s5_qq_old = m_qq_r[c];
        s5_iq_old = m_iq_r[c];
      end
    end
    s5_ii_diff = $signed({1'b0, MOM_W'(s5_ii_r) << MOM_FRAC}) - $signed({1'b0, s5_ii_old});
    s5_qq_diff = $signed({1'b0, MOM_W'(s5_qq_r) << MOM_FRAC}) - $signed({1'b0, s5_qq_old});
    s5_iq_diff = ((MOM_W + 1)'(s5_iq_r) <<< MOM_FRAC) - (MOM_W + 1)'(s5_iq_old);
    s5_update  = s5_vld_r && s5_r.en && !s5_r.blank && s5_gate_r;
    s5_ii_new  = s5_ii_old;
    s5_qq_new  = s5_qq_old;
    s5_iq_new  = s5_iq_old;
    if (s5_update) begin
      s5_ii_new = s5_ii_old + $unsigned(MOM_W'(s5_ii_diff >>> MOM_SHIFT));
      s5_qq_new = s5_qq_old + $unsigned(MOM_W'(s5_qq_diff >>> MOM_SHIFT));
      s5_iq_new = s5_iq_old + MOM_W'(s5_iq_diff >>> MOM_SHIFT);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s6_vld_r <= 1'b0;
      s6_r     <= '0;
      s6_yi_r  <= '0;
      s6_yq_r  <= '0;
      s6_p_r   <= '0;
      s6_m2r_r <= '0;
      s6_m2i_r <= '0;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        m_ii_r[c] <= '0;
        m_qq_r[c] <= '0;
        m_iq_r[c] <= '0;
      end
    end else begin
      s6_vld_r <= s5_vld_r;
      s6_r     <= s5_r;
      s6_yi_r  <= s5_yi_r;
      s6_yq_r  <= s5_yq_r;
      s6_p_r   <= (MOM_W + 1)'(s5_ii_new) + (MOM_W + 1)'(s5_qq_new);
      s6_m2r_r <= $signed({1'b0, s5_ii_new}) - $signed({1'b0, s5_qq_new});
      s6_m2i_r <= (MOM_W + 1)'(s5_iq_new) <<< 1;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (s5_update && (s5_r.chain == c[CHAIN_W-1:0])) begin
          m_ii_r[c] <= s5_ii_new;
          m_qq_r[c] <= s5_qq_new;
          m_iq_r[c] <= s5_iq_new;
        end
      end
    end
  end

  // STAGE 7: LEADING ONE
  logic [5:0] s6_lead;

  always_comb begin
    s6_lead = '0;
    for (int b = 0; b <= MOM_W; b++) begin
      if (s6_p_r[b]) s6_lead = b[5:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s7_vld_r  <= 1'b0;
      s7_r      <= '0;
      s7_yi_r   <= '0;
      s7_yq_r   <= '0;
      s7_p_r    <= '0;
      s7_m2r_r  <= '0;
      s7_m2i_r  <= '0;
      s7_lead_r <= '0;
    end else begin
      s7_vld_r  <= s6_vld_r;
      s7_r      <= s6_r;
      s7_yi_r   <= s6_yi_r;
      s7_yq_r   <= s6_yq_r;
      s7_p_r    <= s6_p_r;
      s7_m2r_r  <= s6_m2r_r;
      s7_m2i_r  <= s6_m2i_r;
      s7_lead_r <= s6_lead;
    end
  end

  // STAGE 8: NORMALIZATION
  logic [NORM_W-1:0] s7_pn;
  logic signed [M2N_W-1:0] s7_m2r, s7_m2i;

  always_comb begin
    if (s7_lead_r >= NORM_TOP) begin
      s7_pn  = NORM_W'(s7_p_r >> (s7_lead_r - NORM_TOP));
      s7_m2r = M2N_W'(s7_m2r_r >>> (s7_lead_r - NORM_TOP));
      s7_m2i = M2N_W'(s7_m2i_r >>> (s7_lead_r - NORM_TOP));
    end else begin
      s7_pn  = NORM_W'(s7_p_r << (NORM_TOP - s7_lead_r));
      s7_m2r = M2N_W'(s7_m2r_r <<< (NORM_TOP - s7_lead_r));
      s7_m2i = M2N_W'(s7_m2i_r <<< (NORM_TOP - s7_lead_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s8_vld_r  <= 1'b0;
      s8_r      <= '0;
      s8_yi_r   <= '0;
      s8_yq_r   <= '0;
      s8_pn_r   <= '0;
      s8_m2r_r  <= '0;
      s8_m2i_r  <= '0;
      s8_zero_r <= 1'b1;
    end else begin
      s8_vld_r  <= s7_vld_r;
      s8_r      <= s7_r;
      s8_yi_r   <= s7_yi_r;
      s8_yq_r   <= s7_yq_r;
      s8_pn_r   <= s7_pn;
      s8_m2r_r  <= s7_m2r;
      s8_m2i_r  <= s7_m2i;
      s8_zero_r <= (s7_p_r == '0);
    end
  end

  // STAGE 9: COEFFICIENT TIMES POWER
  smp_t s8_wq_re, s8_wq_im;

  always_comb begin
    s8_wq_re = '0;
    s8_wq_im = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (s8_r.chain == c[CHAIN_W-1:0]) begin
        s8_wq_re = smp_t'(wa_re_r[c] >>> (WA_FRAC - 15));
        s8_wq_im = smp_t'(wa_im_r[c] >>> (WA_FRAC - 15));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s9_vld_r  <= 1'b0;
      s9_r      <= '0;
      s9_yi_r   <= '0;
      s9_yq_r   <= '0;
      s9_wpr_r  <= '0;
      s9_wpi_r  <= '0;
      s9_m2r_r  <= '0;
      s9_m2i_r  <= '0;
      s9_zero_r <= 1'b1;
    end else begin
      s9_vld_r  <= s8_vld_r;
      s9_r      <= s8_r;
      s9_yi_r   <= s8_yi_r;
      s9_yq_r   <= s8_yq_r;
      s9_wpr_r  <= (NORM_W + 1)'(s8_wq_re) * $signed({1'b0, s8_pn_r});
      s9_wpi_r  <= (NORM_W + 1)'(s8_wq_im) * $signed({1'b0, s8_pn_r});
      s9_m2r_r  <= s8_m2r_r;
      s9_m2i_r  <= s8_m2i_r;
      s9_zero_r <= s8_zero_r;
    end
  end

  // STAGE 10: COEFFICIENT UPDATE
  logic signed [G_W-1:0] s9_g_re, s9_g_im;
  logic signed [G_W:0] s9_wn_re, s9_wn_im;
  wa_t s9_wa_re, s9_wa_im, s9_wsat_re, s9_wsat_im;
  logic [4:0] s9_shift;

  function automatic wa_t clamp_w(logic signed [G_W:0] value);
    if (value > (G_W + 1)'((1 << WA_FRAC) - 1)) return wa_t'((1 << WA_FRAC) - 1);
    if (value < -(G_W + 1)'(1 << WA_FRAC)) return -wa_t'(1 << WA_FRAC);
    return wa_t'(value);
  endfunction

  always_comb begin
    s9_wa_re = '0;
    s9_wa_im = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (s9_r.chain == c[CHAIN_W-1:0]) begin
        s9_wa_re = wa_re_r[c];
        s9_wa_im = wa_im_r[c];
      end
    end
    s9_shift = {1'b0, i_cfg.iq_mu} + STEP_BASE;
    s9_g_re  = (G_W'(s9_m2r_r) <<< 15) + (G_W'(s9_wpr_r) <<< 1);
    s9_g_im  = (G_W'(s9_m2i_r) <<< 15) + (G_W'(s9_wpi_r) <<< 1);
    s9_wn_re = (G_W + 1)'(s9_wa_re) - (G_W + 1)'(s9_g_re >>> s9_shift);
    s9_wn_im = (G_W + 1)'(s9_wa_im) - (G_W + 1)'(s9_g_im >>> s9_shift);
    if (s9_zero_r) begin
      s9_wsat_re = s9_wa_re;
      s9_wsat_im = s9_wa_im;
    end else begin
      s9_wsat_re = clamp_w(s9_wn_re);
      s9_wsat_im = clamp_w(s9_wn_im);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s10_vld_r <= 1'b0;
      s10_r     <= '0;
      s10_yi_r  <= '0;
      s10_yq_r  <= '0;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        wa_re_r[c] <= '0;
        wa_im_r[c] <= '0;
        wp_re_r[c] <= '0;
        wp_im_r[c] <= '0;
      end
    end else begin
      s10_vld_r <= s9_vld_r;
      s10_r     <= s9_r;
      s10_yi_r  <= s9_yi_r;
      s10_yq_r  <= s9_yq_r;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (s9_vld_r && s9_r.en && (s9_r.chain == c[CHAIN_W-1:0])) begin
          wa_re_r[c] <= s9_wsat_re;
          wa_im_r[c] <= s9_wsat_im;
          if (!freeze_pipe_r[8]) begin
            wp_re_r[c] <= smp_t'(s9_wsat_re >>> (WA_FRAC - 15));
            wp_im_r[c] <= smp_t'(s9_wsat_im >>> (WA_FRAC - 15));
          end
        end
      end
    end
  end

  // STAGE 11: CORRECTION PRODUCTS
  // The correction sits after the coefficient update, so every sample uses the coefficient of its
  // own moments. An earlier tap would make the result depend on the strobe spacing.
  // Three multiplies give w·conj(y). With k = wpI (yI - yQ), the real part is k + yQ (wpI + wpQ)
  // and the imaginary part is k + yI (wpQ - wpI).
  smp_t s10_wp_re, s10_wp_im;
  logic signed [SAMPLE_W:0] s10_w_sum, s10_w_diff, s10_y_diff;

  always_comb begin
    s10_wp_re = '0;
    s10_wp_im = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (s10_r.chain == c[CHAIN_W-1:0]) begin
        s10_wp_re = wp_re_r[c];
        s10_wp_im = wp_im_r[c];
      end
    end
    s10_w_sum  = (SAMPLE_W + 1)'(s10_wp_re) + (SAMPLE_W + 1)'(s10_wp_im);
    s10_w_diff = (SAMPLE_W + 1)'(s10_wp_im) - (SAMPLE_W + 1)'(s10_wp_re);
    s10_y_diff = (SAMPLE_W + 1)'(s10_yi_r) - (SAMPLE_W + 1)'(s10_yq_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s11_vld_r <= 1'b0;
      s11_r     <= '0;
      s11_yi_r  <= '0;
      s11_yq_r  <= '0;
      s11_common_r <= '0;
      s11_by_q_r   <= '0;
      s11_by_i_r   <= '0;
    end else begin
      s11_vld_r <= s10_vld_r;
      s11_r     <= s10_r;
      s11_yi_r  <= s10_yi_r;
      s11_yq_r  <= s10_yq_r;
      s11_common_r <= (PROD_W + 1)'(s10_wp_re) * (PROD_W + 1)'(s10_y_diff);
      s11_by_q_r   <= (PROD_W + 1)'(s10_yq_r) * (PROD_W + 1)'(s10_w_sum);
      s11_by_i_r   <= (PROD_W + 1)'(s10_yi_r) * (PROD_W + 1)'(s10_w_diff);
    end
  end

  // OUTPUT: ROUNDING AND SATURATION
  logic signed [PROD_W:0] s11_sum_re, s11_sum_im;
  logic signed [SAMPLE_W+2:0] s11_z_re, s11_z_im;

  function automatic smp_t sat16(logic signed [SAMPLE_W+2:0] value);
    if (value > (SAMPLE_W + 3)'(32767)) return smp_t'(32767);
    if (value < -(SAMPLE_W + 3)'(32768)) return smp_t'(-32768);
    return smp_t'(value);
  endfunction

  always_comb begin
    s11_sum_re = s11_common_r + s11_by_q_r + (PROD_W + 1)'(1 << 14);
    s11_sum_im = s11_common_r + s11_by_i_r + (PROD_W + 1)'(1 << 14);
    s11_z_re   = (SAMPLE_W + 3)'(s11_yi_r) + (SAMPLE_W + 3)'(s11_sum_re >>> 15);
    s11_z_im   = (SAMPLE_W + 3)'(s11_yq_r) + (SAMPLE_W + 3)'(s11_sum_im >>> 15);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_vld_r <= 1'b0;
      out_r     <= '0;
    end else begin
      out_vld_r   <= s11_vld_r;
      out_r.sidx  <= s11_r.sidx;
      out_r.chain <= s11_r.chain;
      out_r.first <= s11_r.first;
      out_r.last  <= s11_r.last;
      out_r.en    <= s11_r.en;
      out_r.sat   <= s11_r.sat;
      out_r.clip  <= s11_r.clip;
      out_r.blank <= s11_r.blank;
      if (s11_r.en && !s11_r.blank) begin
        out_r.x.re <= sat16(s11_z_re);
        out_r.x.im <= sat16(s11_z_im);
      end else begin
        out_r.x <= '0;
      end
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
  end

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
