class fgr_model_cordic;
  static int atan_tab[14] = '{131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163,
                              81, 41, 20};
  localparam longint KINV = 79594;
  localparam longint Q    = 1 << 18;

  static function longint wrap(longint value, int width);
    longint v;
    v = value & ((longint'(1) << width) - 1);
    return (v >= (longint'(1) << (width - 1))) ? v - (longint'(1) << width) : v;
  endfunction

  static function longint sat18(longint value);
    return (value > 131071) ? 131071 : (value < -131072) ? -131072 : value;
  endfunction

  // Micro-rotations and gain, shared by both modes.
  static function void iterate(bit vector, ref longint x, ref longint y, ref longint z);
    for (int i = 0; i < 14; i++) begin
      longint xs, ys;
      bit     up;
      xs = x >>> i;
      ys = y >>> i;
      up = vector ? (y < 0) : (z >= 0);
      if (up) begin
        x = x - ys;
        y = y + xs;
        z = wrap(z - longint'(atan_tab[i]), 20);
      end else begin
        x = x + ys;
        y = y - xs;
        z = wrap(z + longint'(atan_tab[i]), 20);
      end
    end
  endfunction

  // Turns (x_in, y_in) by +z_in, full turn 2^16.
  static function void rotate(int x_in, int y_in, int z_in, output int x_out, output int y_out);
    longint x, y, z, t;
    logic [15:0] zb;
    zb = 16'(z_in);
    x  = longint'(x_in) <<< 4;
    y  = longint'(y_in) <<< 4;
    z  = wrap(longint'($signed(zb)) <<< 4, 20);
    if (zb[15:14] == 2'b01) begin
      t = x; x = -y; y = t; z = z - Q;
    end else if (zb[15:14] == 2'b10) begin
      t = x; x = y; y = -t; z = z + Q;
    end
    iterate(0, x, y, z);
    x_out = int'(sat18((x * KINV + (longint'(1) << 20)) >>> 21));
    y_out = int'(sat18((y * KINV + (longint'(1) << 20)) >>> 21));
  endfunction

  // Angle of (x_in, y_in), signed 16 bits with a full turn of 2^16.
  static function int angle(int x_in, int y_in);
    longint x, y, z, t;
    x = longint'(x_in) <<< 4;
    y = longint'(y_in) <<< 4;
    z = 0;
    if (x_in < 0 && y_in >= 0) begin
      t = x; x = y; y = -t; z = Q;
    end else if (x_in < 0) begin
      t = x; x = -y; y = t; z = -Q;
    end
    iterate(1, x, y, z);
    return int'(wrap((z + 8) >>> 4, 16));
  endfunction

  // Shift both components right until the larger fits 16 signed bits.
  static function void normalize(longint re, longint im, output int x, output int y);
    int w, shift;
    w = fgr_model_det::bits_needed(re);
    if (fgr_model_det::bits_needed(im) > w) w = fgr_model_det::bits_needed(im);
    shift = (w > 16) ? w - 16 : 0;
    x = int'(re >>> shift);
    y = int'(im >>> shift);
  endfunction
endclass
