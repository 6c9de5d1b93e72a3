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

  typedef logic signed [A_W:0] biased_t;

  // The rounding bias of the entry's shift is added with the last chain's row, so that the
  // result stage holds only the shift and the saturation. SH is read with the last chain, so
  // an earlier row would take the previous entry's bias.
  function automatic biased_t round_bias(logic [5:0] shift);
    return (shift == '0) ? '0 : ((A_W + 1)'(1) <<< (shift - 6'd1));
  endfunction

  function automatic logic signed [15:0] shift_sat16(biased_t biased, logic [5:0] shift);
    biased_t shifted;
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

  // TONE-BUFFER REGISTER
  // The tone-buffer words come straight from fft's macros, so they are registered before the
  // alignment shift.
  fgr_cplx_t    tb_lo_r;
  fgr_cplx_t    tb_hi_r;
  logic [127:0] d3_w;
  logic [  5:0] d3_sh;
  logic [ 31:0] d3_scale;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d3 <= '0;
      tb_lo_r <= '0;
      tb_hi_r <= '0;
      d3_w <= '0;
      d3_sh <= '0;
      d3_scale <= '0;
    end else begin
      d3 <= d2;
      tb_lo_r <= i_tb_lo;
      tb_hi_r <= i_tb_hi;
      d3_w <= d2_w;
      d3_sh <= d2_sh;
      d3_scale <= d2_scale;
    end
  end

  // EXPONENT ALIGNMENT
  function automatic b_t align(logic signed [15:0] value, logic signed [5:0] d);
    if (d >= 0) begin
      return B_W'(value) <<< d;
    end
    return B_W'(value) >>> (-d);
  endfunction

  // Each complex product takes three multiplies, x.re (w.re + w.im), w.re (x.im - x.re) and
  // w.im (x.re + x.im), whose sums give the real and imaginary parts exactly. The operand
  // sums are registered with the operands, so the product stage holds the multiplies alone.
  typedef struct packed {
    logic signed [B_W-1:0] re;
    logic signed [B_W:0]   diff;  // im - re
    logic signed [B_W:0]   sum;   // re + im
  } obs_pre_t;

  function automatic obs_pre_t obs_pre(b_t re, b_t im);
    return '{re: re, diff: (B_W + 1)'(im) - (B_W + 1)'(re), sum: (B_W + 1)'(re) + (B_W + 1)'(im)};
  endfunction

  logic signed [5:0] d_raw;
  logic signed [5:0] d_lim;
  fgr_cplx_t         obs_lo;
  fgr_cplx_t         obs_hi;
  b_t                a0_re;
  b_t                a0_im;
  b_t                a1_re;
  b_t                a1_im;

  assign d_raw  = 6'(signed'(d3.tag.exp[d3.chain])) - 6'(signed'(i_texp[d3.chain]));
  assign d_lim  = (d_raw > 6'sd3) ? 6'sd3 : (d_raw < -6'sd15) ? -6'sd15 : d_raw;
  assign obs_lo = (d3.sc.kind == ENT_NYQ) ? tb_hi_r : tb_lo_r;
  assign obs_hi = (d3.sc.kind == ENT_PAIR) ? tb_hi_r : '0;
  assign a0_re  = align(obs_lo.re, d_lim);
  assign a0_im  = align(obs_lo.im, d_lim);
  assign a1_re  = align(obs_hi.re, d_lim);
  assign a1_im  = align(obs_hi.im, d_lim);

  b_t           b0_re;
  b_t           b0_im;
  b_t           b1_re;
  b_t           b1_neg_im;
  obs_pre_t     x0;
  obs_pre_t     x1;
  logic [127:0] d4_w;
  logic [  5:0] d4_sh;
  logic [ 31:0] d4_scale;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d4 <= '0;
      b0_re <= '0;
      b0_im <= '0;
      b1_re <= '0;
      b1_neg_im <= '0;
      x0 <= '0;
      x1 <= '0;
      d4_w <= '0;
      d4_sh <= '0;
      d4_scale <= '0;
    end else begin
      d4 <= d3;
      b0_re <= a0_re;
      b0_im <= a0_im;
      b1_re <= a1_re;
      b1_neg_im <= a1_im;
      x0 <= obs_pre(a0_re, a0_im);
      x1 <= obs_pre(a1_re, -a1_im);
      d4_w <= d3_w;
      d4_sh <= d3_sh;
      d4_scale <= d3_scale;
    end
  end

  // IMAGE TERMS
  // W12 turns by +psi and W21 by -psi. The products are taken while the tone-buffer words are
  // registered, and the turned terms are registered with the aligned observations.
  localparam int TP_W = COEF_W + TRIG_W;

  logic signed [15:0] w12_raw_re;
  logic signed [15:0] w12_raw_im;
  logic signed [15:0] w21_raw_re;
  logic signed [15:0] w21_raw_im;
  logic signed [TP_W-1:0] tp [6];

  assign {w12_raw_re, w12_raw_im, w21_raw_re, w21_raw_im} = d2_w[95:32];

  // Three multiplies per term, C (w.re + w.im), w.re (S - C) and w.im (C + S). The first
  // less the third is the real part and the first plus the second the imaginary part.
  function automatic logic signed [TP_W-1:0] turn_first(trig_t cos, logic signed [15:0] re,
                                                        logic signed [15:0] im);
    logic signed [16:0] sum;
    sum = 17'(re) + 17'(im);
    return TP_W'(cos * sum);
  endfunction

  function automatic logic signed [TP_W-1:0] turn_second(turn_t turn, logic signed [15:0] re);
    logic signed [TRIG_W:0] diff;
    diff = (TRIG_W + 1)'(turn.sin) - (TRIG_W + 1)'(turn.cos);
    return TP_W'(re * diff);
  endfunction

  function automatic logic signed [TP_W-1:0] turn_third(turn_t turn, logic signed [15:0] im);
    logic signed [TRIG_W:0] sum;
    sum = (TRIG_W + 1)'(turn.cos) + (TRIG_W + 1)'(turn.sin);
    return TP_W'(im * sum);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < 6; i++) begin
        tp[i] <= '0;
      end
    end else begin
      tp[0] <= turn_first(i_turn_fwd.cos, w12_raw_re, w12_raw_im);
      tp[1] <= turn_second(i_turn_fwd, w12_raw_re);
      tp[2] <= turn_third(i_turn_fwd, w12_raw_im);
      tp[3] <= turn_first(i_turn_back.cos, w21_raw_re, w21_raw_im);
      tp[4] <= turn_second(i_turn_back, w21_raw_re);
      tp[5] <= turn_third(i_turn_back, w21_raw_im);
    end
  end

  function automatic logic signed [15:0] turned(logic signed [TP_W-1:0] first,
                                                logic signed [TP_W-1:0] second, logic subtract);
    logic signed [25:0] sum;
    sum = subtract ? 26'(first) - 26'(second) : 26'(first) + 26'(second);
    return sat16_wide(round7(sum));
  endfunction

  // COMBINER OPERANDS
  typedef struct packed {
    logic signed [15:0] re;
    logic signed [15:0] im;
    logic signed [16:0] sum;  // re + im
  } w_pre_t;

  function automatic w_pre_t w_pre(logic signed [15:0] re, logic signed [15:0] im);
    return '{re: re, im: im, sum: 17'(re) + 17'(im)};
  endfunction

  w_pre_t w11;
  w_pre_t w12;
  w_pre_t w21;
  w_pre_t w22;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w11 <= '0;
      w12 <= '0;
      w21 <= '0;
      w22 <= '0;
    end else begin
      w11 <= w_pre(d3_w[127:112], d3_w[111:96]);
      w12 <= w_pre(turned(tp[0], tp[2], 1'b1), turned(tp[0], tp[1], 1'b0));
      w21 <= w_pre(turned(tp[3], tp[5], 1'b1), turned(tp[3], tp[4], 1'b0));
      w22 <= w_pre(d3_w[31:16], d3_w[15:0]);
    end
  end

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

  assign obs_push = d4.vld && !d4.pil_pass && i_lms_on;
  assign ent_push = obs_push && d4.last;
  assign ent_bits = (d4.first || obs_bits > bits_run_r) ? obs_bits : bits_run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bits_run_r <= '0;
    end else if (obs_push) begin
      bits_run_r <= ent_bits;
    end
  end

  // COMBINER PRODUCTS
  logic signed [P_W-1:0] pr [12];
  dctl_t                 d5;
  logic        [    5:0] d5_sh;
  logic        [   31:0] d5_scale;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d5 <= '0;
      d5_sh <= '0;
      d5_scale <= '0;
      for (int i = 0; i < 12; i++) begin
        pr[i] <= '0;
      end
    end else begin
      d5 <= d4;
      d5_sh <= d4_sh;
      d5_scale <= d4_scale;
      pr[0] <= P_W'(x0.re * w11.sum);
      pr[1] <= P_W'(w11.re * x0.diff);
      pr[2] <= P_W'(w11.im * x0.sum);
      pr[3] <= P_W'(x1.re * w12.sum);
      pr[4] <= P_W'(w12.re * x1.diff);
      pr[5] <= P_W'(w12.im * x1.sum);
      pr[6] <= P_W'(x0.re * w21.sum);
      pr[7] <= P_W'(w21.re * x0.diff);
      pr[8] <= P_W'(w21.im * x0.sum);
      pr[9] <= P_W'(x1.re * w22.sum);
      pr[10] <= P_W'(w22.re * x1.diff);
      pr[11] <= P_W'(w22.im * x1.sum);
    end
  end

  // CHAIN SUM
  a_t row0_re;
  a_t row0_im;
  a_t row1_re;
  a_t row1_im;
  biased_t acc0_re_r;
  biased_t acc0_im_r;
  biased_t acc1_re_r;
  biased_t acc1_im_r;
  biased_t bias;

  assign row0_re = A_W'(pr[0]) - A_W'(pr[2]) + A_W'(pr[3]) - A_W'(pr[5]);
  assign row0_im = A_W'(pr[0]) + A_W'(pr[1]) + A_W'(pr[3]) + A_W'(pr[4]);
  assign row1_re = A_W'(pr[6]) - A_W'(pr[8]) + A_W'(pr[9]) - A_W'(pr[11]);
  assign row1_im = A_W'(pr[6]) + A_W'(pr[7]) + A_W'(pr[9]) + A_W'(pr[10]);
  assign bias = d5.last ? round_bias(d5_sh) : biased_t'(0);

  dctl_t        d6;
  logic  [ 5:0] d6_sh;
  logic  [31:0] d6_scale;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc0_re_r <= '0;
      acc0_im_r <= '0;
      acc1_re_r <= '0;
      acc1_im_r <= '0;
      d6 <= '0;
      d6_sh <= '0;
      d6_scale <= '0;
    end else begin
      if (d5.vld) begin
        acc0_re_r <= (d5.first ? biased_t'(0) : acc0_re_r) + biased_t'(row0_re) + bias;
        acc0_im_r <= (d5.first ? biased_t'(0) : acc0_im_r) + biased_t'(row0_im) + bias;
        acc1_re_r <= (d5.first ? biased_t'(0) : acc1_re_r) + biased_t'(row1_re) + bias;
        acc1_im_r <= (d5.first ? biased_t'(0) : acc1_im_r) + biased_t'(row1_im) + bias;
      end
      d6 <= d5;
      d6.vld <= d5.vld && d5.last;
      d6_sh <= d5_sh;
      d6_scale <= d5_scale;
    end
  end

  // ENTRY RESULT
  dctl_t                  d7;
  fgr_cplx_t              x_lo;
  fgr_cplx_t              x_hi;
  logic      [      31:0] d7_scale;
  logic      [TONE_W-1:0] tone_lo;

  assign tone_lo = (d6.sc.kind == ENT_NYQ) ? TONE_W'(i_n_tones >> 1) :
                   (d6.sc.kind == ENT_DC) ? '0 : d6.sc.k;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d7 <= '0;
      x_lo <= '0;
      x_hi <= '0;
      d7_scale <= '0;
    end else begin
      d7 <= d6;
      x_lo <= '{re: shift_sat16(acc0_re_r, d6_sh), im: shift_sat16(acc0_im_r, d6_sh)};
      x_hi <= '{re: shift_sat16(acc1_re_r, d6_sh), im: neg16(shift_sat16(acc1_im_r, d6_sh))};
      d7_scale <= d6_scale;
      d7.sc.k <= tone_lo;
    end
  end

  assign d0 = i_d0;
  assign o_d6 = d7;
  assign o_x_lo = x_lo;
  assign o_x_hi = x_hi;
  assign o_scale = d7_scale;
  assign o_busy = d1.vld || d2.vld || d3.vld || d4.vld || d5.vld || d6.vld || d7.vld;
  assign o_obs_vld = obs_push;
  assign o_obs_addr = W_AW'(32'(d4.entry) * NUM_CHAINS + 32'(d4.chain));
  assign o_obs_w = d4_w;
  assign o_obs_b0_re = b0_re;
  assign o_obs_b0_im = b0_im;
  assign o_obs_b1_re = b1_re;
  assign o_obs_b1_im = b1_neg_im;
  assign o_ent_vld = ent_push;
  assign o_ent_m = ent_bits;
  assign o_ent_sh = d4_sh;

endmodule
