// OFDM burst receiver top level: front end, FFT, joint equalizer, demapper and control.
module fgr_top
  import fgr_pkg::*;
#(
  parameter int NUM_CHAINS   = 4,
  parameter int FFT_LOG2_MAX = 9
) (
  input  logic                              i_clk,
  input  logic                              i_rst_n,

  // APB4
  input  logic                              i_psel,
  input  logic                              i_penable,
  input  logic                              i_pwrite,
  input  logic [11:0]                       i_paddr,
  input  logic [31:0]                       i_pwdata,
  input  logic [3:0]                        i_pstrb,
  input  logic [2:0]                        i_pprot,
  output logic                              o_pready,
  output logic [31:0]                       o_prdata,
  output logic                              o_pslverr,

  // ADC and AGC
  input  logic [NUM_CHAINS-1:0]             i_adc_stb,
  input  logic [NUM_CHAINS-1:0][ADC_W-1:0]  i_adc_i,
  input  logic [NUM_CHAINS-1:0][ADC_W-1:0]  i_adc_q,
  input  logic [NUM_CHAINS-1:0][AGC_W-1:0]  i_agc_gain,
  output logic                              o_agc_hold,

  // AXI4-STREAM
  output logic                              o_tvalid,
  input  logic                              i_tready,
  output logic [AXIS_W-1:0]                 o_tdata,
  output logic                              o_tuser,
  output logic                              o_tlast,

  output logic                              o_irq
);

  // CONFIGURATION AND TABLES
  fgr_cfg_t                          cfg;
  logic [TEMPLATE_W-1:0]             template_taps;
  logic [TONE_W-1:0]                 est_tm_addr;
  fgr_tmap_t                         est_tm;
  logic [ENTRY_W-1:0]                est_sc_addr;
  logic [ENTRY_W-1:0]                eq_sc_addr;
  fgr_sched_t                        sc;
  logic                              sc_lent;
  logic [ENTRY_W:0]                  sc_count;
  logic [ENTRY_W:0]                  sc_pilots;
  logic [ENTRY_W-1:0]                sc_last;
  logic                              sc_last_hi;

  // BURST CONTROL
  logic                              plan_vld;
  fgr_plan_t                         plan;
  logic                              det_arm;
  logic [SLOT_W-1:0]                 trig_slot;
  logic                              acq_vld;
  fgr_plan_t                         acq;
  logic [SIDX_W-1:0]                 acq_start;
  logic [1:0]                        flush;
  logic                              hold;
  logic                              iq_freeze;
  logic                              sym_go;
  logic                              sym_drop;

  // FRONT END
  logic                              fe_vld;
  fgr_cs_t                           fe_cs;
  logic [NUM_CHAINS-1:0]             adc_ovr;
  logic [NUM_CHAINS-1:0]             gain_step;
  fgr_cplx_t [NUM_CHAINS-1:0]        iq_w;

  // DETECTION
  logic                              trig;
  logic [SIDX_W-1:0]                 trig_start;
  logic                              qual;
  logic                              rej;
  logic                              r16_vld;
  fgr_corr_t                         r16;
  logic                              stf_end_vld;
  logic [SIDX_W-1:0]                 stf_end;
  logic [NUM_CHAINS-1:0][15:0]       noise_floor;
  logic [                39:0]       qual_energy;  // det's default QEN_W

  // CFO
  logic                              rot_vld;
  fgr_cs_t                           rot_cs;
  logic                              nco_load;
  logic [SLOT_W-1:0]                 nco_load_slot;
  logic                              cfo_vld;
  logic signed [NCO_W-1:0]           cfo_inc;
  logic        [SLOT_W-1:0]          cfo_slot;
  logic signed [NCO_W-1:0]           nco_inc;
  logic                              tph_vld;
  logic [NTRAIN_W-1:0]               tph_idx;
  logic signed [ANGLE_W-1:0]         tph;
  logic                              cph_vld;
  logic [SLOT_W-1:0]                 cph_slot;
  logic signed [ANGLE_W-1:0]         cph;

  // SYNC
  logic                              tim_vld;
  logic [SLOT_W-1:0]                 tim_slot;
  logic [SIDX_W-1:0]                 tim;
  logic                              tim_fail;
  logic                              win_vld;
  fgr_win_t                          win;
  logic                              ring_rd_vld;
  logic [CHAIN_W-1:0]                ring_rd_chain;
  logic [LOG2_LIMIT:0]               ring_rd_addr;
  fgr_cplx_t                         ring_rd_data;
  logic                              cpc_vld;
  fgr_corr_t                         cpc;
  logic [SLOT_W-1:0]                 cpc_slot;
  logic [NTRAIN_W-1:0]               cpc_idx;

  // FFT
  logic                              tone_vld;
  fgr_tone_t                         tone;
  logic                              tb_rd_vld;
  logic                              tb_rd_pp;
  logic [CHAIN_W-1:0]                tb_rd_chain;
  logic [TONE_W-1:0]                 tb_rd_k;
  fgr_cplx_t                         tb_lo;
  fgr_cplx_t                         tb_hi;
  logic                              tb_done_vld;
  logic                              tb_done_pp;
  fgr_tag_t                          tb_done_tag;
  logic                              tb_rel_vld;
  logic                              tb_rel_pp;
  logic                              fft_ovr;
  logic                              fft_sat;

  // ESTIMATION
  logic                              eq_ready;
  logic                              est_vld;
  fgr_est_t                          est;
  logic                              noise_vld;
  logic [MAX_CHAINS-1:0][15:0]       noise;
  logic                              bnoise_vld;
  logic [SLOT_W-1:0]                 bnoise_slot;
  logic [MAX_CHAINS-1:0][15:0]       bnoise;
  fgr_cplx_t [MAX_CHAINS-1:0]        ratio;
  logic [MAX_CHAINS-1:0][EXP_W-1:0]  texp;
  logic                              img_off;

  // EQUALIZER AND PILOTS
  logic                              sym_req_vld;
  fgr_tag_t                          sym_req_tag;
  logic                              pil_vld;
  fgr_pil_t                          pil;
  logic                              pc_vld;
  fgr_pcorr_t                        pc;
  logic                              ncorr_vld;
  fgr_nco_corr_t                     ncorr;
  logic                              slip_vld;
  fgr_slip_t                         slip;
  logic                              dt_vld;
  fgr_dtone_t                        dt;

  // DEMAPPER
  logic                              llr_vld;
  fgr_llr_t                          llr;
  logic                              evm_vld;
  logic [SLOT_W-1:0]                 evm_slot;
  logic [15:0]                       evm;

  fgr_fe #(
    .NUM_CHAINS (NUM_CHAINS)
  ) u_fe (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_cfg        (cfg),
    .i_adc_stb    (i_adc_stb),
    .i_adc_i      (i_adc_i),
    .i_adc_q      (i_adc_q),
    .i_agc_gain   (i_agc_gain),
    .i_hold       (hold),
    .i_iq_freeze  (iq_freeze),
    .o_agc_hold   (o_agc_hold),
    .o_cs_vld     (fe_vld),
    .o_cs         (fe_cs),
    .o_adc_ovr    (adc_ovr),
    .o_gain_step  (gain_step),
    .o_iq_w       (iq_w)
  );

  fgr_det #(
    .NUM_CHAINS (NUM_CHAINS)
  ) u_det (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_cfg         (cfg),
    .i_cs_vld      (fe_vld),
    .i_cs          (fe_cs),
    .i_arm         (det_arm),
    .i_hold        (hold),
    .o_trig        (trig),
    .o_trig_start  (trig_start),
    .o_qual        (qual),
    .o_rej         (rej),
    .o_r16_vld     (r16_vld),
    .o_r16         (r16),
    .o_stf_end_vld (stf_end_vld),
    .o_stf_end     (stf_end),
    .o_qual_energy (qual_energy),
    .o_floor       (noise_floor)
  );

  fgr_cfo #(
    .NUM_CHAINS (NUM_CHAINS)
  ) u_cfo (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_cfg        (cfg),
    .i_cs_vld     (fe_vld),
    .i_cs         (fe_cs),
    .i_r16_vld    (r16_vld),
    .i_r16        (r16),
    .i_trig_slot  (trig_slot),
    .i_cpc_vld    (cpc_vld),
    .i_cpc        (cpc),
    .i_cpc_slot   (cpc_slot),
    .i_cpc_idx    (cpc_idx),
    .i_ncorr_vld  (ncorr_vld),
    .i_ncorr      (ncorr),
    .i_win_vld    (win_vld),
    .i_win        (win),
    .o_cs_vld     (rot_vld),
    .o_cs         (rot_cs),
    .o_load       (nco_load),
    .o_load_slot  (nco_load_slot),
    .o_cfo_vld    (cfo_vld),
    .o_cfo_inc    (cfo_inc),
    .o_cfo_slot   (cfo_slot),
    .o_nco_inc    (nco_inc),
    .o_tph_vld    (tph_vld),
    .o_tph_idx    (tph_idx),
    .o_tph        (tph),
    .o_cph_vld    (cph_vld),
    .o_cph_slot   (cph_slot),
    .o_cph        (cph)
  );

  fgr_sync #(
    .NUM_CHAINS   (NUM_CHAINS),
    .FFT_LOG2_MAX (FFT_LOG2_MAX)
  ) u_sync (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_cfg        (cfg),
    .i_template   (template_taps),
    .i_cs_vld     (rot_vld),
    .i_cs         (rot_cs),
    .i_load       (nco_load),
    .i_load_slot  (nco_load_slot),
    .i_acq_vld    (acq_vld),
    .i_acq        (acq),
    .i_acq_start  (acq_start),
    .i_flush      (flush),
    .i_slip_vld   (slip_vld),
    .i_slip       (slip),
    .o_tim_vld    (tim_vld),
    .o_tim_slot   (tim_slot),
    .o_tim        (tim),
    .o_tim_fail   (tim_fail),
    .o_win_vld    (win_vld),
    .o_win        (win),
    .i_rd_vld     (ring_rd_vld),
    .i_rd_chain   (ring_rd_chain),
    .i_rd_addr    (ring_rd_addr),
    .o_rd_data    (ring_rd_data),
    .o_cpc_vld    (cpc_vld),
    .o_cpc        (cpc),
    .o_cpc_slot   (cpc_slot),
    .o_cpc_idx    (cpc_idx)
  );

  fgr_fft #(
    .NUM_CHAINS   (NUM_CHAINS),
    .FFT_LOG2_MAX (FFT_LOG2_MAX)
  ) u_fft (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_flush        (flush),
    .i_cfg          (cfg),
    .i_win_vld      (win_vld),
    .i_win          (win),
    .o_rd_vld       (ring_rd_vld),
    .o_rd_chain     (ring_rd_chain),
    .o_rd_addr      (ring_rd_addr),
    .i_rd_data      (ring_rd_data),
    .o_tone_vld     (tone_vld),
    .o_tone         (tone),
    .i_tb_rd_vld    (tb_rd_vld),
    .i_tb_rd_pp     (tb_rd_pp),
    .i_tb_rd_chain  (tb_rd_chain),
    .i_tb_rd_k      (tb_rd_k),
    .o_tb_lo        (tb_lo),
    .o_tb_hi        (tb_hi),
    .o_tb_done_vld  (tb_done_vld),
    .o_tb_done_pp   (tb_done_pp),
    .o_tb_done_tag  (tb_done_tag),
    .i_tb_rel_vld   (tb_rel_vld),
    .i_tb_rel_pp    (tb_rel_pp),
    .o_ovr          (fft_ovr),
    .o_sat          (fft_sat)
  );

  fgr_est #(
    .NUM_CHAINS   (NUM_CHAINS),
    .FFT_LOG2_MAX (FFT_LOG2_MAX)
  ) u_est (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_cfg        (cfg),
    .i_plan_vld   (plan_vld),
    .i_plan       (plan),
    .i_flush      (flush),
    .i_tone_vld   (tone_vld),
    .i_tone       (tone),
    .i_tph_vld    (tph_vld),
    .i_tph_idx    (tph_idx),
    .i_tph        (tph),
    .i_nco_load   (nco_load),
    .i_nco_load_slot(nco_load_slot),
    .i_nco_inc    (nco_inc),
    .o_tm_addr    (est_tm_addr),
    .i_tm         (est_tm),
    .o_sc_addr    (est_sc_addr),
    .i_sc         (sc),
    .i_sc_lent    (sc_lent),
    .i_sc_count   (sc_count),
    .i_sc_pilots  (sc_pilots),
    .i_eq_ready   (eq_ready),
    .o_est_vld    (est_vld),
    .o_est        (est),
    .o_noise_vld  (noise_vld),
    .o_noise      (noise),
    .o_ratio      (ratio),
    .o_texp       (texp),
    .o_img_off    (img_off),
    .o_bnoise_vld (bnoise_vld),
    .o_bnoise_slot(bnoise_slot),
    .o_bnoise     (bnoise)
  );

  fgr_eq #(
    .NUM_CHAINS   (NUM_CHAINS),
    .FFT_LOG2_MAX (FFT_LOG2_MAX)
  ) u_eq (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cfg          (cfg),
    .i_plan_vld     (plan_vld),
    .i_plan         (plan),
    .i_flush        (flush),
    .i_est_vld      (est_vld),
    .i_est          (est),
    .i_noise_vld    (noise_vld),
    .i_noise        (noise),
    .i_texp         (texp),
    .o_eq_ready     (eq_ready),
    .i_nco_inc      (nco_inc),
    .i_fe_first     (fe_vld && fe_cs.first),
    .i_fe_sidx      (fe_cs.sidx),
    .i_win_vld      (win_vld),
    .i_win          (win),
    .i_ncorr_vld    (ncorr_vld),
    .i_ncorr        (ncorr),
    .i_fine_vld     (tph_vld),
    .i_fine_slot    (cfo_slot),
    .i_fine_inc     (cfo_inc),
    .i_cph_vld      (cph_vld),
    .i_cph_slot     (cph_slot),
    .i_cph          (cph),
    .o_sc_addr      (eq_sc_addr),
    .i_sc           (sc),
    .i_sc_count     (sc_count),
    .i_sc_pilots    (sc_pilots),
    .i_sc_last      (sc_last),
    .i_sc_last_hi   (sc_last_hi),
    .i_est_sc_addr  (est_sc_addr),
    .o_sc_lent      (sc_lent),
    .i_tb_done_vld  (tb_done_vld),
    .i_tb_done_pp   (tb_done_pp),
    .i_tb_done_tag  (tb_done_tag),
    .o_tb_rd_vld    (tb_rd_vld),
    .o_tb_rd_pp     (tb_rd_pp),
    .o_tb_rd_chain  (tb_rd_chain),
    .o_tb_rd_k      (tb_rd_k),
    .i_tb_lo        (tb_lo),
    .i_tb_hi        (tb_hi),
    .o_tb_rel_vld   (tb_rel_vld),
    .o_tb_rel_pp    (tb_rel_pp),
    .o_sym_req_vld  (sym_req_vld),
    .o_sym_req_tag  (sym_req_tag),
    .i_sym_go       (sym_go),
    .i_sym_drop     (sym_drop),
    .o_pil_vld      (pil_vld),
    .o_pil          (pil),
    .i_pc_vld       (pc_vld),
    .i_pc           (pc),
    .o_dt_vld       (dt_vld),
    .o_dt           (dt)
  );

  fgr_pilot #(
    .NUM_CHAINS   (NUM_CHAINS),
    .FFT_LOG2_MAX (FFT_LOG2_MAX)
  ) u_pilot (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_cfg        (cfg),
    .i_plan_vld   (plan_vld),
    .i_plan       (plan),
    .i_pil_vld    (pil_vld),
    .i_pil        (pil),
    .i_win_vld    (win_vld),
    .i_win        (win),
    .o_pc_vld     (pc_vld),
    .o_pc         (pc),
    .o_ncorr_vld  (ncorr_vld),
    .o_ncorr      (ncorr),
    .o_slip_vld   (slip_vld),
    .o_slip       (slip)
  );

  fgr_demap u_demap (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_dt_vld     (dt_vld),
    .i_dt         (dt),
    .o_llr_vld    (llr_vld),
    .o_llr        (llr),
    .o_evm_vld    (evm_vld),
    .o_evm_slot   (evm_slot),
    .o_evm        (evm)
  );

  fgr_ctl #(
    .NUM_CHAINS   (NUM_CHAINS),
    .FFT_LOG2_MAX (FFT_LOG2_MAX)
  ) u_ctl (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_psel         (i_psel),
    .i_penable      (i_penable),
    .i_pwrite       (i_pwrite),
    .i_paddr        (i_paddr),
    .i_pwdata       (i_pwdata),
    .i_pstrb        (i_pstrb),
    .i_pprot        (i_pprot),
    .o_pready       (o_pready),
    .o_prdata       (o_prdata),
    .o_pslverr      (o_pslverr),
    .o_tvalid       (o_tvalid),
    .i_tready       (i_tready),
    .o_tdata        (o_tdata),
    .o_tuser        (o_tuser),
    .o_tlast        (o_tlast),
    .o_irq          (o_irq),
    .o_cfg          (cfg),
    .o_template     (template_taps),
    .i_est_tm_addr  (est_tm_addr),
    .o_est_tm       (est_tm),
    .i_eq_sc_addr   (eq_sc_addr),
    .o_eq_sc        (sc),
    .o_sc_count     (sc_count),
    .o_sc_pilots    (sc_pilots),
    .o_sc_last      (sc_last),
    .o_sc_last_hi   (sc_last_hi),
    .o_plan_vld     (plan_vld),
    .o_plan         (plan),
    .o_det_arm      (det_arm),
    .o_trig_slot    (trig_slot),
    .o_acq_vld      (acq_vld),
    .o_acq          (acq),
    .o_acq_start    (acq_start),
    .o_flush        (flush),
    .o_hold         (hold),
    .o_iq_freeze    (iq_freeze),
    .i_fe_vld       (fe_vld),
    .i_fe_cs        (fe_cs),
    .i_adc_ovr      (adc_ovr),
    .i_gain_step    (gain_step),
    .i_iq_w         (iq_w),
    .i_trig         (trig),
    .i_trig_start   (trig_start),
    .i_qual         (qual),
    .i_rej          (rej),
    .i_stf_end_vld  (stf_end_vld),
    .i_stf_end      (stf_end),
    .i_noise_floor  (noise_floor),
    .i_qual_energy  (qual_energy),
    .i_nco_load     (nco_load),
    .i_cfo_vld      (cfo_vld),
    .i_cfo_fine     (tph_vld),
    .i_cfo_slot     (cfo_slot),
    .i_cfo_inc      (cfo_inc),
    .i_ncorr_vld    (ncorr_vld),
    .i_ncorr        (ncorr),
    .i_tim_vld      (tim_vld),
    .i_tim_slot     (tim_slot),
    .i_tim          (tim),
    .i_tim_fail     (tim_fail),
    .i_win_vld      (win_vld),
    .i_win          (win),
    .i_fft_ovr      (fft_ovr),
    .i_fft_sat      (fft_sat),
    .i_noise_vld    (noise_vld),
    .i_ratio        (ratio),
    .i_bnoise_vld   (bnoise_vld),
    .i_bnoise_slot  (bnoise_slot),
    .i_bnoise       (bnoise),
    .i_img_off      (img_off),
    .i_sym_req_vld  (sym_req_vld),
    .i_sym_req_tag  (sym_req_tag),
    .o_sym_go       (sym_go),
    .o_sym_drop     (sym_drop),
    .i_llr_vld      (llr_vld),
    .i_llr          (llr),
    .i_evm_vld      (evm_vld),
    .i_evm_slot     (evm_slot),
    .i_evm          (evm)
  );

endmodule
