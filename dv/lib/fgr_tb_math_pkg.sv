// Complex arithmetic and random helpers shared by the estimation and equalizer testbenches.
package fgr_tb_math_pkg;
  import fgr_pkg::*;

  localparam real PI = 3.14159265358979323846;

  typedef struct {
    real re;
    real im;
  } cx_t;

  function automatic cx_t cx(real re, real im);
    cx_t r;
    r.re = re;
    r.im = im;
    return r;
  endfunction
  function automatic cx_t cadd(cx_t a, cx_t b);
    return cx(a.re + b.re, a.im + b.im);
  endfunction
  function automatic cx_t cmul(cx_t a, cx_t b);
    return cx(a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re);
  endfunction
  function automatic cx_t cconj(cx_t a);
    return cx(a.re, -a.im);
  endfunction
  function automatic cx_t cscale(cx_t a, real s);
    return cx(a.re * s, a.im * s);
  endfunction
  function automatic cx_t uv(fgr_uv_e code);
    case (code)
      UV_P1:   return cx(1, 0);
      UV_M1:   return cx(-1, 0);
      UV_PJ:   return cx(0, 1);
      default: return cx(0, -1);
    endcase
  endfunction
  function automatic real gauss();
    real u1, u2;
    u1 = ($urandom_range(1, 1000000)) / 1000001.0;
    u2 = ($urandom_range(0, 1000000)) / 1000001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

endpackage
