class fgr_tx;
  // STF spectrum S(k) = s * (1+j), s from this table
  static int stf_sign[16] = '{0, -1, -1, 1, 1, 1, 1, 0, 0, 0, 1, -1, 1, -1, -1, 1};

  static function void uv(fgr_pkg::fgr_uv_e v, output real re, output real im);
    case (v)
      fgr_pkg::UV_P1: begin re = 1.0;  im = 0.0;  end
      fgr_pkg::UV_M1: begin re = -1.0; im = 0.0;  end
      fgr_pkg::UV_PJ: begin re = 0.0;  im = 1.0;  end
      default:        begin re = 0.0;  im = -1.0; end
    endcase
  endfunction

  static function int axis_bits(fgr_pkg::fgr_mod_e mod);
    return (mod == fgr_pkg::MOD_BPSK) ? 1 : fgr_pkg::bits_per_tone(mod) / 2;
  endfunction

  static function real norm(fgr_pkg::fgr_mod_e mod);
    case (mod)
      fgr_pkg::MOD_BPSK:  return 1.0;
      fgr_pkg::MOD_QPSK:  return 1.0 / $sqrt(2.0);
      fgr_pkg::MOD_QAM16: return 1.0 / $sqrt(10.0);
      fgr_pkg::MOD_QAM64: return 1.0 / $sqrt(42.0);
      default:            return 1.0 / $sqrt(170.0);
    endcase
  endfunction

  // Sign bit first, then the Gray code of the magnitude index, MSB first.
  static function int axis_level(int bits[], int first, int count);
    int gray, m, level;
    gray = 0;
    for (int i = 1; i < count; i++) gray = (gray << 1) | bits[first+i];
    m = gray;
    for (int shift = 1; shift < 16; shift = shift << 1) m = m ^ (m >> shift);
    level = 2 * m + 1;
    return (bits[first] != 0) ? -level : level;
  endfunction

  static function void map_tone(fgr_pkg::fgr_mod_e mod, int bits[], int first, output real re,
                                output real im);
    int b;
    b  = axis_bits(mod);
    re = axis_level(bits, first, b) * norm(mod);
    im = (mod == fgr_pkg::MOD_BPSK) ? 0.0 : axis_level(bits, first + b, b) * norm(mod);
  endfunction

  // Both tones of the faded pair, fade_db down.
  static function void fade(fgr_burst b, ref real spec_re[], ref real spec_im[]);
    real gain;
    gain = $pow(10.0, -b.fade_db / 20.0);
    spec_re[b.fade_tone] *= gain;
    spec_im[b.fade_tone] *= gain;
    spec_re[b.cfg.n() - b.fade_tone] *= gain;
    spec_im[b.cfg.n() - b.fade_tone] *= gain;
  endfunction

  // One OFDM symbol from its spectrum, prefix first.
  static function void symbol(fgr_burst b, ref real spec_re[], ref real spec_im[], input real scale);
    int nn, cp, base;
    nn = b.cfg.n();
    cp = b.cfg.cp;
    if (b.fade_tone >= 0) fade(b, spec_re, spec_im);
    fgr_math::fft(spec_re, spec_im, nn, 1);
    base = b.tx_re.size();
    b.tx_re = new[base + nn + cp](b.tx_re);
    b.tx_im = new[base + nn + cp](b.tx_im);
    for (int i = 0; i < nn + cp; i++) begin
      b.tx_re[base+i] = spec_re[(i + nn - cp) % nn] * scale;
      b.tx_im[base+i] = spec_im[(i + nn - cp) % nn] * scale;
    end
  endfunction

  // Fill the burst's bits and samples, with unit average power per sample.
  static function void build(fgr_burst b, fgr_rng rng);
    int  nn, bpt, used, stf_len;
    real scale, sre[], sim[], vre, vim;
    nn   = b.cfg.n();
    bpt  = fgr_pkg::bits_per_tone(b.mod);
    used = b.cfg.used_tones();
    b.tx_re = new[0];
    b.tx_im = new[0];

    // SHORT TRAINING
    stf_len = 16 * b.cfg.stf_reps;
    sre = new[16];
    sim = new[16];
    for (int k = 0; k < 16; k++) begin
      sre[k] = stf_sign[k];
      sim[k] = stf_sign[k];
    end
    fgr_math::fft(sre, sim, 16, 1);
    b.tx_re = new[stf_len];
    b.tx_im = new[stf_len];
    for (int i = 0; i < stf_len; i++) begin
      b.tx_re[i] = sre[i % 16] / $sqrt(24.0);
      b.tx_im[i] = sim[i % 16] / $sqrt(24.0);
    end

    // LONG TRAINING
    scale = 1.0 / $sqrt(real'(used));
    for (int t = 0; t < b.n_train; t++) begin
      sre = new[nn];
      sim = new[nn];
      for (int k = 0; k < nn; k++) begin
        sre[k] = 0.0;
        sim[k] = 0.0;
        if (b.cfg.kind[k] != fgr_pkg::TONE_NULL) begin
          uv(b.cfg.ltf[k], vre, vim);
          if (k > nn / 2 && (t % 2) == 1) begin
            vre = -vre;
            vim = -vim;
          end
          sre[k] = vre;
          sim[k] = vim;
        end
      end
      symbol(b, sre, sim, scale);
      if (t == 0) begin
        for (int i = 0; i < 64; i++) begin
          b.cfg.tap_re_neg[i] = b.tx_re[stf_len + b.cfg.cp + i] < 0.0;
          b.cfg.tap_im_neg[i] = b.tx_im[stf_len + b.cfg.cp + i] < 0.0;
        end
      end
    end

    // DATA
    b.bits = new[b.n_sym];
    for (int s = 0; s < b.n_sym; s++) begin
      int pos;
      b.bits[s] = new[b.cfg.data_tones() * bpt];
      foreach (b.bits[s][i]) b.bits[s][i] = rng.range(0, 1);
      sre = new[nn];
      sim = new[nn];
      pos = 0;
      for (int k = 0; k < nn; k++) begin
        sre[k] = 0.0;
        sim[k] = 0.0;
        case (b.cfg.kind[k])
          fgr_pkg::TONE_PILOT: begin
            uv(b.cfg.pilot[k], vre, vim);
            sre[k] = vre;
            sim[k] = vim;
          end
          fgr_pkg::TONE_DATA: begin
            map_tone(b.mod, b.bits[s], pos, vre, vim);
            sre[k] = vre;
            sim[k] = vim;
            pos += bpt;
          end
          default: ;
        endcase
      end
      symbol(b, sre, sim, scale);
    end
  endfunction
  // SAMPLING OFFSET
  // The received sample m is the transmitted signal at 1 + clock_ppm·1e-6 times m
  // transmitter samples after the burst start, read with a Kaiser-windowed sinc (the
  // windowed design in "Splitting the unit delay"). With 64 taps and beta 8.6 the kernel
  // is exact to below -80 dB up to 0.45 of the sample rate, and the used band ends at
  // 0.41. Samples outside the burst are zero.
  localparam int  RESAMPLE_TAPS = 64;
  localparam real KAISER_BETA   = 8.6;
  static real     i0_beta       = 0.0;    // bessel_i0(KAISER_BETA), formed once

  static function real bessel_i0(real x);
    real total, term;
    total = 1.0;
    term  = 1.0;
    for (int k = 1; k < 40; k++) begin
      term  = term * (x / (2.0 * k)) * (x / (2.0 * k));
      total += term;
      if (term < 1.0e-17 * total) break;
    end
    return total;
  endfunction

  // kernel weight at distance d from the sample point, for a kernel of taps samples
  static function real kernel(real d, int taps);
    real half, r, sinc;
    half = taps / 2.0;
    if (d <= -half || d > half) return 0.0;
    r    = d / half;
    sinc = (d == 0.0) ? 1.0 : $sin(fgr_math::PI * d) / (fgr_math::PI * d);
    if (i0_beta == 0.0) i0_beta = bessel_i0(KAISER_BETA);
    return sinc * bessel_i0(KAISER_BETA * $sqrt(1.0 - r * r)) / i0_beta;
  endfunction

  static function void interpolate(const ref real re[], const ref real im[], input real t,
                                   input int taps, output real yr, output real yi);
    int  base;
    real w;
    base = int'($floor(t));
    yr   = 0.0;
    yi   = 0.0;
    for (int i = base - taps / 2 + 1; i <= base + taps / 2; i++) begin
      if (i < 0 || i >= re.size()) continue;
      w  = kernel(t - i, taps);
      yr += w * re[i];
      yi += w * im[i];
    end
  endfunction

  // Resamples the burst and returns the error of the kernel in dB against one of 512
  // taps, over a stretch of up to 4096 samples inside the burst. The error lies almost
  // wholly between the used band and half the sample rate, where only null tones sit,
  // so in_band_db counts the used band (26/64 of the sample rate either side) alone.
  static function real resample(fgr_burst b, output real in_band_db);
    real ratio, src_re[], src_im[], yr, yi, rr, ri;
    real err_re[], err_im[], ref_re[], ref_im[], err_all, ref_all, err_in, ref_in;
    int  count, span, first;
    ratio  = 1.0 + b.clock_ppm * 1.0e-6;
    src_re = b.tx_re;
    src_im = b.tx_im;
    count  = int'($floor((src_re.size() - 1) / ratio)) + 1;
    b.tx_re = new[count];
    b.tx_im = new[count];
    for (int m = 0; m < count; m++) begin
      interpolate(src_re, src_im, m * ratio, RESAMPLE_TAPS, yr, yi);
      b.tx_re[m] = yr;
      b.tx_im[m] = yi;
    end

    // KERNEL ERROR
    span = 4096;
    while (span > 64 && span + 1024 > count) span = span / 2;
    first  = (count - span) / 2;
    err_re = new[span];
    err_im = new[span];
    ref_re = new[span];
    ref_im = new[span];
    for (int m = 0; m < span; m++) begin
      interpolate(src_re, src_im, (first + m) * ratio, 512, rr, ri);
      err_re[m] = b.tx_re[first + m] - rr;
      err_im[m] = b.tx_im[first + m] - ri;
      ref_re[m] = rr;
      ref_im[m] = ri;
    end
    fgr_math::fft(err_re, err_im, span, -1);
    fgr_math::fft(ref_re, ref_im, span, -1);
    err_all = 0.0;
    ref_all = 0.0;
    err_in  = 0.0;
    ref_in  = 0.0;
    for (int f = 0; f < span; f++) begin
      real e2, r2;
      e2 = err_re[f] ** 2 + err_im[f] ** 2;
      r2 = ref_re[f] ** 2 + ref_im[f] ** 2;
      err_all += e2;
      ref_all += r2;
      if (f * 64 <= 26 * span || (span - f) * 64 <= 26 * span) begin
        err_in += e2;
        ref_in += r2;
      end
    end
    in_band_db = fgr_math::db10(err_in / ref_in);
    return fgr_math::db10(err_all / ref_all);
  endfunction

  // CARRIER STEP
  // Turns the burst from sample step_at on, with the phase continuous at the step.
  static function void carrier_step(fgr_burst b);
    real ph, cr, ci, xr, xi;
    if (b.step_at < 0) return;
    for (int i = b.step_at; i < b.tx_re.size(); i++) begin
      ph = 2.0 * fgr_math::PI * b.step_hz * (i - b.step_at) / 20.0e6;
      cr = $cos(ph);
      ci = $sin(ph);
      xr = b.tx_re[i];
      xi = b.tx_im[i];
      b.tx_re[i] = xr * cr - xi * ci;
      b.tx_im[i] = xr * ci + xi * cr;
    end
  endfunction
endclass
