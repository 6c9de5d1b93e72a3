  // A STRONGER STATION, THEN OURS

  // The station stays at one level, and B is drawn 6 to 12 dB below it. At 560 steps rms a
  // component reaches the 12-bit rails only beyond 5.2 sigma, so the station is not clipped.
  localparam real STATION_RMS = 560.0;

  // One waveform seen by every chain with its own phase, as a single transmitter on a flat
  // channel.
  function void station_noise(fgr_rng pair_rng, int from, int length, real complex_rms,
                              real phase[4]);
    real sigma;
    sigma = complex_rms / $sqrt(2.0);
    for (int n = from; n < from + length && n < scene.length; n++) begin
      real re, im;
      re = sigma * pair_rng.gauss();
      im = sigma * pair_rng.gauss();
      for (int c = 0; c < 4; c++) begin
        scene.sig_re[c][n] += re * $cos(phase[c]) - im * $sin(phase[c]);
        scene.sig_im[c][n] += re * $sin(phase[c]) + im * $cos(phase[c]);
      end
    end
  endfunction

  // N 128 and the cp of coarse_after_cut, every chain of the build, noise of 1.5 steps rms.
  // The other station sends complex Gaussian noise for 200 to 600 samples or an OFDM burst of
  // ours (random modulation, one or two training and two to five data symbols, CFO within
  // ±50 kHz) at STATION_RMS with no descriptor, each chain with its own phase, and stops 0 to
  // 15 samples before B's STF. B has one training and two 16-QAM data symbols 6 to 12 dB below
  // the station, and its window opens 60 samples before its start.
  task test_station_strong();
    int small_seeds[] = '{1, 2, 3, 81, 98, 112, 141, 159};
    int large_seeds[] = '{1, 2, 3, 4, 171};
    cfg = adjacent_cfg(7, num_chains > 1 ? 16 : 8, all_chains());
    if (num_chains > 1) adjacent_list(large_seeds);
    else adjacent_list(small_seeds);
    build_station_strong();
    adjacent_run();
    foreach (adjacent_b[p]) adjacent_judge(p, adjacent_b[p], ADJACENT_EVM_DB);
  endtask

  function void build_station_strong();
    fgr_burst other[$], ours[$];
    int       noise_len[$], region[$];
    real      noise_phase[$];
    int       start;
    start = 3000;
    foreach (adjacent_seeds[p]) begin
      fgr_rng   pair_rng;
      fgr_burst o, b;
      int       gap, length;
      real      above_db;
      pair_rng = new(longint'(adjacent_seeds[p]) * 7919 + 41);
      o = new(cfg);
      o.present = 0;
      o.snr_db  = 300.0;
      o.rms     = STATION_RMS;
      for (int c = 0; c < 4; c++) begin
        real angle;
        angle = 2.0 * fgr_math::PI * pair_rng.uniform();
        o.h_re[c][0] = $cos(angle);
        o.h_im[c][0] = $sin(angle);
        noise_phase.push_back(angle);
      end
      if (pair_rng.chance(0.5)) begin
        o.mod     = fgr_pkg::fgr_mod_e'(pair_rng.range(0, 4));
        o.n_train = pair_rng.range(1, 2);
        o.n_sym   = pair_rng.range(2, 5);
        o.cfo_hz  = 100.0e3 * pair_rng.uniform() - 50.0e3;
        length    = o.length();
        noise_len.push_back(0);
      end else begin
        length = pair_rng.range(200, 600);
        noise_len.push_back(length);
      end
      o.start  = start;
      gap      = pair_rng.range(0, 15);
      above_db = 6.0 + 6.0 * pair_rng.uniform();
      b = adjacent_burst(pair_rng, fgr_pkg::MOD_QAM16, 1, 2, start + length + gap);
      b.rms          = STATION_RMS * $pow(10.0, -above_db / 20.0);
      b.window_start = b.start - 60;
      b.window_len   = 120;
      adjacent_b.push_back(desc.size());
      desc.push_back(b);
      other.push_back(o);
      ours.push_back(b);
      region.push_back(p == 0 ? 0 : start - ADJACENT_PITCH / 2);
      $display("%s: pair %0d seed %0d, %s from %0d for %0d samples %0.1f dB above B, B at %0d (%0d after its last)",
               test, p, adjacent_seeds[p], noise_len[p] > 0 ? "noise" : "OFDM", o.start, length,
               above_db, b.start, gap);
      start = b.start + b.length() + ADJACENT_PITCH;
    end
    scene = new(start);
    foreach (ours[p]) begin
      fgr_rng pair_rng;
      real    phase[4];
      pair_rng = new(longint'(adjacent_seeds[p]) * 7919 + 42);
      for (int c = 0; c < 4; c++) phase[c] = noise_phase[4 * p + c];
      adjacent_noise(pair_rng, region[p], p + 1 < region.size() ? region[p+1] : start, 1.5);
      if (noise_len[p] > 0) station_noise(pair_rng, other[p].start, noise_len[p], STATION_RMS, phase);
      else adjacent_add(other[p], pair_rng);
      adjacent_add(ours[p], pair_rng);
    end
  endfunction

  // THE CUT SCENE ON FOUR CHAINS

  // The large scene of coarse_after_cut with every chain enabled. A and B keep their own
  // phase on each chain, and the noise of each chain is drawn on its own.
  task test_cut_four_chains();
    int seeds[] = '{1, 2, 103};
    if (num_chains < 4) begin
      fail("four chains required, the test runs in the large build only");
      return;
    end
    cfg = adjacent_cfg(7, 16, all_chains());
    adjacent_list(seeds);
    build_adjacent_cut(1);
    adjacent_run();
    foreach (adjacent_b[p]) adjacent_judge(p, adjacent_b[p], ADJACENT_EVM_DB);
  endtask

  // NORMAL BURSTS AFTER IDLE NOISE

  // The numerology and chains of station_strong with no other station. B at 400 steps rms
  // follows the B before it by 1,200 samples of noise alone, and from 600 samples before it
  // the noise puts B at 30 to 35 dB SNR.
  // The record EVM may lie IDLE_MARGIN_DB above the SNR. The noise of the data, of the channel
  // estimate from one training symbol and of the pilots' phase takes up to about 5 dB of it,
  // and a coarse CFO error of 3 kHz or more takes the rest.
  localparam real IDLE_MARGIN_DB = 6.0;

  task test_coarse_after_idle();
    int  seeds[] = '{1, 2, 3, 4, 5, 6, 7, 8};
    real snr_db[$];
    cfg = adjacent_cfg(7, num_chains > 1 ? 16 : 8, all_chains());
    adjacent_list(seeds);
    build_adjacent_idle(snr_db);
    adjacent_run();
    foreach (adjacent_b[p]) adjacent_judge(p, adjacent_b[p], IDLE_MARGIN_DB - snr_db[p]);
  endtask

  function void build_adjacent_idle(ref real snr_db[$]);
    fgr_burst ours[$];
    int       region[$];
    int       start;
    start = 3000;
    snr_db.delete();
    foreach (adjacent_seeds[p]) begin
      fgr_rng   pair_rng;
      fgr_burst b;
      pair_rng = new(longint'(adjacent_seeds[p]) * 7919 + 51);
      b = adjacent_burst(pair_rng, fgr_pkg::MOD_QAM16, 1, 2, start);
      b.window_start = b.start - 60;
      b.window_len   = 120;
      snr_db.push_back(30.0 + 5.0 * pair_rng.uniform());
      adjacent_b.push_back(desc.size());
      desc.push_back(b);
      ours.push_back(b);
      region.push_back(p == 0 ? 0 : start - ADJACENT_PITCH / 2);
      $display("%s: pair %0d seed %0d, B at %0d, %0.1f dB SNR", test, p, adjacent_seeds[p], b.start,
               snr_db[p]);
      start = b.start + b.length() + ADJACENT_PITCH;
    end
    scene = new(start);
    foreach (ours[p]) begin
      fgr_rng pair_rng;
      pair_rng = new(longint'(adjacent_seeds[p]) * 7919 + 52);
      adjacent_noise(pair_rng, region[p], p + 1 < region.size() ? region[p+1] : start,
                     ours[p].rms * $pow(10.0, -snr_db[p] / 20.0));
      adjacent_add(ours[p], pair_rng);
    end
  endfunction
