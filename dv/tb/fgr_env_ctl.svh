  // CONTROL TESTS

  task test_burst_rand_seed(int fixed_seed);
    seed     = fixed_seed;
    rng      = new(longint'(fixed_seed));
    sink.rng = rng;
    test_burst_rand();
  endtask

  // Sequencer state of the head from STATUS, with the clock of the access phase.
  task read_seq(output int state, output longint clock);
    logic [31:0] status;
    fw.read_status(status);
    state = int'(status[fgr_regs_pkg::STATUS_SEQ_LSB+:fgr_regs_pkg::STATUS_SEQ_W]);
    clock = sys.cycle;
  endtask

  // Polls STATUS until the sequencer shows one of the states in the mask (bit per state).
  // seen is the clock of the first read that shows it (-1 after limit clocks), prior the
  // clock of the read ahead of it. idle_read keeps the clock of the first read on the way
  // that shows IDLE.
  longint idle_read;

  task wait_seq(int states, longint limit, output longint seen, output longint prior);
    int     now;
    longint clock;
    longint start;
    start     = sys.cycle;
    seen      = -1;
    prior     = sys.cycle;
    idle_read = -1;
    while (sys.cycle - start < limit) begin
      read_seq(now, clock);
      if (now == fgr_regs_pkg::SEQ_IDLE && idle_read < 0) idle_read = clock;
      if (states[now]) begin
        seen = clock;
        return;
      end
      prior = clock;
    end
  endtask

  // Same as start_adc, for a test that leaves a commit pending behind queued descriptors.
  task start_adc_now();
    int gap;
    if (!$value$plusargs("adc_gap=%d", gap)) gap = 64;
    repeat (gap) @(posedge sys.clk);
    adc.scene       = scene;
    adc.next_sample = 0;
    adc_start_cycle = sys.cycle + 1;
    fork
      adc.play();
    join_none
  endtask

  // SAMPLE_CNT in the clock of a CTRL write, as in test_abort_mid.
  function longint counter_at(longint clock);
    return (clock - adc_start_cycle - 13 - longint'(num_chains)) / 4;
  endfunction

  // A record ended by a CTRL write in mid-burst: whole symbols of the model's stream, the
  // sample index within two of the counter at the write.
  function void expect_aborted(int index, fgr_pkg::fgr_cause_e cause, longint clock);
    expects[index].delivered_free   = 1;
    expects[index].tones_per_symbol = desc[index].cfg.data_tones();
    expects[index].bits_per_tone    = fgr_pkg::bits_per_tone(desc[index].mod);
    expects[index].sidx_tol         = 2;
    expects[index].rec.status       = fgr_pkg::ST_ABORTED;
    expects[index].rec.cause        = cause;
    expects[index].rec.sidx         = counter_at(clock);
    expects[index].rec.mod          = int'(desc[index].mod);
    expects[index].rec.n_train      = desc[index].n_train;
  endfunction

  // Reset while the sink stalls a burst. In the first clock after reset an APB write has its
  // access phase, chain 0 strobes sample 0 and TREADY changes, and TREADY keeps toggling
  // through a whole burst.
  task test_reset_backpressure();
    logic [31:0] word;
    cfg = new_cfg(6, 16, 1);
    desc.push_back(new_burst(cfg, fgr_pkg::MOD_QAM16, 20, 3000));
    build_scene(5200);
    scene.convert(rng);
    sink.ready_prob = 0.3;
    predict();
    configure();
    start_adc();

    // RESET DURING A STALL
    while (sb.llr_seen < 2 * cfg.data_tones()) @(posedge sys.clk);
    while (!(axis_vif.tvalid === 1'b1 && axis_vif.tready === 1'b0)) @(posedge sys.clk);
    $display("reset_backpressure: reset after %0d LLR beats, with a beat stalled", sb.llr_seen);
    adc.stop();
    sink.in_reset = 1;
    sink.toggle   = 1;
    sys.rst_n <= 1'b0;
    apb.idle();
    repeat (2) @(posedge sys.clk);
    adc.idle();
    sb.exp_q.delete();
    sb.llr_pos = 0;
    sb.rec_pos = 0;
    repeat (10) @(posedge sys.clk);

    // FIRST CLOCK AFTER RESET
    desc.delete();
    expects.delete();
    desc.push_back(new_burst(cfg, fgr_pkg::MOD_QAM16, 6, 3000));
    build_scene(4600);
    scene.convert(rng);
    apb_vif.psel    <= 1'b1;
    apb_vif.penable <= 1'b0;
    apb_vif.pwrite  <= 1'b1;
    apb_vif.paddr   <= fgr_regs_pkg::REG_IRQ_ENABLE;
    apb_vif.pwdata  <= 32'h41;
    apb_vif.pstrb   <= 4'hF;
    @(posedge sys.clk);
    sys.rst_n       <= 1'b1;
    apb_vif.penable <= 1'b1;
    adc.scene       = scene;
    adc.next_sample = 0;
    adc_start_cycle = sys.cycle + 1;
    fork
      adc.play();
    join_none
    sink.in_reset = 0;
    @(posedge sys.clk);
    if (apb_vif.pready !== 1'b1 || apb_vif.pslverr !== 1'b0)
      fail($sformatf("write in the first clock after reset: PREADY %b PSLVERR %b", apb_vif.pready,
                     apb_vif.pslverr));
    apb.idle();
    @(posedge sys.clk);
    apb.read(fgr_regs_pkg::REG_IRQ_ENABLE, word);
    if (word !== 32'h41) fail($sformatf("IRQ_ENABLE reads 0x%08h after its write at reset end", word));

    // BURST UNDER TOGGLING TREADY
    // Chain 0 and the reset detector settings are all the bank changes before the burst,
    // so the swap time does not change what the model predicts.
    predict();
    configure();
    wait_done(4 * longint'(scene.length) + 40000);
    if (sys.irq !== 1'b1) fail("no interrupt after the record with the record interrupt enabled");
  endtask

  // DR-6: two descriptors queued with one bank, a commit of another numerology and tone map
  // behind them, then two more. The first two must run with the bank they were posted with.
  task test_commit_queued();
    fgr_tb_cfg   next_cfg;
    fgr_burst    burst[4];
    logic [31:0] status;
    bit          bank_first;
    cfg = new_cfg(6, 16, all_chains());
    next_cfg = cfg.copy();
    next_cfg.fft_log2 = fft_log2_max;
    next_cfg.cp       = 32;
    next_cfg.default_map(rng);

    // TWO BACK-TO-BACK PAIRS
    burst[0] = new_burst(cfg, fgr_pkg::MOD_QAM16, 4, 3000);
    burst[1] = new_burst(cfg, fgr_pkg::MOD_QAM64, 4, 3000 + burst[0].length() + 24);
    burst[2] = new_burst(next_cfg, fgr_pkg::MOD_QAM16, 3, burst[1].start + burst[1].length() + 2500);
    burst[3] = new_burst(next_cfg, fgr_pkg::MOD_QPSK, 3, burst[2].start + burst[2].length() + 24);
    for (int i = 1; i < 4; i += 2) begin
      burst[i].window_start = burst[i].start - 60;
      burst[i].window_len   = 120;
    end
    foreach (burst[i]) desc.push_back(burst[i]);
    build_scene(burst[3].start + burst[3].length() + 1000);
    scene.convert(rng);
    predict();
    $display("commit_queued: N %0d then N %0d, bursts at %0d %0d %0d %0d", cfg.n(), next_cfg.n(),
             burst[0].start, burst[1].start, burst[2].start, burst[3].start);

    // FIRST BANK
    fw.check_id();
    fw.load_bank(cfg);
    fw.commit();
    fw.post(burst[0]);
    fw.post(burst[1]);
    for (int poll = 0; poll < 2000; poll++) begin
      fw.read_status(status);
      if (!status[fgr_regs_pkg::STATUS_COMMIT_PEND]) break;
    end
    if (status[fgr_regs_pkg::STATUS_COMMIT_PEND]) fail("first bank not swapped in");
    bank_first = status[fgr_regs_pkg::STATUS_BANK];

    // SECOND BANK BEHIND THE QUEUE
    fw.load_bank(next_cfg);
    fw.commit();
    fw.post(burst[2]);
    fw.post(burst[3]);
    fw.read_status(status);
    if (!status[fgr_regs_pkg::STATUS_COMMIT_PEND])
      fail("commit not pending with earlier descriptors queued");

    start_adc_now();
    wait_done(4 * longint'(scene.length) + 40000);
    fw.read_status(status);
    if (status[fgr_regs_pkg::STATUS_COMMIT_PEND] || status[fgr_regs_pkg::STATUS_BANK] == bank_first)
      fail($sformatf("STATUS 0x%08h after the run: the second bank is not active", status));
    foreach (burst[i]) require(i, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
  endtask

  // Samples from an abort, a flush, a front watchdog expiry or a signal loss to STATUS
  // showing the head back in SEARCH (or waiting for its window), polled over APB. In the first bank W is 64 sample times, so
  // every acquisition expires before its timing point unless an abort or a flush ends it
  // first. The second bank has the reset watchdog, so that a burst can run and lose its
  // signal.
  task test_abort_to_search();
    fgr_burst  burst[8];
    fgr_tb_cfg relaxed;
    longint    worst, seen, prior, acq_seen, acq_prior, event_clock, period;
    longint    abort_sample, flush_sample;
    cfg = new_cfg(6, 16, all_chains());
    cfg.stf_reps = 8;
    cfg.watchdog = 4;
    period = 16 * longint'(cfg.watchdog);
    relaxed = cfg.copy();
    relaxed.watchdog = 1024;

    // DESCRIPTORS
    burst[0] = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, 3000);
    burst[1] = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, 3100);
    burst[1].present      = 0;
    burst[1].window_start = 3050;
    burst[1].window_len   = 1000;
    burst[2] = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, 5000);
    burst[2].window_len   = 600;
    burst[3] = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, 7000);
    burst[4] = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, 7600);
    burst[4].present      = 0;
    burst[5] = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, 7150);
    burst[5].present      = 0;
    burst[5].window_len   = 1000;
    burst[6] = new_burst(relaxed, fgr_pkg::MOD_QPSK, 8, 8800);
    burst[6].cut = 16 * cfg.stf_reps + (burst[6].n_train + 3) * (cfg.n() + cfg.cp);
    burst[7] = new_burst(relaxed, fgr_pkg::MOD_QPSK, 4, 10000);
    burst[7].present      = 0;
    burst[7].window_start = 9000;
    burst[7].window_len   = 2000;
    foreach (burst[i]) desc.push_back(burst[i]);
    build_scene(11200);
    scene.convert(rng);

    // FIRMWARE EVENTS FROM THE MODEL
    // The abort and the flush come eight sample times after the model's qualification of
    // their burst, so the model knows them as well. Each placement takes a model run with
    // the events decided so far.
    abort_sample = probe_qualification(0, -1, -1);
    flush_sample = probe_qualification(3, abort_sample, -1);
    model = new(num_chains, fft_log2_max);
    model.abort_at   = abort_sample;
    model.flush_at   = flush_sample;
    for (int i = 5; i < 8; i++) model.post_at[i] = flush_sample + 1;
    model.predict(cfg, desc, scene, expects);
    foreach (expects[i]) sb.add(expects[i]);
    $display("abort_to_search: abort at sample time %0d, flush at %0d", abort_sample, flush_sample);
    fw.check_id();
    fw.load_bank(cfg);
    fw.commit();
    for (int i = 0; i < 5; i++) fw.post(burst[i]);
    start_adc();
    worst = -1;

    // ABORT IN ACQUISITION
    ctrl_at(abort_sample, fgr_regs_pkg::CTRL_ABORT, event_clock);
    expect_aborted(0, fgr_pkg::CAUSE_FW_ABORT, event_clock);
    wait_seq(1 << fgr_regs_pkg::SEQ_SEARCH, 4 * 1000, seen, prior);
    note_search("abort", event_clock, seen, worst);

    // WATCHDOG IN ACQUISITION
    // The expiry is placed W after the last read that did not show ACQ, which can only
    // lengthen the figure.
    wait_seq(1 << fgr_regs_pkg::SEQ_ACQ, 4 * 3000, acq_seen, acq_prior);
    if (idle_read >= 0)
      fail($sformatf("timeout: STATUS.seq reads IDLE at clock %0d with a descriptor waiting",
                     idle_read));
    if (acq_seen < 0) begin
      fail("third burst never reached ACQ");
    end else begin
      wait_seq(1 << fgr_regs_pkg::SEQ_SEARCH, 4 * 1000, seen, prior);
      note_search("watchdog", acq_prior + 4 * period, seen, worst);
    end

    // FLUSH IN ACQUISITION, THEN A POST WITH ITS WINDOW OPEN
    apb.write(fgr_regs_pkg::REG_DESC0, 32'(burst[5].window_start));
    apb.write(fgr_regs_pkg::REG_DESC1, 32'(burst[5].window_len));
    apb.write(fgr_regs_pkg::REG_DESC2, burst[5].desc_word2());
    apb.write(fgr_regs_pkg::REG_DESC3, 32'(burst[5].tag));
    ctrl_at(flush_sample, fgr_regs_pkg::CTRL_FLUSH, event_clock);
    apb.write(fgr_regs_pkg::REG_PUSH, 32'h1);
    expect_aborted(3, fgr_pkg::CAUSE_FLUSH, event_clock);
    expect_aborted(4, fgr_pkg::CAUSE_FLUSH, event_clock);
    wait_seq(1 << fgr_regs_pkg::SEQ_SEARCH, 4 * 1000, seen, prior);
    note_search("flush", event_clock, seen, worst);

    // SIGNAL LOSS WITH THE NEXT WINDOW OPEN
    // The decision is placed at the end of the model's decision sample time, in the clock
    // in which SAMPLE_CNT first shows it.
    fw.load_bank(relaxed);
    fw.commit();
    fw.post(burst[6]);
    fw.post(burst[7]);
    if (model.all[6].loss_n < 0) begin
      fail("the model finds no signal loss in the seventh burst");
    end else begin
      event_clock = adc_start_cycle + 4 * model.all[6].loss_n + 13 + longint'(num_chains);
      while (sys.cycle < event_clock) @(posedge sys.clk);
      wait_seq(1 << fgr_regs_pkg::SEQ_SEARCH, 4 * 1000, seen, prior);
      note_search("signal loss", event_clock, seen, worst);
    end

    wait_done(4 * longint'(scene.length) + 20000);
    // The empty windows end TIMEOUT, with cause NO_TIMING when a detection on the tail of
    // a burst failed its timing search there, which the model predicts as well.
    require(0, fgr_pkg::ST_ABORTED, fgr_pkg::CAUSE_FW_ABORT);
    require_timeout(1);
    require(2, fgr_pkg::ST_TIMEOUT, fgr_pkg::CAUSE_NO_TIMING);
    require(3, fgr_pkg::ST_ABORTED, fgr_pkg::CAUSE_FLUSH);
    require(4, fgr_pkg::ST_ABORTED, fgr_pkg::CAUSE_FLUSH);
    require_timeout(5);
    require(6, fgr_pkg::ST_TRUNCATED, fgr_pkg::CAUSE_LOST);
    require_timeout(7);
    $display("MEASURE abort_to_search %0d samples (limit 64)", worst);
    if (worst < 0 || worst > 64) fail($sformatf("abort to search %0d samples", worst));
  endtask

  function void require_timeout(int index);
    if (index < sb.got_q.size() && sb.got_q[index].status == fgr_pkg::ST_TIMEOUT &&
        sb.got_q[index].cause == fgr_pkg::CAUSE_NO_TIMING)
      require(index, fgr_pkg::ST_TIMEOUT, fgr_pkg::CAUSE_NO_TIMING);
    else
      require(index, fgr_pkg::ST_TIMEOUT, fgr_pkg::CAUSE_NONE);
  endfunction

  // Qualification sample time of a descriptor's burst, plus eight, in a model run with the
  // firmware events given so far.
  function longint probe_qualification(int index, longint abort_sample, longint flush_sample);
    fgr_model  probe;
    fgr_expect scratch[$];
    probe = new(num_chains, fft_log2_max);
    probe.abort_at = abort_sample;
    probe.flush_at = flush_sample;
    probe.predict(cfg, desc, scene, scratch);
    return probe.all[index].qual_n + 8;
  endfunction

  // Writes CTRL in the clock in which SAMPLE_CNT first shows sample time target, after
  // checking that the head is in ACQ. Returns the clock of the access phase.
  task ctrl_at(longint target, int bit_index, output longint clock);
    int     state;
    longint read_clock;
    while (sys.cycle < adc_start_cycle + 4 * target + 13 + longint'(num_chains) - 6)
      @(posedge sys.clk);
    read_seq(state, read_clock);
    if (state != fgr_regs_pkg::SEQ_ACQ)
      fail($sformatf("head in state %0d, not ACQ, at sample time %0d", state, target));
    while (sys.cycle < adc_start_cycle + 4 * target + 13 + longint'(num_chains) - 2)
      @(posedge sys.clk);
    fw.ctrl(bit_index);
    clock = sys.cycle;
  endtask

  // One event of abort_to_search, in whole sample times rounded up. A descriptor waits
  // through every event, so STATUS.seq must never read IDLE on the way back.
  function void note_search(string what, longint event_clock, longint seen, ref longint worst);
    longint samples;
    if (idle_read >= 0)
      fail($sformatf("%s: STATUS.seq reads IDLE at clock %0d with a descriptor waiting", what,
                     idle_read));
    if (seen < 0) begin
      fail($sformatf("%s: sequencer not back in SEARCH", what));
      worst = 1 << 30;
      return;
    end
    samples = (seen - event_clock + 3) / 4;
    if (samples < 0) samples = 0;
    $display("abort_to_search: %s at clock %0d, head back at clock %0d, %0d samples", what,
             event_clock, seen, samples);
    if (samples > worst) worst = samples;
  endfunction

  // The transmitter stops at the prefix of data symbol 3 of 8. The burst must end TRUNCATED
  // with cause LOST at the first window whose energy stretch holds no signal, and the next
  // descriptor, whose window is open from the first burst's training on, must still time out
  // at its own window end.
  task test_truncated_lost();
    fgr_burst  first, second;
    fgr_record got;
    int        lost_from, tones;
    cfg = new_cfg(6, 16, all_chains());
    first = new_burst(cfg, fgr_pkg::MOD_QAM16, 8, 3000);
    lost_from = 3;
    first.cut = 16 * cfg.stf_reps + (first.n_train + lost_from) * (cfg.n() + cfg.cp);
    second = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, first.start + first.length() + 600);
    second.window_start = first.start + 16 * cfg.stf_reps + first.n_train * (cfg.n() + cfg.cp);
    second.window_len   = second.start - second.window_start + 100;
    desc.push_back(first);
    desc.push_back(second);
    build_scene(second.start + second.length() + 800);
    scene.convert(rng);
    run_scenario();
    require(0, fgr_pkg::ST_TRUNCATED, fgr_pkg::CAUSE_LOST);
    require(1, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);

    // Window lost_from - 1 ends before the cut and window lost_from + 1 starts after it.
    if (sb.got_q.size() > 0) begin
      got   = sb.got_q[0];
      tones = cfg.data_tones();
      if (got.delivered < lost_from || got.delivered > lost_from + 1)
        fail($sformatf("%0d symbols delivered before the loss, the cut allows %0d or %0d",
                       got.delivered, lost_from, lost_from + 1));
      if (got.llr_count != longint'(got.delivered) * tones * fgr_pkg::bits_per_tone(first.mod))
        fail($sformatf("LLR count %0d for %0d symbols", got.llr_count, got.delivered));
    end
  endtask

  // SAMPLE_CNT minus the sample times strobed, read in a fixed clock phase of the strobes.
  task count_offset(output longint offset);
    logic [31:0] word;
    while ((sys.cycle - adc_start_cycle) % 4 != 2) @(posedge sys.clk);
    apb.read(fgr_regs_pkg::REG_SAMPLE_CNT, word);
    offset = longint'(word) - (sys.cycle - adc_start_cycle) / 4;
  endtask

  // chain_mask changes at two bank swaps, from chain 0 to every chain and then to the even
  // chains. The record sample indexes and LLRs of the later bursts, and SAMPLE_CNT against
  // the strobes, show that no sample time is dropped at a swap. The small build has one
  // chain, so there the swaps keep the mask.
  task test_mask_swap();
    fgr_tb_cfg   bank[3];
    fgr_burst    burst[4];
    logic [31:0] status;
    longint      offset[3];
    bit          bank_seen;
    cfg = new_cfg(6, 16, 1);
    bank[0] = cfg;
    bank[1] = cfg.copy();
    bank[1].chain_mask = all_chains();
    bank[2] = cfg.copy();
    bank[2].chain_mask = all_chains() & 4'h5;

    // BURSTS
    burst[0] = new_burst(bank[0], fgr_pkg::MOD_QAM16, 4, 3000);
    burst[1] = new_burst(bank[1], fgr_pkg::MOD_QAM16, 4, burst[0].start + burst[0].length() + 2500);
    burst[2] = new_burst(bank[1], fgr_pkg::MOD_QAM64, 4, burst[1].start + burst[1].length() + 24);
    burst[2].window_start = burst[2].start - 60;
    burst[2].window_len   = 120;
    burst[3] = new_burst(bank[2], fgr_pkg::MOD_QPSK, 4, burst[2].start + burst[2].length() + 3000);
    foreach (burst[i]) desc.push_back(burst[i]);
    build_scene(burst[3].start + burst[3].length() + 1000);
    scene.convert(rng);
    predict();
    $display("mask_swap: masks %0h %0h %0h, bursts at %0d %0d %0d %0d", bank[0].chain_mask,
             bank[1].chain_mask, bank[2].chain_mask, burst[0].start, burst[1].start, burst[2].start,
             burst[3].start);

    // FIRST BANK, THEN THE SECOND BEHIND ONE DESCRIPTOR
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
    repeat (4 * 1000) @(posedge sys.clk);
    count_offset(offset[0]);

    // THIRD BANK ONCE THE SECOND IS ACTIVE
    for (int poll = 0; poll < 40000; poll++) begin
      fw.read_status(status);
      if (status[fgr_regs_pkg::STATUS_BANK] != bank_seen) break;
    end
    if (status[fgr_regs_pkg::STATUS_BANK] == bank_seen) fail("second bank not swapped in");
    count_offset(offset[1]);
    fw.load_bank(bank[2]);
    fw.commit();
    fw.post(burst[3]);
    for (int poll = 0; poll < 40000; poll++) begin
      fw.read_status(status);
      if (!status[fgr_regs_pkg::STATUS_COMMIT_PEND]) break;
    end
    if (status[fgr_regs_pkg::STATUS_COMMIT_PEND]) fail("third bank not swapped in");
    count_offset(offset[2]);

    wait_done(4 * longint'(scene.length) + 40000);
    $display("mask_swap: SAMPLE_CNT minus strobed sample times %0d, %0d, %0d", offset[0], offset[1],
             offset[2]);
    if (offset[1] != offset[0] || offset[2] != offset[0])
      fail("SAMPLE_CNT moved against the strobes at a bank swap");
    foreach (burst[i]) require(i, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
  endtask
