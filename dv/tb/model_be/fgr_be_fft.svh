`ifndef FGR_BE_FFT_SVH
`define FGR_BE_FFT_SVH

class fgr_be_fft;

  int      fft_log2_max;
  longint  rom_cos[128];
  longint  rom_sin[128];
  int      sat_events;     // saturations of the last transform

  function new(int fft_log2_max_in);
    fft_log2_max = fft_log2_max_in;
    for (int r = 0; r < 128; r++) begin
      rom_cos[r] = longint'($floor(16384.0 * $cos(2.0 * 3.14159265358979323846 * r / 512.0) + 0.5));
      rom_sin[r] = longint'($floor(16384.0 * $sin(2.0 * 3.14159265358979323846 * r / 512.0) + 0.5));
    end
  endfunction

  static function int bitlen(longint value);
    int count = 0;
    while (value > 0) begin
      value = value >> 1;
      count++;
    end
    return count;
  endfunction

  static function int bitrev(int value, int width);
    int result = 0;
    for (int j = 0; j < width; j++) result[width-1-j] = value[j];
    return result;
  endfunction

  // TWIDDLE W_512^index
  function void twiddle(int index, output longint wr, output longint wi);
    int quadrant = (index >> 7) & 3;
    longint tmp;
    wr = rom_cos[index & 127];
    wi = -rom_sin[index & 127];
    repeat (quadrant) begin
      tmp = wr;
      wr = wi;
      wi = -tmp;
    end
  endfunction

  // one chain's window, natural order in and out
  function void transform(int m, int lead, input int xre[512], input int xim[512],
                          ref int yre[512], ref int yim[512], output int exponent);
    int      n = 1 << m;
    longint  are[512];
    longint  aim[512];
    longint  bre[512];
    longint  bim[512];
    longint  energy = 0;
    int      bits;
    int      shift;
    sat_events = 0;

    // INPUT NORMALIZATION AND ENERGY
    for (int i = 0; i < n; i++) begin
      longint sr = longint'(xre[i]) <<< lead;
      longint si = longint'(xim[i]) <<< lead;
      if (fgr_be_util::is_sat(sr, 16) || fgr_be_util::is_sat(si, 16)) sat_events++;
      are[i] = fgr_be_util::sat(sr, 16);
      aim[i] = fgr_be_util::sat(si, 16);
      energy += are[i] * are[i] + aim[i] * aim[i];
    end
    bits = energy == 0 ? 0 : bitlen(energy) + m;
    shift = (bits + 1) / 2 - 15;
    if (shift < 0) shift = 0;

    // STAGES
    for (int d = m - 1; d >= 0; d--) begin
      int span = 1 << d;
      int width = 17 + fft_log2_max - d;
      for (int base = 0; base < n; base += 2 * span) begin
        for (int i = 0; i < span; i++) begin
          bre[base+i] = are[base+i] + are[base+span+i];
          bim[base+i] = aim[base+i] + aim[base+span+i];
          bre[base+span+i] = are[base+i] - are[base+span+i];
          bim[base+span+i] = aim[base+i] - aim[base+span+i];
        end
      end
      for (int o = 0; o < n; o++) begin
        are[o] = bre[o];
        aim[o] = bim[o];
      end

      // trivial rotation after an odd stage
      if (d % 2 == 1) begin
        for (int o = 0; o < n; o++) begin
          if (o[d] && o[d-1]) begin
            longint tmp = are[o];
            are[o] = aim[o];
            aim[o] = -tmp;
          end
        end
      end

      // twiddle after an even stage
      if (d % 2 == 0 && d >= 2) begin
        for (int o = 0; o < n; o++) begin
          int q = o & (span - 1);
          int index;
          longint wr;
          longint wi;
          longint pr;
          longint pi;
          if (d == m - 1) index = q * int'(o[d]) * (1 << (8 - d));
          else index = q * (int'(o[d+1]) + 2 * int'(o[d])) * (1 << (7 - d));
          twiddle(index, wr, wi);
          pr = fgr_be_util::rnd(are[o] * wr - aim[o] * wi, 14);
          pi = fgr_be_util::rnd(are[o] * wi + aim[o] * wr, 14);
          if (fgr_be_util::is_sat(pr, width) || fgr_be_util::is_sat(pi, width)) sat_events++;
          are[o] = fgr_be_util::sat(pr, width);
          aim[o] = fgr_be_util::sat(pi, width);
        end
      end
    end

    // OUTPUT MANTISSA, BIT-REVERSED POSITIONS
    for (int o = 0; o < n; o++) begin
      int k = bitrev(o, m);
      longint zr = fgr_be_util::rnd(are[o], shift);
      longint zi = fgr_be_util::rnd(aim[o], shift);
      if (fgr_be_util::is_sat(zr, 16) || fgr_be_util::is_sat(zi, 16)) sat_events++;
      yre[k] = int'(fgr_be_util::sat(zr, 16));
      yim[k] = int'(fgr_be_util::sat(zi, 16));
    end
    exponent = shift - lead;
  endfunction

endclass

`endif
