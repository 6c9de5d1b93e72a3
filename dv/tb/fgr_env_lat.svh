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
