`ifndef FGR_BE_EQ_SVH
`define FGR_BE_EQ_SVH

class fgr_be_eq;

  typedef fgr_be_est::cplx_t cplx_t;
  typedef fgr_be_est::amat_t amat_t;

  typedef struct {
    cplx_t w11;
    cplx_t w12;
    cplx_t w21;
    cplx_t w22;
  } wmat_t;

  bit      chain_en[4];
  longint  noise_recip[4];     // r(c), 2^16 to 2^17 - 1
  int      noise_shift[4];     // re(c)
  int      texp[4];
  wmat_t   weight[$][4];
  int      shift[$];
  longint  scale0[$];
  longint  scale1[$];

  // IMAGE ROTATION AND LMS
  bit      image_on;
  longint  psi;                // NCO phase units, a turn is 2^24
  int      lms_step;           // S, 0 for no update
  int      lms_leak;           // L, 0 for no leakage
  longint  bound_hits;         // components that the update limited to the bound
  longint  halvings;           // entry updates that halved W and lowered SH
  longint  updates;            // words written by the update
  longint  solved_peak;        // largest W component size the solve wrote

  static longint quarter[33] = '{0, 6, 13, 19, 25, 31, 37, 43, 49, 55, 60, 66, 71, 76, 81, 86, 91,
                             95, 99, 103, 106, 110, 113, 116, 118, 121, 122, 124, 126, 127,
                             127, 128, 128};

  function new();
  endfunction

  static function cplx_t cmul(cplx_t a, cplx_t b);
    cplx_t out;
    out.re = a.re * b.re - a.im * b.im;
    out.im = a.re * b.im + a.im * b.re;
    return out;
  endfunction

  static function cplx_t cconj(cplx_t a);
    cplx_t out;
    out.re = a.re;
    out.im = -a.im;
    return out;
  endfunction

  static function cplx_t cadd(cplx_t a, cplx_t b);
    cplx_t out;
    out.re = a.re + b.re;
    out.im = a.im + b.im;
    return out;
  endfunction

  static function cplx_t cscale(cplx_t a, longint k);
    cplx_t out;
    out.re = a.re * k;
    out.im = a.im * k;
    return out;
  endfunction

  // SOLVE PASS
  function void solve_burst(fgr_be_est est);
    weight.delete();
    shift.delete();
    scale0.delete();
    scale1.delete();
    image_on = 1'b0;
    psi = 0;
    solved_peak = 0;
    foreach (est.coef[e])
      for (int c = 0; c < 4; c++)
        if (est.chain_en[c] && (est.coef[e][c].a12.re != 0 || est.coef[e][c].a12.im != 0 ||
                                est.coef[e][c].a21.re != 0 || est.coef[e][c].a21.im != 0))
          image_on = 1'b1;

    // noise reciprocal
    for (int c = 0; c < 4; c++) begin
      longint mant;
      bit     zero;
      chain_en[c] = est.chain_en[c];
      texp[c] = est.texp[c];
      noise_recip[c] = 0;
      noise_shift[c] = 0;
      if (!chain_en[c]) continue;
      fgr_be_lib::recip(longint'(est.noise[c]), 0, mant, noise_shift[c], zero);
      noise_recip[c] = mant >> 1;
    end

    foreach (est.coef[e]) begin
      longint  g11 = 256;
      longint  g22 = 256;
      cplx_t   g12 = '{0, 0};
      int      s;
      longint  h11;
      longint  h22;
      cplx_t   h12;
      longint  det;
      longint  floor_det;
      longint  q;
      int      q_shift;
      cplx_t   prod[4][4];
      int      y_re[4][4];
      int      y_im[4][4];
      int      nsh;
      wmat_t   row[4];
      longint  mant;
      int      mant_shift;
      bit      flag;

      // gram matrix
      for (int c = 0; c < 4; c++) begin
        amat_t a = est.coef[e][c];
        longint t11;
        longint t22;
        cplx_t t12;
        if (!chain_en[c]) continue;
        t11 = a.a11.re * a.a11.re + a.a11.im * a.a11.im + a.a21.re * a.a21.re + a.a21.im * a.a21.im;
        t22 = a.a12.re * a.a12.re + a.a12.im * a.a12.im + a.a22.re * a.a22.re + a.a22.im * a.a22.im;
        t12 = cadd(cmul(cconj(a.a11), a.a12), cmul(cconj(a.a21), a.a22));
        g11 += gram_term(t11, c);
        g22 += gram_term(t22, c);
        g12.re += gram_term(t12.re, c);
        g12.im += gram_term(t12.im, c);
      end

      // inverse
      s = fgr_be_lib::bitlen(g11 > g22 ? g11 : g22) - 15;
      if (s < 0) s = 0;
      h11 = g11 >> s;
      h22 = g22 >> s;
      if (h11 < 1) h11 = 1;
      if (h22 < 1) h22 = 1;
      h12.re = limit(g12.re >>> s);
      h12.im = limit(g12.im >>> s);
      det = h11 * h22 - h12.re * h12.re - h12.im * h12.im;
      floor_det = s < 8 ? longint'(1) <<< (2 * (8 - s)) : 1;
      if (det < floor_det) det = floor_det;
      fgr_be_lib::recip(det, 0, mant, q_shift, flag);
      q = mant >> 1;

      // combiner
      nsh = -1000;
      for (int c = 0; c < 4; c++) begin
        amat_t  a = est.coef[e][c];
        cplx_t  neg_g12 = '{-h12.re, -h12.im};
        cplx_t  neg_g12c = '{-h12.re, h12.im};
        cplx_t  m[4];
        longint scale_k;
        longint k;
        int     kb;
        if (!chain_en[c]) continue;
        scale_k = q * noise_recip[c];
        kb = fgr_be_lib::bitlen(scale_k) - 17;
        k = scale_k >> kb;
        m[0] = cadd(cscale(cconj(a.a11), h22), cmul(neg_g12, cconj(a.a12)));
        m[1] = cadd(cscale(cconj(a.a21), h22), cmul(neg_g12, cconj(a.a22)));
        m[2] = cadd(cmul(neg_g12c, cconj(a.a11)), cscale(cconj(a.a12), h11));
        m[3] = cadd(cmul(neg_g12c, cconj(a.a21)), cscale(cconj(a.a22), h11));
        for (int j = 0; j < 4; j++) begin
          cut_product(m[j].re, k, kb - noise_shift[c], prod[c][j].re, y_re[c][j]);
          cut_product(m[j].im, k, kb - noise_shift[c], prod[c][j].im, y_im[c][j]);
          if (fgr_be_lib::bitlen(prod[c][j].re) + y_re[c][j] - 15 > nsh)
            nsh = fgr_be_lib::bitlen(prod[c][j].re) + y_re[c][j] - 15;
          if (fgr_be_lib::bitlen(prod[c][j].im) + y_im[c][j] - 15 > nsh)
            nsh = fgr_be_lib::bitlen(prod[c][j].im) + y_im[c][j] - 15;
        end
      end
      for (int c = 0; c < 4; c++) begin
        cplx_t w[4];
        for (int j = 0; j < 4; j++) begin
          w[j].re = chain_en[c] ? fgr_be_util::sat(fgr_be_util::rnd(prod[c][j].re, nsh - y_re[c][j]), 16) : 0;
          w[j].im = chain_en[c] ? fgr_be_util::sat(fgr_be_util::rnd(prod[c][j].im, nsh - y_im[c][j]), 16) : 0;
        end
        row[c] = '{w[0], w[1], w[2], w[3]};
        for (int j = 0; j < 4; j++) begin
          if (w[j].re > solved_peak) solved_peak = w[j].re;
          if (-w[j].re > solved_peak) solved_peak = -w[j].re;
          if (w[j].im > solved_peak) solved_peak = w[j].im;
          if (-w[j].im > solved_peak) solved_peak = -w[j].im;
        end
      end
      weight.push_back(row);
      begin
        int sh = 17 + q_shift + s - nsh;
        shift.push_back(sh < 0 ? 0 : (sh > 63 ? 63 : sh));
      end

      // scales, 1/[G^-1]_ii in u8.8
      fgr_be_lib::recip(h22, 0, mant, mant_shift, flag);
      scale0.push_back(fgr_be_lib::recip_mul(det, mant, mant_shift + 26 - s, 26, 17, flag));
      fgr_be_lib::recip(h11, 0, mant, mant_shift, flag);
      scale1.push_back(fgr_be_lib::recip_mul(det, mant, mant_shift + 26 - s, 26, 17, flag));
    end
  endfunction

  // one Gram term cut to 18 bits and weighted by the chain's noise reciprocal
  function longint gram_term(longint t, int chain);
    int     et = fgr_be_lib::bitlen(t) - 17;
    longint product;
    int     right;
    if (et < 0) et = 0;
    product = (t >>> et) * noise_recip[chain];
    right = 13 + noise_shift[chain] - et;
    return right >= 0 ? product >>> right : product <<< (-right);
  endfunction

  // adjoint product cut to 18 bits and scaled by k, with its exponent
  static function void cut_product(longint value, longint k, int base, output longint product,
                                   output int exponent);
    int cut = fgr_be_lib::bitlen(value) - 17;
    if (cut < 0) cut = 0;
    product = (value >>> cut) * k;
    exponent = cut + base;
  endfunction

  // G12' component, kept off -32768 so that its negation fits
  static function longint limit(longint value);
    longint out = fgr_be_util::sat(value, 16);
    return out < -32767 ? -32767 : out;
  endfunction

  // TABLE ROTATION
  // cosine and sine of 7-bit index j, 128 = 1.0
  static function void cos_sin(int j, output longint cosine, output longint sine);
    int r = j % 32;
    case ((j / 32) % 4)
      0: begin cosine = quarter[32-r];  sine = quarter[r];     end
      1: begin cosine = -quarter[r];    sine = quarter[32-r];  end
      2: begin cosine = -quarter[32-r]; sine = -quarter[r];    end
      default: begin cosine = quarter[r]; sine = -quarter[32-r]; end
    endcase
  endfunction

  static function cplx_t rot(cplx_t v, int j);
    cplx_t  out;
    longint cosine;
    longint sine;
    cos_sin(((j % 128) + 128) % 128, cosine, sine);
    out.re = fgr_be_util::rnd(v.re * cosine - v.im * sine, 7);
    out.im = fgr_be_util::rnd(v.re * sine + v.im * cosine, 7);
    return out;
  endfunction

  // OUTPUT ROTATION
  // 1024 steps per turn, 2^14 = 1.0
  static longint fine[257];
  static bit     fine_built = 1'b0;

  static function void fine_cos_sin(int j, output longint cosine, output longint sine);
    int r = j % 256;
    if (!fine_built) begin
      for (int i = 0; i <= 256; i++)
        fine[i] = longint'($floor(16384.0 * $sin(2.0 * 3.14159265358979323846 * real'(i) / 1024.0) + 0.5));
      fine_built = 1'b1;
    end
    case ((j / 256) % 4)
      0: begin cosine = fine[256-r];  sine = fine[r];      end
      1: begin cosine = -fine[r];     sine = fine[256-r];  end
      2: begin cosine = -fine[256-r]; sine = -fine[r];     end
      default: begin cosine = fine[r]; sine = -fine[256-r]; end
    endcase
  endfunction

  // output turned back by the pilot phase phi (angle units)
  static function cplx_t turn_back(cplx_t x, longint phi);
    cplx_t  out;
    longint cosine;
    longint sine;
    int     j = int'((((phi & longint'(16'hFFFF)) + 32) >> 6) % 1024);
    fine_cos_sin(j, cosine, sine);
    out.re = fgr_be_util::sat(fgr_be_util::rnd(x.re * cosine + x.im * sine, 14), 16);
    out.im = fgr_be_util::sat(fgr_be_util::rnd(x.im * cosine - x.re * sine, 14), 16);
    return out;
  endfunction

  static function cplx_t sat_cplx(cplx_t v, int width);
    cplx_t out;
    out.re = fgr_be_util::sat(v.re, width);
    out.im = fgr_be_util::sat(v.im, width);
    return out;
  endfunction

  function int psi_index();
    return int'(((psi + 65536) >> 17) % 128);
  endfunction

  // psi at the go of a data symbol, and its value for the next one
  function void start_symbol(int index);
    if (index == 0) psi = 0;
  endfunction

  // step is the dphase of the loop correction released after this symbol's window, which
  // turns the image by twice its 2^8 NCO phase units.
  function void end_symbol(longint inc, int symbol_len, int step);
    psi = (psi - 2 * inc * longint'(symbol_len) - (longint'(step) <<< 9)) & longint'(24'hFFFFFF);
  endfunction

  // PHASE WITHOUT PILOTS
  static function longint plain_phase(longint inc_fine, longint inc_symbol, longint commit_phase,
                                      int n_train, int index, int symbol_len);
    longint limit = (longint'(1) <<< 17) - 1;
    longint offset = fgr_be_util::sign_extend(inc_fine - inc_symbol, 24);
    longint distance = longint'(n_train + index) * longint'(symbol_len);
    if (offset == 0) return fgr_be_util::sign_extend(commit_phase, 16);
    if (offset > limit) offset = limit;
    if (offset < -limit) offset = -limit;
    if (distance > limit) distance = limit;
    return fgr_be_util::sign_extend((offset * distance + 128) >>> 8, 16);
  endfunction

  // DATA PASS
  // combined outputs of one entry
  function void combine(int e, const ref longint b0_re[4], const ref longint b0_im[4],
                        const ref longint b1_re[4], const ref longint b1_im[4],
                        output cplx_t x_lo, output cplx_t x_hi);
    cplx_t acc0 = '{0, 0};
    cplx_t acc1 = '{0, 0};
    int sh = shift[e];
    int j_psi = psi_index();
    for (int c = 0; c < 4; c++) begin
      cplx_t b0;
      cplx_t b1c;
      cplx_t w12s;
      cplx_t w21s;
      if (!chain_en[c]) continue;
      b0 = '{b0_re[c], b0_im[c]};
      b1c = '{b1_re[c], -b1_im[c]};
      w12s = sat_cplx(rot(weight[e][c].w12, j_psi), 16);
      w21s = sat_cplx(rot(weight[e][c].w21, (128 - j_psi) % 128), 16);
      acc0 = cadd(acc0, cadd(cmul(weight[e][c].w11, b0), cmul(w12s, b1c)));
      acc1 = cadd(acc1, cadd(cmul(w21s, b0), cmul(weight[e][c].w22, b1c)));
    end
    x_lo.re = fgr_be_util::sat(fgr_be_util::rnd(acc0.re, sh), 16);
    x_lo.im = fgr_be_util::sat(fgr_be_util::rnd(acc0.im, sh), 16);
    x_hi.re = fgr_be_util::sat(fgr_be_util::rnd(acc1.re, sh), 16);
    x_hi.im = fgr_be_est::neg(fgr_be_util::sat(fgr_be_util::rnd(acc1.im, sh), 16));
  endfunction

  // LMS UPDATE OF ONE ENTRY
  // g0, g1, g0i, g1i are the errors in the combiner's frame, zero for unused tones.
  function void update_entry(int e, const ref longint b0_re[4], const ref longint b0_im[4],
                             const ref longint b1_re[4], const ref longint b1_im[4],
                             cplx_t g0, cplx_t g1, cplx_t g0i, cplx_t g1i);
    int     m = 0;
    int     k;
    int     t;
    bit     halve;
    if (lms_step == 0) return;

    // observation size over the chains
    for (int c = 0; c < 4; c++) begin
      if (!chain_en[c]) continue;
      if (fgr_be_lib::bitlen(b0_re[c]) > m) m = fgr_be_lib::bitlen(b0_re[c]);
      if (fgr_be_lib::bitlen(b0_im[c]) > m) m = fgr_be_lib::bitlen(b0_im[c]);
      if (fgr_be_lib::bitlen(b1_re[c]) > m) m = fgr_be_lib::bitlen(b1_re[c]);
      if (fgr_be_lib::bitlen(b1_im[c]) > m) m = fgr_be_lib::bitlen(b1_im[c]);
    end
    k = m > 7 ? m - 7 : 0;
    t = lms_step + 2 * m - k - shift[e] - 5;

    // ENTRY HALVING
    halve = 0;
    if (shift[e] > 0)
      for (int c = 0; c < 4; c++) begin
        longint parts[8];
        if (!chain_en[c]) continue;
        parts = '{weight[e][c].w11.re, weight[e][c].w11.im, weight[e][c].w12.re,
                  weight[e][c].w12.im, weight[e][c].w21.re, weight[e][c].w21.im,
                  weight[e][c].w22.re, weight[e][c].w22.im};
        foreach (parts[i]) if (parts[i] >= 24576 || parts[i] <= -24576) halve = 1;
      end

    for (int c = 0; c < 4; c++) begin
      cplx_t v0;
      cplx_t v1;
      cplx_t step[4];
      cplx_t word[4];
      if (!chain_en[c]) continue;
      v0 = '{b0_re[c] >>> k, b0_im[c] >>> k};
      v1 = '{b1_re[c] >>> k, b1_im[c] >>> k};
      step[0] = cmul(g0, cconj(v0));
      step[1] = cmul(g0i, v1);
      step[2] = cmul(g1i, cconj(v0));
      step[3] = cmul(g1, v1);
      word = '{weight[e][c].w11, weight[e][c].w12, weight[e][c].w21, weight[e][c].w22};
      for (int i = 0; i < 4; i++) begin
        word[i].re = lms_component(word[i].re, step[i].re, t, halve);
        word[i].im = lms_component(word[i].im, step[i].im, t, halve);
      end
      weight[e][c] = '{word[0], word[1], word[2], word[3]};
      updates++;
    end
    if (halve) begin
      shift[e]--;
      halvings++;
    end
  endfunction

  function longint lms_component(longint value, longint product, int t, bit halve);
    longint w;
    longint next;
    w = t > 0 ? fgr_be_util::sat(fgr_be_util::rnd(product, t), 18)
              : fgr_be_util::sat(product <<< (-t), 18);
    next = lms_leak > 0 ? value - fgr_be_util::rnd(value, lms_step + lms_leak) + w : value + w;
    if (halve) next = (next + 1) >>> 1;
    if (next > 32767 || next < -32767) bound_hits++;
    return next > 32767 ? 32767 : (next < -32767 ? -32767 : next);
  endfunction

  // data tone at the training exponent
  function longint align(longint value, int chain, int data_exp);
    int d = fgr_be_est::clamp(data_exp - texp[chain], -15, 3);
    return d >= 0 ? value <<< d : value >>> (-d);
  endfunction

endclass

`endif
