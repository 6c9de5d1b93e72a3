  // IMAGE REJECTION AGAINST A SCENE WITHOUT IMBALANCE

  localparam int  IMG_CFOS = 8;

  fgr_rng   img_noise;                    // generator state at the scene's conversion
  fgr_model img_reference;

  // Takes a copy of the generator right before scene.convert, so that the reference scene
  // gets exactly the same noise.
  function void img_keep_rng();
    img_noise = new rng;
  endfunction

  // The same scene with alpha = 1 and beta = 0 on every chain, through a second model. Only
  // the model runs on it, never the design.
  function void img_predict_reference();
    fgr_scene   twin;
    fgr_rng     noise;
    fgr_expect  unused[$];
    twin  = new scene;
    noise = new img_noise;
    for (int c = 0; c < 4; c++) begin
      twin.amp_db[c]    = 0.0;
      twin.phase_deg[c] = 0.0;
    end
    twin.convert(noise);
    img_reference = new(num_chains, fft_log2_max);
    img_reference.predict(cfg, desc, twin, unused);
  endfunction

  // The image of burst index over data symbols first to last. Per symbol, the model's
  // equalized tones of the reference scene are subtracted from those of the test scene, the
  // part along the sent points is taken out as a gain change, and what is left is the image
  // with everything else that the imbalance changed. Noise, channel and the rest of the
  // receiver cancel. Returns the wanted power over that rest in dB, or -1000 when the two
  // runs did not deliver the same tones.
  function real img_rejection(int index, int first, int last);
    fgr_model_burst test_run, reference_run;
    real            sum_gain, sum_image;
    int             tones;
    test_run      = model.all[index];
    reference_run = img_reference.all[index];
    tones         = desc[index].cfg.data_tones();
    if (test_run.be.eq_tone_q.size() != reference_run.be.eq_tone_q.size() ||
        test_run.be.eq_tone_q.size() < (last + 1) * tones)
      return -1000.0;
    sum_gain  = 0.0;
    sum_image = 0.0;
    for (int s = first; s <= last; s++) begin
      real x_re[$], x_im[$], d_re[$], d_im[$];
      real xx, gy_re, gy_im, gd_re, gd_im, rest;
      xx = 0.0;
      gy_re = 0.0; gy_im = 0.0; gd_re = 0.0; gd_im = 0.0;
      for (int j = s * tones; j < (s + 1) * tones; j++) begin
        real re, im, y_re, y_im, r_re, r_im;
        be_sent(desc[index], s, int'(test_run.exp.llr[j].tone), re, im);
        y_re = real'(test_run.be.eq_tone_q[j].re) / 8192.0;
        y_im = real'(test_run.be.eq_tone_q[j].im) / 8192.0;
        r_re = real'(reference_run.be.eq_tone_q[j].re) / 8192.0;
        r_im = real'(reference_run.be.eq_tone_q[j].im) / 8192.0;
        x_re.push_back(re);
        x_im.push_back(im);
        d_re.push_back(y_re - r_re);
        d_im.push_back(y_im - r_im);
        xx    += re * re + im * im;
        gy_re += re * r_re + im * r_im;
        gy_im += re * r_im - im * r_re;
        gd_re += re * (y_re - r_re) + im * (y_im - r_im);
        gd_im += re * (y_im - r_im) - im * (y_re - r_re);
      end
      gy_re /= xx; gy_im /= xx; gd_re /= xx; gd_im /= xx;
      rest = 0.0;
      foreach (x_re[j]) begin
        real e_re, e_im;
        e_re = d_re[j] - (gd_re * x_re[j] - gd_im * x_im[j]);
        e_im = d_im[j] - (gd_re * x_im[j] + gd_im * x_re[j]);
        rest += e_re * e_re + e_im * e_im;
      end
      sum_gain  += (gy_re * gy_re + gy_im * gy_im) * real'(tones);
      sum_image += rest;
    end
    return fgr_math::db10(sum_gain / (sum_image + 1.0e-30));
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
  // first_burst_cfo has every chain in one burst, so the measured figure is the combined
  // one, and each chain gets the bound of its corrector at that CFO.
  function void img_report_first();
    fgr_record r;
    real       rejection;
    if (sb.got_q.size() == 0 || sb.got_q[0].status != fgr_pkg::ST_DONE) return;
    r = sb.got_q[0];
    img_predict_reference();
    rejection = img_rejection(0, 0, desc[0].n_sym - 1);
    $display("MEASURE first_burst_image %0.1f dB every chain combined, against the scene without imbalance (image columns %s)",
             rejection, r.img_off ? "off" : "on");
    for (int c = 0; c < num_chains; c++) begin
      if (!cfg.chain_mask[c]) continue;
      $display("MEASURE first_burst_bound_c%0d %0.1f dB at most with a mirror-tone stage (corrector alone %0.1f dB)",
               c, img_mirror_bound(c, r.w[c].re / 32768.0, r.w[c].im / 32768.0, desc[0].cfo_hz),
               scene.image_rejection(c, r.w[c].re / 32768.0, r.w[c].im / 32768.0));
    end
    if (rejection < 45.0) fail($sformatf("combined image rejection %0.1f dB", rejection));
  endfunction

  function void img_report_iq_cfo(int chain_of[$]);
    img_predict_reference();
    foreach (desc[i]) begin
      if (i >= sb.got_q.size() || sb.got_q[i].status != fgr_pkg::ST_DONE) continue;
      $display("MEASURE iq_cfo_diff_%s %0.1f dB at %0.0f Hz, last ten symbols against the scene without imbalance",
               chain_of[i] < 0 ? "all" : $sformatf("c%0d", chain_of[i]),
               img_rejection(i, desc[i].n_sym - 10, desc[i].n_sym - 1), desc[i].cfo_hz);
    end
  endfunction

  // WIDE CFO
  // After +preroll samples of OFDM (32,768 by default) for the corrector, a 64-QAM burst of
  // 10 data symbols at 40 dB on a flat channel, on one chain at a time (the others get noise
  // only), at each CFO of the list, with 1 dB and 2° on every chain. The image columns must
  // be on at every CFO but the ill-conditioned ones, and per burst the image over the ten
  // data symbols must lie 45 dB below the signal.
  task test_iq_cfo_wide();
    // The last two are odd multiples of 62.5 kHz, where the training LS system of N = 64,
    // cp = 16 and n_train = 2 is singular and the image columns must be off.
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
        b = new_burst(cfg, fgr_pkg::MOD_QAM64, 10, start);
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
    img_keep_rng();
    scene.convert(rng);
    show_scene();
    run_in_turn();
    img_predict_reference();

    foreach (desc[i]) begin
      real rejection, corrector_db;
      bit  ill;
      int  chain;
      require(i, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
      if (i >= sb.got_q.size() || sb.got_q[i].status != fgr_pkg::ST_DONE) continue;
      chain = chain_of[i];
      ill   = i % IMG_CFOS >= IMG_CFOS - 2;
      rejection    = img_rejection(i, 0, desc[i].n_sym - 1);
      corrector_db = scene.image_rejection(chain, sb.got_q[i].w[chain].re / 32768.0,
                                           sb.got_q[i].w[chain].im / 32768.0);
      $display("MEASURE iq_cfo_wide_c%0d %0.1f dB at %0.0f Hz (corrector alone %0.1f dB, image columns %s)",
               chain, rejection, desc[i].cfo_hz, corrector_db, sb.got_q[i].img_off ? "off" : "on");
      if (sb.got_q[i].img_off != ill)
        fail($sformatf("chain %0d at %0.0f Hz: image columns %s", chain, desc[i].cfo_hz,
                       sb.got_q[i].img_off ? "off" : "on"));
      if (rejection < 45.0)
        fail($sformatf("chain %0d image rejection %0.1f dB at %0.0f Hz", chain, rejection,
                       desc[i].cfo_hz));
    end
  endtask
