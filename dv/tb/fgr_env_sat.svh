  // SATURATION TESTS

  // Five full-scale samples on chain 0, 52 to 71 sample times after the timing point and so
  // before fine timing reports it, with sat_limit 3. The record must be SATURATED with the
  // timing point as its sample index and no data symbol.
  task test_sat_in_acq();
    fgr_model  probe;
    fgr_expect scratch[$];
    longint    t_point, report;
    int        offsets[5] = '{52, 56, 61, 66, 71};
    cfg = new_cfg(6, 16, all_chains());
    cfg.sat_limit = 3;
    desc.push_back(new_burst(cfg, fgr_pkg::MOD_QPSK, 4, 3000));
    build_scene(4200);
    scene.convert(rng);

    // TIMING POINT WITHOUT THE SATURATED SAMPLES
    probe = new(num_chains, fft_log2_max);
    probe.predict(cfg, desc, scene, scratch);
    t_point = probe.all[0].t_point;

    // Each sample is driven to full scale in its own direction, so that the template
    // metric keeps its peak and the timing point stays where the probe found it.
    foreach (offsets[i]) begin
      longint n;
      n = t_point + offsets[i];
      scene.adc_i[0][n] = (scene.adc_i[0][n] < 0) ? -2048 : 2047;
    end
    $display("sat_in_acq: timing point %0d, full-scale samples at %0d to %0d", t_point,
             t_point + offsets[0], t_point + offsets[4]);

    run_scenario();
    report = model.all[0].u_tim;
    if (model.all[0].t_point != t_point)
      fail($sformatf("timing point moved to %0d with the saturated samples", model.all[0].t_point));
    if (report <= t_point + offsets[4])
      fail($sformatf("timing report at sample time %0d, not after the saturated samples", report));
    require(0, fgr_pkg::ST_SATURATED, fgr_pkg::CAUSE_NONE);
    if (sb.got_q.size() > 0 &&
        (sb.got_q[0].sidx != longint'(t_point) || sb.got_q[0].delivered != 0))
      fail($sformatf("record sample index %0d with %0d symbols, expected %0d with none",
                     sb.got_q[0].sidx, sb.got_q[0].delivered, t_point));
  endtask
