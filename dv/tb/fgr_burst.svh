class fgr_tb_cfg;
  int fft_log2      = 6;
  int cp            = 16;
  int chain_mask    = 1;
  int stf_reps      = 10;
  int det_thresh    = 'h30;
  int det_plateau   = 16;
  int det_cw        = 'h60;
  int blank_len     = 16;
  int sat_limit     = 8;
  int img_cfo_limit = 'hFC00;
  int fp_frac       = 12;
  int fp_window     = 32;
  int backoff       = 8;
  int lms_mu        = 4;
  int lms_leak      = 8;
  int smooth        = 2;
  int iq_mu         = 4;
  int dc_shift      = 8;
  int watchdog      = 1024;
  int loop_kp       = 2;
  int loop_ki       = 6;
  int drift_shift   = 3;
  int loop_en       = 1;
  int slip_en       = 1;

  // TONE MAP
  fgr_pkg::fgr_tone_e kind[512];
  fgr_pkg::fgr_uv_e   pilot[512];
  fgr_pkg::fgr_uv_e   ltf[512];

  // TEMPLATE, two sign bits per tap
  bit                 tap_re_neg[64];
  bit                 tap_im_neg[64];

  // The reset bank: an all-null tone map and a zero template, as after reset.
  function new();
    foreach (kind[k]) begin
      kind[k]  = fgr_pkg::TONE_NULL;
      pilot[k] = fgr_pkg::UV_P1;
      ltf[k]   = fgr_pkg::UV_P1;
    end
    foreach (tap_re_neg[t]) begin
      tap_re_neg[t] = 1'b0;
      tap_im_neg[t] = 1'b0;
    end
  endfunction

  function int n();
    return 1 << fft_log2;
  endfunction

  function fgr_pkg::fgr_cfg_t packed_cfg();
    fgr_pkg::fgr_cfg_t c;
    c.fft_log2      = 4'(fft_log2);
    c.cp            = 8'(cp);
    c.chain_mask    = 4'(chain_mask);
    c.stf_reps      = 5'(stf_reps);
    c.det_thresh    = 8'(det_thresh);
    c.det_plateau   = 8'(det_plateau);
    c.det_cw        = 8'(det_cw);
    c.blank_len     = 8'(blank_len);
    c.sat_limit     = 8'(sat_limit);
    c.img_cfo_limit = 16'(img_cfo_limit);
    c.fp_frac       = 4'(fp_frac);
    c.fp_window     = 6'(fp_window);
    c.backoff       = 6'(backoff);
    c.lms_mu        = 4'(lms_mu);
    c.lms_leak      = 4'(lms_leak);
    c.smooth        = 3'(smooth);
    c.iq_mu         = 4'(iq_mu);
    c.dc_shift      = 4'(dc_shift);
    c.watchdog      = 16'(watchdog);
    c.loop_kp       = 4'(loop_kp);
    c.loop_ki       = 4'(loop_ki);
    c.drift_shift   = 4'(drift_shift);
    c.loop_en       = 1'(loop_en);
    c.slip_en       = 1'(slip_en);
    return c;
  endfunction

  // REGISTER IMAGE
  function void cfg_words(output logic [31:0] word[fgr_regs_pkg::CFG_WORDS]);
    word[0] = (32'(fft_log2) << fgr_regs_pkg::CFG0_FFT_LOG2_LSB) |
              (32'(cp) << fgr_regs_pkg::CFG0_CP_LSB) |
              (32'(chain_mask) << fgr_regs_pkg::CFG0_CHAIN_MASK_LSB) |
              (32'(stf_reps) << fgr_regs_pkg::CFG0_STF_REPS_LSB);
    word[1] = (32'(det_thresh) << fgr_regs_pkg::CFG1_DET_THRESH_LSB) |
              (32'(det_plateau) << fgr_regs_pkg::CFG1_DET_PLATEAU_LSB) |
              (32'(det_cw) << fgr_regs_pkg::CFG1_DET_CW_LSB) |
              (32'(blank_len) << fgr_regs_pkg::CFG1_BLANK_LEN_LSB);
    word[2] = (32'(sat_limit) << fgr_regs_pkg::CFG2_SAT_LIMIT_LSB) |
              (32'(img_cfo_limit) << fgr_regs_pkg::CFG2_IMG_CFO_LIMIT_LSB) |
              (32'(fp_frac) << fgr_regs_pkg::CFG2_FP_FRAC_LSB);
    word[3] = (32'(fp_window) << fgr_regs_pkg::CFG3_FP_WINDOW_LSB) |
              (32'(backoff) << fgr_regs_pkg::CFG3_BACKOFF_LSB) |
              (32'(lms_mu) << fgr_regs_pkg::CFG3_LMS_MU_LSB) |
              (32'(lms_leak) << fgr_regs_pkg::CFG3_LMS_LEAK_LSB) |
              (32'(smooth) << fgr_regs_pkg::CFG3_SMOOTH_LSB);
    word[4] = (32'(iq_mu) << fgr_regs_pkg::CFG4_IQ_MU_LSB) |
              (32'(dc_shift) << fgr_regs_pkg::CFG4_DC_SHIFT_LSB) |
              (32'(watchdog) << fgr_regs_pkg::CFG4_WATCHDOG_LSB);
    word[5] = (32'(loop_kp) << fgr_regs_pkg::CFG5_LOOP_KP_LSB) |
              (32'(loop_ki) << fgr_regs_pkg::CFG5_LOOP_KI_LSB) |
              (32'(drift_shift) << fgr_regs_pkg::CFG5_DRIFT_SHIFT_LSB) |
              (32'(loop_en) << fgr_regs_pkg::CFG5_LOOP_EN) |
              (32'(slip_en) << fgr_regs_pkg::CFG5_SLIP_EN);
  endfunction

  function logic [31:0] tmap_word(int k);
    return (32'(kind[k]) << fgr_regs_pkg::TMAP_KIND_LSB) |
           (32'(pilot[k]) << fgr_regs_pkg::TMAP_PILOT_LSB) |
           (32'(ltf[k]) << fgr_regs_pkg::TMAP_LTF_LSB);
  endfunction

  function fgr_pkg::fgr_tmap_t tmap_entry(int k);
    fgr_pkg::fgr_tmap_t t;
    t.kind  = kind[k];
    t.pilot = pilot[k];
    t.ltf   = ltf[k];
    return t;
  endfunction

  // Tap i of word w is tap 16w+i, with its real sign at bit 2i and its imaginary sign at bit 2i+1.
  function logic [31:0] template_word(int w);
    logic [31:0] word;
    word = '0;
    for (int i = 0; i < 16; i++) begin
      word[2*i]   = tap_re_neg[16*w+i];
      word[2*i+1] = tap_im_neg[16*w+i];
    end
    return word;
  endfunction

  // TONE MAPS
  // Used band of about 26/64 of N each side, pilots every 14 tones from 7.
  function void default_map(fgr_rng rng);
    int nn, edge_k;
    nn     = n();
    edge_k = (nn * 26) / 64;
    for (int k = 0; k < 512; k++) begin
      kind[k]  = fgr_pkg::TONE_NULL;
      pilot[k] = fgr_pkg::UV_P1;
      ltf[k]   = fgr_pkg::fgr_uv_e'(rng.range(0, 3));
    end
    for (int f = 1; f <= edge_k; f++) begin
      kind[f]      = fgr_pkg::TONE_DATA;
      kind[nn - f] = fgr_pkg::TONE_DATA;
    end
    for (int f = 7; f <= edge_k; f += 14) begin
      kind[f]       = fgr_pkg::TONE_PILOT;
      kind[nn - f]  = fgr_pkg::TONE_PILOT;
      pilot[f]      = fgr_pkg::fgr_uv_e'(rng.range(0, 1));
      pilot[nn - f] = fgr_pkg::fgr_uv_e'(rng.range(0, 1));
    end
  endfunction

  // Every pair used, exactly the minimum of null tones, DC and N/2 used.
  function void full_map(fgr_rng rng);
    int nn;
    nn = n();
    for (int k = 0; k < 512; k++) begin
      kind[k]  = (k < nn) ? fgr_pkg::TONE_DATA : fgr_pkg::TONE_NULL;
      pilot[k] = fgr_pkg::UV_P1;
      ltf[k]   = fgr_pkg::fgr_uv_e'(rng.range(0, 3));
    end
    for (int i = 0; i < fgr_regs_pkg::MIN_NULL_TONES; i++) kind[nn/2 - 1 - 2*i] = fgr_pkg::TONE_NULL;
    for (int f = 7; f < nn / 2 - 8; f += 14) begin
      kind[f]      = fgr_pkg::TONE_PILOT;
      kind[nn - f] = fgr_pkg::TONE_PILOT;
    end
  endfunction

  // Random kinds on a random band, so that data tones meet pilot and null mirrors.
  function void random_map(fgr_rng rng);
    int nn, edge_k, nulls;
    nn     = n();
    edge_k = rng.range(nn / 4, nn / 2 - 2);
    for (int k = 0; k < 512; k++) begin
      kind[k]  = fgr_pkg::TONE_NULL;
      pilot[k] = fgr_pkg::fgr_uv_e'(rng.range(0, 3));
      ltf[k]   = fgr_pkg::fgr_uv_e'(rng.range(0, 3));
    end
    for (int f = 1; f <= edge_k; f++) begin
      int r;
      r = rng.range(0, 99);
      kind[f]      = (r < 8) ? fgr_pkg::TONE_PILOT : (r < 14) ? fgr_pkg::TONE_NULL : fgr_pkg::TONE_DATA;
      r = rng.range(0, 99);
      kind[nn - f] = (r < 8) ? fgr_pkg::TONE_PILOT : (r < 14) ? fgr_pkg::TONE_NULL : fgr_pkg::TONE_DATA;
    end
    kind[1] = fgr_pkg::TONE_DATA;
    nulls = 0;
    for (int k = 0; k < nn; k++) if (kind[k] == fgr_pkg::TONE_NULL) nulls++;
    if (nulls < fgr_regs_pkg::MIN_NULL_TONES) kind[nn/2 - 1] = fgr_pkg::TONE_NULL;
  endfunction

  function int data_tones();
    int count;
    count = 0;
    for (int k = 0; k < n(); k++) if (kind[k] == fgr_pkg::TONE_DATA) count++;
    return count;
  endfunction

  function int used_tones();
    int count;
    count = 0;
    for (int k = 0; k < n(); k++) if (kind[k] != fgr_pkg::TONE_NULL) count++;
    return count;
  endfunction

  function fgr_tb_cfg copy();
    fgr_tb_cfg c;
    c = new();
    c.fft_log2 = fft_log2; c.cp = cp; c.chain_mask = chain_mask; c.stf_reps = stf_reps;
    c.det_thresh = det_thresh; c.det_plateau = det_plateau; c.det_cw = det_cw;
    c.blank_len = blank_len; c.sat_limit = sat_limit; c.img_cfo_limit = img_cfo_limit;
    c.fp_frac = fp_frac; c.fp_window = fp_window; c.backoff = backoff; c.lms_mu = lms_mu;
    c.lms_leak = lms_leak; c.smooth = smooth; c.iq_mu = iq_mu; c.dc_shift = dc_shift;
    c.watchdog = watchdog;
    c.loop_kp = loop_kp; c.loop_ki = loop_ki; c.drift_shift = drift_shift;
    c.loop_en = loop_en; c.slip_en = slip_en;
    c.kind = kind; c.pilot = pilot; c.ltf = ltf;
    c.tap_re_neg = tap_re_neg; c.tap_im_neg = tap_im_neg;
    return c;
  endfunction
endclass

// One descriptor and the burst sent for it.
class fgr_burst;
  fgr_tb_cfg        cfg;
  fgr_pkg::fgr_mod_e mod      = fgr_pkg::MOD_QPSK;
  int               n_train  = 2;
  int               n_sym    = 4;
  int               tag      = 0;
  int               window_start;
  int               window_len;

  // PLACEMENT AND CHANNEL
  bit               present  = 1;     // a burst is sent in this window
  int               start;            // sample time of the first STF sample
  int               cut      = -1;    // samples sent, -1 for all
  real              cfo_hz   = 0.0;
  real              snr_db   = 40.0;
  real              rms      = 400.0; // burst RMS in ADC steps before the AGC gain
  real              h_re[4][4];       // four-tap channel per chain
  real              h_im[4][4];

  // DRIFT AND FADE
  // From sample drift_from of the burst on, the taps turn from h towards h_end, reaching
  // h cos(drift_rad) + h_end sin(drift_rad) at the last sample, or after drift_len samples.
  // With an independent draw for h_end the mean power stays the same.
  real              h_end_re[4][4];
  real              h_end_im[4][4];
  int               drift_from = -1;  // -1 for fixed taps
  real              drift_rad  = 0.0;
  int               drift_len  = 0;   // samples of the turn, 0 for the rest of the burst
  int               fade_tone  = -1;  // tones fade_tone and N - fade_tone sent fade_db down
  real              fade_db    = 0.0;

  // TRANSMITTED CONTENT
  int               bits[][];         // [data symbol][bit] in stream order
  real              tx_re[];
  real              tx_im[];

  function new(fgr_tb_cfg cfg_in);
    cfg = cfg_in;
    for (int c = 0; c < 4; c++)
      for (int t = 0; t < 4; t++) begin
        h_re[c][t] = (t == 0) ? 1.0 : 0.0;
        h_im[c][t] = 0.0;
      end
  endfunction

  function int sym_len();
    return cfg.n() + cfg.cp;
  endfunction

  function int length();
    return 16 * cfg.stf_reps + (n_train + n_sym) * sym_len();
  endfunction

  // first sample of the body of training symbol 0
  function int ltf_body();
    return start + 16 * cfg.stf_reps + cfg.cp;
  endfunction

  function int llr_beats();
    return n_sym * cfg.data_tones();
  endfunction

  function logic [31:0] desc_word2();
    return (32'(mod) << fgr_regs_pkg::DESC2_MOD_LSB) |
           (32'(n_train) << fgr_regs_pkg::DESC2_NTRAIN_LSB) |
           (32'(n_sym) << fgr_regs_pkg::DESC2_NSYM_LSB);
  endfunction

  function fgr_pkg::fgr_plan_t plan(int slot);
    fgr_pkg::fgr_plan_t p;
    p.slot    = 1'(slot);
    p.mod     = mod;
    p.n_train = 3'(n_train);
    p.n_sym   = 12'(n_sym);
    p.tag     = 16'(tag);
    return p;
  endfunction

  // Taps at sample i of the burst.
  function void taps_at(int i, output real tap_re[4][4], output real tap_im[4][4]);
    real turn, weight_h, weight_end;
    turn = 0.0;
    if (drift_from >= 0 && i > drift_from)
      turn = drift_rad * real'(i - drift_from) / real'(length() - 1 - drift_from);
    if (drift_from >= 0 && drift_len > 0)
      turn = i <= drift_from ? 0.0 :
             (i >= drift_from + drift_len ? drift_rad : drift_rad * real'(i - drift_from) / drift_len);
    weight_h   = $cos(turn);
    weight_end = $sin(turn);
    for (int c = 0; c < 4; c++)
      for (int t = 0; t < 4; t++) begin
        tap_re[c][t] = h_re[c][t] * weight_h + (drift_from >= 0 ? h_end_re[c][t] * weight_end : 0.0);
        tap_im[c][t] = h_im[c][t] * weight_h + (drift_from >= 0 ? h_end_im[c][t] * weight_end : 0.0);
      end
  endfunction

  // Response of chain c's first taps on tone k, power relative to a unit-energy channel.
  function real tone_power(int c, int k);
    real re, im, angle;
    re = 0.0;
    im = 0.0;
    for (int t = 0; t < 4; t++) begin
      angle = -2.0 * fgr_math::PI * k * t / cfg.n();
      re += h_re[c][t] * $cos(angle) - h_im[c][t] * $sin(angle);
      im += h_re[c][t] * $sin(angle) + h_im[c][t] * $cos(angle);
    end
    return re * re + im * im;
  endfunction

  // Rayleigh four-tap channel with an exponential profile, unit average power.
  function void rayleigh(fgr_rng rng);
    real power[4], total;
    total = 0.0;
    for (int t = 0; t < 4; t++) begin
      power[t] = $exp(-1.0 * t);
      total += power[t];
    end
    for (int c = 0; c < 4; c++)
      for (int t = 0; t < 4; t++) begin
        h_re[c][t] = rng.gauss() * $sqrt(power[t] / total / 2.0);
        h_im[c][t] = rng.gauss() * $sqrt(power[t] / total / 2.0);
      end
  endfunction

  // CARRIER STEP AND SAMPLING OFFSET
  real              step_hz   = 0.0;  // carrier step from sample step_at of the burst on
  int               step_at   = -1;
  real              clock_ppm = 0.0;  // transmitter sample clock against the receiver's

  // first prefix sample of data symbol s, counted from the burst start
  function int data_prefix(int s);
    return 16 * cfg.stf_reps + (n_train + s) * sym_len();
  endfunction
endclass
