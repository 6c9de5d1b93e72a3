  // AREA REBUILD CASES

  // Between two scenarios of one test: the block is reset and the scoreboard starts empty.
  task restart();
    adc.stop();
    @(posedge sys.clk);
    sink.in_reset = 1;
    reset();
    sink.in_reset = 0;
    adc.idle();
    desc.delete();
    expects.delete();
    sb.exp_q.delete();
    sb.got_q.delete();
    sb.records_seen = 0;
    sb.llr_pos      = 0;
    sb.rec_pos      = 0;
  endtask

  // Strobes from sample 0 without waiting for a pending commit.
  task start_strobes();
    repeat (64) @(posedge sys.clk);
    adc.scene       = scene;
    adc.next_sample = 0;
    adc_start_cycle = sys.cycle + 1;
    fork
      adc.play();
    join_none
  endtask

  // LATENCY OF EVERY DATA SYMBOL
  // Same method as test_latency, with every symbol judged on its own.
  function longint check_latency(string label);
    int     data_tones, limit, worst_symbol;
    longint worst;
    data_tones = cfg.data_tones();
    limit      = 8 * (cfg.n() + cfg.cp);
    if (sb.got_q.size() != 1 || expects.size() != 1 || sb.got_q[0].status != fgr_pkg::ST_DONE ||
        sb.llr_cycles.size() != expects[0].wend.size() * data_tones ||
        expects[0].wend.size() != desc[0].n_sym) begin
      fail($sformatf("%s: latency not measured, the burst did not deliver every symbol", label));
      return -1;
    end
    worst        = -1;
    worst_symbol = 0;
    foreach (expects[0].wend[s]) begin
      longint strobe, done;
      strobe = adc_start_cycle + 1 + 4 * (expects[0].wend[s] + longint'(cfg.backoff));
      done   = sb.llr_cycles[(s + 1) * data_tones - 1];
      if (done - strobe > worst) begin
        worst        = done - strobe;
        worst_symbol = s;
      end
      if (done - strobe > longint'(limit))
        fail($sformatf("%s: data symbol %0d latency %0d clocks over %0d", label, s, done - strobe,
                       limit));
    end
    $display("MEASURE latency_%s %0d clocks at data symbol %0d (limit %0d, %0d data symbols)",
             label, worst, worst_symbol, limit, desc[0].n_sym);
    return worst;
  endfunction

  task latency_point(string label, fgr_tb_cfg c, int n_sym);
    int overruns, adc_overruns;
    restart();
    cfg = c;
    desc.push_back(new_burst(cfg, fgr_pkg::MOD_QPSK, n_sym, 3000));
    build_scene(3000 + desc[0].length() + 800);
    scene.convert(rng);
    run_scenario();
    void'(check_latency(label));
    fw.read_counter(fgr_regs_pkg::REG_CNT_BUF_OVR, overruns);
    fw.read_counter(fgr_regs_pkg::REG_CNT_ADC_OVR, adc_overruns);
    if (overruns != 0 || adc_overruns != 0)
      fail($sformatf("%s: CNT_BUF_OVR %0d, CNT_ADC_OVR %0d", label, overruns, adc_overruns));
  endtask

  // A pilot in each of the first pairs of a full map, placed on the mirror where the
  // tone itself is one of the map's null tones.
  function void pilot_pairs(fgr_tb_cfg c, int pairs);
    int nn;
    nn = c.n();
    c.full_map(rng);
    for (int f = 1; f <= pairs; f++) begin
      int k;
      k = (c.kind[f] == fgr_pkg::TONE_NULL) ? nn - f : f;
      c.kind[k]  = fgr_pkg::TONE_PILOT;
      c.pilot[k] = fgr_pkg::fgr_uv_e'(rng.range(0, 3));
    end
  endfunction

  // Pattern of pilots_many at the given N.
  function void pilots_many_map(fgr_tb_cfg c);
    int nn, edge_k;
    nn     = c.n();
    edge_k = (nn * 26) / 64;
    for (int k = 0; k < 512; k++) c.kind[k] = fgr_pkg::TONE_NULL;
    for (int f = 1; f <= edge_k; f++) begin
      c.kind[f]      = (f % 3 == 1) ? fgr_pkg::TONE_PILOT : fgr_pkg::TONE_DATA;
      c.kind[nn - f] = (f % 7 == 3) ? fgr_pkg::TONE_PILOT : fgr_pkg::TONE_DATA;
      c.pilot[f]      = fgr_pkg::fgr_uv_e'(rng.range(0, 3));
      c.pilot[nn - f] = fgr_pkg::fgr_uv_e'(rng.range(0, 3));
    end
  endfunction

  function int pilot_entries(fgr_tb_cfg c);
    int count, nn;
    nn    = c.n();
    count = 0;
    if (c.kind[0] == fgr_pkg::TONE_PILOT) count++;
    if (c.kind[nn / 2] == fgr_pkg::TONE_PILOT) count++;
    for (int f = 1; f < nn / 2; f++)
      if (c.kind[f] == fgr_pkg::TONE_PILOT || c.kind[nn - f] == fgr_pkg::TONE_PILOT) count++;
    return count;
  endfunction

  // Every N of the build at cp = 8 and N/4, on one chain and on every chain, full map,
  // then a long burst at the largest N and maps with many pilot entries at N = 64.
  // +sweep_syms sets the data symbols of each point (3), +long_syms those of the long
  // burst (16) and +sweep_log2 keeps the numerology points of one N only.
  task test_latency_sweep();
    int        n_sym, long_syms, only_log2;
    int        masks[$];
    int        pairs[3] = '{24, 25, 31};
    fgr_tb_cfg c;
    if (!$value$plusargs("sweep_syms=%d", n_sym)) n_sym = 3;
    if (!$value$plusargs("long_syms=%d", long_syms)) long_syms = 16;
    if (!$value$plusargs("sweep_log2=%d", only_log2)) only_log2 = 0;
    masks.push_back(1);
    if (all_chains() != 1) masks.push_back(all_chains());

    // NUMEROLOGY POINTS
    for (int l = 6; l <= fft_log2_max; l++) begin
      if (only_log2 != 0 && l != only_log2) continue;
      foreach (masks[m]) begin
        for (int wide = 0; wide < 2; wide++) begin
          int cp;
          cp = wide ? (1 << l) / 4 : 8;
          c  = new_cfg(l, cp, masks[m]);
          c.full_map(rng);
          latency_point($sformatf("n%0d_cp%0d_mask%0h", 1 << l, cp, masks[m]), c, n_sym);
        end
      end
    end
    if (only_log2 != 0) return;

    // LONG BURST
    c = new_cfg(fft_log2_max, 8, all_chains());
    c.full_map(rng);
    latency_point($sformatf("long_n%0d_cp8", c.n()), c, long_syms);

    // MANY PILOT ENTRIES
    c = new_cfg(6, 8, all_chains());
    pilots_many_map(c);
    $display("latency_sweep: pilots_many map at N 64, %0d pilot entries", pilot_entries(c));
    latency_point($sformatf("pilots%0d_many", pilot_entries(c)), c, n_sym);
    foreach (pairs[i]) begin
      c = new_cfg(6, 8, all_chains());
      pilot_pairs(c, pairs[i]);
      if (pilot_entries(c) != pairs[i])
        fail($sformatf("map holds %0d pilot entries, %0d wanted", pilot_entries(c), pairs[i]));
      latency_point($sformatf("pilots%0d", pairs[i]), c, n_sym);
    end
  endtask

  // TWO BURSTS AT THE LARGEST N
  // B starts 24 samples after A with the shortest STF, so B's first training symbol is
  // transformed and estimated while A's last data symbols are still equalized.
  task test_back_to_back_512();
    fgr_burst first, second;
    longint   first_done, mark;
    string    point;
    cfg = loop_cfg();
    cfg.stf_reps = 8;
    first  = new_burst(cfg, fgr_pkg::MOD_QAM64, 4, 3000);
    second = new_burst(cfg, fgr_pkg::MOD_QAM16, 4, 3000 + first.length() + 24);
    first.cfo_hz  = 40.0e3;
    second.cfo_hz = -70.0e3;
    second.window_start = second.start - 60;
    second.window_len   = 120;
    desc.push_back(first);
    desc.push_back(second);
    build_scene(second.start + second.length() + 800);
    draw_imbalance();
    scene.convert(rng);
    $display("back_to_back_512: N %0d, cp %0d, chain mask %0h", cfg.n(), cfg.cp, cfg.chain_mask);
    show_scene();
    predict();
    configure();
    start_adc();
    fork
      begin
        wait (sb.records_seen >= 1);
        first_done = sys.cycle;
      end
    join_none
    wait_done(4 * longint'(scene.length) + 20000);
    require(0, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    require(1, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);

    // The overlap is part of the case, so a scenario that loses it fails. With one chain
    // A's last LLR comes out before B's first training body is sampled, so the small
    // build can only overlap A's last data pass with B's STF.
    if (num_chains > 1) begin
      point = "first training body end";
      mark  = adc_start_cycle + 1 + 4 * longint'(second.ltf_body() + cfg.n() - 1);
    end else begin
      point = "first STF sample";
      mark  = adc_start_cycle + 1 + 4 * longint'(second.start);
    end
    $display("MEASURE back_to_back_overlap %0d clocks from the strobe of B's %s to A's record",
             first_done - mark, point);
    if (sb.records_seen >= 1 && first_done <= mark)
      fail($sformatf("A's record came before B's %s was sampled", point));
  endtask

  // TONE MAP ACROSS RESET
  // Both banks hold tone maps when reset comes in mid-burst. TMAP must read 0 from the
  // first clock after reset, a burst posted before any commit runs with the reset bank,
  // and after a later swap the other bank reads 0 as well.
  task test_reset_tables();
    fgr_tb_cfg   other, reset_bank, legal;
    fgr_burst    early, late;
    logic [31:0] word;
    logic [31:0] reset_word[fgr_regs_pkg::CFG_WORDS];
    int          probe, wrong, wait_clocks;
    cfg   = new_cfg(6, 16, 1);
    other = new_cfg(6, 16, 1);
    other.full_map(rng);
    probe = 5;

    desc.push_back(new_burst(cfg, fgr_pkg::MOD_QAM16, 20, 3000));
    build_scene(5200);
    scene.convert(rng);
    wait_clocks = rng.range(3, 40);

    // +cold=1 leaves out the traffic before the reset, with the same draws, to tell the
    // effects of the reset and of the reset bank apart.
    if (!$test$plusargs("cold=1")) begin
      predict();
      configure();
      start_adc();

      // SECOND BANK, COMMITTED WITH NO POST
      fw.load_bank(other);
      fw.commit();

      // RESET WHILE LLRS FLOW
      wait (axis_vif.tvalid === 1'b1);
      repeat (wait_clocks) @(posedge sys.clk);
    end
    adc.stop();
    sink.in_reset = 1;
    sys.rst_n <= 1'b0;
    apb.idle();
    repeat (2) @(posedge sys.clk);
    adc.idle();
    sb.exp_q.delete();
    sb.llr_pos = 0;
    sb.rec_pos = 0;
    repeat (10) @(posedge sys.clk);

    // TMAP READ IN THE FIRST CLOCK AFTER RESET
    apb_vif.psel    <= 1'b1;
    apb_vif.penable <= 1'b0;
    apb_vif.pwrite  <= 1'b0;
    apb_vif.paddr   <= fgr_regs_pkg::REG_TMAP0 + 12'(4 * probe);
    @(posedge sys.clk);
    sys.rst_n       <= 1'b1;
    apb_vif.penable <= 1'b1;
    sink.in_reset = 0;
    @(posedge sys.clk);
    word = apb_vif.prdata;
    if (apb_vif.pready !== 1'b1) fail("no PREADY in the first clock after reset");
    else if (word !== 32'h0) fail($sformatf("TMAP(%0d) reads 0x%08h in the first clock after reset", probe, word));
    apb.idle();
    @(posedge sys.clk);

    // RESET BANK
    reset_bank = new();
    reset_bank.cfg_words(reset_word);
    for (int i = 0; i < fgr_regs_pkg::CFG_WORDS; i++) begin
      apb.read(fgr_regs_pkg::REG_CFG0 + 12'(4 * i), word);
      if (word !== reset_word[i]) fail($sformatf("CFG%0d reads 0x%08h after reset", i, word));
    end
    wrong = 0;
    for (int k = 0; k < (1 << fft_log2_max); k++) begin
      apb.read(fgr_regs_pkg::REG_TMAP0 + 12'(4 * k), word);
      if (word !== 32'h0) begin
        if (wrong < 4) $display("reset_tables: TMAP(%0d) reads 0x%08h after reset", k, word);
        wrong++;
      end
    end
    if (wrong != 0) fail($sformatf("%0d TMAP words not 0 after reset", wrong));

    // POST BEFORE ANY COMMIT, THEN A COMMITTED BANK
    // The first burst is sent with a real map and received with the reset bank, whose
    // template and tone map are zero. The model decides its outcome.
    desc.delete();
    expects.delete();
    sb.got_q.delete();
    sb.records_seen = 0;
    legal  = new_cfg(6, 16, 1);
    early  = new_burst(legal, fgr_pkg::MOD_QPSK, 4, 3000);
    // The second burst waits out 2·W sample times of the reset watchdog, the bound in
    // which the first must end whatever its acquisition does.
    late   = new_burst(legal, fgr_pkg::MOD_QPSK, 4,
                       3000 + early.length() + 32 * reset_bank.watchdog + 1500);
    early.window_len = 400;
    desc.push_back(early);
    desc.push_back(late);
    build_scene(late.start + late.length() + 800);
    scene.convert(rng);
    early.cfg = reset_bank;
    cfg        = reset_bank;
    predict();
    fw.post(early);
    fw.load_bank(legal);
    fw.commit();
    fw.post(late);
    start_strobes();
    wait_done(4 * longint'(scene.length) + 20000);
    require(1, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    if (sb.got_q.size() > 0)
      $display("MEASURE reset_tables_first %s cause %s, noise %04h (posted before any commit)",
               sb.got_q[0].status.name(), sb.got_q[0].cause.name(), sb.got_q[0].noise[0]);

    // BANK 0 AFTER THE SWAP
    fw.read_status(word);
    if (word[fgr_regs_pkg::STATUS_COMMIT_PEND] || word[fgr_regs_pkg::STATUS_BANK] !== 1'b1)
      fail($sformatf("STATUS 0x%08h after the swap, bank 1 expected", word));
    wrong = 0;
    for (int k = 0; k < (1 << fft_log2_max); k++) begin
      apb.read(fgr_regs_pkg::REG_TMAP0 + 12'(4 * k), word);
      if (word !== 32'h0) begin
        if (wrong < 4) $display("reset_tables: bank 0 TMAP(%0d) reads 0x%08h", k, word);
        wrong++;
      end
    end
    if (wrong != 0) fail($sformatf("%0d TMAP words of bank 0 not 0 after reset and swap", wrong));
  endtask

  // With seed 3 the model finds timing on the reset template, so est reads the reset map.
  task test_reset_tables_seed(int fixed_seed);
    seed     = fixed_seed;
    rng      = new(longint'(fixed_seed));
    sink.rng = rng;
    test_reset_tables();
  endtask

  // COMMIT CHECK BELOW N
  // The tone-map counts of the commit check and the data-tone count must cover tones 0 to
  // N-1 of the bank's own fft_log2, also when fft_log2 changes after the tone-map writes.
  task write_cfg(fgr_tb_cfg c);
    logic [31:0] word[fgr_regs_pkg::CFG_WORDS];
    c.cfg_words(word);
    for (int i = 0; i < fgr_regs_pkg::CFG_WORDS; i++)
      apb.write(fgr_regs_pkg::REG_CFG0 + 12'(4 * i), word[i]);
    for (int w = 0; w < 4; w++) apb.write(fgr_regs_pkg::REG_TEMPLATE0 + 12'(4 * w), c.template_word(w));
  endtask

  task write_tone(int k, fgr_pkg::fgr_tone_e kind, fgr_tb_cfg c);
    logic [31:0] word;
    word = c.tmap_word(k);
    word[fgr_regs_pkg::TMAP_KIND_LSB+:2] = kind;
    apb.write(fgr_regs_pkg::REG_TMAP0 + 12'(4 * k), word);
  endtask

  task expect_refusals(int count, string why);
    int          refused;
    logic [31:0] irq;
    fw.read_counter(fgr_regs_pkg::REG_CNT_REFUSED, refused);
    apb.read(fgr_regs_pkg::REG_IRQ_STATUS, irq);
    if (refused != count) fail($sformatf("%s: CNT_REFUSED %0d, expected %0d", why, refused, count));
    if (irq[fgr_regs_pkg::IRQ_REFUSED] !== 1'b1) fail($sformatf("%s: refused interrupt not set", why));
    apb.write(fgr_regs_pkg::REG_IRQ_STATUS, 32'(1) << fgr_regs_pkg::IRQ_REFUSED);
  endtask

  task test_commit_below_n();
    fgr_tb_cfg   three, stale;
    fgr_burst    first, second;
    int          nulls[4] = '{0, 10, 20, 32};
    int          top;
    top = 1 << fft_log2_max;

    // BANKS AS RECEIVED
    // Bank 1: N = 64 with four null tones (0, 10, 20, 32). Bank 0: the default map at
    // N = 64 with every tone from 64 up left as data from an N = 128 map.
    three = new_cfg(6, 16, all_chains());
    for (int k = 0; k < 512; k++) three.kind[k] = (k < 64) ? fgr_pkg::TONE_DATA : fgr_pkg::TONE_NULL;
    foreach (nulls[i]) three.kind[nulls[i]] = fgr_pkg::TONE_NULL;
    three.kind[7]  = fgr_pkg::TONE_PILOT;
    three.kind[57] = fgr_pkg::TONE_PILOT;
    stale = new_cfg(6, 16, all_chains());
    for (int k = 64; k < top; k++) stale.kind[k] = fgr_pkg::TONE_DATA;
    first  = new_burst(three, fgr_pkg::MOD_QPSK, 4, 3000);
    second = new_burst(stale, fgr_pkg::MOD_QAM16, 12, first.start + first.length() + 3000);
    desc.push_back(first);
    desc.push_back(second);
    build_scene(second.start + second.length() + 800);
    scene.convert(rng);
    cfg = new();
    predict();
    cfg = three;
    $display("commit_below_n: %0d data tones below 64, %0d stale data tones above", stale.data_tones(),
             top - 64);

    // THREE NULL TONES BELOW N AFTER A CHANGE OF FFT_LOG2
    three.fft_log2 = fft_log2_max;
    write_cfg(three);
    for (int k = 0; k < 64; k++) write_tone(k, (k == 20) ? fgr_pkg::TONE_DATA : three.kind[k], three);
    three.fft_log2 = 6;
    write_cfg(three);
    fw.commit(1);
    expect_refusals(1, "three null tones below N");

    // FOURTH NULL TONE
    write_tone(20, fgr_pkg::TONE_NULL, three);
    fw.commit(0);
    fw.post(first);
    start_adc();

    // NO DATA TONE BELOW N, DATA AT 64 AND UP
    stale.fft_log2 = 7;
    write_cfg(stale);
    for (int k = 0; k < 64; k++) write_tone(k, fgr_pkg::TONE_NULL, stale);
    for (int k = 64; k < top; k++) write_tone(k, fgr_pkg::TONE_DATA, stale);
    stale.fft_log2 = 6;
    write_cfg(stale);
    fw.commit(1);
    expect_refusals(2, "no data tone below N");

    // LEGAL MAP BELOW N, STALE DATA ABOVE
    for (int k = 0; k < 64; k++) write_tone(k, stale.kind[k], stale);
    fw.commit(0);
    fw.post(second);
    if (longint'(second.window_start) <= adc.next_sample + 16)
      fail("second descriptor posted after its window opened");
    wait_done(4 * longint'(scene.length) + 20000);
    require(0, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    require(1, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
  endtask

  // REVIEW OF THE HOLD, LOSS AND SEARCH CHANGES

  // Floor of chain 0 as CHAIN_NF shows it when sample time n reaches the ADC.
  task floor_at(int n, output int floor_value);
    logic [31:0] word;
    while (sys.cycle < adc_start_cycle + 4 * longint'(n)) @(posedge sys.clk);
    apb.read(fgr_regs_pkg::REG_CHAIN_NF0, word);
    floor_value = int'(word[15:0]);
  endtask

  // A burst of about 14,700 sample times lifts det's floors to its own level, because they
  // rise again once det is back in search. B follows 8 samples after A's last sample, 1 dB
  // stronger, and its loss threshold comes from those floors. Both stay below 150 steps rms,
  // where CHAIN_NF would saturate at 65535 and cap the threshold.
  task test_loss_after_long();
    fgr_burst first, second;
    int       floor_before, floor_after;
    cfg    = new_cfg(6, 16, all_chains());
    first  = new_burst(cfg, fgr_pkg::MOD_QPSK, 180, 3000);
    second = new_burst(cfg, fgr_pkg::MOD_QAM16, 4, 3000 + first.length() + 8);
    first.rms           = 120.0;
    second.rms          = 135.0;
    second.window_start = second.start - 60;
    second.window_len   = 120;
    desc.push_back(first);
    desc.push_back(second);
    build_scene(second.start + second.length() + 800);
    scene.convert(rng);
    show_scene();
    predict();
    configure();
    start_adc();
    floor_at(first.start - 50, floor_before);
    floor_at(second.start, floor_after);
    $display("MEASURE loss_after_long_floor chain 0 floor %0d before A, %0d at B's first sample",
             floor_before, floor_after);
    wait_done(4 * longint'(scene.length) + 20000);
    require(0, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    require(1, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
  endtask

  // An AGC step 12 samples into the STF blanks 16 samples, so det triggers about 50 samples
  // into it and places the start about 18 samples late. The body of training symbol 0 then
  // lies before the first start of the search window (E - 24 + min(cp, 16)).
  task test_gain_step_stf();
    fgr_burst b;
    int       step_at;
    cfg = new_cfg(6, 16, all_chains());
    b   = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, 3000);
    desc.push_back(b);
    build_scene(b.start + b.length() + 800);
    step_at = b.start + 12;
    for (int c = 0; c < num_chains; c++) scene.gain_step_by(c, step_at, -3);
    scene.convert(rng);
    show_scene();
    $display("gain_step_stf: STF at %0d, step at %0d, training body at %0d", b.start, step_at,
             b.ltf_body());
    run_scenario();
    require(0, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
  endtask

  // chain_mask grows from chain 0 to every chain at a bank swap. fe updates the DC estimate
  // and its snapshots on enabled beats only, so a burst held soon after the swap restores the
  // new chains' estimates from before they were enabled and keeps them for the whole burst.
  // The same burst 3,000 samples later must give the same EVM within 1 dB.
  task test_dc_mask_swap();
    fgr_tb_cfg   bank[2];
    fgr_burst    burst[3];
    logic [31:0] status, word;
    real         evm_db[3];
    bit          bank_seen;
    if (num_chains == 1) begin
      fail("dc_mask_swap needs more than one chain");
      return;
    end
    cfg     = new_cfg(6, 16, 1);
    bank[0] = cfg;
    bank[1] = cfg.copy();
    bank[1].chain_mask = all_chains();
    burst[0] = new_burst(bank[0], fgr_pkg::MOD_QPSK, 4, 3000);
    burst[1] = new_burst(bank[1], fgr_pkg::MOD_QPSK, 6, burst[0].start + burst[0].length() + 600);
    burst[2] = new_burst(bank[1], fgr_pkg::MOD_QPSK, 6, burst[1].start + burst[1].length() + 3000);
    burst[1].cfo_hz = 100.0e3;
    burst[2].cfo_hz = 100.0e3;
    foreach (burst[i]) desc.push_back(burst[i]);
    build_scene(burst[2].start + burst[2].length() + 1000);
    for (int c = 0; c < num_chains; c++) begin
      scene.dc_re[c] = 150.0;
      scene.dc_im[c] = -110.0;
    end
    scene.convert(rng);
    show_scene();
    predict();

    // FIRST BANK, SECOND BANK BEHIND BURST 0
    fw.check_id();
    fw.load_bank(bank[0]);
    fw.commit();
    fw.post(burst[0]);
    for (int poll = 0; poll < 2000; poll++) begin
      fw.read_status(status);
      if (!status[fgr_regs_pkg::STATUS_COMMIT_PEND]) break;
    end
    if (status[fgr_regs_pkg::STATUS_COMMIT_PEND]) fail("first bank not swapped in");
    bank_seen = status[fgr_regs_pkg::STATUS_BANK];
    fw.load_bank(bank[1]);
    fw.commit();
    fw.post(burst[1]);
    fw.post(burst[2]);
    start_adc_now();
    for (int poll = 0; poll < 100000; poll++) begin
      fw.read_status(status);
      if (status[fgr_regs_pkg::STATUS_BANK] != bank_seen) break;
    end
    apb.read(fgr_regs_pkg::REG_SAMPLE_CNT, word);
    $display("dc_mask_swap: swap by sample time %0d, burst 1 STF at %0d", word, burst[1].start);
    if (status[fgr_regs_pkg::STATUS_BANK] == bank_seen) fail("second bank not swapped in");

    wait_done(4 * longint'(scene.length) + 40000);
    foreach (burst[i]) require(i, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    if (sb.got_q.size() < 3) return;
    foreach (evm_db[i]) evm_db[i] = fgr_math::db10(real'(sb.got_q[i].evm) / 65536.0 + 1.0e-12);
    $display("MEASURE dc_mask_swap_evm %0.1f dB after the swap, %0.1f dB 3,000 samples later",
             evm_db[1], evm_db[2]);
    if (evm_db[1] > evm_db[2] + 1.0)
      fail($sformatf("EVM after the swap %0.1f dB against %0.1f dB", evm_db[1], evm_db[2]));
  endtask

  // Latency at N = 64, cp = 8 on every chain with the AGC step of gain_step_stf. Window 0
  // waits for the end of the search, so the latency grows by four clocks for every sample
  // that det places the start late.
  task test_latency_gain_step();
    fgr_burst b;
    int       step_at;
    cfg = new_cfg(6, 8, all_chains());
    cfg.full_map(rng);
    b = new_burst(cfg, fgr_pkg::MOD_QPSK, 3, 3000);
    desc.push_back(b);
    build_scene(b.start + b.length() + 800);
    step_at = b.start + 12;
    for (int c = 0; c < num_chains; c++) scene.gain_step_by(c, step_at, -3);
    scene.convert(rng);
    show_scene();
    run_scenario();
    require(0, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    void'(check_latency("gain_step"));
  endtask

  // An RF DC offset ahead of the AGC gain. Burst 0 is received at the first gain, and an AGC
  // step of -6 dB comes 8 samples before the STF of burst 1. The hold restores the estimate
  // from 65 to 128 samples before its start, which is the offset at the old gain. Burst 1
  // must give the EVM of burst 0 within 1 dB. The control burst comes first, so that the
  // blind corrector's moments have not yet seen the offset error when it is received.
  task test_dc_agc_step();
    fgr_burst burst[2];
    int       step_at;
    real      evm_db[2];
    cfg      = new_cfg(6, 16, all_chains());
    burst[0] = new_burst(cfg, fgr_pkg::MOD_QPSK, 6, 3000);
    burst[1] = new_burst(cfg, fgr_pkg::MOD_QPSK, 6, burst[0].start + burst[0].length() + 3000);
    foreach (burst[i]) begin
      burst[i].cfo_hz = 100.0e3;
      desc.push_back(burst[i]);
    end
    build_scene(burst[1].start + burst[1].length() + 800);
    step_at = burst[1].start - 8;
    for (int c = 0; c < num_chains; c++) begin
      foreach (scene.sig_re[c][n]) begin
        scene.sig_re[c][n] += 120.0;
        scene.sig_im[c][n] -= 90.0;
      end
      scene.gain_step_by(c, step_at, -6);
    end
    scene.convert(rng);
    show_scene();
    $display("dc_agc_step: STF at %0d, step at %0d", burst[1].start, step_at);
    run_scenario();
    foreach (burst[i]) require(i, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
    if (sb.got_q.size() < 2) return;
    foreach (evm_db[i]) evm_db[i] = fgr_math::db10(real'(sb.got_q[i].evm) / 65536.0 + 1.0e-12);
    $display("MEASURE dc_agc_step_evm %0.1f dB before the step, %0.1f dB after it", evm_db[0],
             evm_db[1]);
    if (evm_db[1] > evm_db[0] + 1.0)
      fail($sformatf("EVM after the AGC step %0.1f dB against %0.1f dB", evm_db[1], evm_db[0]));
  endtask

  // The AGC raises the gain by 12 dB 600 samples before the burst, and the transmitter stops
  // after three of its eight data symbols. det's floors rise by at most 3/4096 per sample, so
  // the loss threshold taken at the qualification still follows the noise at the old gain.
  task test_loss_after_gain_up();
    fgr_burst  b;
    fgr_record got;
    int        lost_from, step_at;
    cfg       = new_cfg(6, 16, all_chains());
    b         = new_burst(cfg, fgr_pkg::MOD_QAM16, 8, 3000);
    lost_from = 3;
    b.cut     = 16 * cfg.stf_reps + (b.n_train + lost_from) * (cfg.n() + cfg.cp);
    desc.push_back(b);
    build_scene(b.start + b.length() + 800);
    step_at = b.start - 600;
    for (int c = 0; c < num_chains; c++) begin
      scene.gain_step(c, 0, scene.agc_code0 - 12);
      scene.gain_step(c, step_at, scene.agc_code0);
    end
    scene.convert(rng);
    show_scene();
    run_scenario();
    require(0, fgr_pkg::ST_TRUNCATED, fgr_pkg::CAUSE_LOST);
    if (sb.got_q.size() > 0) begin
      got = sb.got_q[0];
      $display("MEASURE loss_after_gain_up %s with %0d of %0d symbols delivered, %0d sent",
               got.status.name(), got.delivered, b.n_sym, lost_from);
    end
  endtask
