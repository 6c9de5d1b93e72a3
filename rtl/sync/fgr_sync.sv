// Sample rings, fine timing, symbol windows and prefix correlation.
module fgr_sync
  import fgr_pkg::*;
#(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input fgr_cfg_t                  i_cfg,
    input logic     [TEMPLATE_W-1:0] i_template,

    input logic                 i_cs_vld,
    input fgr_cs_t              i_cs,
    input logic                 i_load,
    input logic    [SLOT_W-1:0] i_load_slot,

    input logic                   i_acq_vld,
    input fgr_plan_t              i_acq,
    input logic      [SIDX_W-1:0] i_acq_start,
    input logic      [       1:0] i_flush,
    input logic                   i_slip_vld,
    input fgr_slip_t              i_slip,

    output logic                  o_tim_vld,
    output logic     [SLOT_W-1:0] o_tim_slot,
    output logic     [SIDX_W-1:0] o_tim,
    output logic                  o_tim_fail,
    output logic                  o_win_vld,
    output fgr_win_t              o_win,

    input  logic                     i_rd_vld,
    input  logic      [ CHAIN_W-1:0] i_rd_chain,
    input  logic      [LOG2_LIMIT:0] i_rd_addr,
    output fgr_cplx_t                o_rd_data,

    output logic                     o_cpc_vld,
    output fgr_corr_t                o_cpc,
    output logic      [  SLOT_W-1:0] o_cpc_slot,
    output logic      [NTRAIN_W-1:0] o_cpc_idx
);

  // SIZES
  localparam int RING_AW = FFT_LOG2_MAX + 1;
  localparam int RING = 1 << RING_AW;
  localparam logic [25:0] HISTORY_SPAN = 26'd63;  // lead history, blocks of 16 samples
  localparam int NUM_SLOTS = 2;
  localparam int SHIFT_W = 10;  // net slips, signed
  localparam int WIDX_W = NSYM_W + 1;
  localparam logic [SIDX_W-1:0] FINE_LAG = 16;

  // CONFIGURATION COPY
  // ctl's bank select reaches every table read port, so sync takes CFG and the
  // template one clock late. A swap never meets a burst in sync, and i_acq_vld
  // follows it by at least three clocks.
  fgr_cfg_t                  cfg_r;
  logic     [TEMPLATE_W-1:0] template_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r      <= '0;
      template_r <= '0;
    end else begin
      cfg_r      <= i_cfg;
      template_r <= i_template;
    end
  end

  // COMMON TERMS
  logic [          10:0] sym_len;
  logic [   RING_AW-1:0] fft_len;
  logic [NUM_CHAINS-1:0] write;
  logic                  se_r;  // end of sample time se_u_r
  logic [    SIDX_W-1:0] se_u_r;

  assign sym_len = (11'd1 << cfg_r.fft_log2) + 11'(cfg_r.cp);
  assign fft_len = RING_AW'(1'b1) << cfg_r.fft_log2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      se_r   <= 1'b0;
      se_u_r <= '0;
    end else begin
      se_r <= i_cs_vld && i_cs.last;
      if (i_cs_vld && i_cs.last) begin
        se_u_r <= i_cs.sidx;
      end
    end
  end

  // RINGS
  logic      [NUM_CHAINS-1:0]              cpc_rd_en;
  logic      [NUM_CHAINS-1:0][RING_AW-1:0] cpc_rd_addr;
  fgr_cplx_t [NUM_CHAINS-1:0]              ring_a_data;
  fgr_cplx_t [NUM_CHAINS-1:0]              ring_b_data;
  logic      [   CHAIN_W-1:0]              rd_chain_r;
  logic                                    rd_vld_r;

  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_ring
    logic [2*SAMPLE_W-1:0] a_rdata;
    logic [2*SAMPLE_W-1:0] b_rdata;

    assign write[c] = i_cs_vld && int'(i_cs.chain) == c;
    assign ring_a_data[c] = a_rdata;
    assign ring_b_data[c] = b_rdata;

    fgr_ram_2p #(
        .DEPTH(RING),
        .WIDTH(2 * SAMPLE_W)
    ) u_ring (
        .i_clk    (i_clk),
        .i_a_en   (write[c] || cpc_rd_en[c]),
        .i_a_we   (write[c]),
        .i_a_addr (write[c] ? i_cs.sidx[RING_AW-1:0] : cpc_rd_addr[c]),
        .i_a_wdata(i_cs.x),
        .o_a_rdata(a_rdata),
        .i_b_en   (i_rd_vld && 32'(i_rd_chain) == c),
        .i_b_we   (1'b0),
        .i_b_addr (i_rd_addr[RING_AW-1:0]),
        .i_b_wdata('0),
        .o_b_rdata(b_rdata)
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_vld_r   <= 1'b0;
      rd_chain_r <= '0;
      o_rd_data  <= '0;
    end else begin
      rd_vld_r <= i_rd_vld;
      if (i_rd_vld) begin
        rd_chain_r <= i_rd_chain;
      end
      if (rd_vld_r) begin
        o_rd_data <= ring_b_data[0];
        for (int c = 1; c < NUM_CHAINS; c++) begin
          if (int'(rd_chain_r) == c) begin
            o_rd_data <= ring_b_data[c];
          end
        end
      end
    end
  end

  // TIMING SEARCH
  logic              tim_vld;
  logic              tim_fail;
  logic              tim_withdraw;
  logic [SLOT_W-1:0] tim_slot;
  logic [SIDX_W-1:0] tim;
  logic [SIDX_W-1:0] tim_end;
  logic [       6:0] tim_spread;

  fgr_sync_xcorr #(
      .NUM_CHAINS  (NUM_CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_xcorr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (cfg_r),
      .i_template    (template_r),
      .i_cs_vld      (i_cs_vld),
      .i_cs          (i_cs),
      .i_acq_vld     (i_acq_vld),
      .i_acq_slot    (i_acq.slot),
      .i_acq_start   (i_acq_start),
      .i_acq_ntrain  (i_acq.n_train),
      .i_flush       (i_flush),
      .o_tim_vld     (tim_vld),
      .o_tim_fail    (tim_fail),
      .o_tim_withdraw(tim_withdraw),
      .o_tim_slot    (tim_slot),
      .o_tim         (tim),
      .o_tim_end     (tim_end),
      .o_tim_spread  (tim_spread)
  );

  assign o_tim_vld  = tim_vld;
  assign o_tim_fail = tim_fail;
  assign o_tim_slot = tim_slot;
  assign o_tim      = tim;

  // A withdrawn timing stops the slot's windows, prefix correlations and commit as a
  // flush does.
  logic [NUM_SLOTS-1:0] flush;

  always_comb begin
    flush = i_flush;
    if (tim_withdraw) flush[tim_slot] = 1'b1;
  end

  // SLOT STATE
  logic        [NUM_SLOTS-1:0]               plan_vld_r;
  logic        [NUM_SLOTS-1:0][NTRAIN_W-1:0] n_train_r;
  logic        [NUM_SLOTS-1:0][  NSYM_W-1:0] n_sym_r;
  logic        [NUM_SLOTS-1:0]               win_act_r;
  logic        [NUM_SLOTS-1:0][  SIDX_W-1:0] win_start_r;
  logic        [NUM_SLOTS-1:0][  WIDX_W-1:0] win_idx_r;
  logic        [NUM_SLOTS-1:0]               cpc_act_r;
  logic        [NUM_SLOTS-1:0][NTRAIN_W-1:0] cpc_idx_r;
  logic        [NUM_SLOTS-1:0][  SIDX_W-1:0] cpc_base_r;  // P_t
  logic        [NUM_SLOTS-1:0]               commit_act_r;
  logic        [NUM_SLOTS-1:0][  SIDX_W-1:0] commit_base_r;  // P_u of the candidate data symbol
  logic        [NUM_SLOTS-1:0][  WIDX_W-1:0] commit_sym_r;
  logic        [NUM_SLOTS-1:0][  SIDX_W-1:0] ready_r;  // R
  logic        [NUM_SLOTS-1:0]               ready_calc_r;
  logic        [NUM_SLOTS-1:0][  SIDX_W-1:0] tim_end_r;  // U
  logic        [NUM_SLOTS-1:0][         7:0] cpc_skip_r;  // prefix samples left out
  logic                                      owner_vld_r;
  logic        [   SLOT_W-1:0]               owner_r;
  logic        [NUM_SLOTS-1:0][ SHIFT_W-1:0] shift_r;  // net slips of the slot

  // per-slot decisions at the end of a sample time
  logic        [NUM_SLOTS-1:0]               win_due;
  logic        [NUM_SLOTS-1:0]               win_take;
  logic        [NUM_SLOTS-1:0]               cpc_due;
  logic        [NUM_SLOTS-1:0]               cpc_take;
  logic        [NUM_SLOTS-1:0]               commit_hit;
  logic        [NUM_SLOTS-1:0]               commit_fire;
  logic        [NUM_SLOTS-1:0]               commit_skip;
  logic        [NUM_SLOTS-1:0]               slip_take;
  logic signed [  SHIFT_W-1:0]               shift_late_max;
  logic signed [  SHIFT_W-1:0]               shift_early_min;

  // slips keep every window start between the prefix start and the body start
  assign shift_late_max  = SHIFT_W'(cfg_r.backoff);
  assign shift_early_min = SHIFT_W'(cfg_r.backoff) - SHIFT_W'(cfg_r.cp);
  logic                cpc_busy;
  logic [  SLOT_W-1:0] cpc_busy_slot;
  logic [  SLOT_W-1:0] commit_slot;

  // training span of the slot that gets its timing, n_train·(N+cp), and n_train·cp
  logic [NTRAIN_W-1:0] tim_train;
  logic [        13:0] train_span;
  logic [        10:0] train_cp;
  logic [        10:0] train_cp_r;

  assign tim_train  = n_train_r[tim_slot];
  assign train_span = 14'(tim_train) * 14'(sym_len);
  assign train_cp   = 11'(train_span - (14'(tim_train) << cfg_r.fft_log2));

  // prefix samples left out
  logic [7:0] skip_floor;
  logic [7:0] skip_limit;
  logic [7:0] skip_spread;
  logic [7:0] cpc_skip;

  assign skip_floor  = cfg_r.cp >> 2;
  assign skip_limit  = cfg_r.cp - 8'd4;
  assign skip_spread = (8'(tim_spread) > skip_floor) ? 8'(tim_spread) : skip_floor;
  assign cpc_skip    = (skip_spread < skip_limit) ? skip_spread : skip_limit;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      logic [SIDX_W-1:0] wend;
      logic [SIDX_W-1:0] win_diff;
      logic [SIDX_W-1:0] commit_diff;
      logic [SIDX_W-1:0] ready_diff;
      wend = win_start_r[s] + SIDX_W'(fft_len) - SIDX_W'(1'b1);
      win_diff = se_u_r - wend;
      commit_diff = se_u_r - (commit_base_r[s] - FINE_LAG);
      ready_diff = se_u_r - ready_r[s];

      // windows are checked every clock, so overdue ones leave back to back
      win_due[s] = win_act_r[s] && !win_diff[SIDX_W-1];
      // nothing of a slot starts in the clock of its flush or withdrawal
      cpc_due[s] = cpc_act_r[s] && !flush[s];
      commit_hit[s] = se_r && commit_act_r[s] && !flush[s] && !ready_calc_r[s]
                    && !commit_diff[SIDX_W-1];
      commit_fire[s] = commit_hit[s] && commit_diff == '0 && !ready_diff[SIDX_W-1];
      commit_skip[s] = commit_hit[s] && !commit_fire[s];
      slip_take[s]   = i_slip_vld && owner_vld_r && i_slip.slot == owner_r
                    && int'(owner_r) == s && win_act_r[s]
                    && (i_slip.late ? $signed(shift_r[s]) < shift_late_max :
          $signed(shift_r[s]) > shift_early_min);
    end
    win_take    = '0;
    win_take[0] = win_due[0];
    win_take[1] = win_due[1] && !win_due[0];
    cpc_take    = '0;
    if (!cpc_busy) begin
      cpc_take[0] = cpc_due[0];
      cpc_take[1] = cpc_due[1] && !cpc_due[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_vld_r    <= '0;
      n_train_r     <= '0;
      n_sym_r       <= '0;
      win_act_r     <= '0;
      win_start_r   <= '0;
      win_idx_r     <= '0;
      cpc_act_r     <= '0;
      cpc_idx_r     <= '0;
      cpc_base_r    <= '0;
      commit_act_r  <= '0;
      commit_base_r <= '0;
      commit_sym_r  <= '0;
      ready_r       <= '0;
      ready_calc_r  <= '0;
      tim_end_r     <= '0;
      cpc_skip_r    <= '0;
      owner_vld_r   <= 1'b0;
      owner_r       <= '0;
      shift_r       <= '0;
      train_cp_r    <= '0;
    end else begin
      if (tim_vld) begin
        train_cp_r <= train_cp;
      end

      if (i_load) begin
        owner_vld_r <= 1'b1;
        owner_r     <= i_load_slot;
      end

      for (int s = 0; s < NUM_SLOTS; s++) begin
        // windows
        if (win_take[s] || slip_take[s]) begin
          win_start_r[s] <= win_start_r[s]
                          + (win_take[s] ? SIDX_W'(sym_len) : '0)
                          + (slip_take[s] ? (i_slip.late ? SIDX_W'(1'b1) : '1) : '0);
        end
        if (slip_take[s]) begin
          shift_r[s] <= shift_r[s] + (i_slip.late ? SHIFT_W'(1'b1) : '1);
        end
        if (win_take[s]) begin
          win_idx_r[s] <= win_idx_r[s] + WIDX_W'(1'b1);
          if (win_idx_r[s] + WIDX_W'(1'b1) == WIDX_W'(n_train_r[s]) + WIDX_W'(n_sym_r[s])) begin
            win_act_r[s] <= 1'b0;
          end
        end

        // prefix correlation jobs
        if (cpc_take[s]) begin
          cpc_idx_r[s]  <= cpc_idx_r[s] + NTRAIN_W'(1'b1);
          cpc_base_r[s] <= cpc_base_r[s] + SIDX_W'(sym_len);
          if (cpc_idx_r[s] + NTRAIN_W'(1'b1) == n_train_r[s]) begin
            cpc_act_r[s] <= 1'b0;
          end
        end

        // R = max(e_last, U) + n_train * cp + 2, where e_last = P_n - 1
        if (ready_calc_r[s]) begin
          logic [SIDX_W-1:0] last_end;
          logic [SIDX_W-1:0] later;
          logic [SIDX_W-1:0] diff;
          last_end = commit_base_r[s] - SIDX_W'(1'b1);
          diff     = last_end - tim_end_r[s];
          later    = diff[SIDX_W-1] ? tim_end_r[s] : last_end;
          ready_r[s]      <= later + SIDX_W'(train_cp_r) + SIDX_W'(2'd2);
          ready_calc_r[s] <= 1'b0;
        end

        // commit
        if (commit_fire[s]) begin
          commit_act_r[s] <= 1'b0;
        end else if (commit_skip[s]) begin
          commit_base_r[s] <= commit_base_r[s] + SIDX_W'(sym_len);
          commit_sym_r[s]  <= commit_sym_r[s] + WIDX_W'(1'b1);
          if (commit_sym_r[s] + WIDX_W'(1'b1) == WIDX_W'(n_train_r[s]) + WIDX_W'(n_sym_r[s])) begin
            commit_act_r[s] <= 1'b0;
          end
        end

        // new plan and timing
        if (i_acq_vld && int'(i_acq.slot) == s) begin
          plan_vld_r[s]   <= 1'b1;
          n_train_r[s]    <= i_acq.n_train;
          n_sym_r[s]      <= i_acq.n_sym;
          win_act_r[s]    <= 1'b0;
          cpc_act_r[s]    <= 1'b0;
          commit_act_r[s] <= 1'b0;
          shift_r[s]      <= '0;
        end
        if (tim_vld && int'(tim_slot) == s && plan_vld_r[s]) begin
          logic [SIDX_W-1:0] body;
          body = tim + SIDX_W'(cfg_r.backoff);
          win_act_r[s] <= 1'b1;
          win_start_r[s] <= tim;
          win_idx_r[s] <= '0;
          shift_r[s] <= '0;
          cpc_act_r[s] <= n_train_r[s] != '0;
          cpc_idx_r[s] <= '0;
          cpc_base_r[s] <= body - SIDX_W'(cfg_r.cp);
          commit_act_r[s] <= n_sym_r[s] != '0 && n_train_r[s] != '0;
          commit_base_r[s] <= body - SIDX_W'(cfg_r.cp) + SIDX_W'(train_span);
          commit_sym_r[s] <= WIDX_W'(n_train_r[s]);
          tim_end_r[s] <= tim_end;
          cpc_skip_r[s] <= cpc_skip;
          ready_calc_r[s] <= 1'b1;
        end
        if (flush[s]) begin
          plan_vld_r[s]   <= 1'b0;
          win_act_r[s]    <= 1'b0;
          cpc_act_r[s]    <= 1'b0;
          commit_act_r[s] <= 1'b0;
        end
      end
    end
  end

  // PREFIX CORRELATION
  logic cpc_replan;
  logic cpc_start;
  logic [SLOT_W-1:0] cpc_start_slot;
  logic cpc_abort;

  assign cpc_replan     = i_acq_vld && i_acq.slot == cpc_busy_slot;
  assign cpc_start      = |cpc_take;
  assign cpc_start_slot = cpc_take[1];
  assign cpc_abort      = cpc_busy && (flush[cpc_busy_slot] || cpc_replan);
  assign commit_slot    = !commit_fire[0];

  fgr_sync_cpc #(
      .NUM_CHAINS(NUM_CHAINS),
      .RING_AW   (RING_AW)
  ) u_cpc (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (cfg_r),
      .i_start      (cpc_start),
      .i_slot       (cpc_start_slot),
      .i_idx        (cpc_idx_r[cpc_start_slot]),
      .i_base       (cpc_base_r[cpc_start_slot] + SIDX_W'(cpc_skip_r[cpc_start_slot])),
      .i_len        (cfg_r.cp - cpc_skip_r[cpc_start_slot]),
      .i_end        (se_u_r),
      .i_abort      (cpc_abort),
      .i_blocked    (write),
      .o_rd_en      (cpc_rd_en),
      .o_rd_addr    (cpc_rd_addr),
      .i_rd_data    (ring_a_data),
      .i_commit     (|commit_fire),
      .i_commit_slot(commit_slot),
      .i_flush      (flush),
      .o_busy       (cpc_busy),
      .o_busy_slot  (cpc_busy_slot),
      .o_cpc_vld    (o_cpc_vld),
      .o_cpc        (o_cpc),
      .o_cpc_slot   (o_cpc_slot),
      .o_cpc_idx    (o_cpc_idx)
  );

  // WINDOW LEAD
  logic     [SLOT_W-1:0] take_slot;
  logic     [SIDX_W-1:0] take_start;
  logic     [WIDX_W-1:0] take_idx;
  logic     [WIDX_W-1:0] take_data_idx;
  logic                  take_train;
  fgr_win_t              take_win;

  assign take_slot     = win_take[1];
  assign take_start    = win_start_r[take_slot];
  assign take_idx      = win_idx_r[take_slot];
  assign take_data_idx = take_idx - WIDX_W'(n_train_r[take_slot]);
  assign take_train    = take_idx < WIDX_W'(n_train_r[take_slot]);

  always_comb begin
    take_win = '0;
    take_win.tag.slot = take_slot;
    take_win.tag.train = take_train;
    take_win.tag.idx = take_train ? NSYM_W'(take_idx) : NSYM_W'(take_data_idx);
    take_win.tag.last = !take_train && take_data_idx == WIDX_W'(n_sym_r[take_slot]) - WIDX_W'(1'b1);
    take_win.wend = take_start + SIDX_W'(fft_len) - SIDX_W'(1'b1);
    take_win.base[RING_AW-1:0] = take_start[RING_AW-1:0];
  end

  fgr_sync_lead #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_lead (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_cs_vld  (i_cs_vld),
      .i_cs      (i_cs),
      .i_se      (se_r),
      .i_end_blk (se_u_r[9:4]),
      .i_flush   (flush),
      .i_take    (|win_take),
      .i_take_win(take_win),
      .i_take_blk(take_start[9:4]),
      .o_win_vld (o_win_vld),
      .o_win     (o_win)
  );

  // plan fields that sync does not need
  logic unused;
  assign unused = ^{i_acq.mod, i_acq.tag, i_rd_addr};

  // ASSERTIONS
`ifndef SYNTHESIS
  // training grid of each slot, T + s·(N+cp), for the window bound
  logic [NUM_SLOTS-1:0][SIDX_W-1:0] grid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grid_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (tim_vld && int'(tim_slot) == s && plan_vld_r[s]) begin
          grid_r[s] <= tim;
        end else if (win_take[s]) begin
          grid_r[s] <= grid_r[s] + SIDX_W'(sym_len);
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slip_check
    logic signed [SIDX_W-1:0] offset;
    assign offset = $signed(win_start_r[s] - grid_r[s]);

    a_window_in_prefix :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        win_take[s] |-> offset >= SIDX_W'(shift_early_min) && offset <= SIDX_W'(shift_late_max))
    else $error("fgr_sync: window of slot %0d moved outside its prefix", s);

    a_slip_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        slip_take[s] |-> owner_vld_r && int'(owner_r) == s && int'(i_slip.slot) == s)
    else $error("fgr_sync: slip taken for a slot that does not own the windows");
  end

  logic [SIDX_W-1:0] known_now;
  assign known_now = tim_end - se_u_r;

  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_tim_vld, o_tim_fail, o_win_vld, o_cpc_vld}
  ))
  else $error("fgr_sync: unknown event output");

  a_win_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_win_vld |-> !$isunknown(o_win))
  else $error("fgr_sync: unknown window");

  a_rd_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_rd_data))
  else $error("fgr_sync: unknown ring read data");

  a_window_in_history :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    |win_take |-> (se_u_r[4+:26] - take_start[4+:26]) < HISTORY_SPAN)
  else $error("fgr_sync: window start older than the lead history");

  a_commit_after_cpc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    |commit_fire |-> !(cpc_busy && cpc_busy_slot == commit_slot) && !cpc_act_r[commit_slot])
  else $error("fgr_sync: commit before the prefix correlations finished");

  a_result_before_u :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tim_vld |-> !known_now[SIDX_W-1])
  else $error("fgr_sync: timing result after the end of sample time U");

  a_one_cpc_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(commit_fire[0] && commit_fire[1]))
  else $error("fgr_sync: two commits in one clock");
`endif

endmodule
