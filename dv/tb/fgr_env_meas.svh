  // MEASUREMENT STATE
  int                      meas_posted;
  bit                      meas_own_stream;
  mailbox #(fgr_axis_beat) meas_stream;
  fgr_record               meas_records[$];
  int                      meas_beats[$];      // LLR beats before each record

  function int records_back();
    return meas_own_stream ? meas_records.size() : sb.records_seen;
  endfunction

  // DESCRIPTORS IN TURN
  // Only QUEUE_DEPTH descriptors fit in the queue, so the rest are posted as records come
  // back. A descriptor posted after its window opened would change the outcome, so that fails.
  task post_next();
    if (meas_posted >= fgr_pkg::QUEUE_DEPTH &&
        longint'(desc[meas_posted].window_start) <= adc.next_sample + 16)
      fail($sformatf("descriptor %0d posted after its window opened", meas_posted));
    fw.post(desc[meas_posted]);
    meas_posted++;
  endtask

  task post_rest();
    while (meas_posted < desc.size()) begin
      if (meas_posted - records_back() < fgr_pkg::QUEUE_DEPTH) post_next();
      else @(posedge sys.clk);
    end
  endtask

  task start_in_turn();
    fw.check_id();
    fw.load_bank(cfg);
    fw.commit();
    meas_posted = 0;
    while (meas_posted < desc.size() && meas_posted < fgr_pkg::QUEUE_DEPTH) post_next();
    start_adc();
    fork
      post_rest();
    join_none
  endtask

  // OWN STREAM READER
  // Thousands of bursts are beyond the model, so these tests read the stream themselves.
  // The sink is pointed at a new mailbox, which leaves the scoreboard waiting on the old one.
  task read_stream();
    logic [63:0] word[fgr_pkg::REC_BEATS];
    int          beats;
    int          position;
    beats    = 0;
    position = 0;
    forever begin
      fgr_axis_beat beat;
      fgr_record    record;
      meas_stream.get(beat);
      if (!beat.user) begin
        if (position != 0) fail("LLR beat inside a status record");
        beats++;
        sb.llr_seen++;
        continue;
      end
      word[position] = beat.data;
      position++;
      if (beat.last != (position == fgr_pkg::REC_BEATS)) begin
        fail($sformatf("TLAST %0b on record beat %0d", beat.last, position - 1));
        position = 0;
        continue;
      end
      if (position < fgr_pkg::REC_BEATS) continue;
      record = new();
      record.unpack(word);
      meas_records.push_back(record);
      meas_beats.push_back(beats);
      sb.records_seen++;
      beats    = 0;
      position = 0;
    end
  endtask

  function void use_own_stream();
    meas_own_stream = 1;
    meas_stream     = new();
    sink.beats      = meas_stream;
    fork
      read_stream();
    join_none
  endfunction

  task wait_own_records(longint limit_cycles);
    longint start;
    start = sys.cycle;
    while (meas_records.size() < desc.size() && sys.cycle - start < limit_cycles)
      @(posedge sys.clk);
    repeat (2000) @(posedge sys.clk);
    if (meas_records.size() != desc.size())
      fail($sformatf("%0d records for %0d descriptors", meas_records.size(), desc.size()));
  endtask

  // Tag, order and LLR count of every record against its descriptor.
  function void check_counts();
    foreach (meas_records[i]) begin
      fgr_record r;
      int        beats;
      if (i >= desc.size()) break;
      r     = meas_records[i];
      beats = r.delivered * desc[i].cfg.data_tones();
      if (r.tag != desc[i].tag || r.mod != int'(desc[i].mod) || r.n_train != desc[i].n_train)
        fail($sformatf("record %0d is {%s}, descriptor tag %0d", i, r.sprint(), desc[i].tag));
      if (r.status == fgr_pkg::ST_DONE && r.delivered != desc[i].n_sym)
        fail($sformatf("tag %0d: DONE with %0d of %0d symbols", r.tag, r.delivered, desc[i].n_sym));
      if (meas_beats[i] != beats ||
          r.llr_count != longint'(beats) * fgr_pkg::bits_per_tone(desc[i].mod))
        fail($sformatf("tag %0d: %0d LLR beats, %0d symbols delivered, LLR count %0d", r.tag,
                       meas_beats[i], r.delivered, r.llr_count));
    end
  endfunction

  // Timing point of a DONE record, from the last sample of its last data window.
  function longint timing_point(fgr_burst b, fgr_record r);
    return longint'(r.sidx) - longint'(b.n_train + b.n_sym - 1) * b.sym_len() - b.cfg.n() + 1;
  endfunction

  function void unit_energy(fgr_burst b);
    for (int c = 0; c < 4; c++) begin
      real energy;
      energy = 0.0;
      for (int t = 0; t < 4; t++) energy += b.h_re[c][t] ** 2 + b.h_im[c][t] ** 2;
      for (int t = 0; t < 4; t++) begin
        b.h_re[c][t] /= $sqrt(energy);
        b.h_im[c][t] /= $sqrt(energy);
      end
    end
  endfunction

  // DETECTION AT 6 DB
  // The noise is the scene's background, so the detector sees the same floor before,
  // during and after every burst. Each chain's channel draw is scaled to unit energy, so
  // every burst arrives at 6 dB on every chain and the draw sets only its multipath.
  // +snr_average=1 keeps the drawn energy, which makes 6 dB the mean over the fading.
  // +bursts sets the number of bursts.
  task test_detect_6db();
    int     count, start, found, in_prefix, clean, offset_min, offset_max;
    int     status_count[8];
    real    snr_db;
    bit     snr_average;
    string  snr_text;
    if (!$value$plusargs("bursts=%d", count)) count = 40;
    snr_average = $test$plusargs("snr_average=1");
    snr_db = 6.0;
    cfg    = new_cfg(6, 16, all_chains());
    start  = 3000;
    for (int i = 0; i < count; i++) begin
      fgr_burst b;
      b = new_burst(cfg, fgr_pkg::MOD_QPSK, 2, start);
      b.snr_db = 300.0;
      b.cfo_hz = 625.0e3 * (2.0 * rng.uniform() - 1.0);
      b.rayleigh(rng);
      if (!snr_average) unit_energy(b);
      desc.push_back(b);
      start += b.length() + rng.range(400, 800);
    end
    build_scene(start + 1000);
    scene.noise_rms = 400.0 * $pow(10.0, -snr_db / 20.0) / $sqrt(2.0);
    imbalance(1.0, 2.0);
    for (int c = 0; c < 4; c++) begin
      scene.dc_re[c] = rng.range(-40, 40);
      scene.dc_im[c] = rng.range(-40, 40);
    end
    scene.convert(rng);
    $display("detect_6db: %0d bursts, N %0d, cp %0d, backoff %0d, %0d chains, %0d samples", count,
             cfg.n(), cfg.cp, cfg.backoff, num_chains, scene.length);

    use_own_stream();
    start_in_turn();
    wait_own_records(4 * longint'(scene.length) + 40000);
    check_counts();

    // FOUND AND TIMING
    found      = 0;
    in_prefix  = 0;
    clean      = 0;
    offset_min = 1 << 30;
    offset_max = -(1 << 30);
    foreach (status_count[s]) status_count[s] = 0;
    foreach (meas_records[i]) begin
      fgr_record r;
      int        offset;
      if (i >= desc.size()) break;
      r = meas_records[i];
      status_count[int'(r.status)]++;
      if (r.status != fgr_pkg::ST_DONE) begin
        $display("detect_6db: tag %0d %s cause %s, CFO %0.0f Hz", r.tag, r.status.name(),
                 r.cause.name(), desc[i].cfo_hz);
        continue;
      end
      found++;
      offset = int'(timing_point(desc[i], r) - longint'(desc[i].ltf_body()));
      if (offset < offset_min) offset_min = offset;
      if (offset > offset_max) offset_max = offset;
      if (offset >= -cfg.cp && offset <= 0) in_prefix++;
      else $display("detect_6db: tag %0d timing point %0d samples from the body", r.tag, offset);
      if (offset >= -cfg.cp + 3 && offset <= 0) clean++;
    end
    for (int s = 0; s < 8; s++)
      if (status_count[s] != 0)
        $display("detect_6db: %0d records %s", status_count[s], fgr_pkg::fgr_status_e'(s));

    snr_text = snr_average ? "mean over the fading" : "on every burst";
    $display("MEASURE detect_found %0d of %0d bursts (%0.2f %%, 6 dB %s, four-tap Rayleigh)", found,
             count, 100.0 * found / count, snr_text);
    $display("MEASURE detect_timing_inside %0d of %0d found (offset %0d to %0d samples from the body, cp %0d)",
             in_prefix, found, offset_min, offset_max, cfg.cp);
    $display("MEASURE detect_timing_isi_free %0d of %0d found", clean, found);
    if (100 * found < 99 * count) fail($sformatf("%0d of %0d bursts found, 99 %% required", found, count));
    if (in_prefix != found) fail($sformatf("%0d found bursts with timing outside the prefix", found - in_prefix));
  endtask

  // FALSE DETECTIONS
  // Adjacent windows cover the whole input, so every record other than a plain TIMEOUT
  // comes from a qualified detection. +fa_samples sets the length of the input, and
  // +level_steps=1 draws the noise level of a noise segment again every 500 samples.
  task test_false_detect();
    int     total, segment, window, start, false_count, triggers, rejects;
    int     kind_samples[3];
    bit     level_steps;
    string  noise_text;
    if (!$value$plusargs("fa_samples=%d", total)) total = 100000;
    level_steps = $test$plusargs("level_steps=1");
    segment = 20000;
    window  = 2000;
    total   = ((total + segment - 1) / segment) * segment;
    cfg     = new_cfg(6, 16, all_chains());
    start   = 1000;
    for (int n = start; n < start + total; n += window) begin
      fgr_burst b;
      b = new_burst(cfg, fgr_pkg::MOD_QPSK, 2, n);
      b.present      = 0;
      b.window_start = n;
      b.window_len   = window;
      desc.push_back(b);
    end
    build_scene(start + total + 500);
    scene.noise_rms = 4.0;
    imbalance(1.0, 2.0);
    foreach (kind_samples[k]) kind_samples[k] = 0;

    // NOISE, CW AND CLIPPED INPUT
    for (int first = start; first < start + total; first += segment) begin
      int  kind;
      real level, amplitude, hz, step_level;
      kind  = ((first - start) / segment) % 3;
      level = $pow(10.0, 0.6 + 2.4 * rng.uniform());
      hz    = 19.0e6 * rng.uniform() - 9.5e6;
      amplitude = $pow(10.0, 1.0 + 2.2 * rng.uniform());
      kind_samples[kind] += segment;
      for (int n = first; n < first + segment; n++) begin
        if (kind == 0 && level_steps && (n - first) % 500 == 0 && rng.chance(0.3))
          level = $pow(10.0, 0.6 + 2.4 * rng.uniform());
        step_level = (kind == 2) ? 1200.0 + 1800.0 * ((n - first) / 2000 % 2) : level;
        for (int c = 0; c < 4; c++) begin
          scene.sig_re[c][n] += step_level * rng.gauss();
          scene.sig_im[c][n] += step_level * rng.gauss();
          if (kind == 1) begin
            scene.sig_re[c][n] += amplitude * $cos(2.0 * fgr_math::PI * hz * n / fgr_scene::FS + c);
            scene.sig_im[c][n] += amplitude * $sin(2.0 * fgr_math::PI * hz * n / fgr_scene::FS + c);
          end
        end
      end
    end
    scene.convert(rng);
    noise_text = level_steps ? "noise with level steps" : "noise";
    $display("false_detect: %0d samples in %0d windows, %0d %s, %0d CW, %0d clipped, %0d chains",
             total, desc.size(), kind_samples[0], noise_text, kind_samples[1], kind_samples[2],
             num_chains);

    use_own_stream();
    start_in_turn();
    wait_own_records(4 * longint'(scene.length) + 40000);
    check_counts();

    false_count = 0;
    foreach (meas_records[i]) begin
      if (meas_records[i].status == fgr_pkg::ST_TIMEOUT && meas_records[i].cause == fgr_pkg::CAUSE_NONE)
        continue;
      false_count++;
      $display("false_detect: window %0d to %0d ended %s cause %s", desc[i].window_start,
               desc[i].window_start + window - 1, meas_records[i].status.name(),
               meas_records[i].cause.name());
    end
    fw.read_counter(fgr_regs_pkg::REG_CNT_TRIG, triggers);
    fw.read_counter(fgr_regs_pkg::REG_CNT_REJECT, rejects);
    $display("MEASURE false_detections %0d in %0d samples (windows with a qualified detection)",
             false_count, total);
    $display("MEASURE false_detect_triggers %0d triggers, %0d rejected triggers or failed timing searches",
             triggers, rejects);
    if (false_count > 1) fail($sformatf("%0d false detections, at most one allowed", false_count));
  endtask

  // MODEL-CHECKED SCENARIO, DESCRIPTORS IN TURN
  task run_in_turn();
    meas_own_stream = 0;
    predict();
    start_in_turn();
    wait_done(4 * longint'(scene.length) + 40000);
  endtask

  // EVM AGAINST THE FLOATING-POINT RECEIVER
  // Every frame is dumped with the 16,384 samples before it, which the floating-point
  // corrector needs for its own moments. +chain_mask, +frames and +preroll (OFDM sent
  // without a descriptor before the first frame) set the run, with a random CFO within
  // ±200 kHz per frame. +sweep=1 instead sends one frame per point of the grid of
  // modulation (16-, 64-, 256-QAM), SNR (15, 25, 35 dB) and CFO (0, ±100, ±200 kHz), each
  // +repeat times (1 by default). +mods, +snrs and +cfos are bit masks over those lists that
  // keep part of the grid. +fft_log2 and +cp set the numerology (N = 64 and cp = N/4 by
  // default).
  task test_evm_float();
    int                history = 16384;
    fgr_pkg::fgr_mod_e mods[3] = '{fgr_pkg::MOD_QAM16, fgr_pkg::MOD_QAM64, fgr_pkg::MOD_QAM256};
    real               snrs[3] = '{15.0, 25.0, 35.0};
    real               cfos[5] = '{0.0, 100.0e3, -100.0e3, 200.0e3, -200.0e3};
    int                mask, frames, preroll, start, list, repeat_count, mod_mask, snr_mask;
    int                cfo_mask, fft_log2, cp;
    bit                sweep;
    fgr_pkg::fgr_mod_e frame_mod[$];
    real               frame_snr[$], frame_cfo[$];
    if (!$value$plusargs("chain_mask=%d", mask)) mask = all_chains();
    if (!$value$plusargs("frames=%d", frames)) frames = 3;
    if (!$value$plusargs("preroll=%d", preroll)) preroll = 131072;
    if (!$value$plusargs("repeat=%d", repeat_count)) repeat_count = 1;
    if (!$value$plusargs("mods=%d", mod_mask)) mod_mask = 7;
    if (!$value$plusargs("snrs=%d", snr_mask)) snr_mask = 7;
    if (!$value$plusargs("cfos=%d", cfo_mask)) cfo_mask = 31;
    if (!$value$plusargs("fft_log2=%d", fft_log2)) fft_log2 = 6;
    if (!$value$plusargs("cp=%d", cp)) cp = (1 << fft_log2) / 4;
    sweep = $test$plusargs("sweep=1");

    // FRAME LIST
    if (sweep) begin
      for (int r = 0; r < repeat_count; r++)
        foreach (mods[m])
          foreach (snrs[n])
            foreach (cfos[f])
              if (mod_mask[m] && snr_mask[n] && cfo_mask[f]) begin
                frame_mod.push_back(mods[m]);
                frame_snr.push_back(snrs[n]);
                frame_cfo.push_back(cfos[f]);
              end
    end else begin
      for (int i = 0; i < frames; i++) begin
        frame_mod.push_back(mods[i % 3]);
        frame_snr.push_back(snrs[(i + i / 3) % 3]);
        frame_cfo.push_back(200.0e3 * (2.0 * rng.uniform() - 1.0));
      end
    end
    frames = frame_mod.size();
    if (fft_log2 < 6 || fft_log2 > fft_log2_max) begin
      fail($sformatf("fft_log2 %0d is outside 6 to %0d", fft_log2, fft_log2_max));
      return;
    end

    cfg   = new_cfg(fft_log2, cp, mask);
    start = 2000 + preroll + 600;
    for (int i = 0; i < frames; i++) begin
      fgr_burst b;
      b = new_burst(cfg, frame_mod[i], 10, start);
      b.snr_db = frame_snr[i];
      b.cfo_hz = frame_cfo[i];
      b.rayleigh(rng);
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
    $display("evm_float: %0d frames, chain mask %0h, N %0d, cp %0d, %0d samples of preroll", frames,
             mask, cfg.n(), cfg.cp, preroll);
    run_in_turn();

    // FRAMES AND RESULTS FOR THE SCRIPT
    list = $fopen("frames.txt", "w");
    if (list == 0) begin
      fail("cannot write frames.txt");
      return;
    end
    foreach (desc[i]) begin
      string name;
      name = $sformatf("frame_%0d.txt", i);
      if (i < sb.got_q.size() && sb.got_q[i].status == fgr_pkg::ST_DONE) begin
        string line;
        line = $sformatf("evm_float: tag %0d corrector rejection", sb.got_q[i].tag);
        for (int c = 0; c < num_chains; c++)
          if (cfg.chain_mask[c])
            line = {line, $sformatf(" %0.1f", scene.image_rejection(c, sb.got_q[i].w[c].re / 32768.0,
                                                                    sb.got_q[i].w[c].im / 32768.0))};
        $display("%s dB, image columns %s", line, sb.got_q[i].img_off ? "off" : "on");
      end
      write_frame(desc[i], name, history);
      // The last three fields are the record's CFO (NCO units), its timing point against the
      // sent start of training symbol 0's body and the data-aided EVM in dB of the model's
      // equalized tones, which match the design's through every LLR. All three are zero
      // without a DONE record.
      if (i < sb.got_q.size()) begin
        longint offset;
        real    aided_db;
        bit     all_data[512];
        offset   = 0;
        aided_db = 0.0;
        if (sb.got_q[i].status == fgr_pkg::ST_DONE) begin
          offset = timing_point(desc[i], sb.got_q[i]) - longint'(desc[i].ltf_body());
          be_all_data(cfg, all_data);
          aided_db = be_evm(i, 0, desc[i].n_sym - 1, all_data);
        end
        $fdisplay(list, "%s %0d %s %0d %0d %0.1f %0.0f %0d %0d %0d %0.3f", name, sb.got_q[i].tag,
                  sb.got_q[i].status.name(), sb.got_q[i].evm, int'(desc[i].mod), desc[i].snr_db,
                  desc[i].cfo_hz, mask, sb.got_q[i].cfo, offset, aided_db);
      end else
        $fdisplay(list, "%s %0d MISSING 0 %0d %0.1f %0.0f %0d 0 0 0", name, desc[i].tag,
                  int'(desc[i].mod), desc[i].snr_db, desc[i].cfo_hz, mask);
    end
    $fclose(list);
    write_scene("scene.txt");
  endtask

  // Every enabled chain's ADC samples from sample time 0, for the reference's own front end.
  function void write_scene(string name);
    int fd;
    fd = $fopen(name, "w");
    if (fd == 0) begin
      fail($sformatf("cannot write %s", name));
      return;
    end
    for (int n = 0; n < scene.length; n++) begin
      string line;
      line = $sformatf("%0d", n);
      for (int c = 0; c < num_chains; c++)
        if (cfg.chain_mask[c]) line = {line, $sformatf(" %0d %0d", scene.adc_i[c][n], scene.adc_q[c][n])};
      $fdisplay(fd, "%s", line);
    end
    $fclose(fd);
  endfunction

  // One frame as ADC samples with its true channel, imbalance and sent points.
  function void write_frame(fgr_burst b, string name, int history);
    fgr_be_dump         dump;
    fgr_pkg::fgr_tmap_t tmap[512];
    longint             first, last;
    real                turn, used, noise;
    first = (b.start > history) ? b.start - history : 0;
    last  = b.start + b.length() + 64;
    if (last > scene.length) last = scene.length;
    for (int k = 0; k < 512; k++) tmap[k] = cfg.tmap_entry(k);
    dump = new(name);
    dump.header(cfg.packed_cfg(), tmap, b.plan(0), b.start - first);
    dump.truth_scalar("cfo_hz", b.cfo_hz);
    used = real'(cfg.used_tones());
    dump.truth_scalar("txscale", b.rms * cfg.n() / $sqrt(used));
    dump.truth_scalar("dc_shift", real'(cfg.dc_shift));
    dump.truth_scalar("iq_mu", real'(cfg.iq_mu));
    dump.truth_scalar("scene_first", real'(first));
    dump.truth_scalar("lms_mu", real'(cfg.lms_mu));
    dump.truth_scalar("lms_leak", real'(cfg.lms_leak));
    dump.truth_scalar("smooth", real'(cfg.smooth));
    dump.truth_scalar("loop_kp", real'(cfg.loop_kp));
    dump.truth_scalar("loop_ki", real'(cfg.loop_ki));
    dump.truth_scalar("drift_shift", real'(cfg.drift_shift));
    dump.truth_scalar("loop_en", real'(cfg.loop_en));
    dump.truth_scalar("img_cfo_limit", real'(cfg.img_cfo_limit));

    // The scene turns the CFO from its own sample 0, so the taps take the phase at the dump's start.
    turn = 2.0 * fgr_math::PI * b.cfo_hz * first / fgr_scene::FS;
    for (int c = 0; c < num_chains; c++) begin
      real a_re, a_im, b_re, b_im;
      if (!cfg.chain_mask[c]) continue;
      scene.alpha_beta(c, a_re, a_im, b_re, b_im);
      dump.truth_chain("alpha", c, a_re, a_im);
      dump.truth_chain("beta", c, b_re, b_im);
      dump.truth_chain("dc", c, scene.dc_re[c], scene.dc_im[c]);
      for (int t = 0; t < 4; t++)
        dump.tap(c, t, b.h_re[c][t] * $cos(turn) - b.h_im[c][t] * $sin(turn),
                 b.h_re[c][t] * $sin(turn) + b.h_im[c][t] * $cos(turn));
      noise = b.rms * b.rms * $pow(10.0, -b.snr_db / 10.0) + 2.0 * scene.noise_rms * scene.noise_rms;
      dump.noise_var(c, noise);
    end

    // SENT POINTS
    for (int s = 0; s < b.n_sym; s++) begin
      int position;
      position = 0;
      for (int k = 0; k < cfg.n(); k++) begin
        real re, im;
        if (cfg.kind[k] != fgr_pkg::TONE_DATA) continue;
        fgr_tx::map_tone(b.mod, b.bits[s], position, re, im);
        dump.tx(s, k, re, im);
        position += fgr_pkg::bits_per_tone(b.mod);
      end
    end

    // ADC SAMPLES
    for (longint n = first; n < last; n++)
      for (int c = 0; c < num_chains; c++)
        if (cfg.chain_mask[c]) dump.rx(n - first, c, scene.adc_i[c][n], scene.adc_q[c][n]);
    dump.close();
  endfunction

  // CORRECTOR RUN-IN
  // Bursts at 200 kHz from reset on, 1 dB and 2 degrees set differently per chain. The
  // rejection of each DONE record uses its w, which fe froze shortly after the trigger,
  // against the signal samples of all earlier bursts. +runin_samples sets the signal sent.
  task test_corrector_runin();
    real target_db = 45.0;
    int  budget, start, signal, worst, limit;
    int  signal_before[$];
    int  last_below[4];
    bit  decided;
    if (!$value$plusargs("runin_samples=%d", budget)) budget = 80000;
    limit  = 1 << 17;
    cfg    = new_cfg(6, 16, all_chains());
    start  = 2000;
    signal = 0;
    while (signal < budget) begin
      fgr_burst b;
      b = new_burst(cfg, fgr_pkg::MOD_QAM16, 30, start);
      b.cfo_hz = 200.0e3;
      desc.push_back(b);
      signal_before.push_back(signal);
      signal += b.length();
      start  += b.length() + rng.range(200, 400);
    end
    build_scene(start + 500);
    imbalance(1.0, 2.0);
    scene.convert(rng);
    $display("corrector_runin: %0d bursts, %0d signal samples, %0d chains", desc.size(), signal,
             num_chains);
    run_in_turn();

    // REJECTION PER RECORD
    foreach (last_below[c]) last_below[c] = -1;
    foreach (sb.got_q[i]) begin
      string line;
      if (i >= desc.size()) break;
      if (sb.got_q[i].status != fgr_pkg::ST_DONE) begin
        fail($sformatf("tag %0d ended %s", sb.got_q[i].tag, sb.got_q[i].status.name()));
        continue;
      end
      line = $sformatf("corrector_runin: tag %0d after %0d signal samples:", sb.got_q[i].tag,
                       signal_before[i]);
      for (int c = 0; c < num_chains; c++) begin
        real rejection;
        rejection = scene.image_rejection(c, sb.got_q[i].w[c].re / 32768.0,
                                          sb.got_q[i].w[c].im / 32768.0);
        line = {line, $sformatf(" %0.1f", rejection)};
        if (rejection < target_db) last_below[c] = i;
      end
      $display("%s dB", line);
    end

    // RUN-IN OF THE WORST CHAIN
    // The figure is decided only when at least four records follow the last one below target.
    worst   = 0;
    decided = sb.got_q.size() == desc.size();
    for (int c = 0; c < num_chains; c++) begin
      int at;
      if (last_below[c] + 5 > desc.size()) begin
        decided = 0;
        $display("corrector_runin: chain %0d not settled above %0.1f dB within %0d signal samples", c,
                 target_db, signal);
        continue;
      end
      at = signal_before[last_below[c] + 1];
      $display("MEASURE corrector_runin_c%0d %0d samples (%0.2f dB, %0.2f deg)", c, at,
               scene.amp_db[c], scene.phase_deg[c]);
      if (at > worst) worst = at;
    end
    if (!decided) begin
      fail("run-in not decided");
      return;
    end
    $display("MEASURE corrector_runin %0d samples (worst chain, %0.1f dB at 200 kHz, limit %0d)", worst,
             target_db, limit);
    if (worst > limit) fail($sformatf("corrector run-in %0d samples over %0d", worst, limit));
  endtask
