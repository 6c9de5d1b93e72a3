class fgr_scene;
  localparam real FS = 20.0e6;

  int  length;
  real noise_rms   = 4.0;            // background noise per component, ADC steps
  real amp_db[4];                    // IQ amplitude imbalance
  real phase_deg[4];                 // IQ phase imbalance
  real dc_re[4];
  real dc_im[4];
  real agc_step_db = 1.0;            // RF gain per AGC code step
  int  agc_code0   = 64;

  // CW INTERFERERS
  real cw_amp[$];                    // amplitude in ADC steps before the AGC gain
  real cw_hz[$];
  int  cw_start[$];
  int  cw_stop[$];                   // first sample without the tone
  real cw_phase[$];                  // start phase, four chains per tone

  // baseband before the receiver's own impairments
  real sig_re[4][];
  real sig_im[4][];
  int  agc[4][];

  // ADC OUTPUT
  int  adc_i[4][];
  int  adc_q[4][];
  int  clipped[4];

  function new(int len);
    length = len;
    for (int c = 0; c < 4; c++) begin
      sig_re[c]    = new[len];
      sig_im[c]    = new[len];
      agc[c]       = new[len];
      adc_i[c]     = new[len];
      adc_q[c]     = new[len];
      amp_db[c]    = 0.0;
      phase_deg[c] = 0.0;
      dc_re[c]     = 0.0;
      dc_im[c]     = 0.0;
      foreach (agc[c][n]) agc[c][n] = agc_code0;
    end
  endfunction

  // alpha and beta of the reference thesis on IQ imbalance in OFDM receivers, section 3.2
  function void alpha_beta(int c, output real a_re, output real a_im, output real b_re,
                           output real b_im);
    real g, th;
    g    = $pow(10.0, amp_db[c] / 20.0);
    th   = phase_deg[c] * fgr_math::PI / 180.0;
    a_re = (1.0 + g * $cos(th)) / 2.0;
    a_im = -g * $sin(th) / 2.0;
    b_re = (1.0 - g * $cos(th)) / 2.0;
    b_im = -g * $sin(th) / 2.0;
  endfunction

  // Image rejection of a chain after a corrector y + w conj(y), in dB.
  function real image_rejection(int c, real w_re, real w_im);
    real a_re, a_im, b_re, b_im, want_re, want_im, img_re, img_im;
    alpha_beta(c, a_re, a_im, b_re, b_im);
    want_re = a_re + (w_re * b_re + w_im * b_im);
    want_im = a_im + (w_im * b_re - w_re * b_im);
    img_re  = b_re + (w_re * a_re + w_im * a_im);
    img_im  = b_im + (w_im * a_re - w_re * a_im);
    return fgr_math::db10((want_re ** 2 + want_im ** 2) / (img_re ** 2 + img_im ** 2 + 1.0e-30));
  endfunction

  // Burst through its channel with CFO and noise at its SNR, on every chain.
  function void add_burst(fgr_burst b, fgr_rng rng);
    int  len;
    real ph, cr, ci, xr, xi, nstd;
    len  = (b.cut < 0) ? b.tx_re.size() : b.cut;
    nstd = b.rms * $pow(10.0, -b.snr_db / 20.0) / $sqrt(2.0);
    for (int c = 0; c < 4; c++) begin
      for (int i = 0; i < len; i++) begin
        int n;
        n = b.start + i;
        if (n >= length) break;
        xr = 0.0;
        xi = 0.0;
        for (int t = 0; t < 4; t++) begin
          if (i - t < 0) continue;
          xr += b.tx_re[i-t] * b.h_re[c][t] - b.tx_im[i-t] * b.h_im[c][t];
          xi += b.tx_re[i-t] * b.h_im[c][t] + b.tx_im[i-t] * b.h_re[c][t];
        end
        ph = 2.0 * fgr_math::PI * b.cfo_hz * n / FS;
        cr = $cos(ph);
        ci = $sin(ph);
        sig_re[c][n] += b.rms * (xr * cr - xi * ci);
        sig_im[c][n] += b.rms * (xr * ci + xi * cr);
        if (b.snr_db < 200.0) begin
          sig_re[c][n] += nstd * rng.gauss();
          sig_im[c][n] += nstd * rng.gauss();
        end
      end
    end
  endfunction

  // As add_burst, with the taps of each sample from the burst's drift.
  function void add_drifting_burst(fgr_burst b, fgr_rng rng);
    int  len;
    real ph, cr, ci, xr, xi, nstd;
    real tap_re[4][4];
    real tap_im[4][4];
    len  = (b.cut < 0) ? b.tx_re.size() : b.cut;
    nstd = b.rms * $pow(10.0, -b.snr_db / 20.0) / $sqrt(2.0);
    for (int i = 0; i < len; i++) begin
      int n;
      n = b.start + i;
      if (n >= length) break;
      b.taps_at(i, tap_re, tap_im);
      ph = 2.0 * fgr_math::PI * b.cfo_hz * n / FS;
      cr = $cos(ph);
      ci = $sin(ph);
      for (int c = 0; c < 4; c++) begin
        xr = 0.0;
        xi = 0.0;
        for (int t = 0; t < 4; t++) begin
          if (i - t < 0) continue;
          xr += b.tx_re[i-t] * tap_re[c][t] - b.tx_im[i-t] * tap_im[c][t];
          xi += b.tx_re[i-t] * tap_im[c][t] + b.tx_im[i-t] * tap_re[c][t];
        end
        sig_re[c][n] += b.rms * (xr * cr - xi * ci);
        sig_im[c][n] += b.rms * (xr * ci + xi * cr);
        if (b.snr_db < 200.0) begin
          sig_re[c][n] += nstd * rng.gauss();
          sig_im[c][n] += nstd * rng.gauss();
        end
      end
    end
  endfunction

  // A gain step on one chain from sample n on.
  function void gain_step(int c, int n, int code);
    for (int i = n; i < length; i++) agc[c][i] = code;
  endfunction

  // The same step, by delta codes from the gain held at sample n.
  function void gain_step_by(int c, int n, int delta);
    gain_step(c, n, agc[c][n] + delta);
  endfunction

  // A tone over samples start to stop - 1, on every chain with its own phase.
  function void add_cw(real amp, real hz, int start, int stop, fgr_rng rng);
    cw_amp.push_back(amp);
    cw_hz.push_back(hz);
    cw_start.push_back(start);
    cw_stop.push_back(stop);
    for (int c = 0; c < 4; c++) cw_phase.push_back(2.0 * fgr_math::PI * rng.uniform());
  endfunction

  // Noise, interferer, imbalance, AGC gain, DC offset, then 12-bit rounding and clipping.
  function void convert(fgr_rng rng);
    real a_re, a_im, b_re, b_im, xr, xi, yr, yi, g;
    for (int c = 0; c < 4; c++) begin
      alpha_beta(c, a_re, a_im, b_re, b_im);
      clipped[c] = 0;
      for (int n = 0; n < length; n++) begin
        xr = sig_re[c][n] + noise_rms * rng.gauss();
        xi = sig_im[c][n] + noise_rms * rng.gauss();
        foreach (cw_amp[i]) begin
          if (n < cw_start[i] || n >= cw_stop[i]) continue;
          xr += cw_amp[i] * $cos(2.0 * fgr_math::PI * cw_hz[i] * n / FS + cw_phase[4*i+c]);
          xi += cw_amp[i] * $sin(2.0 * fgr_math::PI * cw_hz[i] * n / FS + cw_phase[4*i+c]);
        end
        yr = a_re * xr - a_im * xi + b_re * xr + b_im * xi;
        yi = a_re * xi + a_im * xr + b_im * xr - b_re * xi;
        g  = $pow(10.0, (agc[c][n] - agc_code0) * agc_step_db / 20.0);
        yr = yr * g + dc_re[c];
        yi = yi * g + dc_im[c];
        adc_i[c][n] = fgr_math::round_int(yr);
        adc_q[c][n] = fgr_math::round_int(yi);
        if (adc_i[c][n] > 2047 || adc_i[c][n] < -2048 || adc_q[c][n] > 2047 || adc_q[c][n] < -2048)
          clipped[c]++;
        adc_i[c][n] = fgr_math::sat(adc_i[c][n], -2048, 2047);
        adc_q[c][n] = fgr_math::sat(adc_q[c][n], -2048, 2047);
      end
    end
  endfunction
endclass
