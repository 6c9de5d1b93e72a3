  // HOLD, STATUS AND SATURATION RULES

  // CTRL.abort between the qualification and the timing point, with TREADY held low. The AGC
  // hold and STATUS.hold must drop two clocks after the write, and the IQ freeze must end
  // once the record is ready at SAMPLE_CNT = C + 16, whatever the stream does. CHAIN_W of
  // chain 0 shows the freeze, because the burst stays on the air for about 800 more samples
  // and the corrector moves on its 1 dB and 2 degrees.
  task test_hold_abort_acq();
    fgr_burst    b;
    longint      abort_sample, clock, ready_sample;
    logic [31:0] status, word, first_w;
    bit          moved, hold_seen;
    cfg = new_cfg(6, 16, all_chains());
    b   = new_burst(cfg, fgr_pkg::MOD_QPSK, 8, 3000);
    b.snr_db = 35.0;
    desc.push_back(b);
    build_scene(b.start + b.length() + 1500);
    imbalance(1.0, 2.0);
    scene.convert(rng);
    abort_sample = probe_qualification(0, -1, -1);
    model = new(num_chains, fft_log2_max);
    model.abort_at = abort_sample;
    model.predict(cfg, desc, scene, expects);
    foreach (expects[i]) sb.add(expects[i]);
    fw.check_id();
    fw.load_bank(cfg);
    fw.commit();
    fw.post(b);
    start_adc();

    // ABORT WITH THE STREAM STALLED
    sink.hold_low = 1 << 30;
    ctrl_at(abort_sample, fgr_regs_pkg::CTRL_ABORT, clock);
    expect_aborted(0, fgr_pkg::CAUSE_FW_ABORT, clock);

    // The first sample is taken one clock late, because a read just after an edge can see
    // the value from before it.
    repeat (3) @(posedge sys.clk);
    hold_seen = 0;
    repeat (400) begin
      if (adc_vif.agc_hold !== 1'b0) hold_seen = 1;
      @(posedge sys.clk);
    end
    if (hold_seen) fail("o_agc_hold high after two clocks from the CTRL.abort write, low expected");
    fw.read_status(status);
    if (status[fgr_regs_pkg::STATUS_HOLD])
      fail($sformatf("STATUS 0x%08h shows hold after the abort, clear expected", status));

    // FREEZE AFTER THE RECORD IS READY
    ready_sample = counter_at(clock) + 16;
    while (sys.cycle < adc_start_cycle + 4 * (ready_sample + 8)) @(posedge sys.clk);
    apb.read(fgr_regs_pkg::REG_CHAIN_W0, first_w);
    moved = 0;
    while (!moved && sys.cycle < adc_start_cycle + 4 * (ready_sample + 600)) begin
      repeat (40) @(posedge sys.clk);
      apb.read(fgr_regs_pkg::REG_CHAIN_W0, word);
      if (word != first_w) moved = 1;
    end
    $display("MEASURE hold_abort_acq CHAIN_W0 0x%08h then 0x%08h with TREADY low, %s",
             first_w, word, moved ? "moved" : "frozen");
    if (!moved)
      fail($sformatf("CHAIN_W0 stayed 0x%08h for 600 sample times from the record's ready time %0d",
                     first_w, ready_sample));
    sink.hold_low = 0;
    wait_done(4 * longint'(scene.length) + 20000);
    require(0, fgr_pkg::ST_ABORTED, fgr_pkg::CAUSE_FW_ABORT);
  endtask

  // STATUS.seq read back to back from A's STF until B qualifies, while B waits in the queue.
  // A read takes two clocks, so the same scene runs twice from reset with the reads in the
  // other clock phase, and every clock is read in one of the runs.
  task test_seq_no_idle();
    for (int phase = 0; phase < 2; phase++) begin
      fgr_burst first, second;
      if (phase == 1) restart();
      rng = new(longint'(seed));
      cfg = new_cfg(6, 16, all_chains());
      first  = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, 3000);
      second = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, first.start + first.length() + 1000);
      desc.push_back(first);
      desc.push_back(second);
      build_scene(second.start + second.length() + 800);
      scene.convert(rng);
      predict();
      configure();
      start_adc();
      poll_not_idle(phase, first.start, model.all[1].qual_n - 8, "B", 1);
      wait_done(4 * longint'(scene.length) + 20000);
      require(0, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
      require(1, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    end
  endtask

  // STATUS.seq from sample time first up to stop, read in the given clock phase of the
  // strobes, must never show IDLE.
  task poll_not_idle(int phase, longint first, longint stop, string waiting, bit need_acq);
    string  trail;
    int     state, last_state;
    longint clock;
    bit     acq_seen;
    while (sys.cycle < adc_start_cycle + 4 * first) @(posedge sys.clk);
    while ((sys.cycle - adc_start_cycle) % 2 != phase) @(posedge sys.clk);
    trail      = "";
    last_state = -1;
    acq_seen   = 0;
    while (sys.cycle < adc_start_cycle + 4 * stop) begin
      read_seq(state, clock);
      if (state != last_state) trail = {trail, $sformatf(" %0d", state)};
      last_state = state;
      if (state == fgr_regs_pkg::SEQ_ACQ) acq_seen = 1;
      if (state == fgr_regs_pkg::SEQ_IDLE)
        fail($sformatf("phase %0d: STATUS.seq IDLE at clock %0d while %s waits", phase, clock,
                       waiting));
    end
    $display("seq_no_idle: phase %0d, states read up to %s:%s", phase, waiting, trail);
    if (need_acq && !acq_seen) fail($sformatf("phase %0d: ACQ never read", phase));
  endtask

  // Five samples with I at full scale on chain 0, 52 to 71 sample times after the timing
  // point and before fine timing reports it. With sat_limit 3 the fourth ends the burst
  // SATURATED. Where the samples lie inside the timing search they can make it fail, so the
  // first offset at which the model still finds the timing point is taken. The model is not
  // asked for the outcome, because it counts saturation only from the timing report on.
  task test_sat_before_report();
    fgr_burst  first, second;
    fgr_model  probe;
    fgr_expect scratch[$];
    longint    t_point;
    int        offset;
    cfg = new_cfg(7, 16, 1);
    cfg.sat_limit = 3;
    first  = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, 3000);
    second = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, first.start + first.length() + 1500);
    first.snr_db  = 35.0;
    second.snr_db = 35.0;
    desc.push_back(first);
    desc.push_back(second);
    build_scene(second.start + second.length() + 800);
    scene.convert(rng);
    probe = new(num_chains, fft_log2_max);
    probe.predict(cfg, desc, scene, scratch);
    t_point = probe.all[0].t_point;

    // PLACEMENT
    offset = -1;
    for (int trial = 52; trial <= 67 && offset < 0; trial++) begin
      int saved[5];
      for (int i = 0; i < 5; i++) begin
        saved[i] = scene.adc_i[0][t_point + trial + i];
        scene.adc_i[0][t_point + trial + i] = 2047;
      end
      scratch.delete();
      probe = new(num_chains, fft_log2_max);
      probe.predict(cfg, desc, scene, scratch);
      if (probe.all[0].t_point == t_point) offset = trial;
      else for (int i = 0; i < 5; i++) scene.adc_i[0][t_point + trial + i] = saved[i];
    end
    if (offset < 0) begin
      fail("no offset from 52 to 67 keeps the timing point");
      return;
    end
    $display("sat_before_report: timing point %0d, full-scale samples %0d to %0d", t_point,
             t_point + offset, t_point + offset + 4);
    run_free();
    require(0, fgr_pkg::ST_SATURATED, fgr_pkg::CAUSE_NONE);
    if (sb.got_q.size() > 0 &&
        (sb.got_q[0].sidx != t_point || sb.got_q[0].delivered != 0))
      fail($sformatf("record 0 has sample index %0d and %0d symbols, expected %0d and none",
                     sb.got_q[0].sidx, sb.got_q[0].delivered, t_point));
    judge_burst(1, 0, -20.0);
  endtask

  // Half of the used tones are pilots, one in every pair of a full map, at N = 128, 256 and
  // 512 on every chain, cp 8, 16-QAM, four data symbols, LMS on, TREADY high. Every data
  // symbol must meet 8(N + cp) clocks.
  task test_latency_pilots_half();
    for (int l = 7; l <= fft_log2_max; l++) begin
      fgr_tb_cfg c;
      c = new_cfg(l, 8, all_chains());
      c.full_map(rng);
      for (int k = 1; k < c.n() / 2; k++)
        if (c.kind[k] != fgr_pkg::TONE_NULL && c.kind[c.n() - k] != fgr_pkg::TONE_NULL) begin
          c.kind[k]  = fgr_pkg::TONE_PILOT;
          c.pilot[k] = fgr_pkg::fgr_uv_e'(rng.range(0, 3));
        end
      restart();
      cfg = c;
      desc.push_back(new_burst(cfg, fgr_pkg::MOD_QAM16, 4, 3000));
      build_scene(3000 + desc[0].length() + 800);
      scene.convert(rng);
      $display("latency_pilots_half: N %0d, %0d pilot and %0d data tones, %0d pilot entries", c.n(),
               c.used_tones() - c.data_tones(), c.data_tones(), pilot_entries(c));
      run_scenario();
      void'(check_latency($sformatf("pilots_half_n%0d", c.n())));
    end
  endtask

  // One chain, N = 64, cp 16, flat channel, QPSK, four training and eight data symbols at 7
  // to 16 dB. The mean size of the LLRs must follow the tone's SNR: a QPSK LLR is a·SNR·M,
  // whose mean over the tones is SNR/2 with the quarter scale. We allow 1.5 dB for the MMSE
  // scale, the estimate and the clamp at 31. The record's noise must not sit at its limit of
  // 65535.
  task test_llr_low_snr();
    real snr_list[4] = '{7.0, 10.0, 13.0, 16.0};
    foreach (snr_list[i]) begin
      fgr_burst b;
      real      total, mean, tone_snr, error_db;
      int       count;
      restart();
      port_clear();
      cfg = new_cfg(6, 16, 1);
      b   = new_burst(cfg, fgr_pkg::MOD_QPSK, 8, 3000);
      b.n_train = 4;
      b.snr_db  = snr_list[i];
      desc.push_back(b);
      build_scene(b.start + b.length() + 800);
      scene.convert(rng);
      run_scenario();
      total = 0.0;
      count = 0;
      foreach (port_beat[j])
        for (int bit_index = 0; bit_index < 2; bit_index++) begin
          int value;
          value = be_llr(port_beat[j], bit_index);
          total += real'(value < 0 ? -value : value);
          count++;
        end
      mean     = (count > 0) ? total / real'(count) : 0.0;
      tone_snr = $pow(10.0, b.snr_db / 10.0) * real'(cfg.n()) / real'(cfg.used_tones());
      error_db = fgr_math::db10(mean / (tone_snr / 2.0));
      $display("MEASURE llr_low_snr_%0d mean |LLR| %0.2f against %0.2f (%0.2f dB), noise 0x%04h",
               int'(b.snr_db), mean, tone_snr / 2.0, error_db,
               (sb.got_q.size() > 0) ? sb.got_q[0].noise[0] : 16'h0);
      require(0, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
      if (count == 0) fail($sformatf("%0.0f dB: no LLR seen", b.snr_db));
      else if (error_db > 1.5 || error_db < -1.5)
        fail($sformatf("%0.0f dB: mean |LLR| %0.2f, expected %0.2f within 1.5 dB", b.snr_db, mean,
                       tone_snr / 2.0));
      if (sb.got_q.size() > 0 && sb.got_q[0].noise[0] == 16'hFFFF)
        fail($sformatf("%0.0f dB: record noise 65535, at its limit", b.snr_db));
    end
  endtask
