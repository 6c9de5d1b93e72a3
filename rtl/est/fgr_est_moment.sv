// Image moments of each complete tone pair, and the image terms of the stream, on one set of products.
module fgr_est_moment
  import fgr_pkg::*;
  import fgr_est_pkg::*;
#(
    parameter int NUM_CHAINS = 4,
    parameter int PAIR_W     = 8
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_burst_start,
    input  logic                                       i_epoch,
    input  logic        [  NTRAIN_W-1:0]               i_ntrain,
    input  logic        [NUM_CHAINS-1:0][         3:0] i_shift,
    input  logic                                       i_pair_vld,
    input  logic                                       i_pair_end,
    input  logic                                       i_pair_epoch,
    input  logic        [   CHAIN_W-1:0]               i_pair_chain,
    input  logic        [    PAIR_W-1:0]               i_pair_index,
    input  word_t                                      i_pair_lo,
    input  word_t                                      i_pair_hi,
    input  logic                                       i_share,
    input  fgr_cplx_t                                  i_rho,
    input  fgr_cplx_t                                  i_a11,
    input  fgr_cplx_t                                  i_a22,
    input  logic                                       i_acc_vld,
    input  wide_t                                      i_acc_p,
    input  wide_t                                      i_acc_q,
    input  logic        [    GAIN_W-1:0]               i_acc_gain,
    input  logic                                       i_read_vld,
    input  logic signed [           3:0][WIDE_X_W-1:0] i_read_x,
    input  logic signed [  WIDE_Y_W-1:0]               i_read_y,
    output logic signed [           3:0][WIDE_P_W-1:0] o_wide_prod,
    output fgr_cplx_t                                  o_a12,
    output fgr_cplx_t                                  o_a21,
    output logic                                       o_end_vld,
    output logic        [   CHAIN_W-1:0]               o_end_chain,
    output logic                                       o_pair_vld,
    output logic        [   CHAIN_W-1:0]               o_pair_chain,
    output logic        [    PAIR_W-1:0]               o_pair_index,
    output logic signed [  MOMENT_W-1:0]               o_pair_num_re,
    output logic signed [  MOMENT_W-1:0]               o_pair_num_im,
    output logic        [  MOMENT_W-1:0]               o_pair_den,
    output logic signed [NUM_CHAINS-1:0][ RATIO_W-1:0] o_num_re,
    output logic signed [NUM_CHAINS-1:0][ RATIO_W-1:0] o_num_im,
    output logic        [NUM_CHAINS-1:0][ RATIO_W-1:0] o_den
);

  typedef logic signed [31:0] product_t;

  localparam int PRODUCTS = 8;
  localparam int WIDE = 4;

  // LS SHIFT
  logic [4:0] ls_shift;

  always_comb begin
    case (i_ntrain)
      3'd2:    ls_shift = 5'd1;
      3'd3:    ls_shift = 5'd2;
      3'd4:    ls_shift = 5'd2;
      default: ls_shift = 5'd0;
    endcase
  end

  // PIPELINE
  logic                    ma_vld;
  logic                    ma_end;
  logic                    ma_epoch;
  logic      [CHAIN_W-1:0] ma_chain;
  logic      [ PAIR_W-1:0] ma_index;
  word_t                   ma_lo;
  word_t                   ma_hi;
  logic      [        4:0] ma_shift;
  logic                    mb_vld;
  logic                    mb_end;
  logic                    mb_epoch;
  logic      [CHAIN_W-1:0] mb_chain;
  logic      [ PAIR_W-1:0] mb_index;
  fgr_cplx_t               mb_pk;
  fgr_cplx_t               mb_qk;
  fgr_cplx_t               mb_ph;
  fgr_cplx_t               mb_qh;
  fgr_uv_e                 mb_code_lo;
  fgr_uv_e                 mb_code_hi;
  logic                    mb_null_lo;
  logic                    mb_null_hi;
  logic                    mc_vld;
  logic                    mc_end;
  logic                    mc_epoch;
  logic      [CHAIN_W-1:0] mc_chain;
  logic      [ PAIR_W-1:0] mc_index;
  fgr_cplx_t               mc_a11;
  fgr_cplx_t               mc_a12;
  fgr_cplx_t               mc_a21;
  fgr_cplx_t               mc_a22;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ma_vld <= 1'b0;
      ma_end <= 1'b0;
      ma_epoch <= 1'b0;
      ma_chain <= '0;
      ma_index <= '0;
      ma_lo <= '0;
      ma_hi <= '0;
      ma_shift <= '0;
      mb_vld <= 1'b0;
      mb_end <= 1'b0;
      mb_epoch <= 1'b0;
      mb_chain <= '0;
      mb_index <= '0;
      mb_pk <= '0;
      mb_qk <= '0;
      mb_ph <= '0;
      mb_qh <= '0;
      mb_code_lo <= UV_P1;
      mb_code_hi <= UV_P1;
      mb_null_lo <= 1'b0;
      mb_null_hi <= 1'b0;
      mc_vld <= 1'b0;
      mc_end <= 1'b0;
      mc_epoch <= 1'b0;
      mc_chain <= '0;
      mc_index <= '0;
      mc_a11 <= '0;
      mc_a12 <= '0;
      mc_a21 <= '0;
      mc_a22 <= '0;
    end else begin
      // pair words, registered ahead of any arithmetic
      ma_vld <= i_pair_vld;
      ma_end <= i_pair_end;
      ma_epoch <= i_pair_epoch;
      ma_chain <= i_pair_chain;
      ma_index <= i_pair_index;
      ma_lo <= i_pair_lo;
      ma_hi <= i_pair_hi;
      ma_shift <= ls_shift + 5'(i_shift[i_pair_chain]);

      // rounding
      mb_vld <= ma_vld;
      mb_end <= ma_end;
      mb_epoch <= ma_epoch;
      mb_chain <= ma_chain;
      mb_index <= ma_index;
      mb_pk <= round_acc_c(ma_lo.ap, 6'(ma_shift));
      mb_qk <= round_acc_c(ma_lo.aq, 6'(ma_shift));
      mb_ph <= round_acc_c(ma_hi.ap, 6'(ma_shift));
      mb_qh <= round_acc_c(ma_hi.aq, 6'(ma_shift));
      mb_code_lo <= ma_lo.code;
      mb_code_hi <= ma_hi.code;
      mb_null_lo <= ma_lo.null_tone;
      mb_null_hi <= ma_hi.null_tone;

      // beat terms, with the row of a null tone removed
      mc_vld <= mb_vld;
      mc_end <= mb_end;
      mc_epoch <= mb_epoch;
      mc_chain <= mb_chain;
      mc_index <= mb_index;
      mc_a11 <= mb_null_lo ? '0 : unit_mul(mb_pk, unit_conj(mb_code_lo));
      mc_a12 <= mb_null_hi ? '0 : unit_mul(mb_qk, mb_code_hi);
      mc_a21 <= mb_null_lo ? '0 : conj16(unit_mul(mb_ph, mb_code_lo));
      mc_a22 <= mb_null_hi ? '0 : conj16(unit_mul(mb_qh, unit_conj(mb_code_hi)));
    end
  end

  // SHARED PRODUCTS
  // The moments use them in the last training symbol, the symbol gains before it and the
  // stream after it, so one set serves all three. In the stream rho takes the place of
  // a12 and a21, which lines the products up for rho a22 and conj(rho) a11, and the four
  // wide products scale the channel terms of a later beat by the common gain.
  fgr_cplx_t                                op_a11;
  fgr_cplx_t                                op_a12;
  fgr_cplx_t                                op_a21;
  fgr_cplx_t                                op_a22;
  logic signed [PRODUCTS-1:0][        15:0] op_x;
  logic signed [PRODUCTS-1:0][        15:0] op_y;
  product_t    [PRODUCTS-1:0]               prod_r;
  logic signed [    WIDE-1:0][WIDE_X_W-1:0] wide_x;
  logic signed [    WIDE-1:0][WIDE_Y_W-1:0] wide_y;
  logic signed [    WIDE-1:0][WIDE_P_W-1:0] wide_r;
  logic                                     wide_ext;

  assign wide_ext = i_share ? i_read_vld : i_acc_vld;
  logic               p_vld;
  logic               p_end;
  logic               p_epoch;
  logic               p_share;
  logic [CHAIN_W-1:0] p_chain;
  logic [ PAIR_W-1:0] p_index;

  assign op_a11 = i_share ? i_a11 : mc_a11;
  assign op_a12 = i_share ? i_rho : mc_a12;
  assign op_a21 = i_share ? i_rho : mc_a21;
  assign op_a22 = i_share ? i_a22 : mc_a22;

  always_comb begin
    op_x[0] = op_a12.re;
    op_y[0] = op_a22.re;
    op_x[1] = op_a12.im;
    op_y[1] = op_a22.im;
    op_x[2] = op_a21.re;
    op_y[2] = op_a11.re;
    op_x[3] = op_a21.im;
    op_y[3] = op_a11.im;
    op_x[4] = op_a12.im;
    op_y[4] = op_a22.re;
    op_x[5] = op_a12.re;
    op_y[5] = op_a22.im;
    op_x[6] = op_a21.re;
    op_y[6] = op_a11.im;
    op_x[7] = op_a21.im;
    op_y[7] = op_a11.re;
    if (i_share) begin
      for (int i = 0; i < WIDE; i++) begin
        wide_x[i] = i_read_x[i];
        wide_y[i] = i_read_y;
      end
    end else if (i_acc_vld) begin
      wide_x[0] = i_acc_p.re;
      wide_x[1] = i_acc_p.im;
      wide_x[2] = i_acc_q.re;
      wide_x[3] = i_acc_q.im;
      for (int i = 0; i < WIDE; i++) begin
        wide_y[i] = WIDE_Y_W'(i_acc_gain);
      end
    end else begin
      wide_x[0] = WIDE_X_W'(mc_a22.re);
      wide_y[0] = WIDE_Y_W'(mc_a22.re);
      wide_x[1] = WIDE_X_W'(mc_a22.im);
      wide_y[1] = WIDE_Y_W'(mc_a22.im);
      wide_x[2] = WIDE_X_W'(mc_a11.re);
      wide_y[2] = WIDE_Y_W'(mc_a11.re);
      wide_x[3] = WIDE_X_W'(mc_a11.im);
      wide_y[3] = WIDE_Y_W'(mc_a11.im);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_r  <= '0;
      wide_r  <= '0;
      p_vld   <= 1'b0;
      p_end   <= 1'b0;
      p_epoch <= 1'b0;
      p_share <= 1'b0;
      p_chain <= '0;
      p_index <= '0;
    end else begin
      for (int i = 0; i < PRODUCTS; i++) begin
        prod_r[i] <= $signed(op_x[i]) * $signed(op_y[i]);
      end
      for (int i = 0; i < WIDE; i++) begin
        wide_r[i] <= $signed(wide_x[i]) * $signed(wide_y[i]);
      end
      p_vld   <= mc_vld && !i_share;
      p_end   <= mc_end && !i_share;
      p_epoch <= mc_epoch;
      p_share <= i_share;
      p_chain <= mc_chain;
      p_index <= mc_index;
    end
  end

  // STREAM IMAGE TERMS
  function automatic logic signed [15:0] round15(logic signed [32:0] value);
    logic signed [33:0] biased;
    biased = 34'(value) + 34'sd16384;
    biased = biased >>> 15;
    if (biased > 32767) begin
      return 16'sd32767;
    end else if (biased < -32768) begin
      return -16'sd32768;
    end
    return 16'(biased);
  endfunction

  assign o_a12.re = round15(33'(prod_r[0]) - 33'(prod_r[1]));
  assign o_a12.im = round15(33'(prod_r[4]) + 33'(prod_r[5]));
  assign o_a21.re = round15(33'(prod_r[2]) + 33'(prod_r[3]));
  assign o_a21.im = round15(33'(prod_r[6]) - 33'(prod_r[7]));

  // PAIR MOMENTS
  logic                       m_vld;
  logic                       m_end;
  logic                       m_epoch;
  logic        [ CHAIN_W-1:0] m_chain;
  logic signed [MOMENT_W-1:0] m_num_re;
  logic signed [MOMENT_W-1:0] m_num_im;
  logic        [MOMENT_W-1:0] m_den;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_vld <= 1'b0;
      m_end <= 1'b0;
      m_epoch <= 1'b0;
      m_chain <= '0;
      o_pair_index <= '0;
      m_num_re <= '0;
      m_num_im <= '0;
      m_den <= '0;
    end else begin
      m_vld <= p_vld;
      m_end <= p_end;
      m_epoch <= p_epoch;
      m_chain <= p_chain;
      o_pair_index <= p_index;
      m_num_re <= MOMENT_W'(prod_r[0]) + MOMENT_W'(prod_r[1]) + MOMENT_W'(prod_r[2]) +
          MOMENT_W'(prod_r[3]);
      m_num_im <= MOMENT_W'(prod_r[4]) - MOMENT_W'(prod_r[5]) + MOMENT_W'(prod_r[6]) -
          MOMENT_W'(prod_r[7]);
      m_den <= MOMENT_W'($unsigned(
          wide_r[0]
      )) + MOMENT_W'($unsigned(
          wide_r[1]
      )) + MOMENT_W'($unsigned(
          wide_r[2]
      )) + MOMENT_W'($unsigned(
          wide_r[3]
      ));
    end
  end

  assign o_pair_vld = m_vld && (m_epoch == i_epoch);
  assign o_pair_chain = m_chain;
  assign o_pair_num_re = m_num_re;
  assign o_pair_num_im = m_num_im;
  assign o_pair_den = m_den;

  // CHAIN SUMS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_num_re <= '0;
      o_num_im <= '0;
      o_den <= '0;
    end else if (i_burst_start) begin
      o_num_re <= '0;
      o_num_im <= '0;
      o_den <= '0;
    end else if (m_vld && m_epoch == i_epoch) begin
      o_num_re[m_chain] <= o_num_re[m_chain] + RATIO_W'(m_num_re);
      o_num_im[m_chain] <= o_num_im[m_chain] + RATIO_W'(m_num_im);
      o_den[m_chain] <= o_den[m_chain] + RATIO_W'(m_den);
    end
  end

  assign o_end_vld   = m_end && (m_epoch == i_epoch);
  assign o_wide_prod = wide_r;
  assign o_end_chain = m_chain;

  logic unused_ok;
  assign unused_ok = p_share;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_share_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_share |-> !mc_vld)
  else $error("fgr_est_moment: stream products while a pair moment is formed");

  a_wide_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wide_ext |-> !mc_vld)
  else $error("fgr_est_moment: symbol gain or common gain while a pair moment is formed");
`endif

endmodule
