class fgr_env;
  virtual fgr_sys_if  sys;
  virtual fgr_apb_if  apb_vif;
  virtual fgr_adc_if  adc_vif;
  virtual fgr_axis_if axis_vif;
  int                 num_chains;
  int                 fft_log2_max;
  int                 seed;
  string              test;
  int                 failures;

  fgr_rng             rng;
  fgr_apb_drv         apb;
  fgr_adc_drv         adc;
  fgr_axis_sink       sink;
  fgr_scoreboard      sb;
  fgr_fw              fw;
  fgr_model           model;
  fgr_cov             cov;

  // SCENARIO
  fgr_tb_cfg          cfg;
  fgr_burst           desc[$];
  fgr_scene           scene;
  fgr_expect          expects[$];
  longint             adc_start_cycle;   // clock of the first strobe of sample 0
  int                 next_tag;

  function new(virtual fgr_sys_if sys_in, virtual fgr_apb_if apb_in, virtual fgr_adc_if adc_in,
               virtual fgr_axis_if axis_in, int num_chains_in, int fft_log2_max_in);
    sys          = sys_in;
    apb_vif      = apb_in;
    adc_vif      = adc_in;
    axis_vif     = axis_in;
    num_chains   = num_chains_in;
    fft_log2_max = fft_log2_max_in;
    failures     = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "burst_qpsk";
    rng  = new(longint'(seed));
    apb  = new(apb_in);
    adc  = new(adc_in);
    sink = new(axis_in, rng);
    sb   = new(sink.beats);
    fw   = new(apb, num_chains, fft_log2_max);
    cov  = new();
  endfunction

  function void fail(string why);
    $display("RESULT FAIL %s: %s", test, why);
    failures++;
  endfunction

  function int all_chains();
    return (1 << num_chains) - 1;
  endfunction

  // SCENARIO BUILDING
  function fgr_tb_cfg new_cfg(int fft_log2, int cp, int chain_mask);
    fgr_tb_cfg c;
    c = new();
    c.fft_log2   = fft_log2;
    c.cp         = cp;
    c.chain_mask = chain_mask;
    c.default_map(rng);
    return c;
  endfunction

  // A descriptor with its burst at sample time start, window around the preamble.
  function fgr_burst new_burst(fgr_tb_cfg c, fgr_pkg::fgr_mod_e mod, int n_sym, int start);
    fgr_burst b;
    b = new(c);
    b.mod          = mod;
    b.n_train      = 2;
    b.n_sym        = n_sym;
    b.tag          = 'h100 + next_tag;
    next_tag++;
    b.start        = start;
    b.window_start = start - 100;
    b.window_len   = 200;
    return b;
  endfunction

  function void build_scene(int length);
    scene = new(length);
    foreach (desc[i]) begin
      if (!desc[i].present) continue;
      fgr_tx::build(desc[i], rng);
      scene.add_burst(desc[i], rng);
    end
  endfunction

  // Continuous OFDM signal with no descriptor, so that the IQ corrector converges. With
  // +preroll_pilots=0 its pilot tones carry random data instead of fixed values.
  function void add_preroll(int start, int length);
    fgr_burst b;
    int       pilots;
    b = new(cfg.copy());
    if ($value$plusargs("preroll_pilots=%d", pilots) && pilots == 0)
      for (int k = 0; k < 512; k++)
        if (b.cfg.kind[k] == fgr_pkg::TONE_PILOT) b.cfg.kind[k] = fgr_pkg::TONE_DATA;
    b.present = 0;
    b.mod     = fgr_pkg::MOD_QAM16;
    b.n_train = 1;
    b.n_sym   = length / (cfg.n() + cfg.cp);
    b.start   = start;
    fgr_tx::build(b, rng);
    scene.add_burst(b, rng);
  endfunction

  // RUNNING
  task reset(int clocks = 8);
    sys.rst_n <= 1'b0;
    apb.idle();
    adc.idle();
    repeat (clocks) @(posedge sys.clk);
    sys.rst_n <= 1'b1;
    @(posedge sys.clk);
  endtask

  task configure();
    fw.check_id();
    fw.load_bank(cfg);
    fw.commit();
    foreach (desc[i]) fw.post(desc[i]);
  endtask

  function void predict();
    model = new(num_chains, fft_log2_max);
    model.predict(cfg, desc, scene, expects);
    foreach (expects[i]) sb.add(expects[i]);
    cov.sample_scenario(cfg, desc, scene, num_chains);
  endfunction

  // The first strobe comes adc_gap clocks after the last post (+adc_gap, 64 by default).
  // The swap also waits for the pair schedule (N + 2 clocks), which can outlast the gap
  // for N >= 128, so STATUS is polled until the commit is no longer pending.
  task start_adc();
    int          gap;
    logic [31:0] status;
    if (!$value$plusargs("adc_gap=%d", gap)) gap = 64;
    repeat (gap) @(posedge sys.clk);
    for (int poll = 0; poll < 2000; poll++) begin
      fw.read_status(status);
      if (!status[fgr_regs_pkg::STATUS_COMMIT_PEND]) break;
    end
    if (status[fgr_regs_pkg::STATUS_COMMIT_PEND]) fail("banks not swapped before the first strobe");
    adc.scene       = scene;
    adc.next_sample = 0;
    adc_start_cycle = sys.cycle + 1;
    fork
      adc.play();
    join_none
  endtask

  // Waits for every expected record, then lets the stream run dry.
  task wait_done(longint limit_cycles);
    longint start;
    start = sys.cycle;
    while (sb.records_seen < expects.size() && sys.cycle - start < limit_cycles)
      @(posedge sys.clk);
    repeat (2000) @(posedge sys.clk);
    if (sb.records_seen < expects.size())
      fail($sformatf("%0d of %0d records after %0d clocks", sb.records_seen, expects.size(),
                     limit_cycles));
  endtask

  // One complete scenario with the standard firmware flow.
  task run_scenario();
    predict();
    configure();
    start_adc();
    wait_done(4 * longint'(scene.length) + 20000);
  endtask

  // Outcome that the requirement or review case demands, whatever the model predicts.
  function void require(int index, fgr_pkg::fgr_status_e status, fgr_pkg::fgr_cause_e cause);
    if (index >= sb.got_q.size()) begin
      fail($sformatf("record %0d missing, %s required", index, status.name()));
    end else if (sb.got_q[index].status != status || sb.got_q[index].cause != cause) begin
      fail($sformatf("record %0d is %s %s, required %s %s", index, sb.got_q[index].status.name(),
                     sb.got_q[index].cause.name(), status.name(), cause.name()));
    end
  endfunction

  task finish();
    sb.final_check();
    cov.sample_records(sb.got_q);
    cov.sample_stream(sink);
    foreach (sb.got_q[i])
      if (sb.got_q[i].status == fgr_pkg::ST_DONE)
        $display("MEASURE evm_tag%0d %0.1f dB (record %0d, mod %0d, demap EVM in u0.16)",
                 sb.got_q[i].tag, fgr_math::db10(real'(sb.got_q[i].evm) / 65536.0),
                 sb.got_q[i].evm, sb.got_q[i].mod);
    if (apb.errors != 0) failures++;
    if (sink.errors != 0) failures++;
    if (sb.errors != 0) failures++;
    $display("MEASURE llr_beats %0d beats", sb.llr_seen);
    $display("MEASURE records %0d records", sb.records_seen);
    if (failures == 0) $display("RESULT PASS");
    else $display("RESULT FAIL %s: %0d failures", test, failures);
  endtask

  task run();
    $display("test %s seed %0d, %0d chains, FFT_LOG2_MAX %0d", test, seed, num_chains, fft_log2_max);
    fork
      sink.run();
      sb.run();
    join_none
    reset();
    case (test)
      "burst_bpsk":     test_burst(fgr_pkg::MOD_BPSK);
      "burst_qpsk":     test_burst(fgr_pkg::MOD_QPSK);
      "burst_qam16":    test_burst(fgr_pkg::MOD_QAM16);
      "burst_qam64":    test_burst(fgr_pkg::MOD_QAM64);
      "burst_qam256":   test_burst(fgr_pkg::MOD_QAM256);
      "timeout":        test_timeout();
      "backpressure":   test_backpressure();
      "reset_mid":      test_reset_mid();
      "burst_rand":     test_burst_rand();
      "latency":        test_latency();
      "iq_sweep":       test_iq_sweep();
      "gain_step":      test_gain_step();
      "window_edge":    test_window_edge();
      "back_to_back":   test_back_to_back();
      "truncated":      test_truncated();
      "first_burst_cfo": test_first_burst_cfo();
      "reg_access":     test_regs();
      "cfo_edge":       test_cfo_edge();
      "abort_mid":      test_abort_mid(0);
      "flush_mid":      test_abort_mid(1);
      "reset_backpressure": test_reset_backpressure();
      "commit_queued":  test_commit_queued();
      "abort_to_search": test_abort_to_search();
      "truncated_lost": test_truncated_lost();
      "mask_swap":      test_mask_swap();
      "burst_rand_s2":  test_burst_rand_seed(2);
      "burst_rand_s3":  test_burst_rand_seed(3);
      "burst_rand_s4":  test_burst_rand_seed(4);
      "burst_rand_s5":  test_burst_rand_seed(5);
      "burst_rand_s6":  test_burst_rand_seed(6);
      "burst_rand_s7":  test_burst_rand_seed(7);
      "burst_rand_s8":  test_burst_rand_seed(8);
      "burst_rand_s9":  test_burst_rand_seed(9);
      "cw_only":        test_cw_only();
      "clip_only":      test_clip_only();
      "cw_burst":       test_cw_burst();
      "stf8_cfo":       test_stf8_cfo();
      "gain_step_data": test_gain_step_data();
      "gain_step_ltf0": test_gain_step_ltf0();
      "gain_step_prefix": test_gain_step_prefix();
      "detect_6db":     test_detect_6db();
      "false_detect":   test_false_detect();
      "evm_float":      test_evm_float();
      "corrector_runin": test_corrector_runin();
      "cfo_step":       test_cfo_step();
      "clock_ppm":      test_clock_ppm();
      "prefix_skip":    test_prefix_skip();
      "dr8_residual":   test_dr8_residual();
      "mirror_pilot":   test_mirror(1);
      "mirror_null":    test_mirror(0);
      "pilots_many":    test_pilots_many();
      "noise_minmap":   test_noise_minmap();
      "fade_pair":      test_fade_pair();
      "iq_cfo":         test_iq_cfo();
      "iq_cfo_wide":    test_iq_cfo_wide();
      "lms_drift":      test_lms_drift();
      "lms_bound":      test_lms_bound();
      "latency_sweep":  test_latency_sweep();
      "back_to_back_512": test_back_to_back_512();
      "reset_tables":   test_reset_tables();
      "reset_tables_s3": test_reset_tables_seed(3);
      "commit_below_n": test_commit_below_n();
      "lms_bound12": test_lms_bound12();
      "dc_hold_noise":  test_dc_hold_noise();
      "dc_hold_evm":    test_dc_hold_evm();
      "sync_cp8_4tap":  test_sync_cp8_4tap();
      "cw_before_burst": test_cw_before_burst();
      "loss_after_long": test_loss_after_long();
      "gain_step_stf":  test_gain_step_stf();
      "dc_mask_swap":   test_dc_mask_swap();
      "latency_gain_step": test_latency_gain_step();
      "dc_agc_step":    test_dc_agc_step();
      "loss_after_gain_up": test_loss_after_gain_up();
      "early_flush_busy": test_early_flush_busy();
      "early_loss_train": test_early_loss_train();
      "early_overflow": test_early_overflow();
      "early_flush_train": test_early_flush_train();
      "early_preamble_train": test_early_preamble_train();
      "early_gain_swap": test_early_gain_swap();
      "early_preamble_512": test_early_preamble_512();
      "hold_abort_acq": test_hold_abort_acq();
      "seq_no_idle":    test_seq_no_idle();
      "sat_before_report": test_sat_before_report();
      "latency_pilots_half": test_latency_pilots_half();
      "llr_low_snr":    test_llr_low_snr();
      "timing_gain_stf": test_timing_gain_stf();
      "timing_arm_mid": test_timing_arm_mid();
      "cw_after_clip":  test_cw_after_clip();
      "cw_hopping":     test_cw_hopping();
      "after_foreign":  test_after_foreign();
      "pilot_pair_far": test_pilot_pair_far();
      "no_pilot_phase": test_no_pilot_phase();
      "no_pilot_512":   test_no_pilot_512();
      "sat_in_acq":     test_sat_in_acq();
      "noise_7db":      test_noise_7db();
      "cut_no_room":    test_cut_no_room();
      "sat_span":       test_sat_span();
      "cw_dc":          test_cw_dc();
      "cw_step_down":   test_cw_step_down();
      "cw_pair":        test_cw_pair();
      "cw_step_deep":   test_cw_step_deep();
      "cw_pair_change": test_cw_pair_change();
      "cw_pair_both":   test_cw_pair_both();
      "false_tones":    test_false_tones();
      "timing_early_cw": test_timing_early_cw();
      "timing_early_cw_strong": test_timing_early_cw_strong();
      "timing_early_noise": test_timing_early_noise();
      "timing_cw_scan": test_timing_cw_scan();
      "after_foreign_near": test_after_foreign_near();
      "back_to_back_near": test_back_to_back_near();
      "cw_step_wide":   test_cw_step_wide();
      "stf_gain_down":  test_stf_gain_down();
      "abort_both_slots": test_abort_both_slots();
      "latency_one_train": test_latency_one_train();
      "latency_det_offset": test_latency_det_offset();
      "latency_one_train_rayleigh": test_latency_one_train_rayleigh();
      "timing_rayleigh_latency": test_timing_rayleigh_latency();
      "timing_late_latency": test_timing_late_latency();
      "timing_truncated_next": test_timing_truncated_next();
      "timing_late_swap": test_timing_late_swap();
      "timing_step_late": test_timing_step_late();
      "timing_second_path": test_timing_second_path();
      "timing_early_sidelobe": test_timing_early_sidelobe();
      "timing_far_early_decide": test_timing_far_early_decide();
      "timing_late_start": test_timing_late_start();
      "coarse_after_cut": test_coarse_after_cut();
      "coarse_after_station": test_coarse_after_station();
      "tail_before_window": test_tail_before_window();
      "station_strong": test_station_strong();
      "cut_four_chains": test_cut_four_chains();
      "coarse_after_idle": test_coarse_after_idle();
      default: begin
        if (test.len() > 5 && test.substr(0, 4) == "case_") test_case(test.substr(5, test.len() - 1));
        else fail("unknown test");
      end
    endcase
    finish();
  endtask

  `include "dv/tb/fgr_env_scen.svh"

  // TESTS
  // +chain_mask, +backoff and +fft_log2 override the defaults for diagnosis.
  task test_burst(fgr_pkg::fgr_mod_e mod);
    int value;

    // Each modulation draws its own channel, still from +seed alone.
    rng = new(longint'(seed) * 8 + longint'(mod));
    cfg = new_cfg(6, 16, all_chains());
    if ($value$plusargs("chain_mask=%d", value)) cfg.chain_mask = value;
    if ($value$plusargs("backoff=%d", value)) cfg.backoff = value;
    if ($value$plusargs("fft_log2=%d", value)) begin
      cfg.fft_log2 = value;
      cfg.default_map(rng);
    end
    desc.push_back(new_burst(cfg, mod, 6, 3000));
    draw_channel(desc[0], 25.0, 35.0);
    draw_clipping(desc[0], 0.15);
    build_scene(3000 + desc[0].length() + 800);
    draw_imbalance();
    draw_cw(desc[0], 0.25);
    draw_gain_steps(0.5, 0.0);
    apply_drops();
    scene.convert(rng);
    show_scene();
    run_scenario();
  endtask

  task test_timeout();
    fgr_burst b;
    cfg = new_cfg(6, 16, all_chains());
    b = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, 3000);
    b.present    = 0;
    b.window_len = 500;
    desc.push_back(b);
    build_scene(3800);
    scene.convert(rng);
    run_scenario();
    require(0, fgr_pkg::ST_TIMEOUT, fgr_pkg::CAUSE_NONE);
  endtask

  // Random TREADY in the large build; in the small build TREADY stays low while the
  // LLR buffer fills to its whole capacity of 512 beats, which must not overflow.
  task test_backpressure();
    int period;
    if (num_chains > 1) begin
      cfg = new_cfg(6, 16, all_chains());
      desc.push_back(new_burst(cfg, fgr_pkg::MOD_QAM64, 12, 3000));
      build_scene(5000);
      sink.ready_prob = 0.4;
    end else begin
      cfg = new_cfg(7, 16, 1);
      desc.push_back(new_burst(cfg, fgr_pkg::MOD_QAM256, 8, 3000));
      build_scene(5000);
    end
    scene.convert(rng);
    predict();
    configure();
    start_adc();
    if (num_chains == 1) begin
      period = 4 * (cfg.n() + cfg.cp);
      wait (axis_vif.tvalid === 1'b1);
      sink.hold_low = (512 / cfg.data_tones() - 1) * period + period / 2;
      $display("backpressure: TREADY low for %0d clocks, %0d beats per symbol", sink.hold_low,
               cfg.data_tones());
    end
    wait_done(4 * longint'(scene.length) + 40000);
    $display("MEASURE max_stall %0d clocks", sink.stall_max);
  endtask

  // Reset in mid-traffic; then an APB access and an ADC strobe in the first clock after it.
  task test_reset_mid();
    logic [31:0] id;
    cfg = new_cfg(6, 16, 1);
    desc.push_back(new_burst(cfg, fgr_pkg::MOD_QAM16, 20, 3000));
    build_scene(5200);
    scene.convert(rng);
    predict();
    configure();
    start_adc();

    // RESET WHILE LLRS FLOW
    wait (axis_vif.tvalid === 1'b1);
    repeat (rng.range(3, 40)) @(posedge sys.clk);
    adc.stop();
    sink.in_reset = 1;
    sys.rst_n <= 1'b0;
    apb.idle();
    repeat (2) @(posedge sys.clk);
    adc.idle();
    sb.exp_q.delete();
    sb.llr_pos = 0;
    sb.rec_pos = 0;
    repeat (10) @(posedge sys.clk);

    // SETUP PHASE IN THE LAST RESET CLOCK, ACCESS AND STROBE IN THE FIRST CLOCK AFTER
    desc.delete();
    expects.delete();
    desc.push_back(new_burst(cfg, fgr_pkg::MOD_QAM16, 4, 3000));
    build_scene(4200);
    scene.convert(rng);
    apb_vif.psel    <= 1'b1;
    apb_vif.penable <= 1'b0;
    apb_vif.pwrite  <= 1'b0;
    apb_vif.paddr   <= fgr_regs_pkg::REG_ID;
    @(posedge sys.clk);
    sys.rst_n       <= 1'b1;
    apb_vif.penable <= 1'b1;
    adc.scene       = scene;
    adc.next_sample = 0;
    adc_start_cycle = sys.cycle + 1;
    fork
      adc.play();
    join_none
    sink.in_reset = 0;
    @(posedge sys.clk);
    id = apb_vif.prdata;
    if (apb_vif.pready !== 1'b1) fail("no PREADY in the first clock after reset");
    else if (id[31:16] !== fgr_regs_pkg::ID_MAGIC) fail($sformatf("ID read 0x%08h after reset", id));
    apb.idle();
    @(posedge sys.clk);

    // The new burst only needs chain 0 and the reset detector settings, so the
    // swap time of the bank does not change what the model predicts.
    predict();
    configure();
    wait_done(4 * longint'(scene.length) + 20000);
  endtask

  task test_burst_rand();
    int start, count;
    cfg = new_cfg(rng.range(6, fft_log2_max), 8, rng.range(1, all_chains()));
    cfg.cp = rng.range(8, cfg.n() / 4);
    cfg.backoff = rng.range(0, (cfg.cp < 16) ? cfg.cp - 1 : 15);
    cfg.stf_reps = rng.range(8, 16);
    cfg.random_map(rng);
    count = rng.range(2, 4);
    start = 3000;
    for (int i = 0; i < count; i++) begin
      fgr_burst b;
      b = new_burst(cfg, fgr_pkg::fgr_mod_e'(rng.range(0, 4)), rng.range(1, 10), start);
      b.n_train = rng.range(1, 4);
      draw_channel(b, 15.0, 35.0);
      draw_clipping(b, 0.15);
      b.window_start = start - rng.range(20, 200);
      b.window_len   = start - b.window_start + rng.range(40, 200);
      desc.push_back(b);
      start += b.length() + rng.range(200, 1500);
    end
    build_scene(start + 1000);
    draw_imbalance();
    foreach (desc[i]) draw_cw(desc[i], 0.2);
    draw_gain_steps(0.3, 0.25);
    apply_drops();
    scene.convert(rng);
    $display("burst_rand: N %0d cp %0d mask %0h stf_reps %0d backoff %0d, %0d bursts", cfg.n(),
             cfg.cp, cfg.chain_mask, cfg.stf_reps, cfg.backoff, count);
    show_scene();
    run_scenario();
  endtask

  // Last sample of each data symbol (window end plus backoff) to its last LLR beat, from
  // the clock edge that takes the strobe to the edge that takes the beat.
  task test_latency();
    longint worst;
    int     data_tones, limit;
    cfg = new_cfg(6, 8, all_chains());
    cfg.full_map(rng);
    desc.push_back(new_burst(cfg, fgr_pkg::MOD_QPSK, 8, 3000));
    build_scene(4600);
    scene.convert(rng);
    run_scenario();
    data_tones = cfg.data_tones();
    limit      = 8 * (cfg.n() + cfg.cp);
    worst      = -1;
    if (sb.got_q.size() == 1 && expects.size() == 1 &&
        sb.llr_cycles.size() == expects[0].wend.size() * data_tones) begin
      foreach (expects[0].wend[s]) begin
        longint strobe, done;
        strobe = adc_start_cycle + 1 + 4 * (expects[0].wend[s] + longint'(cfg.backoff));
        done   = sb.llr_cycles[(s + 1) * data_tones - 1];
        if (done - strobe > worst) worst = done - strobe;
      end
      $display("MEASURE latency %0d clocks (limit %0d, N %0d, cp %0d, %0d chains)", worst, limit,
               cfg.n(), cfg.cp, num_chains);
      if (worst > longint'(limit)) fail($sformatf("latency %0d clocks over %0d", worst, limit));
    end else begin
      fail("latency not measured: the burst did not deliver every symbol");
    end
  endtask

  function void imbalance(real amp_db, real phase_deg);
    real amp_share[4]   = '{1.0, -0.8, 0.6, -0.9};
    real phase_share[4] = '{1.0, 0.7, -0.9, -0.6};
    for (int c = 0; c < 4; c++) begin
      scene.amp_db[c]    = amp_db * amp_share[c];
      scene.phase_deg[c] = phase_deg * phase_share[c];
    end
  endfunction

  // Image rejection per chain from the DONE record and the true alpha and beta. The
  // corrector's figure uses w alone. The total assumes that the mirror-tone stage
  // removes exactly the residual ratio that est reports (flat channel, image columns on).
  function void measure_rejection(real target, bit judge);
    fgr_record r;
    if (sb.got_q.size() == 0 || sb.got_q[sb.got_q.size()-1].status != fgr_pkg::ST_DONE) begin
      fail("no DONE record to measure image rejection");
      return;
    end
    r = sb.got_q[sb.got_q.size()-1];
    for (int c = 0; c < num_chains; c++) begin
      real rej, total, a_re, a_im, b_re, b_im, w_re, w_im, ap_re, ap_im, bp_re, bp_im, q_re, q_im;
      real den, e_re, e_im;
      if (!cfg.chain_mask[c]) continue;
      w_re = r.w[c].re / 32768.0;
      w_im = r.w[c].im / 32768.0;
      rej  = scene.image_rejection(c, w_re, w_im);
      scene.alpha_beta(c, a_re, a_im, b_re, b_im);
      ap_re = a_re + (w_re * b_re + w_im * b_im);
      ap_im = a_im + (w_im * b_re - w_re * b_im);
      bp_re = b_re + (w_re * a_re + w_im * a_im);
      bp_im = b_im + (w_im * a_re - w_re * a_im);
      // true residual ratio beta'/conj(alpha')
      den  = ap_re * ap_re + ap_im * ap_im;
      q_re = (bp_re * ap_re - bp_im * ap_im) / den;
      q_im = (bp_re * ap_im + bp_im * ap_re) / den;
      e_re = q_re - (r.img_off ? 0.0 : r.ratio[c].re / 32768.0);
      e_im = q_im - (r.img_off ? 0.0 : r.ratio[c].im / 32768.0);
      total = fgr_math::db10(1.0 / (e_re * e_re + e_im * e_im + 1.0e-30));
      $display("MEASURE image_rejection_c%0d %0.1f dB (corrector alone, %0.2f dB, %0.2f deg)", c,
               rej, scene.amp_db[c], scene.phase_deg[c]);
      $display("MEASURE image_rejection_total_c%0d %0.1f dB (target %0.1f, image columns %s)", c,
               total, target, r.img_off ? "off" : "on");
      if (judge && total < target) fail($sformatf("chain %0d image rejection %0.1f dB", c, total));
    end
  endfunction

  // A real plusarg, also when several are joined in one word (+amp_db=1.0+phase_deg=2.0).
  function real real_arg(string name, real fallback);
    string keys[3] = '{"amp_db", "phase_deg", "cfo_hz"};
    foreach (keys[i]) begin
      string word, key;
      if (!$value$plusargs({keys[i], "=%s"}, word)) continue;
      word = {"+", keys[i], "=", word, "+"};
      key  = {"+", name, "="};
      for (int pos = 0; pos + key.len() <= word.len(); pos++) begin
        if (word.substr(pos, pos + key.len() - 1) == key) begin
          int stop;
          stop = pos + key.len();
          while (word[stop] != "+") stop++;
          return word.substr(pos + key.len(), stop - 1).atoreal();
        end
      end
    end
    return fallback;
  endfunction

  task test_iq_sweep();
    real amp_db, phase_deg, cfo_hz;
    amp_db    = real_arg("amp_db", 1.0);
    phase_deg = real_arg("phase_deg", 2.0);
    cfo_hz    = real_arg("cfo_hz", 0.0);
    $display("iq_sweep: %0.2f dB, %0.2f deg, %0.0f Hz", amp_db, phase_deg, cfo_hz);
    cfg = new_cfg(6, 16, all_chains());
    desc.push_back(new_burst(cfg, fgr_pkg::MOD_QAM64, 4, 16000));
    desc[0].cfo_hz = cfo_hz;
    build_scene(17500);
    add_preroll(2000, 12800);
    imbalance(amp_db, phase_deg);
    scene.convert(rng);
    run_scenario();
    measure_rejection(45.0, amp_db <= 1.0 && amp_db >= -1.0 && phase_deg <= 2.0 && phase_deg >= -2.0);
  endtask

  // First burst after reset at 200 kHz with 1 dB and 2 degrees, corrector from cold.
  task test_first_burst_cfo();
    cfg = new_cfg(6, 16, all_chains());
    desc.push_back(new_burst(cfg, fgr_pkg::MOD_QAM16, 4, 3000));
    desc[0].cfo_hz = 200.0e3;
    build_scene(4200);
    imbalance(1.0, 2.0);
    scene.convert(rng);
    run_scenario();
    measure_rejection(45.0, 1);
    img_report_first();
  endtask

  // Gain step on chain 0 inside the third of three training symbols.
  task test_gain_step();
    int step_at;
    cfg = new_cfg(6, 16, 1);
    desc.push_back(new_burst(cfg, fgr_pkg::MOD_QPSK, 4, 3000));
    desc[0].n_train = 3;
    build_scene(4000);
    step_at = desc[0].start + 16 * cfg.stf_reps + 2 * (cfg.n() + cfg.cp) + 20;
    scene.gain_step(0, step_at, scene.agc_code0 + 2);
    scene.convert(rng);
    run_scenario();
    require(0, fgr_pkg::ST_ABORTED, fgr_pkg::CAUSE_GAIN_STEP);
  endtask

  // Preamble in the last samples of one window, the next window adjacent.
  task test_window_edge();
    fgr_burst first, second;
    cfg = new_cfg(6, 16, all_chains());
    first = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, 3000);
    first.window_start = 3000 - 195;
    first.window_len   = 200;
    second = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, 4200);
    second.window_start = first.window_start + first.window_len;
    second.window_len   = 2000;
    desc.push_back(first);
    desc.push_back(second);
    build_scene(5400);
    scene.convert(rng);
    run_scenario();
    require(0, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    require(1, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
  endtask

  // A complete burst with the next preamble close behind it must end DONE.
  task test_back_to_back();
    fgr_burst first, second;
    cfg = new_cfg(6, 16, all_chains());
    first  = new_burst(cfg, fgr_pkg::MOD_QAM16, 4, 3000);
    second = new_burst(cfg, fgr_pkg::MOD_QAM16, 4, 3000 + first.length() + 24);
    second.window_start = second.start - 60;
    second.window_len   = 120;
    desc.push_back(first);
    desc.push_back(second);
    build_scene(second.start + second.length() + 800);
    scene.convert(rng);
    run_scenario();
    require(0, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    require(1, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
  endtask

  // Cut burst with the next preamble inside its last data symbol.
  task test_truncated();
    fgr_burst first, second;
    int       offset;
    cfg = new_cfg(6, 16, all_chains());
    first  = new_burst(cfg, fgr_pkg::MOD_QAM16, 5, 3000);
    offset = rng.range(cfg.cp, cfg.n() + cfg.cp - 8);
    first.cut = first.length() - (cfg.n() + cfg.cp) + offset;
    second = new_burst(cfg, fgr_pkg::MOD_QAM16, 4, 3000 + first.cut);
    second.window_start = second.start - 60;
    second.window_len   = 120;
    desc.push_back(first);
    desc.push_back(second);
    $display("truncated: next preamble %0d samples into the last data symbol", offset);
    build_scene(second.start + second.length() + 800);
    scene.convert(rng);
    run_scenario();
    require(0, fgr_pkg::ST_TRUNCATED, fgr_pkg::CAUSE_PREAMBLE);
    require(1, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
  endtask

  // CFO at +625 kHz and then -625 kHz, where R16 alone cannot tell the sign.
  task test_cfo_edge();
    fgr_burst first, second;
    cfg = new_cfg(6, 16, all_chains());
    first  = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, 3000);
    second = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, 3000 + first.length() + 1200);
    first.cfo_hz  = 625.0e3;
    second.cfo_hz = -625.0e3;
    first.snr_db  = 30.0;
    second.snr_db = 30.0;
    desc.push_back(first);
    desc.push_back(second);
    build_scene(second.start + second.length() + 800);
    scene.convert(rng);
    run_scenario();
    require(0, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    require(1, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
  endtask

  // CTRL.abort or CTRL.flush while the fifth data symbol streams out. The burst in flight
  // ends ABORTED at a symbol boundary; a flush also ends the queued descriptor behind it.
  task test_abort_mid(bit flush);
    fgr_burst first, second;
    int       tones;
    longint   write_clock, counter;
    cfg = new_cfg(6, 16, all_chains());
    first  = new_burst(cfg, fgr_pkg::MOD_QAM64, 20, 3000);
    second = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, 8000);
    second.present      = 0;
    second.window_start = 7000;
    second.window_len   = 500;
    desc.push_back(first);
    desc.push_back(second);
    build_scene(7800);
    scene.convert(rng);
    predict();
    configure();
    start_adc();
    tones = cfg.data_tones();
    while (sb.llr_seen < 5 * tones + tones / 2) @(posedge sys.clk);
    fw.ctrl(flush ? fgr_regs_pkg::CTRL_FLUSH : fgr_regs_pkg::CTRL_ABORT);
    write_clock = sys.cycle;

    // SAMPLE_CNT in the clock of the write: strobe, issue, FE_LATENCY, last beat, register.
    counter = (write_clock - adc_start_cycle - 13 - longint'(num_chains)) / 4;
    for (int i = 0; i < (flush ? 2 : 1); i++) begin
      expects[i].delivered_free   = 1;
      expects[i].tones_per_symbol = tones;
      expects[i].bits_per_tone    = fgr_pkg::bits_per_tone(desc[i].mod);
      expects[i].sidx_tol         = 2;
      expects[i].rec.status       = fgr_pkg::ST_ABORTED;
      expects[i].rec.cause        = flush ? fgr_pkg::CAUSE_FLUSH : fgr_pkg::CAUSE_FW_ABORT;
      expects[i].rec.sidx         = counter;
      expects[i].rec.mod          = int'(desc[i].mod);
      expects[i].rec.n_train      = desc[i].n_train;
    end
    wait_done(4 * longint'(scene.length) + 20000);
  endtask

  // Registers, refusals and flush, with no ADC traffic (the sample counter stays 0).
  task test_regs();
    logic [31:0] word;
    fgr_burst    b;
    int          refused;
    cfg = new_cfg(6, 16, 1);

    // RESET VALUES AND ADDRESS ERRORS
    fw.check_id();
    apb.read(fgr_regs_pkg::REG_CFG0, word);
    if (word !== fgr_regs_pkg::CFG0_RESET) fail($sformatf("CFG0 resets to 0x%08h", word));
    apb.read(fgr_regs_pkg::REG_QSTAT, word);
    if (word !== 32'h20) fail($sformatf("QSTAT resets to 0x%08h", word));
    apb.read(12'h02C, word, 1);
    apb.write(fgr_regs_pkg::REG_ID, 32'h0, 1);
    apb.write(fgr_regs_pkg::REG_SAMPLE_CNT, 32'h0, 1);

    // COMMIT OF AN ILLEGAL BANK
    fw.load_bank(cfg);
    for (int k = 0; k < cfg.n(); k++) apb.write(fgr_regs_pkg::REG_TMAP0 + 12'(4 * k), 32'h1);
    fw.commit(1);
    apb.write(fgr_regs_pkg::REG_TMAP0 + 12'(4 * 5), 32'h3, 1);
    fw.load_bank(cfg);
    fw.commit(0);
    apb.write(fgr_regs_pkg::REG_CFG0, 32'h0, 1);
    fw.commit(1);

    // MALFORMED POSTS
    b = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, 100000);
    b.n_train = 0; fw.post(b, 1);
    b.n_train = 5; fw.post(b, 1);
    b.n_train = 2; b.n_sym = 0; fw.post(b, 1);
    b.n_sym = 4; b.mod = fgr_pkg::fgr_mod_e'(5); fw.post(b, 1);
    b.mod = fgr_pkg::MOD_QPSK; b.window_len = 0; fw.post(b, 1);
    b.window_len = 200;

    // FULL QUEUE, THEN FLUSH
    for (int i = 0; i < fgr_pkg::QUEUE_DEPTH; i++) begin
      fgr_expect e;
      b.tag = 'h200 + i;
      fw.post(b);
      e = new(b.tag);
      e.rec.status  = fgr_pkg::ST_ABORTED;
      e.rec.cause   = fgr_pkg::CAUSE_FLUSH;
      e.rec.mod     = int'(b.mod);
      e.rec.n_train = b.n_train;
      e.num_chains  = num_chains;
      expects.push_back(e);
      sb.add(e);
    end
    apb.read(fgr_regs_pkg::REG_QSTAT, word);
    if (word !== 32'h18) fail($sformatf("QSTAT with eight queued is 0x%08h", word));
    b.tag = 'h2FF;
    fw.post(b, 1);
    fw.read_counter(fgr_regs_pkg::REG_CNT_REFUSED, refused);
    if (refused != 8) fail($sformatf("CNT_REFUSED is %0d, expected 8", refused));
    fw.ctrl(fgr_regs_pkg::CTRL_FLUSH);
    wait_done(20000);
    apb.read(fgr_regs_pkg::REG_QSTAT, word);
    if (word !== 32'h20) fail($sformatf("QSTAT after flush is 0x%08h", word));
  endtask

  `include "dv/tb/fgr_env_ctl.svh"
  `include "dv/tb/fgr_env_meas.svh"
  `include "dv/tb/fgr_env_loop.svh"
  `include "dv/tb/fgr_env_be.svh"
  `include "dv/tb/fgr_env_img.svh"
  `include "dv/tb/fgr_env_review.svh"
  `include "dv/tb/fgr_env_front.svh"
  `include "dv/tb/fgr_env_case.svh"
  `include "dv/tb/fgr_env_early.svh"
  `include "dv/tb/fgr_env_regs.svh"
  `include "dv/tb/fgr_env_timing.svh"
  `include "dv/tb/fgr_env_dc.svh"
  `include "dv/tb/fgr_env_phase.svh"
  `include "dv/tb/fgr_env_sat.svh"
  `include "dv/tb/fgr_env_noise.svh"
  `include "dv/tb/fgr_env_cut.svh"
  `include "dv/tb/fgr_env_tone.svh"
  `include "dv/tb/fgr_env_start.svh"
  `include "dv/tb/fgr_env_tail.svh"
  `include "dv/tb/fgr_env_step.svh"
  `include "dv/tb/fgr_env_lat.svh"
  `include "dv/tb/fgr_env_search.svh"
  `include "dv/tb/fgr_env_late.svh"
  `include "dv/tb/fgr_env_adjacent.svh"
  `include "dv/tb/fgr_env_station.svh"
endclass
