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
endclass
