// Quadrant pre-rotation of the CORDICs into the range of the micro-rotations.
module fgr_cordic_pre #(
    parameter int DATA_W  = 18,
    parameter int ANGLE_W = 16,
    parameter int GUARD   = 4,   // fraction bits below the x/y LSB
    parameter int XW      = 24,
    parameter int ZG      = 4,   // fraction bits below the angle LSB
    parameter int ZW      = 20
) (
    input  logic                      i_vector,
    input  logic signed [ DATA_W-1:0] i_x,
    input  logic signed [ DATA_W-1:0] i_y,
    input  logic signed [ANGLE_W-1:0] i_z,
    output logic signed [     XW-1:0] o_x,
    output logic signed [     XW-1:0] o_y,
    output logic signed [     ZW-1:0] o_z
);

  typedef logic signed [XW-1:0] data_t;
  typedef logic signed [ZW-1:0] angle_t;

  localparam angle_t QUARTER = angle_t'(1) <<< (ZW - 2);

  data_t  x_in;
  data_t  y_in;
  angle_t z_in;

  assign x_in = data_t'(i_x) <<< GUARD;
  assign y_in = data_t'(i_y) <<< GUARD;
  assign z_in = angle_t'(i_z) <<< ZG;

  always_comb begin
    o_x = x_in;
    o_y = y_in;
    o_z = z_in;
    if (i_vector) begin
      if (i_x < 0 && i_y >= 0) begin
        o_x = y_in;
        o_y = -x_in;
        o_z = QUARTER;
      end else if (i_x < 0) begin
        o_x = -y_in;
        o_y = x_in;
        o_z = -QUARTER;
      end else begin
        o_z = '0;
      end
    end else begin
      if (i_z[ANGLE_W-1:ANGLE_W-2] == 2'b01) begin
        o_x = -y_in;
        o_y = x_in;
        o_z = z_in - QUARTER;
      end else if (i_z[ANGLE_W-1:ANGLE_W-2] == 2'b10) begin
        o_x = y_in;
        o_y = -x_in;
        o_z = z_in + QUARTER;
      end
    end
  end

endmodule
