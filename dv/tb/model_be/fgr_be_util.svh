`ifndef FGR_BE_UTIL_SVH
`define FGR_BE_UTIL_SVH

class fgr_be_util;

  // FIXED POINT
  static function longint sat(longint value, int width);
    longint top = (longint'(1) <<< (width - 1)) - 1;
    if (value > top) return top;
    if (value < -top - 1) return -top - 1;
    return value;
  endfunction

  static function bit is_sat(longint value, int width);
    longint top = (longint'(1) <<< (width - 1)) - 1;
    return value > top || value < -top - 1;
  endfunction

  static function longint rnd(longint value, int shift);
    if (shift <= 0) return value <<< (-shift);
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  static function longint sign_extend(longint value, int width);
    longint mask = (longint'(1) <<< width) - 1;
    value = value & mask;
    if (value[width-1]) value = value - (longint'(1) <<< width);
    return value;
  endfunction

  // redundant sign bits of a 16-bit value
  static function int lead16(int value);
    int count = 0;
    int mag = value < 0 ? ~value : value;
    for (int bitpos = 14; bitpos >= 0; bitpos--) begin
      if (mag[bitpos]) break;
      count++;
    end
    return count;
  endfunction

  static function real gauss();
    real u1 = (real'($urandom % 1000000) + 0.5) / 1000000.0;
    real u2 = real'($urandom % 1000000) / 1000000.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.14159265358979323846 * u2);
  endfunction

  // UNIT VALUES
  static function void uv_to_cplx(fgr_pkg::fgr_uv_e code, output int re, output int im);
    case (code)
      fgr_pkg::UV_P1: begin re = 1;  im = 0;  end
      fgr_pkg::UV_M1: begin re = -1; im = 0;  end
      fgr_pkg::UV_PJ: begin re = 0;  im = 1;  end
      default:        begin re = 0;  im = -1; end
    endcase
  endfunction

  // GRAY PAM
  // Gray bits of one axis, sign first
  static function void axis_bits(int bits, bit negative, int m, ref bit out[$]);
    int gray = m ^ (m >> 1);
    out.push_back(negative);
    for (int j = bits - 2; j >= 0; j--) out.push_back(gray[j]);
  endfunction

  static function real qam_norm(fgr_pkg::fgr_mod_e mod);
    case (mod)
      fgr_pkg::MOD_BPSK:  return 1.0;
      fgr_pkg::MOD_QPSK:  return 1.0 / $sqrt(2.0);
      fgr_pkg::MOD_QAM16: return 1.0 / $sqrt(10.0);
      fgr_pkg::MOD_QAM64: return 1.0 / $sqrt(42.0);
      default:            return 1.0 / $sqrt(170.0);
    endcase
  endfunction

  static function int axis_bit_count(fgr_pkg::fgr_mod_e mod);
    return mod == fgr_pkg::MOD_BPSK ? 1 : fgr_pkg::bits_per_tone(mod) / 2;
  endfunction

  // FLOATING-POINT FFT
  // in place, inverse without 1/n
  static function void fft_real(int log2n, bit inverse, ref real re[], ref real im[]);
    int n = 1 << log2n;
    for (int i = 0, j = 0; i < n; i++) begin
      int bit_mask;
      if (i < j) begin
        real tr = re[i];
        real ti = im[i];
        re[i] = re[j];
        im[i] = im[j];
        re[j] = tr;
        im[j] = ti;
      end
      bit_mask = n >> 1;
      while (bit_mask > 0 && (j & bit_mask) != 0) begin
        j = j ^ bit_mask;
        bit_mask = bit_mask >> 1;
      end
      j = j | bit_mask;
    end
    for (int len = 2; len <= n; len = len << 1) begin
      real angle = (inverse ? 2.0 : -2.0) * 3.14159265358979323846 / len;
      for (int start = 0; start < n; start += len) begin
        for (int i = 0; i < len / 2; i++) begin
          real wr = $cos(angle * i);
          real wi = $sin(angle * i);
          int a = start + i;
          int b = start + i + len / 2;
          real br = re[b] * wr - im[b] * wi;
          real bi = re[b] * wi + im[b] * wr;
          re[b] = re[a] - br;
          im[b] = im[a] - bi;
          re[a] = re[a] + br;
          im[a] = im[a] + bi;
        end
      end
    end
  endfunction

endclass

`endif
