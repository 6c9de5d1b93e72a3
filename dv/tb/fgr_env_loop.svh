  // CARRIER LOOP, DRIFT AND WINDOW SLIP

  // Like build_scene, with each burst's sampling offset and carrier step applied to what it
  // sends. A burst whose samples are already built (a copy of another) keeps them.
  function void build_loop_scene(int length);
    scene = new(length);
    foreach (desc[i]) begin
      if (!desc[i].present) continue;
      if (desc[i].tx_re.size() == 0) fgr_tx::build(desc[i], rng);
      impair(desc[i]);
      scene.add_burst(desc[i], rng);
    end
  endfunction

  // The kernel error in the used band must stay 30 dB below the noise of the 30 dB bursts.
  function void impair(fgr_burst b);
    real error_db, in_band_db;
    if (b.clock_ppm != 0.0) begin
      error_db = fgr_tx::resample(b, in_band_db);
      $display("MEASURE resample_error_tag%0h %0.1f dB in the used band, %0.1f dB in all (%0.1f ppm, against a 512-tap kernel)",
               b.tag, in_band_db, error_db, b.clock_ppm);
      if (in_band_db > -60.0) fail($sformatf("resampler error %0.1f dB in the used band", in_band_db));
    end
    fgr_tx::carrier_step(b);
  endfunction

  // A second burst with the same content as b, sent at start.
  function fgr_burst same_burst(fgr_burst b, int start);
    fgr_burst twin;
    twin = new_burst(b.cfg, b.mod, b.n_sym, start);
    twin.n_train = b.n_train;
    twin.cfo_hz  = b.cfo_hz;
    twin.snr_db  = b.snr_db;
    twin.rms     = b.rms;
    twin.h_re    = b.h_re;
    twin.h_im    = b.h_im;
    twin.bits    = b.bits;
    twin.tx_re   = b.tx_re;
    twin.tx_im   = b.tx_im;
    return twin;
  endfunction

  // Largest FFT of the build, with a prefix of a sixteenth of it and at least 16.
  function fgr_tb_cfg loop_cfg();
    fgr_tb_cfg c;
    c = new_cfg(fft_log2_max, (1 << fft_log2_max) / 16, all_chains());
    if (c.cp < 16) c.cp = 16;
    return c;
  endfunction

  // EVM OF A STRETCH OF SYMBOLS
  // Data-aided, from the model's equalized tones of burst index, whose LLR beats the
  // scoreboard holds the design to. One real gain is fitted over the stretch, so a phase
  // or timing error counts as error and the MMSE bias of the solve does not.
  function real stretch_evm(int index, int first, int count);
    fgr_burst          b;
    fgr_model_be       be;
    fgr_pkg::fgr_llr_t beats[$];
    int                rank[512], bpt, position;
    real               sum_yx, sum_yy, sum_xx;
    b     = desc[index];
    be    = model.all[index].be;
    beats = model.all[index].exp.llr;
    bpt   = fgr_pkg::bits_per_tone(b.mod);
    position = 0;
    for (int k = 0; k < b.cfg.n(); k++) begin
      rank[k] = position;
      if (b.cfg.kind[k] == fgr_pkg::TONE_DATA) position++;
    end
    if (be == null || be.eq_tone_q.size() != beats.size() || beats.size() == 0) begin
      fail($sformatf("tag %0h: no equalized tones for the EVM", b.tag));
      return 0.0;
    end

    // The least-squares fit a·y of x leaves 1 - sum_yx²/(sum_yy·sum_xx) of the power as error.
    sum_yx = 0.0;
    sum_yy = 0.0;
    sum_xx = 0.0;
    foreach (beats[j]) begin
      int  s, k;
      real xr, xi, yr, yi;
      s = int'(beats[j].tag.idx);
      k = int'(beats[j].tone);
      if (s < first || s >= first + count) continue;
      fgr_tx::map_tone(b.mod, b.bits[s], rank[k] * bpt, xr, xi);
      yr = real'(be.eq_tone_q[j].re);
      yi = real'(be.eq_tone_q[j].im);
      sum_yx += yr * xr + yi * xi;
      sum_yy += yr * yr + yi * yi;
      sum_xx += xr * xr + xi * xi;
    end
    if (sum_xx == 0.0 || sum_yx <= 0.0) begin
      fail($sformatf("tag %0h: no symbols %0d to %0d for the EVM", b.tag, first, first + count - 1));
      return 0.0;
    end
    return fgr_math::db10(1.0 - sum_yx * sum_yx / (sum_yy * sum_xx));
  endfunction

  function void show_slips(int index);
    fgr_model_burst mb;
    string          line;
    mb   = model.all[index];
    line = $sformatf("MEASURE slips_tag%0h %0d", desc[index].tag, mb.slip_sym.size());
    foreach (mb.slip_sym[i])
      line = {line, $sformatf(" %s@%0d", mb.slip_late[i] ? "late" : "early", mb.slip_sym[i])};
    $display("%s (model, data symbol of the first window moved)", line);
  endfunction

  // CARRIER STEP
  // +loop_syms sets the data symbols of both bursts (100 by default).
  task test_cfo_step();
    fgr_burst stepped, plain;
    int       n_sym;
    real      evm_step, evm_plain;
    if (!$value$plusargs("loop_syms=%d", n_sym)) n_sym = 100;
    cfg = loop_cfg();
    stepped = new_burst(cfg, fgr_pkg::MOD_QAM16, n_sym, 3000);
    stepped.cfo_hz  = 150.0e3;
    stepped.snr_db  = 30.0;
    stepped.step_hz = 2.0e3;
    stepped.step_at = stepped.data_prefix(4);
    fgr_tx::build(stepped, rng);
    plain = same_burst(stepped, stepped.start + stepped.length() + 3000);
    desc.push_back(stepped);
    desc.push_back(plain);
    build_loop_scene(plain.start + plain.length() + 1000);
    scene.convert(rng);
    $display("cfo_step: N %0d, cp %0d, %0d data symbols, 150 kHz, +2 kHz from data symbol 4",
             cfg.n(), cfg.cp, n_sym);
    show_scene();
    run_scenario();
    require(0, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    require(1, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    if (sb.got_q.size() < 2 || failures > 0) return;
    evm_step  = stretch_evm(0, n_sym - 20, 20);
    evm_plain = stretch_evm(1, n_sym - 20, 20);
    $display("MEASURE evm_last20_step %0.2f dB (without the step %0.2f dB, limit +1.0 dB)",
             evm_step, evm_plain);
    if (evm_step > evm_plain + 1.0)
      fail($sformatf("EVM of the last 20 symbols %0.2f dB against %0.2f dB without the step",
                     evm_step, evm_plain));
  endtask

  // SAMPLING CLOCK OFFSET
  // One burst at +40 ppm, then one at -40 ppm. +loop_syms sets the data symbols, by
  // default enough for two slips at the build's largest N.
  task test_clock_ppm();
    real ppm[2] = '{40.0, -40.0};
    int  n_sym, start;
    cfg = loop_cfg();
    if (!$value$plusargs("loop_syms=%d", n_sym)) n_sym = 45000 / (cfg.n() + cfg.cp);
    if (n_sym < 110) n_sym = 110;
    start = 3000;
    for (int i = 0; i < 2; i++) begin
      fgr_burst b;
      b = new_burst(cfg, fgr_pkg::MOD_QAM16, n_sym, start);
      b.cfo_hz    = (i == 0) ? 60.0e3 : -90.0e3;
      b.snr_db    = 30.0;
      b.clock_ppm = ppm[i];
      desc.push_back(b);
      start += b.length() + 3000;
    end
    build_loop_scene(start);
    scene.convert(rng);
    $display("clock_ppm: N %0d, cp %0d, %0d data symbols, +40 ppm then -40 ppm", cfg.n(), cfg.cp,
             n_sym);
    show_scene();
    run_scenario();
    foreach (desc[i]) begin
      real first_evm, last_evm;
      require(i, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
      show_slips(i);
      if (model.all[i].slip_sym.size() < 2)
        fail($sformatf("tag %0h: %0d slips, at least 2 required", desc[i].tag,
                       model.all[i].slip_sym.size()));
      foreach (model.all[i].slip_late[j])
        if (model.all[i].slip_late[j] != (ppm[i] < 0.0))
          fail($sformatf("tag %0h: slip %0d in the wrong direction", desc[i].tag, j));
      if (i >= sb.got_q.size() || sb.got_q[i].status != fgr_pkg::ST_DONE) continue;
      first_evm = stretch_evm(i, 0, 20);
      last_evm  = stretch_evm(i, n_sym - 20, 20);
      $display("MEASURE evm_last20_tag%0h %0.2f dB (first 20 %0.2f dB, limit +1.0 dB, %0.0f ppm)",
               desc[i].tag, last_evm, first_evm, ppm[i]);
      if (last_evm > first_evm + 1.0)
        fail($sformatf("tag %0h: EVM of the last 20 symbols %0.2f dB against %0.2f dB", desc[i].tag,
                       last_evm, first_evm));
    end
  endtask

  // DR-8 WITH A RESIDUAL
  // Burst A carries a 5 kHz carrier step after its training and a sampling offset, so its
  // loop corrects and slips to its end. B follows 24 samples after A, so A's last results
  // come out during B's training. The samples of B's stretch are then sent again, far from
  // A, as B alone, whose CFO and timing B must match. B alone takes A's slot and has more
  // data symbols than A, so its own windows would release results that A left held.
  task test_dr8_residual();
    fgr_burst first, second, alone;
    int       offset, copy_from, copy_to, held;
    cfg = loop_cfg();
    cfg.cp = 32;
    first = new_burst(cfg, fgr_pkg::MOD_QAM16, 24, 3000);
    first.cfo_hz    = 100.0e3;
    first.snr_db    = 30.0;
    first.step_hz   = 5.0e3;
    first.step_at   = first.data_prefix(1);
    first.clock_ppm = 200.0;
    second = new_burst(cfg, fgr_pkg::MOD_QAM16, first.n_sym + 4, first.start + first.length() + 24);
    second.cfo_hz = -80.0e3;
    second.snr_db = 30.0;
    second.window_start = second.start - 60;
    second.window_len   = 120;
    offset = second.length() + 6000;
    alone  = new_burst(cfg, fgr_pkg::MOD_QAM16, second.n_sym, second.start + offset);
    alone.present = 0;
    desc.push_back(first);
    desc.push_back(second);
    desc.push_back(alone);
    build_loop_scene(alone.start + second.length() + 1000);
    scene.convert(rng);

    // B ALONE, SAMPLE FOR SAMPLE
    copy_from = second.start - 40;
    copy_to   = second.start + second.length() + 200;
    for (int c = 0; c < 4; c++)
      for (int n = copy_from; n < copy_to; n++) begin
        scene.adc_i[c][n + offset] = scene.adc_i[c][n];
        scene.adc_q[c][n + offset] = scene.adc_q[c][n];
      end
    $display("dr8_residual: N %0d, cp %0d, A with +5 kHz from data symbol 1 and %0.0f ppm, B %0d samples after A",
             cfg.n(), cfg.cp, first.clock_ppm, second.start - first.start - first.length());
    show_scene();
    run_scenario();
    require(0, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    require(1, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    require(2, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    show_slips(0);

    // A's last three results travel as one sum after A's last symbol. cfo may take it only
    // before B's qualification, because B's coarse load then resets the increment.
    held = model.all[0].be.pilot.corr_vld.size() - model.all[0].corr_taken - model.all[0].corr_dropped;
    $display("MEASURE dr8_a_results %0d applied, %0d refused by cfo, %0d in the summed tail (%s), %0d slips refused (model)",
             model.all[0].corr_taken, model.all[0].corr_dropped, held,
             model.all[0].tail_state == 2 ? "refused" : model.all[0].tail_state == 1 ? "applied" : "none",
             model.all[0].slip_dropped);
    $display("MEASURE dr8_slots A %0d, B %0d, B alone %0d (model)", model.all[0].slot,
             model.all[1].slot, model.all[2].slot);
    if (held < 3) fail($sformatf("only %0d of A's results in its summed tail", held));
    $display("MEASURE dr8_a_tail at sample %0d, B qualified at %0d (model)", model.all[0].tail_sample,
             model.all[1].qual_n);
    if (model.all[0].tail_state == 1 && model.all[0].tail_sample >= model.all[1].qual_n)
      fail("A's summed tail reached the NCO after B's qualification");
    if (model.all[2].slot != model.all[0].slot) fail("B alone does not take A's slot");
    if (sb.got_q.size() < 3) return;
    begin
      longint shift_b, shift_alone;
      int     cfo_diff;
      shift_b     = longint'(sb.got_q[1].sidx) - second.start;
      shift_alone = longint'(sb.got_q[2].sidx) - alone.start;
      cfo_diff    = sb.got_q[1].cfo - sb.got_q[2].cfo;
      $display("MEASURE dr8_b_cfo %0d against %0d alone, last window end %0d against %0d alone",
               sb.got_q[1].cfo, sb.got_q[2].cfo, shift_b, shift_alone);
      if (shift_b != shift_alone) fail("B's timing differs from B alone");
      if (cfo_diff > 64 || cfo_diff < -64) fail("B's CFO differs from B alone by more than 64");
    end
  endtask

  // PREFIX PAIRS LEFT OUT
  // Each burst has a flat main path and one echo, a copy of the burst sent delay samples
  // later without noise, with its own phase per chain. At fp_frac = 6 an echo of 0.6 passes
  // the last-path threshold and one of 0.15 does not, so the three bursts reach D = l - f,
  // the cp - 4 limit and the cp/4 floor. backoff = 2 keeps every echo out of the windows.
  task test_prefix_skip();
    int  delay[3]     = '{10, 14, 3};
    real amplitude[3] = '{0.6, 0.6, 0.15};
    int  expect_d[3]  = '{10, 12, 4};
    int  start;
    cfg = new_cfg(6, 16, all_chains());
    cfg.fp_frac = 6;
    cfg.backoff = 2;
    start = 3000;
    for (int i = 0; i < 3; i++) begin
      fgr_burst b;
      b = new_burst(cfg, fgr_pkg::MOD_QAM64, 10, start);
      b.cfo_hz = (i == 1) ? -170.0e3 : 150.0e3;
      b.snr_db = 35.0;
      fgr_tx::build(b, rng);
      desc.push_back(b);
      start += b.length() + 3000;
    end
    build_loop_scene(start);

    // ECHOES
    foreach (desc[i]) begin
      fgr_burst echo;
      echo = same_burst(desc[i], desc[i].start + delay[i]);
      echo.snr_db = 300.0;
      for (int c = 0; c < 4; c++) begin
        real turn;
        turn = 2.0 * fgr_math::PI * (0.2 + 0.3 * c + 0.1 * i);
        echo.h_re[c][0] = amplitude[i] * $cos(turn);
        echo.h_im[c][0] = amplitude[i] * $sin(turn);
      end
      scene.add_burst(echo, rng);
    end
    imbalance(1.0, 2.0);
    scene.convert(rng);
    $display("prefix_skip: N %0d, cp %0d, backoff %0d, fp_frac %0d, echoes at 10, 14 and 3 samples",
             cfg.n(), cfg.cp, cfg.backoff, cfg.fp_frac);
    show_scene();
    run_scenario();

    // D AND THE RECORD'S CFO
    foreach (desc[i]) begin
      real error_hz;
      require(i, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
      if (i >= model.all.size()) continue;
      if (model.all[i].skip != expect_d[i])
        fail($sformatf("tag %0h: the model leaves out %0d prefix pairs, the echo should give %0d",
                       desc[i].tag, model.all[i].skip, expect_d[i]));
      if (i >= sb.got_q.size()) continue;
      error_hz = real'(sb.got_q[i].cfo) * fgr_scene::FS / 16777216.0 - desc[i].cfo_hz;
      $display("MEASURE prefix_skip_tag%0h D %0d, record CFO error %0.0f Hz (echo %0.2f at %0d samples)",
               desc[i].tag, model.all[i].skip, error_hz, amplitude[i], delay[i]);
    end
  endtask
