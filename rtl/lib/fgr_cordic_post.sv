// Gain compensation, rounding and saturation behind the CORDIC micro-rotations.
module fgr_cordic_post #(
    parameter int DATA_W        = 18,
    parameter int ANGLE_W       = 16,
    parameter int ITER          = 14,
    parameter int GUARD         = 4,
    parameter int XW            = 24,
    parameter int ZG            = 4,
    parameter int ZW            = 20,
    parameter int TAG_W         = 1,
    parameter bit LOAD_ON_VALID = 1'b0  // data registers load only with a valid input
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_vld,
    input  logic signed [     XW-1:0] i_x,
    input  logic signed [     XW-1:0] i_y,
    input  logic signed [     ZW-1:0] i_z,
    input  logic        [  TAG_W-1:0] i_tag,
    output logic                      o_vld,
    output logic signed [ DATA_W-1:0] o_x,
    output logic signed [ DATA_W-1:0] o_y,
    output logic signed [ANGLE_W-1:0] o_z,
    output logic        [  TAG_W-1:0] o_tag
);

  localparam int GAIN_F = 17;
  localparam int GAIN_W = GAIN_F + 1;
  localparam int PROD_W = XW + GAIN_W;
  localparam int OUT_SHIFT = GAIN_F + GUARD;
  localparam int ROUND_W = PROD_W - OUT_SHIFT;

  typedef logic signed [XW-1:0] data_t;
  typedef logic signed [ZW-1:0] angle_t;

  // CONSTANTS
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

  localparam logic [GAIN_W:0] GAIN_ADD = gain_digits(inverse_gain(), 1'b0);
  localparam logic [GAIN_W:0] GAIN_SUB = gain_digits(inverse_gain(), 1'b1);

  // GAIN COMPENSATION
  // The constant gain is applied as a sum of shifted copies, one per signed digit (seven for
  // KINV = 79594), so no multiplier is built for it.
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
      vld_prod_r <= i_vld;
      if (i_vld || !LOAD_ON_VALID) begin
        x_prod_r   <= scale(i_x);
        y_prod_r   <= scale(i_y);
        z_prod_r   <= i_z;
        tag_prod_r <= i_tag;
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
      if (vld_prod_r || !LOAD_ON_VALID) begin
        o_x   <= round_sat(x_prod_r);
        o_y   <= round_sat(y_prod_r);
        o_z   <= ANGLE_W'(z_biased >>> ZG);
        o_tag <= tag_prod_r;
      end
    end
  end

endmodule
