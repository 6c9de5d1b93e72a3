  // OUTCOMES JUDGED FROM THE SENT BITS
  // These tests do not ask the model: the outcome and the LLRs are judged against what was
  // sent, and the scoreboard checks only that the beats fit each record.

  // LLR BEATS AT THE PORT
  // Each beat with the number of records before it since port_clear.
  logic [63:0] port_beat[$];
  int          port_record[$];
  int          port_records;
  bit          port_running;

  task port_monitor();
    forever begin
      @(posedge sys.clk);
      if (axis_vif.tvalid === 1'b1 && axis_vif.tready === 1'b1) begin
        if (axis_vif.tuser !== 1'b1) begin
          port_beat.push_back(axis_vif.tdata);
          port_record.push_back(port_records);
        end else if (axis_vif.tlast === 1'b1) begin
          port_records++;
        end
      end
    end
  endtask

  function void port_clear();
    port_beat.delete();
    port_record.delete();
    port_records = 0;
    if (port_running) return;
    port_running = 1;
    fork
      port_monitor();
    join_none
  endfunction

  // LLRs of record index that are not zero, and those whose sign disagrees with the sent bit.
  function void port_signs(int index, output int nonzero, output int wrong);
    fgr_burst b;
    int       position, bpt, tones;
    b        = desc[index];
    bpt      = fgr_pkg::bits_per_tone(b.mod);
    tones    = b.cfg.data_tones();
    position = 0;
    nonzero  = 0;
    wrong    = 0;
    foreach (port_beat[i]) begin
      int k, s, first;
      if (port_record[i] != index) continue;
      s = position / tones;
      position++;
      if (s >= b.n_sym) continue;
      k     = be_tone(port_beat[i]);
      first = be_data_rank(b.cfg, k) * bpt;
      for (int j = 0; j < bpt; j++) begin
        int value;
        value = be_llr(port_beat[i], j);
        if (value == 0) continue;
        nonzero++;
        if ((value < 0) != (b.bits[s][first + j] != 0)) wrong++;
      end
    end
  endfunction

  function void expect_free();
    foreach (desc[i]) begin
      fgr_expect e;
      e = new(desc[i].tag);
      e.outcome_free     = 1;
      e.num_chains       = num_chains;
      e.tones_per_symbol = desc[i].cfg.data_tones();
      e.bits_per_tone    = fgr_pkg::bits_per_tone(desc[i].mod);
      expects.push_back(e);
      sb.add(e);
    end
    cov.sample_scenario(cfg, desc, scene, num_chains);
  endfunction

  function real record_evm_db(int index);
    return fgr_math::db10(real'(sb.got_q[index].evm) / 65536.0 + 1.0e-12);
  endfunction

  // A DONE burst must deliver every symbol with every LLR sign right, at most 1 % of its LLRs
  // zero and a record EVM below evm_limit. With timeout_allowed a TIMEOUT (no burst found)
  // passes as well.
  function void judge_burst(int index, bit timeout_allowed, real evm_limit);
    fgr_record got;
    int        nonzero, wrong, total;
    if (index >= sb.got_q.size()) begin
      fail($sformatf("record %0d missing", index));
      return;
    end
    got = sb.got_q[index];
    if (got.status == fgr_pkg::ST_TIMEOUT && timeout_allowed) begin
      $display("MEASURE %s_tag%0d TIMEOUT cause %s, no burst", test, got.tag, got.cause.name());
      return;
    end
    if (got.status != fgr_pkg::ST_DONE) begin
      fail($sformatf("record %0d is %s %s, expected DONE%s", index, got.status.name(),
                     got.cause.name(), timeout_allowed ? " or TIMEOUT" : ""));
      return;
    end
    port_signs(index, nonzero, wrong);
    total = desc[index].llr_beats() * fgr_pkg::bits_per_tone(desc[index].mod);
    $display("MEASURE %s_tag%0d DONE, %0d of %0d LLRs of wrong sign, %0d zero, EVM %0.1f dB",
             test, got.tag, wrong, nonzero, total - nonzero, record_evm_db(index));
    if (got.delivered != desc[index].n_sym)
      fail($sformatf("record %0d delivered %0d of %0d symbols", index, got.delivered,
                     desc[index].n_sym));
    if (wrong != 0)
      fail($sformatf("record %0d is DONE with %0d of %0d LLR signs wrong, none expected", index,
                     wrong, nonzero));
    if (total - nonzero > total / 100)
      fail($sformatf("record %0d is DONE with %0d of %0d LLRs zero, at most 1 %% expected", index,
                     total - nonzero, total));
    if (record_evm_db(index) > evm_limit)
      fail($sformatf("record %0d is DONE with EVM %0.1f dB, expected below %0.1f dB", index,
                     record_evm_db(index), evm_limit));
  endfunction

  task run_free();
    port_clear();
    expect_free();
    configure();
    start_adc();
    wait_done(4 * longint'(scene.length) + 20000);
  endtask

  // AGC steps early in the short training, N = 128, cp 16, flat channel at 35 dB. det's first
  // trigger is rejected and a later one places the start late. Each burst must be received
  // with its own bits, or not at all.
  task test_timing_gain_stf();
    int offsets[4] = '{24, 40, 56, 72};
    int deltas[4]  = '{-3, 3, -3, 3};
    cfg = new_cfg(7, 16, all_chains());
    foreach (offsets[i]) begin
      fgr_burst b;
      b = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, 3000 + 3000 * i);
      b.snr_db = 35.0;
      desc.push_back(b);
    end
    build_scene(desc[3].start + desc[3].length() + 800);
    foreach (offsets[i])
      for (int c = 0; c < num_chains; c++)
        if (i != 2 || c == 0) scene.gain_step_by(c, desc[i].start + offsets[i], deltas[i]);
    scene.convert(rng);
    show_scene();
    run_free();
    foreach (desc[i]) judge_burst(i, 1, -20.0);
  endtask

  // A's record is held back by TREADY low, so the bank swap that B needs waits. A's beats,
  // its record and the swap take about 100 sample times once TREADY returns, so TREADY is
  // released 40 and 20 sample times before B's short training, at its start and 20 samples
  // into it, to arm det about 60, 80, 100 and 120 samples into it. Each release is one run
  // from reset.
  task test_timing_arm_mid();
    int release_lead[4] = '{40, 20, 0, -20};
    foreach (release_lead[run_index]) begin
      fgr_tb_cfg   next_cfg;
      fgr_burst    first, second;
      logic [31:0] status;
      int          state;
      longint      clock;
      if (run_index > 0) restart();
      cfg = new_cfg(7, 16, all_chains());
      next_cfg = cfg.copy();
      first  = new_burst(cfg, fgr_pkg::MOD_QPSK, 4, 3000);
      second = new_burst(next_cfg, fgr_pkg::MOD_QPSK, 4, first.start + first.length() + 1200);
      first.snr_db  = 35.0;
      second.snr_db = 35.0;
      desc.push_back(first);
      desc.push_back(second);
      build_scene(second.start + second.length() + 800);
      scene.convert(rng);
      port_clear();
      expect_free();

      fw.check_id();
      fw.load_bank(cfg);
      fw.commit();
      fw.post(first);
      for (int poll = 0; poll < 2000; poll++) begin
        fw.read_status(status);
        if (!status[fgr_regs_pkg::STATUS_COMMIT_PEND]) break;
      end
      if (status[fgr_regs_pkg::STATUS_COMMIT_PEND]) fail("first bank not swapped in");
      fw.load_bank(next_cfg);
      fw.commit();
      fw.post(second);
      sink.hold_low = 1 << 30;
      start_adc_now();

      // RELEASE, THEN THE ARM
      while (sys.cycle < adc_start_cycle + 4 * longint'(second.start - release_lead[run_index]))
        @(posedge sys.clk);
      sink.hold_low = 0;
      state = -1;
      while (state != fgr_regs_pkg::SEQ_SEARCH &&
             sys.cycle < adc_start_cycle + 4 * longint'(second.start + 400))
        read_seq(state, clock);
      $display("MEASURE timing_arm_mid_%0d armed %0d samples into B's short training", run_index,
               (clock - adc_start_cycle) / 4 - second.start);
      wait_done(4 * longint'(scene.length) + 20000);
      judge_burst(0, 0, -20.0);
      judge_burst(1, 1, -20.0);
    end
  endtask
