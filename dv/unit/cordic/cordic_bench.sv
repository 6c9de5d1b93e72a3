// Random and corner traffic on one CORDIC against a bit-exact model and real arithmetic.
module cordic_bench #(
    parameter int DATA_W              = 18,
    parameter int ANGLE_W             = 16,
    parameter int ITER                = 14,
    parameter int CYCLES              = 20000,
    parameter int ROTATIONS_PER_STAGE = 1,
    parameter bit ITERATIVE           = 1'b0
) (
    input  logic i_clk,
    output int   o_errors,
    output int   o_checks,
    output real  o_angle_err,
    output real  o_mag_err,
    output real  o_rot_err,
    output logic o_done
);

  localparam int TAG_W = 16;
  localparam int LATENCY = ITERATIVE ? ITER + 3 :
      (ITER + ROTATIONS_PER_STAGE - 1) / ROTATIONS_PER_STAGE + 3;
  localparam int GUARD = 4;
  localparam int ZG = 4;
  localparam int ZW = ANGLE_W + ZG;
  localparam int GAIN_F = 17;
  localparam real PI = 3.14159265358979323846;

  logic                      rst_n;
  logic                      vld;
  logic                      ready;
  logic                      vector;
  logic signed [ DATA_W-1:0] x;
  logic signed [ DATA_W-1:0] y;
  logic signed [ANGLE_W-1:0] z;
  logic        [  TAG_W-1:0] tag;
  logic                      out_vld;
  logic signed [ DATA_W-1:0] out_x;
  logic signed [ DATA_W-1:0] out_y;
  logic signed [ANGLE_W-1:0] out_z;
  logic        [  TAG_W-1:0] out_tag;

  if (ITERATIVE) begin : g_iterative
    fgr_cordic_iter #(
        .DATA_W (DATA_W),
        .ANGLE_W(ANGLE_W),
        .ITER   (ITER),
        .TAG_W  (TAG_W)
    ) u_dut (
        .i_clk   (i_clk),
        .i_rst_n (rst_n),
        .i_vld   (vld),
        .o_ready (ready),
        .i_vector(vector),
        .i_x     (x),
        .i_y     (y),
        .i_z     (z),
        .i_tag   (tag),
        .o_vld   (out_vld),
        .o_x     (out_x),
        .o_y     (out_y),
        .o_z     (out_z),
        .o_tag   (out_tag)
    );
  end else begin : g_pipelined
    assign ready = 1'b1;

    fgr_cordic #(
        .DATA_W             (DATA_W),
        .ANGLE_W            (ANGLE_W),
        .ITER               (ITER),
        .ROTATIONS_PER_STAGE(ROTATIONS_PER_STAGE),
        .TAG_W              (TAG_W)
    ) u_dut (
        .i_clk   (i_clk),
        .i_rst_n (rst_n),
        .i_vld   (vld),
        .i_vector(vector),
        .i_x     (x),
        .i_y     (y),
        .i_z     (z),
        .i_tag   (tag),
        .o_vld   (out_vld),
        .o_x     (out_x),
        .o_y     (out_y),
        .o_z     (out_z),
        .o_tag   (out_tag)
    );
  end

  // BIT-EXACT MODEL
  longint atan_steps[ITER];
  longint gain_inv;

  function automatic longint wrap(longint value, int bits);
    longint m;
    m = value & ((64'sd1 <<< bits) - 1);
    return (m >= (64'sd1 <<< (bits - 1))) ? m - (64'sd1 <<< bits) : m;
  endfunction

  function automatic longint saturate(longint value, int bits);
    longint top;
    top = (64'sd1 <<< (bits - 1)) - 1;
    return (value > top) ? top : (value < -top - 1) ? -top - 1 : value;
  endfunction

  function automatic void model(input bit vec, input longint xi, input longint yi, input longint zi,
                                output longint xo, output longint yo, output longint zo);
    longint xs;
    longint ys;
    longint zs;
    longint xn;
    longint quarter;
    bit     up;
    quarter = 64'sd1 <<< (ZW - 2);
    xs = xi <<< GUARD;
    ys = yi <<< GUARD;
    zs = vec ? 0 : (zi <<< ZG);
    if (vec && xi < 0 && yi >= 0) begin
      xn = ys;
      ys = -xs;
      xs = xn;
      zs = quarter;
    end else if (vec && xi < 0) begin
      xn = -ys;
      ys = xs;
      xs = xn;
      zs = -quarter;
    end else if (!vec && zs >= quarter) begin
      xn = -ys;
      ys = xs;
      xs = xn;
      zs = zs - quarter;
    end else if (!vec && zs < -quarter) begin
      xn = ys;
      ys = -xs;
      xs = xn;
      zs = zs + quarter;
    end
    for (int i = 0; i < ITER; i++) begin
      up = vec ? (ys < 0) : (zs >= 0);
      xn = up ? xs - (ys >>> i) : xs + (ys >>> i);
      ys = up ? ys + (xs >>> i) : ys - (xs >>> i);
      xs = xn;
      zs = wrap(up ? zs - atan_steps[i] : zs + atan_steps[i], ZW);
    end
    xo = saturate((xs * gain_inv + (64'sd1 <<< (GAIN_F + GUARD - 1))) >>> (GAIN_F + GUARD), DATA_W);
    yo = saturate((ys * gain_inv + (64'sd1 <<< (GAIN_F + GUARD - 1))) >>> (GAIN_F + GUARD), DATA_W);
    zo = wrap((zs + (64'sd1 <<< (ZG - 1))) >>> ZG, ANGLE_W);
  endfunction

  typedef struct {
    bit     vec;
    longint xi;
    longint yi;
    longint zi;
    longint xo;
    longint yo;
    longint zo;
    int     tag;
  } entry_t;

  entry_t expected[$];

  task automatic fail(string what);
    o_errors++;
    if (o_errors < 10) begin
      $display("cordic %0d/%0d/%0d/%0d/%0d: %s", DATA_W, ANGLE_W, ITER, ROTATIONS_PER_STAGE,
               ITERATIVE, what);
    end
  endtask

  // OUTPUT CHECK
  always @(posedge i_clk) begin
    if (rst_n && out_vld) begin
      entry_t e;
      real    turn;
      real    diff;
      real    mag;
      real    ref_x;
      real    ref_y;
      o_checks++;
      if (expected.size() == 0) begin
        fail("output with no input");
      end else begin
        e = expected.pop_front();
        if (32'(out_tag) != e.tag || longint'(out_x) != e.xo || longint'(out_y) != e.yo
            || longint'(out_z) != e.zo) begin
          fail($sformatf(
               "mode %0d in (%0d,%0d,%0d) got (%0d,%0d,%0d) tag %0d expected (%0d,%0d,%0d) tag %0d",
               e.vec,
               e.xi,
               e.yi,
               e.zi,
               out_x,
               out_y,
               out_z,
               out_tag,
               e.xo,
               e.yo,
               e.zo,
               e.tag
               ));
        end
        // accuracy against real arithmetic
        turn = 2.0 ** ANGLE_W;
        mag  = $sqrt(real'(e.xi) * real'(e.xi) + real'(e.yi) * real'(e.yi));
        if (e.vec) begin
          if (mag >= 2.0 ** (DATA_W - 3)) begin
            diff = real'(out_z) - $atan2(real'(e.yi), real'(e.xi)) / (2.0 * PI) * turn;
            while (diff > turn / 2) diff -= turn;
            while (diff < -turn / 2) diff += turn;
            if (diff < 0.0) diff = -diff;
            if (diff > o_angle_err) o_angle_err = diff;
          end
          if (mag < 2.0 ** (DATA_W - 1) - 2.0) begin
            diff = real'(out_x) - mag;
            if (diff < 0.0) diff = -diff;
            if (diff > o_mag_err) o_mag_err = diff;
          end
        end else if (mag < 2.0 ** (DATA_W - 1) - 2.0 && mag >= 2.0 ** (DATA_W - 3)) begin
          ref_x = real'(e.xi) * $cos(2.0 * PI * real'(e.zi) / turn) -
              real'(e.yi) * $sin(2.0 * PI * real'(e.zi) / turn);
          ref_y = real'(e.xi) * $sin(2.0 * PI * real'(e.zi) / turn) +
              real'(e.yi) * $cos(2.0 * PI * real'(e.zi) / turn);
          // error as an angle, in angle LSBs
          diff = $sqrt((real'(out_x) - ref_x) ** 2 + (real'(out_y) - ref_y) ** 2) / mag * turn /
              (2.0 * PI);
          if (diff > o_rot_err) o_rot_err = diff;
        end
      end
    end
  end

  function automatic longint pick(int kind);
    longint top;
    top = (64'sd1 <<< (DATA_W - 1)) - 1;
    case (kind)
      0: return -top - 1;
      1: return top;
      2: return 0;
      3: return 1;
      4: return -1;
      default: return longint'($urandom_range(32'(2 * top + 1))) - top - 1;
    endcase
  endfunction

  // STIMULUS
  initial begin
    real gain;
    o_errors = 0;
    o_checks = 0;
    o_angle_err = 0.0;
    o_mag_err = 0.0;
    o_rot_err = 0.0;
    o_done = 1'b0;
    gain = 1.0;
    for (int i = 0; i < ITER; i++) begin
      atan_steps[i] = longint'($floor($atan(2.0 ** (-i)) / (2.0 * PI) * (2.0 ** ZW) + 0.5));
      gain = gain / $sqrt(1.0 + 2.0 ** (-2 * i));
    end
    gain_inv = longint'($floor(gain * (2.0 ** GAIN_F) + 0.5));
    rst_n = 1'b0;
    vld = 1'b0;
    vector = 1'b0;
    x = '0;
    y = '0;
    z = '0;
    tag = '0;
    repeat (3) @(posedge i_clk);
    #1;
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      entry_t e;
      if (cycle == CYCLES / 2) begin
        // reset in mid-traffic, then an input in the first clock after it
        rst_n = 1'b0;
        vld   = 1'b1;
        @(posedge i_clk);
        #1;
        expected.delete();
        rst_n = 1'b1;
      end
      vld = $urandom_range(7) != 0;
      vector = $urandom_range(1);
      x = DATA_W'(pick(($urandom_range(3) == 0) ? $urandom_range(4) : 9));
      y = DATA_W'(pick(($urandom_range(3) == 0) ? $urandom_range(4) : 9));
      if ($urandom_range(3) == 0) begin
        // small vectors stress the guard bits
        x = DATA_W'($signed($urandom_range(64)) - 32);
        y = DATA_W'($signed($urandom_range(64)) - 32);
      end
      z = ANGLE_W'($urandom);
      if ($urandom_range(7) == 0) begin
        z = ANGLE_W'(($urandom_range(3) << (ANGLE_W - 2)) + $urandom_range(2) - 1);
      end
      tag = TAG_W'(cycle);
      if (vld && ready) begin
        e.vec = vector;
        e.xi  = longint'(x);
        e.yi  = longint'(y);
        e.zi  = longint'(z);
        e.tag = 32'(tag);
        model(e.vec, e.xi, e.yi, e.zi, e.xo, e.yo, e.zo);
        expected.push_back(e);
      end
      @(posedge i_clk);
      #1;
    end
    vld = 1'b0;
    repeat (LATENCY + 2) @(posedge i_clk);
    if (expected.size() != 0) begin
      fail($sformatf("%0d results missing", expected.size()));
    end
    o_done = 1'b1;
  end

endmodule
