  // CHANNEL DRAWS
  function void draw_channel(fgr_burst b, real snr_low, real snr_high);
    b.rayleigh(rng);
    b.snr_db = snr_low + (snr_high - snr_low) * rng.uniform();
    b.cfo_hz = 200.0e3 * (2.0 * rng.uniform() - 1.0);
  endfunction

  // About 1 dB and 2 degrees on every chain, each chain with its own size and signs.
  function void draw_imbalance();
    for (int c = 0; c < 4; c++) begin
      scene.amp_db[c]    = (rng.chance(0.5) ? 1.0 : -1.0) * (0.8 + 0.2 * rng.uniform());
      scene.phase_deg[c] = (rng.chance(0.5) ? 2.0 : -2.0) * (0.8 + 0.2 * rng.uniform());
      scene.dc_re[c]     = rng.range(-120, 120);
      scene.dc_im[c]     = rng.range(-120, 120);
    end
  endfunction

  // A burst sent this loud clips at the ADC, in its short training or in its data.
  function void draw_clipping(fgr_burst b, real chance);
    if (rng.chance(chance)) b.rms = 900.0 + 700.0 * rng.uniform();
  endfunction

  // Tone 20 to 26 dB below the burst, from 200 samples before it to its end.
  function void draw_cw(fgr_burst b, real chance);
    real hz;
    if (!rng.chance(chance)) return;
    hz = (rng.chance(0.5) ? 1.0 : -1.0) * (0.3e6 + 5.7e6 * rng.uniform());
    scene.add_cw(b.rms * $pow(10.0, -(20.0 + 6.0 * rng.uniform()) / 20.0), hz, b.start - 200,
                 b.start + b.length(), rng);
  endfunction

  // Gain steps of one to three codes either way. A step in the gap before a burst only blanks,
  // and a step in its data aborts it when the chain is enabled. Both are kept clear of the
  // preamble, where the outcome would hang on the detector's exact state.
  function void draw_gain_steps(real gap_chance, real data_chance);
    int gap_from;
    gap_from = 1500;
    foreach (desc[i]) begin
      fgr_burst b;
      int       data_at, chain, delta;
      b = desc[i];
      chain = rng.range(0, num_chains - 1);
      delta = rng.chance(0.5) ? rng.range(1, 3) : -rng.range(1, 3);
      if (b.start - 300 > gap_from && rng.chance(gap_chance)) begin
        scene.gain_step_by(chain, rng.range(gap_from, b.start - 300), delta);
      end else if (b.present && rng.chance(data_chance)) begin
        data_at = b.start + 16 * cfg.stf_reps + b.n_train * b.sym_len();
        scene.gain_step_by(chain, data_at + rng.range(0, b.n_sym * b.sym_len() - 1), delta);
      end
      gap_from = b.start + b.length() + 300;
    end
  endfunction

  // +drop_cw and +drop_steps remove the drawn tones or gain steps after the draw, so the
  // rest of the scene stays the same for diagnosis.
  function void apply_drops();
    if ($test$plusargs("drop_cw")) begin
      scene.cw_amp.delete();
      scene.cw_hz.delete();
      scene.cw_start.delete();
      scene.cw_stop.delete();
      scene.cw_phase.delete();
    end
    if ($test$plusargs("drop_steps"))
      for (int c = 0; c < 4; c++) foreach (scene.agc[c][n]) scene.agc[c][n] = scene.agc_code0;
  endfunction

  function void show_scene();
    foreach (desc[i])
      $display("scene: tag %0h at %0d, %s, n_train %0d, n_sym %0d, %0.1f dB SNR, %0.0f Hz, rms %0.0f",
               desc[i].tag, desc[i].start, desc[i].mod.name(), desc[i].n_train, desc[i].n_sym,
               desc[i].snr_db, desc[i].cfo_hz, desc[i].rms);
    foreach (scene.cw_amp[i])
      $display("scene: CW %0.0f steps at %0.0f Hz from %0d to %0d", scene.cw_amp[i], scene.cw_hz[i],
               scene.cw_start[i], scene.cw_stop[i]);
    for (int c = 0; c < num_chains; c++) begin
      for (int n = 1; n < scene.length; n++)
        if (scene.agc[c][n] != scene.agc[c][n-1])
          $display("scene: chain %0d gain code %0d from %0d", c, scene.agc[c][n], n);
      $display("scene: chain %0d %0.2f dB %0.2f deg, DC %0.0f %0.0f, %0d clipped samples", c,
               scene.amp_db[c], scene.phase_deg[c], scene.dc_re[c], scene.dc_im[c],
               scene.clipped[c]);
    end
  endfunction

  // COUNTERS AND OUTCOMES
  // Every trigger that no burst took must have been rejected. Timing failures also count in
  // CNT_REJECT, so the tests that use this also require TIMEOUT with cause NONE.
  task check_rejects(int taken);
    int triggers, rejects, timeouts;
    fw.read_counter(fgr_regs_pkg::REG_CNT_TRIG, triggers);
    fw.read_counter(fgr_regs_pkg::REG_CNT_REJECT, rejects);
    fw.read_counter(fgr_regs_pkg::REG_CNT_TIMEOUT, timeouts);
    $display("MEASURE counters %0d triggers, %0d rejected, %0d timeouts", triggers, rejects,
             timeouts);
    if (rejects == 0) fail("CNT_REJECT did not move");
    if (triggers - rejects != taken)
      fail($sformatf("%0d triggers and %0d rejects with %0d bursts taken", triggers, rejects, taken));
    if (timeouts != count_status(fgr_pkg::ST_TIMEOUT))
      fail($sformatf("CNT_TIMEOUT %0d against %0d TIMEOUT records", timeouts,
                     count_status(fgr_pkg::ST_TIMEOUT)));
  endtask

  function int count_status(fgr_pkg::fgr_status_e status);
    int count;
    count = 0;
    foreach (sb.got_q[i]) if (sb.got_q[i].status == status) count++;
    return count;
  endfunction

  // A gain-step abort carries the step's sample time minus 4, and exactly the data windows
  // that end before the step are delivered. The windows follow from the timing point of a
  // flat channel, the body of training symbol 0 minus backoff, and lie far enough from the
  // step that a sample of timing error does not change the count.
  function void require_step(int index, int step_at);
    fgr_burst b;
    longint   first_end;
    int       delivered;
    require(index, fgr_pkg::ST_ABORTED, fgr_pkg::CAUSE_GAIN_STEP);
    if (index >= sb.got_q.size()) return;
    b = desc[index];
    first_end = longint'(b.ltf_body()) - b.cfg.backoff + longint'(b.n_train) * b.sym_len() +
                b.cfg.n() - 1;
    delivered = 0;
    for (int s = 0; s < b.n_sym; s++)
      if (first_end + longint'(s) * b.sym_len() < longint'(step_at)) delivered++;
    if (longint'(sb.got_q[index].sidx) != longint'(step_at) - 4)
      fail($sformatf("record %0d sample index %0d for a step at %0d, %0d expected", index,
                     sb.got_q[index].sidx, step_at, step_at - 4));
    if (sb.got_q[index].delivered != delivered)
      fail($sformatf("record %0d delivered %0d data symbols, %0d end before the step at %0d", index,
                     sb.got_q[index].delivered, delivered, step_at));
  endfunction

  function void require_not(int index, fgr_pkg::fgr_status_e status);
    if (index >= sb.got_q.size()) fail($sformatf("record %0d missing", index));
    else if (sb.got_q[index].status == status)
      fail($sformatf("record %0d is %s", index, status.name()));
  endfunction

  // INTERFERER AND CLIPPING WITHOUT A PREAMBLE
  // Two windows, each with a CW only. The second tone is strong but stays below CLIP_CODE.
  task test_cw_only();
    fgr_burst first, second;
    cfg = new_cfg(6, 16, all_chains());
    first = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, 2600);
    first.present      = 0;
    first.window_start = 2000;
    first.window_len   = 600;
    second = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, 4100);
    second.present      = 0;
    second.window_start = 3500;
    second.window_len   = 600;
    desc.push_back(first);
    desc.push_back(second);
    build_scene(4800);
    scene.add_cw(400.0, 1.1e6, 1900, 2800, rng);
    scene.add_cw(1200.0, -3.3e6, 3300, 4300, rng);
    scene.convert(rng);
    show_scene();
    run_scenario();
    require(0, fgr_pkg::ST_TIMEOUT, fgr_pkg::CAUSE_NONE);
    require(1, fgr_pkg::ST_TIMEOUT, fgr_pkg::CAUSE_NONE);
    check_rejects(0);
  endtask

  // Clipped OFDM data with no short training in the first window, and a whole burst
  // clipped at the rails in the second, whose plateau carries the clip flag.
  task test_clip_only();
    fgr_burst first, second, data_only;
    cfg = new_cfg(6, 16, all_chains());
    first = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, 2600);
    first.present      = 0;
    first.window_start = 2000;
    first.window_len   = 700;
    second = new_burst(cfg, fgr_pkg::MOD_QAM16, 4, 3600);
    second.window_start = 3500;
    second.window_len   = 600;
    second.rms          = 3000.0;
    desc.push_back(first);
    desc.push_back(second);
    build_scene(4800);

    // DATA SYMBOLS WITHOUT TRAINING
    data_only = new(cfg.copy());
    data_only.present = 0;
    data_only.mod     = fgr_pkg::MOD_QAM64;
    data_only.n_train = 1;
    data_only.n_sym   = 6;
    data_only.start   = 2100 - 16 * cfg.stf_reps - cfg.n() - cfg.cp;
    data_only.rms     = 3000.0;
    fgr_tx::build(data_only, rng);
    for (int i = 0; i < 16 * cfg.stf_reps + cfg.n() + cfg.cp; i++) begin
      data_only.tx_re[i] = 0.0;
      data_only.tx_im[i] = 0.0;
    end
    scene.add_burst(data_only, rng);

    scene.convert(rng);
    show_scene();
    run_scenario();
    require(0, fgr_pkg::ST_TIMEOUT, fgr_pkg::CAUSE_NONE);
    require(1, fgr_pkg::ST_TIMEOUT, fgr_pkg::CAUSE_NONE);
    check_rejects(0);
  endtask

  // A burst with a tone 20 dB below it, which must qualify and end DONE, then a burst under a
  // tone 20 dB above it, which the lag-1 rule rejects on every trigger.
  task test_cw_burst();
    fgr_burst faint, buried;
    cfg = new_cfg(6, 16, all_chains());
    faint = new_burst(cfg, fgr_pkg::MOD_QAM16, 4, 2400);
    faint.snr_db = 30.0;
    buried = new_burst(cfg, fgr_pkg::MOD_QAM16, 4, 4000);
    buried.rms          = 100.0;
    buried.snr_db       = 30.0;
    buried.window_start = 3800;
    buried.window_len   = 400;
    desc.push_back(faint);
    desc.push_back(buried);
    build_scene(5000);
    scene.add_cw(40.0, 2.2e6, faint.start, faint.start + faint.length(), rng);
    scene.add_cw(1000.0, -0.7e6, 3700, 4700, rng);
    scene.convert(rng);
    show_scene();
    run_scenario();
    require(0, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    require(1, fgr_pkg::ST_TIMEOUT, fgr_pkg::CAUSE_NONE);
    check_rejects(1);
  endtask

  // SHORT TRAINING OF EIGHT REPETITIONS AT 6 DB
  // The fine estimate is the angle of the prefix correlation over (cp - D) sample pairs per
  // training symbol and enabled chain, with D = cp/4 on a flat channel. For M pairs at a per-sample SNR
  // rho its standard deviation is sqrt((1/rho + 1/(2 rho^2)) / M) rad, and N samples of lag
  // turn that into Hz. The bound is four of these plus 200 Hz for the CORDIC and NCO steps.
  task test_stf8_cfo();
    fgr_burst first, second;
    int       enabled;
    real      rho, pairs, sigma_hz, bound;
    cfg = new_cfg(6, 16, all_chains());
    cfg.stf_reps = 8;
    first  = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, 3000);
    second = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, 3000 + first.length() + 900);
    first.cfo_hz  = 200.0e3;
    second.cfo_hz = -200.0e3;
    desc.push_back(first);
    desc.push_back(second);
    foreach (desc[i]) begin
      desc[i].snr_db  = 6.0;
      desc[i].n_train = 4;
    end
    build_scene(second.start + second.length() + 800);
    scene.convert(rng);
    show_scene();
    run_scenario();

    enabled = 0;
    for (int c = 0; c < num_chains; c++) if (cfg.chain_mask[c]) enabled++;
    rho      = $pow(10.0, 6.0 / 10.0);
    pairs    = real'((cfg.cp - cfg.cp / 4) * 4 * enabled);
    sigma_hz = $sqrt((1.0 / rho + 1.0 / (2.0 * rho * rho)) / pairs) * fgr_scene::FS /
               (2.0 * fgr_math::PI * cfg.n());
    bound    = 4.0 * sigma_hz + 200.0;
    foreach (desc[i]) begin
      real error_hz;
      require(i, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
      if (i >= sb.got_q.size()) continue;
      error_hz = real'(sb.got_q[i].cfo) * fgr_scene::FS / 16777216.0 - desc[i].cfo_hz;
      $display("MEASURE fine_cfo_error_tag%0h %0.0f Hz (bound %0.0f Hz, %0.0f Hz true)",
               desc[i].tag, error_hz, bound, desc[i].cfo_hz);
      if (error_hz > bound || error_hz < -bound)
        fail($sformatf("fine CFO error %0.0f Hz over %0.0f Hz", error_hz, bound));
    end

    // The coarse load must take effect before the first LTF prefix sample at s0 + 128. The
    // design's load is not at a port, so this reads the model's, which the record's CFO and
    // every training tone then confirm.
    foreach (model.all[i]) begin
      longint load_at;
      load_at = model.all[i].qual_n + model.load_delay - desc[i].start;
      $display("MEASURE nco_load_tag%0h s0+%0d (model, first LTF prefix sample s0+128)",
               desc[i].tag, load_at);
      if (load_at >= 128) fail($sformatf("coarse load at s0+%0d", load_at));
    end
  endtask

  // GAIN STEPS IN THE BURST
  function int step_burst(int n_train, int n_sym);
    cfg = new_cfg(6, 16, all_chains());
    desc.push_back(new_burst(cfg, fgr_pkg::MOD_QAM16, n_sym, 3000));
    desc[0].n_train = n_train;
    desc[0].snr_db  = 30.0;
    build_scene(3000 + desc[0].length() + 800);
    return 3000 + 16 * cfg.stf_reps;
  endfunction

  // Gain step on chain 0 inside the third data symbol.
  task test_gain_step_data();
    int step_at;
    step_at = step_burst(2, 6) + 4 * (cfg.n() + cfg.cp) + 40;
    scene.gain_step_by(0, step_at, 2);
    scene.convert(rng);
    show_scene();
    run_scenario();
    require_step(0, step_at);
  endtask

  // Gain step in the body of training symbol 0, after the timing point but before fine
  // timing can have announced it. The step still counts, because counting starts at the
  // timing point.
  task test_gain_step_ltf0();
    int step_at;
    step_at = step_burst(2, 4) + cfg.cp + 24;
    scene.gain_step_by(0, step_at, -2);
    scene.convert(rng);
    show_scene();
    run_scenario();
    require_step(0, step_at);
  endtask

  // Gain step in the prefix of training symbol 0, before the timing point (body start minus
  // backoff), so the burst is not aborted.
  task test_gain_step_prefix();
    int step_at;
    step_at = step_burst(2, 4) + 1;
    scene.gain_step_by(0, step_at, 2);
    scene.convert(rng);
    show_scene();
    run_scenario();
    require_not(0, fgr_pkg::ST_ABORTED);
  endtask
