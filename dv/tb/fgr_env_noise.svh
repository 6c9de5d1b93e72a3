  // NOISE AT LOW SNR
  // One QPSK burst at 7 dB on chain 0 alone, N 64, cp 16, four training symbols and eight
  // data symbols on a flat channel without imbalance or DC. The scoreboard compares every LLR
  // and the record with the model. The record's noise must not be zero or saturated, and the
  // mean size of the sign-bit LLRs must lie within NOISE_LLR_TOL_DB of a·SNR·E|x|, which is
  // what the demapper gives for the tone's true SNR. The MMSE bias of eq's output and its
  // scale cancel in that product.
  localparam real NOISE_SNR_DB     = 7.0;
  localparam real NOISE_LLR_TOL_DB = 1.5;

  // E|x| for x normal with mean mu, trapezoid rule over ±10 sigma
  function real noise_mean_abs(real mu, real variance);
    real sigma, step, sum;
    sigma = $sqrt(variance);
    step  = sigma / 200.0;
    sum   = 0.0;
    for (int i = -2000; i <= 2000; i++) begin
      real x, weight;
      x      = mu + i * step;
      weight = (i == -2000 || i == 2000) ? 0.5 : 1.0;
      sum   += weight * (x < 0.0 ? -x : x) * $exp(-0.5 * (i * step / sigma) ** 2);
    end
    return sum * step / (sigma * $sqrt(2.0 * fgr_math::PI));
  endfunction

  // +snr_db and +chain_mask override the defaults for diagnosis.
  task test_noise_7db();
    fgr_burst b;
    int       bpt, count, mask;
    real      tone_snr, noise_power, amplitude, expected, measured, error_db, total;
    if (!$value$plusargs("chain_mask=%d", mask)) mask = 1;
    cfg = new_cfg(6, 16, mask & all_chains());
    b = new_burst(cfg, fgr_pkg::MOD_QPSK, 8, 3000);
    b.n_train = 4;
    b.snr_db  = NOISE_SNR_DB;
    void'($value$plusargs("snr_db=%f", b.snr_db));
    be_flat(b);
    desc.push_back(b);
    build_scene(3000 + b.length() + 800);
    scene.convert(rng);
    show_scene();
    be_start_monitor();
    run_scenario();
    require(0, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    if (sb.got_q.size() < 1 || sb.got_q[0].status != fgr_pkg::ST_DONE) return;

    // RECORD NOISE
    for (int c = 0; c < num_chains; c++) begin
      if (!cfg.chain_mask[c]) continue;
      $display("MEASURE noise_7db_record_c%0d %04h (noise %0d at E(c), model's training noise %0d, x(c) %0d)",
               c, sb.got_q[0].noise[c], fgr_be_est::record_noise(sb.got_q[0].noise[c]),
               model.all[0].be.est.train_noise(c), model.all[0].be.est.scale[c]);
      if (sb.got_q[0].noise[c] == 16'h0000 || sb.got_q[0].noise[c] == 16'hFFFF)
        fail($sformatf("chain %0d record noise %04h is zero or saturated", c, sb.got_q[0].noise[c]));
    end

    // SIGN-BIT LLRS
    // Each axis of QPSK carries one bit, so every LLR of the burst is a sign bit. The
    // chains have unit gain and their own noise, so their tone SNRs add.
    noise_power = b.rms ** 2 * $pow(10.0, -b.snr_db / 10.0) + 2.0 * scene.noise_rms ** 2;
    tone_snr    = b.rms ** 2 / noise_power * real'(cfg.n()) / real'(cfg.used_tones());
    tone_snr   *= $countones(cfg.chain_mask);
    amplitude   = 1.0 / $sqrt(2.0);
    expected    = amplitude * tone_snr * noise_mean_abs(amplitude, 1.0 / (2.0 * tone_snr));
    bpt   = fgr_pkg::bits_per_tone(b.mod);
    total = 0.0;
    count = 0;
    foreach (be_beat[i]) begin
      if (be_beat_record[i] != 0) continue;
      for (int j = 0; j < bpt; j++) begin
        int value;
        value  = be_llr(be_beat[i], j);
        total += value < 0 ? -value : value;
        count++;
      end
    end
    if (count != b.n_sym * cfg.data_tones() * bpt) begin
      fail($sformatf("%0d LLRs, expected %0d", count, b.n_sym * cfg.data_tones() * bpt));
      if (count == 0) return;
    end
    measured = total / count;
    error_db = fgr_math::db10(measured / expected);
    $display("MEASURE noise_7db_llr %0.2f against %0.2f, %0.2f dB at %0.2f dB tone SNR (limit %0.1f dB)",
             measured, expected, error_db, fgr_math::db10(tone_snr), NOISE_LLR_TOL_DB);
    if (error_db > NOISE_LLR_TOL_DB || error_db < -NOISE_LLR_TOL_DB)
      fail($sformatf("mean sign-bit LLR %0.2f is %0.2f dB from %0.2f", measured, error_db, expected));
  endtask
