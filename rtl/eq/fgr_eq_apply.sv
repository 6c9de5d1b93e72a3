// Data-pass datapath of the equalizer, from the tone-buffer reads to the entry results.
module fgr_eq_apply
  import fgr_pkg::*;
  import fgr_eq_pkg::*;
#(
    parameter  int NUM_CHAINS = 4,
    parameter  int ENTRIES    = 257,
    localparam int W_AW       = $clog2(ENTRIES * NUM_CHAINS),
    localparam int B_W        = 20
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic        [       TONE_W:0]            i_n_tones,
    input  logic        [NUM_CHAINS-1:0][EXP_W-1:0]  i_texp,
    input  turn_t                                    i_turn_fwd,
    input  turn_t                                    i_turn_back,
    input  logic                                     i_lms_on,
    input  dctl_t                                    i_d0,
    input  logic        [          127:0]            i_w_rdata,
    input  logic        [            5:0]            i_sh_rdata,
    input  logic        [           31:0]            i_scale_rdata,
    input  fgr_cplx_t                                i_tb_lo,
    input  fgr_cplx_t                                i_tb_hi,
    output dctl_t                                    o_d6,
    output fgr_cplx_t                                o_x_lo,
    output fgr_cplx_t                                o_x_hi,
    output logic        [           31:0]            o_scale,
    output logic                                     o_busy,
    output logic                                     o_obs_vld,
    output logic        [       W_AW-1:0]            o_obs_addr,
    output logic        [          127:0]            o_obs_w,
    output logic signed [        B_W-1:0]            o_obs_b0_re,
    output logic signed [        B_W-1:0]            o_obs_b0_im,
    output logic signed [        B_W-1:0]            o_obs_b1_re,
    output logic signed [        B_W-1:0]            o_obs_b1_im,
    output logic                                     o_ent_vld,
    output logic        [            4:0]            o_ent_m,
    output logic        [            5:0]            o_ent_sh
);

  // FORMATS
  localparam int P_W = 37;
  localparam int A_W = 42;

  typedef logic signed [B_W-1:0] b_t;
  typedef logic signed [A_W-1:0] a_t;

  function automatic logic signed [15:0] round_sat16(a_t value, logic [5:0] shift);
    logic signed [A_W:0] biased;
    logic signed [A_W:0] shifted;
    biased = (shift == '0) ? (A_W + 1)'(value) :
        (A_W + 1)'(value) + ((A_W + 1)'(1) <<< (shift - 6'd1));
    shifted = biased >>> shift;
    if (shifted > 32767) begin
      return 16'sd32767;
    end else if (shifted < -32768) begin
      return -16'sd32768;
    end
    return 16'(shifted);
  endfunction

  // READ PIPELINE

  dctl_t         d0;
  dctl_t         d1;
  dctl_t         d2;
  dctl_t         d3;
  dctl_t         d4;
  logic  [127:0] d2_w;
  logic  [  5:0] d2_sh;
  logic  [ 31:0] d2_scale;


  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1 <= '0;
      d2 <= '0;
      d2_w <= '0;
      d2_sh <= '0;
      d2_scale <= '0;
    end else begin
      d1 <= d0;
      d2 <= d1;
      d2_w <= i_w_rdata;
      d2_sh <= i_sh_rdata;
      d2_scale <= i_scale_rdata;
    end
  end

  // EXPONENT ALIGNMENT
  function automatic b_t align(logic signed [15:0] value, logic signed [5:0] d);
    if (d >= 0) begin
      return B_W'(value) <<< d;
    end
    return B_W'(value) >>> (-d);
  endfunction

  logic signed [5:0] d_raw;
  logic signed [5:0] d_lim;
  fgr_cplx_t         obs_lo;
  fgr_cplx_t         obs_hi;

  assign d_raw  = 6'(signed'(d2.tag.exp[d2.chain])) - 6'(signed'(i_texp[d2.chain]));
  assign d_lim  = (d_raw > 6'sd3) ? 6'sd3 : (d_raw < -6'sd15) ? -6'sd15 : d_raw;
  assign obs_lo = (d2.sc.kind == ENT_NYQ) ? i_tb_hi : i_tb_lo;
  assign obs_hi = (d2.sc.kind == ENT_PAIR) ? i_tb_hi : '0;

  b_t           b0_re;
  b_t           b0_im;
  b_t           b1_re;
  b_t           b1_im;
  b_t           b1_neg_im;
  logic [127:0] d3_w;
  logic [  5:0] d3_sh;
  logic [ 31:0] d3_scale;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d3 <= '0;
      b0_re <= '0;
      b0_im <= '0;
      b1_re <= '0;
      b1_im <= '0;
      b1_neg_im <= '0;
      d3_w <= '0;
      d3_sh <= '0;
      d3_scale <= '0;
    end else begin
      d3 <= d2;
      b0_re <= align(obs_lo.re, d_lim);
      b0_im <= align(obs_lo.im, d_lim);
      b1_re <= align(obs_hi.re, d_lim);
      b1_im <= -align(obs_hi.im, d_lim);
      b1_neg_im <= align(obs_hi.im, d_lim);
      d3_w <= d2_w;
      d3_sh <= d2_sh;
      d3_scale <= d2_scale;
    end
  end

  // IMAGE TERMS
  // W12 turns by +psi and W21 by -psi. The products are taken while b is aligned, and the
  // turned terms feed the combiner products of the next stage.
  localparam int TP_W = COEF_W + TRIG_W;

  logic signed [15:0] w12_raw_re;
  logic signed [15:0] w12_raw_im;
  logic signed [15:0] w21_raw_re;
  logic signed [15:0] w21_raw_im;
  logic signed [TP_W-1:0] tp [8];

  assign {w12_raw_re, w12_raw_im, w21_raw_re, w21_raw_im} = d2_w[95:32];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < 8; i++) begin
        tp[i] <= '0;
      end
    end else begin
      tp[0] <= w12_raw_re * i_turn_fwd.cos;
      tp[1] <= w12_raw_im * i_turn_fwd.sin;
      tp[2] <= w12_raw_re * i_turn_fwd.sin;
      tp[3] <= w12_raw_im * i_turn_fwd.cos;
      tp[4] <= w21_raw_re * i_turn_back.cos;
      tp[5] <= w21_raw_im * i_turn_back.sin;
      tp[6] <= w21_raw_re * i_turn_back.sin;
      tp[7] <= w21_raw_im * i_turn_back.cos;
    end
  end

  function automatic logic signed [15:0] turned(logic signed [TP_W-1:0] first,
                                                logic signed [TP_W-1:0] second, logic subtract);
    logic signed [25:0] sum;
    sum = subtract ? 26'(first) - 26'(second) : 26'(first) + 26'(second);
    return sat16_wide(round7(sum));
  endfunction

  // LMS OBSERVATIONS
  // Each data-pass read of an updating symbol keeps its W word and observations, and each
  // entry its largest observation bit length and SH, until the errors of the entry are back.
  function automatic logic [4:0] bitlen_b(b_t value);
    logic [B_W-1:0] magnitude;
    logic [4:0] n;
    magnitude = value[B_W-1] ? ~value : value;
    n = '0;
    for (int i = 0; i < B_W; i++) begin
      if (magnitude[i]) begin
        n = 5'(i + 1);
      end
    end
    return n;
  endfunction

  logic       obs_push;
  logic       ent_push;
  logic [4:0] obs_bits;
  logic [4:0] ent_bits;
  logic [4:0] bits_run_r;

  always_comb begin
    obs_bits = bitlen_b(b0_re);
    if (bitlen_b(b0_im) > obs_bits) obs_bits = bitlen_b(b0_im);
    if (bitlen_b(b1_re) > obs_bits) obs_bits = bitlen_b(b1_re);
    if (bitlen_b(b1_neg_im) > obs_bits) obs_bits = bitlen_b(b1_neg_im);
  end

  assign obs_push = d3.vld && !d3.pil_pass && i_lms_on;
  assign ent_push = obs_push && d3.last;
  assign ent_bits = (d3.first || obs_bits > bits_run_r) ? obs_bits : bits_run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bits_run_r <= '0;
    end else if (obs_push) begin
      bits_run_r <= ent_bits;
    end
  end

  // COMBINER PRODUCTS
  logic signed [15:0] w11_re;
  logic signed [15:0] w11_im;
  logic signed [15:0] w12_re;
  logic signed [15:0] w12_im;
  logic signed [15:0] w21_re;
  logic signed [15:0] w21_im;
  logic signed [15:0] w22_re;
  logic signed [15:0] w22_im;

  assign w11_re = d3_w[127:112];
  assign w11_im = d3_w[111:96];
  assign w22_re = d3_w[31:16];
  assign w22_im = d3_w[15:0];
  assign w12_re = turned(tp[0], tp[1], 1'b1);
  assign w12_im = turned(tp[2], tp[3], 1'b0);
  assign w21_re = turned(tp[4], tp[5], 1'b1);
  assign w21_im = turned(tp[6], tp[7], 1'b0);

  // Each complex product takes three multiplies, x.re (w.re + w.im), w.re (x.im - x.re) and
  // w.im (x.re + x.im), whose sums give the real and imaginary parts exactly.
  typedef struct packed {
    logic signed [B_W-1:0] re;
    logic signed [B_W:0]   diff;  // im - re
    logic signed [B_W:0]   sum;   // re + im
  } obs_pre_t;

  function automatic obs_pre_t obs_pre(b_t re, b_t im);
    return '{re: re, diff: (B_W + 1)'(im) - (B_W + 1)'(re), sum: (B_W + 1)'(re) + (B_W + 1)'(im)};
  endfunction

  obs_pre_t          x0;
  obs_pre_t          x1;
  logic signed [P_W-1:0] pr [12];
  logic        [    5:0] d4_sh;
  logic        [   31:0] d4_scale;

  assign x0 = obs_pre(b0_re, b0_im);
  assign x1 = obs_pre(b1_re, b1_im);

  function automatic logic signed [P_W-1:0] gauss_first(b_t x_re, logic signed [15:0] w_re,
                                                        logic signed [15:0] w_im);
    logic signed [16:0] w_sum;
    w_sum = 17'(w_re) + 17'(w_im);
    return P_W'(x_re * w_sum);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d4 <= '0;
      d4_sh <= '0;
      d4_scale <= '0;
      for (int i = 0; i < 12; i++) begin
        pr[i] <= '0;
      end
    end else begin
      d4 <= d3;
      d4_sh <= d3_sh;
      d4_scale <= d3_scale;
      pr[0] <= gauss_first(x0.re, w11_re, w11_im);
      pr[1] <= P_W'(w11_re * x0.diff);
      pr[2] <= P_W'(w11_im * x0.sum);
      pr[3] <= gauss_first(x1.re, w12_re, w12_im);
      pr[4] <= P_W'(w12_re * x1.diff);
      pr[5] <= P_W'(w12_im * x1.sum);
      pr[6] <= gauss_first(x0.re, w21_re, w21_im);
      pr[7] <= P_W'(w21_re * x0.diff);
      pr[8] <= P_W'(w21_im * x0.sum);
      pr[9] <= gauss_first(x1.re, w22_re, w22_im);
      pr[10] <= P_W'(w22_re * x1.diff);
      pr[11] <= P_W'(w22_im * x1.sum);
    end
  end

  // CHAIN SUM
  a_t row0_re;
  a_t row0_im;
  a_t row1_re;
  a_t row1_im;
  a_t acc0_re_r;
  a_t acc0_im_r;
  a_t acc1_re_r;
  a_t acc1_im_r;

  assign row0_re = A_W'(pr[0]) - A_W'(pr[2]) + A_W'(pr[3]) - A_W'(pr[5]);
  assign row0_im = A_W'(pr[0]) + A_W'(pr[1]) + A_W'(pr[3]) + A_W'(pr[4]);
  assign row1_re = A_W'(pr[6]) - A_W'(pr[8]) + A_W'(pr[9]) - A_W'(pr[11]);
  assign row1_im = A_W'(pr[6]) + A_W'(pr[7]) + A_W'(pr[9]) + A_W'(pr[10]);

  dctl_t        d5;
  logic  [ 5:0] d5_sh;
  logic  [31:0] d5_scale;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc0_re_r <= '0;
      acc0_im_r <= '0;
      acc1_re_r <= '0;
      acc1_im_r <= '0;
      d5 <= '0;
      d5_sh <= '0;
      d5_scale <= '0;
    end else begin
      if (d4.vld) begin
        acc0_re_r <= (d4.first ? '0 : acc0_re_r) + row0_re;
        acc0_im_r <= (d4.first ? '0 : acc0_im_r) + row0_im;
        acc1_re_r <= (d4.first ? '0 : acc1_re_r) + row1_re;
        acc1_im_r <= (d4.first ? '0 : acc1_im_r) + row1_im;
      end
      d5 <= d4;
      d5.vld <= d4.vld && d4.last;
      d5_sh <= d4_sh;
      d5_scale <= d4_scale;
    end
  end

  // ENTRY RESULT
  dctl_t                  d6;
  fgr_cplx_t              x_lo;
  fgr_cplx_t              x_hi;
  logic      [      31:0] d6_scale;
  logic      [TONE_W-1:0] tone_lo;

  assign tone_lo = (d5.sc.kind == ENT_NYQ) ? TONE_W'(i_n_tones >> 1) :
                   (d5.sc.kind == ENT_DC) ? '0 : d5.sc.k;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d6 <= '0;
      x_lo <= '0;
      x_hi <= '0;
      d6_scale <= '0;
    end else begin
      d6 <= d5;
      x_lo <= '{re: round_sat16(acc0_re_r, d5_sh), im: round_sat16(acc0_im_r, d5_sh)};
      x_hi <= '{re: round_sat16(acc1_re_r, d5_sh), im: neg16(round_sat16(acc1_im_r, d5_sh))};
      d6_scale <= d5_scale;
      d6.sc.k <= tone_lo;
    end
  end

  assign d0 = i_d0;
  assign o_d6 = d6;
  assign o_x_lo = x_lo;
  assign o_x_hi = x_hi;
  assign o_scale = d6_scale;
  assign o_busy = d1.vld || d2.vld || d3.vld || d4.vld || d5.vld || d6.vld;
  assign o_obs_vld = obs_push;
  assign o_obs_addr = W_AW'(32'(d3.entry) * NUM_CHAINS + 32'(d3.chain));
  assign o_obs_w = d3_w;
  assign o_obs_b0_re = b0_re;
  assign o_obs_b0_im = b0_im;
  assign o_obs_b1_re = b1_re;
  assign o_obs_b1_im = b1_neg_im;
  assign o_ent_vld = ent_push;
  assign o_ent_m = ent_bits;
  assign o_ent_sh = d3_sh;

endmodule
