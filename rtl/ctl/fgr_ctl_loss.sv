// Signal-loss check of data symbols against a threshold held from qualification.
module fgr_ctl_loss
  import fgr_pkg::*;
#(
    parameter int NUM_CHAINS = 4,
    parameter int QEN_W      = 40  // qualification energy
) (
    input logic i_clk,
    input logic i_rst_n,

    // SAMPLE STREAM
    input logic                   i_fe_vld,
    input logic      [SIDX_W-1:0] i_fe_sidx,
    input logic                   i_fe_last,
    input logic                   i_fe_en,
    input fgr_cplx_t              i_fe_x,

    // THRESHOLD
    input logic [MAX_CHAINS-1:0]       i_chain_mask,
    input logic [NUM_CHAINS-1:0][15:0] i_noise_floor,
    input logic [     QEN_W-1:0]       i_qual_energy,
    input logic                        i_capture,
    input logic [    SLOT_W-1:0]       i_capture_slot,
    input logic [           3:0]       i_fft_log2,

    // DATA WINDOWS
    input logic              i_win_vld,
    input logic [SLOT_W-1:0] i_win_slot,
    input logic              i_win_train,
    input logic [SIDX_W-1:0] i_win_wend,
    input logic [       1:0] i_slot_open,
    input logic [       1:0] i_slot_start,

    // LOSS EVENTS
    output logic [1:0]             o_lost,
    output logic [1:0][SIDX_W-1:0] o_lost_at
);

  localparam int Q_W = SAMPLE_W - 4;
  localparam int SQ_W = 2 * Q_W - 1;
  localparam int E_W = SQ_W + 1;
  localparam int BLOCK_W = 30;
  localparam int ENERGY_W = 32;
  localparam int FLOOR_SUM_W = 22;
  localparam int THRESH_W = 32;
  localparam int HISTORY = 16;
  localparam int HIST_W = $clog2(HISTORY);
  localparam int BIDX_W = SIDX_W - 4;
  localparam int LOSS_LAG = 16;
  localparam int LAG_MAX = 12;  // blocks between a window's last block and its read
  localparam int READ_DELAY = 3;  // clocks from a window to its history read

  // SQUARES
  logic signed [   Q_W-1:0] q_re;
  logic signed [   Q_W-1:0] q_im;
  logic                     sq_vld_r;
  logic                     sq_close_r;
  logic        [  SQ_W-1:0] sq_re_r;
  logic signed [   Q_W-1:0] sq_im_r;
  logic        [BIDX_W-1:0] sq_block_r;
  logic                     e_vld_r;
  logic                     e_close_r;
  logic        [   E_W-1:0] e_r;
  logic        [BIDX_W-1:0] e_block_r;

  assign q_re = Q_W'(i_fe_x.re >>> 4);
  assign q_im = Q_W'(i_fe_x.im >>> 4);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sq_vld_r   <= 1'b0;
      sq_close_r <= 1'b0;
      sq_re_r    <= '0;
      sq_im_r    <= '0;
      sq_block_r <= '0;
      e_vld_r    <= 1'b0;
      e_close_r  <= 1'b0;
      e_r        <= '0;
      e_block_r  <= '0;
    end else begin
      sq_vld_r   <= i_fe_vld;
      sq_close_r <= i_fe_vld && i_fe_last && (i_fe_sidx[3:0] == 4'hF);
      sq_re_r    <= (i_fe_vld && i_fe_en) ? SQ_W'(q_re * q_re) : '0;
      sq_im_r    <= (i_fe_vld && i_fe_en) ? q_im : '0;
      sq_block_r <= i_fe_sidx[SIDX_W-1:4];

      e_vld_r    <= sq_vld_r;
      e_close_r  <= sq_close_r;
      e_r        <= E_W'(sq_re_r) + E_W'(SQ_W'(sq_im_r * sq_im_r));
      e_block_r  <= sq_block_r;
    end
  end

  // BLOCK ENERGIES
  logic [BLOCK_W-1:0] acc_r;
  logic [BLOCK_W-1:0] acc_sum;
  logic [BLOCK_W-1:0] history_r    [HISTORY];
  logic [ BIDX_W-1:0] last_block_r;
  logic               block_seen_r;

  assign acc_sum = acc_r + BLOCK_W'(e_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r        <= '0;
      last_block_r <= '0;
      block_seen_r <= 1'b0;
    end else if (e_vld_r) begin
      if (e_close_r) begin
        acc_r        <= '0;
        last_block_r <= e_block_r;
        block_seen_r <= 1'b1;
      end else begin
        acc_r <= acc_sum;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < HISTORY; b++) history_r[b] <= '0;
    end else if (e_vld_r && e_close_r) begin
      history_r[e_block_r[HIST_W-1:0]] <= acc_sum;
    end
  end

  // THRESHOLD PER SLOT
  // The threshold is four times the summed floors in the units of the window energy, which
  // puts it 3 to 4 dB above the noise once the floors have settled. It is taken at the
  // qualification and held for the burst, because the floors creep up under a long burst.
  logic [FLOOR_SUM_W-1:0] floor_sum;
  logic [1:0][THRESH_W-1:0] thresh_r;

  always_comb begin
    floor_sum = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (i_chain_mask[c]) floor_sum = floor_sum + FLOOR_SUM_W'(i_noise_floor[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      thresh_r <= '0;
    end else if (i_capture) begin
      thresh_r[i_capture_slot] <= THRESH_W'(floor_sum) << 4;
    end
  end

  // WINDOW DELAY
  // The history is read three clocks after the window, because the last block of a window
  // that arrives right after its last beat is still in the squaring pipeline.
  logic                              arrive;
  logic [READ_DELAY-1:0]             delay_vld_r;
  logic [READ_DELAY-1:0][SLOT_W-1:0] delay_slot_r;
  logic [READ_DELAY-1:0][SIDX_W-1:0] delay_wend_r;

  assign arrive = i_win_vld && !i_win_train && i_slot_open[i_win_slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_vld_r  <= '0;
      delay_slot_r <= '0;
      delay_wend_r <= '0;
    end else begin
      delay_vld_r  <= {delay_vld_r[READ_DELAY-2:0], arrive};
      delay_slot_r <= {delay_slot_r[READ_DELAY-2:0], i_win_slot};
      delay_wend_r <= {delay_wend_r[READ_DELAY-2:0], i_win_wend};
    end
  end

  // WINDOW ENERGY
  logic              check;
  logic [SLOT_W-1:0] check_slot;
  logic [SIDX_W-1:0] check_wend;
  logic [BIDX_W-1:0] last_block;
  logic [HIST_W-1:0] newest_entry;
  logic [ BLOCK_W:0] pair_early;
  logic [ BLOCK_W:0] pair_late;
  logic [SIDX_W-1:0] window_len;
  logic              check_vld_r;
  logic [SLOT_W-1:0] check_slot_r;
  logic [SIDX_W-1:0] check_at_r;
  logic [SIDX_W-1:0] check_due_r;
  logic [ BLOCK_W:0] early_r;
  logic [ BLOCK_W:0] late_r;

  assign check = delay_vld_r[READ_DELAY-1];
  assign check_slot = delay_slot_r[READ_DELAY-1];
  assign check_wend = delay_wend_r[READ_DELAY-1];
  assign last_block = BIDX_W'((check_wend + 1'b1) >> 4) - 1'b1;
  assign newest_entry = last_block[HIST_W-1:0];
  assign pair_early = (BLOCK_W + 1)'(history_r[newest_entry - HIST_W'(3)]) +
                      (BLOCK_W + 1)'(history_r[newest_entry - HIST_W'(2)]);
  assign pair_late = (BLOCK_W + 1)'(history_r[newest_entry - HIST_W'(1)]) +
                     (BLOCK_W + 1)'(history_r[newest_entry]);
  assign window_len = SIDX_W'(1) << i_fft_log2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_vld_r  <= 1'b0;
      check_slot_r <= '0;
      check_at_r   <= '0;
      check_due_r  <= '0;
      early_r      <= '0;
      late_r       <= '0;
    end else begin
      check_vld_r <= check;
      if (check) begin
        check_slot_r <= check_slot;
        check_at_r   <= check_wend - window_len + 1'b1;
        check_due_r  <= check_wend + SIDX_W'(LOSS_LAG);
        early_r      <= pair_early;
        late_r       <= pair_late;
      end
    end
  end

  // VERDICT
  logic [ENERGY_W-1:0] energy;
  logic                verdict_vld_r;
  logic                verdict_lost_r;
  logic [  SLOT_W-1:0] verdict_slot_r;
  logic [  SIDX_W-1:0] verdict_at_r;
  logic [  SIDX_W-1:0] verdict_due_r;

  assign energy = ENERGY_W'(early_r) + ENERGY_W'(late_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      verdict_vld_r  <= 1'b0;
      verdict_lost_r <= 1'b0;
      verdict_slot_r <= '0;
      verdict_at_r   <= '0;
      verdict_due_r  <= '0;
    end else begin
      verdict_vld_r <= check_vld_r;
      if (check_vld_r) begin
        verdict_lost_r <= energy < ENERGY_W'(thresh_r[check_slot_r]);
        verdict_slot_r <= check_slot_r;
        verdict_at_r   <= check_at_r;
        verdict_due_r  <= check_due_r;
      end
    end
  end

  // DECISION IN SAMPLE TIME
  // A lost symbol waits for the end of sample time wend + LOSS_LAG, so the decision does not
  // depend on how late sync delivered the window.
  logic [SIDX_W-1:0]             ended_r;
  logic [SIDX_W-1:0]             ended;
  logic [       1:0]             pend_r;
  logic [       1:0][SIDX_W-1:0] due_r;
  logic [       1:0]             fire;

  assign ended = (i_fe_vld && i_fe_last) ? i_fe_sidx : ended_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ended_r <= '0;
    end else if (i_fe_vld && i_fe_last) begin
      ended_r <= i_fe_sidx;
    end
  end

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      fire[s] = pend_r[s] && ($signed(ended - due_r[s]) >= 0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r    <= '0;
      due_r     <= '0;
      o_lost    <= '0;
      o_lost_at <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        o_lost[s] <= fire[s] && !i_slot_start[s];
        if (i_slot_start[s] || fire[s]) begin
          pend_r[s] <= 1'b0;
        end else if (verdict_vld_r && verdict_lost_r && (int'(verdict_slot_r) == s) &&
                     !pend_r[s]) begin
          pend_r[s]    <= 1'b1;
          due_r[s]     <= verdict_due_r;
          o_lost_at[s] <= verdict_at_r;
        end
      end
    end
  end

  // UNUSED INPUTS
  // The qualification energy no longer sets the threshold. The port stays until the
  // sequencer stops passing it.
  logic unused_ok;
  assign unused_ok = ^i_qual_energy;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_last_block_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check |-> block_seen_r && ($signed(
      last_block_r - last_block
  ) >= 0));

  a_history_holds_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check |-> ($signed(
      last_block_r - last_block
  ) <= $signed(
      BIDX_W'(LAG_MAX)
  )));
`endif

endmodule
