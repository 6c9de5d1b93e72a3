`include "dv/tb/model_be/fgr_model_be.svh"
`include "dv/tb/model_be/selftest/fgr_be_tx.svh"

module tb_model_be;

  import fgr_pkg::*;

  int failures = 0;
  int seed = 1;
  int bursts = 0;
  real worst_evm_db = -1000.0;

  // Leading redundant sign bits over both components of every enabled chain's window.
  function automatic int window_lead(int re[4][512], int im[4][512], int chain, int n);
    int lead = 15;
    for (int i = 0; i < n; i++) begin
      if (fgr_be_util::lead16(re[chain][i]) < lead) lead = fgr_be_util::lead16(re[chain][i]);
      if (fgr_be_util::lead16(im[chain][i]) < lead) lead = fgr_be_util::lead16(im[chain][i]);
    end
    return lead;
  endfunction

  // ONE BURST
  task automatic run_burst(int log2n, fgr_mod_e mod, int chains, int n_train, int n_sym,
                           real beta_mag, real cfo_rot, bit skew = 1'b0, real snr_db = 200.0);
    fgr_be_tx     tx = new(log2n, mod, 4);
    fgr_model_be  model = new(4, 9);
    fgr_cfg_t     cfg = '0;
    fgr_plan_t    plan = '0;
    fgr_win_t     win;
    int           re[4][512];
    int           im[4][512];
    real          xre[];
    real          xim[];
    int           n = 1 << log2n;
    int           cp = n / 4;
    int           bad_bits = 0;
    int           beats = 0;
    int           data_tones = 0;
    real          err = 0.0;
    real          ref_power = 0.0;
    logic [15:0]  evm;
    logic [15:0]  noise[4];
    fgr_cplx_t    ratio[4];

    // burst setup
    tx.reseed(longint'(seed) * 1000 + longint'(bursts));
    tx.default_map(skew);
    tx.rot_per_sample = cfo_rot;
    tx.noise_rms = tx.rms / $sqrt(2.0) * (10.0 ** (-snr_db / 20.0));
    for (int c = 0; c < 4; c++) begin
      real amp = 0.5 + 0.5 * real'($urandom % 1000) / 1000.0;
      real ang = 2.0 * 3.14159265358979 * real'($urandom % 1000) / 1000.0;
      tx.gain_re[c] = amp * $cos(ang);
      tx.gain_im[c] = amp * $sin(ang);
      tx.beta_re[c] = beta_mag * $cos(ang * 3.0);
      tx.beta_im[c] = beta_mag * $sin(ang * 3.0);
    end
    for (int k = 0; k < n; k++) if (tx.tmap[k].kind == TONE_DATA) data_tones++;
    cfg.fft_log2 = 4'(log2n);
    cfg.cp = 8'(cp > 128 ? 128 : cp);
    cfg.chain_mask = 4'((1 << chains) - 1);
    cfg.img_cfo_limit = 16'hFC00;
    cfg.lms_mu = 4'd4;
    cfg.lms_leak = 4'd8;
    cfg.smooth = 3'd2;
    plan.mod = mod;
    plan.n_train = 3'(n_train);
    plan.n_sym = 12'(n_sym);
    plan.tag = 16'(bursts);
    model.start_burst(cfg, tx.tmap, plan);

    // training, then data
    for (int s = 0; s < n_train + n_sym; s++) begin
      bit train = s < n_train;
      int first_beat = model.llr_q.size();
      if (train) tx.training_symbol(s, xre, xim);
      else tx.data_symbol(xre, xim);
      win = '0;
      win.tag.train = train;
      win.tag.idx = 12'(train ? s : s - n_train);
      win.tag.last = s == n_train + n_sym - 1;
      for (int c = 0; c < 4; c++) begin
        for (int i = 0; i < 512; i++) begin
          re[c][i] = 0;
          im[c][i] = 0;
        end
        if (c < chains) begin
          tx.window(xre, xim, c, s * (n + cp), re, im);
          win.lead[c] = 4'(window_lead(re, im, c, n));
        end
      end
      // residual phase of training symbol s against training symbol 0, angle units
      begin
        int tph = train ? $rtoi(cfo_rot * real'(s * (n + cp)) * 65536.0 / (2.0 * 3.14159265358979)) : 0;
        model.push_window(win, re, im, tph, 0);
      end
      if (train) continue;

      // every LLR sign against the transmitted bits
      for (int b = first_beat; b < model.llr_q.size(); b++) begin
        fgr_llr_t beat = model.llr_q[b];
        int tone = int'(beat.tone);
        beats++;
        for (int j = 0; j < 8; j++) begin
          int llr = int'($signed(beat.llr[j]));
          if (j < tx.tone_bits[tone].size()) begin
            if ((tx.tone_bits[tone][j] == 1'b0 && llr <= 0) || (tx.tone_bits[tone][j] == 1'b1 && llr >= 0)) begin
              if (bad_bits < 12) $display("  tone %0d bit %0d llr %0d kind %0d mirror %0d x %0d %0d",
                tone, j, llr, tx.tmap[tone].kind, tx.tmap[(n - tone) % n].kind, model.eq_tone_q[b].re, model.eq_tone_q[b].im);
              bad_bits++;
            end
          end else if (llr != 0) bad_bits++;
        end
      end
      for (int b = first_beat; b < model.llr_q.size(); b++) begin
        int tone = int'(model.llr_q[b].tone);
        real er = real'(model.eq_tone_q[b].re) / 8192.0 - xre[tone];
        real ei = real'(model.eq_tone_q[b].im) / 8192.0 - xim[tone];
        err += er * er + ei * ei;
        ref_power += xre[tone] * xre[tone] + xim[tone] * xim[tone];
      end
    end
    model.finish_burst(evm, noise, ratio);

    begin
      real evm_db = 10.0 * $log10(err / ref_power + 1.0e-30);
      real evm_field_db = evm == 0 ? -99.0 : 10.0 * $log10(real'(evm) / 65536.0);
      bit passed = bad_bits == 0 && beats == n_sym * data_tones;

      // residual ratio of chain 0 against beta / conj(alpha), alpha = 1
      if (beta_mag > 0.0 && n_train > 1 && snr_db > 100.0) begin
        real dr = real'(int'(ratio[0].re)) - tx.beta_re[0] * 32768.0;
        real di = real'(int'(ratio[0].im)) - tx.beta_im[0] * 32768.0;
        if ($sqrt(dr * dr + di * di) > 33.0) begin
          passed = 1'b0;
          $display("  ratio0 %0d %0d against beta %.4f %.4f", int'(ratio[0].re), int'(ratio[0].im),
                   tx.beta_re[0], tx.beta_im[0]);
        end
      end
      if (passed && evm_db > worst_evm_db && snr_db > 100.0 && (n_train > 1 || beta_mag == 0.0))
        worst_evm_db = evm_db;
      if (!passed) begin
        failures++;
        $display("FAIL N=%0d mod=%0d chains=%0d n_train=%0d beta=%.3f skew=%0d snr=%.0f: %0d bad LLRs, %0d beats of %0d, EVM %.1f dB",
                 n, mod, chains, n_train, beta_mag, skew, snr_db, bad_bits, beats, n_sym * data_tones, evm_db);
      end else
        $display("ok   N=%0d mod=%0d chains=%0d n_train=%0d beta=%.3f skew=%0d snr=%.0f: EVM %.1f dB, EVM field %.1f dB, noise0 %0d, ratio0 %0d %0d",
                 n, mod, chains, n_train, beta_mag, skew, snr_db, evm_db, evm_field_db, noise[0],
                 int'(ratio[0].re), int'(ratio[0].im));
    end
    bursts++;
  endtask

  // CORDIC ROTATION AGAINST REAL ARITHMETIC
  task automatic check_cordic();
    real worst = 0.0;
    for (int trial = 0; trial < 4000; trial++) begin
      real    mag = 32768.0 + real'($urandom % 90000);
      real    ang = 2.0 * 3.14159265358979 * real'($urandom % 100000) / 100000.0;
      int     turn = int'($urandom % 65536);
      longint x = longint'($rtoi(mag * $cos(ang)));
      longint y = longint'($rtoi(mag * $sin(ang)));
      longint xo;
      longint yo;
      real    phi = 2.0 * 3.14159265358979 * real'(turn) / 65536.0;
      real    ex = real'(x) * $cos(phi) - real'(y) * $sin(phi);
      real    ey = real'(x) * $sin(phi) + real'(y) * $cos(phi);
      real    err;
      fgr_be_lib::rotate(x, y, turn, xo, yo);
      err = $sqrt((real'(xo) - ex) ** 2 + (real'(yo) - ey) ** 2) / mag * 65536.0 / (2.0 * 3.14159265358979);
      if (err > worst) worst = err;
    end
    $display("MEASURE cordic_rotation_worst_error %.2f angle_lsb", worst);
    if (worst > 4.0) begin
      failures++;
      $display("FAIL CORDIC rotation error %.2f angle LSB", worst);
    end
  endtask

  // OUTPUT ROTATION AGAINST REAL ARITHMETIC
  // The 1024-step table leaves at most 0.18 degrees, and rounding adds about 2^-13 at this
  // magnitude.
  task automatic check_turn_back();
    real worst = 0.0;
    for (int trial = 0; trial < 4000; trial++) begin
      real    mag = 8192.0 + real'($urandom % 20000);
      real    ang = 2.0 * 3.14159265358979 * real'($urandom % 100000) / 100000.0;
      longint phi = longint'($urandom % 65536);
      real    turn = 2.0 * 3.14159265358979 * real'(phi) / 65536.0;
      fgr_be_est::cplx_t x;
      fgr_be_est::cplx_t y;
      real    ex;
      real    ey;
      real    err;
      x.re = longint'($rtoi(mag * $cos(ang)));
      x.im = longint'($rtoi(mag * $sin(ang)));
      ex = real'(x.re) * $cos(turn) + real'(x.im) * $sin(turn);
      ey = real'(x.im) * $cos(turn) - real'(x.re) * $sin(turn);
      y = fgr_be_eq::turn_back(x, phi);
      err = $sqrt((real'(y.re) - ex) ** 2 + (real'(y.im) - ey) ** 2) / mag * 180.0 / 3.14159265358979;
      if (err > worst) worst = err;
    end
    $display("MEASURE output_rotation_worst_error %.3f degrees", worst);
    if (worst > 0.18 + 0.01) begin
      failures++;
      $display("FAIL output rotation error %.3f degrees", worst);
    end
  endtask

  // RECIPROCAL AGAINST REAL DIVISION
  // Every 18-bit divisor mantissa once, then random shapes. The bounds are 1.86e-5 on the
  // reciprocal and 3.05e-5 beyond the half LSB of rounding on the quotient.
  task automatic check_recip();
    real worst_recip = 0.0;
    real worst_quot = 0.0;
    for (int trial = 0; trial < (1 << 17) + 20000; trial++) begin
      int     den_bits = 1 + int'($urandom % 44);
      int     num_bits = 1 + int'($urandom % 49);
      int     frac = int'($urandom % 20);
      int     qw = 8 + int'($urandom % 28);
      longint den = (longint'({$urandom, $urandom}) & ((longint'(1) <<< den_bits) - 1));
      longint num = (longint'({$urandom, $urandom}) & ((longint'(1) <<< num_bits) - 1));
      longint mant;
      longint quot;
      longint top = (longint'(1) <<< (qw - 1)) - 1;
      int     shift;
      bit     zero;
      bit     sat;
      real    exact;
      real    err;
      if (trial % 2 == 1) num = -num;
      if (trial < (1 << 17)) den = (longint'(1) <<< 17) + trial;
      fgr_be_lib::recip(den, 0, mant, shift, zero);
      if (mant < (longint'(1) <<< 17) || mant >= (longint'(1) <<< 18)) begin
        failures++;
        $display("FAIL reciprocal mantissa %0d of %0d out of range", mant, den);
      end
      if (den > 0) begin
        err = real'(mant) * (2.0 ** (-(shift + 18))) * real'(den) - 1.0;
        if (err < 0.0) err = -err;
        if (err > worst_recip) worst_recip = err;
      end
      quot = fgr_be_lib::recip_mul(num, mant, shift, frac, qw, sat);
      exact = real'(num < 0 ? -num : num) * (2.0 ** frac) / real'(den > 0 ? den : 1);
      if (exact > real'(top)) exact = real'(top);
      if (exact >= 1.0) begin
        err = ((quot < 0 ? -real'(quot) : real'(quot)) - exact);
        err = ((err < 0.0 ? -err : err) - 0.5) / exact;
        if (err > worst_quot) worst_quot = err;
      end
      if ((quot < 0) != (num < 0 && quot != 0) || quot > top || quot < -top) begin
        failures++;
        $display("FAIL quotient %0d of %0d / %0d", quot, num, den);
      end
    end
    $display("MEASURE recip_worst_error %.3g quotient %.3g", worst_recip, worst_quot);
    if (worst_recip > 1.86e-5 || worst_quot > 3.05e-5) begin
      failures++;
      $display("FAIL reciprocal error beyond the library bounds");
    end
  endtask

  // BURST DUMP FOR THE FLOATING-POINT RECEIVERS
  task automatic write_dump(string path);
    fgr_be_tx    tx = new(7, MOD_QAM16, 8);
    fgr_be_dump  dump = new(path);
    fgr_cfg_t    cfg = '0;
    fgr_plan_t   plan = '0;
    tx.reseed(longint'(seed));
    tx.default_map();
    tx.noise_rms = 300.0 / $sqrt(2.0) * 0.0178;   // 35 dB SNR
    for (int c = 0; c < 2; c++) begin
      tx.gain_re[c] = c == 0 ? 0.9 : -0.3;
      tx.gain_im[c] = c == 0 ? 0.2 : 0.7;
      tx.alpha_re[c] = 1.01;
      tx.beta_re[c] = c == 0 ? 0.02 : -0.01;
      tx.beta_im[c] = 0.015;
    end
    cfg.fft_log2 = 4'd7;
    cfg.cp = 8'd32;
    cfg.chain_mask = 4'b0011;
    cfg.stf_reps = 5'd10;
    cfg.backoff = 6'd8;
    cfg.lms_mu = 4'd4;
    cfg.lms_leak = 4'd8;
    cfg.smooth = 3'd2;
    plan.mod = MOD_QAM16;
    plan.n_train = 3'd2;
    plan.n_sym = 12'd20;
    dump.header(cfg, tx.tmap, plan, 4000);
    tx.write_burst(dump, 2, 32, 10, 2, 20, 4000, 300.0);
    dump.close();

    // the same burst through the model, windows cut from the ADC samples scaled as fe scales them
    begin
      fgr_model_be  model = new(4, 9);
      fgr_win_t     win;
      int           re[4][512];
      int           im[4][512];
      logic [15:0]  evm;
      logic [15:0]  noise[4];
      fgr_cplx_t    ratio[4];
      model.start_burst(cfg, tx.tmap, plan);
      for (int s = 0; s < 22; s++) begin
        int first = 4000 + 160 + s * 160 + 32 - 8;
        win = '0;
        win.tag.train = s < 2;
        win.tag.idx = 12'(s < 2 ? s : s - 2);
        win.tag.last = s == 21;
        for (int c = 0; c < 4; c++)
          for (int i = 0; i < 512; i++) begin
            re[c][i] = c < 2 && i < 128 ? tx.adc_re[c][first+i] <<< 3 : 0;
            im[c][i] = c < 2 && i < 128 ? tx.adc_im[c][first+i] <<< 3 : 0;
          end
        for (int c = 0; c < 2; c++) win.lead[c] = 4'(window_lead(re, im, c, 128));
        model.push_window(win, re, im, 0, 0);
      end
      model.finish_burst(evm, noise, ratio);
      $display("MEASURE model_evm_field %0d u0.16 (%.2f dB) for the dumped burst", evm,
               10.0 * $log10(real'(evm) / 65536.0));
      $display("dumped burst: noise %0d %0d, ratio0 %0d %0d", noise[0], noise[1],
               int'(ratio[0].re), int'(ratio[0].im));
    end
  endtask

  initial begin : main
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    check_cordic();
    begin
      string dump_path;
      if ($value$plusargs("dump=%s", dump_path)) write_dump(dump_path);
    end

    // every modulation, chain count and size
    for (int log2n = 6; log2n <= 9; log2n++)
      for (int chains = 1; chains <= 4; chains++)
        for (int mod = 0; mod <= 4; mod++)
          run_burst(log2n, fgr_mod_e'(mod), chains, 1 + (log2n + chains + mod) % 4, 2, 0.0, 0.0);

    // image terms removed by the mirror stage
    for (int log2n = 6; log2n <= 9; log2n++)
      run_burst(log2n, MOD_QAM256, 1 + log2n % 4, 2, 2, 0.06, 0.0);

    // data tones with pilot and null mirrors, without noise and at 40 dB SNR; a single
    // training symbol estimates no image column, so those bursts carry no image
    for (int log2n = 6; log2n <= 9; log2n++)
      for (int n_train = 1; n_train <= 4; n_train++) begin
        automatic real beta_mag = n_train == 1 ? 0.0 : 0.04;
        run_burst(log2n, MOD_QAM64, 1 + (log2n + n_train) % 4, n_train, 2, beta_mag, 0.0, 1'b1);
        run_burst(log2n, MOD_QAM64, 1 + (log2n + n_train) % 4, n_train, 2, beta_mag, 0.0, 1'b1, 40.0);
      end

    // residual frequency that the pilot phase must follow
    for (int log2n = 6; log2n <= 9; log2n++)
      for (int n_train = 2; n_train <= 4; n_train++)
        run_burst(log2n, MOD_QAM64, 1 + (log2n + n_train) % 4, n_train, 8, 0.0, 0.05 / real'(1 << log2n), 1'b0, 45.0);

    check_recip();
    check_turn_back();
    $display("MEASURE model_be_worst_noise_free_evm %.1f dB", worst_evm_db);
    if (failures == 0) $display("RESULT PASS %0d bursts", bursts);
    else $display("RESULT FAIL %0d of %0d bursts with wrong LLR signs or counts", failures, bursts);
    $finish;
  end

endmodule
