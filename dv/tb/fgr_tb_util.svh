// FLOATING-POINT HELPERS
class fgr_math;
  localparam real PI = 3.14159265358979323846;

  // In-place radix-2 transform, inverse when sign is +1, unscaled.
  static function void fft(ref real re[], ref real im[], input int n, input int sign);
    int  j, len, half;
    real ang, tr, ti, ur, ui, cr, ci, t;
    j = 0;
    for (int i = 1; i < n; i++) begin
      int bit_mask;
      bit_mask = n >> 1;
      while ((j & bit_mask) != 0) begin
        j = j ^ bit_mask;
        bit_mask = bit_mask >> 1;
      end
      j = j | bit_mask;
      if (i < j) begin
        t = re[i]; re[i] = re[j]; re[j] = t;
        t = im[i]; im[i] = im[j]; im[j] = t;
      end
    end
    len = 2;
    while (len <= n) begin
      half = len / 2;
      ang  = sign * 2.0 * PI / len;
      for (int s = 0; s < n; s += len) begin
        for (int k = 0; k < half; k++) begin
          cr = $cos(ang * k);
          ci = $sin(ang * k);
          ur = re[s+k];
          ui = im[s+k];
          tr = re[s+k+half] * cr - im[s+k+half] * ci;
          ti = re[s+k+half] * ci + im[s+k+half] * cr;
          re[s+k]      = ur + tr;
          im[s+k]      = ui + ti;
          re[s+k+half] = ur - tr;
          im[s+k+half] = ui - ti;
        end
      end
      len = len * 2;
    end
  endfunction

  static function real db10(real x);
    if (x <= 0.0) return -400.0;
    return 10.0 * $log10(x);
  endfunction

  // Round half away from zero, as a converter does.
  static function int round_int(real x);
    if (x >= 0.0) return int'($floor(x + 0.5));
    return -int'($floor(-x + 0.5));
  endfunction

  static function int sat(int x, int lo, int hi);
    if (x < lo) return lo;
    if (x > hi) return hi;
    return x;
  endfunction
endclass

// RANDOM NUMBERS
// A private generator keeps every scene reproducible from +seed alone,
// independent of the simulator's own random streams.
class fgr_rng;
  longint unsigned state;
  bit              have_spare;
  real             spare;

  function new(longint unsigned seed);
    state      = seed ^ 64'h5DEECE66D2B1A9F3;
    have_spare = 0;
    void'(next());
  endfunction

  function longint unsigned next();
    longint unsigned z;
    state += 64'h9E3779B97F4A7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
    z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
    return z ^ (z >> 31);
  endfunction

  function int range(int lo, int hi);
    longint unsigned span;
    span = longint'(hi) - longint'(lo) + 1;
    return lo + int'(next() % span);
  endfunction

  function real uniform();
    return real'(next() >> 11) / 9007199254740992.0;
  endfunction

  function bit chance(real p);
    return uniform() < p;
  endfunction

  function real gauss();
    real u1, u2, r;
    if (have_spare) begin
      have_spare = 0;
      return spare;
    end
    u1 = uniform();
    u2 = uniform();
    if (u1 < 1.0e-300) u1 = 1.0e-300;
    r = $sqrt(-2.0 * $ln(u1));
    spare = r * $sin(2.0 * fgr_math::PI * u2);
    have_spare = 1;
    return r * $cos(2.0 * fgr_math::PI * u2);
  endfunction
endclass
