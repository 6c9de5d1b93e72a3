  // CW STEPPING DOWN TO ANOTHER FREQUENCY

  // A tone of 495 steps at -264.65 kHz steps down by 13.3 dB to 107 steps at -1.245035 MHz,
  // over noise of 4 steps rms, with det armed throughout. Stretches that begin a few samples
  // after such a step pair the weak new tone with the strong old one. The step is repeated
  // 49 times, one sample later each time against the 49-sample rhythm of rejected triggers,
  // at each of +phases phase jumps (2 by default) spread over the circle. No window may hold
  // a qualification.
  task test_cw_step_wide();
    int phases, cursor, segment;
    if (!$value$plusargs("phases=%d", phases)) phases = 2;
    segment = 600;
    cfg     = new_cfg(6, 16, all_chains());
    build_scene(2000 + phases * 49 * segment + 2000);
    cursor = 2000;
    for (int j = 0; j < phases; j++) begin
      for (int i = 0; i < 49; i++) begin
        scene.add_cw(495.0, -264.65e3, cursor, cursor + 250 + i, rng);
        add_cw_following(107.0, -1.245035e6, cursor + 250 + i, cursor + 500 + i,
                         2.0 * fgr_math::PI * j / phases);
        cursor += segment;
      end
    end
    adjacent_windows(2000, cursor - cursor % 2000 + 2000, 2000);
    scene.convert(rng);
    $display("cw_step_wide: %0d steps at %0d phase jumps, %0d windows to %0d, %0d chains",
             49 * phases, phases, desc.size(), cursor, num_chains);
    run_in_turn();
    judge_tone_windows(2000 * desc.size());
  endtask

  // AGC STEP DOWN INSIDE THE FIRST STRETCH
  // N = 128, cp 16, every chain, 40 dB. Each burst's gain steps down by 6 dB on every chain
  // 26, 29, 32 or 34 samples into its short training, between det's trigger and the end of
  // its stretch, and blanking (16 samples) separates the two gains. The gain returns 1,000
  // samples after each burst. The stretch holds the stronger samples before the step in P(t)
  // only, so W must not count their excess. Every burst must end DONE with an EVM below
  // -25 dB, and the model checks its record and LLRs.
  task test_stf_gain_down();
    int offsets[4] = '{26, 29, 32, 34};
    int start;
    cfg   = new_cfg(7, 16, all_chains());
    start = 3000;
    foreach (offsets[i]) begin
      fgr_burst b;
      b = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, start);
      desc.push_back(b);
      start += b.length() + 2500;
    end
    build_scene(start);
    foreach (desc[i]) begin
      for (int c = 0; c < num_chains; c++) begin
        scene.gain_step_by(c, desc[i].start + offsets[i], -6);
        scene.gain_step_by(c, desc[i].start + desc[i].length() + 1000, 6);
      end
    end
    scene.convert(rng);
    show_scene();
    run_scenario();
    foreach (desc[i]) begin
      require(i, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
      if (i < sb.got_q.size() && sb.got_q[i].status == fgr_pkg::ST_DONE) begin
        $display("MEASURE stf_gain_down_tag%0d step %0d samples into the STF, EVM %0.1f dB",
                 sb.got_q[i].tag, offsets[i], record_evm_db(i));
        if (record_evm_db(i) > -25.0)
          fail($sformatf("record %0d is DONE with EVM %0.1f dB, expected below -25.0 dB", i,
                         record_evm_db(i)));
      end
    end
  endtask
