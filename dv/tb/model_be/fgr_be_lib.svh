`ifndef FGR_BE_LIB_SVH
`define FGR_BE_LIB_SVH

class fgr_be_lib;

  static function int bitlen(longint value);
    int count = 0;
    if (value < 0) value = -value - 1;
    while (value > 0) begin
      value = value >> 1;
      count++;
    end
    return count;
  endfunction

  // DIVIDER
  // saturated to qw bits
  static function longint div(longint num, longint den, int frac, int qw);
    longint mag = num < 0 ? -num : num;
    longint top = (longint'(1) <<< (qw - 1)) - 1;
    longint quot;
    if (den < 1) den = 1;
    quot = big_div(mag, frac, den);
    if (quot > top) quot = top;
    return num < 0 ? -quot : quot;
  endfunction

  // long division, no overflow
  static function longint big_div(longint mag, int frac, longint den);
    longint quot = mag / den;
    longint rem = mag % den;
    for (int j = 0; j < frac; j++) begin
      if (quot > (longint'(1) <<< 62)) return longint'(1) <<< 62;
      quot = quot * 2;
      rem = rem * 2;
      if (rem >= den) begin
        quot = quot + 1;
        rem = rem - den;
      end
    end
    return quot;
  endfunction

  // RECIPROCAL
  // leading one of a positive value
  static function int log2_floor(longint value);
    int position = -1;
    while (value > 0) begin
      value = value >> 1;
      position++;
    end
    return position;
  endfunction

  // top 18 bits of a positive value, leading one at bit 17
  static function longint mantissa18(longint value, int position);
    return position >= 17 ? value >> (position - 17) : value << (17 - position);
  endfunction

  // mantissa and exponent, 1/d about mant * 2^-(shift + 18)
  static function void recip(longint den, longint den_min, output longint mant, output int shift,
                             output bit zero);
    longint d = den > den_min ? den : den_min;
    longint norm;
    longint seed;
    longint error;
    longint correction;
    int     index;
    zero = d == 0;
    if (zero) d = 1;
    shift = log2_floor(d);
    norm = mantissa18(d, shift);
    index = int'((norm >> 10) % 128);
    seed = ((longint'(1) <<< 21) / longint'(257 + 2 * index) + 1) >> 1;
    error = ((longint'(1) <<< 29) - norm * seed) >>> 5;
    correction = seed * error;
    mant = (seed <<< 6) + ((correction + (longint'(1) <<< 17)) >>> 18);
  endfunction

  // saturating quotient num * 2^frac / d from the reciprocal of d
  static function longint recip_mul(longint num, longint mant, int shift, int frac, int qw,
                                    output bit sat);
    longint top = (longint'(1) <<< (qw - 1)) - 1;
    longint mag = num < 0 ? -num : num;
    longint product;
    longint quot;
    int     lead;
    int     right;
    sat = 1'b0;
    if (mag == 0) return 0;
    lead = log2_floor(mag);
    right = 35 - frac + shift - lead;
    product = mantissa18(mag, lead) * mant;
    if (right < 1) quot = top + 1;
    else if (right > 36) quot = 0;
    else quot = (product + (longint'(1) <<< (right - 1))) >> right;
    if (quot > top) begin
      quot = top;
      sat = 1'b1;
    end
    return num < 0 ? -quot : quot;
  endfunction

  // quotient through the reciprocal
  static function longint recip_div(longint num, longint den, longint den_min, int frac, int qw);
    longint mant;
    int     shift;
    bit     zero;
    bit     sat;
    recip(den, den_min, mant, shift, zero);
    return recip_mul(num, mant, shift, frac, qw, sat);
  endfunction

  // CORDIC ROTATION
  // DATA_W 18, ANGLE_W 16, ITER 14
  static function void rotate(longint x_in, longint y_in, int z_in, output longint xo,
                              output longint yo);
    localparam int ZW = 20;
    localparam longint QUARTER = longint'(1) <<< (ZW - 2);
    localparam longint KINV = 79594;
    longint atan_table[14] = '{131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326,
                               163, 81, 41, 20};
    longint x = fgr_be_util::sign_extend(x_in, 18) <<< 4;
    longint y = fgr_be_util::sign_extend(y_in, 18) <<< 4;
    longint z = fgr_be_util::sign_extend(longint'(z_in) <<< 4, ZW);
    longint tmp;
    logic [1:0] top = 2'((z_in >> 14) & 3);

    // quarter turns
    if (top == 2'b01) begin
      tmp = x;
      x = -y;
      y = tmp;
      z = fgr_be_util::sign_extend(z - QUARTER, ZW);
    end else if (top == 2'b10) begin
      tmp = x;
      x = y;
      y = -tmp;
      z = fgr_be_util::sign_extend(z + QUARTER, ZW);
    end

    // micro-rotations
    for (int i = 0; i < 14; i++) begin
      longint xs = x >>> i;
      longint ys = y >>> i;
      if (z >= 0) begin
        x = x - ys;
        y = y + xs;
        z = fgr_be_util::sign_extend(z - atan_table[i], ZW);
      end else begin
        x = x + ys;
        y = y - xs;
        z = fgr_be_util::sign_extend(z + atan_table[i], ZW);
      end
    end

    // gain and output rounding
    xo = fgr_be_util::sat((x * KINV + (longint'(1) <<< 20)) >>> 21, 18);
    yo = fgr_be_util::sat((y * KINV + (longint'(1) <<< 20)) >>> 21, 18);
  endfunction

  // CORDIC VECTORING
  // angle only, ANGLE_W 16
  static function int vector_angle(longint x_in, longint y_in, int data_w, int iter);
    localparam int ZW = 20;
    localparam longint QUARTER = longint'(1) <<< (ZW - 2);
    longint atan_table[16] = '{131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326,
                               163, 81, 41, 20, 10, 5};
    longint x = fgr_be_util::sign_extend(x_in, data_w) <<< 4;
    longint y = fgr_be_util::sign_extend(y_in, data_w) <<< 4;
    longint z = 0;
    longint tmp;

    // quarter turns
    if (x < 0 && y >= 0) begin
      tmp = x;
      x = y;
      y = -tmp;
      z = QUARTER;
    end else if (x < 0) begin
      tmp = x;
      x = -y;
      y = tmp;
      z = -QUARTER;
    end

    // micro-rotations
    for (int i = 0; i < iter; i++) begin
      longint xs = x >>> i;
      longint ys = y >>> i;
      if (y < 0) begin
        x = x - ys;
        y = y + xs;
        z = fgr_be_util::sign_extend(z - atan_table[i], ZW);
      end else begin
        x = x + ys;
        y = y - xs;
        z = fgr_be_util::sign_extend(z + atan_table[i], ZW);
      end
    end
    z = (z + 8) >>> 4;
    return int'(z & longint'(16'hFFFF));
  endfunction

endclass

`endif
