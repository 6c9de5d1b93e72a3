// Exact signed product of two wide operands on one 18 x 18 multiplier, one limb pair per clock.
module fgr_pilot_mul #(
    parameter  int A_W     = 64,
    parameter  int B_W     = 64,
    parameter  int LIMB_CW = 3,
    localparam int P_W     = A_W + B_W
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  logic signed [  A_W-1:0]   i_a,
    input  logic signed [  B_W-1:0]   i_b,
    input  logic        [LIMB_CW-1:0] i_a_limbs,  // 17-bit limbs of i_a, the top one signed
    input  logic        [LIMB_CW-1:0] i_b_limbs,
    output logic                      o_ready,
    output logic                      o_vld,
    output logic signed [  P_W-1:0]   o_p
);

  localparam int LIMB = 17;
  localparam int OP_W = LIMB + 1;
  localparam int SUM_CW = LIMB_CW + 1;

  // STEPS
  logic                      busy_r;
  logic signed [  A_W-1:0]   a_r;
  logic signed [  B_W-1:0]   b_r;
  logic        [LIMB_CW-1:0] a_limbs_r;
  logic        [LIMB_CW-1:0] b_limbs_r;
  logic        [LIMB_CW-1:0] a_idx_r;
  logic        [LIMB_CW-1:0] b_idx_r;
  logic                      a_top;
  logic                      b_top;
  logic                      last_step;

  assign a_top = a_idx_r == a_limbs_r - 1'b1;
  assign b_top = b_idx_r == b_limbs_r - 1'b1;
  assign last_step = busy_r && a_top && b_top;
  assign o_ready = !busy_r || last_step;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r    <= 1'b0;
      a_r       <= '0;
      b_r       <= '0;
      a_limbs_r <= '0;
      b_limbs_r <= '0;
      a_idx_r   <= '0;
      b_idx_r   <= '0;
    end else if (i_start && o_ready) begin
      busy_r    <= 1'b1;
      a_r       <= i_a;
      b_r       <= i_b;
      a_limbs_r <= i_a_limbs;
      b_limbs_r <= i_b_limbs;
      a_idx_r   <= '0;
      b_idx_r   <= '0;
    end else if (last_step) begin
      busy_r <= 1'b0;
    end else if (busy_r) begin
      if (b_top) begin
        b_idx_r <= '0;
        a_idx_r <= a_idx_r + 1'b1;
      end else begin
        b_idx_r <= b_idx_r + 1'b1;
      end
    end
  end

  // LIMBS
  function automatic logic [LIMB_CW+4:0] limb_shift(logic [LIMB_CW:0] index);
    return {index, 4'b0000} + (LIMB_CW + 5)'(index);
  endfunction

  // Lower limbs are unsigned and the top limb keeps the sign, so the partial products add up
  // to the exact product.
  logic signed [OP_W-1:0] a_low;
  logic signed [OP_W-1:0] b_low;
  logic signed [OP_W-1:0] a_limb;
  logic signed [OP_W-1:0] b_limb;

  assign a_low = OP_W'(a_r >>> limb_shift(SUM_CW'(a_idx_r)));
  assign b_low = OP_W'(b_r >>> limb_shift(SUM_CW'(b_idx_r)));
  assign a_limb = a_top ? a_low : $signed({1'b0, a_low[LIMB-1:0]});
  assign b_limb = b_top ? b_low : $signed({1'b0, b_low[LIMB-1:0]});

  // OPERANDS, PRODUCT, SUM
  // The sum is read in the clock of o_vld, before the first term of the next product lands.
  logic                         op_vld_r;
  logic                         op_first_r;
  logic                         op_last_r;
  logic        [  SUM_CW-1:0]   op_pos_r;
  logic signed [    OP_W-1:0]   op_a_r;
  logic signed [    OP_W-1:0]   op_b_r;
  logic                         prod_vld_r;
  logic                         prod_first_r;
  logic                         prod_last_r;
  logic        [  SUM_CW-1:0]   prod_pos_r;
  logic signed [  2*OP_W-1:0]   prod_r;
  logic signed [     P_W-1:0]   acc_r;
  logic signed [     P_W-1:0]   term;
  logic signed [     P_W-1:0]   acc_nxt;

  assign term = P_W'(prod_r) <<< limb_shift(prod_pos_r);
  assign acc_nxt = prod_first_r ? term : acc_r + term;
  assign o_p = acc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_vld_r     <= 1'b0;
      op_first_r   <= 1'b0;
      op_last_r    <= 1'b0;
      op_pos_r     <= '0;
      op_a_r       <= '0;
      op_b_r       <= '0;
      prod_vld_r   <= 1'b0;
      prod_first_r <= 1'b0;
      prod_last_r  <= 1'b0;
      prod_pos_r   <= '0;
      prod_r       <= '0;
      acc_r        <= '0;
      o_vld        <= 1'b0;
    end else begin
      op_vld_r     <= busy_r;
      op_first_r   <= busy_r && (a_idx_r == '0) && (b_idx_r == '0);
      op_last_r    <= last_step;
      op_pos_r     <= SUM_CW'(a_idx_r) + SUM_CW'(b_idx_r);
      op_a_r       <= a_limb;
      op_b_r       <= b_limb;

      prod_vld_r   <= op_vld_r;
      prod_first_r <= op_first_r;
      prod_last_r  <= op_last_r;
      prod_pos_r   <= op_pos_r;
      prod_r       <= op_a_r * op_b_r;

      if (prod_vld_r) begin
        acc_r <= acc_nxt;
      end
      o_vld <= prod_vld_r && prod_last_r;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic signed [A_W-1:0] a_rest;  // bits above the top limb, all sign
  logic signed [B_W-1:0] b_rest;

  assign a_rest = i_a >>> (LIMB * int'(i_a_limbs));
  assign b_rest = i_b >>> (LIMB * int'(i_b_limbs));

  a_limbs_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_start && o_ready) |-> i_a_limbs != '0 && i_b_limbs != '0
      && (a_rest == '0 || a_rest == '1) && (b_rest == '0 || b_rest == '1))
  else $error("fgr_pilot_mul: operand wider than its limbs");

  a_start_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_ready)
  else $error("fgr_pilot_mul: start while busy");
`endif

endmodule
