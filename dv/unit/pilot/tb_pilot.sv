// Pilot phase and slope test against a bit-exact model and the true phase ramp.
module tb_pilot
  import fgr_pkg::*;
#(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9
);

  localparam int SYMBOLS = 3000;
  localparam int LATENCY_LIMIT = 24;
  localparam int GAPLESS_SYMBOLS = 300;
  localparam int ITER = 13;
  localparam real PI = 3.14159265358979323846;

  logic i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  logic          rst_n;
  fgr_cfg_t      cfg;
  logic          pil_vld;
  fgr_pil_t      pil;
  logic          pc_vld;
  fgr_pcorr_t    pc;
  logic          ncorr_vld;
  fgr_nco_corr_t ncorr;
  logic          slip_vld;
  fgr_slip_t     slip;

  fgr_pilot #(
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_plan_vld (1'b0),
      .i_plan     ('0),
      .i_pil_vld  (pil_vld),
      .i_pil      (pil),
      .o_pc_vld   (pc_vld),
      .o_pc       (pc),
      .o_ncorr_vld(ncorr_vld),
      .o_ncorr    (ncorr),
      .o_slip_vld (slip_vld),
      .o_slip     (slip)
  );

  // MODEL
  longint atan_steps[ITER];

  function automatic longint wrap(longint value, int bits);
    longint m;
    m = value & ((64'sd1 <<< bits) - 1);
    return (m >= (64'sd1 <<< (bits - 1))) ? m - (64'sd1 <<< bits) : m;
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

  function automatic void model(input longint tones[$], input longint re[$], input longint im[$],
                                output longint phase, output longint slope);
    longint theta0;
    wide_t  count;
    wide_t  sum_k;
    wide_t  sum_kk;
    wide_t  sum_d;
    wide_t  sum_kd;
    wide_t  den;
    wide_t  num_slope;
    wide_t  num_phase;
    wide_t  recip;
    wide_t  mant;
    wide_t  value;
    int     len;
    count  = 0;
    sum_k  = 0;
    sum_kk = 0;
    sum_d  = 0;
    sum_kd = 0;
    theta0 = 0;
    foreach (tones[p]) begin
      longint theta;
      longint d;
      theta = cordic_angle(re[p], im[p]);
      if (p == 0) theta0 = theta;
      d = (p == 0) ? 0 : wrap(theta - theta0, 16);
      count += 1;
      sum_k += tones[p];
      sum_kk += tones[p] * tones[p];
      sum_d += d;
      sum_kd += tones[p] * d;
    end
    den = count * sum_kk - sum_k * sum_k;
    num_slope = count * sum_kd - sum_k * sum_d;
    num_phase = sum_kk * sum_d - sum_k * sum_kd;
    if (den == 0) begin
      phase = theta0;
      slope = 0;
      return;
    end
    len = 0;
    for (int i = 0; i < 100; i++) begin
      if (den >= (wide_t'(1) <<< i)) len = i + 1;
    end
    mant  = (len >= 16) ? den >>> (len - 16) : den <<< (16 - len);
    recip = (wide_t'(1) <<< 26) / mant;
    value = round_shift(num_slope * recip, len + 6);
    slope = (value > 32767) ? 32767 : (value < -32767) ? -32767 : longint'(value);
    value = round_shift(num_phase * recip, len + 10);
    phase = wrap(theta0 + longint'(value[63:0]), 16);
  endfunction

  // SCOREBOARD
  typedef struct {
    longint phase;
    longint slope;
    real    true_phase;
    real    true_slope;
    bit     clean;
    int     last_cycle;
  } expect_t;

  expect_t expected      [$];
  int      cycle;
  int      errors;
  int      checks;
  int      latency_max;
  real     phase_err_max;
  real     slope_err_max;

  always @(posedge i_clk) cycle <= cycle + 1;

  always @(posedge i_clk) begin
    if (rst_n && pc_vld) begin
      expect_t e;
      real     diff;
      checks++;
      if (expected.size() == 0) begin
        errors++;
        $display("pilot: correction with no symbol");
      end else begin
        e = expected.pop_front();
        if (cycle - e.last_cycle > latency_max) latency_max = cycle - e.last_cycle;
        if (longint'(pc.phase) != e.phase || longint'(pc.slope) != e.slope) begin
          errors++;
          if (errors < 10) begin
            $display("pilot: got phase %0d slope %0d expected %0d %0d", pc.phase, pc.slope,
                     e.phase, e.slope);
          end
        end
        if (e.clean) begin
          diff = real'(pc.phase) - e.true_phase;
          while (diff > 32768.0) diff -= 65536.0;
          while (diff < -32768.0) diff += 65536.0;
          if (diff < 0.0) diff = -diff;
          if (diff > phase_err_max) phase_err_max = diff;
          diff = real'(pc.slope) - e.true_slope;
          if (diff < 0.0) diff = -diff;
          if (diff > slope_err_max) slope_err_max = diff;
        end
      end
    end
    if (rst_n && (ncorr_vld || slip_vld)) begin
      errors++;
      $display("pilot: loop output while the loop is not built");
    end
  end

  // STIMULUS
  task automatic send_symbol(int log2, bit cut_by_reset, bit gapless);
    int      fft_size;
    int      count;
    longint  tones    [$];
    longint  re       [$];
    longint  im       [$];
    longint  lower    [$];
    real     phase;
    real     slope;
    real     amp;
    real     angle;
    int      noise;
    expect_t e;
    fft_size = 1 << log2;
    cfg.fft_log2 = 4'(log2);
    // pilot pairs in ascending k, tone k before N-k, sometimes one tone of a pair
    count = gapless ? 1 : $urandom_range(1, 8);
    for (int i = 0; i < count; i++) begin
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
    phase = (real'($urandom_range(65535)) / 65536.0 - 0.5) * 2.0 * PI;
    slope = (real'($urandom_range(2000)) / 1000.0 - 1.0) * PI / 3.0 / real'(fft_size / 2);
    amp   = 4096.0 + real'($urandom_range(6000));
    noise = ($urandom_range(1) == 0) ? 0 : 40;
    foreach (tones[p]) begin
      angle = phase + slope * real'(tones[p]);
      re.push_back(longint'($rtoi(amp * $cos(angle) + 16384.5)) - 16384 + longint'($urandom_range(
                   2 * noise)) - noise);
      im.push_back(longint'($rtoi(amp * $sin(angle) + 16384.5)) - 16384 + longint'($urandom_range(
                   2 * noise)) - noise);
    end
    model(tones, re, im, e.phase, e.slope);
    e.true_phase = phase / (2.0 * PI) * 65536.0;
    e.true_slope = slope / (2.0 * PI) * 65536.0 * 16.0;
    e.clean = noise == 0 && tones.size() >= 4;
    foreach (tones[p]) begin
      pil_vld   = 1'b1;
      pil.slot  = 1'($urandom_range(1));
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
      if (!gapless) begin
        repeat ($urandom_range(2)) @(posedge i_clk);
        #1;
      end
    end
  endtask

  initial begin
    int  seed;
    real gain;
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
    latency_max = 0;
    phase_err_max = 0.0;
    slope_err_max = 0.0;
    cfg = '0;
    cfg.fft_log2 = 4'(FFT_LOG2_MAX);
    pil_vld = 1'b0;
    pil = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge i_clk);
    #1;
    rst_n = 1'b1;
    for (int s = 0; s < SYMBOLS; s++) begin
      bit cut;
      cut = (s % 1000) == 500;
      if (cut) begin
        // let the symbols in flight finish, then cut one with a reset
        repeat (40) @(posedge i_clk);
        #1;
      end
      send_symbol($urandom_range(6, FFT_LOG2_MAX), cut, 1'b0);
      repeat ((s % 7 == 0) ? 1 : $urandom_range(2, 40)) @(posedge i_clk);
      #1;
    end
    // one- and two-pilot symbols with no clock between them
    for (int s = 0; s < GAPLESS_SYMBOLS; s++) begin
      send_symbol($urandom_range(6, FFT_LOG2_MAX), 1'b0, 1'b1);
    end
    repeat (60) @(posedge i_clk);
    if (expected.size() != 0) begin
      errors++;
      $display("pilot: %0d corrections missing", expected.size());
    end
    $display("MEASURE pilot_latency_max %0d clocks", latency_max);
    $display("MEASURE pilot_phase_err_max %0.2f angle LSB, noise-free, 4 or more pilots",
             phase_err_max);
    $display("MEASURE pilot_slope_err_max %0.2f of 1/16 angle LSB per tone", slope_err_max);
    if (errors == 0 && checks > SYMBOLS + GAPLESS_SYMBOLS - 10 && latency_max <= LATENCY_LIMIT) begin
      $display("RESULT PASS %0d symbols bit-exact", checks);
    end else begin
      $display("RESULT FAIL %0d mismatches in %0d symbols, latency %0d", errors, checks,
               latency_max);
    end
    $finish;
  end

endmodule
