// Training LS accumulation, noise variance and mirror-tone estimate read-out.
module fgr_est
  import fgr_pkg::*;
  import fgr_est_pkg::*;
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
    input  logic                                    i_nco_load,
    input  logic        [    SLOT_W-1:0]            i_nco_load_slot,
    input  logic signed [     NCO_W-1:0]            i_nco_inc,
    output logic        [    TONE_W-1:0]            o_tm_addr,
    input  fgr_tmap_t                               i_tm,
    output logic        [   ENTRY_W-1:0]            o_sc_addr,
    input  fgr_sched_t                              i_sc,
    input  logic                                    i_sc_lent,
    input  logic        [     ENTRY_W:0]            i_sc_count,
    input  logic        [     ENTRY_W:0]            i_sc_pilots,
    input  logic                                    i_eq_ready,
    output logic                                    o_est_vld,
    output fgr_est_t                                o_est,
    output logic                                    o_noise_vld,
    output logic        [MAX_CHAINS-1:0][     15:0] o_noise,
    output logic        [MAX_CHAINS-1:0][EXP_W-1:0] o_texp,
    output fgr_cplx_t   [MAX_CHAINS-1:0]            o_ratio,
    output logic                                    o_img_off,
    output logic                                    o_bnoise_vld,
    output logic        [    SLOT_W-1:0]            o_bnoise_slot,
    output logic        [MAX_CHAINS-1:0][     15:0] o_bnoise
);


  // SIZES
  localparam int HALF = 2 ** (FFT_LOG2_MAX - 1);
  localparam int PAIR_W = FFT_LOG2_MAX - 1;
  localparam int BANK_DEPTH = NUM_CHAINS * HALF;
  localparam int BANK_AW = $clog2(BANK_DEPTH);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_ACC,
    ST_DRAIN,
    ST_FINISH,
    ST_WAIT,
    ST_STREAM,
    ST_TAIL
  } state_e;

  // STATE
  state_e                             state_r;
  logic                               epoch_r;  // toggles per burst, tags work in flight
  logic                               plan_pend_r;
  logic   [    SLOT_W-1:0]            plan_slot_r;
  logic   [  NTRAIN_W-1:0]            plan_ntrain_r;
  logic   [    SLOT_W-1:0]            slot_r;
  logic   [  NTRAIN_W-1:0]            ntrain_r;
  logic   [NUM_CHAINS-1:0]            seen_last_r;
  logic   [NUM_CHAINS-1:0][      4:0] shift_r;  // sh(c) + x(c) of the read-out
  logic                               img_off_r;
  logic   [           5:0]            inflight_r;
  logic                               armed_r;
  logic   [     ENTRY_W:0]            entry_r;
  logic   [   CHAIN_W-1:0]            chain_r;
  logic                               miss_pend_r;
  logic   [           7:0]            missed_r;  // training symbols lost while busy
  logic                               frozen_r;  // first training tone of the burst taken
  logic   [NUM_CHAINS-1:0][      2:0] next_idx_r;  // training symbol each chain takes next

  logic   [NUM_CHAINS-1:0]            mask;
  logic   [   CHAIN_W-1:0]            first_chain;
  logic   [   CHAIN_W-1:0]            last_chain;
  logic   [    TONE_W-1:0]            half_n;
  logic                               flush_hit;
  logic                               flush_plan;
  logic                               acc_live;
  logic                               acc_empty;
  logic                               hold_idle;
  logic                               burst_start;
  logic   [NUM_CHAINS-1:0][      3:0] shift_now;
  logic   [NUM_CHAINS-1:0][EXP_W-1:0] emax;

  assign mask = i_cfg.chain_mask[NUM_CHAINS-1:0];
  assign first_chain = lowest_chain(MAX_CHAINS'(mask));
  assign last_chain = highest_chain(MAX_CHAINS'(mask));

  assign half_n = TONE_W'(1) << (i_cfg.fft_log2 - 4'd1);
  assign flush_hit = i_flush[slot_r];
  assign flush_plan = i_flush[plan_slot_r];
  assign acc_live = (state_r == ST_ACC) || (state_r == ST_DRAIN);

  // The next burst waits for the accumulation of a flushed one to leave the pipeline, so
  // that no step of it meets the new burst's weights, gains or tone banks.
  assign burst_start = (state_r == ST_IDLE) && plan_pend_r && !i_plan_vld && !flush_plan &&
      !miss_pend_r && hold_idle && acc_empty;

  // TONE INPUT
  // The tone map answers one clock after the address, so every tone waits here for its entry.
  logic      tone_vld_r;
  fgr_tone_t tone_r;

  assign o_tm_addr = i_tone.tone;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tone_vld_r <= 1'b0;
      tone_r     <= '0;
    end else begin
      tone_vld_r <= i_tone_vld;
      tone_r     <= i_tone;
    end
  end

  // PHASE HOLD
  logic                      in_take;
  logic                      tn_vld;
  fgr_tone_t                 tn;
  fgr_tmap_t                 tn_tm;
  logic signed [ANGLE_W-1:0] phase_sel;

  // A chain takes its training symbols in order from symbol 0, so the tones of a flushed
  // burst of the same slot that are still on their way cannot pass for the new burst's.
  assign in_take = (state_r == ST_ACC) && tone_vld_r && tone_r.tag.train &&
      (tone_r.tag.slot == slot_r) && (tone_r.tag.idx < NSYM_W'(ntrain_r)) &&
      !tone_r.tag.drop && (32'(tone_r.chain) < NUM_CHAINS) && mask[tone_r.chain] &&
      (tone_r.tag.idx == NSYM_W'(next_idx_r[tone_r.chain]));

  // BURST WEIGHTS
  logic                                weight_ready;
  logic                                weight_img_off;
  logic signed [     3:0][ANGLE_W-1:0] weight_a;
  logic signed [     3:0][ANGLE_W-1:0] weight_b;
  logic        [     3:0][ GAIN_W-1:0] weight_gain;
  logic        [GQ_W-1:0]              weight_gq;
  wdiv_req_t                           weight_div;
  logic                                weight_div_take;
  wdiv_rsp_t                           weight_div_back;

  fgr_est_weight u_weight (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_load     (i_nco_load),
      .i_load_slot(i_nco_load_slot),
      .i_nco_inc  (i_nco_inc),
      .i_start    (burst_start),
      .i_frozen   (frozen_r),
      .i_slot     (burst_start ? plan_slot_r : slot_r),
      .i_ntrain   (burst_start ? plan_ntrain_r : ntrain_r),
      .i_fft_log2 (i_cfg.fft_log2),
      .i_cp       (i_cfg.cp),
      .i_limit    (i_cfg.img_cfo_limit),
      .o_ready    (weight_ready),
      .o_img_off  (weight_img_off),
      .o_a        (weight_a),
      .o_b        (weight_b),
      .o_gain     (weight_gain),
      .o_gq       (weight_gq),
      .o_div      (weight_div),
      .i_div_take (weight_div_take),
      .i_div      (weight_div_back)
  );

  fgr_est_hold u_hold (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_active     (state_r == ST_ACC),
      .i_plan_vld   (i_plan_vld),
      .i_burst_start(burst_start),
      .i_take       (in_take),
      .i_ready      (weight_ready),
      .i_tone       (tone_r),
      .i_tm         (i_tm),
      .i_tph_vld    (i_tph_vld),
      .i_tph_idx    (i_tph_idx),
      .i_tph        (i_tph),
      .o_idle       (hold_idle),
      .o_tone_vld   (tn_vld),
      .o_tone       (tn),
      .o_tm         (tn_tm),
      .o_phase      (phase_sel)
  );

  // TONE ACCEPT
  logic                      accept;
  logic signed [        4:0] dlim;
  logic        [CHAIN_W-1:0] tchain;
  logic                      last_sym;
  logic                      pair_second;
  logic                      chain_end;
  logic        [ PAIR_W-1:0] pair_index;

  assign tchain = tn.chain;
  assign accept = tn_vld;

  fgr_est_track #(
      .NUM_CHAINS  (NUM_CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .PAIR_W      (PAIR_W)
  ) u_track (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_half_n     (half_n),
      .i_ntrain     (ntrain_r),
      .i_burst_start(burst_start),
      .i_accept     (accept),
      .i_tone       (tn),
      .o_last_sym   (last_sym),
      .o_d          (dlim),
      .o_shift      (shift_now),
      .o_emax       (emax),
      .o_pair_second(pair_second),
      .o_pair_index (pair_index),
      .o_chain_end  (chain_end)
  );

  // ACCUMULATION
  logic                                    s0_vld;
  logic                                    wr_vld;
  logic                                    out_issue;
  logic                                    bank_issue;
  logic        [BANK_AW-1:0]               out_addr_lo;
  logic        [BANK_AW-1:0]               out_addr_hi;
  word_t                                   rd_lo;
  word_t                                   rd_hi;
  logic                                    wr_pair;
  logic                                    wr_end;
  logic                                    wr_epoch;
  logic        [CHAIN_W-1:0]               wr_chain;
  logic        [ PAIR_W-1:0]               wr_index;
  word_t                                   pair_lo;
  word_t                                   pair_hi;
  logic                                    acc_wide_vld;
  wide_t                                   acc_wide_p;
  wide_t                                   acc_wide_q;
  logic        [ GAIN_W-1:0]               acc_wide_gain;
  logic signed [        3:0][WIDE_P_W-1:0] wide_prod;

  fgr_est_acc #(
      .NUM_CHAINS  (NUM_CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .BANK_AW     (BANK_AW),
      .PAIR_W      (PAIR_W)
  ) u_acc (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_half_n     (half_n),
      .i_ntrain     (ntrain_r),
      .i_epoch      (epoch_r),
      .i_live       (acc_live),
      .i_accept     (accept),
      .i_tone       (tn),
      .i_phase      (phase_sel),
      .i_d          (dlim),
      .i_tm         (tn_tm),
      .i_pair       (pair_second),
      .i_pair_index (pair_index),
      .i_end        (chain_end),
      .i_a          (weight_a),
      .i_b          (weight_b),
      .i_gain       (weight_gain),
      .o_wide_vld   (acc_wide_vld),
      .o_wide_p     (acc_wide_p),
      .o_wide_q     (acc_wide_q),
      .o_wide_gain  (acc_wide_gain),
      .i_wide_prod  (wide_prod),
      .i_out_issue  (bank_issue),
      .i_out_addr_lo(out_addr_lo),
      .i_out_addr_hi(out_addr_hi),
      .o_s0_vld     (s0_vld),
      .o_wr_vld     (wr_vld),
      .o_rd_lo      (rd_lo),
      .o_rd_hi      (rd_hi),
      .o_pair_vld   (wr_pair),
      .o_pair_end   (wr_end),
      .o_pair_epoch (wr_epoch),
      .o_pair_chain (wr_chain),
      .o_pair_index (wr_index),
      .o_pair_lo    (pair_lo),
      .o_pair_hi    (pair_hi)
  );

  assign acc_empty = (inflight_r == '0) && !s0_vld;

  // PAIR MOMENTS
  logic                                      m_end;
  logic        [   CHAIN_W-1:0]              m_chain;
  logic signed [NUM_CHAINS-1:0][RATIO_W-1:0] rat_num_re;
  logic signed [NUM_CHAINS-1:0][RATIO_W-1:0] rat_num_im;
  logic        [NUM_CHAINS-1:0][RATIO_W-1:0] rat_den;
  logic                                      share;
  fgr_cplx_t                                 share_rho;
  fgr_cplx_t                                 share_a11;
  fgr_cplx_t                                 share_a22;
  fgr_cplx_t                                 image_a12;
  fgr_cplx_t                                 image_a21;
  logic                                      pm_vld;
  logic        [   CHAIN_W-1:0]              pm_chain;
  logic        [    PAIR_W-1:0]              pm_index;
  logic signed [  MOMENT_W-1:0]              pm_num_re;
  logic signed [  MOMENT_W-1:0]              pm_num_im;
  logic        [  MOMENT_W-1:0]              pm_den;

  assign share = (state_r == ST_WAIT) || (state_r == ST_STREAM) || (state_r == ST_TAIL);
  logic                                     read_wide_vld;
  logic signed [         3:0][WIDE_X_W-1:0] read_wide_x;
  logic signed [WIDE_Y_W-1:0]               read_wide_y;

  fgr_est_moment #(
      .NUM_CHAINS(NUM_CHAINS),
      .PAIR_W    (PAIR_W)
  ) u_moment (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_burst_start(burst_start),
      .i_epoch      (epoch_r),
      .i_ntrain     (ntrain_r),
      .i_shift      (shift_now),
      .i_pair_vld   (wr_pair),
      .i_pair_end   (wr_end),
      .i_pair_epoch (wr_epoch),
      .i_pair_chain (wr_chain),
      .i_pair_index (wr_index),
      .i_pair_lo    (pair_lo),
      .i_pair_hi    (pair_hi),
      .i_share      (share),
      .i_rho        (share_rho),
      .i_a11        (share_a11),
      .i_a22        (share_a22),
      .i_acc_vld    (acc_wide_vld),
      .i_acc_p      (acc_wide_p),
      .i_acc_q      (acc_wide_q),
      .i_acc_gain   (acc_wide_gain),
      .i_read_vld   (read_wide_vld),
      .i_read_x     (read_wide_x),
      .i_read_y     (read_wide_y),
      .o_wide_prod  (wide_prod),
      .o_a12        (image_a12),
      .o_a21        (image_a21),
      .o_end_vld    (m_end),
      .o_end_chain  (m_chain),
      .o_pair_vld   (pm_vld),
      .o_pair_chain (pm_chain),
      .o_pair_index (pm_index),
      .o_pair_num_re(pm_num_re),
      .o_pair_num_im(pm_num_im),
      .o_pair_den   (pm_den),
      .o_num_re     (rat_num_re),
      .o_num_im     (rat_num_im),
      .o_den        (rat_den)
  );

  // SMOOTHING
  logic      smooth_ready;
  logic      rho_vld;
  fgr_cplx_t rho;
  read_ctl_t read_ctl;

  fgr_est_smooth #(
      .NUM_CHAINS  (NUM_CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_smooth (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_half_n     (half_n),
      .i_smooth     (i_cfg.smooth),
      .i_mask       (mask),
      .i_burst_start(burst_start),
      .i_skip       (ntrain_r == 3'd1),
      .i_pair_vld   (pm_vld),
      .i_pair_chain (pm_chain),
      .i_pair_index (pm_index),
      .i_num_re     (pm_num_re),
      .i_num_im     (pm_num_im),
      .i_den        (pm_den),
      .i_end_vld    (m_end),
      .i_end_chain  (m_chain),
      .i_req_vld    (read_ctl.vld),
      .i_req_pair   (read_ctl.kind == ENT_PAIR),
      .i_req_chain  (read_ctl.chain),
      .i_req_k      (read_ctl.k),
      .o_ready      (smooth_ready),
      .o_rho_vld    (rho_vld),
      .o_rho        (rho)
  );

  // NOISE AND QUOTIENTS
  logic                             trained;
  logic                             quotients_done;
  logic      [NUM_CHAINS-1:0][15:0] noise_q_nxt;
  logic      [NUM_CHAINS-1:0][ 1:0] noise_scale;
  fgr_cplx_t [NUM_CHAINS-1:0]       ratio_q_nxt;

  assign trained = (state_r == ST_DRAIN) && !flush_hit && (inflight_r == '0) && !s0_vld;

  fgr_est_stat #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_stat (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_mask        (mask),
      .i_epoch       (epoch_r),
      .i_burst_start (burst_start),
      .i_ratio_off   (ntrain_r == 3'd1),
      .i_start_slot  (plan_slot_r),
      .i_slot        (slot_r),
      .i_active      (state_r == ST_ACC || state_r == ST_DRAIN || state_r == ST_FINISH),
      .i_take        (in_take),
      .i_tone_vld    (tone_vld_r),
      .i_tone        (tone_r),
      .i_tm          (i_tm),
      .i_flush       (i_flush),
      .i_trained     (trained),
      .i_shift       (shift_now),
      .i_chain_end   (chain_end),
      .i_chain       (tchain),
      .i_moment_end  (m_end),
      .i_moment_chain(m_chain),
      .i_num_re      (rat_num_re),
      .i_num_im      (rat_num_im),
      .i_den         (rat_den),
      .i_taken       (o_noise_vld),
      .i_wdiv        (weight_div),
      .o_wdiv_take   (weight_div_take),
      .o_wdiv        (weight_div_back),
      .o_done        (quotients_done),
      .o_noise       (noise_q_nxt),
      .o_noise_scale (noise_scale),
      .o_ratio       (ratio_q_nxt),
      .o_bnoise_vld  (o_bnoise_vld),
      .o_bnoise_slot (o_bnoise_slot),
      .o_bnoise      (o_bnoise)
  );

  // READ-OUT ISSUE
  logic               last_beat;
  logic               entry_done;
  logic               stream_go;
  logic [CHAIN_W-1:0] next_chain;

  // eq lends its schedule port to this stream. The read is registered, so the port is given
  // the entry that the next clock issues.
  assign o_sc_addr = ENTRY_W'(entry_r + (ENTRY_W + 1)'(out_issue && entry_done));
  assign stream_go = (state_r == ST_WAIT) && armed_r && i_eq_ready && i_sc_lent && !flush_hit &&
      (i_sc_count != '0) && smooth_ready;
  assign out_issue = (state_r == ST_STREAM) || stream_go;
  assign entry_done = (chain_r == last_chain);
  assign last_beat = out_issue && entry_done && (entry_r + 1'b1 == i_sc_count);

  assign next_chain = chain_after(MAX_CHAINS'(mask), chain_r);

  // ESTIMATE BEATS
  logic out_busy;

  assign read_ctl = '{
          vld: out_issue,
          last: last_beat,
          entry: entry_r[ENTRY_W-1:0],
          chain: chain_r,
          k: i_sc.k,
          kind: i_sc.kind,
          kind_lo: i_sc.kind_lo,
          kind_hi: i_sc.kind_hi
      };

  fgr_est_out #(
      .NUM_CHAINS  (NUM_CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .BANK_AW     (BANK_AW)
  ) u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_half_n    (half_n),
      .i_img_off   (img_off_r),
      .i_ntrain    (ntrain_r),
      .i_shift     (shift_r),
      .i_gq        (weight_gq),
      .i_slot      (slot_r),
      .i_ctl       (read_ctl),
      .o_bank_issue(bank_issue),
      .o_addr_lo   (out_addr_lo),
      .o_addr_hi   (out_addr_hi),
      .i_rd_lo     (rd_lo),
      .i_rd_hi     (rd_hi),
      .o_wide_vld  (read_wide_vld),
      .o_wide_x    (read_wide_x),
      .o_wide_y    (read_wide_y),
      .i_wide_prod (wide_prod),
      .i_rho_vld   (rho_vld),
      .i_rho       (rho),
      .o_rho       (share_rho),
      .o_a11       (share_a11),
      .o_a22       (share_a22),
      .i_a12       (image_a12),
      .i_a21       (image_a21),
      .o_busy      (out_busy),
      .o_est_vld   (o_est_vld),
      .o_est       (o_est)
  );

  // CONTROL
  logic                  train_end;
  logic                  miss_tone;
  logic [NUM_CHAINS-1:0] seen_nxt;

  assign miss_tone = tone_vld_r && tone_r.last && tone_r.tag.train && !tone_r.tag.drop &&
      plan_pend_r && (tone_r.tag.slot == plan_slot_r) && (state_r != ST_ACC);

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
      seen_last_r <= '0;
      shift_r <= '0;
      next_idx_r <= '0;
      img_off_r <= 1'b0;
      inflight_r <= '0;
      armed_r <= 1'b0;
      entry_r <= '0;
      chain_r <= '0;
      miss_pend_r <= 1'b0;
      missed_r <= '0;
      frozen_r <= 1'b0;
      o_noise_vld <= 1'b0;
      o_noise <= '0;
      o_texp <= '0;
      o_ratio <= '0;
      o_img_off <= 1'b0;
    end else begin
      o_noise_vld <= 1'b0;
      inflight_r  <= inflight_r + 6'(s0_vld) - 6'(wr_vld);

      // plan
      if (i_plan_vld) begin
        plan_pend_r <= 1'b1;
        plan_slot_r <= i_plan.slot;
        plan_ntrain_r <= (i_plan.n_train == '0) ? 3'd1 :
                         (i_plan.n_train > 3'd4) ? 3'd4 : i_plan.n_train;
      end else if (flush_plan) begin
        plan_pend_r <= 1'b0;
      end

      if (burst_start) begin
        next_idx_r <= '0;
      end else if (in_take && tone_r.last) begin
        next_idx_r[tone_r.chain] <= 3'(tone_r.tag.idx) + 3'd1;
      end

      if (burst_start) begin
        frozen_r <= 1'b0;
      end else if (in_take) begin
        frozen_r <= 1'b1;
      end

      // training lost while the previous estimate is still being sent
      if (i_plan_vld || flush_plan) begin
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
          end else if (trained) begin
            state_r   <= ST_FINISH;
            img_off_r <= weight_img_off;
            for (int c = 0; c < NUM_CHAINS; c++) begin
              shift_r[c] <= 5'(shift_now[c]);
            end
          end
        end
        ST_FINISH: begin
          if (quotients_done) begin
            o_noise_vld <= 1'b1;
            o_img_off   <= img_off_r;
            for (int c = 0; c < NUM_CHAINS; c++) begin
              o_texp[c]  <= emax[c] + EXP_W'(noise_scale[c]);
              shift_r[c] <= shift_r[c] + 5'(noise_scale[c]);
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
            state_r <= last_beat ? ST_TAIL : ST_STREAM;
            if (entry_done) begin
              chain_r <= first_chain;
              entry_r <= entry_r + 1'b1;
            end else begin
              chain_r <= next_chain;
            end
          end
        end
        ST_TAIL: begin
          if (!out_busy) begin
            state_r <= ST_IDLE;
          end
        end
        ST_STREAM: begin
          if (last_beat) begin
            state_r <= ST_TAIL;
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
  assign unused_ok = ^{i_sc_pilots, i_cfg, i_plan, i_tm, missed_r, i_sc.mirror, i_sc.pilot_lo,
                       i_sc.pilot_hi};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_inflight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r < 6'd40)
  else $error("fgr_est: accumulation pipeline overfilled");

  a_schedule_lent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_issue |-> i_sc_lent)
  else $error("fgr_est: estimate beat issued while eq's walk holds the schedule port");

  a_schedule_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_issue |-> entry_r[ENTRY_W-1:0] == $past(
      o_sc_addr
  ))
  else $error("fgr_est: estimate beat issued with the entry of another index");

  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_est_vld, o_noise_vld, o_img_off}
  ))
  else $error("fgr_est: unknown control output");
`endif

endmodule
