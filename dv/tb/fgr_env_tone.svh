  // TONES THAT MUST NOT QUALIFY

  // Adjacent windows with no burst from start to stop, posted in turn as records come back.
  function void adjacent_windows(int start, int stop, int span);
    for (int from = start; from + span <= stop; from += span) begin
      fgr_burst b;
      b = new_burst(cfg, fgr_pkg::MOD_QPSK, 2, from);
      b.present      = 0;
      b.window_start = from;
      b.window_len   = span;
      desc.push_back(b);
    end
  endfunction

  // A window whose record is not TIMEOUT NONE held at least one qualification. The requirement
  // allows one in 4,000,000 samples, so any qualification in a shorter run fails.
  function void judge_tone_windows(int samples);
    int windows_hit;
    windows_hit = 0;
    foreach (desc[i]) begin
      if (i >= sb.got_q.size()) break;
      if (sb.got_q[i].status == fgr_pkg::ST_TIMEOUT && sb.got_q[i].cause == fgr_pkg::CAUSE_NONE)
        continue;
      windows_hit++;
      $display("%s: window %0d to %0d ended %s %s", test, desc[i].window_start,
               desc[i].window_start + desc[i].window_len - 1, sb.got_q[i].status.name(),
               sb.got_q[i].cause.name());
    end
    $display("MEASURE %s_false_detections %0d windows in %0d samples (at most 1 in 4,000,000)",
             test, windows_hit, samples);
    $display("MEASURE %s_model_events %0d triggers, %0d qualified", test, model.det.trig_count,
             model.det.qual_count);
    if (longint'(windows_hit) * 4000000 > longint'(samples))
      fail($sformatf("%0d windows with a qualification in %0d samples", windows_hit, samples));
  endfunction

  // A tone at an odd multiple of 1.25 MHz is periodic at lag 16 and anti-periodic at lag 8,
  // so a DC term of the same power cancels its lag-8 sums. Each 20,000-sample segment has a
  // CW of 100 to 600 steps over noise of 4 steps rms, and the DC on the air jumps twice
  // while the tone is on, each time to 0.7 to 1.4 times the tone's amplitude with its own
  // phase per chain. It ends with the tone, so fe's floor falls back to the noise between
  // segments. fe's tracker steps only on quiet beats, so it never sees these jumps.
  task test_cw_dc();
    int  odd[8] = '{1, -3, 5, -7, -1, 3, -5, 7};
    int  segments, segment, length;
    real dc_re[4], dc_im[4];
    segments = 12;
    segment  = 20000;
    length   = 2000 + segments * segment + 1000;
    cfg      = new_cfg(6, 16, all_chains());
    adjacent_windows(2000, length - 1000, 2000);
    build_scene(length);
    foreach (dc_re[c]) begin
      dc_re[c] = 0.0;
      dc_im[c] = 0.0;
    end

    // CW WITH DC JUMPS
    for (int s = 0; s < segments; s++) begin
      int  from, jump[2];
      real amplitude, hz;
      from      = 2000 + s * segment;
      amplitude = 100.0 + 500.0 * rng.uniform();
      hz        = 1.25e6 * odd[s % 8];
      jump[0]   = from + rng.range(3000, 6000);
      jump[1]   = from + rng.range(10000, 15000);
      scene.add_cw(amplitude, hz, from + 1000, from + segment - 1000, rng);
      $display("cw_dc: segment %0d, CW of %0.0f steps at %0.2f MHz, DC jumps at %0d and %0d", s,
               amplitude, hz / 1.0e6, jump[0], jump[1]);
      for (int n = from; n < from + segment; n++) begin
        if (n == from + segment - 1000) begin
          foreach (dc_re[c]) begin
            dc_re[c] = 0.0;
            dc_im[c] = 0.0;
          end
        end
        if (n == jump[0] || n == jump[1]) begin
          for (int c = 0; c < 4; c++) begin
            real size, angle;
            size     = amplitude * (0.7 + 0.7 * rng.uniform());
            angle    = 2.0 * fgr_math::PI * rng.uniform();
            dc_re[c] = size * $cos(angle);
            dc_im[c] = size * $sin(angle);
          end
        end
        for (int c = 0; c < 4; c++) begin
          scene.sig_re[c][n] += dc_re[c];
          scene.sig_im[c][n] += dc_im[c];
        end
      end
    end
    scene.convert(rng);
    $display("cw_dc: %0d samples in %0d windows, %0d chains", segments * segment, desc.size(),
             num_chains);
    run_in_turn();
    judge_tone_windows(segments * segment);
  endtask

  // A tone that takes over from the scene's last tone at sample start. Every chain continues
  // the old tone's phase turned by jump, as a flat channel would give a step of the source, so
  // the chains' lag-16 products add up as on one chain.
  function void add_cw_following(real amp, real hz, int start, int stop, real jump);
    int previous;
    previous = scene.cw_amp.size() - 1;
    scene.add_cw(amp, hz, start, stop, rng);
    for (int c = 0; c < 4; c++)
      scene.cw_phase[4 * previous + 4 + c] = scene.cw_phase[4 * previous + c] + jump +
          2.0 * fgr_math::PI * (scene.cw_hz[previous] - hz) * real'(start) / fgr_scene::FS;
  endfunction

  // One step from a strong tone to a weak one, repeated 49 times with the step one sample
  // later each time, at each of four phase jumps, 1,000 samples apart. The weak tone starts
  // gap samples after the strong one ends.
  function int sweep_step(int cursor, real level_before, real hz_before, real level_after,
                          real hz_after, int gap);
    for (int j = 0; j < 4; j++) begin
      for (int i = 0; i < 49; i++) begin
        scene.add_cw(level_before, hz_before, cursor, cursor + 600 + i, rng);
        add_cw_following(level_after, hz_after, cursor + 600 + i + gap, cursor + 900 + i,
                         0.5 * fgr_math::PI * j);
        cursor += 1000;
      end
    end
    return cursor;
  endfunction

  // A CW that steps down in power with a small change of frequency. Just after such a step the
  // lag-16 products pair the weak new samples with the strong ones 16 sample times older, so
  // |R| can exceed the power S of the stretch. A trigger lands in that stretch only at some
  // phases of the 49-sample rhythm of rejected triggers, and |R| is largest at some phase
  // jumps of the tone. The first part therefore repeats one step (388 steps at 1.63 MHz down
  // to 164 steps at 1.44 MHz) 49 times, one sample later each time, at each of four phase
  // jumps. The second part runs twelve ladders of five levels whose draws come from case
  // seeds 1 to 12 and not from +seed, so they are the same on every run.
  task test_cw_step_down();
    int length, cursor, sweep_end;
    length = 2000 + 4 * 49 * 1000 + 12 * 8000 + 1000;
    cfg    = new_cfg(6, 16, all_chains());
    build_scene(length);

    // PHASE SWEEP OF ONE STEP
    cursor    = sweep_step(2000, 388.0, 1.63e6, 164.0, 1.44e6, 0);
    sweep_end = cursor;

    // LADDERS FROM FIXED CASE SEEDS
    for (int k = 0; k < 12; k++) begin
      fgr_rng case_rng;
      real    amplitude, hz;
      int     dwell;
      case_rng  = new(longint'(k + 1));
      amplitude = 300.0 + 300.0 * case_rng.uniform();
      hz        = 18.0e6 * case_rng.uniform() - 9.0e6;
      for (int level = 0; level < 5; level++) begin
        dwell = case_rng.range(700, 1200);
        if (level == 0) scene.add_cw(amplitude, hz, cursor, cursor + dwell, rng);
        else add_cw_following(amplitude, hz, cursor, cursor + dwell,
                              2.0 * fgr_math::PI * case_rng.uniform());
        $display("cw_step_down: ladder %0d level %0d, %0.0f steps at %0.3f MHz from %0d", k,
                 level, amplitude, hz / 1.0e6, cursor);
        cursor   += dwell;
        amplitude = amplitude / (1.5 + case_rng.uniform());
        hz        = hz + (case_rng.chance(0.5) ? 1.0 : -1.0) *
                         (0.05e6 + 0.55e6 * case_rng.uniform());
        if (hz > 9.5e6) hz = hz - 1.0e6;
        if (hz < -9.5e6) hz = hz + 1.0e6;
      end
      cursor += 7500 - 5 * 1200 + case_rng.range(0, 300);
    end
    adjacent_windows(2000, cursor - cursor % 2000, 2000);
    scene.convert(rng);
    $display("cw_step_down: step sweep to %0d, ladders to %0d, %0d windows, %0d chains", sweep_end,
             cursor, desc.size(), num_chains);
    run_in_turn();
    judge_tone_windows(2000 * desc.size());
  endtask

  // A step of 10.5 dB (500 to 150 steps, 2.0 to 1.95 MHz), once with the weak tone right
  // after the strong one and once 7 samples later. For a step of more than about 9 dB with
  // little change of frequency, W does not keep up with |R| when the trigger comes about 7
  // samples after the step.
  task test_cw_step_deep();
    int length, cursor;
    length = 2000 + 2 * 4 * 49 * 1000 + 1000;
    cfg    = new_cfg(6, 16, all_chains());
    build_scene(length);
    cursor = sweep_step(2000, 500.0, 2.0e6, 150.0, 1.95e6, 0);
    cursor = sweep_step(cursor, 500.0, 2.0e6, 150.0, 1.95e6, 7);
    adjacent_windows(2000, cursor, 2000);
    scene.convert(rng);
    $display("cw_step_deep: %0d windows to %0d, %0d chains", desc.size(), cursor, num_chains);
    run_in_turn();
    judge_tone_windows(2000 * desc.size());
  endtask

  // Two tones at multiples of 1.25 MHz are periodic at lag 16 like the STF. When their
  // multiples differ by an odd number, the tones' lag-8 products have opposite signs, and at
  // similar power the lag-8 sums cancel as with a DC term. Neither tone sits at DC, so det's
  // offset blocker passes both. Each 20,000-sample segment pairs
  // an odd and an even multiple (±1.25 to ±8.75 MHz) at 100 to 600 steps and 0.7 to 1.4 times
  // that, over noise of 4 steps rms, with 2,000 samples of noise between segments.
  task test_cw_pair();
    int  odd[4]  = '{1, -3, 5, -7};
    int  even[4] = '{2, -4, -2, 6};
    int  segments, segment, length;
    segments = 5;
    segment  = 20000;
    length   = 2000 + segments * segment + 1000;
    cfg      = new_cfg(6, 16, all_chains());
    adjacent_windows(2000, length - 1000, 2000);
    build_scene(length);
    for (int s = 0; s < segments; s++) begin
      int  from;
      real amplitude;
      from      = 2000 + s * segment;
      amplitude = 100.0 + 500.0 * rng.uniform();
      scene.add_cw(amplitude, 1.25e6 * odd[s % 4], from + 1000, from + segment - 1000, rng);
      scene.add_cw(amplitude * (0.7 + 0.7 * rng.uniform()), 1.25e6 * even[(s + 1) % 4], from + 1000,
                   from + segment - 1000, rng);
      $display("cw_pair: segment %0d, %0.0f steps at %0.2f and %0.2f MHz", s, amplitude,
               1.25 * odd[s % 4], 1.25 * even[(s + 1) % 4]);
    end
    scene.convert(rng);
    run_in_turn();
    judge_tone_windows(segments * segment);
  endtask

  // One window over a pair of tones whose even member changes while det stays armed. The even
  // tone's lag-4 products point along +1 at multiples 0 mod 4 and along -1 at 2 mod 4, so a
  // change between the two classes in the middle of a stretch cancels its lag-4 sum there,
  // while the odd tone keeps the lag-8 sums apart. Three changes in four move between the
  // classes. Every segment of the changing tone takes the same phase at sample 0, as one
  // synthesizer retuned in place would.
  task test_cw_pair_change();
    int  class0[2] = '{4, -4};
    int  class2[4] = '{2, -2, 6, -6};
    int  window, first, length, multiple, previous, changes, crossings;
    real start_phase[4];
    window = 40000;
    first  = 1000;
    length = first + window + 1000;
    cfg    = new_cfg(6, 16, all_chains());
    adjacent_windows(first, first + window, window);
    build_scene(length);
    scene.add_cw(210.0, -8.75e6, first, length, rng);

    // CHANGING EVEN TONE
    changes   = 0;
    crossings = 0;
    previous  = 0;
    for (int from = first; from < length; from += 1000) begin
      int  index;
      real amplitude;
      if (from == first) begin
        multiple = class2[rng.range(0, 3)];
      end else if ((from / 1000) % 4 != 0) begin
        multiple = (previous % 4 == 0) ? class2[rng.range(0, 3)] : class0[rng.range(0, 1)];
        crossings++;
      end else if (previous % 4 == 0) begin
        multiple = -previous;
      end else begin
        do multiple = class2[rng.range(0, 3)]; while (multiple == previous);
      end
      if (from > first) changes++;
      amplitude = 210.0 * $pow(10.0, 0.75 * (2.0 * rng.uniform() - 1.0) / 20.0);
      scene.add_cw(amplitude, 1.25e6 * multiple, from, from + 1000 < length ? from + 1000 : length,
                   rng);
      index = scene.cw_amp.size() - 1;
      for (int c = 0; c < 4; c++) begin
        if (from == first) start_phase[c] = scene.cw_phase[4 * index + c];
        scene.cw_phase[4 * index + c] = start_phase[c];
      end
      previous = multiple;
    end
    scene.convert(rng);
    $display("cw_pair_change: %0d changes of the even tone, %0d between the classes, window %0d to %0d, %0d chains",
             changes, crossings, first, first + window - 1, num_chains);
    run_in_turn();
    judge_tone_windows(window);
  endtask

  // Both tones of the pair change at once every 2,500 samples, to a new odd and a new even
  // multiple of 1.25 MHz, the first drawn from 150 to 400 steps and the second within 1.5 dB
  // of it. Each change moves both tones to the other class modulo 4, so the lag-4 sums of
  // both cancel across it. One window covers the whole input.
  task test_cw_pair_both();
    int odd[2][4]  = '{'{1, -3, 5, -7}, '{-1, 3, -5, 7}};
    int even[2][4] = '{'{4, -4, 4, -4}, '{2, -2, 6, -6}};
    int window, first, length, odd_class, even_class;
    window = 30000;
    first  = 1000;
    length = first + window + 1000;
    cfg    = new_cfg(6, 16, all_chains());
    adjacent_windows(first, first + window, window);
    build_scene(length);
    odd_class  = rng.range(0, 1);
    even_class = rng.range(0, 1);
    for (int from = first; from < length; from += 2500) begin
      int  stop, odd_multiple, even_multiple;
      real amplitude;
      stop = (from + 2500 < length) ? from + 2500 : length;
      odd_class     = 1 - odd_class;
      even_class    = 1 - even_class;
      odd_multiple  = odd[odd_class][rng.range(0, 3)];
      even_multiple = even[even_class][rng.range(0, 3)];
      amplitude     = 150.0 + 250.0 * rng.uniform();
      scene.add_cw(amplitude, 1.25e6 * odd_multiple, from, stop, rng);
      scene.add_cw(amplitude * $pow(10.0, 1.5 * (2.0 * rng.uniform() - 1.0) / 20.0),
                   1.25e6 * even_multiple, from, stop, rng);
      $display("cw_pair_both: from %0d, %0.0f steps at %0.2f MHz and %0.2f MHz", from, amplitude,
               1.25 * odd_multiple, 1.25 * even_multiple);
    end
    scene.convert(rng);
    $display("cw_pair_both: window %0d to %0d, %0d chains", first, first + window - 1, num_chains);
    run_in_turn();
    judge_tone_windows(window);
  endtask

  // FALSE DETECTIONS ON THE INPUTS OF THE TONE TESTS
  // 20,000-sample segments in turn: noise at a level drawn from 4 to 1,000 steps rms, a steady
  // CW over such noise, a CW that changes frequency and amplitude every 1,000 samples, a
  // clipped stretch followed by a CW under gated noise, and a CW that steps down. Adjacent
  // 2,000-sample windows cover the input, and the records are read without the model.
  // +fa_samples sets the length.
  task test_false_tones();
    int total, segment, window, start, false_count, triggers, rejects;
    int kind_samples[5];
    if (!$value$plusargs("fa_samples=%d", total)) total = 100000;
    segment = 20000;
    window  = 2000;
    total   = ((total + segment - 1) / segment) * segment;
    start   = 1000;
    cfg     = new_cfg(6, 16, all_chains());
    adjacent_windows(start, start + total, window);
    build_scene(start + total + 500);
    imbalance(1.0, 2.0);
    foreach (kind_samples[k]) kind_samples[k] = 0;

    for (int first = start; first < start + total; first += segment) begin
      int  kind;
      real level, amplitude, hz;
      kind  = ((first - start) / segment) % 5;
      level = $pow(10.0, 0.6 + 2.4 * rng.uniform());
      kind_samples[kind] += segment;
      case (kind)
        0: add_gated_noise(level, first, first + segment, segment, segment);
        1: begin
          add_gated_noise(level, first, first + segment, segment, segment);
          scene.add_cw($pow(10.0, 1.0 + 2.2 * rng.uniform()), 19.0e6 * rng.uniform() - 9.5e6,
                       first, first + segment, rng);
        end
        2: begin
          for (int i = 0; i < segment / 1000; i++)
            scene.add_cw(100.0 + 500.0 * rng.uniform(), 19.0e6 * rng.uniform() - 9.5e6,
                         first + 1000 * i, first + 1000 * (i + 1), rng);
        end
        3: begin
          scene.add_cw(3000.0, 1.0e6 * (rng.uniform() - 0.5), first, first + 8000, rng);
          add_gated_noise(4000.0, first, first + 8000, 4000, 2500);
          scene.add_cw(50.0 + 400.0 * rng.uniform(), 19.0e6 * rng.uniform() - 9.5e6, first + 8000,
                       first + segment, rng);
          add_gated_noise(300.0, first + 8000, first + segment, 4000, 2000);
        end
        default: begin
          amplitude = 300.0 + 300.0 * rng.uniform();
          hz        = 18.0e6 * rng.uniform() - 9.0e6;
          for (int level_index = 0; level_index < 5; level_index++) begin
            scene.add_cw(amplitude, hz, first + 3000 * level_index + rng.range(0, 300),
                         first + 3000 * (level_index + 1), rng);
            amplitude = amplitude / (1.5 + rng.uniform());
            hz        = hz + 0.6e6 * (rng.uniform() - 0.5);
          end
        end
      endcase
    end
    scene.convert(rng);
    $display("false_tones: %0d samples in %0d windows, %0d noise, %0d steady CW, %0d hopping CW, %0d clipped then CW, %0d CW stepping down, %0d chains",
             total, desc.size(), kind_samples[0], kind_samples[1], kind_samples[2], kind_samples[3],
             kind_samples[4], num_chains);

    use_own_stream();
    start_in_turn();
    wait_own_records(4 * longint'(scene.length) + 40000);
    check_counts();

    false_count = 0;
    foreach (meas_records[i]) begin
      if (meas_records[i].status == fgr_pkg::ST_TIMEOUT && meas_records[i].cause == fgr_pkg::CAUSE_NONE)
        continue;
      false_count++;
      $display("false_tones: window %0d to %0d (kind %0d) ended %s cause %s", desc[i].window_start,
               desc[i].window_start + window - 1, ((desc[i].window_start - start) / segment) % 5,
               meas_records[i].status.name(), meas_records[i].cause.name());
    end
    fw.read_counter(fgr_regs_pkg::REG_CNT_TRIG, triggers);
    fw.read_counter(fgr_regs_pkg::REG_CNT_REJECT, rejects);
    $display("MEASURE false_tones_detections %0d in %0d samples (windows with a qualified detection)",
             false_count, total);
    $display("MEASURE false_tones_triggers %0d triggers, %0d rejected triggers or failed timing searches",
             triggers, rejects);
    if (longint'(false_count) * 4000000 > longint'(total))
      fail($sformatf("%0d false detections in %0d samples, at most one in 4,000,000 allowed",
                     false_count, total));
  endtask
