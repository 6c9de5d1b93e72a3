// Control unit: registers, table banks, descriptor queue, burst sequencer and LLR stream.
module fgr_ctl
  import fgr_pkg::*;
  import fgr_regs_pkg::*;
#(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9,
    parameter int QEN_W        = 40  // detector's qualification energy
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic        o_pready,
    output logic [31:0] o_prdata,
    output logic        o_pslverr,

    // AXI4-STREAM
    output logic              o_tvalid,
    input  logic              i_tready,
    output logic [AXIS_W-1:0] o_tdata,
    output logic              o_tuser,
    output logic              o_tlast,
    output logic              o_irq,

    // CONFIGURATION AND TABLES
    output fgr_cfg_t                    o_cfg,
    output logic       [TEMPLATE_W-1:0] o_template,
    input  logic       [    TONE_W-1:0] i_est_tm_addr,
    output fgr_tmap_t                   o_est_tm,
    input  logic       [   ENTRY_W-1:0] i_eq_sc_addr,
    output fgr_sched_t                  o_eq_sc,
    output logic       [     ENTRY_W:0] o_sc_count,
    output logic       [     ENTRY_W:0] o_sc_pilots,
    output logic       [   ENTRY_W-1:0] o_sc_last,
    output logic                        o_sc_last_hi,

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

    // FRONT END
    input logic                       i_fe_vld,
    input fgr_cs_t                    i_fe_cs,
    input logic      [NUM_CHAINS-1:0] i_adc_ovr,
    input logic      [NUM_CHAINS-1:0] i_gain_step,
    input fgr_cplx_t [NUM_CHAINS-1:0] i_iq_w,

    // DETECTION
    input logic                        i_trig,
    input logic [    SIDX_W-1:0]       i_trig_start,
    input logic                        i_qual,
    input logic                        i_rej,
    input logic                        i_stf_end_vld,
    input logic [    SIDX_W-1:0]       i_stf_end,
    input logic [NUM_CHAINS-1:0][15:0] i_noise_floor,
    input logic [     QEN_W-1:0]       i_qual_energy,

    // CFO AND TIMING
    input logic                     i_nco_load,
    input logic                     i_cfo_vld,
    input logic                     i_cfo_fine,  // the report is a fine estimate
    input logic        [SLOT_W-1:0] i_cfo_slot,
    input logic signed [ NCO_W-1:0] i_cfo_inc,
    input logic                     i_ncorr_vld,
    input fgr_nco_corr_t            i_ncorr,
    input logic                     i_tim_vld,
    input logic        [SLOT_W-1:0] i_tim_slot,
    input logic        [SIDX_W-1:0] i_tim,
    input logic                     i_tim_fail,
    input logic                     i_win_vld,
    input fgr_win_t                 i_win,

    // FFT, ESTIMATION AND EQUALIZER
    input  logic                             i_fft_ovr,
    input  logic                             i_fft_sat,
    input  logic                             i_noise_vld,
    input  fgr_cplx_t [MAX_CHAINS-1:0]       i_ratio,
    input  logic                             i_img_off,
    input  logic                             i_bnoise_vld,
    input  logic      [SLOT_W-1:0]           i_bnoise_slot,
    input  logic      [MAX_CHAINS-1:0][15:0] i_bnoise,
    input  logic                             i_sym_req_vld,
    input  fgr_tag_t                         i_sym_req_tag,
    output logic                             o_sym_go,
    output logic                             o_sym_drop,

    // DEMAPPER
    input logic                  i_llr_vld,
    input fgr_llr_t              i_llr,
    input logic                  i_evm_vld,
    input logic     [SLOT_W-1:0] i_evm_slot,
    input logic     [      15:0] i_evm
);

  // Inputs and fields of the port contract that the control unit does not need.
  logic unused_inputs;
  assign unused_inputs = ^{i_pprot, i_stf_end_vld, i_stf_end, i_nco_load, i_fe_cs.chain,
                           i_fe_cs.first, i_fe_cs.clip, i_fe_cs.blank, i_win.base,
                           i_win.lead, i_win.tag.idx[NSYM_W-1:2], i_win.tag.drop, i_win.tag.exp,
                           i_sym_req_tag.idx[NSYM_W-1:2], i_sym_req_tag.last, i_sym_req_tag.drop,
                           i_sym_req_tag.exp, i_llr.tag.train, i_llr.tag.idx, i_llr.tag.last,
                           i_llr.tag.drop, i_llr.tag.exp, i_ncorr.dphase};

  // TABLE ACCESS
  logic                                        cfg_wr;
  logic        [              2:0]             cfg_idx;
  logic                                        tmpl_wr;
  logic        [              1:0]             tmpl_idx;
  logic                                        tmap_wr;
  logic                                        tmap_setup;
  logic        [       TONE_W-1:0]             tone;
  logic        [             31:0]             wdata;
  logic        [    CFG_WORDS-1:0][      31:0] cfg_words;
  logic        [              3:0][      31:0] tmpl_words;
  logic        [             31:0]             tmap_word;
  logic                                        commit;
  logic                                        commit_ok;
  logic                                        commit_pend;
  logic                                        sched_ready;
  logic                                        swap;
  logic                                        bank;
  logic        [         TONE_W:0]             data_tones;

  // SEQUENCER
  logic                                        post;
  fgr_desc_t                                   desc;
  logic                                        abort;
  logic                                        flush;
  logic        [QSTAT_COUNT_W-1:0]             queue_count;
  logic        [ STATUS_SEQ_W-1:0]             seq_state;
  logic        [              1:0]             slot_busy;
  logic        [       SIDX_W-1:0]             sample_cnt;
  logic                                        reject;

  // STREAM
  logic                                        llr_wr;
  logic        [       TONE_W+1:0]             room;
  logic        [              1:0]             slot_empty;
  logic                                        reserve;
  logic                                        release_room;
  logic        [         TONE_W:0]             release_count;
  logic                                        cur_vld;
  logic                                        cur_has_slot;
  logic        [       SLOT_W-1:0]             cur_slot;
  logic                                        rec_ready;
  fgr_status_e                                 rec_status;
  logic        [    REC_BEATS-1:0][AXIS_W-1:0] rec_beats;
  logic                                        rec_done;

  fgr_ctl_regs #(
      .NUM_CHAINS  (NUM_CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .o_pready     (o_pready),
      .o_prdata     (o_prdata),
      .o_pslverr    (o_pslverr),
      .o_cfg_wr     (cfg_wr),
      .o_cfg_idx    (cfg_idx),
      .o_tmpl_wr    (tmpl_wr),
      .o_tmpl_idx   (tmpl_idx),
      .o_tmap_wr    (tmap_wr),
      .o_tone       (tone),
      .o_wdata      (wdata),
      .i_cfg_words  (cfg_words),
      .i_tmpl_words (tmpl_words),
      .i_tmap_word  (tmap_word),
      .i_commit_ok  (commit_ok),
      .i_commit_pend(commit_pend),
      .i_bank       (bank),
      .o_commit     (commit),
      .o_post       (post),
      .o_desc       (desc),
      .o_abort      (abort),
      .o_flush      (flush),
      .i_queue_count(queue_count),
      .i_seq_state  (seq_state),
      .i_slot_busy  (slot_busy),
      .i_hold       (o_hold),
      .i_sample_cnt (sample_cnt),
      .i_adc_ovr    (i_adc_ovr != '0),
      .i_fft_ovr    (i_fft_ovr),
      .i_fft_sat    (i_fft_sat),
      .i_trig       (i_trig),
      .i_reject     (reject),
      .i_rec_done   (rec_done),
      .i_rec_status (rec_status),
      .i_swap       (swap),
      .i_iq_w       (i_iq_w),
      .i_noise_floor(i_noise_floor),
      .o_irq        (o_irq)
  );

  // A TMAP access reads its entry in the setup phase, so that the RAM's registered read is
  // ready in the access phase.
  assign tmap_setup = i_psel && !i_penable && i_paddr[11] && (i_paddr[1:0] == 2'b00) &&
                      (int'(i_paddr[10:2]) < (1 << FFT_LOG2_MAX));

  fgr_ctl_tables #(
      .NUM_CHAINS  (NUM_CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_tables (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg_wr     (cfg_wr),
      .i_cfg_idx    (cfg_idx),
      .i_tmpl_wr    (tmpl_wr),
      .i_tmpl_idx   (tmpl_idx),
      .i_tmap_setup   (tmap_setup),
      .i_tmap_setup_wr(i_pwrite),
      .i_tmap_wr    (tmap_wr),
      .i_tone       (tone),
      .i_wdata      (wdata),
      .o_cfg_words  (cfg_words),
      .o_tmpl_words (tmpl_words),
      .o_tmap_word  (tmap_word),
      .i_commit     (commit),
      .o_commit_ok  (commit_ok),
      .o_commit_pend(commit_pend),
      .o_sched_ready(sched_ready),
      .i_swap       (swap),
      .o_bank       (bank),
      .o_cfg        (o_cfg),
      .o_template   (o_template),
      .i_est_tm_addr(i_est_tm_addr),
      .o_est_tm     (o_est_tm),
      .i_eq_sc_addr (i_eq_sc_addr),
      .o_eq_sc      (o_eq_sc),
      .o_sc_count   (o_sc_count),
      .o_sc_pilots  (o_sc_pilots),
      .o_sc_last    (o_sc_last),
      .o_sc_last_hi (o_sc_last_hi),
      .o_data_tones (data_tones)
  );

  fgr_ctl_seq #(
      .NUM_CHAINS(NUM_CHAINS),
      .QEN_W     (QEN_W)
  ) u_seq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_chain_mask   (o_cfg.chain_mask),
      .i_sat_limit    (o_cfg.sat_limit),
      .i_fft_log2     (o_cfg.fft_log2),
      .i_cp           (o_cfg.cp),
      .i_watchdog     (o_cfg.watchdog),
      .i_data_tones   (data_tones),
      .i_post         (post),
      .i_desc         (desc),
      .i_commit       (commit),
      .i_abort        (abort),
      .i_flush        (flush),
      .o_queue_count  (queue_count),
      .o_seq_state    (seq_state),
      .o_slot_busy    (slot_busy),
      .o_sample_cnt   (sample_cnt),
      .i_sched_ready  (sched_ready),
      .o_swap         (swap),
      .o_plan_vld     (o_plan_vld),
      .o_plan         (o_plan),
      .o_det_arm      (o_det_arm),
      .o_trig_slot    (o_trig_slot),
      .o_acq_vld      (o_acq_vld),
      .o_acq          (o_acq),
      .o_acq_start    (o_acq_start),
      .o_flush        (o_flush),
      .o_hold         (o_hold),
      .o_iq_freeze    (o_iq_freeze),
      .o_reject       (reject),
      .i_fe_vld       (i_fe_vld),
      .i_fe_sidx      (i_fe_cs.sidx),
      .i_fe_last      (i_fe_cs.last),
      .i_fe_sat       (i_fe_cs.en && i_fe_cs.sat),
      .i_fe_en        (i_fe_cs.en),
      .i_fe_x         (i_fe_cs.x),
      .i_noise_floor  (i_noise_floor),
      .i_qual_energy  (i_qual_energy),
      .i_adc_ovr      (i_adc_ovr),
      .i_gain_step    (i_gain_step),
      .i_iq_w         (i_iq_w),
      .i_trig         (i_trig),
      .i_trig_start   (i_trig_start),
      .i_qual         (i_qual),
      .i_rej          (i_rej),
      .i_cfo_vld      (i_cfo_vld && i_cfo_fine),
      .i_cfo_slot     (i_cfo_slot),
      .i_cfo_inc      (i_cfo_inc),
      .i_trim_vld     (i_ncorr_vld),
      .i_trim_slot    (i_ncorr.slot),
      .i_trim         (i_ncorr.dinc),
      .i_tim_vld      (i_tim_vld),
      .i_tim          (i_tim),
      .i_tim_slot     (i_tim_slot),
      .i_tim_fail     (i_tim_fail),
      .i_win_vld      (i_win_vld),
      .i_win_slot     (i_win.tag.slot),
      .i_win_train    (i_win.tag.train),
      .i_win_idx      (i_win.tag.idx[1:0]),
      .i_win_last     (i_win.tag.last),
      .i_win_wend     (i_win.wend),
      .i_fft_ovr      (i_fft_ovr),
      .i_noise_vld    (i_noise_vld),
      .i_bnoise_vld   (i_bnoise_vld),
      .i_bnoise_slot  (i_bnoise_slot),
      .i_bnoise       (i_bnoise),
      .i_ratio        (i_ratio),
      .i_img_off      (i_img_off),
      .i_sym_req_vld  (i_sym_req_vld),
      .i_sym_req_slot (i_sym_req_tag.slot),
      .i_sym_req_train(i_sym_req_tag.train),
      .i_sym_req_idx  (i_sym_req_tag.idx[1:0]),
      .o_sym_go       (o_sym_go),
      .o_sym_drop     (o_sym_drop),
      .i_llr_vld      (i_llr_vld),
      .i_llr_slot     (i_llr.tag.slot),
      .i_llr_last     (i_llr.last),
      .i_evm_vld      (i_evm_vld),
      .i_evm_slot     (i_evm_slot),
      .i_evm          (i_evm),
      .o_llr_wr       (llr_wr),
      .i_room         (room),
      .i_slot_empty   (slot_empty),
      .o_reserve      (reserve),
      .o_release      (release_room),
      .o_release_count(release_count),
      .o_cur_vld      (cur_vld),
      .o_cur_has_slot (cur_has_slot),
      .o_cur_slot     (cur_slot),
      .o_rec_ready    (rec_ready),
      .o_rec_status   (rec_status),
      .o_rec_beats    (rec_beats),
      .i_rec_done     (rec_done)
  );

  fgr_ctl_out u_out (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_llr_wr       (llr_wr),
      .i_llr_slot     (i_llr.tag.slot),
      .i_llr_tone     (i_llr.tone),
      .i_llr_bits     (i_llr.llr),
      .i_reserve      (reserve),
      .i_data_tones   (data_tones),
      .i_release      (release_room),
      .i_release_count(release_count),
      .o_room         (room),
      .o_slot_empty   (slot_empty),
      .i_cur_vld      (cur_vld),
      .i_cur_has_slot (cur_has_slot),
      .i_cur_slot     (cur_slot),
      .i_rec_ready    (rec_ready),
      .i_rec_beats    (rec_beats),
      .o_rec_done     (rec_done),
      .o_tvalid       (o_tvalid),
      .i_tready       (i_tready),
      .o_tdata        (o_tdata),
      .o_tuser        (o_tuser),
      .o_tlast        (o_tlast)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_x_on_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_tvalid, o_tuser, o_tlast, o_irq, o_pready, o_pslverr}
  ));

  a_no_x_on_control :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_plan_vld, o_acq_vld, o_det_arm, o_flush, o_hold, o_iq_freeze, o_sym_go, o_sym_drop}
  ));

  a_tvalid_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_tvalid);
`endif

endmodule
