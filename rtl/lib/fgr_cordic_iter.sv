// Iterative CORDIC with the results of fgr_cordic, one micro-rotation per clock.
module fgr_cordic_iter #(
    parameter int DATA_W  = 18,
    parameter int ANGLE_W = 16,
    parameter int ITER    = 14,
    parameter int TAG_W   = 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_vld,
    output logic                      o_ready,
    input  logic                      i_vector,
    input  logic signed [ DATA_W-1:0] i_x,
    input  logic signed [ DATA_W-1:0] i_y,
    input  logic signed [ANGLE_W-1:0] i_z,
    input  logic        [  TAG_W-1:0] i_tag,
    output logic                      o_vld,
    output logic signed [ DATA_W-1:0] o_x,
    output logic signed [ DATA_W-1:0] o_y,
    output logic signed [ANGLE_W-1:0] o_z,
    output logic        [  TAG_W-1:0] o_tag
);

  localparam int LATENCY = ITER + 3;

  // INTERNAL FORMATS
  localparam int GUARD = 4;  // fraction bits below the x/y LSB
  localparam int XW = DATA_W + 2 + GUARD;  // headroom for the CORDIC gain and sqrt(2)
  localparam int ZG = 4;  // fraction bits below the angle LSB
  localparam int ZW = ANGLE_W + ZG;
  localparam int GAIN_F = 17;
  localparam int GAIN_W = GAIN_F + 1;
  localparam int PROD_W = XW + GAIN_W;
  localparam int OUT_SHIFT = GAIN_F + GUARD;
  localparam int ROUND_W = PROD_W - OUT_SHIFT;
  localparam int COUNT_W = $clog2(ITER + 1);

  typedef logic signed [XW-1:0] data_t;
  typedef logic signed [ZW-1:0] angle_t;
  typedef logic [ITER-1:0][ZW-1:0] table_t;

  // CONSTANTS
  function automatic table_t atan_table();
    table_t values;
    for (int i = 0; i < ITER; i++) begin
      values[i] =
          unsigned'(ZW'(longint'($floor($atan(2.0 ** real'(-i)) / (2.0 * 3.14159265358979323846) *
                                        (2.0 ** ZW) + 0.5))));
    end
    return values;
  endfunction

  function automatic int inverse_gain();
    real gain;
    gain = 1.0;
    for (int i = 0; i < ITER; i++) begin
      gain = gain / $sqrt(1.0 + 2.0 ** real'(-2 * i));
    end
    return int'($floor(gain * (2.0 ** GAIN_F) + 0.5));
  endfunction

  // Signed digits of the gain, 2^k weighted, with no two neighbours non-zero.
  function automatic logic [GAIN_W:0] gain_digits(int value, bit negative);
    logic [GAIN_W:0] digits;
    int rest;
    int digit;
    digits = '0;
    rest   = value;
    for (int k = 0; k <= GAIN_W; k++) begin
      digit = 0;
      if (rest % 2 != 0) digit = 2 - (rest % 4);
      if (negative) digits[k] = (digit < 0);
      else digits[k] = (digit > 0);
      rest = (rest - digit) / 2;
    end
    return digits;
  endfunction

  localparam table_t ATAN = atan_table();
  localparam logic [GAIN_W:0] GAIN_ADD = gain_digits(inverse_gain(), 1'b0);
  localparam logic [GAIN_W:0] GAIN_SUB = gain_digits(inverse_gain(), 1'b1);
  localparam angle_t QUARTER = angle_t'(1) <<< (ZW - 2);

  // QUADRANT PRE-ROTATION
  data_t  x_in;
  data_t  y_in;
  angle_t z_in;
  data_t  x_pre;
  data_t  y_pre;
  angle_t z_pre;

  assign x_in = data_t'(i_x) <<< GUARD;
  assign y_in = data_t'(i_y) <<< GUARD;
  assign z_in = angle_t'(i_z) <<< ZG;

  always_comb begin
    x_pre = x_in;
    y_pre = y_in;
    z_pre = z_in;
    if (i_vector) begin
      if (i_x < 0 && i_y >= 0) begin
        x_pre = y_in;
        y_pre = -x_in;
        z_pre = QUARTER;
      end else if (i_x < 0) begin
        x_pre = -y_in;
        y_pre = x_in;
        z_pre = -QUARTER;
      end else begin
        z_pre = '0;
      end
    end else begin
      if (i_z[ANGLE_W-1:ANGLE_W-2] == 2'b01) begin
        x_pre = -y_in;
        y_pre = x_in;
        z_pre = z_in - QUARTER;
      end else if (i_z[ANGLE_W-1:ANGLE_W-2] == 2'b10) begin
        x_pre = y_in;
        y_pre = -x_in;
        z_pre = z_in + QUARTER;
      end
    end
  end

  // MICRO-ROTATION LOOP
  logic                 take_in;
  logic                 ready_r;
  logic                 busy_r;
  logic                 last_r;  // the loop holds a finished result
  logic   [COUNT_W-1:0] count_r;
  data_t                x_r;
  data_t                y_r;
  angle_t               z_r;
  logic                 vector_r;
  logic   [  TAG_W-1:0] tag_r;

  assign take_in = i_vld && ready_r;
  assign o_ready = ready_r;

  logic            up;
  data_t           x_shift;
  data_t           y_shift;
  logic   [XW-1:0] x_term;
  logic   [XW-1:0] y_term;
  data_t           x_next;
  data_t           y_next;
  angle_t          atan_step;

  assign up = vector_r ? y_r[XW-1] : !z_r[ZW-1];
  assign x_shift = x_r >>> count_r;
  assign y_shift = y_r >>> count_r;
  assign atan_step = angle_t'(ATAN[count_r]);

  assign x_term = up ? ~y_shift : y_shift;
  assign y_term = up ? x_shift : ~x_shift;
  assign x_next = XW'(({x_r, 1'b1} + {x_term, up}) >> 1);
  assign y_next = XW'(({y_r, 1'b1} + {y_term, !up}) >> 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_r      <= '0;
      y_r      <= '0;
      z_r      <= '0;
      vector_r <= 1'b0;
      tag_r    <= '0;
      count_r  <= '0;
      busy_r   <= 1'b0;
      ready_r  <= 1'b0;
      last_r   <= 1'b0;
    end else begin
      last_r <= 1'b0;
      if (take_in) begin
        x_r      <= x_pre;
        y_r      <= y_pre;
        z_r      <= z_pre;
        vector_r <= i_vector;
        tag_r    <= i_tag;
        count_r  <= '0;
        busy_r   <= 1'b1;
        ready_r  <= 1'b0;
      end else if (busy_r) begin
        x_r     <= x_next;
        y_r     <= y_next;
        z_r     <= up ? z_r - atan_step : z_r + atan_step;
        count_r <= count_r + 1'b1;
        if (count_r == COUNT_W'(ITER - 1)) begin
          busy_r  <= 1'b0;
          ready_r <= 1'b1;
          last_r  <= 1'b1;
        end
      end else begin
        ready_r <= 1'b1;
      end
    end
  end

  // GAIN COMPENSATION
  // The constant gain is applied as a sum of shifted copies, one per signed digit, as in
  // fgr_cordic.
  function automatic logic signed [PROD_W-1:0] scale(data_t value);
    logic signed [PROD_W-1:0] added;
    logic signed [PROD_W-1:0] taken;
    added = '0;
    taken = '0;
    for (int k = 0; k <= GAIN_W; k++) begin
      if (GAIN_ADD[k]) added = added + (PROD_W'(value) <<< k);
      if (GAIN_SUB[k]) taken = taken + (PROD_W'(value) <<< k);
    end
    return added - taken;
  endfunction

  logic signed [PROD_W-1:0] x_prod_r;
  logic signed [PROD_W-1:0] y_prod_r;
  angle_t                   z_prod_r;
  logic                     vld_prod_r;
  logic        [ TAG_W-1:0] tag_prod_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_prod_r   <= '0;
      y_prod_r   <= '0;
      z_prod_r   <= '0;
      vld_prod_r <= 1'b0;
      tag_prod_r <= '0;
    end else begin
      vld_prod_r <= last_r;
      if (last_r) begin
        x_prod_r   <= scale(x_r);
        y_prod_r   <= scale(y_r);
        z_prod_r   <= z_r;
        tag_prod_r <= tag_r;
      end
    end
  end

  // ROUNDING AND SATURATION
  function automatic logic signed [DATA_W-1:0] round_sat(logic signed [PROD_W-1:0] value);
    logic signed [ PROD_W-1:0] biased;
    logic signed [ROUND_W-1:0] shifted;
    biased  = value + (PROD_W'(1) <<< (OUT_SHIFT - 1));
    shifted = ROUND_W'(biased >>> OUT_SHIFT);
    if (shifted > ROUND_W'((1 <<< (DATA_W - 1)) - 1)) begin
      return $signed({1'b0, {(DATA_W - 1) {1'b1}}});
    end else if (shifted < -ROUND_W'(1 <<< (DATA_W - 1))) begin
      return $signed({1'b1, {(DATA_W - 1) {1'b0}}});
    end
    return DATA_W'(shifted);
  endfunction

  angle_t z_biased;
  assign z_biased = z_prod_r + (angle_t'(1) <<< (ZG - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_x   <= '0;
      o_y   <= '0;
      o_z   <= '0;
      o_vld <= 1'b0;
      o_tag <= '0;
    end else begin
      o_vld <= vld_prod_r;
      if (vld_prod_r) begin
        o_x   <= round_sat(x_prod_r);
        o_y   <= round_sat(y_prod_r);
        o_z   <= ANGLE_W'(z_biased >>> ZG);
        o_tag <= tag_prod_r;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vld |-> !$isunknown({o_x, o_y, o_z}))
  else $error("fgr_cordic_iter: unknown output");

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_in |-> ##LATENCY o_vld)
  else $error("fgr_cordic_iter: result missing %0d clocks after its input", LATENCY);

  a_one_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> !ready_r)
  else $error("fgr_cordic_iter: ready while a rotation is in progress");
`endif

endmodule
