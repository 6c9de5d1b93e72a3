// Unit testbench of fgr_cfo against a floating-point NCO and STF model.
module tb_cfo
  import fgr_pkg::*;
#(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9
);

  localparam real FS = 20.0e6;
  localparam real PI = 3.14159265358979323846;
  localparam int NCO_TURN = 1 << 24;
  localparam int MAX_S = 4096;

  // DUT
  logic                         clk;
  logic                         rst_n;
  fgr_cfg_t                     cfg;
  logic                         cs_vld;
  fgr_cs_t                      cs;
  logic                         r16_vld;
  fgr_corr_t                    r16;
  logic          [  SLOT_W-1:0] trig_slot;
  logic                         cpc_vld;
  fgr_corr_t                    cpc;
  logic          [  SLOT_W-1:0] cpc_slot;
  logic          [NTRAIN_W-1:0] cpc_idx;
  logic                         ncorr_vld;
  fgr_nco_corr_t                ncorr;
  logic                         win_vld;
  fgr_win_t                     win;
  logic                         out_vld;
  fgr_cs_t                      out_cs;
  logic                         load;
  logic          [  SLOT_W-1:0] load_slot;
  logic                         cfo_vld;
  logic signed   [   NCO_W-1:0] cfo_inc;
  logic signed   [   NCO_W-1:0] nco_inc;
  logic                         tph_vld;
  logic          [NTRAIN_W-1:0] tph_idx;
  logic signed   [ ANGLE_W-1:0] tph;
  logic                         cph_vld;
  logic          [  SLOT_W-1:0] cph_slot;
  logic signed   [ ANGLE_W-1:0] cph;

  fgr_cfo #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_cs_vld   (cs_vld),
      .i_cs       (cs),
      .i_r16_vld  (r16_vld),
      .i_r16      (r16),
      .i_trig_slot(trig_slot),
      .i_cpc_vld  (cpc_vld),
      .i_cpc      (cpc),
      .i_cpc_slot (cpc_slot),
      .i_cpc_idx  (cpc_idx),
      .i_ncorr_vld(ncorr_vld),
      .i_ncorr    (ncorr),
      .i_win_vld  (win_vld),
      .i_win      (win),
      .o_cs_vld   (out_vld),
      .o_cs       (out_cs),
      .o_load     (load),
      .o_load_slot(load_slot),
      .o_cfo_vld  (cfo_vld),
      .o_cfo_inc  (cfo_inc),
      .o_nco_inc  (nco_inc),
      .o_tph_vld  (tph_vld),
      .o_tph_idx  (tph_idx),
      .o_tph      (tph),
      .o_cph_vld  (cph_vld),
      .o_cph_slot (cph_slot),
      .o_cph      (cph)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // STIMULUS STATE
  int  errors;
  int  seed;
  real cfo_hz;
  real noise_rms;
  real stf_re         [   16];
  real stf_im         [   16];
  int  x_re           [MAX_S] [NUM_CHAINS];
  int  x_im           [MAX_S] [NUM_CHAINS];
  int  y_re           [MAX_S] [NUM_CHAINS];
  int  y_im           [MAX_S] [NUM_CHAINS];
  bit  y_seen         [MAX_S] [NUM_CHAINS];
  int  sidx;
  int  load_sidx;
  int  load_count;
  int  load_slot_seen;
  int  last_first_out;
  real worst_rot_err;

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

  // short training sequence from its 16-point spectrum, rms about 4000
  task automatic build_stf();
    int s_re[16] = '{0, -1, -1, 1, 1, 1, 1, 0, 0, 0, 1, -1, 1, -1, -1, 1};
    for (int n = 0; n < 16; n++) begin
      stf_re[n] = 0.0;
      stf_im[n] = 0.0;
      for (int k = 0; k < 16; k++) begin
        real a;
        a = 2.0 * PI * k * n / 16.0;
        // S(k) = s(1 + j)
        stf_re[n] += s_re[k] * ($cos(a) - $sin(a));
        stf_im[n] += s_re[k] * ($cos(a) + $sin(a));
      end
      stf_re[n] = stf_re[n] * 4000.0 / $sqrt(24.0);
      stf_im[n] = stf_im[n] * 4000.0 / $sqrt(24.0);
    end
  endtask

  // one sample time: NUM_CHAINS beats, then idle up to four clocks
  bit run;

  task automatic send_sample();
    for (int c = 0; c < NUM_CHAINS; c++) begin
      real g;
      real p;
      real re;
      real im;
      real rot;
      g = 1.0 - 0.1 * c;
      p = 0.7 * c;
      rot = 2.0 * PI * cfo_hz * sidx / FS + p;
      re = g * (stf_re[sidx%16] * $cos(rot) - stf_im[sidx%16] * $sin(rot)) + noise_rms * gauss();
      im = g * (stf_re[sidx%16] * $sin(rot) + stf_im[sidx%16] * $cos(rot)) + noise_rms * gauss();
      x_re[sidx][c] = int'(re);
      x_im[sidx][c] = int'(im);
      cs_vld   <= 1'b1;
      cs.sidx  <= SIDX_W'(sidx);
      cs.chain <= CHAIN_W'(c);
      cs.first <= c == 0;
      cs.last  <= c == NUM_CHAINS - 1;
      cs.en    <= 1'b1;
      cs.sat   <= 1'b0;
      cs.clip  <= 1'b0;
      cs.blank <= 1'b0;
      cs.x.re  <= SAMPLE_W'(x_re[sidx][c]);
      cs.x.im  <= SAMPLE_W'(x_im[sidx][c]);
      @(posedge clk);
    end
    sidx++;
    if (NUM_CHAINS < 4 || !run) begin
      cs_vld <= 1'b0;
      repeat (4 - NUM_CHAINS) @(posedge clk);
    end
  endtask

  // background stream while run is set
  initial begin
    run = 1'b0;
    forever begin
      if (run) begin
        send_sample();
      end else begin
        cs_vld <= 1'b0;
        @(posedge clk);
      end
    end
  end

  task automatic wait_samples(int count);
    int stop_at;
    stop_at = sidx + count;
    while (sidx < stop_at) @(posedge clk);
  endtask

  // R16 over sample times t+1 to t+48 of a pure STF, scaled to 24 bits
  function automatic fgr_corr_t r16_of(int t);
    longint re;
    longint im;
    longint big;
    int w;
    fgr_corr_t r;
    re = 0;
    im = 0;
    for (int n = t + 1; n <= t + 48; n++) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        re += longint'(x_re[n][c]) * x_re[n-16][c] + longint'(x_im[n][c]) * x_im[n-16][c];
        im += longint'(x_im[n][c]) * x_re[n-16][c] - longint'(x_re[n][c]) * x_im[n-16][c];
      end
    end
    big = (re < 0 ? -re : re) > (im < 0 ? -im : im) ? re : im;
    w   = 1;
    while (!(big >= -(64'sd1 <<< (w - 1)) && big < (64'sd1 <<< (w - 1)))) w++;
    r.re = CORR_W'(re >>> (w > 24 ? w - 24 : 0));
    r.im = CORR_W'(im >>> (w > 24 ? w - 24 : 0));
    return r;
  endfunction

  // EMPTY-BIN MODEL
  // Every block of 16 sample times gives a decision from Pe and Me, which must be held from
  // BIN_LAT clocks after its last beat until the next block's decision.
  localparam int BIN_LAT = 6;
  longint bin_y_re      [NUM_CHAINS][4];
  longint bin_y_im      [NUM_CHAINS][4];
  int     bin_due;
  bit     bin_pos_exp;
  bit     bin_neg_exp;
  bit     bin_held;
  int     bin_checks;
  int     bin_pos_count;
  int     bin_neg_count;

  function automatic int twiddle(int m, bit sine);
    real angle;
    angle = 2.0 * PI * m / 32.0;
    return int'(256.0 * (sine ? $sin(angle) : $cos(angle)));
  endfunction

  function automatic longint bin_energy(int c, int k);
    longint re;
    longint im;
    re = bin_y_re[c][k] >>> 6;
    im = bin_y_im[c][k] >>> 6;
    return re * re + im * im;
  endfunction

  initial begin
    bin_due    = -1;
    bin_held   = 1'b0;
    bin_checks = 0;
    bin_pos_count = 0;
    bin_neg_count = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bin_due  = -1;
      bin_held = 1'b0;
    end else begin
      if (bin_due > 0) bin_due--;
      if (bin_due == 0) begin
        bin_held = 1'b1;
        bin_due  = -1;
      end
      if (bin_held) begin
        bin_checks++;
        if (u_dut.amb_pos_r != bin_pos_exp || u_dut.amb_neg_r != bin_neg_exp) begin
          fail($sformatf(
               "empty-bin test says pos %0b neg %0b, model %0b %0b",
               u_dut.amb_pos_r,
               u_dut.amb_neg_r,
               bin_pos_exp,
               bin_neg_exp
               ));
        end
      end

      if (cs_vld) begin
        int     n;
        int     c;
        longint a;
        longint b;
        longint c1;
        longint s1;
        longint c13;
        longint s13;
        longint term_re[4];
        longint term_im[4];
        n = int'(cs.sidx) % 16;
        c = int'(cs.chain);
        a = cs.en ? longint'(cs.x.re) : 0;
        b = cs.en ? longint'(cs.x.im) : 0;
        c1 = twiddle(n, 1'b0);
        s1 = twiddle(n, 1'b1);
        c13 = twiddle((13 * n) % 32, 1'b0);
        s13 = twiddle((13 * n) % 32, 1'b1);

        // Y0, Y15, Y6, Y9
        term_re = '{
            (a * c1 + b * s1) >>> 8,
            (a * c1 - b * s1) >>> 8,
            (a * c13 + b * s13) >>> 8,
            (a * c13 - b * s13) >>> 8
        };
        term_im = '{
            (b * c1 - a * s1) >>> 8,
            (b * c1 + a * s1) >>> 8,
            (b * c13 - a * s13) >>> 8,
            (b * c13 + a * s13) >>> 8
        };
        for (int k = 0; k < 4; k++) begin
          bin_y_re[c][k] = (n == 0 ? 0 : bin_y_re[c][k]) + term_re[k];
          bin_y_im[c][k] = (n == 0 ? 0 : bin_y_im[c][k]) + term_im[k];
        end

        if (n == 15 && cs.last) begin
          longint pe;
          longint me;
          pe = 0;
          me = 0;
          for (int ch = 0; ch < NUM_CHAINS; ch++) begin
            pe += bin_energy(ch, 0) + bin_energy(ch, 3);
            me += bin_energy(ch, 1) + bin_energy(ch, 2);
          end
          bin_pos_exp = pe < me;
          bin_neg_exp = pe > me;
          bin_pos_count += int'(bin_pos_exp);
          bin_neg_count += int'(bin_neg_exp);
          bin_held = 1'b0;
          bin_due  = BIN_LAT;
        end
      end
    end
  end

  // OUTPUT MONITOR
  always @(posedge clk) begin
    if (rst_n && out_vld) begin
      int s;
      s = int'(out_cs.sidx);
      if (s < MAX_S) begin
        y_re[s][out_cs.chain]   = int'(out_cs.x.re);
        y_im[s][out_cs.chain]   = int'(out_cs.x.im);
        y_seen[s][out_cs.chain] = 1'b1;
      end
      if (out_cs.first) last_first_out = s;
    end
    if (rst_n && load) begin
      load_sidx = int'(out_cs.sidx);
      load_count++;
      load_slot_seen = int'(load_slot);
    end
  end

  task automatic reset_dut();
    run = 1'b0;
    repeat (5) @(posedge clk);
    rst_n     <= 1'b0;
    r16_vld   <= 1'b0;
    r16       <= '0;
    trig_slot <= '0;
    cpc_vld   <= 1'b0;
    cpc       <= '0;
    cpc_slot  <= '0;
    cpc_idx   <= '0;
    ncorr_vld <= 1'b0;
    ncorr     <= '0;
    win_vld   <= 1'b0;
    win       <= '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    sidx = 0;
    load_count = 0;
    load_sidx = -1;
    for (int s = 0; s < MAX_S; s++) begin
      for (int c = 0; c < NUM_CHAINS; c++) y_seen[s][c] = 1'b0;
    end
    run = 1'b1;
  endtask

  // Derotation check over sample times from..to with the NCO model of the specification:
  // phase 0 at the load, then phase(s+1) = phase(s) + inc(s).
  task automatic check_rotation(int from, int to, int inc_before, int change_at, int inc_after,
                                string label, int step_at = -1, int step = 0, int inc_step = 0);
    longint phase;
    real worst;
    phase = 0;
    worst = 0.0;
    if (load_sidx < 0 || load_sidx > to || to >= MAX_S) begin
      fail($sformatf("%s: load at sample %0d outside the checked samples", label, load_sidx));
      return;
    end
    for (int s = load_sidx; s <= to; s++) begin
      if (s == step_at) phase = (phase + (longint'(step) <<< 8)) & (NCO_TURN - 1);
      if (s >= from) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          real ang;
          real er;
          real ei;
          real err;
          real mag;
          ang = -2.0 * PI * real'(phase >> 8) / 65536.0;
          er  = x_re[s][c] * $cos(ang) - x_im[s][c] * $sin(ang);
          ei  = x_re[s][c] * $sin(ang) + x_im[s][c] * $cos(ang);
          mag = $sqrt(real'(x_re[s][c]) ** 2 + real'(x_im[s][c]) ** 2);
          err = $sqrt((y_re[s][c] - er) ** 2 + (y_im[s][c] - ei) ** 2) / (mag + 1.0);
          if (!y_seen[s][c]) fail($sformatf("%s: no output for sample %0d", label, s));
          if (mag > 500.0 && err > worst) worst = err;
        end
      end
      phase = (phase + ((s >= change_at) ? inc_after : inc_before)
               + ((step_at >= 0 && s >= step_at) ? inc_step : 0)) & (NCO_TURN - 1);
    end
    if (worst > worst_rot_err) worst_rot_err = worst;
    if (worst > 1.0e-3) fail($sformatf("%s: derotation error %0.2e above 1e-3", label, worst));
  endtask

  // One coarse acquisition: STF at cfo_hz, R16 at qualification t+48, load check.
  task automatic coarse_case(real f, int slot, output int inc_seen);
    int t;
    int ideal;
    int err;
    reset_dut();
    cfo_hz = f;
    t = 40;
    trig_slot <= SLOT_W'(slot);
    while (sidx <= t + 48) @(posedge clk);
    // det pulses R16 seven clocks after the last beat of t+48
    repeat (6) @(posedge clk);
    r16_vld <= 1'b1;
    r16     <= r16_of(t);
    @(posedge clk);
    r16_vld <= 1'b0;
    wait_samples(40);
    inc_seen = int'(nco_inc);
    ideal = int'($floor(f / FS * NCO_TURN + 0.5));
    err = inc_seen - ideal;
    // the increment the R16 angle stands for, on the side of the true CFO
    begin
      real ang;
      int  from_r16;
      ang = $atan2(real'(r16.im), real'(r16.re)) / (2.0 * PI);
      if (f > 0.0 && ang < -0.25) ang += 1.0;
      if (f < 0.0 && ang > 0.25) ang -= 1.0;
      from_r16 = int'($floor(ang * 65536.0 * 16.0 + 0.5));
      if (inc_seen - from_r16 > 48 || from_r16 - inc_seen > 48) begin
        fail($sformatf("f=%0.0f: coarse increment %0d, R16 angle gives %0d", f, inc_seen, from_r16
             ));
      end
    end
    if (load_count != 1) fail($sformatf("f=%0.0f: %0d loads", f, load_count));
    if (load_slot_seen != slot) fail($sformatf("f=%0.0f: load slot %0d", f, load_slot_seen));
    if (load_sidx - (t + 48) > 24 || load_sidx <= t + 48) begin
      fail($sformatf("f=%0.0f: load at sample %0d, qualification %0d", f, load_sidx, t + 48));
    end
    if (real'(err) * FS / NCO_TURN > 1000.0 || real'(err) * FS / NCO_TURN < -1000.0) begin
      fail($sformatf("f=%0.0f: coarse increment %0d, ideal %0d", f, inc_seen, ideal));
    end
    $display("MEASURE coarse_err_hz_%0d %0.1f load_latency %0d", int'(f / 1000.0),
             real'(err) * FS / NCO_TURN, load_sidx - (t + 48));
    check_rotation(load_sidx, sidx - 8, inc_seen, MAX_S, inc_seen, $sformatf("f=%0.0f", f));
  endtask

  // Coarse acquisition in noise: only the side of the estimate is checked.
  task automatic coarse_side_case(real f, output real got);
    int t;
    reset_dut();
    cfo_hz = f;
    t = 40;
    while (sidx <= t + 48) @(posedge clk);
    repeat (6) @(posedge clk);
    r16_vld <= 1'b1;
    r16     <= r16_of(t);
    @(posedge clk);
    r16_vld <= 1'b0;
    wait_samples(30);
    got = real'(int'(nco_inc)) * FS / NCO_TURN;
    if (load_count != 1) fail($sformatf("6 dB, f=%0.0f: %0d loads", f, load_count));
  endtask

  // MAIN
  initial begin
    int inc;
    int coarse;
    int inc_old;
    real cfos[10] = '{
        0.0,
        200.0e3,
        -200.0e3,
        480.0e3,
        -560.0e3,
        600.0e3,
        -600.0e3,
        625.0e3,
        -625.0e3,
        650.0e3
    };

    errors = 0;
    worst_rot_err = 0.0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    noise_rms = 40.0;
    build_stf();
    cfg            = '0;
    cfg.fft_log2   = 4'd6;
    cfg.cp         = 8'd16;
    cfg.chain_mask = '1;
    cfg.stf_reps   = 5'd8;

    // coarse estimate, ambiguity and load time
    for (int i = 0; i < 10; i++) begin
      coarse_case(cfos[i], i % 2, inc);
    end
    coarse_case(-650.0e3, 1, inc);
    $display("MEASURE rot_err_max %0.2e", worst_rot_err);

    // ambiguity at 6 dB SNR per chain, near both edges
    begin
      int right;
      noise_rms = 1414.0;
      right = 0;
      for (int i = 0; i < 16; i++) begin
        real f;
        real got;
        f = (i % 2 == 0 ? 1.0 : -1.0) * (610.0e3 + 10.0e3 * (i % 4));
        coarse_side_case(f, got);
        if (got - f < 100.0e3 && f - got < 100.0e3) right++;
        else fail($sformatf("6 dB, f=%0.0f: coarse estimate %0.0f on the wrong side", f, got));
      end
      $display("MEASURE ambiguity_6db_right %0d of 16", right);
      noise_rms = 40.0;
    end

    // fine estimate, residual phases and commit (owner slot 1)
    coarse_case(150.0e3, 1, coarse);
    begin
      int phi;
      int r_ideal;
      int got_r;
      int tph_ideal;
      int target;
      int change_at;
      int sent_at;
      int wend0;
      int cph_seen;
      int cph_got;
      real cph_ideal;
      phi = 300;

      // training window 0 of the owner, from which the commit phase is counted
      @(posedge clk);
      wend0 = last_first_out;
      win_vld <= 1'b1;
      win <= '0;
      win.tag.slot <= 1'b1;
      win.tag.train <= 1'b1;
      win.wend <= SIDX_W'(wend0);
      @(posedge clk);
      win_vld <= 1'b0;

      r_ideal = (256 * phi + 32) >>> 6;
      // correlation at angle phi, twice
      for (int t = 0; t < 2; t++) begin
        @(posedge clk);
        cpc_vld  <= 1'b1;
        cpc_slot <= 1'b1;
        cpc_idx  <= NTRAIN_W'(t);
        cpc.re   <= CORR_W'(int'(3.0e6 * $cos(2.0 * PI * phi / 65536.0)));
        cpc.im   <= CORR_W'(int'(3.0e6 * $sin(2.0 * PI * phi / 65536.0)));
        @(posedge clk);
        cpc_vld <= 1'b0;
        fork
          begin
            bit seen;
            seen = 1'b0;
            for (int k = 0; k < 30 && !seen; k++) begin
              @(posedge clk);
              if (cfo_vld) begin
                seen = 1'b1;
                got_r = int'(cfo_inc) - coarse;
                tph_ideal = (t * (64 + 16) * r_ideal + 128) >>> 8;
                if (got_r - r_ideal > 8 || r_ideal - got_r > 8) begin
                  fail($sformatf("fine residual %0d, expected %0d", got_r, r_ideal));
                end
                if (!tph_vld || int'(tph_idx) != t) fail("residual phase event missing");
                if (int'(tph) - tph_ideal > 3 || tph_ideal - int'(tph) > 3) begin
                  fail($sformatf("residual phase %0d, expected %0d", tph, tph_ideal));
                end
              end
            end
            if (!seen) fail("no fine estimate");
          end
          wait_samples(10);
        join
      end
      $display("MEASURE fine_residual %0d expected %0d", got_r, r_ideal);

      // commit with sync's timing: in the clock after the end of output sample time q
      sent_at = last_first_out + 3;
      forever begin
        @(posedge clk);
        if (out_vld && out_cs.last && int'(out_cs.sidx) == sent_at) break;
      end
      @(posedge clk);
      cpc_vld  <= 1'b1;
      cpc_slot <= 1'b1;
      cpc_idx  <= 3'd7;
      cpc      <= '0;
      @(posedge clk);
      cpc_vld <= 1'b0;
      target = sent_at + 16;
      change_at = -1;
      cph_seen = 0;
      cph_got = 0;
      inc_old = int'(nco_inc);
      for (int k = 0; k < 120; k++) begin
        @(posedge clk);
        if (change_at < 0 && int'(nco_inc) != inc_old) change_at = int'(u_dut.in_sidx_r);
        if (cph_vld) begin
          cph_seen++;
          cph_got = int'(cph);
          if (cph_slot != 1'b1) fail("commit phase of the wrong slot");
        end
      end
      if (change_at != target)
        fail($sformatf("commit took effect at %0d, expected %0d", change_at, target));

      // the phase that r gathers from the centre of training window 0 to the commit sample
      cph_ideal = real'(got_r) * (real'(target - wend0) + 31.5) / 256.0;
      $display("MEASURE commit_phase %0d expected %0.1f angle LSB", cph_got, cph_ideal);
      if (cph_seen != 1) fail($sformatf("%0d commit phases for one commit", cph_seen));
      if (real'(cph_got) - cph_ideal > 1.0 || cph_ideal - real'(cph_got) > 1.0) begin
        fail($sformatf("commit phase %0d, expected %0.1f", cph_got, cph_ideal));
      end
      if (int'(nco_inc) != coarse + got_r) fail("committed increment differs from the estimate");
      check_rotation(load_sidx, sidx - 8, coarse, target, coarse + got_r, "commit");

      // pilot corrections: a foreign slot is dropped, the owner's applies at wend + 8
      inc_old = int'(nco_inc);
      @(posedge clk);
      ncorr_vld <= 1'b1;
      ncorr.slot <= 1'b0;
      ncorr.dinc <= 24'sd1000;
      ncorr.dphase <= 16'sd4000;
      @(posedge clk);
      ncorr_vld <= 1'b0;
      cpc_vld <= 1'b1;
      cpc_slot <= 1'b0;
      cpc_idx <= '0;
      cpc.re <= 24'sd1000000;
      cpc.im <= 24'sd0;
      @(posedge clk);
      cpc_vld <= 1'b0;
      wait_samples(12);
      if (int'(nco_inc) != inc_old) fail("correction of a foreign slot was taken");

      begin
        int q;
        int applied_at;
        int cfo_seen;
        // a window of slot 1 ends at q; the correction follows one clock after the window
        forever begin
          @(posedge clk);
          if (out_vld && out_cs.last) break;
        end
        q = int'(out_cs.sidx);
        @(posedge clk);
        @(posedge clk);
        win_vld <= 1'b1;
        win <= '0;
        win.tag.slot <= 1'b1;
        win.wend <= SIDX_W'(q);
        @(posedge clk);
        win_vld <= 1'b0;
        ncorr_vld <= 1'b1;
        ncorr.slot <= 1'b1;
        @(posedge clk);
        ncorr_vld <= 1'b0;
        applied_at = -1;
        cfo_seen   = 0;
        for (int k = 0; k < 80; k++) begin
          @(posedge clk);
          if (applied_at < 0 && int'(nco_inc) != inc_old) begin
            applied_at = int'(u_dut.in_sidx_r);
          end
          if (cfo_vld) begin
            cfo_seen++;
            if (int'(cfo_inc) != inc_old + 1000) fail("record increment after the correction");
          end
        end
        if (applied_at != q + 8) begin
          fail($sformatf("correction took effect at %0d, expected %0d", applied_at, q + 8));
        end
        if (cfo_seen != 1) fail($sformatf("%0d estimates for one correction", cfo_seen));
        if (int'(nco_inc) != inc_old + 1000) fail("correction of the owner slot was not taken");
        $display("MEASURE correction_sample wend+%0d", applied_at - q);
        check_rotation(load_sidx, sidx - 8, coarse, target, coarse + got_r, "correction", q + 8,
                       4000, 1000);
      end

      // a correction during a coarse load in progress is dropped, even with its target passed
      begin
        int cfo_seen;
        @(posedge clk);
        r16_vld <= 1'b1;
        r16 <= r16_of(40);
        trig_slot <= 1'b1;
        @(posedge clk);
        r16_vld <= 1'b0;
        ncorr_vld <= 1'b1;
        ncorr.slot <= 1'b1;
        @(posedge clk);
        ncorr_vld <= 1'b0;
        cfo_seen = 0;
        for (int k = 0; k < 80; k++) begin
          @(posedge clk);
          if (cfo_vld) cfo_seen++;
        end
        if (cfo_seen != 0) fail("correction taken while a load was in progress");
      end
    end

    // training events that meet an R16 on the shared vectoring CORDIC: in the same clock the
    // estimate comes one clock later than alone, an R16 one clock later leaves it on its clock
    begin
      int seen_at[3];
      int loads_before;
      for (int c = 0; c < 3; c++) begin
        wait_samples(40);
        loads_before = load_count;
        @(posedge clk);
        cpc_vld  <= 1'b1;
        cpc_slot <= 1'b1;
        cpc_idx  <= 3'd0;
        cpc.re   <= CORR_W'(3000000);
        cpc.im   <= CORR_W'(20000);
        if (c == 1) begin
          r16_vld   <= 1'b1;
          r16       <= r16_of(40);
          trig_slot <= 1'b1;
        end
        @(posedge clk);
        cpc_vld <= 1'b0;
        r16_vld <= 1'b0;
        if (c == 2) begin
          r16_vld   <= 1'b1;
          r16       <= r16_of(40);
          trig_slot <= 1'b1;
        end
        seen_at[c] = -1;
        for (int n = 2; n < 60; n++) begin
          @(posedge clk);
          r16_vld <= 1'b0;
          if (cfo_vld && seen_at[c] < 0) seen_at[c] = n;
        end
        if (c > 0 && load_count != loads_before + 1) fail("no load after the meeting R16");
      end
      $display(
          "MEASURE fine_estimate_clock alone %0d, R16 in the same clock %0d, R16 one clock later %0d",
          seen_at[0], seen_at[1], seen_at[2]);
      if (seen_at[0] < 0) fail("no fine estimate without an R16");
      // an estimate may be dropped by the load it meets, but never moved to another clock
      if (seen_at[1] >= 0 && seen_at[1] != seen_at[0] + 1)
        fail("estimate meeting an R16 off its clock");
      if (seen_at[2] >= 0 && seen_at[2] != seen_at[0]) fail("estimate before an R16 off its clock");
    end

    // noise alone, so that Pe and Me come close and the empty-bin decision goes either way
    begin
      real stf_re_kept[16];
      real stf_im_kept[16];
      stf_re_kept = stf_re;
      stf_im_kept = stf_im;
      foreach (stf_re[n]) begin
        stf_re[n] = 0.0;
        stf_im[n] = 0.0;
      end
      noise_rms = 4000.0;
      reset_dut();
      bin_pos_count = 0;
      bin_neg_count = 0;
      wait_samples(2048);
      $display("MEASURE empty_bin_noise positive %0d negative %0d", bin_pos_count, bin_neg_count);
      noise_rms = 40.0;
      stf_re = stf_re_kept;
      stf_im = stf_im_kept;
    end

    // reset in mid-traffic, then traffic in the first clock after reset
    repeat (6) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    wait_samples(5);
    if (nco_inc != '0) fail("reset left an increment");

    $display("MEASURE empty_bin_checks %0d", bin_checks);
    if (errors == 0) $display("RESULT PASS cfo");
    $finish;
  end

  initial begin
    #3us;
    $display("RESULT FAIL time-out");
    $finish;
  end

endmodule
