// Burst detector: lag-16 autocorrelation over the chains with floor threshold and plateau check.
module fgr_det
  import fgr_pkg::*;
#(
    parameter int NUM_CHAINS = 4,
    parameter int QEN_W      = 40  // qualification energy
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  fgr_cfg_t                         i_cfg,
    input  logic                             i_cs_vld,
    input  fgr_cs_t                          i_cs,
    input  logic                             i_arm,
    input  logic                             i_hold,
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
  localparam int LINE_LEN = (NUM_CHAINS == 1) ? 2 * LAG : LAG;  // one chain recomputes old terms
  localparam int WIN = 16;
  localparam int Q_W = 12;  // detector sample, fe sample / 16
  localparam logic signed [Q_W-1:0] Q_MAX = 12'sd2047;
  localparam int PAIR_W = Q_W + 1;  // operand sums
  localparam int DC_SHIFT = 3;  // offset blocker, time constant of 8 samples
  localparam int DC_W = Q_W + DC_SHIFT;  // offset accumulator
  localparam int CW4_LAG = 4;  // lags of the ratio rule
  localparam int CW6_LAG = 6;
  localparam int BLANK_AGE_W = 5;
  localparam logic [BLANK_AGE_W-1:0] BLANK_AGE_MAX = BLANK_AGE_W'(WIN);
  localparam int PROD_W = 2 * Q_W;  // x * conj(y) component
  localparam int PWR_W = 2 * Q_W - 1;  // |x|^2
  localparam int SUM_W = PROD_W + 2;  // over four chains
  localparam int PSUM_W = PWR_W + 2;
  localparam int PC_W = PWR_W + 4;  // window power of one chain
  localparam int CWIN_W = SUM_W + 4;  // C(n)
  localparam int PTOT_W = PC_W + 2;
  localparam int FLOOR_FRAC = 8;
  localparam int FLOOR_W = PC_W + FLOOR_FRAC;
  localparam int LEVEL_W = PC_W + 2;  // sum of the floors' integer parts
  localparam int OPERAND_W = 18;  // widest product operand
  localparam int SHIFT_W = 5;
  localparam int THR_W = OPERAND_W + 8;  // shared product
  localparam int ACC_W = SUM_W + 6;  // R and L over the qualification stretch
  localparam int PART_LOG2 = 4;  // L, M and N are summed over three 16-sample parts of the stretch
  localparam logic [5:0] LATE_FIRST = 6'd16;  // first stretch samples of parts 2 and 3
  localparam logic [5:0] LAST_FIRST = 6'd32;
  localparam logic [5:0] PART1_LAST = 6'd15;
  localparam logic [5:0] PART2_LAST = 6'd31;
  localparam logic [BLANK_AGE_W-1:0] SHORT_REACH = BLANK_AGE_W'(CW6_LAG);
  localparam int S_W = PSUM_W + 6;  // S over the qualification stretch
  localparam int MAG_W = CWIN_W + 1;
  localparam int RATIO_W = ACC_W + 4;  // sum of the six part magnitudes
  localparam int COH_NOISE_LOG2 = 4;  // CK = 16 floors allowed in a part's deficit
  localparam int VEC_W = ACC_W + 3;  // vectoring magnitude, signed
  localparam int COH_W = ACC_W + 12;  // coherence compares, signed
  localparam int FAST_W = 48;  // carry-select sums of the coherence test
  localparam int FAST_SEG = 12;
  localparam int FLOOR_DOWN = 4;
  localparam int FLOOR_UP = 12;
  localparam logic [FLOOR_W-1:0] FLOOR_MIN = FLOOR_W'(4096);
  localparam int SETTLE_W = 9;
  localparam logic [SETTLE_W-1:0] SETTLE = 9'd320;  // idle floor updates after a restart
  localparam logic [5:0] R16_W = 6'($unsigned(CORR_W));
  localparam logic [5:0] LAST_QUAL = 6'($unsigned(DET_Q - 1));
  localparam logic [8:0] LAST_PLATEAU = 9'd255;  // plateau-end search bound, minus one
  localparam logic [SIDX_W-1:0] START_LAG = $unsigned(DET_LAG);
  localparam logic [SIDX_W-1:0] END_LAG = 32'd8;  // plateau end to STF end

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  typedef struct packed {
    logic signed [Q_W-1:0] re;
    logic signed [Q_W-1:0] im;
  } sample_t;

  typedef struct packed {
    logic signed [DC_W-1:0] re;
    logic signed [DC_W-1:0] im;
  } offset_t;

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
    logic               blank;
    sample_t            x;
  } beat_t;

  // INPUT REGISTER
  logic  in_vld_r;
  beat_t in_r;
  logic signed [PAIR_W-1:0] in_x_sum_r, in_x_diff_r;

  // OFFSET BLOCKER AND DELAY LINES
  offset_t [NUM_CHAINS-1:0]               offset_r;  // 8 times the offset of each chain
  sample_t [NUM_CHAINS-1:0][LINE_LEN-1:0] line_r;

  // BEAT STAGE 1
  logic                                   b1_vld_r;
  beat_t                                  b1_r;
  logic signed [PAIR_W-1:0] b1_x_sum_r, b1_x_diff_r;

  // BEAT STAGE 2
  logic               b2_vld_r;
  logic [CHAIN_W-1:0] b2_chain_r;
  logic b2_first_r, b2_last_r, b2_en_r, b2_clip_r, b2_blank_r;
  logic [SIDX_W-1:0] b2_sidx_r;
  prod_t b2_c_common_r, b2_c_by_im_r, b2_c_by_re_r;
  prod_t b2_l_common_r, b2_l_by_im_r, b2_l_by_re_r;
  prod_t b2_h_common_r, b2_h_by_im_r, b2_h_by_re_r;  // lag 6
  prod_t b2_f_common_r, b2_f_by_im_r, b2_f_by_re_r;  // lag 4
  logic [PWR_W-2:0] b2_sq_re_r, b2_sq_im_r, b2_sq16_re_r, b2_sq16_im_r;
  logic b2_arm_r;  // i_arm taken with the first beat
  logic b2_hold_r;  // i_hold taken with the first beat

  // BEAT ACCUMULATION
  logic [NUM_CHAINS-1:0][PC_W-1:0] pc_r;
  sum_t cs_re_r, cs_im_r, ls_re_r, ls_im_r, hs_re_r, hs_im_r, fs_re_r, fs_im_r;
  logic [    PSUM_W-1:0] ps_r;
  logic                  clip_r;
  logic [NUM_CHAINS-1:0] en_r;
  logic [NUM_CHAINS-1:0] blank_r;

  // SAMPLE STAGE 1
  logic                  t1_vld_r;
  logic [    SIDX_W-1:0] t1_sidx_r;
  sum_t t1_cs_re_r, t1_cs_im_r, t1_ls_re_r, t1_ls_im_r, t1_hs_re_r, t1_hs_im_r;
  sum_t t1_fs_re_r, t1_fs_im_r;
  logic [    PSUM_W-1:0]           t1_ps_r;
  logic                            t1_clip_r;
  logic [NUM_CHAINS-1:0]           t1_en_r;
  logic [NUM_CHAINS-1:0]           t1_blank_r;
  logic                            t1_arm_r;
  logic                            t1_hold_r;
  logic [NUM_CHAINS-1:0][PC_W-1:0] t1_pc_r;
  logic [   LEVEL_W-1:0]           t1_level_r;
  logic signed [CWIN_W-1:0] c_re_r, c_im_r;
  logic [NUM_CHAINS-1:0][ FLOOR_W-1:0] floor_r;
  logic [NUM_CHAINS-1:0][ FLOOR_W-1:0] idle_floor_r;  // floor outside bursts, for o_floor
  logic [NUM_CHAINS-1:0][SETTLE_W-1:0] settle_r;  // idle floor updates still to come

  // TERMS LEAVING THE WINDOWS
  logic [    PTOT_W-1:0]               t1_p;  // P(n)
  sum_t                                old_cs_re;  // cs(n-16)
  sum_t                                old_cs_im;
  logic [    PTOT_W-1:0]               old_p;  // P(n-16)

  // SAMPLE STAGE 2
  logic                                t2_vld_r;
  logic signed [CWIN_W-1:0] t2_c_re_r, t2_c_im_r;
  logic [   PTOT_W:0]   t2_p_r;
  logic [OPERAND_W-1:0] t2_level_r;
  logic [  SHIFT_W-1:0] t2_level_shift_r;
  acc_t r_re_r, r_im_r, l_re_r, l_im_r, h_re_r, h_im_r, f_re_r, f_im_r;
  acc_t r23_re_r, r23_im_r;  // lag-16 sum of the last two parts
  acc_t r3_re_r, r3_im_r;  // lag-16 sum of the last part
  acc_t r1_re_r, r1_im_r;  // lag-16 sum of the first part, taken from R at its end
  acc_t part_r_re_r, part_r_im_r;  // lag-16 sum of the running part
  acc_t clean_done_re_r, clean_done_im_r;  // lag-16 sum of the finished clean parts
  acc_t clean_r_re_r, clean_r_im_r;  // RC, the lag-16 sum of the clean parts so far
  acc_t f_whole_re_r, f_whole_im_r;  // lag-4 sum of the stretch
  logic               part_clean_r;  // no blanked sample reaches the running part
  logic [    S_W-1:0] ps_acc_r;
  logic               k_r;
  logic [ PTOT_W-1:0] trig_power_r;  // P at the trigger
  logic [LEVEL_W-1:0] trig_level_r;  // summed floor at the trigger
  logic [ PTOT_W-1:0] coh_older_r;  // P of the running part's older window
  logic [    S_W+1:0] rule_power_r;  // power term of the periodic rule

  // SAMPLE STAGE 3
  logic               t3_vld_r;
  logic [MAG_W-1:0] t3_larger_r, t3_smaller_r;
  logic [     PTOT_W:0] t3_p_r;
  logic [  SHIFT_W-1:0] t3_level_shift_r;
  logic [OPERAND_W-1:0] t3_mag_l_r;
  logic [  SHIFT_W-1:0] t3_mag_l_shift_r;
  logic [     PTOT_W:0] t3_coh_power_r;  // X of the part ending here

  // SHARED PRODUCT
  logic [    THR_W-1:0] product_r;  // threshold in t3, CW term in t4

  // SAMPLE STAGE 4
  logic                 t4_vld_r;
  logic                 t4_above_r;
  logic [      ACC_W:0] t4_mag_r_r;
  logic [5:0] t4_shift_all_r, t4_shift_late_r, t4_shift_last_r;
  logic   [        ACC_W:0] t4_mag_f_whole_r;  // mag() of M1 + M2 + M3
  logic   [    SHIFT_W-1:0] t4_mag_l_shift_r;

  // CONTROL
  state_e                   state_r;
  logic   [            5:0] qcnt_r;
  logic   [            5:0] above_cnt_r;
  logic   [            8:0] pcnt_r;
  logic   [BLANK_AGE_W-1:0] blank_age_r;  // sample times since a blanked beat
  logic                     blank_seen_r;  // B of the open trigger

  // INPUT
  // fe carries three fraction bits below the ADC code, so the detector keeps one of them.
  // The rounded sample is clamped to +-2047, which keeps every square below 2^22.
  function automatic logic signed [Q_W-1:0] reduce(logic signed [SAMPLE_W-1:0] x);
    logic signed [SAMPLE_W:0] rounded;
    rounded = ((SAMPLE_W + 1)'(x) + (SAMPLE_W + 1)'(8)) >>> 4;
    if (rounded > (SAMPLE_W + 1)'(Q_MAX)) return Q_MAX;
    if (rounded < -(SAMPLE_W + 1)'(Q_MAX)) return -Q_MAX;
    return Q_W'(rounded);
  endfunction

  function automatic logic signed [Q_W-1:0] less_offset(logic signed [Q_W-1:0] x,
                                                        logic signed [DC_W-1:0] offset);
    logic signed [Q_W:0] free;
    free = (Q_W + 1)'(x) - (Q_W + 1)'(offset >>> DC_SHIFT);
    if (free > (Q_W + 1)'(Q_MAX)) return Q_MAX;
    if (free < -(Q_W + 1)'(Q_MAX)) return -Q_MAX;
    return Q_W'(free);
  endfunction

  // OFFSET BLOCKER
  // Beats of one chain are at least two clocks apart, so the accumulator already holds the
  // previous sample of the chain. A blanked beat stays a zero sample.
  offset_t in_offset;
  sample_t in_x;

  always_comb begin
    in_offset = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (i_cs.chain == c[CHAIN_W-1:0]) in_offset = offset_r[c];
    end
    in_x = '0;
    if (!i_cs.blank) begin
      in_x.re = less_offset(reduce(i_cs.x.re), in_offset.re);
      in_x.im = less_offset(reduce(i_cs.x.im), in_offset.im);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_vld_r <= 1'b0;
    end else begin
      in_vld_r <= i_cs_vld;
    end
  end

  // Data registers of the pipeline are not reset. Each is written before a valid that is
  // reset lets a later stage read it.
  always_ff @(posedge i_clk) begin
    in_r.sidx   <= i_cs.sidx;
    in_r.chain  <= i_cs.chain;
    in_r.first  <= i_cs.first;
    in_r.last   <= i_cs.last;
    in_r.en     <= i_cs.en;
    in_r.clip   <= i_cs.clip;
    in_r.blank  <= i_cs.blank;
    in_r.x      <= in_x;
    in_x_sum_r  <= PAIR_W'(in_x.re) + PAIR_W'(in_x.im);
    in_x_diff_r <= PAIR_W'(in_x.im) - PAIR_W'(in_x.re);
  end

  // BEAT 1: DELAY LINES
  // One beat per clock moves one chain, so the chains share the accumulator update.
  offset_t beat_offset;

  always_comb begin
    beat_offset = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (in_r.chain == c[CHAIN_W-1:0]) beat_offset = offset_r[c];
    end
    beat_offset.re = beat_offset.re + DC_W'(in_r.x.re);
    beat_offset.im = beat_offset.im + DC_W'(in_r.x.im);

    // The offset before a gain step does not hold after it, so blanking clears it.
    if (in_r.blank) beat_offset = '0;
  end

  // Each lag product x·conj(v) takes three multiplies. With k = x.re (v.re - v.im),
  // Re = k + v.im (x.re + x.im) and Im = k + v.re (x.im - x.re). The operand sums are
  // registered ahead of the products, so that a product stage holds the multiplies alone.
  always_ff @(posedge i_clk) begin
    b1_r        <= in_r;
    b1_x_sum_r  <= in_x_sum_r;
    b1_x_diff_r <= in_x_diff_r;
    if (!i_rst_n) begin
      b1_vld_r <= 1'b0;
      offset_r <= '0;
      line_r   <= '0;
    end else begin
      b1_vld_r <= in_vld_r;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (in_vld_r && (in_r.chain == c[CHAIN_W-1:0])) begin
          line_r[c]   <= {line_r[c][LINE_LEN-2:0], in_r.x};
          offset_r[c] <= beat_offset;
        end
      end
    end
  end

  // BEAT 2: PRODUCTS
  // The partial products are kept modulo 2^24. Each lag product component fits in 24 bits,
  // so the sums of the next stage come out exact.
  always_ff @(posedge i_clk) begin
    b2_chain_r <= b1_r.chain;
    b2_first_r <= b1_r.first;
    b2_last_r  <= b1_r.last;
    b2_en_r    <= b1_r.en;
    b2_clip_r  <= b1_r.en && b1_r.clip;
    b2_blank_r <= b1_r.blank;
    b2_sidx_r  <= b1_r.sidx;
    if (!i_rst_n) begin
      b2_vld_r  <= 1'b0;
      b2_arm_r  <= 1'b0;
      b2_hold_r <= 1'b0;
    end else begin
      b2_vld_r <= b1_vld_r;

      // The window in fgr_ctl follows the beats on i_cs by two clocks, so i_arm is taken here,
      // two clocks after the first beat of a sample time, and carried with that sample.
      if (b1_vld_r && b1_r.first) b2_arm_r <= i_arm;
      if (b1_vld_r && b1_r.first) b2_hold_r <= i_hold;
    end
  end

  if (NUM_CHAINS == 1) begin : g_shared
    // With one chain a beat comes at most every fourth clock, so four multipliers do the
    // work of ten. The lag-16 terms and x.re² are formed in the clock after the input
    // register (A), the lag-8 terms and x.im² in the next (B). The two spare clocks after B
    // form the terms that the coming beat drops from the windows, |x(n-16)|², |x(n-32)|²
    // and x(n-16)·conj(x(n-32)), from the 32-sample line that no beat shifts before then.
    // This replaces the 16-deep histories of cs and P.
    typedef enum logic [1:0] {
      SPARE_NONE    = 2'd0,
      SPARE_SQUARES = 2'd1,
      SPARE_LAG     = 2'd2
    } spare_e;

    spare_e  spare_r;
    sample_t ahead16_r;
    sample_t ahead8_r;
    sample_t ahead6_r;
    sample_t ahead4_r;
    logic signed [PAIR_W-1:0] ahead16_pair_r, ahead8_pair_r, ahead6_pair_r, ahead4_pair_r;
    logic signed [PAIR_W-1:0] old_pair_r, old_sum_r, old_diff_r;
    logic signed [Q_W-1:0] mul_a[4];
    logic signed [PAIR_W-1:0] mul_b[3];  // the fourth multiplier squares
    prod_t mul_y[4];
    prod_t old_common_r, old_by_im_r, old_by_re_r;
    logic [PWR_W-2:0] sq32_re_r, sq32_im_r;
    sum_t old_cs_re_r, old_cs_im_r;
    logic [PC_W-1:0] old_pc_r;
    logic [PC_W-1:0] old_pc_new;
    logic [ WIN-1:0] en_history_r;  // en of the last 16 sample times

    always_ff @(posedge i_clk) begin
      ahead16_r      <= line_r[0][LAG-1];
      ahead8_r       <= line_r[0][CW_LAG-1];
      ahead16_pair_r <= PAIR_W'(line_r[0][LAG-1].re) - PAIR_W'(line_r[0][LAG-1].im);
      ahead8_pair_r  <= PAIR_W'(line_r[0][CW_LAG-1].re) - PAIR_W'(line_r[0][CW_LAG-1].im);
      ahead6_r       <= line_r[0][CW6_LAG-1];
      ahead6_pair_r  <= PAIR_W'(line_r[0][CW6_LAG-1].re) - PAIR_W'(line_r[0][CW6_LAG-1].im);
      ahead4_r       <= line_r[0][CW4_LAG-1];
      ahead4_pair_r  <= PAIR_W'(line_r[0][CW4_LAG-1].re) - PAIR_W'(line_r[0][CW4_LAG-1].im);
      old_pair_r     <= PAIR_W'(line_r[0][2*LAG-1].re) - PAIR_W'(line_r[0][2*LAG-1].im);
      old_sum_r      <= PAIR_W'(line_r[0][LAG-1].re) + PAIR_W'(line_r[0][LAG-1].im);
      old_diff_r     <= PAIR_W'(line_r[0][LAG-1].im) - PAIR_W'(line_r[0][LAG-1].re);
    end

    // MULTIPLIERS
    always_comb begin
      if (in_vld_r) begin
        mul_a = '{in_r.x.re, ahead16_r.im, ahead16_r.re, in_r.x.re};
        mul_b = '{ahead16_pair_r, in_x_sum_r, in_x_diff_r};
      end else if (b1_vld_r) begin
        mul_a = '{b1_r.x.re, ahead8_r.im, ahead8_r.re, b1_r.x.im};
        mul_b = '{ahead8_pair_r, b1_x_sum_r, b1_x_diff_r};
      end else if (spare_r == SPARE_SQUARES) begin
        mul_a = '{
            line_r[0][LAG-1].re,
            line_r[0][LAG-1].im,
            line_r[0][2*LAG-1].re,
            line_r[0][2*LAG-1].im
        };
        mul_b = '{
            PAIR_W'(line_r[0][LAG-1].re),
            PAIR_W'(line_r[0][LAG-1].im),
            PAIR_W'(line_r[0][2*LAG-1].re)
        };
      end else begin
        mul_a = '{line_r[0][LAG-1].re, line_r[0][2*LAG-1].im, line_r[0][2*LAG-1].re, '0};
        mul_b = '{old_pair_r, old_sum_r, old_diff_r};
      end
      for (int m = 0; m < 3; m++) mul_y[m] = prod_t'(mul_a[m]) * prod_t'(mul_b[m]);
      mul_y[3] = prod_t'(mul_a[3]) * prod_t'(mul_a[3]);
    end

    always_ff @(posedge i_clk) begin
      if (in_vld_r) begin
        b2_c_common_r <= mul_y[0];
        b2_c_by_im_r  <= mul_y[1];
        b2_c_by_re_r  <= mul_y[2];
        b2_sq_re_r    <= (PWR_W - 1)'(mul_y[3]);
      end else if (b1_vld_r) begin
        b2_l_common_r <= mul_y[0];
        b2_l_by_im_r  <= mul_y[1];
        b2_l_by_re_r  <= mul_y[2];
        b2_sq_im_r    <= (PWR_W - 1)'(mul_y[3]);
      end
    end

    // LAG-4 AND LAG-6 MULTIPLIERS
    // The lag-4 terms take the clock of A and the lag-6 terms the clock of B, where the
    // line has moved on and ahead6_r still holds x(n-6).
    logic signed [Q_W-1:0] short_a[3];
    logic signed [PAIR_W-1:0] short_b[3];
    prod_t short_y[3];

    always_comb begin
      if (in_vld_r) begin
        short_a = '{in_r.x.re, ahead4_r.im, ahead4_r.re};
        short_b = '{ahead4_pair_r, in_x_sum_r, in_x_diff_r};
      end else begin
        short_a = '{b1_r.x.re, ahead6_r.im, ahead6_r.re};
        short_b = '{ahead6_pair_r, b1_x_sum_r, b1_x_diff_r};
      end
      for (int m = 0; m < 3; m++) short_y[m] = prod_t'(short_a[m]) * prod_t'(short_b[m]);
    end

    always_ff @(posedge i_clk) begin
      if (in_vld_r) begin
        b2_f_common_r <= short_y[0];
        b2_f_by_im_r  <= short_y[1];
        b2_f_by_re_r  <= short_y[2];
      end else if (b1_vld_r) begin
        b2_h_common_r <= short_y[0];
        b2_h_by_im_r  <= short_y[1];
        b2_h_by_re_r  <= short_y[2];
      end
    end

    // SPARE CLOCKS
    // The terms of the coming beat are reset with the line, which starts from zeros.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        spare_r      <= SPARE_NONE;
        b2_sq16_re_r <= '0;
        b2_sq16_im_r <= '0;
        sq32_re_r    <= '0;
        sq32_im_r    <= '0;
        old_common_r <= '0;
        old_by_im_r  <= '0;
        old_by_re_r  <= '0;
      end else if (b1_vld_r) begin
        spare_r <= SPARE_SQUARES;
      end else if (!in_vld_r && (spare_r == SPARE_SQUARES)) begin
        spare_r      <= SPARE_LAG;
        b2_sq16_re_r <= (PWR_W - 1)'(mul_y[0]);
        b2_sq16_im_r <= (PWR_W - 1)'(mul_y[1]);
        sq32_re_r    <= (PWR_W - 1)'(mul_y[2]);
        sq32_im_r    <= (PWR_W - 1)'(mul_y[3]);
      end else if (!in_vld_r && (spare_r == SPARE_LAG)) begin
        spare_r      <= SPARE_NONE;
        old_common_r <= mul_y[0];
        old_by_im_r  <= mul_y[1];
        old_by_re_r  <= mul_y[2];
      end
    end

    // OLD TERMS
    // cs(n-16) is summed in the clock of A, and P(n-16) runs beside P_c(n) as its own window.
    // A disabled beat has a zero sample, so only P needs the enable of sample time n-16.
    logic [PWR_W-1:0] sq16_sum, sq32_sum;

    assign sq16_sum   = PWR_W'(b2_sq16_re_r) + PWR_W'(b2_sq16_im_r);
    assign sq32_sum   = PWR_W'(sq32_re_r) + PWR_W'(sq32_im_r);
    assign old_pc_new = old_pc_r + PC_W'(sq16_sum) - PC_W'(sq32_sum);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        old_cs_re_r  <= '0;
        old_cs_im_r  <= '0;
        old_pc_r     <= '0;
        en_history_r <= '0;
      end else begin
        if (in_vld_r) begin
          old_cs_re_r <= sum_t'(prod_t'(old_common_r + old_by_im_r));
          old_cs_im_r <= sum_t'(prod_t'(old_common_r + old_by_re_r));
        end
        if (b2_vld_r) old_pc_r <= old_pc_new;
        if (t1_vld_r) en_history_r <= {en_history_r[WIN-2:0], t1_en_r[0]};
      end
    end

    assign old_cs_re = old_cs_re_r;
    assign old_cs_im = old_cs_im_r;
    assign old_p = en_history_r[WIN-1] ? PTOT_W'(old_pc_r) : '0;

    // The products of a beat need the two clocks after it and two spare clocks before the
    // next, which the four-clock sample period of fe leaves.
