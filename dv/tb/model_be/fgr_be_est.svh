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

  // accumulators per chain and tone
  cplx_t               even_acc[4][512];
  cplx_t               odd_acc[4][512];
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
  int                  burst_noise[4];
  int                  texp[4];
  amat_t               coef[$][4];     // per schedule entry and chain
  longint              ratio_re[4];
  longint              ratio_im[4];

  // Diagnosis only: +diag_late_tph=K rotates the first K tones of the FFT's bit-reversed
  // stream of every training symbol after symbol 0 by zero, as if the phase came late.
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
    for (int c = 0; c < 4; c++) begin
      chain_en[c] = c < num_chains && chain_mask[c];
      noise_sum[c] = 0;
      noise_count[c] = 0;
      noise[c] = 0;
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

  // ACCUMULATION
  // one training window of one chain
  function void add_symbol(int t, int chain, input int yre[512], input int yim[512],
                           int exponent, int tph);
    int offset;
    if (!chain_en[chain] || t >= n_train) return;
    if (t == 0) begin
      exp0[chain] = exponent;
      exp_max[chain] = exponent;
    end else if (exponent > exp_max[chain]) exp_max[chain] = exponent;
    offset = clamp(exponent - exp0[chain], -15, 3);
    for (int m = 0; m < n; m++) begin
      longint zr;
      longint zi;
      cplx_t term;
      longint power;
      fgr_be_lib::rotate(longint'(yre[m]), longint'(yim[m]),
                         late_tone(t, m) ? 0 : (-tph) & int'(16'hFFFF), zr, zi);
      term.re = offset >= 0 ? zr <<< offset : zr >>> (-offset);
      term.im = offset >= 0 ? zi <<< offset : zi >>> (-offset);
      if (t == 0) begin
        even_acc[chain][m] = term;
        odd_acc[chain][m] = '{0, 0};
      end else if (t == 1) odd_acc[chain][m] = term;
      else if (t % 2 == 0) begin
        even_acc[chain][m].re += term.re;
        even_acc[chain][m].im += term.im;
      end else begin
        odd_acc[chain][m].re += term.re;
        odd_acc[chain][m].im += term.im;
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
      int      sh;
      longint  num;
      longint  value;
      burst_noise[c] = 1;
      if (!chain_en[c]) continue;
      sh = clamp(texp[c] - exp0[c], 0, 15);
      num = burst_sum[c] >> (4 + 2 * sh);
      if (num > (longint'(1) <<< 49) - 1) num = (longint'(1) <<< 49) - 1;
      value = fgr_be_lib::div(num, (burst_count[c] > 0 ? burst_count[c] : 1) <<< 15, 15, 17);
      burst_noise[c] = int'(value < 1 ? 1 : value);
    end
  endfunction

  // READ-OUT WEIGHTS
  function void weights(bit wanted_only, output int c, output longint k, output int s);
    c = 1;
    k = 65536;
    s = 0;
    case (n_train)
      1: c = 0;
      2: s = 1;
      3: begin
        if (wanted_only) k = 21845;
        else begin
          c = 2;
          s = 2;
        end
      end
      default: s = 2;
    endcase
  endfunction

  function longint scale_sum(longint sum, longint k, int s, int sh);
    return fgr_be_util::sat(fgr_be_util::rnd(sum * k, 16 + s + sh), 16);
  endfunction

  // P and Q of one tone
  function void pq(int chain, int tone, bit wanted_only, output cplx_t p, output cplx_t q);
    int      c;
    longint  k;
    int      s;
    int      sh = texp[chain] - exp0[chain] > 15 ? 15 : texp[chain] - exp0[chain];
    weights(wanted_only, c, k, s);
    p.re = scale_sum(even_acc[chain][tone].re + c * odd_acc[chain][tone].re, k, s, sh);
    p.im = scale_sum(even_acc[chain][tone].im + c * odd_acc[chain][tone].im, k, s, sh);
    q.re = scale_sum(even_acc[chain][tone].re - c * odd_acc[chain][tone].re, k, s, sh);
    q.im = scale_sum(even_acc[chain][tone].im - c * odd_acc[chain][tone].im, k, s, sh);
  endfunction

  // END OF TRAINING
  function void finish(fgr_be_sched sched, longint nco_inc, longint img_cfo_limit);
    longint inc_abs = nco_inc < 0 ? -nco_inc : nco_inc;
    longint num_re[4];
    longint num_im[4];
    longint den[4];
    img_off = n_train == 1 || inc_abs > img_cfo_limit;

    // noise and training exponent
    for (int c = 0; c < 4; c++) begin
      int      sh;
      longint  count;
      longint  value;
      if (!chain_en[c]) continue;
      texp[c] = exp_max[c];
      sh = clamp(texp[c] - exp0[c], 0, 15);
      count = noise_count[c] > 0 ? longint'(noise_count[c]) : longint'(1);
      value = fgr_be_lib::div(noise_sum[c] >> (4 + 2 * sh), count <<< 15, 15, 17);
      noise[c] = int'(value < 1 ? 1 : value);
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
        pq(c, p, 1'b0, pk, qk);
        pq(c, h, 1'b0, ph, qh);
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
            pq(c, tone, 1'b1, p, unused_q);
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
            pq(c, k, img_off, pk, qk);
            pq(c, h, img_off, ph, qh);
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
    rho.re = ratio_div(sum_re, sum_den);
    rho.im = ratio_div(sum_im, sum_den);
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
