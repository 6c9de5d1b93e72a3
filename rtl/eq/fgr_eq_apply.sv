// Data-pass datapath of the equalizer, from the tone-buffer reads to the entry results.
module fgr_eq_apply
  import fgr_pkg::*;
  import fgr_eq_pkg::*;
#(
    parameter  int NUM_CHAINS = 4,
    parameter  int ENTRIES     = 257,
    parameter  int BEAT_CLOCKS = 1,
    localparam int W_AW        = $clog2(ENTRIES * NUM_CHAINS),
    localparam int B_W         = 20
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
    output logic        [            5:0]            o_ent_sh,
    output logic                                     o_ent_half,
    output logic        [      ENTRY_W-1:0]          o_ent_entry
);

  // FORMATS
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
  // Stage registers load with their beat and hold, because the small build reads them over
  // several clocks of the beat.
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
      if (d1.vld) begin
        d2_w <= i_w_rdata;
        d2_sh <= i_sh_rdata;
        d2_scale <= i_scale_rdata;
      end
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
      if (d2.vld) begin
        d3_w <= d2_w;
        d3_sh <= d2_sh;
        d3_scale <= d2_scale;
      end
    end
  end

  // EXPONENT ALIGNMENT
  function automatic b_t align(logic signed [15:0] value, logic signed [5:0] d);
    if (d >= 0) begin
      return B_W'(value) <<< d;
    end
    return B_W'(value) >>> (-d);
  endfunction

  // The products take the tone before its left shift and the shift follows the product, which
  // gives the same sums with 16-bit operands. A right shift is applied to the tone itself.
  function automatic logic signed [15:0] narrow(logic signed [15:0] value, logic signed [5:0] d);
    if (d >= 0) begin
      return value;
    end
    return value >>> (-d);
  endfunction

  // Each complex product takes three multiplies, x.re (w.re + w.im), w.re xa and w.im xb. For
  // w x, xa = x.im - x.re and xb = x.re + x.im, and the result is (p0 - p2, p0 + p1). For
  // w conj(x), xa = x.re + x.im and xb = x.re - x.im, and the result is (p0 - p2, p0 - p1),
  // which keeps every operand within 17 bits.
  typedef struct packed {
    logic signed [15:0] re;
    logic signed [16:0] xa;
    logic signed [16:0] xb;
  } obs_pre_t;

  function automatic obs_pre_t obs_plain(logic signed [15:0] re, logic signed [15:0] im);
    return '{re: re, xa: 17'(im) - 17'(re), xb: 17'(re) + 17'(im)};
  endfunction

  function automatic obs_pre_t obs_conj(logic signed [15:0] re, logic signed [15:0] im);
    return '{re: re, xa: 17'(re) + 17'(im), xb: 17'(re) - 17'(im)};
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

  b_t                 b0_re;
  b_t                 b0_im;
  b_t                 b1_re;
  b_t                 b1_im;
  obs_pre_t           x0;
  obs_pre_t           x1;  // conj(b1) before the shift
  logic         [1:0] lshift_r;
  logic       [127:0] d4_w;
  logic       [  5:0] d4_sh;
  logic       [ 31:0] d4_scale;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d4 <= '0;
      b0_re <= '0;
      b0_im <= '0;
      b1_re <= '0;
      b1_im <= '0;
      x0 <= '0;
      x1 <= '0;
      lshift_r <= '0;
      d4_w <= '0;
      d4_sh <= '0;
      d4_scale <= '0;
    end else begin
      d4 <= d3;
      if (d3.vld) begin
        b0_re <= a0_re;
        b0_im <= a0_im;
        b1_re <= a1_re;
        b1_im <= a1_im;
        x0 <= obs_plain(narrow(obs_lo.re, d_lim), narrow(obs_lo.im, d_lim));
        x1 <= obs_conj(narrow(obs_hi.re, d_lim), narrow(obs_hi.im, d_lim));
        lshift_r <= (d_lim > 0) ? 2'(d_lim) : 2'd0;
        d4_w <= d3_w;
        d4_sh <= d3_sh;
        d4_scale <= d3_scale;
      end
    end
  end

  // IMAGE TERMS
  // W12 turns by +psi and W21 by -psi, both in one clock in the large build and one per clock
  // in the small build. The turned terms are registered with the aligned observations.
  localparam int TP_W = COEF_W + TRIG_W;
  localparam int TURN_LANES = (BEAT_CLOCKS == 1) ? 2 : 1;
  localparam int TURN_PHASES = 2 / TURN_LANES;

  logic signed [15:0] w12_raw_re;
  logic signed [15:0] w12_raw_im;
  logic signed [15:0] w21_raw_re;
  logic signed [15:0] w21_raw_im;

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

  logic                  turn_busy_r;
  logic [           1:0] turn_phase_r;
  logic                  turn_act;
  logic [           1:0] turn_phase;

  assign turn_act   = d2.vld || turn_busy_r;
  assign turn_phase = d2.vld ? 2'd0 : turn_phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_busy_r  <= 1'b0;
      turn_phase_r <= '0;
    end else begin
      turn_busy_r  <= turn_act && (32'(turn_phase) + 1 < TURN_PHASES);
      turn_phase_r <= turn_phase + 2'd1;
    end
  end

  logic signed [TP_W-1:0] tp     [TURN_LANES][3];
  logic                   tp_vld [TURN_LANES];
  logic                   tp_back[TURN_LANES];  // W21, turned by -psi

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int l = 0; l < TURN_LANES; l++) begin
        tp_vld[l]  <= 1'b0;
        tp_back[l] <= 1'b0;
        for (int i = 0; i < 3; i++) begin
          tp[l][i] <= '0;
        end
      end
    end else begin
      for (int l = 0; l < TURN_LANES; l++) begin
        logic               back;
        turn_t              turn;
        logic signed [15:0] raw_re;
        logic signed [15:0] raw_im;
        back = (32'(turn_phase) * TURN_LANES + l) == 1;
        turn = back ? i_turn_back : i_turn_fwd;
        raw_re = back ? w21_raw_re : w12_raw_re;
        raw_im = back ? w21_raw_im : w12_raw_im;
        tp_vld[l] <= turn_act;
        tp_back[l] <= back;
        if (turn_act) begin
          tp[l][0] <= turn_first(turn.cos, raw_re, raw_im);
          tp[l][1] <= turn_second(turn, raw_re);
          tp[l][2] <= turn_third(turn, raw_im);
        end
      end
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

  w_pre_t w_term[4];  // W11, W12s, W21s, W22

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < 4; i++) begin
        w_term[i] <= '0;
      end
    end else begin
      if (d3.vld) begin
        w_term[0] <= w_pre(d3_w[127:112], d3_w[111:96]);
        w_term[3] <= w_pre(d3_w[31:16], d3_w[15:0]);
      end
      for (int l = 0; l < TURN_LANES; l++) begin
        if (tp_vld[l]) begin
          w_term[tp_back[l]?2 : 1] <=
              w_pre(turned(tp[l][0], tp[l][2], 1'b1), turned(tp[l][0], tp[l][1], 1'b0));
        end
      end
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

  // An entry with a component at 24576 or more in magnitude is halved in its update, so that
  // the next steps stay clear of the bound.
  function automatic logic near_bound(logic [127:0] word);
    for (int i = 0; i < 8; i++) begin
      logic signed [15:0] value;
      value = word[i*16+:16];
      if (value >= 16'sd24576 || value <= -16'sd24576) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  logic       obs_push;
  logic       ent_push;
  logic [4:0] obs_bits;
  logic [4:0] ent_bits;
  logic [4:0] bits_run_r;
  logic       ent_near;
  logic       near_run_r;

  always_comb begin
    obs_bits = bitlen_b(b0_re);
    if (bitlen_b(b0_im) > obs_bits) obs_bits = bitlen_b(b0_im);
    if (bitlen_b(b1_re) > obs_bits) obs_bits = bitlen_b(b1_re);
    if (bitlen_b(b1_im) > obs_bits) obs_bits = bitlen_b(b1_im);
  end

  assign obs_push = d4.vld && i_lms_on;
  assign ent_push = obs_push && d4.last;
  assign ent_bits = (d4.first || obs_bits > bits_run_r) ? obs_bits : bits_run_r;
  assign ent_near = (!d4.first && near_run_r) || near_bound(d4_w);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bits_run_r <= '0;
      near_run_r <= 1'b0;
    end else if (obs_push) begin
      bits_run_r <= ent_bits;
      near_run_r <= ent_near;
    end
  end

  // COMBINER PRODUCTS
  // The four complex products of a beat, W11 b0, W12s conj(b1), W21s b0 and W22 conj(b1), take
  // one clock on four lanes in the large build and four clocks on one lane in the small build.
  localparam int LANES = 4 / BEAT_CLOCKS;
  localparam int PR_W = 34;

  typedef struct packed {
    logic        vld;
    logic [1:0]  phase;
    dctl_t       ctl;
    logic [1:0]  lshift;
    logic [5:0]  sh;
    logic [31:0] scale;
  } beat_t;

  beat_t comb_beat;
  beat_t comb_hold_r;
  logic  comb_busy_r;

  always_comb begin
    comb_beat = comb_hold_r;
    comb_beat.vld = comb_busy_r;
    if (d4.vld) begin
      comb_beat = '{vld: 1'b1, phase: 2'd0, ctl: d4, lshift: lshift_r, sh: d4_sh,
                    scale: d4_scale};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comb_hold_r <= '0;
      comb_busy_r <= 1'b0;
    end else begin
      comb_hold_r <= comb_beat;
      comb_hold_r.phase <= comb_beat.phase + 2'd1;
      comb_busy_r <= comb_beat.vld && (32'(comb_beat.phase) + 1 < BEAT_CLOCKS);
    end
  end

  logic signed [PR_W-1:0] pr       [LANES][3];
  logic                   pr_conj  [LANES];
  logic                   pr_row   [LANES];
  beat_t                  pr_beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pr_beat <= '0;
      for (int l = 0; l < LANES; l++) begin
        pr_conj[l] <= 1'b0;
        pr_row[l]  <= 1'b0;
        for (int i = 0; i < 3; i++) begin
          pr[l][i] <= '0;
        end
      end
    end else begin
      pr_beat <= comb_beat;
      for (int l = 0; l < LANES; l++) begin
        int       term;
        w_pre_t   w;
        obs_pre_t x;
        term = 32'(comb_beat.phase) * LANES + l;
        w = w_term[term];
        x = (term % 2 == 0) ? x0 : x1;
        pr_conj[l] <= (term % 2 == 1);
        pr_row[l] <= (term >= 2);
        if (comb_beat.vld) begin
          pr[l][0] <= PR_W'(x.re * w.sum);
          pr[l][1] <= PR_W'(w.re * x.xa);
          pr[l][2] <= PR_W'(w.im * x.xb);
        end
      end
    end
  end

  // LANE SUMS
  // Each lane's products, its lane sum with the shift by d, the sum over the lanes of a row and
  // the accumulation over the chains take one clock each.
  typedef logic signed [PR_W:0] part_t;

  a_t    part_re_r[LANES];
  a_t    part_im_r[LANES];
  logic  part_row_r[LANES];
  beat_t part_beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_beat <= '0;
      for (int l = 0; l < LANES; l++) begin
        part_re_r[l]  <= '0;
        part_im_r[l]  <= '0;
        part_row_r[l] <= 1'b0;
      end
    end else begin
      part_beat <= pr_beat;
      if (pr_beat.vld) begin
        for (int l = 0; l < LANES; l++) begin
          part_t part_re;
          part_t part_im;
          part_re = part_t'(pr[l][0]) - part_t'(pr[l][2]);
          part_im = pr_conj[l] ? part_t'(pr[l][0]) - part_t'(pr[l][1]) :
              part_t'(pr[l][0]) + part_t'(pr[l][1]);
          part_re_r[l] <= A_W'(part_re) <<< pr_beat.lshift;
          part_im_r[l] <= A_W'(part_im) <<< pr_beat.lshift;
          part_row_r[l] <= pr_row[l];
        end
      end
    end
  end

  // ROW SUMS
  a_t      row_re   [2];
  a_t      row_im   [2];
  biased_t bias;
  logic    row_start;
  biased_t row_re_r [2];
  biased_t row_im_r [2];
  beat_t   row_beat;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      row_re[r] = '0;
      row_im[r] = '0;
    end
    // With four lanes, lanes 0 and 1 always feed row 0 and lanes 2 and 3 row 1. The rows are
    // summed from that fixed map, because a row select per lane would chain four adders.
    if (LANES == 4) begin
      for (int l = 0; l < LANES; l++) begin
        row_re[l/2] = row_re[l/2] + part_re_r[l];
        row_im[l/2] = row_im[l/2] + part_im_r[l];
      end
    end else begin
      for (int l = 0; l < LANES; l++) begin
        row_re[part_row_r[l]] = row_re[part_row_r[l]] + part_re_r[l];
        row_im[part_row_r[l]] = row_im[part_row_r[l]] + part_im_r[l];
      end
    end
  end

  assign row_start = part_beat.vld && (part_beat.phase == 2'd0);
  assign bias = (row_start && part_beat.ctl.last) ? round_bias(part_beat.sh) : biased_t'(0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_beat <= '0;
      for (int r = 0; r < 2; r++) begin
        row_re_r[r] <= '0;
        row_im_r[r] <= '0;
      end
    end else begin
      row_beat <= part_beat;
      if (part_beat.vld) begin
        for (int r = 0; r < 2; r++) begin
          row_re_r[r] <= biased_t'(row_re[r]) + bias;
          row_im_r[r] <= biased_t'(row_im[r]) + bias;
        end
      end
    end
  end

  // CHAIN SUM
  biased_t acc_re_r [2];
  biased_t acc_im_r [2];
  logic    acc_start;
  logic    acc_end;

  assign acc_start = row_beat.vld && (row_beat.phase == 2'd0);
  assign acc_end = row_beat.vld && row_beat.ctl.last && (32'(row_beat.phase) + 1 == BEAT_CLOCKS);

  dctl_t        d6;
  logic  [ 5:0] d6_sh;
  logic  [31:0] d6_scale;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < 2; r++) begin
        acc_re_r[r] <= '0;
        acc_im_r[r] <= '0;
      end
      d6 <= '0;
      d6_sh <= '0;
      d6_scale <= '0;
    end else begin
      if (row_beat.vld) begin
        for (int r = 0; r < 2; r++) begin
          acc_re_r[r] <= ((acc_start && row_beat.ctl.first) ? biased_t'(0) : acc_re_r[r]) +
              row_re_r[r];
          acc_im_r[r] <= ((acc_start && row_beat.ctl.first) ? biased_t'(0) : acc_im_r[r]) +
              row_im_r[r];
        end
      end
      d6 <= row_beat.ctl;
      d6.vld <= acc_end;
      d6_sh <= row_beat.sh;
      d6_scale <= row_beat.scale;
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
      x_lo <= '{re: shift_sat16(acc_re_r[0], d6_sh), im: shift_sat16(acc_im_r[0], d6_sh)};
      x_hi <= '{re: shift_sat16(acc_re_r[1], d6_sh), im: neg16(shift_sat16(acc_im_r[1], d6_sh))};
      d7_scale <= d6_scale;
      d7.sc.k <= tone_lo;
    end
  end

  logic unused_ok;
  assign unused_ok = ^{part_beat.lshift, row_beat.lshift};

  assign d0 = i_d0;
  assign o_d6 = d7;
  assign o_x_lo = x_lo;
  assign o_x_hi = x_hi;
  assign o_scale = d7_scale;
  assign o_busy = d1.vld || d2.vld || d3.vld || d4.vld || turn_busy_r || comb_busy_r ||
      pr_beat.vld || part_beat.vld || row_beat.vld || d6.vld || d7.vld;
  assign o_obs_vld = obs_push;
  assign o_obs_addr = W_AW'(32'(d4.entry) * NUM_CHAINS + 32'(d4.chain));
  assign o_obs_w = d4_w;
  assign o_obs_b0_re = b0_re;
  assign o_obs_b0_im = b0_im;
  assign o_obs_b1_re = b1_re;
  assign o_obs_b1_im = b1_im;
  assign o_ent_vld = ent_push;
  assign o_ent_m = ent_bits;
  assign o_ent_sh = d4_sh;
  assign o_ent_half = ent_near && (d4_sh != '0);
  assign o_ent_entry = d4.entry;

endmodule