`ifndef SYNTHESIS
    a_beat_spacing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        in_vld_r |-> !(b1_vld_r || b2_vld_r || (spare_r != SPARE_NONE)));
`endif
  end else begin : g_parallel
    sum_t [WIN-1:0] cs_line_re_r;
    sum_t [WIN-1:0] cs_line_im_r;
    logic [WIN-1:0][PTOT_W-1:0] p_line_r;
    sample_t b1_x16_r;
    sample_t b1_x8_r;
    sample_t b1_x6_r;
    sample_t b1_x4_r;
    logic signed [PAIR_W-1:0] b1_x16_pair_r, b1_x8_pair_r, b1_x6_pair_r, b1_x4_pair_r;

    always_ff @(posedge i_clk) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (in_r.chain == c[CHAIN_W-1:0]) begin
          b1_x16_r      <= line_r[c][LAG-1];
          b1_x8_r       <= line_r[c][CW_LAG-1];
          b1_x16_pair_r <= PAIR_W'(line_r[c][LAG-1].re) - PAIR_W'(line_r[c][LAG-1].im);
          b1_x8_pair_r  <= PAIR_W'(line_r[c][CW_LAG-1].re) - PAIR_W'(line_r[c][CW_LAG-1].im);
          b1_x6_r       <= line_r[c][CW6_LAG-1];
          b1_x6_pair_r  <= PAIR_W'(line_r[c][CW6_LAG-1].re) - PAIR_W'(line_r[c][CW6_LAG-1].im);
          b1_x4_r       <= line_r[c][CW4_LAG-1];
          b1_x4_pair_r  <= PAIR_W'(line_r[c][CW4_LAG-1].re) - PAIR_W'(line_r[c][CW4_LAG-1].im);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      b2_c_common_r <= prod_t'(b1_r.x.re) * prod_t'(b1_x16_pair_r);
      b2_c_by_im_r  <= prod_t'(b1_x16_r.im) * prod_t'(b1_x_sum_r);
      b2_c_by_re_r  <= prod_t'(b1_x16_r.re) * prod_t'(b1_x_diff_r);
      b2_l_common_r <= prod_t'(b1_r.x.re) * prod_t'(b1_x8_pair_r);
      b2_l_by_im_r  <= prod_t'(b1_x8_r.im) * prod_t'(b1_x_sum_r);
      b2_l_by_re_r  <= prod_t'(b1_x8_r.re) * prod_t'(b1_x_diff_r);
      b2_h_common_r <= prod_t'(b1_r.x.re) * prod_t'(b1_x6_pair_r);
      b2_h_by_im_r  <= prod_t'(b1_x6_r.im) * prod_t'(b1_x_sum_r);
      b2_h_by_re_r  <= prod_t'(b1_x6_r.re) * prod_t'(b1_x_diff_r);
      b2_f_common_r <= prod_t'(b1_r.x.re) * prod_t'(b1_x4_pair_r);
      b2_f_by_im_r  <= prod_t'(b1_x4_r.im) * prod_t'(b1_x_sum_r);
      b2_f_by_re_r  <= prod_t'(b1_x4_r.re) * prod_t'(b1_x_diff_r);
      b2_sq_re_r    <= (PWR_W - 1)'(prod_t'(b1_r.x.re) * prod_t'(b1_r.x.re));
      b2_sq_im_r    <= (PWR_W - 1)'(prod_t'(b1_r.x.im) * prod_t'(b1_r.x.im));
      b2_sq16_re_r  <= (PWR_W - 1)'(prod_t'(b1_x16_r.re) * prod_t'(b1_x16_r.re));
      b2_sq16_im_r  <= (PWR_W - 1)'(prod_t'(b1_x16_r.im) * prod_t'(b1_x16_r.im));
    end

    // HISTORIES OF THE WINDOWS
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cs_line_re_r <= '0;
        cs_line_im_r <= '0;
        p_line_r     <= '0;
      end else if (t1_vld_r) begin
        cs_line_re_r <= {cs_line_re_r[WIN-2:0], t1_cs_re_r};
        cs_line_im_r <= {cs_line_im_r[WIN-2:0], t1_cs_im_r};
        p_line_r     <= {p_line_r[WIN-2:0], t1_p};
      end
    end

    assign old_cs_re = $signed(cs_line_re_r[WIN-1]);
    assign old_cs_im = $signed(cs_line_im_r[WIN-1]);
    assign old_p = p_line_r[WIN-1];
  end

  // BEAT 3: WINDOW POWER, CHAIN SUMS AND LEVEL
  prod_t b2_c_re, b2_c_im, b2_l_re, b2_l_im, b2_h_re, b2_h_im, b2_f_re, b2_f_im;
  logic [PWR_W-1:0] b2_p, b2_p16;
  logic [PC_W-1:0] b2_pc_old, b2_pc_new;
  sum_t b2_cs_re, b2_cs_im, b2_ls_re, b2_ls_im, b2_hs_re, b2_hs_im, b2_fs_re, b2_fs_im;
  logic [PSUM_W-1:0] b2_ps;
  logic b2_clip_any;
  logic [NUM_CHAINS-1:0] b2_en_mask;
  logic [NUM_CHAINS-1:0] b2_blank_mask;
  logic [LEVEL_W-1:0] b2_level;

  always_comb begin
    b2_c_re = b2_c_common_r + b2_c_by_im_r;
    b2_c_im = b2_c_common_r + b2_c_by_re_r;
    b2_l_re = b2_l_common_r + b2_l_by_im_r;
    b2_l_im = b2_l_common_r + b2_l_by_re_r;
    b2_h_re = b2_h_common_r + b2_h_by_im_r;
    b2_h_im = b2_h_common_r + b2_h_by_re_r;
    b2_f_re = b2_f_common_r + b2_f_by_im_r;
    b2_f_im = b2_f_common_r + b2_f_by_re_r;
    b2_p = PWR_W'(b2_sq_re_r) + PWR_W'(b2_sq_im_r);
    b2_p16 = PWR_W'(b2_sq16_re_r) + PWR_W'(b2_sq16_im_r);
    b2_pc_old = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (b2_chain_r == c[CHAIN_W-1:0]) b2_pc_old = pc_r[c];
    end
    b2_pc_new = b2_pc_old + PC_W'(b2_p) - PC_W'(b2_p16);
    b2_cs_re = (b2_first_r ? sum_t'(0) : cs_re_r) + (b2_en_r ? sum_t'(b2_c_re) : sum_t'(0));
    b2_cs_im = (b2_first_r ? sum_t'(0) : cs_im_r) + (b2_en_r ? sum_t'(b2_c_im) : sum_t'(0));
    b2_ls_re = (b2_first_r ? sum_t'(0) : ls_re_r) + (b2_en_r ? sum_t'(b2_l_re) : sum_t'(0));
    b2_ls_im = (b2_first_r ? sum_t'(0) : ls_im_r) + (b2_en_r ? sum_t'(b2_l_im) : sum_t'(0));
    b2_hs_re = (b2_first_r ? sum_t'(0) : hs_re_r) + (b2_en_r ? sum_t'(b2_h_re) : sum_t'(0));
    b2_hs_im = (b2_first_r ? sum_t'(0) : hs_im_r) + (b2_en_r ? sum_t'(b2_h_im) : sum_t'(0));
    b2_fs_re = (b2_first_r ? sum_t'(0) : fs_re_r) + (b2_en_r ? sum_t'(b2_f_re) : sum_t'(0));
    b2_fs_im = (b2_first_r ? sum_t'(0) : fs_im_r) + (b2_en_r ? sum_t'(b2_f_im) : sum_t'(0));
    b2_ps = (b2_first_r ? '0 : ps_r) + (b2_en_r ? PSUM_W'(b2_p) : '0);
    b2_clip_any = (!b2_first_r && clip_r) || b2_clip_r;
    b2_en_mask = b2_first_r ? '0 : en_r;
    b2_blank_mask = b2_first_r ? '0 : blank_r;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (b2_chain_r == c[CHAIN_W-1:0]) b2_en_mask[c] = b2_en_r;
      if (b2_chain_r == c[CHAIN_W-1:0]) b2_blank_mask[c] = b2_blank_r;
    end

    // The floors were last written at least four clocks ago, by the previous sample time.
    b2_level = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (b2_en_mask[c]) b2_level = b2_level + LEVEL_W'(floor_r[c][FLOOR_W-1:FLOOR_FRAC]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cs_re_r  <= '0;
      cs_im_r  <= '0;
      ls_re_r  <= '0;
      ls_im_r  <= '0;
      hs_re_r  <= '0;
      hs_im_r  <= '0;
      fs_re_r  <= '0;
      fs_im_r  <= '0;
      ps_r     <= '0;
      clip_r   <= 1'b0;
      en_r     <= '0;
      blank_r  <= '0;
      t1_vld_r <= 1'b0;
      pc_r     <= '0;
    end else begin
      t1_vld_r <= b2_vld_r && b2_last_r;
      if (b2_vld_r) begin
        cs_re_r <= b2_cs_re;
        cs_im_r <= b2_cs_im;
        ls_re_r <= b2_ls_re;
        ls_im_r <= b2_ls_im;
        hs_re_r <= b2_hs_re;
        hs_im_r <= b2_hs_im;
        fs_re_r <= b2_fs_re;
        fs_im_r <= b2_fs_im;
        ps_r    <= b2_ps;
        clip_r  <= b2_clip_any;
        en_r    <= b2_en_mask;
        blank_r <= b2_blank_mask;
        for (int c = 0; c < NUM_CHAINS; c++) begin
          if (b2_chain_r == c[CHAIN_W-1:0]) pc_r[c] <= b2_pc_new;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (b2_vld_r && b2_last_r) begin
      t1_sidx_r  <= b2_sidx_r;
      t1_cs_re_r <= b2_cs_re;
      t1_cs_im_r <= b2_cs_im;
      t1_ls_re_r <= b2_ls_re;
      t1_ls_im_r <= b2_ls_im;
      t1_hs_re_r <= b2_hs_re;
      t1_hs_im_r <= b2_hs_im;
      t1_fs_re_r <= b2_fs_re;
      t1_fs_im_r <= b2_fs_im;
      t1_ps_r    <= b2_ps;
      t1_clip_r  <= b2_clip_any;
      t1_en_r    <= b2_en_mask;
      t1_blank_r <= b2_blank_mask;
      t1_arm_r   <= b2_arm_r;
      t1_hold_r  <= b2_hold_r;
      t1_level_r <= b2_level;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        t1_pc_r[c] <= (b2_chain_r == c[CHAIN_W-1:0]) ? b2_pc_new : pc_r[c];
      end
    end
  end

  // NORMALIZING SHIFT
  // Wide values enter a product through their 18 leading bits, with the shift returned.
  function automatic logic [SHIFT_W-1:0] excess_width(logic [MAG_W+1:0] value);
    logic [SHIFT_W-1:0] excess;
    excess = '0;
    for (int b = OPERAND_W; b < MAG_W + 2; b++) begin
      if (value[b]) excess = SHIFT_W'(b - OPERAND_W + 1);
    end
    return excess;
  endfunction

  // FAST SUMS
  typedef logic [FAST_W-1:0] fast_t;

  // A ripple carry over the floor update and the vectoring steps misses the clock, so these
  // sums select each segment's result by the carry from below.
  function automatic fast_t fast_sum(fast_t a, fast_t b, logic carry_in);
    fast_t sum;
    logic  carry;
    logic [FAST_SEG:0] with_zero, with_one;
    carry = carry_in;
    for (int low = 0; low < FAST_W; low += FAST_SEG) begin
      with_zero = {1'b0, a[low+:FAST_SEG]} + {1'b0, b[low+:FAST_SEG]};
      with_one = {1'b0, a[low+:FAST_SEG]} + {1'b0, b[low+:FAST_SEG]} + (FAST_SEG + 1)'(1);
      sum[low+:FAST_SEG] = carry ? with_one[FAST_SEG-1:0] : with_zero[FAST_SEG-1:0];
      carry = carry ? with_one[FAST_SEG] : with_zero[FAST_SEG];
    end
    return sum;
  endfunction

  function automatic fast_t majority(fast_t a, fast_t b, fast_t c);
    return (a & b) | (a & c) | (b & c);
  endfunction

  // a + b + c + ones[1] + ones[0], one carry-save level ahead of the sum
  function automatic fast_t fast_sum3(fast_t a, fast_t b, fast_t c, logic [1:0] ones);
    return fast_sum(a ^ b ^ c, (majority(a, b, c) << 1) | FAST_W'(ones[1]), ones[0]);
  endfunction

  // a + b + c + d, two carry-save levels ahead of the sum
  function automatic fast_t fast_sum4(fast_t a, fast_t b, fast_t c, fast_t d);
    return fast_sum3(a ^ b ^ c, majority(a, b, c) << 1, d, 2'b00);
  endfunction

  // The floor rule with its three candidates formed side by side. A target equal to the floor
  // takes the falling branch, which gives the floor back as the rising one would.
  function automatic logic [FLOOR_W-1:0] floor_step(logic [FLOOR_W-1:0] floor,
                                                    logic [FLOOR_W-1:0] target);
    fast_t above, rise, over, triple, step;
    logic [FLOOR_W-1:0] result;
    above  = fast_sum(FAST_W'(floor), ~FAST_W'(target), 1'b1);
    rise   = fast_sum(FAST_W'(target), ~FAST_W'(floor), 1'b1);
    over   = fast_sum(FAST_W'(target), ~(FAST_W'(floor) << 2), 1'b1);
    triple = fast_sum(FAST_W'(floor), FAST_W'(floor) << 1, 1'b0);
    if (!above[FAST_W-1]) begin
      result = FLOOR_W'(fast_sum(FAST_W'(floor), ~(above >> FLOOR_DOWN), 1'b1));
    end else begin
      step   = over[FAST_W-1] ? rise : triple;
      result = FLOOR_W'(fast_sum(FAST_W'(floor), step >> FLOOR_UP, 1'b0));
    end
    return result;
  endfunction

  // SAMPLE 1: WINDOW SUMS, FLOORS AND STRETCH SUMS
  logic signed [CWIN_W-1:0] t1_c_re, t1_c_im;
  logic [FLOOR_W-1:0] t1_floor_new[NUM_CHAINS];
  logic [FLOOR_W-1:0] t1_pc_scaled[NUM_CHAINS];
  logic [FLOOR_W-1:0] t1_idle_new[NUM_CHAINS];
  logic [SHIFT_W-1:0] t1_level_shift;
  logic in_qual;
  logic qual_first;
  logic part_first;
  logic late_part;  // second or third part, summed into R2 + R3
  logic late_first;
  logic last_part;
  logic last_first;
  logic part_reached;  // a blanked sample at n-6 .. n

  logic t1_blank_any;  // a blanked beat of an enabled chain

  assign t1_blank_any = |(t1_blank_r & t1_en_r);
  assign in_qual = (state_r == QUAL);
  assign qual_first = (qcnt_r == '0);
  assign part_first = (qcnt_r[PART_LOG2-1:0] == '0);
  assign late_part = (qcnt_r >= LATE_FIRST);
  assign late_first = (qcnt_r == LATE_FIRST);
  assign last_part = (qcnt_r >= LAST_FIRST);
  assign last_first = (qcnt_r == LAST_FIRST);
  assign part_reached = t1_blank_any || (blank_age_r < SHORT_REACH);

  // RC follows the parts as they finish. At the first sample of a part the previous part's sum
  // and flag are final, and the running part counts while it is still clean.
  logic part_clean_new;
  acc_t part_r_re_new, part_r_im_new;
  acc_t clean_done_re_new, clean_done_im_new;

  always_comb begin
    part_clean_new = (part_first || part_clean_r) && !part_reached;
    part_r_re_new = (part_first ? acc_t'(0) : part_r_re_r) + acc_t'(t1_cs_re_r);
    part_r_im_new = (part_first ? acc_t'(0) : part_r_im_r) + acc_t'(t1_cs_im_r);
    clean_done_re_new = clean_done_re_r;
    clean_done_im_new = clean_done_im_r;
    if (qual_first) begin
      clean_done_re_new = '0;
      clean_done_im_new = '0;
    end else if (part_first && part_clean_r) begin
      clean_done_re_new = clean_done_re_r + part_r_re_r;
      clean_done_im_new = clean_done_im_r + part_r_im_r;
    end
  end

  always_comb begin
    t1_c_re = c_re_r + CWIN_W'(t1_cs_re_r) - CWIN_W'(old_cs_re);
    t1_c_im = c_im_r + CWIN_W'(t1_cs_im_r) - CWIN_W'(old_cs_im);
    t1_p = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (t1_en_r[c]) t1_p = t1_p + PTOT_W'(t1_pc_r[c]);
      t1_pc_scaled[c] = FLOOR_W'(t1_pc_r[c]) << FLOOR_FRAC;
      t1_floor_new[c] = floor_step(floor_r[c], t1_pc_scaled[c]);
      if (t1_floor_new[c] < FLOOR_MIN) t1_floor_new[c] = FLOOR_MIN;
      t1_idle_new[c] = floor_step(idle_floor_r[c], t1_pc_scaled[c]);
      if (t1_idle_new[c] < FLOOR_MIN) t1_idle_new[c] = FLOOR_MIN;
    end
    t1_level_shift = excess_width((MAG_W + 2)'(t1_level_r));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_re_r          <= '0;
      c_im_r          <= '0;
      t2_vld_r        <= 1'b0;
      r_re_r          <= '0;
      r_im_r          <= '0;
      l_re_r          <= '0;
      l_im_r          <= '0;
      h_re_r          <= '0;
      h_im_r          <= '0;
      f_re_r          <= '0;
      f_im_r          <= '0;
      r23_re_r        <= '0;
      r23_im_r        <= '0;
      r3_re_r         <= '0;
      r3_im_r         <= '0;
      part_clean_r    <= 1'b0;
      part_r_re_r     <= '0;
      part_r_im_r     <= '0;
      clean_done_re_r <= '0;
      clean_done_im_r <= '0;
      clean_r_re_r    <= '0;
      clean_r_im_r    <= '0;
      f_whole_re_r    <= '0;
      f_whole_im_r    <= '0;
      ps_acc_r        <= '0;
      blank_age_r     <= BLANK_AGE_MAX;
      blank_seen_r    <= 1'b0;
      k_r             <= 1'b0;
      floor_r         <= '1;
      idle_floor_r    <= '1;
      settle_r        <= {NUM_CHAINS{SETTLE}};
    end else begin
      t2_vld_r <= t1_vld_r;
      if (t1_vld_r) begin
        c_re_r <= t1_c_re;
        c_im_r <= t1_c_im;
        if (state_r == SEARCH) begin
          for (int c = 0; c < NUM_CHAINS; c++) floor_r[c] <= t1_floor_new[c];
        end

        // The idle floor restarts from its maximum on a blanked beat, because a gain step
        // moves the noise by the step and the floor would take thousands of samples to
        // rise onto it. It holds while a burst holds the AGC, so that a burst never lifts it.
        for (int c = 0; c < NUM_CHAINS; c++) begin
          if (t1_blank_r[c]) begin
            idle_floor_r[c] <= '1;
            settle_r[c]     <= SETTLE;
          end else if (state_r == SEARCH && !t1_hold_r) begin
            idle_floor_r[c] <= t1_idle_new[c];
            if (settle_r[c] != '0) settle_r[c] <= settle_r[c] - 1'b1;
          end
        end

        // The previous sample time left the state four clocks ago, so the stretch sums of a
        // trigger start with the sample time after it.
        if (in_qual) begin
          r_re_r <= (qual_first ? acc_t'(0) : r_re_r) + acc_t'(t1_cs_re_r);
          r_im_r <= (qual_first ? acc_t'(0) : r_im_r) + acc_t'(t1_cs_im_r);
          l_re_r <= (part_first ? acc_t'(0) : l_re_r) + acc_t'(t1_ls_re_r);
          l_im_r <= (part_first ? acc_t'(0) : l_im_r) + acc_t'(t1_ls_im_r);
          h_re_r <= (part_first ? acc_t'(0) : h_re_r) + acc_t'(t1_hs_re_r);
          h_im_r <= (part_first ? acc_t'(0) : h_im_r) + acc_t'(t1_hs_im_r);
          f_re_r <= (part_first ? acc_t'(0) : f_re_r) + acc_t'(t1_fs_re_r);
          f_im_r <= (part_first ? acc_t'(0) : f_im_r) + acc_t'(t1_fs_im_r);
          part_clean_r <= part_clean_new;
          part_r_re_r <= part_r_re_new;
          part_r_im_r <= part_r_im_new;
          clean_done_re_r <= clean_done_re_new;
          clean_done_im_r <= clean_done_im_new;
          clean_r_re_r <= clean_done_re_new + (part_clean_new ? part_r_re_new : acc_t'(0));
          clean_r_im_r <= clean_done_im_new + (part_clean_new ? part_r_im_new : acc_t'(0));
          f_whole_re_r <= (qual_first ? acc_t'(0) : f_whole_re_r) + acc_t'(t1_fs_re_r);
          f_whole_im_r <= (qual_first ? acc_t'(0) : f_whole_im_r) + acc_t'(t1_fs_im_r);
          if (late_part) begin
            r23_re_r <= (late_first ? acc_t'(0) : r23_re_r) + acc_t'(t1_cs_re_r);
            r23_im_r <= (late_first ? acc_t'(0) : r23_im_r) + acc_t'(t1_cs_im_r);
          end
          if (last_part) begin
            r3_re_r <= (last_first ? acc_t'(0) : r3_re_r) + acc_t'(t1_cs_re_r);
            r3_im_r <= (last_first ? acc_t'(0) : r3_im_r) + acc_t'(t1_cs_im_r);
          end
          ps_acc_r <= (qual_first ? '0 : ps_acc_r) + S_W'(t1_ps_r);
          k_r <= (!qual_first && k_r) || t1_clip_r;

          // B also covers the 16 sample times up to the trigger.
          blank_seen_r <= (qual_first ? (blank_age_r < BLANK_AGE_MAX) : blank_seen_r) ||
              t1_blank_any;
        end
        blank_age_r <= t1_blank_any ? '0 :
            (blank_age_r == BLANK_AGE_MAX) ? BLANK_AGE_MAX : blank_age_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (t1_vld_r) begin
      t2_c_re_r        <= t1_c_re;
      t2_c_im_r        <= t1_c_im;
      // Normalize by both windows that C pairs. P(n) alone lets the falling edge of a strong
      // burst trigger, because C then multiplies weak new samples by strong old ones.
      t2_p_r           <= (PTOT_W + 1)'(t1_p) + (PTOT_W + 1)'(old_p);
      t2_level_r       <= OPERAND_W'(t1_level_r >> t1_level_shift);
      t2_level_shift_r <= t1_level_shift;
    end
  end

  // SAMPLE 2: MAGNITUDES
  function automatic logic [ACC_W:0] approx_mag(logic signed [ACC_W:0] re,
                                                logic signed [ACC_W:0] im);
    logic [ACC_W:0] abs_re, abs_im, larger, smaller;
    abs_re  = $unsigned(re[ACC_W] ? -re : re);
    abs_im  = $unsigned(im[ACC_W] ? -im : im);
    larger  = (abs_re > abs_im) ? abs_re : abs_im;
    smaller = (abs_re > abs_im) ? abs_im : abs_re;
    return larger + (smaller >> 1);
  endfunction

  // The magnitude of C is split over two clocks, the absolute values and their order here and
  // the sum with the threshold compares, because the three carry chains in series do not fit.
  typedef struct packed {
    logic [MAG_W-1:0] larger;
    logic [MAG_W-1:0] smaller;
  } mag_parts_t;

  function automatic mag_parts_t approx_mag_parts(logic signed [MAG_W-1:0] re,
                                                  logic signed [MAG_W-1:0] im);
    logic [MAG_W-1:0] abs_re, abs_im;
    abs_re = $unsigned(re[MAG_W-1] ? -re : re);
    abs_im = $unsigned(im[MAG_W-1] ? -im : im);
    return (abs_re > abs_im) ?
    '{larger: abs_re, smaller: abs_im}
    :
    '{larger: abs_im, smaller: abs_re}
    ;
  endfunction

  // One magnitude serves L in the t2 clock and R in the t3 clock. Both sums hold from their
  // last stretch sample until the next sample time reaches t1.
  mag_parts_t t2_parts;
  logic [ACC_W:0] stretch_mag;
  logic [SHIFT_W-1:0] stretch_mag_shift;

  always_comb begin
    t2_parts = approx_mag_parts(MAG_W'(t2_c_re_r), MAG_W'(t2_c_im_r));
    stretch_mag = approx_mag((ACC_W + 1)'(t3_vld_r ? r_re_r : l_re_r),
                             (ACC_W + 1)'(t3_vld_r ? r_im_r : l_im_r));
    stretch_mag_shift = excess_width((MAG_W + 2)'(stretch_mag));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t3_vld_r <= 1'b0;
    end else begin
      t3_vld_r <= t2_vld_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (t2_vld_r) begin
      t3_larger_r      <= t2_parts.larger;
      t3_smaller_r     <= t2_parts.smaller;
      t3_p_r           <= t2_p_r;
      t3_level_shift_r <= t2_level_shift_r;
      t3_mag_l_r       <= OPERAND_W'(stretch_mag >> stretch_mag_shift);
      t3_mag_l_shift_r <= stretch_mag_shift;
    end
  end

  // LAG-4 AND LAG-6 MAGNITUDES
  // mag8 is split like the magnitude of C, the absolute values and their order in the t2 clock
  // and the blend in the t3 clock. The parts of M and N are taken at every sample time and
  // used at the last one of each part, and RC at the last stretch sample.
  typedef struct packed {
    logic [ACC_W-1:0] larger;
    logic [ACC_W-1:0] smaller;
  } acc_parts_t;

  function automatic acc_parts_t acc_mag_parts(acc_t re, acc_t im);
    logic [ACC_W-1:0] abs_re, abs_im;
    abs_re = $unsigned(re[ACC_W-1] ? -re : re);
    abs_im = $unsigned(im[ACC_W-1] ? -im : im);
    return (abs_re > abs_im) ?
    '{larger: abs_re, smaller: abs_im}
    :
    '{larger: abs_im, smaller: abs_re}
    ;
  endfunction

  function automatic logic [ACC_W:0] mag8(acc_parts_t parts);
    logic [ACC_W:0] larger, blend;
    larger = (ACC_W + 1)'(parts.larger);
    blend  = larger - (larger >> 3) + (ACC_W + 1)'(parts.smaller >> 1);
    return (blend > larger) ? blend : larger;
  endfunction

  acc_parts_t t3_f_parts_r, t3_h_parts_r, t3_r_parts_r;
  logic [ACC_W:0] t4_mag8_f_r, t4_mag8_h_r, t4_mag8_rc_r;

  always_ff @(posedge i_clk) begin
    if (t2_vld_r) begin
      t3_f_parts_r <= acc_mag_parts(f_re_r, f_im_r);
      t3_h_parts_r <= acc_mag_parts(h_re_r, h_im_r);
      t3_r_parts_r <= acc_mag_parts(clean_r_re_r, clean_r_im_r);
    end
    if (t3_vld_r) begin
      t4_mag8_f_r  <= mag8(t3_f_parts_r);
      t4_mag8_h_r  <= mag8(t3_h_parts_r);
      t4_mag8_rc_r <= mag8(t3_r_parts_r);
    end
  end

  // RULE POWER TERM
  // R also pairs the stretch with the 48 samples that lie 16 earlier, whose power is
  // S + P(t) - P(t+48). Where those are the stronger, the rule takes the mean of the two
  // powers, so the term is 2S plus the excess of P(t) over P(t+48). The excess is formed in
  // the t2 clock and 2S added in the t3 clock to keep the decision clock short.
  logic [PTOT_W:0] power_drop;

  assign power_drop = (PTOT_W + 1)'(trig_power_r) - (PTOT_W + 1)'(t1_p);

  always_ff @(posedge i_clk) begin
    if (t4_vld_r && state_r == SEARCH) trig_power_r <= t1_p;
    if (in_qual && t2_vld_r) begin
      // A gain step inside the span of R changes the power between P(t) and P(t+48), and
      // blanking leaves no lag-16 product across it, so the excess is left out.
      rule_power_r <= (power_drop[PTOT_W] || blank_seen_r) ?
          '0 : (S_W + 2)'(power_drop[PTOT_W-1:0]);
    end else if (in_qual && t3_vld_r) begin
      rule_power_r <= rule_power_r + ((S_W + 2)'(ps_acc_r) << 1);
    end
  end

  // SHARED PRODUCT
  // Sample times are at least four clocks apart, so one multiplier forms the threshold of a
  // sample time in its t2 clock and the weighted lag-8 term in its t3 clock.
  logic [7:0] product_weight;
  logic [OPERAND_W-1:0] product_operand;

  always_comb begin
    if (t3_vld_r) begin
      product_weight  = i_cfg.det_cw;
      product_operand = t3_mag_l_r;
    end else begin
      product_weight  = i_cfg.det_thresh;
      product_operand = t2_level_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (t2_vld_r || t3_vld_r) product_r <= THR_W'(product_weight) * THR_W'(product_operand);
  end

  // R16 SOURCE
  // The plateau count and the direction of R1 give the parts that may belong to the burst.
  // Without a blank in the stretch, a part is then kept only when it and every later part are
  // coherent, and R2 + R3 also needs part 1 not to hold a foreign signal, whose blocker tail
  // would ride on part 2.
  typedef enum logic [1:0] {
    R16_ALL  = 2'd0,
    R16_LATE = 2'd1,
    R16_LAST = 2'd2
  } r16_source_e;

  localparam logic [6:0] A1_ALL = 7'd16;
  localparam logic [6:0] A1_LATE = 7'd8;

  r16_source_e a1_source_r;  // source by A1 alone, from the end of part 1
  r16_source_e t4_source_r;  // source by the plateau alone
  logic [ACC_W:0] t3_mag_all_r, t3_mag_first_r, t3_mag_late_r;

  // The three magnitudes are taken in the t2 clock of every sample time and used at the last.
  always_ff @(posedge i_clk) begin
    if (in_qual && t2_vld_r && qcnt_r == PART1_LAST) begin
      r1_re_r <= r_re_r;
      r1_im_r <= r_im_r;
    end
    if (t2_vld_r) begin
      t3_mag_all_r   <= approx_mag((ACC_W + 1)'(r_re_r), (ACC_W + 1)'(r_im_r));
      t3_mag_first_r <= approx_mag((ACC_W + 1)'(r1_re_r), (ACC_W + 1)'(r1_im_r));
      t3_mag_late_r  <= approx_mag((ACC_W + 1)'(r23_re_r), (ACC_W + 1)'(r23_im_r));
    end
  end

  // R16 COHERENCE
  // The part ending at this sample is tested against its two windows. The magnitude takes
  // four vectoring steps, two in the t3 clock and two in the t4 clock, so the window side is
  // scaled by their gain (1.1640625) and the thresholds are ready in the t4 clock.
  typedef struct packed {
    logic signed [VEC_W-1:0] x;
    logic signed [VEC_W-1:0] y;
  } vector_t;

  acc_parts_t t3_coh_parts_r;
  vector_t t4_coh_vector_r;
  logic signed [COH_W-1:0] t4_coh_pass_r;  // 64 CK floor - 63 Y
  logic signed [COH_W-1:0] t4_coh_foreign_r;  // 4 CK floor - 3 Y
  logic g1_r, g2_r, h1_r;  // parts 1 and 2 coherent, part 1 foreign
  logic [PTOT_W:0] coh_sum;
  acc_t coh_part_re, coh_part_im;
  logic [LEVEL_W-1:0] coh_level;

  function automatic vector_t vector_step(vector_t v, int k);
    vector_t next;
    fast_t x_shifted, y_shifted;
    logic down;  // y below zero
    x_shifted = FAST_W'(v.x >>> k);
    y_shifted = FAST_W'(v.y >>> k);
    down = v.y[VEC_W-1];
    next.x = VEC_W'(fast_sum(FAST_W'(v.x), down ? ~y_shifted : y_shifted, down));
    next.y = VEC_W'(fast_sum(FAST_W'(v.y), down ? x_shifted : ~x_shifted, !down));
    return next;
  endfunction

  always_comb begin
    coh_sum   = (PTOT_W + 1)'(coh_older_r) + (PTOT_W + 1)'(t1_p);
    coh_level = trig_level_r;
    if (!late_part) begin
      coh_part_re = r_re_r;
      coh_part_im = r_im_r;
    end else if (!last_part) begin
      coh_part_re = r23_re_r;
      coh_part_im = r23_im_r;
    end else begin
      coh_part_re = r3_re_r;
      coh_part_im = r3_im_r;
    end
  end

  // Y = X + (X >> 3) + (X >> 5) + (X >> 7), then 64 CK floor - 63 Y and 4 CK floor - 3 Y
  fast_t coh_power, coh_scaled;
  logic [COH_W-1:0] coh_pass, coh_foreign;

  always_comb begin
    coh_power = FAST_W'(t3_coh_power_r);
    coh_scaled = fast_sum4(coh_power, coh_power >> 3, coh_power >> 5, coh_power >> 7);
    coh_pass = COH_W'(fast_sum3(FAST_W'(coh_level) << (6 + COH_NOISE_LOG2), coh_scaled,
                                ~(coh_scaled << 6), 2'b01));
    coh_foreign = COH_W'(fast_sum3(FAST_W'(coh_level) << (2 + COH_NOISE_LOG2), ~(coh_scaled << 1),
                                   ~coh_scaled, 2'b11));
  end

  always_ff @(posedge i_clk) begin
    if (t4_vld_r && state_r == SEARCH) trig_level_r <= t1_level_r;
    if (t4_vld_r && (state_r == SEARCH || (in_qual && (qcnt_r == PART1_LAST ||
        qcnt_r == PART2_LAST)))) begin
      coh_older_r <= t1_p;
    end
    if (t2_vld_r) begin
      t3_coh_parts_r <= acc_mag_parts(coh_part_re, coh_part_im);
      t3_coh_power_r <= coh_sum;
    end
    if (t3_vld_r) begin
      t4_coh_vector_r <= vector_step(
          vector_step(
              '{x: VEC_W'(t3_coh_parts_r.larger), y: VEC_W'(t3_coh_parts_r.smaller)}, 1
          ),
          2
      );
      t4_coh_pass_r <= coh_pass;
      t4_coh_foreign_r <= coh_foreign;
    end
  end

  // The last step is folded into both compares. Each is formed for either sign of y and the
  // sign then selects, so that the step's sum and the compare share one carry chain.
  vector_t t4_coh_vector;
  fast_t coh_x, coh_y_shifted;
  fast_t pass_up, pass_down, foreign_up, foreign_down;
  logic t4_coherent;
  logic t4_foreign;

  always_comb begin
    t4_coh_vector = vector_step(t4_coh_vector_r, 3);
    coh_x = FAST_W'(t4_coh_vector.x);
    coh_y_shifted = FAST_W'(t4_coh_vector.y >>> 4);

    // 128 magc - (63 Y - 64 CK floor) and 8 magc - (3 Y - 4 CK floor)
    pass_up = fast_sum3(coh_x << 7, coh_y_shifted << 7, FAST_W'(t4_coh_pass_r), 2'b00);
    pass_down = fast_sum3(coh_x << 7, ~(coh_y_shifted << 7), FAST_W'(t4_coh_pass_r), 2'b01);
    foreign_up = fast_sum3(coh_x << 3, coh_y_shifted << 3, FAST_W'(t4_coh_foreign_r), 2'b00);
    foreign_down = fast_sum3(coh_x << 3, ~(coh_y_shifted << 3), FAST_W'(t4_coh_foreign_r), 2'b01);
    if (t4_coh_vector.y[VEC_W-1]) begin
      t4_coherent = !pass_down[FAST_W-1];
      t4_foreign  = foreign_down[FAST_W-1];
    end else begin
      t4_coherent = !pass_up[FAST_W-1];
      t4_foreign  = foreign_up[FAST_W-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (t4_vld_r && in_qual && qcnt_r == PART1_LAST) begin
      g1_r <= t4_coherent;
      h1_r <= t4_foreign;
    end
    if (t4_vld_r && in_qual && qcnt_r == PART2_LAST) g2_r <= t4_coherent;
  end

  // SAMPLE 3: THRESHOLD AND R16 SCALING
  logic t3_above;
  logic [MAG_W+5:0] t3_mag_scaled;
  logic [MAG_W+5:0] t3_threshold;
  logic [ACC_W+5:0] t3_mag_parts_sum;
  logic t3_aligned;
  r16_source_e t3_source;
  logic [5:0] t3_width_all, t3_width_late, t3_width_last;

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
    t3_mag_scaled = ((MAG_W + 6)'(t3_larger_r) + (MAG_W + 6)'(t3_smaller_r >> 1)) << 5;
    t3_threshold = (MAG_W + 6)'(product_r) << t3_level_shift_r;
    t3_above = (t3_mag_scaled > t3_threshold) && ((t3_mag_scaled >> 3) > (MAG_W + 6)'(t3_p_r));

    // R16 source and width, the widths of all three found beside the direction test
    t3_mag_parts_sum = (ACC_W + 6)'(t3_mag_first_r) + (ACC_W + 6)'(t3_mag_late_r);
    t3_aligned = (((ACC_W + 6)'(t3_mag_all_r) << 4) >=
                  ((t3_mag_parts_sum << 4) - t3_mag_parts_sum));
    if (a1_source_r == R16_ALL && t3_aligned) t3_source = R16_ALL;
    else if (a1_source_r != R16_LAST) t3_source = R16_LATE;
    else t3_source = R16_LAST;
    t3_width_all = (signed_width(r_re_r) > signed_width(r_im_r)) ? signed_width(r_re_r) :
        signed_width(r_im_r);
    t3_width_late = (signed_width(r23_re_r) > signed_width(r23_im_r)) ? signed_width(r23_re_r) :
        signed_width(r23_im_r);
    t3_width_last = (signed_width(r3_re_r) > signed_width(r3_im_r)) ? signed_width(r3_re_r) :
        signed_width(r3_im_r);
  end

  function automatic logic [5:0] r16_shift(logic [5:0] width);
    return (width > R16_W) ? width - R16_W : '0;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t4_vld_r <= 1'b0;
    end else begin
      t4_vld_r <= t3_vld_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (t3_vld_r) begin
      t4_above_r       <= t3_above;
      t4_mag_r_r       <= stretch_mag;
      t4_shift_all_r   <= r16_shift(t3_width_all);
      t4_shift_late_r  <= r16_shift(t3_width_late);
      t4_shift_last_r  <= r16_shift(t3_width_last);
      t4_source_r      <= t3_source;
      t4_mag_f_whole_r <= approx_mag((ACC_W + 1)'(f_whole_re_r), (ACC_W + 1)'(f_whole_im_r));
      t4_mag_l_shift_r <= t3_mag_l_shift_r;
    end
  end

  // SAMPLE 4: STATE AND EVENTS
  // The stretch sums, the sample index and the arm of t1 are not written again until the next
  // sample time reaches t1, so they are read here as held. The shift found at t3 is applied to
  // the held R, which keeps the width search and the shift in separate clocks.
  // L, M and N restart every 16 samples, and the rules weigh the sums of the parts'
  // magnitudes. A tone that changes inside the stretch would otherwise cancel its own lag-8 or
  // lag-4 sum across the change while it adds in R.
  localparam int RULE_W = ACC_W + 13;

  r16_source_e r16_choice;
  fgr_corr_t r16_scaled;
  logic [6:0] above_total;
  logic plateau_ok;
  logic periodic_ok;
  logic [RULE_W-1:0] rule_lhs;
  logic [RULE_W-1:0] rule_rhs;
  logic [RULE_W-1:0] cw_term;
  logic [RULE_W-1:0] cw_acc_r;  // weighted lag-8 magnitudes of the finished parts
  logic part_last;
  logic decide;
  logic ratio_ok;  // lag-4 and lag-6 rule
  logic any_clean;
  logic any_clean_r;  // a finished part was clean
  logic whole_ok;
  logic [RATIO_W-1:0] ratio_sum;
  logic [RATIO_W-1:0] ratio_acc_r;  // mag8 of the finished clean parts of M and N
  logic [RATIO_W+3:0] ratio_lhs;
  logic [RATIO_W+3:0] ratio_rhs;

  always_comb begin
    if (blank_seen_r) r16_choice = t4_source_r;
    else if (!t4_coherent) r16_choice = R16_LAST;
    else if (t4_source_r == R16_ALL && g1_r && g2_r) r16_choice = R16_ALL;
    else if (t4_source_r != R16_LAST && g2_r && !h1_r) r16_choice = R16_LATE;
    else r16_choice = R16_LAST;

    // all three scaled ahead of the choice, which the last part's test makes late in the clock
    case (r16_choice)
      R16_ALL: begin
        r16_scaled.re = CORR_W'(r_re_r >>> t4_shift_all_r);
        r16_scaled.im = CORR_W'(r_im_r >>> t4_shift_all_r);
      end
      R16_LATE: begin
        r16_scaled.re = CORR_W'(r23_re_r >>> t4_shift_late_r);
        r16_scaled.im = CORR_W'(r23_im_r >>> t4_shift_late_r);
      end
      default: begin
        r16_scaled.re = CORR_W'(r3_re_r >>> t4_shift_last_r);
        r16_scaled.im = CORR_W'(r3_im_r >>> t4_shift_last_r);
      end
    endcase
    above_total = 7'(above_cnt_r) + 7'(t4_above_r);
    plateau_ok = (8'(above_total) >= i_cfg.det_plateau);
    rule_lhs = RULE_W'(t4_mag_r_r) << 8;
    cw_term = RULE_W'(product_r) << t4_mag_l_shift_r;
    rule_rhs = (RULE_W'(rule_power_r) << 6) + ((cw_acc_r + cw_term) << 1);
    part_last = (qcnt_r[PART_LOG2-1:0] == '1);
    periodic_ok = (rule_lhs > rule_rhs);
    ratio_sum = ratio_acc_r + (part_clean_r ? RATIO_W'(t4_mag8_f_r) + RATIO_W'(t4_mag8_h_r) : '0);
    ratio_lhs = ((RATIO_W + 4)'(t4_mag8_rc_r) << 3) - (RATIO_W + 4)'(t4_mag8_rc_r);
    ratio_rhs = (RATIO_W + 4)'(ratio_sum) << 3;
    any_clean = any_clean_r || part_clean_r;
    whole_ok = (((RULE_W'(t4_mag_r_r) << 2) + RULE_W'(t4_mag_r_r)) >
                (RULE_W'(t4_mag_f_whole_r) << 3));
    ratio_ok = any_clean ? (ratio_lhs > ratio_rhs) : whole_ok;
    decide = (state_r == QUAL) && (qcnt_r == LAST_QUAL);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= SEARCH;
      qcnt_r        <= '0;
      above_cnt_r   <= '0;
      pcnt_r        <= '0;
      cw_acc_r      <= '0;
      ratio_acc_r   <= '0;
      any_clean_r   <= 1'b0;
      a1_source_r   <= R16_ALL;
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
            if (t1_arm_r && t4_above_r) begin
              state_r      <= QUAL;
              qcnt_r       <= '0;
              above_cnt_r  <= '0;
              cw_acc_r     <= '0;
              ratio_acc_r  <= '0;
              any_clean_r  <= 1'b0;
              o_trig       <= 1'b1;
              o_trig_start <= t1_sidx_r - START_LAG;
            end
          end
          QUAL: begin
            qcnt_r      <= decide ? '0 : qcnt_r + 1'b1;
            above_cnt_r <= 6'(above_total);
            if (part_last) cw_acc_r <= cw_acc_r + cw_term;
            if (part_last) ratio_acc_r <= ratio_sum;
            if (part_last) any_clean_r <= any_clean;
            if (qcnt_r == PART1_LAST) begin
              a1_source_r <= (above_total == A1_ALL) ? R16_ALL :
                  (above_total >= A1_LATE) ? R16_LATE : R16_LAST;
            end
            if (decide) begin
              if (plateau_ok && periodic_ok && ratio_ok && !k_r) begin
                state_r       <= PLATEAU;
                pcnt_r        <= '0;
                o_qual        <= 1'b1;
                o_r16_vld     <= 1'b1;
                o_r16         <= r16_scaled;
                o_qual_energy <= QEN_W'(ps_acc_r);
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
              o_stf_end     <= t1_sidx_r - END_LAG;
            end
          end
          default: state_r <= SEARCH;
        endcase
      end
    end
  end

  // FLOOR OUTPUT
  // An idle floor that is still falling after a restart can lie far above the noise, for
  // example at the level of a short training that follows the gain step, so the lower of
  // the two floors is given until it has settled.
  function automatic logic [15:0] floor_units(logic [PC_W-1:0] level);
    return (level[PC_W-1:16] != '0) ? 16'hFFFF : level[15:0];
  endfunction

  always_comb begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      o_floor[c] = floor_units(idle_floor_r[c][FLOOR_W-1:FLOOR_FRAC]);
      if (settle_r[c] != '0 && floor_units(floor_r[c][FLOOR_W-1:FLOOR_FRAC]) < o_floor[c]) begin
        o_floor[c] = floor_units(floor_r[c][FLOOR_W-1:FLOOR_FRAC]);
      end
    end
  end

  // UNUSED INPUTS
  // The configuration and stream records are shared, so only some of their fields are read here.
  logic unused_ok;
  assign unused_ok = ^{i_cfg, i_cs.sat};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_qual && o_rej));
  a_r16_with_qual :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_r16_vld == o_qual);
  a_trig_in_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trig |-> $past(state_r) == SEARCH);
  a_sample_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      t1_vld_r |-> !(t2_vld_r || t3_vld_r || t4_vld_r));
  a_r16_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (t3_vld_r || t4_vld_r) |-> $stable(
      {r_re_r, r_im_r, r23_re_r, r23_im_r, r3_re_r, r3_im_r}
  ));
  // The accumulator cannot wrap, because x_c and the offset stay within +-2047.
  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_offset_bound
    a_offset_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (offset_r[c].re >= -(DC_W'(Q_MAX) <<< DC_SHIFT))
        && (offset_r[c].im >= -(DC_W'(Q_MAX) <<< DC_SHIFT)));
  end
  a_chain_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_cs_vld && in_vld_r) |-> (i_cs.chain != in_r.chain));
  a_source_within_plateau :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (t4_vld_r && decide) |-> (2'(r16_choice) >= 2'(t4_source_r)));
  a_blank_keeps_plateau_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (t4_vld_r && decide && blank_seen_r) |-> (r16_choice == t4_source_r));
  a_qcnt_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) qcnt_r <= LAST_QUAL);
  a_blank_age_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) blank_age_r <= BLANK_AGE_MAX);
  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r inside {SEARCH, QUAL, PLATEAU});
  a_no_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {
        o_trig,
        o_qual,
        o_rej,
        o_r16_vld,
        o_stf_end_vld,
        o_trig_start,
        o_r16,
        o_stf_end,
        o_floor,
        o_qual_energy
      }
  ));
  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_assert
    a_floor_min :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) floor_r[c] >= FLOOR_MIN);
    a_idle_floor_min :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) idle_floor_r[c] >= FLOOR_MIN);
  end
`endif

endmodule
