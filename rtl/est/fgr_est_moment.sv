// Image moments of each complete tone pair in the last training symbol, summed per chain.
module fgr_est_moment
  import fgr_pkg::*;
  import fgr_est_pkg::*;
#(
    parameter int NUM_CHAINS = 4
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
    input  word_t                                      i_pair_lo,
    input  word_t                                      i_pair_hi,
    output logic                                       o_end_vld,
    output logic        [   CHAIN_W-1:0]               o_end_chain,
    output logic signed [NUM_CHAINS-1:0][ RATIO_W-1:0] o_num_re,
    output logic signed [NUM_CHAINS-1:0][ RATIO_W-1:0] o_num_im,
    output logic        [NUM_CHAINS-1:0][ RATIO_W-1:0] o_den
);

  typedef logic signed [31:0] square_t;

  function automatic square_t mul16(logic signed [15:0] a, logic signed [15:0] b);
    return a * b;
  endfunction

  // LS WEIGHTS
  logic       ls_doubled;
  logic [4:0] ls_shift;

  assign ls_doubled = (i_ntrain == 3'd3);

  always_comb begin
    case (i_ntrain)
      3'd2:    ls_shift = 5'd1;
      3'd3:    ls_shift = 5'd2;
      3'd4:    ls_shift = 5'd2;
      default: ls_shift = 5'd0;
    endcase
  end

  // PIPELINE
  logic                      ma_vld;
  logic                      ma_end;
  logic                      ma_epoch;
  logic        [CHAIN_W-1:0] ma_chain;
  sum_t                      ma_sp_lo;
  sum_t                      ma_sq_lo;
  sum_t                      ma_sp_hi;
  sum_t                      ma_sq_hi;
  fgr_uv_e                   ma_code_lo;
  fgr_uv_e                   ma_code_hi;
  logic        [        4:0] ma_shift;
  logic                      mb_vld;
  logic                      mb_end;
  logic                      mb_epoch;
  logic        [CHAIN_W-1:0] mb_chain;
  fgr_cplx_t                 mb_pk;
  fgr_cplx_t                 mb_qk;
  fgr_cplx_t                 mb_ph;
  fgr_cplx_t                 mb_qh;
  fgr_uv_e                   mb_code_lo;
  fgr_uv_e                   mb_code_hi;
  logic                      mc_vld;
  logic                      mc_end;
  logic                      mc_epoch;
  logic        [CHAIN_W-1:0] mc_chain;
  fgr_cplx_t                 mc_a11;
  fgr_cplx_t                 mc_a12;
  fgr_cplx_t                 mc_a21;
  fgr_cplx_t                 mc_a22;
  logic                      m_vld;
  logic                      m_end;
  logic                      m_epoch;
  logic        [CHAIN_W-1:0] m_chain;
  logic signed [MOMENT_W-1:0] m_num_re;
  logic signed [MOMENT_W-1:0] m_num_im;
  logic        [MOMENT_W-1:0] m_den;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ma_vld <= 1'b0;
      ma_end <= 1'b0;
      ma_epoch <= 1'b0;
      ma_chain <= '0;
      ma_sp_lo <= '0;
      ma_sq_lo <= '0;
      ma_sp_hi <= '0;
      ma_sq_hi <= '0;
      ma_code_lo <= UV_P1;
      ma_code_hi <= UV_P1;
      ma_shift <= '0;
      mb_vld <= 1'b0;
      mb_end <= 1'b0;
      mb_epoch <= 1'b0;
      mb_chain <= '0;
      mb_pk <= '0;
      mb_qk <= '0;
      mb_ph <= '0;
      mb_qh <= '0;
      mb_code_lo <= UV_P1;
      mb_code_hi <= UV_P1;
      mc_vld <= 1'b0;
      mc_end <= 1'b0;
      mc_epoch <= 1'b0;
      mc_chain <= '0;
      mc_a11 <= '0;
      mc_a12 <= '0;
      mc_a21 <= '0;
      mc_a22 <= '0;
      m_vld <= 1'b0;
      m_end <= 1'b0;
      m_epoch <= 1'b0;
      m_chain <= '0;
      m_num_re <= '0;
      m_num_im <= '0;
      m_den <= '0;
    end else begin
      // LS sums
      ma_vld <= i_pair_vld;
      ma_end <= i_pair_end;
      ma_epoch <= i_pair_epoch;
      ma_chain <= i_pair_chain;
      ma_sp_lo <= sum_p(i_pair_lo.even, i_pair_lo.odd, ls_doubled);
      ma_sq_lo <= sum_q(i_pair_lo.even, i_pair_lo.odd, ls_doubled);
      ma_sp_hi <= sum_p(i_pair_hi.even, i_pair_hi.odd, ls_doubled);
      ma_sq_hi <= sum_q(i_pair_hi.even, i_pair_hi.odd, ls_doubled);
      ma_code_lo <= i_pair_lo.code;
      ma_code_hi <= i_pair_hi.code;
      ma_shift <= ls_shift + 5'(i_shift[i_pair_chain]);

      // rounding
      mb_vld <= ma_vld;
      mb_end <= ma_end;
      mb_epoch <= ma_epoch;
      mb_chain <= ma_chain;
      mb_pk <= round_unit_c(ma_sp_lo, ma_shift);
      mb_qk <= round_unit_c(ma_sq_lo, ma_shift);
      mb_ph <= round_unit_c(ma_sp_hi, ma_shift);
      mb_qh <= round_unit_c(ma_sq_hi, ma_shift);
      mb_code_lo <= ma_code_lo;
      mb_code_hi <= ma_code_hi;

      // beat terms
      mc_vld <= mb_vld;
      mc_end <= mb_end;
      mc_epoch <= mb_epoch;
      mc_chain <= mb_chain;
      mc_a11 <= unit_mul(mb_pk, unit_conj(mb_code_lo));
      mc_a12 <= unit_mul(mb_qk, mb_code_hi);
      mc_a21 <= conj16(unit_mul(mb_ph, mb_code_lo));
      mc_a22 <= conj16(unit_mul(mb_qh, unit_conj(mb_code_hi)));

      // products
      m_vld <= mc_vld;
      m_end <= mc_end;
      m_epoch <= mc_epoch;
      m_chain <= mc_chain;
      m_num_re <= MOMENT_W'(mul16(mc_a12.re, mc_a22.re)) + MOMENT_W'(mul16(mc_a12.im, mc_a22.im)) +
          MOMENT_W'(mul16(mc_a21.re, mc_a11.re)) + MOMENT_W'(mul16(mc_a21.im, mc_a11.im));
      m_num_im <= MOMENT_W'(mul16(mc_a12.im, mc_a22.re)) - MOMENT_W'(mul16(mc_a12.re, mc_a22.im)) +
          MOMENT_W'(mul16(mc_a21.re, mc_a11.im)) - MOMENT_W'(mul16(mc_a21.im, mc_a11.re));
      m_den <= MOMENT_W'($unsigned(mul16(mc_a22.re, mc_a22.re))) +
          MOMENT_W'($unsigned(mul16(mc_a22.im, mc_a22.im))) +
          MOMENT_W'($unsigned(mul16(mc_a11.re, mc_a11.re))) +
          MOMENT_W'($unsigned(mul16(mc_a11.im, mc_a11.im)));
    end
  end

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

  assign o_end_vld = m_end && (m_epoch == i_epoch);
  assign o_end_chain = m_chain;

endmodule
