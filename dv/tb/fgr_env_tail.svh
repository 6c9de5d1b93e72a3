  // BURSTS CLOSE BEHIND A STRONG BURST

  // Another station's burst with no descriptor (two training and 6 to 11 data symbols of a
  // random modulation, CFO within ±50 kHz), then ours: 64-QAM, two training and six data
  // symbols, 400 steps rms, 35 dB, CFO 30 to 80 kHz, its window opening 36 samples before
  // its start and 96 long. The rounds vary the other burst's level and the gap after its
  // last sample. Every burst of ours must end DONE, and the model checks its record and LLRs.
  task test_after_foreign_near();
    real       levels[8] = '{800.0, 800.0, 800.0, 400.0, 1600.0, 800.0, 1600.0, 400.0};
    int        gaps[8]   = '{40, 40, 40, 40, 40, 24, 96, 256};
    int        start;
    fgr_burst  foreign[$];
    cfg         = new_cfg(6, 16, all_chains());
    cfg.backoff = 4;
    start       = 3000;
    foreach (gaps[i]) begin
      fgr_burst other, ours;
      other = new(cfg);
      other.present = 0;
      other.mod     = fgr_pkg::fgr_mod_e'(rng.range(0, 4));
      other.n_sym   = rng.range(6, 11);
      other.start   = start;
      other.rms     = levels[i];
      other.snr_db  = 35.0;
      other.cfo_hz  = 100.0e3 * rng.uniform() - 50.0e3;
      foreign.push_back(other);
      ours = new_burst(cfg, fgr_pkg::MOD_QAM64, 6, other.start + other.length() + gaps[i]);
      ours.snr_db       = 35.0;
      ours.cfo_hz       = 30.0e3 + 50.0e3 * rng.uniform();
      ours.window_start = ours.start - 36;
      ours.window_len   = 96;
      desc.push_back(ours);
      $display("after_foreign_near: round %0d, other burst at %0d, %0.0f steps, %0d data symbols, gap %0d",
               i, other.start, levels[i], other.n_sym, gaps[i]);
      start = ours.start + ours.length() + 1500;
    end
    build_scene(start);
    foreach (foreign[i]) begin
      fgr_tx::build(foreign[i], rng);
      scene.add_burst(foreign[i], rng);
    end
    scene.convert(rng);
    show_scene();
    run_scenario();
    foreach (desc[i]) require(i, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
  endtask

  // Four pairs of our own bursts on every chain, 52 dB above the background noise: A
  // complete with two to four data symbols, then B's short training 20, 20, 40 and 48
  // samples after A, with B's window opening 40 samples before B's start and 120 long. At
  // 40 and 48 samples a trigger on A's tail can estimate a start just ahead of B's window,
  // while its stretch reaches into B's short training. A and B must both end DONE.
  task test_back_to_back_near();
    int data_symbols[4] = '{2, 3, 4, 3};
    int gaps[4]         = '{20, 20, 40, 48};
    int start;
    cfg         = new_cfg(6, 16, all_chains());
    cfg.backoff = 4;
    start       = 3000;
    foreach (data_symbols[i]) begin
      fgr_burst first, second;
      first  = new_burst(cfg, fgr_pkg::MOD_QAM16, data_symbols[i], start);
      second = new_burst(cfg, fgr_pkg::MOD_QAM16, 4, start + first.length() + gaps[i]);
      second.window_start = second.start - 40;
      second.window_len   = 120;
      first.snr_db  = 52.0;
      second.snr_db = 52.0;
      desc.push_back(first);
      desc.push_back(second);
      start = second.start + second.length() + 1500;
    end
    build_scene(start);
    scene.noise_rms = 400.0 * $pow(10.0, -52.0 / 20.0) / $sqrt(2.0);
    scene.convert(rng);
    show_scene();
    run_scenario();
    foreach (desc[i]) require(i, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
  endtask
