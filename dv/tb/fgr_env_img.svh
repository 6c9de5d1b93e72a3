  // IMAGE REJECTION AFTER TRAINING

  localparam int IMG_SPREAD = 3;          // image regressors on each side of the mirror
  localparam int IMG_TERMS  = 2 * IMG_SPREAD + 2;
  localparam int IMG_CFOS   = 8;

  // Transmitted point of tone k in data symbol s: QAM on data tones, the tone-map value on
  // pilots, zero on nulls.
  function void img_sent(fgr_burst b, int s, int k, output real re, output real im);
    re = 0.0;
    im = 0.0;
    if (b.cfg.kind[k] == fgr_pkg::TONE_DATA) be_sent(b, s, k, re, im);
    else if (b.cfg.kind[k] == fgr_pkg::TONE_PILOT) fgr_tx::uv(b.cfg.pilot[k], re, im);
  endfunction

  // X(k) first, then conj(X(N-k+j)) for j = -IMG_SPREAD .. IMG_SPREAD.
  static function void img_regressors(int nn, int k, const ref real x_re[512],
                                      const ref real x_im[512], output real u_re[IMG_TERMS],
                                      output real u_im[IMG_TERMS]);
    u_re[0] = x_re[k];
    u_im[0] = x_im[k];
    for (int j = -IMG_SPREAD; j <= IMG_SPREAD; j++) begin
      int m;
      m = ((nn - k + j) % nn + nn) % nn;
      u_re[j + IMG_SPREAD + 1] = x_re[m];
      u_im[j + IMG_SPREAD + 1] = -x_im[m];
    end
  endfunction

  // Solves the complex system a·x = r in place by Gauss-Jordan elimination with partial
  // pivoting, and leaves the inverse of a in inv, whose diagonal gives the noise of each x.
  static function bit img_solve(ref real a_re[IMG_TERMS][IMG_TERMS],
                                ref real a_im[IMG_TERMS][IMG_TERMS], ref real r_re[IMG_TERMS],
                                ref real r_im[IMG_TERMS], ref real inv_re[IMG_TERMS][IMG_TERMS],
                                ref real inv_im[IMG_TERMS][IMG_TERMS]);
    for (int i = 0; i < IMG_TERMS; i++)
      for (int j = 0; j < IMG_TERMS; j++) begin
        inv_re[i][j] = i == j ? 1.0 : 0.0;
        inv_im[i][j] = 0.0;
      end
    for (int col = 0; col < IMG_TERMS; col++) begin
      int  pivot;
      real best, p_re, p_im, swap;
      pivot = col;
      best  = 0.0;
      for (int row = col; row < IMG_TERMS; row++)
        if (a_re[row][col] ** 2 + a_im[row][col] ** 2 > best) begin
          best  = a_re[row][col] ** 2 + a_im[row][col] ** 2;
          pivot = row;
        end
      if (best <= 0.0) return 0;
      for (int j = 0; j < IMG_TERMS; j++) begin
        swap = a_re[col][j]; a_re[col][j] = a_re[pivot][j]; a_re[pivot][j] = swap;
        swap = a_im[col][j]; a_im[col][j] = a_im[pivot][j]; a_im[pivot][j] = swap;
        swap = inv_re[col][j]; inv_re[col][j] = inv_re[pivot][j]; inv_re[pivot][j] = swap;
        swap = inv_im[col][j]; inv_im[col][j] = inv_im[pivot][j]; inv_im[pivot][j] = swap;
      end
      swap = r_re[col]; r_re[col] = r_re[pivot]; r_re[pivot] = swap;
      swap = r_im[col]; r_im[col] = r_im[pivot]; r_im[pivot] = swap;

      // normalize the pivot row, then clear the column elsewhere
      p_re = a_re[col][col] / best;
      p_im = -a_im[col][col] / best;
      for (int j = 0; j < IMG_TERMS; j++) begin
        swap         = a_re[col][j] * p_re - a_im[col][j] * p_im;
        a_im[col][j] = a_re[col][j] * p_im + a_im[col][j] * p_re;
        a_re[col][j] = swap;
        swap           = inv_re[col][j] * p_re - inv_im[col][j] * p_im;
        inv_im[col][j] = inv_re[col][j] * p_im + inv_im[col][j] * p_re;
        inv_re[col][j] = swap;
      end
      swap      = r_re[col] * p_re - r_im[col] * p_im;
      r_im[col] = r_re[col] * p_im + r_im[col] * p_re;
      r_re[col] = swap;
      for (int row = 0; row < IMG_TERMS; row++) begin
        real f_re, f_im;
        if (row == col) continue;
        f_re = a_re[row][col];
        f_im = a_im[row][col];
        for (int j = 0; j < IMG_TERMS; j++) begin
          a_re[row][j]   -= f_re * a_re[col][j] - f_im * a_im[col][j];
          a_im[row][j]   -= f_re * a_im[col][j] + f_im * a_re[col][j];
          inv_re[row][j] -= f_re * inv_re[col][j] - f_im * inv_im[col][j];
          inv_im[row][j] -= f_re * inv_im[col][j] + f_im * inv_re[col][j];
        end
        r_re[row] -= f_re * r_re[col] - f_im * r_im[col];
        r_im[row] -= f_re * r_im[col] + f_im * r_re[col];
      end
    end
    return 1;
  endfunction

  // Image of data symbol s of burst index in the model's equalized tones (Q2.13). The
  // derotator shifts the image by 2f against its mirror, so under a CFO most of it lands on
  // the neighbouring mirror tones, and the fit is
  //   x(k) = g·X(k) + sum of e_j·conj(X(N-k+j)),  j = -IMG_SPREAD .. IMG_SPREAD,
  // over every data tone. At 200 kHz and N = 64 these seven terms hold 96 % of the image.
  // Returns |g|², the sum of |e_j|² and its noise share.
  function void img_fit(int index, int s, output real gain_power, output real image_power,
                        output real noise_part);
    fgr_burst b;
    int       tones, nn, count;
    real      x_re[512], x_im[512], y_re[512], y_im[512];
    bit       have[512];
    real      a_re[IMG_TERMS][IMG_TERMS], a_im[IMG_TERMS][IMG_TERMS];
    real      inv_re[IMG_TERMS][IMG_TERMS], inv_im[IMG_TERMS][IMG_TERMS];
    real      r_re[IMG_TERMS], r_im[IMG_TERMS];
    real      resid, variance;
    b     = desc[index];
    tones = b.cfg.data_tones();
    nn    = b.cfg.n();
    foreach (have[k]) have[k] = 0;
    for (int k = 0; k < nn; k++) img_sent(b, s, k, x_re[k], x_im[k]);
    for (int j = s * tones; j < (s + 1) * tones && j < model.all[index].be.eq_tone_q.size(); j++) begin
      int k;
      k = int'(model.all[index].exp.llr[j].tone);
      y_re[k] = real'(model.all[index].be.eq_tone_q[j].re) / 8192.0;
      y_im[k] = real'(model.all[index].be.eq_tone_q[j].im) / 8192.0;
      have[k] = 1;
    end

    // NORMAL EQUATIONS
    a_re = '{default: 0.0};
    a_im = '{default: 0.0};
    r_re = '{default: 0.0};
    r_im = '{default: 0.0};
    count = 0;
    for (int k = 1; k < nn; k++) begin
      real u_re[IMG_TERMS], u_im[IMG_TERMS];
      if (!have[k]) continue;
      img_regressors(nn, k, x_re, x_im, u_re, u_im);
      for (int i = 0; i < IMG_TERMS; i++) begin
        r_re[i] += u_re[i] * y_re[k] + u_im[i] * y_im[k];
        r_im[i] += u_re[i] * y_im[k] - u_im[i] * y_re[k];
        for (int j = 0; j < IMG_TERMS; j++) begin
          a_re[i][j] += u_re[i] * u_re[j] + u_im[i] * u_im[j];
          a_im[i][j] += u_re[i] * u_im[j] - u_im[i] * u_re[j];
        end
      end
      count++;
    end
    gain_power  = 0.0;
    image_power = 0.0;
    noise_part  = 0.0;
    if (count < 4 * IMG_TERMS || !img_solve(a_re, a_im, r_re, r_im, inv_re, inv_im)) return;

    // RESIDUAL AND NOISE SHARES
    resid = 0.0;
    for (int k = 1; k < nn; k++) begin
      real u_re[IMG_TERMS], u_im[IMG_TERMS], e_re, e_im;
      if (!have[k]) continue;
      img_regressors(nn, k, x_re, x_im, u_re, u_im);
      e_re = y_re[k];
      e_im = y_im[k];
      for (int i = 0; i < IMG_TERMS; i++) begin
        e_re -= r_re[i] * u_re[i] - r_im[i] * u_im[i];
        e_im -= r_re[i] * u_im[i] + r_im[i] * u_re[i];
      end
      resid += e_re ** 2 + e_im ** 2;
    end
    variance   = resid / real'(count - IMG_TERMS);
    gain_power = r_re[0] ** 2 + r_im[0] ** 2;
    for (int i = 1; i < IMG_TERMS; i++) begin
      image_power += r_re[i] ** 2 + r_im[i] ** 2;
      noise_part  += variance * inv_re[i][i];
    end
  endfunction

  // Image of data symbols first to last of burst index, fitted over all of them at once.
  // The image that the derotator leaves turns by -4π·f·(N + cp)/fs per symbol against the
  // wanted term, so the regressors of symbol s are turned by s times that angle and one set
  // of seven image terms holds the whole burst. The wanted term is (g(s) + t(s)·k)·c(k)·X(k):
  // g(s) and t(s) take the common phase and the ramp that the pilot loop leaves on each
  // symbol, and c(k) the error of each tone's own coefficients, which is the same in every
  // symbol. Both would otherwise count as noise. The three are fitted in turn. Returns the
  // mean |g·c|², the sum of |e_j|² and its noise share.
  function void img_fit_burst(int index, int first, int last, output real gain_power,
                              output real image_power, output real noise_part);
    fgr_burst b;
    int       tones, nn, symbols, count, used;
    real      x_re[], x_im[], y_re[], y_im[], turn_re[], turn_im[], g_re[], g_im[], t_re[], t_im[];
    real      c_re[512], c_im[512];
    bit       have[];
    real      a_re[IMG_TERMS][IMG_TERMS], a_im[IMG_TERMS][IMG_TERMS];
    real      inv_re[IMG_TERMS][IMG_TERMS], inv_im[IMG_TERMS][IMG_TERMS];
    real      r_re[IMG_TERMS], r_im[IMG_TERMS], e_re[IMG_TERMS], e_im[IMG_TERMS];
    real      zero[IMG_TERMS];
    real      resid, variance;
    b       = desc[index];
    tones   = b.cfg.data_tones();
    nn      = b.cfg.n();
    symbols = last - first + 1;
    gain_power  = 0.0;
    image_power = 0.0;
    noise_part  = 0.0;
    if (symbols < 2) return;
    x_re = new[symbols * 512];
    x_im = new[symbols * 512];
    y_re = new[symbols * 512];
    y_im = new[symbols * 512];
    have = new[symbols * 512];
    turn_re = new[symbols];
    turn_im = new[symbols];
    g_re = new[symbols];
    g_im = new[symbols];
    t_re = new[symbols];
    t_im = new[symbols];
    foreach (have[i]) have[i] = 0;
    for (int s = 0; s < symbols; s++) begin
      real angle;
      angle = -4.0 * fgr_math::PI * b.cfo_hz * real'(nn + b.cfg.cp) * real'(first + s)
              / fgr_scene::FS;
      turn_re[s] = $cos(angle);
      turn_im[s] = $sin(angle);
      g_re[s] = 1.0;
      g_im[s] = 0.0;
      t_re[s] = 0.0;
      t_im[s] = 0.0;
      for (int k = 0; k < nn; k++) img_sent(b, first + s, k, x_re[s*512+k], x_im[s*512+k]);
    end
    for (int j = first * tones; j < (last + 1) * tones && j < model.all[index].be.eq_tone_q.size();
         j++) begin
      int s, k;
      s = j / tones - first;
      k = int'(model.all[index].exp.llr[j].tone);
      y_re[s*512+k] = real'(model.all[index].be.eq_tone_q[j].re) / 8192.0;
      y_im[s*512+k] = real'(model.all[index].be.eq_tone_q[j].im) / 8192.0;
      have[s*512+k] = 1;
    end
    used = 0;
    for (int k = 0; k < nn; k++) begin
      c_re[k] = 1.0;
      c_im[k] = 0.0;
      for (int s = 0; s < symbols; s++)
        if (have[s*512+k]) begin
          used++;
          break;
        end
    end
    e_re = '{default: 0.0};
    e_im = '{default: 0.0};
    zero = '{default: 0.0};

    for (int pass = 0; pass < 4; pass++) begin
      // GAIN AND PHASE SLOPE PER SYMBOL
      for (int s = 0; s < symbols; s++) begin
        real m00, m01_re, m01_im, m11, p0_re, p0_im, p1_re, p1_im, det;
        m00 = 0.0; m01_re = 0.0; m01_im = 0.0; m11 = 0.0;
        p0_re = 0.0; p0_im = 0.0; p1_re = 0.0; p1_im = 0.0;
        for (int k = 1; k < nn; k++) begin
          real z_re, z_im, v_re, v_im, ks;
          if (!have[s*512+k]) continue;
          ks = real'(k > nn / 2 ? k - nn : k);
          img_residual(s, k, nn, x_re, x_im, y_re, y_im, turn_re[s], turn_im[s], 0.0, 0.0, e_re,
                       e_im, z_re, z_im);
          v_re = c_re[k] * x_re[s*512+k] - c_im[k] * x_im[s*512+k];
          v_im = c_re[k] * x_im[s*512+k] + c_im[k] * x_re[s*512+k];
          m00   += v_re ** 2 + v_im ** 2;
          m01_re += ks * (v_re ** 2 + v_im ** 2);
          m11   += ks * ks * (v_re ** 2 + v_im ** 2);
          p0_re += v_re * z_re + v_im * z_im;
          p0_im += v_re * z_im - v_im * z_re;
          p1_re += ks * (v_re * z_re + v_im * z_im);
          p1_im += ks * (v_re * z_im - v_im * z_re);
        end
        det = m00 * m11 - m01_re * m01_re;
        if (det > 0.0) begin
          g_re[s] = (m11 * p0_re - m01_re * p1_re) / det;
          g_im[s] = (m11 * p0_im - m01_re * p1_im) / det;
          t_re[s] = (m00 * p1_re - m01_re * p0_re) / det;
          t_im[s] = (m00 * p1_im - m01_re * p0_im) / det;
        end
      end

      // GAIN PER TONE
      for (int k = 1; k < nn; k++) begin
        real num_re, num_im, den;
        num_re = 0.0;
        num_im = 0.0;
        den    = 0.0;
        for (int s = 0; s < symbols; s++) begin
          real z_re, z_im, v_re, v_im, h_re, h_im;
          if (!have[s*512+k]) continue;
          img_residual(s, k, nn, x_re, x_im, y_re, y_im, turn_re[s], turn_im[s], 0.0, 0.0, e_re,
                       e_im, z_re, z_im);
          img_symbol_gain(s, k, nn, g_re, g_im, t_re, t_im, h_re, h_im);
          v_re = h_re * x_re[s*512+k] - h_im * x_im[s*512+k];
          v_im = h_re * x_im[s*512+k] + h_im * x_re[s*512+k];
          num_re += v_re * z_re + v_im * z_im;
          num_im += v_re * z_im - v_im * z_re;
          den    += v_re ** 2 + v_im ** 2;
        end
        if (den > 0.0) begin
          c_re[k] = num_re / den;
          c_im[k] = num_im / den;
        end
      end

      // IMAGE TERMS
      a_re  = '{default: 0.0};
      a_im  = '{default: 0.0};
      r_re  = '{default: 0.0};
      r_im  = '{default: 0.0};
      count = 0;
      for (int s = 0; s < symbols; s++)
        for (int k = 1; k < nn; k++) begin
          real u_re[IMG_TERMS], u_im[IMG_TERMS], w_re, w_im, h_re, h_im, f_re, f_im;
          if (!have[s*512+k]) continue;
          img_symbol_gain(s, k, nn, g_re, g_im, t_re, t_im, f_re, f_im);
          h_re = f_re * c_re[k] - f_im * c_im[k];
          h_im = f_re * c_im[k] + f_im * c_re[k];
          img_residual(s, k, nn, x_re, x_im, y_re, y_im, turn_re[s], turn_im[s], h_re, h_im,
                       zero, zero, w_re, w_im);
          img_turned(s, k, nn, x_re, x_im, turn_re[s], turn_im[s], u_re, u_im);
          for (int i = 0; i < IMG_TERMS; i++) begin
            r_re[i] += u_re[i] * w_re + u_im[i] * w_im;
            r_im[i] += u_re[i] * w_im - u_im[i] * w_re;
            for (int m = 0; m < IMG_TERMS; m++) begin
              a_re[i][m] += u_re[i] * u_re[m] + u_im[i] * u_im[m];
              a_im[i][m] += u_re[i] * u_im[m] - u_im[i] * u_re[m];
            end
          end
          count++;
        end
      if (count < 4 * IMG_TERMS + 2 * symbols + used ||
          !img_solve(a_re, a_im, r_re, r_im, inv_re, inv_im))
        return;

      // Term 0 (X itself) only takes up what the gains have left, and is dropped.
      e_re = r_re;
      e_im = r_im;
      e_re[0] = 0.0;
      e_im[0] = 0.0;
    end

    // RESIDUAL AND NOISE SHARE
    resid = 0.0;
    for (int s = 0; s < symbols; s++)
      for (int k = 1; k < nn; k++) begin
        real z_re, z_im, h_re, h_im, f_re, f_im;
        if (!have[s*512+k]) continue;
        img_symbol_gain(s, k, nn, g_re, g_im, t_re, t_im, f_re, f_im);
        h_re = f_re * c_re[k] - f_im * c_im[k];
        h_im = f_re * c_im[k] + f_im * c_re[k];
        gain_power += (h_re ** 2 + h_im ** 2) / real'(count);
        img_residual(s, k, nn, x_re, x_im, y_re, y_im, turn_re[s], turn_im[s], h_re, h_im, e_re,
                     e_im, z_re, z_im);
        resid += z_re ** 2 + z_im ** 2;
      end
    variance = resid / real'(count - 2 * symbols - used - IMG_TERMS);
    for (int i = 1; i < IMG_TERMS; i++) begin
      image_power += e_re[i] ** 2 + e_im[i] ** 2;
      noise_part  += variance * inv_re[i][i];
    end
  endfunction

  // Wanted gain of tone k in symbol s before its tone's own factor, g(s) + t(s)·k.
  static function void img_symbol_gain(int s, int k, int nn, const ref real g_re[],
                                       const ref real g_im[], const ref real t_re[],
                                       const ref real t_im[], output real h_re, output real h_im);
    real ks;
    ks   = real'(k > nn / 2 ? k - nn : k);
    h_re = g_re[s] + t_re[s] * ks;
    h_im = g_im[s] + t_im[s] * ks;
  endfunction

  // Regressors of tone k in symbol s of the burst fit, the image terms turned by the symbol's
  // rotation.
  static function void img_turned(int s, int k, int nn, const ref real x_re[],
                                  const ref real x_im[], input real turn_re, input real turn_im,
                                  output real u_re[IMG_TERMS], output real u_im[IMG_TERMS]);
    u_re[0] = x_re[s*512+k];
    u_im[0] = x_im[s*512+k];
    for (int j = -IMG_SPREAD; j <= IMG_SPREAD; j++) begin
      int  m;
      real v_re, v_im;
      m    = ((nn - k + j) % nn + nn) % nn;
      v_re = x_re[s*512+m];
      v_im = -x_im[s*512+m];
      u_re[j + IMG_SPREAD + 1] = v_re * turn_re - v_im * turn_im;
      u_im[j + IMG_SPREAD + 1] = v_re * turn_im + v_im * turn_re;
    end
  endfunction

  // y(k) less g·X(k) and the image terms e.
  static function void img_residual(int s, int k, int nn, const ref real x_re[],
                                    const ref real x_im[], const ref real y_re[],
                                    const ref real y_im[], input real turn_re, input real turn_im,
                                    input real g_re, input real g_im,
                                    input real e_re[IMG_TERMS], input real e_im[IMG_TERMS],
                                    output real z_re, output real z_im);
    real u_re[IMG_TERMS], u_im[IMG_TERMS];
    img_turned(s, k, nn, x_re, x_im, turn_re, turn_im, u_re, u_im);
    z_re = y_re[s*512+k] - (g_re * u_re[0] - g_im * u_im[0]);
    z_im = y_im[s*512+k] - (g_re * u_im[0] + g_im * u_re[0]);
    for (int i = 1; i < IMG_TERMS; i++) begin
      z_re -= e_re[i] * u_re[i] - e_im[i] * u_im[i];
      z_im -= e_re[i] * u_im[i] + e_im[i] * u_re[i];
    end
  endfunction

  // Rejection of burst index over data symbols first to last. The burst fit resolves an
  // image that follows the derotator's rotation. An image that does not would escape it, so
  // the symbol-by-symbol fit is kept beside it, and the larger of the two images is taken,
  // each less its noise share and never below its resolution (twice the spread of the noise
  // share, which is good to about 1/sqrt(terms) of its value).
  // The fits see the image that is the same on every tone. The mirror stage adds one of its
  // own wherever its estimate is off, which differs from pair to pair, so for a burst on one
  // chain the spread of est's smoothed ratio over the pair entries is added. Returns the
  // rejection, the fitted part alone, the spread alone and the burst fit's resolution, in dB.
  function void img_rejection(int index, int chain, int first, int last, output real total_db,
                              output real fitted_db, output real spread_db,
                              output real floor_db);
    real sum_gain, sum_image, sum_noise, spread, resolution, symbol_ratio;
    real burst_gain, burst_image, burst_noise, burst_resolution, burst_ratio, ratio;
    sum_gain  = 0.0;
    sum_image = 0.0;
    sum_noise = 0.0;
    for (int s = first; s <= last; s++) begin
      real gain_power, image_power, noise_part;
      img_fit(index, s, gain_power, image_power, noise_part);
      sum_gain  += gain_power;
      sum_image += image_power;
      sum_noise += noise_part;
    end
    resolution   = 2.0 * sum_noise / $sqrt(real'((last - first + 1) * (IMG_TERMS - 1)));
    symbol_ratio = (sum_image - sum_noise > resolution ? sum_image - sum_noise : resolution)
                   / (sum_gain + 1.0e-30);

    img_fit_burst(index, first, last, burst_gain, burst_image, burst_noise);
    burst_resolution = 2.0 * burst_noise / $sqrt(real'(IMG_TERMS - 1));
    burst_ratio = (burst_image - burst_noise > burst_resolution ? burst_image - burst_noise
                                                               : burst_resolution)
                  / (burst_gain + 1.0e-30);

    // The symbol fit counts only where it sees more than its own resolution.
    ratio = burst_ratio;
    if (sum_image - sum_noise > 2.0 * resolution && symbol_ratio > ratio) ratio = symbol_ratio;
    $display("%s: burst %0d image %0.1f dB in the burst fit (resolution %0.1f dB), %0.1f dB symbol by symbol (resolution %0.1f dB)",
             test, index, fgr_math::db10(1.0 / burst_ratio),
             fgr_math::db10(burst_gain / (burst_resolution + 1.0e-30)),
             fgr_math::db10(1.0 / symbol_ratio),
             fgr_math::db10(sum_gain / (resolution + 1.0e-30)));
    spread    = chain >= 0 ? img_ratio_spread(index, chain) : 0.0;
    floor_db  = fgr_math::db10(burst_gain / (burst_resolution + 1.0e-30));
    fitted_db = fgr_math::db10(1.0 / (ratio + 1.0e-30));
    spread_db = fgr_math::db10(1.0 / (spread + 1.0e-30));
    total_db  = fgr_math::db10(1.0 / (ratio + spread + 1.0e-30));
  endfunction

  // Mean |rho(p) - mean rho|² of est's smoothed ratio of chain over the pair entries of the
  // burst, zero when the image columns are off.
  function real img_ratio_spread(int index, int chain);
    fgr_model_be be;
    real         sum_re, sum_im, sum_power;
    int          count;
    be = model.all[index].be;
    if (be.est.img_off || !be.chain_en[chain]) return 0.0;
    sum_re    = 0.0;
    sum_im    = 0.0;
    sum_power = 0.0;
    count     = 0;
    foreach (be.sched.entry[e]) begin
      fgr_be_est::cplx_t rho;
      if (be.sched.entry[e].kind != fgr_pkg::ENT_PAIR) continue;
      rho = be.est.smoothed_ratio(chain, int'(be.sched.entry[e].k));
      sum_re    += real'(rho.re) / 32768.0;
      sum_im    += real'(rho.im) / 32768.0;
      sum_power += (real'(rho.re) / 32768.0) ** 2 + (real'(rho.im) / 32768.0) ** 2;
      count++;
    end
    if (count < 2) return 0.0;
    return (sum_power - (sum_re ** 2 + sum_im ** 2) / real'(count)) / real'(count);
  endfunction

  // Best rejection that any mirror-tone stage can reach on chain c at CFO f. The derotator
  // shifts the image by 2f, so only the share |D(2f/Δf)|² of the Dirichlet kernel stays on
  // the mirror tone, and the corrector's image less that share remains.
  function real img_mirror_bound(int c, real w_re, real w_im, real cfo_hz);
    real shift, on_re, on_im, share;
    shift = 2.0 * cfo_hz * real'(cfg.n()) / fgr_scene::FS;
    on_re = 0.0;
    on_im = 0.0;
    for (int i = 0; i < cfg.n(); i++) begin
      on_re += $cos(2.0 * fgr_math::PI * shift * i / cfg.n());
      on_im += $sin(2.0 * fgr_math::PI * shift * i / cfg.n());
    end
    share = (on_re ** 2 + on_im ** 2) / real'(cfg.n() * cfg.n());
    return scene.image_rejection(c, w_re, w_im) - fgr_math::db10(1.0 - share + 1.0e-12);
  endfunction

  // 1 dB and 2° on every chain, with the signs set differently per chain.
  function void img_imbalance();
    real amp_sign[4]   = '{1.0, -1.0, 1.0, -1.0};
    real phase_sign[4] = '{1.0, 1.0, -1.0, -1.0};
    for (int c = 0; c < 4; c++) begin
      scene.amp_db[c]    = amp_sign[c];
      scene.phase_deg[c] = 2.0 * phase_sign[c];
    end
  endfunction

  // FIRST BURST AND IQ_CFO FIGURES
  // first_burst_cfo has every chain in one burst, so its measured figure is the combined
  // one, and each chain gets the bound of its own corrector at that CFO.
  function void img_report_first();
    fgr_record r;
    real       total_db, fitted_db, spread_db, floor_db;
    if (sb.got_q.size() == 0 || sb.got_q[0].status != fgr_pkg::ST_DONE) return;
    r = sb.got_q[0];
    img_rejection(0, -1, 0, desc[0].n_sym - 1, total_db, fitted_db, spread_db, floor_db);
    $display("MEASURE first_burst_image %0.1f dB every chain combined, the same image on every tone (resolution %0.1f dB, image columns %s)",
             total_db, floor_db, r.img_off ? string'("off") : string'("on"));
    for (int c = 0; c < num_chains; c++) begin
      if (!cfg.chain_mask[c]) continue;
      $display("MEASURE first_burst_bound_c%0d %0.1f dB at most with a mirror-tone stage (corrector alone %0.1f dB)",
               c, img_mirror_bound(c, r.w[c].re / 32768.0, r.w[c].im / 32768.0, desc[0].cfo_hz),
               scene.image_rejection(c, r.w[c].re / 32768.0, r.w[c].im / 32768.0));
    end
  endfunction

  function void img_report_iq_cfo(int chain_of[$]);
    foreach (desc[i]) begin
      real total_db, fitted_db, spread_db, floor_db;
      if (i >= sb.got_q.size() || sb.got_q[i].status != fgr_pkg::ST_DONE) continue;
      img_rejection(i, chain_of[i], 0, desc[i].n_sym - 1, total_db, fitted_db, spread_db,
                    floor_db);
      $display("MEASURE iq_cfo_full_%s %0.1f dB at %0.0f Hz, every data symbol (fitted %0.1f dB, ratio spread %0.1f dB, resolution %0.1f dB)",
               chain_of[i] < 0 ? "all" : $sformatf("c%0d", chain_of[i]), total_db,
               desc[i].cfo_hz, fitted_db, spread_db, floor_db);
      if (chain_of[i] >= 0 && total_db < 45.0)
        fail($sformatf("chain %0d image rejection %0.1f dB at %0.0f Hz in the full fit",
                       chain_of[i], total_db, desc[i].cfo_hz));
    end
  endfunction

  // WIDE CFO
  // After +preroll samples of OFDM (32,768 by default) for the corrector, a 64-QAM burst of
  // 80 data symbols at 40 dB on a flat channel, on one chain at a time (the others get noise
  // only), at each CFO of the list, with 1 dB and 2° on every chain. With the reset
  // img_cfo_limit the image columns must be off at every CFO of the list, and per burst the
  // image over the data symbols must lie 45 dB below the signal.
  task test_iq_cfo_wide();
    // The last two are odd multiples of 62.5 kHz, where the training LS system of N = 64,
    // cp = 16 and n_train = 2 is singular.
    real cfos[IMG_CFOS] = '{100.0e3, -100.0e3, 150.0e3, -150.0e3, 200.0e3, -200.0e3, 187.5e3,
                            -62.5e3};
    int  chain_of[$];
    int  start, preroll;
    if (!$value$plusargs("preroll=%d", preroll)) preroll = 32768;
    cfg = new_cfg(6, 16, all_chains());
    start = 2000 + preroll + 600;
    for (int c = 0; c < num_chains; c++) begin
      foreach (cfos[f]) begin
        fgr_burst b;
        b = new_burst(cfg, fgr_pkg::MOD_QAM64, 80, start);
        b.snr_db = 40.0;
        b.cfo_hz = cfos[f];
        for (int other = 0; other < 4; other++)
          if (other != c) begin
            b.h_re[other][0] = 0.0;
            b.h_im[other][0] = 0.0;
          end
        desc.push_back(b);
        chain_of.push_back(c);
        start += b.length() + 600;
      end
    end
    build_scene(start + 500);
    add_preroll(2000, preroll);
    img_imbalance();
    scene.convert(rng);
    show_scene();
    run_in_turn();

    foreach (desc[i]) begin
      real total_db, fitted_db, spread_db, floor_db, corrector_db;
      bit  want_off;
      int  chain;
      require(i, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
      if (i >= sb.got_q.size() || sb.got_q[i].status != fgr_pkg::ST_DONE) continue;
      chain = chain_of[i];
      want_off   = 1'b1;
      img_rejection(i, chain, 0, desc[i].n_sym - 1, total_db, fitted_db, spread_db, floor_db);
      corrector_db = scene.image_rejection(chain, sb.got_q[i].w[chain].re / 32768.0,
                                           sb.got_q[i].w[chain].im / 32768.0);
      $display("MEASURE iq_cfo_wide_c%0d %0.1f dB at %0.0f Hz (fitted %0.1f dB, ratio spread %0.1f dB, resolution %0.1f dB, corrector alone %0.1f dB, image columns %s)",
               chain, total_db, desc[i].cfo_hz, fitted_db, spread_db, floor_db, corrector_db,
               sb.got_q[i].img_off ? string'("off") : string'("on"));
      if (sb.got_q[i].img_off != want_off)
        fail($sformatf("chain %0d at %0.0f Hz: image columns %s", chain, desc[i].cfo_hz,
                       sb.got_q[i].img_off ? string'("off") : string'("on")));
      if (total_db < 45.0)
        fail($sformatf("chain %0d image rejection %0.1f dB at %0.0f Hz", chain, total_db,
                       desc[i].cfo_hz));
    end
  endtask
