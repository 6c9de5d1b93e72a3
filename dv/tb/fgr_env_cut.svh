  // CUT OF AN ENDED BURST

  // N 128, cp 8, 256-QAM with 88 data tones and TREADY low from the start, so that data
  // symbols 0 to 4 take 440 of the 512 entries. CTRL.abort comes 8 sample times after
  // data window 6 ends, before the request of symbol 5, and TREADY rises half a symbol
  // period after that request. Symbol 5 finds no room and moves the cut to its window end,
  // so symbol 6 must be dropped although the buffer has drained by its request.
  task test_cut_no_room();
    fgr_burst  first, second;
    fgr_model  probe;
    fgr_expect scratch[$];
    int        tones, nulled[4] = '{48, 50, 51, 52};
    longint    abort_sample, stream_sample, clock, wend5, wend6;
    cfg = early_cfg(7, 8, all_chains());
    foreach (nulled[i]) begin
      cfg.kind[nulled[i]]           = fgr_pkg::TONE_NULL;
      cfg.kind[cfg.n() - nulled[i]] = fgr_pkg::TONE_NULL;
    end
    tones = cfg.data_tones();
    if (tones != 88) fail($sformatf("map has %0d data tones, 88 intended", tones));
    first  = early_burst(fgr_pkg::MOD_QAM256, 2, 10, 3000);
    second = early_burst(fgr_pkg::MOD_QAM256, 2, 2, first.start + first.length() + 1500);
    desc.push_back(first);
    desc.push_back(second);
    build_scene(second.start + second.length() + 800);
    scene.convert(rng);
    show_scene();

    // PLACEMENT FROM A RUN WITHOUT STALL
    probe = new(num_chains, fft_log2_max);
    probe.predict(cfg, desc, scene, scratch);
    if (probe.all[0].exp.wend.size() < 7) begin
      fail($sformatf("probe delivers %0d data symbols, 7 needed", probe.all[0].exp.wend.size()));
      return;
    end
    wend5         = probe.all[0].exp.wend[5];
    wend6         = probe.all[0].exp.wend[6];
    abort_sample  = wend6 + 8;
    stream_sample = wend5 + probe.admit_delay + first.sym_len() / 2;
    $display("cut_no_room: data windows 5 and 6 end at %0d and %0d, abort at %0d, TREADY high from %0d",
             wend5, wend6, abort_sample, stream_sample);
    if (abort_sample >= wend5 + probe.admit_delay)
      fail("abort not before the request of data symbol 5");

    // PREDICTION
    model = new(num_chains, fft_log2_max);
    model.abort_at    = abort_sample;
    model.stream_from = stream_sample;
    model.predict(cfg, desc, scene, expects);
    foreach (expects[i]) sb.add(expects[i]);
    cov.sample_scenario(cfg, desc, scene, num_chains);
    if (expects[0].rec.status != fgr_pkg::ST_ABORTED || expects[0].rec.cause != fgr_pkg::CAUSE_FW_ABORT ||
        expects[0].wend.size() != 5)
      fail($sformatf("model expects {%s} with %0d symbols, ABORTED FW_ABORT with 5 intended",
                     expects[0].rec.sprint(), expects[0].wend.size()));

    // STALL, ABORT, RELEASE
    sink.hold_low = 1 << 30;
    configure();
    start_adc();
    ctrl_at_sample(abort_sample, fgr_regs_pkg::CTRL_ABORT, clock);
    while (sys.cycle < adc_start_cycle + 4 * stream_sample) @(posedge sys.clk);
    sink.hold_low = 0;
    wait_early();

    require(0, fgr_pkg::ST_ABORTED, fgr_pkg::CAUSE_FW_ABORT);
    if (sb.got_q.size() > 0 &&
        (sb.got_q[0].delivered != 5 || sb.got_q[0].llr_count != longint'(5 * tones * 8)))
      fail($sformatf("record 0 has %0d symbols and %0d LLRs, 5 and %0d expected",
                     sb.got_q[0].delivered, sb.got_q[0].llr_count, 5 * tones * 8));
    require(1, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    check_outcomes();
  endtask

  // SATURATION BEFORE THE TIMING REPORT

  // N 64, cp 16, sat_limit 8, flat channel and the reset backoff, so the early search
  // window is taken and the report comes more than one symbol period after T. Chain 0
  // saturates one sample in every 10 from T on, at a phase that puts no saturated sample
  // at either end of the count that the report seeds. No 80-sample period then holds
  // more than 8, so the burst must end DONE.
  task test_sat_span();
    fgr_model  probe;
    fgr_expect scratch[$];
    longint    t_point, report, first_counted, phase;
    int        marked;
    cfg = new_cfg(6, 16, all_chains());
    cfg.sat_limit = 8;
    desc.push_back(new_burst(cfg, fgr_pkg::MOD_QPSK, 6, 3000));
    desc[0].snr_db = 35.0;
    build_scene(3000 + desc[0].length() + 800);
    scene.convert(rng);

    // TIMING WITHOUT SATURATION
    probe = new(num_chains, fft_log2_max);
    probe.predict(cfg, desc, scene, scratch);
    t_point = probe.all[0].t_point;
    report  = probe.all[0].u_tim;
    $display("MEASURE sat_span_t_point %0d sample time", t_point);
    $display("MEASURE sat_span_report %0d sample times after T", report - t_point);
    if (probe.all[0].l_end != probe.all[0].l_early) fail("early search window not taken");
    if (report - t_point <= longint'(desc[0].sym_len()))
      fail($sformatf("timing report %0d sample times after T, more than %0d intended",
                     report - t_point, desc[0].sym_len()));

    // SATURATED SAMPLES
    // The report seeds the count from S - 79, with S = U + 4, up to the beats of S + 1,
    // and training window 0 restarts it a few clocks later. The samples are placed 5
    // sample times after the seed's first one, modulo 10, so neither end holds one.
    first_counted = report + 4 - (desc[0].sym_len() - 1);
    phase  = (first_counted + 5 - t_point) % 10;
    marked = 0;
    for (longint n = t_point + phase; n < longint'(scene.length); n += 10) begin
      scene.adc_i[0][n] = (scene.adc_i[0][n] < 0) ? -2048 : 2047;
      marked++;
    end
    $display("sat_span: T %0d, report at %0d, %0d full-scale samples from %0d", t_point, report,
             marked, t_point + phase);

    run_scenario();
    if (model.all[0].t_point != t_point || model.all[0].u_tim != report)
      fail($sformatf("timing point %0d and report %0d with the saturated samples",
                     model.all[0].t_point, model.all[0].u_tim));
    require(0, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
  endtask
