`ifndef FGR_MODEL_BE_SVH
`define FGR_MODEL_BE_SVH

`include "dv/tb/model_be/fgr_be_util.svh"
`include "dv/tb/model_be/fgr_be_lib.svh"
`include "dv/tb/model_be/fgr_be_sched.svh"
`include "dv/tb/model_be/fgr_be_fft.svh"
`include "dv/tb/model_be/fgr_be_est.svh"
`include "dv/tb/model_be/fgr_be_eq.svh"
`include "dv/tb/model_be/fgr_be_pilot.svh"
`include "dv/tb/model_be/fgr_be_demap.svh"
`include "dv/tb/model_be/fgr_be_dump.svh"

class fgr_model_be;

  typedef fgr_be_est::cplx_t cplx_t;

  int                  build_chains;
  fgr_pkg::fgr_cfg_t   active_cfg;
  fgr_pkg::fgr_plan_t  burst_plan;
  int                  log2n;
  int                  n;
  bit                  chain_en[4];

  fgr_be_fft           fft;
  fgr_be_sched         sched;
  fgr_be_est           est;
  fgr_be_eq            eq;
  fgr_be_pilot         pilot;
  fgr_be_demap         demap;

  int                  drops_pending;
  bit                  solved;
  int                  fft_sat_events;
  int                  window_inc;        // increment that derotated the next data window
  bit                  window_inc_set;
  int                  fine_inc;          // inc_fin and cph at the go of the next data window
  int                  commit_phase;

  // expected LLR beats in stream order
  fgr_pkg::fgr_llr_t   llr_q[$];

  // equalized data tones of the burst, for EVM figures of the testbench
  cplx_t               eq_tone_q[$];
  longint              eq_scale_q[$];

  function new(int num_chains, int fft_log2_max);
    build_chains = num_chains;
    fft = new(fft_log2_max);
    est = new();
    eq = new();
    pilot = new();
    demap = new();
  endfunction

  // BURST START
  function void start_burst(fgr_pkg::fgr_cfg_t cfg, fgr_pkg::fgr_tmap_t tmap[512],
                            fgr_pkg::fgr_plan_t plan);
    active_cfg = cfg;
    burst_plan = plan;
    log2n = int'(cfg.fft_log2);
    n = 1 << log2n;
    for (int c = 0; c < 4; c++) chain_en[c] = c < build_chains && cfg.chain_mask[c];
    sched = new(tmap, log2n);
    est.start(tmap, log2n, int'(plan.n_train), cfg.chain_mask, build_chains, int'(cfg.smooth));
    est.configure(n + int'(cfg.cp), longint'(cfg.img_cfo_limit));
    pilot.start(tmap, log2n);
    demap.start();
    eq.lms_step = int'(cfg.lms_mu);
    eq.lms_leak = int'(cfg.lms_leak);
    eq.bound_hits = 0;
    eq.halvings = 0;
    eq.updates = 0;
    drops_pending = 0;
    solved = 1'b0;
    window_inc_set = 1'b0;
    fine_inc = 0;
    commit_phase = 0;
    fft_sat_events = 0;
    llr_q.delete();
    eq_tone_q.delete();
    eq_scale_q.delete();
  endfunction

  function void drop_symbol();
    drops_pending++;
  endfunction

  // The front model gives inc(wend) of a data window before its push_window, and eq turns
  // the image terms with it. Without it the increment of push_window is taken. A map
  // without pilots also takes the slot's fine estimate and commit phase from here.
  function void data_increment(int inc, int inc_fine, int cph);
    window_inc = inc;
    window_inc_set = 1'b1;
    fine_inc = inc_fine;
    commit_phase = cph;
  endfunction

  // SYMBOL WINDOW
  function void push_window(fgr_pkg::fgr_win_t win, int re[4][512], int im[4][512], int tph,
                            int nco_inc);
    int               yre[4][512];
    int               yim[4][512];
    int               exponent[4];
    fgr_pkg::fgr_tag_t tag = win.tag;

    // FFT PER ENABLED CHAIN
    for (int c = 0; c < 4; c++) begin
      if (!chain_en[c]) continue;
      fft.transform(log2n, int'(win.lead[c]), re[c], im[c], yre[c], yim[c], exponent[c]);
      fft_sat_events += fft.sat_events;
      tag.exp[c] = exponent[c][fgr_pkg::EXP_W-1:0];
    end

    // TRAINING
    if (tag.train) begin
      int t = int'(tag.idx);
      if (tag.drop || t >= int'(burst_plan.n_train)) return;
      for (int c = 0; c < 4; c++) begin
        if (chain_en[c]) est.add_symbol(t, c, yre[c], yim[c], exponent[c], tph);
      end
      if (t == int'(burst_plan.n_train) - 1) begin
        est.finish(sched, fgr_be_util::sign_extend(longint'(nco_inc), fgr_pkg::NCO_W),
                   longint'(active_cfg.img_cfo_limit));
        eq.solve_burst(est);
        solved = 1'b1;
      end
      return;
    end

    // DATA
    if (window_inc_set) nco_inc = window_inc;
    window_inc_set = 1'b0;

    // est takes the null tones of every data window that sync does not mark as dropped,
    // also of a window that ctl drops at the equalizer
    if (!tag.drop && solved)
      for (int c = 0; c < 4; c++)
        if (chain_en[c]) est.add_data_noise(c, yre[c], yim[c], exponent[c]);
    if (drops_pending > 0) begin
      drops_pending--;
      return;
    end
    if (tag.drop || !solved) return;
    data_pass(tag, yre, yim, exponent, fgr_be_util::sign_extend(longint'(nco_inc), fgr_pkg::NCO_W));
  endfunction

  // aligned observations of one entry
  function void entry_observations(int e, const ref int yre[4][512], const ref int yim[4][512],
                                   const ref int exponent[4], output longint b0_re[4],
                                   output longint b0_im[4], output longint b1_re[4],
                                   output longint b1_im[4]);
    fgr_pkg::fgr_sched_t item = sched.entry[e];
    int k = int'(item.k);
    for (int c = 0; c < 4; c++) begin
      b0_re[c] = 0;
      b0_im[c] = 0;
      b1_re[c] = 0;
      b1_im[c] = 0;
      if (!chain_en[c]) continue;
      b0_re[c] = eq.align(longint'(yre[c][k]), c, exponent[c]);
      b0_im[c] = eq.align(longint'(yim[c][k]), c, exponent[c]);
      if (item.kind == fgr_pkg::ENT_PAIR) begin
        b1_re[c] = eq.align(longint'(yre[c][n-k]), c, exponent[c]);
        b1_im[c] = eq.align(longint'(yim[c][n-k]), c, exponent[c]);
      end
    end
  endfunction

  // both outputs of one entry
  function void entry_outputs(int e, const ref int yre[4][512], const ref int yim[4][512],
                              const ref int exponent[4], output cplx_t x_lo, output cplx_t x_hi);
    longint b0_re[4];
    longint b0_im[4];
    longint b1_re[4];
    longint b1_im[4];
    entry_observations(e, yre, yim, exponent, b0_re, b0_im, b1_re, b1_im);
    eq.combine(e, b0_re, b0_im, b1_re, b1_im, x_lo, x_hi);
  endfunction

  // output of tone turned back by the pilot phase and slope, and the LMS error's table index
  function cplx_t rotated(int tone, cplx_t x, longint phase, longint slope, output int index);
    int       ks = tone <= n / 2 ? tone : tone - n;
    longint   turn = phase + ((slope * longint'(ks)) >>> 4);
    index = int'((((turn & longint'(16'hFFFF)) + 256) >> 9) % 128);
    return fgr_be_eq::turn_back(x, turn);
  endfunction

  // LMS error of one used tone in the combiner's frame, and its image-frame copy
  function void tone_error(fgr_pkg::fgr_tone_e kind, int tone, cplx_t x, longint phase,
                           longint slope, output cplx_t g, output cplx_t g_image);
    cplx_t   y;
    cplx_t   decided;
    cplx_t   q;
    int      index;
    g = '{0, 0};
    g_image = '{0, 0};
    if (kind == fgr_pkg::TONE_NULL) return;
    y = rotated(tone, x, phase, slope, index);
    if (kind == fgr_pkg::TONE_PILOT) begin
      int pre;
      int pim;
      fgr_be_util::uv_to_cplx(pilot.tmap[tone].pilot, pre, pim);
      decided = '{8192 * longint'(pre), 8192 * longint'(pim)};
    end else begin
      decided = hard_decision(y);
    end
    q.re = fgr_be_util::sat(fgr_be_util::rnd(decided.re - y.re, 5), 8);
    q.im = fgr_be_util::sat(fgr_be_util::rnd(decided.im - y.im, 5), 8);
    g = fgr_be_eq::rot(q, index);
    if (eq.image_on) g_image = fgr_be_eq::rot(q, index - eq.psi_index());
  endfunction

  function cplx_t hard_decision(cplx_t y);
    int      bits = fgr_be_util::axis_bit_count(burst_plan.mod);
    longint  metric_i[$];
    longint  metric_q[$];
    cplx_t   out = '{0, 0};
    fgr_be_demap::metrics(burst_plan.mod, bits, y.re, metric_i);
    out.re = fgr_be_demap::slice(burst_plan.mod, metric_i);
    if (burst_plan.mod != fgr_pkg::MOD_BPSK) begin
      fgr_be_demap::metrics(burst_plan.mod, bits, y.im, metric_q);
      out.im = fgr_be_demap::slice(burst_plan.mod, metric_q);
    end
    return out;
  endfunction

  function void data_pass(fgr_pkg::fgr_tag_t tag, const ref int yre[4][512],
                          const ref int yim[4][512], const ref int exponent[4], input longint nco_inc);
    cplx_t   data_x[$];
    int      data_tone_index[$];
    longint  data_scale[$];
    cplx_t   out_lo[$];
    cplx_t   out_hi[$];
    longint  phase;
    longint  slope;

    // ONE WALK OVER THE SCHEDULE
    eq.start_symbol(int'(tag.idx));
    pilot.start_symbol();
    foreach (sched.entry[e]) begin
      fgr_pkg::fgr_sched_t item = sched.entry[e];
      bit pair = item.kind == fgr_pkg::ENT_PAIR;
      cplx_t x_lo;
      cplx_t x_hi;
      entry_outputs(e, yre, yim, exponent, x_lo, x_hi);
      out_lo.push_back(x_lo);
      out_hi.push_back(x_hi);
      if (item.kind_lo == fgr_pkg::TONE_PILOT) pilot.add(int'(item.k), x_lo);
      if (item.kind_lo == fgr_pkg::TONE_DATA) begin
        data_x.push_back(x_lo);
        data_tone_index.push_back(int'(item.k));
        data_scale.push_back(eq.scale0[e]);
      end
      if (pair && item.kind_hi == fgr_pkg::TONE_PILOT) pilot.add(n - int'(item.k), x_hi);
      if (pair && item.kind_hi == fgr_pkg::TONE_DATA) begin
        data_x.push_back(x_hi);
        data_tone_index.push_back(n - int'(item.k));
        data_scale.push_back(eq.scale1[e]);
      end
    end

    // DATA TONES AFTER THE PHASE IS KNOWN
    pilot.finish_symbol(phase, slope);
    if (pilot.theta.size() == 0)
      phase = fgr_be_eq::plain_phase(longint'(fine_inc), nco_inc, longint'(commit_phase),
                                     int'(burst_plan.n_train), int'(tag.idx), n + int'(active_cfg.cp));
    foreach (data_x[j])
      data_tone(tag, data_tone_index[j], data_x[j], data_scale[j], phase, slope,
                j == data_x.size() - 1);

    // LMS UPDATE FROM THE SECOND DATA SYMBOL ON
    if (tag.idx != 0 && eq.lms_step != 0) begin
      foreach (sched.entry[e]) begin
        fgr_pkg::fgr_sched_t item = sched.entry[e];
        int      k = int'(item.k);
        longint  b0_re[4];
        longint  b0_im[4];
        longint  b1_re[4];
        longint  b1_im[4];
        cplx_t   g0;
        cplx_t   g0i;
        cplx_t   g1 = '{0, 0};
        cplx_t   g1i = '{0, 0};
        entry_observations(e, yre, yim, exponent, b0_re, b0_im, b1_re, b1_im);
        tone_error(item.kind_lo, k, out_lo[e], phase, slope, g0, g0i);
        if (item.kind == fgr_pkg::ENT_PAIR) begin
          tone_error(item.kind_hi, n - k, out_hi[e], phase, slope, g1, g1i);
          g1 = fgr_be_eq::cconj(g1);
          g1i = fgr_be_eq::cconj(g1i);
        end
        eq.update_entry(e, b0_re, b0_im, b1_re, b1_im, g0, g1, g0i, g1i);
      end
    end
    eq.end_symbol(nco_inc, n + int'(active_cfg.cp), released_step(int'(tag.idx)));
  endfunction

  // Phase step of the correction that pilot releases after data window s, the one of data
  // symbol s - 3. The summed corrections of the last three symbols come in no such clock.
  function int released_step(int s);
    int d = s - 3;
    if (d < 0 || d >= pilot.corr_vld.size() || !pilot.corr_vld[d]) return 0;
    return pilot.corr_dphase[d];
  endfunction

  // rotation, demapping and beat of one data tone
  function void data_tone(fgr_pkg::fgr_tag_t tag, int tone, cplx_t x, longint scale,
                          longint phase, longint slope, bit last);
    fgr_pkg::fgr_llr_t beat;
    int       index;
    cplx_t    y = rotated(tone, x, phase, slope, index);
    int       llr[8];
    eq_tone_q.push_back(y);
    eq_scale_q.push_back(scale);
    demap.tone(burst_plan.mod, y, scale, llr);
    beat = '0;
    beat.tag = tag;
    beat.tone = tone[fgr_pkg::TONE_W-1:0];
    beat.last = last;
    for (int j = 0; j < 8; j++) beat.llr[j] = llr[j][fgr_pkg::LLR_W-1:0];
    llr_q.push_back(beat);
  endfunction

  // BURST END
  // The noise field of a DONE record is est's whole-burst noise.
  function void finish_burst(output logic [15:0] evm, output logic [15:0] noise[4],
                             output fgr_pkg::fgr_cplx_t ratio[4]);
    evm = demap.evm();
    est.finish_burst_noise();
    for (int c = 0; c < 4; c++) begin
      bit live = chain_en[c] && solved;
      noise[c] = live ? 16'(est.burst_noise[c]) : 16'd0;
      ratio[c].re = live ? 16'(est.ratio_re[c]) : 16'd0;
      ratio[c].im = live ? 16'(est.ratio_im[c]) : 16'd0;
    end
  endfunction

endclass

`endif
