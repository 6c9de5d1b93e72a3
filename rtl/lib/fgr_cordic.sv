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

  localparam table_t ATAN = atan_table();

  // QUADRANT PRE-ROTATION
  data_t  x_pre;
  data_t  y_pre;
  angle_t z_pre;

  fgr_cordic_pre #(
      .DATA_W (DATA_W),
      .ANGLE_W(ANGLE_W),
      .GUARD  (GUARD),
      .XW     (XW),
      .ZG     (ZG),
      .ZW     (ZW)
  ) u_pre (
      .i_vector(i_vector),
      .i_x     (i_x),
      .i_y     (i_y),
      .i_z     (i_z),
      .o_x     (x_pre),
      .o_y     (y_pre),
      .o_z     (z_pre)
  );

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

  // GAIN, ROUNDING AND SATURATION
  fgr_cordic_post #(
      .DATA_W       (DATA_W),
      .ANGLE_W      (ANGLE_W),
      .ITER         (ITER),
      .GUARD        (GUARD),
      .XW           (XW),
      .ZG           (ZG),
      .ZW           (ZW),
      .TAG_W        (TAG_W),
      .LOAD_ON_VALID(1'b0)
  ) u_post (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_vld  (vld_r[GROUPS]),
      .i_x    (x_r[GROUPS]),
      .i_y    (y_r[GROUPS]),
      .i_z    (z_r[GROUPS]),
      .i_tag  (tag_r[GROUPS]),
      .o_vld  (o_vld),
      .o_x    (o_x),
      .o_y    (o_y),
      .o_z    (o_z),
      .o_tag  (o_tag)
  );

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
