class fgr_model_fe;
  // The ADC driver changes a chain's gain two clocks after the strobe of the sample before
  // the step, and fe loads blank_cnt in the clock after that, so chains 2 and 3 issue their
  // beat of that sample with blank_cnt already loaded and blank it.
  localparam int EARLY_CHAIN = 2;

  int      num_chains;

  // PER-CHAIN STATE
  longint  dc_i[4];           // tracker
  longint  dc_q[4];
  longint  dh_i[4];           // held estimate
  longint  dh_q[4];
  longint  pw[4];
  longint  fl[4];
  longint  m_ii[4];
  longint  m_qq[4];
  longint  m_iq[4];
  longint  wa_re[4];
  longint  wa_im[4];
  int      wp_re[4];
  int      wp_im[4];
  int      blank_cnt[4];
  longint  snap0_i[4];        // DC snapshots, snap0 the newer
  longint  snap0_q[4];
  longint  snap1_i[4];
  longint  snap1_q[4];
  bit      held_prev[4];
  int      held_count[4];
  longint  prev_s_i[4];       // scaled sample of the previous popped beat
  longint  prev_s_q[4];
  bit      prev_blanked[4];
  bit      prev_held[4];
  bit      prev_enabled[4];
  bit      gate_last[4];      // gate of the last enabled, unblanked beat
  bit      armed[4];
  longint  age[4];            // free beats since the last blanked beat
  bit      window_open[4];    // DC window after a gain step
  int      window_count[4];
  longint  window_i[4];       // weighted code sums of the window
  longint  window_q[4];
  longint  window_weight[46]; // three runs of 16 ones convolved, summing to 4096
  bit      held[4];           // DC hold of this sample time, set by the caller
  longint  sidx;
  int      last_gain[4];
  int      gain_next[4];      // gain of the next sample time, set by the caller, -1 unknown
  bit      blank_early[4];    // blank_cnt already loaded for this step

  // OUTPUT OF THE LAST SAMPLE TIME
  int      x_re[4];
  int      x_im[4];
  bit      sat[4];
  bit      clip[4];
  bit      blank[4];
  bit      gain_step[4];   // a gain change arrived before this sample time

  function new(int num_chains_in);
    num_chains = num_chains_in;
    for (int j = 0; j < 46; j++) begin
      window_weight[j] = 0;
      for (int a = 0; a < 16; a++)
        if (j - a >= 0 && j - a <= 30) window_weight[j] += box2(j - a);
    end
    reset();
  endfunction

  // Two runs of 16 ones convolved, at index i
  static function longint box2(int i);
    return (i < 16) ? i + 1 : 31 - i;
  endfunction

  function void reset();
    sidx = 0;
    for (int c = 0; c < 4; c++) begin
      dc_i[c]      = 0;
      dc_q[c]      = 0;
      pw[c]        = 0;
      fl[c]        = (longint'(1) << 48) - 1;
      m_ii[c]      = 0;
      m_qq[c]      = 0;
      m_iq[c]      = 0;
      wa_re[c]     = 0;
      wa_im[c]     = 0;
      wp_re[c]     = 0;
      wp_im[c]     = 0;
      blank_cnt[c] = 0;
      snap0_i[c]   = 0;
      snap0_q[c]   = 0;
      snap1_i[c]   = 0;
      snap1_q[c]   = 0;
      held_prev[c] = 0;
      held[c]      = 0;
      held_count[c]   = 0;
      prev_s_i[c]     = 0;
      prev_s_q[c]     = 0;
      prev_blanked[c] = 1;
      prev_held[c]    = 0;
      prev_enabled[c] = 0;
      gate_last[c]    = 0;
      armed[c]        = 0;
      dh_i[c]      = 0;
      dh_q[c]      = 0;
      age[c]       = 0;
      window_open[c]  = 0;
      window_count[c] = 0;
      window_i[c]     = 0;
      window_q[c]     = 0;
      last_gain[c] = -1;
      gain_next[c] = -1;
      blank_early[c] = 0;
    end
  endfunction

  static function int lead_one(longint value);
    for (int b = 62; b >= 0; b--) if (value[b]) return b;
    return -1;
  endfunction

  static function longint shift_signed(longint value, int amount);
    return (amount >= 0) ? (value >>> amount) : (value <<< (-amount));
  endfunction

  static function longint clamp(longint value, longint lo, longint hi);
    return (value < lo) ? lo : (value > hi) ? hi : value;
  endfunction

  // One sample time: codes and gain of every chain, freeze as each beat sampled it at issue.
  function void step(fgr_pkg::fgr_cfg_t cfg, int code_i[4], int code_q[4], int gain[4],
                    bit freeze[4]);
    for (int c = 0; c < num_chains; c++) begin
      longint s_i, s_q, y_i, y_q, p, total, m2_re, m2_im, pn, m2n_re, m2n_im, wq_re, wq_im;
      longint g_re, g_im, z_i, z_q;
      bit     enabled, blanked, gate, opens;
      int     b;

      // GAIN STEPS
      gain_step[c] = 0;
      if (last_gain[c] >= 0 && gain[c] != last_gain[c] && cfg.chain_mask[c]) begin
        if (!blank_early[c]) blank_cnt[c] = int'(cfg.blank_len);
        gain_step[c] = 1;
      end
      blank_early[c] = 0;
      if (c >= EARLY_CHAIN && gain_next[c] >= 0 && gain_next[c] != gain[c] && last_gain[c] >= 0 &&
          cfg.chain_mask[c]) begin
        blank_cnt[c]   = int'(cfg.blank_len);
        blank_early[c] = 1;
      end
      last_gain[c] = gain[c];
      gain_next[c] = -1;

      enabled  = cfg.chain_mask[c];
      x_re[c]  = 0;
      x_im[c]  = 0;
      sat[c]   = 0;
      clip[c]  = 0;
      blank[c] = 0;
      blanked  = blank_cnt[c] != 0;
      if (blanked) blank_cnt[c]--;

      // DC HOLD
      // Every chain strobes, so a disabled chain pops a sample at every sample time and
      // runs its DC state as an enabled one does.
      opens = 0;
      if (held[c] && !held_prev[c]) begin
        held_count[c] = 0;
        if (age[c] >= (longint'(1) << cfg.dc_shift)) begin
          dh_i[c]    = snap1_i[c];
          dh_q[c]    = snap1_q[c];
          snap0_i[c] = dh_i[c];
          snap0_q[c] = dh_q[c];
        end else begin
          dh_i[c] = dc_i[c];
          dh_q[c] = dc_q[c];
          opens   = !blanked;
        end
      end else if (!held[c] && sidx % 64 == 0) begin
        snap1_i[c] = snap0_i[c];
        snap1_q[c] = snap0_q[c];
        snap0_i[c] = dc_i[c];
        snap0_q[c] = dc_q[c];
      end
      held_prev[c] = held[c];

      // SCALING AND DC REMOVAL
      s_i = longint'(code_i[c]) <<< 3;
      s_q = longint'(code_q[c]) <<< 3;
      y_i = s_i - (((held[c] ? dh_i[c] : dc_i[c]) + (1 << 14)) >>> 15);
      y_q = s_q - (((held[c] ? dh_q[c] : dc_q[c]) + (1 << 14)) >>> 15);

      // TRACKER STEP
      // The step uses the previous popped beat, whose gate is known by now.
      if (!prev_blanked[c] && (!prev_enabled[c] || !gate_last[c] || (!prev_held[c] && !armed[c])))
      begin
        dc_i[c] = dc_i[c] + (((prev_s_i[c] <<< 15) - dc_i[c]) >>> cfg.dc_shift);
        dc_q[c] = dc_q[c] + (((prev_s_q[c] <<< 15) - dc_q[c]) >>> cfg.dc_shift);
      end
      if (blanked) armed[c] = 0;
      prev_s_i[c]     = s_i;
      prev_s_q[c]     = s_q;
      prev_blanked[c] = blanked;
      prev_held[c]    = held[c];
      prev_enabled[c] = enabled;

      // COPY, AGE AND DC WINDOW
      if (held[c]) begin
        if (held_count[c] == 63 && !armed[c]) begin
          dc_i[c] = dh_i[c];
          dc_q[c] = dh_q[c];
        end
        if (held_count[c] < 64) held_count[c]++;
      end
      if (blanked) age[c] = 0;
      else if (!held[c] && age[c] < (longint'(1) << 16) - 1) age[c]++;
      if (opens) begin
        window_open[c]  = 1;
        window_count[c] = 0;
        window_i[c]     = 0;
        window_q[c]     = 0;
      end else if (window_open[c] && (!held[c] || blanked)) begin
        window_open[c] = 0;
      end
      if (window_open[c]) begin
        window_i[c] += window_weight[window_count[c]] * longint'(code_i[c]);
        window_q[c] += window_weight[window_count[c]] * longint'(code_q[c]);
        window_count[c]++;
        if (window_count[c] == 46) begin
          dh_i[c]        = 64 * window_i[c];
          dh_q[c]        = 64 * window_q[c];
          snap0_i[c]     = dh_i[c];
          snap0_q[c]     = dh_q[c];
          snap1_i[c]     = dh_i[c];
          snap1_q[c]     = dh_q[c];
          age[c]         = (longint'(1) << 16) - 1;
          window_open[c] = 0;
        end
      end
      if (!enabled) continue;

      sat[c]   = code_i[c] == -2048 || code_i[c] == 2047 || code_q[c] == -2048 || code_q[c] == 2047;
      clip[c]  = code_i[c] >= 1792 || code_i[c] <= -1792 || code_q[c] >= 1792 || code_q[c] <= -1792;
      blank[c] = blanked;

      // CORRECTION, with wp as the previous beat left it
      z_i = y_i + ((longint'(wp_re[c]) * y_i + longint'(wp_im[c]) * y_q + (1 << 14)) >>> 15);
      z_q = y_q + ((longint'(wp_im[c]) * y_i - longint'(wp_re[c]) * y_q + (1 << 14)) >>> 15);
      if (!blanked) begin
        x_re[c] = int'(clamp(z_i, -32768, 32767));
        x_im[c] = int'(clamp(z_q, -32768, 32767));
      end

      // COEFFICIENT, from the moments before this beat's update
      total = m_ii[c] + m_qq[c];
      if (total != 0) begin
        m2_re  = m_ii[c] - m_qq[c];
        m2_im  = 2 * m_iq[c];
        b      = lead_one(total);
        pn     = shift_signed(total, b - 15);
        m2n_re = shift_signed(m2_re, b - 15);
        m2n_im = shift_signed(m2_im, b - 15);
        wq_re  = wa_re[c] >>> 15;
        wq_im  = wa_im[c] >>> 15;
        g_re   = (m2n_re <<< 15) + ((wq_re * pn) <<< 1);
        g_im   = (m2n_im <<< 15) + ((wq_im * pn) <<< 1);
        wa_re[c] = clamp(wa_re[c] - (g_re >>> (cfg.iq_mu + 9)), -(longint'(1) << 30),
                         (longint'(1) << 30) - 1);
        wa_im[c] = clamp(wa_im[c] - (g_im >>> (cfg.iq_mu + 9)), -(longint'(1) << 30),
                         (longint'(1) << 30) - 1);
      end

      // POWER, GATE AND FLOOR
      if (!blanked) begin
        longint fl_int;
        p     = y_i * y_i + y_q * y_q;
        pw[c] = pw[c] + ((p - pw[c]) >>> 4);
        gate  = (pw[c] <<< 16) > (fl[c] <<< 3);
        gate_last[c] = gate;
        if (!gate) armed[c] = 1;
        if ((pw[c] <<< 16) < fl[c]) begin
          fl[c] = fl[c] - ((fl[c] - (pw[c] <<< 16)) >>> 6);
        end else begin
          fl_int = fl[c] >>> 16;
          fl[c]  = fl[c] + ((((pw[c] < 4 * fl_int ? pw[c] : 4 * fl_int) <<< 16) - fl[c]) >>> 16);
        end
        if (fl[c] < (longint'(256) <<< 16)) fl[c] = longint'(256) <<< 16;

        // MOMENTS
        if (gate) begin
          m_ii[c] = m_ii[c] + ((((y_i * y_i) <<< 14) - m_ii[c]) >>> 18);
          m_qq[c] = m_qq[c] + ((((y_q * y_q) <<< 14) - m_qq[c]) >>> 18);
          m_iq[c] = m_iq[c] + ((((y_i * y_q) <<< 14) - m_iq[c]) >>> 18);
        end
      end

      // APPLIED COEFFICIENT
      if (!freeze[c]) begin
        wp_re[c] = int'(wa_re[c] >>> 15);
        wp_im[c] = int'(wa_im[c] >>> 15);
      end
    end
    sidx++;
  endfunction

endclass

// Lag-16 detector: metric, floors, trigger, qualification and plateau end.
class fgr_model_det;
  typedef enum {
    SEARCH,
    QUAL,
    PLATEAU
  } state_e;

  int      num_chains;
  state_e  state;
  longint  n;                         // sample time of the last step
  int      hist_re[4][17];            // x(n-16) .. x(n), oldest first
  int      hist_im[4][17];
  longint  p_win[4][16];              // p_c over the last 16 sample times
  longint  cs_re[16];
  longint  cs_im[16];
  longint  p_hist[17];                // P(n-16) .. P(n), oldest first
  longint  floor_c[4];
  longint  offset_re[4];              // offset accumulator D_c of the blocker
  longint  offset_im[4];
  longint  idle_c[4];                 // idle floor H_c, held under a burst
  int      settle_c[4];               // K_c, updates left before H_c alone is given
  bit      hold;                      // i_hold for this sample time, set by the caller
  int      pos;
  int      blank_age;                 // sample times since one with a blanked beat, up to 16

  // OPEN TRIGGER
  longint  trig_n;
  longint  r_re, r_im, s_sum;
  longint  p_trig;                    // P at the trigger
  longint  p_part[4];                 // P(t), P(t+16), P(t+32), P(t+48)
  longint  lambda_trig;               // summed floor at the trigger
  longint  l_re[3];                   // lag-8 sums of the three 16-sample parts
  longint  l_im[3];
  longint  rp_re[3];                  // lag-16 sums of the three parts, for R16
  longint  rp_im[3];
  longint  m_re[3];                   // lag-4 sums of the three parts
  longint  m_im[3];
  longint  h_re[3];                   // lag-6 sums of the three parts
  longint  h_im[3];
  int      above_count;
  int      above_first;               // A1, sample times above threshold in the first part
  bit      part_blanked[3];           // a short-lag product of the part takes a blanked sample
  bit      clipped;
  bit      blanked;                   // B, a blanked beat in t-15 to t+48

  // EVENTS OF THE LAST STEP
  bit      ev_trig;
  bit      ev_qual;
  bit      ev_rej;
  bit      ev_stf_end;
  longint  trig_start;
  longint  stf_end;
  int      r16_re;
  int      r16_im;
  int      trig_count;
  int      qual_count;

  localparam int SETTLE = 320;

  // Coherence test per part of R16
  localparam int COHERENT_SHARE = 64;  // a coherent deficit is within 1/64 of the scaled windows
  localparam int FOREIGN_SHARE = 4;    // a foreign deficit is over a quarter of them
  localparam int COHERENT_CK = 16;     // both add this many summed floors

  function new(int num_chains_in);
    num_chains = num_chains_in;
    reset();
  endfunction

  function void reset();
    hold       = 0;
    state      = SEARCH;
    n          = -1;
    pos        = 0;
    blank_age  = 16;
    trig_count = 0;
    qual_count = 0;
    for (int c = 0; c < 4; c++) begin
      floor_c[c]  = (longint'(1) << 35) - 1;
      offset_re[c] = 0;
      offset_im[c] = 0;
      idle_c[c]   = (longint'(1) << 35) - 1;
      settle_c[c] = SETTLE;
      for (int i = 0; i < 17; i++) begin
        hist_re[c][i] = 0;
        hist_im[c][i] = 0;
      end
      for (int i = 0; i < 16; i++) p_win[c][i] = 0;
    end
    for (int i = 0; i < 16; i++) begin
      cs_re[i] = 0;
      cs_im[i] = 0;
    end
    for (int i = 0; i < 17; i++) p_hist[i] = 0;
  endfunction

  static function longint mag(longint re, longint im);
    longint a, b;
    a = (re < 0) ? -re : re;
    b = (im < 0) ? -im : im;
    return (a > b) ? a + (b >>> 1) : b + (a >>> 1);
  endfunction

  // Magnitude of the lag-4 and lag-6 rule, -3.0 % to +0.7 %
  static function longint mag8(longint re, longint im);
    longint a, b, c;
    a = (re < 0) ? -re : re;
    b = (im < 0) ? -im : im;
    if (b > a) begin
      c = a;
      a = b;
      b = c;
    end
    c = a - (a >> 3) + (b >> 1);
    return (c > a) ? c : a;
  endfunction

  // Four vectoring steps, 1.16368 times |v| less 0.2 % at most
  static function longint magc(longint re, longint im);
    longint x, y, x_next;
    x = (re < 0) ? -re : re;
    y = (im < 0) ? -im : im;
    if (y > x) begin
      x_next = x;
      x = y;
      y = x_next;
    end
    for (int k = 1; k <= 4; k++) begin
      if (y >= 0) begin
        x_next = x + (y >>> k);
        y      = y - (x >>> k);
      end else begin
        x_next = x - (y >>> k);
        y      = y + (x >>> k);
      end
      x = x_next;
    end
    return x;
  endfunction

  // The 18 leading bits of an unsigned value, as a product operand takes it.
  static function longint lead(longint value);
    int e;
    e = 0;
    for (int w = 62; w > 18; w--) if (value[w-1]) begin
      e = w - 18;
      break;
    end
    return (value >> e) << e;
  endfunction

  static function longint floor_step(longint floor, longint g);
    longint next;
    if (g < floor) next = floor - ((floor - g) >>> 4);
    else next = floor + (((g < 4 * floor ? g : 4 * floor) - floor) >>> 12);
    return (next < 4096) ? 4096 : next;
  endfunction

  // o_floor of chain c
  function longint floor_out(int c);
    longint h, f;
    h = (idle_c[c] >> 8 > 65535) ? 65535 : idle_c[c] >> 8;
    f = (floor_c[c] >> 8 > 65535) ? 65535 : floor_c[c] >> 8;
    return (settle_c[c] == 0 || h < f) ? h : f;
  endfunction

  static function int short_code(int v);
    int x;
    x = (v + 8) >>> 4;
    return (x > 2047) ? 2047 : (x < -2047) ? -2047 : x;
  endfunction

  static function int bits_needed(longint value);
    for (int w = 1; w < 63; w++)
      if (value >= -(longint'(1) << (w - 1)) && value < (longint'(1) << (w - 1))) return w;
    return 63;
  endfunction

  function void step(fgr_pkg::fgr_cfg_t cfg, fgr_model_fe fe, bit arm);
    longint c_sum_re, c_sum_im, l_sum_re, l_sum_im, f_sum_re, f_sum_im, h_sum_re, h_sum_im;
    longint p_sum, cap_c_re, cap_c_im;
    longint cap_p, lambda;
    longint pc[4];
    bit     above, any_blank;
    n++;
    ev_trig    = 0;
    ev_qual    = 0;
    ev_rej     = 0;
    ev_stf_end = 0;

    // PRODUCTS
    c_sum_re = 0;
    c_sum_im = 0;
    l_sum_re = 0;
    l_sum_im = 0;
    f_sum_re = 0;
    f_sum_im = 0;
    h_sum_re = 0;
    h_sum_im = 0;
    p_sum    = 0;
    cap_p    = 0;
    lambda   = 0;
    any_blank = 0;
    for (int c = 0; c < num_chains; c++) begin
      longint xr, xi, dr, di, er, ei, gr, gi, kr, ki, p;
      for (int i = 0; i < 16; i++) begin
        hist_re[c][i] = hist_re[c][i+1];
        hist_im[c][i] = hist_im[c][i+1];
      end

      // Offset blocker with a time constant of 8 samples, cleared by a blanked beat
      if (fe.blank[c]) begin
        hist_re[c][16] = 0;
        hist_im[c][16] = 0;
        offset_re[c]   = 0;
        offset_im[c]   = 0;
        if (cfg.chain_mask[c]) any_blank = 1;
      end else begin
        hist_re[c][16] = int'(fgr_model_fe::clamp(longint'(short_code(fe.x_re[c])) -
                                                  (offset_re[c] >>> 3), -2047, 2047));
        hist_im[c][16] = int'(fgr_model_fe::clamp(longint'(short_code(fe.x_im[c])) -
                                                  (offset_im[c] >>> 3), -2047, 2047));
        offset_re[c] += longint'(hist_re[c][16]);
        offset_im[c] += longint'(hist_im[c][16]);
      end
      xr = longint'(hist_re[c][16]);
      xi = longint'(hist_im[c][16]);
      dr = longint'(hist_re[c][0]);
      di = longint'(hist_im[c][0]);
      er = longint'(hist_re[c][8]);
      ei = longint'(hist_im[c][8]);
      gr = longint'(hist_re[c][12]);
      gi = longint'(hist_im[c][12]);
      kr = longint'(hist_re[c][10]);
      ki = longint'(hist_im[c][10]);
      p  = xr * xr + xi * xi;
      p_win[c][pos] = p;
      pc[c] = 0;
      for (int i = 0; i < 16; i++) pc[c] += p_win[c][i];
      if (cfg.chain_mask[c]) begin
        c_sum_re += xr * dr + xi * di;
        c_sum_im += xi * dr - xr * di;
        l_sum_re += xr * er + xi * ei;
        l_sum_im += xi * er - xr * ei;
        f_sum_re += xr * gr + xi * gi;
        f_sum_im += xi * gr - xr * gi;
        h_sum_re += xr * kr + xi * ki;
        h_sum_im += xi * kr - xr * ki;
        p_sum    += p;
        cap_p    += pc[c];
        lambda   += floor_c[c] >> 8;
      end
    end
    cs_re[pos] = c_sum_re;
    cs_im[pos] = c_sum_im;
    pos = (pos + 1) % 16;
    cap_c_re = 0;
    cap_c_im = 0;
    for (int i = 0; i < 16; i++) begin
      cap_c_re += cs_re[i];
      cap_c_im += cs_im[i];
    end
    for (int i = 0; i < 16; i++) p_hist[i] = p_hist[i+1];
    p_hist[16] = cap_p;
    above = 32 * mag(cap_c_re, cap_c_im) > longint'(cfg.det_thresh) * lead(lambda) &&
            4 * mag(cap_c_re, cap_c_im) > cap_p + p_hist[0];

    if (any_blank) blank_age = 0;
    else if (blank_age < 16) blank_age++;

    // FLOORS
    for (int c = 0; c < num_chains; c++) begin
      longint g;
      g = 256 * pc[c];
      if (state == SEARCH) floor_c[c] = floor_step(floor_c[c], g);
      if (fe.blank[c]) begin
        idle_c[c]   = (longint'(1) << 35) - 1;
        settle_c[c] = SETTLE;
      end else if (state == SEARCH && !hold) begin
        idle_c[c] = floor_step(idle_c[c], g);
        if (settle_c[c] != 0) settle_c[c]--;
      end
    end

    // STATES
    case (state)
      SEARCH: begin
        if (arm && above) begin
          trig_n      = n;
          trig_start  = n - longint'(fgr_pkg::DET_LAG);
          ev_trig     = 1;
          trig_count++;
          r_re        = 0;
          r_im        = 0;
          rp_re       = '{0, 0, 0};
          rp_im       = '{0, 0, 0};
          part_blanked = '{0, 0, 0};
          above_first = 0;
          l_re        = '{0, 0, 0};
          l_im        = '{0, 0, 0};
          m_re        = '{0, 0, 0};
          m_im        = '{0, 0, 0};
          h_re        = '{0, 0, 0};
          h_im        = '{0, 0, 0};
          blanked     = blank_age <= 15;
          s_sum       = 0;
          p_trig      = cap_p;
          p_part      = '{cap_p, 0, 0, 0};
          lambda_trig = lambda;
          above_count = 0;
          clipped     = 0;
          state       = QUAL;
        end
      end
      QUAL: begin
        int part;
        part = int'((n - trig_n - 1) / 16);
        r_re  += c_sum_re;
        r_im  += c_sum_im;
        rp_re[part] += c_sum_re;
        rp_im[part] += c_sum_im;
        if (blank_age <= 6) part_blanked[part] = 1;
        l_re[part] += l_sum_re;
        l_im[part] += l_sum_im;
        m_re[part] += f_sum_re;
        m_im[part] += f_sum_im;
        h_re[part] += h_sum_re;
        h_im[part] += h_sum_im;
        if (any_blank) blanked = 1;
        s_sum += p_sum;
        if (above) above_count++;
        if (above && part == 0) above_first++;
        if ((n - trig_n) % 16 == 0) p_part[(n-trig_n)/16] = cap_p;
        for (int c = 0; c < num_chains; c++) if (cfg.chain_mask[c] && fe.clip[c]) clipped = 1;
        if (n == trig_n + longint'(fgr_pkg::DET_Q)) begin
          longint lag8, lag46, clean_re, clean_im, r16_src_re, r16_src_im, power;
          bit     short_lags, any_clean;
          lag8      = 0;
          lag46     = 0;
          clean_re  = 0;
          clean_im  = 0;
          any_clean = 0;
          for (int i = 0; i < 3; i++) begin
            lag8 += lead(mag(l_re[i], l_im[i]));
            if (!part_blanked[i]) begin
              lag46    += mag8(m_re[i], m_im[i]) + mag8(h_re[i], h_im[i]);
              clean_re += rp_re[i];
              clean_im += rp_im[i];
              any_clean = 1;
            end
          end

          // Clean parts against their own lag-16 sum, the whole stretch when none is clean
          if (any_clean)
            short_lags = 7 * mag8(clean_re, clean_im) > 8 * lag46;
          else
            short_lags = 5 * mag(r_re, r_im) > 8 * mag(m_re[0] + m_re[1] + m_re[2],
                                                      m_im[0] + m_im[1] + m_im[2]);

          // Power of both stretches that R pairs, the excess left out across a gain step
          power = 2 * s_sum + ((p_trig > cap_p && !blanked) ? p_trig - cap_p : 0);
          if (above_count >= cfg.det_plateau &&
              256 * mag(r_re, r_im) > 64 * power + 2 * longint'(cfg.det_cw) * lag8 &&
              short_lags && !clipped) begin
            int shift;
            bit keep_first, keep_second;
            bit coherent[3];
            bit foreign[3];

            // R16 from the parts whose older samples the first part's plateau shows as STF,
            // with R1 only where it points the way R2 + R3 does
            keep_first  = above_first == 16 &&
                          16 * mag(r_re, r_im) >=
                          15 * (mag(rp_re[0], rp_im[0]) +
                                mag(rp_re[1] + rp_re[2], rp_im[1] + rp_im[2]));
            keep_second = above_first >= 8;

            // Deficit per part against its window powers scaled to the gain of magc
            for (int i = 0; i < 3; i++) begin
              longint windows, scaled, deficit, floor_term;
              windows     = p_part[i] + p_part[i+1];
              scaled      = windows + (windows >> 3) + (windows >> 5) + (windows >> 7);
              deficit     = scaled - 2 * magc(rp_re[i], rp_im[i]);
              floor_term  = longint'(COHERENT_CK) * lambda_trig;
              coherent[i] = COHERENT_SHARE * deficit <= scaled + COHERENT_SHARE * floor_term;
              foreign[i]  = FOREIGN_SHARE * deficit > scaled + FOREIGN_SHARE * floor_term;
            end

            // A foreign first part leaves the blocker's tail in the older samples of the second.
            // A blank zeroes the products that reach it, so with B the plateau alone decides.
            if (!blanked) begin
              keep_first  = keep_first && coherent[0] && coherent[1] && coherent[2];
              keep_second = keep_second && coherent[1] && coherent[2] && !foreign[0];
            end

            r16_src_re = rp_re[2];
            r16_src_im = rp_im[2];
            if (keep_second) begin
              r16_src_re += rp_re[1];
              r16_src_im += rp_im[1];
            end
            if (keep_first) begin
              r16_src_re += rp_re[0];
              r16_src_im += rp_im[0];
            end
            shift   = bits_needed(r16_src_re) > bits_needed(r16_src_im) ? bits_needed(r16_src_re) :
                                                                          bits_needed(r16_src_im);
            shift   = (shift > 24) ? shift - 24 : 0;
            r16_re  = int'(r16_src_re >>> shift);
            r16_im  = int'(r16_src_im >>> shift);
            ev_qual = 1;
            state   = PLATEAU;
            qual_count++;
          end else begin
            ev_rej = 1;
            state  = SEARCH;
          end
        end
      end
      default: begin
        if (!above || n == trig_n + longint'(fgr_pkg::DET_Q) + 256) begin
          ev_stf_end = 1;
          stf_end    = n - 8;
          state      = SEARCH;
        end
      end
    endcase
  endfunction
endclass
