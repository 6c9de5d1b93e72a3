`ifndef FGR_BE_DEMAP_SVH
`define FGR_BE_DEMAP_SVH

class fgr_be_demap;

  typedef fgr_be_est::cplx_t cplx_t;

  longint  err_sum;
  longint  tone_count;

  function new();
  endfunction

  function void start();
    err_sum = 0;
    tone_count = 0;
  endfunction

  // CONSTELLATION CONSTANTS
  static function real unit(fgr_pkg::fgr_mod_e mod);
    case (mod)
      fgr_pkg::MOD_BPSK:  return 1.0;
      fgr_pkg::MOD_QPSK:  return 1.0 / $sqrt(2.0);
      fgr_pkg::MOD_QAM16: return 1.0 / $sqrt(10.0);
      fgr_pkg::MOD_QAM64: return 1.0 / $sqrt(42.0);
      default:            return 1.0 / $sqrt(170.0);
    endcase
  endfunction

  static function longint amplitude(fgr_pkg::fgr_mod_e mod);
    return longint'($floor(unit(mod) * 32768.0 + 0.5));
  endfunction

  static function longint threshold(fgr_pkg::fgr_mod_e mod, int k);
    return longint'($floor(real'(1 << k) * unit(mod) * 8192.0 + 0.5));
  endfunction

  static function longint level(fgr_pkg::fgr_mod_e mod, int i);
    return longint'($floor(real'(2 * i + 1) * unit(mod) * 8192.0 + 0.5));
  endfunction

  // metrics of one axis
  static function void metrics(fgr_pkg::fgr_mod_e mod, int bits, longint x, ref longint out[$]);
    longint metric = x;
    out.push_back(metric);
    for (int j = 1; j < bits; j++) begin
      if (j == 1) metric = threshold(mod, bits - 1) - (x < 0 ? -x : x);
      else metric = (metric < 0 ? -metric : metric) - threshold(mod, bits - j);
      out.push_back(fgr_be_util::sign_extend(metric, 18));
    end
  endfunction

  // slice from the metric signs
  static function longint slice(fgr_pkg::fgr_mod_e mod, longint list[$]);
    int gray = 0;
    int index = 0;
    for (int j = 1; j < list.size(); j++) gray = (gray << 1) | (list[j] < 0 ? 1 : 0);
    for (int mask = gray; mask != 0; mask = mask >> 1) index = index ^ mask;
    return list[0] < 0 ? -level(mod, index) : level(mod, index);
  endfunction

  // LLRS AND ERROR OF ONE TONE
  function void tone(fgr_pkg::fgr_mod_e mod, cplx_t x, longint scale, output int llr[8]);
    int      bits = fgr_be_util::axis_bit_count(mod);
    longint  weight = (scale * amplitude(mod) + (longint'(1) <<< 14)) >> 15;
    longint  metric_i[$];
    longint  metric_q[$];
    longint  all[$];
    longint  slice_re;
    longint  slice_im = 0;
    longint  error;
    metrics(mod, bits, x.re, metric_i);
    all = metric_i;
    slice_re = slice(mod, metric_i);
    if (mod != fgr_pkg::MOD_BPSK) begin
      metrics(mod, bits, x.im, metric_q);
      all = {metric_i, metric_q};
      slice_im = slice(mod, metric_q);
    end
    for (int j = 0; j < 8; j++) begin
      longint value = 0;
      if (j < all.size()) begin
        value = (all[j] * weight + (longint'(1) <<< 20)) >>> 21;
        if (value > 31) value = 31;
        if (value < -31) value = -31;
      end
      llr[j] = int'(value);
    end

    // decision-directed error in u4.16
    error = ((x.re - slice_re) * (x.re - slice_re) + (x.im - slice_im) * (x.im - slice_im)) >> 10;
    if (error > (longint'(1) <<< 20) - 1) error = (longint'(1) <<< 20) - 1;
    err_sum += error;
    tone_count++;
  endfunction

  function logic [15:0] evm();
    longint mean = tone_count == 0 ? 0 : err_sum / tone_count;
    return 16'(mean > 65535 ? 65535 : mean);
  endfunction

endclass

`endif
