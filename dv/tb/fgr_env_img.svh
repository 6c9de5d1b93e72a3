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

  // Rejection of burst index over data symbols first to last. The fit above sees the image
  // that is the same on every tone. The mirror stage adds one of its own wherever its
  // estimate is off, which differs from pair to pair, so for a burst on one chain the
  // spread of est's smoothed ratio over the pair entries is added to the fitted image, which
  // is taken less its noise share. Returns the rejection, the fitted part alone, the spread
  // alone and the noise share of the fit, all in dB.
  function void img_rejection(int index, int chain, int first, int last, output real total_db,
                              output real fitted_db, output real spread_db,
                              output real floor_db);
    real sum_gain, sum_image, sum_noise, spread, resolution;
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
    // The noise share is itself an estimate, good to about 2/sqrt(terms) of its value, and
    // the fitted image is never taken below that.
    resolution = 2.0 * sum_noise / $sqrt(real'((last - first + 1) * (IMG_TERMS - 1)));
    spread    = chain >= 0 ? img_ratio_spread(index, chain) : 0.0;
    sum_image = sum_image - sum_noise > resolution ? sum_image - sum_noise : resolution;
    floor_db  = fgr_math::db10(sum_gain / (sum_noise + 1.0e-30));
    fitted_db = fgr_math::db10(sum_gain / (sum_image + 1.0e-30));
    spread_db = fgr_math::db10(1.0 / (spread + 1.0e-30));
    total_db  = fgr_math::db10(sum_gain / (sum_image + spread * sum_gain + 1.0e-30));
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
    $display("MEASURE first_burst_image %0.1f dB every chain combined, the same image on every tone (noise share %0.1f dB, image columns %s)",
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
      img_rejection(i, chain_of[i], desc[i].n_sym - 10, desc[i].n_sym - 1, total_db, fitted_db,
                    spread_db, floor_db);
      $display("MEASURE iq_cfo_full_%s %0.1f dB at %0.0f Hz, last ten symbols (fitted %0.1f dB, ratio spread %0.1f dB, noise share %0.1f dB)",
               chain_of[i] < 0 ? "all" : $sformatf("c%0d", chain_of[i]), total_db,
               desc[i].cfo_hz, fitted_db, spread_db, floor_db);
    end
  endfunction

  // WIDE CFO
  // After +preroll samples of OFDM (32,768 by default) for the corrector, a 64-QAM burst of
  // 20 data symbols at 40 dB on a flat channel, on one chain at a time (the others get noise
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
        b = new_burst(cfg, fgr_pkg::MOD_QAM64, 20, start);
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
      $display("MEASURE iq_cfo_wide_c%0d %0.1f dB at %0.0f Hz (fitted %0.1f dB, ratio spread %0.1f dB, noise share %0.1f dB, corrector alone %0.1f dB, image columns %s)",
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
