// Drift filter, carrier loop filter and slip decision behind the pilot phase fit.
module fgr_pilot_track
  import fgr_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input fgr_cfg_t i_cfg,

    input logic      i_plan_vld,
    input fgr_plan_t i_plan,

    input  logic                      i_start,       // first pilot of a symbol at the ramp stage
    input  logic         [SLOT_W-1:0] i_start_slot,
    output logic signed [ANGLE_W-1:0] o_ramp,        // predicted ramp g of the symbol

    input logic                      i_fit_vld,
    input logic signed [ANGLE_W-1:0] i_fit_slope,
    input logic signed [ANGLE_W-1:0] i_fit_phase,
    input logic                      i_fit_skip,    // D = 0, no slope measured
    input logic              [3:0]   i_fit_shift,   // drift weight of the slope, 2^-shift

    input logic     i_win_vld,
    input fgr_win_t i_win,

    output logic          o_pc_vld,
    output fgr_pcorr_t    o_pc,
    output logic          o_ncorr_vld,
    output fgr_nco_corr_t o_ncorr,
    output logic          o_slip_vld,
    output fgr_slip_t     o_slip
);

  // WIDTHS AND BOUNDS
  localparam int NUM_SLOTS = 2 ** SLOT_W;
  localparam int PRED_W = 19;  // prediction, 2^-16 sample
  localparam int ERR_W = 24;  // measured minus predicted timing
  localparam int WIDE_W = 34;  // scaled error terms
  localparam int TAU_W = 17;
  localparam int RATE_W = 22;  // 2^-24 sample per symbol
  localparam int INT_W = 23;  // loop integrator, 2^-8 NCO increment
  localparam int TRIM_W = 17;  // increment trim of one symbol
  localparam int SHIFT_W = 10;  // net slips, signed
  localparam int HOLD_DEPTH = 4;  // releases wait three windows
  localparam int HOLD_W = $clog2(HOLD_DEPTH);
  localparam int SLIP_AHEAD = 4;  // symbols from the decision to the moved window
  localparam int RELEASE_AHEAD = SLIP_AHEAD - 1;

  localparam logic signed [TAU_W-1:0] TAU_MAX = TAU_W'((1 <<< 16) - 1);
  localparam logic signed [TAU_W-1:0] TAU_HALF = TAU_W'(1 <<< 15);
  localparam logic signed [RATE_W-1:0] RATE_MAX = RATE_W'((1 <<< 21) - 1);
  localparam logic signed [INT_W-1:0] INT_MAX = INT_W'((1 <<< 22) - 1);
  localparam logic signed [PRED_W-1:0] ONE_SAMPLE = PRED_W'(1 <<< 16);

  typedef struct packed {
    logic                     vld;
    logic [SLOT_W-1:0]        slot;
    logic [NSYM_W-1:0]        idx;
    logic                     corr;
    logic signed [ANGLE_W-1:0] dphase;
    logic signed [TRIM_W-1:0] dinc;
    logic                     slip;
    logic                     late;
  } hold_t;

  function automatic logic signed [WIDE_W-1:0] clamp(logic signed [WIDE_W-1:0] value,
                                                     logic signed [WIDE_W-1:0] limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  logic [3:0] shift_l4;  // fft_log2 - 4
  assign shift_l4 = i_cfg.fft_log2 - 4'd4;

  // BURST STATE
  logic [NUM_SLOTS-1:0]             fresh_r;
  logic [NUM_SLOTS-1:0][NSYM_W-1:0] n_sym_r;

  logic signed [ TAU_W-1:0] tau_r;
  logic signed [RATE_W-1:0] rate_r;
  logic signed [ INT_W-1:0] int_r;
  logic signed [SHIFT_W-1:0] net_r;
  logic                     slip_pend_r;
  logic                     slip_late_r;
  logic        [NSYM_W-1:0] slip_target_r;
  logic signed [PRED_W-1:0] pred_r;  // prediction for the next symbol
  logic signed [ANGLE_W-1:0] ramp_r;

  // SYMBOL START
  // A new burst starts from zero state, taken when its first symbol reaches the ramp stage.
  logic                      start_fresh;
  logic        [ SLOT_W-1:0] sym_slot_r;
  logic        [ NSYM_W-1:0] sym_idx_r;
  logic signed [ PRED_W-1:0] sym_pred_r;
  logic signed [ANGLE_W-1:0] sym_ramp_r;

  assign start_fresh = fresh_r[i_start_slot];
  assign o_ramp = !i_start ? sym_ramp_r : start_fresh ? '0 : ramp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r     <= '0;
      n_sym_r     <= '0;
      sym_slot_r  <= '0;
      sym_idx_r   <= '0;
      sym_pred_r  <= '0;
      sym_ramp_r  <= '0;
    end else begin
      if (i_start) begin
        fresh_r[i_start_slot] <= 1'b0;
        sym_slot_r  <= i_start_slot;
        sym_idx_r   <= start_fresh ? '0 : sym_idx_r + 1'b1;
        sym_pred_r  <= start_fresh ? '0 : pred_r;
        sym_ramp_r  <= o_ramp;
      end
      if (i_plan_vld) begin
        fresh_r[i_plan.slot] <= 1'b1;
        n_sym_r[i_plan.slot] <= i_plan.n_sym;
      end
    end
  end

  // DRIFT ERROR
  logic signed [ERR_W-1:0] meas;
  logic signed [ERR_W-1:0] innov;
  logic                    err_vld_r;
  logic signed [ERR_W-1:0] err_r;
  logic signed [ANGLE_W-1:0] phase_r;

  assign meas = -((ERR_W'(i_fit_slope) + ERR_W'(sym_ramp_r)) <<< shift_l4);
  assign innov = meas - ERR_W'(sym_pred_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_vld_r <= 1'b0;
      err_r     <= '0;
      phase_r   <= '0;
    end else begin
      err_vld_r <= i_fit_vld;
      if (i_fit_vld) begin
        err_r   <= i_fit_skip ? $signed(ERR_W'(0)) : innov >>> i_fit_shift;
        phase_r <= i_fit_phase;
      end
    end
  end

  // DRIFT UPDATE
  logic signed [WIDE_W-1:0] tau_wide;
  logic signed [WIDE_W-1:0] rate_wide;
  logic signed [ TAU_W-1:0] tau_nxt;
  logic signed [RATE_W-1:0] rate_nxt;
  logic        [       4:0] rate_shift;

  assign rate_shift = {i_cfg.drift_shift, 1'b1};
  assign tau_wide = WIDE_W'(sym_pred_r) + (WIDE_W'(err_r) >>> i_cfg.drift_shift);
  assign rate_wide = WIDE_W'(rate_r) + ((WIDE_W'(err_r) <<< 8) >>> rate_shift);
  assign tau_nxt = TAU_W'(clamp(tau_wide, WIDE_W'(TAU_MAX)));
  assign rate_nxt = RATE_W'(clamp(rate_wide, WIDE_W'(RATE_MAX)));

  // LOOP UPDATE
  logic signed [WIDE_W-1:0] int_wide;
  logic signed [ INT_W-1:0] int_nxt;
  logic signed [TRIM_W-1:0] trim;
  logic        [       4:0] int_shift;

  assign int_shift = 5'(i_cfg.fft_log2) + 5'(i_cfg.loop_ki);
  assign int_wide = WIDE_W'(int_r) + ((WIDE_W'(phase_r) <<< 16) >>> int_shift);
  assign int_nxt = INT_W'(clamp(int_wide, WIDE_W'(INT_MAX)));
  assign trim = TRIM_W'(int_nxt >>> 8) - TRIM_W'(int_r >>> 8);

  logic                      upd_vld_r;
  logic                      loop_on_r;
  logic signed [ANGLE_W-1:0] dphase_r;
  logic signed [ TRIM_W-1:0] dinc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pc_vld  <= 1'b0;
      o_pc      <= '0;
      upd_vld_r <= 1'b0;
      loop_on_r <= 1'b0;
      dphase_r  <= '0;
      dinc_r    <= '0;
    end else begin
      o_pc_vld  <= err_vld_r;
      upd_vld_r <= err_vld_r;
      if (err_vld_r) begin
        o_pc.phase <= phase_r;
        o_pc.slope <= ANGLE_W'((-tau_nxt) >>> shift_l4);
        loop_on_r  <= i_cfg.loop_en;
        dphase_r   <= phase_r >>> i_cfg.loop_kp;
        dinc_r     <= i_cfg.loop_en ? trim : '0;
      end
    end
  end

  // SLIP DECISION AND NEXT PREDICTION
  logic                      pend_now;
  logic                      room;
  logic                      go_late;
  logic                      go_early;
  logic                      adj_late;
  logic                      adj_early;
  logic signed [WIDE_W-1:0]  base_wide;
  logic signed [ PRED_W-1:0] pred_nxt;
  logic signed [SHIFT_W-1:0] late_max;
  logic signed [SHIFT_W-1:0] early_min;
  logic        [ NSYM_W-1:0] next_idx;

  assign late_max = SHIFT_W'(i_cfg.backoff);
  assign early_min = SHIFT_W'(i_cfg.backoff) - SHIFT_W'(i_cfg.cp);
  assign next_idx = sym_idx_r + 1'b1;
  assign pend_now = slip_pend_r && slip_target_r != sym_idx_r;
  assign room = (NSYM_W + 1)'(sym_idx_r) + (NSYM_W + 1)'(SLIP_AHEAD)
              < (NSYM_W + 1)'(n_sym_r[sym_slot_r]);
  assign go_late = i_cfg.slip_en && !pend_now && room && tau_r > TAU_HALF && net_r < late_max;
  assign go_early = i_cfg.slip_en && !pend_now && room && tau_r < -TAU_HALF
                  && net_r > early_min;
  assign adj_late = slip_pend_r && slip_late_r && slip_target_r == next_idx;
  assign adj_early = slip_pend_r && !slip_late_r && slip_target_r == next_idx;
  assign base_wide = clamp(WIDE_W'(tau_r) - (adj_late ? WIDE_W'(ONE_SAMPLE) : '0)
                           + (adj_early ? WIDE_W'(ONE_SAMPLE) : '0), WIDE_W'(TAU_MAX));
  assign pred_nxt = PRED_W'(base_wide) + PRED_W'(rate_r >>> 8);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tau_r         <= '0;
      rate_r        <= '0;
      int_r         <= '0;
      net_r         <= '0;
      slip_pend_r   <= 1'b0;
      slip_late_r   <= 1'b0;
      slip_target_r <= '0;
      pred_r        <= '0;
      ramp_r        <= '0;
    end else if (i_start && start_fresh) begin
      tau_r       <= '0;
      rate_r      <= '0;
      int_r       <= '0;
      net_r       <= '0;
      slip_pend_r <= 1'b0;
      pred_r      <= '0;
      ramp_r      <= '0;
    end else begin
      if (err_vld_r) begin
        tau_r  <= tau_nxt;
        rate_r <= rate_nxt;
        if (i_cfg.loop_en) begin
          int_r <= int_nxt;
        end
      end
      if (upd_vld_r) begin
        pred_r <= pred_nxt;
        ramp_r <= ANGLE_W'((-pred_nxt) >>> shift_l4);
        if (slip_pend_r && !pend_now) begin
          slip_pend_r <= 1'b0;
        end
        if (go_late || go_early) begin
          slip_pend_r   <= 1'b1;
          slip_late_r   <= go_late;
          slip_target_r <= sym_idx_r + NSYM_W'(SLIP_AHEAD);
          net_r         <= net_r + (go_late ? SHIFT_W'(1) : '1);
        end
      end
    end
  end

  // HELD RELEASES
  hold_t [HOLD_DEPTH-1:0] hold_r;
  hold_t                  hold_pick;
  logic  [    HOLD_W-1:0] pick_addr;
  logic  [    NSYM_W-1:0] pick_idx;
  logic                   release_hit;
  logic                   sym_tail;
  logic                   sym_final;

  // The last three data symbols have no window to wait for. Their corrections are summed and
  // sent together after the burst's last symbol, so that the record's CFO contains them.
  assign sym_tail = (NSYM_W + 1)'(sym_idx_r) + (NSYM_W + 1)'(RELEASE_AHEAD)
                  >= (NSYM_W + 1)'(n_sym_r[sym_slot_r]);
  assign sym_final = (NSYM_W + 1)'(sym_idx_r) + 1'b1 == (NSYM_W + 1)'(n_sym_r[sym_slot_r]);

  assign pick_idx = i_win.tag.idx - NSYM_W'(RELEASE_AHEAD);
  assign pick_addr = pick_idx[HOLD_W-1:0];
  assign hold_pick = hold_r[pick_addr];
  assign release_hit = i_win_vld && !i_win.tag.train
                    && i_win.tag.idx >= NSYM_W'(RELEASE_AHEAD)
                    && hold_pick.vld && hold_pick.slot == i_win.tag.slot
                    && hold_pick.idx == pick_idx;

  // TAIL SUMS
  logic                       tail_corr_r;
  logic signed [ ANGLE_W-1:0] tail_dphase_r;
  logic signed [   NCO_W-1:0] tail_dinc_r;
  logic                       tail_send;
  logic signed [ ANGLE_W-1:0] tail_dphase_nxt;
  logic signed [   NCO_W-1:0] tail_dinc_nxt;

  assign tail_send = upd_vld_r && sym_tail && sym_final && (tail_corr_r || loop_on_r);
  assign tail_dphase_nxt = tail_dphase_r + (loop_on_r ? dphase_r : '0);
  assign tail_dinc_nxt = tail_dinc_r + (loop_on_r ? NCO_W'(dinc_r) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_corr_r   <= 1'b0;
      tail_dphase_r <= '0;
      tail_dinc_r   <= '0;
    end else if (i_start && start_fresh) begin
      tail_corr_r   <= 1'b0;
      tail_dphase_r <= '0;
      tail_dinc_r   <= '0;
    end else if (upd_vld_r && sym_tail) begin
      tail_corr_r   <= !sym_final && (tail_corr_r || loop_on_r);
      tail_dphase_r <= sym_final ? '0 : tail_dphase_nxt;
      tail_dinc_r   <= sym_final ? '0 : tail_dinc_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r      <= '0;
      o_ncorr_vld <= 1'b0;
      o_ncorr     <= '0;
      o_slip_vld  <= 1'b0;
      o_slip      <= '0;
    end else begin
      o_ncorr_vld <= (release_hit && hold_pick.corr) || tail_send;
      o_slip_vld  <= release_hit && hold_pick.slip;
      if (release_hit) begin
        hold_r[pick_addr].vld <= 1'b0;
        o_ncorr.slot   <= hold_pick.slot;
        o_ncorr.dphase <= hold_pick.dphase;
        o_ncorr.dinc   <= NCO_W'(hold_pick.dinc);
        o_slip.slot    <= hold_pick.slot;
        o_slip.late    <= hold_pick.late;
      end
      if (tail_send) begin
        o_ncorr.slot   <= sym_slot_r;
        o_ncorr.dphase <= tail_dphase_nxt;
        o_ncorr.dinc   <= tail_dinc_nxt;
      end
      // a new burst on a slot drops what the slot's previous burst still holds
      if (i_plan_vld) begin
        for (int i = 0; i < HOLD_DEPTH; i++) begin
          if (hold_r[i].slot == i_plan.slot) begin
            hold_r[i].vld <= 1'b0;
          end
        end
      end
      if (upd_vld_r && !sym_tail) begin
        hold_r[sym_idx_r[HOLD_W-1:0]] <= '{
            vld: 1'b1,
            slot: sym_slot_r,
            idx: sym_idx_r,
            corr: loop_on_r,
            dphase: dphase_r,
            dinc: dinc_r,
            slip: go_late || go_early,
            late: go_late
        };
      end
    end
  end

  // fields of the configuration, plan and window that the loop does not read
  logic unused;
  assign unused = ^{i_cfg, i_plan, i_win, base_wide};

  // ASSERTIONS
`ifndef SYNTHESIS
  // latest data window of each slot, to catch a result that misses its release
  logic [NUM_SLOTS-1:0]             win_seen_r;
  logic [NUM_SLOTS-1:0][NSYM_W-1:0] win_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_seen_r <= '0;
      win_idx_r  <= '0;
    end else begin
      if (i_plan_vld) begin
        win_seen_r[i_plan.slot] <= 1'b0;
      end
      if (i_win_vld && !i_win.tag.train) begin
        win_seen_r[i_win.tag.slot] <= 1'b1;
        win_idx_r[i_win.tag.slot]  <= i_win.tag.idx;
      end
    end
  end

  a_result_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (upd_vld_r && win_seen_r[sym_slot_r]) |->
      (NSYM_W + 1)'(win_idx_r[sym_slot_r]) < (NSYM_W + 1)'(sym_idx_r) + (NSYM_W + 1)'(RELEASE_AHEAD))
  else $error("fgr_pilot_track: symbol %0d measured after the window that releases it", sym_idx_r);

  a_tail_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_send |-> !release_hit)
  else $error("fgr_pilot_track: tail correction and a window release in one clock");

  a_release_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_hit |-> hold_pick.slot == i_win.tag.slot)
  else $error("fgr_pilot_track: release for another slot");

  a_slip_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      net_r != $past(net_r) |-> net_r >= early_min && net_r <= late_max)
  else $error("fgr_pilot_track: net slips outside the prefix bound");

  a_drift_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tau_r <= TAU_MAX && tau_r >= -TAU_MAX && rate_r <= RATE_MAX && rate_r >= -RATE_MAX)
  else $error("fgr_pilot_track: drift state beyond its bound");

  a_integrator_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int_r <= INT_MAX && int_r >= -INT_MAX)
  else $error("fgr_pilot_track: loop integrator beyond its bound");

  a_start_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> !i_fit_vld && !err_vld_r && !upd_vld_r)
  else $error("fgr_pilot_track: symbol started while the previous one updates");

  a_outputs_known :
  assert property (@(posedge i_clk) !$isunknown({o_pc_vld, o_ncorr_vld, o_slip_vld}))
  else $error("fgr_pilot_track: unknown output");
`endif

endmodule
