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
