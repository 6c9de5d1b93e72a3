  // COMMON PHASE WITH FEW OR NO PILOTS

  // Band of 28 tones each side of DC whose only pilots are tones p and p + 1, at N = 64,
  // cp 16, every chain. Six QPSK bursts of 11 data symbols at 50 dB, no CFO, run for p = 20,
  // 24 and 27, each p from reset. Every LLR sign must be right and the record EVM below
  // -30 dB, which the SNR allows with margin.
  task test_pilot_pair_far();
    int pilot_low[3] = '{20, 24, 27};
    foreach (pilot_low[run_index]) begin
      int p;
      p = pilot_low[run_index];
      if (run_index > 0) restart();
      cfg = new_cfg(6, 16, all_chains());
      for (int k = 0; k < 64; k++)
        cfg.kind[k] = (k == 0 || (k > 28 && k < 36)) ? fgr_pkg::TONE_NULL : fgr_pkg::TONE_DATA;
      cfg.kind[p]      = fgr_pkg::TONE_PILOT;
      cfg.kind[p + 1]  = fgr_pkg::TONE_PILOT;
      cfg.pilot[p]     = fgr_pkg::UV_P1;
      cfg.pilot[p + 1] = fgr_pkg::UV_M1;
      for (int i = 0; i < 6; i++) begin
        fgr_burst b;
        b = new_burst(cfg, fgr_pkg::MOD_QPSK, 11, 3000 + 2000 * i);
        b.snr_db = 50.0;
        desc.push_back(b);
      end
      build_scene(desc[5].start + desc[5].length() + 800);
      scene.convert(rng);
      $display("pilot_pair_far: pilots at %0d and %0d, %0d data tones", p, p + 1, cfg.data_tones());
      run_free();
      foreach (desc[i]) judge_burst(i, 0, -30.0);
    end
  endtask

  // No pilot tone, N = 64, cp 16, 64-QAM, two training and two data symbols, chain 0, flat
  // channel at 35 dB, 16 bursts with CFO 0 and within 100 kHz either way. The record EVM must
  // lie within 1.0 dB of the floating-point receiver on the same frames (dv/scripts/float_rx.py,
  // decision-directed on both sides).
  task test_no_pilot_phase();
    cfg = new_cfg(6, 16, 1);
    for (int k = 0; k < 64; k++)
      if (cfg.kind[k] == fgr_pkg::TONE_PILOT) cfg.kind[k] = fgr_pkg::TONE_DATA;
    for (int i = 0; i < 16; i++) begin
      fgr_burst b;
      b = new_burst(cfg, fgr_pkg::MOD_QAM64, 2, 3000 + 1200 * i);
      b.snr_db = 35.0;
      b.cfo_hz = (i % 4 == 0) ? 0.0 : 100.0e3 * (2.0 * rng.uniform() - 1.0);
      desc.push_back(b);
    end
    run_no_pilot();
  endtask

  // The same at N = 512, cp 64, QPSK with four data symbols, eight bursts at 25 dB with CFOs
  // of 0, ±60, ±120, -150 and ±200 kHz. At this SNR the coarse estimate leaves a fine
  // residual of several hundred NCO units, which turns the data by tens of degrees when its
  // phase is lost. The script prints the reference's residual per frame.
  task test_no_pilot_512();
    real cfo_khz[8] = '{0.0, 60.0, -60.0, 120.0, -120.0, -150.0, 200.0, -200.0};
    cfg = new_cfg(9, 64, 1);
    for (int k = 0; k < 512; k++)
      if (cfg.kind[k] == fgr_pkg::TONE_PILOT) cfg.kind[k] = fgr_pkg::TONE_DATA;
    for (int i = 0; i < 8; i++) begin
      fgr_burst b;
      b = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, 3000 + 5000 * i);
      b.snr_db = 25.0;
      b.cfo_hz = 1.0e3 * cfo_khz[i];
      desc.push_back(b);
    end
    run_no_pilot();
  endtask

  // Runs the bursts of desc free of the model, judges each record and hands the frames to
  // the floating-point receiver. With +with_model=1 the scoreboard compares every beat and
  // record with the model instead, and the model's data-aided EVM is given per data symbol.
  task run_no_pilot();
    int    list, status, last;
    bit    with_model;
    string script;
    string root;
    with_model = $test$plusargs("with_model=1");
    last = desc.size() - 1;
    build_scene(desc[last].start + desc[last].length() + 800);
    scene.convert(rng);
    show_scene();
    port_clear();
    if (with_model) begin
      meas_own_stream = 0;
      predict();
    end else
      expect_free();
    start_in_turn();
    wait_done(4 * longint'(scene.length) + 20000);
    foreach (desc[i]) judge_burst(i, 0, -20.0);

    // DATA-AIDED EVM PER SYMBOL
    if (with_model)
      foreach (desc[i]) begin
        bit    all_data[512];
        string line;
        be_all_data(cfg, all_data);
        line = $sformatf("MEASURE %s_aided_tag%0d", test, desc[i].tag);
        for (int s = 0; s < desc[i].n_sym; s++) line = {line, $sformatf(" %0.2f", be_evm(i, s, s, all_data))};
        $display("%s dB", line);
      end

    // FRAMES FOR THE FLOATING-POINT RECEIVER
    list = $fopen("frames.txt", "w");
    if (list == 0) begin
      fail("cannot write frames.txt");
      return;
    end
    foreach (desc[i]) begin
      string name;
      name = $sformatf("frame_%0d.txt", i);
      write_frame(desc[i], name, 2000);
      if (i < sb.got_q.size())
        $fdisplay(list, "%s %0d %s %0d %0d %0.1f %0.0f %0d %0d 0", name, sb.got_q[i].tag,
                  sb.got_q[i].status.name(), sb.got_q[i].evm, int'(desc[i].mod), desc[i].snr_db,
                  desc[i].cfo_hz, cfg.chain_mask, sb.got_q[i].cfo);
      else
        $fdisplay(list, "%s %0d MISSING 0 %0d %0.1f %0.0f %0d 0 0", name, desc[i].tag,
                  int'(desc[i].mod), desc[i].snr_db, desc[i].cfo_hz, cfg.chain_mask);
    end
    $fclose(list);
    write_scene("scene.txt");

    // The script lies under +root, or is found upwards from the run folder.
    script = "dv/scripts/float_rx.py";
    if ($value$plusargs("root=%s", root)) script = {root, "/", script};
    else for (int level = 0; level < 8; level++) begin
      int handle;
      handle = $fopen(script, "r");
      if (handle != 0) begin
        $fclose(handle);
        break;
      end
      script = {"../", script};
    end
    status = $system({"python3 ", script, " --frames ."});
    if (status != 0) fail($sformatf("float_rx.py --frames ended with status %0d", status));
  endtask
