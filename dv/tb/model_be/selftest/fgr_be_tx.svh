`ifndef FGR_BE_TX_SVH
`define FGR_BE_TX_SVH

class fgr_be_tx;

  int                  log2n;
  int                  n;
  int                  backoff;
  real                 rms;         // time-domain RMS in LSBs
  real                 noise_rms;   // per component, LSBs
  fgr_pkg::fgr_mod_e   mod;
  fgr_pkg::fgr_tmap_t  tmap[512];
  real                 gain_re[4];
  real                 gain_im[4];
  real                 alpha_re[4];
  real                 alpha_im[4];
  real                 beta_re[4];
  real                 beta_im[4];
  real                 rot_per_sample;   // residual frequency, rad per sample

  // data bits of the last data symbol, per tone
  bit                  tone_bits[512][$];

  longint unsigned     rng_state;

  // ADC samples of the last written burst, per chain
  int                  adc_re[4][$];
  int                  adc_im[4][$];

  function new(int log2n_in, fgr_pkg::fgr_mod_e mod_in, int backoff_in);
    log2n = log2n_in;
    n = 1 << log2n;
    mod = mod_in;
    backoff = backoff_in;
    rms = 2048.0;
    noise_rms = 0.0;
    rot_per_sample = 0.0;
    for (int c = 0; c < 4; c++) begin
      gain_re[c] = 1.0;
      gain_im[c] = 0.0;
      alpha_re[c] = 1.0;
      alpha_im[c] = 0.0;
      beta_re[c] = 0.0;
      beta_im[c] = 0.0;
    end
  endfunction

  // RANDOM NUMBERS
  // A private generator keeps every burst reproducible from the seed given to reseed().
  function void reseed(longint unsigned seed);
    rng_state = seed * 64'd2862933555777941757 + 64'd3037000493;
  endfunction

  function int unsigned draw();
    rng_state = rng_state * 64'd6364136223846793005 + 64'd1442695040888963407;
    return rng_state[63:32];
  endfunction

  function real gauss();
    real u1 = (real'(draw() % 1000000) + 0.5) / 1000000.0;
    real u2 = real'(draw() % 1000000) / 1000000.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.14159265358979323846 * u2);
  endfunction

  // TONE MAP
  // Pilots every 8 tones from 4, nulls at DC, N/2 and a guard band of N/8 each side.
  // With skew the negative-side pilots move one tone out and tones 3 and 11 are null,
  // so that data tones have pilot and null mirrors.
  function void default_map(bit skew = 1'b0);
    int guard = n / 8;
    for (int k = 0; k < 512; k++) begin
      int distance = k < n / 2 ? k : n - k;
      tmap[k].kind  = fgr_pkg::TONE_NULL;
      tmap[k].pilot = fgr_pkg::UV_P1;
      tmap[k].ltf   = fgr_pkg::fgr_uv_e'(draw() % 4);
      if (k >= n || k == 0 || k == n / 2 || distance > n / 2 - guard) continue;
      if (skew && (k == 3 || k == 11)) continue;
      if ((!skew || k < n / 2) ? distance % 8 == 4 : distance % 8 == 5) begin
        tmap[k].kind  = fgr_pkg::TONE_PILOT;
        tmap[k].pilot = fgr_pkg::fgr_uv_e'(draw() % 2);
      end else tmap[k].kind = fgr_pkg::TONE_DATA;
    end
  endfunction

  // FREQUENCY-DOMAIN SYMBOLS
  function void training_symbol(int t, ref real xre[], ref real xim[]);
    xre = new[n];
    xim = new[n];
    for (int k = 0; k < n; k++) begin
      int vr;
      int vi;
      int sign_cover = (k > n / 2 && t % 2 == 1) ? -1 : 1;
      xre[k] = 0.0;
      xim[k] = 0.0;
      if (tmap[k].kind == fgr_pkg::TONE_NULL) continue;
      fgr_be_util::uv_to_cplx(tmap[k].ltf, vr, vi);
      xre[k] = real'(sign_cover * vr);
      xim[k] = real'(sign_cover * vi);
    end
  endfunction

  function void data_symbol(ref real xre[], ref real xim[]);
    int axis_bits = fgr_be_util::axis_bit_count(mod);
    int levels = 1 << (axis_bits - 1);
    real norm = fgr_be_util::qam_norm(mod);
    xre = new[n];
    xim = new[n];
    for (int k = 0; k < n; k++) begin
      xre[k] = 0.0;
      xim[k] = 0.0;
      tone_bits[k].delete();
      if (tmap[k].kind == fgr_pkg::TONE_PILOT) begin
        int vr;
        int vi;
        fgr_be_util::uv_to_cplx(tmap[k].pilot, vr, vi);
        xre[k] = real'(vr);
        xim[k] = real'(vi);
      end else if (tmap[k].kind == fgr_pkg::TONE_DATA) begin
        int m_i = draw() % levels;
        int m_q = draw() % levels;
        bit neg_i = 1'(draw() % 2);
        bit neg_q = 1'(draw() % 2);
        fgr_be_util::axis_bits(axis_bits, neg_i, m_i, tone_bits[k]);
        xre[k] = norm * (neg_i ? -1.0 : 1.0) * real'(2 * m_i + 1);
        if (mod != fgr_pkg::MOD_BPSK) begin
          fgr_be_util::axis_bits(axis_bits, neg_q, m_q, tone_bits[k]);
          xim[k] = norm * (neg_q ? -1.0 : 1.0) * real'(2 * m_q + 1);
        end
      end
    end
  endfunction

  // RECEIVED WINDOW
  // Symbol s of the burst starts its prefix at s*(n+cp); the window begins backoff samples early.
  function void window(ref real xre[], ref real xim[], input int chain, input int start_sample,
                       ref int re[4][512], ref int im[4][512]);
    real tre[];
    real tim[];
    real scale;
    int used = 0;
    tre = new[n];
    tim = new[n];
    for (int k = 0; k < n; k++) begin
      tre[k] = xre[k];
      tim[k] = xim[k];
      if (tmap[k].kind != fgr_pkg::TONE_NULL) used++;
    end
    fgr_be_util::fft_real(log2n, 1'b1, tre, tim);
    scale = rms / $sqrt(real'(used));
    for (int i = 0; i < n; i++) begin
      int src = (i - backoff + n) % n;
      real sr = tre[src] * scale;
      real si = tim[src] * scale;
      real hr = sr * gain_re[chain] - si * gain_im[chain];
      real hi = sr * gain_im[chain] + si * gain_re[chain];
      real ir = alpha_re[chain] * hr - alpha_im[chain] * hi + beta_re[chain] * hr + beta_im[chain] * hi;
      real ii = alpha_re[chain] * hi + alpha_im[chain] * hr + beta_im[chain] * hr - beta_re[chain] * hi;
      real ph = rot_per_sample * real'(start_sample + i);
      real rr = ir * $cos(ph) - ii * $sin(ph);
      real ri = ir * $sin(ph) + ii * $cos(ph);
      rr += noise_rms * gauss();
      ri += noise_rms * gauss();
      re[chain][i] = int'(fgr_be_util::sat(longint'($rtoi(rr + (rr < 0 ? -0.5 : 0.5))), 16));
      im[chain][i] = int'(fgr_be_util::sat(longint'($rtoi(ri + (ri < 0 ? -0.5 : 0.5))), 16));
    end
  endfunction

  // WHOLE BURST AS ADC SAMPLES
  // STF, training and data with prefixes, flat gain, imbalance and noise, written as a dump.
  function void write_burst(fgr_be_dump dump, int chains, int cp, int stf_reps, int n_train,
                            int n_sym, int lead_in, real adc_rms);
    real   stf_s[16][2] = '{'{0, 0}, '{-1, -1}, '{-1, -1}, '{1, 1}, '{1, 1}, '{1, 1}, '{1, 1},
                            '{0, 0}, '{0, 0}, '{0, 0}, '{1, 1}, '{-1, -1}, '{1, 1}, '{-1, -1},
                            '{-1, -1}, '{1, 1}};
    real   sre[$];
    real   sim[$];
    real   xre[];
    real   xim[];
    real   fre[];
    real   fim[];
    real   body_scale;
    int    used = 0;
    real   power = 0.0;

    for (int k = 0; k < n; k++) if (tmap[k].kind != fgr_pkg::TONE_NULL) used++;
    body_scale = adc_rms / $sqrt(real'(used));
    for (int i = 0; i < lead_in; i++) begin
      sre.push_back(0.0);
      sim.push_back(0.0);
    end

    // short training at the data power
    fre = new[16];
    fim = new[16];
    for (int k = 0; k < 16; k++) begin
      fre[k] = stf_s[k][0];
      fim[k] = stf_s[k][1];
    end
    fgr_be_util::fft_real(4, 1'b1, fre, fim);
    for (int i = 0; i < 16; i++) power += fre[i] * fre[i] + fim[i] * fim[i];
    for (int rep = 0; rep < stf_reps; rep++)
      for (int i = 0; i < 16; i++) begin
        sre.push_back(fre[i] * adc_rms / $sqrt(power / 16.0));
        sim.push_back(fim[i] * adc_rms / $sqrt(power / 16.0));
      end

    // training and data symbols with their prefixes
    for (int s = 0; s < n_train + n_sym; s++) begin
      if (s < n_train) training_symbol(s, xre, xim);
      else begin
        data_symbol(xre, xim);
        for (int k = 0; k < n; k++)
          if (tmap[k].kind == fgr_pkg::TONE_DATA) dump.tx(s - n_train, k, xre[k], xim[k]);
      end
      fre = new[n];
      fim = new[n];
      for (int k = 0; k < n; k++) begin
        fre[k] = xre[k];
        fim[k] = xim[k];
      end
      fgr_be_util::fft_real(log2n, 1'b1, fre, fim);
      for (int i = n - cp; i < n; i++) begin
        sre.push_back(fre[i] * body_scale);
        sim.push_back(fim[i] * body_scale);
      end
      for (int i = 0; i < n; i++) begin
        sre.push_back(fre[i] * body_scale);
        sim.push_back(fim[i] * body_scale);
      end
    end
    for (int i = 0; i < 64; i++) begin
      sre.push_back(0.0);
      sim.push_back(0.0);
    end

    // chains, truth for the ideal receiver
    dump.truth_scalar("cfo_hz", 0.0);
    dump.truth_scalar("txscale", body_scale * real'(n));
    for (int c = 0; c < chains; c++) begin
      dump.truth_chain("alpha", c, alpha_re[c], alpha_im[c]);
      dump.truth_chain("beta", c, beta_re[c], beta_im[c]);
      dump.tap(c, 0, gain_re[c], gain_im[c]);
      dump.noise_var(c, 2.0 * noise_rms * noise_rms);
    end
    for (int c = 0; c < 4; c++) begin
      adc_re[c].delete();
      adc_im[c].delete();
    end
    foreach (sre[i]) begin
      for (int c = 0; c < chains; c++) begin
        real hr = sre[i] * gain_re[c] - sim[i] * gain_im[c] + noise_rms * gauss();
        real hi = sre[i] * gain_im[c] + sim[i] * gain_re[c] + noise_rms * gauss();
        real ir = alpha_re[c] * hr - alpha_im[c] * hi + beta_re[c] * hr + beta_im[c] * hi;
        real ii = alpha_re[c] * hi + alpha_im[c] * hr + beta_im[c] * hr - beta_re[c] * hi;
        adc_re[c].push_back(int'(fgr_be_util::sat(longint'($rtoi($floor(ir + 0.5))), 12)));
        adc_im[c].push_back(int'(fgr_be_util::sat(longint'($rtoi($floor(ii + 0.5))), 12)));
        dump.rx(longint'(i), c, adc_re[c][i], adc_im[c][i]);
      end
    end
  endfunction

endclass

`endif
