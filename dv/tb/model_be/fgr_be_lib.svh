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
