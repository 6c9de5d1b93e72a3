// Burst detector: lag-16 autocorrelation over the chains with floor threshold and plateau check.
module fgr_det
  import fgr_pkg::*;
#(
    parameter int NUM_CHAINS = 4,
    parameter int QEN_W      = 40   // qualification energy
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  fgr_cfg_t                         i_cfg,
    input  logic                             i_cs_vld,
    input  fgr_cs_t                          i_cs,
    input  logic                             i_arm,
    output logic                             o_trig,
    output logic      [    SIDX_W-1:0]       o_trig_start,
    output logic                             o_qual,
    output logic                             o_rej,
    output logic                             o_r16_vld,
    output fgr_corr_t                        o_r16,
    output logic                             o_stf_end_vld,
    output logic      [    SIDX_W-1:0]       o_stf_end,
    output logic      [     QEN_W-1:0]       o_qual_energy,
    output logic      [NUM_CHAINS-1:0][15:0] o_floor
);

  // CONSTANTS
  localparam int LAG = 16;
  localparam int CW_LAG = 8;  // lag of the CW term
  localparam int WIN = 16;
  localparam int PROD_W = 33;  // x * conj(y) component
  localparam int PWR_W = 32;  // |x|^2
  localparam int SUM_W = PROD_W + 2;  // over four chains
  localparam int PSUM_W = PWR_W + 2;
  localparam int PC_W = PWR_W + 4;  // window power of one chain
  localparam int CWIN_W = SUM_W + 4;  // C(n)
  localparam int PTOT_W = PC_W + 2;
  localparam int MAG_W = 41;
  localparam int THR_W = PTOT_W + 8;
  localparam int ACC_W = 40;  // R and L over the qualification stretch
  localparam int RULE_W = ACC_W + 10;  // qualification rule, in units of S / 64
  localparam int FLOOR_DOWN = 4;
  localparam int FLOOR_UP = 12;
  localparam logic [PC_W-1:0] FLOOR_MIN = PC_W'(4096);
  localparam logic [5:0] R16_W = 6'($unsigned(CORR_W));
  localparam logic [5:0] LAST_QUAL = 6'($unsigned(DET_Q - 1));
  localparam logic [8:0] LAST_PLATEAU = 9'd255;  // plateau-end search bound, minus one
  localparam logic [SIDX_W-1:0] START_LAG = $unsigned(DET_LAG);
  localparam logic [SIDX_W-1:0] END_LAG = 32'd8;  // plateau end to STF end

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  typedef enum logic [1:0] {
    SEARCH  = 2'd0,
    QUAL    = 2'd1,
    PLATEAU = 2'd2
  } state_e;

  // beat fields that the detector uses
  typedef struct packed {
    logic [SIDX_W-1:0]  sidx;
    logic [CHAIN_W-1:0] chain;
    logic               first;
    logic               last;
    logic               en;
    logic               clip;
    fgr_cplx_t          x;
  } beat_t;

  // INPUT REGISTER
  logic                    in_vld_r;
  beat_t                   in_r;

  // DELAY LINES
  fgr_cplx_t               line_r     [NUM_CHAINS][LAG];

  // BEAT STAGE 1
  logic                    b1_vld_r;
  beat_t                   b1_r;
  fgr_cplx_t               b1_x16_r;
  fgr_cplx_t               b1_x8_r;
  logic signed [SAMPLE_W:0] b1_x_sum_r, b1_x_diff_r, b1_x16_pair_r, b1_x8_pair_r;

  // BEAT STAGE 2
  logic                    b2_vld_r;
  logic      [CHAIN_W-1:0] b2_chain_r;
  logic b2_first_r, b2_last_r, b2_en_r, b2_clip_r;
  logic [SIDX_W-1:0] b2_sidx_r;
  prod_t b2_c_common_r, b2_c_by_im_r, b2_c_by_re_r;
  prod_t b2_l_common_r, b2_l_by_im_r, b2_l_by_re_r;
  prod_t b2_sq_re_r, b2_sq_im_r, b2_sq16_re_r, b2_sq16_im_r;
  logic b2_arm_r;  // i_arm taken with the first beat

  // BEAT ACCUMULATION
  logic [PC_W-1:0] pc_r[NUM_CHAINS];
  sum_t cs_re_r, cs_im_r, ls_re_r, ls_im_r;
  logic [    PSUM_W-1:0] ps_r;
  logic                  clip_r;
  logic [NUM_CHAINS-1:0] en_r;

  // SAMPLE STAGE 1
  logic                  t1_vld_r;
  logic [    SIDX_W-1:0] t1_sidx_r;
  sum_t t1_cs_re_r, t1_cs_im_r, t1_ls_re_r, t1_ls_im_r;
  logic [    PSUM_W-1:0] t1_ps_r;
  logic                  t1_clip_r;
  logic [NUM_CHAINS-1:0] t1_en_r;
  logic                  t1_arm_r;
  logic [      PC_W-1:0] t1_pc_r     [NUM_CHAINS];
  sum_t                  cs_line_re_r[       WIN];
  sum_t                  cs_line_im_r[       WIN];
  logic signed [CWIN_W-1:0] c_re_r, c_im_r;
  logic [PTOT_W-1:0] p_line_r  [       WIN];
  logic [  PC_W-1:0] floor_r   [NUM_CHAINS];

  // SAMPLE STAGE 2
  logic              t2_vld_r;
  logic [SIDX_W-1:0] t2_sidx_r;
  logic signed [CWIN_W-1:0] t2_c_re_r, t2_c_im_r;
  logic [  PTOT_W:0] t2_p_r;
  logic [PTOT_W-1:0] t2_level_r;
  sum_t t2_cs_re_r, t2_cs_im_r, t2_ls_re_r, t2_ls_im_r;
  logic [PSUM_W-1:0] t2_ps_r;
  logic              t2_clip_r;
  logic              t2_arm_r;

  // SAMPLE STAGE 3
  logic              t3_vld_r;
  logic [SIDX_W-1:0] t3_sidx_r;
  logic [ MAG_W-1:0] t3_larger_r, t3_smaller_r;
  logic [  PTOT_W:0] t3_p_r;
  logic              t3_arm_r;
  acc_t r_re_r, r_im_r, l_re_r, l_im_r;
  logic      [ ACC_W-1:0] ps_acc_r;
  logic                   k_r;

  // SAMPLE STAGE 4
  logic                   t4_vld_r;
  logic      [SIDX_W-1:0] t4_sidx_r;
  logic                   t4_above_r;
  logic      [   ACC_W:0] t4_mag_l_r;
  logic      [   ACC_W:0] t4_mag_r_r;
  logic      [ ACC_W-1:0] t4_ps_r;
  logic                   t4_k_r;
  logic                   t4_arm_r;
  logic      [       5:0] t4_shift_r;

  // CONTROL
  state_e                 state_r;
  logic      [       5:0] qcnt_r;
  logic      [       5:0] above_cnt_r;
  logic      [       8:0] pcnt_r;

  // INPUT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_vld_r <= 1'b0;
      in_r     <= '0;
    end else begin
      in_vld_r   <= i_cs_vld;
      in_r.sidx  <= i_cs.sidx;
      in_r.chain <= i_cs.chain;
      in_r.first <= i_cs.first;
      in_r.last  <= i_cs.last;
      in_r.en    <= i_cs.en;
      in_r.clip  <= i_cs.clip;
      in_r.x     <= i_cs.x;
    end
  end

  // BEAT 1: DELAY LINES AND OPERAND SUMS
  // Each lag product x·conj(v) takes three multiplies. With k = x.re (v.re - v.im),
  // Re = k + v.im (x.re + x.im) and Im = k + v.re (x.im - x.re). The operand sums are
  // registered here, so that the product stage holds the multiplies alone.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b1_vld_r <= 1'b0;
      b1_r     <= '0;
      b1_x16_r <= '0;
      b1_x8_r  <= '0;
      b1_x_sum_r <= '0;
      b1_x_diff_r <= '0;
      b1_x16_pair_r <= '0;
      b1_x8_pair_r <= '0;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        for (int k = 0; k < LAG; k++) line_r[c][k] <= '0;
      end
    end else begin
      b1_vld_r <= in_vld_r;
      b1_r     <= in_r;
      b1_x_sum_r <= (SAMPLE_W + 1)'(in_r.x.re) + (SAMPLE_W + 1)'(in_r.x.im);
      b1_x_diff_r <= (SAMPLE_W + 1)'(in_r.x.im) - (SAMPLE_W + 1)'(in_r.x.re);
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (in_r.chain == c[CHAIN_W-1:0]) begin
          b1_x16_r <= line_r[c][LAG-1];
          b1_x8_r  <= line_r[c][CW_LAG-1];
          b1_x16_pair_r <= (SAMPLE_W + 1)'(line_r[c][LAG-1].re) -
              (SAMPLE_W + 1)'(line_r[c][LAG-1].im);
          b1_x8_pair_r <= (SAMPLE_W + 1)'(line_r[c][CW_LAG-1].re) -
              (SAMPLE_W + 1)'(line_r[c][CW_LAG-1].im);
        end
        if (in_vld_r && (in_r.chain == c[CHAIN_W-1:0])) begin
          line_r[c][0] <= in_r.x;
          for (int k = 1; k < LAG; k++) line_r[c][k] <= line_r[c][k-1];
        end
      end
    end
  end

  // BEAT 2: PRODUCTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b2_vld_r   <= 1'b0;
      b2_chain_r <= '0;
      b2_first_r <= 1'b0;
      b2_last_r  <= 1'b0;
      b2_en_r    <= 1'b0;
      b2_clip_r  <= 1'b0;
      b2_sidx_r  <= '0;
      b2_c_common_r <= '0;
      b2_c_by_im_r  <= '0;
      b2_c_by_re_r  <= '0;
      b2_l_common_r <= '0;
      b2_l_by_im_r  <= '0;
      b2_l_by_re_r  <= '0;
      b2_sq_re_r    <= '0;
      b2_sq_im_r    <= '0;
      b2_sq16_re_r  <= '0;
      b2_sq16_im_r  <= '0;
      b2_arm_r   <= 1'b0;
    end else begin
      b2_vld_r <= b1_vld_r;
      b2_chain_r <= b1_r.chain;
      b2_first_r <= b1_r.first;
      b2_last_r <= b1_r.last;
      b2_en_r <= b1_r.en;
      b2_clip_r <= b1_r.en && b1_r.clip;
      b2_sidx_r <= b1_r.sidx;
      b2_c_common_r <= prod_t'(b1_r.x.re) * prod_t'(b1_x16_pair_r);
      b2_c_by_im_r  <= prod_t'(b1_x16_r.im) * prod_t'(b1_x_sum_r);
      b2_c_by_re_r  <= prod_t'(b1_x16_r.re) * prod_t'(b1_x_diff_r);
      b2_l_common_r <= prod_t'(b1_r.x.re) * prod_t'(b1_x8_pair_r);
      b2_l_by_im_r  <= prod_t'(b1_x8_r.im) * prod_t'(b1_x_sum_r);
      b2_l_by_re_r  <= prod_t'(b1_x8_r.re) * prod_t'(b1_x_diff_r);
      b2_sq_re_r    <= prod_t'(b1_r.x.re * b1_r.x.re);
      b2_sq_im_r    <= prod_t'(b1_r.x.im * b1_r.x.im);
      b2_sq16_re_r  <= prod_t'(b1_x16_r.re * b1_x16_r.re);
      b2_sq16_im_r  <= prod_t'(b1_x16_r.im * b1_x16_r.im);

      // The window in fgr_ctl follows the beats on i_cs by two clocks, so i_arm is taken here,
      // two clocks after the first beat of a sample time, and carried with that sample.
      if (b1_vld_r && b1_r.first) b2_arm_r <= i_arm;
    end
  end

  // BEAT 3: WINDOW POWER AND CHAIN SUMS
  prod_t b2_c_re, b2_c_im, b2_l_re, b2_l_im;
  logic [PWR_W-1:0] b2_p, b2_p16;
  logic [PC_W-1:0] b2_pc_old, b2_pc_new;
  sum_t b2_cs_re, b2_cs_im, b2_ls_re, b2_ls_im;
  logic [PSUM_W-1:0] b2_ps;
  logic b2_clip_any;
  logic [NUM_CHAINS-1:0] b2_en_mask;

  always_comb begin
    b2_c_re = b2_c_common_r + b2_c_by_im_r;
    b2_c_im = b2_c_common_r + b2_c_by_re_r;
    b2_l_re = b2_l_common_r + b2_l_by_im_r;
    b2_l_im = b2_l_common_r + b2_l_by_re_r;
    b2_p = $unsigned(PWR_W'(b2_sq_re_r + b2_sq_im_r));
    b2_p16 = $unsigned(PWR_W'(b2_sq16_re_r + b2_sq16_im_r));
    b2_pc_old = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (b2_chain_r == c[CHAIN_W-1:0]) b2_pc_old = pc_r[c];
    end
    b2_pc_new = b2_pc_old + PC_W'(b2_p) - PC_W'(b2_p16);
    b2_cs_re = (b2_first_r ? sum_t'(0) : cs_re_r) + (b2_en_r ? sum_t'(b2_c_re) : sum_t'(0));
    b2_cs_im = (b2_first_r ? sum_t'(0) : cs_im_r) + (b2_en_r ? sum_t'(b2_c_im) : sum_t'(0));
    b2_ls_re = (b2_first_r ? sum_t'(0) : ls_re_r) + (b2_en_r ? sum_t'(b2_l_re) : sum_t'(0));
    b2_ls_im = (b2_first_r ? sum_t'(0) : ls_im_r) + (b2_en_r ? sum_t'(b2_l_im) : sum_t'(0));
    b2_ps = (b2_first_r ? '0 : ps_r) + (b2_en_r ? PSUM_W'(b2_p) : '0);
    b2_clip_any = (!b2_first_r && clip_r) || b2_clip_r;
    b2_en_mask = b2_first_r ? '0 : en_r;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (b2_chain_r == c[CHAIN_W-1:0]) b2_en_mask[c] = b2_en_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cs_re_r    <= '0;
      cs_im_r    <= '0;
      ls_re_r    <= '0;
      ls_im_r    <= '0;
      ps_r       <= '0;
      clip_r     <= 1'b0;
      en_r       <= '0;
      t1_vld_r   <= 1'b0;
      t1_sidx_r  <= '0;
      t1_cs_re_r <= '0;
      t1_cs_im_r <= '0;
      t1_ls_re_r <= '0;
      t1_ls_im_r <= '0;
      t1_ps_r    <= '0;
      t1_clip_r  <= 1'b0;
      t1_en_r    <= '0;
      t1_arm_r   <= 1'b0;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        pc_r[c]    <= '0;
        t1_pc_r[c] <= '0;
      end
    end else begin
      t1_vld_r <= b2_vld_r && b2_last_r;
      if (b2_vld_r) begin
        cs_re_r <= b2_cs_re;
        cs_im_r <= b2_cs_im;
        ls_re_r <= b2_ls_re;
        ls_im_r <= b2_ls_im;
        ps_r    <= b2_ps;
        clip_r  <= b2_clip_any;
        en_r    <= b2_en_mask;
        for (int c = 0; c < NUM_CHAINS; c++) begin
          if (b2_chain_r == c[CHAIN_W-1:0]) pc_r[c] <= b2_pc_new;
        end
      end
      if (b2_vld_r && b2_last_r) begin
        t1_sidx_r  <= b2_sidx_r;
        t1_cs_re_r <= b2_cs_re;
        t1_cs_im_r <= b2_cs_im;
        t1_ls_re_r <= b2_ls_re;
        t1_ls_im_r <= b2_ls_im;
        t1_ps_r    <= b2_ps;
        t1_clip_r  <= b2_clip_any;
        t1_en_r    <= b2_en_mask;
        t1_arm_r   <= b2_arm_r;
        for (int c = 0; c < NUM_CHAINS; c++) begin
          t1_pc_r[c] <= (b2_chain_r == c[CHAIN_W-1:0]) ? b2_pc_new : pc_r[c];
        end
      end
    end
  end

  // SAMPLE 1: WINDOW SUMS AND FLOORS
  logic signed [CWIN_W-1:0] t1_c_re, t1_c_im;
  logic [PTOT_W-1:0] t1_p, t1_level;
  logic [PC_W-1:0] t1_floor_new[NUM_CHAINS];
  logic [PC_W+1:0] t1_cap[NUM_CHAINS];

  always_comb begin
    t1_c_re = c_re_r + CWIN_W'(t1_cs_re_r) - CWIN_W'(cs_line_re_r[WIN-1]);
    t1_c_im = c_im_r + CWIN_W'(t1_cs_im_r) - CWIN_W'(cs_line_im_r[WIN-1]);
    t1_p = '0;
    t1_level = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (t1_en_r[c]) begin
        t1_p = t1_p + PTOT_W'(t1_pc_r[c]);
        t1_level = t1_level + PTOT_W'(floor_r[c]);
      end
      t1_cap[c] = ((PC_W + 2)'(t1_pc_r[c]) < ((PC_W + 2)'(floor_r[c]) << 2))
                  ? (PC_W + 2)'(t1_pc_r[c]) : ((PC_W + 2)'(floor_r[c]) << 2);
      if (t1_pc_r[c] < floor_r[c]) begin
        t1_floor_new[c] = floor_r[c] - ((floor_r[c] - t1_pc_r[c]) >> FLOOR_DOWN);
      end else begin
        t1_floor_new[c] = floor_r[c] + PC_W'((t1_cap[c] - (PC_W + 2)'(floor_r[c])) >> FLOOR_UP);
      end
      if (t1_floor_new[c] < FLOOR_MIN) t1_floor_new[c] = FLOOR_MIN;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_re_r     <= '0;
      c_im_r     <= '0;
      t2_vld_r   <= 1'b0;
      t2_sidx_r  <= '0;
      t2_c_re_r  <= '0;
      t2_c_im_r  <= '0;
      t2_p_r     <= '0;
      t2_level_r <= '0;
      t2_cs_re_r <= '0;
      t2_cs_im_r <= '0;
      t2_ls_re_r <= '0;
      t2_ls_im_r <= '0;
      t2_ps_r    <= '0;
      t2_clip_r  <= 1'b0;
      t2_arm_r   <= 1'b0;
      for (int k = 0; k < WIN; k++) begin
        cs_line_re_r[k] <= '0;
        cs_line_im_r[k] <= '0;
        p_line_r[k]     <= '0;
      end
      for (int c = 0; c < NUM_CHAINS; c++) floor_r[c] <= '1;
    end else begin
      t2_vld_r <= t1_vld_r;
      if (t1_vld_r) begin
        c_re_r          <= t1_c_re;
        c_im_r          <= t1_c_im;
        cs_line_re_r[0] <= t1_cs_re_r;
        cs_line_im_r[0] <= t1_cs_im_r;
        p_line_r[0]     <= t1_p;
        for (int k = 1; k < WIN; k++) begin
          cs_line_re_r[k] <= cs_line_re_r[k-1];
          cs_line_im_r[k] <= cs_line_im_r[k-1];
          p_line_r[k]     <= p_line_r[k-1];
        end
        if (state_r == SEARCH) begin
          for (int c = 0; c < NUM_CHAINS; c++) floor_r[c] <= t1_floor_new[c];
        end
        t2_sidx_r  <= t1_sidx_r;
        t2_c_re_r  <= t1_c_re;
        t2_c_im_r  <= t1_c_im;
        // Normalize by both windows that C pairs. P(n) alone lets the falling edge of a strong
        // burst trigger, because C then multiplies weak new samples by strong old ones.
        t2_p_r     <= (PTOT_W + 1)'(t1_p) + (PTOT_W + 1)'(p_line_r[WIN-1]);
        t2_level_r <= t1_level;
        t2_cs_re_r <= t1_cs_re_r;
        t2_cs_im_r <= t1_cs_im_r;
        t2_ls_re_r <= t1_ls_re_r;
        t2_ls_im_r <= t1_ls_im_r;
        t2_ps_r    <= t1_ps_r;
        t2_clip_r  <= t1_clip_r;
        t2_arm_r   <= t1_arm_r;
      end
    end
  end

  // THRESHOLD PRODUCT
  logic [THR_W-1:0] scaled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scaled_r <= '0;
    end else if (t2_vld_r) begin
      scaled_r <= THR_W'(t2_level_r) * THR_W'(i_cfg.det_thresh);
    end
  end

  // SAMPLE 2: MAGNITUDE, LEVEL AND STRETCH SUMS
  // Both sums are formed beside the compare, so that the compare only selects one of them.
  function automatic logic [ACC_W:0] approx_mag(logic signed [ACC_W:0] re,
                                                logic signed [ACC_W:0] im);
    logic [ACC_W:0] abs_re, abs_im, re_larger, im_larger;
    abs_re    = $unsigned(re[ACC_W] ? -re : re);
    abs_im    = $unsigned(im[ACC_W] ? -im : im);
    re_larger = abs_re + (abs_im >> 1);
    im_larger = abs_im + (abs_re >> 1);
    return (abs_re > abs_im) ? re_larger : im_larger;
  endfunction

  // The magnitude of C is split over two clocks, the absolute values and their order here and
  // the sum with the threshold compares, because the three carry chains in series do not fit.
  typedef struct packed {
    logic [ACC_W:0] larger;
    logic [ACC_W:0] smaller;
  } mag_parts_t;

  function automatic mag_parts_t approx_mag_parts(logic signed [ACC_W:0] re,
                                                  logic signed [ACC_W:0] im);
    logic [ACC_W:0] abs_re, abs_im;
    abs_re = $unsigned(re[ACC_W] ? -re : re);
    abs_im = $unsigned(im[ACC_W] ? -im : im);
    return (abs_re > abs_im) ? '{larger: abs_re, smaller: abs_im} :
        '{larger: abs_im, smaller: abs_re};
  endfunction

  logic in_qual;
  logic qual_first;
  mag_parts_t t2_parts;

  assign in_qual = (state_r == QUAL);
  assign qual_first = (qcnt_r == '0);
  assign t2_parts = approx_mag_parts((ACC_W + 1)'(t2_c_re_r), (ACC_W + 1)'(t2_c_im_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t3_vld_r  <= 1'b0;
      t3_sidx_r <= '0;
      t3_larger_r <= '0;
      t3_smaller_r <= '0;
      t3_p_r    <= '0;
      t3_arm_r  <= 1'b0;
      r_re_r    <= '0;
      r_im_r    <= '0;
      l_re_r    <= '0;
      l_im_r    <= '0;
      ps_acc_r  <= '0;
      k_r       <= 1'b0;
    end else begin
      t3_vld_r <= t2_vld_r;
      if (t2_vld_r) begin
        t3_sidx_r <= t2_sidx_r;
        t3_larger_r <= t2_parts.larger;
        t3_smaller_r <= t2_parts.smaller;
        t3_p_r    <= t2_p_r;
        t3_arm_r  <= t2_arm_r;
        if (in_qual) begin
          r_re_r <= (qual_first ? acc_t'(0) : r_re_r) + acc_t'(t2_cs_re_r);
          r_im_r <= (qual_first ? acc_t'(0) : r_im_r) + acc_t'(t2_cs_im_r);
          l_re_r <= (qual_first ? acc_t'(0) : l_re_r) + acc_t'(t2_ls_re_r);
          l_im_r <= (qual_first ? acc_t'(0) : l_im_r) + acc_t'(t2_ls_im_r);
          ps_acc_r <= (qual_first ? '0 : ps_acc_r) + ACC_W'(t2_ps_r);
          k_r    <= (!qual_first && k_r) || t2_clip_r;
        end
      end
    end
  end

  // SAMPLE 3: THRESHOLD AND R16 SCALING
  logic t3_above;
  logic [MAG_W-1:0] t3_mag;
  logic [5:0] t3_width;
  logic [5:0] t3_shift;
  acc_t t3_fold_re, t3_fold_im;

  function automatic logic [5:0] signed_width(acc_t value);
    acc_t folded;
    logic [5:0] width;
    folded = value[ACC_W-1] ? ~value : value;
    width  = 6'd1;
    for (int b = 0; b < ACC_W - 1; b++) begin
      if (folded[b]) width = b[5:0] + 6'd2;
    end
    return width;
  endfunction

  always_comb begin
    t3_mag = t3_larger_r + (t3_smaller_r >> 1);
    t3_above = ({t3_mag, 5'b00000} > scaled_r) && ({t3_mag, 2'b00} > (MAG_W + 2)'(t3_p_r));
    t3_fold_re = r_re_r;
    t3_fold_im = r_im_r;
    t3_width = (signed_width(t3_fold_re) > signed_width(t3_fold_im)) ? signed_width(t3_fold_re) :
        signed_width(t3_fold_im);
    t3_shift = (t3_width > R16_W) ? t3_width - R16_W : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t4_vld_r   <= 1'b0;
      t4_sidx_r  <= '0;
      t4_above_r <= 1'b0;
      t4_mag_l_r <= '0;
      t4_mag_r_r <= '0;
      t4_ps_r    <= '0;
      t4_k_r     <= 1'b0;
      t4_shift_r <= '0;
      t4_arm_r   <= 1'b0;
    end else begin
      t4_vld_r <= t3_vld_r;
      if (t3_vld_r) begin
        t4_sidx_r   <= t3_sidx_r;
        t4_above_r  <= t3_above;
        t4_mag_l_r  <= approx_mag((ACC_W + 1)'(l_re_r), (ACC_W + 1)'(l_im_r));
        t4_mag_r_r  <= approx_mag((ACC_W + 1)'(r_re_r), (ACC_W + 1)'(r_im_r));
        t4_ps_r     <= ps_acc_r;
        t4_k_r      <= k_r;
        t4_shift_r  <= t3_shift;
        t4_arm_r    <= t3_arm_r;
      end
    end
  end

  // SAMPLE 4: STATE AND EVENTS
  // R is not written again until the next sample time reaches t2, so the shift found at t3 is
  // applied to the held R here, which keeps the width search and the shift in separate clocks.
  fgr_corr_t r16_scaled;
  logic [6:0] above_total;
  logic plateau_ok;
  logic periodic_ok;
  logic [RULE_W-1:0] rule_lhs;
  logic [RULE_W-1:0] rule_rhs;
  logic [ACC_W+8:0] cw_term;
  logic decide;

  always_comb begin
    r16_scaled.re = CORR_W'(r_re_r >>> t4_shift_r);
    r16_scaled.im = CORR_W'(r_im_r >>> t4_shift_r);
    above_total = 7'(above_cnt_r) + 7'(t4_above_r);
    plateau_ok = (8'(above_total) >= i_cfg.det_plateau);
    rule_lhs = RULE_W'({t4_mag_r_r, 7'b0});
    cw_term = t4_mag_l_r * i_cfg.det_cw;
    rule_rhs = RULE_W'({t4_ps_r, 6'b0}) + RULE_W'(cw_term);
    periodic_ok = (rule_lhs > rule_rhs);
    decide = (state_r == QUAL) && (qcnt_r == LAST_QUAL);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= SEARCH;
      qcnt_r        <= '0;
      above_cnt_r   <= '0;
      pcnt_r        <= '0;
      o_trig        <= 1'b0;
      o_trig_start  <= '0;
      o_qual        <= 1'b0;
      o_rej         <= 1'b0;
      o_r16_vld     <= 1'b0;
      o_r16         <= '0;
      o_stf_end_vld <= 1'b0;
      o_stf_end     <= '0;
      o_qual_energy <= '0;
    end else begin
      o_trig        <= 1'b0;
      o_qual        <= 1'b0;
      o_rej         <= 1'b0;
      o_r16_vld     <= 1'b0;
      o_stf_end_vld <= 1'b0;
      if (t4_vld_r) begin
        case (state_r)
          SEARCH: begin
            if (t4_arm_r && t4_above_r) begin
              state_r      <= QUAL;
              qcnt_r       <= '0;
              above_cnt_r  <= '0;
              o_trig       <= 1'b1;
              o_trig_start <= t4_sidx_r - START_LAG;
            end
          end
          QUAL: begin
            qcnt_r      <= decide ? '0 : qcnt_r + 1'b1;
            above_cnt_r <= 6'(above_total);
            if (decide) begin
              if (plateau_ok && periodic_ok && !t4_k_r) begin
                state_r   <= PLATEAU;
                pcnt_r    <= '0;
                o_qual    <= 1'b1;
                o_r16_vld <= 1'b1;
                o_r16     <= r16_scaled;
                o_qual_energy <= QEN_W'(t4_ps_r);
              end else begin
                state_r <= SEARCH;
                o_rej   <= 1'b1;
              end
            end
          end
          PLATEAU: begin
            pcnt_r <= pcnt_r + 1'b1;
            if (!t4_above_r || (pcnt_r == LAST_PLATEAU)) begin
              state_r       <= SEARCH;
              o_stf_end_vld <= 1'b1;
              o_stf_end     <= t4_sidx_r - END_LAG;
            end
          end
          default: state_r <= SEARCH;
        endcase
      end
    end
  end

  // FLOOR OUTPUT
  always_comb begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      o_floor[c] = (floor_r[c][PC_W-1:24] != '0) ? 16'hFFFF : floor_r[c][23:8];
    end
  end

  // UNUSED INPUTS
  // The configuration and stream records are shared, so only some of their fields are read here.
  logic unused_ok;
  assign unused_ok = ^{i_cfg, i_cs.sat, i_cs.blank};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_qual && o_rej));
  a_r16_with_qual :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_r16_vld == o_qual);
  a_trig_in_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trig |-> $past(state_r) == SEARCH);
  a_sample_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(t1_vld_r && t2_vld_r));
  a_r16_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) t4_vld_r |-> $stable({r_re_r, r_im_r}));
  a_qcnt_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) qcnt_r <= LAST_QUAL);
  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r inside {SEARCH, QUAL, PLATEAU});
  a_no_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_trig, o_qual, o_rej, o_r16_vld, o_stf_end_vld, o_trig_start, o_r16, o_stf_end, o_floor,
       o_qual_energy}
  ));
  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_assert
    a_floor_min :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) floor_r[c] >= FLOOR_MIN);
  end
`endif

endmodule
