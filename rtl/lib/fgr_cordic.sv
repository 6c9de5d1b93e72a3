// Pipelined CORDIC for rotation and full-circle vectoring with gain compensation.
module fgr_cordic #(
    parameter int DATA_W              = 18,
    parameter int ANGLE_W             = 16,
    parameter int ITER                = 14,
    parameter int ROTATIONS_PER_STAGE = 1,   // micro-rotations between registers, 1 to 3
    parameter int TAG_W               = 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_vld,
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

  localparam int GROUPS = (ITER + ROTATIONS_PER_STAGE - 1) / ROTATIONS_PER_STAGE;
  localparam int LATENCY = GROUPS + 3;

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

  // MICRO-ROTATION PIPELINE
  // Register g holds the values before micro-rotation g * ROTATIONS_PER_STAGE. The rotations in
  // between chain combinationally, which changes only the latency.
  data_t [GROUPS:0] x_r;
  data_t [GROUPS:0] y_r;
  angle_t [GROUPS:0] z_r;
  logic [GROUPS-1:0] vector_r;
  logic [GROUPS:0] vld_r;
  logic [GROUPS:0][TAG_W-1:0] tag_r;

  data_t [ITER-1:0] x_cur;
  data_t [ITER-1:0] y_cur;
  angle_t [ITER-1:0] z_cur;
  data_t [ITER-1:0] x_next;
  data_t [ITER-1:0] y_next;
  angle_t [ITER-1:0] z_next;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_r[0] <= '0;
      y_r[0] <= '0;
      z_r[0] <= '0;
      vector_r[0] <= 1'b0;
      vld_r[0] <= 1'b0;
      tag_r[0] <= '0;
    end else begin
      x_r[0] <= x_pre;
      y_r[0] <= y_pre;
      z_r[0] <= z_pre;
      vector_r[0] <= i_vector;
      vld_r[0] <= i_vld;
      tag_r[0] <= i_tag;
    end
  end

  for (genvar i = 0; i < ITER; i++) begin : g_stage
    logic           up;
    data_t          x_shift;
    data_t          y_shift;
    logic  [XW-1:0] x_term;
    logic  [XW-1:0] y_term;

    if (i % ROTATIONS_PER_STAGE == 0) begin : g_from_reg
      assign x_cur[i] = x_r[i/ROTATIONS_PER_STAGE];
      assign y_cur[i] = y_r[i/ROTATIONS_PER_STAGE];
      assign z_cur[i] = z_r[i/ROTATIONS_PER_STAGE];
    end else begin : g_chained
      assign x_cur[i] = x_next[i-1];
      assign y_cur[i] = y_next[i-1];
      assign z_cur[i] = z_next[i-1];
    end

    // Counter-clockwise when the residual angle is positive or y is negative
    assign up = vector_r[i/ROTATIONS_PER_STAGE] ? y_cur[i][XW-1] : !z_cur[i][ZW-1];
    assign x_shift = x_cur[i] >>> i;
    assign y_shift = y_cur[i] >>> i;

    // One adder each for x and y. A subtraction adds the inverted term, and its carry-in rides
    // in an extra low bit that is set on both operands and dropped from the sum.
    assign x_term = up ? ~y_shift : y_shift;
    assign y_term = up ? x_shift : ~x_shift;
    assign x_next[i] = XW'(({x_cur[i], 1'b1} + {x_term, up}) >> 1);
    assign y_next[i] = XW'(({y_cur[i], 1'b1} + {y_term, !up}) >> 1);
    assign z_next[i] = up ? z_cur[i] - angle_t'(ATAN[i]) : z_cur[i] + angle_t'(ATAN[i]);
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int END = (g + 1) * ROTATIONS_PER_STAGE;
    localparam int LAST = (END < ITER) ? END - 1 : ITER - 1;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        x_r[g+1]   <= '0;
        y_r[g+1]   <= '0;
        z_r[g+1]   <= '0;
        vld_r[g+1] <= 1'b0;
        tag_r[g+1] <= '0;
      end else begin
        x_r[g+1]   <= x_next[LAST];
        y_r[g+1]   <= y_next[LAST];
        z_r[g+1]   <= z_next[LAST];
        vld_r[g+1] <= vld_r[g];
        tag_r[g+1] <= tag_r[g];
      end
    end

    if (g + 1 < GROUPS) begin : g_mode
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          vector_r[g+1] <= 1'b0;
        end else begin
          vector_r[g+1] <= vector_r[g];
        end
      end
    end
  end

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
      x_prod_r   <= scale(x_r[GROUPS]);
      y_prod_r   <= scale(y_r[GROUPS]);
      z_prod_r   <= z_r[GROUPS];
      vld_prod_r <= vld_r[GROUPS];
      tag_prod_r <= tag_r[GROUPS];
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
      o_x   <= round_sat(x_prod_r);
      o_y   <= round_sat(y_prod_r);
      o_z   <= ANGLE_W'(z_biased >>> ZG);
      o_vld <= vld_prod_r;
      o_tag <= tag_prod_r;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vld |-> !$isunknown({o_x, o_y, o_z}))
  else $error("fgr_cordic: unknown output");

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vld |-> ##LATENCY o_vld)
  else $error("fgr_cordic: result missing %0d clocks after its input", LATENCY);
`endif

endmodule
