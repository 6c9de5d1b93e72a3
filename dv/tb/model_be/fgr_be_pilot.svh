`ifndef FGR_BE_PILOT_SVH
`define FGR_BE_PILOT_SVH

class fgr_be_pilot;

  typedef fgr_be_est::cplx_t cplx_t;

  fgr_pkg::fgr_tmap_t  tmap[512];
  int                  n;
  int                  theta[$];
  int                  signed_tone[$];

  function new();
  endfunction

  function void start(fgr_pkg::fgr_tmap_t tmap_in[512], int log2n);
    tmap = tmap_in;
    n = 1 << log2n;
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

  // phase, and slope in 1/16 angle LSB per tone
  function void finish_symbol(output longint phase, output longint slope);
    longint s1 = longint'(theta.size());
    longint sk = 0;
    longint skk = 0;
    longint sd = 0;
    longint skd = 0;
    longint det;
    longint num_slope;
    longint num_phase;
    longint mant;
    longint recip;
    longint common;
    int     len;
    phase = 0;
    slope = 0;
    if (s1 == 0) return;

    // sums over the pilots relative to the first
    foreach (theta[p]) begin
      longint d = p == 0 ? 0 : fgr_be_util::sign_extend(longint'(theta[p]) - longint'(theta[0]), 16);
      longint k = longint'(signed_tone[p]);
      sk += k;
      skk += k * k;
      sd += d;
      skd += k * d;
    end
    det = s1 * skk - sk * sk;
    num_slope = s1 * skd - sk * sd;
    num_phase = skk * sd - sk * skd;
    if (det == 0) begin
      phase = fgr_be_util::sign_extend(longint'(theta[0]), 16);
      return;
    end

    // reciprocal of the normalized determinant
    len = fgr_be_lib::bitlen(det);
    mant = len >= 16 ? det >> (len - 16) : det << (16 - len);
    recip = fgr_be_lib::div(1, mant, 26, 13);
    slope = fgr_be_util::sat((num_slope * recip + (longint'(1) <<< (len + 5))) >>> (len + 6), 16);
    if (slope < -32767) slope = -32767;
    common = (num_phase * recip + (longint'(1) <<< (len + 9))) >>> (len + 10);
    phase = fgr_be_util::sign_extend(longint'(theta[0]) + common, 16);
  endfunction

endclass

`endif
