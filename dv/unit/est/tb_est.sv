// Unit testbench of fgr_est against a double-precision LS model.
module tb_est
  import fgr_pkg::*;
  import fgr_tb_math_pkg::*;
#(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9
);

  localparam int NMAX = 2 ** FFT_LOG2_MAX;

  int N = 64;
  int n_log2 = 6;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #5 i_clk = !i_clk;

  fgr_cfg_t                                cfg;
  logic                                    plan_vld;
  fgr_plan_t                               plan;
  logic                                    tone_vld;
  fgr_tone_t                               tone;
  logic                                    tph_vld;
  logic        [  NTRAIN_W-1:0]            tph_idx;
  logic signed [   ANGLE_W-1:0]            tph;
  logic signed [     NCO_W-1:0]            nco_inc;
  logic                                    nco_load;
  logic        [     SLOT_W-1:0]            nco_load_slot;
  logic        [    TONE_W-1:0]            tm_addr;
  fgr_tmap_t                               tm;
  logic        [   ENTRY_W-1:0]            sc_addr;
  fgr_sched_t                              sc;
  logic        [     ENTRY_W:0]            sc_count;
  logic                                    eq_ready;
  logic                                    eq_ready_drv;
  bit                                      eq_follow;
  logic                                    est_vld;
  fgr_est_t                                est;
  logic                                    noise_vld;
  logic        [MAX_CHAINS-1:0][     15:0] noise;
  logic        [MAX_CHAINS-1:0][EXP_W-1:0] texp;
  fgr_cplx_t   [MAX_CHAINS-1:0]            ratio;
  logic                                    img_off;
  logic        [                1:0]            flush;
  logic                                    bnoise_vld;
  logic        [     SLOT_W-1:0]            bnoise_slot;
  logic        [MAX_CHAINS-1:0][     15:0] bnoise;

  fgr_est #(
      .NUM_CHAINS  (NUM_CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (cfg),
      .i_plan_vld (plan_vld),
      .i_plan     (plan),
      .i_flush    (flush),
      .i_tone_vld (tone_vld),
      .i_tone     (tone),
      .i_tph_vld  (tph_vld),
      .i_tph_idx  (tph_idx),
      .i_tph      (tph),
      .i_nco_load (nco_load),
      .i_nco_load_slot(nco_load_slot),
      .i_nco_inc  (nco_inc),
      .o_tm_addr  (tm_addr),
      .i_tm       (tm),
      .o_sc_addr  (sc_addr),
      .i_sc       (sc),
      .i_sc_lent  (1'b1),
      .i_sc_count (sc_count),
      .i_sc_pilots('0),
      .i_eq_ready (eq_ready),
      .o_est_vld  (est_vld),
      .o_est      (est),
      .o_noise_vld(noise_vld),
      .o_noise    (noise),
      .o_texp     (texp),
      .o_ratio    (ratio),
      .o_img_off  (img_off),
      .o_bnoise_vld (bnoise_vld),
      .o_bnoise_slot(bnoise_slot),
      .o_bnoise     (bnoise)
  );

  // An eq that takes the estimate at once lowers its ready only during the noise pulse.
  assign eq_ready = eq_follow ? !noise_vld : eq_ready_drv;

  // TABLES
  fgr_tmap_t  tmap      [NMAX];
  fgr_sched_t sched     [NMAX];
  int         n_entries;

  // both tables answer one clock after the address, as ctl's RAMs do
  always_ff @(posedge i_clk) begin
    tm <= tmap[tm_addr];
    sc <= sched[sc_addr];
  end

  // the full map nulls only tones 27 to 31, so every k has an entry
  // the minimum map nulls DC, N/2 and tones 10 and 40, so tones 54 and 24 face a null
  bit min_map = 1'b0;

  function automatic fgr_tone_e kind_of(int t, bit full);
    if (min_map) begin
      if (t == 0 || t == N / 2 || t == 10 || t == N - 24) return TONE_NULL;
      if (t == 7 || t == 21 || t == N - 21 || t == N - 7) return TONE_PILOT;
      return TONE_DATA;
    end
    if (full && t >= N / 2 - 5 && t <= N / 2 - 1) return TONE_NULL;
    if (!full && (t == 0 || t == N / 2 || (t >= N / 2 - 5 && t <= N / 2 + 6))) return TONE_NULL;
    if (t == 7 || t == 21 || t == N - 21 || t == N - 14) return TONE_PILOT;
    return TONE_DATA;
  endfunction

  task automatic build_tables(bit full);
    int e;
    for (int t = 0; t < N; t++) begin
      tmap[t].kind  = kind_of(t, full);
      tmap[t].pilot = UV_P1;
      tmap[t].ltf   = fgr_uv_e'($urandom_range(0, 3));
    end
    if (!min_map) tmap[0].kind = TONE_DATA;
    e = 0;
    for (int k = 0; k <= N / 2; k++) begin
      fgr_sched_t s;
      s.k = TONE_W'(k);
      s.kind = (k == 0) ? ENT_DC : (k == N / 2) ? ENT_NYQ : ENT_PAIR;
      s.mirror = (s.kind == ENT_PAIR) ? TONE_W'(N - k) : TONE_W'(k);
      s.kind_lo = tmap[k].kind;
      s.kind_hi = (k == 0 || k == N / 2) ? tmap[k].kind : tmap[N-k].kind;
      s.pilot_lo = tmap[k].pilot;
      s.pilot_hi = UV_P1;
      if (s.kind_lo == TONE_NULL && s.kind_hi == TONE_NULL) continue;
      sched[e] = s;
      e++;
    end
    n_entries = e;
    sc_count  = (ENTRY_W + 1)'(n_entries);
  endtask

  // TIMING MONITOR
  longint clk_count = 0;
  longint last_tone_clk;
  longint noise_clk;
  longint first_beat_clk;

  always @(posedge i_clk) begin
    clk_count <= clk_count + 1;
    if (tone_vld && tone.tag.train && tone.last) last_tone_clk = clk_count;
    if (noise_vld && noise_clk < 0) noise_clk = clk_count;
    if (est_vld && first_beat_clk < 0) first_beat_clk = clk_count;
  end

  // STIMULUS AND MODEL
  fgr_cplx_t y          [         4]                                            [MAX_CHAINS] [NMAX];
  int        sym_exp    [         4]                                            [MAX_CHAINS];
  int        phase      [         4];
  int        mphase     [         4];  // phase the design is expected to remove
  cx_t       amod       [      NMAX]                                            [MAX_CHAINS] [4];
  real       noise_model[MAX_CHAINS];
  cx_t       ratio_model[MAX_CHAINS];
  cx_t       pnum       [MAX_CHAINS]                                              [NMAX / 2];
  real       pden       [MAX_CHAINS]                                              [NMAX / 2];
  cx_t       rho_model  [NMAX]                                                     [MAX_CHAINS];
  int        errors;
  int        checked;
  real       worst;

  int  fade_k = -1;  // pair whose channel is 30 dB down on every chain
  real train_sd = 20.0;  // noise of the training tones, per component
  real data_sd = 40.0;  // noise of the data null tones, per component
  cx_t rho_true;

  // IMAGE ROTATION
  // Image phase of each training symbol against data symbol 0, and the LS weights of a low
  // tone in double precision from the same angles.
  int  rot_a   [4];
  bit  rot_wo;
  real rot_cond;
  real rot_gain;  // largest n_train |wp_t|, at least 1
  cx_t w_p     [4];
  cx_t w_q     [4];

  function automatic void weights(int n_train, int inc);
    longint step, psi;
    cx_t u[4], sum;
    real d;
    step = (2 * longint'(inc) * longint'(N + int'(cfg.cp))) & 64'hFF_FFFF;
    sum  = cx(0, 0);
    for (int t = 0; t < n_train; t++) begin
      real sg;
      psi = (step * longint'(n_train - t)) & 64'hFF_FFFF;
      rot_a[t] = int'(psi >> 8);
      sg = (t % 2 == 0) ? 1.0 : -1.0;
      u[t] = cx(sg * $cos(rot_a[t] * 2.0 * PI / 65536.0), sg * $sin(rot_a[t] * 2.0 * PI / 65536.0));
      sum = cadd(sum, u[t]);
    end
    d = n_train * n_train - (sum.re ** 2 + sum.im ** 2);
    rot_cond = d / (n_train * n_train - n_train % 2);
    rot_wo = (n_train == 1) || (rot_cond < real'(cfg.img_cfo_limit) / 65536.0);
    for (int t = 0; t < 4; t++) begin
      w_p[t] = cx(0, 0);
      w_q[t] = cx(0, 0);
    end
    rot_gain = 1.0;
    for (int t = 0; t < n_train; t++) begin
      real sg;
      sg = (t % 2 == 0) ? 1.0 : -1.0;
      if (rot_wo) begin
        w_p[t] = cx(1.0 / n_train, 0);
        w_q[t] = cx(sg / n_train, 0);
      end else begin
        w_p[t] = cscale(cadd(cx(n_train, 0), cscale(cmul(sum, cconj(u[t])), -1.0)), 1.0 / d);
        w_q[t] = cscale(cadd(cscale(cconj(u[t]), n_train), cscale(cconj(sum), -1.0)), 1.0 / d);
      end
      if (n_train * $sqrt(w_p[t].re ** 2 + w_p[t].im ** 2) > rot_gain)
        rot_gain = n_train * $sqrt(w_p[t].re ** 2 + w_p[t].im ** 2);
    end
  endfunction

  task automatic make_training(int n_train);
    /*verilator no_inline_task*/
    cx_t a[NMAX][MAX_CHAINS][4];
    for (int t = 0; t < n_train; t++) phase[t] = $urandom_range(0, 65535) - 32768;
    for (int t = 0; t < n_train; t++) mphase[t] = phase[t];
    for (int c = 0; c < NUM_CHAINS; c++) begin
      for (int t = 0; t < n_train; t++) sym_exp[t][c] = (t == 1 && c == 0) ? 1 : 0;
      for (int k = 0; k <= N / 2; k++) begin
        int h;
        cx_t hk, hh, alpha, beta;
        h = (k == 0) ? 0 : N - k;
        hk = cx(3000.0 * gauss(), 3000.0 * gauss());
        hh = cx(3000.0 * gauss(), 3000.0 * gauss());
        if (k == fade_k) begin
          hk = cscale(hk, 0.0316);
          hh = cscale(hh, 0.0316);
        end
        alpha = cx(1.0, 0.01);
        beta = cx(0.02, -0.015);
        rho_true = cscale(cmul(beta, alpha), 1.0 / (alpha.re ** 2 + alpha.im ** 2));
        a[k][c][0] = cmul(alpha, hk);
        a[k][c][1] = cmul(beta, cconj(hh));
        a[k][c][2] = cmul(cconj(beta), hk);
        a[k][c][3] = cmul(cconj(alpha), cconj(hh));
      end
      for (int t = 0; t < n_train; t++) begin
        cx_t img;
        img = cx($cos(rot_a[t] * 2.0 * PI / 65536.0), $sin(rot_a[t] * 2.0 * PI / 65536.0));
        for (int m = 0; m < N; m++) begin
          int k, mir;
          cx_t x_m, x_mir, yv, rot;
          real sd, scl;
          mir   = (N - m) % N;
          x_m   = (tmap[m].kind == TONE_NULL) ? cx(0, 0) : uv(tmap[m].ltf);
          x_mir = (tmap[mir].kind == TONE_NULL) ? cx(0, 0) : uv(tmap[mir].ltf);
          if (m > N / 2 && t % 2 == 1) x_m = cscale(x_m, -1);
          if (mir > N / 2 && t % 2 == 1) x_mir = cscale(x_mir, -1);
          if (m <= N / 2) begin
            k  = m;
            yv = cadd(cmul(a[k][c][0], x_m), cmul(cmul(a[k][c][1], img), cconj(x_mir)));
          end else begin
            k  = N - m;
            yv = cconj(cadd(cmul(cmul(a[k][c][2], cconj(img)), x_mir),
                            cmul(a[k][c][3], cconj(x_m))));
          end
          sd = train_sd;
          yv = cadd(yv, cx(sd * gauss(), sd * gauss()));
          rot = cx($cos(phase[t] * 2.0 * PI / 65536.0), $sin(phase[t] * 2.0 * PI / 65536.0));
          yv = cmul(yv, rot);
          scl = 2.0 ** (-sym_exp[t][c]);
          y[t][c][m] = '{re: 16'($rtoi(yv.re * scl)), im: 16'($rtoi(yv.im * scl))};
        end
      end
    end
  endtask

  // model of the read-out from the same quantized inputs
  task automatic model(int n_train, bit wanted_only, bit [NUM_CHAINS-1:0] m);
    /*verilator no_inline_task*/
    for (int c = 0; c < NUM_CHAINS; c++) begin
      cx_t num;
      real den;
      int emax;
      real npow;
      int ncount;
      cx_t z[4][NMAX];
      emax = 0;
      for (int t = 0; t < n_train; t++) if (sym_exp[t][c] > emax) emax = sym_exp[t][c];
      npow   = 0;
      ncount = 0;
      for (int t = 0; t < n_train; t++) begin
        for (int tn = 0; tn < N; tn++) begin
          cx_t v, rot;
          real s;
          s = 2.0 ** (sym_exp[t][c] - emax);
          v = cx(y[t][c][tn].re * s, y[t][c][tn].im * s);
          rot = cx($cos(mphase[t] * 2.0 * PI / 65536.0), -$sin(mphase[t] * 2.0 * PI / 65536.0));
          z[t][tn] = cmul(v, rot);
          if (tmap[tn].kind == TONE_NULL) begin
            npow += v.re * v.re + v.im * v.im;
            ncount++;
          end
        end
      end
      noise_model[c] = npow / ncount / 16.0;
      for (int e = 0; e < n_entries; e++) begin
        fgr_sched_t s;
        cx_t p_k, q_k, p_h, q_h;
        int k, h;
        cx_t wp[4], wq[4];
        bit wo;
        s  = sched[e];
        k  = (s.kind == ENT_NYQ) ? N / 2 : s.k;
        h  = (s.kind == ENT_PAIR) ? N - k : k;
        wo = wanted_only || s.kind != ENT_PAIR;
        for (int t = 0; t < 4; t++) begin
          real sg;
          sg = (t % 2 == 0) ? 1.0 : -1.0;
          wp[t] = wo ? cx(1.0 / n_train, 0) : w_p[t];
          wq[t] = wo ? cx(sg / n_train, 0) : w_q[t];
        end
        p_k = cx(0, 0);
        q_k = cx(0, 0);
        p_h = cx(0, 0);
        q_h = cx(0, 0);
        for (int t = 0; t < n_train; t++) begin
          real sg;
          sg  = (t % 2 == 0) ? 1.0 : -1.0;
          p_k = cadd(p_k, cmul(z[t][k], wp[t]));
          q_k = cadd(q_k, cmul(z[t][k], wq[t]));
          p_h = cadd(p_h, cscale(cmul(z[t][h], wq[t]), sg));
          q_h = cadd(q_h, cscale(cmul(z[t][h], wp[t]), sg));
        end
        for (int i = 0; i < 4; i++) amod[e][c][i] = cx(0, 0);
        if (s.kind != ENT_PAIR) begin
          amod[e][c][0] = cmul(p_k, cconj(uv(tmap[k].ltf)));
        end else begin
          if (s.kind_lo != TONE_NULL) amod[e][c][0] = cmul(p_k, cconj(uv(tmap[k].ltf)));
          if (s.kind_hi != TONE_NULL)
            amod[e][c][3] = cconj(cmul(q_h, cconj(uv(tmap[h].ltf))));
        end
      end
      // moments of every pair from the accumulated weights, a null tone's row removed
      for (int k = 1; k < N / 2; k++) begin
        int h;
        cx_t b11, b12, b21, b22, pk, qk, ph, qh;
        h = N - k;
        pk = cx(0, 0);
        qk = cx(0, 0);
        ph = cx(0, 0);
        qh = cx(0, 0);
        for (int t = 0; t < n_train; t++) begin
          real sg;
          sg = (t % 2 == 0) ? 1.0 : -1.0;
          pk = cadd(pk, cmul(z[t][k], w_p[t]));
          qk = cadd(qk, cmul(z[t][k], w_q[t]));
          ph = cadd(ph, cscale(cmul(z[t][h], w_q[t]), sg));
          qh = cadd(qh, cscale(cmul(z[t][h], w_p[t]), sg));
        end
        b11 = cmul(pk, cconj(uv(tmap[k].ltf)));
        b12 = cmul(qk, uv(tmap[h].ltf));
        b21 = cconj(cmul(ph, uv(tmap[k].ltf)));
        b22 = cconj(cmul(qh, cconj(uv(tmap[h].ltf))));
        if (tmap[k].kind == TONE_NULL) begin
          b11 = cx(0, 0);
          b21 = cx(0, 0);
        end
        if (tmap[h].kind == TONE_NULL) begin
          b12 = cx(0, 0);
          b22 = cx(0, 0);
        end
        pnum[c][k] = cadd(cmul(b12, cconj(b22)), cmul(cconj(b21), b11));
        pden[c][k] = b22.re ** 2 + b22.im ** 2 + b11.re ** 2 + b11.im ** 2;
      end
      // image terms from the ratio smoothed over the window
      for (int e = 0; e < n_entries; e++) begin
        cx_t wnum, rho;
        real wden;
        int k;
        if (wanted_only || sched[e].kind != ENT_PAIR) continue;
        k = sched[e].k;
        wnum = cx(0, 0);
        wden = 0;
        for (int q = k - int'(cfg.smooth); q <= k + int'(cfg.smooth); q++) begin
          if (q < 1 || q > N / 2 - 1) continue;
          wnum = cadd(wnum, pnum[c][q]);
          wden += pden[c][q];
        end
        rho = (wden > 0) ? cscale(wnum, 1.0 / wden) : cx(0, 0);
        if (rho.re > 32767.0 / 32768.0) rho.re = 32767.0 / 32768.0;
        if (rho.re < -32767.0 / 32768.0) rho.re = -32767.0 / 32768.0;
        if (rho.im > 32767.0 / 32768.0) rho.im = 32767.0 / 32768.0;
        if (rho.im < -32767.0 / 32768.0) rho.im = -32767.0 / 32768.0;
        rho_model[e][c] = rho;
        amod[e][c][1] = cmul(rho, amod[e][c][3]);
        amod[e][c][2] = cmul(cconj(rho), amod[e][c][0]);
      end
      // residual ratio from the moments of every pair
      num = cx(0, 0);
      den = 0;
      for (int k = 1; k < N / 2; k++) begin
        num = cadd(num, pnum[c][k]);
        den += pden[c][k];
      end
      if (wanted_only) begin
        num = cx(0, 0);
        den = 0;
      end
      ratio_model[c] = (den > 0) ? cscale(num, 32768.0 / den) : cx(0, 0);
    end
  endtask

  function automatic void check_term(int e, int c, int i, fgr_cplx_t got);
    real err;
    int gr, gi;
    gr  = int'($signed(got.re));
    gi  = int'($signed(got.im));
    err = $sqrt((gr - amod[e][c][i].re) ** 2 + (gi - amod[e][c][i].im) ** 2);
    if (err > worst) worst = err;
    checked++;
    if (err > 6.0) begin
      errors++;
      if (errors < 20)
        $display(
            "MISMATCH entry %0d chain %0d a%0d got (%0d,%0d) want (%0.1f,%0.1f)",
            e,
            c,
            i,
            gr,
            gi,
            amod[e][c][i].re,
            amod[e][c][i].im
        );
    end
  endfunction

  int weights_worst = 0;
  localparam int LOAD_AFTER[4] = '{3, 20, 45, 70};

  // SMOOTHED RATIO QUOTIENT
  // rho of every stream beat from the window sums that the design divides, computed here
  // from the reciprocal and quotient steps of the library section and compared exactly.
  function automatic int lead_one(longint unsigned value);
    int lead;
    lead = 0;
    for (int b = 0; b < 64; b++) if (value[b]) lead = b;
    return lead;
  endfunction

  function automatic longint unsigned mant18(longint unsigned value, int lead);
    return (lead >= 17) ? (value >> (lead - 17)) : (value << (17 - lead));
  endfunction

  function automatic int ratio_quotient(longint num, longint unsigned den);
    longint unsigned d, dn, seed, prod, z, a, m;
    longint t, corr, mant;
    int e, l, r, idx;
    bit neg;
    d = (den == 0) ? 1 : den;
    e = lead_one(d);
    dn = mant18(d, e);
    idx = int'((dn >> 10) % 128);
    seed = ((64'd1 << 21) / (257 + 2 * idx) + 1) >> 1;
    prod = dn * seed;
    t = (longint'(64'd1 << 29) - longint'(prod)) >>> 5;
    corr = longint'(seed) * t;
    mant = longint'(seed << 6) + ((corr + (64'sd1 <<< 17)) >>> 18);
    neg = (num < 0);
    a = neg ? longint'(-num) : longint'(num);
    if (a == 0) return 0;
    l = lead_one(a);
    r = 35 - 15 + e - l;
    z = mant18(a, l) * longint'(mant);
    if (r < 1) m = 65535;
    else if (r > 36) m = 0;
    else begin
      m = (z + (64'd1 << (r - 1))) >> r;
      if (m > 65535) m = 65535;
    end
    if (m > 32767) m = 32767;
    return neg ? -int'(m) : int'(m);
  endfunction

  longint ratio_re_q[$];
  longint ratio_im_q[$];
  longint unsigned ratio_den_q[$];
  int ratio_checked = 0;

  // sampled between edges, where the design's registers are settled
  always @(negedge i_clk) begin
    if (!i_rst_n) begin
      ratio_re_q.delete();
      ratio_im_q.delete();
      ratio_den_q.delete();
    end else if (u_dut.u_smooth.s2_vld) begin
      ratio_re_q.push_back(longint'(u_dut.u_smooth.s2_num_re));
      ratio_im_q.push_back(longint'(u_dut.u_smooth.s2_num_im));
      ratio_den_q.push_back(longint'(u_dut.u_smooth.s2_den));
    end
    if (i_rst_n && u_dut.u_smooth.o_rho_vld && ratio_den_q.size() > 0) begin
      longint num_re, num_im;
      longint unsigned den;
      int want_re, want_im;
      num_re  = ratio_re_q.pop_front();
      num_im  = ratio_im_q.pop_front();
      den     = ratio_den_q.pop_front();
      want_re = ratio_quotient(num_re, den);
      want_im = ratio_quotient(num_im, den);
      ratio_checked++;
      if (int'(u_dut.u_smooth.o_rho.re) != want_re || int'(u_dut.u_smooth.o_rho.im) != want_im)
      begin
        errors++;
        if (errors < 20)
          $display("MISMATCH rho got (%0d,%0d) want (%0d,%0d) from (%0d,%0d) / %0d",
                   int'(u_dut.u_smooth.o_rho.re), int'(u_dut.u_smooth.o_rho.im), want_re,
                   want_im, num_re, num_im, den);
      end
    end
  end

  localparam int LATE_NEVER = 100000;
  localparam int NO_INC_LATE = 32'h7fff_ffff;
  localparam int HOLD_DEPTH = 128;

  task automatic drive_late_phase(int t, int late, int since, ref bit sent);
    if (!sent && since == late) begin
      tph_vld <= 1'b1;
      tph_idx <= NTRAIN_W'(t);
      tph <= 16'(phase[t]);
      sent = 1'b1;
    end else begin
      tph_vld <= 1'b0;
    end
  endtask

  // WHOLE-BURST NOISE
  // Bit-exact integer model of the spec's whole-burst noise, kept per slot.
  longint bs_sum  [2][MAX_CHAINS];
  longint bs_cnt  [2][MAX_CHAINS];
  int     bs_e0   [2][MAX_CHAINS];
  int     bs_sh   [2][MAX_CHAINS];
  int     bs_idx  [2];
  int     bs_mask [2];
  typedef struct {
    longint clk;
    int slot;
    logic [MAX_CHAINS-1:0][15:0] value;
  } bnoise_t;
  bnoise_t bnoise_q[$];
  longint  last_data_clk;

  always @(posedge i_clk) begin
    if (bnoise_vld) bnoise_q.push_back('{clk: clk_count, slot: int'(bnoise_slot), value: bnoise});
  end

  function automatic void add_power(int slot, int c, fgr_cplx_t v, int d);
    longint p;
    if (d > 3) d = 3;
    if (d < -15) d = -15;
    p = longint'($signed(v.re)) * longint'($signed(v.re)) +
        longint'($signed(v.im)) * longint'($signed(v.im));
    bs_sum[slot][c] += (d >= 0) ? (p << (2 * d)) : (p >> (-2 * d));
    bs_cnt[slot][c]++;
  endfunction

  task automatic account_training(int slot, int n_train, bit [NUM_CHAINS-1:0] m);
    bs_idx[slot]  = 0;
    bs_mask[slot] = int'(m);
    for (int c = 0; c < NUM_CHAINS; c++) begin
      int emax;
      bs_sum[slot][c] = 0;
      bs_cnt[slot][c] = 0;
      bs_e0[slot][c]  = sym_exp[0][c];
      emax = sym_exp[0][c];
      for (int t = 0; t < n_train; t++) begin
        if (sym_exp[t][c] > emax) emax = sym_exp[t][c];
        for (int tn = 0; tn < N; tn++) begin
          if (tmap[tn].kind == TONE_NULL) add_power(slot, c, y[t][c][tn], sym_exp[t][c] - sym_exp[0][c]);
        end
      end
      bs_sh[slot][c] = (emax - bs_e0[slot][c] > 15) ? 15 : emax - bs_e0[slot][c];
    end
  endtask

  // the smallest x in 0..3 with floor((num >> 2x) / count) below 2^bits
  function automatic int scale_of(longint num, longint count, int bits);
    for (int x = 0; x < 3; x++) if ((num >> (2 * x)) < (count << bits)) return x;
    return 3;
  endfunction

  // training noise scale x(c), from the training sums that account_training leaves
  function automatic int noise_scale_model(int slot, int c);
    return scale_of(bs_sum[slot][c] >>> (4 + 2 * bs_sh[slot][c]),
                    (bs_cnt[slot][c] > 0) ? bs_cnt[slot][c] : 1, 16);
  endfunction

  // record value: scale in bits 15:14, mantissa in 13:0
  function automatic int bnoise_model(int slot, int c);
    longint num, count, q;
    int b;
    num = bs_sum[slot][c] >>> (4 + 2 * bs_sh[slot][c]);
    if (num > (longint'(1) << 49) - 1) num = (longint'(1) << 49) - 1;
    count = (bs_cnt[slot][c] > 0) ? bs_cnt[slot][c] : 1;
    b = scale_of(num, count, 14);
    q = (num >> (2 * b)) / count;
    if (q > 16383) q = 16383;
    if (q < 1) q = 1;
    return (b << 14) | int'(q);
  endfunction

  // one data symbol of a slot, every enabled chain, with its exponent moved by -1 to +2
  task automatic send_data(int slot, bit last, bit [NUM_CHAINS-1:0] m, bit drop = 0);
    int ex[MAX_CHAINS];
    for (int c = 0; c < NUM_CHAINS; c++) ex[c] = bs_e0[slot][c] + (bs_idx[slot] % 4) - 1;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (!m[c]) continue;
      for (int i = 0; i < N; i++) begin
        int tn;
        fgr_cplx_t v;
        tn = 0;
        for (int b = 0; b < n_log2; b++) tn |= ((i >> b) & 1) << (n_log2 - 1 - b);
        if (tmap[tn].kind == TONE_NULL) begin
          v = '{re: 16'($rtoi(data_sd * gauss())), im: 16'($rtoi(data_sd * gauss()))};
          if (!drop) add_power(slot, c, v, ex[c] - bs_e0[slot][c]);
        end else begin
          v = '{re: 16'($urandom_range(0, 1) ? 3000 : -3000),
                im: 16'($urandom_range(0, 1) ? 3000 : -3000)};
        end
        tone_vld <= 1'b1;
        tone.tag <= '0;
        tone.tag.train <= 1'b0;
        tone.tag.slot <= SLOT_W'(slot);
        tone.tag.idx <= NSYM_W'(bs_idx[slot]);
        tone.tag.last <= last;
        tone.tag.drop <= drop;
        for (int cc = 0; cc < NUM_CHAINS; cc++) tone.tag.exp[cc] <= EXP_W'(ex[cc]);
        tone.chain <= CHAIN_W'(c);
        tone.tone <= TONE_W'(tn);
        tone.last <= (i == N - 1);
        tone.y <= v;
        @(posedge i_clk);
      end
    end
    tone_vld <= 1'b0;
    last_data_clk = clk_count;
    bs_idx[slot]++;
    repeat (16) @(posedge i_clk);
  endtask

  // The pulse of a slot's last data symbol, bit-exact, or no pulse when none is due.
  task automatic check_bnoise(int slot, bit due, string name);
    repeat (80) @(posedge i_clk);
    if (!due) begin
      if (bnoise_q.size() != 0) begin
        errors++;
        $display("MISMATCH %s: whole-burst noise pulse where none is due", name);
      end
      bnoise_q.delete();
      return;
    end
    if (bnoise_q.size() != 1) begin
      errors++;
      $display("MISMATCH %s: %0d whole-burst noise pulses", name, bnoise_q.size());
      bnoise_q.delete();
      return;
    end
    if (bnoise_q[0].slot != slot) begin
      errors++;
      $display("MISMATCH %s: whole-burst noise of slot %0d, want %0d", name, bnoise_q[0].slot,
               slot);
    end
    if (bnoise_q[0].clk - last_data_clk > 64) begin
      errors++;
      $display("MISMATCH %s: whole-burst noise %0d clocks after the last tone", name,
               bnoise_q[0].clk - last_data_clk);
    end
    $display("MEASURE est_bnoise_%s %0d clocks after the last tone", name,
             bnoise_q[0].clk - last_data_clk);
    for (int c = 0; c < NUM_CHAINS; c++) begin
      int want;
      want = bs_mask[slot][c] ? bnoise_model(slot, c) : 1;
      checked++;
      if (int'(bnoise_q[0].value[c]) != want) begin
        errors++;
        $display("MISMATCH %s: whole-burst noise chain %0d got %0d want %0d (sum %0d count %0d)",
                 name, c, bnoise_q[0].value[c], want, bs_sum[slot][c], bs_cnt[slot][c]);
      end
    end
    bnoise_q.delete();
  endtask

  // RUN ONE BURST
  // late: clocks from the first tone of symbol t >= 1 to its phase, -1 for a phase
  // written ahead of the symbol, LATE_NEVER for one that arrives only after the burst
  // inc_late, when set, replaces inc ten clocks after the last training tone, before the
  // clock in which est decides img_off
  task automatic run_burst(int n_train, int inc, bit [NUM_CHAINS-1:0] m, string name,
                           bit shuffle = 0, int late = -1, int inc_late = NO_INC_LATE,
                           int slot = 1, int inter_slot = -1, int inter_last = -1,
                           int load_after = -1, int pend_flush = -1);
    /*verilator no_inline_task*/
    int beats, expect_beats, base, cyc, since, late_before, ready_wait;
    bit sent;
    int order[NMAX];
    bit wo, got_noise;
    base = errors;
    noise_clk = -1;
    first_beat_clk = -1;
    cfg.chain_mask = '0;
    cfg.chain_mask[NUM_CHAINS-1:0] = m;
    nco_inc = NCO_W'(inc);
    weights(n_train, inc);
    wo = rot_wo;
    make_training(n_train);
    if (late == LATE_NEVER) begin
      for (int t = 1; t < n_train; t++) mphase[t] = 0;
    end
    model(n_train, wo, m);
    late_before = int'(u_dut.u_hold.late_tones_r);
    @(posedge i_clk);
    nco_load <= 1'b1;
    nco_load_slot <= SLOT_W'(slot);
    // a load after the plan replaces the increment of an earlier one
    if (load_after >= 0) nco_inc <= NCO_W'(inc + 30000);
    @(posedge i_clk);
    nco_load <= 1'b0;
    nco_inc <= NCO_W'(inc);
    plan_vld <= 1'b1;
    plan.slot <= SLOT_W'(slot);
    plan.n_train <= NTRAIN_W'(n_train);
    @(posedge i_clk);
    plan_vld <= 1'b0;
    if (load_after >= 0) begin
      repeat (load_after) @(posedge i_clk);
      nco_load <= 1'b1;
      @(posedge i_clk);
      nco_load <= 1'b0;
    end
    // the plan and the coarse load come well ahead of the first training tone
    ready_wait = 0;
    @(posedge i_clk);
    while (!u_dut.weight_ready && ready_wait < 400) begin
      @(posedge i_clk);
      ready_wait++;
    end
    if (ready_wait > weights_worst) weights_worst = ready_wait;
    repeat (130 - ready_wait) @(posedge i_clk);
    for (int t = 0; t < n_train; t++) begin
      sent  = 1'b0;
      since = 0;
      if (t == 0 || late < 0) begin
        tph_vld <= 1'b1;
        tph_idx <= NTRAIN_W'(t);
        tph <= 16'(phase[t]);
        @(posedge i_clk);
        tph_vld <= 1'b0;
        sent = 1'b1;
      end
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (!m[c]) continue;
        // bit-reversed like the FFT, or a random order that the pair logic must also take
        for (int i = 0; i < N; i++) begin
          order[i] = 0;
          for (int b = 0; b < n_log2; b++) order[i] |= ((i >> b) & 1) << (n_log2 - 1 - b);
        end
        if (shuffle) begin
          for (int i = N - 1; i > 0; i--) begin
            int j, swap;
            j = $urandom_range(0, i);
            swap = order[i];
            order[i] = order[j];
            order[j] = swap;
          end
        end
        for (int i = 0; i < N; i++) begin
          int tn;
          tn = order[i];
          tone_vld <= 1'b1;
          tone.tag <= '0;
          tone.tag.train <= 1'b1;
          tone.tag.slot <= SLOT_W'(slot);
          tone.tag.idx <= NSYM_W'(t);
          for (int cc = 0; cc < NUM_CHAINS; cc++) tone.tag.exp[cc] <= EXP_W'(sym_exp[t][cc]);
          tone.chain <= CHAIN_W'(c);
          tone.tone <= TONE_W'(tn);
          tone.last <= (i == N - 1);
          tone.y <= y[t][c][tn];
          drive_late_phase(t, late, since, sent);
          @(posedge i_clk);
          since++;
        end
      end
      tone_vld <= 1'b0;
      for (int i = 0; i < 30 || (!sent && late != LATE_NEVER); i++) begin
        if (i == 10 && t == n_train - 1 && inc_late != NO_INC_LATE) nco_inc = NCO_W'(inc_late);
        drive_late_phase(t, late, since, sent);
        @(posedge i_clk);
        since++;
      end
      // data of the other slot between this burst's training symbols
      if (inter_slot >= 0 && t < n_train - 1) send_data(inter_slot, t == inter_last, m);
    end
    tph_vld <= 1'b0;
    account_training(slot, n_train, m);
    expect_beats = n_entries * $countones(m);
    beats = 0;
    got_noise = 0;
    cyc = 0;
    eq_ready_drv <= 1'b0;
    while (beats < expect_beats && cyc < 4000) begin
      @(posedge i_clk);
      cyc++;
      if (cyc == 100) eq_ready_drv <= 1'b1;
      // the next burst's plan is flushed while this estimate waits, or while it streams
      if (pend_flush >= 0) begin
        if (cyc == 20) begin
          plan_vld <= 1'b1;
          plan.slot <= SLOT_W'(slot ^ 1);
          plan.n_train <= NTRAIN_W'(2);
        end
        if (cyc == 21) plan_vld <= 1'b0;
        if (cyc == pend_flush) flush <= 2'(1 << (slot ^ 1));
        if (cyc == pend_flush + 1) flush <= '0;
      end
      // With one training symbol the pulse can come before the last tone's clock has passed
      // here. Its values hold until the next pulse, so they are checked in the first clock.
      if (noise_vld || (!got_noise && cyc == 1 && noise_clk >= 0)) begin
        got_noise = 1;
        if (beats != 0) begin
          errors++;
          $display("MISMATCH noise after the first beat");
        end
        if (img_off != wo) begin
          errors++;
          $display("MISMATCH img_off %0d want %0d", img_off, wo);
        end
        for (int c = 0; c < NUM_CHAINS; c++) begin
          real want;
          int  ratio_re;
          int  ratio_im;
          int  x;
          if (!m[c]) continue;
          // a raised exponent carries the estimate and its noise
          x = noise_scale_model(slot, c);
          if (x != 0) begin
            for (int e = 0; e < n_entries; e++)
              for (int i = 0; i < 4; i++) amod[e][c][i] = cscale(amod[e][c][i], 2.0 ** (-x));
          end
          want = noise_model[c] / (4.0 ** x);
          if (want < 1.0) want = 1.0;
          if (noise[c] > want * 1.03 + 2 || noise[c] < want * 0.97 - 2) begin
            errors++;
            $display("MISMATCH noise chain %0d got %0d want %0.1f", c, noise[c], want);
          end
          ratio_re = int'(ratio[c].re);
          ratio_im = int'(ratio[c].im);
          // a missed phase leaves a ratio far beyond the double model's 4 LSB reach
          if (late != LATE_NEVER &&
              (ratio_re - ratio_model[c].re) ** 2 + (ratio_im - ratio_model[c].im) ** 2 >
              (4.0 * rot_gain) ** 2)
          begin
            errors++;
            $display("MISMATCH ratio chain %0d got (%0d,%0d) want (%0.1f,%0.1f)", c, ratio_re,
                     ratio_im, ratio_model[c].re, ratio_model[c].im);
          end
          if (!wo && c == 0) begin
            $display("MEASURE est_ratio_%s_chain0 %0d %0d want %0.1f %0.1f", name, ratio_re,
                     ratio_im, ratio_model[c].re, ratio_model[c].im);
          end
          if (texp[c] != EXP_W'(((c == 0 && n_train > 1) ? 1 : 0) + x)) begin
            errors++;
            $display("MISMATCH texp chain %0d got %0d with scale %0d", c, $signed(texp[c]), x);
          end
          if (x != 0) $display("MEASURE est_noise_scale_%s_chain%0d %0d noise %0d", name, c, x,
                               noise[c]);
        end
      end
      if (est_vld) begin
        if ($isunknown(est)) begin
          errors++;
          $display("MISMATCH unknown bits in a beat");
        end
        if (fade_k >= 0 && sched[est.entry].k == TONE_W'(fade_k) && !wo) begin
          real m12, m22, m21, m11;
          m12 = $sqrt(real'($signed(est.a12.re)) ** 2 + real'($signed(est.a12.im)) ** 2);
          m22 = $sqrt(real'($signed(est.a22.re)) ** 2 + real'($signed(est.a22.im)) ** 2);
          m21 = $sqrt(real'($signed(est.a21.re)) ** 2 + real'($signed(est.a21.im)) ** 2);
          m11 = $sqrt(real'($signed(est.a11.re)) ** 2 + real'($signed(est.a11.im)) ** 2);
          if (m12 > m22 * 1.5 + 1 || m21 > m11 * 1.5 + 1) begin
            errors++;
            $display("MISMATCH faded pair image terms above their channel terms");
          end
        end
        if (!eq_ready && cyc < 100) begin
          errors++;
          $display("MISMATCH beat before eq_ready");
        end
        check_term(est.entry, est.chain, 0, est.a11);
        check_term(est.entry, est.chain, 1, est.a12);
        check_term(est.entry, est.chain, 2, est.a21);
        check_term(est.entry, est.chain, 3, est.a22);
        if (est.slot != SLOT_W'(slot)) begin
          errors++;
          $display("MISMATCH slot");
        end
        if (est.last != (beats == expect_beats - 1)) begin
          errors++;
          $display("MISMATCH last flag at beat %0d", beats);
        end
        beats++;
      end
    end
    eq_ready_drv <= 1'b0;
    if (fade_k >= 0 && !wo) begin
      real err, pw;
      int  cnt;
      err = 0;
      pw  = 0;
      cnt = 0;
      for (int e = 0; e < n_entries; e++) begin
        int k;
        k = sched[e].k;
        if (sched[e].kind != ENT_PAIR || k == fade_k || k < fade_k - 2 || k > fade_k + 2) continue;
        for (int c = 0; c < NUM_CHAINS; c++) begin
          if (!m[c]) continue;
          err += (rho_model[e][c].re - rho_true.re) ** 2 + (rho_model[e][c].im - rho_true.im) ** 2;
          pw += rho_true.re ** 2 + rho_true.im ** 2;
          cnt++;
        end
      end
      $display("MEASURE est_model_neighbour_ratio_error_%s %0.1f dB over %0d ratios", name,
               10.0 * $log10(err / pw), cnt);
    end
    if (!got_noise) begin
      errors++;
      $display("MISMATCH no noise pulse");
    end
    if (beats != expect_beats) begin
      errors++;
      $display("MISMATCH %0d beats of %0d", beats, expect_beats);
    end
    repeat (200) @(posedge i_clk);
    if (late >= HOLD_DEPTH && int'(u_dut.u_hold.late_tones_r) == late_before) begin
      errors++;
      $display("MISMATCH no late tone counted");
    end
    if (late >= 0 && late < HOLD_DEPTH && int'(u_dut.u_hold.late_tones_r) != late_before) begin
      errors++;
      $display("MISMATCH %0d tones taken before their phase",
               int'(u_dut.u_hold.late_tones_r) - late_before);
    end
    $display("burst %s: %0d errors, img_off %0d, D/n_train^2 %0.3f", name, errors - base, wo,
             rot_cond);
  endtask


  // BURSTS ENDED BY A FLUSH
  // training tones of symbol t from position `from` on, over the enabled chains in the
  // FFT's order, with the burst's own values or with other ones
  task automatic send_train(int slot, int t, bit [NUM_CHAINS-1:0] m, int from, int count,
                            bit foreign = 0);
    /*verilator no_inline_task*/
    int chains[$];
    for (int c = 0; c < NUM_CHAINS; c++) if (m[c]) chains.push_back(c);
    for (int k = from; k < from + count && k < chains.size() * N; k++) begin
      int c, pos, tn;
      c = chains[k/N];
      pos = k % N;
      tn = 0;
      for (int b = 0; b < n_log2; b++) tn |= ((pos >> b) & 1) << (n_log2 - 1 - b);
      tone_vld <= 1'b1;
      tone.tag <= '0;
      tone.tag.train <= 1'b1;
      tone.tag.slot <= SLOT_W'(slot);
      tone.tag.idx <= NSYM_W'(t);
      for (int cc = 0; cc < NUM_CHAINS; cc++) tone.tag.exp[cc] <= EXP_W'(sym_exp[t][cc]);
      tone.chain <= CHAIN_W'(c);
      tone.tone <= TONE_W'(tn);
      tone.last <= (pos == N - 1);
      tone.y <= foreign ? '{re: 16'($rtoi(3000.0 * gauss())), im: 16'($rtoi(3000.0 * gauss()))} :
          y[t][c][tn];
      @(posedge i_clk);
    end
  endtask

  // a burst whose training stops after `cut` tones of symbol cut_sym; the caller flushes it
  task automatic cut_burst(int n_train, bit [NUM_CHAINS-1:0] m, int slot, int cut_sym, int cut);
    /*verilator no_inline_task*/
    cfg.chain_mask = '0;
    cfg.chain_mask[NUM_CHAINS-1:0] = m;
    nco_inc = '0;
    weights(n_train, 0);
    make_training(n_train);
    @(posedge i_clk);
    nco_load <= 1'b1;
    nco_load_slot <= SLOT_W'(slot);
    @(posedge i_clk);
    nco_load <= 1'b0;
    plan_vld <= 1'b1;
    plan.slot <= SLOT_W'(slot);
    plan.n_train <= NTRAIN_W'(n_train);
    @(posedge i_clk);
    plan_vld <= 1'b0;
    while (!u_dut.weight_ready) @(posedge i_clk);
    repeat (20) @(posedge i_clk);
    for (int t = 0; t <= cut_sym; t++) begin
      tph_vld <= 1'b1;
      tph_idx <= NTRAIN_W'(t);
      tph <= 16'(phase[t]);
      @(posedge i_clk);
      tph_vld <= 1'b0;
      send_train(slot, t, m, 0, (t < cut_sym) ? $countones(m) * N : cut);
      if (t < cut_sym) begin
        tone_vld <= 1'b0;
        repeat (10) @(posedge i_clk);
      end
    end
  endtask

  // bank writes from the clock after the flush on, which must be none
  int late_writes;

  task automatic count_writes(int clocks);
    late_writes = 0;
    @(posedge i_clk);
    repeat (clocks) begin
      @(negedge i_clk);
      if (u_dut.u_acc.u_bank_lo.i_b_en || u_dut.u_acc.u_bank_hi.i_b_en) late_writes++;
    end
  endtask

  initial begin
    int seed;
    bit [NUM_CHAINS-1:0] m;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checked = 0;
    worst = 0;
    cfg = '0;
    cfg.fft_log2 = 4'd6;
    cfg.cp = 8'd16;
    cfg.img_cfo_limit = 16'h1000;
    cfg.smooth = 3'd2;
    plan_vld = 1'b0;
    plan = '0;
    tone_vld = 1'b0;
    tone = '0;
    tph_vld = 1'b0;
    tph_idx = '0;
    tph = '0;
    flush = '0;
    nco_inc = '0;
    nco_load = 1'b0;
    nco_load_slot = '0;
    eq_ready_drv = 1'b0;
    eq_follow = 1'b0;
    build_tables(1'b0);
    repeat (5) @(posedge i_clk);
    i_rst_n = 1'b1;
    repeat (5) @(posedge i_clk);
    for (int nt = 1; nt <= 4; nt++) begin
      for (int nc = 1; nc <= NUM_CHAINS; nc += (NUM_CHAINS > 1 ? NUM_CHAINS - 1 : 1)) begin
        m = '0;
        for (int c = 0; c < nc; c++) m[c] = 1'b1;
        run_burst(nt, 0, m, $sformatf("ntrain%0d_chains%0d", nt, nc), 1'b0, -1);
      end
      if (nt > 1) begin
        // u_t is constant at these increments, so the image columns must be off
        run_burst(nt, 52429, m, $sformatf("ntrain%0d_62k5", nt), 1'b0, -1);
        run_burst(nt, -157286, m, $sformatf("ntrain%0d_m187k5", nt), 1'b0, -1);
        run_burst(nt, 0, m, $sformatf("ntrain%0d_inc_late", nt), 1'b0, -1, 52429);
        run_burst(nt, 0, m, $sformatf("ntrain%0d_shuffled", nt), 1'b1, -1);
      end
    end

    // image rotation between training symbols at 0, +20, -50 and +200 kHz, at N = 64 and
    // at the build's largest N
    m = '1;
    for (int size = 0; size < 2; size++) begin
      n_log2 = (size == 0) ? 6 : FFT_LOG2_MAX;
      N = 1 << n_log2;
      cfg.fft_log2 = 4'(n_log2);
      cfg.cp = 8'((size == 0) ? 16 : N / 8);
      build_tables(1'b0);
      for (int nt = 2; nt <= 4; nt++) begin
        run_burst(nt, 0, m, $sformatf("rot_n%0d_ntrain%0d_0k", N, nt));
        run_burst(nt, 16777, m, $sformatf("rot_n%0d_ntrain%0d_20k", N, nt));
        run_burst(nt, -41943, m, $sformatf("rot_n%0d_ntrain%0d_m50k", N, nt));
        run_burst(nt, 167772, m, $sformatf("rot_n%0d_ntrain%0d_200k", N, nt));
      end
    end
    n_log2 = 6;
    N = 64;
    cfg.fft_log2 = 4'd6;
    cfg.cp = 8'd16;
    build_tables(1'b0);

    // the slot's coarse load after the plan, in the angles, the rotations and the divisions
    foreach (LOAD_AFTER[i]) begin
      run_burst(3, -41943, m, $sformatf("load_after%0d", LOAD_AFTER[i]), 1'b0, -1, NO_INC_LATE,
                1, -1, -1, LOAD_AFTER[i]);
    end

    // phase of symbols t >= 1 after their first tone, held and overflow or time-out
    for (int nc = 1; nc <= NUM_CHAINS; nc += (NUM_CHAINS > 1 ? NUM_CHAINS - 1 : 1)) begin
      m = '0;
      for (int c = 0; c < nc; c++) m[c] = 1'b1;
      run_burst(2, 0, m, $sformatf("late20_chains%0d", nc), 1'b0, 20);
      run_burst(4, 0, m, $sformatf("late60_chains%0d", nc), 1'b0, 60);
      run_burst(2, 0, m, $sformatf("late_never_chains%0d", nc), 1'b0, LATE_NEVER);
    end

    // smoothing off, widest, and a pair faded 30 dB on every chain
    m = '1;
    for (int w = 0; w <= 7; w += 7) begin
      cfg.smooth = 3'(w);
      run_burst(2, 0, m, $sformatf("smooth%0d", w));
      run_burst(4, 0, m, $sformatf("smooth%0d_ntrain4", w), 1'b1);
    end
    for (int w = 0; w <= 2; w += 2) begin
      cfg.smooth = 3'(w);
      fade_k = 12;
      run_burst(2, 0, m, $sformatf("faded_smooth%0d", w));
      fade_k = 1;
      run_burst(2, 0, m, $sformatf("faded_edge_smooth%0d", w));
      fade_k = -1;
    end
    cfg.smooth = 3'd2;

    // whole-burst noise: one burst, then two bursts whose data and training overlap
    m = '1;
    run_burst(2, 0, m, "bnoise_single");
    for (int d = 0; d < 5; d++) send_data(1, d == 4, m);
    check_bnoise(1, 1, "single");
    run_burst(3, 0, m, "bnoise_a", 1'b0, -1, NO_INC_LATE, 1);
    for (int d = 0; d < 3; d++) send_data(1, 0, m);
    run_burst(3, 0, m, "bnoise_b", 1'b0, -1, NO_INC_LATE, 0, 1, 1);
    check_bnoise(1, 1, "overlap_a");
    for (int d = 0; d < 4; d++) send_data(0, d == 3, m);
    check_bnoise(0, 1, "overlap_b");

    // a flushed slot and a dropped last symbol give no pulse
    run_burst(2, 0, m, "bnoise_flush");
    send_data(1, 0, m);
    @(posedge i_clk);
    flush <= 2'b10;
    @(posedge i_clk);
    flush <= 2'b00;
    send_data(1, 1, m);
    check_bnoise(1, 0, "flushed");
    run_burst(2, 0, m, "bnoise_drop");
    send_data(1, 0, m);
    send_data(1, 1, m, 1);
    check_bnoise(1, 0, "dropped");
    send_data(1, 1, m);
    check_bnoise(1, 1, "after_drop");

    // a flushed pending plan is dropped, while its estimate waits and while it streams
    m = '1;
    run_burst(2, 0, m, "pend_flush_wait", 1'b0, -1, NO_INC_LATE, 1, -1, -1, -1, 40);
    run_burst(2, 0, m, "after_pend_flush_wait");
    run_burst(2, 0, m, "pend_flush_stream", 1'b0, -1, NO_INC_LATE, 1, -1, -1, -1, 105);
    run_burst(2, 0, m, "after_pend_flush_stream");

    // training cut in symbol 1 and flushed, the rest of that symbol still arriving while
    // the next burst of the slot starts
    m = '0;
    for (int c = 0; c < NUM_CHAINS && c < 3; c++) m[c] = 1'b1;
    begin
      int cut, stale;
      cut = ($countones(m) > 1) ? N + 30 : 30;
      stale = $countones(m) * N - cut;
      cut_burst(2, m, 0, 1, cut);
      fork
        begin
          flush <= 2'b01;
          @(posedge i_clk);
          flush <= 2'b00;
        end
        begin
          send_train(0, 1, m, cut, stale, 1'b1);
          tone_vld <= 1'b0;
        end
        begin
          repeat (3) @(posedge i_clk);
          run_burst(2, 0, m, "stale_training", 1'b0, -1, NO_INC_LATE, 0);
        end
      join
    end

    // training cut inside its only symbol, the next plan right behind the flush
    m = '1;
    cut_burst(1, m, 1, 0, ($countones(m) * N) / 2 + 5);
    flush <= 2'b10;
    tone_vld <= 1'b0;
    @(posedge i_clk);
    flush <= 2'b00;
    run_burst(3, 0, m, "cut_preamble");

    // training cut at N = 128, then N = 64 from two clocks after the flush
    n_log2 = 7;
    N = 128;
    cfg.fft_log2 = 4'd7;
    cfg.cp = 8'd8;
    build_tables(1'b0);
    m = '0;
    m[0] = 1'b1;
    cut_burst(4, m, 1, 2, N / 2 + 7);
    flush <= 2'b10;
    tone_vld <= 1'b0;
    fork
      count_writes(40);
      begin
        @(posedge i_clk);
        flush <= 2'b00;
        @(posedge i_clk);
        n_log2 = 6;
        N = 64;
        cfg.fft_log2 = 4'd6;
        cfg.cp = 8'd16;
        build_tables(1'b0);
      end
    join
    $display("MEASURE est_bank_writes_after_flush %0d", late_writes);
    if (late_writes != 0) begin
      errors++;
      $display("MISMATCH %0d tone bank writes after the flush", late_writes);
    end
    m = '1;
    run_burst(2, 0, m, "after_swap");

    // noise beyond the 16-bit range at the training exponent, at about 9 and 5 dB SNR
    m = '1;
    train_sd = 1100.0;
    data_sd = 550.0;
    run_burst(4, 0, m, "snr9");
    for (int d = 0; d < 3; d++) send_data(1, d == 2, m);
    check_bnoise(1, 1, "snr9");
    train_sd = 1700.0;
    data_sd = 850.0;
    run_burst(4, 0, m, "snr5");
    for (int d = 0; d < 3; d++) send_data(1, d == 2, m);
    check_bnoise(1, 1, "snr5");
    // chain 0, whose second training symbol has the higher exponent, at about -1 dB
    train_sd = 3400.0;
    data_sd = 1700.0;
    m = '0;
    m[0] = 1'b1;
    run_burst(4, 0, m, "snr_m1");
    for (int d = 0; d < 3; d++) send_data(1, d == 2, m);
    check_bnoise(1, 1, "snr_m1");
    train_sd = 20.0;
    data_sd = 40.0;

    // the smallest tone map a commit accepts, every chain count
    min_map = 1'b1;
    build_tables(1'b0);
    for (int nc = 1; nc <= NUM_CHAINS; nc += (NUM_CHAINS > 1 ? NUM_CHAINS - 1 : 1)) begin
      m = '0;
      for (int c = 0; c < nc; c++) m[c] = 1'b1;
      run_burst(2, 0, m, $sformatf("min_map_chains%0d", nc));
      for (int d = 0; d < 3; d++) send_data(1, d == 2, m);
      check_bnoise(1, 1, $sformatf("min_map_chains%0d", nc));
    end
    min_map = 1'b0;

    // latency after training, N = 64, every chain, 33 entries
    build_tables(1'b1);
    m = '1;
    eq_follow = 1'b1;
    run_burst(2, 0, m, "timing", 1'b0, -1);
    eq_follow = 1'b0;
    $display("MEASURE est_last_tone_to_noise_vld %0d clocks N=%0d chains=%0d entries=%0d",
             noise_clk - last_tone_clk, N, NUM_CHAINS, n_entries);
    $display("MEASURE est_last_tone_to_first_beat %0d clocks N=%0d chains=%0d entries=%0d",
             first_beat_clk - last_tone_clk, N, NUM_CHAINS, n_entries);
    if (noise_clk - last_tone_clk != 44 || first_beat_clk - last_tone_clk != 66) begin
      errors++;
      $display("MISMATCH latency after training, want 44 and 66 clocks");
    end

    // one training symbol, whose image columns are off from the start
    eq_follow = 1'b1;
    run_burst(1, 0, m, "timing_ntrain1", 1'b0, -1);
    eq_follow = 1'b0;
    $display("MEASURE est_last_tone_to_noise_vld_ntrain1 %0d clocks N=%0d chains=%0d entries=%0d",
             noise_clk - last_tone_clk, N, NUM_CHAINS, n_entries);
    $display("MEASURE est_last_tone_to_first_beat_ntrain1 %0d clocks N=%0d chains=%0d entries=%0d",
             first_beat_clk - last_tone_clk, N, NUM_CHAINS, n_entries);
    if (noise_clk - last_tone_clk != 22 || first_beat_clk - last_tone_clk != 35) begin
      errors++;
      $display("MISMATCH latency after one training symbol, want 22 and 35 clocks");
    end
    if (weights_worst > 330) begin
      errors++;
      $display("MISMATCH burst weights ready after %0d clocks, want at most 330", weights_worst);
    end
    $display("MEASURE est_weights_ready %0d clocks after the plan at most", weights_worst);
    $display("MEASURE est_rho_exact %0d quotients", ratio_checked);
    if (ratio_checked == 0) begin
      errors++;
      $display("MISMATCH no smoothed ratio checked");
    end
    $display("MEASURE est_worst_abs_error %0.2f LSB over %0d terms", worst, checked);
    if (errors == 0 && checked > 0) $display("RESULT PASS");
    else $display("RESULT FAIL %0d mismatches", errors);
    $finish;
  end

  initial begin
    #20ms;
    $display("RESULT FAIL timeout");
    $finish;
  end

endmodule
