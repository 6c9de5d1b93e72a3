  // BURSTS THAT END EARLY
  // An assertion of the design that fires stops the simulation with an error, which fails
  // these tests as well.

  // One record per descriptor, none closed by the watchdog, and every DONE burst whole.
  function void check_outcomes();
    if (sb.got_q.size() != desc.size())
      fail($sformatf("%0d records for %0d descriptors", sb.got_q.size(), desc.size()));
    foreach (sb.got_q[i]) begin
      fgr_record got;
      fgr_burst  b;
      longint    llrs;
      got = sb.got_q[i];
      if (got.cause == fgr_pkg::CAUSE_WATCHDOG)
        fail($sformatf("record %0d (tag %0h) is ABORTED WATCHDOG with %0d symbols delivered",
                       i, got.tag, got.delivered));
      if (i >= desc.size() || got.status != fgr_pkg::ST_DONE) continue;
      b    = desc[i];
      llrs = longint'(b.llr_beats()) * fgr_pkg::bits_per_tone(b.mod);
      if (got.delivered != b.n_sym || got.llr_count != llrs)
        fail($sformatf("record %0d is DONE with %0d symbols and %0d LLRs, expected %0d and %0d", i,
                       got.delivered, got.llr_count, b.n_sym, llrs));
    end
  endfunction

  // The model with firmware events at the given sample times. Descriptors from first_late on
  // are posted after the event, in the sample time that follows it.
  function void predict_events(longint abort_sample, longint flush_sample, int first_late);
    model = new(num_chains, fft_log2_max);
    model.abort_at = abort_sample;
    model.flush_at = flush_sample;
    for (int i = first_late; i < desc.size(); i++)
      model.post_at[i] = (abort_sample >= 0 ? abort_sample : flush_sample) + 1;
    model.predict(cfg, desc, scene, expects);
    foreach (expects[i]) sb.add(expects[i]);
    cov.sample_scenario(cfg, desc, scene, num_chains);
  endfunction

  // Writes CTRL in the clock in which SAMPLE_CNT first shows sample time target, whatever
  // the sequencer's state.
  task ctrl_at_sample(longint target, int bit_index, output longint clock);
    while (sys.cycle < adc_start_cycle + 4 * target + 13 + longint'(num_chains) - 2)
      @(posedge sys.clk);
    fw.ctrl(bit_index);
    clock = sys.cycle;
  endtask

  // Room for one watchdog period beyond the scene, so that a hung burst shows its record.
  task wait_early();
    wait_done(4 * longint'(scene.length) + 64 * longint'(cfg.watchdog) + 20000);
  endtask

  // Used band of edge_k tones each side of DC, pilots every 14 tones from 7.
  function void band_map(fgr_tb_cfg c, int edge_k);
    int nn;
    nn = c.n();
    for (int k = 0; k < 512; k++) begin
      c.kind[k]  = fgr_pkg::TONE_NULL;
      c.pilot[k] = fgr_pkg::UV_P1;
      c.ltf[k]   = fgr_pkg::fgr_uv_e'(rng.range(0, 3));
    end
    for (int f = 1; f <= edge_k; f++) begin
      c.kind[f]      = (f % 14 == 7) ? fgr_pkg::TONE_PILOT : fgr_pkg::TONE_DATA;
      c.kind[nn - f] = (f % 14 == 7) ? fgr_pkg::TONE_PILOT : fgr_pkg::TONE_DATA;
    end
  endfunction

  // iq_mu 15 keeps the corrector at w = 0 on these scenes, which have no imbalance. The model
  // releases the corrector freeze of an ended burst later than the design, so a moving w
  // would differ in the burst that follows.
  function fgr_tb_cfg early_cfg(int fft_log2, int cp, int chain_mask);
    fgr_tb_cfg c;
    c = new_cfg(fft_log2, cp, chain_mask);
    c.iq_mu = 15;
    return c;
  endfunction

  function fgr_burst early_burst(fgr_pkg::fgr_mod_e mod, int n_train, int n_sym, int start);
    fgr_burst b;
    b = new_burst(cfg, mod, n_sym, start);
    b.n_train = n_train;
    b.snr_db  = 35.0;
    return b;
  endfunction

  // A descriptor whose window opens close before its burst, for a burst right behind another.
  function fgr_burst close_burst(fgr_pkg::fgr_mod_e mod, int n_train, int n_sym, int start);
    fgr_burst b;
    b = early_burst(mod, n_train, n_sym, start);
    b.window_start = start - 60;
    b.window_len   = 120;
    return b;
  endfunction

  // Flush, then abort, with both slots busy, one run each from reset. A's single data symbol
  // is in the back end and B has qualified when CTRL is written, about 90 samples after A's
  // end. The flush runs on chains 0, 1 and 3 with C and D posted after it, and the abort on
  // every chain with C and D queued before it.
  task test_early_flush_busy();
    for (int run_index = 0; run_index < 2; run_index++) begin
      fgr_burst burst[4];
      longint   event_sample, clock;
      bit       abort;
      abort = run_index == 1;
      if (abort) restart();
      cfg = early_cfg(9, 8, abort ? all_chains() : all_chains() & 4'hB);
      cfg.backoff = 5;
      burst[0] = early_burst(fgr_pkg::MOD_QPSK, 2, 1, 3000);
      burst[1] = close_burst(fgr_pkg::MOD_QAM16, 4, 2, burst[0].start + burst[0].length() + 20);
      burst[2] = early_burst(fgr_pkg::MOD_QPSK, 2, 2, burst[1].start + burst[1].length() + 1500);
      burst[3] = early_burst(fgr_pkg::MOD_QAM16, 2, 2, burst[2].start + burst[2].length() + 1500);
      foreach (burst[i]) desc.push_back(burst[i]);
      build_scene(burst[3].start + burst[3].length() + 800);
      scene.convert(rng);
      show_scene();

      // EVENT AFTER B'S QUALIFICATION
      event_sample = probe_qualification(1, -1, -1);
      if (event_sample < burst[0].start + burst[0].length() + 90)
        event_sample = burst[0].start + burst[0].length() + 90;
      $display("early_flush_busy: A ends at %0d, B at %0d, %s at %0d", burst[0].start +
               burst[0].length(), burst[1].start, abort ? "abort" : "flush", event_sample);
      if (abort) predict_events(event_sample, -1, 4);
      else predict_events(-1, event_sample, 2);

      fw.check_id();
      fw.load_bank(cfg);
      fw.commit();
      for (int i = 0; i < (abort ? 4 : 2); i++) fw.post(burst[i]);
      start_adc();
      ctrl_at(event_sample, abort ? fgr_regs_pkg::CTRL_ABORT : fgr_regs_pkg::CTRL_FLUSH, clock);
      if (!abort) for (int i = 2; i < 4; i++) fw.post(burst[i]);
      for (int i = 0; i < 2; i++)
        expect_aborted(i, abort ? fgr_pkg::CAUSE_FW_ABORT : fgr_pkg::CAUSE_FLUSH, clock);

      wait_early();
      for (int i = 0; i < 2; i++)
        require(i, fgr_pkg::ST_ABORTED, abort ? fgr_pkg::CAUSE_FW_ABORT : fgr_pkg::CAUSE_FLUSH);
      for (int i = 2; i < 4; i++) require(i, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
      check_outcomes();
    end
  endtask

  // Last sample time of data window 0 of a flat channel.
  function int first_data_end(fgr_burst b);
    return b.ltf_body() - b.cfg.backoff + b.n_train * b.sym_len() + b.cfg.n() - 1;
  endfunction

  // Signal loss of a burst whose transmitter stops inside its long training. B starts 160
  // samples after A's first data window, so that B qualifies in A's slot while the window
  // that was lost is still in the FFT.
  task test_early_loss_train();
    fgr_burst burst[3];
    cfg = early_cfg(8, 8, all_chains());
    burst[0] = early_burst(fgr_pkg::MOD_QAM256, 4, 2, 3000);
    burst[0].cut = 16 * cfg.stf_reps + 2 * burst[0].sym_len() + cfg.n() / 2;
    burst[1] = close_burst(fgr_pkg::MOD_BPSK, 1, 1, first_data_end(burst[0]) + 160);
    burst[2] = early_burst(fgr_pkg::MOD_QPSK, 2, 2, burst[1].start + burst[1].length() + 1500);
    foreach (burst[i]) desc.push_back(burst[i]);
    build_scene(burst[2].start + burst[2].length() + 800);
    scene.convert(rng);
    show_scene();
    $display("early_loss_train: A stops at %0d, B at %0d", burst[0].start + burst[0].cut,
             burst[1].start);
    predict();
    configure();
    start_adc();
    wait_early();
    require(0, fgr_pkg::ST_TRUNCATED, fgr_pkg::CAUSE_LOST);
    for (int i = 1; i < 3; i++) require(i, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    check_outcomes();
  endtask

  // TREADY low for 2,048 clocks in every 8,192 from A's first LLR beat, so that A's second
  // data symbol finds 78 free entries for its 434 beats. The stalls stop with A's record.
  task test_early_overflow();
    fgr_burst burst[3];
    longint   stall_from;
    int       overruns;
    cfg = early_cfg(9, 8, all_chains());
    band_map(cfg, 234);
    burst[0] = early_burst(fgr_pkg::MOD_QAM16, 1, 3, 3000);
    burst[1] = early_burst(fgr_pkg::MOD_QAM16, 1, 1, burst[0].start + burst[0].length() + 400);
    burst[2] = early_burst(fgr_pkg::MOD_QAM16, 1, 2, burst[1].start + burst[1].length() + 1500);
    foreach (burst[i]) desc.push_back(burst[i]);
    build_scene(burst[2].start + burst[2].length() + 800);
    scene.convert(rng);
    show_scene();
    $display("early_overflow: %0d data tones, B %0d samples after A", cfg.data_tones(),
             burst[1].start - burst[0].start - burst[0].length());
    predict();

    // The symbol that finds no room is A's second, so the index is placed at its admission
    // with a tolerance of a symbol period either way.
    expects[0].delivered_free   = 1;
    expects[0].tones_per_symbol = cfg.data_tones();
    expects[0].bits_per_tone    = fgr_pkg::bits_per_tone(burst[0].mod);
    expects[0].sidx_tol         = burst[0].sym_len();
    expects[0].rec.status       = fgr_pkg::ST_ABORTED;
    expects[0].rec.cause        = fgr_pkg::CAUSE_OVERFLOW;
    expects[0].rec.sidx         = 0;
    if (expects[0].wend.size() > 1) expects[0].rec.sidx = expects[0].wend[1] + model.admit_delay;
    configure();
    start_adc();

    // STALLS
    while (sb.llr_seen == 0) @(posedge sys.clk);
    stall_from = sys.cycle;
    while (sb.records_seen == 0 && sys.cycle - stall_from < 4 * longint'(scene.length)) begin
      sink.hold_low = 2048;
      repeat (8192) begin
        if (sb.records_seen != 0) break;
        @(posedge sys.clk);
      end
    end
    sink.hold_low = 0;

    wait_early();
    require(0, fgr_pkg::ST_ABORTED, fgr_pkg::CAUSE_OVERFLOW);
    if (sb.got_q.size() > 0 && sb.got_q[0].delivered != 1)
      fail($sformatf("A delivered %0d data symbols before the overflow, 1 expected",
                     sb.got_q[0].delivered));
    for (int i = 1; i < 3; i++) require(i, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    check_outcomes();
    fw.read_counter(fgr_regs_pkg::REG_CNT_BUF_OVR, overruns);
    if (overruns != 0) fail($sformatf("CNT_BUF_OVR %0d, expected 0", overruns));
  endtask

  // CTRL.flush right after A's transmitter stops, 12 samples after its second training
  // window. B starts 100 samples after the write and takes A's slot.
  task test_early_flush_train();
    fgr_burst burst[3];
    longint   flush_sample, clock;
    cfg = early_cfg(8, 32, all_chains() & 4'h7);
    burst[0] = early_burst(fgr_pkg::MOD_QPSK, 2, 3, 3000);
    burst[0].cut = 16 * cfg.stf_reps + 2 * burst[0].sym_len() + 12;
    flush_sample = burst[0].start + burst[0].cut;
    burst[1] = close_burst(fgr_pkg::MOD_QPSK, 4, 2, int'(flush_sample) + 100);
    burst[2] = early_burst(fgr_pkg::MOD_QAM16, 2, 2, burst[1].start + burst[1].length() + 1500);
    foreach (burst[i]) desc.push_back(burst[i]);
    build_scene(burst[2].start + burst[2].length() + 800);
    scene.convert(rng);
    show_scene();
    $display("early_flush_train: A stops and the flush comes at %0d, B at %0d", flush_sample,
             burst[1].start);
    predict_events(-1, flush_sample, 1);
    fw.check_id();
    fw.load_bank(cfg);
    fw.commit();
    fw.post(burst[0]);
    start_adc();
    ctrl_at_sample(flush_sample, fgr_regs_pkg::CTRL_FLUSH, clock);
    for (int i = 1; i < 3; i++) fw.post(burst[i]);
    expect_aborted(0, fgr_pkg::CAUSE_FLUSH, clock);
    wait_early();
    require(0, fgr_pkg::ST_ABORTED, fgr_pkg::CAUSE_FLUSH);
    for (int i = 1; i < 3; i++) require(i, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    check_outcomes();
  endtask

  // A stops 90 samples into the body of its only training symbol and B's preamble starts one
  // sample later.
  task test_early_preamble_train();
    fgr_burst burst[3];
    cfg = early_cfg(7, 16, 1);
    burst[0] = early_burst(fgr_pkg::MOD_QPSK, 1, 3, 3000);
    burst[0].cut = 16 * cfg.stf_reps + cfg.cp + 90;
    burst[1] = close_burst(fgr_pkg::MOD_QPSK, 3, 2, burst[0].start + burst[0].cut + 1);
    burst[2] = early_burst(fgr_pkg::MOD_QAM16, 2, 2, burst[1].start + burst[1].length() + 1500);
    foreach (burst[i]) desc.push_back(burst[i]);
    build_scene(burst[2].start + burst[2].length() + 800);
    scene.convert(rng);
    show_scene();
    run_early();
    require(0, fgr_pkg::ST_TRUNCATED, fgr_pkg::CAUSE_PREAMBLE);
    for (int i = 1; i < 3; i++) require(i, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    check_outcomes();
  endtask

  task run_early();
    predict();
    configure();
    start_adc();
    wait_early();
  endtask

  // A gain step in A's third training symbol, and a bank with N = 64 committed behind A, so
  // the banks swap as soon as A's record has been accepted.
  task test_early_gain_swap();
    fgr_tb_cfg   next_cfg;
    fgr_burst    burst[3];
    logic [31:0] status;
    int          step_at;
    cfg = early_cfg(7, 8, 1);
    next_cfg = early_cfg(6, 16, 1);
    burst[0] = early_burst(fgr_pkg::MOD_BPSK, 4, 3, 3000);
    cfg = next_cfg;
    burst[1] = early_burst(fgr_pkg::MOD_QPSK, 2, 3, burst[0].start + burst[0].length() + 1500);
    burst[2] = early_burst(fgr_pkg::MOD_QAM16, 2, 3, burst[1].start + burst[1].length() + 1500);
    cfg = burst[0].cfg;
    foreach (burst[i]) desc.push_back(burst[i]);
    build_scene(burst[2].start + burst[2].length() + 800);
    step_at = burst[0].start + 16 * cfg.stf_reps + 2 * burst[0].sym_len() + 40;
    scene.gain_step_by(0, step_at, 2);
    scene.convert(rng);
    show_scene();
    $display("early_gain_swap: step at %0d, N %0d then N %0d", step_at, cfg.n(), next_cfg.n());
    predict();

    fw.check_id();
    fw.load_bank(cfg);
    fw.commit();
    fw.post(burst[0]);
    for (int poll = 0; poll < 2000; poll++) begin
      fw.read_status(status);
      if (!status[fgr_regs_pkg::STATUS_COMMIT_PEND]) break;
    end
    if (status[fgr_regs_pkg::STATUS_COMMIT_PEND]) fail("first bank not swapped in");
    fw.load_bank(next_cfg);
    fw.commit();
    fw.post(burst[1]);
    fw.post(burst[2]);
    start_adc_now();
    wait_early();
    require(0, fgr_pkg::ST_ABORTED, fgr_pkg::CAUSE_GAIN_STEP);
    for (int i = 1; i < 3; i++) require(i, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    check_outcomes();
  endtask

  // At N = 512 with four chains A stops 200 samples into its second data symbol, and B's
  // preamble starts 8 samples after the stop. +cp and +stop_symbol change the prefix and the
  // data symbol of the stop for diagnosis.
  task test_early_preamble_512();
    fgr_burst burst[2];
    int       cp, stop_symbol;
    if (!$value$plusargs("cp=%d", cp)) cp = 8;
    if (!$value$plusargs("stop_symbol=%d", stop_symbol)) stop_symbol = 1;
    cfg = early_cfg(9, cp, all_chains());
    burst[0] = early_burst(fgr_pkg::MOD_QAM16, 1, 4, 3000);
    burst[0].cut = 16 * cfg.stf_reps + (1 + stop_symbol) * burst[0].sym_len() + 200;
    burst[1] = close_burst(fgr_pkg::MOD_QAM16, 2, 2, burst[0].start + burst[0].cut + 8);
    foreach (burst[i]) desc.push_back(burst[i]);
    build_scene(burst[1].start + burst[1].length() + 800);
    scene.convert(rng);
    show_scene();
    run_early();
    require(0, fgr_pkg::ST_TRUNCATED, fgr_pkg::CAUSE_PREAMBLE);
    require(1, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    check_outcomes();
  endtask
