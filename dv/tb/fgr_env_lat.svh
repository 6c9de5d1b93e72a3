  // LATENCY AND SLOT TESTS

  // Both slots busy at an abort. N = 128, cp 16, chains 0 to 2. A (slot 0, two training and
  // six QPSK symbols) is in its data, A2 right behind it is in acquisition in slot 1, and
  // B's window is open. CTRL.abort comes at A2's qualification plus 8, after A's last data
  // window has reached the sequencer. A and A2 must end ABORTED FW_ABORT, A with all six
  // symbols, STATUS.seq must show B armed within 64 sample times of the write, and B must
  // end DONE. The scene runs twice from reset, with TREADY high and then with TREADY low
  // from 100 sample times before the write to 200 after it.
  task test_abort_both_slots();
    string runs[2] = '{"ready", "stalled"};
    foreach (runs[run_index]) begin
      fgr_burst    first, second, next;
      longint      abort_sample, last_wend, clock, seen, prior, samples, last_beat;
      logic [31:0] status;
      int          slots, tones;
      if (run_index > 0) restart();
      rng = new(longint'(seed));
      cfg = new_cfg(7, 16, 'b0111 & all_chains());
      first  = new_burst(cfg, fgr_pkg::MOD_QPSK, 6, 3000);
      second = new_burst(cfg, fgr_pkg::MOD_QPSK, 2, first.start + first.length() + 24);
      second.window_start = second.start - 60;
      second.window_len   = 120;
      next = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, second.start + second.length() + 200);
      next.window_start = second.start + 20;
      next.window_len   = next.start + 100 - next.window_start;
      first.snr_db  = 52.0;
      second.snr_db = 52.0;
      next.snr_db   = 52.0;
      desc.push_back(first);
      desc.push_back(second);
      desc.push_back(next);
      build_scene(next.start + next.length() + 800);
      scene.convert(rng);

      // ABORT PLACEMENT FROM THE MODEL
      abort_sample = probe_qualification(1, -1, -1);
      model = new(num_chains, fft_log2_max);
      model.abort_at = abort_sample;
      model.predict(cfg, desc, scene, expects);
      foreach (expects[i]) sb.add(expects[i]);
      last_wend = model.all[0].t_point + longint'(cfg.n()) - 1 +
                  longint'(first.n_train + first.n_sym - 1) * first.sym_len();
      $display("abort_both_slots: %s, A's last data window ends at %0d, abort at sample time %0d",
               runs[run_index], last_wend, abort_sample);
      if (abort_sample < last_wend + 8)
        fail($sformatf("%s: abort at %0d before A's last window reaches the sequencer (%0d + 8)",
                       runs[run_index], abort_sample, last_wend));
      configure();
      start_adc();

      // BOTH SLOTS BUSY, THEN THE ABORT
      if (run_index == 1) begin
        while (sys.cycle < adc_start_cycle + 4 * (abort_sample - 100)) @(posedge sys.clk);
        sink.hold_low = 4 * 300;
      end
      while (sys.cycle < adc_start_cycle + 4 * abort_sample + 13 + longint'(num_chains) - 12)
        @(posedge sys.clk);
      fw.read_status(status);
      slots = int'(status[fgr_regs_pkg::STATUS_SLOT_LSB+:fgr_regs_pkg::STATUS_SLOT_W]);
      if (slots != 3)
        fail($sformatf("%s: STATUS.slot_busy %0d before the abort, both slots expected",
                       runs[run_index], slots));
      ctrl_at(abort_sample, fgr_regs_pkg::CTRL_ABORT, clock);
      expect_aborted(0, fgr_pkg::CAUSE_FW_ABORT, clock);
      expect_aborted(1, fgr_pkg::CAUSE_FW_ABORT, clock);

      // B ARMED
      wait_seq((1 << fgr_regs_pkg::SEQ_SEARCH) | (1 << fgr_regs_pkg::SEQ_GRACE), 4 * 1000, seen,
               prior);
      if (seen < 0) begin
        fail($sformatf("%s: B not armed within 1,000 sample times of the abort", runs[run_index]));
      end else begin
        samples = (seen - clock + 3) / 4;
        $display("MEASURE abort_both_slots_%s B armed %0d samples after the abort (limit 64)",
                 runs[run_index], samples);
        if (samples > 64)
          fail($sformatf("%s: B armed %0d samples after the abort, 64 allowed", runs[run_index],
                         samples));
      end

      // A's LLR beats are kept by the scoreboard until B's first beat.
      while (sb.records_seen < 1 && sys.cycle - clock < 4 * 2000) @(posedge sys.clk);
      tones = cfg.data_tones();
      if (sb.records_seen >= 1 && sb.llr_cycles.size() == first.n_sym * tones) begin
        last_beat = sb.llr_cycles[first.n_sym * tones - 1];
        $display("MEASURE abort_both_slots_%s A's last LLR beat %0d clocks after the abort",
                 runs[run_index], last_beat - clock);
      end
      wait_done(4 * longint'(scene.length) + 20000);

      // OUTCOMES
      require(0, fgr_pkg::ST_ABORTED, fgr_pkg::CAUSE_FW_ABORT);
      require(1, fgr_pkg::ST_ABORTED, fgr_pkg::CAUSE_FW_ABORT);
      require(2, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
      if (sb.got_q.size() > 0 && sb.got_q[0].delivered != first.n_sym)
        fail($sformatf("%s: A delivered %0d of %0d symbols", runs[run_index],
                       sb.got_q[0].delivered, first.n_sym));
    end
  endtask

  // One training symbol at N = 64, cp 8, every chain, eight BPSK symbols at 336 codes RMS
  // and 614 Hz, flat channel, TREADY high, on the default map and on a full map. The first
  // samples of the short training are left out (the last one at half amplitude for odd
  // steps), so that det places the start A late and the body of training symbol 0 lies
  // before the search's expected body E. The count is the first from 0 up in half samples
  // with the model's A at s0 + 3, then at s0 + 8, the latest A whose early window is still
  // taken. Every data symbol must meet 8(N + cp) clocks.
  task test_latency_one_train();
    int    lates[2] = '{3, 8};
    string maps[2]  = '{"default", "full"};
    int    run_index;
    run_index = 0;
    foreach (maps[m])
      foreach (lates[l]) begin
        fgr_burst  b;
        fgr_model  probe;
        fgr_expect scratch[$];
        string     label, early;
        int        left_out;
        longint    late;
        bit        good;
        if (run_index > 0) restart();
        run_index++;
        label    = $sformatf("%s_late%0d", maps[m], lates[l]);
        left_out = -1;
        for (int step = 0; step <= 96 && left_out < 0; step++) begin
          rng = new(longint'(seed) * 16 + longint'(run_index));
          cfg = new_cfg(6, 8, all_chains());
          if (m == 1) cfg.full_map(rng);
          desc.delete();
          b = new_burst(cfg, fgr_pkg::MOD_BPSK, 8, 3000);
          b.n_train = 1;
          b.rms     = 336.0;
          b.cfo_hz  = 614.0;
          desc.push_back(b);
          build_scene(b.start + b.length() + 800);
          for (int c = 0; c < 4; c++)
            for (int n = b.start; n <= b.start + step / 2; n++) begin
              real scale;
              scale = (n < b.start + step / 2) ? 0.0 : (step % 2 == 1) ? 0.5 : 1.0;
              scene.sig_re[c][n] *= scale;
              scene.sig_im[c][n] *= scale;
            end
          scene.convert(rng);
          scratch.delete();
          probe = new(num_chains, fft_log2_max);
          probe.predict(cfg, desc, scene, scratch);
          late = probe.all[0].trig_start - longint'(b.start);
          if (late == longint'(lates[l])) left_out = step;
        end
        if (left_out < 0) begin
          fail($sformatf("%s: no count of STF samples left out up to 48 gives A = s0 + %0d", label,
                         lates[l]));
          continue;
        end
        good  = probe.all[0].early_usable && probe.all[0].early_coherent &&
                probe.all[0].early_sp >= probe.all[0].e_body - 8;
        early = good ? "good" : "not good";
        $display("latency_one_train: %s, %0d half samples left out, A = s0 + %0d,", label, left_out,
                 late);
        $display("latency_one_train: %s, early peak at E %0d (%s), T = body %0d", label,
                 probe.all[0].early_sp - probe.all[0].e_body, early,
                 probe.all[0].t_point - longint'(b.ltf_body()));
        if (!good)
          fail($sformatf("%s: the model does not take the early window, so the case does not hold",
                         label));
        run_scenario();
        require(0, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
        if (check_latency(label) >= 0) begin
          longint strobe;
          strobe = adc_start_cycle + 1 + 4 * (expects[0].wend[0] + longint'(cfg.backoff));
          $display("MEASURE latency_%s data symbol 0 beats from %0d to %0d clocks", label,
                   sb.llr_cycles[0] - strobe, sb.llr_cycles[cfg.data_tones() - 1] - strobe);
        end
      end
  endtask

  // DET START OFFSETS
  // Bursts whose det start A lies from 15 samples before to 8 samples after the first STF
  // sample s0, so that the early window decides the search. A moves late when the first STF
  // samples are left out, and early when the STF is extended before s0 by its own samples
  // from 16 later, turned back by the CFO, so that det sees the repetition begin sooner.
  // The shift is counted in 1/64 sample (positive left out, negative added), and its
  // fraction sets the amplitude of the outermost sample changed. A moves by one sample per
  // sample of shift, but the even offsets hold over a quarter sample of shift only.
  localparam int SHIFT_UNIT = 64;

  function void det_offset_stimulus(fgr_burst b, int shift);
    int  count, first, part;
    real angle, turn_re, turn_im;
    if (shift > 0) begin
      count = shift / SHIFT_UNIT;
      part  = shift % SHIFT_UNIT;
      for (int c = 0; c < 4; c++)
        for (int n = b.start; n <= b.start + count; n++) begin
          real scale;
          scale = (n < b.start + count) ? 0.0 : 1.0 - real'(part) / real'(SHIFT_UNIT);
          scene.sig_re[c][n] *= scale;
          scene.sig_im[c][n] *= scale;
        end
    end else if (shift < 0) begin
      count   = (SHIFT_UNIT - 1 - shift) / SHIFT_UNIT;
      part    = (-shift) % SHIFT_UNIT;
      first   = b.start - count;
      angle   = -2.0 * fgr_math::PI * b.cfo_hz * 16.0 / fgr_scene::FS;
      turn_re = $cos(angle);
      turn_im = $sin(angle);
      for (int c = 0; c < 4; c++) begin
        for (int n = b.start - 1; n >= first; n--) begin
          real re, im;
          re = scene.sig_re[c][n+16];
          im = scene.sig_im[c][n+16];
          scene.sig_re[c][n] = re * turn_re - im * turn_im;
          scene.sig_im[c][n] = re * turn_im + im * turn_re;
        end
        if (part != 0) begin
          scene.sig_re[c][first] *= real'(part) / real'(SHIFT_UNIT);
          scene.sig_im[c][first] *= real'(part) / real'(SHIFT_UNIT);
        end
      end
    end
  endfunction

  function string signed_text(longint value);
    if (value < 0) return $sformatf("- %0d", -value);
    return $sformatf("+ %0d", value);
  endfunction

  // Which window the model took, and the last start L that its decision read.
  function string det_offset_decision(fgr_model_burst mb);
    if (mb.qual_n <= 0) return "no qualification";
    if (mb.l_taken < 0) return "no decision";
    if (mb.l_end != mb.l_early)
      return $sformatf("late window at L2 = L1 + %0d", mb.l_taken - mb.l_early);
    if (mb.l_taken == mb.l_early) return "early window at L1";
    return $sformatf("early window at L1 - %0d", mb.l_early - mb.l_taken);
  endfunction

  // One run from reset with a burst for every planned offset, 600 samples apart. The scene
  // is built again from the same draws, with every burst's shift found by bisection until
  // the model places its A as planned, at most 14 times. A shift that worked for the same
  // offset in an earlier run is tried first.
  task det_offset_run(string name, int fft_log2, int cp, bit full, int n_train, int planned[$],
                      int run_index, ref int shift_hint[int]);
    int        shift[$], reached[$], lower[$], upper[$];
    int        first_tag, start, limit, attempts;
    bit        searching;
    fgr_model  probe;
    fgr_expect scratch[$];
    first_tag = next_tag;
    foreach (planned[i]) begin
      lower.push_back(-8 * SHIFT_UNIT);
      upper.push_back(32 * SHIFT_UNIT);
      shift.push_back(shift_hint.exists(planned[i]) ? shift_hint[planned[i]] :
                      (planned[i] + 11) * SHIFT_UNIT);
      reached.push_back(-100);
    end
    searching = 1;
    for (attempts = 0; attempts < 14 && searching; attempts++) begin
      rng      = new(longint'(seed) * 64 + longint'(run_index));
      next_tag = first_tag;
      cfg      = new_cfg(fft_log2, cp, all_chains());
      if (full) cfg.full_map(rng);
      desc.delete();
      start = 3000;
      foreach (planned[i]) begin
        fgr_burst b;
        b = new_burst(cfg, fgr_pkg::MOD_QPSK, 6, start);
        b.n_train = n_train;
        b.cfo_hz  = 20.0e3 * (2.0 * rng.uniform() - 1.0);
        desc.push_back(b);
        start += b.length() + 600;
      end
      build_scene(start + 800);
      foreach (planned[i]) det_offset_stimulus(desc[i], shift[i]);
      scene.convert(rng);
      scratch.delete();
      probe = new(num_chains, fft_log2_max);
      probe.predict(cfg, desc, scene, scratch);

      // BISECTION
      searching = 0;
      foreach (planned[i]) begin
        reached[i] = (probe.all[i].qual_n > 0) ? int'(probe.all[i].trig_start) - desc[i].start :
                     -100;
        if (reached[i] == planned[i]) continue;
        if (reached[i] < planned[i]) lower[i] = shift[i];
        else upper[i] = shift[i];
        if (upper[i] - lower[i] <= 1) continue;
        shift[i]  = (lower[i] + upper[i]) / 2;
        searching = 1;
      end
    end

    // PLANNED AGAINST MODEL
    foreach (planned[i]) begin
      fgr_model_burst mb;
      string          early;
      mb    = probe.all[i];
      early = "not good";
      if (mb.early_usable && mb.early_coherent && mb.early_sp >= mb.e_body - 8) early = "good";
      if (reached[i] != planned[i]) begin
        fail($sformatf("%s: no shift gives A = s0 %s in %0d scene builds (tag %0d ends at s0 %s with a shift of %0d/%0d)",
                       name, signed_text(planned[i]), attempts, desc[i].tag,
                       signed_text(reached[i]), shift[i], SHIFT_UNIT));
        continue;
      end
      shift_hint[planned[i]] = shift[i];
      $display("latency_det_offset: %s tag %0d, A = s0 %s from a shift of %0d/%0d sample, early sp at E %s (%s), %s, T = body %s",
               name, desc[i].tag, signed_text(reached[i]), shift[i], SHIFT_UNIT,
               signed_text(mb.early_sp - mb.e_body),
               early,
               det_offset_decision(mb), signed_text(mb.t_point - longint'(desc[i].ltf_body())));
    end
    $display("latency_det_offset: %s, %0d bursts, %0d scene builds", name, planned.size(),
             attempts);

    // RUN AND CHECK
    search_clear();
    predict();
    start_in_turn();
    wait_done(4 * longint'(scene.length) + 20000);
    limit = 8 * (cfg.n() + cfg.cp);
    foreach (planned[i]) begin
      string label;
      label = $sformatf("%s_a%s%0d", name, (planned[i] < 0) ? "m" : "p",
                        (planned[i] < 0) ? -planned[i] : planned[i]);
      require(i, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
      if (i < sb.got_q.size() && sb.got_q[i].status == fgr_pkg::ST_DONE)
        det_offset_latency(i, label, limit, det_offset_decision(model.all[i]));
    end
  endtask

  // Worst data symbol latency of record index, from the strobe of each symbol's last sent
  // sample to the clock of its last LLR beat. Every symbol over limit fails.
  function void det_offset_latency(int index, string label, int limit, string decision);
    fgr_burst b;
    longint   clocks[$];
    longint   worst, first;
    int       tones, worst_symbol;
    b     = desc[index];
    tones = b.cfg.data_tones();
    foreach (search_beat_clock[i])
      if (search_beat_record[i] == index) clocks.push_back(search_beat_clock[i]);
    if (clocks.size() != b.n_sym * tones) begin
      fail($sformatf("%s: tag %0d has %0d LLR beats, %0d expected, latency not measured", label,
                     b.tag, clocks.size(), b.n_sym * tones));
      return;
    end
    worst        = -1;
    worst_symbol = 0;
    first        = 0;
    for (int s = 0; s < b.n_sym; s++) begin
      longint strobe, done;
      strobe = adc_start_cycle + 1 + 4 * longint'(b.start + b.data_prefix(s) + b.sym_len() - 1);
      done   = clocks[(s + 1) * tones - 1];
      if (s == 0) first = clocks[0] - strobe;
      if (done - strobe > worst) begin
        worst        = done - strobe;
        worst_symbol = s;
      end
      if (done - strobe > longint'(limit))
        fail($sformatf("%s: data symbol %0d latency %0d clocks over %0d", label, s, done - strobe,
                       limit));
    end
    $display("MEASURE latency_%s %0d clocks at data symbol %0d (limit %0d), symbol 0 beats from %0d, %s",
             label, worst, worst_symbol, limit, first, decision);
  endfunction

  // Every offset from -15 to 8 at n_train 1 and 2, N = 64 with cp 8 and 16 and N = 128 with
  // cp 8, default and full map, every chain, six QPSK symbols at 40 dB within 20 kHz, flat
  // channel, TREADY high. One run from reset per configuration. +det_offset=<a> keeps one
  // offset for diagnosis.
  task test_latency_det_offset();
    int    numerology[3][2] = '{'{6, 8}, '{6, 16}, '{7, 8}};
    string maps[2] = '{"default", "full"};
    int    run_index, only;
    bit    one;
    int    shift_hint[int];
    one = $value$plusargs("det_offset=%d", only);
    run_index = 0;
    for (int n_train = 1; n_train <= 2; n_train++)
      foreach (numerology[u])
        foreach (maps[m]) begin
          int    planned[$];
          string name;
          if (numerology[u][0] > fft_log2_max) continue;
          for (int a = -15; a <= 8; a++)
            if (!one || a == only) planned.push_back(a);
          name = $sformatf("t%0d_n%0d_cp%0d_%s", n_train, 1 << numerology[u][0], numerology[u][1],
                           maps[m]);
          if (run_index > 0) restart();
          det_offset_run(name, numerology[u][0], numerology[u][1], m == 1, n_train, planned,
                         run_index, shift_hint);
          run_index++;
        end
  endtask

  // One training symbol at N = 64, cp 8, every chain, on a full map, four BPSK symbols at
  // 336 codes RMS, 614 Hz and 40 dB, TREADY high, 20 bursts each through a new four-tap
  // Rayleigh draw as in timing_rayleigh_latency, det's start as it comes. A body whose
  // early peak is coherent at L1 but not before it is decided at L1, and data symbol 0
  // then waits for window 0. Every burst must end DONE with every data symbol within 576
  // clocks. +bursts sets the number of bursts.
  task test_latency_one_train_rayleigh();
    int start, count;
    if (!$value$plusargs("bursts=%d", count)) count = 20;
    cfg = new_cfg(6, 8, all_chains());
    cfg.full_map(rng);
    start = 3000;
    for (int i = 0; i < count; i++) begin
      fgr_burst b;
      b = new_burst(cfg, fgr_pkg::MOD_BPSK, 4, start);
      b.n_train = 1;
      b.rms     = 336.0;
      b.cfo_hz  = 614.0;
      search_rayleigh(b, 2.0);
      desc.push_back(b);
      start += b.length() + 700;
    end
    build_scene(start + 800);
    scene.convert(rng);
    search_clear();
    predict();
    start_in_turn();
    wait_done(4 * longint'(scene.length) + 20000);
    foreach (desc[i]) begin
      fgr_model_burst mb;
      string          label;
      mb    = model.all[i];
      label = $sformatf("one_train_rayleigh_tag%0d", desc[i].tag);
      $display("latency_one_train_rayleigh: tag %0d, A = s0 %s, L - L1 = %0d, sp - L = %0d, %s, T = body %s",
               desc[i].tag, signed_text(mb.trig_start - longint'(desc[i].start)),
               mb.l_taken - mb.l_early, mb.early_sp - mb.l_taken, det_offset_decision(mb),
               signed_text(mb.t_point - longint'(desc[i].ltf_body())));
      require(i, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
      if (i < sb.got_q.size() && sb.got_q[i].status == fgr_pkg::ST_DONE)
        det_offset_latency(i, label, 8 * (cfg.n() + cfg.cp), det_offset_decision(mb));
    end
  endtask
