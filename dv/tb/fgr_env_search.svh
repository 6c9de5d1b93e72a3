  // TIMING SEARCH TESTS
  // Bursts that test which window the timing search takes, how soon its result comes and
  // what the next descriptor sees. The latency is taken from the strobe of a data symbol's
  // last transmitted sample to the clock of its last LLR beat.

  // LLR BEAT CLOCKS
  // Clock of every LLR beat, counted as the sink counts them, with the number of records
  // before it since search_clear.
  longint search_beat_clock[$];
  int     search_beat_record[$];
  int     search_records;
  bit     search_running;

  task search_monitor();
    forever begin
      @(posedge sys.clk);
      if (axis_vif.tvalid === 1'b1 && axis_vif.tready === 1'b1) begin
        if (axis_vif.tuser !== 1'b1) begin
          search_beat_clock.push_back(sys.cycle + 1);
          search_beat_record.push_back(search_records);
        end else if (axis_vif.tlast === 1'b1) begin
          search_records++;
        end
      end
    end
  endtask

  function void search_clear();
    search_beat_clock.delete();
    search_beat_record.delete();
    search_records = 0;
    port_clear();
    if (search_running) return;
    search_running = 1;
    fork
      search_monitor();
    join_none
  endfunction

  // Worst data symbol latency of a DONE record, or -1 when its beats are incomplete. Every
  // symbol over limit fails.
  function longint search_latency(int index, string label, int limit);
    fgr_burst b;
    longint   clocks[$];
    longint   worst;
    int       tones, worst_symbol;
    b     = desc[index];
    tones = b.cfg.data_tones();
    foreach (search_beat_clock[i]) if (search_beat_record[i] == index) clocks.push_back(search_beat_clock[i]);
    if (clocks.size() != b.n_sym * tones) begin
      fail($sformatf("%s: tag %0d has %0d LLR beats, %0d expected, latency not measured", label,
                     b.tag, clocks.size(), b.n_sym * tones));
      return -1;
    end
    worst        = -1;
    worst_symbol = 0;
    for (int s = 0; s < b.n_sym; s++) begin
      longint strobe, done;
      strobe = adc_start_cycle + 1 + 4 * longint'(b.start + b.data_prefix(s) + b.sym_len() - 1);
      done   = clocks[(s + 1) * tones - 1];
      if (done - strobe > worst) begin
        worst        = done - strobe;
        worst_symbol = s;
      end
      if (done - strobe > longint'(limit))
        fail($sformatf("%s: tag %0d data symbol %0d latency %0d clocks over %0d", label, b.tag, s,
                     done - strobe, limit));
    end
    $display("MEASURE %s_latency_tag%0d %0d clocks at data symbol %0d (limit %0d, two symbol periods %0d, %s)",
             label, b.tag, worst, worst_symbol, limit, 8 * b.sym_len(), search_lead_text(index));
    return worst;
  endfunction

  function string search_lead_text(int index);
    if (model == null) return "outcome judged without the model";
    return $sformatf("A %0d samples before the STF in the model", start_lead(index));
  endfunction

  // DONE with its timing point in the prefix, every symbol delivered, at most half of the
  // LLRs zero and a quarter of the others of wrong sign and a record EVM below evm_limit, or
  // TIMEOUT NO_TIMING.
  function void search_judge(int index, string label, real evm_limit);
    fgr_record got;
    longint    offset;
    int        nonzero, wrong, total;
    if (index >= sb.got_q.size()) begin
      fail($sformatf("%s: record %0d missing", label, index));
      return;
    end
    got = sb.got_q[index];
    if (got.status == fgr_pkg::ST_TIMEOUT && got.cause == fgr_pkg::CAUSE_NO_TIMING) begin
      $display("MEASURE %s_tag%0d TIMEOUT NO_TIMING, %s", label, got.tag, search_lead_text(index));
      return;
    end
    if (got.status != fgr_pkg::ST_DONE) begin
      fail($sformatf("%s: tag %0d is %s %s, expected DONE or TIMEOUT NO_TIMING", label, got.tag,
                     got.status.name(), got.cause.name()));
      return;
    end
    offset = timing_point(desc[index], got) - longint'(desc[index].ltf_body());
    port_signs(index, nonzero, wrong);
    total = desc[index].llr_beats() * fgr_pkg::bits_per_tone(desc[index].mod);
    $display("MEASURE %s_tag%0d DONE, timing point %0d samples from the body (cp %0d), %0d of %0d LLR signs wrong, %0d zero, EVM %0.1f dB, %s",
             label, got.tag, offset, desc[index].cfg.cp, wrong, nonzero, total - nonzero,
             record_evm_db(index), search_lead_text(index));
    if (offset < -longint'(desc[index].cfg.cp) || offset > 0)
      fail($sformatf("%s: tag %0d is DONE with its timing point %0d samples from the body, outside the prefix",
                     label, got.tag, offset));
    if (got.delivered != desc[index].n_sym)
      fail($sformatf("%s: tag %0d is DONE with %0d of %0d symbols", label, got.tag, got.delivered,
                     desc[index].n_sym));
    if (4 * wrong > nonzero || 2 * (total - nonzero) > total)
      fail($sformatf("%s: tag %0d is DONE with %0d of %0d LLR signs wrong and %0d zero", label,
                     got.tag, wrong, nonzero, total - nonzero));
    if (record_evm_db(index) > evm_limit)
      fail($sformatf("%s: tag %0d is DONE with EVM %0.1f dB, expected below %0.1f dB", label,
                     got.tag, record_evm_db(index), evm_limit));
  endfunction

  // Every tone a data tone except DC, N/2 and two more, with four pilots, at N = 64.
  function void search_map(fgr_tb_cfg c);
    c.full_map(rng);
    for (int k = 0; k < c.n(); k++)
      if (c.kind[k] == fgr_pkg::TONE_NULL) c.kind[k] = fgr_pkg::TONE_DATA;
    c.kind[0]           = fgr_pkg::TONE_NULL;
    c.kind[c.n() / 2]   = fgr_pkg::TONE_NULL;
    c.kind[c.n() / 2 - 1] = fgr_pkg::TONE_NULL;
    c.kind[c.n() / 2 + 1] = fgr_pkg::TONE_NULL;
  endfunction

  // Four taps one sample apart on every chain, Rayleigh with the power of tap t in proportion
  // to exp(-t / spread) and unit energy on average.
  function void search_rayleigh(fgr_burst b, real spread);
    real power[4], total;
    total = 0.0;
    for (int t = 0; t < 4; t++) begin
      power[t] = $exp(-real'(t) / spread);
      total += power[t];
    end
    for (int c = 0; c < 4; c++)
      for (int t = 0; t < 4; t++) begin
        b.h_re[c][t] = rng.gauss() * $sqrt(power[t] / total / 2.0);
        b.h_im[c][t] = rng.gauss() * $sqrt(power[t] / total / 2.0);
      end
  endfunction

  // EARLY WINDOW UNDER A FOUR-TAP CHANNEL
  // N = 64, cp 8, backoff 4, every chain, 40 dB, bursts of two training and three QPSK or
  // 16-QAM symbols, each through a new four-tap Rayleigh draw with an exponential profile and
  // a CFO within ±100 kHz. The tap powers fall by 1/e every two taps (+spread sets the taps
  // per 1/e), so the taps share the body's energy and a good early peak is often not strong.
  // Each burst must end DONE with its timing point in the prefix and every data symbol within
  // two symbol periods. +bursts sets the number of bursts.
  task test_timing_rayleigh_latency();
    int  start, count, limit;
    real spread;
    if (!$value$plusargs("bursts=%d", count)) count = 30;
    if (!$value$plusargs("spread=%f", spread)) spread = 2.0;
    cfg = new_cfg(6, 8, all_chains());
    cfg.backoff = 4;
    search_map(cfg);
    limit = 8 * (cfg.n() + cfg.cp);
    start = 3000;
    for (int i = 0; i < count; i++) begin
      fgr_burst b;
      b = new_burst(cfg, rng.chance(0.5) ? fgr_pkg::MOD_QPSK : fgr_pkg::MOD_QAM16, 3, start);
      b.cfo_hz = 100.0e3 * (2.0 * rng.uniform() - 1.0);
      search_rayleigh(b, spread);
      desc.push_back(b);
      start += b.length() + 700;
    end
    build_scene(start + 800);
    draw_imbalance();
    scene.convert(rng);
    $display("timing_rayleigh_latency: %0d bursts, N %0d, cp %0d, backoff %0d, chain mask %0h",
             count, cfg.n(), cfg.cp, cfg.backoff, cfg.chain_mask);
    search_clear();
    predict();
    start_in_turn();
    wait_done(4 * longint'(scene.length) + 20000);
    foreach (desc[i]) begin
      require(i, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
      if (i >= sb.got_q.size() || sb.got_q[i].status != fgr_pkg::ST_DONE) continue;
      search_judge(i, "timing_rayleigh_latency", -20.0);
      void'(search_latency(i, "timing_rayleigh_latency", limit));
    end
  endtask

  // LATE PATH LATENCY
  // N = 64, cp 8, backoff 4, every chain, QPSK bursts of three data symbols at 40 dB on a
  // flat channel, in two runs from reset. In the first an AGC step of 3 dB down 8, 10 or 12
  // samples into the STF makes det trigger after the blanking and place A 13 to 17 samples
  // late, so the body's peak lies before E - 8 and the early window is taken only after the
  // late one. Every sample that A lies later adds four clocks. The gain
  // returns 1,000 samples after each burst. In the second a tone 22.5 dB below the burst from
  // 1,700 samples before it makes det trigger every 49 sample times, and the window start
  // sets one trigger 0 to 14 samples ahead of the STF. When the training qualifies it, A lies
  // that lead plus 32 samples early and the body in the late window. Every burst must end
  // DONE with its timing point in the prefix or TIMEOUT NO_TIMING, and every data symbol of
  // a DONE burst must come within 735 clocks, the latency of the late path at this
  // numerology before the guard was added. The latency against two symbol periods is
  // reported. Each run must have a burst that left the early window's first decision.
  task test_timing_late_latency();
    int offsets[3] = '{8, 10, 12};
    int start, count, reach;

    // LATE STARTS
    cfg = new_cfg(6, 8, all_chains());
    cfg.backoff = 4;
    search_map(cfg);
    start = 3000;
    foreach (offsets[i]) begin
      fgr_burst b;
      b = new_burst(cfg, fgr_pkg::MOD_QPSK, 3, start);
      desc.push_back(b);
      start += b.length() + 2000;
    end
    build_scene(start);
    foreach (offsets[i])
      for (int c = 0; c < num_chains; c++) begin
        scene.gain_step_by(c, desc[i].start + offsets[i], -3);
        scene.gain_step_by(c, desc[i].start + desc[i].length() + 1000, 3);
      end
    scene.convert(rng);
    $display("timing_late_latency: N %0d, cp %0d, backoff %0d, chain mask %0h, steps of -3 dB",
             cfg.n(), cfg.cp, cfg.backoff, cfg.chain_mask);
    show_scene();
    search_clear();
    run_scenario();
    count = 0;
    foreach (desc[i]) begin
      search_judge(i, "timing_late_latency", -20.0);
      if (start_lead(i) < -8) count++;
      if (i < sb.got_q.size() && sb.got_q[i].status == fgr_pkg::ST_DONE)
        void'(search_latency(i, "timing_late_latency", 735));
    end
    $display("MEASURE timing_late_latency_late %0d of %0d bursts with A more than 8 samples late",
             count, desc.size());
    if (count == 0) fail("no burst had its start placed more than 8 samples late");

    // STARTS PLACED EARLY
    restart();
    cfg = new_cfg(6, 8, all_chains());
    cfg.backoff = 4;
    search_map(cfg);
    start = 3000;
    for (int i = 0; i < 8; i++) begin
      fgr_burst b;
      b = new_burst(cfg, fgr_pkg::MOD_QPSK, 3, start);
      b.cfo_hz       = 50.0e3 * (2.0 * rng.uniform() - 1.0);
      b.window_start = start - 2 * i - fgr_pkg::DET_LAG - 49 * (1500 / 49);
      b.window_len   = 1800;
      desc.push_back(b);
      start += b.length() + 2500;
    end
    build_scene(start);
    draw_imbalance();
    foreach (desc[i]) begin
      real hz;
      hz = (rng.chance(0.5) ? 1.0 : -1.0) * (0.3e6 + 5.7e6 * rng.uniform());
      scene.add_cw(desc[i].rms * $pow(10.0, -22.5 / 20.0), hz, desc[i].start - 1700,
                   desc[i].start + desc[i].length(), rng);
    end
    scene.convert(rng);
    $display("timing_late_latency: N %0d, cp %0d, backoff %0d, chain mask %0h, tone at -22.5 dB",
             cfg.n(), cfg.cp, cfg.backoff, cfg.chain_mask);
    search_clear();
    run_scenario();

    // The early window ends at E + 15 + min(cp, 16), and the body lies s0 - A after E.
    reach = 15 + ((cfg.cp < 16) ? cfg.cp : 16);
    count = 0;
    foreach (desc[i]) begin
      search_judge(i, "timing_late_latency", -20.0);
      if (start_lead(i) > reach) count++;
      if (i < sb.got_q.size() && sb.got_q[i].status == fgr_pkg::ST_DONE)
        void'(search_latency(i, "timing_late_latency", 735));
    end
    $display("MEASURE timing_late_latency_early %0d of %0d bursts with the body beyond the early window",
             count, desc.size());
    if (count == 0) fail("no burst had its body beyond the early window");
  endtask

  // NEXT BURST AFTER A TRUNCATED ONE
  // N = 128, cp 16, chain 0, backoff 8, 52 dB. Burst A has one training and three QPSK
  // symbols, and its transmitter stops 40 samples into its training body. Burst B has three
  // training and three QPSK symbols and starts one sample after A's last sample, with its
  // window from 60 samples before its start for 160 samples. A must end TRUNCATED PREAMBLE and
  // B DONE with its timing point in the prefix and its own bits.
  task test_timing_truncated_next();
    fgr_burst first, second;
    cfg = new_cfg(7, 16, 1);
    cfg.backoff = 8;
    first = new_burst(cfg, fgr_pkg::MOD_QPSK, 3, 3000);
    first.n_train = 1;
    first.snr_db  = 52.0;
    first.cut     = 16 * cfg.stf_reps + cfg.cp + 40;
    second = new_burst(cfg, fgr_pkg::MOD_QPSK, 3, first.start + first.cut + 1);
    second.n_train      = 3;
    second.snr_db       = 52.0;
    second.window_start = second.start - 60;
    second.window_len   = 160;
    desc.push_back(first);
    desc.push_back(second);
    build_scene(second.start + second.length() + 800);
    scene.convert(rng);
    $display("timing_truncated_next: A stops at %0d, B starts at %0d, B's window %0d to %0d",
             first.start + first.cut, second.start, second.window_start,
             second.window_start + second.window_len - 1);
    search_clear();
    run_scenario();
    require(0, fgr_pkg::ST_TRUNCATED, fgr_pkg::CAUSE_PREAMBLE);
    require(1, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    if (sb.got_q.size() > 1 && sb.got_q[1].status == fgr_pkg::ST_DONE)
      search_judge(1, "timing_truncated_next", -20.0);
  endtask

  // LATE START AFTER A DELAYED SWAP
  // N = 64, cp 16, backoff 6, every chain, 16-QAM at 450 codes and 45 dB, two training and
  // three data symbols, and the long training of full_map drawn from seed 8 (+map_seed),
  // with which training symbol 1 of a late start passes the prior test. B starts 300 samples
  // after A's end, and its descriptor follows a commit of a copy of the bank, so it needs a
  // swap. B's window opens 200 samples before B and is 500 long. TREADY stays low until 12 to
  // 52 samples into B's STF, so the swap and B's arming wait for A's record, and det is armed
  // about 57 to 97 samples into B's short training. Each release is one run from reset. B must end DONE with its timing point in the prefix or TIMEOUT
  // NO_TIMING. The outcome and the LLRs are judged against the sent bits.
  task test_timing_late_swap();
    int release_lead[6] = '{-12, -20, -28, -36, -44, -52};
    int armed_min, armed_max, map_seed;
    if (!$value$plusargs("map_seed=%d", map_seed)) map_seed = 8;
    armed_min = 1 << 30;
    armed_max = -(1 << 30);
    foreach (release_lead[run_index]) begin
      fgr_tb_cfg   next_cfg;
      fgr_burst    first, second;
      logic [31:0] status;
      int          state, armed;
      longint      clock;
      fgr_rng      map_rng;
      if (run_index > 0) restart();
      model = null;
      cfg = new_cfg(6, 16, all_chains());
      cfg.backoff = 6;
      map_rng = new(map_seed);
      cfg.full_map(map_rng);
      next_cfg = cfg.copy();
      first  = new_burst(cfg, fgr_pkg::MOD_QAM16, 3, 3000);
      second = new_burst(next_cfg, fgr_pkg::MOD_QAM16, 3, first.start + first.length() + 300);
      first.rms     = 450.0;
      second.rms    = 450.0;
      first.snr_db  = 45.0;
      second.snr_db = 45.0;
      second.window_start = second.start - 200;
      second.window_len   = 500;
      desc.push_back(first);
      desc.push_back(second);
      build_scene(second.start + second.length() + 800);
      scene.convert(rng);
      search_clear();
      expect_free();

      fw.check_id();
      fw.load_bank(cfg);
      fw.commit();
      fw.post(first);
      for (int poll = 0; poll < 2000; poll++) begin
        fw.read_status(status);
        if (!status[fgr_regs_pkg::STATUS_COMMIT_PEND]) break;
      end
      if (status[fgr_regs_pkg::STATUS_COMMIT_PEND]) fail("first bank not swapped in");
      fw.load_bank(next_cfg);
      fw.commit();
      fw.post(second);
      sink.hold_low = 1 << 30;
      start_adc_now();

      // RELEASE, THEN THE ARM
      while (sys.cycle < adc_start_cycle + 4 * longint'(second.start - release_lead[run_index]))
        @(posedge sys.clk);
      sink.hold_low = 0;
      state = -1;
      while (state != fgr_regs_pkg::SEQ_SEARCH &&
             sys.cycle < adc_start_cycle + 4 * longint'(second.start + 400))
        read_seq(state, clock);
      armed = int'((clock - adc_start_cycle) / 4) - second.start;
      if (armed < armed_min) armed_min = armed;
      if (armed > armed_max) armed_max = armed;
      $display("MEASURE timing_late_swap_%0d armed %0d samples into B's short training (TREADY released %0d before it)",
               run_index, armed, release_lead[run_index]);
      wait_done(4 * longint'(scene.length) + 20000);
      judge_burst(0, 0, -20.0);
      search_judge(1, $sformatf("timing_late_swap_%0d", run_index), -20.0);
    end
    $display("MEASURE timing_late_swap_armed %0d to %0d samples into B's short training", armed_min,
             armed_max);
  endtask

  // GAIN STEPS LATE IN THE SHORT TRAINING
  // N = 64, cp 16, every chain, 40 dB, stf_reps 10, blank_len 16, and the long training of
  // full_map drawn from seed 1 whatever the test's seed, because whether training symbol 1
  // passes the prior and repeat tests depends on it. An AGC step of 6 dB down
  // 26, 30 or 34 samples into the STF, or of 3 dB down 24 or 28 samples into it, lies between
  // det's first trigger and the end of its stretch, so det triggers again about 49 samples
  // later and places A that late. The gain returns 1,000 samples after each burst. +rounds
  // sets the number of bursts per step (4). Each
  // burst must end DONE with its timing point in the prefix and its own bits, or TIMEOUT,
  // never DONE with the timing a training symbol late. The outcome and the LLRs are judged
  // against the sent bits.
  task test_timing_step_late();
    int offsets[5] = '{26, 30, 34, 24, 28};
    int deltas[5]  = '{-6, -6, -6, -3, -3};
    int     start, rounds;
    fgr_rng map_rng;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
    model = null;
    cfg = new_cfg(6, 16, all_chains());
    map_rng = new(1);
    cfg.full_map(map_rng);
    start = 3000;
    for (int i = 0; i < 5 * rounds; i++) begin
      fgr_burst b;
      b = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, start);
      desc.push_back(b);
      start += b.length() + 3000;
    end
    build_scene(start);
    foreach (desc[i])
      for (int c = 0; c < num_chains; c++) begin
        scene.gain_step_by(c, desc[i].start + offsets[i % 5], deltas[i % 5]);
        scene.gain_step_by(c, desc[i].start + desc[i].length() + 1000, -deltas[i % 5]);
      end
    scene.convert(rng);
    show_scene();
    search_clear();
    expect_free();
    start_in_turn();
    wait_done(4 * longint'(scene.length) + 20000);
    foreach (desc[i]) begin
      $display("timing_step_late: tag %0d, step of %0d dB %0d samples into the STF", desc[i].tag,
               deltas[i % 5], offsets[i % 5]);
      if (i < sb.got_q.size() && sb.got_q[i].status == fgr_pkg::ST_TIMEOUT) begin
        $display("MEASURE timing_step_late_tag%0d TIMEOUT %s", sb.got_q[i].tag,
                 sb.got_q[i].cause.name());
        continue;
      end
      search_judge(i, "timing_step_late", -20.0);
    end
  endtask

  // PLACED STARTS AND A SECOND PATH
  // Per descriptor, the planned s0 - A, the STF samples sent ahead of s0 (positive, the
  // training's own period continued) or blanked from s0 on (negative), and a second path of
  // the same signal delay samples later at gain times the first path's amplitude. The second
  // path is turned by 90 degrees, which leaves |Re| + |Im| of its metric at exactly gain
  // times the first path's. In phase, a path 8 samples (mod 16) late cancels most of the
  // short training, because the STF changes sign every 8 samples, and det finds nothing.
  int  search_outcome_q[$];
  int  search_target[$];
  int  search_shift[$];
  int  search_delay[$];
  real search_gain[$];

  // One path of burst b, delay samples late and with its STF moved by shift. Only the first
  // path carries the burst's noise, and a later path is turned by 90 degrees.
  function void search_add_path(fgr_burst b, fgr_rng noise, int shift, int delay, real gain);
    fgr_burst path;
    int       head;
    head = (shift > 0) ? shift : 0;
    path = new(b.cfg);
    path.start  = b.start + delay - head;
    path.cfo_hz = b.cfo_hz;
    path.rms    = b.rms;
    path.snr_db = (delay == 0) ? b.snr_db : 300.0;
    for (int c = 0; c < 4; c++)
      for (int t = 0; t < 4; t++) begin
        path.h_re[c][t] = (delay == 0) ? b.h_re[c][t] : -gain * b.h_im[c][t];
        path.h_im[c][t] = (delay == 0) ? b.h_im[c][t] : gain * b.h_re[c][t];
      end
    path.tx_re = new[b.tx_re.size() + head];
    path.tx_im = new[b.tx_im.size() + head];
    for (int i = 0; i < path.tx_re.size(); i++) begin
      int source;
      source = (i < head) ? ((i - head) % 16 + 16) % 16 : i - head;
      path.tx_re[i] = (i >= head && i - head < -shift) ? 0.0 : b.tx_re[source];
      path.tx_im[i] = (i >= head && i - head < -shift) ? 0.0 : b.tx_im[source];
    end
    scene.add_burst(path, noise);
  endfunction

  // The scene is drawn again from noise_seed on every call, so only the moved STF samples
  // differ between calls.
  function void search_build(int length, longint noise_seed);
    fgr_rng noise;
    noise = new(noise_seed);
    scene = new(length);
    foreach (desc[i]) begin
      if (desc[i].tx_re.size() == 0) fgr_tx::build(desc[i], rng);
      search_add_path(desc[i], noise, search_shift[i], 0, 1.0);
      if (search_delay[i] > 0)
        search_add_path(desc[i], noise, search_shift[i], search_delay[i], search_gain[i]);
    end
    scene.convert(noise);
  endfunction

  // Moves each STF towards the planned lead of the model's det in up to five passes and
  // keeps the shift that came closest, within 16 samples blanked and 32 sent ahead. A lead
  // that is still off is reported by the test.
  task search_place(int length, longint noise_seed);
    int best_shift[$];
    int best_error[$];
    foreach (desc[i]) begin
      best_shift.push_back(search_shift[i]);
      best_error.push_back(1 << 30);
    end
    for (int pass = 0; pass < 5; pass++) begin
      fgr_model  probe;
      fgr_expect scratch[$];
      int        moved;
      search_build(length, noise_seed);
      probe = new(num_chains, fft_log2_max);
      probe.predict(cfg, desc, scene, scratch);
      moved = 0;
      foreach (desc[i]) begin
        int lead, error;
        if (i >= probe.all.size() || probe.all[i].qual_n <= 0) continue;
        lead  = desc[i].start - int'(probe.all[i].trig_start);
        error = (lead > search_target[i]) ? lead - search_target[i] : search_target[i] - lead;
        if (error < best_error[i]) begin
          best_error[i] = error;
          best_shift[i] = search_shift[i];
        end
        if (error == 0) continue;
        search_shift[i] += search_target[i] - lead;
        if (search_shift[i] < -16) search_shift[i] = -16;
        if (search_shift[i] > 32) search_shift[i] = 32;
        moved++;
      end
      if (moved == 0) break;
    end
    foreach (desc[i]) search_shift[i] = best_shift[i];
    search_build(length, noise_seed);
  endtask

  // Start of the peak that the model took, with its window's last start L = u_tim - 65.
  function longint search_taken_sp(fgr_model_burst m);
    if (m.u_tim - 65 <= m.l_early) return m.early_sp;
    for (longint s = m.l_late - 63; s <= m.l_late; s++)
      if (model.metric[s] == m.guard_peak) return s;
    return m.early_sp;
  endfunction

  function string search_decision_text(int index);
    fgr_model_burst m;
    longint         body;
    string          withdrawn;
    if (model == null || index >= model.all.size() || model.all[index].qual_n <= 0)
      return "no start in the model";
    m    = model.all[index];
    body = longint'(desc[index].ltf_body());
    if (m.tim_failed) return $sformatf("A %0d early, no timing in the model", start_lead(index));
    if (m.u_tim <= 0) return $sformatf("A %0d early, no search result in the model", start_lead(index));
    withdrawn = "";
    if (m.withdrawn) withdrawn = ", withdrawn";
    return $sformatf("A %0d early, model decides at L - L1 = %0d, sp at body %0d, T at body %0d%s",
                     start_lead(index), m.u_tim - 65 - m.l_early, search_taken_sp(m) - body,
                     m.t_point - body, withdrawn);
  endfunction

  // DONE with the timing point in the prefix of the first path and every symbol (outcome 0),
  // or TIMEOUT NO_TIMING (1). Anything else fails (2). Signs and EVM are only reported,
  // because a strong path beyond the prefix spoils the data.
  function int search_outcome(int index, string label);
    fgr_record got;
    longint    offset;
    int        nonzero, wrong;
    if (index >= sb.got_q.size()) begin
      fail($sformatf("%s: record %0d missing", label, index));
      return 2;
    end
    got = sb.got_q[index];
    if (got.status == fgr_pkg::ST_TIMEOUT && got.cause == fgr_pkg::CAUSE_NO_TIMING) begin
      $display("MEASURE %s_tag%0d TIMEOUT NO_TIMING, %s", label, got.tag,
               search_decision_text(index));
      return 1;
    end
    if (got.status != fgr_pkg::ST_DONE) begin
      fail($sformatf("%s: tag %0d is %s %s, expected DONE or TIMEOUT NO_TIMING (%s)", label,
                     got.tag, got.status.name(), got.cause.name(), search_decision_text(index)));
      return 2;
    end
    offset = timing_point(desc[index], got) - longint'(desc[index].ltf_body());
    port_signs(index, nonzero, wrong);
    $display("MEASURE %s_tag%0d DONE, T at body %0d (cp %0d), %0d of %0d LLR signs wrong, EVM %0.1f dB, %s",
             label, got.tag, offset, desc[index].cfg.cp, wrong, nonzero, record_evm_db(index),
             search_decision_text(index));
    if (offset < -longint'(desc[index].cfg.cp) || offset > 0) begin
      fail($sformatf("%s: tag %0d is DONE with T %0d samples from the body, outside the prefix (%s)",
                     label, got.tag, offset, search_decision_text(index)));
      return 2;
    end
    if (got.delivered != desc[index].n_sym) begin
      fail($sformatf("%s: tag %0d is DONE with %0d of %0d symbols", label, got.tag, got.delivered,
                     desc[index].n_sym));
      return 2;
    end
    return 0;
  endfunction

  // One scene of the bursts in desc, placed and judged against the model. Returns the
  // count of each outcome.
  task search_run(string label, int length, longint noise_seed, output int counts[3]);
    int off_plan;
    search_place(length, noise_seed);
    port_clear();
    predict();
    start_in_turn();
    wait_done(4 * longint'(scene.length) + 20000);
    counts   = '{0, 0, 0};
    off_plan = 0;
    search_outcome_q.delete();
    foreach (desc[i]) begin
      search_outcome_q.push_back(search_outcome(i, label));
      counts[search_outcome_q[i]]++;
      if (start_lead(i) != search_target[i]) off_plan++;
    end
    if (off_plan > 0)
      $display("%s: %0d of %0d bursts have A off the planned lead", label, off_plan, desc.size());
  endtask

  function void search_forget();
    search_target.delete();
    search_shift.delete();
    search_delay.delete();
    search_gain.delete();
  endfunction

  // STRONGER PATH OUTSIDE THE SPREAD
  // Every chain sees the burst and a copy of it min(cp, 16) + 1 to min(cp, 16) + 12 samples
  // later at 1.1, 1.3 or 1.6 times its amplitude, turned by 90 degrees and without noise of
  // its own, at 40 dB. N 64 with cp 8 and 16 and N 128 with cp 16, backoff cp/2, and det's start
  // A placed 0, 6 or 12 samples before the STF (+lead_step sets the step). An early
  // decision can take the first path before the copy arrives, and the early guard must then
  // withdraw it when the copy reaches 3/2 of it. Each burst must end DONE with T in the
  // prefix of the first path or TIMEOUT NO_TIMING, and the scoreboard holds it to the model.
  // Each numerology is one run from reset.
  task test_timing_second_path();
    int  fft_logs[3] = '{6, 6, 7};
    int  cps[3]      = '{8, 16, 16};
    real gains[3]    = '{1.1, 1.3, 1.6};
    int  lead_step;
    if (!$value$plusargs("lead_step=%d", lead_step)) lead_step = 6;
    foreach (cps[run_index]) begin
      int    start, spread, counts[3];
      int    by_gain[3][3];
      string label;
      if (run_index > 0) restart();
      search_forget();
      label = $sformatf("timing_second_path_n%0d_cp%0d", 1 << fft_logs[run_index], cps[run_index]);
      cfg = new_cfg(fft_logs[run_index], cps[run_index], all_chains());
      cfg.backoff = cps[run_index] / 2;
      spread = (cfg.cp < 16) ? cfg.cp : 16;
      start  = 3000;
      foreach (gains[g])
        for (int step = 1; step <= 12; step++)
          for (int lead = 0; lead <= 12; lead += lead_step) begin
            fgr_burst b;
            b = new_burst(cfg, fgr_pkg::MOD_QPSK, 2, start);
            b.cfo_hz = 50.0e3 * (2.0 * rng.uniform() - 1.0);
            desc.push_back(b);
            search_target.push_back(lead);
            search_shift.push_back(lead - 10);
            search_delay.push_back(spread + step);
            search_gain.push_back(gains[g]);
            start += b.length() + 500;
          end
      $display("%s: %0d bursts, chain mask %0h, backoff %0d, second path %0d to %0d samples late",
               label, desc.size(), cfg.chain_mask, cfg.backoff, spread + 1, spread + 12);
      search_run(label, start + 800, longint'(seed) * 64 + run_index, counts);
      foreach (by_gain[g]) by_gain[g] = '{0, 0, 0};
      foreach (desc[i]) begin
        int g;
        g = (search_gain[i] < 1.2) ? 0 : (search_gain[i] < 1.4) ? 1 : 2;
        by_gain[g][search_outcome_q[i]]++;
        $display("%s: tag %0d, second path %0d late at %0.1f, %s", label, desc[i].tag,
                 search_delay[i], search_gain[i], search_decision_text(i));
      end
      foreach (gains[g])
        $display("MEASURE %s_gain%0d %0d DONE with T in the prefix, %0d TIMEOUT NO_TIMING, %0d failed (second path at %0.1f)",
                 label, int'(gains[g] * 10.0), by_gain[g][0], by_gain[g][1], by_gain[g][2], gains[g]);
      $display("MEASURE %s %0d DONE with T in the prefix, %0d TIMEOUT NO_TIMING, %0d failed",
               label, counts[0], counts[1], counts[2]);
    end
  endtask

  // EARLY SIDELOBES UNDER A FOUR-TAP CHANNEL
  // N 64 with cp 8 and 16, backoff cp/2, every chain, QPSK bursts of two training and three
  // data symbols through a new four-tap Rayleigh draw each (exponential profile, 1/e per two
  // taps) with a CFO within ±100 kHz, at two SNRs, and det's start A placed first_lead to
  // first_lead + leads - 1 samples before the STF in turn. Each burst must end DONE with T in
  // the prefix or TIMEOUT NO_TIMING, and the scoreboard holds it to the model. Each cp and
  // SNR is one run from reset.
  task search_rayleigh_leads(string name, real snr_high, real snr_low, int first_lead,
                             int leads, int count);
    int  cps[2];
    real snrs[2];
    int  run_index;
    cps       = '{8, 16};
    snrs      = '{snr_low, snr_high};
    run_index = 0;
    foreach (cps[c])
      foreach (snrs[s]) begin
        int    start, counts[3];
        string label;
        if (run_index > 0) restart();
        search_forget();
        label = $sformatf("%s_cp%0d_%0ddb", name, cps[c], int'(snrs[s]));
        cfg = new_cfg(6, cps[c], all_chains());
        cfg.backoff = cps[c] / 2;
        start = 3000;
        for (int i = 0; i < count; i++) begin
          fgr_burst b;
          b = new_burst(cfg, fgr_pkg::MOD_QPSK, 3, start);
          b.snr_db = snrs[s];
          b.cfo_hz = 100.0e3 * (2.0 * rng.uniform() - 1.0);
          search_rayleigh(b, 2.0);
          desc.push_back(b);
          search_target.push_back(first_lead + i % leads);
          search_shift.push_back(first_lead + i % leads - 10);
          search_delay.push_back(0);
          search_gain.push_back(0.0);
          start += b.length() + 700;
        end
        $display("%s: %0d bursts, chain mask %0h, backoff %0d, A planned %0d to %0d early", label,
                 count, cfg.chain_mask, cfg.backoff, first_lead, first_lead + leads - 1);
        search_run(label, start + 800, longint'(seed) * 64 + 16 * first_lead + run_index, counts);
        foreach (desc[i])
          $display("%s: tag %0d, body at %0d, %s", label, desc[i].tag, desc[i].ltf_body(),
                   search_decision_text(i));
        $display("MEASURE %s_done %0d of %0d bursts DONE with T in the prefix", label, counts[0],
                 count);
        $display("MEASURE %s_no_timing %0d of %0d bursts TIMEOUT NO_TIMING", label, counts[1],
                 count);
        if (counts[2] > 0)
          $display("MEASURE %s_failed %0d of %0d bursts with another outcome or T outside the prefix",
                   label, counts[2], count);
        run_index++;
      end
  endtask

  // A placed 10 to 15 samples early puts the body late in the early window, where a metric
  // sidelobe ahead of it can be decided on before the body arrives. 15 and 40 dB, +bursts
  // sets the bursts per cp and SNR (30).
  task test_timing_early_sidelobe();
    int count;
    if (!$value$plusargs("bursts=%d", count)) count = 30;
    search_rayleigh_leads("timing_early_sidelobe", 40.0, 15.0, 10, 6, count);
  endtask

  // A placed 26 to 34 samples early puts the body at the end of the early window, and the
  // template against the end of the short training, the prefix and the start of the body
  // peaks near b - cp - 24, at or after E - 8. That overlap must not be taken at a decision
  // before L1. 15 and 35 dB, +bursts sets the bursts per cp and SNR (27).
  task test_timing_far_early_decide();
    int count;
    if (!$value$plusargs("bursts=%d", count)) count = 27;
    search_rayleigh_leads("timing_far_early_decide", 35.0, 15.0, 26, 9, count);
  endtask
