module tb_selftest;

  // Hard decisions of an ideal receiver on the transmitted samples.
  function automatic int check_roundtrip(fgr_burst b);
    int  nn, cp, body, pos, errors, bpt;
    real re[], im[], hre, him, zr, zi, vre, vim;
    real chan_re[512], chan_im[512];
    nn     = b.cfg.n();
    cp     = b.cfg.cp;
    bpt    = fgr_pkg::bits_per_tone(b.mod);
    errors = 0;

    // channel from training symbol 0
    body = 16 * b.cfg.stf_reps + cp;
    re = new[nn];
    im = new[nn];
    for (int i = 0; i < nn; i++) begin
      re[i] = b.tx_re[body+i];
      im[i] = b.tx_im[body+i];
    end
    fgr_math::fft(re, im, nn, -1);
    for (int k = 0; k < nn; k++) begin
      if (b.cfg.kind[k] == fgr_pkg::TONE_NULL) continue;
      fgr_tx::uv(b.cfg.ltf[k], vre, vim);
      chan_re[k] = re[k] * vre + im[k] * vim;
      chan_im[k] = im[k] * vre - re[k] * vim;
    end

    for (int s = 0; s < b.n_sym; s++) begin
      body = 16 * b.cfg.stf_reps + (b.n_train + s) * (nn + cp) + cp;
      for (int i = 0; i < nn; i++) begin
        re[i] = b.tx_re[body+i];
        im[i] = b.tx_im[body+i];
      end
      fgr_math::fft(re, im, nn, -1);
      pos = 0;
      for (int k = 0; k < nn; k++) begin
        real mag2;
        if (b.cfg.kind[k] != fgr_pkg::TONE_DATA) continue;
        mag2 = chan_re[k] ** 2 + chan_im[k] ** 2;
        zr = (re[k] * chan_re[k] + im[k] * chan_im[k]) / mag2;
        zi = (im[k] * chan_re[k] - re[k] * chan_im[k]) / mag2;
        begin
          int  got[];
          int  ab, levels;
          real step;
          got  = new[bpt];
          ab   = fgr_tx::axis_bits(b.mod);
          step = fgr_tx::norm(b.mod);
          for (int axis = 0; axis < ((b.mod == fgr_pkg::MOD_BPSK) ? 1 : 2); axis++) begin
            real v;
            int  m, g;
            v = (axis == 0 ? zr : zi) / step;
            got[axis*ab] = v < 0.0;
            if (v < 0.0) v = -v;
            m = int'($floor(v / 2.0));
            levels = 1 << (ab - 1);
            if (m > levels - 1) m = levels - 1;
            g = m ^ (m >> 1);
            for (int i = 1; i < ab; i++) got[axis*ab+i] = (g >> (ab - 1 - i)) & 1;
          end
          for (int i = 0; i < bpt; i++) if (got[i] != b.bits[s][pos+i]) errors++;
        end
        pos += bpt;
      end
    end
    return errors;
  endfunction

  initial begin
    fgr_rng    rng;
    fgr_tb_cfg cfg;
    fgr_burst  b;
    int        errors, total_errors;
    total_errors = 0;
    rng = new(1);

    // TRANSMITTER ROUND TRIP
    for (int lg = 6; lg <= 9; lg++) begin
      for (int m = 0; m <= 4; m++) begin
        cfg = new();
        cfg.fft_log2 = lg;
        cfg.cp = (1 << lg) / 8;
        if (m % 2) cfg.random_map(rng);
        else cfg.default_map(rng);
        b = new(cfg);
        b.mod = fgr_pkg::fgr_mod_e'(m);
        b.n_train = 2;
        b.n_sym = 3;
        fgr_tx::build(b, rng);
        errors = check_roundtrip(b);
        if (errors != 0) $display("selftest: N %0d mod %0d: %0d bit errors", 1 << lg, m, errors);
        total_errors += errors;
      end
    end

    // FRONT END AND DETECTOR ON ONE BURST
    begin
      fgr_scene     scene;
      fgr_model_fe  fe;
      fgr_model_det det;
      fgr_pkg::fgr_cfg_t pc;
      int code_i[4], code_q[4], gain[4], trig_seen, qual_seen;
      cfg = new();
      cfg.default_map(rng);
      cfg.chain_mask = 4'hF;
      pc = cfg.packed_cfg();
      b = new(cfg);
      b.mod = fgr_pkg::MOD_QAM16;
      b.start = 3000;
      b.snr_db = 30.0;
      fgr_tx::build(b, rng);
      scene = new(5000);
      for (int c = 0; c < 4; c++) begin
        scene.amp_db[c] = 1.0;
        scene.phase_deg[c] = 2.0 - c;
      end
      scene.add_burst(b, rng);
      scene.convert(rng);
      fe  = new(4);
      det = new(4);
      trig_seen = -1;
      qual_seen = -1;
      for (int n = 0; n < scene.length; n++) begin
        for (int c = 0; c < 4; c++) begin
          code_i[c] = scene.adc_i[c][n];
          code_q[c] = scene.adc_q[c][n];
          gain[c]   = scene.agc[c][n];
        end
        fe.step(pc, code_i, code_q, gain, '{0, 0, 0, 0});
        det.step(pc, fe, n > 2500);
        if (det.ev_trig && trig_seen < 0) begin
          $display("selftest: trigger at %0d, STF at %0d", n, b.start);
          trig_seen = n;
        end
        if (det.ev_qual && qual_seen < 0) begin
          $display("selftest: qualified at %0d, R16 %0d %0d", n, det.r16_re, det.r16_im);
          qual_seen = n;
        end
        if (det.ev_rej) $display("selftest: rejected at %0d", n);
        if (det.ev_stf_end) $display("selftest: STF end %0d (true %0d)", det.stf_end,
                                     b.start + 16 * cfg.stf_reps);
      end
      for (int c = 0; c < 4; c++)
        $display("selftest: chain %0d w %0d %0d, image rejection %0.1f dB", c, fe.wp_re[c],
                 fe.wp_im[c], scene.image_rejection(c, fe.wp_re[c] / 32768.0, fe.wp_im[c] / 32768.0));
      if (trig_seen < b.start + 10 || trig_seen > b.start + 32 || qual_seen != trig_seen + 48) begin
        $display("selftest: detection out of place");
        total_errors++;
      end
    end

    // WHOLE MODEL: every LLR sign against the transmitted bit
    for (int m = 0; m <= 4; m++) begin
      fgr_scene  scene;
      fgr_model  model;
      fgr_burst  list[$];
      fgr_expect exp_q[$];
      int        data_index[512], count, bpt, sign_errors;
      list.delete();
      exp_q.delete();
      cfg = new();
      cfg.fft_log2 = (m % 2) ? 7 : 6;
      cfg.cp = 16;
      cfg.chain_mask = (m == 4) ? 4'h5 : 4'h1;
      cfg.default_map(rng);
      b = new(cfg);
      b.mod = fgr_pkg::fgr_mod_e'(m);
      b.n_sym = 4;
      b.start = 3000;
      b.window_start = 2900;
      b.window_len = 200;
      b.snr_db = 45.0;
      b.cfo_hz = (m == 3) ? 60.0e3 : 0.0;
      list.push_back(b);
      scene = new(3000 + b.length() + 600);
      fgr_tx::build(b, rng);
      scene.add_burst(b, rng);
      scene.convert(rng);
      model = new(4, 9);
      model.predict(cfg, list, scene, exp_q);
      count = 0;
      for (int k = 0; k < cfg.n(); k++) if (cfg.kind[k] == fgr_pkg::TONE_DATA) data_index[k] = count++;
      bpt = fgr_pkg::bits_per_tone(b.mod);
      sign_errors = 0;
      foreach (exp_q[0].llr[i]) begin
        int s, tone;
        s    = i / count;
        tone = exp_q[0].llr[i].tone;
        for (int j = 0; j < bpt; j++) begin
          logic signed [5:0] l;
          l = exp_q[0].llr[i].llr[j];
          if (l != 0 && (l > 0) != (b.bits[s][data_index[tone]*bpt+j] == 0)) begin
            sign_errors++;
            $display("selftest: symbol %0d tone %0d bit %0d LLR %0d", s, tone, j, l);
          end
        end
      end
      $display("selftest: model mod %0d: %s, %0d LLR beats of %0d, %0d sign errors, cfo %0d", m,
               exp_q[0].rec.sprint(), exp_q[0].llr.size(), b.llr_beats(), sign_errors,
               exp_q[0].rec.cfo);
      if (exp_q[0].rec.status != fgr_pkg::ST_DONE || exp_q[0].llr.size() != b.llr_beats() ||
          sign_errors != 0)
        total_errors++;
    end

    if (total_errors == 0) $display("RESULT PASS");
    else $display("RESULT FAIL selftest: %0d errors", total_errors);
    $finish;
  end
endmodule
