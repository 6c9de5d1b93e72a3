// One burst slot: progress, outcome, measurements and status record of a burst in flight.
module fgr_ctl_slot
  import fgr_pkg::*;
  import fgr_regs_pkg::*;
#(
    parameter int                NUM_CHAINS = 4,
    parameter logic [SLOT_W-1:0] SLOT       = '0
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [MAX_CHAINS-1:0] i_chain_mask,
    input logic [           7:0] i_sat_limit,
    input logic [          15:0] i_watchdog,
    input logic                  i_tick,
    input logic [    SIDX_W-1:0] i_sample_cnt,
    input logic [      TONE_W:0] i_data_tones,

    // LIFE CYCLE
    input logic                i_start,
    input logic [         2:0] i_mod,
    input logic [NTRAIN_W-1:0] i_n_train,
    input logic [  NSYM_W-1:0] i_n_sym,
    input logic [   TAG_W-1:0] i_tag,
    input logic [  SIDX_W-1:0] i_window_end,  // last sample time of the descriptor's window
    input logic                i_tim_vld,
    input logic [  SIDX_W-1:0] i_tim,
    input logic                i_withdraw,
    input logic                i_release,
    input logic                i_handover,
    input logic                i_rec_done,

    // PROGRESS
    input  logic              i_win_vld,
    input  logic [SLOT_W-1:0] i_win_slot,
    input  logic              i_win_train,
    input  logic [       1:0] i_win_idx,
    input  logic              i_win_last,
    input  logic [SIDX_W-1:0] i_win_wend,
    input  logic              i_answer,
    input  logic              i_grant,
    input  logic              i_llr_vld,
    input  logic [SLOT_W-1:0] i_llr_slot,
    input  logic              i_llr_last,
    output logic              o_llr_take,

    // MEASUREMENTS
    input logic                               i_meas_noise,
    input logic                               i_bnoise_vld,
    input logic        [MAX_CHAINS-1:0][15:0] i_bnoise,
    input fgr_cplx_t   [MAX_CHAINS-1:0]       i_ratio,
    input logic                               i_img_off,
    input logic                               i_meas_cfo,
    input logic signed [     NCO_W-1:0]       i_cfo_inc,
    input logic                               i_meas_trim,
    input logic signed [     NCO_W-1:0]       i_trim,
    input logic                               i_meas_evm,
    input logic        [          15:0]       i_evm,
    input fgr_cplx_t   [NUM_CHAINS-1:0]       i_iq_w,

    // ENDING EVENTS
    input logic              i_flush,
    input logic              i_fw_abort,
    input logic              i_adc_ovr,
    input logic              i_buf_ovr,
    input logic              i_trunc,
    input logic [SIDX_W-1:0] i_trunc_at,
    input logic              i_lost,
    input logic [SIDX_W-1:0] i_lost_at,
    input logic              i_overflow,
    input logic [SIDX_W-1:0] i_overflow_at,
    input logic              i_gain_step,
    input logic              i_sat_vld,
    input logic [SIDX_W-1:0] i_sat_sidx,
    input logic              i_pre_sat_vld,
    input logic [       8:0] i_pre_sat_count,  // saturated beats from the timing point
    input logic [SIDX_W-1:0] i_pre_sat_at,

    // STATE
    output logic                          o_busy,
    output logic                          o_run,
    output logic                          o_ended,
    output logic                          o_done,
    output logic [SIDX_W-1:0]             o_cut,
    output logic                          o_last_seen,
    output logic [SIDX_W-1:0]             o_last_wend,
    output logic [       3:0][SIDX_W-1:0] o_wend_table,
    output logic                          o_hold,
    output logic                          o_freeze,
    output logic                          o_flush_req,
    output logic                          o_release,
    output logic [  TONE_W:0]             o_release_count,

    // RECORD
    output logic                                    o_rec_ready,
    output fgr_status_e                             o_rec_status,
    output logic        [REC_BEATS-1:0][AXIS_W-1:0] o_rec_beats
);

  localparam int WD_W = 20;
  localparam logic [SIDX_W-1:0] STEP_LAG = SIDX_W'(4);  // SAMPLE_CNT at a step to its sample
  localparam logic [SIDX_W-1:0] WIN_SETTLE = SIDX_W'(16);  // window end to its arrival, at most
  localparam logic [MAX_CHAINS-1:0] BUILD_CHAINS = MAX_CHAINS'((1 << NUM_CHAINS) - 1);

  typedef enum logic [1:0] {
    PH_FREE = 2'd0,
    PH_ACQ  = 2'd1,
    PH_RUN  = 2'd2
  } phase_e;

  // STATE
  phase_e                                   phase_r;
  logic                                     ended_r;
  logic                                     done_r;
  logic                                     forced_r;
  fgr_status_e                              status_r;
  fgr_cause_e                               cause_r;
  logic        [    SIDX_W-1:0]             sidx_r;
  logic        [           2:0]             mod_r;
  logic        [  NTRAIN_W-1:0]             n_train_r;
  logic        [    NSYM_W-1:0]             n_sym_r;
  logic        [     TAG_W-1:0]             tag_r;
  logic        [    SIDX_W-1:0]             window_end_r;
  logic        [    NSYM_W-1:0]             granted_r;
  logic        [    NSYM_W-1:0]             delivered_r;
  logic        [    NSYM_W-1:0]             windows_r;
  logic        [    NSYM_W-1:0]             answered_r;
  logic        [    NSYM_W-1:0]             cut_need_r;
  logic        [          31:0]             llr_bits_r;
  logic        [      TONE_W:0]             reserved_r;
  logic        [           3:0][SIDX_W-1:0] wend_r;
  logic                                     last_seen_r;
  logic        [    SIDX_W-1:0]             last_wend_r;
  logic        [    SIDX_W-1:0]             cut_r;
  logic                                     step_seen_r;
  logic        [    SIDX_W-1:0]             step_sidx_r;
  logic        [           8:0]             sat_count_r;
  logic                                     range_r;
  logic        [      WD_W-1:0]             watchdog_r;
  logic                                     evm_seen_r;
  logic        [          15:0]             evm_r;
  logic signed [     NCO_W-1:0]             cfo_r;
  logic        [MAX_CHAINS-1:0][      15:0] noise_r;
  logic                                     noise_seen_r;
  logic                                     noise_lapsed_r;  // watchdog gave up on the noise
  fgr_cplx_t   [MAX_CHAINS-1:0]             ratio_r;
  fgr_cplx_t   [MAX_CHAINS-1:0]             w_r;
  logic                                     img_off_r;

  // EVENT DECODE
  logic                                     my_win;
  logic                                     live;
  logic                                     progress;
  logic                                     wd_expired;
  logic                                     wd_noise_expired;
  logic                                     noise_take;
  logic                                     sat_hit;
  logic                                     pre_sat_hit;
  logic        [           8:0]             sat_base;
  logic                                     gain_hit;
  logic                                     early_step;
  logic        [    SIDX_W-1:0]             early_step_sidx;
  logic                                     early_gain_hit;
  logic                                     done_cond;
  logic                                     open_end;
  logic        [      WD_W-1:0]             wd_limit;
  logic        [           3:0]             bits;

  assign my_win     = i_win_vld && (i_win_slot == SLOT) && (phase_r == PH_RUN);
  assign live       = (phase_r == PH_RUN) && !forced_r;
  assign o_llr_take = i_llr_vld && (i_llr_slot == SLOT) && live && (granted_r != delivered_r);
  always_comb begin
    case (mod_r)
      3'd0:    bits = 4'd1;
      3'd1:    bits = 4'd2;
      3'd2:    bits = 4'd4;
      3'd3:    bits = 4'd6;
      default: bits = 4'd8;
    endcase
  end
  assign wd_limit = {i_watchdog, 4'b0000};
  assign wd_expired = (phase_r == PH_RUN) && !done_r && i_tick && (watchdog_r >= wd_limit - 1'b1);
  assign wd_noise_expired = (phase_r == PH_RUN) && done_r && !noise_seen_r && !noise_lapsed_r &&
                            i_tick && (watchdog_r >= wd_limit - 1'b1);
  assign progress = i_tim_vld || my_win || i_answer || o_llr_take || i_meas_evm;

  // The beats counted before the timing report arrive in the clock after it and seed the count.
  assign sat_base    = i_pre_sat_vld ? i_pre_sat_count : sat_count_r;
  assign pre_sat_hit = range_r && i_pre_sat_vld && (i_pre_sat_count > {1'b0, i_sat_limit});
  assign sat_hit = range_r && i_sat_vld && ({1'b0, sat_base} + 10'd1 > {2'b00, i_sat_limit});
  assign gain_hit = range_r && i_gain_step;

  // GAIN STEP BEFORE THE TIMING REPORT
  // Only the latest step of the acquisition is kept, and it ends the burst when it lies at or
  // after the timing point that fine timing reports later.
  assign early_step = i_gain_step || step_seen_r;
  assign early_step_sidx = i_gain_step ? i_sample_cnt : step_sidx_r;
  assign early_gain_hit = i_tim_vld && (phase_r == PH_ACQ) && early_step && ($signed(
      early_step_sidx + STEP_LAG - i_tim
  ) >= 0);

  // WHOLE-BURST NOISE
  // The pulse is taken only after the burst's last data window, so a late pulse of a burst
  // that the watchdog closed cannot land in the next burst of this slot.
  assign noise_take = i_bnoise_vld && (phase_r == PH_RUN) && last_seen_r && !noise_seen_r &&
                      !noise_lapsed_r;

  // CARRIER LOOP TRIMS
  // Every trim of the burst's loop is added here, also the summed trim of the last three data
  // symbols that cfo may no longer apply to the NCO once the next burst has qualified.
  logic trim_take;

  assign trim_take = i_meas_trim && (phase_r == PH_RUN);

  assign done_cond = (phase_r == PH_RUN) && (delivered_r == n_sym_r) &&
                     (granted_r == delivered_r) && (evm_seen_r || i_data_tones == '0);
  assign open_end = (phase_r != PH_FREE) && !ended_r && !done_r;

  // OUTCOME
  fgr_status_e              end_status;
  fgr_cause_e               end_cause;
  logic        [SIDX_W-1:0] end_sidx;
  logic        [SIDX_W-1:0] end_cut;
  logic                     end_now;

  // CUT NEED
  // Windows that end before the cut sample are still delivered, so the record waits until each
  // of them has had its request answered.
  logic        [NSYM_W-1:0] need;

  always_comb begin
    need = answered_r;
    for (int unsigned i = 0; i < 4; i++) begin
      logic [NSYM_W-1:0] index;
      index = answered_r + NSYM_W'(i);
      if ((index < windows_r) && ($signed(wend_r[index[1:0]] - end_cut) < 0)) begin
        need = index + 1'b1;
      end
    end
  end

  always_comb begin
    end_now    = open_end;
    end_status = ST_ABORTED;
    end_cause  = CAUSE_NONE;
    end_sidx   = i_sample_cnt;
    end_cut    = i_sample_cnt;
    if (done_cond) begin
      end_now = 1'b0;
    end else if (i_flush) begin
      end_cause = CAUSE_FLUSH;
    end else if (i_fw_abort) begin
      end_cause = CAUSE_FW_ABORT;
    end else if (i_withdraw && (phase_r == PH_RUN)) begin
      end_status = ST_TIMEOUT;
      end_cause  = CAUSE_NO_TIMING;
      end_sidx   = window_end_r;
      end_cut    = i_sample_cnt + 1'b1;
    end else if (i_adc_ovr) begin
      end_cause = CAUSE_ADC_OVR;
    end else if (i_buf_ovr) begin
      end_cause = CAUSE_BUF_OVR;
    end else if (i_trunc && (phase_r == PH_RUN)) begin
      end_status = ST_TRUNCATED;
      end_cause  = CAUSE_PREAMBLE;
      end_sidx   = i_trunc_at;
      end_cut    = i_trunc_at;
    end else if (i_lost && (phase_r == PH_RUN)) begin
      end_status = ST_TRUNCATED;
      end_cause  = CAUSE_LOST;
      end_sidx   = i_lost_at;
      end_cut    = i_lost_at;
    end else if (pre_sat_hit) begin
      end_status = ST_SATURATED;
      end_sidx   = i_pre_sat_at;
      end_cut    = i_pre_sat_at;
    end else if (sat_hit) begin
      end_status = ST_SATURATED;
      end_sidx   = i_sat_sidx;
      end_cut    = i_sat_sidx;
    end else if (gain_hit) begin
      end_cause = CAUSE_GAIN_STEP;
      end_cut   = i_sample_cnt + STEP_LAG;
    end else if (early_gain_hit) begin
      end_cause = CAUSE_GAIN_STEP;
      end_sidx  = early_step_sidx;
      end_cut   = early_step_sidx + STEP_LAG;
    end else if (i_overflow) begin
      end_cause = CAUSE_OVERFLOW;
      end_cut   = i_overflow_at;
    end else if (wd_expired) begin
      end_cause = CAUSE_WATCHDOG;
    end else begin
      end_now = 1'b0;
    end
  end

  // SLOT STATE
  // Each field has its own register and its own short priority. A burst event is taken only
  // while the slot holds a burst and is neither starting nor being freed in the same clock.
  logic                     active;
  logic                     data_win;
  logic                     take_done;
  logic                     at_timing;

  assign active    = (phase_r != PH_FREE) && !i_start && !i_release && !i_handover &&
                     !i_rec_done;
  assign data_win  = active && my_win && !i_win_train;
  assign take_done = active && done_cond && !done_r && !ended_r;
  assign at_timing = active && i_tim_vld && (phase_r == PH_ACQ);

  // PHASE AND OUTCOME
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PH_FREE;
    end else if (i_start) begin
      phase_r <= PH_ACQ;
    end else if (i_release || i_handover || i_rec_done) begin
      phase_r <= PH_FREE;
    end else if (at_timing) begin
      phase_r <= PH_RUN;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      done_r   <= 1'b0;
      ended_r  <= 1'b0;
      forced_r <= 1'b0;
      status_r <= ST_DONE;
      cause_r  <= CAUSE_NONE;
      sidx_r   <= '0;
    end else if (take_done) begin
      done_r   <= 1'b1;
      status_r <= ST_DONE;
      cause_r  <= CAUSE_NONE;
      sidx_r   <= last_wend_r;
    end else if (active && end_now) begin
      ended_r  <= 1'b1;
      status_r <= end_status;
      cause_r  <= end_cause;
      sidx_r   <= end_sidx;
    end else if (active && ended_r && wd_expired) begin
      forced_r <= 1'b1;
    end
  end

  // CUT SAMPLE
  // A symbol of an ended burst that finds no room pulls the cut back to its window end, so
  // no later symbol can follow it into the stream. Admission already checked that this end
  // lies before the cut, and only an end in the same clock needs the compare.
  logic cut_to_drop;

  assign cut_to_drop = i_overflow && (ended_r || ($signed(i_overflow_at - end_cut) < 0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      cut_r <= '0;
    end else if (active && end_now) begin
      cut_r <= cut_to_drop ? i_overflow_at : end_cut;
    end else if (active && ended_r && i_overflow) begin
      cut_r <= i_overflow_at;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_release || i_handover || i_rec_done) begin
      range_r <= 1'b0;
    end else if (take_done || (active && end_now) || (data_win && i_win_last)) begin
      range_r <= 1'b0;
    end else if (at_timing) begin
      range_r <= 1'b1;
    end
  end

  // DESCRIPTOR
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mod_r        <= '0;
      n_train_r    <= '0;
      n_sym_r      <= '0;
      tag_r        <= '0;
      window_end_r <= '0;
    end else if (i_start) begin
      mod_r        <= i_mod;
      n_train_r    <= i_n_train;
      n_sym_r      <= i_n_sym;
      tag_r        <= i_tag;
      window_end_r <= i_window_end;
    end
  end

  // GAIN STEP DURING ACQUISITION
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      step_seen_r <= 1'b0;
      step_sidx_r <= '0;
    end else if (active && i_gain_step && (phase_r == PH_ACQ)) begin
      step_seen_r <= 1'b1;
      step_sidx_r <= i_sample_cnt;
    end
  end

  // DATA WINDOWS
  // The window-end table is not cleared at a start, because an entry is read only after the
  // window that writes it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wend_r <= '0;
    end else begin
      for (int i = 0; i < 4; i++) begin
        if (data_win && (int'(i_win_idx) == i)) begin
          wend_r[i] <= i_win_wend;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      windows_r   <= '0;
      last_seen_r <= 1'b0;
      last_wend_r <= '0;
    end else if (data_win) begin
      windows_r <= windows_r + 1'b1;
      if (i_win_last) begin
        last_seen_r <= 1'b1;
        last_wend_r <= i_win_wend;
      end
    end
  end

  // An end decided in the clock of a window uses that window too, and a window that ends
  // before the cut can still arrive after the end.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      cut_need_r <= '0;
    end else if (active && (end_now || ended_r) && cut_to_drop) begin
      cut_need_r <= answered_r + 1'b1;
    end else if (active && end_now) begin
      cut_need_r <= (data_win && ($signed(i_win_wend - end_cut) < 0)) ? windows_r + 1'b1 : need;
    end else if (data_win && ended_r && ($signed(i_win_wend - cut_r) < 0)) begin
      cut_need_r <= windows_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      sat_count_r <= '0;
    end else if (active && my_win) begin
      sat_count_r <= '0;
    end else if (active && range_r && i_pre_sat_vld) begin
      sat_count_r <= i_pre_sat_count + 9'(i_sat_vld && (i_pre_sat_count != '1));
    end else if (active && range_r && i_sat_vld && (sat_count_r != '1)) begin
      sat_count_r <= sat_count_r + 1'b1;
    end
  end

  // SYMBOLS AND LLRS
  // A bank without data tones sends no LLR, so its symbols count as delivered at admission.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      answered_r <= '0;
    end else if (active && i_answer) begin
      answered_r <= answered_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      granted_r <= '0;
    end else if (active && i_grant) begin
      granted_r <= granted_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      delivered_r <= '0;
    end else if (active && ((o_llr_take && i_llr_last) || (i_grant && i_data_tones == '0))) begin
      delivered_r <= delivered_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      reserved_r <= '0;
    end else if (active) begin
      reserved_r <= reserved_r + (i_grant ? i_data_tones : '0) - (TONE_W + 1)'(o_llr_take);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      llr_bits_r <= '0;
    end else if (active && o_llr_take) begin
      llr_bits_r <= llr_bits_r + 32'(bits);
    end
  end

  // WATCHDOG
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      watchdog_r <= '0;
    end else if (active && (progress || wd_expired)) begin
      watchdog_r <= '0;
    end else if (active && i_tick && (phase_r == PH_RUN)) begin
      watchdog_r <= watchdog_r + 1'b1;
    end
  end

  // MEASUREMENTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      evm_seen_r     <= 1'b0;
      evm_r          <= '0;
      cfo_r          <= '0;
      noise_r        <= '0;
      noise_seen_r   <= 1'b0;
      noise_lapsed_r <= 1'b0;
      ratio_r        <= '0;
      w_r            <= '0;
      img_off_r      <= 1'b0;
    end else if (phase_r != PH_FREE) begin
      if (i_meas_evm && (phase_r == PH_RUN)) begin
        evm_seen_r <= 1'b1;
        evm_r      <= i_evm;
      end
      if (i_meas_cfo || trim_take) begin
        cfo_r <= (i_meas_cfo ? i_cfo_inc : cfo_r) + (trim_take ? i_trim : '0);
      end
      if (i_meas_noise) begin
        ratio_r   <= i_ratio;
        img_off_r <= i_img_off;
      end
      if (noise_take) begin
        noise_r      <= i_bnoise;
        noise_seen_r <= 1'b1;
      end
      if (wd_noise_expired) begin
        noise_lapsed_r <= 1'b1;
      end
      if (i_tim_vld && (phase_r == PH_ACQ)) begin
        for (int c = 0; c < MAX_CHAINS; c++) begin
          w_r[c] <= (c < NUM_CHAINS) ? i_iq_w[c] : '0;
        end
      end
    end
  end

  // FLUSH AND RELEASE
  // A truncated burst is flushed only after the requests of its windows that end before
  // the new preamble have been answered, because the equalizer drops a flushed slot's
  // symbols without asking.
  logic flushed_r;
  logic flush_due;

  // The flush also waits until every window that ends before the cut has arrived. The result
  // is kept, because the signed distance wraps after 2^31 sample times of a stalled stream.
  logic cut_settled;
  logic settled_r;

  assign cut_settled = settled_r || ($signed(i_sample_cnt - (cut_r + WIN_SETTLE)) >= 0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      settled_r <= 1'b0;
    end else if (ended_r && cut_settled) begin
      settled_r <= 1'b1;
    end
  end
  assign flush_due = ended_r && !flushed_r && (phase_r != PH_FREE) &&
                     (((answered_r >= cut_need_r) && cut_settled) || forced_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flushed_r       <= 1'b0;
      o_flush_req     <= 1'b0;
      o_release       <= 1'b0;
      o_release_count <= '0;
    end else begin
      if (i_start) begin
        flushed_r <= 1'b0;
      end else if (flush_due) begin
        flushed_r <= 1'b1;
      end
      o_flush_req     <= flush_due && !i_start && !i_release && !i_handover && !i_rec_done;
      o_release       <= ended_r && wd_expired && !forced_r && (reserved_r != '0);
      o_release_count <= reserved_r;
    end
  end

  // RECORD
  logic                  answered_all;
  logic                  outcome_ready;
  logic [MAX_CHAINS-1:0] chain_on;
  logic [    AXIS_W-1:0] head_beat;
  logic [    AXIS_W-1:0] count_beat;
  logic [    AXIS_W-1:0] meas_beat;
  logic [    AXIS_W-1:0] noise_beat;

  assign answered_all = (answered_r >= cut_need_r) && cut_settled;
  assign outcome_ready = (phase_r == PH_RUN || phase_r == PH_ACQ) &&
                         (done_r || (ended_r && (forced_r ||
                           ((granted_r == delivered_r) && answered_all))));
  assign o_rec_ready = outcome_ready && (!done_r || noise_seen_r || noise_lapsed_r);
  assign o_rec_status = status_r;
  assign chain_on = i_chain_mask & BUILD_CHAINS;

  always_comb begin
    head_beat                        = '0;
    count_beat                       = '0;
    meas_beat                        = '0;
    noise_beat                       = '0;
    head_beat[REC_TAG_LSB+:TAG_W]    = tag_r;
    head_beat[REC_STATUS_LSB+:3]     = status_r;
    head_beat[REC_CAUSE_LSB+:4]      = cause_r;
    head_beat[REC_SIDX_LSB+:SIDX_W]  = sidx_r;
    count_beat[REC_NSYM_LSB+:NSYM_W] = delivered_r;
    count_beat[REC_MOD_LSB+:3]       = mod_r;
    count_beat[REC_NTRAIN_LSB+:3]    = n_train_r;
    count_beat[REC_LLR_LSB+:32]      = llr_bits_r;
    o_rec_beats                      = '0;
    if (status_r == ST_DONE) begin
      meas_beat[REC_CFO_LSB+:32] = {{(32 - NCO_W) {cfo_r[NCO_W-1]}}, cfo_r};
      meas_beat[REC_EVM_LSB+:16] = evm_r;
      meas_beat[REC_IMG_OFF]     = img_off_r;
      for (int c = 0; c < MAX_CHAINS; c++) begin
        if (chain_on[c]) begin
          o_rec_beats[REC_BEAT_CHAIN0+c] = {ratio_r[c], w_r[c]};
          noise_beat[REC_NOISE_W*c+:REC_NOISE_W] = noise_r[c];
        end
      end
    end
    o_rec_beats[REC_BEAT_HEAD]  = head_beat;
    o_rec_beats[REC_BEAT_COUNT] = count_beat;
    o_rec_beats[REC_BEAT_MEAS]  = meas_beat;
    o_rec_beats[REC_BEAT_NOISE] = noise_beat;
  end

  // STATE OUTPUTS
  assign o_busy = phase_r != PH_FREE;
  assign o_run = phase_r == PH_RUN;
  assign o_ended = ended_r;
  assign o_done = done_r;
  assign o_cut = cut_r;
  assign o_last_seen = last_seen_r;
  assign o_last_wend = last_wend_r;
  assign o_wend_table = wend_r;
  assign o_hold          = ((phase_r == PH_ACQ) && !ended_r) ||
                           ((phase_r == PH_RUN) && !last_seen_r && !ended_r && !done_r);
  assign o_freeze = (phase_r != PH_FREE) && !outcome_ready;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> phase_r == PH_FREE);

  a_grant_when_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> phase_r == PH_RUN);

  a_delivered_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) delivered_r <= granted_r);

  a_llr_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_llr_take |-> (reserved_r != '0 || i_grant));

  a_llr_count_invariant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rec_ready && !forced_r) |->
      llr_bits_r == 32'(delivered_r) * 32'(i_data_tones) * 32'(bits));

  a_done_record_noise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rec_done && done_r) |-> (noise_seen_r || noise_lapsed_r))
  else $error("fgr_ctl_slot: DONE record without its whole-burst noise");

  a_noise_pulse_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bnoise_vld |-> noise_take)
  else $error("fgr_ctl_slot: whole-burst noise pulse lost");

  a_trim_before_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_meas_trim |-> !done_r)
  else $error("fgr_ctl_slot: carrier loop trim after the DONE decision");

  a_record_done_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_done |-> o_rec_ready);

  logic drop_before_cut;

  assign drop_before_cut = $signed(i_overflow_at - cut_r) < 0;

  a_drop_before_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (active && ended_r && i_overflow) |-> drop_before_cut);

  // Withdrawals seen in the current burst
  logic withdrawn_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      withdrawn_r <= 1'b0;
    end else if (i_withdraw) begin
      withdrawn_r <= 1'b1;
    end
  end

  a_withdraw_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_withdraw |-> phase_r == PH_RUN);

  a_one_withdrawal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_withdraw |-> !withdrawn_r)
  else $error("fgr_ctl_slot: second timing withdrawal for one burst");

  a_handover_finished :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_handover |-> (ended_r && !done_r && o_rec_ready && flushed_r &&
                    (forced_r || reserved_r == '0)));

  a_no_beat_for_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_llr_vld && i_llr_slot == SLOT) |-> live);
`endif

endmodule
