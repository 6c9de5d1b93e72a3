  // OUR BURST RIGHT AFTER ANOTHER SIGNAL

  // Every pair of these tests draws its data, phases, placement and noise from a seed of its
  // own. The background noise is added per pair for that reason, and scene.noise_rms stays 0.
  // +pairs=COUNT runs the pairs of seeds 1 to COUNT in place of the list.
  localparam int ADJACENT_PITCH = 1200;  // B's last sample to the next pair's first

  int adjacent_seeds[$];
  int adjacent_b[$];                     // descriptor index of each pair's B

  function void adjacent_list(int seeds[]);
    int count;
    adjacent_seeds.delete();
    if ($value$plusargs("pairs=%d", count)) begin
      for (int i = 1; i <= count; i++) adjacent_seeds.push_back(i);
    end else begin
      foreach (seeds[i]) adjacent_seeds.push_back(seeds[i]);
    end
  endfunction

  // The default map at N 128 with pilots at ±7 and ±35 only.
  function fgr_tb_cfg adjacent_cfg(int fft_log2, int cp, int chain_mask);
    fgr_tb_cfg c;
    c = new_cfg(fft_log2, cp, chain_mask);
    for (int k = 1; k < c.n(); k++)
      if (c.kind[k] == fgr_pkg::TONE_PILOT && k != 7 && k != 35 && k != c.n() - 7 &&
          k != c.n() - 35)
        c.kind[k] = fgr_pkg::TONE_DATA;
    return c;
  endfunction

  // A burst at 400 steps rms with no noise of its own, through a flat channel with a phase
  // per chain.
  function fgr_burst adjacent_burst(fgr_rng pair_rng, fgr_pkg::fgr_mod_e mod, int n_train,
                                    int n_sym, int start);
    fgr_burst b;
    b = new_burst(cfg, mod, n_sym, start);
    b.n_train = n_train;
    b.snr_db  = 300.0;
    for (int c = 0; c < 4; c++) begin
      real angle;
      angle = 2.0 * fgr_math::PI * pair_rng.uniform();
      b.h_re[c][0] = $cos(angle);
      b.h_im[c][0] = $sin(angle);
    end
    return b;
  endfunction

  function void adjacent_noise(fgr_rng pair_rng, int from, int to, real complex_rms);
    real sigma;
    sigma = complex_rms / $sqrt(2.0);
    for (int c = 0; c < 4; c++)
      for (int n = from; n < to && n < scene.length; n++) begin
        scene.sig_re[c][n] += sigma * pair_rng.gauss();
        scene.sig_im[c][n] += sigma * pair_rng.gauss();
      end
  endfunction

  function void adjacent_add(fgr_burst b, fgr_rng pair_rng);
    fgr_tx::build(b, pair_rng);
    scene.add_burst(b, pair_rng);
  endfunction

  // Record EVM limit of B. A coarse CFO error of about 2.7 kHz leaves -30 dB of leakage in
  // the training symbol at N 128, far above the scene's own noise.
  localparam real ADJACENT_EVM_DB = -30.0;

  // B must end DONE with every symbol and a record EVM within the limit. The model's trigger
  // and coarse increment are printed beside it, the burst's CFO being 0.
  function void adjacent_judge(int pair, int index, real evm_limit_db, bit judge_evm = 1);
    fgr_record      got;
    fgr_model_burst mb;
    int             coarse;
    string          place;
    mb    = model.all[index];
    place = "not accepted by the model";
    if (mb.qual_n > 0) begin
      coarse = mb.coarse;
      place  = $sformatf("model: trigger at s0 + %0d, coarse %0d units (%0.1f kHz)",
                         mb.trig_start + fgr_pkg::DET_LAG - desc[index].start, coarse,
                         real'(coarse) * 20.0e3 / 16777216.0);
    end
    if (index >= sb.got_q.size()) begin
      fail($sformatf("pair %0d (seed %0d): B's record missing, %s", pair, adjacent_seeds[pair],
                     place));
      return;
    end
    got = sb.got_q[index];
    $display("MEASURE %s_pair%0d seed %0d: B %s %s, EVM %0.1f dB (%0d), %s", test, pair,
             adjacent_seeds[pair], got.status.name(), got.cause.name(), record_evm_db(index),
             got.evm, place);
    if (got.status != fgr_pkg::ST_DONE) begin
      fail($sformatf("pair %0d (seed %0d): B is %s %s, DONE required, %s", pair,
                     adjacent_seeds[pair], got.status.name(), got.cause.name(), place));
    end else if (got.delivered != desc[index].n_sym) begin
      fail($sformatf("pair %0d (seed %0d): B delivered %0d of %0d symbols", pair,
                     adjacent_seeds[pair], got.delivered, desc[index].n_sym));
    end else if (judge_evm && record_evm_db(index) > evm_limit_db) begin
      fail($sformatf("pair %0d (seed %0d): B's record EVM %0.1f dB over %0.1f dB, %s", pair,
                     adjacent_seeds[pair], record_evm_db(index), evm_limit_db, place));
    end
  endfunction

  task adjacent_run();
    scene.noise_rms = 0.0;
    scene.convert(rng);
    show_scene();
    run_in_turn();
  endtask

  // TRUNCATED BURST, THEN OURS

  // Small build: N 128, cp 8, chain 0, 16-QAM, noise of 1.5 steps rms. A has one training
  // and four data symbols and stops inside data symbol 1 or 2; B has one training and two
  // data symbols and follows after 0 to 15 idle samples. Large build: cp 16, A stops 32 to
  // 127 samples into the body of its training symbol and B, with three training symbols,
  // follows after one idle sample. B's window opens 60 samples before its start.
  task test_coarse_after_cut();
    int small_seeds[] = '{1, 2, 3, 5, 11, 17, 42, 78, 91, 112, 115, 128, 131, 170, 285};
    int large_seeds[] = '{1, 2, 3, 4, 15, 17, 27, 57, 75, 80, 161, 175, 181, 196, 201, 213, 270, 285, 290};
    bit large_build;
    large_build = num_chains > 1;
    cfg   = adjacent_cfg(7, large_build ? 16 : 8, 1);
    if (large_build) adjacent_list(large_seeds);
    else adjacent_list(small_seeds);
    build_adjacent_cut(large_build);
    adjacent_run();
    foreach (adjacent_b[p]) adjacent_judge(p, adjacent_b[p], ADJACENT_EVM_DB);
  endtask

  function void build_adjacent_cut(bit large_build);
    fgr_burst first[$], second[$];
    int       region[$];
    int       start;
    start = 3000;
    foreach (adjacent_seeds[p]) begin
      fgr_rng   pair_rng;
      fgr_burst a, b;
      int       stop, gap;
      pair_rng = new(longint'(adjacent_seeds[p]) * 7919 + 11);
      a = adjacent_burst(pair_rng, fgr_pkg::MOD_QAM16, 1, 4, start);
      if (large_build) begin
        stop = 16 * cfg.stf_reps + cfg.cp + pair_rng.range(32, cfg.n() - 1);
        gap  = 1;
        b    = adjacent_burst(pair_rng, fgr_pkg::MOD_QAM16, 3, 2, 0);
      end else begin
        stop = a.data_prefix(pair_rng.range(1, 2)) + pair_rng.range(0, a.sym_len() - 2);
        gap  = pair_rng.range(0, 15);
        b    = adjacent_burst(pair_rng, fgr_pkg::MOD_QAM16, 1, 2, 0);
      end
      a.cut   = stop + 1;
      b.start = a.start + a.cut + gap;
      b.window_start = b.start - 60;
      b.window_len   = 120;
      desc.push_back(a);
      adjacent_b.push_back(desc.size());
      desc.push_back(b);
      first.push_back(a);
      second.push_back(b);
      region.push_back(p == 0 ? 0 : start - ADJACENT_PITCH / 2);
      $display("%s: pair %0d seed %0d, A at %0d stops after %0d samples, B at %0d (%0d after A's last)",
               test, p, adjacent_seeds[p], a.start, a.cut, b.start, gap);
      start = b.start + b.length() + ADJACENT_PITCH;
    end
    scene = new(start);
    foreach (first[p]) begin
      fgr_rng pair_rng;
      pair_rng = new(longint'(adjacent_seeds[p]) * 7919 + 12);
      adjacent_noise(pair_rng, region[p], p + 1 < region.size() ? region[p+1] : start, 1.5);
      adjacent_add(first[p], pair_rng);
      adjacent_add(second[p], pair_rng);
    end
  endfunction

  // ANOTHER STATION'S BURST, THEN OURS

  // The numerology of coarse_after_cut in each build, B with one training and two data
  // symbols. The other station sends either complex Gaussian noise for 200 to 600 samples or
  // an OFDM burst of ours (random modulation, one or two training and two to five data
  // symbols, CFO within ±50 kHz), both at 400 steps rms with no descriptor, and stops 0 to
  // 15 samples before B's STF. B's window opens 60 samples before its start, while the other
  // burst is on the air.
  task test_coarse_after_station();
    int small_seeds[] = '{1, 2, 3, 7, 13, 21, 28, 54, 62, 68, 116, 146};
    int large_seeds[] = '{1, 2, 3, 4, 11, 34, 61, 92, 129, 171, 183};
    cfg = adjacent_cfg(7, num_chains > 1 ? 16 : 8, 1);
    if (num_chains > 1) adjacent_list(large_seeds);
    else adjacent_list(small_seeds);
    build_adjacent_station();
    adjacent_run();
    foreach (adjacent_b[p]) adjacent_judge(p, adjacent_b[p], ADJACENT_EVM_DB);
  endtask

  function void build_adjacent_station();
    fgr_burst other[$], ours[$];
    int       noise_len[$], region[$];
    int       start;
    start = 3000;
    foreach (adjacent_seeds[p]) begin
      fgr_rng   pair_rng;
      fgr_burst o, b;
      int       gap, length;
      pair_rng = new(longint'(adjacent_seeds[p]) * 7919 + 21);
      o = new(cfg);
      o.present = 0;
      o.snr_db  = 300.0;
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
      o.start = start;
      gap     = pair_rng.range(0, 15);
      b = adjacent_burst(pair_rng, fgr_pkg::MOD_QAM16, 1, 2, start + length + gap);
      b.window_start = b.start - 60;
      b.window_len   = 120;
      adjacent_b.push_back(desc.size());
      desc.push_back(b);
      other.push_back(o);
      ours.push_back(b);
      region.push_back(p == 0 ? 0 : start - ADJACENT_PITCH / 2);
      $display("%s: pair %0d seed %0d, %s from %0d for %0d samples, B at %0d (%0d after its last)",
               test, p, adjacent_seeds[p], noise_len[p] > 0 ? "noise" : "OFDM", o.start, length,
               b.start, gap);
      start = b.start + b.length() + ADJACENT_PITCH;
    end
    scene = new(start);
    foreach (ours[p]) begin
      fgr_rng pair_rng;
      pair_rng = new(longint'(adjacent_seeds[p]) * 7919 + 22);
      adjacent_noise(pair_rng, region[p], p + 1 < region.size() ? region[p+1] : start, 1.5);
      if (noise_len[p] > 0) adjacent_noise(pair_rng, other[p].start, other[p].start + noise_len[p], 400.0);
      else adjacent_add(other[p], pair_rng);
      adjacent_add(ours[p], pair_rng);
    end
  endfunction

  // TAIL TRIGGER JUST BEFORE OUR WINDOW

  // N 64, cp 16, every chain of the build, reset detection settings, noise of 1 step rms.
  // A and B each have two training and three QPSK data symbols at 400 steps rms, and B's
  // STF starts 20 to 48 samples after A's last sample, with B's window from 40 samples
  // before B's start and 120 long. A chance trigger on A's falling edge can then place its
  // start just before B's window. Every burst must end DONE.
  task test_tail_before_window();
    int seeds[] = '{1, 2, 3, 944, 1062, 1181, 1256, 1858, 1904, 1993, 2260};

    // The corrector is held at w = 0, so that the samples that det sees in a pair do not
    // depend on the pairs before it and a chance trigger of the list stays where it was found.
    cfg = new_cfg(6, 16, all_chains());
    cfg.iq_mu = 15;
    adjacent_list(seeds);
    build_adjacent_tail();
    adjacent_run();
    foreach (adjacent_b[p]) begin
      require(adjacent_b[p] - 1, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
      adjacent_judge(p, adjacent_b[p], 0.0, 0);
    end
  endtask

  // Three pairs in four lie 20 to 24 samples apart, where a trigger on A's tail can both
  // start before B's window and reach far enough into B's STF to qualify.
  function int tail_gap(fgr_rng pair_rng);
    return pair_rng.chance(0.75) ? pair_rng.range(20, 24) : pair_rng.range(25, 48);
  endfunction

  // Each pair's noise covers the samples from half a pitch before A to half a pitch after B,
  // so a pair of the list has exactly the samples that it had alone.
  function void build_adjacent_tail();
    fgr_burst first[$], second[$];
    int       start;
    start = 3000;
    foreach (adjacent_seeds[p]) begin
      fgr_rng   pair_rng;
      fgr_burst a, b;
      int       gap;
      pair_rng = new(longint'(adjacent_seeds[p]) * 7919 + 31);
      gap = tail_gap(pair_rng);
      a = adjacent_burst(pair_rng, fgr_pkg::MOD_QPSK, 2, 3, start);
      b = adjacent_burst(pair_rng, fgr_pkg::MOD_QPSK, 2, 3, a.start + a.length() + gap);
      b.window_start = b.start - 40;
      b.window_len   = 120;
      desc.push_back(a);
      adjacent_b.push_back(desc.size());
      desc.push_back(b);
      first.push_back(a);
      second.push_back(b);
      $display("%s: pair %0d seed %0d, A at %0d, B at %0d (%0d after A's last)", test, p,
               adjacent_seeds[p], a.start, b.start, gap);
      start = b.start + b.length() + ADJACENT_PITCH;
    end
    scene = new(start);
    adjacent_noise(rng, 0, 3000 - ADJACENT_PITCH / 2, 1.0);
    adjacent_noise(rng, start - ADJACENT_PITCH / 2, start, 1.0);
    foreach (first[p]) begin
      fgr_rng data_rng, noise_rng;
      data_rng  = new(longint'(adjacent_seeds[p]) * 7919 + 32);
      noise_rng = new(longint'(adjacent_seeds[p]) * 7919 + 33);
      adjacent_add(first[p], data_rng);
      adjacent_add(second[p], data_rng);
      adjacent_noise(noise_rng, first[p].start - ADJACENT_PITCH / 2,
                     second[p].start + second[p].length() + ADJACENT_PITCH / 2, 1.0);
    end
  endfunction
