// Unit testbench of fgr_sync with an integer model of timing, windows and prefix correlation.
module tb_sync
  import fgr_pkg::*;
#(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9
);

  localparam real PI = 3.14159265358979323846;
  localparam int MAX_S = 8192;
  localparam int RING = 2 << FFT_LOG2_MAX;
  localparam int STF_REPS = 8;

  // fixed channels
  localparam int PATHS_TWO = 0;
  localparam int PATHS_FIRST = 1;
  localparam int PATHS_LATER = 2;
  localparam int PATHS_SINGLE = 3;
  localparam int PATHS_WIDE = 4;
  localparam int PATHS_NEAR = 5;
  // template copies over the body
  localparam int COPY_NONE = 0;
  localparam int COPY_HALF = 1;  // taps 0 to 15 inverted, so 2·P = Q(sp)
  localparam int COPY_FILL = 2;  // random signs ahead of the copy hold up step 2 until L1
  localparam int COPY_NEXT = 3;  // a stronger copy at the guard's first start

  // DUT
  logic                           clk;
  logic                           rst_n;
  fgr_cfg_t                       cfg;
  logic          [TEMPLATE_W-1:0] template_taps;
  logic                           cs_vld;
  fgr_cs_t                        cs;
  logic                           load;
  logic          [    SLOT_W-1:0] load_slot;
  logic                           acq_vld;
  fgr_plan_t                      acq;
  logic          [    SIDX_W-1:0] acq_start;
  logic          [           1:0] flush;
  logic                           slip_vld;
  fgr_slip_t                      slip;
  logic                           tim_vld;
  logic          [    SLOT_W-1:0] tim_slot;
  logic          [    SIDX_W-1:0] tim;
  logic                           tim_fail;
  logic                           win_vld;
  fgr_win_t                       win;
  logic                           rd_vld;
  logic          [   CHAIN_W-1:0] rd_chain;
  logic          [  LOG2_LIMIT:0] rd_addr;
  fgr_cplx_t                      rd_data;
  logic                           cpc_vld;
  fgr_corr_t                      cpc;
  logic          [    SLOT_W-1:0] cpc_slot;
  logic          [  NTRAIN_W-1:0] cpc_idx;

  // cfo in front of sync for the cases that run the whole CFO loop
  bit                             via_cfo;
  logic                           r16_vld;
  fgr_corr_t                      r16;
  logic                           rot_vld;
  fgr_cs_t                        rot_cs;
  logic                           cfo_load;
  logic          [    SLOT_W-1:0] cfo_load_slot;
  logic                           cfo_vld;
  logic signed   [     NCO_W-1:0] cfo_inc;
  logic signed   [     NCO_W-1:0] nco_inc;
  logic                           tph_vld;
  logic          [  NTRAIN_W-1:0] tph_idx;
  logic signed   [   ANGLE_W-1:0] tph;
  logic                           sync_vld;
  fgr_cs_t                        sync_cs;
  logic                           sync_load;
  logic          [    SLOT_W-1:0] sync_load_slot;
  fgr_nco_corr_t                  no_corr;

  assign no_corr        = '0;
  assign sync_vld       = via_cfo ? rot_vld : cs_vld;
  assign sync_cs        = via_cfo ? rot_cs : cs;
  assign sync_load      = via_cfo ? cfo_load : load;
  assign sync_load_slot = via_cfo ? cfo_load_slot : load_slot;

  fgr_cfo #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_cfo (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_cs_vld   (cs_vld),
      .i_cs       (cs),
      .i_r16_vld  (r16_vld),
      .i_r16      (r16),
      .i_trig_slot(load_slot),
      .i_cpc_vld  (cpc_vld),
      .i_cpc      (cpc),
      .i_cpc_slot (cpc_slot),
      .i_cpc_idx  (cpc_idx),
      .i_ncorr_vld(1'b0),
      .i_ncorr    (no_corr),
      .i_win_vld  (win_vld),
      .i_win      (win),
      .o_cs_vld   (rot_vld),
      .o_cs       (rot_cs),
      .o_load     (cfo_load),
      .o_load_slot(cfo_load_slot),
      .o_cfo_vld  (cfo_vld),
      .o_cfo_inc  (cfo_inc),
      .o_nco_inc  (nco_inc),
      .o_tph_vld  (tph_vld),
      .o_tph_idx  (tph_idx),
      .o_tph      (tph)
  );

  fgr_sync #(
      .NUM_CHAINS  (NUM_CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_template (template_taps),
      .i_cs_vld   (sync_vld),
      .i_cs       (sync_cs),
      .i_load     (sync_load),
      .i_load_slot(sync_load_slot),
      .i_acq_vld  (acq_vld),
      .i_acq      (acq),
      .i_acq_start(acq_start),
      .i_flush    (flush),
      .i_slip_vld (slip_vld),
      .i_slip     (slip),
      .o_tim_vld  (tim_vld),
      .o_tim_slot (tim_slot),
      .o_tim      (tim),
      .o_tim_fail (tim_fail),
      .o_win_vld  (win_vld),
      .o_win      (win),
      .i_rd_vld   (rd_vld),
      .i_rd_chain (rd_chain),
      .i_rd_addr  (rd_addr),
      .o_rd_data  (rd_data),
      .o_cpc_vld  (cpc_vld),
      .o_cpc      (cpc),
      .o_cpc_slot (cpc_slot),
      .o_cpc_idx  (cpc_idx)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // STATE
  int errors;
  int seed;
  int raw_re[MAX_S][NUM_CHAINS];
  int raw_im[MAX_S][NUM_CHAINS];
  int x_re[MAX_S][NUM_CHAINS];
  int x_im[MAX_S][NUM_CHAINS];
  int se_cycle[MAX_S];
  int sidx;
  int cycle;
  bit run;
  int n_fft;
  int n_cp;
  int n_train;
  int n_sym;
  real chan_cfo;
  int burst_start;  // first STF sample
  int body_start;  // first body sample of training symbol 0
  logic [NUM_CHAINS-1:0] mask;
  int phase_at[MAX_S];  // NCO phase of every sample time that reached cfo
  bit four_tap;  // random four-tap channel instead of the fixed one
  real path_amp[16];  // fixed channel, amplitude per delay
  int clamped;  // first paths held at the prefix of the strongest path
  int late_taken;  // searches that fell back to the late window
  int fallback_taken;  // searches that took the early window after the late one failed
  int sweep_cases;
  int into_prefix_min;  // body start minus T over the sweep
  int into_prefix_max;
  int stream_delay_max;  // o_cpc_vld after the symbol, timing known before its tail
  int late_delay_max;  // the same after the timing result, less four clocks per product
  real early_guard_max;  // largest M over P in the early guard's starts of a kept timing
  real late_guard_max;  // the same for the late guard
  int backoff;
  int fp_frac;
  int fp_window;
  bit spike_last;  // full-scale sample on the last sample of every later window
  int full_scale_run;  // 20 samples at negative full scale before the search span, 0 for none
  real cw_amp;  // CW from 200 samples before the burst, 0 for none
  real cw_hz;
  int acq_early;  // det's start estimate before the first STF sample
  bit peak_tie;  // equal peaks in the late window
  bit late_tie;  // equal peaks in the late window, which is taken
  bit guard_copy;  // a stronger copy of the template beyond the late window
  bit repeat_offset;  // training symbol 1 peaks one start later than a symbol after the body
  int start_a;  // det's start A of the case
  int train_offset[$];  // template copies at these offsets from the body start, none if empty
  int train_level[$];  // and at these levels
  bit early_copy;  // a stronger copy of the template just after the early window
  int body_copy;  // one of COPY_*
  int fill_level;  // reduced level of the random signs of COPY_FILL
  bit fill_re[64];
  int next_level;  // reduced level of the second copy of COPY_NEXT
  bit fill_im[64];
  int decide_hit_start;  // flush or start a search in the clocks of this decision point
  int decide_hit_clock;  // clocks after the end of sample time decide_hit_start + 63
  bit decide_hit_acq;  // i_acq_vld of the other slot instead of the flush
  bit decide_hit_other;  // flush the other slot instead
  int ahead_at;  // decision point of an early take before L1, -1 for none
  bit ahead_ratio_short;  // a decision point before L1 failed only on step 2
  bit ahead_incoherent;  // a decision point before L1 failed only on coherence
  bit model_early;  // the model takes the early window at once
  int spread_taken;  // early windows taken at once below 3/4 of Q

  // recorded events
  int tim_count;
  int tim_value;
  int tim_ok;
  int tim_cycle;
  int tim_slot_seen;
  int withdraw_count;
  int withdraw_cycle;
  int withdraw_slot;
  int case_slot;  // slot of the case's own search
  int other_count;  // results of the other slot
  bit acq_other;  // start a search of the other slot right after the timing
  logic [127:0][19:0] hist_seen;  // metric history at the result, M(L - j) in entry j
  int win_count;
  fgr_win_t win_seen[64];
  int win_cycle[64];
  int cpc_count;
  fgr_corr_t cpc_seen[16];
  int cpc_idx_seen[16];
  int cpc_slot_seen[16];
  int cpc_cycle[16];
  int read_errors;
  int fine_count;
  int fine_inc;
  int tph_one;
  int inc_one;
  int inc_change_at;
  int coarse_seen;
  int coarse_inc;
  logic signed [NCO_W-1:0] nco_prev;
  int reads_done;

  task automatic fail(string msg);
    errors++;
    $display("RESULT FAIL %s", msg);
  endtask

  function automatic real gauss();
    real u1;
    real u2;
    u1 = ($urandom % 1000000 + 1) / 1000001.0;
    u2 = ($urandom % 1000000) / 1000000.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  // BURST GENERATION
  function automatic int saturate(real value);
    if (value > 32767.0) return 32767;
    if (value < -32768.0) return -32768;
    return int'(value);
  endfunction

  real sig_re[MAX_S];
  real sig_im[MAX_S];

  task automatic make_symbol(int at, int t, bit train, ref int ltf[]);
    real f_re  [];
    real f_im  [];
    real scale;
    int  used;
    f_re = new[n_fft];
    f_im = new[n_fft];
    used = 0;
    for (int k = 0; k < n_fft; k++) begin
      f_re[k] = 0.0;
      f_im[k] = 0.0;
      if (k != 0 && k != n_fft / 2 && (k < n_fft / 2 - 3 || k > n_fft / 2 + 3)) begin
        int v;
        used++;
        v = train ? ltf[k] : int'($urandom % 4);
        if (train && t % 2 == 1 && k > n_fft / 2) v = v ^ 1;  // (-1)^t on the upper half
        case (v)
          0: f_re[k] = 1.0;
          1: f_re[k] = -1.0;
          2: f_im[k] = 1.0;
          default: f_im[k] = -1.0;
        endcase
      end
    end
    scale = 3000.0 / $sqrt(real'(used));
    for (int n = 0; n < n_fft; n++) begin
      real re;
      real im;
      re = 0.0;
      im = 0.0;
      for (int k = 0; k < n_fft; k++) begin
        real a;
        a = 2.0 * PI * real'((k * n) % n_fft) / n_fft;
        re += f_re[k] * $cos(a) - f_im[k] * $sin(a);
        im += f_re[k] * $sin(a) + f_im[k] * $cos(a);
      end
      sig_re[at+n_cp+n] = re * scale;
      sig_im[at+n_cp+n] = im * scale;
    end
    for (int n = 0; n < n_cp; n++) begin
      sig_re[at+n] = sig_re[at+n_fft+n];
      sig_im[at+n] = sig_im[at+n_fft+n];
    end
  endtask

  // The fixed channel takes path_amp, a first path 0.5 at delay 0 and the main path 1.0 at
  // delay 5 unless a case sets other paths. The four-tap channel draws Rayleigh taps at delays
  // 0 to 3 with powers 0.5, 0.25, 0.15 and 0.1 per chain.
  task automatic make_burst(bit with_ltf);
    /*verilator no_inline_task*/
    int ltf[];
    int pos;
    int s_re[16] = '{0, -1, -1, 1, 1, 1, 1, 0, 0, 0, 1, -1, 1, -1, -1, 1};

    real power[4] = '{0.5, 0.25, 0.15, 0.1};
    real tap_re[NUM_CHAINS][4];
    real tap_im[NUM_CHAINS][4];

    ltf = new[n_fft];
    for (int k = 0; k < n_fft; k++) ltf[k] = int'($urandom % 4);
    for (int s = 0; s < MAX_S; s++) begin
      sig_re[s] = 0.0;
      sig_im[s] = 0.0;
    end
    for (int n = 0; n < 16 * STF_REPS; n++) begin
      for (int k = 0; k < 16; k++) begin
        real a;
        a = 2.0 * PI * k * (n % 16) / 16.0;
        sig_re[burst_start+n] += s_re[k] * ($cos(a) - $sin(a)) * 3000.0 / $sqrt(24.0);
        sig_im[burst_start+n] += s_re[k] * ($cos(a) + $sin(a)) * 3000.0 / $sqrt(24.0);
      end
    end
    pos = burst_start + 16 * STF_REPS;
    body_start = pos + n_cp;
    if (with_ltf) begin
      for (int t = 0; t < n_train; t++) begin
        make_symbol(pos, t, 1'b1, ltf);
        pos += n_fft + n_cp;
      end
      for (int d = 0; d < n_sym; d++) begin
        make_symbol(pos, 0, 1'b0, ltf);
        pos += n_fft + n_cp;
      end
    end
    // template: sign bits of the first 64 body samples of training symbol 0
    for (int t = 0; t < 64; t++) begin
      template_taps[2*t]   = sig_re[body_start+t] < 0.0;
      template_taps[2*t+1] = sig_im[body_start+t] < 0.0;
    end
    for (int c = 0; c < NUM_CHAINS; c++) begin
      for (int l = 0; l < 4; l++) begin
        tap_re[c][l] = four_tap ? gauss() * $sqrt(power[l] / 2.0) : 0.0;
        tap_im[c][l] = four_tap ? gauss() * $sqrt(power[l] / 2.0) : 0.0;
      end
    end
    for (int s = 0; s < MAX_S; s++) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        real g;
        real p;
        real re;
        real im;
        real hr;
        real hi;
        g = 1.0 - 0.15 * c;
        p = 1.1 * c + 2.0 * PI * chan_cfo * s / 20.0e6;
        if (four_tap) begin
          g  = 1.0;
          hr = 0.0;
          hi = 0.0;
          for (int l = 0; l < 4 && l <= s; l++) begin
            hr += tap_re[c][l] * sig_re[s-l] - tap_im[c][l] * sig_im[s-l];
            hi += tap_re[c][l] * sig_im[s-l] + tap_im[c][l] * sig_re[s-l];
          end
        end else begin
          hr = 0.0;
          hi = 0.0;
          for (int l = 0; l < 16 && l <= s; l++) begin
            hr += path_amp[l] * sig_re[s-l];
            hi += path_amp[l] * sig_im[s-l];
          end
        end
        re = g * (hr * $cos(p) - hi * $sin(p)) + 30.0 * gauss();
        im = g * (hr * $sin(p) + hi * $cos(p)) + 30.0 * gauss();
        if (cw_amp > 0.0 && s >= burst_start - 200) begin
          real w;
          w = 2.0 * PI * cw_hz * s / 20.0e6 + 0.7 * c;
          re += cw_amp * $cos(w);
          im += cw_amp * $sin(w);
        end
        raw_re[s][c] = saturate(re);
        raw_im[s][c] = saturate(im);
      end
    end
  endtask

  // STREAM
  task automatic send_sample();
    for (int c = 0; c < NUM_CHAINS; c++) begin
      cs_vld   <= 1'b1;
      cs.sidx  <= SIDX_W'(sidx);
      cs.chain <= CHAIN_W'(c);
      cs.first <= c == 0;
      cs.last  <= c == NUM_CHAINS - 1;
      cs.en    <= mask[c];
      cs.sat   <= 1'b0;
      cs.clip  <= 1'b0;
      cs.blank <= 1'b0;
      cs.x.re  <= SAMPLE_W'(raw_re[sidx][c]);
      cs.x.im  <= SAMPLE_W'(raw_im[sidx][c]);
      @(posedge clk);
    end
    sidx++;
    if (NUM_CHAINS < 4 || !run) begin
      cs_vld <= 1'b0;
      repeat (4 - NUM_CHAINS) @(posedge clk);
    end
  endtask

  initial begin
    run = 1'b0;
    forever begin
      if (run && sidx < MAX_S - 1) begin
        send_sample();
      end else begin
        cs_vld <= 1'b0;
        @(posedge clk);
      end
    end
  end

  task automatic wait_until(int sample);
    while (sidx < sample) @(posedge clk);
  endtask

  // MONITORS
  fgr_win_t rd_queue [$];
  int       rd_exp_re[3];
  int       rd_exp_im[3];
  bit       rd_pend  [3];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (sync_vld && int'(sync_cs.sidx) < MAX_S) begin
      x_re[sync_cs.sidx][sync_cs.chain] = int'(sync_cs.x.re);
      x_im[sync_cs.sidx][sync_cs.chain] = int'(sync_cs.x.im);
      if (sync_cs.last) se_cycle[sync_cs.sidx] <= cycle + 1;
    end
    if (rst_n && u_cfo.boundary && int'(u_cfo.i_cs.sidx) < MAX_S) begin
      phase_at[u_cfo.i_cs.sidx] = int'(u_cfo.phase_nxt);
    end
    if (rst_n && cfo_vld) begin
      fine_count++;
      fine_inc = int'(cfo_inc);
      if (tph_idx == 3'd1) begin
        tph_one = int'(tph);
        inc_one = int'(cfo_inc);
      end
    end
    if (rst_n && nco_inc != nco_prev) begin
      if (coarse_seen < 0) coarse_inc = int'(nco_inc);
      else inc_change_at = int'(u_cfo.in_sidx_r);
      coarse_seen++;
      nco_prev = nco_inc;
    end
    if (rst_n && (tim_vld || tim_fail) && int'(tim_slot) != case_slot) begin
      other_count++;
    end else if (rst_n && tim_vld) begin
      // Plant the spike only in samples not yet sent, so the model sees it through the stream.
      if (spike_last) begin
        for (int s = 1; s < n_train + n_sym; s++) begin
          int at;
          at = int'(tim) + s * (n_fft + n_cp) + n_fft - 1;
          if (at > sidx + 1 && at < MAX_S) begin
            for (int c = 0; c < NUM_CHAINS; c++) raw_re[at][c] = -32768;
          end
        end
      end
      tim_count++;
      tim_ok = 1;
      tim_value = int'(tim);
      tim_slot_seen = int'(tim_slot);
      tim_cycle = cycle;
    end
    // the history as the last window searched left it, before the guard moves it on
    if (rst_n && u_dut.u_xcorr.calc_r[4] && int'(u_dut.u_xcorr.slot_r) == case_slot) begin
      hist_seen = u_dut.u_xcorr.hist_r;
    end
    // a failure after a timing of the case withdraws it
    if (rst_n && tim_fail && int'(tim_slot) != case_slot) begin
    end else if (rst_n && tim_fail && tim_ok == 1) begin
      withdraw_count++;
      withdraw_cycle = cycle;
      withdraw_slot  = int'(tim_slot);
    end else if (rst_n && tim_fail) begin
      tim_count++;
      tim_ok = 0;
      tim_cycle = cycle;
      tim_slot_seen = int'(tim_slot);
    end
    if (rst_n && win_vld) begin
      if (win_count < 64) begin
        win_seen[win_count]  = win;
        win_cycle[win_count] = cycle;
      end
      win_count++;
      rd_queue.push_back(win);
    end
    if (rst_n && cpc_vld) begin
      if (cpc_count < 16) begin
        cpc_seen[cpc_count] = cpc;
        cpc_idx_seen[cpc_count] = int'(cpc_idx);
        cpc_slot_seen[cpc_count] = int'(cpc_slot);
        cpc_cycle[cpc_count] = cycle;
      end
      cpc_count++;
    end
  end

  // fft-like reader: every chain of every window, one read per clock, data two clocks later
  int rd_k;
  int rd_c;
  initial begin
    rd_k   = 0;
    rd_c   = 0;
    rd_vld = 1'b0;
    forever begin
      @(posedge clk);
      // a read presented in cycle k+1 has its data in cycle k+3
      if (rd_pend[2]) begin
        reads_done++;
        if (int'(rd_data.re) != rd_exp_re[2] || int'(rd_data.im) != rd_exp_im[2]) begin
          read_errors++;
          if (read_errors < 5) begin
            $display("RESULT FAIL ring read %0d,%0d expected %0d,%0d", rd_data.re, rd_data.im,
                     rd_exp_re[2], rd_exp_im[2]);
          end
        end
      end
      rd_pend[2]   = rd_pend[1];
      rd_exp_re[2] = rd_exp_re[1];
      rd_exp_im[2] = rd_exp_im[1];
      rd_pend[1]   = rd_pend[0];
      rd_exp_re[1] = rd_exp_re[0];
      rd_exp_im[1] = rd_exp_im[0];
      rd_pend[0]   = 1'b0;
      rd_vld <= 1'b0;
      if (rd_queue.size() > 0 && rst_n) begin
        fgr_win_t w;
        int s;
        w = rd_queue[0];
        s = int'(w.wend) - n_fft + 1 + rd_k;
        rd_vld   <= 1'b1;
        rd_chain <= CHAIN_W'(rd_c);
        rd_addr  <= (LOG2_LIMIT + 1)'((int'(w.base) + rd_k) % RING);
        rd_pend[0]   = 1'b1;
        rd_exp_re[0] = x_re[s][rd_c];
        rd_exp_im[0] = x_im[s][rd_c];
        rd_k++;
        if (rd_k == n_fft) begin
          rd_k = 0;
          rd_c++;
          if (rd_c == NUM_CHAINS) begin
            rd_c = 0;
            void'(rd_queue.pop_front());
          end
        end
      end
    end
  end

  // MODEL
  function automatic fgr_corr_t r16_of(int t);
    longint re;
    longint im;
    re = 0;
    im = 0;
    for (int n = t + 1; n <= t + 48; n++) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (!mask[c]) continue;
        re += longint'(raw_re[n][c]) * raw_re[n-16][c] + longint'(raw_im[n][c]) * raw_im[n-16][c];
        im += longint'(raw_im[n][c]) * raw_re[n-16][c] - longint'(raw_re[n][c]) * raw_im[n-16][c];
      end
    end
    return norm24(re, im);
  endfunction

  function automatic int reduce(int x);
    return (x >>> 6) < -511 ? -511 : x >>> 6;
  endfunction

  // peak, its earliest start and the sum over the 64 starts that end at last
  function automatic void window_peak(int last, output int peak, output int sp, output int total);
    peak  = -1;
    sp    = 0;
    total = 0;
    for (int s = last - 63; s <= last; s++) begin
      int m;
      m = metric(s);
      total += m;
      if (m > peak) begin
        peak = m;
        sp   = s;
      end
    end
  endfunction

  // The repeat: the largest metric of the starts within wide of one symbol period before
  // sp, and with three or more training symbols also of two, starts before A or before
  // the first sample time after reset reading as 0. One training symbol has no repeat.
  function automatic int repeat_of(int sp, int wide);
    int repeat_at;
    repeat_at = 0;
    for (int k = 1; k <= (n_train >= 3 ? 2 : n_train >= 2 ? 1 : 0); k++) begin
      for (int s = sp - k * (n_fft + n_cp) - wide; s <= sp - k * (n_fft + n_cp) + wide; s++) begin
        if (s >= 0 && s >= start_a && metric(s) > repeat_at) repeat_at = metric(s);
      end
    end
    return repeat_at;
  endfunction

  // A window is repeated when the repeat reaches 2/3 of its peak. The late window also
  // when the repeat over 2 starts either side reaches 3/4 of it. The early window also
  // needs the repeat to stand out of the 64 starts before it (S0) as step 2 asks of a
  // peak, and 4/5 of the peak at N >= 128, or else a repeat as high as the peak.
  function automatic bit peak_repeated(int early_last, int peak, int repeat_at, int repeat_wide,
                                       bit late);
    longint prior_sum;
    bit     similar;
    similar = 3 * longint'(repeat_at) >= 2 * longint'(peak);
    if (late) return similar || 4 * longint'(repeat_wide) >= 3 * longint'(peak);
    prior_sum = 0;
    for (int s = early_last - 127; s <= early_last - 64; s++) prior_sum += metric(s);
    if (n_fft != 64) similar = 5 * longint'(repeat_at) >= 4 * longint'(peak);
    return repeat_at >= peak
        || (256 * longint'(repeat_at) > (n_fft == 64 ? 12 : 11) * prior_sum && similar);
  endfunction

  // A peak is clear of the prior starts from first to the start before its window, with a
  // margin of 1.25, and is not repeated.
  function automatic bit peak_clear(int first, int last, int peak, int sp, bit late = 1'b0);
    int prior;
    prior = 0;
    for (int s = first; s <= last - 64; s++) begin
      if (metric(s) > prior) prior = metric(s);
    end
    return 4 * prior < 5 * peak
        && !peak_repeated(first + 127, peak, repeat_of(sp, 1), repeat_of(sp, 2), late);
  endfunction

  // a sample of the stream as sync saw it, or of the stimulus before the stream
  function automatic int sample_re(bit from_raw, int n, int c);
    return from_raw ? raw_re[n][c] : x_re[n][c];
  endfunction

  function automatic int sample_im(bit from_raw, int n, int c);
    return from_raw ? raw_im[n][c] : x_im[n][c];
  endfunction

  // Q(s) of one chain, the sum of |a| + |b| of the reduced samples under the template
  function automatic int chain_energy(bit from_raw, int s, int c);
    int q;
    q = 0;
    for (int t = 0; t < 64; t++) begin
      int a;
      int b;
      a = reduce(sample_re(from_raw, s + t, c));
      b = reduce(sample_im(from_raw, s + t, c));
      q += (a < 0 ? -a : a) + (b < 0 ? -b : b);
    end
    return q;
  endfunction

  // M(s) of one chain, with zeros before sample time 0
  function automatic int chain_metric(bit from_raw, int s, int c);
    int re;
    int im;
    re = 0;
    im = 0;
    for (int t = 0; t < 64; t++) begin
      int a;
      int b;
      int sr;
      int si;
      a  = (s + t >= 0) ? reduce(sample_re(from_raw, s + t, c)) : 0;
      b  = (s + t >= 0) ? reduce(sample_im(from_raw, s + t, c)) : 0;
      sr = template_taps[2*t] ? -1 : 1;
      si = template_taps[2*t+1] ? -1 : 1;
      re += a * sr + b * si;
      im += b * sr - a * si;
    end
    return (re < 0 ? -re : re) + (im < 0 ? -im : im);
  endfunction

  function automatic int energy(int s);
    int q;
    q = 0;
    for (int c = 0; c < NUM_CHAINS; c++) if (mask[c]) q += chain_energy(0, s, c);
    return q;
  endfunction

  function automatic int metric(int s);
    /*verilator no_inline_task*/
    int m;
    m = 0;
    for (int c = 0; c < NUM_CHAINS; c++) if (mask[c]) m += chain_metric(0, s, c);
    return m;
  endfunction

  // M(s) and Q(s) of chain 0 from the samples before the stream, for a stimulus that needs them
  function automatic int raw_metric(int s);
    return chain_metric(1, s, 0);
  endfunction

  function automatic int raw_energy(int s);
    return chain_energy(1, s, 0);
  endfunction

  function automatic int sample_lead(int re, int im);
    int m;
    int bits;
    m = (re < 0 ? -re : re);
    if ((im < 0 ? -im : im) > m) m = (im < 0 ? -im : im);
    bits = 0;
    while ((m >> bits) != 0) bits++;
    return bits >= 15 ? 0 : 15 - bits;
  endfunction

  function automatic fgr_corr_t norm24(longint re, longint im);
    longint big;
    int w;
    fgr_corr_t r;
    big = (re < 0 ? -re - 1 : re) > (im < 0 ? -im - 1 : im) ? re : im;
    w   = 1;
    while (!(big >= -(64'sd1 <<< (w - 1)) && big < (64'sd1 <<< (w - 1)))) w++;
    r.re = CORR_W'(re >>> (w > 24 ? w - 24 : 0));
    r.im = CORR_W'(im >>> (w > 24 ? w - 24 : 0));
    return r;
  endfunction

  // One burst: load and acquisition as ctl would give them, then every check.
  // Clock in which a window is taken: the end of its last sample time, at the earliest
  // the clock after the timing result and after the previous window.
  function automatic int emit_cycle(int wend, int previous);
    int c;
    c = se_cycle[wend];
    if (c < previous + 1) c = previous + 1;
    return c;
  endfunction

  // net window move of the slips taken before clock c, each within the prefix bound
  function automatic int slip_shift(int cycles[$], int c, bit late);
    int shift;
    shift = 0;
    foreach (cycles[i]) begin
      if (cycles[i] < c) begin
        if (late && shift < backoff) shift++;
        if (!late && shift > backoff - n_cp) shift--;
      end
    end
    return shift;
  endfunction

  task automatic run_case(int log2n, int cp, int ntrain, int nsym, int slot, bit with_ltf,
                          int acq_at, string label, int slip_at = -1, int slip_slot = 0,
                          bit slip_late = 1'b1, int flush_at = -1, real cfo_hz = 0.0,
                          bit through_cfo = 1'b0, int chains = -1, bit random_channel = 1'b0,
                          int slip_count = 1, int paths = PATHS_TWO);
    /*verilator no_inline_task*/
    int e;
    int a;
    int peak;
    int sp;
    int total;
    int fp;
    int candidate;
    int t_exp;
    int last_start;
    int early_last;
    bit early_exp;
    int early_peak;
    int early_sp;
    int early_total;
    bit early_pass;
    bit early_clear;
    bit early_coherent;
    bit fallback;
    int withdraw_start;
    int withdraw_exp;
    bit other_sent;
    real guard_ratio;
    int stop_cycle;
    int result_start;
    int u_tim;
    bit pass_exp;
    int sym_len;
    int c_prev;
    int slip_cycle;
    int slip_cycles[$];
    int flush_cycle;
    int shift;
    int expect_wins;
    int lp;

    // the sweep sets backoff, fp_frac and fp_window itself
    four_tap = random_channel;
    if (!random_channel) begin
      backoff   = cp / 2;
      fp_frac   = 6;
      fp_window = cp < 16 ? cp : 16;
    end
    for (int l = 0; l < 16; l++) path_amp[l] = 0.0;
    case (paths)
      PATHS_FIRST: begin
        path_amp[0]  = 1.0;
        path_amp[10] = 0.6;
      end
      PATHS_LATER: begin
        // backoff below cp - 10 keeps the first path free of the hold
        path_amp[0]  = 0.6;
        path_amp[10] = 1.0;
        backoff      = 5;
      end
      PATHS_SINGLE: path_amp[0] = 1.0;
      PATHS_WIDE: begin
        path_amp[0]  = 1.0;
        path_amp[14] = 0.8;
      end
      PATHS_NEAR: begin
        path_amp[0] = 0.6;
        path_amp[2] = 1.0;
      end
      default: begin
        path_amp[0] = 0.5;
        path_amp[5] = 1.0;
      end
    endcase

    n_fft          = 1 << log2n;
    n_cp           = cp;
    n_train        = ntrain;
    n_sym          = nsym;
    sym_len        = n_fft + n_cp;
    burst_start    = 400;
    cfg            = '0;
    cfg.fft_log2   = 4'(log2n);
    cfg.cp         = 8'(cp);
    mask           = (chains < 0) ? '1 : NUM_CHAINS'(chains);
    cfg.chain_mask = 4'(mask);
    cfg.stf_reps   = 5'(STF_REPS);
    cfg.fp_frac    = 4'(fp_frac);
    cfg.fp_window  = 6'(fp_window);
    cfg.backoff    = 6'(backoff);
    chan_cfo       = cfo_hz;
    make_burst(with_ltf);
    if (full_scale_run != 0) begin
      // With taps 0 to 7 at (+1, -1) each saturated sample gives an imaginary term of
      // -1022, and at (-1, -1) a real term of +1022, which would be +1024 and wrap the
      // group's 14 bits without the reduction's limit. The run lies before the starts
      // that the search compares.
      int run_at;
      run_at = burst_start - acq_early + 16 * STF_REPS + cp + 15 + (cp < 16 ? cp : 16) - 100;
      for (int t = 0; t < 8; t++) begin
        template_taps[2*t]   = full_scale_run == 2;
        template_taps[2*t+1] = 1'b1;
      end
      for (int n = run_at; n < run_at + 20; n++) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          raw_re[n][c] = -32768;
          raw_im[n][c] = -32768;
        end
      end
    end

    if (peak_tie) begin
      // A Frank sequence of period 16 at +-4096 gives M = P at every 16th start and exactly 0
      // between them, and zeros ahead of it keep every partial start below P. It begins at
      // E - 9, so the early window peaks before E - 8 and is turned down, and the late window
      // holds four equal peaks at E + 7, E + 23, E + 39 and E + 55.
      int tie_at;
      tie_at = burst_start - acq_early + 16 * STF_REPS + cp - 9;
      for (int t = 0; t < 64; t++) begin
        int k;
        k = ((t % 16) / 4) * (t % 4) % 4;
        template_taps[2*t] = k == 1 || k == 2;
        template_taps[2*t+1] = k >= 2;
      end
      for (int n = tie_at - 63; n < tie_at + 128; n++) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          raw_re[n][c] = n < tie_at ? 0 : (template_taps[2*((n-tie_at)%16)] ? -4096 : 4096);
          raw_im[n][c] = n < tie_at ? 0 : (template_taps[2*((n-tie_at)%16)+1] ? -4096 : 4096);
        end
      end
    end

    if (late_tie) begin
      // The same sequence from E + 36 under a template whose last 16 taps are inverted gives
      // M = P at E + 36 and E + 52 and M = P/2 at E + 20 and E - 12, with zeros back to
      // E - 160. The early window peaks at E - 12, below E - 8 and below 8/9 of P, so it is
      // turned down and leaves the late window to be taken on its two equal peaks. The
      // sequence runs on past the guard's starts, which then reach P and no more.
      int tie_at;
      tie_at = burst_start - acq_early + 16 * STF_REPS + cp + 36;
      for (int t = 0; t < 64; t++) begin
        int k;
        k = ((t % 16) / 4) * (t % 4) % 4;
        template_taps[2*t] = (k == 1 || k == 2) != (t >= 48);
        template_taps[2*t+1] = (k >= 2) != (t >= 48);
      end
      for (int n = tie_at - 196; n < tie_at + 128; n++) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          raw_re[n][c] = n < tie_at ? 0 : (template_taps[2*((n-tie_at)%16)] ? -4096 : 4096);
          raw_im[n][c] = n < tie_at ? 0 : (template_taps[2*((n-tie_at)%16)+1] ? -4096 : 4096);
        end
      end
    end

    if (guard_copy) begin
      // The template's own signs at +-4096 from E - 12 and at +-4864 from E + 52, with zeros
      // back to E - 212. At cp = 8 the early window peaks at E - 12, before E - 8, and is
      // turned down. The late window is clear and takes the first copy, and the second copy
      // among the guard's starts reaches 76/64 = 1.19 of it, which the guard must catch.
      int copy_at;
      copy_at = burst_start - acq_early + 16 * STF_REPS + cp - 12;
      for (int n = copy_at - 200; n < copy_at + 128; n++) begin
        int t;
        int amp;
        t   = (n - copy_at) % 64;
        amp = n < copy_at ? 0 : (n < copy_at + 64 ? 4096 : 4864);
        for (int c = 0; c < NUM_CHAINS; c++) begin
          raw_re[n][c] = template_taps[2*t] ? -amp : amp;
          raw_im[n][c] = template_taps[2*t+1] ? -amp : amp;
        end
      end
    end

    if (early_copy) begin
      // The template's own signs at +-4096 from E and at +-8704 from L1 + 1 = E + 32
      // (N = 128, cp = 16), with zeros back to E - 200. The early window takes the first
      // copy at once, and the second copy exceeds 3/2 of it at the first start after the
      // window, whose metric is produced before the early window is decided.
      int copy_at;
      copy_at = burst_start - acq_early + 16 * STF_REPS + cp;
      for (int n = copy_at - 200; n < copy_at + 150; n++) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          int t;
          raw_re[n][c] = 0;
          raw_im[n][c] = 0;
          t = n - copy_at;
          if (t >= 0 && t < 64) begin
            raw_re[n][c] += template_taps[2*t] ? -4096 : 4096;
            raw_im[n][c] += template_taps[2*t+1] ? -4096 : 4096;
          end
          t = n - copy_at - 32;
          if (t >= 0 && t < 64) begin
            raw_re[n][c] += template_taps[2*t] ? -8704 : 8704;
            raw_im[n][c] += template_taps[2*t+1] ? -8704 : 8704;
          end
        end
      end
    end

    if (body_copy != COPY_NONE) begin
      // COPY_HALF puts the template's signs at +-4096 on the body with taps 0 to 15
      // inverted, so that the peak is exactly half of Q(sp) and the early window is not
      // coherent. COPY_NEXT puts them at E and a stronger copy on top from E + 17, the
      // first start of the early guard after a take at E + 16. COPY_FILL puts them at
      // E + 14 = L1 - min(cp, 16) - 1 after random signs from L1 - 63, at the lowest level
      // that fails step 2 at the decision point L1 - 1 and passes it at L1, with the window
      // good otherwise. The signs lie outside Q(sp), so the window stays coherent.
      int copy_at;
      int next_at;
      int l1;
      copy_at = body_copy == COPY_HALF ? body_start
              : burst_start - acq_early + 16 * STF_REPS + cp + (body_copy == COPY_FILL ? 14 : 0);
      next_at = copy_at + 17;
      l1 = copy_at + (cp < 16 ? cp : 16) + 1;
      for (int n = copy_at - 200; n < copy_at + 150; n++) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          int t;
          raw_re[n][c] = 0;
          raw_im[n][c] = 0;
          t = n - copy_at;
          if (t >= 0 && t < 64) begin
            int amp;
            amp = (body_copy == COPY_HALF && t < 16) ? -4096 : 4096;
            raw_re[n][c] += template_taps[2*t] ? -amp : amp;
            raw_im[n][c] += template_taps[2*t+1] ? -amp : amp;
          end
          t = n - next_at;
          if (body_copy == COPY_NEXT && t >= 0 && t < 64) begin
            raw_re[n][c] += template_taps[2*t] ? -8704 : 8704;
            raw_im[n][c] += template_taps[2*t+1] ? -8704 : 8704;
          end
        end
      end

      // COPY_NEXT takes the lowest level of the second copy at which the first one reaches
      // 2/3 of Q and the second 3/2 of the first.
      next_level = 0;
      for (int level = 65; level < 256 && body_copy == COPY_NEXT && next_level == 0; level++) begin
        int peak_at;
        int energy_at;
        int peak_ok;
        for (int n = copy_at; n < next_at + 64; n++) begin
          int t;
          raw_re[n][0] = 0;
          raw_im[n][0] = 0;
          t = n - copy_at;
          if (t < 64) begin
            raw_re[n][0] += template_taps[2*t] ? -4096 : 4096;
            raw_im[n][0] += template_taps[2*t+1] ? -4096 : 4096;
          end
          t = n - next_at;
          if (t >= 0) begin
            raw_re[n][0] += template_taps[2*t] ? -64 * level : 64 * level;
            raw_im[n][0] += template_taps[2*t+1] ? -64 * level : 64 * level;
          end
        end
        peak_at = raw_metric(copy_at);
        energy_at = raw_energy(copy_at);
        peak_ok = 1;
        for (int n = copy_at - 40; n < next_at; n++) begin
          if (n != copy_at && raw_metric(n) >= peak_at) peak_ok = 0;
        end
        if (peak_ok != 0 && 3 * peak_at > 2 * energy_at && 2 * raw_metric(next_at) >= 3 * peak_at)
          next_level = level;
      end
      if (body_copy == COPY_NEXT) begin
        if (next_level == 0) fail("ahead_guard: no level of the second copy found");
        for (int n = copy_at; n < next_at + 64; n++) begin
          for (int c = 1; c < NUM_CHAINS; c++) begin
            raw_re[n][c] = raw_re[n][0];
            raw_im[n][c] = raw_im[n][0];
          end
        end
        $display("MEASURE ahead_guard level of the second copy %0d", next_level);
      end
      // draws of the signs, each over rising levels
      fill_level = 0;
      for (int draw = 0; draw < 64 && body_copy == COPY_FILL && fill_level == 0; draw++) begin
        for (int n = l1 - 63; n < copy_at; n++) begin
          fill_re[n-l1+63] = 1'($urandom);
          fill_im[n-l1+63] = 1'($urandom);
        end
        for (int level = 1; level < 512 && fill_level == 0; level++) begin
          int m[128];
          int at;
          int sum;
          int prior;
          int prior_sum;
          int repeat_at;
          int energy_at;
          for (int n = l1 - 63; n < copy_at; n++) begin
            raw_re[n][0] = fill_re[n-l1+63] ? -64 * level : 64 * level;
            raw_im[n][0] = fill_im[n-l1+63] ? -64 * level : 64 * level;
          end
          for (int j = 0; j < 128; j++) m[j] = raw_metric(l1 - 127 + j);
          at = 127 - (l1 - copy_at);
          sum = 0;
          prior = 0;
          prior_sum = 0;
          repeat_at = 0;
          for (int j = 64; j < 127; j++) sum += m[j];
          for (int j = 0; j < 64; j++) if (m[j] > prior) prior = m[j];
          for (int j = 0; j < 64; j++) prior_sum += m[j];
          for (int j = at - 65 - cp; j <= at - 63 - cp; j++) if (m[j] > repeat_at) repeat_at = m[j];
          energy_at = raw_energy(copy_at);
          if (4 * 63 * m[at] > 12 * sum) continue;
          if (256 * m[at] <= 12 * (sum + m[127])) break;
          fill_level = level;
          for (int j = 64; j < 128; j++) if (j < at ? m[j] >= m[at] : m[j] > m[at]) fill_level = 0;
          if (4 * prior >= 5 * m[at] || repeat_at >= m[at] || 2 * m[at] <= energy_at) fill_level = 0;
          if (256 * repeat_at > 12 * prior_sum && 3 * repeat_at >= 2 * m[at]) fill_level = 0;
        end
      end
      if (body_copy == COPY_FILL) begin
        if (fill_level == 0) fail("ahead_ratio: no level of the random signs found");
        for (int n = l1 - 63; n < copy_at; n++) begin
          for (int c = 1; c < NUM_CHAINS; c++) begin
            raw_re[n][c] = raw_re[n][0];
            raw_im[n][c] = raw_im[n][0];
          end
        end
        $display("MEASURE ahead_ratio level of the random signs %0d", fill_level);
      end
    end

    if (repeat_offset) begin
      // Training symbol 0 at the body start b as two paths, the template's signs at +-4096
      // from b and at +-2048 from b + 1, and training symbol 1 at b + 80 with +-2048 from
      // b + 80 and +-3800 from b + 81, so that its peak lies one start later than a symbol
      // after the body's. Zeros lie between and around them. With A 35 samples late the
      // body lies among the late window's prior starts, and training symbol 1 reaches 0.92
      // of its peak in the late window, which the prior test allows. M(sp - N - cp) is the
      // weaker path of the body, so only the three starts of the repeat turn it down.
      int copy_at [4];
      int copy_amp[4];
      copy_at  = '{body_start, body_start + 1, body_start + 80, body_start + 81};
      copy_amp = '{4096, 2048, 2048, 3800};
      for (int n = body_start - 200; n < body_start + 250; n++) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          raw_re[n][c] = 0;
          raw_im[n][c] = 0;
          for (int k = 0; k < 4; k++) begin
            int t;
            t = n - copy_at[k];
            if (t >= 0 && t < 64) begin
              raw_re[n][c] += template_taps[2*t] ? -copy_amp[k] : copy_amp[k];
              raw_im[n][c] += template_taps[2*t+1] ? -copy_amp[k] : copy_amp[k];
            end
          end
        end
      end
    end

    if (train_offset.size() > 0) begin
      // Training symbols as copies of the template's signs, with zeros around them.
      for (int n = body_start - 200; n < body_start + train_offset[$] + 150; n++) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          raw_re[n][c] = 0;
          raw_im[n][c] = 0;
          foreach (train_offset[k]) begin
            int t;
            t = n - body_start - train_offset[k];
            if (t >= 0 && t < 64) begin
              raw_re[n][c] += template_taps[2*t] ? -train_level[k] : train_level[k];
              raw_im[n][c] += template_taps[2*t+1] ? -train_level[k] : train_level[k];
            end
          end
        end
      end
    end

    // Reset, then stream. The source of sync's stream changes only in reset, because
    // the switch would otherwise put two beats less than four clocks apart.
    run = 1'b0;
    repeat (6) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    via_cfo = through_cfo;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    sidx = 0;
    tim_count = 0;
    tim_ok = -1;
    case_slot = slot;
    other_count = 0;
    withdraw_count = 0;
    withdraw_cycle = -1;
    win_count = 0;
    cpc_count = 0;
    read_errors = 0;
    reads_done = 0;
    fine_count = 0;
    fine_inc = 0;
    tph_one = 0;
    inc_change_at = -1;
    coarse_seen = -1;
    coarse_inc = 0;
    nco_prev = '0;
    rd_queue.delete();
    run = 1'b1;

    a   = burst_start - acq_early;
    start_a = a;
    if (through_cfo) begin
      // det's R16 over t+1 to t+48 with the trigger at t = burst start + 24
      int t;
      t = burst_start + 24;
      load_slot <= SLOT_W'(slot);
      wait_until(t + 49);
      repeat (6) @(posedge clk);
      r16_vld <= 1'b1;
      r16     <= r16_of(t);
      @(posedge clk);
      r16_vld <= 1'b0;
    end else begin
      wait_until(burst_start + 100);
      @(posedge clk);
      load      <= 1'b1;
      load_slot <= SLOT_W'(slot);
      @(posedge clk);
      load <= 1'b0;
    end
    wait_until(acq_at);
    @(posedge clk);
    acq_vld     <= 1'b1;
    acq         <= '0;
    acq.slot    <= SLOT_W'(slot);
    acq.n_train <= NTRAIN_W'(ntrain);
    acq.n_sym   <= NSYM_W'(nsym);
    acq_start   <= SIDX_W'(a);
    @(posedge clk);
    acq_vld <= 1'b0;
    slip_cycle  = -1;
    other_sent  = 1'b0;
    slip_cycles.delete();
    flush_cycle = -1;
    while (sidx < body_start + (ntrain + nsym + 2) * sym_len + 200) begin
      @(posedge clk);
      slip_vld <= 1'b0;
      flush    <= '0;
      if (slip_at >= 0 && slip_cycles.size() < slip_count && sidx >= slip_at) begin
        slip_vld  <= 1'b1;
        slip.slot <= SLOT_W'(slip_slot);
        slip.late <= slip_late;
        slip_cycle = cycle + 1;
        slip_cycles.push_back(cycle + 1);
      end
      if (flush_at >= 0 && flush_cycle < 0 && sidx >= flush_at) begin
        flush[slot] <= 1'b1;
        flush_cycle = cycle + 1;
      end
      // the next search, as ctl starts it at the timing point, must leave the guard running
      if (acq_other && tim_count > 0 && other_count == 0 && !other_sent) begin
        acq_vld      <= 1'b1;
        acq.slot     <= SLOT_W'(1 - slot);
        acq_start    <= SIDX_W'(sidx + 100000);
        other_sent = 1'b1;
      end else begin
        acq_vld <= 1'b0;
      end
      if (decide_hit_start >= 0 && se_cycle[decide_hit_start+63] != 0
          && cycle + 1 == se_cycle[decide_hit_start+63] + decide_hit_clock) begin
        if (decide_hit_acq) begin
          acq_vld   <= 1'b1;
          acq.slot  <= SLOT_W'(1 - slot);
          acq_start <= SIDX_W'(sidx + 100000);
          flush_cycle = cycle + 1;
        end else if (decide_hit_other) begin
          flush[1-slot] <= 1'b1;
        end else begin
          flush[slot] <= 1'b1;
          flush_cycle = cycle + 1;
        end
      end
    end
    while (rd_queue.size() > 0) @(posedge clk);
    repeat (10) @(posedge clk);

    // timing model
    e = a + 16 * STF_REPS + cp;
    early_last = e + 15 + (cp < 16 ? cp : 16);

    // early decision points L1 - 23 to L1 - 1 over the n starts from L1 - 63
    ahead_at = -1;
    ahead_ratio_short = 1'b0;
    ahead_incoherent = 1'b0;
    peak = -1;
    sp = 0;
    total = 0;
    for (int l = early_last - 63; l < early_last && acq_at <= early_last; l++) begin
      int  m;
      bit  ratio_ok;
      bit  coherent_ok;
      bit  clear_ok;
      m = metric(l);
      total += m;
      if (m > peak) begin
        peak = m;
        sp   = l;
      end
      if (l < early_last - 23 || sp > l - (cp < 16 ? cp : 16) || sp < e - 8) continue;
      ratio_ok = 4 * longint'(l - early_last + 64) * peak > (log2n == 6 ? 12 : 11) * longint'(total);
      coherent_ok = 3 * peak > 2 * energy(sp);
      clear_ok = peak_clear(early_last - 127, early_last, peak, sp);
      if (ratio_ok && coherent_ok && clear_ok) begin
        ahead_at = l;
        break;
      end
      if (!ratio_ok && coherent_ok && clear_ok) ahead_ratio_short = 1'b1;
      if (ratio_ok && !coherent_ok && clear_ok) ahead_incoherent = 1'b1;
    end

    if (ahead_at >= 0) begin
      pass_exp = 1'b1;
      early_clear = 1'b1;
      early_coherent = 1'b1;
      early_exp = 1'b1;
      $display("MEASURE %s_early_decision at L1 - %0d, sp at L - %0d, n %0d", label,
               early_last - ahead_at, ahead_at - sp, ahead_at - early_last + 64);
    end else begin
      window_peak(early_last, peak, sp, total);
      pass_exp = 256 * longint'(peak) > (log2n == 6 ? 12 : 11) * longint'(total);
      early_clear = peak_clear(early_last - 127, early_last, peak, sp);
      early_coherent = 2 * peak > energy(sp);
      early_exp = pass_exp && early_clear && early_coherent && sp >= e - 8;
    end
    if (early_exp && 4 * peak <= 3 * energy(sp)) begin
      spread_taken++;
      $display("MEASURE %s_early_below_3_4_of_q %0.2f of Q, taken at once", label,
               real'(peak) / energy(sp));
    end

    model_early = early_exp;
    last_start = ahead_at >= 0 ? ahead_at : early_last;
    fallback   = 1'b0;
    if (!early_exp) begin
      early_peak  = peak;
      early_sp    = sp;
      early_total = total;
      early_pass  = pass_exp;
      last_start  = early_last + 24;
      window_peak(last_start, peak, sp, total);
      pass_exp = 256 * longint'(peak) > (log2n == 6 ? 12 : 11) * longint'(total) &&
          peak_clear(early_last - 127, last_start, peak, sp, 1'b1) &&
          !(early_coherent && early_sp < last_start - 63 && 9 * early_peak >= 8 * peak);
      late_taken++;
      // a clear, passing and coherent early window stands in when its peak is as high
      if (!pass_exp && early_pass && early_clear && early_coherent && early_peak >= peak) begin
        peak       = early_peak;
        sp         = early_sp;
        total      = early_total;
        pass_exp   = 1'b1;
        fallback   = 1'b1;
        fallback_taken++;
      end
    end
    result_start = last_start;
    if (acq_at > early_last) pass_exp = 1'b0;

    // guard after the report: sp + min(cp, 16) + 1 to sp + N + cp - 4 at N = 64 and to
    // sp + 83 otherwise after an early take at 3/2, the 32 starts after L2 otherwise at 3/2
    // or 9/8, leaving out the three after a late peak
    withdraw_start = -1;
    guard_ratio = 0.0;
    if (pass_exp && early_exp) begin
      int guard_last;
      guard_last = log2n == 6 ? sp + n_fft + cp - 4 : sp + 83;
      for (int s = sp + (cp < 16 ? cp : 16) + 1; s <= guard_last; s++) begin
        if (real'(metric(s)) / peak > guard_ratio) guard_ratio = real'(metric(s)) / peak;
        if (withdraw_start < 0 && 2 * longint'(metric(s)) >= 3 * longint'(peak)) withdraw_start = s;
      end
    end else if (pass_exp && !early_exp) begin
      for (int s = last_start + 1; s <= last_start + 32; s++) begin
        if (!fallback && s <= sp + 3) continue;
        if (real'(metric(s)) / peak > guard_ratio) guard_ratio = real'(metric(s)) / peak;
        if (withdraw_start < 0 && (log2n == 6 ? 2 * metric(s) >= 3 * peak
                                              : 8 * metric(s) >= 9 * peak)) begin
          withdraw_start = s;
        end
      end
    end
    withdraw_exp = -1;
    if (withdraw_start >= 0) begin
      withdraw_exp = se_cycle[withdraw_start+63] + 4;
      if (withdraw_exp < se_cycle[result_start+63] + 9)
        withdraw_exp = se_cycle[result_start+63] + 9;
      $display(
          "MEASURE %s_withdrawn at start %0d from sp, %0.2f of the peak, %0d clocks after the timing",
          label, withdraw_start - sp, real'(metric(withdraw_start)) / peak,
          withdraw_exp - se_cycle[result_start+63] - 8);
    end
    fp = sp;
    for (int s = sp - fp_window; s <= sp; s++) begin
      if (16 * metric(s) > fp_frac * peak) begin
        fp = s;
        break;
      end
    end
    candidate = fp;
    lp = sp;
    for (int s = sp; s <= (ahead_at >= 0 ? ahead_at : early_last); s++) begin
      if (16 * metric(s) > fp_frac * peak) lp = s;
    end
    if (backoff < cp && fp < sp - cp + 1 + backoff) begin
      fp = sp - cp + 1 + backoff;
      clamped++;
    end
    t_exp = fp - backoff;
    u_tim = result_start + 65;
    if (peak_tie) begin
      int ties;
      ties = 0;
      for (int s = last_start - 63; s <= last_start; s++) begin
        if (metric(s) == peak) ties++;
      end
      $display("MEASURE %s_equal_peaks %0d in the late window, first at %0d from the body", label,
               ties, sp - body_start);
      if (early_exp || ties < 2) fail($sformatf("%s: no equal peaks in the late window", label));
    end
    if (late_tie) begin
      int ties;
      int last_tie;
      ties = 0;
      last_tie = sp;
      for (int s = last_start - 63; s <= last_start; s++) begin
        if (metric(s) == peak) begin
          ties++;
          last_tie = s;
        end
      end
      $display("MEASURE %s_equal_peaks %0d in the late window, first at %0d and last at %0d from E",
               label, ties, sp - e, last_tie - e);
      // T lies from sp - cp + 1 to sp - backoff, so a last peak this far on would move it
      if (early_exp || fallback || !pass_exp || ties < 2 || last_tie - sp < cp - backoff)
        fail($sformatf("%s: late window not taken on equal peaks", label));
    end

    // flush in the search, up to 2 clocks before the result
    if (flush_cycle >= 0 && flush_cycle <= se_cycle[result_start+63] + 6) begin
      if (tim_count != 0 || win_count != 0 || cpc_count != 0) begin
        fail($sformatf(
             "%s: %0d timing results, %0d windows and %0d prefix correlations after a flush in the search",
             label,
             tim_count,
             win_count,
             cpc_count
             ));
      end
      if (flush_at >= 0) begin
        $display("MEASURE %s_flush_in_search %0d sample times before the search ends", label,
                 result_start + 63 - flush_at);
      end else begin
        $display("MEASURE %s_flush_in_search %0d clocks after the end of sample time L + 63",
                 label, flush_cycle - se_cycle[result_start+63]);
      end
      return;
    end

    if (tim_count != 1) fail($sformatf("%s: %0d timing results", label, tim_count));

    // withdrawal, which then stops the slot as a flush in its clock does
    stop_cycle = flush_cycle;
    if (withdraw_exp >= 0 && (stop_cycle < 0 || withdraw_exp < stop_cycle))
      stop_cycle = withdraw_exp;
    if (withdraw_count != (withdraw_exp >= 0 ? 1 : 0)) begin
      fail($sformatf("%s: %0d withdrawals, model %0d", label, withdraw_count, withdraw_exp >= 0));
    end else if (withdraw_exp >= 0 && (withdraw_cycle != withdraw_exp || withdraw_slot != slot)) begin
      fail($sformatf(
           "%s: withdrawal at clock %0d slot %0d, model %0d",
           label,
           withdraw_cycle,
           withdraw_slot,
           withdraw_exp
           ));
    end

    // every metric that the search could read, frozen while the result is computed
    if (acq_at <= early_last) begin
      for (int j = 0; j < 128; j++) begin
        if (int'(hist_seen[j]) != metric(last_start - j)) begin
          fail($sformatf(
               "%s: metric of start %0d is %0d, model %0d",
               label,
               last_start - j,
               hist_seen[j],
               metric(
                   last_start - j
               )
               ));
          break;
        end
      end
    end
    if (tim_ok != int'(pass_exp))
      fail($sformatf("%s: timing pass %0d, model %0d", label, tim_ok, pass_exp));
    if (tim_slot_seen != slot) fail($sformatf("%s: timing slot %0d", label, tim_slot_seen));
    if (!pass_exp && (random_channel || cw_amp > 0.0))
      fail($sformatf("%s: no timing peak in the model", label));
    if (!pass_exp) begin
      if (win_count != 0 || cpc_count != 0)
        fail($sformatf("%s: windows after a failed search", label));
      $display("MEASURE %s_peak_to_mean %0.2f", label, 64.0 * peak / (total + 1));
      return;
    end
    if (tim_value != t_exp) fail($sformatf("%s: T %0d, model %0d", label, tim_value, t_exp));
    if (tim_cycle != se_cycle[result_start+63] + 8)
      fail($sformatf("%s: timing result off its clock", label));
    $display(
        "MEASURE %s_first_path_offset %0d candidate_offset %0d peak_offset %0d timing_offset %0d peak_to_mean %0.2f late_window %0d fallback %0d",
        label, fp - body_start, candidate - body_start, sp - body_start, t_exp - body_start,
        real'(ahead_at >= 0 ? ahead_at - early_last + 64 : 64) * peak / total, !early_exp, fallback);
    if (withdraw_exp < 0 && !peak_tie && !late_tie && !guard_copy && !repeat_offset && !early_copy
        && body_copy == COPY_NONE
        && t_exp > body_start - cp && t_exp <= body_start) begin
      if (early_exp && guard_ratio > early_guard_max) early_guard_max = guard_ratio;
      if (!early_exp && guard_ratio > late_guard_max) late_guard_max = guard_ratio;
    end
    if (random_channel) begin
      into_prefix_min = (body_start - t_exp < into_prefix_min) ? body_start - t_exp : into_prefix_min;
      into_prefix_max = (body_start - t_exp > into_prefix_max) ? body_start - t_exp : into_prefix_max;
      sweep_cases++;
    end
    // peak_tie, late_tie, guard_copy and repeat_offset put their own sequence over the
    // body, and a withdrawn timing has no prefix to lie in
    if (!peak_tie && !late_tie && !guard_copy && !repeat_offset && !early_copy
        && body_copy == COPY_NONE && withdraw_exp < 0
        && (t_exp <= body_start - cp || t_exp > body_start)) begin
      fail($sformatf(
           "%s: timing point %0d outside the prefix of the body at %0d", label, t_exp, body_start));
    end

    // windows, with a slip of the owner slot and a flush
    expect_wins = ntrain + nsym;
    c_prev = tim_cycle;
    shift = 0;
    for (int s = 0; s < ntrain + nsym; s++) begin
      int c;
      c = emit_cycle(t_exp + shift + s * sym_len + n_fft - 1, c_prev);
      if (slip_slot == slot && slip_shift(slip_cycles, c, slip_late) != shift) begin
        shift = slip_shift(slip_cycles, c, slip_late);
        c = emit_cycle(t_exp + shift + s * sym_len + n_fft - 1, c_prev);
      end
      if (stop_cycle >= 0 && c > stop_cycle - 2 && expect_wins == ntrain + nsym) begin
        expect_wins = s;
      end
      c_prev = c;
    end
    if (win_count != expect_wins)
      fail($sformatf("%s: %0d windows, expected %0d", label, win_count, expect_wins));
    c_prev = tim_cycle;
    shift  = 0;
    for (int s = 0; s < win_count && s < expect_wins; s++) begin
      int start;
      int wend;
      int c;
      int u;
      int delay;
      fgr_win_t w;
      start = t_exp + shift + s * sym_len;
      c = emit_cycle(start + n_fft - 1, c_prev);
      if (slip_slot == slot && slip_shift(slip_cycles, c, slip_late) != shift) begin
        shift = slip_shift(slip_cycles, c, slip_late);
        start = t_exp + shift + s * sym_len;
        c = emit_cycle(start + n_fft - 1, c_prev);
      end
      if (start - t_exp - s * sym_len < backoff - cp || start - t_exp - s * sym_len > backoff) begin
        fail($sformatf("%s: window %0d moved outside the prefix", label, s));
      end
      wend = start + n_fft - 1;
      c_prev = c;
      w = win_seen[s];
      if (int'(w.wend) != wend)
        fail($sformatf("%s: window %0d ends at %0d, model %0d", label, s, w.wend, wend));
      if (int'(w.base) != start % RING)
        fail($sformatf("%s: window %0d base %0d", label, s, w.base));
      if (w.tag.slot != SLOT_W'(slot) || w.tag.train != (s < ntrain)
          || int'(w.tag.idx) != (s < ntrain ? s : s - ntrain)
          || w.tag.last != (s == ntrain + nsym - 1) || w.tag.drop || w.tag.exp != '0) begin
        fail($sformatf("%s: window %0d tag", label, s));
      end
      if (win_cycle[s] != c + 2)
        fail($sformatf("%s: window %0d at clock %0d, model %0d", label, s, win_cycle[s], c + 2));

      // delay from the end of the last sample time to o_win_vld
      delay = win_cycle[s] - se_cycle[wend];
      if (random_channel) begin
      end else if (s == 0) begin
        $display("MEASURE %s_win0_delay %0d clocks (%0.2f sample times)", label, delay,
                 delay / 4.0);
      end else if (slip_cycle < 0 && stop_cycle < 0) begin
        $display("MEASURE %s_win%0d_delay %0d clocks", label, s, delay);
      end

      // lead over the samples that had ended by the emission clock
      u = wend;
      while (se_cycle[u+1] != 0 && se_cycle[u+1] <= c) u++;
      for (int ch = 0; ch < NUM_CHAINS; ch++) begin
        int lead;
        int hi;
        lead = 15;
        hi   = (wend / 16) * 16 + 15;
        if (hi > u) hi = u;
        for (int k = (start / 16) * 16; k <= hi; k++) begin
          int l;
          l = sample_lead(x_re[k][ch], x_im[k][ch]);
          if (l < lead) lead = l;
        end
        if (spike_last && s > 0 && lead != 0)
          fail($sformatf("%s: window %0d chain %0d has no spike on its last sample", label, s, ch));
        if (int'(w.lead[ch]) != lead)
          fail($sformatf(
               "%s: window %0d chain %0d lead %0d, model %0d", label, s, ch, w.lead[ch], lead));
      end
    end
    if (slip_cycle >= 0) $display("MEASURE %s_slip_applied %0d", label, shift);
    if (stop_cycle >= 0) begin
      // nothing of the slot after the clock that follows the flush
      int in_time;
      in_time = 0;
      for (int i = 0; i < cpc_count && i < 16; i++) begin
        if (cpc_cycle[i] <= stop_cycle + 1) begin
          in_time++;
        end else begin
          fail($sformatf(
               "%s: o_cpc_vld with index %0d came %0d clocks after the flush",
               label,
               cpc_idx_seen[i],
               cpc_cycle[i] - stop_cycle
               ));
        end
      end
      $display("MEASURE %s_windows_before_stop %0d prefix_results_before_stop %0d", label,
               win_count, in_time);
      if (cpc_count > 16) fail($sformatf("%s: %0d prefix correlations", label, cpc_count));
    end else if (read_errors != 0 || reads_done != win_count * n_fft * NUM_CHAINS) begin
      fail($sformatf("%s: %0d ring read errors in %0d reads", label, read_errors, reads_done));
    end

    // prefix correlation and commit
    begin
      int last_end;
      int ready;
      int q;
      int got;
      int skip;
      q    = -1;
      skip = lp - fp > cp / 4 ? lp - fp : cp / 4;
      if (skip > cp - 4) skip = cp - 4;
      $display("MEASURE %s_prefix_skip %0d first_path_offset %0d last_path_offset %0d cp %0d",
               label, skip, fp - body_start, lp - body_start, cp);
      for (int t = 0; t < ntrain; t++) begin
        longint re;
        longint im;
        int p;
        fgr_corr_t exp_c;
        if (stop_cycle >= 0 && (t >= cpc_count || cpc_cycle[t] > stop_cycle + 1)) break;
        p  = t_exp + backoff - cp + t * sym_len;
        re = 0;
        im = 0;
        for (int c = 0; c < NUM_CHAINS; c++) begin
          if (!mask[c]) continue;
          for (int k = skip; k < cp; k++) begin
            longint ar;
            longint ai;
            longint br;
            longint bi;
            ar = x_re[p+n_fft+k][c];
            ai = x_im[p+n_fft+k][c];
            br = x_re[p+k][c];
            bi = x_im[p+k][c];
            re += ar * br + ai * bi;
            im += ai * br - ar * bi;
          end
        end
        exp_c = norm24(re, im);
        if (t >= cpc_count || cpc_idx_seen[t] != t || cpc_slot_seen[t] != slot || cpc_seen[t] != exp_c) begin
          fail($sformatf(
               "%s: prefix correlation %0d is %0d,%0d, model %0d,%0d",
               label,
               t,
               cpc_seen[t].re,
               cpc_seen[t].im,
               exp_c.re,
               exp_c.im
               ));
        end

        // o_cpc_vld after the end of the symbol, or after the timing result or the previous
        // symbol's result if that is later
        if (t < cpc_count) begin
          int from;
          int delay;
          from  = se_cycle[p+n_fft+cp-1] > tim_cycle ? se_cycle[p+n_fft+cp-1] : tim_cycle;
          if (t > 0 && cpc_cycle[t-1] > from) from = cpc_cycle[t-1];
          delay = cpc_cycle[t] - from;
          if (tim_cycle < se_cycle[p+n_fft+skip]) begin
            if (delay > stream_delay_max) stream_delay_max = delay;
          end else if (delay - 4 * (cp - skip) > late_delay_max) begin
            late_delay_max = delay - 4 * (cp - skip);
          end
          $display("MEASURE %s_cpc%0d_delay %0d clocks, %0d products per chain", label, t, delay,
                   cp - skip);
        end
      end
      if (stop_cycle >= 0) return;
      last_end = t_exp + backoff + (ntrain - 1) * sym_len + n_fft - 1;
      ready = (last_end > u_tim ? last_end : u_tim) + ntrain * cp + 2;
      for (int u = ntrain; u < ntrain + nsym && q < 0; u++) begin
        int pu;
        pu = t_exp + backoff - cp + u * sym_len;
        if (pu - 16 >= ready) q = pu - 16;
      end
      got = cpc_count - ntrain;
      if (q >= 0) begin
        if (got != 1 || cpc_idx_seen[ntrain] != 7 || cpc_slot_seen[ntrain] != slot
            || cpc_cycle[ntrain] != se_cycle[q] + 1) begin
          fail($sformatf("%s: commit missing or not after sample %0d", label, q));
        end
        $display("MEASURE %s_commit_prefix %0d", label, q + 16);
        if (through_cfo && inc_change_at != q + 16) begin
          fail($sformatf(
               "%s: cfo changed the increment at %0d, commit prefix %0d",
               label,
               inc_change_at,
               q + 16
               ));
        end
        // P_u is still turned by the old step, P_u + 1 is the first sample with the new one
        if (through_cfo) begin
          int step_in;
          int step_out;
          step_in  = (phase_at[q+16] - phase_at[q+15]) & 24'hffffff;
          step_out = (phase_at[q+17] - phase_at[q+16]) & 24'hffffff;
          if (step_in != (coarse_inc & 24'hffffff) || step_out != (fine_inc & 24'hffffff)) begin
            fail($sformatf(
                 "%s: phase steps %0d into and %0d out of P_u, increments %0d and %0d",
                 label,
                 step_in,
                 step_out,
                 coarse_inc,
                 fine_inc
                 ));
          end
        end
      end else if (got != 0) begin
        fail($sformatf("%s: commit sent with no data symbol to carry it", label));
      end
    end

    // the CFO loop through cfo: fine estimate, residual phase and the committed increment
    if (through_cfo) begin
      int ideal;
      ideal = int'($floor(cfo_hz / 20.0e6 * 16777216.0 + 0.5));
      if (fine_count != ntrain) fail($sformatf("%s: %0d fine estimates", label, fine_count));
      // about four standard deviations of the estimate for N = 64 at this SNR
      if (fine_inc - ideal > 671 || ideal - fine_inc > 671) begin
        fail($sformatf("%s: fine increment %0d, ideal %0d", label, fine_inc, ideal));
      end
      if (ntrain > 1 && tph_one != ((sym_len * (inc_one - coarse_inc) + 128) >>> 8)) begin
        fail($sformatf("%s: residual phase %0d for r = %0d", label, tph_one, inc_one - coarse_inc));
      end
      if (int'(nco_inc) != fine_inc) fail($sformatf("%s: committed increment %0d", label, nco_inc));
      $display("MEASURE %s_coarse_err_hz %0.1f fine_err_hz %0.1f", label,
               real'(coarse_inc - ideal) * 20.0e6 / 16777216.0,
               real'(fine_inc - ideal) * 20.0e6 / 16777216.0);
    end
  endtask

  // MAIN
  real cw_list[3] = '{1.3e6, -3.1e6, 5.2e6};
  // log2 N, cp and acq_early of the starts off the preamble
  int off_list[9][3] = '{
      '{7, 16, -48},
      '{7, 31, -60},
      '{6, 16, -28},
      '{6, 8, -40},
      '{7, 16, -64},
      '{7, 31, -64},
      '{6, 16, -64},
      '{7, 16, 44},
      '{7, 31, 48}
  };
  // log2 N, cp, acq_early and the draw of the starts placed far early
  // log2 N, cp and acq_early of the bodies at the late window's end
  int near_list[4][3] = '{'{6, 16, 55}, '{7, 31, 54}, '{7, 16, 55}, '{7, 31, 55}};
  int far_list[5][4] = '{
      '{6, 16, 30, 319},
      '{6, 16, 45, 201},
      '{6, 16, 60, 1},
      '{6, 16, 70, 1},
      '{7, 31, 56, 1}
  };

  initial begin
    errors = 0;
    cycle = 0;
    stream_delay_max = -1000;
    early_guard_max = 0.0;
    late_guard_max = 0.0;
    late_delay_max = -1000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n     <= 1'b0;
    cs_vld    <= 1'b0;
    cs        <= '0;
    load      <= 1'b0;
    load_slot <= '0;
    acq_vld   <= 1'b0;
    acq       <= '0;
    acq_start <= '0;
    flush     <= '0;
    slip_vld  <= 1'b0;
    slip      <= '0;
    rd_chain  <= '0;
    rd_addr   <= '0;
    r16_vld   <= 1'b0;
    r16       <= '0;
    via_cfo  = 1'b0;
    chan_cfo = 0.0;

    spike_last = 1'b0;
    full_scale_run = 0;
    cw_amp     = 0.0;
    cw_hz      = 0.0;
    acq_early  = 8;
    peak_tie   = 1'b0;
    late_tie   = 1'b0;
    guard_copy = 1'b0;
    repeat_offset = 1'b0;
    early_copy = 1'b0;
    body_copy = COPY_NONE;
    fill_level = 0;
    decide_hit_start = -1;
    decide_hit_clock = 0;
    decide_hit_acq = 1'b0;
    decide_hit_other = 1'b0;
    acq_other = 1'b0;
    case_slot = 0;
    spread_taken = 0;
    for (int i = 0; i < 3; i++) rd_pend[i] = 1'b0;
    repeat (5) @(posedge clk);

    run_case(6, 16, 2, 3, 0, 1'b1, 505, "n64_cp16");
    run_case(7, 32, 2, 2, 1, 1'b1, 505, "n128_cp32");
    run_case(6, 8, 1, 4, 1, 1'b1, 505, "n64_cp8");
    if (FFT_LOG2_MAX >= 9) run_case(9, 32, 1, 2, 0, 1'b1, 505, "n512_cp32");
    run_case(6, 16, 2, 3, 0, 1'b0, 505, "no_ltf");
    run_case(6, 16, 2, 3, 0, 1'b1, 700, "late_acq");
    run_case(6, 16, 2, 4, 1, 1'b1, 505, "slip_owner", 700, 1, 1'b1);
    run_case(6, 16, 2, 4, 1, 1'b1, 505, "slip_early", 700, 1, 1'b0);
    run_case(6, 16, 2, 4, 1, 1'b1, 505, "slip_foreign", 700, 0, 1'b1);
    run_case(6, 16, 2, 6, 0, 1'b1, 505, "flush", -1, 0, 1'b1, 820);
    run_case(6, 16, 2, 4, 1, 1'b1, 505, "cfo_p200k", -1, 0, 1'b1, -1, 200.0e3, 1'b1);
    run_case(7, 16, 3, 3, 0, 1'b1, 505, "cfo_m200k", -1, 0, 1'b1, -1, -200.0e3, 1'b1);
    run_case(6, 16, 2, 4, 1, 1'b1, 505, "cfo_p625k", -1, 0, 1'b1, -1, 625.0e3, 1'b1);
    if (NUM_CHAINS >= 4) begin
      run_case(7, 32, 2, 2, 0, 1'b1, 505, "n128_mask2", -1, 0, 1'b1, -1, 0.0, 1'b0, 2);
      run_case(7, 16, 2, 2, 1, 1'b1, 505, "n128_mask9", -1, 0, 1'b1, -1, 0.0, 1'b0, 9);
      run_case(9, 32, 2, 2, 0, 1'b1, 505, "n512_mask2", -1, 0, 1'b1, -1, 0.0, 1'b0, 2);
      run_case(9, 16, 1, 2, 1, 1'b1, 505, "n512_mask9", -1, 0, 1'b1, -1, 0.0, 1'b0, 9);
      run_case(7, 16, 3, 3, 0, 1'b1, 505, "cfo_m200k_mask6", -1, 0, 1'b1, -1, -200.0e3, 1'b1, 6);
    end

    // SWEEP
    // Every N of the build at the smallest and largest cp, every chain mask, a random
    // four-tap channel and random n_train, backoff, fp_frac and fp_window. backoff is at
    // least 3, the delay spread of the channel.
    clamped = 0;
    late_taken = 0;
    sweep_cases = 0;
    into_prefix_min = 1 << 30;
    into_prefix_max = -(1 << 30);
    for (int log2n = 6; log2n <= FFT_LOG2_MAX; log2n++) begin
      for (int wide = 0; wide < 2; wide++) begin
        for (int chains = 1; chains < (1 << NUM_CHAINS); chains++) begin
          int cp;
          int most;
          int ntrain;
          cp        = wide ? (1 << log2n) / 4 : 8;
          most      = (cp - 1 < 63) ? cp - 1 : 63;
          backoff   = 3 + int'($urandom % unsigned'(most - 2));
          fp_frac   = 4 + int'($urandom % 7);
          fp_window = int'($urandom % 64);
          ntrain    = 1 + int'($urandom % 4);
          run_case(log2n, cp, ntrain, 2, chains % 2, 1'b1, 505, $sformatf(
                   "n%0d_cp%0d_mask%0d", 1 << log2n, cp, chains), -1, 0, 1'b1, -1, 0.0, 1'b0,
                   chains, 1'b1);
        end
      end
    end
    $display(
        "MEASURE cpc_delay %0d clocks after the symbol, %0d after the timing less 4 per product",
        stream_delay_max, late_delay_max);
    $display(
        "MEASURE sweep %0d cases, %0d first paths held, T from %0d to %0d samples before the body, %0d late windows",
        sweep_cases, clamped, into_prefix_min, into_prefix_max, late_taken);

    // slips up to the prefix bound, after the sweep so that its draws stay as they were
    run_case(6, 16, 2, 4, 1, 1'b1, 505, "slip_late_bound", 700, 1, 1'b1, -1, 0.0, 1'b0, -1, 1'b0,
             12);
    run_case(6, 16, 2, 4, 0, 1'b1, 505, "slip_early_bound", 700, 0, 1'b0, -1, 0.0, 1'b0, -1, 1'b0,
             12);

    // PREFIX SKIP
    // Paths 10 samples apart at cp = 16 put l - f above the floor of 4, with either path the
    // strongest. Paths 14 apart reach the limit of 12 and a single path the floor.
    run_case(6, 16, 2, 4, 1, 1'b1, 505, "paths_first_strongest", -1, 0, 1'b1, -1, 100.0e3, 1'b1, -1,
             1'b0, 1, PATHS_FIRST);
    run_case(6, 16, 2, 4, 1, 1'b1, 505, "paths_later_strongest", -1, 0, 1'b1, -1, 100.0e3, 1'b1, -1,
             1'b0, 1, PATHS_LATER);
    run_case(6, 16, 2, 4, 1, 1'b1, 505, "paths_single", -1, 0, 1'b1, -1, 100.0e3, 1'b1, -1, 1'b0, 1,
             PATHS_SINGLE);
    run_case(6, 16, 2, 3, 0, 1'b1, 505, "paths_wide", -1, 0, 1'b1, -1, 0.0, 1'b0, -1, 1'b0, 1,
             PATHS_WIDE);
    run_case(6, 8, 2, 3, 0, 1'b1, 505, "paths_first_strongest_cp8", -1, 0, 1'b1, -1, 0.0, 1'b0, -1,
             1'b0, 1, PATHS_FIRST);

    // LEAD AT THE WINDOW END
    // The last sample of every window after the first is the largest of its window, and the
    // window is taken in the clock that ends that sample. In the small build the stream is
    // idle between sample ends, so the lead must come from the sample end's own clock.
    spike_last = 1'b1;
    run_case(6, 16, 2, 4, 0, 1'b1, 505, "lead_last");
    spike_last = 1'b0;

    // FULL-SCALE RUNS
    // Saturated samples over the first eight taps fill their group, so the history check
    // sees a group sum at each end of its range.
    full_scale_run = 1;
    run_case(6, 16, 2, 3, 0, 1'b1, 505, "full_scale_run");
    full_scale_run = 2;
    run_case(6, 16, 2, 3, 0, 1'b1, 505, "full_scale_wrap");
    full_scale_run = 0;

    // CW BEFORE THE BURST
    // A CW 22.5 dB below the burst moves det's start 34 samples before the STF. The search
    // must still find the body of training symbol 0 rather than the short training.
    cw_amp    = 3000.0 * $pow(10.0, -22.5 / 20.0);
    acq_early = 34;
    foreach (cw_list[i]) begin
      cw_hz = cw_list[i];
      run_case(6, 16, 2, 3, 0, 1'b1, 505, $sformatf("cw_early_%0dk", int'(cw_hz / 1.0e3)));
    end
    if (FFT_LOG2_MAX >= 9) run_case(9, 32, 2, 2, 1, 1'b1, 505, "cw_early_n512");
    cw_amp    = 0.0;

    // LATE START
    // det places the start late, as after a gain step in the short training. The body's
    // main path lies before E - 8 and before the late window, so the early window must be
    // taken after the late one fails.
    fallback_taken = 0;
    acq_early = -20;
    run_case(6, 16, 2, 3, 0, 1'b1, 505, "late_start_cp16");
    acq_early = -22;
    run_case(6, 8, 2, 3, 1, 1'b1, 505, "late_start_cp8");
    $display("MEASURE late_start %0d of 2 searches took the early window after the late one",
             fallback_taken);
    if (fallback_taken != 2) fail("late start: early window not taken after the late one");
    acq_early = 8;

    // FLUSH BEFORE THE COMMIT
    // A flush while training symbol 1 is correlated, and one in the search, must end the
    // slot's prefix correlations with no result after it.
    run_case(6, 16, 2, 6, 1, 1'b1, 505, "flush_cpc", -1, 0, 1'b1, 670);
    run_case(6, 16, 2, 6, 0, 1'b1, 505, "flush_search", -1, 0, 1'b1, 600);

    // EQUAL PEAKS
    // The peak is the earliest start that reaches it, also in the late window.
    peak_tie  = 1'b1;
    acq_early = 0;
    run_case(6, 16, 2, 3, 0, 1'b1, 505, "peak_tie");
    peak_tie  = 1'b0;
    acq_early = 8;

    // START OFF THE PREAMBLE
    // The body or a later training symbol lies before the windows, or the body after them.
    // Each search must give a timing point in the prefix or no timing at all. Every case
    // draws from its own seed, so that the list can change without moving the others.
    foreach (off_list[i]) begin
      int log2n;
      int cp;
      int acq_at;
      string kind;
      log2n = off_list[i][0];
      cp = off_list[i][1];
      acq_early = off_list[i][2];
      if (log2n > FFT_LOG2_MAX) continue;
      void'($urandom(seed * 7919 + log2n * 100000 + cp * 1000 + acq_early + 500));
      kind = acq_early <= -64 ? "mid" : acq_early < 0 ? "late" : "early";
      acq_at = (480 - acq_early < 505) ? 480 - acq_early : 505;
      run_case(
          log2n, cp, 2, 3, i % 2, 1'b1, acq_at, $sformatf(
          "off_start_n%0d_cp%0d_%s%0d", 1 << log2n, cp, kind, acq_early < 0 ? -acq_early : acq_early
          ));
      if (tim_ok != 0 && withdraw_count == 0
          && (tim_value <= body_start - cp || tim_value > body_start)) begin
        fail($sformatf(
             "off_start %0d: T %0d outside the prefix of the body at %0d", i, tim_value, body_start
             ));
      end
      if (tim_ok != 0 && withdraw_count != 0) begin
        $display("MEASURE off_start_n%0d_cp%0d_%s withdrawn, T %0d from the body", 1 << log2n, cp,
                 kind, tim_value - body_start);
      end else if (tim_ok != 0) begin
        $display("MEASURE off_start_n%0d_cp%0d_%s T %0d from the body", 1 << log2n, cp, kind,
                 tim_value - body_start);
      end else begin
        $display("MEASURE off_start_n%0d_cp%0d_%s no timing", 1 << log2n, cp, kind);
      end
    end
    acq_early = 8;

    // EQUAL PEAKS, LATE WINDOW TAKEN
    // The late window is taken on two equal peaks, so T must follow the earlier one. The case
    // draws from its own seed and is placed last to leave every earlier draw as it was.
    void'($urandom(seed * 7919 + 1));
    late_tie = 1'b1;
    run_case(6, 16, 2, 3, 0, 1'b1, 505, "late_tie");
    late_tie = 1'b0;

    // STRONGER COPY BEYOND THE LATE WINDOW
    // At N >= 128 the guard turns the late window's peak down when a later start reaches
    // 9/8 of it.
    if (FFT_LOG2_MAX >= 7) begin
      void'($urandom(seed * 7919 + 2));
      guard_copy = 1'b1;
      acq_other  = 1'b1;
      run_case(7, 8, 2, 3, 0, 1'b1, 480 - acq_early, "guard_copy");
      guard_copy = 1'b0;
      acq_other  = 1'b0;
      if (tim_ok != 0 && withdraw_count == 0) begin
        fail($sformatf("guard_copy: T %0d from the weaker copy", tim_value));
      end
    end

    // START FAR EARLY
    // det places A 30 to 70 samples early, so the body lies in the late window or beyond
    // it, and the windows hold partial overlaps of the template with the short training
    // and the prefix. Each draw gave T 48 to 77 samples before the body without the
    // guards. A search of the other slot starts right after each timing, as ctl starts
    // it, and the guard must still withdraw a wrong timing. The cases come last to leave
    // every earlier draw as it was.
    acq_other = 1'b1;
    foreach (far_list[i]) begin
      int log2n;
      int cp;
      log2n = far_list[i][0];
      cp = far_list[i][1];
      acq_early = far_list[i][2];
      if (log2n > FFT_LOG2_MAX) continue;
      void'($urandom(far_list[i][3] * 7919 + log2n * 100000 + cp * 1000 + acq_early + 500));
      run_case(log2n, cp, 2, 3, i % 2, 1'b1, 480 - acq_early, $sformatf(
               "far_start_n%0d_cp%0d_early%0d", 1 << log2n, cp, acq_early));
      if (tim_ok != 0 && withdraw_count == 0
          && (tim_value <= body_start - cp || tim_value > body_start)) begin
        fail($sformatf(
             "far_start %0d: T %0d outside the prefix of the body at %0d", i, tim_value, body_start
             ));
      end
      if (tim_ok != 0 && withdraw_count != 0) begin
        $display("MEASURE far_start_n%0d_cp%0d_early%0d withdrawn, T %0d from the body",
                 1 << log2n, cp, acq_early, tim_value - body_start);
      end else if (tim_ok != 0) begin
        $display("MEASURE far_start_n%0d_cp%0d_early%0d T %0d from the body", 1 << log2n, cp,
                 acq_early, tim_value - body_start);
      end else begin
        $display("MEASURE far_start_n%0d_cp%0d_early%0d no timing", 1 << log2n, cp, acq_early);
      end
    end
    acq_other = 1'b0;
    acq_early = 8;

    // BODY AT THE LATE WINDOW'S END
    // The first path (0.6) lies at L2 - 1 or L2 and the main path (1.0) two samples later,
    // beyond the late window. The late peak is the first path, and the guard must not turn
    // it down for the main path.
    foreach (near_list[i]) begin
      int log2n;
      int cp;
      log2n = near_list[i][0];
      cp = near_list[i][1];
      acq_early = near_list[i][2];
      if (log2n > FFT_LOG2_MAX) continue;
      void'($urandom(log2n * 100000 + cp * 1000 + acq_early + 900));
      run_case(log2n, cp, 2, 3, i % 2, 1'b1, 480 - acq_early, $sformatf(
               "near_end_n%0d_cp%0d_early%0d", 1 << log2n, cp, acq_early), .paths(PATHS_NEAR));
      if (tim_ok == 0 || withdraw_count != 0) begin
        fail($sformatf("near_end %0d: no timing for the body at the late window's end", i));
      end else if (tim_value <= body_start - cp || tim_value > body_start) begin
        fail($sformatf(
             "near_end %0d: T %0d outside the prefix of the body at %0d", i, tim_value, body_start
             ));
      end else begin
        $display("MEASURE near_end_n%0d_cp%0d_early%0d T %0d from the body", 1 << log2n, cp,
                 acq_early, tim_value - body_start);
      end
    end
    acq_early = 8;

    // FOUR-TAP BODY BELOW 3/4 OF Q
    // A four-tap channel shares the body's energy among its taps, so the early peak can stay
    // below 3/4 of Q. Such a window is taken at once when it is good. Every draw runs all
    // the checks of the sweep, and at least one of the draws lies below 3/4 of Q.
    spread_taken = 0;
    for (int i = 0; i < 16; i++) begin
      void'($urandom(seed * 7919 + 3000 + i));
      backoff   = 4;
      fp_frac   = 6;
      fp_window = 8;
      run_case(6, 8, 2, 3, i % 2, 1'b1, 505, $sformatf("spread_body_%0d", i), -1, 0, 1'b1, -1, 0.0,
               1'b0, -1, 1'b1);
    end
    $display("MEASURE spread_body %0d of 16 early windows below 3/4 of Q taken at once",
             spread_taken);
    if (spread_taken == 0) fail("spread_body: no early window below 3/4 of Q");

    // TRAINING SYMBOL 1 ONE START OFF
    // A start placed 35 samples late leaves the body among the prior starts and training
    // symbol 1 in the late window, with its peak one start later than a symbol after the
    // body's own. The search must end without timing or with T in the body's prefix.
    repeat_offset = 1'b1;
    acq_early = -35;
    run_case(6, 16, 2, 3, 0, 1'b1, 505, "repeat_offset");
    repeat_offset = 1'b0;
    acq_early = 8;
    if (tim_ok != 0 && withdraw_count == 0
        && (tim_value <= body_start - 16 || tim_value > body_start)) begin
      fail($sformatf(
           "repeat_offset: T %0d from the body, training symbol 1 taken", tim_value - body_start));
    end

    // LATER TRAINING SYMBOL AFTER A LATE START
    // A start placed late leaves the body of training symbol 0 before the early window and
    // puts a later training symbol in the late window. Where it is taller than the body
    // (9088 against 8192), the prior test lets it through, and only the repeat one symbol
    // period back turns it down. At N = 128 the body lies before the history, and with
    // three training symbols a weak training symbol 1 (2048) lies one period back and the
    // body two. In the last case training symbol 1 peaks two starts later than a symbol
    // after the body, as its lobes under a four-tap channel can. Each search must end
    // without timing. With one training symbol the late
    // window holds data symbol 0, and the search must end without timing or with T in the
    // prefix.
    for (int i = 0; i < 6; i++) begin
      int    log2n;
      int    cp;
      int    ntrain;
      string label;
      log2n = i == 3 ? 7 : 6;
      cp = i == 3 ? 8 : 16;
      ntrain = i == 4 ? 3 : i == 2 ? 1 : 2;
      acq_early = i == 3 || i == 4 ? -120 : -38;
      train_offset.delete();
      train_level.delete();
      case (i)
        0: begin
          train_offset = '{0, 80};
          train_level  = '{4096, 4600};
          label        = "late_repeat_taller";
        end
        1: begin
          train_offset = '{0, 80};
          train_level  = '{4096, 3700};
          label        = "late_repeat_lower";
        end
        2: label = "late_repeat_one";
        3: begin
          train_offset = '{0, 136};
          train_level  = '{4096, 4600};
          label        = "late_repeat_n128";
        end
        4: begin
          train_offset = '{0, 80, 160};
          train_level  = '{4096, 1024, 4600};
          label        = "late_repeat_two";
        end
        default: begin
          train_offset = '{0, 82};
          train_level  = '{4096, 4600};
          label        = "late_repeat_lobe";
        end
      endcase
      if (log2n > FFT_LOG2_MAX) continue;
      void'($urandom(seed * 7919 + 20 + i));
      run_case(log2n, cp, ntrain, 3, i % 2, 1'b1, 505, label);
      train_offset.delete();
      train_level.delete();
      if (tim_ok != 0 && withdraw_count == 0) begin
        if (i != 2 || tim_value <= body_start - cp || tim_value > body_start)
          fail($sformatf("%s: T %0d from the body", label, tim_value - body_start));
        else $display("MEASURE %s T %0d from the body", label, tim_value - body_start);
      end else begin
        $display("MEASURE %s no timing", label);
      end
    end
    acq_early = 8;

    $display(
        "MEASURE guard_margin timings in the prefix reached %0.2f of P in the early guard, %0.2f in the late guard",
        early_guard_max, late_guard_max);
    // STRONGER COPY JUST AFTER THE EARLY WINDOW
    // The early window takes the first copy at the decision point E + 16, and the early
    // guard must withdraw it on the second copy at L1 + 1.
    if (FFT_LOG2_MAX >= 7) begin
      void'($urandom(seed * 7919 + 4));
      early_copy = 1'b1;
      run_case(7, 16, 2, 3, 1, 1'b1, 505, "early_copy");
      early_copy = 1'b0;
      if (withdraw_count != 1 || ahead_at < 0) begin
        fail($sformatf("early_copy: %0d withdrawals, %0d clocks after the timing, decided before L1 %0d",
                       withdraw_count, withdraw_cycle - tim_cycle, ahead_at >= 0));
      end
    end

    // EARLY DECISION
    // The early window is decided at the first start from L1 - 23 on where it is good over
    // the starts so far and its peak lies min(cp, 16) starts back. A flat channel with A 8
    // samples late puts the peak at E - 8, so the first decision point takes it.
    acq_early = -8;
    void'($urandom(seed * 7919 + 6));
    run_case(6, 8, 1, 4, 0, 1'b1, 505, "ahead_first", .paths(PATHS_SINGLE));
    if (ahead_at != 400 - acq_early + 16 * STF_REPS + 8 + 15 + 8 - 23) begin
      fail("ahead_first: not taken at the first decision point");
    end

    // The first path at E - 8 would be taken at E + 8, but the main path 5 starts later
    // replaces the peak, so the decision waits for the main path's own 16 starts.
    void'($urandom(seed * 7919 + 7));
    run_case(6, 16, 2, 3, 1, 1'b1, 505, "ahead_later_peak");
    if (ahead_at != body_start + 5 + 16) fail("ahead_later_peak: not taken 16 starts after the main path");

    // A flush of the slot and an i_acq_vld of the other slot in the clocks of a decision
    // point before L1 end the search without a result. A flush of the other slot there
    // leaves the take as it is.
    for (int hit = 0; hit < 3; hit++) begin
      void'($urandom(seed * 7919 + 6));
      decide_hit_start = 400 - acq_early + 16 * STF_REPS + 8 + 15 + 8 - 23;
      decide_hit_clock = hit == 1 ? 3 : 5;
      decide_hit_acq   = hit == 1;
      decide_hit_other = hit == 2;
      run_case(6, 8, 1, 4, 0, 1'b1, 505,
               hit == 0 ? "ahead_flush" : hit == 1 ? "ahead_acq" : "ahead_flush_other",
               .paths(PATHS_SINGLE));
      decide_hit_start = -1;
      decide_hit_acq   = 1'b0;
      decide_hit_other = 1'b0;
      if (tim_count != (hit == 2 ? 1 : 0) || ahead_at != 400 + 8 + 16 * STF_REPS + 8 + 15 + 8 - 23)
        fail($sformatf("ahead hit %0d: %0d timing results", hit, tim_count));
    end
    acq_early = 8;

    // Random signs ahead of the peak hold the sum of the metric just high enough that the
    // decision point L1 - 1 fails step 2 with n = 63 and L1 passes it.
    body_copy = COPY_FILL;
    void'($urandom(seed * 7919 + 8));
    run_case(6, 8, 2, 3, 0, 1'b1, 505, "ahead_ratio");
    if (ahead_at >= 0 || !ahead_ratio_short || !model_early)
      fail("ahead_ratio: not decided at L1 after a short ratio");

    // Exactly 2·P = Q(sp), so the early window is never coherent and the late one takes it.
    body_copy = COPY_HALF;
    void'($urandom(seed * 7919 + 9));
    run_case(6, 16, 2, 3, 1, 1'b1, 505, "ahead_incoherent");
    if (ahead_at >= 0 || !ahead_incoherent) fail("ahead_incoherent: not decided at L1");

    // A copy of 3/2 of the taken peak or more on the early guard's first start after a take
    // at E + 16 withdraws the timing in the clock after o_tim_vld.
    if (FFT_LOG2_MAX >= 7) begin
      body_copy = COPY_NEXT;
      void'($urandom(seed * 7919 + 10));
      run_case(7, 16, 2, 3, 0, 1'b1, 505, "ahead_guard");
      if (ahead_at < 0 || withdraw_count != 1 || withdraw_cycle != tim_cycle + 1) begin
        fail($sformatf("ahead_guard: %0d withdrawals, %0d clocks after the timing", withdraw_count,
                       withdraw_cycle - tim_cycle));
      end
    end
    body_copy = COPY_NONE;

    if (errors == 0) $display("RESULT PASS sync");
    $finish;
  end

  initial begin
    #50ms;
    $display("RESULT FAIL time-out");
    $finish;
  end

endmodule
