  // LATE START AFTER A REJECTED TRIGGER
  // N = 64, cp 16, backoff 4, chain 0, the reset detection settings and the default map (four
  // pilots), 6 dB on every burst (noise of 200 codes rms against bursts of 400), 1 dB and 2
  // degrees of imbalance, CFO within ±200 kHz, QPSK bursts of two training and one data
  // symbol, each through a flat channel or a new four-tap Rayleigh draw. STF samples 24 to 39
  // of every burst are not sent. The stretch of det's first trigger then holds too few
  // periodic products and is rejected, and the next trigger comes about 49 sample times later
  // with A placed some 38 samples late. The body of training symbol 0 lies among the prior
  // starts and training symbol 1 in the late window. Each burst that det finds must end DONE
  // with T in the prefix or TIMEOUT NO_TIMING, and the scoreboard holds every burst to the
  // model. +bursts sets the number of bursts (40).
  localparam int LATE_GAP_FROM = 24;
  localparam int LATE_GAP_LEN  = 16;

  task test_timing_late_start();
    int count, start, late, lead_min, lead_max, rivals, missed;
    int counts[3];
    if (!$value$plusargs("bursts=%d", count)) count = 40;
    cfg = new_cfg(6, 16, 1);
    cfg.backoff = 4;
    start = 3000;
    for (int i = 0; i < count; i++) begin
      fgr_burst b;
      b = new_burst(cfg, fgr_pkg::MOD_QPSK, 1, start);
      b.snr_db = 300.0;
      b.cfo_hz = 200.0e3 * (2.0 * rng.uniform() - 1.0);
      if (rng.chance(0.5)) begin
        b.rayleigh(rng);
        unit_energy(b);
      end
      desc.push_back(b);
      start += b.length() + 600;
    end

    // SCENE WITH THE STF GAP
    scene = new(start + 800);
    foreach (desc[i]) begin
      fgr_tx::build(desc[i], rng);
      for (int k = LATE_GAP_FROM; k < LATE_GAP_FROM + LATE_GAP_LEN; k++) begin
        desc[i].tx_re[k] = 0.0;
        desc[i].tx_im[k] = 0.0;
      end
      scene.add_burst(desc[i], rng);
    end
    scene.noise_rms = 200.0 / $sqrt(2.0);
    imbalance(1.0, 2.0);
    scene.convert(rng);
    $display("timing_late_start: %0d bursts, N %0d, cp %0d, backoff %0d, chain mask %0h, STF samples %0d to %0d not sent",
             count, cfg.n(), cfg.cp, cfg.backoff, cfg.chain_mask, LATE_GAP_FROM,
             LATE_GAP_FROM + LATE_GAP_LEN - 1);
    show_scene();
    search_clear();
    predict();
    start_in_turn();
    wait_done(4 * longint'(scene.length) + 20000);

    // OUTCOMES
    counts   = '{0, 0, 0};
    late     = 0;
    rivals   = 0;
    missed   = 0;
    lead_min = 1 << 30;
    lead_max = -(1 << 30);
    foreach (desc[i]) begin
      int lead;

      // A burst that det never qualified has no search to judge.
      if (i < sb.got_q.size() && sb.got_q[i].status == fgr_pkg::ST_TIMEOUT &&
          sb.got_q[i].cause == fgr_pkg::CAUSE_NONE) begin
        $display("MEASURE timing_late_start_tag%0d TIMEOUT without a qualified trigger",
                 sb.got_q[i].tag);
        missed++;
        continue;
      end
      counts[search_outcome(i, "timing_late_start")]++;
      lead = start_lead(i);
      if (model == null || i >= model.all.size() || model.all[i].qual_n <= 0) continue;
      if (lead < lead_min) lead_min = lead;
      if (lead > lead_max) lead_max = lead;
      if (lead > -25) continue;
      late++;
      if (late_second_strong(i)) rivals++;
    end
    $display("MEASURE timing_late_start_lead %0d of %0d bursts with A 25 or more samples late (A %0d to %0d samples before the STF)",
             late, count, lead_min, lead_max);
    $display("MEASURE timing_late_start_second %0d late starts with training symbol 1 above 4/5 of the body's peak",
             rivals);
    $display("MEASURE timing_late_start %0d DONE with T in the prefix, %0d TIMEOUT NO_TIMING, %0d not found, %0d failed",
             counts[0], counts[1], missed, counts[2]);
    if (late == 0) fail("no burst had its start placed 25 or more samples late");
    if (rivals == 0) fail("no late start had training symbol 1 above 4/5 of the body's peak");
  endtask

  // Training symbol 1 passes the prior test against the body of training symbol 0 when its
  // peak exceeds 4/5 of the body's. Both peaks are taken over the first path and the three
  // taps after it, with one start of margin either side.
  function bit late_second_strong(int index);
    longint body, body_peak, next_peak;
    body   = longint'(desc[index].ltf_body());
    body_peak  = 0;
    next_peak = 0;
    for (longint s = body - 1; s <= body + 4; s++) begin
      if (model.metric[s] > body_peak) body_peak = model.metric[s];
      if (model.metric[s + desc[index].sym_len()] > next_peak)
        next_peak = model.metric[s + desc[index].sym_len()];
    end
    return 5 * next_peak > 4 * body_peak;
  endfunction
