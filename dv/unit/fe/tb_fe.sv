module tb_fe #(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9
);
  import fgr_pkg::*;

  // PLAN
  localparam int NUM_SAMPLES = 24000;
  localparam int TONE_START = 3000;
  localparam int STEP_SAMPLE = 1000;
  localparam int FREEZE_START = 16000;
  localparam int FREEZE_END = 17000;
  localparam int HOLD_START = 18000;
  localparam int HOLD_END = 19500;
  localparam int FFT_LEN = 4096;
  localparam int TONE_BIN = 200;
  localparam int FE_LATENCY = 11;
  localparam int BLANK_LEN = 16;
  localparam int IQ_MU = 4;
  localparam int DC_SHIFT = 8;
  localparam int GAUSS_SAMPLES = 200000;
  localparam int GAUSS_LEAD = 2000;  // noise only, so the floor settles
  localparam int GAUSS_PERIOD = 4400;
  localparam int GAUSS_GAP = 400;
  localparam real GAUSS_RMS = 400.0;  // complex rms in ADC codes, 40 dB above the noise
  localparam int GAUSS_LOG_STEP = 4;
  localparam int SNAP_PERIOD = 64;
  localparam int WINDOW_LEN = 46;
  localparam int COPY_LEN = 64;
  localparam longint AGE_MAX = (64'sd1 <<< 16) - 1;
  localparam int PREAMBLE_LEN = 160;  // periodic start of a stepped burst
  localparam int FOREIGN_LEN = 100;  // unheld burst ahead of every third held one
  localparam int TRIG_START = 3000;  // DC step and rejected-trigger holds from here
  localparam int TRIG_END = 13000;
  localparam int TRIG_SAMPLES = 13400;
  localparam int TRIG_MEASURE = 13100;
  localparam real TRIG_LIMIT = 6.0;  // residual of a (32, -24) LSB step, in LSB
  localparam int CLIP_START = 3000;  // clipped stretch, then a CW under rejected-trigger holds
  localparam int CW_START = 7000;
  localparam int CW_END = 13000;
  localparam real CW_LIMIT = 16.0;  // error of the removed estimate under the CW, in LSB
  localparam real DC_ERROR_LIMIT_DB = -51.0;  // 0.1 dB of EVM at 35 dB SNR
  // The window's noise gain is -14.6 dB, so its error at 40 dB SNR is exponential with a mean
  // of -54.6 dB, and the limit sits 9.6 dB above that mean (a rate of 10^-4 per window).
  localparam real DC_WINDOW_LIMIT_DB = -45.0;
  localparam real PI = 3.14159265358979;

  logic                                  clk = 1'b0;
  logic                                  rst_n = 1'b0;
  fgr_cfg_t                              cfg;
  logic      [NUM_CHAINS-1:0]            adc_stb;
  logic      [NUM_CHAINS-1:0][ADC_W-1:0] adc_i;
  logic      [NUM_CHAINS-1:0][ADC_W-1:0] adc_q;
  logic      [NUM_CHAINS-1:0][AGC_W-1:0] agc_gain;
  logic                                  hold;
  logic                                  iq_freeze;
  logic                                  agc_hold;
  logic                                  cs_vld;
  fgr_cs_t                               cs;
  logic      [NUM_CHAINS-1:0]            adc_ovr;
  logic      [NUM_CHAINS-1:0]            gain_step;
  fgr_cplx_t [NUM_CHAINS-1:0]            iq_w;
  longint x_re, x_im;
  longint w_re[NUM_CHAINS];
  longint w_im[NUM_CHAINS];

  // Sign-extend by arithmetic, so the checks do not depend on how the simulator widens struct members.
  function automatic longint to_long(logic [SAMPLE_W-1:0] value);
    longint result;
    result = longint'({48'd0, value});
    if (value[SAMPLE_W-1]) result = result - 65536;
    return result;
  endfunction

  always_comb begin
    x_re = to_long(cs[SAMPLE_W+:SAMPLE_W]);
    x_im = to_long(cs[0+:SAMPLE_W]);
    for (int c = 0; c < NUM_CHAINS; c++) begin
      w_re[c] = to_long(iq_w[c][SAMPLE_W+:SAMPLE_W]);
      w_im[c] = to_long(iq_w[c][0+:SAMPLE_W]);
    end
  end

  always #5 clk = ~clk;

  fgr_fe #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_adc_stb  (adc_stb),
      .i_adc_i    (adc_i),
      .i_adc_q    (adc_q),
      .i_agc_gain (agc_gain),
      .i_hold     (hold),
      .i_iq_freeze(iq_freeze),
      .o_agc_hold (agc_hold),
      .o_cs_vld   (cs_vld),
      .o_cs       (cs),
      .o_adc_ovr  (adc_ovr),
      .o_gain_step(gain_step),
      .o_iq_w     (iq_w)
  );

  // STIMULUS
  logic [ADC_W-1:0] code_i[NUM_CHAINS][NUM_SAMPLES];
  logic [ADC_W-1:0] code_q[NUM_CHAINS][NUM_SAMPLES];
  real alpha_re[NUM_CHAINS], alpha_im[NUM_CHAINS];
  real beta_re[NUM_CHAINS], beta_im[NUM_CHAINS];
  int seed;
  string outdir;

  function automatic real gauss();
    real u1, u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic logic [ADC_W-1:0] quantize(real value);
    int code;
    code = int'(value);
    if (code > 2047) code = 2047;
    if (code < -2048) code = -2048;
    return ADC_W'(code);
  endfunction

  task automatic make_stimulus();
    real amp_db, phase_deg, gain, theta, phase, tone_re, tone_im, y_re, y_im;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      amp_db = (c % 2 == 0) ? 1.0 : -1.0;
      phase_deg = (c < 2) ? 2.0 : -2.0;
      gain = 10.0 ** (amp_db / 20.0);
      theta = phase_deg * PI / 180.0;
      // alpha = (1 + g e^-jt) / 2 and beta = (1 - g e^jt) / 2, after the reference thesis on IQ
      // imbalance in OFDM receivers, section 3.2
      alpha_re[c] = (1.0 + gain * $cos(theta)) / 2.0;
      alpha_im[c] = -gain * $sin(theta) / 2.0;
      beta_re[c] = (1.0 - gain * $cos(theta)) / 2.0;
      beta_im[c] = -gain * $sin(theta) / 2.0;
      for (int k = 0; k < NUM_SAMPLES; k++) begin
        tone_re = 0.0;
        tone_im = 0.0;
        if (k >= TONE_START) begin
          phase   = 2.0 * PI * real'(TONE_BIN) * real'(k) / real'(FFT_LEN) + 0.3 * c;
          tone_re = 900.0 * $cos(phase);
          tone_im = 900.0 * $sin(phase);
        end
        y_re = alpha_re[c] * tone_re - alpha_im[c] * tone_im
             + beta_re[c] * tone_re + beta_im[c] * tone_im;
        y_im = alpha_re[c] * tone_im + alpha_im[c] * tone_re
             + beta_im[c] * tone_re - beta_re[c] * tone_im;
        code_i[c][k] = quantize(y_re + 100.0 + 30.0 * c + 6.0 * gauss());
        code_q[c][k] = quantize(y_im - 80.0 + 6.0 * gauss());
      end
    end
  endtask

  // STROBES
  int unsigned cyc = 0;
  int next_k[NUM_CHAINS];
  int start_cyc[NUM_CHAINS];
  int burst_left = 0;
  int k_limit = NUM_SAMPLES;
  logic stim_on = 1'b0;
  logic gauss_on = 1'b0;
  logic trig_on = 1'b0;
  logic clip_on = 1'b0;
  real cw_err_worst = 0.0;

  // OFDM-like input: complex Gaussian bursts with noise gaps, imbalance as in the tone plan
  task automatic gauss_code(int c, int k, output logic [ADC_W-1:0] code_re,
                            output logic [ADC_W-1:0] code_im);
    real x_re_v, x_im_v, y_re, y_im, scale;
    int offset;
    x_re_v = 0.0;
    x_im_v = 0.0;
    offset = (k - GAUSS_LEAD) % GAUSS_PERIOD;
    if (foreign_burst(k)) begin
      scale  = 2.0 * GAUSS_RMS / $sqrt(2.0);
      x_re_v = scale * gauss();
      x_im_v = scale * gauss();
    end else if (k >= GAUSS_LEAD && offset >= GAUSS_GAP) begin
      scale  = GAUSS_RMS / $sqrt(2.0);
      x_re_v = scale * gauss();
      x_im_v = scale * gauss();
      if (stepped_burst(k) && offset < GAUSS_GAP + PREAMBLE_LEN) begin
        preamble(offset - GAUSS_GAP, x_re_v, x_im_v);
      end
    end
    y_re = alpha_re[c] * x_re_v - alpha_im[c] * x_im_v + beta_re[c] * x_re_v + beta_im[c] * x_im_v;
    y_im = alpha_re[c] * x_im_v + alpha_im[c] * x_re_v + beta_im[c] * x_re_v - beta_re[c] * x_im_v;
    code_re = quantize(y_re + 60.0 - 20.0 * c + 2.83 * gauss());
    code_im = quantize(y_im + 40.0 + 2.83 * gauss());
  endtask

  always_ff @(posedge clk) cyc <= cyc + 1;

  // Every third burst of the OFDM-like phase has a gain step 8 samples before it and starts
  // with a 16-periodic preamble of the burst's power and no DC, as a short training would.
  function automatic logic stepped_burst(int k);
    if (k < GAUSS_LEAD) return 1'b0;
    return ((k - GAUSS_LEAD) / GAUSS_PERIOD) % 3 == 1;
  endfunction

  // Another station's burst at twice the amplitude, with no hold, ending 24 to 256 samples
  // before bursts 3, 6, 9 and so on.
  function automatic logic foreign_burst(int k);
    int burst, offset, gap;
    if (k < GAUSS_LEAD + GAUSS_PERIOD) return 1'b0;
    burst  = (k - GAUSS_LEAD) / GAUSS_PERIOD;
    offset = (k - GAUSS_LEAD) % GAUSS_PERIOD;
    gap    = 24 + (burst * 37) % 233;
    return (burst % 3 == 0) && (offset >= GAUSS_GAP - gap - FOREIGN_LEN)
        && (offset < GAUSS_GAP - gap);
  endfunction

  function automatic void preamble(int n, output real value_re, output real value_im);
    int tone_sign[16] = '{0, -1, -1, 1, 1, 1, 1, 0, 0, 0, 1, -1, 1, -1, -1, 1};
    real angle, scale;
    value_re = 0.0;
    value_im = 0.0;
    scale = GAUSS_RMS / $sqrt(24.0);
    for (int t = 0; t < 16; t++) begin
      angle = 2.0 * PI * real'(t * n) / 16.0;
      value_re += scale * real'(tone_sign[t]) * ($cos(angle) - $sin(angle));
      value_im += scale * real'(tone_sign[t]) * ($cos(angle) + $sin(angle));
    end
  endfunction

  // Burst hold of the OFDM-like phase, as the controller would drive it: rising 20 to 59 samples
  // into each burst and 0 to 3 clocks after the strobe, falling 0 to 15 samples after it ends.
  // Every second burst has a gap of four clocks in its hold 48 samples after the rise.
  function automatic void gauss_hold(int k);
    int burst, offset, rise;
    if (k < GAUSS_LEAD + GAUSS_GAP) return;
    burst  = (k - GAUSS_LEAD) / GAUSS_PERIOD;
    offset = (k - GAUSS_LEAD) % GAUSS_PERIOD;
    rise   = GAUSS_GAP + 20 + (burst * 13) % 40;
    if (offset == rise) hold_delay = $urandom_range(3, 0);
    if (offset == rise + 48 && burst % 2 == 1) hold_cut = $urandom_range(3, 0);
    if (offset == (burst * 5) % 16) hold_release = $urandom_range(3, 0);
  endfunction

  function automatic logic all_done();
    for (int c = 0; c < NUM_CHAINS; c++) if (next_k[c] < k_limit) return 1'b0;
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    adc_stb <= '0;
    if (hold_delay == 0 || hold_gap == 0) hold <= 1'b1;
    if (hold_release == 0 || hold_cut == 0) hold <= 1'b0;
    if (hold_cut == 0) hold_gap = 4;
    if (hold_delay >= 0) hold_delay--;
    if (hold_release >= 0) hold_release--;
    if (hold_cut >= 0) hold_cut--;
    if (hold_gap >= 0) hold_gap--;
    if (stim_on) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if ((int'(cyc) >= start_cyc[c]) && (next_k[c] < k_limit)
            && ((((int'(cyc) - start_cyc[c]) % 4) == 0) || ((c == 0) && (burst_left > 0)))) begin
          adc_stb[c] <= 1'b1;
          if (gauss_on) begin
            logic [ADC_W-1:0] g_re, g_im;
            gauss_code(c, next_k[c], g_re, g_im);
            adc_i[c] <= g_re;
            adc_q[c] <= g_im;
          end else begin
            adc_i[c] <= code_i[c][next_k[c]];
            adc_q[c] <= code_q[c][next_k[c]];
          end
          next_k[c] <= next_k[c] + 1;
          if (!gauss_on && next_k[c] == STEP_SAMPLE + 100 * c) agc_gain[c] <= agc_gain[c] + 7'd3;
          if (!gauss_on && c == 0 && next_k[c] == FREEZE_START) iq_freeze <= 1'b1;
          if (!gauss_on && c == 0 && next_k[c] == FREEZE_END) iq_freeze <= 1'b0;
          if (!gauss_on && c == 0 && next_k[c] == HOLD_START) hold <= 1'b1;
          if (!gauss_on && c == 0 && next_k[c] == HOLD_END) hold <= 1'b0;
          if (gauss_on && c == 0) gauss_hold(next_k[c]);
          if (trig_on && c == 0) begin
            hold <= (next_k[c] >= TRIG_START) && (next_k[c] < TRIG_END)
                    && ((next_k[c] - TRIG_START) % 49 != 48);
          end
          if (clip_on && c == 0) begin
            hold <= (next_k[c] >= CW_START) && (next_k[c] < CW_END)
                    && ((next_k[c] - CW_START) % 49 != 48);
          end
          if (gauss_on && stepped_burst(next_k[c] + 8)
              && ((next_k[c] + 8 - GAUSS_LEAD) % GAUSS_PERIOD) == GAUSS_GAP) begin
            agc_gain[c] <= agc_gain[c] + 7'd1;
          end
        end
      end
      if (burst_left > 0) burst_left <= burst_left - 1;
    end
  end

  // MODEL STATE
  typedef struct {
    logic [ADC_W-1:0] i;
    logic [ADC_W-1:0] q;
  } sample_t;

  typedef struct {
    int          chain;
    longint      sidx;
    logic        en;
    logic        pop;
    logic        blank;
    logic        blank_cnt_on;
    logic        freeze;
    logic        hold;
    sample_t     smp;
    int unsigned issue_cyc;
  } beat_rec_t;

  sample_t queue_s[NUM_CHAINS][$];  // pushed, not yet issued
  beat_rec_t beat_q[$];  // issued, not yet on o_cs
  logic [NUM_CHAINS-1:0] act_mask;
  int issue_next;  // chain of the next beat of a sample time in progress, 0 when idle
  int issue_gap;
  longint issue_sidx;
  logic [NUM_CHAINS-1:0] ovr_expect;
  int mask_takes = 0;
  longint expect_issue_sidx = 0;
  logic [NUM_CHAINS-1:0] ovr_check;
  int gauss_file;
  logic gauss_log = 1'b0;
  longint dc_i[NUM_CHAINS], dc_q[NUM_CHAINS], pw[NUM_CHAINS], fl[NUM_CHAINS];
  longint snap_i[NUM_CHAINS][2], snap_q[NUM_CHAINS][2];
  longint held_i[NUM_CHAINS], held_q[NUM_CHAINS];
  logic quiet[NUM_CHAINS];
  longint prev_si[NUM_CHAINS], prev_sq[NUM_CHAINS];
  logic prev_track[NUM_CHAINS], prev_en[NUM_CHAINS], prev_free[NUM_CHAINS], armed[NUM_CHAINS];
  int held_count[NUM_CHAINS];
  logic hold_prev[NUM_CHAINS];
  longint age[NUM_CHAINS];
  logic win_on[NUM_CHAINS];
  longint win_i[NUM_CHAINS][$], win_q[NUM_CHAINS][$];
  longint win_weight[WINDOW_LEN];
  int win_loads[NUM_CHAINS];
  int held_beats[NUM_CHAINS];
  int hold_starts[NUM_CHAINS];
  real dc_err_held_db = -200.0;  // worst DC error over held burst samples
  real dc_err_live_db = -200.0;  // worst error of the live estimate where a hold starts
  real dc_err_window_db = -200.0;  // worst DC error over held samples of stepped bursts
  int hold_delay = -1;
  int hold_release = -1;
  int hold_cut = -1;
  int hold_gap = -1;
  longint m_ii[NUM_CHAINS], m_qq[NUM_CHAINS], m_iq[NUM_CHAINS];
  longint wa_re[NUM_CHAINS], wa_im[NUM_CHAINS], wp_re[NUM_CHAINS], wp_im[NUM_CHAINS];
  int blank_cnt[NUM_CHAINS];
  logic frozen_seen[NUM_CHAINS];
  int frozen_beats[NUM_CHAINS];
  logic [NUM_CHAINS-1:0][AGC_W-1:0] gain_prev;
  logic gain_seen = 1'b0;
  int errors = 0;
  int beats = 0;
  int ovr_count[NUM_CHAINS];
  int step_count[NUM_CHAINS];
  int blank_beats[NUM_CHAINS];
  longint expect_sidx = 0;
  int beat_index = 0;
  longint sum_i[NUM_CHAINS], sum_q[NUM_CHAINS];
  int dc_n[NUM_CHAINS];
  int sample_n[NUM_CHAINS];
  int w_file, z_file;
  longint trig_sum_i[NUM_CHAINS], trig_sum_q[NUM_CHAINS];
  int trig_n[NUM_CHAINS];
  longint w_hold_re[NUM_CHAINS], w_hold_im[NUM_CHAINS];

  function automatic longint asr(longint value, int shift);
    return value >>> shift;
  endfunction

  function automatic longint sat(longint value, longint low, longint high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic int msb(longint value);
    int position;
    position = -1;
    for (int b = 0; b < 63; b++) if (value[b]) position = b;
    return position;
  endfunction

  function automatic logic is_rail(logic [ADC_W-1:0] code);
    return code == 12'h800 || code == 12'h7FF;
  endfunction

  function automatic logic is_clip(logic [ADC_W-1:0] code);
    int value;
    value = int'($signed(code));
    return value >= 1792 || value <= -1792;
  endfunction

  int beats_before_reset = 0;

  task automatic reset_model();
    for (int c = 0; c < NUM_CHAINS; c++) begin
      queue_s[c].delete();
      dc_i[c] = 0;
      dc_q[c] = 0;
      snap_i[c] = '{0, 0};
      snap_q[c] = '{0, 0};
      held_i[c] = 0;
      held_q[c] = 0;
      quiet[c] = 1'b1;
      prev_si[c] = 0;
      prev_sq[c] = 0;
      prev_track[c] = 1'b0;
      prev_en[c] = 1'b0;
      prev_free[c] = 1'b0;
      armed[c] = 1'b0;
      held_count[c] = 0;
      hold_prev[c] = 1'b0;
      age[c] = 0;
      win_on[c] = 1'b0;
      win_i[c].delete();
      win_q[c].delete();
      pw[c] = 0;
      fl[c] = (64'sd1 <<< 48) - 1;
      m_ii[c] = 0;
      m_qq[c] = 0;
      m_iq[c] = 0;
      wa_re[c] = 0;
      wa_im[c] = 0;
      wp_re[c] = 0;
      wp_im[c] = 0;
      blank_cnt[c] = 0;
      frozen_seen[c] = 1'b0;
    end
    beat_q.delete();
    act_mask    = '0;
    issue_next  = 0;
    issue_gap   = 3;
    issue_sidx  = 0;
    ovr_expect  = '0;
    expect_sidx = 0;
    beat_index  = 0;
  endtask

  // DC error of an estimate against the known input offset of the OFDM-like phase, in dB
  // relative to the signal power
  function automatic real dc_error_db(int c, longint est_i, longint est_q);
    real err_i, err_q;
    err_i = real'(est_i) / 32768.0 - 8.0 * (60.0 - 20.0 * c);
    err_q = real'(est_q) / 32768.0 - 8.0 * 40.0;
    return 10.0 * $log10((err_i * err_i + err_q * err_q + 1.0e-9) / ((8.0 * GAUSS_RMS) ** 2));
  endfunction

  // DC state of one beat that pops a sample, enabled or not; returns the estimate it removes
  task automatic dc_beat(int c, longint sidx, sample_t smp, logic en, logic blank, logic hold,
                         output longint dc_use_i, output longint dc_use_q);
    longint s_i, s_q, mean_i, mean_q;
    logic start, settled, in_window;
    s_i = longint'($signed(smp.i)) * 8;
    s_q = longint'($signed(smp.q)) * 8;
    start = hold && !hold_prev[c];
    settled = age[c] >= (64'sd1 <<< DC_SHIFT);
    if (start && settled) begin
      if (gauss_on) begin
        real live_db;
        live_db = dc_error_db(c, dc_i[c], dc_q[c]);
        if (live_db > dc_err_live_db) dc_err_live_db = live_db;
      end
      held_i[c] = snap_i[c][1];
      held_q[c] = snap_q[c][1];
      snap_i[c][0] = held_i[c];
      snap_q[c][0] = held_q[c];
    end else if (start) begin
      held_i[c] = dc_i[c];
      held_q[c] = dc_q[c];
    end else if (!hold && sidx % SNAP_PERIOD == 0) begin
      snap_i[c][1] = snap_i[c][0];
      snap_q[c][1] = snap_q[c][0];
      snap_i[c][0] = dc_i[c];
      snap_q[c][0] = dc_q[c];
    end
    if (start) hold_starts[c]++;
    hold_prev[c] = hold;
    in_window = !blank && ((start && !settled) || (hold && !start && win_on[c]));
    if (start && !settled && !blank) begin
      win_i[c].delete();
      win_q[c].delete();
    end
    if (in_window) begin
      win_i[c].push_back(longint'($signed(smp.i)));
      win_q[c].push_back(longint'($signed(smp.q)));
    end
    win_on[c] = in_window;
    if (hold) begin
      held_beats[c]++;
      if (gauss_on && !in_window && sidx >= GAUSS_LEAD
          && ((sidx - GAUSS_LEAD) % GAUSS_PERIOD) >= GAUSS_GAP) begin
        real held_db;
        held_db = dc_error_db(c, held_i[c], held_q[c]);
        if (stepped_burst(int'(sidx) - 16)) begin
          if (held_db > dc_err_window_db) dc_err_window_db = held_db;
        end else if (held_db > dc_err_held_db) begin
          dc_err_held_db = held_db;
        end
      end
      dc_use_i = held_i[c];
      dc_use_q = held_q[c];
    end else begin
      dc_use_i = dc_i[c];
      dc_use_q = dc_q[c];
    end
    if (clip_on && en && sidx >= CW_START && sidx < CW_END) begin
      real err_i, err_q;
      err_i = real'(dc_use_i) / 32768.0 - 8.0 * (100.0 + 30.0 * c);
      err_q = real'(dc_use_q) / 32768.0 + 8.0 * 80.0;
      if (err_i < 0.0) err_i = -err_i;
      if (err_q < 0.0) err_q = -err_q;
      if (err_i > cw_err_worst) cw_err_worst = err_i;
      if (err_q > cw_err_worst) cw_err_worst = err_q;
    end
    // the tracker takes the step of the previous popped beat
    if (prev_track[c] && (quiet[c] || !prev_en[c] || (prev_free[c] && !armed[c]))) begin
      dc_i[c] = dc_i[c] + asr(prev_si[c] * 32768 - dc_i[c], DC_SHIFT);
      dc_q[c] = dc_q[c] + asr(prev_sq[c] * 32768 - dc_q[c], DC_SHIFT);
    end
    if (start) held_count[c] = 0;
    if (hold) begin
      if (held_count[c] == COPY_LEN - 1 && !armed[c]) begin
        dc_i[c] = held_i[c];
        dc_q[c] = held_q[c];
      end
      if (held_count[c] < COPY_LEN) held_count[c]++;
    end
    prev_si[c] = s_i;
    prev_sq[c] = s_q;
    prev_track[c] = !blank;
    prev_en[c] = en;
    prev_free[c] = !hold;
    if (blank) armed[c] = 1'b0;
    if (blank) age[c] = 0;
    else if (!hold && age[c] < AGE_MAX) age[c]++;
    if (in_window && win_i[c].size() == WINDOW_LEN) begin
      mean_i = 0;
      mean_q = 0;
      foreach (win_weight[j]) begin
        mean_i += win_weight[j] * win_i[c][j];
        mean_q += win_weight[j] * win_q[c][j];
      end
      held_i[c] = mean_i * 64;
      held_q[c] = mean_q * 64;
      snap_i[c] = '{held_i[c], held_i[c]};
      snap_q[c] = '{held_q[c], held_q[c]};
      age[c] = AGE_MAX;
      win_loads[c]++;
    end
  endtask

  task automatic model_beat(int c, longint sidx, sample_t smp, logic blank, logic blank_dc,
                            logic freeze, logic hold, output longint z_re, output longint z_im);
    longint s_i, s_q, y_i, y_q, p, floor_cap, target, pn, m2r, m2i, g_re, g_im, wq_re, wq_im;
    longint prod_a, prod_b, dc_use_i, dc_use_q;
    int   b;
    logic gate;
    s_i = longint'($signed(smp.i)) * 8;
    s_q = longint'($signed(smp.q)) * 8;
    dc_beat(c, sidx, smp, 1'b1, blank_dc, hold, dc_use_i, dc_use_q);
    y_i = s_i - asr(dc_use_i + 16384, 15);
    y_q = s_q - asr(dc_use_q + 16384, 15);
    // correction with w as the previous beat left it
    prod_a = wp_re[c] * y_i + wp_im[c] * y_q + 16384;
    prod_b = wp_im[c] * y_i - wp_re[c] * y_q + 16384;
    z_re   = sat(y_i + asr(prod_a, 15), -32768, 32767);
    z_im   = sat(y_q + asr(prod_b, 15), -32768, 32767);
    // coefficient update from the moments before this beat
    p = m_ii[c] + m_qq[c];
    if (p != 0) begin
      m2r = m_ii[c] - m_qq[c];
      m2i = 2 * m_iq[c];
      b   = msb(p);
      if (b >= 15) begin
        pn  = p >> (b - 15);
        m2r = asr(m2r, b - 15);
        m2i = asr(m2i, b - 15);
      end else begin
        pn  = p << (15 - b);
        m2r = m2r <<< (15 - b);
        m2i = m2i <<< (15 - b);
      end
      wq_re = asr(wa_re[c], 15);
      wq_im = asr(wa_im[c], 15);
      g_re = m2r * 32768 + wq_re * pn * 2;
      g_im = m2i * 32768 + wq_im * pn * 2;
      wa_re[c] = sat(wa_re[c] - asr(g_re, IQ_MU + 9), -(64'sd1 <<< 30), (64'sd1 <<< 30) - 1);
      wa_im[c] = sat(wa_im[c] - asr(g_im, IQ_MU + 9), -(64'sd1 <<< 30), (64'sd1 <<< 30) - 1);
    end
    if (!blank) begin
      p = y_i * y_i + y_q * y_q;
      pw[c] = pw[c] + asr(p - pw[c], 4);
      gate = (pw[c] * 65536) > (fl[c] * 8);
      quiet[c] = !gate;
      if (!gate) armed[c] = 1'b1;
      if (pw[c] * 65536 < fl[c]) begin
        fl[c] = fl[c] - ((fl[c] - pw[c] * 65536) >> 6);
      end else begin
        floor_cap = (fl[c] >> 16) * 4 * 65536;
        target = (pw[c] * 65536 < floor_cap) ? pw[c] * 65536 : floor_cap;
        fl[c] = fl[c] + ((target - fl[c]) >> 16);
      end
      if (fl[c] < 256 * 65536) fl[c] = 256 * 65536;
      if (gate) begin
        m_ii[c] = m_ii[c] + asr(y_i * y_i * 16384 - m_ii[c], 18);
        m_qq[c] = m_qq[c] + asr(y_q * y_q * 16384 - m_qq[c], 18);
        m_iq[c] = m_iq[c] + asr(y_i * y_q * 16384 - m_iq[c], 18);
      end
    end
    if (!freeze) begin
      wp_re[c] = asr(wa_re[c], 15);
      wp_im[c] = asr(wa_im[c], 15);
    end
    if (blank) begin
      z_re = 0;
      z_im = 0;
    end
  endtask

  // MODEL: ALIGNMENT AND ISSUE, ONE CALL PER CLOCK
  // Written from the alignment rules, with the inputs as they were in the clock just ended.
  function automatic void align_clock();
    logic busy, take, start, issue;
    logic [NUM_CHAINS-1:0] en;
    logic [NUM_CHAINS-1:0] step;
    int chain;
    logic all_ready;
    busy = (issue_next != 0);
    take = (cfg.chain_mask[NUM_CHAINS-1:0] != act_mask) && !busy;
    en = take ? cfg.chain_mask[NUM_CHAINS-1:0] : act_mask;
    all_ready = (en != '0);
    for (int c = 0; c < NUM_CHAINS; c++) if (en[c] && queue_s[c].size() == 0) all_ready = 1'b0;
    start = !busy && (issue_gap == 3) && all_ready;
    issue = start || busy;
    chain = busy ? issue_next : 0;

    // gain steps against the configured mask
    for (int c = 0; c < NUM_CHAINS; c++) begin
      step[c] = gain_seen && cfg.chain_mask[c] && (agc_gain[c] != gain_prev[c]);
    end

    // issue one beat
    if (issue) begin
      beat_rec_t rec;
      if (start) issue_sidx = expect_issue_sidx;
      rec.chain = chain;
      rec.sidx = issue_sidx;
      rec.en = en[chain];
      rec.blank = rec.en && (blank_cnt[chain] != 0);
      rec.blank_cnt_on = blank_cnt[chain] != 0;
      rec.pop = en[chain] || (queue_s[chain].size() != 0);
      rec.freeze = iq_freeze;
      rec.hold = hold;
      rec.issue_cyc = cyc;
      rec.smp.i = '0;
      rec.smp.q = '0;
      if (rec.pop) rec.smp = queue_s[chain].pop_front();
      beat_q.push_back(rec);
    end

    // blanking counters
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (step[c]) blank_cnt[c] = BLANK_LEN;
      else if (!cfg.chain_mask[c]) blank_cnt[c] = 0;
      else if (issue && chain == c && blank_cnt[c] != 0) blank_cnt[c]--;
    end

    // pushes, overruns and mask changes
    for (int c = 0; c < NUM_CHAINS; c++) begin
      sample_t smp;
      logic push, popped;
      smp.i = adc_i[c];
      smp.q = adc_q[c];
      push = adc_stb[c];
      popped = issue && chain == c && en[c];
      ovr_expect[c] = 1'b0;
      if (push) begin
        if ((queue_s[c].size() == 4) && !popped) ovr_expect[c] = en[c];
        else queue_s[c].push_back(smp);
      end
    end
    if (take) begin
      act_mask = cfg.chain_mask[NUM_CHAINS-1:0];
      mask_takes++;
    end

    // sample-time spacing
    if (start) begin
      issue_gap = 0;
      expect_issue_sidx++;
    end else if (issue_gap != 3) begin
      issue_gap++;
    end
    if (issue) issue_next = (chain == NUM_CHAINS - 1) ? 0 : chain + 1;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (adc_ovr[c] !== ovr_check[c]) begin
          $display("ERROR chain %0d overrun pulse %0b, model %0b", c, adc_ovr[c], ovr_check[c]);
          errors++;
        end
        if (adc_ovr[c]) ovr_count[c]++;
        if (gain_step[c]) step_count[c]++;
      end
      align_clock();
      ovr_check = ovr_expect;
      gain_prev <= agc_gain;
      gain_seen <= 1'b1;
    end else begin
      reset_model();
      expect_issue_sidx = 0;
      ovr_check = '0;
      gain_seen <= 1'b0;
    end
  end

  // MONITOR: OUTPUT BEATS
  always @(posedge clk) begin
    if (rst_n && cs_vld) begin
      int c;
      longint z_re, z_im;
      logic exp_sat, exp_clip;
      beat_rec_t rec;
      c = int'(cs.chain);
      beats++;
      if (beat_q.size() == 0) begin
        $display("ERROR beat on o_cs with none issued by the model");
        errors++;
      end else begin
        rec = beat_q.pop_front();
        if (cyc - rec.issue_cyc != FE_LATENCY + 1) begin
          $display("ERROR beat issued at %0d left at %0d", rec.issue_cyc, cyc);
          errors++;
        end
        if (c != rec.chain || cs.first != (c == 0) || cs.last != (c == NUM_CHAINS - 1)
            || longint'(cs.sidx) != rec.sidx || cs.en != rec.en) begin
          $display(
              "ERROR beat order: chain %0d sidx %0d en %0b, expected chain %0d sidx %0d en %0b", c,
              cs.sidx, cs.en, rec.chain, rec.sidx, rec.en);
          errors++;
        end
        if (!rec.en) begin
          if (cs.en || cs.x != '0 || cs.sat || cs.clip || cs.blank) begin
            $display("ERROR disabled chain %0d beat not zero", c);
            errors++;
          end
          if (rec.pop) begin
            longint dc_use_i, dc_use_q;
            dc_beat(c, rec.sidx, rec.smp, 1'b0, rec.blank_cnt_on, rec.hold, dc_use_i, dc_use_q);
          end
        end else begin
          if (rec.blank) blank_beats[c]++;
          exp_sat  = is_rail(rec.smp.i) || is_rail(rec.smp.q);
          exp_clip = is_clip(rec.smp.i) || is_clip(rec.smp.q);
          model_beat(c, rec.sidx, rec.smp, rec.blank, rec.blank_cnt_on, rec.freeze, rec.hold, z_re,
                     z_im);
          if (!cs.en || cs.blank != rec.blank || cs.sat != exp_sat || cs.clip != exp_clip
              || longint'(x_re) != z_re || longint'(x_im) != z_im
              || longint'(w_re[c]) != wp_re[c] || longint'(w_im[c]) != wp_im[c]) begin
            if (errors < 20) begin
              $display(
                  "ERROR sidx %0d chain %0d: got x=(%0d,%0d) blank %0b w=(%0d,%0d), model x=(%0d,%0d) blank %0b w=(%0d,%0d)",
                  cs.sidx, c, x_re, x_im, cs.blank, w_re[c], w_im[c], z_re, z_im, rec.blank,
                  wp_re[c], wp_im[c]);
            end
            errors++;
          end
          if (trig_on && cs.sidx >= TRIG_MEASURE && cs.sidx < TRIG_SAMPLES) begin
            trig_sum_i[c] += longint'(x_re);
            trig_sum_q[c] += longint'(x_im);
            trig_n[c]++;
          end
          if (sample_n[c] >= 2000 && sample_n[c] < TONE_START) begin
            sum_i[c] += longint'(x_re);
            sum_q[c] += longint'(x_im);
            dc_n[c]++;
          end
          if (sample_n[c] < NUM_SAMPLES) begin
            $fdisplay(w_file, "%0d %0d %0d %0d", c, sample_n[c], w_re[c], w_im[c]);
            if (sample_n[c] >= NUM_SAMPLES - FFT_LEN) begin
              $fdisplay(z_file, "%0d %0d %0d %0d", c, sample_n[c], x_re, x_im);
            end
          end
          if (gauss_log && (longint'(cs.sidx) % GAUSS_LOG_STEP == 0)) begin
            $fdisplay(gauss_file, "%0d %0d %0d %0d", c, cs.sidx, w_re[c], w_im[c]);
          end
          if (rec.freeze && frozen_seen[c]
              && (longint'(w_re[c]) != w_hold_re[c] || longint'(w_im[c]) != w_hold_im[c])) begin
            $display("ERROR chain %0d applied w moved while frozen", c);
            errors++;
          end
          frozen_seen[c] = rec.freeze;
          w_hold_re[c]   = longint'(w_re[c]);
          w_hold_im[c]   = longint'(w_im[c]);
          if (rec.freeze) frozen_beats[c]++;
          sample_n[c]++;
        end
      end
    end
  end

  // agc hold is low in every reset clock
  always @(posedge clk) begin
    if (!rst_n && agc_hold !== 1'b0) begin
      $display("ERROR o_agc_hold %b during reset", agc_hold);
      errors++;
    end
  end
  always @(negedge clk) begin
    if (!rst_n && agc_hold !== 1'b0) begin
      $display("ERROR o_agc_hold %b during reset", agc_hold);
      errors++;
    end
  end

  // SEQUENCE
  initial begin
    int pushes_burst;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    void'($urandom(seed));
    cfg = '0;
    cfg.fft_log2 = 4'd6;
    cfg.cp = 8'd16;
    cfg.chain_mask = MAX_CHAINS'((1 << NUM_CHAINS) - 1);
    cfg.stf_reps = 5'd10;
    cfg.blank_len = 8'(BLANK_LEN);
    cfg.iq_mu = 4'(IQ_MU);
    cfg.dc_shift = 4'(DC_SHIFT);
    adc_stb = '0;
    adc_i = '0;
    adc_q = '0;
    agc_gain = '0;
    hold = 1'b0;
    iq_freeze = 1'b0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      dc_i[c] = 0;
      dc_q[c] = 0;
      pw[c] = 0;
      fl[c] = (64'sd1 <<< 48) - 1;
      m_ii[c] = 0;
      m_qq[c] = 0;
      m_iq[c] = 0;
      wa_re[c] = 0;
      wa_im[c] = 0;
      wp_re[c] = 0;
      wp_im[c] = 0;
      blank_cnt[c] = 0;
      ovr_count[c] = 0;
      step_count[c] = 0;
      blank_beats[c] = 0;
      sum_i[c] = 0;
      sum_q[c] = 0;
      dc_n[c] = 0;
      sample_n[c] = 0;
      next_k[c] = 0;
      // skewed strobes: clock phase c, and chain 2 a full sample later
      start_cyc[c] = 40 + c + ((c == 2) ? 5 : 0);
      w_hold_re[c] = 0;
      w_hold_im[c] = 0;
      frozen_seen[c] = 1'b0;
      frozen_beats[c] = 0;
      held_beats[c] = 0;
      hold_starts[c] = 0;
      win_loads[c] = 0;
    end
    // weights of three 16-sample boxes in series, summing to 4096
    foreach (win_weight[j]) begin
      win_weight[j] = 0;
      for (int a = 0; a < 16; a++) begin
        for (int b = 0; b < 16; b++) begin
          if (j - a - b >= 0 && j - a - b < 16) win_weight[j]++;
        end
      end
    end
    reset_model();
    make_stimulus();
    w_file = $fopen({outdir, "/fe_w.txt"}, "w");
    z_file = $fopen({outdir, "/fe_z.txt"}, "w");
    $fdisplay(w_file, "# chain sample w_re w_im");
    for (int c = 0; c < NUM_CHAINS; c++) begin
      $fdisplay(w_file, "# alpha %0d %.12f %.12f beta %.12f %.12f", c, alpha_re[c], alpha_im[c],
                beta_re[c], beta_im[c]);
    end
    repeat (5) @(posedge clk);
    rst_n   = 1'b1;
    stim_on = 1'b1;

    // hold path
    @(posedge clk);
    hold = 1'b1;
    @(posedge clk);
    #1
    if (!agc_hold) begin
      $display("ERROR o_agc_hold did not follow i_hold");
      errors++;
    end
    hold = 1'b0;

    while (!all_done()) @(posedge clk);
    repeat (200) @(posedge clk);
    $fclose(w_file);
    $fclose(z_file);

    // disabled chain, changed only while the stream is drained
    stim_on = 1'b0;
    if (NUM_CHAINS > 1) begin
      for (int c = 0; c < NUM_CHAINS; c++) next_k[c] = 0;
      k_limit = 400;
      @(negedge clk);
      cfg.chain_mask[NUM_CHAINS-1] = 1'b0;
      stim_on = 1'b1;
      while (!all_done()) @(posedge clk);
      stim_on = 1'b0;
      repeat (100) @(posedge clk);
      @(negedge clk);
      cfg.chain_mask[NUM_CHAINS-1] = 1'b1;
    end

    // overrun: chain 0 strobes every clock for 8 clocks
    for (int c = 0; c < NUM_CHAINS; c++) next_k[c] = NUM_SAMPLES - 2000;
    k_limit = NUM_SAMPLES - 1000;
    stim_on = 1'b1;
    repeat (400) @(posedge clk);
    burst_left = 8;
    while (!all_done()) @(posedge clk);
    repeat (100) @(posedge clk);
    stim_on = 1'b0;

    // mask changes at every clock phase, while FIFOs hold samples and sample times issue
    for (int c = 0; c < NUM_CHAINS; c++) next_k[c] = NUM_SAMPLES - 1000;
    k_limit = NUM_SAMPLES;
    stim_on = 1'b1;
    for (int phase = 0; phase < 16; phase++) begin
      @(negedge clk);
      cfg.chain_mask = (NUM_CHAINS > 1) ? MAX_CHAINS'(1) : '0;
      repeat (30 + phase) @(negedge clk);
      cfg.chain_mask = MAX_CHAINS'((1 << NUM_CHAINS) - 1);
      repeat (30) @(negedge clk);
    end
    repeat (80) begin
      cfg.chain_mask = MAX_CHAINS'($urandom_range((1 << NUM_CHAINS) - 1, 0));
      repeat ($urandom_range(12, 1)) @(negedge clk);
    end
    cfg.chain_mask = MAX_CHAINS'((1 << NUM_CHAINS) - 1);
    repeat (100) @(posedge clk);
    stim_on = 1'b0;
    repeat (50) @(posedge clk);
    $display("MEASURE mask_changes_taken %0d", mask_takes);
    if (mask_takes < 32) begin
      $display("ERROR only %0d mask changes taken", mask_takes);
      errors++;
    end

    // reset in mid-traffic, strobes keep coming through it
    for (int c = 0; c < NUM_CHAINS; c++) next_k[c] = NUM_SAMPLES - 3000;
    k_limit = NUM_SAMPLES - 2000;
    stim_on = 1'b1;
    repeat (600) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    reset_model();
    rst_n <= 1'b1;
    beats_before_reset = beats;
    while (!all_done()) @(posedge clk);
    repeat (100) @(posedge clk);
    stim_on = 1'b0;
    repeat (50) @(posedge clk);
    $display("MEASURE beats_after_reset %0d", beats - beats_before_reset);
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (queue_s[c].size() > 1) begin
        $display("ERROR chain %0d has %0d samples left after the reset phase", c,
                 queue_s[c].size());
        errors++;
      end
    end
    if (beats - beats_before_reset < 200 * NUM_CHAINS) begin
      $display("ERROR only %0d beats after the reset", beats - beats_before_reset);
      errors++;
    end

    // OFDM-like input from reset
    repeat (20) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int c = 0; c < NUM_CHAINS; c++) next_k[c] = 0;
    k_limit = GAUSS_SAMPLES;
    gauss_file = $fopen({outdir, "/fe_gauss_w.txt"}, "w");
    $fdisplay(gauss_file, "# chain sample w_re w_im, signal from sample %0d, period %0d, gap %0d",
              GAUSS_LEAD, GAUSS_PERIOD, GAUSS_GAP);
    gauss_on  = 1'b1;
    gauss_log = 1'b1;
    stim_on   = 1'b1;
    while (!all_done()) @(posedge clk);
    repeat (100) @(posedge clk);
    stim_on   = 1'b0;
    gauss_log = 1'b0;
    hold      = 1'b0;
    $fclose(gauss_file);

    // gate at its threshold: zeros from reset until the floor sits at FE_FLOOR_MIN, then
    // one sample that brings pw to exactly eight times the floor, which must stay shut
    repeat (20) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      for (int k = 2000; k < 3600; k++) begin
        code_i[c][k] = '0;
        code_q[c][k] = '0;
      end
      code_i[c][3500] = 12'd16;
      code_q[c][3500] = 12'd16;
      next_k[c] = 2000;
    end
    k_limit  = 3600;
    gauss_on = 1'b0;
    stim_on  = 1'b1;
    while (!all_done()) @(posedge clk);
    repeat (100) @(posedge clk);
    stim_on = 1'b0;

    // DC step of (4, -3) codes under holds of 48 sample times with one free sample between
    // them, as a run of rejected triggers makes them; the tracker must have followed the step
    // when the holds end
    repeat (20) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      for (int k = 0; k < TRIG_SAMPLES; k++) begin
        real step_i, step_q;
        step_i = (k >= TRIG_START) ? 4.0 : 0.0;
        step_q = (k >= TRIG_START) ? -3.0 : 0.0;
        code_i[c][k] = quantize(100.0 + 30.0 * c + step_i + 2.83 * gauss());
        code_q[c][k] = quantize(-80.0 + step_q + 2.83 * gauss());
      end
      next_k[c] = 0;
      trig_sum_i[c] = 0;
      trig_sum_q[c] = 0;
      trig_n[c] = 0;
    end
    k_limit = TRIG_SAMPLES;
    trig_on = 1'b1;
    stim_on = 1'b1;
    while (!all_done()) @(posedge clk);
    repeat (100) @(posedge clk);
    stim_on = 1'b0;
    trig_on = 1'b0;
    hold    = 1'b0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      real mean_i, mean_q;
      mean_i = real'(trig_sum_i[c]) / real'(trig_n[c] > 0 ? trig_n[c] : 1);
      mean_q = real'(trig_sum_q[c]) / real'(trig_n[c] > 0 ? trig_n[c] : 1);
      $display("MEASURE dc_step_under_holds_chain%0d %.2f %.2f LSB16 over %0d samples", c, mean_i,
               mean_q, trig_n[c]);
      if (trig_n[c] < 200 || mean_i > TRIG_LIMIT || mean_i < -TRIG_LIMIT || mean_q > TRIG_LIMIT
          || mean_q < -TRIG_LIMIT) begin
        $display("ERROR chain %0d DC step under repeated holds not followed", c);
        errors++;
      end
    end

    // A clipped stretch (a CW of 3,000 codes under Gaussian noise of 4,000 codes rms), then a
    // CW of 426 codes at 8.545 MHz under holds of 48 sample times with one free sample between
    // them, as its rejected triggers make them. The estimate removed under the CW must stay on
    // the input offset.
    repeat (20) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      for (int k = 0; k < CW_END + 200; k++) begin
        real tone_re, tone_im, noise;
        tone_re = 0.0;
        tone_im = 0.0;
        noise   = 2.83;
        if (k >= CLIP_START && k < CW_START) begin
          tone_re = 3000.0 * $cos(2.0 * PI * 0.11 * k + c);
          tone_im = 3000.0 * $sin(2.0 * PI * 0.11 * k + c);
          noise   = 4000.0 / $sqrt(2.0);
        end else if (k >= CW_START) begin
          tone_re = 426.0 * $cos(2.0 * PI * 0.42725 * k + c);
          tone_im = 426.0 * $sin(2.0 * PI * 0.42725 * k + c);
        end
        code_i[c][k] = quantize(100.0 + 30.0 * c + tone_re + noise * gauss());
        code_q[c][k] = quantize(-80.0 + tone_im + noise * gauss());
      end
      next_k[c] = 0;
    end
    k_limit = CW_END + 200;
    clip_on = 1'b1;
    stim_on = 1'b1;
    while (!all_done()) @(posedge clk);
    repeat (100) @(posedge clk);
    stim_on = 1'b0;
    clip_on = 1'b0;
    hold    = 1'b0;
    $display("MEASURE dc_error_under_cw_worst %.1f LSB16 (limit %.1f) after a clipped stretch",
             cw_err_worst, CW_LIMIT);
    if (cw_err_worst > CW_LIMIT) begin
      $display("ERROR DC estimate under the CW %.1f LSB16 off the input offset", cw_err_worst);
      errors++;
    end

    // REPORT
    for (int c = 0; c < NUM_CHAINS; c++) begin
      real mean_i, mean_q;
      mean_i = real'(sum_i[c]) / real'(dc_n[c]);
      mean_q = real'(sum_q[c]) / real'(dc_n[c]);
      $display("MEASURE dc_residual_chain%0d %.2f %.2f LSB16 (input DC %0d %0d)", c, mean_i,
               mean_q, 8 * (100 + 30 * c), -640);
      if (mean_i > 16.0 || mean_i < -16.0 || mean_q > 16.0 || mean_q < -16.0) begin
        $display("ERROR chain %0d DC not removed", c);
        errors++;
      end
      $display("MEASURE overruns_chain%0d %0d", c, ovr_count[c]);
      $display("MEASURE gain_steps_chain%0d %0d blanked_beats %0d", c, step_count[c],
               blank_beats[c]);
      if (step_count[c] < 1 || blank_beats[c] != BLANK_LEN * step_count[c]) begin
        $display("ERROR chain %0d blanking: %0d steps, %0d blanked beats", c, step_count[c],
                 blank_beats[c]);
        errors++;
      end
      $display("MEASURE frozen_beats_chain%0d %0d", c, frozen_beats[c]);
      $display("MEASURE dc_hold_chain%0d %0d starts %0d held beats", c, hold_starts[c],
               held_beats[c]);
      $display("MEASURE dc_window_chain%0d %0d loads", c, win_loads[c]);
      if (win_loads[c] < 10) begin
        $display("ERROR chain %0d only %0d DC window loads", c, win_loads[c]);
        errors++;
      end
      if (hold_starts[c] < 40) begin
        $display("ERROR chain %0d only %0d hold starts", c, hold_starts[c]);
        errors++;
      end
    end
    $display("MEASURE dc_error_held_worst %.1f dB (limit %.1f dB), live estimate at hold start %.1f dB",
             dc_err_held_db, DC_ERROR_LIMIT_DB, dc_err_live_db);
    if (dc_err_held_db > DC_ERROR_LIMIT_DB) begin
      $display("ERROR DC error of the held estimate %.1f dB above %.1f dB", dc_err_held_db,
               DC_ERROR_LIMIT_DB);
      errors++;
    end
    $display("MEASURE dc_error_window_worst %.1f dB (limit %.1f dB) after a gain step",
             dc_err_window_db, DC_WINDOW_LIMIT_DB);
    if (dc_err_window_db > DC_WINDOW_LIMIT_DB) begin
      $display("ERROR DC error of the window estimate %.1f dB above %.1f dB", dc_err_window_db,
               DC_WINDOW_LIMIT_DB);
      errors++;
    end
    if (ovr_count[0] == 0) begin
      $display("ERROR no overrun seen on chain 0");
      errors++;
    end
    $display("MEASURE beats_checked %0d", beats);
    if (errors == 0 && beats > NUM_SAMPLES * NUM_CHAINS) $display("RESULT PASS fe model match");
    else $display("RESULT FAIL fe %0d errors, %0d beats", errors, beats);
    $finish;
  end

  initial begin
    #20ms;
    $display("RESULT FAIL fe time-out");
    $finish;
  end

endmodule
