// Null-tone powers of the training noise and of the whole-burst noise of each slot.
module fgr_est_noise
  import fgr_pkg::*;
#(
    parameter int NUM_CHAINS = 4,
    parameter int NOISE_W    = 50,
    parameter int COUNT_W    = 12,
    parameter int BSUM_W     = 60,
    parameter int BCOUNT_W   = 22
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic        [NUM_CHAINS-1:0]               i_mask,
    input  logic                                       i_epoch,
    input  logic                                       i_burst_start,
    input  logic        [    SLOT_W-1:0]               i_start_slot,
    input  logic        [    SLOT_W-1:0]               i_slot,
    input  logic                                       i_take,
    input  logic                                       i_tone_vld,
    input  fgr_tone_t                                  i_tone,
    input  fgr_tmap_t                                  i_tm,
    input  logic        [           1:0]               i_flush,
    input  logic                                       i_trained,
    input  logic        [NUM_CHAINS-1:0][         3:0] i_shift,
    input  logic                                       i_job_done,
    output logic        [NUM_CHAINS-1:0][ NOISE_W-1:0] o_sum,
    output logic        [NUM_CHAINS-1:0][ COUNT_W-1:0] o_count,
    output logic                                       o_job_vld,
    output logic        [    SLOT_W-1:0]               o_job_slot,
    output logic        [NUM_CHAINS-1:0][  BSUM_W-1:0] o_job_sum,
    output logic        [NUM_CHAINS-1:0][BCOUNT_W-1:0] o_job_count,
    output logic        [NUM_CHAINS-1:0][         3:0] o_job_shift,
    output logic                                       o_job_cancel
);

  localparam int POW_W = 32;
  localparam int SLOTS = 2 ** SLOT_W;
  localparam int INDEX_W = (NUM_CHAINS > 1) ? $clog2(NUM_CHAINS) : 1;

  // TONE CLASS
  logic                      chain_ok;
  logic                      is_null;
  logic                      data_tone;
  logic                      data_null;
  logic                      train_null;
  logic                      data_last;
  logic        [CHAIN_W-1:0] in_chain;
  logic        [INDEX_W-1:0] in_index;  // chain bit of a mask
  logic        [ SLOT_W-1:0] in_slot;
  logic signed [  EXP_W-1:0] in_exp;
  logic signed [        5:0] exp_diff;
  logic signed [        4:0] dlim;

  logic [SLOTS-1:0]                            open_r;
  logic [SLOTS-1:0]                            trained_r;
  logic [SLOTS-1:0][NUM_CHAINS-1:0]            seen_r;  // last data symbol's chains
  logic [SLOTS-1:0]                            ready_r;
  logic [SLOTS-1:0][NUM_CHAINS-1:0][EXP_W-1:0] e0_r;
  logic [SLOTS-1:0][NUM_CHAINS-1:0][      3:0] shift_r;
  logic [SLOTS-1:0][NUM_CHAINS-1:0][BSUM_W-1:0] bsum_r;
  logic [SLOTS-1:0][NUM_CHAINS-1:0][BCOUNT_W-1:0] bcount_r;

  assign in_chain = i_tone.chain;
  assign in_index = INDEX_W'(in_chain);
  assign in_slot = i_tone.tag.slot;
  assign in_exp = i_tone.tag.exp[in_chain];
  assign chain_ok = (32'(in_chain) < NUM_CHAINS) && i_mask[in_index];
  assign is_null = (i_tm.kind == TONE_NULL);
  assign data_tone = i_tone_vld && !i_tone.tag.train && !i_tone.tag.drop && chain_ok &&
      open_r[in_slot];
  assign data_null = data_tone && is_null;
  assign train_null = i_take && is_null;
  assign data_last = data_tone && i_tone.tag.last && i_tone.last;

  // The training tones of symbol 0 set the reference, so their offset is zero.
  always_comb begin
    if (i_take && i_tone.tag.idx == '0) begin
      exp_diff = 6'sd0;
    end else if (i_take) begin
      exp_diff = 6'(in_exp) - 6'(signed'(e0_r[i_slot][in_chain]));
    end else begin
      exp_diff = 6'(in_exp) - 6'(signed'(e0_r[in_slot][in_chain]));
    end
    if (exp_diff > 6'sd3) begin
      dlim = 5'sd3;
    end else if (exp_diff < -6'sd15) begin
      dlim = -5'sd15;
    end else begin
      dlim = 5'(exp_diff);
    end
  end

  // POWER
  logic                      p0_vld;
  logic                      p0_train;
  logic                      p0_epoch;
  logic        [CHAIN_W-1:0] p0_chain;
  logic        [ SLOT_W-1:0] p0_slot;
  logic signed [        4:0] p0_d;
  fgr_cplx_t                 p0_y;
  logic                      p1_vld;
  logic                      p1_train;
  logic                      p1_epoch;
  logic        [CHAIN_W-1:0] p1_chain;
  logic        [ SLOT_W-1:0] p1_slot;
  logic signed [        4:0] p1_d;
  logic        [  POW_W-1:0] p1_pow;
  logic signed [       31:0] square_re;
  logic signed [       31:0] square_im;
  logic        [ BSUM_W-1:0] aligned;

  assign square_re = p0_y.re * p0_y.re;
  assign square_im = p0_y.im * p0_y.im;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p0_vld <= 1'b0;
      p0_train <= 1'b0;
      p0_epoch <= 1'b0;
      p0_chain <= '0;
      p0_slot <= '0;
      p0_d <= '0;
      p0_y <= '0;
      p1_vld <= 1'b0;
      p1_train <= 1'b0;
      p1_epoch <= 1'b0;
      p1_chain <= '0;
      p1_slot <= '0;
      p1_d <= '0;
      p1_pow <= '0;
    end else begin
      p0_vld <= train_null || data_null;
      p0_train <= i_take;
      p0_epoch <= i_epoch;
      p0_chain <= in_chain;
      p0_slot <= i_take ? i_slot : in_slot;
      p0_d <= dlim;
      p0_y <= i_tone.y;

      p1_vld <= p0_vld;
      p1_train <= p0_train;
      p1_epoch <= p0_epoch;
      p1_chain <= p0_chain;
      p1_slot <= p0_slot;
      p1_d <= p0_d;
      p1_pow <= $unsigned(square_re) + $unsigned(square_im);
    end
  end

  assign aligned = (p1_d >= 0) ? BSUM_W'(p1_pow) << (2 * p1_d) :
      BSUM_W'(p1_pow) >> (-2 * p1_d);

  // Training sums of the current burst; powers of an abandoned burst carry its epoch.
  logic train_add;

  assign train_add = p1_vld && p1_train && (p1_epoch == i_epoch);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sum <= '0;
      o_count <= '0;
    end else if (i_burst_start) begin
      o_sum <= '0;
      o_count <= '0;
    end else if (train_add) begin
      o_sum[p1_chain] <= o_sum[p1_chain] + NOISE_W'(aligned);
      o_count[p1_chain] <= o_count[p1_chain] + 1'b1;
    end
  end

  // SLOT STATE
  logic burst_add;

  assign burst_add = p1_vld && (p1_train ? (p1_epoch == i_epoch) : open_r[p1_slot]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
      trained_r <= '0;
      seen_r <= '0;
      ready_r <= '0;
      e0_r <= '0;
      shift_r <= '0;
      bsum_r <= '0;
      bcount_r <= '0;
    end else begin
      if (burst_add) begin
        bsum_r[p1_slot][p1_chain] <= bsum_r[p1_slot][p1_chain] + aligned;
        bcount_r[p1_slot][p1_chain] <= bcount_r[p1_slot][p1_chain] + 1'b1;
      end
      if (i_take && i_tone.tag.idx == '0) begin
        e0_r[i_slot][in_chain] <= in_exp;
      end
      if (i_trained) begin
        trained_r[i_slot] <= 1'b1;
        shift_r[i_slot] <= i_shift;
      end
      if (data_last) begin
        seen_r[in_slot][in_index] <= 1'b1;
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (open_r[s] && trained_r[s] && ((seen_r[s] & i_mask) == i_mask)) begin
          ready_r[s] <= 1'b1;
        end
      end

      // a new burst restarts its slot, a flush or the finished job closes it
      if (i_burst_start) begin
        open_r[i_start_slot] <= 1'b1;
        trained_r[i_start_slot] <= 1'b0;
        seen_r[i_start_slot] <= '0;
        ready_r[i_start_slot] <= 1'b0;
        bsum_r[i_start_slot] <= '0;
        bcount_r[i_start_slot] <= '0;
      end
      if (i_job_done) begin
        open_r[o_job_slot] <= 1'b0;
        ready_r[o_job_slot] <= 1'b0;
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (i_flush[s]) begin
          open_r[s] <= 1'b0;
          ready_r[s] <= 1'b0;
        end
      end
    end
  end

  // WHOLE-BURST JOB
  // The job slot holds from the request to the quotients, and a flush of that slot
  // lets the divisions in flight finish without a pulse.
  logic job_active_r;
  logic job_cancel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_active_r <= 1'b0;
      job_cancel_r <= 1'b0;
      o_job_slot <= '0;
    end else begin
      if (i_job_done) begin
        job_active_r <= 1'b0;
      end else if (!job_active_r) begin
        for (int s = SLOTS - 1; s >= 0; s--) begin
          if (ready_r[s] && open_r[s] && !i_flush[s]) begin
            job_active_r <= 1'b1;
            o_job_slot <= SLOT_W'(s);
          end
        end
      end
      if (!job_active_r || i_job_done) begin
        job_cancel_r <= 1'b0;
      end else if (i_flush[o_job_slot]) begin
        job_cancel_r <= 1'b1;
      end
    end
  end

  assign o_job_vld = job_active_r;
  assign o_job_sum = bsum_r[o_job_slot];
  assign o_job_count = bcount_r[o_job_slot];
  assign o_job_shift = shift_r[o_job_slot];
  assign o_job_cancel = job_cancel_r || i_flush[o_job_slot];

  logic unused_ok;
  assign unused_ok = ^{i_tone.tone, i_tm.ltf, i_tm.pilot};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_count_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    burst_add |-> (bcount_r[p1_slot][p1_chain] != '1))
  else $error("fgr_est_noise: whole-burst null count overflow");

  a_job_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_job_vld, o_job_cancel}))
  else $error("fgr_est_noise: unknown control output");
`endif

endmodule
