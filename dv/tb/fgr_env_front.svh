  // FRONT-END CASES

  // Null only at DC, N/2, 5 and N-11, pilots every 14 tones, every other tone data.
  function void front_minmap(fgr_tb_cfg c);
    int nn;
    nn = c.n();
    for (int k = 0; k < 512; k++) c.kind[k] = k < nn ? fgr_pkg::TONE_DATA : fgr_pkg::TONE_NULL;
    c.kind[0]      = fgr_pkg::TONE_NULL;
    c.kind[nn / 2] = fgr_pkg::TONE_NULL;
    c.kind[5]      = fgr_pkg::TONE_NULL;
    c.kind[nn - 11] = fgr_pkg::TONE_NULL;
    for (int f = 7; f < nn / 2; f += 14) begin
      c.kind[f]      = fgr_pkg::TONE_PILOT;
      c.kind[nn - f] = fgr_pkg::TONE_PILOT;
    end
  endfunction

  function real front_cfo_hz(fgr_record r);
    return real'(r.cfo) * fgr_scene::FS / real'(1 << 24);
  endfunction

  // Offset of a DONE record's timing point from the sent body of training symbol 0.
  function longint front_offset(int index);
    fgr_burst  b;
    fgr_record r;
    b = desc[index];
    r = sb.got_q[index];
    return longint'(r.sidx) - longint'(b.n_train + b.n_sym - 1) * b.sym_len() - b.cfg.n() + 1 -
           longint'(b.ltf_body());
  endfunction

  // DONE with the timing point inside the prefix, which the detection target asks of every
  // burst found.
  function void front_require_timing(int index, string label);
    longint offset;
    require(index, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    if (index >= sb.got_q.size() || sb.got_q[index].status != fgr_pkg::ST_DONE) return;
    offset = front_offset(index);
    $display("MEASURE %s_timing_tag%0d %0d samples from the body (cp %0d), CFO %0.0f Hz sent %0.0f Hz",
             label, sb.got_q[index].tag, offset, cfg.cp, front_cfo_hz(sb.got_q[index]),
             desc[index].cfo_hz);
    if (offset < -longint'(cfg.cp) || offset > 0)
      fail($sformatf("tag %0d timing point %0d samples from the body, outside the prefix",
                     sb.got_q[index].tag, offset));
  endfunction

  // The frame list that dv/scripts/float_rx.py --frames reads, one line per descriptor.
  function void front_write_frames(int history);
    int list;
    list = $fopen("frames.txt", "w");
    if (list == 0) begin
      fail("cannot write frames.txt");
      return;
    end
    foreach (desc[i]) begin
      string name;
      name = $sformatf("frame_%0d.txt", i);
      write_frame(desc[i], name, history);
      if (i < sb.got_q.size()) begin
        longint offset;
        offset = sb.got_q[i].status == fgr_pkg::ST_DONE ? front_offset(i) : 0;
        $fdisplay(list, "%s %0d %s %0d %0d %0.1f %0.0f %0d %0d %0d", name, sb.got_q[i].tag,
                  sb.got_q[i].status.name(), sb.got_q[i].evm, int'(desc[i].mod), desc[i].snr_db,
                  desc[i].cfo_hz, cfg.chain_mask, sb.got_q[i].cfo, offset);
      end else begin
        $fdisplay(list, "%s %0d MISSING 0 %0d %0.1f %0.0f %0d 0 0", name, desc[i].tag,
                  int'(desc[i].mod), desc[i].snr_db, desc[i].cfo_hz, cfg.chain_mask);
      end
    end
    $fclose(list);
    write_scene("scene.txt");
  endfunction

  // DC TRACKER DURING A BURST
  // The smallest accepted map, so the DC null is a quarter of the noise tones. 16-QAM bursts
  // of 30 data symbols with four training symbols at 30 dB on a flat channel, each with its
  // CFO drawn over ±200 kHz, after 24,576 samples of OFDM for the corrector. There are as
  // many bursts as make 40 (burst, chain) pairs. 10·log10 of the record's whole-burst noise
  // over the model's training noise of the same burst must lie within the front-end
  // section's bounds for n_train = 4, per pair and as the mean over the 40 pairs.
  localparam int  DC_PAIRS          = 40;
  localparam real DC_PAIR_LOW_DB    = -3.3;
  localparam real DC_PAIR_HIGH_DB   = 5.0;
  localparam real DC_MEAN_LOW_DB    = -0.5;
  localparam real DC_MEAN_HIGH_DB   = 0.8;

  task test_dc_hold_noise();
    int  start, enabled, bursts, pairs;
    real total_db;
    cfg = new_cfg(6, 16, all_chains());
    front_minmap(cfg);
    enabled = 0;
    for (int c = 0; c < num_chains; c++) if (cfg.chain_mask[c]) enabled++;
    bursts = (DC_PAIRS + enabled - 1) / enabled;
    start  = 2000 + 24576 + 600;
    for (int i = 0; i < bursts; i++) begin
      fgr_burst b;
      b = new_burst(cfg, fgr_pkg::MOD_QAM16, 30, start);
      b.n_train = 4;
      b.snr_db  = 30.0;
      b.cfo_hz  = 200.0e3 * (2.0 * rng.uniform() - 1.0);
      for (int c = 0; c < 4; c++) begin
        real turn;
        turn = 2.0 * fgr_math::PI * rng.uniform();
        b.h_re[c][0] = $cos(turn);
        b.h_im[c][0] = $sin(turn);
      end
      desc.push_back(b);
      start += b.length() + 800;
    end
    build_scene(start + 800);
    add_preroll(2000, 24576);
    draw_imbalance();
    scene.convert(rng);
    show_scene();
    run_in_turn();

    // WHOLE-BURST AGAINST TRAINING NOISE
    pairs    = 0;
    total_db = 0.0;
    foreach (desc[i]) begin
      require(i, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
      if (i >= sb.got_q.size() || sb.got_q[i].status != fgr_pkg::ST_DONE) continue;
      for (int c = 0; c < num_chains; c++) begin
        real    ratio_db;
        longint record, train;
        if (!cfg.chain_mask[c]) continue;
        record   = fgr_be_est::record_noise(sb.got_q[i].noise[c]);
        train    = model.all[i].be.est.train_noise(c);
        ratio_db = fgr_math::db10(real'(record) / real'(train > 0 ? train : 1));
        $display("dc_hold_noise: tag %0d chain %0d %0.2f dB (record %0d, training %0d, %0.0f Hz)",
                 sb.got_q[i].tag, c, ratio_db, record, train, desc[i].cfo_hz);
        if (ratio_db < DC_PAIR_LOW_DB || ratio_db > DC_PAIR_HIGH_DB)
          fail($sformatf("tag %0d chain %0d whole-burst noise %0.2f dB from the training noise",
                         sb.got_q[i].tag, c, ratio_db));
        total_db += ratio_db;
        pairs++;
      end
    end
    if (pairs < DC_PAIRS) begin
      fail($sformatf("%0d of %0d pairs measured", pairs, DC_PAIRS));
      return;
    end
    $display("MEASURE dc_hold_noise_mean %0.2f dB over %0d pairs (bounds %0.1f to %0.1f dB)",
             total_db / pairs, pairs, DC_MEAN_LOW_DB, DC_MEAN_HIGH_DB);
    if (total_db / pairs < DC_MEAN_LOW_DB || total_db / pairs > DC_MEAN_HIGH_DB)
      fail($sformatf("mean whole-burst over training noise %0.2f dB over %0d pairs", total_db / pairs,
                     pairs));
  endtask

  // EVM AT 149 TO 190 KHZ
  // Three frames at 35 dB, 16-, 64- and 256-QAM on a flat channel with its own phase per
  // chain, each with its CFO drawn from 149 to 190 kHz and its sign drawn, after the
  // corrector's run-in. A flat channel keeps the EVM near the SNR, so a notched tone shows.
  // The frames are written for float_rx.py, which judges every DONE record's EVM against the
  // floating-point receiver on the same frame.
  task test_dc_hold_evm();
    int                history = 16384;
    int                preroll = 131072;
    int                start;
    fgr_pkg::fgr_mod_e mods[3] = '{fgr_pkg::MOD_QAM16, fgr_pkg::MOD_QAM64, fgr_pkg::MOD_QAM256};
    cfg   = new_cfg(6, 16, all_chains());
    start = 2000 + preroll + 600;
    foreach (mods[i]) begin
      fgr_burst b;
      b = new_burst(cfg, mods[i], 10, start);
      b.snr_db = 35.0;
      b.cfo_hz = (rng.chance(0.5) ? 1.0 : -1.0) * (149.0e3 + 41.0e3 * rng.uniform());
      for (int c = 0; c < 4; c++) begin
        real turn;
        turn = 2.0 * fgr_math::PI * rng.uniform();
        b.h_re[c][0] = $cos(turn);
        b.h_im[c][0] = $sin(turn);
      end
      desc.push_back(b);
      start += b.length() + rng.range(300, 600);
    end
    build_scene(start + 500);
    add_preroll(2000, preroll);
    imbalance(1.0, 2.0);
    for (int c = 0; c < 4; c++) begin
      scene.dc_re[c] = rng.range(-40, 40);
      scene.dc_im[c] = rng.range(-40, 40);
    end
    scene.convert(rng);
    show_scene();
    run_scenario();
    foreach (desc[i]) require(i, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    front_write_frames(history);
  endtask

  // FINE TIMING AT CP 8 WITH A FOUR-TAP CHANNEL
  // N = 2^FFT_LOG2_MAX and cp = 8, chains 1 and 3 where the build has them, three QPSK bursts
  // at 30 dB through their own four-tap Rayleigh draws. Each must end DONE with its timing
  // point inside the prefix.
  task test_sync_cp8_4tap();
    int start;
    cfg = new_cfg(fft_log2_max, 8, num_chains > 1 ? 'hA : 1);
    cfg.backoff = 2;
    start = 3000;
    for (int i = 0; i < 3; i++) begin
      fgr_burst b;
      b = new_burst(cfg, fgr_pkg::MOD_QPSK, 3, start);
      b.snr_db = 30.0;
      b.cfo_hz = 100.0e3 * (2.0 * rng.uniform() - 1.0);
      b.rayleigh(rng);
      desc.push_back(b);
      start += b.length() + 1200;
    end
    build_scene(start + 800);
    draw_imbalance();
    scene.convert(rng);
    $display("sync_cp8_4tap: N %0d, cp %0d, chain mask %0h", cfg.n(), cfg.cp, cfg.chain_mask);
    show_scene();
    run_scenario();
    foreach (desc[i]) front_require_timing(i, "sync_cp8_4tap");
  endtask

  // CW BEFORE A BURST
  // A tone 22.5 dB below the burst starts 2,000 samples before it and lasts to its end. Once
  // the window opens, the detector triggers on the tone every 49 sample times and rejects it,
  // so the window start sets the phase of that cadence against the STF, and a trigger up to
  // about 16 samples ahead of the STF opens the burst early. Eight bursts move their window
  // start by 6 samples each to cover the cadence, each with a tone frequency of its own. Each
  // must end DONE with its timing point inside the prefix.
  task test_cw_before_burst();
    int  start;
    real hz;
    cfg   = new_cfg(6, 16, all_chains());
    start = 4000;
    for (int i = 0; i < 8; i++) begin
      fgr_burst b;
      b = new_burst(cfg, fgr_pkg::MOD_QAM16, 6, start);
      b.snr_db       = 30.0;
      b.cfo_hz       = 50.0e3 * (2.0 * rng.uniform() - 1.0);
      b.window_start = start - 1500 + 6 * i;
      b.window_len   = 1700;
      desc.push_back(b);
      start += b.length() + 3000;
    end
    build_scene(start);
    draw_imbalance();
    foreach (desc[i]) begin
      hz = (rng.chance(0.5) ? 1.0 : -1.0) * (0.3e6 + 5.7e6 * rng.uniform());
      scene.add_cw(desc[i].rms * $pow(10.0, -22.5 / 20.0), hz, desc[i].start - 2000,
                   desc[i].start + desc[i].length(), rng);
    end
    scene.convert(rng);
    show_scene();
    run_scenario();
    foreach (desc[i]) front_require_timing(i, "cw_before_burst");
  endtask
