// Pilot fit, drift filter, carrier loop and releases against a bit-exact model.
module tb_pilot
  import fgr_pkg::*;
#(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9
);

  localparam int LATENCY_LIMIT = (NUM_CHAINS == 1) ? 39 : 24;
  localparam int MIN_SPACING = LATENCY_LIMIT - 8;  // last pilot to the next first pilot
  localparam int ITER = 13;
  localparam int SPREAD_BITS = 8;
  localparam real PI = 3.14159265358979323846;

  localparam longint TAU_MAX = (64'sd1 <<< 16) - 1;
  localparam longint RATE_MAX = (64'sd1 <<< 21) - 1;
  localparam longint INT_MAX = (64'sd1 <<< 22) - 1;

  logic i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  logic          rst_n;
  fgr_cfg_t      cfg;
  logic          plan_vld;
  fgr_plan_t     plan;
  logic          pil_vld;
  fgr_pil_t      pil;
  logic          win_vld;
  fgr_win_t      win;
  logic          pc_vld;
  fgr_pcorr_t    pc;
  logic          ncorr_vld;
  fgr_nco_corr_t ncorr;
  logic          slip_vld;
  fgr_slip_t     slip;

  fgr_pilot #(
      .NUM_CHAINS  (NUM_CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_plan_vld (plan_vld),
      .i_plan     (plan),
      .i_pil_vld  (pil_vld),
      .i_pil      (pil),
      .i_win_vld  (win_vld),
      .i_win      (win),
      .o_pc_vld   (pc_vld),
      .o_pc       (pc),
      .o_ncorr_vld(ncorr_vld),
      .o_ncorr    (ncorr),
      .o_slip_vld (slip_vld),
      .o_slip     (slip)
  );

  // FIT MODEL
  longint atan_steps[ITER];

  function automatic longint wrap(longint value, int bits);
    longint m;
    m = value & ((64'sd1 <<< bits) - 1);
    return (m >= (64'sd1 <<< (bits - 1))) ? m - (64'sd1 <<< bits) : m;
  endfunction

  function automatic longint clamp(longint value, longint limit);
    return (value > limit) ? limit : (value < -limit) ? -limit : value;
  endfunction

  // vectoring angle of the library CORDIC with DATA_W 16, ANGLE_W 16
  function automatic longint cordic_angle(longint xi, longint yi);
    longint xs;
    longint ys;
    longint zs;
    longint xn;
    bit     up;
    xs = xi <<< 4;
    ys = yi <<< 4;
    zs = 0;
    if (xi < 0 && yi >= 0) begin
      xn = ys;
      ys = -xs;
      xs = xn;
      zs = 64'sd1 <<< 18;
    end else if (xi < 0) begin
      xn = -ys;
      ys = xs;
      xs = xn;
      zs = -(64'sd1 <<< 18);
    end
    for (int i = 0; i < ITER; i++) begin
      up = ys < 0;
      xn = up ? xs - (ys >>> i) : xs + (ys >>> i);
      ys = up ? ys + (xs >>> i) : ys - (xs >>> i);
      xs = xn;
      zs = wrap(up ? zs - atan_steps[i] : zs + atan_steps[i], 20);
    end
    return wrap((zs + 8) >>> 4, 16);
  endfunction

  typedef logic signed [127:0] wide_t;

  function automatic wide_t round_shift(wide_t value, int shift);
    return (value + (wide_t'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic int bit_length(wide_t value);
    int len;
    len = 0;
    for (int i = 0; i < 100; i++) begin
      if (value >= (wide_t'(1) <<< i)) len = i + 1;
    end
    return len;
  endfunction

  function automatic void fit(input longint tones[$], input longint re[$], input longint im[$],
                              input longint ramp, output longint phase, output longint slope,
                              output bit skip, output int shift);
    longint u0;
    wide_t  count;
    wide_t  sum_k;
    wide_t  sum_kk;
    wide_t  sum_d;
    wide_t  sum_kd;
    wide_t  den;
    wide_t  num_slope;
    wide_t  recip;
    wide_t  mant;
    wide_t  value;
    int     len;
    int     count_len;
    count  = 0;
    sum_k  = 0;
    sum_kk = 0;
    sum_d  = 0;
    sum_kd = 0;
    u0     = 0;
    foreach (tones[p]) begin
      longint u;
      longint d;
      u = wrap(cordic_angle(re[p], im[p]) - ((ramp * tones[p]) >>> 4), 16);
      if (p == 0) u0 = u;
      d = (p == 0) ? 0 : wrap(u - u0, 16);
      count += 1;
      sum_k += tones[p];
      sum_kk += tones[p] * tones[p];
      sum_d += d;
      sum_kd += tones[p] * d;
    end

    // phase: mean relative phase through the reciprocal of P
    count_len = bit_length(count);
    mant  = count <<< (16 - count_len);
    recip = (wide_t'(1) <<< 26) / mant;
    value = round_shift(sum_d * recip, count_len + 10);
    phase = wrap(u0 + longint'(value[63:0]), 16);

    // slope and its drift weight
    den = count * sum_kk - sum_k * sum_k;
    num_slope = count * sum_kd - sum_k * sum_d;
    skip = den == 0;
    slope = 0;
    len = bit_length(den);
    shift = SPREAD_BITS + count_len - len;
    if (shift < 0) shift = 0;
    if (shift > 15) shift = 15;
    if (skip) return;
    mant  = (len >= 16) ? den >>> (len - 16) : den <<< (16 - len);
    recip = (wide_t'(1) <<< 26) / mant;
    value = round_shift(num_slope * recip, len + 6);
    slope = (value > 32767) ? 32767 : (value < -32767) ? -32767 : longint'(value);
  endfunction

  // TRACKING MODEL
  typedef struct {
    bit     vld;
    int     slot;
    int     idx;
    bit     corr;
    longint dphase;
    longint dinc;
    bit     slip;
    bit     late;
  } hold_t;

  bit     m_fresh    [2];
  int     m_n_sym    [2];
  longint m_tau;
  longint m_rate;
  longint m_int;
  longint m_net;
  bit     m_pend;
  bit     m_late;
  int     m_target;
  longint m_pred;
  longint m_ramp;
  int     m_idx;
  hold_t  m_hold     [4];
  hold_t  m_tail;  // sum of the corrections of the last three symbols
  hold_t  m_tail_out;  // sent after the final symbol, vld clear if nothing is sent
  longint m_int_peak;
  longint m_tau_peak;

  function automatic void model_reset();
    m_fresh  = '{0, 0};
    m_n_sym  = '{0, 0};
    m_tau    = 0;
    m_rate   = 0;
    m_int    = 0;
    m_net    = 0;
    m_pend   = 0;
    m_late   = 0;
    m_target = 0;
    m_pred   = 0;
    m_ramp   = 0;
    m_idx    = 0;
    foreach (m_hold[i]) m_hold[i] = '{default: 0};
    m_tail   = '{default: 0};
  endfunction

  function automatic void model_plan(int slot, int n_sym);
    m_fresh[slot] = 1;
    m_n_sym[slot] = n_sym;
    foreach (m_hold[i]) if (m_hold[i].slot == slot) m_hold[i].vld = 0;
  endfunction

  // one data symbol: returns o_pc and records the held correction
  function automatic void model_symbol(input int slot, input longint tones[$], input longint re[$],
                                       input longint im[$], output longint phase,
                                       output longint ramp_out);
    longint g;
    longint pred;
    longint slope;
    longint meas;
    longint err;
    longint tau;
    longint dphase;
    longint dinc;
    longint next_int;
    longint base;
    bit     skip;
    int     shift;
    bit     pend_now;
    bit     room;
    bit     go_late;
    bit     go_early;
    bit     adj_late;
    bit     adj_early;
    int     l4;
    l4 = int'(cfg.fft_log2) - 4;
    if (m_fresh[slot]) begin
      m_fresh[slot] = 0;
      m_tau = 0;
      m_rate = 0;
      m_int = 0;
      m_net = 0;
      m_pend = 0;
      m_pred = 0;
      m_ramp = 0;
      m_idx = 0;
      m_tail = '{default: 0};
    end else begin
      m_idx = (m_idx + 1) % (1 << NSYM_W);
    end
    g = m_ramp;
    pred = m_pred;
    fit(tones, re, im, g, phase, slope, skip, shift);

    // drift filter
    meas = -((slope + g) <<< l4);
    err = skip ? 0 : (meas - pred) >>> shift;
    tau = clamp(pred + (err >>> cfg.drift_shift), TAU_MAX);
    m_rate = clamp(m_rate + ((err <<< 8) >>> (2 * int'(cfg.drift_shift) + 1)), RATE_MAX);
    m_tau = tau;
    if (tau > m_tau_peak) m_tau_peak = tau;
    ramp_out = wrap((-tau) >>> l4, 16);

    // carrier loop
    dphase = phase >>> cfg.loop_kp;
    dinc = 0;
    if (cfg.loop_en) begin
      next_int = clamp(m_int + ((phase <<< 16) >>> (int'(cfg.fft_log2) + int'(cfg.loop_ki))),
                       INT_MAX);
      dinc = (next_int >>> 8) - (m_int >>> 8);
      m_int = next_int;
      if (next_int > m_int_peak) m_int_peak = next_int;
      if (-next_int > m_int_peak) m_int_peak = -next_int;
    end

    // slip decision and next prediction
    pend_now = m_pend && m_target != m_idx;
    room = m_idx + 4 < m_n_sym[slot];
    go_late = cfg.slip_en && !pend_now && room && m_tau > (1 << 15)
            && m_net < longint'(cfg.backoff);
    go_early = cfg.slip_en && !pend_now && room && m_tau < -(1 << 15)
             && m_net > longint'(cfg.backoff) - longint'(cfg.cp);
    adj_late = m_pend && m_late && m_target == (m_idx + 1) % (1 << NSYM_W);
    adj_early = m_pend && !m_late && m_target == (m_idx + 1) % (1 << NSYM_W);
    base = clamp(m_tau - (adj_late ? 65536 : 0) + (adj_early ? 65536 : 0), TAU_MAX);
    m_pred = base + (m_rate >>> 8);
    m_ramp = wrap((-m_pred) >>> l4, 16);
    if (m_pend && !pend_now) m_pend = 0;
    if (go_late || go_early) begin
      m_pend = 1;
      m_late = go_late;
      m_target = (m_idx + 4) % (1 << NSYM_W);
      m_net += go_late ? 1 : -1;
    end
    m_tail_out = '{default: 0};
    if (m_idx + 3 >= m_n_sym[slot]) begin
      if (cfg.loop_en) begin
        m_tail.corr = 1;
        m_tail.dphase = wrap(m_tail.dphase + dphase, 16);
        m_tail.dinc = wrap(m_tail.dinc + dinc, 24);
      end
      if (m_idx + 1 == m_n_sym[slot]) begin
        m_tail_out = m_tail;
        m_tail_out.vld = m_tail.corr;
        m_tail_out.slot = slot;
        m_tail = '{default: 0};
      end
    end else m_hold[m_idx%4] = '{
        vld: 1,
        slot: slot,
        idx: m_idx,
        corr: cfg.loop_en,
        dphase: dphase,
        dinc: dinc,
        slip: go_late || go_early,
        late: go_late
    };
  endfunction

  // SCOREBOARD
  typedef struct {
    longint phase;
    longint slope;
    int     last_cycle;
    hold_t  tail;
  } expect_t;

  expect_t expected   [$];
  int      cycle;
  int      errors;
  int      checks;
  int      releases;
  int      latency_max;
  bit      release_due;
  hold_t   release_exp;
  bit      tail_next;
  bit      tail_due;
  hold_t   tail_exp;
  int      tail_releases;

  // DUT results and the true carrier and timing of each symbol, for the band checks
  bit      truth_on;
  longint  got_phase  [$];
  longint  got_slope  [$];
  real     true_carrier[$];
  real     true_timing[$];

  always @(posedge i_clk) cycle <= cycle + 1;

  function automatic void fail(string text);
    errors++;
    if (errors < 12) $display("pilot: %s", text);
  endfunction

  always @(posedge i_clk) begin
    tail_due = tail_next;
    tail_next = 1'b0;
    if (rst_n && pc_vld) begin
      expect_t e;
      checks++;
      if (truth_on) begin
        got_phase.push_back(longint'(pc.phase));
        got_slope.push_back(longint'(pc.slope));
      end
      if (expected.size() == 0) begin
        fail("correction with no symbol");
      end else begin
        e = expected.pop_front();
        if (e.tail.vld) begin
          tail_next = 1'b1;
          tail_exp  = e.tail;
        end
        if (cycle - e.last_cycle > latency_max) latency_max = cycle - e.last_cycle;
        if (longint'(pc.phase) != e.phase || longint'(pc.slope) != e.slope) begin
          fail($sformatf("got phase %0d slope %0d expected %0d %0d", pc.phase, pc.slope, e.phase,
                         e.slope));
        end
      end
    end
    if (rst_n) begin
      bit want_corr;
      bit want_slip;
      want_corr = (release_due && release_exp.vld && release_exp.corr) || tail_due;
      if (tail_due) release_exp = tail_exp;
      if (tail_due && ncorr_vld) tail_releases++;
      want_slip = release_due && release_exp.vld && release_exp.slip;
      if (ncorr_vld != want_corr || slip_vld != want_slip) begin
        fail($sformatf("release ncorr %0b slip %0b expected %0b %0b", ncorr_vld, slip_vld,
                       want_corr, want_slip));
      end
      if (ncorr_vld && want_corr && (int'(ncorr.slot) != release_exp.slot
          || longint'(ncorr.dphase) != release_exp.dphase
          || longint'(ncorr.dinc) != release_exp.dinc)) begin
        fail($sformatf("correction %0d %0d expected %0d %0d", ncorr.dphase, ncorr.dinc,
                       release_exp.dphase, release_exp.dinc));
      end
      if (slip_vld && want_slip && (int'(slip.slot) != release_exp.slot
          || slip.late != release_exp.late)) begin
        fail("slip fields");
      end
      if (ncorr_vld || slip_vld) releases++;
    end
  end

  // STIMULUS
  // Corrections and slips that the testbench has applied, as seen by later symbols.
  typedef struct {
    int  from;
    real dphase;
    real dinc;
  } applied_t;

  applied_t applied    [$];
  int       slips_from [$];
  bit       slips_late [$];
  longint   fixed_tones[$];  // pilot tones of every symbol when set

  int       sym_len;

  // one window of data symbol idx, checked for its release in the next clock
  task automatic send_window(int slot, int idx);
    int pick;
    win = '0;
    win.tag.slot = SLOT_W'(slot);
    win.tag.idx = NSYM_W'(idx);
    win_vld = 1'b1;
    pick = (idx - 3) % 4;
    release_exp = '{default: 0};
    if (idx >= 3 && m_hold[pick].vld && m_hold[pick].slot == slot && m_hold[pick].idx == idx - 3)
    begin
      release_exp = m_hold[pick];
      m_hold[pick].vld = 0;
      if (release_exp.corr) begin
        applied.push_back('{from: idx + 1, dphase: real'(release_exp.dphase),
                            dinc: real'(release_exp.dinc)});
      end
      if (release_exp.slip) begin
        slips_from.push_back(idx + 1);
        slips_late.push_back(release_exp.late);
      end
    end
    @(posedge i_clk);
    #1;
    win_vld = 1'b0;
    release_due = 1'b1;
    @(posedge i_clk);
    #1;
    release_due = 1'b0;
  endtask

  // pilots of one symbol with a carrier phase and a timing offset, in angle units and samples
  task automatic send_pilots(int slot, int idx, real carrier, real timing, int count, int noise,
                             bit cut_by_reset, output longint phase_out, output longint slope_out);
    int      fft_size;
    longint  tones    [$];
    longint  re       [$];
    longint  im       [$];
    longint  lower    [$];
    real     amp;
    real     angle;
    real     seen_carrier;
    real     seen_timing;
    expect_t e;
    fft_size = 1 << cfg.fft_log2;
    for (int i = 0; i < count && fixed_tones.size() == 0; i++) begin
      longint k;
      bit     fresh;
      k = $urandom_range(1, fft_size / 2 - 1);
      fresh = 1'b1;
      foreach (lower[j]) if (lower[j] == k) fresh = 1'b0;
      if (fresh) lower.push_back(k);
    end
    lower.sort();
    foreach (lower[j]) begin
      if ($urandom_range(5) != 0) tones.push_back(lower[j]);
      if ($urandom_range(5) != 0 || tones.size() == 0) tones.push_back(-lower[j]);
    end
    foreach (fixed_tones[j]) tones.push_back(fixed_tones[j]);

    // what the symbol sees after the corrections and slips before it
    seen_carrier = carrier;
    foreach (applied[i]) begin
      if (idx >= applied[i].from) begin
        seen_carrier -= applied[i].dphase
            + applied[i].dinc * (real'((idx - applied[i].from) * sym_len) + real'(fft_size) / 2.0)
            / 256.0;
      end
    end
    seen_timing = timing;
    foreach (slips_from[i]) begin
      if (idx >= slips_from[i]) seen_timing += slips_late[i] ? -1.0 : 1.0;
    end

    if (truth_on && !cut_by_reset) begin
      true_carrier.push_back(seen_carrier);
      true_timing.push_back(seen_timing);
    end

    amp = 4096.0 + real'($urandom_range(6000));
    foreach (tones[p]) begin
      angle = 2.0 * PI * (seen_carrier / 65536.0 - real'(tones[p]) * seen_timing / real'(fft_size));
      re.push_back(longint'($rtoi(amp * $cos(angle) + 16384.5)) - 16384
                   + longint'($urandom_range(2 * noise)) - noise);
      im.push_back(longint'($rtoi(amp * $sin(angle) + 16384.5)) - 16384
                   + longint'($urandom_range(2 * noise)) - noise);
    end
    if (!cut_by_reset) begin
      model_symbol(slot, tones, re, im, e.phase, e.slope);
      e.tail = m_tail_out;
      phase_out = e.phase;
      slope_out = e.slope;
    end
    foreach (tones[p]) begin
      pil_vld   = 1'b1;
      pil.slot  = SLOT_W'(slot);
      pil.tone  = TONE_W'((tones[p] < 0) ? tones[p] + fft_size : tones[p]);
      pil.first = p == 0;
      pil.last  = p == tones.size() - 1;
      pil.z.re  = SAMPLE_W'(re[p]);
      pil.z.im  = SAMPLE_W'(im[p]);
      if (cut_by_reset && p == tones.size() / 2) begin
        rst_n = 1'b0;
      end
      @(posedge i_clk);
      #1;
      rst_n = 1'b1;
      if (pil.last && !cut_by_reset) begin
        e.last_cycle = cycle - 1;
        expected.push_back(e);
      end
      pil_vld = 1'b0;
      pil = '0;
      if (count > 2) begin
        repeat ($urandom_range(2)) @(posedge i_clk);
        #1;
      end
    end
  endtask

  task automatic send_plan(int slot, int n_sym);
    plan = '0;
    plan.slot = SLOT_W'(slot);
    plan.n_sym = NSYM_W'(n_sym);
    plan_vld = 1'b1;
    model_plan(slot, n_sym);
    @(posedge i_clk);
    #1;
    plan_vld = 1'b0;
  endtask

  // one burst: the timing drifts by drift samples and the carrier turns by spin angle units
  // per symbol, both from their start values
  int  burst_slips;
  real burst_residual;
  real burst_timing_err;

  task automatic run_burst(int slot, int n_sym, real carrier0, real spin, real timing0,
                           real drift, int pilots, int noise, int gap, bit foreign_windows);
    longint phase;
    longint slope;
    applied.delete();
    slips_from.delete();
    slips_late.delete();
    sym_len = (1 << cfg.fft_log2) + int'(cfg.cp);
    burst_slips = 0;
    burst_residual = 0.0;
    burst_timing_err = 0.0;
    send_plan(slot, n_sym);
    for (int d = 0; d < n_sym; d++) begin
      real timing;
      real seen;
      send_window(slot, d);
      if (foreign_windows && $urandom_range(3) == 0) send_window(1 - slot, d);
      timing = timing0 + drift * real'(d);
      send_pilots(slot, d, carrier0 + spin * real'(d), timing, pilots, noise, 1'b0, phase, slope);
      repeat (gap) @(posedge i_clk);
      #1;
      if (d >= n_sym - 20) begin
        real p;
        p = real'(phase);
        if (p < 0.0) p = -p;
        if (p > burst_residual) burst_residual = p;
        seen = timing;
        foreach (slips_from[i]) if (d >= slips_from[i]) seen += slips_late[i] ? -1.0 : 1.0;
        seen = seen - real'(-slope) * real'(1 << cfg.fft_log2) / 1048576.0;
        if (seen < 0.0) seen = -seen;
        if (seen > burst_timing_err) burst_timing_err = seen;
      end
    end
    burst_slips = slips_from.size();
    repeat (40) @(posedge i_clk);
    #1;
  endtask

  // Largest error over the band of the rotation that eq applies, against the true carrier and
  // timing of each symbol, from the DUT's own results.
  task automatic run_band(string name, longint tones[$], int n_sym, real carrier0, int noise,
                          int limit);
    longint worst;
    int     fft_size;
    fft_size = 1 << cfg.fft_log2;
    fixed_tones = tones;
    truth_on = 1'b1;
    got_phase.delete();
    got_slope.delete();
    true_carrier.delete();
    true_timing.delete();
    run_burst(0, n_sym, carrier0, 0.0, 0.0, 0.0, 0, noise, MIN_SPACING, 1'b0);
    truth_on = 1'b0;
    fixed_tones.delete();
    worst = 0;
    if (got_phase.size() != n_sym) fail($sformatf("%s: %0d results", name, got_phase.size()));
    foreach (got_phase[d]) begin
      for (int k = -fft_size / 2 + 1; k < fft_size / 2; k++) begin
        longint want;
        longint err;
        want = longint'($floor(true_carrier[d] - 65536.0 * real'(k) * true_timing[d]
                               / real'(fft_size) + 0.5));
        err = wrap(got_phase[d] + ((got_slope[d] * k) >>> 4) - want, 16);
        if (err < 0) err = -err;
        if (err > worst) worst = err;
      end
    end
    $display("MEASURE pilot_band_%s %0d angle LSB, largest over the band", name, worst);
    if (worst > limit) begin
      $display("pilot: %s band error %0d beyond %0d", name, worst, limit);
      errors++;
    end
  endtask

  task automatic set_loop(int kp, int ki, int shift, bit loop_en, bit slip_en);
    cfg.loop_kp = 4'(kp);
    cfg.loop_ki = 4'(ki);
    cfg.drift_shift = 4'(shift);
    cfg.loop_en = loop_en;
    cfg.slip_en = slip_en;
  endtask

  initial begin
    int  seed;
    int  slip_count;
    real ppm;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    for (int i = 0; i < ITER; i++) begin
      atan_steps[i] = longint'($floor($atan(2.0 ** (-i)) / (2.0 * PI) * (2.0 ** 20) + 0.5));
    end
    cycle = 0;
    errors = 0;
    checks = 0;
    releases = 0;
    latency_max = 0;
    release_due = 1'b0;
    release_exp = '{default: 0};
    model_reset();
    cfg = '0;
    cfg.fft_log2 = 4'(FFT_LOG2_MAX);
    cfg.cp = 8'(1 << (FFT_LOG2_MAX - 2));
    cfg.backoff = 6'(8);
    set_loop(2, 6, 3, 1'b1, 1'b1);
    plan_vld = 1'b0;
    plan = '0;
    pil_vld = 1'b0;
    pil = '0;
    win_vld = 1'b0;
    win = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge i_clk);
    #1;
    rst_n = 1'b1;

    // random bursts over every N, with the reset values of the loop
    for (int b = 0; b < 60; b++) begin
      cfg.fft_log2 = 4'($urandom_range(6, FFT_LOG2_MAX));
      cfg.cp = 8'((1 << cfg.fft_log2) >> $urandom_range(2, 3));
      cfg.backoff = 6'($urandom_range(1, (int'(cfg.cp) > 64) ? 63 : int'(cfg.cp) - 1));
      run_burst(b % 2, $urandom_range(1, 40), real'($urandom_range(65535)) - 32768.0,
                real'($urandom_range(400)) - 200.0, (real'($urandom_range(400)) - 200.0) / 1000.0,
                (real'($urandom_range(100)) - 50.0) / 1000.0, $urandom_range(1, 8),
                $urandom_range(1) ? 0 : 40, $urandom_range(MIN_SPACING, 40), b % 3 == 0);
    end

    // a reset in the middle of a symbol's pilots, then a new burst
    begin
      longint phase;
      longint slope;
      cfg.fft_log2 = 4'(6);
      cfg.cp = 8'(16);
      cfg.backoff = 6'(8);
      send_plan(0, 10);
      send_pilots(0, 0, 0.0, 0.0, 6, 0, 1'b1, phase, slope);
      model_reset();
      repeat (40) @(posedge i_clk);
      #1;
      run_burst(1, 12, 1000.0, 50.0, 0.1, 0.0, 4, 0, MIN_SPACING, 1'b0);
    end

    // sampling-clock offset of 40 ppm at the largest N, both signs
    cfg.fft_log2 = 4'(FFT_LOG2_MAX);
    cfg.cp = 8'(1 << (FFT_LOG2_MAX - 2));
    cfg.backoff = 6'(8);
    set_loop(2, 6, 3, 1'b1, 1'b1);
    slip_count = 0;
    ppm = 40.0e-6 * real'((1 << FFT_LOG2_MAX) + (1 << (FFT_LOG2_MAX - 2)));
    run_burst(0, 100, 0.0, 0.0, 0.0, ppm, 8, 20, MIN_SPACING, 1'b0);
    $display("MEASURE pilot_drift_late_slips %0d, timing error of the last 20 %0.3f sample",
             burst_slips, burst_timing_err);
    slip_count += burst_slips;
    run_burst(1, 100, 0.0, 0.0, 0.0, -ppm, 8, 20, MIN_SPACING, 1'b0);
    $display("MEASURE pilot_drift_early_slips %0d, timing error of the last 20 %0.3f sample",
             burst_slips, burst_timing_err);
    slip_count += burst_slips;
    if (slip_count < 2 * int'($floor(ppm * 90.0 + 0.5))) begin
      fail($sformatf("only %0d slips at 40 ppm", slip_count));
    end

    // drift at the bound: one late slip allowed, then the estimate saturates
    cfg.backoff = 6'(1);
    m_tau_peak = 0;
    run_burst(0, 80, 0.0, 0.0, 0.0, 0.05, 8, 0, MIN_SPACING, 1'b0);
    $display("MEASURE pilot_bound_slips %0d, largest tau %0d of %0d", burst_slips, m_tau_peak,
             TAU_MAX);
    if (burst_slips != 1 || m_tau_peak != TAU_MAX) begin
      fail("slip bound or drift saturation not reached");
    end
    cfg.backoff = 6'(8);

    // a carrier step: the loop pulls the common phase back
    run_burst(1, 100, 0.0, 300.0, 0.0, 0.0, 8, 20, MIN_SPACING, 1'b0);
    $display("MEASURE pilot_loop_residual %0.0f angle LSB over the last 20 symbols",
             burst_residual);
    if (burst_residual > 600.0) fail("carrier loop did not settle");

    // integrator saturation: ki = 0 and a fast carrier
    set_loop(15, 0, 3, 1'b1, 1'b1);
    m_int_peak = 0;
    run_burst(0, 30, 0.0, 9000.0, 0.0, 0.0, 4, 0, MIN_SPACING, 1'b0);
    $display("MEASURE pilot_integrator_peak %0d of %0d", m_int_peak, INT_MAX);
    if (m_int_peak != INT_MAX) fail("integrator did not saturate");

    // loop and slips off
    set_loop(2, 6, 3, 1'b0, 1'b0);
    run_burst(1, 60, 0.0, 200.0, 0.0, 0.05, 6, 0, MIN_SPACING, 1'b1);
    if (burst_slips != 0 || applied.size() != 0) fail("correction or slip while disabled");
    set_loop(2, 6, 3, 1'b1, 1'b1);

    // one- and two-pilot symbols at the shortest spacing
    // (the window and the clocks around it take three of the MIN_SPACING clocks)
    run_burst(0, 200, 0.0, 100.0, 0.0, 0.01, 1, 0, MIN_SPACING - 3, 1'b0);

    // two pilots one tone apart far from DC, and four well-spread pilots, with noise
    cfg.fft_log2 = 4'(6);
    cfg.cp = 8'(16);
    cfg.backoff = 6'(8);
    run_band("adjacent", '{25, 26}, 40, 3000.0, 40, 360);
    run_band("spread", '{-21, -7, 7, 21}, 40, 3000.0, 40, 360);

    repeat (60) @(posedge i_clk);
    if (expected.size() != 0) begin
      fail($sformatf("%0d corrections missing", expected.size()));
    end
    $display("MEASURE pilot_latency_max %0d clocks", latency_max);
    $display("MEASURE pilot_releases %0d", releases);
    $display("MEASURE pilot_tail_releases %0d", tail_releases);
    if (tail_releases == 0) fail("no tail correction was sent");
    if (errors == 0 && checks > 1000 && latency_max <= LATENCY_LIMIT) begin
      $display("RESULT PASS %0d symbols bit-exact, %0d releases", checks, releases);
    end else begin
      $display("RESULT FAIL %0d mismatches in %0d symbols, latency %0d", errors, checks,
               latency_max);
    end
    $finish;
  end

endmodule
