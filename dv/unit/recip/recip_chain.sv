// Reciprocal and quotient connected as the callers connect them, with the numerator in the tag.
module recip_chain #(
    parameter int DEN_W         = 32,
    parameter int RECIP_SHIFT_W = (DEN_W > 1) ? $clog2(DEN_W) : 1,
    parameter int NUM_W         = 32,
    parameter int Q_W           = 16,
    parameter int FRAC          = 12,
    parameter int SHIFT_W       = 5
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_vld,
    input  logic        [  DEN_W-1:0] i_den,
    input  logic        [  DEN_W-1:0] i_den_min,
    input  logic signed [  NUM_W-1:0] i_num,
    input  logic        [SHIFT_W-1:0] i_shift,
    output logic                      o_vld,
    output logic signed [    Q_W-1:0] o_q,
    output logic                      o_sat
);

  logic                     recip_vld;
  logic [             17:0] mant;
  logic [RECIP_SHIFT_W-1:0] recip_shift_unused;
  logic                     zero_unused;
  logic [        NUM_W-1:0] num_delayed;
  logic                     tag_unused;

  fgr_recip #(
      .DEN_W  (DEN_W),
      .TAG_W  (NUM_W),
      .SHIFT_W(RECIP_SHIFT_W)
  ) u_recip (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_vld    (i_vld),
      .i_den    (i_den),
      .i_den_min(i_den_min),
      .i_tag    (i_num),
      .o_vld    (recip_vld),
      .o_mant   (mant),
      .o_shift  (recip_shift_unused),
      .o_zero   (zero_unused),
      .o_tag    (num_delayed)
  );

  // The shift is a free input, which covers a caller that offsets the reciprocal's exponent.
  fgr_recip_mul #(
      .NUM_W  (NUM_W),
      .Q_W    (Q_W),
      .FRAC   (FRAC),
      .SHIFT_W(SHIFT_W),
      .TAG_W  (1)
  ) u_mul (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_vld  (recip_vld),
      .i_num  (signed'(num_delayed)),
      .i_mant (mant),
      .i_shift(i_shift),
      .i_tag  (1'b0),
      .o_vld  (o_vld),
      .o_q    (o_q),
      .o_sat  (o_sat),
      .o_tag  (tag_unused)
  );

endmodule
