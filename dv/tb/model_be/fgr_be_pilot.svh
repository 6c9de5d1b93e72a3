`ifndef FGR_BE_PILOT_SVH
`define FGR_BE_PILOT_SVH

class fgr_be_pilot;

  typedef fgr_be_est::cplx_t cplx_t;

  localparam longint TAU_MAX  = (longint'(1) <<< 16) - 1;
  localparam longint RATE_MAX = (longint'(1) <<< 21) - 1;
  localparam longint J_MAX    = (longint'(1) <<< 22) - 1;

  fgr_pkg::fgr_tmap_t  tmap[512];
  int                  n;
  int                  log2n;
  int                  theta[$];
  int                  signed_tone[$];

  // CFG5, numerology and plan (loop and slips off until configure)
  int                  loop_kp;
  int                  loop_ki;
  int                  drift_shift;
  bit                  loop_en;
  bit                  slip_en;
  int                  backoff;
  int                  cp;
  int                  n_sym;

  // DRIFT FILTER AND LOOP STATE
  longint              tau;
  longint              rate;
  longint              integ;
  int                  slips;              // net slips decided, late +1
  int                  pending_at;         // data symbol of the pending slip, -1 for none
  bit                  pending_late;
  int                  symbol;             // data symbols handled

  // RESULTS PER DATA SYMBOL, for the release at the window of symbol + 3
  bit                  corr_vld[$];
  int                  corr_dphase[$];
  int                  corr_dinc[$];
  bit                  slip_vld[$];
  bit                  slip_late[$];

  function new();
  endfunction

  function void start(fgr_pkg::fgr_tmap_t tmap_in[512], int log2n_in);
    tmap  = tmap_in;
    log2n = log2n_in;
    n     = 1 << log2n_in;
    loop_kp     = 2;
    loop_ki     = 6;
    drift_shift = 3;
    loop_en     = 0;
    slip_en     = 0;
    backoff     = 0;
    cp          = 0;
    n_sym       = 0;
    tau         = 0;
    rate        = 0;
    integ       = 0;
    slips       = 0;
    pending_at  = -1;
    pending_late = 0;
    symbol      = 0;
    corr_vld.delete();
    corr_dphase.delete();
    corr_dinc.delete();
    slip_vld.delete();
    slip_late.delete();
  endfunction

  function void configure(fgr_pkg::fgr_cfg_t cfg, int n_sym_in);
    loop_kp     = int'(cfg.loop_kp);
    loop_ki     = int'(cfg.loop_ki);
    drift_shift = int'(cfg.drift_shift);
    loop_en     = cfg.loop_en;
    slip_en     = cfg.slip_en;
    backoff     = int'(cfg.backoff);
    cp          = int'(cfg.cp);
    n_sym       = n_sym_in;
  endfunction

  function void start_symbol();
    theta.delete();
    signed_tone.delete();
  endfunction

  // equalized pilot, reference removed
  function void add(int tone, cplx_t x);
    cplx_t z = fgr_be_est::uv_mul(x, fgr_be_est::uv_conj(tmap[tone].pilot));
    theta.push_back(fgr_be_lib::vector_angle(z.re, z.im, 16, 13));
    signed_tone.push_back(tone <= n / 2 ? tone : tone - n);
  endfunction

  static function longint clip(longint value, longint limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  // o_pc of the symbol: the phase, and the drift ramp in 1/16 angle LSB per tone
  function void finish_symbol(output longint phase, output longint slope);
    longint s1 = longint'(theta.size());
    longint sk = 0;
    longint skk = 0;
    longint sd = 0;
    longint skd = 0;
    longint u0;
    longint det;
    longint num_slope;
    longint mant;
    longint recip;
    longint recip_p;
    longint common;
    longint fit;
    longint base;
    longint pred;
    longint ramp;
    longint meas;
    longint err;
    int     len;
    int     len_p;
    int     weight;
    int     shift;
    phase = 0;
    slope = 0;
    if (s1 == 0) return;
    shift = log2n - 4;

    // PREDICTION
    base = tau;
    if (pending_at == symbol) base = pending_late ? tau - (longint'(1) <<< 16) : tau + (longint'(1) <<< 16);
    base = clip(base, TAU_MAX);
    pred = base + (rate >>> 8);
    ramp = (-pred) >>> shift;
    if (pending_at == symbol) pending_at = -1;

    // FIT OF THE RESIDUAL AFTER THE PREDICTED RAMP
    u0 = fgr_be_util::sign_extend(longint'(theta[0]) - ((ramp * longint'(signed_tone[0])) >>> 4), 16);
    foreach (theta[p]) begin
      longint u = fgr_be_util::sign_extend(longint'(theta[p]) - ((ramp * longint'(signed_tone[p])) >>> 4), 16);
      longint d = p == 0 ? 0 : fgr_be_util::sign_extend(u - u0, 16);
      longint k = longint'(signed_tone[p]);
      sk += k;
      skk += k * k;
      sd += d;
      skd += k * d;
    end
    det = s1 * skk - sk * sk;
    num_slope = s1 * skd - sk * sd;

    // COMMON PHASE, mean residual angle
    len_p = fgr_be_lib::bitlen(s1);
    recip_p = fgr_be_lib::div(1, s1 << (16 - len_p), 26, 13);
    common = (sd * recip_p + (longint'(1) <<< (len_p + 9))) >>> (len_p + 10);
    phase = fgr_be_util::sign_extend(u0 + common, 16);

    // SLOPE AND SPREAD WEIGHT
    fit = 0;
    weight = 0;
    if (det != 0) begin
      len = fgr_be_lib::bitlen(det);
      mant = len >= 16 ? det >> (len - 16) : det << (16 - len);
      recip = fgr_be_lib::div(1, mant, 26, 13);
      fit = fgr_be_util::sat((num_slope * recip + (longint'(1) <<< (len + 5))) >>> (len + 6), 16);
      if (fit < -32767) fit = -32767;
      weight = len_p + 8 - len;
      if (weight < 0) weight = 0;
      if (weight > 15) weight = 15;
    end

    // DRIFT UPDATE AND RAMP
    meas = -((fit + ramp) <<< shift);
    err  = det == 0 ? 0 : (meas - pred) >>> weight;
    tau  = clip(pred + (err >>> drift_shift), TAU_MAX);
    rate = clip(rate + ((err <<< 8) >>> (2 * drift_shift + 1)), RATE_MAX);
    slope = (-tau) >>> shift;

    // SLIP DECISION
    slip_vld.push_back(0);
    slip_late.push_back(0);
    if (slip_en && pending_at < 0 && symbol + 4 <= n_sym - 1) begin
      if (tau > (longint'(1) <<< 15) && slips + 1 <= backoff) begin
        slips++;
        pending_at   = symbol + 4;
        pending_late = 1;
        slip_vld[symbol]  = 1;
        slip_late[symbol] = 1;
      end else if (tau < -(longint'(1) <<< 15) && slips - 1 >= backoff - cp) begin
        slips--;
        pending_at   = symbol + 4;
        pending_late = 0;
        slip_vld[symbol] = 1;
      end
    end

    // CARRIER LOOP
    corr_vld.push_back(loop_en);
    corr_dphase.push_back(0);
    corr_dinc.push_back(0);
    if (loop_en) begin
      longint next_integ;
      next_integ = clip(integ + ((phase <<< 16) >>> (log2n + loop_ki)), J_MAX);
      corr_dphase[symbol] = int'(fgr_be_util::sign_extend(phase >>> loop_kp, 16));
      corr_dinc[symbol]   = int'((next_integ >>> 8) - (integ >>> 8));
      integ = next_integ;
    end
    symbol++;
  endfunction

endclass

`endif
