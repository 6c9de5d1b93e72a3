// Training LS accumulation, noise variance and mirror-tone estimate read-out.
module fgr_est
  import fgr_pkg::*;
#(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  fgr_cfg_t                                i_cfg,
    input  logic                                    i_plan_vld,
    input  fgr_plan_t                               i_plan,
    input  logic        [           1:0]            i_flush,
    input  logic                                    i_tone_vld,
    input  fgr_tone_t                               i_tone,
    input  logic                                    i_tph_vld,
    input  logic        [  NTRAIN_W-1:0]            i_tph_idx,
    input  logic signed [   ANGLE_W-1:0]            i_tph,
    input  logic signed [     NCO_W-1:0]            i_nco_inc,
    output logic        [    TONE_W-1:0]            o_tm_addr,
    input  fgr_tmap_t                               i_tm,
    output logic        [   ENTRY_W-1:0]            o_sc_addr,
    input  fgr_sched_t                              i_sc,
    input  logic        [     ENTRY_W:0]            i_sc_count,
    input  logic        [     ENTRY_W:0]            i_sc_pilots,
    input  logic                                    i_eq_ready,
    output logic                                    o_est_vld,
    output fgr_est_t                                o_est,
    output logic                                    o_noise_vld,
    output logic        [MAX_CHAINS-1:0][     15:0] o_noise,
    output logic        [MAX_CHAINS-1:0][EXP_W-1:0] o_texp,
    output fgr_cplx_t   [MAX_CHAINS-1:0]            o_ratio,
    output logic                                    o_img_off
);

  // SIZES
  localparam int HALF = 2 ** (FFT_LOG2_MAX - 1);
  localparam int PAIR_W = FFT_LOG2_MAX - 1;
  localparam int BANK_DEPTH = NUM_CHAINS * HALF;
  localparam int BANK_AW = $clog2(BANK_DEPTH);
  localparam int ACC_W = 22;
  localparam int SUM_W = 24;
  localparam int PROD_W = SUM_W + 18;
  localparam int WORD_W = 4 * ACC_W + 2;
  localparam int POW_W = 32;
  localparam int NACC_W = 50;
  localparam int CNT_W = 12;
  localparam int RAT_W = 44;
  localparam int DIV_NUM_W = 50;
  localparam int DIV_DEN_W = 44;
  localparam int DIV_Q_W = 17;
  localparam int CTAG_W = CHAIN_W + TONE_W + 2 + 5 + 2 + 3;
  localparam int CORDIC_W = 18;
  localparam int DTAG_W = 3 + CHAIN_W;
  localparam logic [16:0] K_ONE = 17'd65536;
  localparam logic [16:0] K_THIRD = 17'd21845;
  localparam int HOLD_DEPTH = 128;
  localparam int HOLD_W = $bits(fgr_tone_t);
  localparam int HOLD_CW = $clog2(HOLD_DEPTH + 1);
  localparam logic [7:0] HOLD_WAIT_MAX = 8'd255;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_ACC,
    ST_DRAIN,
    ST_FINISH,
    ST_WAIT,
    ST_STREAM
  } state_e;

  typedef enum logic [1:0] {
    DIV_NOISE,
    DIV_RE,
    DIV_IM
  } div_kind_e;

  typedef struct packed {
    logic signed [ACC_W-1:0] re;
    logic signed [ACC_W-1:0] im;
  } acc_t;

  typedef struct packed {
    fgr_uv_e code;
    acc_t    even;
    acc_t    odd;
  } word_t;

  typedef struct packed {
    logic signed [SUM_W-1:0] re;
    logic signed [SUM_W-1:0] im;
  } sum_t;

  typedef struct packed {
    logic signed [PROD_W-1:0] re;
    logic signed [PROD_W-1:0] im;
  } prod_t;

  // HELPERS
  function automatic logic signed [15:0] neg16(logic signed [15:0] value);
    return (value == -16'sd32768) ? 16'sd32767 : -value;
  endfunction

  function automatic fgr_cplx_t conj16(fgr_cplx_t value);
    return '{re: value.re, im: neg16(value.im)};
  endfunction

  function automatic fgr_cplx_t unit_mul(fgr_cplx_t value, fgr_uv_e code);
    case (code)
      UV_P1:   return value;
      UV_M1:   return '{re: neg16(value.re), im: neg16(value.im)};
      UV_PJ:   return '{re: neg16(value.im), im: value.re};
      default: return '{re: value.im, im: neg16(value.re)};
    endcase
  endfunction

  function automatic fgr_uv_e unit_conj(fgr_uv_e code);
    case (code)
      UV_PJ:   return UV_MJ;
      UV_MJ:   return UV_PJ;
      default: return code;
    endcase
  endfunction

  function automatic logic signed [15:0] sat16(logic signed [PROD_W:0] value);
    if (value > 32767) begin
      return 16'sd32767;
    end else if (value < -32768) begin
      return -16'sd32768;
    end
    return 16'(value);
  endfunction

  function automatic logic signed [15:0] round_sat16(logic signed [PROD_W-1:0] value,
                                                     logic [5:0] shift);
    logic signed [PROD_W:0] biased;
    biased = (PROD_W + 1)'(value) + ((PROD_W + 1)'(1) <<< (shift - 6'd1));
    return sat16(biased >>> shift);
  endfunction

  // Equal to round_sat16(value * 65536, 16 + shift), because K = 65536 only moves the
  // rounding point. The pair moments use it to spare the K multiply.
  function automatic logic signed [15:0] round_sat16_unit(logic signed [SUM_W-1:0] value,
                                                          logic [4:0] shift);
    logic signed [PROD_W:0] biased;
    biased = (PROD_W + 1)'(value);
    if (shift != '0) begin
      biased = biased + ((PROD_W + 1)'(1) <<< (shift - 5'd1));
    end
    return sat16(biased >>> shift);
  endfunction

  function automatic sum_t sum_p(acc_t even, acc_t odd, logic doubled);
    sum_t result;
    result.re = SUM_W'(even.re) + (SUM_W'(odd.re) <<< doubled);
    result.im = SUM_W'(even.im) + (SUM_W'(odd.im) <<< doubled);
    return result;
  endfunction

  function automatic sum_t sum_q(acc_t even, acc_t odd, logic doubled);
    sum_t result;
    result.re = SUM_W'(even.re) - (SUM_W'(odd.re) <<< doubled);
    result.im = SUM_W'(even.im) - (SUM_W'(odd.im) <<< doubled);
    return result;
  endfunction

  function automatic prod_t scale_k(sum_t value, logic [16:0] k);
    prod_t result;
    result.re = PROD_W'(value.re) * PROD_W'(signed'({1'b0, k}));
    result.im = PROD_W'(value.im) * PROD_W'(signed'({1'b0, k}));
    return result;
  endfunction

  function automatic fgr_cplx_t round_c(prod_t value, logic [5:0] shift);
    return '{re: round_sat16(value.re, shift), im: round_sat16(value.im, shift)};
  endfunction

  function automatic fgr_cplx_t round_unit_c(sum_t value, logic [4:0] shift);
    return '{re: round_sat16_unit(value.re, shift), im: round_sat16_unit(value.im, shift)};
  endfunction

  function automatic logic signed [15:0] sat_ratio(logic signed [DIV_Q_W-1:0] value);
    if (value > 32767) begin
      return 16'sd32767;
    end else if (value < -32767) begin
      return -16'sd32767;
    end
    return 16'(value);
  endfunction

  // STATE
  state_e                               state_r;
  logic                                 epoch_r;  // toggles per burst, tags work in flight
  logic                                 plan_pend_r;
  logic   [    SLOT_W-1:0]              plan_slot_r;
  logic   [  NTRAIN_W-1:0]              plan_ntrain_r;
  logic   [    SLOT_W-1:0]              slot_r;
  logic   [  NTRAIN_W-1:0]              ntrain_r;
  logic   [           3:0][ANGLE_W-1:0] tph_r;
  logic   [NUM_CHAINS-1:0]              seen_last_r;
  logic   [NUM_CHAINS-1:0][  EXP_W-1:0] e0_r;
  logic   [NUM_CHAINS-1:0][  EXP_W-1:0] emax_r;
  logic   [NUM_CHAINS-1:0][        3:0] shift_r;
  logic                                 img_off_r;
  logic   [           5:0]              inflight_r;
  logic                                 armed_r;
  logic   [     ENTRY_W:0]              entry_r;
  logic   [   CHAIN_W-1:0]              chain_r;
  logic                                 miss_pend_r;
  logic   [           7:0]              missed_r;  // training symbols lost while busy

  logic   [NUM_CHAINS-1:0]              mask;
  logic   [   CHAIN_W-1:0]              first_chain;
  logic   [   CHAIN_W-1:0]              last_chain;
  logic   [    TONE_W-1:0]              half_n;
  logic                                 flush_hit;
  logic                                 hold_idle;
  logic                                 burst_start;
  logic   [NUM_CHAINS-1:0][        3:0] shift_now;

  always_comb begin
    mask = i_cfg.chain_mask[NUM_CHAINS-1:0];
    first_chain = '0;
    last_chain = '0;
    for (int c = NUM_CHAINS - 1; c >= 0; c--) begin
      if (mask[c]) begin
        first_chain = CHAIN_W'(c);
      end
    end
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (mask[c]) begin
        last_chain = CHAIN_W'(c);
      end
    end
  end

  assign half_n = TONE_W'(1) << (i_cfg.fft_log2 - 4'd1);
  assign flush_hit = i_flush[slot_r];
  assign burst_start = (state_r == ST_IDLE) && plan_pend_r && !i_plan_vld && !miss_pend_r &&
      hold_idle;

  // A chain's exponents are final once the first tone of its last symbol is in.
  always_comb begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      shift_now[c] = ((6'(signed'(emax_r[c])) - 6'(signed'(e0_r[c]))) > 6'sd15) ? 4'd15 :
          4'(emax_r[c] - e0_r[c]);
    end
  end

  // PHASE HOLD
  // A training tone whose symbol phase is not yet written waits here, and the queue then
  // passes tones in order, one per clock, as soon as the head's phase is known. When the
  // queue would overflow, or its head has waited HOLD_WAIT_MAX clocks, the head's symbol
  // is released with the phase it has, so that a missing phase cannot stall the burst.
  logic      [        3:0] tph_seen_r;  // phase written since the plan
  logic      [        3:0] tph_free_r;  // released without its phase
  logic      [        3:0] tph_known;
  logic                    in_take;
  logic                    in_direct;
  logic                    hold_push;
  logic                    hold_pop;
  logic                    hold_full;
  logic                    hold_empty;
  logic      [HOLD_CW-1:0] hold_count;
  logic      [ HOLD_W-1:0] hold_rdata;
  fgr_tone_t               hold_head;
  logic      [        1:0] head_idx;
  logic                    head_known;
  logic                    hold_release;
  logic      [        7:0] hold_wait_r;
  logic      [       15:0] late_tones_r;  // tones accumulated before their phase
  logic                    late_r;
  logic                    tn_vld;
  fgr_tone_t               tn;

  always_comb begin
    tph_known = tph_seen_r | tph_free_r;
    if (i_tph_vld) begin
      tph_known[i_tph_idx[1:0]] = 1'b1;
    end
  end

  assign in_take = (state_r == ST_ACC) && i_tone_vld && i_tone.tag.train &&
      (i_tone.tag.slot == slot_r) && (i_tone.tag.idx < NSYM_W'(ntrain_r)) &&
      !i_tone.tag.drop && (32'(i_tone.chain) < NUM_CHAINS) && mask[i_tone.chain];
  assign in_direct = (hold_count == '0) && tph_known[i_tone.tag.idx[1:0]];
  assign hold_push = in_take && !in_direct;
  assign hold_idle = (hold_count == '0);

  assign hold_head = fgr_tone_t'(hold_rdata);
  assign head_idx = hold_head.tag.idx[1:0];
  assign head_known = tph_known[head_idx];
  assign hold_release = (state_r == ST_ACC) && !hold_empty && !head_known &&
      ((hold_full && hold_push) || (hold_wait_r == HOLD_WAIT_MAX));
  assign hold_pop = !hold_empty && ((state_r != ST_ACC) || head_known || hold_release);

  assign tn_vld = (state_r == ST_ACC) && (hold_pop || (in_take && in_direct));
  assign tn = hold_pop ? hold_head : i_tone;

  fgr_fifo #(
      .WIDTH(HOLD_W),
      .DEPTH(HOLD_DEPTH)
  ) u_hold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (hold_push),
      .i_wdata(HOLD_W'(i_tone)),
      .i_pop  (hold_pop),
      .o_rdata(hold_rdata),
      .o_full (hold_full),
      .o_empty(hold_empty),
      .o_count(hold_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tph_seen_r <= 4'b0001;
      tph_free_r <= '0;
      hold_wait_r <= '0;
      late_tones_r <= '0;
      late_r <= 1'b0;
    end else begin
      if (i_plan_vld) begin
        tph_seen_r <= 4'b0001;
        tph_free_r <= '0;
      end else begin
        if (i_tph_vld) begin
          tph_seen_r[i_tph_idx[1:0]] <= 1'b1;
        end
        if (hold_release) begin
          tph_free_r[head_idx] <= 1'b1;
        end
      end

      if (hold_pop || hold_idle) begin
        hold_wait_r <= '0;
      end else if (hold_wait_r != HOLD_WAIT_MAX) begin
        hold_wait_r <= hold_wait_r + 1'b1;
      end

      if (burst_start) begin
        late_r <= 1'b0;
      end else if (tn_vld && hold_pop && !tph_seen_r[head_idx] &&
                   !(i_tph_vld && i_tph_idx[1:0] == head_idx)) begin
        late_r <= 1'b1;
        late_tones_r <= (late_tones_r == 16'hFFFF) ? late_tones_r : late_tones_r + 1'b1;
      end
    end
  end

  // TONE ACCEPT
  logic                      accept;
  logic        [        1:0] tidx;
  logic signed [        5:0] exp_diff;
  logic signed [        4:0] dlim;
  logic        [CHAIN_W-1:0] tchain;
  logic signed [  EXP_W-1:0] texp_in;
  logic                      last_sym;

  assign tchain = tn.chain;
  assign tidx = tn.tag.idx[1:0];
  assign texp_in = tn.tag.exp[tchain];
  assign accept = tn_vld;
  assign last_sym = (tn.tag.idx == NSYM_W'(ntrain_r - 3'd1));
  assign o_tm_addr = tn.tone;

  always_comb begin
    exp_diff = (tidx == 2'd0) ? 6'sd0 : 6'(texp_in) - 6'(signed'(e0_r[tchain]));
    if (exp_diff > 6'sd3) begin
      dlim = 5'sd3;
    end else if (exp_diff < -6'sd15) begin
      dlim = -5'sd15;
    end else begin
      dlim = 5'(exp_diff);
    end
  end

  // PAIR COMPLETION
  // One bit per pair index marks a pair whose first non-null tone of the last symbol
  // has passed. The tone that finds its bit set completes the pair, whatever the order.
  logic [  HALF-1:0] pair_seen_r;
  logic              pair_tone;
  logic              pair_second;
  logic              chain_end;
  logic [TONE_W-1:0] pair_k;
  logic [PAIR_W-1:0] pair_index;

  assign pair_k = (tn.tone < half_n) ? tn.tone : TONE_W'((half_n << 1) - tn.tone);
  assign pair_index = PAIR_W'(pair_k);
  assign pair_tone = accept && last_sym && (i_tm.kind != TONE_NULL) && (tn.tone != '0) &&
      (tn.tone != half_n);
  assign pair_second = pair_tone && pair_seen_r[pair_index];
  assign chain_end = accept && last_sym && tn.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_seen_r <= '0;
    end else if (burst_start || chain_end) begin
      pair_seen_r <= '0;
    end else if (pair_tone) begin
      pair_seen_r[pair_index] <= !pair_seen_r[pair_index];
    end
  end

  // STAGE 0
  logic                      s0_vld;
  logic        [CHAIN_W-1:0] s0_chain;
  logic        [ TONE_W-1:0] s0_tone;
  logic        [        1:0] s0_idx;
  logic signed [        4:0] s0_d;
  fgr_uv_e                   s0_code;
  logic                      s0_null;
  logic                      s0_pair;
  logic                      s0_end;
  logic                      s0_epoch;
  fgr_cplx_t                 s0_y;
  logic signed [ANGLE_W-1:0] s0_phase;
  logic signed [ANGLE_W-1:0] phase_sel;

  assign phase_sel = (i_tph_vld && (i_tph_idx[1:0] == tidx)) ? i_tph : tph_r[tidx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_vld <= 1'b0;
      s0_chain <= '0;
      s0_tone <= '0;
      s0_idx <= '0;
      s0_d <= '0;
      s0_code <= UV_P1;
      s0_null <= 1'b0;
      s0_pair <= 1'b0;
      s0_end <= 1'b0;
      s0_epoch <= 1'b0;
      s0_y <= '0;
      s0_phase <= '0;
    end else begin
      s0_vld <= accept;
      s0_chain <= tchain;
      s0_tone <= tn.tone;
      s0_idx <= tidx;
      s0_d <= dlim;
      s0_code <= i_tm.ltf;
      s0_null <= (i_tm.kind == TONE_NULL);
      s0_pair <= pair_second;
      s0_end <= chain_end;
      s0_epoch <= epoch_r;
      s0_y <= tn.y;
      s0_phase <= phase_sel;
    end
  end

  // NOISE POWER
  logic                                     p1_vld;
  logic                                     p1_end;
  logic                                     p1_epoch;
  logic        [   CHAIN_W-1:0]             p1_chain;
  logic signed [           4:0]             p1_d;
  logic        [     POW_W-1:0]             p1_pow;
  logic        [NUM_CHAINS-1:0][NACC_W-1:0] nacc_r;
  logic        [NUM_CHAINS-1:0][ CNT_W-1:0] ncnt_r;
  logic        [    NACC_W-1:0]             p_aligned;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_vld <= 1'b0;
      p1_end <= 1'b0;
      p1_epoch <= 1'b0;
      p1_chain <= '0;
      p1_d <= '0;
      p1_pow <= '0;
    end else begin
      p1_vld <= s0_vld && s0_null;
      p1_end <= s0_vld && s0_end;
      p1_epoch <= s0_epoch;
      p1_chain <= s0_chain;
      p1_d <= s0_d;
      p1_pow <= POW_W'(32'(s0_y.re) * 32'(s0_y.re)) + POW_W'(32'(s0_y.im) * 32'(s0_y.im));
    end
  end

  assign p_aligned = (p1_d >= 0) ? NACC_W'(p1_pow) << (2 * p1_d) : NACC_W'(p1_pow) >> (-2 * p1_d);

  // ROTATION
  logic        [  CTAG_W-1:0] rot_tag_in;
  logic                       rot_vld;
  logic signed [CORDIC_W-1:0] rot_x;
  logic signed [CORDIC_W-1:0] rot_y;
  logic signed [ ANGLE_W-1:0] rot_z_unused;
  logic        [  CTAG_W-1:0] rot_tag;

  assign rot_tag_in = {s0_chain, s0_tone, s0_idx, s0_d, s0_code, s0_pair, s0_end, s0_epoch};

  fgr_cordic #(
      .DATA_W (CORDIC_W),
      .ANGLE_W(ANGLE_W),
      .ITER   (14),
      .TAG_W  (CTAG_W)
  ) u_rot (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_vld   (s0_vld),
      .i_vector(1'b0),
      .i_x     (CORDIC_W'(s0_y.re)),
      .i_y     (CORDIC_W'(s0_y.im)),
      .i_z     (-s0_phase),
      .i_tag   (rot_tag_in),
      .o_vld   (rot_vld),
      .o_x     (rot_x),
      .o_y     (rot_y),
      .o_z     (rot_z_unused),
      .o_tag   (rot_tag)
  );

  // ACCUMULATOR READ
  logic        [CHAIN_W-1:0] rt_chain;
  logic        [ TONE_W-1:0] rt_tone;
  logic        [        1:0] rt_idx;
  logic signed [        4:0] rt_d;
  fgr_uv_e                   rt_code;
  logic                      rt_pair;
  logic                      rt_end;
  logic                      rt_epoch;
  logic                      rt_high;
  logic        [ TONE_W-1:0] rt_offset;
  logic        [BANK_AW-1:0] rt_addr;
  logic        [BANK_AW-1:0] rt_mirror_addr;
  acc_t                      rt_term;

  assign {rt_chain, rt_tone, rt_idx, rt_d, rt_code, rt_pair, rt_end, rt_epoch} = rot_tag;
  assign rt_high = (rt_tone >= half_n);
  assign rt_offset = rt_high ? TONE_W'(rt_tone - half_n) : rt_tone;
  assign rt_addr = BANK_AW'(32'(rt_chain) * HALF + 32'(rt_offset));
  assign rt_mirror_addr = BANK_AW'(32'(rt_chain) * HALF + 32'(TONE_W'(half_n - rt_offset)));

  always_comb begin
    if (rt_d >= 0) begin
      rt_term.re = ACC_W'(rot_x) <<< rt_d;
      rt_term.im = ACC_W'(rot_y) <<< rt_d;
    end else begin
      rt_term.re = ACC_W'(rot_x) >>> (-rt_d);
      rt_term.im = ACC_W'(rot_y) >>> (-rt_d);
    end
  end

  logic                  wr_vld;
  logic                  wr_high;
  logic    [BANK_AW-1:0] wr_addr;
  logic    [CHAIN_W-1:0] wr_chain;
  logic    [        1:0] wr_idx;
  fgr_uv_e               wr_code;
  logic                  wr_pair;
  logic                  wr_end;
  logic                  wr_epoch;
  acc_t                  wr_term;
  word_t                 wr_old;
  word_t                 wr_word;
  logic                  mirror_hit;
  logic                  wr_bypass;
  word_t                 wr_bypass_word;

  // The mirror may be written in the clock it is read, when the two tones of a pair
  // are adjacent in the stream. The macros have no collision logic, so the read is
  // suppressed and the word being written is forwarded instead.
  assign mirror_hit = rot_vld && rt_pair && wr_vld && (wr_high != rt_high) &&
      (wr_addr == rt_mirror_addr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_vld <= 1'b0;
      wr_high <= 1'b0;
      wr_addr <= '0;
      wr_chain <= '0;
      wr_idx <= '0;
      wr_code <= UV_P1;
      wr_pair <= 1'b0;
      wr_end <= 1'b0;
      wr_epoch <= 1'b0;
      wr_term <= '0;
      wr_bypass <= 1'b0;
      wr_bypass_word <= '0;
    end else begin
      wr_vld <= rot_vld;
      wr_high <= rt_high;
      wr_addr <= rt_addr;
      wr_chain <= rt_chain;
      wr_idx <= rt_idx;
      wr_code <= rt_code;
      wr_pair <= rot_vld && rt_pair;
      wr_end <= rot_vld && rt_end;
      wr_epoch <= rt_epoch;
      wr_term <= rt_term;
      wr_bypass <= mirror_hit;
      wr_bypass_word <= wr_word;
    end
  end

  // ACCUMULATOR UPDATE
  always_comb begin
    wr_word.code = wr_code;
    wr_word.even = wr_old.even;
    wr_word.odd  = wr_old.odd;
    case (wr_idx)
      2'd0: begin
        wr_word.even = wr_term;
        wr_word.odd  = '0;
      end
      2'd1: wr_word.odd = wr_term;
      2'd2: begin
        wr_word.even.re = wr_old.even.re + wr_term.re;
        wr_word.even.im = wr_old.even.im + wr_term.im;
      end
      default: begin
        wr_word.odd.re = wr_old.odd.re + wr_term.re;
        wr_word.odd.im = wr_old.odd.im + wr_term.im;
      end
    endcase
  end

  // TONE BANKS
  logic                rd_en_lo;
  logic                rd_en_hi;
  logic  [BANK_AW-1:0] rd_addr_lo;
  logic  [BANK_AW-1:0] rd_addr_hi;
  word_t               rd_lo;
  word_t               rd_hi;
  logic  [BANK_AW-1:0] out_addr_lo;
  logic  [BANK_AW-1:0] out_addr_hi;
  logic                out_issue;
  logic                mirror_rd;

  assign mirror_rd = rot_vld && rt_pair && !mirror_hit;
  assign rd_en_lo = (rot_vld && !rt_high) || (mirror_rd && rt_high) || out_issue;
  assign rd_en_hi = (rot_vld && rt_high) || (mirror_rd && !rt_high) || out_issue;
  assign rd_addr_lo = out_issue ? out_addr_lo : rt_high ? rt_mirror_addr : rt_addr;
  assign rd_addr_hi = out_issue ? out_addr_hi : rt_high ? rt_addr : rt_mirror_addr;
  assign wr_old = wr_high ? rd_hi : rd_lo;

  word_t bank_lo_unused;
  word_t bank_hi_unused;

  fgr_ram_2p #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(WORD_W)
  ) u_bank_lo (
      .i_clk    (i_clk),
      .i_a_en   (rd_en_lo),
      .i_a_we   (1'b0),
      .i_a_addr (rd_addr_lo),
      .i_a_wdata('0),
      .o_a_rdata(rd_lo),
      .i_b_en   (wr_vld && !wr_high),
      .i_b_we   (1'b1),
      .i_b_addr (wr_addr),
      .i_b_wdata(wr_word),
      .o_b_rdata(bank_lo_unused)
  );

  fgr_ram_2p #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(WORD_W)
  ) u_bank_hi (
      .i_clk    (i_clk),
      .i_a_en   (rd_en_hi),
      .i_a_we   (1'b0),
      .i_a_addr (rd_addr_hi),
      .i_a_wdata('0),
      .o_a_rdata(rd_hi),
      .i_b_en   (wr_vld && wr_high),
      .i_b_we   (1'b1),
      .i_b_addr (wr_addr),
      .i_b_wdata(wr_word),
      .o_b_rdata(bank_hi_unused)
  );

  // PAIR MOMENTS
  word_t       mirror_word;
  word_t       pair_lo;
  word_t       pair_hi;
  logic        ls_doubled;
  logic  [4:0] ls_shift;

  assign mirror_word = wr_bypass ? wr_bypass_word : wr_high ? rd_lo : rd_hi;
  assign pair_lo = wr_high ? mirror_word : wr_word;
  assign pair_hi = wr_high ? wr_word : mirror_word;
  assign ls_doubled = (ntrain_r == 3'd3);

  always_comb begin
    case (ntrain_r)
      3'd2:    ls_shift = 5'd1;
      3'd3:    ls_shift = 5'd2;
      3'd4:    ls_shift = 5'd2;
      default: ls_shift = 5'd0;
    endcase
  end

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
  logic signed [       33:0] m_num_re;
  logic signed [       33:0] m_num_im;
  logic        [       33:0] m_den;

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
      ma_vld <= wr_pair;
      ma_end <= wr_end;
      ma_epoch <= wr_epoch;
      ma_chain <= wr_chain;
      ma_sp_lo <= sum_p(pair_lo.even, pair_lo.odd, ls_doubled);
      ma_sq_lo <= sum_q(pair_lo.even, pair_lo.odd, ls_doubled);
      ma_sp_hi <= sum_p(pair_hi.even, pair_hi.odd, ls_doubled);
      ma_sq_hi <= sum_q(pair_hi.even, pair_hi.odd, ls_doubled);
      ma_code_lo <= pair_lo.code;
      ma_code_hi <= pair_hi.code;
      ma_shift <= ls_shift + 5'(shift_now[wr_chain]);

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
      m_num_re <= 34'(mc_a12.re * mc_a22.re) + 34'(mc_a12.im * mc_a22.im) +
          34'(mc_a21.re * mc_a11.re) + 34'(mc_a21.im * mc_a11.im);
      m_num_im <= 34'(mc_a12.im * mc_a22.re) - 34'(mc_a12.re * mc_a22.im) +
          34'(mc_a21.re * mc_a11.im) - 34'(mc_a21.im * mc_a11.re);
      m_den <= 34'(mc_a22.re * mc_a22.re) + 34'(mc_a22.im * mc_a22.im) +
          34'(mc_a11.re * mc_a11.re) + 34'(mc_a11.im * mc_a11.im);
    end
  end

  logic signed [RAT_W-1:0] rat_num_re_r[NUM_CHAINS];
  logic signed [RAT_W-1:0] rat_num_im_r[NUM_CHAINS];
  logic        [RAT_W-1:0] rat_den_r   [NUM_CHAINS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        rat_num_re_r[c] <= '0;
        rat_num_im_r[c] <= '0;
        rat_den_r[c] <= '0;
      end
    end else if (burst_start) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        rat_num_re_r[c] <= '0;
        rat_num_im_r[c] <= '0;
        rat_den_r[c] <= '0;
      end
    end else if (m_vld && m_epoch == epoch_r) begin
      rat_num_re_r[m_chain] <= rat_num_re_r[m_chain] + RAT_W'(m_num_re);
      rat_num_im_r[m_chain] <= rat_num_im_r[m_chain] + RAT_W'(m_num_im);
      rat_den_r[m_chain] <= rat_den_r[m_chain] + RAT_W'(m_den);
    end
  end

  // DIVIDER
  logic        [NUM_CHAINS-1:0] pend_noise_r;
  logic        [NUM_CHAINS-1:0] pend_re_r;
  logic        [NUM_CHAINS-1:0] pend_im_r;
  logic                         div_vld;
  div_kind_e                    div_kind;
  logic        [   CHAIN_W-1:0] div_chain;
  logic signed [ DIV_NUM_W-1:0] div_num;
  logic        [ DIV_DEN_W-1:0] div_den;
  logic        [    DTAG_W-1:0] div_tag;
  logic                         div_out_vld;
  logic signed [   DIV_Q_W-1:0] div_q;
  logic                         div_sat_unused;
  logic        [    DTAG_W-1:0] div_out_tag;
  logic                         div_back;
  div_kind_e                    div_out_kind;
  logic        [   CHAIN_W-1:0] div_out_chain;

  // lowest chain first, noise before the ratio
  always_comb begin
    div_vld   = 1'b0;
    div_kind  = DIV_NOISE;
    div_chain = '0;
    if (state_r == ST_ACC || state_r == ST_DRAIN || state_r == ST_FINISH) begin
      for (int c = NUM_CHAINS - 1; c >= 0; c--) begin
        if (pend_im_r[c]) begin
          div_vld   = 1'b1;
          div_kind  = DIV_IM;
          div_chain = CHAIN_W'(c);
        end
      end
      for (int c = NUM_CHAINS - 1; c >= 0; c--) begin
        if (pend_re_r[c]) begin
          div_vld   = 1'b1;
          div_kind  = DIV_RE;
          div_chain = CHAIN_W'(c);
        end
      end
      for (int c = NUM_CHAINS - 1; c >= 0; c--) begin
        if (pend_noise_r[c]) begin
          div_vld   = 1'b1;
          div_kind  = DIV_NOISE;
          div_chain = CHAIN_W'(c);
        end
      end
    end
  end

  always_comb begin
    case (div_kind)
      DIV_NOISE: begin
        div_num = DIV_NUM_W'(nacc_r[div_chain] >> (4 + 2 * shift_now[div_chain]));
        div_den = DIV_DEN_W'(ncnt_r[div_chain]) << 15;
      end
      DIV_RE: begin
        div_num = DIV_NUM_W'(rat_num_re_r[div_chain]);
        div_den = rat_den_r[div_chain];
      end
      default: begin
        div_num = DIV_NUM_W'(rat_num_im_r[div_chain]);
        div_den = rat_den_r[div_chain];
      end
    endcase
    div_tag = {epoch_r, div_kind, div_chain};
  end

  fgr_div #(
      .NUM_W(DIV_NUM_W),
      .DEN_W(DIV_DEN_W),
      .Q_W  (DIV_Q_W),
      .FRAC (15),
      .TAG_W(DTAG_W)
  ) u_div (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_vld    (div_vld),
      .i_num    (div_num),
      .i_den    (div_den),
      .i_den_min(DIV_DEN_W'(1)),
      .i_tag    (div_tag),
      .o_vld    (div_out_vld),
      .o_q      (div_q),
      .o_sat    (div_sat_unused),
      .o_tag    (div_out_tag)
  );

  assign div_back = div_out_vld && (div_out_tag[DTAG_W-1] == epoch_r);
  assign div_out_kind = div_kind_e'(div_out_tag[DTAG_W-2-:2]);
  assign div_out_chain = div_out_tag[CHAIN_W-1:0];

  // QUOTIENTS
  logic      [NUM_CHAINS-1:0]       got_noise_r;
  logic      [NUM_CHAINS-1:0]       got_re_r;
  logic      [NUM_CHAINS-1:0]       got_im_r;
  logic      [NUM_CHAINS-1:0][15:0] noise_q_r;
  fgr_cplx_t [NUM_CHAINS-1:0]       ratio_q_r;
  logic      [NUM_CHAINS-1:0]       got_noise_nxt;
  logic      [NUM_CHAINS-1:0]       got_re_nxt;
  logic      [NUM_CHAINS-1:0]       got_im_nxt;
  logic      [NUM_CHAINS-1:0][15:0] noise_q_nxt;
  fgr_cplx_t [NUM_CHAINS-1:0]       ratio_q_nxt;
  logic                             quotients_done;

  always_comb begin
    got_noise_nxt = got_noise_r;
    got_re_nxt = got_re_r;
    got_im_nxt = got_im_r;
    noise_q_nxt = noise_q_r;
    ratio_q_nxt = ratio_q_r;
    if (div_back) begin
      case (div_out_kind)
        DIV_NOISE: begin
          got_noise_nxt[div_out_chain] = 1'b1;
          noise_q_nxt[div_out_chain]   = (div_q < 17'sd1) ? 16'd1 : 16'(div_q);
        end
        DIV_RE: begin
          got_re_nxt[div_out_chain] = 1'b1;
          ratio_q_nxt[div_out_chain].re = sat_ratio(div_q);
        end
        default: begin
          got_im_nxt[div_out_chain] = 1'b1;
          ratio_q_nxt[div_out_chain].im = sat_ratio(div_q);
        end
      endcase
    end
  end

  assign quotients_done = ((got_noise_nxt & got_re_nxt & got_im_nxt & mask) == mask);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_noise_r <= '0;
      pend_re_r <= '0;
      pend_im_r <= '0;
      got_noise_r <= '0;
      got_re_r <= '0;
      got_im_r <= '0;
      noise_q_r <= '0;
      ratio_q_r <= '0;
    end else if (burst_start) begin
      pend_noise_r <= '0;
      pend_re_r <= '0;
      pend_im_r <= '0;
      got_noise_r <= '0;
      got_re_r <= '0;
      got_im_r <= '0;
    end else begin
      got_noise_r <= got_noise_nxt;
      got_re_r <= got_re_nxt;
      got_im_r <= got_im_nxt;
      noise_q_r <= noise_q_nxt;
      ratio_q_r <= ratio_q_nxt;
      if (div_vld && div_kind == DIV_NOISE) begin
        pend_noise_r[div_chain] <= 1'b0;
      end
      if (div_vld && div_kind == DIV_RE) begin
        pend_re_r[div_chain] <= 1'b0;
      end
      if (div_vld && div_kind == DIV_IM) begin
        pend_im_r[div_chain] <= 1'b0;
      end
      // a chain's noise sum is final with its last tone's power, its moments with
      // the last pair behind that tone
      if (p1_end && p1_epoch == epoch_r) begin
        pend_noise_r[p1_chain] <= 1'b1;
      end
      if (m_end && m_epoch == epoch_r) begin
        pend_re_r[m_chain] <= 1'b1;
        pend_im_r[m_chain] <= 1'b1;
      end
    end
  end

  // READ-OUT ISSUE
  logic               last_beat;
  logic               entry_done;
  logic               stream_go;
  logic [CHAIN_W-1:0] next_chain;

  assign o_sc_addr = entry_r[ENTRY_W-1:0];
  assign stream_go = (state_r == ST_WAIT) && armed_r && i_eq_ready && !flush_hit &&
      (i_sc_count != '0);
  assign out_issue = (state_r == ST_STREAM) || stream_go;
  assign entry_done = (chain_r == last_chain);
  assign last_beat = out_issue && entry_done && (entry_r + 1'b1 == i_sc_count);

  always_comb begin
    next_chain = chain_r;
    for (int c = NUM_CHAINS - 1; c >= 0; c--) begin
      if (mask[c] && CHAIN_W'(c) > chain_r) begin
        next_chain = CHAIN_W'(c);
      end
    end
  end

  always_comb begin
    out_addr_lo = BANK_AW'(32'(chain_r) * HALF);
    out_addr_hi = BANK_AW'(32'(chain_r) * HALF);
    if (i_sc.kind == ENT_PAIR || i_sc.kind == ENT_DC) begin
      out_addr_lo = BANK_AW'(32'(chain_r) * HALF + 32'(i_sc.k));
    end
    if (i_sc.kind == ENT_PAIR) begin
      out_addr_hi = BANK_AW'(32'(chain_r) * HALF + 32'(half_n - i_sc.k));
    end
  end

  // READ-OUT PIPELINE
  typedef struct packed {
    logic               vld;
    logic               last;
    logic [ENTRY_W-1:0] entry;
    logic [CHAIN_W-1:0] chain;
    fgr_entry_e         kind;
    fgr_tone_e          kind_lo;
    fgr_tone_e          kind_hi;
  } rctl_t;

  rctl_t            r1_ctl;
  rctl_t            r2_ctl;
  rctl_t            r3_ctl;
  rctl_t            r4_ctl;
  sum_t             r2_sp_lo;
  sum_t             r2_sq_lo;
  sum_t             r2_sp_hi;
  sum_t             r2_sq_hi;
  fgr_uv_e          r2_code_lo;
  fgr_uv_e          r2_code_hi;
  logic      [16:0] r2_k;
  logic      [ 5:0] r2_shift;
  prod_t            r3_pp_lo;
  prod_t            r3_pq_lo;
  prod_t            r3_pp_hi;
  prod_t            r3_pq_hi;
  fgr_uv_e          r3_code_lo;
  fgr_uv_e          r3_code_hi;
  logic      [ 5:0] r3_shift;
  fgr_cplx_t        r4_pk;
  fgr_cplx_t        r4_qk;
  fgr_cplx_t        r4_ph;
  fgr_cplx_t        r4_qh;
  fgr_uv_e          r4_code_lo;
  fgr_uv_e          r4_code_hi;

  logic             r1_wanted;
  logic             r1_c2;
  logic      [ 5:0] r1_s;

  always_comb begin
    r1_wanted = img_off_r || (r1_ctl.kind != ENT_PAIR);
    r1_c2 = !r1_wanted && (ntrain_r == 3'd3);
    case (ntrain_r)
      3'd2:    r1_s = 6'd1;
      3'd3:    r1_s = r1_wanted ? 6'd0 : 6'd2;
      3'd4:    r1_s = 6'd2;
      default: r1_s = 6'd0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_ctl <= '0;
      r2_ctl <= '0;
      r3_ctl <= '0;
      r4_ctl <= '0;
      r2_sp_lo <= '0;
      r2_sq_lo <= '0;
      r2_sp_hi <= '0;
      r2_sq_hi <= '0;
      r2_code_lo <= UV_P1;
      r2_code_hi <= UV_P1;
      r2_k <= '0;
      r2_shift <= '0;
      r3_pp_lo <= '0;
      r3_pq_lo <= '0;
      r3_pp_hi <= '0;
      r3_pq_hi <= '0;
      r3_code_lo <= UV_P1;
      r3_code_hi <= UV_P1;
      r3_shift <= '0;
      r4_pk <= '0;
      r4_qk <= '0;
      r4_ph <= '0;
      r4_qh <= '0;
      r4_code_lo <= UV_P1;
      r4_code_hi <= UV_P1;
    end else begin
      r1_ctl <= '{
          vld: out_issue,
          last: last_beat,
          entry: entry_r[ENTRY_W-1:0],
          chain: chain_r,
          kind: i_sc.kind,
          kind_lo: i_sc.kind_lo,
          kind_hi: i_sc.kind_hi
      };

      r2_ctl <= r1_ctl;
      r2_sp_lo <= sum_p(rd_lo.even, rd_lo.odd, r1_c2);
      r2_sq_lo <= sum_q(rd_lo.even, rd_lo.odd, r1_c2);
      r2_sp_hi <= sum_p(rd_hi.even, rd_hi.odd, r1_c2);
      r2_sq_hi <= sum_q(rd_hi.even, rd_hi.odd, r1_c2);
      r2_code_lo <= rd_lo.code;
      r2_code_hi <= rd_hi.code;
      r2_k <= (r1_wanted && ntrain_r == 3'd3) ? K_THIRD : K_ONE;
      r2_shift <= 6'd16 + r1_s + 6'(shift_r[r1_ctl.chain]);

      r3_ctl <= r2_ctl;
      r3_pp_lo <= scale_k(r2_sp_lo, r2_k);
      r3_pq_lo <= scale_k(r2_sq_lo, r2_k);
      r3_pp_hi <= scale_k(r2_sp_hi, r2_k);
      r3_pq_hi <= scale_k(r2_sq_hi, r2_k);
      r3_code_lo <= r2_code_lo;
      r3_code_hi <= r2_code_hi;
      r3_shift <= r2_shift;

      r4_ctl <= r3_ctl;
      r4_pk <= round_c(r3_pp_lo, r3_shift);
      r4_qk <= round_c(r3_pq_lo, r3_shift);
      r4_ph <= round_c(r3_pp_hi, r3_shift);
      r4_qh <= round_c(r3_pq_hi, r3_shift);
      r4_code_lo <= r3_code_lo;
      r4_code_hi <= r3_code_hi;
    end
  end

  // ESTIMATE BEAT
  fgr_est_t beat;

  always_comb begin
    beat = '0;
    beat.slot = slot_r;
    beat.entry = r4_ctl.entry;
    beat.chain = r4_ctl.chain;
    beat.last = r4_ctl.last;
    if (r4_ctl.kind == ENT_PAIR) begin
      if (r4_ctl.kind_lo != TONE_NULL) begin
        beat.a11 = unit_mul(r4_pk, unit_conj(r4_code_lo));
        if (!img_off_r) begin
          beat.a21 = conj16(unit_mul(r4_ph, r4_code_lo));
        end
      end
      if (r4_ctl.kind_hi != TONE_NULL) begin
        beat.a22 = conj16(unit_mul(r4_qh, unit_conj(r4_code_hi)));
        if (!img_off_r) begin
          beat.a12 = unit_mul(r4_qk, r4_code_hi);
        end
      end
    end else if (r4_ctl.kind == ENT_DC) begin
      beat.a11 = unit_mul(r4_pk, unit_conj(r4_code_lo));
    end else begin
      beat.a11 = unit_mul(r4_ph, unit_conj(r4_code_hi));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_est_vld <= 1'b0;
      o_est <= '0;
    end else begin
      o_est_vld <= r4_ctl.vld;
      o_est <= r4_ctl.vld ? beat : '0;
    end
  end

  // CONTROL
  logic                  train_end;
  logic                  miss_tone;
  logic [NUM_CHAINS-1:0] seen_nxt;

  assign miss_tone = i_tone_vld && i_tone.last && i_tone.tag.train && !i_tone.tag.drop &&
      plan_pend_r && (i_tone.tag.slot == plan_slot_r) && (state_r != ST_ACC);

  always_comb begin
    seen_nxt = seen_last_r;
    if (accept && tn.last && last_sym) begin
      seen_nxt[tchain] = 1'b1;
    end
  end

  assign train_end = (state_r == ST_ACC) && ((seen_nxt & mask) == mask);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      epoch_r <= 1'b0;
      plan_pend_r <= 1'b0;
      plan_slot_r <= '0;
      plan_ntrain_r <= 3'd1;
      slot_r <= '0;
      ntrain_r <= 3'd1;
      tph_r <= '0;
      seen_last_r <= '0;
      e0_r <= '0;
      emax_r <= '0;
      shift_r <= '0;
      img_off_r <= 1'b0;
      inflight_r <= '0;
      armed_r <= 1'b0;
      entry_r <= '0;
      chain_r <= '0;
      nacc_r <= '0;
      ncnt_r <= '0;
      miss_pend_r <= 1'b0;
      missed_r <= '0;
      o_noise_vld <= 1'b0;
      o_noise <= '0;
      o_texp <= '0;
      o_ratio <= '0;
      o_img_off <= 1'b0;
    end else begin
      o_noise_vld <= 1'b0;
      inflight_r  <= inflight_r + 6'(s0_vld) - 6'(wr_vld);

      // plan and phases
      if (i_plan_vld) begin
        plan_pend_r <= 1'b1;
        plan_slot_r <= i_plan.slot;
        plan_ntrain_r <= (i_plan.n_train == '0) ? 3'd1 :
                         (i_plan.n_train > 3'd4) ? 3'd4 : i_plan.n_train;
        tph_r <= '0;
      end
      if (i_tph_vld) begin
        tph_r[i_tph_idx[1:0]] <= i_tph;
      end

      // exponents and noise
      if (accept) begin
        if (tidx == 2'd0) begin
          e0_r[tchain]   <= texp_in;
          emax_r[tchain] <= texp_in;
        end else if (texp_in > signed'(emax_r[tchain])) begin
          emax_r[tchain] <= texp_in;
        end
      end
      if (p1_vld && p1_epoch == epoch_r) begin
        nacc_r[p1_chain] <= nacc_r[p1_chain] + p_aligned;
        ncnt_r[p1_chain] <= ncnt_r[p1_chain] + 1'b1;
      end

      // training lost while the previous estimate is still being sent
      if (i_plan_vld) begin
        miss_pend_r <= 1'b0;
      end else if (miss_tone) begin
        miss_pend_r <= 1'b1;
        missed_r <= (missed_r == 8'hFF) ? missed_r : missed_r + 1'b1;
      end

      case (state_r)
        ST_IDLE: begin
          if (plan_pend_r && !i_plan_vld && miss_pend_r) begin
            plan_pend_r <= 1'b0;
            miss_pend_r <= 1'b0;
          end else if (burst_start) begin
            state_r <= ST_ACC;
            epoch_r <= !epoch_r;
            plan_pend_r <= 1'b0;
            slot_r <= plan_slot_r;
            ntrain_r <= plan_ntrain_r;
            seen_last_r <= '0;
            nacc_r <= '0;
            ncnt_r <= '0;
          end
        end
        ST_ACC: begin
          seen_last_r <= seen_nxt;
          if (flush_hit) begin
            state_r <= ST_IDLE;
          end else if (train_end) begin
            state_r <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (flush_hit) begin
            state_r <= ST_IDLE;
          end else if (inflight_r == '0 && !s0_vld && !p1_vld) begin
            state_r <= ST_FINISH;
            img_off_r <= (ntrain_r == 3'd1) ||
                ((i_nco_inc[NCO_W-1] ? NCO_W'(-i_nco_inc) : NCO_W'(i_nco_inc)) >
                 NCO_W'(i_cfg.img_cfo_limit));
            shift_r <= shift_now;
          end
        end
        ST_FINISH: begin
          if (quotients_done) begin
            o_noise_vld <= 1'b1;
            o_img_off   <= img_off_r;
            for (int c = 0; c < NUM_CHAINS; c++) begin
              o_texp[c]  <= emax_r[c];
              o_noise[c] <= mask[c] ? noise_q_nxt[c] : 16'd1;
              o_ratio[c] <= (mask[c] && !img_off_r) ? ratio_q_nxt[c] : '0;
            end
            state_r <= ST_WAIT;
            armed_r <= 1'b0;
            entry_r <= '0;
            chain_r <= first_chain;
          end
        end
        ST_WAIT: begin
          armed_r <= 1'b1;
          if (flush_hit) begin
            state_r <= ST_IDLE;
          end else if (armed_r && i_eq_ready && i_sc_count == '0) begin
            state_r <= ST_IDLE;
          end else if (stream_go) begin
            state_r <= last_beat ? ST_IDLE : ST_STREAM;
            if (entry_done) begin
              chain_r <= first_chain;
              entry_r <= entry_r + 1'b1;
            end else begin
              chain_r <= next_chain;
            end
          end
        end
        ST_STREAM: begin
          if (last_beat) begin
            state_r <= ST_IDLE;
          end else if (entry_done) begin
            chain_r <= first_chain;
            entry_r <= entry_r + 1'b1;
          end else begin
            chain_r <= next_chain;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  logic unused_ok;
  assign unused_ok = ^{i_sc_pilots, rot_z_unused, div_sat_unused, i_cfg, i_plan, i_tph_idx, i_tm,
                       wr_old.code, bank_lo_unused, bank_hi_unused, missed_r, pair_k, late_tones_r,
                       late_r};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_beat_gapless :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_est_vld && !o_est.last |=> o_est_vld)
  else $error("fgr_est: gap inside the estimate stream");

  a_inflight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r < 6'd40)
  else $error("fgr_est: accumulation pipeline overfilled");

  a_mirror_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_pair && wr_epoch == epoch_r |-> (wr_idx == 2'(ntrain_r - 3'd1)))
  else $error("fgr_est: pair moment taken outside the last training symbol");

  a_noise_after_quotients :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_noise_vld |-> ((got_noise_r & got_re_r & got_im_r & mask) == mask))
  else $error("fgr_est: noise pulse before every quotient is back");

  a_hold_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (in_take && !hold_push) |-> hold_idle)
  else $error("fgr_est: training tone passed the phase hold queue");

  a_hold_head_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_full |-> !hold_empty)
  else $error("fgr_est: phase hold queue full without a readable head");

  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_est_vld, o_noise_vld, o_img_off}
  ))
  else $error("fgr_est: unknown control output");
`endif

endmodule
