  // BACK-END TESTS

  // LLR BEATS AT THE PORT
  // Every LLR beat as it leaves the stream, with the number of records before it, so the
  // checks on faded and mirrored tones read the design's own output.
  logic [63:0]  be_beat[$];
  int           be_beat_record[$];
  int           be_show_wrong;     // wrong-sign LLRs to print, for diagnosis

  task be_monitor();
    int records;
    records = 0;
    forever begin
      @(posedge sys.clk);
      if (axis_vif.tvalid === 1'b1 && axis_vif.tready === 1'b1) begin
        if (axis_vif.tuser !== 1'b1) begin
          be_beat.push_back(axis_vif.tdata);
          be_beat_record.push_back(records);
        end else if (axis_vif.tlast === 1'b1) begin
          records++;
        end
      end
    end
  endtask

  function void be_start_monitor();
    fork
      be_monitor();
    join_none
  endfunction

  static function int be_llr(logic [63:0] data, int j);
    return int'($signed(data[fgr_pkg::LLR_W*j +: fgr_pkg::LLR_W]));
  endfunction

  static function int be_tone(logic [63:0] data);
    return int'(data[56:48]);
  endfunction

  // Position of data tone k among the data tones of its symbol.
  function int be_data_rank(fgr_tb_cfg c, int k);
    int rank;
    rank = 0;
    for (int i = 0; i < k; i++) if (c.kind[i] == fgr_pkg::TONE_DATA) rank++;
    return rank;
  endfunction

  // Sent point of data symbol s on tone k, unit energy.
  function void be_sent(fgr_burst b, int s, int k, output real re, output real im);
    fgr_tx::map_tone(b.mod, b.bits[s], be_data_rank(b.cfg, k) * fgr_pkg::bits_per_tone(b.mod), re, im);
  endfunction

  // LLR SIGNS AGAINST THE SENT BITS
  // For the port beats of record index on the tones in the mask: LLRs that are not zero,
  // those with the wrong sign, those at full scale with the wrong sign, and the largest size.
  function void be_llr_signs(int index, bit tone_mask[512], output int nonzero, output int wrong,
                             output int wrong_full, output int largest);
    be_llr_signs_from(index, 0, tone_mask, nonzero, wrong, wrong_full, largest);
  endfunction

  function void be_llr_signs_from(int index, int first_symbol, bit tone_mask[512],
                                  output int nonzero, output int wrong, output int wrong_full,
                                  output int largest);
    fgr_burst b;
    int       position, bpt, tones;
    b        = desc[index];
    bpt      = fgr_pkg::bits_per_tone(b.mod);
    tones    = b.cfg.data_tones();
    position = 0;
    nonzero    = 0;
    wrong      = 0;
    wrong_full = 0;
    largest    = 0;
    foreach (be_beat[i]) begin
      int k, s, first;
      if (be_beat_record[i] != index) continue;
      s = position / tones;
      position++;
      k = be_tone(be_beat[i]);
      if (!tone_mask[k] || s >= b.n_sym || s < first_symbol) continue;
      first = be_data_rank(b.cfg, k) * bpt;
      for (int j = 0; j < bpt; j++) begin
        int value;
        value = be_llr(be_beat[i], j);
        if (value == 0) continue;
        nonzero++;
        if ((value < 0 ? -value : value) > largest) largest = value < 0 ? -value : value;
        if ((value < 0) != (b.bits[s][first + j] != 0)) begin
          wrong++;
          if (wrong <= be_show_wrong)
            $display("%s: symbol %0d tone %0d bit %0d LLR %0d against sent bit %0d", test, s, k, j,
                     value, b.bits[s][first + j]);
          if (value == 31 || value == -31) wrong_full++;
        end
      end
    end
  endfunction

  // EQUALIZED TONES OF THE MODEL
  // The model's equalized data tones (Q2.13), which the design matches through every LLR and
  // the record's EVM. Data-aided EVM of burst index over symbols first to last on the tones
  // in the mask, in dB.
  function real be_evm(int index, int first, int last, bit tone_mask[512]);
    return be_evm_of(model.all[index], desc[index], first, last, tone_mask);
  endfunction

  function real be_evm_of(fgr_model_burst predicted, fgr_burst b, int first, int last,
                          bit tone_mask[512]);
    real      err, ref_power;
    int       tones;
    tones = b.cfg.data_tones();
    err       = 0.0;
    ref_power = 0.0;
    foreach (predicted.be.eq_tone_q[j]) begin
      int  s, k;
      real re, im, got_re, got_im;
      s = j / tones;
      k = int'(predicted.exp.llr[j].tone);
      if (s < first || s > last || !tone_mask[k]) continue;
      be_sent(b, s, k, re, im);
      got_re = real'(predicted.be.eq_tone_q[j].re) / 8192.0;
      got_im = real'(predicted.be.eq_tone_q[j].im) / 8192.0;
      err += (got_re - re) ** 2 + (got_im - im) ** 2;
      ref_power += re * re + im * im;
    end
    if (ref_power == 0.0) return 0.0;
    return fgr_math::db10(err / ref_power);
  endfunction

  function void be_all_data(fgr_tb_cfg c, output bit tone_mask[512]);
    for (int k = 0; k < 512; k++) tone_mask[k] = k < c.n() && c.kind[k] == fgr_pkg::TONE_DATA;
  endfunction

  // Residual image of data symbol s of burst index. The model's equalized tones are fitted as
  // x(k) = g·X(k) + e·conj(X(N-k)) over every data tone whose mirror is a data tone. Returns
  // |g|², |e|² and the noise share of |e|² (residual power over the mirror energy).
  function void be_image_fit(int index, int s, output real gain_power, output real image_power,
                             output real noise_part);
    fgr_burst b;
    int       tones, nn, count;
    real      x_re[512], x_im[512], y_re[512], y_im[512];
    bit       have[512];
    real      suu, svv, cuv_re, cuv_im, ruy_re, ruy_im, rvy_re, rvy_im, det;
    real      g_re, g_im, e_re, e_im, resid;
    b     = desc[index];
    tones = b.cfg.data_tones();
    nn    = b.cfg.n();
    foreach (have[k]) have[k] = 0;
    foreach (model.all[index].be.eq_tone_q[j]) begin
      int k;
      if (j / tones != s) continue;
      k = int'(model.all[index].exp.llr[j].tone);
      be_sent(b, s, k, x_re[k], x_im[k]);
      y_re[k] = real'(model.all[index].be.eq_tone_q[j].re) / 8192.0;
      y_im[k] = real'(model.all[index].be.eq_tone_q[j].im) / 8192.0;
      have[k] = 1;
    end

    // NORMAL EQUATIONS, u = X(k), v = conj(X(N-k))
    suu = 0.0; svv = 0.0; cuv_re = 0.0; cuv_im = 0.0;
    ruy_re = 0.0; ruy_im = 0.0; rvy_re = 0.0; rvy_im = 0.0;
    count = 0;
    for (int k = 1; k < nn; k++) begin
      real u_re, u_im, v_re, v_im;
      if (k == nn / 2 || !have[k] || !have[nn-k]) continue;
      u_re = x_re[k];
      u_im = x_im[k];
      v_re = x_re[nn-k];
      v_im = -x_im[nn-k];
      suu += u_re * u_re + u_im * u_im;
      svv += v_re * v_re + v_im * v_im;
      cuv_re += u_re * v_re + u_im * v_im;          // conj(u)·v
      cuv_im += u_re * v_im - u_im * v_re;
      ruy_re += u_re * y_re[k] + u_im * y_im[k];    // conj(u)·y
      ruy_im += u_re * y_im[k] - u_im * y_re[k];
      rvy_re += v_re * y_re[k] + v_im * y_im[k];    // conj(v)·y
      rvy_im += v_re * y_im[k] - v_im * y_re[k];
      count++;
    end
    det = suu * svv - (cuv_re * cuv_re + cuv_im * cuv_im);
    if (count < 4 || det <= 0.0) begin
      gain_power  = 0.0;
      image_power = 1.0;
      noise_part  = 0.0;
      return;
    end

    // [g; e] = [[suu, cuv], [conj(cuv), svv]]^-1 [ruy; rvy]
    g_re = (svv * ruy_re - (cuv_re * rvy_re - cuv_im * rvy_im)) / det;
    g_im = (svv * ruy_im - (cuv_re * rvy_im + cuv_im * rvy_re)) / det;
    e_re = (suu * rvy_re - (cuv_re * ruy_re + cuv_im * ruy_im)) / det;
    e_im = (suu * rvy_im - (cuv_re * ruy_im - cuv_im * ruy_re)) / det;

    // RESIDUAL
    resid = 0.0;
    for (int k = 1; k < nn; k++) begin
      real u_re, u_im, v_re, v_im, r_re, r_im;
      if (k == nn / 2 || !have[k] || !have[nn-k]) continue;
      u_re = x_re[k];
      u_im = x_im[k];
      v_re = x_re[nn-k];
      v_im = -x_im[nn-k];
      r_re = y_re[k] - (g_re * u_re - g_im * u_im) - (e_re * v_re - e_im * v_im);
      r_im = y_im[k] - (g_re * u_im + g_im * u_re) - (e_re * v_im + e_im * v_re);
      resid += r_re * r_re + r_im * r_im;
    end
    gain_power  = g_re * g_re + g_im * g_im;
    image_power = e_re * e_re + e_im * e_im;
    noise_part  = resid / real'(count - 2) / svv;
  endfunction

  // SCENES WITH THE SAME CONTENT
  // A burst and its twin get the same bits and the same burst noise from their own streams,
  // so only what the test changes differs between them.
  function fgr_burst be_twin(fgr_burst b, fgr_tb_cfg bank, int start);
    fgr_burst twin;
    twin = new_burst(bank, b.mod, b.n_sym, start);
    twin.n_train = b.n_train;
    twin.snr_db  = b.snr_db;
    twin.cfo_hz  = b.cfo_hz;
    twin.rms     = b.rms;
    twin.h_re     = b.h_re;
    twin.h_im     = b.h_im;
    twin.h_end_re = b.h_end_re;
    twin.h_end_im = b.h_end_im;
    twin.drift_from = b.drift_from;
    twin.drift_rad  = b.drift_rad;
    twin.drift_len  = b.drift_len;
    return twin;
  endfunction

  function void be_add_seeded(fgr_burst b, longint stream, bit drifting);
    fgr_rng own;
    own = new(longint'(seed) * 1000 + stream);
    fgr_tx::build(b, own);
    if (drifting) scene.add_drifting_burst(b, own);
    else scene.add_burst(b, own);
  endfunction

  // Flat channel with its own unit gain and phase per chain.
  function void be_flat(fgr_burst b);
    for (int c = 0; c < 4; c++) begin
      real turn;
      turn = 2.0 * fgr_math::PI * rng.uniform();
      b.h_re[c][0] = $cos(turn);
      b.h_im[c][0] = $sin(turn);
    end
  endfunction

  // Four-tap channel per chain with a direct path of random phase holding 10/11 of the power
  // and Rayleigh taps of exponential profile holding the rest, so no tone fades deeply.
  function void be_rician(output real tap_re[4][4], output real tap_im[4][4]);
    fgr_burst scatter;
    scatter = new(cfg);
    scatter.rayleigh(rng);
    for (int c = 0; c < 4; c++) begin
      real turn;
      turn = 2.0 * fgr_math::PI * rng.uniform();
      for (int t = 0; t < 4; t++) begin
        tap_re[c][t] = scatter.h_re[c][t] * $sqrt(1.0 / 11.0);
        tap_im[c][t] = scatter.h_im[c][t] * $sqrt(1.0 / 11.0);
      end
      tap_re[c][0] += $sqrt(10.0 / 11.0) * $cos(turn);
      tap_im[c][0] += $sqrt(10.0 / 11.0) * $sin(turn);
    end
  endfunction

  // TWO BANKS
  // The first bank and its bursts, then the second bank committed behind them, as in
  // test_mask_swap. The model swaps the banks in the gap between the bursts.
  task be_two_banks(fgr_tb_cfg first_bank, fgr_tb_cfg second_bank);
    logic [31:0] status;
    fw.check_id();
    fw.load_bank(first_bank);
    fw.commit();
    foreach (desc[i]) if (desc[i].cfg == first_bank) fw.post(desc[i]);
    for (int poll = 0; poll < 2000; poll++) begin
      fw.read_status(status);
      if (!status[fgr_regs_pkg::STATUS_COMMIT_PEND]) break;
    end
    if (status[fgr_regs_pkg::STATUS_COMMIT_PEND]) fail("first bank not swapped in");
    fw.load_bank(second_bank);
    fw.commit();
    foreach (desc[i]) if (desc[i].cfg == second_bank) fw.post(desc[i]);
    start_adc_now();
  endtask

  // MIRRORS
  // Five bursts, BPSK to 256-QAM, at 35 dB on a flat channel with CFO 0, so the image
  // columns stay on. In mirror_pilot the tones 3, 10, 17 and 24 are pilots and their mirrors
  // data, and 7 and 21 keep their pilots while 57 and 43 carry data; in mirror_null tones
  // N-3, 12, N-17 and N-24 are null and their mirrors data. Every beat is checked against
  // the model, and every LLR on those data tones against the sent bits.
  task test_mirror(bit pilot_mirror);
    bit   watched[512];
    int   start;
    int   nn;
    fgr_pkg::fgr_mod_e mods[5] = '{fgr_pkg::MOD_BPSK, fgr_pkg::MOD_QPSK, fgr_pkg::MOD_QAM16,
                                   fgr_pkg::MOD_QAM64, fgr_pkg::MOD_QAM256};
    int   lows[4] = '{3, 10, 17, 24};
    cfg = new_cfg(6, 16, all_chains());
    nn  = cfg.n();
    foreach (watched[k]) watched[k] = 0;
    if (pilot_mirror) begin
      foreach (lows[i]) begin
        cfg.kind[lows[i]]      = fgr_pkg::TONE_PILOT;
        cfg.pilot[lows[i]]     = fgr_pkg::fgr_uv_e'(rng.range(0, 3));
        cfg.kind[nn - lows[i]] = fgr_pkg::TONE_DATA;
        watched[nn - lows[i]]  = 1;
      end
      cfg.kind[nn - 7]  = fgr_pkg::TONE_DATA;
      cfg.kind[nn - 21] = fgr_pkg::TONE_DATA;
      watched[nn - 7]   = 1;
      watched[nn - 21]  = 1;
    end else begin
      cfg.kind[nn - 3]  = fgr_pkg::TONE_NULL;
      cfg.kind[12]      = fgr_pkg::TONE_NULL;
      cfg.kind[nn - 17] = fgr_pkg::TONE_NULL;
      cfg.kind[nn - 24] = fgr_pkg::TONE_NULL;
      watched[3]      = 1;
      watched[nn - 12] = 1;
      watched[17]     = 1;
      watched[24]     = 1;
    end
    start = 3000;
    foreach (mods[i]) begin
      fgr_burst b;
      b = new_burst(cfg, mods[i], 6, start);
      b.snr_db = 35.0;
      be_flat(b);
      desc.push_back(b);
      start += b.length() + 600;
    end
    build_scene(start + 800);
    draw_imbalance();
    scene.convert(rng);
    show_scene();
    be_start_monitor();
    run_scenario();

    foreach (desc[i]) begin
      int nonzero, wrong, wrong_full, largest;
      require(i, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
      be_llr_signs(i, watched, nonzero, wrong, wrong_full, largest);
      $display("MEASURE mirror_signs_%s %0d of %0d LLRs with the wrong sign on the %s-mirror tones",
               desc[i].mod.name(), wrong, nonzero, pilot_mirror ? string'("pilot") : string'("null"));
      if (nonzero == 0) fail($sformatf("%s: no LLR on the watched tones", desc[i].mod.name()));
      if (wrong != 0) fail($sformatf("%s: %0d LLRs with the wrong sign", desc[i].mod.name(), wrong));
    end
  endtask

  // MANY PILOT ENTRIES
  // N = 2^FFT_LOG2_MAX with a pilot on every third tone below N/2 (from 1) and every seventh
  // above (from N-3), most of them with a data mirror, so that more than 20 schedule entries
  // hold a pilot and most of them also a data tone.
  task test_pilots_many();
    int start, entries, nn, edge_k;
    cfg = new_cfg(fft_log2_max, 16, all_chains());
    nn     = cfg.n();
    edge_k = (nn * 26) / 64;
    for (int k = 0; k < 512; k++) cfg.kind[k] = fgr_pkg::TONE_NULL;
    for (int f = 1; f <= edge_k; f++) begin
      cfg.kind[f]      = (f % 3 == 1) ? fgr_pkg::TONE_PILOT : fgr_pkg::TONE_DATA;
      cfg.kind[nn - f] = (f % 7 == 3) ? fgr_pkg::TONE_PILOT : fgr_pkg::TONE_DATA;
      cfg.pilot[f]      = fgr_pkg::fgr_uv_e'(rng.range(0, 3));
      cfg.pilot[nn - f] = fgr_pkg::fgr_uv_e'(rng.range(0, 3));
    end
    entries = 0;
    for (int f = 1; f < nn / 2; f++)
      if (cfg.kind[f] == fgr_pkg::TONE_PILOT || cfg.kind[nn - f] == fgr_pkg::TONE_PILOT) entries++;
    $display("pilots_many: N %0d, %0d pilot entries, %0d data tones", nn, entries, cfg.data_tones());
    if (entries <= 20) fail($sformatf("only %0d pilot entries", entries));
    start = 3000;
    for (int i = 0; i < 2; i++) begin
      fgr_burst b;
      b = new_burst(cfg, i == 0 ? fgr_pkg::MOD_QAM64 : fgr_pkg::MOD_QPSK, 4, start);
      draw_channel(b, 25.0, 35.0);
      desc.push_back(b);
      start += b.length() + 1000;
    end
    build_scene(start + 800);
    draw_imbalance();
    scene.convert(rng);
    show_scene();
    run_scenario();
    foreach (desc[i]) require(i, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
  endtask

  // SMALLEST TONE MAP
  // Null only at DC, N/2 and two tones whose mirrors carry data (MIN_NULL_TONES), every other
  // tone used. After 24,576 samples of OFDM, so that the image of the two nulls' data mirrors
  // is down to the corrector's rejection, two 16-QAM bursts of 30 data symbols at 20 and
  // 30 dB on a flat channel with no DC offset. The record's noise, est's whole-burst noise
  // over 4·(n_train + n_sym) null tones per chain, must equal the model's, and the decoded
  // noise of the 20 dB burst must lie above that of the 30 dB burst. The model's training
  // noise is printed beside it, and the ratio of the decoded values next to the ratio of the
  // known noise powers. It falls short at 30 dB, because the DC null also holds the ripple of
  // fe's DC tracker.
  task test_noise_minmap();
    int  start, nulls, nn;
    real snrs[2] = '{20.0, 30.0};
    real field_db, true_db;
    cfg = new_cfg(6, 16, all_chains());
    nn  = cfg.n();
    for (int k = 0; k < 512; k++) cfg.kind[k] = k < nn ? fgr_pkg::TONE_DATA : fgr_pkg::TONE_NULL;
    cfg.kind[0]      = fgr_pkg::TONE_NULL;
    cfg.kind[nn / 2] = fgr_pkg::TONE_NULL;
    cfg.kind[5]      = fgr_pkg::TONE_NULL;
    cfg.kind[nn - 11] = fgr_pkg::TONE_NULL;
    for (int f = 7; f < nn / 2; f += 14) begin
      cfg.kind[f]      = fgr_pkg::TONE_PILOT;
      cfg.kind[nn - f] = fgr_pkg::TONE_PILOT;
    end
    nulls = 0;
    for (int k = 0; k < nn; k++) if (cfg.kind[k] == fgr_pkg::TONE_NULL) nulls++;
    if (nulls != fgr_regs_pkg::MIN_NULL_TONES) fail($sformatf("%0d null tones in the map", nulls));
    start = 2000 + 24576 + 600;
    foreach (snrs[i]) begin
      fgr_burst b;
      b = new_burst(cfg, fgr_pkg::MOD_QAM16, 30, start);
      b.snr_db = snrs[i];
      be_flat(b);
      desc.push_back(b);
      start += b.length() + 800;
    end
    build_scene(start + 800);
    add_preroll(2000, 24576);
    draw_imbalance();
    for (int c = 0; c < 4; c++) begin
      scene.dc_re[c] = 0.0;
      scene.dc_im[c] = 0.0;
    end
    scene.convert(rng);
    show_scene();
    run_scenario();

    // NOISE OF THE TWO BURSTS
    // Burst noise plus the scene's background, per complex sample, in ADC steps squared.
    foreach (desc[i]) require(i, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    if (sb.got_q.size() < 2) return;
    true_db = 0.0;
    for (int i = 0; i < 2; i++) begin
      real power;
      power = desc[i].rms ** 2 * $pow(10.0, -desc[i].snr_db / 10.0) + 2.0 * scene.noise_rms ** 2;
      true_db += (i == 0 ? 1.0 : -1.0) * fgr_math::db10(power);
    end
    for (int c = 0; c < num_chains; c++) begin
      if (!cfg.chain_mask[c]) continue;
      $display("MEASURE noise_minmap_c%0d %0d and %0d (record noise at %0.0f and %0.0f dB)", c,
               fgr_be_est::record_noise(sb.got_q[0].noise[c]),
               fgr_be_est::record_noise(sb.got_q[1].noise[c]), snrs[0], snrs[1]);
      if (sb.got_q[0].noise[c] == 0 || sb.got_q[1].noise[c] == 0 ||
          sb.got_q[0].noise[c] == 16'hFFFF || sb.got_q[1].noise[c] == 16'hFFFF) begin
        fail($sformatf("chain %0d noise field zero or saturated", c));
        continue;
      end
      $display("MEASURE noise_minmap_train_c%0d %0d and %0d (model's training noise at the record's exponent)",
               c, model.all[0].be.est.train_noise(c), model.all[1].be.est.train_noise(c));
      for (int i = 0; i < 2; i++) begin
        if (model.all[i].be.est.burst_count[c] != nulls * (desc[i].n_train + desc[i].n_sym))
          fail($sformatf("burst %0d chain %0d: the model's whole-burst noise counts %0d null tones", i,
                         c, model.all[i].be.est.burst_count[c]));
        if (int'(sb.got_q[i].noise[c]) != model.all[i].be.est.burst_noise[c])
          fail($sformatf("burst %0d chain %0d noise field %04h, whole-burst noise of the model %04h", i,
                         c, sb.got_q[i].noise[c], model.all[i].be.est.burst_noise[c]));
      end
      field_db = fgr_math::db10(real'(fgr_be_est::record_noise(sb.got_q[0].noise[c])) /
                                real'(fgr_be_est::record_noise(sb.got_q[1].noise[c])));
      $display("MEASURE noise_minmap_ratio_c%0d %0.2f dB (noise powers %0.2f dB apart)", c, field_db,
               true_db);
      if (field_db <= 0.0)
        fail($sformatf("chain %0d noise field at 20 dB not above the one at 30 dB", c));
    end
  endtask

  // FADED PAIR
  // A 16-QAM burst of 40 data symbols at 30 dB through a four-tap Rayleigh draw, with tones
  // 5 and N-5 sent +fade_db (40 by default) down on every chain, after 24,576 samples of
  // OFDM for the corrector's run-in. The design is then reset and gets the same scene
  // without the fade: same preroll, bits, channel, noise and imbalance, so only the fade
  // differs between the two runs. The faded pair's LLRs must stay small (at most 8) and
  // never reach full scale with the wrong sign, and the EVM of the two neighbours on each
  // side of both tones must not be more than 0.5 dB worse than in the run without the fade.
  // It may be better, because a faded tone also stops leaking into its neighbours through
  // the residual CFO.
  function void be_fade_scene(fgr_burst b);
    rng = new(longint'(seed) * 8 + 5);
    scene = new(b.start + b.length() + 800);
    be_add_seeded(b, 1, 0);
    add_preroll(2000, 24576);
    imbalance(1.0, 2.0);
    scene.convert(rng);
  endfunction

  task test_fade_pair();
    fgr_burst       faded, plain;
    fgr_model_burst faded_model;
    bit             pair[512], neighbours[512], rest[512];
    int             nn, k, nonzero, wrong, wrong_full, largest;
    real            fade_db, evm_faded, evm_plain, depth;
    longint         limit;
    if (!$value$plusargs("fade_db=%f", fade_db)) fade_db = 40.0;
    cfg = new_cfg(6, 16, all_chains());
    nn  = cfg.n();
    k   = 5;
    faded = new_burst(cfg, fgr_pkg::MOD_QAM16, 40, 2000 + 24576 + 600);
    faded.snr_db = 30.0;
    faded.cfo_hz = 0.0;
    faded.rayleigh(rng);
    faded.fade_tone = k;
    faded.fade_db   = fade_db;
    plain = be_twin(faded, cfg, faded.start);

    // DEPTH PER CHAIN, against a unit-energy channel
    for (int c = 0; c < num_chains; c++) begin
      if (!cfg.chain_mask[c]) continue;
      depth = -fgr_math::db10(faded.tone_power(c, k) < faded.tone_power(c, nn - k) ?
                              faded.tone_power(c, nn - k) : faded.tone_power(c, k)) + fade_db;
      $display("MEASURE fade_depth_c%0d %0.1f dB down on tones %0d and %0d", c, depth, k, nn - k);
      if (depth < 30.0) fail($sformatf("chain %0d only %0.1f dB down", c, depth));
    end

    // RUN WITH THE FADE
    desc.push_back(faded);
    be_fade_scene(faded);
    show_scene();
    be_start_monitor();
    run_scenario();
    require(0, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    faded_model = model.all[0];
    foreach (pair[t]) pair[t] = t == k || t == nn - k;
    be_llr_signs(0, pair, nonzero, wrong, wrong_full, largest);
    $display("MEASURE fade_pair_llr largest %0d, %0d of %0d with the wrong sign, %0d of them full scale",
             largest, wrong, nonzero, wrong_full);
    if (largest > 8) fail($sformatf("faded pair LLR of size %0d", largest));
    if (wrong_full != 0) fail($sformatf("%0d full-scale LLRs with the wrong sign", wrong_full));

    // SAME SCENE WITHOUT THE FADE, FROM RESET
    adc.stop();
    sink.in_reset = 1;
    reset();
    sink.in_reset = 0;
    desc.delete();
    expects.delete();
    desc.push_back(plain);
    be_fade_scene(plain);
    predict();
    configure();
    start_adc();
    limit = sys.cycle + 4 * longint'(scene.length) + 20000;
    while (sb.records_seen < 2 && sys.cycle < limit) @(posedge sys.clk);
    repeat (2000) @(posedge sys.clk);
    require(1, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    if (sb.got_q.size() < 2) return;

    // NEIGHBOURS
    foreach (neighbours[t]) neighbours[t] = 0;
    foreach (pair[t]) begin
      if (!pair[t]) continue;
      for (int d = -2; d <= 2; d++)
        if (d != 0 && cfg.kind[t + d] == fgr_pkg::TONE_DATA) neighbours[t + d] = 1;
    end
    evm_faded = be_evm_of(faded_model, faded, 0, faded.n_sym - 1, neighbours);
    evm_plain = be_evm_of(model.all[0], plain, 0, plain.n_sym - 1, neighbours);
    be_all_data(cfg, rest);
    rest[k]      = 0;
    rest[nn - k] = 0;
    $display("MEASURE fade_pair_neighbours %0.2f dB EVM faded, %0.2f dB without the fade (bound 0.5 dB)",
             evm_faded, evm_plain);
    $display("MEASURE fade_pair_rest %0.2f dB EVM faded, %0.2f dB without the fade, every other data tone",
             be_evm_of(faded_model, faded, 0, faded.n_sym - 1, rest),
             be_evm_of(model.all[0], plain, 0, plain.n_sym - 1, rest));
    if (evm_faded - evm_plain > 0.5)
      fail($sformatf("neighbour EVM %0.2f dB against %0.2f dB", evm_faded, evm_plain));
  endtask

  // IMAGE REJECTION UNDER CFO
  // The corrector runs in on +preroll samples of OFDM on every chain (32,768 by default).
  // A 64-QAM burst of 40 data symbols at 40 dB on a flat channel follows on every chain,
  // then the same on one chain at a time, the other chains receiving noise only, at CFO 0,
  // +20, -20, +50 and -50 kHz, with 1 dB and 2° set differently per chain. Every chain stays
  // enabled, so no bank swap stops and resumes a corrector. Per burst the image is fitted
  // on each of the last ten symbols of the model's equalized tones, and the rejection
  // Σ|g|² / Σ(|e|² - noise share) is judged against 45 dB for the one-chain bursts. At
  // 40 dB the noise share alone would read as about 50 dB. The burst fit over every data
  // symbol (img_rejection) is judged against 45 dB for the same bursts. +iq_cfo_list=N
  // keeps the first N frequencies.
  task test_iq_cfo();
    real         cfos[5] = '{0.0, 20.0e3, -20.0e3, 50.0e3, -50.0e3};
    int          chain_of[$];
    int          start, preroll, count;
    if (!$value$plusargs("preroll=%d", preroll)) preroll = 32768;
    if (!$value$plusargs("iq_cfo_list=%d", count)) count = 5;
    cfg = new_cfg(6, 16, all_chains());
    start = 2000 + preroll + 600;
    for (int c = -1; c < num_chains; c++) begin
      for (int f = 0; f < (c < 0 ? 1 : count); f++) begin
        fgr_burst b;
        b = new_burst(cfg, fgr_pkg::MOD_QAM64, 40, start);
        b.snr_db = 40.0;
        b.cfo_hz = cfos[f];
        if (c >= 0)
          for (int other = 0; other < 4; other++)
            if (other != c) begin
              b.h_re[other][0] = 0.0;
              b.h_im[other][0] = 0.0;
            end
        desc.push_back(b);
        chain_of.push_back(c);
        start += b.length() + 600;
      end
    end
    build_scene(start + 500);
    add_preroll(2000, preroll);
    imbalance(1.0, 2.0);
    scene.convert(rng);
    show_scene();
    run_in_turn();
    img_report_iq_cfo(chain_of);

    // REJECTION ON THE LAST TEN SYMBOLS
    foreach (desc[i]) begin
      real   sum_gain, sum_image, sum_noise, rejection, raw_db, floor_db;
      string columns, detail;
      int  chain;
      require(i, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
      if (i >= sb.got_q.size() || sb.got_q[i].status != fgr_pkg::ST_DONE) continue;
      sum_gain  = 0.0;
      sum_image = 0.0;
      sum_noise = 0.0;
      for (int s = desc[i].n_sym - 10; s < desc[i].n_sym; s++) begin
        real gain_power, image_power, noise_part;
        be_image_fit(i, s, gain_power, image_power, noise_part);
        sum_gain  += gain_power;
        sum_image += image_power;
        sum_noise += noise_part;
      end
      raw_db    = fgr_math::db10(sum_gain / sum_image);
      floor_db  = fgr_math::db10(sum_gain / sum_noise);

      // An image below the noise share is reported as the noise share itself.
      rejection = sum_image > sum_noise ? fgr_math::db10(sum_gain / (sum_image - sum_noise))
                                        : floor_db;
      columns = sb.got_q[i].img_off ? string'("off") : string'("on");
      detail  = $sformatf("%0.1f dB before the noise share of %0.1f dB, image columns %s", raw_db,
                          floor_db, columns);
      chain = chain_of[i];
      if (chain < 0) begin
        $display("MEASURE iq_cfo_all %0.1f dB at %0.0f Hz, every chain combined (%s)", rejection,
                 desc[i].cfo_hz, detail);
        continue;
      end
      $display("MEASURE iq_cfo_c%0d %0.1f dB at %0.0f Hz (%s, corrector alone %0.1f dB)", chain,
               rejection, desc[i].cfo_hz, detail,
               scene.image_rejection(chain, sb.got_q[i].w[chain].re / 32768.0,
                                     sb.got_q[i].w[chain].im / 32768.0));
      if (rejection < 45.0)
        fail($sformatf("chain %0d image rejection %0.1f dB at %0.0f Hz", chain, rejection,
                       desc[i].cfo_hz));
    end
  endtask

  // Channel power on tone k at sample i of the burst, summed over the enabled chains and
  // divided by their number.
  function void be_combined_power(fgr_burst b, int k, int i, output real power);
    real tap_re[4][4];
    real tap_im[4][4];
    int  count;
    b.taps_at(i, tap_re, tap_im);
    power = 0.0;
    count = 0;
    for (int c = 0; c < num_chains; c++) begin
      real re, im;
      if (!b.cfg.chain_mask[c]) continue;
      re = 0.0;
      im = 0.0;
      for (int t = 0; t < 4; t++) begin
        real angle;
        angle = -2.0 * fgr_math::PI * k * t / b.cfg.n();
        re += tap_re[c][t] * $cos(angle) - tap_im[c][t] * $sin(angle);
        im += tap_re[c][t] * $sin(angle) + tap_im[c][t] * $cos(angle);
      end
      power += re * re + im * im;
      count++;
    end
    power = power / count;
  endfunction

  // LMS UNDER A DRIFTING CHANNEL
  // After 24,576 samples of OFDM for the corrector's run-in, two 16-QAM bursts of
  // +lms_symbols (200 by default) data symbols at N = 64, 20 kHz and 25 dB on
  // a four-tap draw with a 10 dB direct path (be_rician) whose taps turn by +drift_rad (0.3
  // by default) towards a second such draw from the first data symbol to the end. The first bank has the default lms_mu, the
  // second lms_mu = 0 (LMS off), and the second burst has the first one's bits, taps and
  // burst noise. With LMS on, the EVM of the last 20 symbols must be within 1 dB of the
  // first 20. With LMS off, the last 20 symbols must be at least 3 dB worse than with it.
  // The EVM leaves out tones in a deep fade at either end of the drift.
  task test_lms_drift();
    fgr_tb_cfg off_bank;
    fgr_burst  tracked, fixed;
    bit        all_data[512];
    int        symbols, last, kept;
    real       drift, evm_first, evm_last, evm_off_first, evm_off_last;
    if (!$value$plusargs("lms_symbols=%d", symbols)) symbols = 200;
    if (!$value$plusargs("drift_rad=%f", drift)) drift = 0.3;
    cfg = new_cfg(6, 16, all_chains());
    off_bank = cfg.copy();
    off_bank.lms_mu = 0;
    tracked = new_burst(cfg, fgr_pkg::MOD_QAM16, symbols, 2000 + 24576 + 600);
    tracked.snr_db = 25.0;
    tracked.cfo_hz = 20.0e3;
    be_rician(tracked.h_re, tracked.h_im);
    be_rician(tracked.h_end_re, tracked.h_end_im);
    tracked.drift_from = 16 * cfg.stf_reps + tracked.n_train * tracked.sym_len();
    tracked.drift_rad  = drift;
    fixed = be_twin(tracked, off_bank, tracked.start + tracked.length() + 3000);
    desc.push_back(tracked);
    desc.push_back(fixed);
    scene = new(fixed.start + fixed.length() + 800);
    be_add_seeded(tracked, 2, 1);
    be_add_seeded(fixed, 2, 1);
    add_preroll(2000, 24576);
    draw_imbalance();
    scene.convert(rng);
    show_scene();
    $display("lms_drift: %0d data symbols, taps turned by %0.2f rad, lms_mu %0d then %0d", symbols,
             drift, cfg.lms_mu, off_bank.lms_mu);
    predict();
    be_two_banks(cfg, off_bank);
    wait_done(4 * longint'(scene.length) + 40000);
    foreach (desc[i]) require(i, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    if (sb.got_q.size() < 2) return;

    // TONES WITHOUT A DEEP FADE
    // A tone whose combined channel power is 6 dB or more below the mean at the start or at
    // the end of the drift is left out, because its error is noise enhancement and not
    // tracking (fade_pair covers a faded pair).
    be_all_data(cfg, all_data);
    kept = 0;
    for (int k = 0; k < cfg.n(); k++) begin
      real start_power, end_power;
      if (!all_data[k]) continue;
      be_combined_power(tracked, k, 0, start_power);
      be_combined_power(tracked, k, tracked.length() - 1, end_power);
      if (start_power < 0.25 || end_power < 0.25) all_data[k] = 0;
      else kept++;
    end
    $display("lms_drift: EVM over %0d of %0d data tones", kept, cfg.data_tones());
    last = symbols - 1;
    evm_first     = be_evm(0, 0, 19, all_data);
    evm_last      = be_evm(0, last - 19, last, all_data);
    evm_off_first = be_evm(1, 0, 19, all_data);
    evm_off_last  = be_evm(1, last - 19, last, all_data);
    $display("MEASURE lms_drift_on %0.2f dB first 20, %0.2f dB last 20 symbols (bound 1.0 dB)",
             evm_first, evm_last);
    $display("MEASURE lms_drift_off %0.2f dB first 20, %0.2f dB last 20 symbols (at least 3.0 dB above LMS on)",
             evm_off_first, evm_off_last);
    if (evm_last - evm_first > 1.0)
      fail($sformatf("LMS on: last 20 symbols %0.2f dB against %0.2f dB", evm_last, evm_first));
    if (evm_off_last - evm_last < 3.0)
      fail($sformatf("LMS off only %0.2f dB worse at the end", evm_off_last - evm_last));
  endtask

  // LMS AT ITS BOUND
  // A QPSK burst of 40 data symbols at 35 dB on a flat channel per chain whose gain falls
  // +bound_fade_db (2.5 by default) within the first data symbol, so every data symbol
  // stays above the signal-loss threshold. The block exponents leave the largest solved W
  // component anywhere in its top octave, so the burst level is taken from sixteen steps
  // over one octave as the one whose solve in the model comes closest to the bound, and the
  // update then wants that component past it. Every LLR is checked against the model, and
  // the model must have limited components to the bound. QPSK keeps the decisions right at
  // any output scale, so every LLR of the last 30 symbols must also carry the sign of its
  // sent bit, which a wrapped coefficient would break.
  real be_bound_fade = 2.5;    // dB, when +bound_fade_db is not given

  // The same at the 12 dB fall of the reference simulations, which needs signal loss to be
  // judged against the held noise floors.
  task test_lms_bound12();
    be_bound_fade = 12.0;
    test_lms_bound();
  endtask

  function void be_bound_scene(fgr_burst b);
    rng   = new(longint'(seed) * 8 + 6);
    scene = new(b.start + b.length() + 800);
    be_add_seeded(b, 3, 1);
    draw_imbalance();
    scene.convert(rng);
  endfunction

  task test_lms_bound();
    fgr_burst b;
    bit       all_data[512];
    int       nonzero, wrong, wrong_full, largest, extreme;
    real      fade_db, fall, best_rms, margin_db;
    longint   best_peak;
    if (!$value$plusargs("bound_fade_db=%f", fade_db)) fade_db = be_bound_fade;
    fall = $pow(10.0, -fade_db / 20.0);
    cfg = new_cfg(6, 16, all_chains());
    b = new_burst(cfg, fgr_pkg::MOD_QPSK, 40, 3000);
    b.snr_db = 35.0;
    be_flat(b);
    for (int c = 0; c < 4; c++) begin
      b.h_end_re[c] = '{default: 0.0};
      b.h_end_im[c] = '{default: 0.0};
      b.h_end_re[c][0] = fall * b.h_re[c][0];
      b.h_end_im[c][0] = fall * b.h_im[c][0];
    end
    b.drift_from = 16 * cfg.stf_reps + b.n_train * b.sym_len();
    b.drift_rad  = fgr_math::PI / 2.0;
    b.drift_len  = b.sym_len();
    desc.push_back(b);

    // LEVEL OF THE BURST
    best_peak = -1;
    best_rms  = b.rms;
    for (int step = 0; step < 16; step++) begin
      fgr_model  trial;
      fgr_expect trial_exp[$];
      b.rms = 400.0 * $pow(2.0, real'(step) / 16.0);
      be_bound_scene(b);
      trial = new(num_chains, fft_log2_max);
      trial.predict(cfg, desc, scene, trial_exp);
      if (trial.all[0].be == null) continue;
      if (trial.all[0].be.eq.solved_peak > best_peak) begin
        best_peak = trial.all[0].be.eq.solved_peak;
        best_rms  = b.rms;
      end
    end
    b.rms = best_rms;
    be_bound_scene(b);
    $display("MEASURE lms_bound_level rms %0.0f, largest solved W component %0d, %0.1f dB fade",
             best_rms, best_peak, fade_db);
    if (real'(best_peak) / fall < 32767.0 * $pow(10.0, 0.5 / 20.0))
      fail($sformatf("largest solved W component %0d is not 0.5 dB past the bound after the fade",
                     best_peak));
    show_scene();
    be_start_monitor();
    run_scenario();
    require(0, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);

    // BOUND IN THE MODEL
    extreme = 0;
    foreach (model.all[0].be.eq.weight[e]) begin
      for (int c = 0; c < 4; c++) begin
        fgr_be_eq::wmat_t w;
        longint parts[8];
        w = model.all[0].be.eq.weight[e][c];
        parts = '{w.w11.re, w.w11.im, w.w12.re, w.w12.im, w.w21.re, w.w21.im, w.w22.re, w.w22.im};
        foreach (parts[i]) begin
          if (parts[i] > 32767 || parts[i] < -32767)
            fail($sformatf("entry %0d chain %0d W component %0d outside the bound", e, c, parts[i]));
          if (parts[i] == 32767 || parts[i] == -32767) extreme++;
        end
      end
    end
    $display("MEASURE lms_bound %0d limited updates and %0d halved entries in %0d words, %0d components at the bound after the burst",
             model.all[0].be.eq.bound_hits, model.all[0].be.eq.halvings, model.all[0].be.eq.updates,
             extreme);
    if (model.all[0].be.eq.bound_hits == 0 && model.all[0].be.eq.halvings == 0)
      fail("the update never reached the bound");

    // LOSS MARGIN OF THE DATA SYMBOLS
    margin_db = 100.0;
    foreach (model.all[0].exp.wend[i]) begin
      longint j, energy;
      j = (model.all[0].exp.wend[i] + 1) / 16 - 1;
      energy = 0;
      for (longint t = j - 3; t <= j; t++) energy += model.block_energy(t);
      if (fgr_math::db10(real'(energy) / real'(model.all[0].theta)) < margin_db)
        margin_db = fgr_math::db10(real'(energy) / real'(model.all[0].theta));
    end
    $display("MEASURE lms_bound_loss_margin %0.2f dB, lowest data-symbol energy over the loss threshold",
             margin_db);

    // SIGNS AT THE PORT, symbols 10 to 39
    be_all_data(cfg, all_data);
    be_show_wrong = 12;
    be_llr_signs_from(0, 10, all_data, nonzero, wrong, wrong_full, largest);
    $display("MEASURE lms_bound_signs %0d of %0d LLRs of data symbols 10 to 39 with the wrong sign",
             wrong, nonzero);
    if (nonzero == 0 || wrong != 0) fail($sformatf("%0d of %0d LLRs with the wrong sign", wrong, nonzero));
  endtask
