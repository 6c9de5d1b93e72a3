  // CW, CLIPPING AND OTHER TRAFFIC AGAINST THE DC ESTIMATE

  // Gaussian noise of sigma per component on every chain, on for the first on_len samples of
  // every period from start to stop.
  function void add_gated_noise(real sigma, int start, int stop, int period, int on_len);
    for (int n = start; n < stop && n < scene.length; n++) begin
      if ((n - start) % period >= on_len) continue;
      for (int c = 0; c < 4; c++) begin
        scene.sig_re[c][n] += sigma * rng.gauss();
        scene.sig_im[c][n] += sigma * rng.gauss();
      end
    end
  endfunction

  // Descriptors with no burst whose windows tile samples start to stop, so that every window
  // reports whether something qualified in it. The queue holds eight, so eight is the most.
  function void tile_windows(int start, int stop, int span);
    for (int from = start; from + span <= stop; from += span) begin
      fgr_burst b;
      b = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, from);
      b.present      = 0;
      b.window_start = from;
      b.window_len   = span - 200;
      desc.push_back(b);
    end
  endfunction

  // Every window must end TIMEOUT with cause NONE: a qualification on input with no burst
  // is a false detection, whether its timing search fails or not.
  function void judge_windows(int samples);
    int false_count;
    false_count = 0;
    foreach (desc[i]) begin
      if (i >= sb.got_q.size()) begin
        fail($sformatf("record %0d missing", i));
        continue;
      end
      if (sb.got_q[i].status == fgr_pkg::ST_TIMEOUT && sb.got_q[i].cause == fgr_pkg::CAUSE_NONE)
        continue;
      false_count++;
      fail($sformatf("window %0d to %0d with no burst ended %s %s, TIMEOUT NONE expected",
                     desc[i].window_start, desc[i].window_start + desc[i].window_len - 1,
                     sb.got_q[i].status.name(), sb.got_q[i].cause.name()));
    end
    $display("MEASURE %s_false_detections %0d in %0d samples (at most 1 in 4,000,000)", test,
             false_count, samples);
  endfunction

  // N = 64. Six times a clipped stretch (a CW of 3,000 steps and noise of 4,000 steps rms, on
  // for 5,000 of every 7,000 samples and on at its end), then a CW of 426 steps at 8.545 MHz
  // with noise of 300 steps rms on for 2,500 of every 5,000 samples. The clipped CW lies at 40
  // to 400 kHz, where the DC tracker follows much of it and can be left far off at the end of
  // the stretch. Each cycle has a window of its own.
  task test_cw_after_clip();
    real clip_hz[6] = '{40.0e3, -70.0e3, 110.0e3, -170.0e3, 250.0e3, -400.0e3};
    int  length;
    cfg    = new_cfg(6, 16, all_chains());
    length = 2000 + 6 * 19000 + 1000;
    tile_windows(2000, length - 1000, 19000);
    build_scene(length);
    foreach (clip_hz[cycle]) begin
      int from;
      from = 2000 + 19000 * cycle;
      scene.add_cw(3000.0, clip_hz[cycle], from, from + 9000, rng);
      add_gated_noise(4000.0, from, from + 9000, 7000, 5000);
      scene.add_cw(426.0, 8.545e6, from + 9000, from + 19000, rng);
      add_gated_noise(300.0, from + 9000, from + 19000, 5000, 2500);
    end
    scene.convert(rng);
    show_scene();
    expect_free();
    configure();
    start_adc();
    wait_done(4 * longint'(scene.length) + 20000);
    judge_windows(length - 3000);
  endtask

  // A CW whose frequency (within 9.5 MHz either way) and amplitude (100 to 600 steps) change
  // every 1,000 samples, 200 changes, with a window armed throughout.
  task test_cw_hopping();
    int length;
    cfg    = new_cfg(6, 16, all_chains());
    length = 2000 + 200 * 1000 + 1000;
    tile_windows(2000, length - 1000, 25000);
    build_scene(length);
    for (int i = 0; i < 200; i++)
      scene.add_cw(100.0 + 500.0 * rng.uniform(), 9.5e6 * (2.0 * rng.uniform() - 1.0),
                   2000 + 1000 * i, 3000 + 1000 * i, rng);
    scene.convert(rng);
    expect_free();
    configure();
    start_adc();
    wait_done(4 * longint'(scene.length) + 20000);
    judge_windows(200 * 1000);
  endtask

  // Another station's burst at twice our amplitude with no descriptor, then ours 24 to 256
  // samples after its end, its window opening 4 samples after that end. A reference burst
  // far from other traffic comes first. Every burst of ours must be DONE with its own bits,
  // and its record noise within 1.5 dB of the reference's on every chain.
  task test_after_foreign();
    int        gaps[4] = '{24, 48, 96, 256};
    int        start;
    fgr_burst  foreign[$];
    cfg = new_cfg(6, 16, all_chains());
    desc.push_back(new_burst(cfg, fgr_pkg::MOD_QPSK, 6, 3000));
    start = 3000 + desc[0].length() + 3000;
    foreach (gaps[i]) begin
      fgr_burst other, ours;
      other = new(cfg);
      other.present = 0;
      other.mod     = fgr_pkg::MOD_QPSK;
      other.n_sym   = 6;
      other.start   = start;
      other.rms     = 800.0;
      other.snr_db  = 35.0;
      foreign.push_back(other);
      ours = new_burst(cfg, fgr_pkg::MOD_QPSK, 6, other.start + other.length() + gaps[i]);
      ours.window_start = other.start + other.length() + 4;
      ours.window_len   = gaps[i] + 60;
      desc.push_back(ours);
      start = ours.start + ours.length() + 3000;
    end
    foreach (desc[i]) desc[i].snr_db = 35.0;
    build_scene(start);
    foreach (foreign[i]) begin
      fgr_tx::build(foreign[i], rng);
      scene.add_burst(foreign[i], rng);
    end
    scene.convert(rng);
    show_scene();
    run_free();
    foreach (desc[i]) judge_burst(i, 0, -20.0);
    if (sb.got_q.size() < desc.size() || sb.got_q[0].status != fgr_pkg::ST_DONE) return;
    for (int i = 1; i < desc.size(); i++) begin
      if (sb.got_q[i].status != fgr_pkg::ST_DONE) continue;
      for (int c = 0; c < num_chains; c++) begin
        real ratio_db;
        ratio_db = fgr_math::db10((real'(sb.got_q[i].noise[c]) + 1.0e-3) /
                                  (real'(sb.got_q[0].noise[c]) + 1.0e-3));
        $display("MEASURE after_foreign_gap%0d_c%0d noise %0d against %0d alone (%0.1f dB)",
                 gaps[i-1], c, sb.got_q[i].noise[c], sb.got_q[0].noise[c], ratio_db);
        if (ratio_db > 1.5 || ratio_db < -1.5)
          fail($sformatf("gap %0d chain %0d: noise %0d against %0d far from traffic, 1.5 dB allowed",
                         gaps[i-1], c, sb.got_q[i].noise[c], sb.got_q[0].noise[c]));
      end
    end
  endtask
