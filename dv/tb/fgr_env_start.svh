  // STARTS PLACED EARLY
  // det places the start A of a burst early when it triggers just before the short training
  // and the training then qualifies the trigger. The body then lies s0 - A samples after the
  // expected body E = A + 16·stf_reps + cp of the timing search, with s0 the first STF sample.

  // s0 - A of the trigger that the model takes for descriptor index, or -1 when it takes none.
  function int start_lead(int index);
    if (model == null || index >= model.all.size() || model.all[index].qual_n <= 0) return -1;
    return desc[index].start - int'(model.all[index].trig_start);
  endfunction

  // DONE with its timing point in the prefix, every symbol delivered, a record EVM below
  // evm_limit and, with judge_signs, at most half of the LLRs zero and a quarter of the others
  // of wrong sign, or TIMEOUT NO_TIMING. A burst timed from a wrong peak has about half of its
  // signs wrong. The scoreboard still checks each LLR against the model.
  function void judge_start(int index, string label, int planned, real evm_limit,
                            bit judge_signs = 1);
    fgr_record got;
    longint    offset;
    int        nonzero, wrong, total;
    string     lead_text;
    if (index >= sb.got_q.size()) begin
      fail($sformatf("%s: record %0d missing", label, index));
      return;
    end
    got = sb.got_q[index];
    lead_text = $sformatf("A %0d samples before the STF in the model", start_lead(index));
    if (planned >= 0) lead_text = $sformatf("%s, %0d planned", lead_text, planned);
    if (got.status == fgr_pkg::ST_TIMEOUT && got.cause == fgr_pkg::CAUSE_NO_TIMING) begin
      $display("MEASURE %s_tag%0d TIMEOUT NO_TIMING, %s", label, got.tag, lead_text);
      return;
    end
    if (got.status != fgr_pkg::ST_DONE) begin
      fail($sformatf("%s: tag %0d is %s %s, expected DONE or TIMEOUT NO_TIMING (%s)", label,
                     got.tag, got.status.name(), got.cause.name(), lead_text));
      return;
    end
    offset = timing_point(desc[index], got) - longint'(desc[index].ltf_body());
    port_signs(index, nonzero, wrong);
    total = desc[index].llr_beats() * fgr_pkg::bits_per_tone(desc[index].mod);
    $display("MEASURE %s_tag%0d DONE, timing point %0d samples from the body (cp %0d), %0d of %0d LLR signs wrong, EVM %0.1f dB, %s",
             label, got.tag, offset, desc[index].cfg.cp, wrong, nonzero, record_evm_db(index),
             lead_text);
    if (offset < -longint'(desc[index].cfg.cp) || offset > 0)
      fail($sformatf("%s: tag %0d is DONE with its timing point %0d samples from the body, outside the prefix (%s)",
                     label, got.tag, offset, lead_text));
    if (got.delivered != desc[index].n_sym)
      fail($sformatf("%s: tag %0d is DONE with %0d of %0d symbols", label, got.tag, got.delivered,
                     desc[index].n_sym));
    if (judge_signs && (4 * wrong > nonzero || 2 * (total - nonzero) > total))
      fail($sformatf("%s: tag %0d is DONE with %0d of %0d LLR signs wrong and %0d zero", label,
                     got.tag, wrong, nonzero, total - nonzero));
    if (record_evm_db(index) > evm_limit)
      fail($sformatf("%s: tag %0d is DONE with EVM %0.1f dB, expected below %0.1f dB", label,
                     got.tag, record_evm_db(index), evm_limit));
  endfunction

  // CW CADENCE
  // A tone cw_db below the burst from 1,700 samples before it makes det trigger as soon as it
  // is armed, DET_LAG sample times after the window start, and again every cadence sample
  // times. The window start puts one trigger at s0 - lead, and when the training qualifies it, A lies lead + 32 samples before the STF. One run is eight bursts from reset, QPSK at 30 dB through their
  // own four-tap channels, with the leads first_lead + i·lead_step.
  task run_cw_leads(string label, int fft_log2, int cp, int det_cw, int cadence, int first_lead,
                    int lead_step, real cw_db, bit on_null, real evm_limit, bit judge_signs);
    int planned[8];
    int start;
    cfg = new_cfg(fft_log2, cp, all_chains());
    cfg.det_cw = det_cw;
    start = 3000;
    for (int i = 0; i < 8; i++) begin
      fgr_burst b;
      int       lead;
      lead = first_lead + i * lead_step;
      b = new_burst(cfg, fgr_pkg::MOD_QPSK, 2, start);
      b.snr_db       = 30.0;
      b.cfo_hz       = 50.0e3 * (2.0 * rng.uniform() - 1.0);
      b.window_start = start - lead - fgr_pkg::DET_LAG - cadence * (1500 / cadence);
      b.window_len   = 1800;
      b.rayleigh(rng);
      desc.push_back(b);
      planned[i] = lead + 32;
      start += b.length() + 2500;
    end
    build_scene(start);
    draw_imbalance();
    foreach (desc[i]) begin
      real hz;
      hz = (rng.chance(0.5) ? 1.0 : -1.0) * (on_null ? 8.75e6 : 0.3e6 + 5.7e6 * rng.uniform());
      if (on_null) hz += desc[i].cfo_hz;
      scene.add_cw(desc[i].rms * $pow(10.0, cw_db / 20.0), hz, desc[i].start - 1700,
                   desc[i].start + desc[i].length(), rng);
    end
    scene.convert(rng);
    $display("%s: N %0d, cp %0d, chain mask %0h, det_cw 0x%02h, CW at %0.1f dB (%s), leads %0d to %0d",
             label, cfg.n(), cfg.cp, cfg.chain_mask, det_cw, cw_db,
             on_null ? "on a null tone" : "anywhere", first_lead, first_lead + 7 * lead_step);
    show_scene();
    port_clear();
    run_scenario();
    foreach (desc[i]) judge_start(i, label, planned[i], evm_limit, judge_signs);
  endtask

  // With the reset det_cw a trigger qualifies up to about 12 samples ahead of the STF, so the
  // leads 0 to 15 cover A 32 to 44 samples early and the rejections beyond.
  task test_timing_early_cw();
    run_cw_leads("timing_early_cw", 7, 16, 'h60, 49, 0, 2, -22.5, 0, -10.0, 1);
    restart();
    run_cw_leads("timing_early_cw", 7, 16, 'h60, 49, 1, 2, -22.5, 0, -10.0, 1);
    restart();
    run_cw_leads("timing_early_cw", 7, 31, 'h60, 49, 0, 2, -22.5, 0, -10.0, 1);
    restart();
    run_cw_leads("timing_early_cw", 7, 31, 'h60, 49, 1, 2, -22.5, 0, -10.0, 1);
  endtask

  // STRONG CW
  // With det_cw at 0 a CW qualifies by itself, and det holds the plateau for 256 sample times
  // after each qualification, so the triggers come every 305 sample times. A tone 4 dB below
  // the burst at 8.75 MHz plus the burst's CFO has the lag-16 phase of the training and lies on
  // a null tone after derotation. Its share of the qualification stretch then carries a
  // trigger up to about 35 samples ahead of the STF, which puts A 52 to 66 samples early and
  // the body beyond the late search window. N = 128 with cp 31 and cp 16, one run each. The
  // draws come from seed + 1. The tone lies among the null tones that give est its noise, so
  // with one chain a burst timed in its prefix still has nearly every LLR at zero and a record
  // EVM of -2 to -5 dB. The timing point and the outcome are judged, and the signs and the
  // EVM are only reported.
  task test_timing_early_cw_strong();
    rng = new(longint'(seed) + 1);
    run_cw_leads("timing_early_cw_strong", 7, 31, 'h00, 305, 20, 2, -4.0, 1, 100.0, 0);
    restart();
    run_cw_leads("timing_early_cw_strong", 7, 16, 'h00, 305, 20, 2, -4.0, 1, 100.0, 0);
  endtask

  // One run set by plusargs, for diagnosis.
  task test_timing_cw_scan();
    int  fft_log2, cp, det_cw, cadence, first_lead, lead_step;
    real cw_db;
    if (!$value$plusargs("fft_log2=%d", fft_log2)) fft_log2 = 7;
    if (!$value$plusargs("cp=%d", cp)) cp = 16;
    if (!$value$plusargs("det_cw=%h", det_cw)) det_cw = 'h60;
    if (!$value$plusargs("cadence=%d", cadence)) cadence = 49;
    if (!$value$plusargs("first_lead=%d", first_lead)) first_lead = 0;
    if (!$value$plusargs("lead_step=%d", lead_step)) lead_step = 2;
    if (!$value$plusargs("cw_db=%f", cw_db)) cw_db = -22.5;
    run_cw_leads("timing_cw_scan", fft_log2, cp, det_cw, cadence, first_lead, lead_step, cw_db,
                 $test$plusargs("on_null"), 100.0, 0);
  endtask

  // TRIGGERS ON NOISE
  // With det_thresh 0x2a and below, a trigger on noise can come just before the short
  // training and be qualified by it. A trigger on noise needs one chain, because the sum over
  // four chains keeps the noise far from the periodic half of the second trigger rule. At
  // 0x18 det triggers on the noise of one chain every few tens of samples. Each burst opens
  // its window a drawn 60 to 130 samples before the STF, so det is armed in noise shortly
  // ahead of the training. 100 bursts at N = 64, cp 16 and 8 dB on chain 0 through a four-tap
  // channel of unit energy. At this SNR a burst in a fade can have a fifth to half of its LLR
  // signs wrong with its timing in the prefix, so the signs are reported and not judged.
  // +bursts, +snr_db, +det_thresh (hex), +fft_log2 and +cp override the defaults.
  task test_timing_early_noise();
    int     count, start, value, early;
    real    snr_db;
    if (!$value$plusargs("bursts=%d", count)) count = 100;
    if (!$value$plusargs("snr_db=%f", snr_db)) snr_db = 8.0;
    cfg = new_cfg(6, 16, 1);
    if ($value$plusargs("cp=%d", value)) cfg.cp = value;
    if ($value$plusargs("fft_log2=%d", value)) begin
      cfg.fft_log2 = value;
      cfg.default_map(rng);
    end
    cfg.det_thresh = 'h18;
    if ($value$plusargs("det_thresh=%h", value)) cfg.det_thresh = value;
    start = 3000;
    for (int i = 0; i < count; i++) begin
      fgr_burst b;
      b = new_burst(cfg, fgr_pkg::MOD_QPSK, 2, start);
      b.snr_db       = 300.0;
      b.cfo_hz       = 100.0e3 * (2.0 * rng.uniform() - 1.0);
      b.window_start = start - rng.range(60, 130);
      b.window_len   = 400;
      b.rayleigh(rng);
      unit_energy(b);
      desc.push_back(b);
      start += b.length() + rng.range(300, 600);
    end
    build_scene(start + 800);
    scene.noise_rms = 400.0 * $pow(10.0, -snr_db / 20.0) / $sqrt(2.0);
    draw_imbalance();
    scene.convert(rng);
    $display("timing_early_noise: %0d bursts, N %0d, cp %0d, det_thresh 0x%02h, chain mask %0h",
             count, cfg.n(), cfg.cp, cfg.det_thresh, cfg.chain_mask);
    port_clear();
    predict();
    start_in_turn();
    wait_done(4 * longint'(scene.length) + 20000);
    early = 0;
    foreach (desc[i]) begin
      judge_start(i, "timing_early_noise", -1, -3.0, 0);
      if (start_lead(i) >= 20) early++;
    end
    $display("MEASURE timing_early_noise_early %0d of %0d bursts with A 20 or more samples before the STF",
             early, count);
  endtask
