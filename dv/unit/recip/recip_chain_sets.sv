// Every parameter set of the reciprocal and quotient pair in both builds and in tb_recip.
module recip_chain_sets #(
    localparam int SETS = 6
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [SETS-1:0]       i_vld,
    input  logic [SETS-1:0][43:0] i_den,
    input  logic [SETS-1:0][43:0] i_den_min,
    input  logic [SETS-1:0][43:0] i_num,
    input  logic [SETS-1:0][ 5:0] i_shift,
    output logic [SETS-1:0]       o_vld,
    output logic [SETS-1:0][27:0] o_q,
    output logic [SETS-1:0]       o_sat
);

  // CALLERS IN THE DESIGN
  // The scale quotient of fgr_eq_inv offsets the exponent and fgr_est_smooth delays its
  // numerators in a reset shift register. Both builds use the same parameters.
  logic signed [16:0] eq_q;
  logic signed [16:0] est_q;

  recip_chain #(
      .DEN_W        (15),
      .RECIP_SHIFT_W(4),
      .NUM_W        (31),
      .Q_W          (17),
      .FRAC         (26),
      .SHIFT_W      (6)
  ) u_eq_scale (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_vld    (i_vld[0]),
      .i_den    (i_den[0][14:0]),
      .i_den_min(i_den_min[0][14:0]),
      .i_num    (i_num[0][30:0]),
      .i_shift  (i_shift[0]),
      .o_vld    (o_vld[0]),
      .o_q      (eq_q),
      .o_sat    (o_sat[0])
  );

  recip_chain #(
      .DEN_W        (44),
      .RECIP_SHIFT_W(6),
      .NUM_W        (44),
      .Q_W          (17),
      .FRAC         (15),
      .SHIFT_W      (6)
  ) u_est_ratio (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_vld    (i_vld[1]),
      .i_den    (i_den[1]),
      .i_den_min(i_den_min[1]),
      .i_num    (i_num[1]),
      .i_shift  (i_shift[1]),
      .o_vld    (o_vld[1]),
      .o_q      (est_q),
      .o_sat    (o_sat[1])
  );

  assign o_q[0] = 28'(eq_q);
  assign o_q[1] = 28'(est_q);

  // SHAPES OF TB_RECIP
  logic signed [15:0] default_q;
  logic signed [17:0] wide_q;
  logic signed [19:0] narrow_q;
  logic signed [27:0] reciprocal_q;

  recip_chain #(
      .DEN_W        (32),
      .RECIP_SHIFT_W(5),
      .NUM_W        (32),
      .Q_W          (16),
      .FRAC         (12),
      .SHIFT_W      (5)
  ) u_tb_default (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_vld    (i_vld[2]),
      .i_den    (i_den[2][31:0]),
      .i_den_min(i_den_min[2][31:0]),
      .i_num    (i_num[2][31:0]),
      .i_shift  (i_shift[2][4:0]),
      .o_vld    (o_vld[2]),
      .o_q      (default_q),
      .o_sat    (o_sat[2])
  );

  recip_chain #(
      .DEN_W        (40),
      .RECIP_SHIFT_W(6),
      .NUM_W        (40),
      .Q_W          (18),
      .FRAC         (14),
      .SHIFT_W      (6)
  ) u_tb_wide (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_vld    (i_vld[3]),
      .i_den    (i_den[3][39:0]),
      .i_den_min(i_den_min[3][39:0]),
      .i_num    (i_num[3][39:0]),
      .i_shift  (i_shift[3]),
      .o_vld    (o_vld[3]),
      .o_q      (wide_q),
      .o_sat    (o_sat[3])
  );

  recip_chain #(
      .DEN_W        (12),
      .RECIP_SHIFT_W(4),
      .NUM_W        (24),
      .Q_W          (20),
      .FRAC         (8),
      .SHIFT_W      (4)
  ) u_tb_narrow (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_vld    (i_vld[4]),
      .i_den    (i_den[4][11:0]),
      .i_den_min(i_den_min[4][11:0]),
      .i_num    (i_num[4][23:0]),
      .i_shift  (i_shift[4][3:0]),
      .o_vld    (o_vld[4]),
      .o_q      (narrow_q),
      .o_sat    (o_sat[4])
  );

  recip_chain #(
      .DEN_W        (34),
      .RECIP_SHIFT_W(6),
      .NUM_W        (2),
      .Q_W          (28),
      .FRAC         (44),
      .SHIFT_W      (6)
  ) u_tb_reciprocal (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_vld    (i_vld[5]),
      .i_den    (i_den[5][33:0]),
      .i_den_min(i_den_min[5][33:0]),
      .i_num    (i_num[5][1:0]),
      .i_shift  (i_shift[5]),
      .o_vld    (o_vld[5]),
      .o_q      (reciprocal_q),
      .o_sat    (o_sat[5])
  );

  assign o_q[2] = 28'(default_q);
  assign o_q[3] = 28'(wide_q);
  assign o_q[4] = 28'(narrow_q);
  assign o_q[5] = reciprocal_q;

endmodule
