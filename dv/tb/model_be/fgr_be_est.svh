`ifndef FGR_BE_EST_SVH
`define FGR_BE_EST_SVH

class fgr_be_est;

  typedef struct {
    longint re;
    longint im;
  } cplx_t;

  typedef struct {
    cplx_t a11;
    cplx_t a12;
    cplx_t a21;
    cplx_t a22;
  } amat_t;

  int                  n;
  int                  n_train;
  fgr_pkg::fgr_tmap_t  tmap[512];
  bit                  chain_en[4];

  // burst weights
  int                  symbol_len;        // N + cp
  longint              cond_limit;        // img_cfo_limit
  longint              burst_inc;         // increment stored for the burst's slot at its coarse load
  bit                  weights_ready;
  int                  angle_a[4];        // image phase against data symbol 0, ANGLE units
  int                  angle_b[4];
  longint              gain[4];           // per-symbol gain, u2.14
  longint              gain_q;            // common gain at read-out
  longint              det_d;

  // accumulators per chain and tone
  cplx_t               acc_p[4][512];
  cplx_t               acc_q[4][512];
  int                  exp0[4];
  int                  exp_max[4];
  longint              noise_sum[4];
  int                  noise_count[4];
  longint              burst_sum[4];      // whole-burst noise, training and data nulls
  longint              burst_count[4];
  int                  smooth;

  // results
  bit                  img_off;
  int                  noise[4];
  int                  scale[4];          // x(c), exponent scale of the training noise
  int                  burst_noise[4];    // record field, b·2^14 + m
  int                  texp[4];           // E(c) + x(c)
  amat_t               coef[$][4];     // per schedule entry and chain
  longint              ratio_re[4];
  longint              ratio_im[4];

  // Diagnosis only: +diag_late_tph=K takes the residual phase as zero for the first K tones
  // of the FFT's bit-reversed stream of every training symbol after symbol 0, as if the
  // phase came late.
  int                  late_tones;

  function new();
    if (!$value$plusargs("diag_late_tph=%d", late_tones)) late_tones = 0;
  endfunction

  function bit late_tone(int t, int m);
    int position;
    int bits;
    if (t == 0 || late_tones == 0) return 0;
    bits = $clog2(n);
    position = 0;
    for (int i = 0; i < bits; i++) if (m[i]) position |= 1 << (bits - 1 - i);
    return position < late_tones;
  endfunction

  function void start(fgr_pkg::fgr_tmap_t tmap_in[512], int log2n, int n_train_in,
                      logic [3:0] chain_mask, int num_chains, int smooth_in);
    n = 1 << log2n;
    n_train = n_train_in;
    smooth = smooth_in;
    tmap = tmap_in;
    coef.delete();
    symbol_len = n;
    cond_limit = 0;
    burst_inc = 0;
    weights_ready = 1'b0;
    img_off = 1'b1;
    for (int c = 0; c < 4; c++) begin
      chain_en[c] = c < num_chains && chain_mask[c];
      noise_sum[c] = 0;
      noise_count[c] = 0;
      noise[c] = 0;
      scale[c] = 0;
      burst_sum[c] = 0;
      burst_count[c] = 0;
      burst_noise[c] = 0;
      texp[c] = 0;
      ratio_re[c] = 0;
      ratio_im[c] = 0;
    end
  endfunction

  static function int clamp(int value, int low, int high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  // UNIT VALUE PRODUCTS WITH SATURATING NEGATION
  static function longint neg(longint value);
    return value == -32768 ? 32767 : -value;
  endfunction

  static function cplx_t uv_mul(cplx_t x, fgr_pkg::fgr_uv_e code);
    cplx_t out;
    case (code)
      fgr_pkg::UV_P1: out = x;
      fgr_pkg::UV_M1: begin out.re = neg(x.re); out.im = neg(x.im); end
      fgr_pkg::UV_PJ: begin out.re = neg(x.im); out.im = x.re; end
      default:        begin out.re = x.im; out.im = neg(x.re); end
    endcase
    return out;
  endfunction

  static function fgr_pkg::fgr_uv_e uv_conj(fgr_pkg::fgr_uv_e code);
    case (code)
      fgr_pkg::UV_PJ: return fgr_pkg::UV_MJ;
      fgr_pkg::UV_MJ: return fgr_pkg::UV_PJ;
      default:        return code;
    endcase
  endfunction

  static function cplx_t conj(cplx_t x);
    cplx_t out;
    out.re = x.re;
    out.im = neg(x.im);
    return out;
  endfunction

  // CN and the image-column threshold of the active bank
  function void configure(int symbol_len_in, longint cond_limit_in);
    symbol_len = symbol_len_in;
    cond_limit = cond_limit_in;
  endfunction

  // BURST WEIGHTS
  // CORDIC vectoring with DATA_W 18, ANGLE_W 16, ITER 14: magnitude and angle
  static function void vector(longint x_in, longint y_in, output longint magnitude,
                              output int angle);
    localparam int ZW = 20;
    localparam longint QUARTER = longint'(1) <<< (ZW - 2);
    localparam longint KINV = 79594;
    longint atan_table[14] = '{131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326,
                               163, 81, 41, 20};
    longint x = fgr_be_util::sign_extend(x_in, 18) <<< 4;
    longint y = fgr_be_util::sign_extend(y_in, 18) <<< 4;
    longint z = 0;
    longint tmp;
    if (x < 0 && y >= 0) begin
      tmp = x;
      x = y;
      y = -tmp;
      z = QUARTER;
    end else if (x < 0) begin
      tmp = x;
      x = -y;
      y = tmp;
      z = -QUARTER;
    end
    for (int i = 0; i < 14; i++) begin
      longint xs = x >>> i;
      longint ys = y >>> i;
      if (y < 0) begin
        x = x - ys;
        y = y + xs;
        z = fgr_be_util::sign_extend(z - atan_table[i], ZW);
      end else begin
        x = x + ys;
        y = y - xs;
        z = fgr_be_util::sign_extend(z + atan_table[i], ZW);
      end
    end
    magnitude = fgr_be_util::sat((x * KINV + (longint'(1) <<< 20)) >>> 21, 18);
    angle = int'(((z + 8) >>> 4) & longint'(16'hFFFF));
  endfunction

  // LS shift of the read-out table
  function int ls_shift();
    return n_train == 1 ? 0 : (n_train == 2 ? 1 : 2);
  endfunction

  function void burst_weights();
    longint step;
    longint v_re[4];
    longint v_im[4];
    longint mag[4];
    weights_ready = 1'b1;

    // angles
    step = (2 * burst_inc * longint'(symbol_len)) & longint'(24'hFFFFFF);
    for (int t = 0; t < n_train; t++)
      angle_a[t] = int'((((step * longint'(n_train - t)) & longint'(24'hFFFFFF)) >> 8) & 16'hFFFF);

    // unit values and D
    det_d = 0;
    for (int t = 0; t < n_train; t++) begin
      v_re[t] = 0;
      v_im[t] = 0;
      for (int tau = 0; tau < n_train; tau++) begin
        longint e_re = 16384;
        longint e_im = 0;
        longint sigma = (t % 2) == (tau % 2) ? 1 : -1;
        int turn = (angle_a[tau] - angle_a[t]) & 16'hFFFF;
        if (tau == t) continue;
        if (turn != 0) fgr_be_lib::rotate(16384, 0, turn, e_re, e_im);
        v_re[t] += 16384 - sigma * e_re;
        v_im[t] += -sigma * e_im;
      end
      det_d += v_re[t];
    end

    // conditioning
    img_off = n_train == 1 || det_d <= 0 ||
              4 * det_d < cond_limit * (longint'(n_train) * longint'(n_train) - longint'(n_train % 2));

    // gains
    gain_q = 16384;
    for (int t = 0; t < n_train; t++) begin
      angle_b[t] = 0;
      gain[t] = 16384;
    end
    if (img_off) begin
      for (int t = 0; t < n_train; t++) angle_a[t] = 0;
      return;
    end
    for (int t = 0; t < n_train; t++) begin
      if (v_im[t] == 0 && v_re[t] > 0) begin
        mag[t] = v_re[t];
        angle_b[t] = 0;
      end else vector(v_re[t], v_im[t], mag[t], angle_b[t]);
    end
    for (int t = 0; t < n_train - 1; t++) begin
      longint ratio = fgr_be_lib::div(mag[t], mag[n_train - 1], 14, 18);
      gain[t] = ratio > 65535 ? 65535 : ratio;
    end
    gain_q = fgr_be_lib::div(mag[n_train - 1] <<< ls_shift(), det_d, 14, 18);
  endfunction

  // ACCUMULATION
  // one training window of one chain
  function void add_symbol(int t, int chain, input int yre[512], input int yim[512],
                           int exponent, int tph);
    int offset;
    if (!chain_en[chain] || t >= n_train) return;
    if (!weights_ready) burst_weights();
    if (t == 0) begin
      exp0[chain] = exponent;
      exp_max[chain] = exponent;
    end else if (exponent > exp_max[chain]) exp_max[chain] = exponent;
    offset = clamp(exponent - exp0[chain], -15, 3);
    for (int m = 0; m < n; m++) begin
      int      phase = late_tone(t, m) ? 0 : tph;
      int      turn_p;
      int      turn_q;
      longint  g = gain[t];
      longint  zr;
      longint  zi;
      cplx_t   term_p;
      cplx_t   term_q;
      longint  power;

      // angles of the two weights
      if (m == 0 || m == n / 2) begin
        turn_p = -phase;
        turn_q = -phase;
        g = 16384;
      end else if (m < n / 2) begin
        turn_p = angle_b[t] - phase;
        turn_q = -angle_a[t] - angle_b[t] - phase;
      end else begin
        turn_p = -angle_a[t] - angle_b[t] - phase;
        turn_q = angle_b[t] - phase;
      end

      // rotation, alignment and symbol gain
      fgr_be_lib::rotate(longint'(yre[m]), longint'(yim[m]), turn_p & int'(16'hFFFF), zr, zi);
      term_p.re = fgr_be_util::rnd(shift_offset(zr, offset) * g, 14);
      term_p.im = fgr_be_util::rnd(shift_offset(zi, offset) * g, 14);
      fgr_be_lib::rotate(longint'(yre[m]), longint'(yim[m]), turn_q & int'(16'hFFFF), zr, zi);
      term_q.re = fgr_be_util::rnd(shift_offset(zr, offset) * g, 14);
      term_q.im = fgr_be_util::rnd(shift_offset(zi, offset) * g, 14);
      if (t % 2 == 1) begin
        term_q.re = -term_q.re;
        term_q.im = -term_q.im;
      end
      if (t == 0) begin
        acc_p[chain][m] = term_p;
        acc_q[chain][m] = term_q;
      end else begin
        acc_p[chain][m].re += term_p.re;
        acc_p[chain][m].im += term_p.im;
        acc_q[chain][m].re += term_q.re;
        acc_q[chain][m].im += term_q.im;
      end

      // noise from null tones, before the rotation
      if (tmap[m].kind == fgr_pkg::TONE_NULL) begin
        power = longint'(yre[m]) * yre[m] + longint'(yim[m]) * yim[m];
        power = offset >= 0 ? power <<< (2 * offset) : power >>> (-2 * offset);
        noise_sum[chain] += power;
        noise_count[chain]++;
        burst_sum[chain] += power;
        burst_count[chain]++;
      end
    end
  endfunction

  static function longint shift_offset(longint value, int offset);
    return offset >= 0 ? value <<< offset : value >>> (-offset);
  endfunction

  // null tones of one data window of one chain, for the whole-burst noise
  function void add_data_noise(int chain, input int yre[512], input int yim[512], int exponent);
    int offset;
    if (!chain_en[chain]) return;
    offset = clamp(exponent - exp0[chain], -15, 3);
    for (int m = 0; m < n; m++) begin
      longint power;
      if (tmap[m].kind != fgr_pkg::TONE_NULL) continue;
      power = longint'(yre[m]) * yre[m] + longint'(yim[m]) * yim[m];
      burst_sum[chain] += offset >= 0 ? power <<< (2 * offset) : power >>> (-2 * offset);
      burst_count[chain]++;
    end
  endfunction

  // whole-burst noise after the last data symbol
  function void finish_burst_noise();
    for (int c = 0; c < 4; c++) begin
      longint  num;
      longint  count;
      int      b;
      burst_noise[c] = 1;
      if (!chain_en[c]) continue;
      num = burst_sum[c] >> (4 + 2 * train_shift(c));
      if (num > (longint'(1) <<< 49) - 1) num = (longint'(1) <<< 49) - 1;
      count = burst_count[c] > 0 ? burst_count[c] : 1;
      b = 0;
      while (b < 3 && (num >> (2 * b)) >= (count <<< 14)) b++;
      burst_noise[c] = b * 16384 + int'(quotient(num >> (2 * b), count, 16383));
    end
  endfunction

  // floor(num / count) limited to 1..top, as the shared divider gives it with the
  // denominator count·2^15
  static function longint quotient(longint num, longint count, longint top);
    longint value = fgr_be_lib::div(num, count <<< 15, 15, 18);
    return value < 1 ? 1 : (value > top ? top : value);
  endfunction

  // record noise field as a variance in the units of the training noise at exponent E(c)
  static function longint record_noise(logic [15:0] field);
    return longint'(field[13:0]) <<< (2 * int'(field[15:14]));
  endfunction

  // training noise at exponent E(c), without the scale x(c)
  function longint train_noise(int chain);
    return longint'(noise[chain]) <<< (2 * scale[chain]);
  endfunction

  // sh(c)
  function int train_shift(int chain);
    return clamp(exp_max[chain] - exp0[chain], 0, 15);
  endfunction

  // READ-OUT
  typedef enum {FORM_LS, FORM_WANTED, FORM_MOMENT} form_e;

  function longint read_value(longint sum, form_e form, int sh);
    int      s = ls_shift();
    longint  k = 65536;
    longint  value;
    case (form)
      FORM_LS: begin
        int shift = s + sh - 2;
        value = shift >= 0 ? sum >>> shift : sum <<< (-shift);
        value = fgr_be_util::sat(value, 18);
        return fgr_be_util::sat(fgr_be_util::rnd(value * gain_q, 16), 16);
      end
      FORM_WANTED: begin
        if (n_train == 3) begin
          k = 21845;
          s = 0;
        end
        return fgr_be_util::sat(fgr_be_util::rnd(sum * k, 16 + s + sh), 16);
      end
      default: return fgr_be_util::sat(fgr_be_util::rnd(sum, s + sh), 16);
    endcase
  endfunction

  // P and Q of one tone
  // The pair moments are formed before the noise, so they keep sh(c) without x(c).
  function void pq(int chain, int tone, form_e form, output cplx_t p, output cplx_t q);
    int sh = train_shift(chain) + (form == FORM_MOMENT ? 0 : scale[chain]);
    p.re = read_value(acc_p[chain][tone].re, form, sh);
    p.im = read_value(acc_p[chain][tone].im, form, sh);
    q.re = read_value(acc_q[chain][tone].re, form, sh);
    q.im = read_value(acc_q[chain][tone].im, form, sh);
  endfunction

  // END OF TRAINING
  // The image switch comes from the burst weights, so the increment and the limit that the
  // caller passes are not used.
  function void finish(fgr_be_sched sched, longint nco_inc, longint img_cfo_limit);
    longint num_re[4];
    longint num_im[4];
    longint den[4];
    form_e  entry_form = img_off ? FORM_WANTED : FORM_LS;

    // noise, scale and training exponent
    for (int c = 0; c < 4; c++) begin
      longint  num;
      longint  count;
      if (!chain_en[c]) continue;
      num = noise_sum[c] >> (4 + 2 * train_shift(c));
      count = noise_count[c] > 0 ? longint'(noise_count[c]) : longint'(1);
      scale[c] = 0;
      while (scale[c] < 3 && (num >> (2 * scale[c])) >= (count <<< 16)) scale[c]++;
      noise[c] = int'(quotient(num >> (2 * scale[c]), count, 65535));
      texp[c] = exp_max[c] + scale[c];
      num_re[c] = 0;
      num_im[c] = 0;
      den[c] = 0;
    end

    // PAIR MOMENTS FROM THE LS ROWS, PER CHAIN
    for (int c = 0; c < 4; c++) begin
      for (int p = 0; p < 256; p++) begin
        pair_num_re[c][p] = 0;
        pair_num_im[c][p] = 0;
        pair_den[c][p] = 0;
      end
      if (!chain_en[c]) continue;
      for (int p = 1; p < n / 2; p++) begin
        cplx_t pk;
        cplx_t qk;
        cplx_t ph;
        cplx_t qh;
        cplx_t b11 = '{0, 0};
        cplx_t b12 = '{0, 0};
        cplx_t b21 = '{0, 0};
        cplx_t b22 = '{0, 0};
        int h = n - p;
        pq(c, p, FORM_MOMENT, pk, qk);
        pq(c, h, FORM_MOMENT, ph, qh);
        if (tmap[p].kind != fgr_pkg::TONE_NULL) begin
          b11 = uv_mul(pk, uv_conj(tmap[p].ltf));
          b21 = conj(uv_mul(ph, tmap[p].ltf));
        end
        if (tmap[h].kind != fgr_pkg::TONE_NULL) begin
          b12 = uv_mul(qk, tmap[h].ltf);
          b22 = conj(uv_mul(qh, uv_conj(tmap[h].ltf)));
        end
        pair_num_re[c][p] = b12.re * b22.re + b12.im * b22.im + b21.re * b11.re + b21.im * b11.im;
        pair_num_im[c][p] = b12.im * b22.re - b12.re * b22.im + b21.re * b11.im - b21.im * b11.re;
        pair_den[c][p] = b22.re * b22.re + b22.im * b22.im + b11.re * b11.re + b11.im * b11.im;
        num_re[c] += pair_num_re[c][p];
        num_im[c] += pair_num_im[c][p];
        den[c] += pair_den[c][p];
      end
    end

    // estimate per entry and chain
    foreach (sched.entry[e]) begin
      fgr_pkg::fgr_sched_t item = sched.entry[e];
      amat_t row[4];
      for (int c = 0; c < 4; c++) begin
        amat_t a = '{default: 0};
        if (chain_en[c]) begin
          if (item.kind != fgr_pkg::ENT_PAIR) begin
            cplx_t p;
            cplx_t unused_q;
            int tone = int'(item.k);
            pq(c, tone, FORM_WANTED, p, unused_q);
            if (tmap[tone].kind != fgr_pkg::TONE_NULL) a.a11 = uv_mul(p, uv_conj(tmap[tone].ltf));
          end else begin
            cplx_t pk;
            cplx_t qk;
            cplx_t ph;
            cplx_t qh;
            cplx_t rho;
            int k = int'(item.k);
            int h = n - k;
            bit null_k = tmap[k].kind == fgr_pkg::TONE_NULL;
            bit null_h = tmap[h].kind == fgr_pkg::TONE_NULL;
            pq(c, k, entry_form, pk, qk);
            pq(c, h, entry_form, ph, qh);
            if (!null_k) a.a11 = uv_mul(pk, uv_conj(tmap[k].ltf));
            if (!null_h) a.a22 = conj(uv_mul(qh, uv_conj(tmap[h].ltf)));
            rho = smoothed_ratio(c, k);
            if (!img_off && !null_h) a.a12 = ratio_mul(rho, a.a22);
            if (!img_off && !null_k) a.a21 = ratio_mul(conj_plain(rho), a.a11);
          end
        end
        row[c] = a;
      end
      coef.push_back(row);
    end

    // residual ratio
    for (int c = 0; c < 4; c++) begin
      ratio_re[c] = 0;
      ratio_im[c] = 0;
      if (!chain_en[c] || img_off) continue;
      ratio_re[c] = ratio_div(num_re[c], den[c]);
      ratio_im[c] = ratio_div(num_im[c], den[c]);
    end
  endfunction

  // SMOOTHED IMAGE RATIO
  longint pair_num_re[4][256];
  longint pair_num_im[4][256];
  longint pair_den[4][256];

  static function longint ratio_div(longint num, longint den);
    longint value = fgr_be_util::sat(fgr_be_lib::div(num, den, 15, 17), 17);
    return value > 32767 ? 32767 : (value < -32767 ? -32767 : value);
  endfunction

  // quotient through the library reciprocal, one per clock in the stream
  static function longint ratio_recip(longint num, longint den);
    longint value = fgr_be_lib::recip_div(num, den, 1, 15, 17);
    return value > 32767 ? 32767 : (value < -32767 ? -32767 : value);
  endfunction

  function cplx_t smoothed_ratio(int chain, int p);
    longint sum_re = 0;
    longint sum_im = 0;
    longint sum_den = 0;
    int low = p - smooth < 1 ? 1 : p - smooth;
    int high = p + smooth > n / 2 - 1 ? n / 2 - 1 : p + smooth;
    cplx_t rho;
    for (int q = low; q <= high; q++) begin
      sum_re += pair_num_re[chain][q];
      sum_im += pair_num_im[chain][q];
      sum_den += pair_den[chain][q];
    end
    rho.re = ratio_recip(sum_re, sum_den);
    rho.im = ratio_recip(sum_im, sum_den);
    return rho;
  endfunction

  // image term from a ratio in Q0.15 and a channel term
  static function cplx_t ratio_mul(cplx_t r, cplx_t a);
    cplx_t out;
    out.re = fgr_be_util::sat(fgr_be_util::rnd(r.re * a.re - r.im * a.im, 15), 16);
    out.im = fgr_be_util::sat(fgr_be_util::rnd(r.re * a.im + r.im * a.re, 15), 16);
    return out;
  endfunction

  static function cplx_t conj_plain(cplx_t x);
    cplx_t out;
    out.re = x.re;
    out.im = -x.im;
    return out;
  endfunction


endclass

`endif
