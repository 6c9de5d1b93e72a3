// Noise sums of the training and of whole bursts, and the quotients of noise and ratio.
module fgr_est_stat
  import fgr_pkg::*;
  import fgr_est_pkg::*;
#(
    parameter int NUM_CHAINS = 4,
    parameter int NACC_W     = 50,
    parameter int CNT_W      = 12,
    parameter int BSUM_W     = 60,
    parameter int BCNT_W     = 22
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic        [NUM_CHAINS-1:0]              i_mask,
    input  logic                                      i_epoch,
    input  logic                                      i_burst_start,
    input  logic                                      i_ratio_off,
    input  logic        [    SLOT_W-1:0]              i_start_slot,
    input  logic        [    SLOT_W-1:0]              i_slot,
    input  logic                                      i_active,
    input  logic                                      i_take,
    input  logic                                      i_tone_vld,
    input  fgr_tone_t                                 i_tone,
    input  fgr_tmap_t                                 i_tm,
    input  logic        [           1:0]              i_flush,
    input  logic                                      i_trained,
    input  logic        [NUM_CHAINS-1:0][        3:0] i_shift,
    input  logic                                      i_chain_end,
    input  logic        [   CHAIN_W-1:0]              i_chain,
    input  logic                                      i_moment_end,
    input  logic        [   CHAIN_W-1:0]              i_moment_chain,
    input  logic signed [NUM_CHAINS-1:0][RATIO_W-1:0] i_num_re,
    input  logic signed [NUM_CHAINS-1:0][RATIO_W-1:0] i_num_im,
    input  logic        [NUM_CHAINS-1:0][RATIO_W-1:0] i_den,
    input  logic                                      i_taken,
    input  wdiv_req_t                                 i_wdiv,
    output logic                                      o_wdiv_take,
    output wdiv_rsp_t                                 o_wdiv,
    output logic                                      o_done,
    output logic        [NUM_CHAINS-1:0][       15:0] o_noise,
    output logic        [NUM_CHAINS-1:0][        1:0] o_noise_scale,
    output fgr_cplx_t   [NUM_CHAINS-1:0]              o_ratio,
    output logic                                      o_bnoise_vld,
    output logic        [    SLOT_W-1:0]              o_bnoise_slot,
    output logic        [MAX_CHAINS-1:0][       15:0] o_bnoise
);

  // SUMS
  logic                               noise_end;
  logic [   CHAIN_W-1:0]              noise_chain;
  logic [NUM_CHAINS-1:0][ NACC_W-1:0] nacc;
  logic [NUM_CHAINS-1:0][  CNT_W-1:0] ncnt;
  logic                               job_vld;
  logic [    SLOT_W-1:0]              job_slot;
  logic [NUM_CHAINS-1:0][ BSUM_W-1:0] job_sum;
  logic [NUM_CHAINS-1:0][ BCNT_W-1:0] job_count;
  logic [NUM_CHAINS-1:0][        3:0] job_shift;
  logic                               job_cancel;
  logic                               job_done;
  logic [NUM_CHAINS-1:0][       15:0] bnoise_q;

  // A chain's training noise sum is complete two clocks after its last tone is taken.
  logic [           1:0]              noise_end_r;
  logic [           1:0]              noise_epoch_r;
  logic [           1:0][CHAIN_W-1:0] noise_chain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      noise_end_r   <= '0;
      noise_epoch_r <= '0;
      noise_chain_r <= '0;
    end else begin
      noise_end_r   <= {noise_end_r[0], i_chain_end};
      noise_epoch_r <= {noise_epoch_r[0], i_epoch};
      noise_chain_r <= {noise_chain_r[0], i_chain};
    end
  end

  assign noise_end   = noise_end_r[1] && (noise_epoch_r[1] == i_epoch);
  assign noise_chain = noise_chain_r[1];

  fgr_est_noise #(
      .NUM_CHAINS(NUM_CHAINS),
      .NOISE_W   (NACC_W),
      .COUNT_W   (CNT_W),
      .BSUM_W    (BSUM_W),
      .BCOUNT_W  (BCNT_W)
  ) u_noise (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_mask       (i_mask),
      .i_epoch      (i_epoch),
      .i_burst_start(i_burst_start),
      .i_start_slot (i_start_slot),
      .i_slot       (i_slot),
      .i_take       (i_take),
      .i_tone_vld   (i_tone_vld),
      .i_tone       (i_tone),
      .i_tm         (i_tm),
      .i_flush      (i_flush),
      .i_trained    (i_trained),
      .i_shift      (i_shift),
      .i_job_done   (job_done),
      .o_sum        (nacc),
      .o_count      (ncnt),
      .o_job_vld    (job_vld),
      .o_job_slot   (job_slot),
      .o_job_sum    (job_sum),
      .o_job_count  (job_count),
      .o_job_shift  (job_shift),
      .o_job_cancel (job_cancel)
  );

  // QUOTIENTS
  fgr_est_div #(
      .NUM_CHAINS(NUM_CHAINS),
      .NOISE_W   (NACC_W),
      .COUNT_W   (CNT_W),
      .BSUM_W    (BSUM_W),
      .BCOUNT_W  (BCNT_W)
  ) u_div (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_active      (i_active),
      .i_burst_start (i_burst_start),
      .i_ratio_off   (i_ratio_off),
      .i_epoch       (i_epoch),
      .i_mask        (i_mask),
      .i_shift       (i_shift),
      .i_noise_end   (noise_end),
      .i_noise_chain (noise_chain),
      .i_noise_sum   (nacc),
      .i_noise_count (ncnt),
      .i_moment_end  (i_moment_end),
      .i_moment_chain(i_moment_chain),
      .i_num_re      (i_num_re),
      .i_num_im      (i_num_im),
      .i_den         (i_den),
      .i_taken       (i_taken),
      .i_job_vld     (job_vld),
      .i_job_sum     (job_sum),
      .i_job_count   (job_count),
      .i_job_shift   (job_shift),
      .i_job_cancel  (job_cancel),
      .i_wdiv        (i_wdiv),
      .o_wdiv_take   (o_wdiv_take),
      .o_wdiv        (o_wdiv),
      .o_done        (o_done),
      .o_noise       (o_noise),
      .o_noise_scale (o_noise_scale),
      .o_ratio       (o_ratio),
      .o_job_done    (job_done),
      .o_bnoise_vld  (o_bnoise_vld),
      .o_bnoise      (bnoise_q)
  );

  always_comb begin
    o_bnoise = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      o_bnoise[c] = bnoise_q[c];
    end
  end

  // The slot holds past the job, so it is still valid in the clock of the pulse.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_bnoise_slot <= '0;
    end else if (job_done) begin
      o_bnoise_slot <= job_slot;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_stat_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_done, o_bnoise_vld}))
  else $error("fgr_est_stat: unknown quotient handshake");
`endif

endmodule
