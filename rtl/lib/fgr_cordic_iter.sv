// Iterative CORDIC with the results of fgr_cordic.
module fgr_cordic_iter #(
    parameter int DATA_W              = 18,
    parameter int ANGLE_W             = 16,
    parameter int ITER                = 14,
    parameter int ROTATIONS_PER_CLOCK = 1,
    parameter int TAG_W               = 1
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

  localparam int ROUNDS = (ITER + ROTATIONS_PER_CLOCK - 1) / ROTATIONS_PER_CLOCK;
  localparam int LATENCY = ROUNDS + 3;

  // INTERNAL FORMATS
  localparam int GUARD = 4;  // fraction bits below the x/y LSB
  localparam int XW = DATA_W + 2 + GUARD;  // headroom for the CORDIC gain and sqrt(2)
  localparam int ZG = 4;  // fraction bits below the angle LSB
  localparam int ZW = ANGLE_W + ZG;
  localparam int COUNT_W = $clog2(ROUNDS + 1);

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

  // Rotation i = count * ROTATIONS_PER_CLOCK + j. A last round with fewer rotations left passes
  // the spare steps through.
  localparam int INDEX_W = $clog2(ROUNDS * ROTATIONS_PER_CLOCK + 1);

  data_t [ROTATIONS_PER_CLOCK:0] x_step;
  data_t [ROTATIONS_PER_CLOCK:0] y_step;
  angle_t [ROTATIONS_PER_CLOCK:0] z_step;
  logic [INDEX_W-1:0] first_index;

  assign x_step[0]   = x_r;
  assign y_step[0]   = y_r;
  assign z_step[0]   = z_r;
  assign first_index = INDEX_W'(count_r) * INDEX_W'(ROTATIONS_PER_CLOCK);

  for (genvar j = 0; j < ROTATIONS_PER_CLOCK; j++) begin : g_rotation
    logic   [INDEX_W-1:0] index;
    logic                 active;
    logic                 up;
    data_t                x_shift;
    data_t                y_shift;
    logic   [     XW-1:0] x_term;
    logic   [     XW-1:0] y_term;
    data_t                x_next;
    data_t                y_next;
    angle_t               atan_step;

    assign index = first_index + INDEX_W'(j);
    assign active = index < INDEX_W'(ITER);
    assign up = vector_r ? y_step[j][XW-1] : !z_step[j][ZW-1];
    assign x_shift = x_step[j] >>> index;
    assign y_shift = y_step[j] >>> index;
    assign atan_step = active ? angle_t'(ATAN[index]) : '0;

    assign x_term = up ? ~y_shift : y_shift;
    assign y_term = up ? x_shift : ~x_shift;
    assign x_next = XW'(({x_step[j], 1'b1} + {x_term, up}) >> 1);
    assign y_next = XW'(({y_step[j], 1'b1} + {y_term, !up}) >> 1);

    assign x_step[j+1] = active ? x_next : x_step[j];
    assign y_step[j+1] = active ? y_next : y_step[j];
    assign z_step[j+1] = up ? z_step[j] - atan_step : z_step[j] + atan_step;
  end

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
        x_r     <= x_step[ROTATIONS_PER_CLOCK];
        y_r     <= y_step[ROTATIONS_PER_CLOCK];
        z_r     <= z_step[ROTATIONS_PER_CLOCK];
        count_r <= count_r + 1'b1;
        if (count_r == COUNT_W'(ROUNDS - 1)) begin
          busy_r  <= 1'b0;
          ready_r <= 1'b1;
          last_r  <= 1'b1;
        end
      end else begin
        ready_r <= 1'b1;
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
      .LOAD_ON_VALID(1'b1)
  ) u_post (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_vld  (last_r),
      .i_x    (x_r),
      .i_y    (y_r),
      .i_z    (z_r),
      .i_tag  (tag_r),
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
  else $error("fgr_cordic_iter: unknown output");

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_in |-> ##LATENCY o_vld)
  else $error("fgr_cordic_iter: result missing %0d clocks after its input", LATENCY);

  a_one_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> !ready_r)
  else $error("fgr_cordic_iter: ready while a rotation is in progress");
`endif

endmodule
