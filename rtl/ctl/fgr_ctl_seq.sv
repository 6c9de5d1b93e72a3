// Descriptor queue and burst sequencer with two burst slots and symbol admission.
module fgr_ctl_seq
  import fgr_pkg::*;
  import fgr_regs_pkg::*;
#(
    parameter int NUM_CHAINS = 4,
    parameter int QEN_W      = 40  // detector's qualification energy
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [MAX_CHAINS-1:0] i_chain_mask,
    input logic [           7:0] i_sat_limit,
    input logic [           3:0] i_fft_log2,
    input logic [      CP_W-1:0] i_cp,
    input logic [          15:0] i_watchdog,
    input logic [      TONE_W:0] i_data_tones,

    // FIRMWARE COMMANDS
    input  logic                          i_post,
    input  fgr_desc_t                     i_desc,
    input  logic                          i_commit,
    input  logic                          i_abort,
    input  logic                          i_flush,
    output logic      [QSTAT_COUNT_W-1:0] o_queue_count,
    output logic      [ STATUS_SEQ_W-1:0] o_seq_state,
    output logic      [              1:0] o_slot_busy,
    output logic      [       SIDX_W-1:0] o_sample_cnt,

    // BANKS
    input  logic i_sched_ready,
    output logic o_swap,

    // BURST CONTROL
    output logic                   o_plan_vld,
    output fgr_plan_t              o_plan,
    output logic                   o_det_arm,
    output logic      [SLOT_W-1:0] o_trig_slot,
    output logic                   o_acq_vld,
    output fgr_plan_t              o_acq,
    output logic      [SIDX_W-1:0] o_acq_start,
    output logic      [       1:0] o_flush,
    output logic                   o_hold,
    output logic                   o_iq_freeze,
    output logic                   o_reject,

    // UNIT EVENTS
    input  logic                               i_fe_vld,
    input  logic        [    SIDX_W-1:0]       i_fe_sidx,
    input  logic                               i_fe_last,
    input  logic                               i_fe_sat,
    input  logic                               i_fe_en,
    input  fgr_cplx_t                          i_fe_x,
    input  logic        [NUM_CHAINS-1:0][15:0] i_noise_floor,
    input  logic        [     QEN_W-1:0]       i_qual_energy,
    input  logic        [NUM_CHAINS-1:0]       i_adc_ovr,
    input  logic        [NUM_CHAINS-1:0]       i_gain_step,
    input  fgr_cplx_t   [NUM_CHAINS-1:0]       i_iq_w,
    input  logic                               i_trig,
    input  logic        [    SIDX_W-1:0]       i_trig_start,
    input  logic                               i_qual,
    input  logic                               i_rej,
    input  logic                               i_cfo_vld,
    input  logic        [    SLOT_W-1:0]       i_cfo_slot,
    input  logic signed [     NCO_W-1:0]       i_cfo_inc,
    input  logic                               i_trim_vld,
    input  logic        [    SLOT_W-1:0]       i_trim_slot,
    input  logic signed [     NCO_W-1:0]       i_trim,
    input  logic                               i_tim_vld,
    input  logic        [    SIDX_W-1:0]       i_tim,
    input  logic        [    SLOT_W-1:0]       i_tim_slot,
    input  logic                               i_tim_fail,
    input  logic                               i_win_vld,
    input  logic        [    SLOT_W-1:0]       i_win_slot,
    input  logic                               i_win_train,
    input  logic        [           1:0]       i_win_idx,
    input  logic                               i_win_last,
    input  logic        [    SIDX_W-1:0]       i_win_wend,
    input  logic                               i_fft_ovr,
    input  logic                               i_noise_vld,
    input  logic                               i_bnoise_vld,
    input  logic        [    SLOT_W-1:0]       i_bnoise_slot,
    input  logic        [MAX_CHAINS-1:0][15:0] i_bnoise,
    input  fgr_cplx_t   [MAX_CHAINS-1:0]       i_ratio,
    input  logic                               i_img_off,
    input  logic                               i_sym_req_vld,
    input  logic        [    SLOT_W-1:0]       i_sym_req_slot,
    input  logic                               i_sym_req_train,
    input  logic        [           1:0]       i_sym_req_idx,
    output logic                               o_sym_go,
    output logic                               o_sym_drop,
    input  logic                               i_llr_vld,
    input  logic        [    SLOT_W-1:0]       i_llr_slot,
    input  logic                               i_llr_last,
    input  logic                               i_evm_vld,
    input  logic        [    SLOT_W-1:0]       i_evm_slot,
    input  logic        [          15:0]       i_evm,

    // LLR BUFFER
    output logic              o_llr_wr,
    input  logic [TONE_W+1:0] i_room,
    input  logic [       1:0] i_slot_empty,  // no beat of the slot left in the buffer
    output logic              o_reserve,
    output logic              o_release,
    output logic [  TONE_W:0] o_release_count,

    // RECORD AT THE HEAD OF THE QUEUE
    output logic                                    o_cur_vld,
    output logic                                    o_cur_has_slot,
    output logic        [   SLOT_W-1:0]             o_cur_slot,
    output logic                                    o_rec_ready,
    output fgr_status_e                             o_rec_status,
    output logic        [REC_BEATS-1:0][AXIS_W-1:0] o_rec_beats,
    input  logic                                    i_rec_done
);

  localparam int Q_W = $clog2(QUEUE_DEPTH);
  localparam int GRACE = DET_LAG + DET_Q;
  localparam int WD_W = 20;

  typedef enum logic [2:0] {
    F_IDLE   = 3'd0,
    F_SWAP   = 3'd1,
    F_WAIT   = 3'd2,
    F_SEARCH = 3'd3,
    F_GRACE  = 3'd4,
    F_ACQ    = 3'd5
  } front_e;

  // SAMPLE COUNTER
  logic [SIDX_W-1:0] sample_cnt_r;
  logic              tick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_cnt_r <= '0;
    end else if (i_fe_vld) begin
      sample_cnt_r <= i_fe_sidx;
    end
  end

  assign tick         = i_fe_vld && i_fe_last;
  assign o_sample_cnt = sample_cnt_r;

  // SATURATION HISTORY
  // Running count of saturated beats, and its value at the first beat of each of the 256
  // latest sample times. The table is not reset, because the count reads only sample times
  // written since reset. The width holds the beats of 256 sample times, so a difference
  // taken within the history never wraps.
  localparam int SAT_TOTAL_W = $clog2(256 * NUM_CHAINS + 1);

  logic [SAT_TOTAL_W-1:0]                  sat_total_r;
  logic [          255:0][SAT_TOTAL_W-1:0] sat_start_r;
  logic                                    sample_open_r;  // the next beat starts a sample time
  logic [            7:0]                  hist_index;

  assign hist_index = i_fe_sidx[7:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_open_r <= 1'b1;
    end else if (i_fe_vld) begin
      sample_open_r <= i_fe_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_total_r <= '0;
    end else if (i_fe_vld) begin
      sat_total_r <= sat_total_r + SAT_TOTAL_W'(i_fe_sat);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fe_vld && sample_open_r) begin
      sat_start_r[hist_index] <= sat_total_r;
    end
  end

  // QUEUE STORAGE
  fgr_desc_t   [QUEUE_DEPTH-1:0]             q_desc_r;
  logic        [QUEUE_DEPTH-1:0]             q_gen_r;
  logic        [QUEUE_DEPTH-1:0]             q_done_r;
  logic        [QUEUE_DEPTH-1:0]             q_has_slot_r;
  logic        [QUEUE_DEPTH-1:0]             q_slot_r;
  fgr_status_e [QUEUE_DEPTH-1:0]             q_status_r;
  fgr_cause_e  [QUEUE_DEPTH-1:0]             q_cause_r;
  logic        [QUEUE_DEPTH-1:0][SIDX_W-1:0] q_sidx_r;
  logic        [QUEUE_DEPTH-1:0]             q_handed_r;  // record taken over from its slot
  logic        [QUEUE_DEPTH-1:0][NSYM_W-1:0] q_nsym_r;
  logic        [QUEUE_DEPTH-1:0][      31:0] q_llr_r;
  logic        [        Q_W-1:0]             rec_ptr_r;
  logic        [        Q_W-1:0]             seq_ptr_r;
  logic        [        Q_W-1:0]             tail_r;
  logic        [          Q_W:0]             count_r;
  logic        [          Q_W:0]             waiting_r;  // posted and not yet started
  logic                                      gen_post_r;
  logic                                      gen_active_r;

  // FRONT STATE
  front_e                                    front_r;
  fgr_desc_t                                 head;
  logic        [     SIDX_W-1:0]             win_last_r;
  logic                                      tim_failed_r;
  logic        [     SLOT_W-1:0]             acq_slot_r;
  logic                                      trig_pend_r;
  logic                                      trig_in_r;
  logic        [     SIDX_W-1:0]             trig_start_r;
  logic        [       WD_W-1:0]             front_wd_r;
  logic        [     SLOT_W-1:0]             newest_slot_r;

  assign head = q_desc_r[seq_ptr_r];

  // SLOTS
  logic        [       1:0]                            slot_busy;
  logic        [       1:0]                            slot_run;
  logic        [       1:0]                            slot_ended;
  logic        [       1:0]                            slot_done;
  logic        [       1:0][   SIDX_W-1:0]             slot_cut;
  logic        [       1:0]                            slot_last_seen;
  logic        [       1:0][   SIDX_W-1:0]             slot_last_wend;
  logic        [       1:0][          3:0][SIDX_W-1:0] slot_wend;
  logic        [       1:0]                            slot_hold;
  logic        [       1:0]                            slot_freeze;
  logic        [       1:0]                            slot_flush_req;
  logic        [       1:0]                            slot_flush_out_r;  // o_flush sent
  logic        [       1:0][        Q_W-1:0]           slot_entry_r;
  logic        [       1:0]                            slot_release;
  logic        [       1:0][     TONE_W:0]             slot_release_count;
  logic        [       1:0]                            slot_rec_ready;
  fgr_status_e [       1:0]                            slot_rec_status;
  logic        [       1:0][REC_BEATS-1:0][AXIS_W-1:0] slot_rec_beats;
  logic        [       1:0]                            slot_llr_take;

  logic        [       1:0]                            slot_start;
  logic        [       1:0]                            slot_tim;
  logic        [       1:0]                            slot_release_req;
  logic        [       1:0]                            slot_withdraw;
  logic        [       1:0]                            slot_handover;
  logic        [       1:0]                            slot_rec_done;
  logic        [       1:0]                            slot_answer;
  logic        [       1:0]                            slot_grant;
  logic        [       1:0]                            slot_trunc;
  logic        [       1:0]                            slot_overflow;
  logic        [       1:0]                            slot_open;
  logic        [       1:0]                            slot_lost;
  logic        [       1:0][   SIDX_W-1:0]             slot_lost_at;

  // EVENT QUALIFIERS
  logic                                                fe_adc_ovr;
  logic                                                gain_step;
  logic                                                window_open;
  logic                                                window_over;
  logic                                                grace_over;
  logic                                                trig_in_window;
  logic                                                searching;
  logic                                                arm_window_r;
  logic                                                take_qual;
  logic                                                tim_ok;
  logic                                                tim_bad;
  logic                                                front_wd_expired;
  logic        [  WD_W-1:0]                            wd_limit;
  logic                                                front_tick;
  logic                                                free_slot_any;
  logic        [SLOT_W-1:0]                            free_slot;

  // The front watchdog runs while a trigger is pending or fine timing is awaited.
  assign front_tick = tick && (trig_pend_r || (front_r == F_ACQ));
  assign fe_adc_ovr = i_adc_ovr != '0;
  assign gain_step = (i_gain_step & i_chain_mask[NUM_CHAINS-1:0]) != '0;
  assign window_open = $signed(sample_cnt_r - head.window_start) >= 0;
  assign window_over = $signed(sample_cnt_r - win_last_r) > 0;
  assign grace_over = $signed(sample_cnt_r - win_last_r) > GRACE;
  assign trig_in_window = (i_trig_start - head.window_start) < head.window_len;
  assign searching = (front_r == F_SEARCH) || (front_r == F_GRACE);
  assign take_qual = i_qual && trig_pend_r && trig_in_r && searching && !i_flush;
  assign tim_ok = (front_r == F_ACQ) && i_tim_vld && (i_tim_slot == acq_slot_r);
  assign wd_limit = {i_watchdog, 4'b0000};
  assign front_wd_expired = front_tick && (front_wd_r >= wd_limit - 1'b1);
  assign tim_bad        = (front_r == F_ACQ) && !slot_ended[acq_slot_r] &&
                          ((i_tim_fail && (i_tim_slot == acq_slot_r)) || front_wd_expired);
  assign free_slot_any = !slot_busy[0] || !slot_busy[1];
  assign free_slot = slot_busy[0] ? 1'b1 : 1'b0;

  logic head_swap;

  assign head_swap = q_gen_r[seq_ptr_r] != gen_active_r;


  // FLUSH SCOPE
  logic [QUEUE_DEPTH-1:0] waiting_mask;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      logic [Q_W-1:0] offset;
      offset = Q_W'(unsigned'(i)) - seq_ptr_r;
      waiting_mask[i] = ((Q_W + 1)'(offset) < waiting_r) && !q_has_slot_r[i];
    end
  end

  // FRONT
  logic advance;
  logic timeout_now;

  assign timeout_now = (front_r == F_GRACE) && grace_over && !(trig_pend_r && trig_in_r) &&
                       !take_qual && !i_flush;
  assign advance = timeout_now || tim_ok ||
                   ((front_r == F_ACQ) && slot_ended[acq_slot_r] && !i_flush);
  assign o_swap = (front_r == F_SWAP) && i_sched_ready && (slot_busy == 2'b00) &&
                  (q_handed_r == '0) && !i_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      front_r      <= F_IDLE;
      win_last_r   <= '0;
      tim_failed_r <= 1'b0;
      acq_slot_r   <= '0;
      gen_active_r <= 1'b0;
    end else if (i_flush) begin
      front_r <= F_IDLE;
    end else begin
      case (front_r)
        F_IDLE: begin
          if (waiting_r != '0) begin
            win_last_r   <= head.window_start + head.window_len - 1'b1;
            tim_failed_r <= 1'b0;
            front_r      <= (q_gen_r[seq_ptr_r] != gen_active_r) ? F_SWAP : F_WAIT;
          end
        end
        F_SWAP: begin
          if (o_swap) begin
            gen_active_r <= ~gen_active_r;
            front_r      <= F_WAIT;
          end
        end
        F_WAIT: begin
          if (window_open && free_slot_any) begin
            acq_slot_r <= free_slot;
            front_r    <= F_SEARCH;
          end
        end
        F_SEARCH: begin
          if (take_qual) begin
            front_r <= F_ACQ;
          end else if (window_over) begin
            front_r <= F_GRACE;
          end
        end
        F_GRACE: begin
          if (take_qual) begin
            front_r <= F_ACQ;
          end else if (timeout_now) begin
            front_r <= F_IDLE;
          end
        end
        F_ACQ: begin
          if (advance) begin
            front_r <= F_IDLE;
          end else if (tim_bad) begin
            tim_failed_r <= 1'b1;
            front_r      <= F_SEARCH;
          end
        end
        default: front_r <= F_IDLE;
      endcase
    end
  end

  // DETECTOR ARM
  // det takes the arm of sample time n two clocks after the first beat of n, when the counter
  // of the clock before holds n. The arm covers only the n whose trigger start n - DET_LAG
  // lies in the window, so det never qualifies a trigger that the front would ignore.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm_window_r <= 1'b0;
    end else begin
      arm_window_r <= (sample_cnt_r - SIDX_W'(DET_LAG) - head.window_start) < head.window_len;
    end
  end

  // PENDING TRIGGER
  // A trigger reaches ctl some clocks after det took the arm of its sample time, so it is
  // taken by the front state and its start, whatever o_det_arm shows by then.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trig_pend_r  <= 1'b0;
      trig_in_r    <= 1'b0;
      trig_start_r <= '0;
      front_wd_r   <= '0;
    end else begin
      if (i_qual || i_rej || (trig_pend_r && front_wd_expired)) begin
        trig_pend_r <= 1'b0;
        trig_in_r   <= 1'b0;
      end else if (i_trig && !trig_pend_r) begin
        trig_pend_r  <= 1'b1;
        trig_in_r    <= searching && trig_in_window;
        trig_start_r <= i_trig_start;
      end
      if (i_flush) begin
        trig_in_r <= 1'b0;
      end
      // Detector pulses during acquisition belong to no taken trigger, so they must not
      // restart the wait for the timing point.
      if (((i_trig || i_qual || i_rej) && (front_r != F_ACQ)) || take_qual || tim_ok || tim_bad ||
          front_wd_expired) begin
        front_wd_r <= '0;
      end else if (front_tick) begin
        front_wd_r <= front_wd_r + 1'b1;
      end
    end
  end

  assign o_reject = i_rej || i_tim_fail;

  // QUEUE POINTERS AND ENTRIES
  logic                         pop;
  fgr_cause_e [1:0]             handed_cause;
  logic       [1:0][SIDX_W-1:0] handed_sidx;
  logic       [1:0][NSYM_W-1:0] handed_nsym;
  logic       [1:0][      31:0] handed_llr;

  // Fields of a record handed over from its slot, which a record other than DONE holds in
  // its first two beats alone
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      handed_cause[s] = fgr_cause_e'(slot_rec_beats[s][REC_BEAT_HEAD][REC_CAUSE_LSB+:4]);
      handed_sidx[s]  = slot_rec_beats[s][REC_BEAT_HEAD][REC_SIDX_LSB+:SIDX_W];
      handed_nsym[s]  = slot_rec_beats[s][REC_BEAT_COUNT][REC_NSYM_LSB+:NSYM_W];
      handed_llr[s]   = slot_rec_beats[s][REC_BEAT_COUNT][REC_LLR_LSB+:32];
    end
  end

  assign pop = i_rec_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_desc_r     <= '0;
      q_gen_r      <= '0;
      q_done_r     <= '0;
      q_has_slot_r <= '0;
      q_slot_r     <= '0;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        q_status_r[i] <= ST_DONE;
        q_cause_r[i]  <= CAUSE_NONE;
      end
      q_sidx_r   <= '0;
      q_handed_r <= '0;
      q_nsym_r   <= '0;
      q_llr_r    <= '0;
      rec_ptr_r  <= '0;
      seq_ptr_r  <= '0;
      tail_r     <= '0;
      count_r    <= '0;
      waiting_r  <= '0;
      gen_post_r <= 1'b0;
    end else begin
      if (i_commit) begin
        gen_post_r <= ~gen_post_r;
      end
      if (i_post) begin
        q_desc_r[tail_r]     <= i_desc;
        q_gen_r[tail_r]      <= i_commit ? ~gen_post_r : gen_post_r;
        q_done_r[tail_r]     <= 1'b0;
        q_has_slot_r[tail_r] <= 1'b0;
        tail_r               <= tail_r + 1'b1;
      end
      count_r <= count_r + (Q_W + 1)'(i_post) - (Q_W + 1)'(pop);

      if (take_qual) begin
        q_has_slot_r[seq_ptr_r] <= 1'b1;
        q_slot_r[seq_ptr_r]     <= acq_slot_r;
      end
      if (tim_bad && !advance) begin
        q_has_slot_r[seq_ptr_r] <= 1'b0;
      end
      for (int s = 0; s < 2; s++) begin
        if (slot_handover[s]) begin
          q_has_slot_r[slot_entry_r[s]] <= 1'b0;
          q_done_r[slot_entry_r[s]]     <= 1'b1;
          q_handed_r[slot_entry_r[s]]   <= 1'b1;
          q_status_r[slot_entry_r[s]]   <= slot_rec_status[s];
          q_cause_r[slot_entry_r[s]]    <= handed_cause[s];
          q_sidx_r[slot_entry_r[s]]     <= handed_sidx[s];
          q_nsym_r[slot_entry_r[s]]     <= handed_nsym[s];
          q_llr_r[slot_entry_r[s]]      <= handed_llr[s];
        end
      end
      if (timeout_now) begin
        q_done_r[seq_ptr_r]   <= 1'b1;
        q_status_r[seq_ptr_r] <= ST_TIMEOUT;
        q_cause_r[seq_ptr_r]  <= tim_failed_r ? CAUSE_NO_TIMING : CAUSE_NONE;
        q_sidx_r[seq_ptr_r]   <= win_last_r;
      end

      if (i_flush) begin
        for (int i = 0; i < QUEUE_DEPTH; i++) begin
          if (waiting_mask[i]) begin
            q_done_r[i]   <= 1'b1;
            q_status_r[i] <= ST_ABORTED;
            q_cause_r[i]  <= CAUSE_FLUSH;
            q_sidx_r[i]   <= sample_cnt_r;
          end
        end
        seq_ptr_r <= tail_r;
        waiting_r <= (Q_W + 1)'(i_post);
      end else begin
        seq_ptr_r <= seq_ptr_r + Q_W'(advance);
        waiting_r <= waiting_r + (Q_W + 1)'(i_post) - (Q_W + 1)'(advance);
      end

      if (pop) begin
        q_done_r[rec_ptr_r]     <= 1'b0;
        q_has_slot_r[rec_ptr_r] <= 1'b0;
        q_handed_r[rec_ptr_r]   <= 1'b0;
        q_nsym_r[rec_ptr_r]     <= '0;
        q_llr_r[rec_ptr_r]      <= '0;
        rec_ptr_r               <= rec_ptr_r + 1'b1;
      end
    end
  end

  assign o_queue_count = count_r;

  // SATURATION BEFORE THE TIMING REPORT
  // The beats from the timing point up to the clock of the report are counted in the clock
  // after it. The count reaches back one symbol period at most, and never past 254 sample
  // times because the history holds no older sample time. The limit is taken from the bank
  // a clock early to keep the add off the report path.
  localparam logic [9:0] PRE_SPAN = 10'd254;

  logic [9:0] sym_span;
  logic [7:0] pre_limit_r;  // sample times counted before SAMPLE_CNT, at most

  assign sym_span = (10'd1 << i_fft_log2) + 10'(i_cp) - 10'd1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pre_limit_r <= PRE_SPAN[7:0];
    end else begin
      pre_limit_r <= (sym_span > PRE_SPAN) ? PRE_SPAN[7:0] : sym_span[7:0];
    end
  end

  logic                   pre_vld_r;
  logic [     SLOT_W-1:0] pre_slot_r;
  logic [     SIDX_W-1:0] pre_at_r;
  logic [SAT_TOTAL_W-1:0] pre_base_r;  // running count at the first beat counted
  logic                   pre_none_r;  // the point lies after SAMPLE_CNT
  logic [     SIDX_W-1:0] pre_span;
  logic                   pre_far;
  logic [            7:0] pre_from;  // first sample time counted, modulo 256
  logic [SAT_TOTAL_W-1:0] pre_beats;
  logic [            8:0] pre_count;

  assign pre_span = sample_cnt_r - i_tim;
  assign pre_far  = $signed(pre_span) > $signed(SIDX_W'(pre_limit_r));
  assign pre_from = pre_far ? sample_cnt_r[7:0] - pre_limit_r : i_tim[7:0];

  // The entry is read in the clock of the report. A beat in that clock can start only
  // sample time SAMPLE_CNT + 1, which shares the entry of SAMPLE_CNT - 255 and no later
  // one. The count never reaches back that far, and a point after SAMPLE_CNT counts 0,
  // so the read needs no bypass.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pre_vld_r  <= 1'b0;
      pre_slot_r <= '0;
      pre_at_r   <= '0;
      pre_none_r <= 1'b0;
    end else begin
      pre_vld_r <= tim_ok;
      if (tim_ok) begin
        pre_slot_r <= acq_slot_r;
        pre_at_r   <= i_tim;
        pre_none_r <= $signed(pre_span) < 0;
      end
    end
  end

  // Not reset, like the table it is read from
  always_ff @(posedge i_clk) begin
    if (tim_ok) begin
      pre_base_r <= sat_start_r[pre_from];
    end
  end

  assign pre_beats = sat_total_r - pre_base_r;

  always_comb begin
    if (pre_none_r) begin
      pre_count = '0;
    end else if (11'(pre_beats) > 11'd511) begin
      pre_count = '1;
    end else begin
      pre_count = 9'(pre_beats);
    end
  end

  // SLOT CONTROL
  logic [SLOT_W-1:0] cur_slot;
  logic              cur_has_slot;

  assign cur_has_slot = (count_r != '0) && q_has_slot_r[rec_ptr_r];
  assign cur_slot     = q_slot_r[rec_ptr_r];

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      slot_start[s] = take_qual && (int'(acq_slot_r) == s);
      slot_tim[s] = tim_ok && (int'(acq_slot_r) == s);
      slot_release_req[s] = tim_bad && !advance && (int'(acq_slot_r) == s);
      slot_rec_done[s] = pop && cur_has_slot && (int'(cur_slot) == s);
      slot_withdraw[s] = i_tim_fail && (int'(i_tim_slot) == s) && slot_run[s];
      // a burst still in flight is truncated by a new preamble that starts inside it
      slot_trunc[s]       = take_qual && slot_run[s] && !slot_ended[s] && !slot_done[s] &&
                            (!slot_last_seen[s] ||
                             ($signed(slot_last_wend[s] - trig_start_r) >= 0));
    end
  end

  // SYMBOL ADMISSION
  logic              req_pend_r;
  logic [SLOT_W-1:0] req_slot_r;
  logic [       1:0] req_idx_r;
  logic [SIDX_W-1:0] req_wend;
  logic              req_live;
  logic              req_hold;
  logic              req_room;
  logic              req_go;
  logic              req_drop;
  logic              req_overflow;
  logic [SLOT_W-1:0] req_slot;

  assign req_slot = req_slot_r;
  assign req_wend = slot_wend[req_slot][req_idx_r];
  assign req_live = slot_run[req_slot] && !slot_done[req_slot] &&
                    (!slot_ended[req_slot] || ($signed(
      req_wend - slot_cut[req_slot]
  ) < 0));
  assign req_hold = trig_pend_r && trig_in_r && ($signed(req_wend - trig_start_r) >= 0);
  assign req_room = i_room >= (TONE_W + 2)'(i_data_tones);

  assign req_go       = req_pend_r && req_live && !req_hold && req_room &&
                        !slot_trunc[req_slot] && !slot_lost[req_slot];
  assign req_overflow = req_pend_r && req_live && !req_hold && !req_room &&
                        !slot_trunc[req_slot] && !slot_lost[req_slot];
  assign req_drop = req_pend_r && (!req_live || req_overflow);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_pend_r <= 1'b0;
      req_slot_r <= '0;
      req_idx_r  <= '0;
      o_sym_go   <= 1'b0;
      o_sym_drop <= 1'b0;
    end else begin
      o_sym_go   <= req_go;
      o_sym_drop <= req_drop;
      if (req_go || req_drop) begin
        req_pend_r <= 1'b0;
      end
      if (i_sym_req_vld) begin
        req_pend_r <= 1'b1;
        req_slot_r <= i_sym_req_slot;
        req_idx_r  <= i_sym_req_idx;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      slot_answer[s]   = (req_go || req_drop) && (int'(req_slot) == s);
      slot_grant[s]    = req_go && (int'(req_slot) == s);
      slot_overflow[s] = req_overflow && (int'(req_slot) == s);
    end
  end

  assign o_reserve = req_go;

  // RECORD HAND-OVER
  // A finished record other than DONE leaves its slot for the queue entry once no beat or
  // request of the burst is left. The slot waits until the clock after its o_flush, because
  // est and eq may still send a pulse or a request for the slot in the clock of the flush.
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      slot_handover[s] = slot_ended[s] && !slot_done[s] && slot_rec_ready[s] &&
                         slot_flush_out_r[s] && i_slot_empty[s] && !slot_rec_done[s] &&
                         !(req_pend_r && (int'(req_slot_r) == s)) &&
                         !(i_sym_req_vld && (int'(i_sym_req_slot) == s));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_flush_out_r <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (slot_start[s]) begin
          slot_flush_out_r[s] <= 1'b0;
        end else if (o_flush[s]) begin
          slot_flush_out_r[s] <= 1'b1;
        end
      end
    end
  end

  // SIGNAL LOSS
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      slot_open[s] = slot_run[s] && !slot_ended[s] && !slot_done[s];
    end
  end

  fgr_ctl_loss #(
      .NUM_CHAINS(NUM_CHAINS),
      .QEN_W     (QEN_W)
  ) u_loss (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_fe_vld      (i_fe_vld),
      .i_fe_sidx     (i_fe_sidx),
      .i_fe_last     (i_fe_last),
      .i_fe_en       (i_fe_en),
      .i_fe_x        (i_fe_x),
      .i_chain_mask  (i_chain_mask),
      .i_noise_floor (i_noise_floor),
      .i_qual_energy (i_qual_energy),
      .i_capture     (take_qual),
      .i_capture_slot(acq_slot_r),
      .i_fft_log2    (i_fft_log2),
      .i_win_vld     (i_win_vld),
      .i_win_slot    (i_win_slot),
      .i_win_train   (i_win_train),
      .i_win_wend    (i_win_wend),
      .i_slot_open   (slot_open),
      .i_slot_start  (slot_start),
      .o_lost        (slot_lost),
      .o_lost_at     (slot_lost_at)
  );

  // MEASUREMENT ROUTING
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      newest_slot_r <= '0;
    end else if (take_qual) begin
      newest_slot_r <= acq_slot_r;
    end
  end

  // QUEUE ENTRY OF EACH SLOT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_entry_r <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (slot_start[s]) begin
          slot_entry_r[s] <= seq_ptr_r;
        end
      end
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_slot
    localparam logic [SLOT_W-1:0] SLOT = SLOT_W'(s);

    fgr_ctl_slot #(
        .NUM_CHAINS(NUM_CHAINS),
        .SLOT      (SLOT)
    ) u_slot (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_chain_mask   (i_chain_mask),
        .i_sat_limit    (i_sat_limit),
        .i_watchdog     (i_watchdog),
        .i_tick         (tick),
        .i_sample_cnt   (sample_cnt_r),
        .i_data_tones   (i_data_tones),
        .i_start        (slot_start[s]),
        .i_mod          (head.mod),
        .i_n_train      (head.n_train),
        .i_n_sym        (head.n_sym),
        .i_tag          (head.tag),
        .i_window_end   (win_last_r),
        .i_tim_vld      (slot_tim[s]),
        .i_tim          (i_tim),
        .i_withdraw     (slot_withdraw[s]),
        .i_release      (slot_release_req[s]),
        .i_handover     (slot_handover[s]),
        .i_rec_done     (slot_rec_done[s]),
        .i_win_vld      (i_win_vld),
        .i_win_slot     (i_win_slot),
        .i_win_train    (i_win_train),
        .i_win_idx      (i_win_idx),
        .i_win_last     (i_win_last),
        .i_win_wend     (i_win_wend),
        .i_answer       (slot_answer[s]),
        .i_grant        (slot_grant[s]),
        .i_llr_vld      (i_llr_vld),
        .i_llr_slot     (i_llr_slot),
        .i_llr_last     (i_llr_last),
        .o_llr_take     (slot_llr_take[s]),
        .i_meas_noise   (i_noise_vld && (newest_slot_r == SLOT)),
        .i_bnoise_vld   (i_bnoise_vld && (i_bnoise_slot == SLOT)),
        .i_bnoise       (i_bnoise),
        .i_ratio        (i_ratio),
        .i_img_off      (i_img_off),
        .i_meas_cfo     (i_cfo_vld && (i_cfo_slot == SLOT)),
        .i_cfo_inc      (i_cfo_inc),
        .i_meas_trim    (i_trim_vld && (i_trim_slot == SLOT)),
        .i_trim         (i_trim),
        .i_meas_evm     (i_evm_vld && (i_evm_slot == SLOT)),
        .i_evm          (i_evm),
        .i_iq_w         (i_iq_w),
        .i_flush        (i_flush),
        .i_fw_abort     (i_abort),
        .i_adc_ovr      (fe_adc_ovr),
        .i_buf_ovr      (i_fft_ovr),
        .i_trunc        (slot_trunc[s]),
        .i_trunc_at     (trig_start_r),
        .i_lost         (slot_lost[s]),
        .i_lost_at      (slot_lost_at[s]),
        .i_overflow     (slot_overflow[s]),
        .i_overflow_at  (req_wend),
        .i_gain_step    (gain_step),
        .i_sat_vld      (i_fe_vld && i_fe_sat),
        .i_sat_sidx     (i_fe_sidx),
        .i_pre_sat_vld  (pre_vld_r && (pre_slot_r == SLOT)),
        .i_pre_sat_count(pre_count),
        .i_pre_sat_at   (pre_at_r),
        .o_busy         (slot_busy[s]),
        .o_run          (slot_run[s]),
        .o_ended        (slot_ended[s]),
        .o_done         (slot_done[s]),
        .o_cut          (slot_cut[s]),
        .o_last_seen    (slot_last_seen[s]),
        .o_last_wend    (slot_last_wend[s]),
        .o_wend_table   (slot_wend[s]),
        .o_hold         (slot_hold[s]),
        .o_freeze       (slot_freeze[s]),
        .o_flush_req    (slot_flush_req[s]),
        .o_release      (slot_release[s]),
        .o_release_count(slot_release_count[s]),
        .o_rec_ready    (slot_rec_ready[s]),
        .o_rec_status   (slot_rec_status[s]),
        .o_rec_beats    (slot_rec_beats[s])
    );
  end

  assign o_llr_wr        = |slot_llr_take;
  assign o_release       = |slot_release;
  assign o_release_count = slot_release[0] ? slot_release_count[0] : slot_release_count[1];
  assign o_slot_busy     = slot_busy;

  // BURST CONTROL OUTPUTS
  fgr_plan_t plan;

  assign plan.slot    = acq_slot_r;
  assign plan.mod     = fgr_mod_e'(head.mod);
  assign plan.n_train = head.n_train;
  assign plan.n_sym   = head.n_sym;
  assign plan.tag     = head.tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_plan_vld  <= 1'b0;
      o_plan      <= '0;
      o_acq_vld   <= 1'b0;
      o_acq       <= '0;
      o_acq_start <= '0;
      o_flush     <= '0;
    end else begin
      o_plan_vld <= take_qual;
      o_acq_vld  <= take_qual;
      if (take_qual) begin
        o_plan      <= plan;
        o_acq       <= plan;
        o_acq_start <= trig_start_r;
      end
      for (int s = 0; s < 2; s++) begin
        o_flush[s] <= slot_flush_req[s] || slot_release_req[s];
      end
    end
  end

  assign o_det_arm   = searching && arm_window_r;
  assign o_trig_slot = acq_slot_r;
  assign o_hold      = (|slot_hold) || (trig_pend_r && trig_in_r);
  assign o_iq_freeze = (|slot_freeze) || (trig_pend_r && trig_in_r);

  // The front passes through IDLE for one clock when it takes up the next head. STATUS shows
  // the state that the head enters, because IDLE means that nothing waits.
  always_comb begin
    if ((front_r == F_IDLE) && (waiting_r != '0)) begin
      o_seq_state = STATUS_SEQ_W'(head_swap ? F_SWAP : F_WAIT);
    end else begin
      o_seq_state = STATUS_SEQ_W'(front_r);
    end
  end

  // RECORD AT THE HEAD
  logic [AXIS_W-1:0] plain_head;
  logic [AXIS_W-1:0] plain_count;

  always_comb begin
    plain_head                        = '0;
    plain_count                       = '0;
    plain_head[REC_TAG_LSB+:TAG_W]    = q_desc_r[rec_ptr_r].tag;
    plain_head[REC_STATUS_LSB+:3]     = q_status_r[rec_ptr_r];
    plain_head[REC_CAUSE_LSB+:4]      = q_cause_r[rec_ptr_r];
    plain_head[REC_SIDX_LSB+:SIDX_W]  = q_sidx_r[rec_ptr_r];
    plain_count[REC_NSYM_LSB+:NSYM_W] = q_nsym_r[rec_ptr_r];
    plain_count[REC_MOD_LSB+:3]       = q_desc_r[rec_ptr_r].mod;
    plain_count[REC_NTRAIN_LSB+:3]    = q_desc_r[rec_ptr_r].n_train;
    plain_count[REC_LLR_LSB+:32]      = q_llr_r[rec_ptr_r];
  end

  assign o_cur_vld      = count_r != '0;
  assign o_cur_has_slot = cur_has_slot;
  assign o_cur_slot     = cur_slot;

  always_comb begin
    if (cur_has_slot) begin
      o_rec_ready  = slot_rec_ready[cur_slot];
      o_rec_status = slot_rec_status[cur_slot];
      o_rec_beats  = slot_rec_beats[cur_slot];
    end else begin
      o_rec_ready = o_cur_vld && q_done_r[rec_ptr_r];
      o_rec_status = q_status_r[rec_ptr_r];
      o_rec_beats = '0;
      o_rec_beats[REC_BEAT_HEAD] = plain_head;
      o_rec_beats[REC_BEAT_COUNT] = plain_count;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
`define FGR_CTL_SEQ_CHECKS
`elsif FORMAL
`define FGR_CTL_SEQ_CHECKS
`endif

`ifdef FGR_CTL_SEQ_CHECKS
  // Clocks in which the front could move towards search
  logic       front_can_go;
  logic [2:0] front_stall_r;

  assign front_can_go = !i_flush && window_open && (
      ((front_r == F_IDLE) && (waiting_r != '0) &&
       (head_swap ? (i_sched_ready && (slot_busy == 2'b00) && (q_handed_r == '0)) :
                    free_slot_any)) ||
      ((front_r == F_SWAP) && i_sched_ready && (slot_busy == 2'b00) && (q_handed_r == '0)) ||
      ((front_r == F_WAIT) && free_slot_any));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !front_can_go) begin
      front_stall_r <= '0;
    end else if (front_stall_r != 3'd7) begin
      front_stall_r <= front_stall_r + 1'b1;
    end
  end

  // Arm that det took for each of the 16 latest sample times, cleared when the head changes
  logic [ 1:0]      first_seen_r;
  logic [ 1:0][3:0] first_sidx_r;
  logic [15:0]      arm_taken_r;
  logic [ 3:0]      trig_sample;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_seen_r <= '0;
      first_sidx_r <= '0;
      arm_taken_r  <= '0;
    end else begin
      first_seen_r <= {first_seen_r[0], i_fe_vld && sample_open_r};
      first_sidx_r <= {first_sidx_r[0], i_fe_sidx[3:0]};
      if (front_r == F_IDLE) begin
        arm_taken_r <= '0;
      end else if (first_seen_r[1]) begin
        arm_taken_r[first_sidx_r[1]] <= o_det_arm;
      end
    end
  end

  assign trig_sample = i_trig_start[3:0] + 4'(DET_LAG);

  // Sample times since the last event of each slot
  localparam int BOUND_W = WD_W + 1;
  logic [1:0]              slot_event;
  logic [1:0][BOUND_W-1:0] slot_quiet_r;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      slot_event[s] = slot_start[s] || slot_tim[s] || slot_answer[s] ||
                      (i_win_vld && (int'(i_win_slot) == s)) ||
                      (i_llr_vld && (int'(i_llr_slot) == s)) ||
                      (i_evm_vld && (int'(i_evm_slot) == s)) ||
                      (i_bnoise_vld && (int'(i_bnoise_slot) == s));
    end
  end

  // The count stops at the first ready record, because a late window that ends before
  // the cut makes the record wait again.
  logic [1:0] slot_ready_seen_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < 2; s++) begin
      if (!i_rst_n || !slot_busy[s] || slot_event[s]) begin
        slot_quiet_r[s]      <= '0;
        slot_ready_seen_r[s] <= 1'b0;
      end else begin
        if (slot_rec_ready[s]) begin
          slot_ready_seen_r[s] <= 1'b1;
        end
        if (tick && !slot_rec_ready[s] && !slot_ready_seen_r[s] && (slot_quiet_r[s] != '1)) begin
          slot_quiet_r[s] <= slot_quiet_r[s] + 1'b1;
        end
      end
    end
  end
`endif

`ifndef SYNTHESIS
  a_queue_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= QUEUE_DEPTH);

  a_waiting_within_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) waiting_r <= count_r);

  a_no_post_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_post |-> (int'(count_r) < QUEUE_DEPTH));

  a_pop_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> o_rec_ready);

  a_hold_through_qualification :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_qual |=> o_hold && o_iq_freeze)
  else $error("fgr_ctl_seq: hold released at the qualification");

  a_one_request_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sym_req_vld |-> (!req_pend_r || req_go || req_drop));

  a_go_drop_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_sym_go && o_sym_drop));

  a_answer_to_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_sym_go || o_sym_drop) |-> $past(req_pend_r));

  a_request_is_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sym_req_vld |-> !i_sym_req_train);

  a_pre_entry_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (tim_ok && !pre_span[SIDX_W-1] && i_fe_vld && sample_open_r) |-> (hist_index != pre_from));

  a_handed_entry_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((q_handed_r & ~q_done_r) == '0) && ((q_handed_r & q_has_slot_r) == '0));

  a_slots_own_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (slot_busy == 2'b11) |-> (slot_entry_r[0] != slot_entry_r[1]));

  a_slot_free_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_qual |-> !slot_busy[acq_slot_r]);

  a_one_beat_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(slot_llr_take[0] && slot_llr_take[1]));

  a_arm_only_in_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_det_arm |-> searching);

  // A trigger armed in the last sample times before the front took a qualification arrives in
  // acquisition and is not taken, so the check holds only while the front still searches.
  a_armed_trigger_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_trig && !trig_pend_r && !i_qual && !i_rej && !i_flush && searching &&
     arm_taken_r[trig_sample]) |=>
    (trig_pend_r && trig_in_r))
  else $error("fgr_ctl_seq: trigger of an armed sample time not taken");

  a_flush_to_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |=> (front_r == F_IDLE));

  a_timeout_to_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) timeout_now |=> (front_r == F_IDLE));

  a_end_leaves_acq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((front_r == F_ACQ) && slot_ended[acq_slot_r] && !i_flush) |=> (front_r == F_IDLE));

  a_timing_fail_searches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (tim_bad && !advance && !i_flush) |=> searching);

  a_idle_moves_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((front_r == F_IDLE) && (waiting_r != '0) && !i_flush) |=>
    ((front_r == F_SWAP) || (front_r == F_WAIT)));

  a_wait_searches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((front_r == F_WAIT) && window_open && free_slot_any && !i_flush) |=> searching);

  a_front_wd_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((front_r == F_ACQ) || trig_pend_r) |-> (front_wd_r <= wd_limit - 1'b1));

  a_front_no_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) front_stall_r <= 3'd3);

  for (genvar s = 0; s < 2; s++) begin : g_slot_bound
    a_burst_watchdog :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (slot_run[s] && !slot_ended[s] && !slot_done[s]) |-> (slot_quiet_r[s] <= BOUND_W'(wd_limit)));

    a_record_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (slot_busy[s] && !slot_rec_ready[s] && !slot_ready_seen_r[s]) |->
      (slot_quiet_r[s] <= {wd_limit, 1'b0}));
  end
`endif

`ifdef FORMAL
  // Same checks for SymbiYosys, which takes immediate assertions only
  logic reset_seen_r = 1'b0;
  logic past_run_r = 1'b0;
  logic flush_r;
  logic timeout_r;
  logic end_in_acq_r;
  logic timing_fail_r;
  logic idle_go_r;
  logic wait_go_r;
  logic [15:0] watchdog_r;
  logic [TONE_W:0] data_tones_r;

  always_ff @(posedge i_clk) begin
    reset_seen_r  <= reset_seen_r || !i_rst_n;
    past_run_r    <= i_rst_n;
    flush_r       <= i_flush;
    timeout_r     <= timeout_now;
    end_in_acq_r  <= (front_r == F_ACQ) && slot_ended[acq_slot_r] && !i_flush;
    timing_fail_r <= tim_bad && !advance && !i_flush;
    idle_go_r     <= (front_r == F_IDLE) && (waiting_r != '0) && !i_flush;
    wait_go_r     <= (front_r == F_WAIT) && window_open && free_slot_any && !i_flush;
    watchdog_r    <= i_watchdog;
    data_tones_r  <= i_data_tones;
  end

  // The bound holds for one watchdog setting. A swap that lowers it ends a
  // count already past the new limit at the next sample time instead.
  always_ff @(posedge i_clk) begin
    if (past_run_r) begin
      assume (i_watchdog == watchdog_r);
      assume (i_data_tones == data_tones_r);
    end
  end

`ifdef FGR_FV_BOUND
  // Bounds from reset, with every sample time one later than the last
  logic [SIDX_W-1:0] tick_sidx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_sidx_r <= '0;
    end else if (tick) begin
      tick_sidx_r <= i_fe_sidx;
    end
  end

  always_comb begin
    if (!reset_seen_r) begin
      assume (!i_rst_n);
    end
    assume (!i_fe_vld || i_fe_sidx == tick_sidx_r + 1'b1);
    assume (i_watchdog != '0);

    // The detector triggers only while the front searches and resolves only a pending
    // trigger. A trigger of the last armed sample times arrives after o_det_arm has fallen.
    assume (!i_trig || searching);
    assume (!(i_qual || i_rej) || trig_pend_r);

    // The equalizer asks only for data windows, which only a running slot has.
    assume (!i_sym_req_vld || slot_run[i_sym_req_slot]);

    // The stream takes a record only when it is ready.
    assume (!i_rec_done || o_rec_ready);
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && reset_seen_r) begin
      f_front_no_stall : assert (front_stall_r <= 3'd3);
      f_sample_after_tick : assert (sample_cnt_r - tick_sidx_r <= SIDX_W'(1));
      f_front_wd_bound :
      assert (!((front_r == F_ACQ) || trig_pend_r) || (front_wd_r <= wd_limit - 1'b1));
    end
  end

  // Paths of the bound that must be reachable
  logic both_busy_wait_r;
  logic swapped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      both_busy_wait_r <= 1'b0;
      swapped_r        <= 1'b0;
    end else begin
      if ((front_r == F_WAIT) && (slot_busy == 2'b11)) begin
        both_busy_wait_r <= 1'b1;
      end
      if (o_swap && slot_busy == 2'b00) begin
        swapped_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && reset_seen_r) begin
      c_both_slots_busy : cover ((front_r == F_WAIT) && (slot_busy == 2'b11));
      c_armed_after_freed_slot : cover (both_busy_wait_r && o_det_arm);
      c_armed_after_swap : cover (swapped_r && o_det_arm && (slot_busy != 2'b00));
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_slot_bound_fv
    // Lemmas on the slot's own state, so that k-induction closes
    logic [1:0]        phase;
    logic              ended;
    logic              done;
    logic              forced;
    logic              noise_open;
    logic [WD_W-1:0]   slot_wd;
    logic [SIDX_W-1:0] since_cut;
    logic              lemma_ok;

    assign phase      = g_slot[s].u_slot.phase_r;  // 1 acquisition, 2 running
    assign ended      = g_slot[s].u_slot.ended_r;
    assign done       = g_slot[s].u_slot.done_r;
    assign forced     = g_slot[s].u_slot.forced_r;
    assign noise_open = !g_slot[s].u_slot.noise_seen_r && !g_slot[s].u_slot.noise_lapsed_r;
    assign slot_wd    = g_slot[s].u_slot.watchdog_r;
    assign since_cut  = sample_cnt_r - g_slot[s].u_slot.cut_r;

    always_comb begin
      lemma_ok = phase != 2'd3;
      lemma_ok &= !(done && ended) && (!forced || ended);
      lemma_ok &= !slot_ready_seen_r[s] || done || ended;
      if (phase == 2'd2 && !ended && !(done && !noise_open)) begin
        lemma_ok &= slot_wd <= wd_limit - 1'b1;
        lemma_ok &= slot_ready_seen_r[s] || (slot_quiet_r[s] <= BOUND_W'(slot_wd));
      end
      if (phase == 2'd2 && ended && !forced) begin
        lemma_ok &= slot_wd <= wd_limit - 1'b1;
        lemma_ok &= slot_ready_seen_r[s] ||
                    (slot_quiet_r[s] <= BOUND_W'(wd_limit) + BOUND_W'(slot_wd));
        lemma_ok &= !done;
      end
      if (phase == 2'd1) begin
        lemma_ok &= !done && !forced && !g_slot[s].u_slot.range_r;
        lemma_ok &= g_slot[s].u_slot.windows_r == '0;
        lemma_ok &= g_slot[s].u_slot.granted_r == '0 && g_slot[s].u_slot.delivered_r == '0;
        lemma_ok &= g_slot[s].u_slot.answered_r >= g_slot[s].u_slot.cut_need_r;
        lemma_ok &= g_slot[s].u_slot.answered_r <= 1;
      end
      if (phase == 2'd1 && !ended) begin
        lemma_ok &= (front_r == F_ACQ) && (int'(acq_slot_r) == s) && !trig_pend_r;
        lemma_ok &= slot_quiet_r[s] <= BOUND_W'(front_wd_r);
      end
      if (phase == 2'd1 && ended && !slot_rec_ready[s] && !slot_ready_seen_r[s]) begin
        lemma_ok &= $signed(since_cut) >= 0 && $signed(since_cut) < 16;
        lemma_ok &= slot_quiet_r[s] + BOUND_W'(sample_cnt_r - tick_sidx_r) <=
                    BOUND_W'(wd_limit) + BOUND_W'(since_cut);
      end
    end

    // The cut comparison is modulo 2^32, so the proof leaves out records that wait
    // 2^31 sample times or more for the stream.
    always_comb begin
      if (phase == 2'd1 && ended) begin
        assume ($signed(since_cut) >= 0);
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rst_n && reset_seen_r) begin
        f_burst_watchdog :
        assert (!(slot_run[s] && !slot_ended[s] && !slot_done[s]) ||
                (slot_quiet_r[s] <= BOUND_W'(wd_limit)));
        f_record_bound :
        assert (!(slot_busy[s] && !slot_rec_ready[s] && !slot_ready_seen_r[s]) ||
                (slot_quiet_r[s] <= {wd_limit, 1'b0}));
        f_slot_lemmas : assert (lemma_ok);
      end
    end
  end
`else
  always_ff @(posedge i_clk) begin
    if (i_rst_n && past_run_r) begin
      f_flush_to_idle : assert (!flush_r || front_r == F_IDLE);
      f_timeout_to_idle : assert (!timeout_r || front_r == F_IDLE);
      f_end_leaves_acq : assert (!end_in_acq_r || front_r == F_IDLE);
      f_timing_fail_searches : assert (!timing_fail_r || searching);
      f_idle_moves_on : assert (!idle_go_r || front_r == F_SWAP || front_r == F_WAIT);
      f_wait_searches : assert (!wait_go_r || searching);
    end
    if (i_rst_n && reset_seen_r) begin
      f_front_wd_bounded :
      assert (!((front_r == F_ACQ) || trig_pend_r) || (front_wd_r <= wd_limit - 1'b1));
    end
  end
`endif
`endif

endmodule
