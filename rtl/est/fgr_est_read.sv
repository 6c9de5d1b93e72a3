// Read-out weights applied to the accumulators of one schedule entry and chain per clock.
module fgr_est_read
  import fgr_pkg::*;
  import fgr_est_pkg::*;
#(
    parameter int NUM_CHAINS = 4
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_img_off,
    input  logic      [  NTRAIN_W-1:0]           i_ntrain,
    input  logic      [NUM_CHAINS-1:0][     3:0] i_shift,
    input  read_ctl_t                            i_ctl,
    input  word_t                                i_rd_lo,
    input  word_t                                i_rd_hi,
    output read_ctl_t                            o_ctl,
    output fgr_cplx_t                            o_pk,
    output fgr_cplx_t                            o_qk,
    output fgr_cplx_t                            o_ph,
    output fgr_cplx_t                            o_qh,
    output fgr_uv_e                              o_code_lo,
    output fgr_uv_e                              o_code_hi
);

  // K is 65536 or 21845 = 5 * 17 * 257, so S K is a shift or three shifted adds.
  function automatic logic signed [PROD_W-1:0] times_k(logic signed [SUM_W-1:0] value,
                                                       logic third);
    logic signed [PROD_W-1:0] times5;
    logic signed [PROD_W-1:0] times85;
    if (!third) begin
      return PROD_W'(value) <<< 16;
    end
    times5 = PROD_W'(value) + (PROD_W'(value) <<< 2);
    times85 = times5 + (times5 <<< 4);
    return times85 + (times85 <<< 8);
  endfunction

  function automatic prod_t scale_k(sum_t value, logic third);
    return '{re: times_k(value.re, third), im: times_k(value.im, third)};
  endfunction

  // WEIGHTS
  read_ctl_t       r1_ctl;
  logic            r1_wanted;
  logic            r1_c2;
  logic      [5:0] r1_s;

  always_comb begin
    r1_wanted = i_img_off || (r1_ctl.kind != ENT_PAIR);
    r1_c2 = !r1_wanted && (i_ntrain == 3'd3);
    case (i_ntrain)
      3'd2:    r1_s = 6'd1;
      3'd3:    r1_s = r1_wanted ? 6'd0 : 6'd2;
      3'd4:    r1_s = 6'd2;
      default: r1_s = 6'd0;
    endcase
  end

  // PIPELINE
  read_ctl_t        r2_ctl;
  read_ctl_t        r3_ctl;
  sum_t             r2_sp_lo;
  sum_t             r2_sq_lo;
  sum_t             r2_sp_hi;
  sum_t             r2_sq_hi;
  fgr_uv_e          r2_code_lo;
  fgr_uv_e          r2_code_hi;
  logic             r2_third;
  logic      [ 5:0] r2_shift;
  prod_t            r3_pp_lo;
  prod_t            r3_pq_lo;
  prod_t            r3_pp_hi;
  prod_t            r3_pq_hi;
  fgr_uv_e          r3_code_lo;
  fgr_uv_e          r3_code_hi;
  logic      [ 5:0] r3_shift;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_ctl <= '0;
      r2_ctl <= '0;
      r3_ctl <= '0;
      o_ctl <= '0;
      r2_sp_lo <= '0;
      r2_sq_lo <= '0;
      r2_sp_hi <= '0;
      r2_sq_hi <= '0;
      r2_code_lo <= UV_P1;
      r2_code_hi <= UV_P1;
      r2_third <= 1'b0;
      r2_shift <= '0;
      r3_pp_lo <= '0;
      r3_pq_lo <= '0;
      r3_pp_hi <= '0;
      r3_pq_hi <= '0;
      r3_code_lo <= UV_P1;
      r3_code_hi <= UV_P1;
      r3_shift <= '0;
      o_pk <= '0;
      o_qk <= '0;
      o_ph <= '0;
      o_qh <= '0;
      o_code_lo <= UV_P1;
      o_code_hi <= UV_P1;
    end else begin
      r1_ctl <= i_ctl;

      // even and odd sums
      r2_ctl <= r1_ctl;
      r2_sp_lo <= sum_p(i_rd_lo.even, i_rd_lo.odd, r1_c2);
      r2_sq_lo <= sum_q(i_rd_lo.even, i_rd_lo.odd, r1_c2);
      r2_sp_hi <= sum_p(i_rd_hi.even, i_rd_hi.odd, r1_c2);
      r2_sq_hi <= sum_q(i_rd_hi.even, i_rd_hi.odd, r1_c2);
      r2_code_lo <= i_rd_lo.code;
      r2_code_hi <= i_rd_hi.code;
      r2_third <= r1_wanted && (i_ntrain == 3'd3);
      r2_shift <= 6'd16 + r1_s + 6'(i_shift[r1_ctl.chain]);

      // scaling
      r3_ctl <= r2_ctl;
      r3_pp_lo <= scale_k(r2_sp_lo, r2_third);
      r3_pq_lo <= scale_k(r2_sq_lo, r2_third);
      r3_pp_hi <= scale_k(r2_sp_hi, r2_third);
      r3_pq_hi <= scale_k(r2_sq_hi, r2_third);
      r3_code_lo <= r2_code_lo;
      r3_code_hi <= r2_code_hi;
      r3_shift <= r2_shift;

      // rounding
      o_ctl <= r3_ctl;
      o_pk <= round_c(r3_pp_lo, r3_shift);
      o_qk <= round_c(r3_pq_lo, r3_shift);
      o_ph <= round_c(r3_pp_hi, r3_shift);
      o_qh <= round_c(r3_pq_hi, r3_shift);
      o_code_lo <= r3_code_lo;
      o_code_hi <= r3_code_hi;
    end
  end

  logic unused_ok;
  assign unused_ok = ^{i_rd_lo.null_tone, i_rd_hi.null_tone};

endmodule
