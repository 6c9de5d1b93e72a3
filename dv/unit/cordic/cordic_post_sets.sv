// Every parameter set of fgr_cordic_post in both builds and in tb_cordic, side by side.
module cordic_post_sets #(
    localparam int SETS     = 12,
    localparam int WIDE_DW  = 24,
    localparam int WIDE_XW  = WIDE_DW + 6,
    localparam int WIDE_AW  = 16,
    localparam int WIDE_ZW  = WIDE_AW + 4,
    localparam int WIDE_TAG = 33
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic [SETS-1:0]               i_vld,
    input  logic [SETS-1:0][ WIDE_XW-1:0] i_x,
    input  logic [SETS-1:0][ WIDE_XW-1:0] i_y,
    input  logic [SETS-1:0][ WIDE_ZW-1:0] i_z,
    input  logic [SETS-1:0][WIDE_TAG-1:0] i_tag,
    output logic [SETS-1:0]               o_vld,
    output logic [SETS-1:0][ WIDE_DW-1:0] o_x,
    output logic [SETS-1:0][ WIDE_DW-1:0] o_y,
    output logic [SETS-1:0][ WIDE_AW-1:0] o_z,
    output logic [SETS-1:0][WIDE_TAG-1:0] o_tag
);

  // PARAMETER SETS
  // Sets 0 to 5 are the large build (cfo rotate and vector, est_acc rot and rot_q,
  // est_weight, pilot), 6 and 7 the small build's est_acc rot and pilot, and 8 to 11 the
  // pipelined and iterative benches of tb_cordic.
  localparam int DATA_W[12] = '{18, 18, 18, 18, 18, 16, 18, 16, 18, 24, 18, 24};
  localparam int ITER[12] = '{14, 14, 14, 14, 14, 13, 14, 13, 14, 16, 14, 16};
  localparam int TAG_W[12] = '{15, 5, 33, 1, 6, 13, 31, 11, 16, 16, 16, 16};
  localparam bit LOAD_ON_VALID[12] = '{0, 1, 0, 0, 1, 0, 0, 0, 0, 0, 1, 1};

  for (genvar s = 0; s < SETS; s++) begin : g_set
    localparam int DW = DATA_W[s];
    localparam int XW = DW + 6;
    localparam int TW = TAG_W[s];

    logic signed [DW-1:0] out_x;
    logic signed [DW-1:0] out_y;
    logic signed [WIDE_AW-1:0] out_z;
    logic [TW-1:0] out_tag;

    fgr_cordic_post #(
        .DATA_W       (DW),
        .ANGLE_W      (WIDE_AW),
        .ITER         (ITER[s]),
        .GUARD        (4),
        .XW           (XW),
        .ZG           (4),
        .ZW           (WIDE_ZW),
        .TAG_W        (TW),
        .LOAD_ON_VALID(LOAD_ON_VALID[s])
    ) u_post (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_vld  (i_vld[s]),
        .i_x    (XW'(i_x[s])),
        .i_y    (XW'(i_y[s])),
        .i_z    (i_z[s]),
        .i_tag  (TW'(i_tag[s])),
        .o_vld  (o_vld[s]),
        .o_x    (out_x),
        .o_y    (out_y),
        .o_z    (out_z),
        .o_tag  (out_tag)
    );

    assign o_x[s]   = WIDE_DW'(out_x);
    assign o_y[s]   = WIDE_DW'(out_y);
    assign o_z[s]   = out_z;
    assign o_tag[s] = WIDE_TAG'(out_tag);
  end

endmodule
