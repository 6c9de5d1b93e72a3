// Unit testbench of fgr_eq against a double-precision MMSE model.
module tb_eq
  import fgr_pkg::*;
  import fgr_tb_math_pkg::*;
#(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9
);

  localparam int N = 64;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #5 i_clk = !i_clk;

  // DUT SIGNALS
  fgr_cfg_t                               cfg;
  logic                                   plan_vld;
  logic       [           1:0]            flush;
  fgr_plan_t                              plan;
  logic                                   est_vld;
  fgr_est_t                               est;
  logic                                   noise_vld;
  logic       [MAX_CHAINS-1:0][     15:0] noise;
  logic       [MAX_CHAINS-1:0][EXP_W-1:0] texp;
  logic                                   eq_ready;
  logic       [   ENTRY_W-1:0]            sc_addr;
  fgr_sched_t                             sc;
  logic       [     ENTRY_W:0]            sc_count;
  logic       [     ENTRY_W:0]            sc_pilots;
  logic       [   ENTRY_W-1:0]            sc_last;
  logic                                   sc_last_hi;
  logic                                   sc_lent;
  logic                                   tb_done_vld;
  logic                                   tb_done_pp;
  fgr_tag_t                               tb_done_tag;
  logic                                   tb_rd_vld;
  logic                                   tb_rd_pp;
  logic       [   CHAIN_W-1:0]            tb_rd_chain;
  logic       [    TONE_W-1:0]            tb_rd_k;
  fgr_cplx_t                              tb_lo;
  fgr_cplx_t                              tb_hi;
  logic                                   tb_rel_vld;
  logic                                   tb_rel_pp;
  logic                                   sym_req_vld;
  fgr_tag_t                               sym_req_tag;
  logic                                   sym_go;
  logic                                   sym_drop;
  logic                                   pil_vld;
  fgr_pil_t                               pil;
  logic                                   pc_vld;
  fgr_pcorr_t                             pc;
  logic                                   dt_vld;
  fgr_dtone_t                             dt;
  logic signed [    NCO_W-1:0]            nco_inc = '0;
  logic                                   fe_first = 1'b0;
  logic        [   SIDX_W-1:0]            fe_sidx = '0;
  logic                                   win_vld = 1'b0;
  fgr_win_t                               win = '0;
  logic                                   ncorr_vld = 1'b0;
  fgr_nco_corr_t                          ncorr = '0;
  logic                                   fine_vld = 1'b0;
  logic        [   SLOT_W-1:0]            fine_slot = '0;
  logic signed [    NCO_W-1:0]            fine_inc = '0;
  logic                                   cph_vld = 1'b0;
  logic        [   SLOT_W-1:0]            cph_slot = '0;
  logic signed [  ANGLE_W-1:0]            cph = '0;

  fgr_eq #(
      .NUM_CHAINS  (NUM_CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (cfg),
      .i_plan_vld   (plan_vld),
      .i_plan       (plan),
      .i_flush      (flush),
      .i_est_vld    (est_vld),
      .i_est        (est),
      .i_noise_vld  (noise_vld),
      .i_noise      (noise),
      .i_texp       (texp),
      .o_eq_ready   (eq_ready),
      .i_nco_inc    (nco_inc),
      .i_fe_first   (fe_first),
      .i_fe_sidx    (fe_sidx),
      .i_win_vld    (win_vld),
      .i_win        (win),
      .i_ncorr_vld  (ncorr_vld),
      .i_ncorr      (ncorr),
      .i_fine_vld   (fine_vld),
      .i_fine_slot  (fine_slot),
      .i_fine_inc   (fine_inc),
      .i_cph_vld    (cph_vld),
      .i_cph_slot   (cph_slot),
      .i_cph        (cph),
      .o_sc_addr    (sc_addr),
      .i_sc         (sc),
      .i_sc_count   (sc_count),
      .i_sc_pilots  (sc_pilots),
      .i_sc_last    (sc_last),
      .i_sc_last_hi (sc_last_hi),
      .i_est_sc_addr('0),
      .o_sc_lent    (sc_lent),
      .i_tb_done_vld(tb_done_vld),
      .i_tb_done_pp (tb_done_pp),
      .i_tb_done_tag(tb_done_tag),
      .o_tb_rd_vld  (tb_rd_vld),
      .o_tb_rd_pp   (tb_rd_pp),
      .o_tb_rd_chain(tb_rd_chain),
      .o_tb_rd_k    (tb_rd_k),
      .i_tb_lo      (tb_lo),
      .i_tb_hi      (tb_hi),
      .o_tb_rel_vld (tb_rel_vld),
      .o_tb_rel_pp  (tb_rel_pp),
      .o_sym_req_vld(sym_req_vld),
      .o_sym_req_tag(sym_req_tag),
      .i_sym_go     (sym_go),
      .i_sym_drop   (sym_drop),
      .o_pil_vld    (pil_vld),
      .o_pil        (pil),
      .i_pc_vld     (pc_vld),
      .i_pc         (pc),
      .o_dt_vld     (dt_vld),
      .o_dt         (dt)
  );

  // NCO AND WINDOW MODEL
  // One sample time every four clocks, with i_nco_inc showing inc(u) from the clock after the
  // first beat of u, as cfo drives it. Changes are scheduled by sample time, in order.
  int sidx_now = 0;
  int phase4 = 0;
  int inc_change_at[$];
  int inc_change_to[$];

  function automatic int inc_of(int u);
    int v;
    v = 0;
    foreach (inc_change_at[i]) if (u >= inc_change_at[i]) v = inc_change_to[i];
    return v;
  endfunction

  task automatic nco_change(int at, int inc);
    inc_change_at.push_back(at);
    inc_change_to.push_back(inc);
  endtask

  always @(posedge i_clk) begin
    phase4 <= (phase4 + 1) % 4;
    fe_first <= (phase4 == 3);
    if (phase4 == 3) begin
      fe_sidx  <= SIDX_W'(sidx_now + 1);
      sidx_now <= sidx_now + 1;
    end
    if (fe_first) nco_inc <= NCO_W'(inc_of(int'(fe_sidx)));
  end

  task automatic wait_sample(int u);
    while (sidx_now < u) @(posedge i_clk);
  endtask

  task automatic send_window(int slot, int idx, int wend);
    win <= '0;
    win.tag.slot <= SLOT_W'(slot);
    win.tag.idx <= NSYM_W'(idx);
    win.wend <= SIDX_W'(wend);
    win_vld <= 1'b1;
    @(posedge i_clk);
    win_vld <= 1'b0;
  endtask

  // TONE MAP AND SCHEDULE
  fgr_tmap_t  tmap            [N];
  fgr_sched_t sched           [N];
  int         n_entries;
  int         n_pilot_entries;

  // the schedule answers one clock after the address, as ctl's RAM does
  always_ff @(posedge i_clk) sc <= sched[sc_addr];

  // map 0: guard band, map 1: every tone used, map 2: guard band and tones 3 and 11 null,
  // map 3: every tone used with pilots on tones 1 to 22 (22 pilot entries), map 4: no pilots,
  // map 5: every tone used with pilots on tones 1 to 31 (31 pilot entries)
  int map_mode;

  function automatic fgr_tone_e kind_of(int t);
    if (map_mode == 1) return (t == 7 || t == 21 || t == 43 || t == 57) ? TONE_PILOT : TONE_DATA;
    if (map_mode == 3) return (t >= 1 && t <= 22) ? TONE_PILOT : TONE_DATA;
    if (map_mode == 5) return (t >= 1 && t <= 31) ? TONE_PILOT : TONE_DATA;
    if (map_mode == 4) return (t == 0 || t == 32 || (t >= 27 && t <= 38)) ? TONE_NULL : TONE_DATA;
    if (t == 0 || t == 32 || (t >= 27 && t <= 38)) return TONE_NULL;
    if (map_mode == 2 && (t == 3 || t == 11)) return TONE_NULL;
    if (t == 7 || t == 21 || t == 43 || t == 50) return TONE_PILOT;
    return TONE_DATA;
  endfunction

  task automatic build_tables(bit dc_data);
    /*verilator no_inline_task*/
    int e;
    for (int t = 0; t < N; t++) begin
      tmap[t].kind = kind_of(t);
      if (dc_data && t == 0) tmap[t].kind = TONE_DATA;
      tmap[t].pilot = fgr_uv_e'($urandom_range(0, 3));
      tmap[t].ltf   = fgr_uv_e'($urandom_range(0, 3));
    end
    e = 0;
    for (int pass = 0; pass < 2; pass++) begin
      for (int k = 0; k <= N / 2; k++) begin
        fgr_sched_t s;
        bit pil;
        s.k = TONE_W'(k);
        s.kind = (k == 0) ? ENT_DC : (k == N / 2) ? ENT_NYQ : ENT_PAIR;
        s.mirror = (s.kind == ENT_PAIR) ? TONE_W'(N - k) : TONE_W'(k);
        s.kind_lo = tmap[k].kind;
        s.kind_hi = (k == 0 || k == N / 2) ? tmap[k].kind : tmap[N-k].kind;
        s.pilot_lo = tmap[k].pilot;
        s.pilot_hi = (s.kind == ENT_PAIR) ? tmap[N-k].pilot : UV_P1;
        if (s.kind_lo == TONE_NULL && s.kind_hi == TONE_NULL) continue;
        pil = (s.kind_lo == TONE_PILOT) || (s.kind_hi == TONE_PILOT);
        if (pil != (pass == 0)) continue;
        sched[e] = s;
        e++;
      end
      if (pass == 0) n_pilot_entries = e;
    end
    n_entries = e;
    for (int i = 0; i < n_entries; i++) begin
      if (sched[i].kind_lo == TONE_DATA ||
          (sched[i].kind == ENT_PAIR && sched[i].kind_hi == TONE_DATA)) begin
        sc_last    = ENTRY_W'(i);
        sc_last_hi = (sched[i].kind == ENT_PAIR) && (sched[i].kind_hi == TONE_DATA);
      end
    end
  endtask

  // MODEL STATE
  // A per (entry, chain): a[0]=a11, a[1]=a12, a[2]=a21, a[3]=a22, as sent (integers)
  int        a_re      [         N] [MAX_CHAINS] [4];
  int        a_im      [         N] [MAX_CHAINS] [4];
  int        noise_val [MAX_CHAINS];
  cx_t       x_tx      [         N];
  fgr_cplx_t ybuf      [MAX_CHAINS] [         N];
  int        exp_data  [MAX_CHAINS];
  int        exp_train [MAX_CHAINS];
  cx_t       xhat      [         N];
  real       snr       [         N];
  int        errors;
  int        checked;
  real       worst_err;

  function automatic int sat16(real v);
    int r;
    r = $rtoi(v >= 0 ? v + 0.5 : v - 0.5);
    if (r > 32767) r = 32767;
    if (r < -32768) r = -32768;
    return r;
  endfunction

  // exponent alignment, a floor shift for a negative difference
  function automatic cx_t align_tone(fgr_cplx_t y, int shift);
    int y_re, y_im;
    y_re = int'(y.re);
    y_im = int'(y.im);
    if (shift >= 0) return cx(real'(y_re <<< shift), real'(y_im <<< shift));
    return cx(real'(y_re >>> -shift), real'(y_im >>> -shift));
  endfunction

  function automatic int bitlen(longint value);
    int n;
    n = 0;
    while (value > 0) begin
      n++;
      value = value >>> 1;
    end
    return n;
  endfunction

  // noise reciprocal r(c) = floor(2^26 / noise(c)), so 1/sigma^2 = r(c) * 2^-30
  function automatic real inv_sigma2(int c);
    return real'((longint'(1) <<< 26) / noise_val[c]) / real'(longint'(1) <<< 30);
  endfunction

  // Solve one entry in double precision from the normalized Gram matrix G'. G' is the one
  // step of the specified solve that loses precision by design: an entry whose two diagonal
  // terms differ strongly keeps few bits of the weaker one, which a plain MMSE model misses.
  task automatic model_entry(int e, bit [NUM_CHAINS-1:0] m);
    cx_t g11, g22, g12, det, w[MAX_CHAINS][4], acc0, acc1;
    longint big11, big22, big12_re, big12_im, r;
    longint n11, n22, n12_re, n12_im;
    int gs, s_bits;
    real unit;
    fgr_sched_t s;
    int k, h;
    real inv_s2;
    s   = sched[e];
    k   = s.k;
    h   = (s.kind == ENT_PAIR) ? N - k : k;
    big11 = 256;
    big22 = 256;
    big12_re = 0;
    big12_im = 0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      longint t11, t22, t12_re, t12_im;
      if (!m[c]) continue;
      r = (longint'(1) <<< 26) / noise_val[c];
      t11 = longint'(a_re[e][c][0]) * a_re[e][c][0] + longint'(a_im[e][c][0]) * a_im[e][c][0] +
          longint'(a_re[e][c][2]) * a_re[e][c][2] + longint'(a_im[e][c][2]) * a_im[e][c][2];
      t22 = longint'(a_re[e][c][1]) * a_re[e][c][1] + longint'(a_im[e][c][1]) * a_im[e][c][1] +
          longint'(a_re[e][c][3]) * a_re[e][c][3] + longint'(a_im[e][c][3]) * a_im[e][c][3];
      t12_re = longint'(a_re[e][c][0]) * a_re[e][c][1] + longint'(a_im[e][c][0]) * a_im[e][c][1] +
          longint'(a_re[e][c][2]) * a_re[e][c][3] + longint'(a_im[e][c][2]) * a_im[e][c][3];
      t12_im = longint'(a_re[e][c][0]) * a_im[e][c][1] - longint'(a_im[e][c][0]) * a_re[e][c][1] +
          longint'(a_re[e][c][2]) * a_im[e][c][3] - longint'(a_im[e][c][2]) * a_re[e][c][3];
      big11 += (t11 * r) >>> 22;
      big22 += (t22 * r) >>> 22;
      big12_re += (t12_re * r) >>> 22;
      big12_im += (t12_im * r) >>> 22;
    end

    // normalization to 15 bits
    s_bits = bitlen((big11 > big22) ? big11 : big22);
    gs = (s_bits > 15) ? s_bits - 15 : 0;
    n11 = big11 >>> gs;
    n22 = big22 >>> gs;
    n12_re = big12_re >>> gs;
    n12_im = big12_im >>> gs;
    if (n11 < 1) n11 = 1;
    if (n22 < 1) n22 = 1;
    if (n12_re > 32767) n12_re = 32767;
    if (n12_re < -32767) n12_re = -32767;
    if (n12_im > 32767) n12_im = 32767;
    if (n12_im < -32767) n12_im = -32767;
    unit = 2.0 ** (gs - 8);
    g11 = cx(n11 * unit, 0);
    g22 = cx(n22 * unit, 0);
    g12 = cx(n12_re * unit, n12_im * unit);
    det = cx(g11.re * g22.re - (g12.re ** 2 + g12.im ** 2), 0);
    if (det.re < ((gs < 8) ? 1.0 : unit * unit)) det.re = (gs < 8) ? 1.0 : unit * unit;
    acc0 = cx(0, 0);
    acc1 = cx(0, 0);
    for (int c = 0; c < NUM_CHAINS; c++) begin
      cx_t a11, a12, a21, a22, b0, b1;
      int shift;
      if (!m[c]) continue;
      inv_s2 = inv_sigma2(c);
      a11 = cx(a_re[e][c][0], a_im[e][c][0]);
      a12 = cx(a_re[e][c][1], a_im[e][c][1]);
      a21 = cx(a_re[e][c][2], a_im[e][c][2]);
      a22 = cx(a_re[e][c][3], a_im[e][c][3]);
      // W = G^-1 A^H / sigma^2
      w[c][0] = cscale(cadd(cscale(cconj(a11), g22.re), cscale(cmul(g12, cconj(a12)), -1)),
                       inv_s2 / det.re);
      w[c][1] = cscale(cadd(cscale(cconj(a21), g22.re), cscale(cmul(g12, cconj(a22)), -1)),
                       inv_s2 / det.re);
      w[c][2] = cscale(
          cadd(
              cscale(cmul(cconj(g12), cconj(a11)), -1), cscale(cconj(a12), g11.re)
          ),
          inv_s2 / det.re
      );
      w[c][3] = cscale(
          cadd(
              cscale(cmul(cconj(g12), cconj(a21)), -1), cscale(cconj(a22), g11.re)
          ),
          inv_s2 / det.re
      );
      shift = exp_data[c] - exp_train[c];
      if (shift > 3) shift = 3;
      if (shift < -15) shift = -15;
      if (s.kind == ENT_NYQ) b0 = align_tone(ybuf[c][N/2], shift);
      else b0 = align_tone(ybuf[c][k], shift);
      b1 = (s.kind == ENT_PAIR) ? cconj(align_tone(ybuf[c][h], shift)) : cx(0, 0);
      acc0 = cadd(acc0, cadd(cmul(w[c][0], b0), cmul(w[c][1], b1)));
      acc1 = cadd(acc1, cadd(cmul(w[c][2], b0), cmul(w[c][3], b1)));
    end
    if (s.kind == ENT_NYQ) begin
      xhat[N/2] = acc0;
      snr[N/2]  = det.re / g22.re;
    end else begin
      xhat[k] = acc0;
      snr[k]  = det.re / g22.re;
      if (s.kind == ENT_PAIR) begin
        xhat[h] = cconj(acc1);
        snr[h]  = det.re / g11.re;
      end
    end
  endtask

  // SOLVE WORDS
  // The W, SH and scale words of the solve, computed from the steps of the equalizer section
  // and the library's reciprocal and quotient steps, and compared word for word.
  typedef struct {
    longint re;
    longint im;
  } cl_t;

  int solve_errors;
  int solve_words;

  function automatic cl_t cl_mul(cl_t a, cl_t b);
    cl_t r;
    r.re = a.re * b.re - a.im * b.im;
    r.im = a.re * b.im + a.im * b.re;
    return r;
  endfunction

  function automatic cl_t cl_add(cl_t a, cl_t b);
    cl_t r;
    r.re = a.re + b.re;
    r.im = a.im + b.im;
    return r;
  endfunction

  function automatic cl_t a_conj(int e, int c, int i);
    cl_t r;
    r.re = a_re[e][c][i];
    r.im = -a_im[e][c][i];
    return r;
  endfunction

  function automatic longint top18(longint v);
    int lead;
    lead = bitlen(v) - 1;
    return (lead >= 17) ? (v >>> (lead - 17)) : (v <<< (17 - lead));
  endfunction

  function automatic void recip_model(longint x, output longint mant, output int shift);
    longint d, nd, seed, t, corr;
    int i;
    d = (x < 1) ? 1 : x;
    shift = bitlen(d) - 1;
    nd = top18(d);
    i = int'((nd >>> 10) % 128);
    seed = (((longint'(1) <<< 21) / (257 + 2 * i)) + 1) >>> 1;
    t = ((longint'(1) <<< 29) - nd * seed) >>> 5;
    corr = seed * t;
    mant = seed * 64 + ((corr + (longint'(1) <<< 17)) >>> 18);
  endfunction

  function automatic longint qmul_model(longint num, longint mant, int shift, int frac, int q_w);
    longint a, z, q, q_max;
    int r;
    q_max = (longint'(1) <<< (q_w - 1)) - 1;
    a = (num < 0) ? -num : num;
    if (a == 0) return 0;
    r = 35 - frac + shift - (bitlen(a) - 1);
    z = top18(a) * mant;
    if (r < 1) q = q_max;
    else if (r <= 36) q = clampl((z + (longint'(1) <<< (r - 1))) >>> r, 0, q_max);
    else q = 0;
    return (num < 0) ? -q : q;
  endfunction

  function automatic longint sh_l(longint v, int k);
    return (k >= 0) ? (v >>> k) : (v <<< -k);
  endfunction

  function automatic longint rsh_l(longint v, int d);
    return (d > 0) ? rnd_l(v, d) : (v <<< -d);
  endfunction

  task automatic check_solve(bit [NUM_CHAINS-1:0] m, string name);
    /*verilator no_inline_task*/
    longint rm [MAX_CHAINS];
    int     re [MAX_CHAINS];
    int base;
    base = solve_errors;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      longint mant;
      recip_model(noise_val[c], mant, re[c]);
      rm[c] = mant >>> 1;
    end
    for (int e = 0; e < n_entries; e++) begin
      longint g[4], t[4], gp11, gp22, gp12_re, gp12_im, dm, q, mant, k_all, k;
      longint pc[MAX_CHAINS][8], scale0, scale1, m22, m11;
      int s, qe, n, sh_want, kb, e22, e11;
      int y[MAX_CHAINS][8];
      logic [31:0] sc_got;
      g = '{256, 256, 0, 0};
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (!m[c]) continue;
        t[0] = longint'(a_re[e][c][0]) * a_re[e][c][0] + longint'(a_im[e][c][0]) * a_im[e][c][0]
            + longint'(a_re[e][c][2]) * a_re[e][c][2] + longint'(a_im[e][c][2]) * a_im[e][c][2];
        t[1] = longint'(a_re[e][c][1]) * a_re[e][c][1] + longint'(a_im[e][c][1]) * a_im[e][c][1]
            + longint'(a_re[e][c][3]) * a_re[e][c][3] + longint'(a_im[e][c][3]) * a_im[e][c][3];
        t[2] = cl_add(cl_mul(a_conj(e, c, 0), '{a_re[e][c][1], a_im[e][c][1]}),
                      cl_mul(a_conj(e, c, 2), '{a_re[e][c][3], a_im[e][c][3]})).re;
        t[3] = cl_add(cl_mul(a_conj(e, c, 0), '{a_re[e][c][1], a_im[e][c][1]}),
                      cl_mul(a_conj(e, c, 2), '{a_re[e][c][3], a_im[e][c][3]})).im;
        for (int j = 0; j < 4; j++) begin
          int et;
          et = (bitlen_s(t[j]) > 17) ? bitlen_s(t[j]) - 17 : 0;
          g[j] += sh_l((t[j] >>> et) * rm[c], 13 + re[c] - et);
        end
      end

      // inverse
      s = ((g[0] > g[1]) ? bitlen(g[0]) : bitlen(g[1])) - 15;
      if (s < 0) s = 0;
      gp11 = (g[0] >>> s < 1) ? 1 : g[0] >>> s;
      gp22 = (g[1] >>> s < 1) ? 1 : g[1] >>> s;
      gp12_re = clampl(g[2] >>> s, -32767, 32767);
      gp12_im = clampl(g[3] >>> s, -32767, 32767);
      dm = gp11 * gp22 - gp12_re * gp12_re - gp12_im * gp12_im;
      if (s < 8) dm = (dm < (longint'(1) <<< (2 * (8 - s)))) ? (longint'(1) <<< (2 * (8 - s))) : dm;
      else if (dm < 1) dm = 1;
      recip_model(dm, mant, qe);
      q = mant >>> 1;

      // combiner
      n = -1000;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        cl_t adj[2][2], ah[2][2], mm;
        if (!m[c]) continue;
        k_all = q * rm[c];
        kb = bitlen(k_all) - 17;
        k = k_all >>> kb;
        adj[0][0] = '{gp22, 0};
        adj[0][1] = '{-gp12_re, -gp12_im};
        adj[1][0] = '{-gp12_re, gp12_im};
        adj[1][1] = '{gp11, 0};
        ah[0][0] = a_conj(e, c, 0);
        ah[0][1] = a_conj(e, c, 2);
        ah[1][0] = a_conj(e, c, 1);
        ah[1][1] = a_conj(e, c, 3);
        for (int i = 0; i < 2; i++) begin
          for (int j = 0; j < 2; j++) begin
            mm = cl_add(cl_mul(adj[i][0], ah[0][j]), cl_mul(adj[i][1], ah[1][j]));
            pc[c][4*i+2*j] = mm.re;
            pc[c][4*i+2*j+1] = mm.im;
          end
        end
        for (int i = 0; i < 8; i++) begin
          int em;
          em = (bitlen_s(pc[c][i]) > 17) ? bitlen_s(pc[c][i]) - 17 : 0;
          pc[c][i] = (pc[c][i] >>> em) * k;
          y[c][i] = em + kb - re[c];
          if (bitlen_s(pc[c][i]) + y[c][i] - 15 > n) n = bitlen_s(pc[c][i]) + y[c][i] - 15;
        end
      end
      sh_want = int'(clampl(17 + qe + s - n, 0, 63));

      // scales
      recip_model(gp22, m22, e22);
      recip_model(gp11, m11, e11);
      scale0 = qmul_model(dm, m22, e22 + 26 - s, 26, 17);
      scale1 = qmul_model(dm, m11, e11 + 26 - s, 26, 17);

      solve_words += 2;
      if (int'(u_dut.u_mem.u_sh.g_flop.mem[e]) != sh_want) begin
        solve_errors++;
        if (solve_errors < 20)
          $display("MISMATCH solve %s entry %0d SH got %0d want %0d", name, e,
                   u_dut.u_mem.u_sh.g_flop.mem[e], sh_want);
      end
      sc_got = u_dut.u_mem.u_scale.g_flop.mem[e];
      if (longint'(sc_got[15:0]) != scale0 || longint'(sc_got[31:16]) != scale1) begin
        solve_errors++;
        if (solve_errors < 20)
          $display("MISMATCH solve %s entry %0d scales got %0d %0d want %0d %0d", name, e,
                   sc_got[15:0], sc_got[31:16], scale0, scale1);
      end
      for (int c = 0; c < NUM_CHAINS; c++) begin
        logic [127:0] word;
        if (!m[c]) continue;
        word = u_dut.u_mem.u_w.g_flop.mem[e*NUM_CHAINS+c];
        for (int i = 0; i < 8; i++) begin
          longint want;
          int got;
          want = clampl(rsh_l(pc[c][i], n - y[c][i]), -32768, 32767);
          got = int'($signed(word[(7-i)*16+:16]));
          solve_words++;
          if (longint'(got) != want) begin
            solve_errors++;
            if (solve_errors < 20)
              $display("MISMATCH solve %s entry %0d chain %0d term %0d got %0d want %0d", name, e,
                       c, i, got, want);
          end
        end
      end
    end
    $display("burst %s: %0d solve word mismatches", name, solve_errors - base);
  endtask

  // STIMULUS
  int  noise_lo;
  int  noise_hi;
  bit  image_zero;
  real pilot_gain;

  task automatic make_burst(bit [NUM_CHAINS-1:0] m, int faded_entry);
    /*verilator no_inline_task*/
    for (int c = 0; c < NUM_CHAINS; c++) begin
      noise_val[c] = $urandom_range(noise_lo, noise_hi);
      exp_train[c] = $urandom_range(0, 3) - 1;
      exp_data[c]  = exp_train[c] + $urandom_range(0, 2) - 1;
    end
    for (int t = 0; t < N; t++) begin
      if (tmap[t].kind == TONE_NULL) x_tx[t] = cx(0, 0);
      else if (tmap[t].kind == TONE_PILOT) x_tx[t] = cscale(uv(tmap[t].pilot), pilot_gain);
      else begin
        int lvl_re, lvl_im;
        lvl_re  = $urandom_range(0, 3);
        lvl_im  = $urandom_range(0, 3);
        x_tx[t] = cx((2 * lvl_re - 3) / $sqrt(10.0), (2 * lvl_im - 3) / $sqrt(10.0));
      end
    end
    for (int e = 0; e < n_entries; e++) begin
      fgr_sched_t s;
      s = sched[e];
      for (int c = 0; c < NUM_CHAINS; c++) begin
        real amp;
        amp = (e == faded_entry) ? 0.7 : 2500.0;
        for (int i = 0; i < 4; i++) begin
          a_re[e][c][i] = $rtoi(amp * gauss() * ((i == 1 || i == 2) ? 0.03 : 1.0));
          a_im[e][c][i] = $rtoi(amp * gauss() * ((i == 1 || i == 2) ? 0.03 : 1.0));
        end
        if (image_zero) begin
          a_re[e][c][1] = 0;
          a_im[e][c][1] = 0;
          a_re[e][c][2] = 0;
          a_im[e][c][2] = 0;
        end
        if (s.kind != ENT_PAIR || s.kind_hi == TONE_NULL) begin
          a_re[e][c][1] = 0;
          a_im[e][c][1] = 0;
          a_re[e][c][3] = 0;
          a_im[e][c][3] = 0;
        end
        if (s.kind != ENT_PAIR) begin
          a_re[e][c][2] = 0;
          a_im[e][c][2] = 0;
        end
        if (s.kind == ENT_PAIR && s.kind_lo == TONE_NULL) begin
          a_re[e][c][0] = 0;
          a_im[e][c][0] = 0;
          a_re[e][c][2] = 0;
          a_im[e][c][2] = 0;
        end
      end
    end
    // received tones at the data exponent
    for (int c = 0; c < NUM_CHAINS; c++) begin
      for (int t = 0; t < N; t++) ybuf[c][t] = '0;
      for (int e = 0; e < n_entries; e++) begin
        fgr_sched_t s;
        cx_t a11, a12, a21, a22, yk, yh, xk, xh;
        real sd, scl;
        int k, h;
        s = sched[e];
        k = (s.kind == ENT_NYQ) ? N / 2 : s.k;
        h = N - k;
        a11 = cx(a_re[e][c][0], a_im[e][c][0]);
        a12 = cx(a_re[e][c][1], a_im[e][c][1]);
        a21 = cx(a_re[e][c][2], a_im[e][c][2]);
        a22 = cx(a_re[e][c][3], a_im[e][c][3]);
        xk = x_tx[k];
        xh = (s.kind == ENT_PAIR) ? x_tx[h] : cx(0, 0);
        sd = $sqrt(16.0 * noise_val[c] / 2.0);
        yk = cadd(cadd(cmul(a11, xk), cmul(a12, cconj(xh))), cx(sd * gauss(), sd * gauss()));
        yh = cconj(cadd(cadd(cmul(a21, xk), cmul(a22, cconj(xh))), cx(sd * gauss(), sd * gauss())));
        scl = 2.0 ** (exp_train[c] - exp_data[c]);
        ybuf[c][k] = '{re: 16'(sat16(yk.re * scl)), im: 16'(sat16(yk.im * scl))};
        if (s.kind == ENT_PAIR)
          ybuf[c][h] = '{re: 16'(sat16(yh.re * scl)), im: 16'(sat16(yh.im * scl))};
      end
    end
  endtask

  // TONE BUFFER MODEL
  fgr_cplx_t lo_d1, hi_d1;
  always_ff @(posedge i_clk) begin
    lo_d1 <= ybuf[tb_rd_chain][tb_rd_k];
    hi_d1 <= ybuf[tb_rd_chain][(tb_rd_k==0)?N/2 : N-tb_rd_k];
    tb_lo <= lo_d1;
    tb_hi <= hi_d1;
  end

  // CHECKERS
  bit lms_mode;
  int pil_count, dt_count, pil_last_seen, dt_last_seen;
  int exp_pil, exp_dt, exp_pil_sym;
  int pc_phase, pc_slope;
  int pil_sat;
  int go_delay;
  int est_gap;  // idle clocks after each estimate beat
  int rel_count;
  int last_dt_time;
  int rel_pp_seen[2];
  real tol_abs;

  function automatic void check_x(string what, int tone, fgr_cplx_t got, cx_t want);
    real err;
    int gr, gi;
    gr  = int'($signed(got.re));
    gi  = int'($signed(got.im));
    err = $sqrt((gr - want.re) ** 2 + (gi - want.im) ** 2);
    if (err > worst_err && !(want.re > 32000 || want.re < -32000 || want.im > 32000 || want.im < -32000))
      worst_err = err;
    checked++;
    if (err > tol_abs && !(gr == 32767 || gr == -32768 || gi == 32767 || gi == -32768)) begin
      errors++;
      if (errors < 20)
        $display(
            "MISMATCH %s tone %0d got (%0d,%0d) want (%0.1f,%0.1f)",
            what,
            tone,
            gr,
            gi,
            want.re,
            want.im
        );
    end
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n && pil_vld && !lms_mode) begin
      cx_t want;
      want = cscale(cmul(xhat[pil.tone], cconj(uv(tmap[pil.tone].pilot))), 8192.0);
      check_x("pilot", pil.tone, pil.z, want);
      // a saturated X must give a saturated z of the right sign, never a wrapped one
      if ((want.re > 32800 && int'(pil.z.re) < 32767) || (want.re < -32800 && int'(pil.z.re) > -32767)
          || (want.im > 32800 && int'(pil.z.im) < 32767) ||
          (want.im < -32800 && int'(pil.z.im) > -32767)) begin
        errors++;
        $display("MISMATCH pilot saturation tone %0d got (%0d,%0d)", pil.tone, pil.z.re, pil.z.im);
      end
      if (want.re > 32800 || want.re < -32800 || want.im > 32800 || want.im < -32800) pil_sat++;
      if (pil.first != (pil_count % (exp_pil_sym == 0 ? 1 : exp_pil_sym) == 0)) begin
        errors++;
        $display("MISMATCH pilot first flag");
      end
      pil_count++;
      if (pil.last) pil_last_seen++;
      if (tmap[pil.tone].kind != TONE_PILOT) begin
        errors++;
        $display("MISMATCH pilot on tone %0d", pil.tone);
      end
    end
    if (i_rst_n && dt_vld && !lms_mode) begin
      cx_t want;
      int  ks;
      real theta, sw;
      ks = (dt.tone <= N / 2) ? int'(dt.tone) : int'(dt.tone) - N;
      // the rotation's angle is rounded to 1024 steps per turn
      theta = -(((((pc_phase + ((pc_slope * ks) >>> 4)) & 16'hFFFF) + 32) >> 6) & 1023) * 2.0 * PI /
          1024.0;
      want = cscale(cmul(xhat[dt.tone], cx($cos(theta), $sin(theta))), 8192.0);
      check_x("data", dt.tone, dt.x, want);
      sw = 256.0 * snr[dt.tone];
      if (sw > 65535.0) sw = 65535.0;
      if ((dt.scale - sw) > 0.02 * sw + 2.0 || (sw - dt.scale) > 0.02 * sw + 2.0) begin
        errors++;
        if (errors < 20)
          $display("MISMATCH scale tone %0d got %0d want %0.1f", dt.tone, dt.scale, sw);
      end
      if (tmap[dt.tone].kind != TONE_DATA) begin
        errors++;
        $display("MISMATCH data on tone %0d", dt.tone);
      end
      dt_count++;
      if (dt.last) begin
        dt_last_seen++;
        last_dt_time = cycle;
        if (dt_count != exp_dt * dt_last_seen) begin
          errors++;
          $display("MISMATCH last after %0d of %0d tones", dt_count, exp_dt);
        end
      end
    end
  end

  // PILOT AND CONTROL RESPONDER
  int cycle = 0;
  int tb_reads = 0;
  int lms_overlaps = 0;
  int go_queue[$];
  int req_count = 0;

  always @(posedge i_clk) begin
    cycle++;
    sym_go <= 1'b0;
    pc_vld <= 1'b0;
    if (sym_req_vld) go_queue.push_back(cycle + go_delay - 1);
    if (sym_req_vld) req_count++;
    if (tb_rd_vld) tb_reads++;
    if (go_queue.size() > 0 && go_queue[0] <= cycle) begin
      void'(go_queue.pop_front());
      sym_go <= 1'b1;
    end
    if (tb_rel_vld) begin
      rel_count++;
      rel_pp_seen[tb_rel_pp]++;
    end
    if (pil_vld && pil.last) begin
      pc_vld   <= 1'b1;
      pc.phase <= 16'(pc_phase);
      pc.slope <= 16'(pc_slope);
    end
  end

  // SOLVE TIMING
  // clocks from the first estimate beat of a burst to its first W word and to the solve's end
  int first_beat_at = -1;
  int first_w_at = -1;
  int solve_done_at = -1;

  always @(posedge i_clk) begin
    if (i_rst_n && est_vld && first_beat_at < 0) first_beat_at = cycle;
    if (i_rst_n && u_dut.sv_w_we && first_w_at < 0) first_w_at = cycle;
    if (i_rst_n && u_dut.solve_done && solve_done_at < 0) solve_done_at = cycle;
  end

  // ENTRIES WRITTEN DURING A SOLVE
  // The walk may read an entry as soon as the solve has written it, so the count that
  // gates the walk must follow every written entry while est is still streaming.
  bit est_open = 1'b0;  // a stream has started and its last beat has not come
  int entries_written = 0;
  int entries_behind = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && u_dut.solving_r && !(est_vld && !est_open)
        && int'(u_dut.solved_r) != entries_written) begin
      entries_behind++;
      if (entries_behind == 1) begin
        $display("MISMATCH %0d entries counted as written during the solve, %0d written",
                 u_dut.solved_r, entries_written);
      end
    end
    if (i_rst_n && est_vld && !est_open) entries_written = 0;
    else if (i_rst_n && u_dut.solve_entry_done) entries_written++;
    if (i_rst_n && est_vld) est_open = !est.last;
  end

  // RUN ONE BURST
  int burst_slot = 0;
  int collisions = 0;

  always @(posedge i_clk) begin
    if (tb_rel_vld && tb_done_vld && !tb_done_tag.drop) collisions++;
  end

  task automatic announce(bit pp, bit last, bit drop, int idx = 0);
    tb_done_vld <= 1'b1;
    tb_done_pp <= pp;
    tb_done_tag <= '0;
    tb_done_tag.slot <= SLOT_W'(burst_slot);
    tb_done_tag.idx <= NSYM_W'(idx);
    tb_done_tag.last <= last;
    tb_done_tag.drop <= drop;
    for (int i = 0; i < NUM_CHAINS; i++) tb_done_tag.exp[i] <= EXP_W'(exp_data[i]);
    @(posedge i_clk);
    tb_done_vld <= 1'b0;
  endtask

  task automatic run_burst(bit [NUM_CHAINS-1:0] m, int faded_entry, string name, int mode = 0,
                           int stale_idx = 0);
    /*verilator no_inline_task*/
    int e, c, t0, lat, n_sym;
    int base_err;
    int n_rel;
    int req_before;
    base_err = errors;
    n_rel = (mode == 0 || mode == 3 || mode == 4 || mode == 6) ? 1 : 2;
    rel_count = 0;
    rel_pp_seen = '{0, 0};
    cfg.chain_mask = '0;
    cfg.chain_mask[NUM_CHAINS-1:0] = m;
    make_burst(m, faded_entry);
    for (int i = 0; i < n_entries; i++) model_entry(i, m);
    exp_pil = 0;
    exp_dt  = 0;
    for (int t = 0; t < N; t++) begin
      if (tmap[t].kind == TONE_PILOT) exp_pil++;
      if (tmap[t].kind == TONE_DATA) exp_dt++;
    end
    exp_pil_sym = exp_pil;
    pil_count = 0;
    dt_count = 0;
    pil_last_seen = 0;
    dt_last_seen = 0;
    pc_phase = $urandom_range(0, 65535) - 32768;
    pc_slope = $urandom_range(0, 400) - 200;

    first_beat_at = -1;
    first_w_at = -1;
    solve_done_at = -1;

    // mode 7: the slot's burst is flushed after its window stale_idx, the slot's next plan
    // comes, and only then that window's symbol is announced, which must be released unasked
    if (mode == 7) begin
      send_window(burst_slot, stale_idx, sidx_now - 6);
      repeat (10) @(posedge i_clk);
      flush <= 2'(1 << burst_slot);
      @(posedge i_clk);
      flush <= 2'b00;
      repeat (5) @(posedge i_clk);
      plan_vld <= 1'b1;
      plan.slot <= SLOT_W'(burst_slot);
      @(posedge i_clk);
      plan_vld <= 1'b0;
      repeat (3) @(posedge i_clk);
      req_before = req_count;
      announce(1'b0, 1'b0, 1'b0, stale_idx);
      repeat (20) @(posedge i_clk);
      if (rel_count != 1 || req_count != req_before) begin
        errors++;
        $display("MISMATCH symbol %0d of the flushed burst: %0d releases, %0d requests", stale_idx,
                 rel_count, req_count - req_before);
      end
    end

    // noise, then estimate beats, with the window of data symbol 0 alongside
    @(posedge i_clk);
    noise_vld <= 1'b1;
    for (int i = 0; i < MAX_CHAINS; i++) begin
      noise[i] <= 16'(noise_val[i]);
      texp[i]  <= EXP_W'(exp_train[i]);
    end
    win <= '0;
    win.tag.slot <= SLOT_W'(burst_slot);
    win.wend <= SIDX_W'(sidx_now - 6);
    win_vld <= 1'b1;
    @(posedge i_clk);
    noise_vld <= 1'b0;
    win_vld <= 1'b0;
    @(posedge i_clk);

    // takeover: W still belongs to the other slot until this slot's first tb_done arrives
    if (mode == 4) begin
      repeat (50) @(posedge i_clk);
      if (eq_ready) begin
        errors++;
        $display("MISMATCH eq_ready high while the other slot owns W");
      end
      announce(1'b0, 1'b1, 1'b0);
      t0 = cycle;
      lat = 0;
      while (!eq_ready && lat < 5000) begin
        @(posedge i_clk);
        lat++;
      end
      if (!eq_ready) begin
        errors++;
        $display("MISMATCH W not given up on a tb_done of the other slot");
        $display("RESULT FAIL %0d mismatches, eq stalled", errors);
        $finish;
      end
    end
    while (!eq_ready) @(posedge i_clk);
    for (e = 0; e < n_entries; e++) begin
      for (c = 0; c < NUM_CHAINS; c++) begin
        if (!m[c]) continue;
        est_vld   <= 1'b1;
        est.slot  <= SLOT_W'(burst_slot);
        est.entry <= ENTRY_W'(e);
        est.chain <= CHAIN_W'(c);
        est.a11   <= '{re: 16'(a_re[e][c][0]), im: 16'(a_im[e][c][0])};
        est.a12   <= '{re: 16'(a_re[e][c][1]), im: 16'(a_im[e][c][1])};
        est.a21   <= '{re: 16'(a_re[e][c][2]), im: 16'(a_im[e][c][2])};
        est.a22   <= '{re: 16'(a_re[e][c][3]), im: 16'(a_im[e][c][3])};
        est.last  <= (e == n_entries - 1) && (32'(c) == $clog2(32'(m) + 1) - 1);
        @(posedge i_clk);
        if (est_gap > 0) begin
          est_vld <= 1'b0;
          repeat (est_gap) @(posedge i_clk);
        end
      end
    end
    est_vld <= 1'b0;
    est <= '0;
    if (mode != 6) repeat (200) @(posedge i_clk);

    // data symbols: mode 0 one symbol, mode 1 a held answer with a queued and a dropped
    // symbol behind it, mode 2 a flush of the slot in mid-pass, mode 3 a burst that stops
    // before its last symbol, mode 4 a symbol announced before its slot's estimates, mode 5
    // the second symbol announced in the clock that releases the first, mode 6 one symbol
    // announced right after the last estimate beat, so its pass meets the running solve,
    // mode 7 one symbol after a stale one of the slot's flushed burst
    n_sym = (mode == 1 || mode == 5) ? 2 : 1;
    if (mode != 4) begin
      announce(mode == 7, mode == 0 || mode == 6 || mode == 7, 1'b0);
      t0 = cycle;
    end
    if (mode == 5) begin
      collisions = 0;
      @(negedge i_clk);
      while (!tb_rel_vld) @(negedge i_clk);
      tb_done_vld = 1'b1;
      tb_done_pp = 1'b1;
      tb_done_tag = '0;
      tb_done_tag.slot = SLOT_W'(burst_slot);
      tb_done_tag.last = 1'b1;
      for (int i = 0; i < NUM_CHAINS; i++) tb_done_tag.exp[i] = EXP_W'(exp_data[i]);
      @(posedge i_clk);
      tb_done_vld <= 1'b0;
    end
    if (mode == 1) begin
      repeat (20) @(posedge i_clk);
      announce(1'b1, 1'b1, 1'b0);
      repeat (10) @(posedge i_clk);
      announce(1'b0, 1'b0, 1'b1);
    end
    if (mode == 2) begin
      while (!tb_rd_vld) @(posedge i_clk);
      repeat (10) @(posedge i_clk);
      flush <= 2'b01;
      @(posedge i_clk);
      flush <= 2'b00;
      repeat (5) @(posedge i_clk);
      announce(1'b1, 1'b1, 1'b0);
    end
    lat = 0;
    while (rel_count < n_rel && lat < 5000) begin
      @(posedge i_clk);
      lat++;
    end
    repeat (40) @(posedge i_clk);
    if (lat >= 5000) begin
      errors++;
      $display("MISMATCH tone-buffer half never released");
    end
    if (rel_count != n_rel || (n_rel == 2 && rel_pp_seen[1] != 1)) begin
      errors++;
      $display("MISMATCH %0d releases (pp1 %0d)", rel_count, rel_pp_seen[1]);
    end
    if (mode == 0) begin
      $display("MEASURE eq_solve_%s first W word %0d, solve end %0d clocks after the first beat",
               name, first_w_at - first_beat_at, solve_done_at - first_beat_at);
    end
    if (mode == 0 || mode == 6) begin
      $display("MEASURE eq_latency_%s %0d clocks tb_done to last data tone, chains=%0d entries=%0d",
               name, last_dt_time - t0, $countones(m), n_entries);
    end
    exp_pil = exp_pil * n_sym;
    if (pil_count != exp_pil || pil_last_seen != n_sym) begin
      errors++;
      $display("MISMATCH %0d pilots (%0d last) of %0d", pil_count, pil_last_seen, exp_pil);
    end
    if (dt_count != exp_dt * n_sym || dt_last_seen != n_sym) begin
      errors++;
      $display("MISMATCH %0d data tones (%0d last) of %0d", dt_count, dt_last_seen, exp_dt * n_sym);
    end
    if (mode == 3 && eq_ready) begin
      errors++;
      $display("MISMATCH eq_ready high while the stopped burst owns W");
    end
    if (mode != 3 && !eq_ready) begin
      errors++;
      $display("MISMATCH eq_ready low after the last symbol");
    end
    if (mode == 5 && collisions != 1) begin
      errors++;
      $display("MISMATCH tb_done and release met in %0d clocks, not 1", collisions);
    end
    check_solve(m, name);
    $display("burst %s: %0d errors", name, errors - base_err);
  endtask

  // LMS MODEL
  // Bit-exact model of the data pass, the image rotation and the LMS update as the datapath
  // document gives them. It starts from the W and SH words found in the memories at each
  // symbol's go and predicts every output and the words found at the next go.
  typedef struct {
    int re;
    int im;
  } ci_t;

  localparam int QSIN[33] = '{
      0, 6, 13, 19, 25, 31, 37, 43, 49, 55, 60, 66, 71, 76, 81, 86, 91, 95, 99, 103, 106, 110,
      113, 116, 118, 121, 122, 124, 126, 127, 127, 128, 128
  };
  function automatic longint clampl(longint v, longint lo, longint hi);
    return (v < lo) ? lo : (v > hi) ? hi : v;
  endfunction

  function automatic longint rnd_l(longint v, int sh);
    if (sh <= 0) return v;
    return (v + (longint'(1) <<< (sh - 1))) >>> sh;
  endfunction

  function automatic int bitlen_s(longint v);
    return (v < 0) ? bitlen(-v - 1) : bitlen(v);
  endfunction

  function automatic void trig(int j, output int c, output int s);
    int q, r;
    j = j & 127;
    q = j >> 5;
    r = j & 31;
    case (q)
      0: begin c = QSIN[32-r]; s = QSIN[r]; end
      1: begin c = -QSIN[r]; s = QSIN[32-r]; end
      2: begin c = -QSIN[32-r]; s = -QSIN[r]; end
      default: begin c = QSIN[r]; s = -QSIN[32-r]; end
    endcase
  endfunction

  function automatic ci_t turn_model(ci_t v, int j);
    int c, sn;
    ci_t r;
    trig(j, c, sn);
    r.re = int'(rnd_l(longint'(v.re) * c - longint'(v.im) * sn, 7));
    r.im = int'(rnd_l(longint'(v.re) * sn + longint'(v.im) * c, 7));
    return r;
  endfunction

  function automatic int neg_sat(int v);
    return (v == -32768) ? 32767 : -v;
  endfunction

  // output rotation: the pilot phase rounded to 1024 steps, cosine and sine in Q1.14
  function automatic ci_t phasor_model(ci_t v, int phi);
    int  jr;
    real angle;
    longint c, sn;
    ci_t r;
    jr = (((phi & 16'hFFFF) + 32) >> 6) & 1023;
    angle = 2.0 * PI * jr / 1024.0;
    c = longint'($floor(16384.0 * $cos(angle) + 0.5));
    sn = longint'($floor(16384.0 * $sin(angle) + 0.5));
    r.re = int'(clampl(rnd_l(longint'(v.re) * c + longint'(v.im) * sn, 14), -32768, 32767));
    r.im = int'(clampl(rnd_l(longint'(v.im) * c - longint'(v.re) * sn, 14), -32768, 32767));
    return r;
  endfunction

  // hard decision of the demap section
  function automatic int axis_level(int x, fgr_mod_e mod);
    real a;
    int b, nrm, t[4], lv, mt[4], g, idx;
    case (mod)
      MOD_BPSK: begin nrm = 1; b = 1; end
      MOD_QPSK: begin nrm = 2; b = 1; end
      MOD_QAM16: begin nrm = 10; b = 2; end
      MOD_QAM64: begin nrm = 42; b = 3; end
      default: begin nrm = 170; b = 4; end
    endcase
    a = 1.0 / $sqrt(real'(nrm));
    for (int k = 0; k < 4; k++) t[k] = int'($floor((2.0 ** k) * a * 8192.0 + 0.5));
    mt[0] = x;
    if (b >= 2) mt[1] = t[b-1] - ((x < 0) ? -x : x);
    for (int j = 2; j < b; j++) mt[j] = ((mt[j-1] < 0) ? -mt[j-1] : mt[j-1]) - t[b-j];
    g = 0;
    for (int j = 1; j < b; j++) g = (g << 1) | (mt[j] < 0);
    idx = 0;
    for (int i = b - 2; i >= 0; i--) idx = idx | ((((idx >> (i + 1)) & 1) ^ ((g >> i) & 1)) << i);
    lv = int'($floor((2.0 * idx + 1.0) * a * 8192.0 + 0.5));
    return (x < 0) ? -lv : lv;
  endfunction

  function automatic ci_t decision(ci_t y, fgr_mod_e mod);
    ci_t d;
    d.re = axis_level(y.re, mod);
    d.im = (mod == MOD_BPSK) ? 0 : axis_level(y.im, mod);
    return d;
  endfunction

  int  wm      [N*MAX_CHAINS][8];  // W words at the last go: W11, W12, W21, W22, re before im
  int  shm     [N];
  int  lms_s;
  int  lms_l;
  int  psi;
  int  psi_turn;
  bit  img_on;
  int  lms_errors;
  int  lms_words;
  int  bound_hits;
  int  halvings;
  int  bound_base;
  int  halving_base;
  ci_t y_out   [N];   // rotated outputs of the symbol, pilots included
  ci_t x_out   [N];
  ci_t b_obs   [N/2+1][MAX_CHAINS][2];

  function automatic ci_t align_i(fgr_cplx_t y, int shift);
    ci_t r;
    if (shift >= 0) begin
      r.re = int'(y.re) <<< shift;
      r.im = int'(y.im) <<< shift;
    end else begin
      r.re = int'(y.re) >>> -shift;
      r.im = int'(y.im) >>> -shift;
    end
    return r;
  endfunction

  task automatic snapshot(bit [NUM_CHAINS-1:0] m);
    for (int e = 0; e < n_entries; e++) begin
      shm[e] = int'(u_dut.u_mem.u_sh.g_flop.mem[e]);
      for (int c = 0; c < NUM_CHAINS; c++) begin
        logic [127:0] word;
        word = u_dut.u_mem.u_w.g_flop.mem[e*NUM_CHAINS+c];
        for (int i = 0; i < 8; i++) wm[e*NUM_CHAINS+c][i] = int'($signed(word[(7-i)*16+:16]));
      end
    end
  endtask

  // outputs of one symbol from the W words at its go
  task automatic model_outputs(bit [NUM_CHAINS-1:0] m);
    /*verilator no_inline_task*/
    int jn;
    jn = (128 - psi_turn) & 127;
    for (int e = 0; e < n_entries; e++) begin
      fgr_sched_t sc;
      longint acc0_re, acc0_im, acc1_re, acc1_im;
      int k, h;
      sc = sched[e];
      k = (sc.kind == ENT_NYQ) ? N / 2 : int'(sc.k);
      h = N - k;
      acc0_re = 0; acc0_im = 0; acc1_re = 0; acc1_im = 0;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        ci_t b0, b1, w11, w12, w21, w22;
        int shift, a;
        if (!m[c]) continue;
        shift = exp_data[c] - exp_train[c];
        if (shift > 3) shift = 3;
        if (shift < -15) shift = -15;
        b0 = align_i(ybuf[c][k], shift);
        b1 = (sc.kind == ENT_PAIR) ? align_i(ybuf[c][h], shift) : '{0, 0};
        b_obs[e][c][0] = b0;
        b_obs[e][c][1] = b1;
        a = e * NUM_CHAINS + c;
        w11 = '{wm[a][0], wm[a][1]};
        w12 = turn_model('{wm[a][2], wm[a][3]}, psi_turn);
        w21 = turn_model('{wm[a][4], wm[a][5]}, jn);
        w12 = '{int'(clampl(w12.re, -32768, 32767)), int'(clampl(w12.im, -32768, 32767))};
        w21 = '{int'(clampl(w21.re, -32768, 32767)), int'(clampl(w21.im, -32768, 32767))};
        w22 = '{wm[a][6], wm[a][7]};
        // W12 and W22 multiply conj(b1)
        acc0_re += longint'(w11.re) * b0.re - longint'(w11.im) * b0.im +
            longint'(w12.re) * b1.re + longint'(w12.im) * b1.im;
        acc0_im += longint'(w11.re) * b0.im + longint'(w11.im) * b0.re -
            longint'(w12.re) * b1.im + longint'(w12.im) * b1.re;
        acc1_re += longint'(w21.re) * b0.re - longint'(w21.im) * b0.im +
            longint'(w22.re) * b1.re + longint'(w22.im) * b1.im;
        acc1_im += longint'(w21.re) * b0.im + longint'(w21.im) * b0.re -
            longint'(w22.re) * b1.im + longint'(w22.im) * b1.re;
      end
      x_out[k].re = int'(clampl(rnd_l(acc0_re, shm[e]), -32768, 32767));
      x_out[k].im = int'(clampl(rnd_l(acc0_im, shm[e]), -32768, 32767));
      if (sc.kind == ENT_PAIR) begin
        x_out[h].re = int'(clampl(rnd_l(acc1_re, shm[e]), -32768, 32767));
        x_out[h].im = neg_sat(int'(clampl(rnd_l(acc1_im, shm[e]), -32768, 32767)));
      end
    end
    for (int t = 0; t < N; t++) begin
      int ks;
      ks = (t <= N / 2) ? t : t - N;
      y_out[t] = phasor_model(x_out[t], pc_phase + ((pc_slope * ks) >>> 4));
    end
  endtask

  function automatic ci_t tone_grad(int t, bit hi, bit image);
    ci_t d, q, g;
    int ks, phi, j;
    if (tmap[t].kind == TONE_PILOT) begin
      ci_t u;
      u = '{1, 0};
      case (tmap[t].pilot)
        UV_M1: u = '{-1, 0};
        UV_PJ: u = '{0, 1};
        UV_MJ: u = '{0, -1};
        default: u = '{1, 0};
      endcase
      d = '{u.re * 8192, u.im * 8192};
    end else begin
      d = decision(y_out[t], plan_mod);
    end
    q.re = int'(clampl(rnd_l(longint'(d.re - y_out[t].re), 5), -128, 127));
    q.im = int'(clampl(rnd_l(longint'(d.im - y_out[t].im), 5), -128, 127));
    ks = (t <= N / 2) ? t : t - N;
    phi = (pc_phase + ((pc_slope * ks) >>> 4)) & 16'hFFFF;
    j = ((phi + 256) >> 9) & 127;
    if (image) j = (j - psi_turn) & 127;
    g = turn_model(q, j);
    if (hi) g.im = -g.im;
    return g;
  endfunction

  function automatic int scale_step(longint dv, int t);
    longint w;
    if (t > 0) w = rnd_l(dv, t);
    else if (-t >= 40) w = (dv == 0) ? 0 : (dv < 0) ? -131072 : 131071;
    else w = dv <<< -t;
    return int'(clampl(w, -131072, 131071));
  endfunction

  // one symbol's update of the model W words
  task automatic model_update(bit [NUM_CHAINS-1:0] m);
    /*verilator no_inline_task*/
    for (int e = 0; e < n_entries; e++) begin
      fgr_sched_t sc;
      ci_t g0, g0i, g1, g1i;
      int k, h, mb, kk, t;
      bit lo_used, hi_used, half;
      sc = sched[e];
      k = (sc.kind == ENT_NYQ) ? N / 2 : int'(sc.k);
      h = N - k;
      lo_used = sc.kind_lo != TONE_NULL;
      hi_used = (sc.kind == ENT_PAIR) && (sc.kind_hi != TONE_NULL);
      g0 = '{0, 0}; g0i = '{0, 0}; g1 = '{0, 0}; g1i = '{0, 0};
      if (lo_used) begin
        g0 = tone_grad(k, 0, 0);
        if (img_on) g0i = tone_grad(k, 0, 1);
      end
      if (hi_used) begin
        g1 = tone_grad(h, 1, 0);
        if (img_on) g1i = tone_grad(h, 1, 1);
      end
      mb = 0;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (!m[c]) continue;
        for (int i = 0; i < 2; i++) begin
          if (bitlen_s(b_obs[e][c][i].re) > mb) mb = bitlen_s(b_obs[e][c][i].re);
          if (bitlen_s(b_obs[e][c][i].im) > mb) mb = bitlen_s(b_obs[e][c][i].im);
        end
      end
      kk = (mb > 7) ? mb - 7 : 0;
      t = lms_s + 2 * mb - kk - shm[e] - 5;
      // an entry with a component at 24576 or more is halved and its SH lowered
      half = 0;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (!m[c]) continue;
        for (int i = 0; i < 8; i++) begin
          if (wm[e*NUM_CHAINS+c][i] >= 24576 || wm[e*NUM_CHAINS+c][i] <= -24576) half = 1;
        end
      end
      if (shm[e] == 0) half = 0;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        ci_t v0, v1;
        longint dd[8];
        int a;
        if (!m[c]) continue;
        a = e * NUM_CHAINS + c;
        v0 = '{b_obs[e][c][0].re >>> kk, b_obs[e][c][0].im >>> kk};
        v1 = '{b_obs[e][c][1].re >>> kk, b_obs[e][c][1].im >>> kk};
        // D11 = g0 conj(v0), D12 = g0i v1, D21 = g1i conj(v0), D22 = g1 v1
        dd[0] = longint'(g0.re) * v0.re + longint'(g0.im) * v0.im;
        dd[1] = longint'(g0.im) * v0.re - longint'(g0.re) * v0.im;
        dd[2] = longint'(g0i.re) * v1.re - longint'(g0i.im) * v1.im;
        dd[3] = longint'(g0i.re) * v1.im + longint'(g0i.im) * v1.re;
        dd[4] = longint'(g1i.re) * v0.re + longint'(g1i.im) * v0.im;
        dd[5] = longint'(g1i.im) * v0.re - longint'(g1i.re) * v0.im;
        dd[6] = longint'(g1.re) * v1.re - longint'(g1.im) * v1.im;
        dd[7] = longint'(g1.re) * v1.im + longint'(g1.im) * v1.re;
        for (int i = 0; i < 8; i++) begin
          longint w, leak, sum;
          w = wm[a][i];
          leak = (lms_l == 0) ? 0 : rnd_l(w, lms_s + lms_l);
          sum = w - leak + scale_step(dd[i], t);
          if (half) sum = (sum + 1) >>> 1;
          wm[a][i] = int'(clampl(sum, -32767, 32767));
        end
      end
      if (half) begin
        shm[e]--;
        halvings++;
      end
    end
  endtask

  // STIMULUS OF THE LMS BURSTS
  fgr_mod_e plan_mod;
  ci_t      dt_seen [N];
  ci_t      pil_seen [N];
  bit       dt_got [N];
  bit       pil_got [N];
  bit       go_seen;

  always @(posedge i_clk) begin
    if (i_rst_n && lms_mode && dt_vld) begin
      dt_seen[dt.tone] = '{int'(dt.x.re), int'(dt.x.im)};
      dt_got[dt.tone] = 1'b1;
      if (dt.last) last_dt_time = cycle;
    end
    if (i_rst_n && lms_mode && pil_vld) begin
      pil_seen[pil.tone] = '{int'(pil.z.re), int'(pil.z.im)};
      pil_got[pil.tone] = 1'b1;
    end
    if (i_rst_n && sym_go) begin
      go_seen = 1'b1;
      go_phase = int'(u_dut.fine_phase) & 16'hFFFF;
    end
  end

  function automatic ci_t pilot_z(ci_t x, fgr_uv_e p);
    case (p)
      UV_M1: return '{neg_sat(x.re), neg_sat(x.im)};
      UV_PJ: return '{x.im, neg_sat(x.re)};        // X times -j
      UV_MJ: return '{neg_sat(x.im), x.re};        // X times +j
      default: return x;
    endcase
  endfunction

  task automatic check_symbol_outputs(int sym);
    for (int t = 0; t < N; t++) begin
      if (tmap[t].kind == TONE_DATA) begin
        if (!dt_got[t] || dt_seen[t] != y_out[t]) begin
          lms_errors++;
          if (lms_errors < 20)
            $display("MISMATCH lms symbol %0d data tone %0d got (%0d,%0d) want (%0d,%0d)", sym, t,
                     dt_seen[t].re, dt_seen[t].im, y_out[t].re, y_out[t].im);
        end
      end else if (tmap[t].kind == TONE_PILOT) begin
        ci_t want;
        want = pilot_z(x_out[t], tmap[t].pilot);
        if (!pil_got[t] || pil_seen[t] != want) begin
          lms_errors++;
          if (lms_errors < 20)
            $display("MISMATCH lms symbol %0d pilot tone %0d got (%0d,%0d) want (%0d,%0d)", sym, t,
                     pil_seen[t].re, pil_seen[t].im, want.re, want.im);
        end
      end
      dt_got[t] = 1'b0;
      pil_got[t] = 1'b0;
    end
  endtask

  task automatic compare_words(int sym, bit [NUM_CHAINS-1:0] m);
    for (int e = 0; e < n_entries; e++) begin
      if (int'(u_dut.u_mem.u_sh.g_flop.mem[e]) != shm[e]) begin
        lms_errors++;
        if (lms_errors < 20)
          $display("MISMATCH lms after symbol %0d entry %0d SH got %0d want %0d", sym, e,
                   u_dut.u_mem.u_sh.g_flop.mem[e], shm[e]);
      end
      for (int c = 0; c < NUM_CHAINS; c++) begin
        logic [127:0] word;
        if (!m[c]) continue;
        word = u_dut.u_mem.u_w.g_flop.mem[e*NUM_CHAINS+c];
        for (int i = 0; i < 8; i++) begin
          int got;
          got = int'($signed(word[(7-i)*16+:16]));
          lms_words++;
          if (got == 32767 || got == -32767) bound_hits++;
          if (got != wm[e*NUM_CHAINS+c][i]) begin
            lms_errors++;
            if (lms_errors < 20)
              $display("MISMATCH lms after symbol %0d entry %0d chain %0d term %0d got %0d want %0d",
                       sym, e, c, i, got, wm[e*NUM_CHAINS+c][i]);
          end
        end
      end
    end
  endtask

  // PHASE WITHOUT PILOTS
  // The fine estimate, the commit phase and n_train of the slot, and the first data symbol
  // derotated after the commit.
  int fine_final, fine_resid, fine_cph, fine_train, fine_commit;
  bit fine_cph_sent;
  int go_phase;

  function automatic int no_pilot_phase(int inc_d, int d);
    longint a, span;
    a = longint'(fine_final - inc_d) & 24'hFFFFFF;
    if (a >= (1 << 23)) a -= (1 << 24);
    if (a == 0) return fine_cph_sent ? (fine_cph & 16'hFFFF) : 0;
    a = clampl(a, -(1 << 17) + 1, (1 << 17) - 1);
    span = longint'(fine_train + d) * (N + int'(cfg.cp));
    if (span > (1 << 17) - 1) span = (1 << 17) - 1;
    return int'(((a * span + 128) >>> 8) & 16'hFFFF);
  endfunction

  task automatic send_fine(int slot, int inc);
    fine_vld  <= 1'b1;
    fine_slot <= SLOT_W'(slot);
    fine_inc  <= NCO_W'(inc);
    @(posedge i_clk);
    fine_vld <= 1'b0;
  endtask

  task automatic send_cph(int slot, int value);
    cph_vld  <= 1'b1;
    cph_slot <= SLOT_W'(slot);
    cph      <= ANGLE_W'(value);
    @(posedge i_clk);
    cph_vld <= 1'b0;
  endtask

  // A plan clears what the slot held before it, and the other slot's values must not count.
  task automatic send_fine_events();
    send_fine(burst_slot, fine_final + 4321);
    send_cph(burst_slot, 11111);
    plan_vld <= 1'b1;
    plan.slot <= SLOT_W'(burst_slot);
    plan.n_train <= NTRAIN_W'(fine_train);
    @(posedge i_clk);
    plan_vld <= 1'b0;
    send_fine(burst_slot, fine_final - fine_resid + 77);
    send_fine(burst_slot, fine_final);
    if (fine_cph_sent) send_cph(burst_slot, fine_cph);
    send_fine(1 - burst_slot, fine_final + 999);
    send_cph(1 - burst_slot, -22222);
  endtask

  task automatic run_fine_burst(bit [NUM_CHAINS-1:0] m, string name, int mu, int n_sym,
                                int final_inc, int resid, int phase, bit phase_sent,
                                int n_train, int commit);
    fine_final = final_inc;
    fine_resid = resid;
    fine_cph = phase;
    fine_cph_sent = phase_sent;
    fine_train = n_train;
    fine_commit = commit;
    run_lms_burst(m, name, mu, 4, n_sym, 0, 1.0, 0, 0, 1);
  endtask

  // A burst of n_sym data symbols with the update on. The received tones repeat every symbol.
  task automatic run_lms_burst(bit [NUM_CHAINS-1:0] m, string name, int mu, int leak, int n_sym,
                               int inc, real noise_scale, bit vary_inc = 0, bit loop_steps = 0,
                               bit fine_phase = 0);
    /*verilator no_inline_task*/
    int base_err, lat;
    int inc_sym, x, load_at, step;
    int t_done, first_lat, reads_at_go;
    base_err = lms_errors;
    lms_mode = 1'b1;
    cfg.chain_mask = '0;
    cfg.chain_mask[NUM_CHAINS-1:0] = m;
    cfg.lms_mu = 4'(mu);
    cfg.lms_leak = 4'(leak);
    lms_s = mu;
    lms_l = leak;
    nco_change(sidx_now + 2, inc);
    noise_lo = int'(40 * noise_scale);
    noise_hi = int'(400 * noise_scale);
    make_burst(m, -1);
    noise_lo = 40;
    noise_hi = 400;
    img_on = !image_zero;
    pc_phase = $urandom_range(0, 65535) - 32768;
    pc_slope = $urandom_range(0, 400) - 200;
    if (n_pilot_entries == 0) begin
      pc_phase = 0;
      pc_slope = 0;
    end
    for (int t = 0; t < N; t++) begin
      dt_got[t] = 1'b0;
      pil_got[t] = 1'b0;
    end
    if (fine_phase) send_fine_events();
    first_lat = 0;

    @(posedge i_clk);
    noise_vld <= 1'b1;
    for (int i = 0; i < MAX_CHAINS; i++) begin
      noise[i] <= 16'(noise_val[i]);
      texp[i]  <= EXP_W'(exp_train[i]);
    end
    @(posedge i_clk);
    noise_vld <= 1'b0;
    @(posedge i_clk);
    while (!eq_ready) @(posedge i_clk);
    for (int e = 0; e < n_entries; e++) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (!m[c]) continue;
        est_vld   <= 1'b1;
        est.slot  <= SLOT_W'(burst_slot);
        est.entry <= ENTRY_W'(e);
        est.chain <= CHAIN_W'(c);
        est.a11   <= '{re: 16'(a_re[e][c][0]), im: 16'(a_im[e][c][0])};
        est.a12   <= '{re: 16'(a_re[e][c][1]), im: 16'(a_im[e][c][1])};
        est.a21   <= '{re: 16'(a_re[e][c][2]), im: 16'(a_im[e][c][2])};
        est.a22   <= '{re: 16'(a_re[e][c][3]), im: 16'(a_im[e][c][3])};
        est.last  <= (e == n_entries - 1) && (32'(c) == $clog2(32'(m) + 1) - 1);
        @(posedge i_clk);
      end
    end
    est_vld <= 1'b0;
    est <= '0;
    // the solve ends before the first go, so the words taken at that go are final
    repeat (600) @(posedge i_clk);

    psi = 0;
    for (int sym = 0; sym < n_sym; sym++) begin
      // The varied case gives every window its own increment, moves the NCO again at wend + 1
      // as a commit does, before the window is reported, and loads a next burst's increment
      // between the window and the go.
      if (fine_phase) begin
        x = sidx_now;
        inc_sym = (sym < fine_commit) ? fine_final - fine_resid : fine_final;
        nco_change(x + 3, inc_sym);
        wait_sample(x + 12);
        send_window(burst_slot, sym, x + 8);
      end else if (vary_inc) begin
        x = sidx_now;
        inc_sym = inc + 1500 * sym;
        nco_change(x + 3, inc_sym);
        nco_change(x + 9, inc_sym + 777);
        wait_sample(x + 14);
        send_window(burst_slot, sym, x + 8);
        load_at = sidx_now + 2;
        nco_change(load_at, -4 * inc_sym - 12345);
        wait_sample(load_at + 2);
      end else begin
        x = sidx_now - 6;
        send_window(burst_slot, sym, x);
        inc_sym = inc_of(x);
      end

      // Loop corrections in the clock after the window turn the image by twice their step.
      // One of another slot and one a clock late must be ignored.
      step = 0;
      if (loop_steps) begin
        step = $urandom_range(0, 65535) - 32768;
        if (sym % 3 == 2) step = 0;
        ncorr_vld <= 1'b1;
        ncorr.slot <= SLOT_W'((sym % 3 == 2) ? 1 - burst_slot : burst_slot);
        ncorr.dphase <= ANGLE_W'((sym % 3 == 2) ? 12345 : step);
        ncorr.dinc <= NCO_W'($urandom_range(0, 200) - 100);
        @(posedge i_clk);
        ncorr_vld <= (sym % 3 == 1);
        ncorr.slot <= SLOT_W'(burst_slot);
        ncorr.dphase <= ANGLE_W'(-7777);
        @(posedge i_clk);
        ncorr_vld <= 1'b0;
        ncorr <= '0;
      end

      // announce, then take the W words in the clock of the go
      tb_done_vld <= 1'b1;
      tb_done_pp <= 1'(sym % 2);
      tb_done_tag <= '0;
      tb_done_tag.slot <= SLOT_W'(burst_slot);
      tb_done_tag.idx <= NSYM_W'(sym);
      tb_done_tag.last <= (sym == n_sym - 1);
      for (int i = 0; i < NUM_CHAINS; i++) tb_done_tag.exp[i] <= EXP_W'(exp_data[i]);
      @(posedge i_clk);
      t_done = cycle;
      reads_at_go = tb_reads;
      tb_done_vld <= 1'b0;
      go_seen = 1'b0;
      lat = 0;
      while (!go_seen && lat < 5000) begin
        @(posedge i_clk);
        lat++;
      end
      // The go may come while the previous update still runs, and the walk then reads every
      // word only after that update has written it, so the words are taken when it ends.
      lat = 0;
      while (u_dut.prev_pend_r && lat < 5000) begin
        @(posedge i_clk);
        lat++;
      end
      if (lat > 0) lms_overlaps++;
      if (sym > 0) compare_words(sym - 1, m);
      snapshot(m);
      if (sym == 0) check_solve(m, name);
      if (sym == 0) psi = 0;
      psi_turn = img_on ? (((psi + (1 << 16)) >> 17) & 127) : 0;
      if (fine_phase) begin
        pc_phase = no_pilot_phase(inc_sym, sym);
        if (go_phase != pc_phase) begin
          lms_errors++;
          $display("MISMATCH %s symbol %0d phase without pilots got %0d want %0d", name, sym,
                   go_phase, pc_phase);
        end
      end
      model_outputs(m);
      // wait for the release of this symbol
      rel_count = 0;
      lat = 0;
      while (rel_count < 1 && lat < 5000) begin
        @(posedge i_clk);
        lat++;
      end
      // Every entry is read once per chain, and the update costs the pass no clock, because the
      // pilots of an updating symbol are rotated after its last data tone.
      if (tb_reads - reads_at_go != n_entries * $countones(m)) begin
        lms_errors++;
        $display("MISMATCH %s symbol %0d made %0d tone-buffer reads, %0d entries of %0d chains",
                 name, sym, tb_reads - reads_at_go, n_entries, $countones(m));
      end
      repeat (30) @(posedge i_clk);
      if (sym == 0) first_lat = last_dt_time - t_done;
      if (sym > 0 && mu != 0 && n_pilot_entries > 0) begin
        $display("MEASURE eq_lms_latency_%s symbol %0d %0d clocks tb_done to last data tone",
                 name, sym, last_dt_time - t_done);
        if (last_dt_time - t_done > first_lat) begin
          lms_errors++;
          $display("MISMATCH %s symbol %0d took %0d clocks, %0d without the update", name, sym,
                   last_dt_time - t_done, first_lat);
        end
      end
      check_symbol_outputs(sym);
      if (sym > 0 && mu != 0) model_update(m);
      psi = (psi - 2 * inc_sym * (N + int'(cfg.cp)) - step * 512) & 24'hFFFFFF;
    end
    lat = 0;
    while (!eq_ready && lat < 5000) begin
      @(posedge i_clk);
      lat++;
    end
    compare_words(n_sym - 1, m);
    lms_mode = 1'b0;
    cfg.lms_mu = '0;
    cfg.lms_leak = '0;
    $display("burst %s: %0d LMS mismatches", name, lms_errors - base_err);
  endtask

  initial begin
    int seed;
    bit [NUM_CHAINS-1:0] m;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checked = 0;
    worst_err = 0;
    tol_abs = 24.0;
    cfg = '0;
    cfg.fft_log2 = 4'd6;
    cfg.cp = 8'd16;
    plan_vld = 1'b0;
    plan = '0;
    est_vld = 1'b0;
    est = '0;
    noise_vld = 1'b0;
    noise = '0;
    texp = '0;
    tb_done_vld = 1'b0;
    tb_done_pp = 1'b0;
    tb_done_tag = '0;
    sym_drop = 1'b0;
    flush = 2'b00;
    map_mode = 0;
    noise_lo = 40;
    noise_hi = 400;
    image_zero = 1'b0;
    pilot_gain = 1.0;
    go_delay = 2;
    plan_mod = MOD_QAM16;
    est_gap = 0;
    lms_mode = 1'b0;
    lms_errors = 0;
    lms_words = 0;
    solve_errors = 0;
    solve_words = 0;
    bound_hits = 0;
    rel_count = 0;
    last_dt_time = 0;
    pil_sat = 0;
    sc_count = '0;
    sc_pilots = '0;
    build_tables(1'b0);
    sc_count  = (ENTRY_W + 1)'(n_entries);
    sc_pilots = (ENTRY_W + 1)'(n_pilot_entries);
    repeat (5) @(posedge i_clk);
    i_rst_n = 1'b1;
    repeat (5) @(posedge i_clk);
    plan_vld <= 1'b1;
    plan.mod <= MOD_QAM16;
    @(posedge i_clk);
    plan_vld <= 1'b0;

    // 1 to NUM_CHAINS chains, then a faded pair and a DC data tone
    for (int nc = 1; nc <= NUM_CHAINS; nc++) begin
      m = '0;
      for (int c = 0; c < nc; c++) m[c] = 1'b1;
      run_burst(m, -1, $sformatf("chains%0d", nc));
    end
    m = '1;
    run_burst(m, n_pilot_entries + 3, "faded");
    build_tables(1'b1);
    sc_count  = (ENTRY_W + 1)'(n_entries);
    sc_pilots = (ENTRY_W + 1)'(n_pilot_entries);
    run_burst(m, -1, "dc_data");

    // pilots strong enough to saturate X, so z must saturate and not wrap
    pilot_gain = 8.0;
    run_burst(m, -1, "pilot_sat");
    pilot_gain = 1.0;
    if (pil_sat == 0) begin
      errors++;
      $display("MISMATCH pilot_sat burst saturated no pilot");
    end

    // held answer (DET_Q = 48 sample times) with a queued and a dropped symbol behind it
    go_delay = 192;
    run_burst(m, -1, "queue", 1);
    go_delay = 2;

    // flush of the slot while a granted symbol is in its pass
    run_burst(m, -1, "flush", 2);
    repeat (5) @(posedge i_clk);
    plan_vld <= 1'b1;
    @(posedge i_clk);
    plan_vld <= 1'b0;

    // a symbol of the flushed burst announced after the slot's next plan, with index 0 and,
    // with the update on, index 2
    run_burst(m, -1, "stale_plan", 7, 0);
    cfg.lms_mu = 4'd3;
    run_burst(m, -1, "stale_lms", 7, 2);
    cfg.lms_mu = '0;

    // slot 0 stops before its last symbol and keeps W, slot 1 takes W over with its first
    // tb_done, then slot 1 announces a symbol in the clock that releases the previous one
    run_burst(m, -1, "stopped", 3);
    burst_slot = 1;
    plan_vld <= 1'b1;
    plan.slot <= 1'b1;
    @(posedge i_clk);
    plan_vld <= 1'b0;
    plan.slot <= 1'b0;
    run_burst(m, -1, "takeover", 4);
    run_burst(m, -1, "release_push", 5);
    burst_slot = 0;

    // data tones whose mirrors (3 and 11) are null, one training symbol, 4 chains, high SNR
    map_mode = 2;
    build_tables(1'b0);
    sc_count  = (ENTRY_W + 1)'(n_entries);
    sc_pilots = (ENTRY_W + 1)'(n_pilot_entries);
    image_zero = 1'b1;
    noise_lo = 4;
    noise_hi = 8;
    run_burst(m, -1, "null_mirror");
    image_zero = 1'b0;
    noise_lo = 40;
    noise_hi = 400;

    // latency at N = 64 with every tone used
    map_mode = 1;
    build_tables(1'b0);
    sc_count  = (ENTRY_W + 1)'(n_entries);
    sc_pilots = (ENTRY_W + 1)'(n_pilot_entries);
    run_burst(m, -1, "full_map");

    // the same map with the symbol announced while the solve is still running
    run_burst(m, -1, "full_map_overlap", 6);

    // estimate beats four clocks apart, so most entries are solved before the last beat
    est_gap = 3;
    run_burst(m, -1, "full_map_slow_est", 6);
    est_gap = 0;

    // LMS bursts: image terms on and turning, image terms off, an update driven into the
    // bound, 22 pilot entries, and a map without pilots
    map_mode = 0;
    build_tables(1'b0);
    sc_count  = (ENTRY_W + 1)'(n_entries);
    sc_pilots = (ENTRY_W + 1)'(n_pilot_entries);
    run_lms_burst(m, "lms_image", 3, 6, 5, 3000, 1.0);
    run_lms_burst(m, "lms_inc_window", 3, 6, 5, 3000, 1.0, 1);
    run_lms_burst(m, "lms_loop_step", 3, 6, 7, 3000, 1.0, 0, 1);
    image_zero = 1'b1;
    run_lms_burst(m, "lms_no_image", 4, 8, 4, -20000, 1.0);
    image_zero = 1'b0;
    map_mode = 3;
    build_tables(1'b0);
    sc_count  = (ENTRY_W + 1)'(n_entries);
    sc_pilots = (ENTRY_W + 1)'(n_pilot_entries);
    if (n_pilot_entries <= 20) begin
      lms_errors++;
      $display("MISMATCH only %0d pilot entries", n_pilot_entries);
    end
    run_lms_burst(m, "lms_pilots22", 4, 8, 3, 500, 1.0);

    // pilots sent at a quarter of their value, so the update keeps raising their weights
    pilot_gain = 0.25;
    bound_hits = 0;
    bound_base = lms_words;
    halving_base = halvings;
    run_lms_burst(m, "lms_bound", 1, 0, 8, 1000, 1.0);
    pilot_gain = 1.0;
    $display("MEASURE eq_lms_bound_hits %0d of %0d words, %0d entry halvings", bound_hits,
             lms_words - bound_base, halvings - halving_base);
    if (halvings == halving_base) begin
      lms_errors++;
      $display("MISMATCH lms_bound burst halved no entry");
    end
    map_mode = 4;
    build_tables(1'b0);
    sc_count  = (ENTRY_W + 1)'(n_entries);
    sc_pilots = (ENTRY_W + 1)'(n_pilot_entries);
    run_lms_burst(m, "lms_no_pilots", 2, 4, 3, 0, 1.0);

    // Without pilots a symbol derotated before the commit is turned by the fine residual over
    // its distance from training window 0, and one after it by the commit phase. Residuals
    // beyond the limit of either sign, a burst with no commit, and a residual of zero whose
    // slot had a commit phase only before its plan follow.
    run_fine_burst(m, "phase_no_pilots", 2, 4, 3664, 664, 2861, 1, 2, 1);
    run_fine_burst(m, "phase_no_pilots_high", 0, 3, -5000, 200000, -3757, 1, 3, 2);
    run_fine_burst(m, "phase_no_pilots_low", 0, 2, 7000, -150000, 1234, 0, 2, 5);
    run_fine_burst(m, "phase_no_pilots_zero", 0, 2, 2500, 0, 0, 0, 4, 0);

    // a pilot in every pair, whose data mirrors all wait in the output queue, without the
    // update and with it
    map_mode = 5;
    build_tables(1'b0);
    sc_count  = (ENTRY_W + 1)'(n_entries);
    sc_pilots = (ENTRY_W + 1)'(n_pilot_entries);
    run_burst(m, -1, "pilots31");
    run_lms_burst(m, "lms_pilots31", 4, 8, 3, 500, 1.0);
    $display("MEASURE eq_lms_words_checked %0d", lms_words);
    $display("MEASURE eq_lms_overlaps %0d symbols entered while the previous update ran",
             lms_overlaps);
    if (lms_overlaps == 0) begin
      lms_errors++;
      $display("MISMATCH no symbol entered while the previous update ran");
    end
    errors += lms_errors;
    $display("MEASURE eq_solve_words_checked %0d", solve_words);
    errors += solve_errors;
    errors += entries_behind;
    $display("MEASURE eq_worst_abs_error %0.2f LSB of Q2.13 over %0d outputs", worst_err, checked);
    if (errors == 0 && checked > 0) $display("RESULT PASS");
    else $display("RESULT FAIL %0d mismatches", errors);
    $finish;
  end

  initial begin
    #20ms;
    $display("RESULT FAIL timeout");
    $finish;
  end

  // CYCLE WATCHDOG
  // The whole test takes under 10,000 clocks, and the time limit above is never reached in
  // the wall-clock limit of a run, so a stalled unit is caught here.
  initial begin
    repeat (500_000) @(posedge i_clk);
    $display("RESULT FAIL cycle watchdog");
    $finish;
  end

endmodule
