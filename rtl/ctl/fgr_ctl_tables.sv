// Two banks of configuration, template, tone map and pair schedule with commit and swap.
module fgr_ctl_tables
  import fgr_pkg::*;
  import fgr_regs_pkg::*;
#(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9
) (
    input logic i_clk,
    input logic i_rst_n,

    // FIRMWARE ACCESS TO THE INACTIVE BANK
    input  logic                          i_cfg_wr,
    input  logic [       2:0]             i_cfg_idx,
    input  logic                          i_tmpl_wr,
    input  logic [       1:0]             i_tmpl_idx,
    input  logic                          i_tmap_wr,
    input  logic [TONE_W-1:0]             i_tone,
    input  logic [DATA_W-1:0]             i_wdata,
    output logic [CFG_WORDS-1:0][DATA_W-1:0] o_cfg_words,
    output logic [       3:0][DATA_W-1:0] o_tmpl_words,
    output logic [DATA_W-1:0]             o_tmap_word,

    // COMMIT AND SWAP
    input  logic i_commit,
    output logic o_commit_ok,
    output logic o_commit_pend,
    output logic o_sched_ready,
    input  logic i_swap,
    output logic o_bank,

    // ACTIVE BANK
    output fgr_cfg_t                    o_cfg,
    output logic       [TEMPLATE_W-1:0] o_template,
    input  logic       [    TONE_W-1:0] i_est_tm_addr,
    output fgr_tmap_t                   o_est_tm,
    input  logic       [    TONE_W-1:0] i_eq_tm_addr,
    output fgr_tmap_t                   o_eq_tm,
    input  logic       [   ENTRY_W-1:0] i_est_sc_addr,
    output fgr_sched_t                  o_est_sc,
    input  logic       [   ENTRY_W-1:0] i_eq_sc_addr,
    output fgr_sched_t                  o_eq_sc,
    output logic       [     ENTRY_W:0] o_sc_count,
    output logic       [     ENTRY_W:0] o_sc_pilots,
    output logic       [      TONE_W:0] o_data_tones
);

  localparam int TONES = 1 << FFT_LOG2_MAX;
  localparam int ENTRIES = (TONES / 2) + 1;
  localparam int BUCKETS = 4;
  localparam int COUNT_W = 9;
  localparam int TONE_IDX_W = FFT_LOG2_MAX;

  // Writable bits of CFG0..CFG5
  localparam logic [CFG_WORDS-1:0][DATA_W-1:0] CFG_MASK = {
    32'h0003_0FFF, 32'hFFFF_00FF, 32'h07FF_3F3F, 32'h0FFF_FFFF, 32'hFFFF_FFFF, 32'h001F_FFFF
  };
  localparam logic [CFG_WORDS-1:0][DATA_W-1:0] CFG_RESETS = {
    CFG5_RESET, CFG4_RESET, CFG3_RESET, CFG2_RESET, CFG1_RESET, CFG0_RESET
  };

  // BANK SELECT COPIES
  localparam int SEL_CFG = 0;
  localparam int SEL_TEMPLATE = 1;
  localparam int SEL_EST_TM = 2;
  localparam int SEL_EQ_TM = 3;
  localparam int SEL_EST_SC = 4;
  localparam int SEL_EQ_SC = 5;
  localparam int SEL_COUNTS = 6;
  localparam int SEL_CHECK = 7;
  localparam int SEL_BUILD = 8;
  localparam int SEL_WRITE = 9;
  localparam int SELECTS = 10;

  typedef enum logic [1:0] {
    BUILD_IDLE   = 2'd0,
    BUILD_PILOTS = 2'd1,
    BUILD_OTHERS = 2'd2
  } build_e;

  // BANK STORAGE
  logic       [        1:0][CFG_WORDS-1:0][ DATA_W-1:0] cfg_words_r;
  logic       [        1:0][        3:0][ DATA_W-1:0] tmpl_words_r;
  fgr_tmap_t  [        1:0][  TONES-1:0]              tmap_r;
  fgr_sched_t [        1:0][ENTRIES-1:0]              sched_r;
  logic       [        1:0][  ENTRY_W:0]              sc_count_r;
  logic       [        1:0][  ENTRY_W:0]              sc_pilots_r;
  logic       [        1:0][   TONE_W:0]              data_tones_r;
  logic       [        1:0][BUCKETS-1:0][COUNT_W-1:0] null_count_r;
  logic       [        1:0][BUCKETS-1:0][COUNT_W-1:0] data_count_r;

  logic                                               bank_r;
  logic       [SELECTS-1:0]                           select_r;
  logic                                               idle_check;
  logic                                               idle_build;
  logic                                               idle_write;
  logic                                               commit_pend_r;
  build_e                                             build_r;
  logic       [ TONE_W-1:0]                           build_k_r;
  logic       [  ENTRY_W:0]                           build_idx_r;
  logic       [  ENTRY_W:0]                           build_pilots_r;

  assign idle_check = ~select_r[SEL_CHECK];
  assign idle_build = ~select_r[SEL_BUILD];
  assign idle_write = ~select_r[SEL_WRITE];

  // CONFIGURATION UNPACK
  function automatic fgr_cfg_t unpack_cfg(input logic [CFG_WORDS-1:0][DATA_W-1:0] words);
    fgr_cfg_t cfg;
    cfg.fft_log2      = words[0][CFG0_FFT_LOG2_LSB+:4];
    cfg.cp            = words[0][CFG0_CP_LSB+:CP_W];
    cfg.chain_mask    = words[0][CFG0_CHAIN_MASK_LSB+:MAX_CHAINS];
    cfg.stf_reps      = words[0][CFG0_STF_REPS_LSB+:5];
    cfg.det_thresh    = words[1][CFG1_DET_THRESH_LSB+:8];
    cfg.det_plateau   = words[1][CFG1_DET_PLATEAU_LSB+:8];
    cfg.det_cw        = words[1][CFG1_DET_CW_LSB+:8];
    cfg.blank_len     = words[1][CFG1_BLANK_LEN_LSB+:8];
    cfg.sat_limit     = words[2][CFG2_SAT_LIMIT_LSB+:8];
    cfg.img_cfo_limit = words[2][CFG2_IMG_CFO_LIMIT_LSB+:16];
    cfg.fp_frac       = words[2][CFG2_FP_FRAC_LSB+:4];
    cfg.fp_window     = words[3][CFG3_FP_WINDOW_LSB+:6];
    cfg.backoff       = words[3][CFG3_BACKOFF_LSB+:6];
    cfg.lms_mu        = words[3][CFG3_LMS_MU_LSB+:4];
    cfg.lms_leak      = words[3][CFG3_LMS_LEAK_LSB+:4];
    cfg.smooth        = words[3][CFG3_SMOOTH_LSB+:3];
    cfg.iq_mu         = words[4][CFG4_IQ_MU_LSB+:4];
    cfg.dc_shift      = words[4][CFG4_DC_SHIFT_LSB+:4];
    cfg.watchdog      = words[4][CFG4_WATCHDOG_LSB+:16];
    cfg.loop_kp       = words[5][CFG5_LOOP_KP_LSB+:4];
    cfg.loop_ki       = words[5][CFG5_LOOP_KI_LSB+:4];
    cfg.drift_shift   = words[5][CFG5_DRIFT_SHIFT_LSB+:4];
    cfg.loop_en       = words[5][CFG5_LOOP_EN];
    cfg.slip_en       = words[5][CFG5_SLIP_EN];
    return cfg;
  endfunction

  function automatic logic [1:0] bucket_of(input logic [2:0] tone_high);
    if (tone_high == 3'b000) return 2'd0;
    else if (tone_high[2:1] == 2'b00) return 2'd1;
    else if (!tone_high[2]) return 2'd2;
    else return 2'd3;
  endfunction

  // COMMIT CHECK ON THE INACTIVE BANK
  logic [           3:0] next_log2;
  logic [      CP_W-1:0] next_cp;
  logic [MAX_CHAINS-1:0] next_mask;
  logic [           4:0] next_reps;
  logic [          15:0] next_watchdog;
  logic [   COUNT_W+1:0] next_nulls;
  logic [   COUNT_W+1:0] next_data;
  logic [      TONE_W:0] next_n;

  assign next_log2     = cfg_words_r[idle_check][0][CFG0_FFT_LOG2_LSB+:4];
  assign next_cp       = cfg_words_r[idle_check][0][CFG0_CP_LSB+:CP_W];
  assign next_mask     = cfg_words_r[idle_check][0][CFG0_CHAIN_MASK_LSB+:MAX_CHAINS];
  assign next_reps     = cfg_words_r[idle_check][0][CFG0_STF_REPS_LSB+:5];
  assign next_watchdog = cfg_words_r[idle_check][4][CFG4_WATCHDOG_LSB+:16];
  assign next_n        = {{TONE_W{1'b0}}, 1'b1} << next_log2;

  always_comb begin
    next_nulls = '0;
    next_data  = '0;
    for (int b = 0; b < BUCKETS; b++) begin
      if (int'(next_log2) > b + 5) begin
        next_nulls = next_nulls + (COUNT_W + 2)'(null_count_r[idle_check][b]);
        next_data  = next_data + (COUNT_W + 2)'(data_count_r[idle_check][b]);
      end
    end
  end

  logic legal_log2;
  logic legal_cp;
  logic legal_mask;
  logic legal_reps;

  assign legal_log2 = (int'(next_log2) >= FFT_LOG2_MIN) && (int'(next_log2) <= FFT_LOG2_MAX);
  assign legal_cp = (int'(next_cp) >= CP_MIN) && ((TONE_W + 1)'(next_cp) <= (next_n >> 2));
  assign legal_mask = (next_mask != '0) && ((32'(next_mask) >> NUM_CHAINS) == 0);
  assign legal_reps = (int'(next_reps) >= STF_REPS_MIN) && (int'(next_reps) <= STF_REPS_MAX);

  assign o_commit_ok = legal_log2 && legal_cp && legal_mask && legal_reps &&
                       (next_watchdog != '0) &&
                       (int'(next_nulls) >= MIN_NULL_TONES) && (next_data != '0);

  // SCHEDULE BUILDER
  logic       [    TONE_W-1:0] half_n;
  logic       [TONE_IDX_W-1:0] mirror_k;
  fgr_tone_e                   kind_lo;
  fgr_tone_e                   kind_hi;
  fgr_sched_t                  entry;
  logic                        has_pilot;
  logic                        non_null;
  logic                        take;
  logic                        last_k;

  assign half_n   = TONE_W'(next_n >> 1);
  assign mirror_k = TONE_IDX_W'(next_n - (TONE_W + 1)'(build_k_r));
  assign kind_lo  = tmap_r[idle_build][build_k_r[TONE_IDX_W-1:0]].kind;

  always_comb begin
    kind_hi    = TONE_NULL;
    entry.kind = ENT_PAIR;
    if (build_k_r == '0) begin
      entry.kind = ENT_DC;
    end else if (build_k_r == half_n) begin
      entry.kind = ENT_NYQ;
    end else begin
      kind_hi = tmap_r[idle_build][mirror_k].kind;
    end
    entry.k       = build_k_r;
    entry.kind_lo = kind_lo;
    entry.kind_hi = kind_hi;
  end

  assign has_pilot = (kind_lo == TONE_PILOT) || (kind_hi == TONE_PILOT);
  assign non_null = (kind_lo != TONE_NULL) || (kind_hi != TONE_NULL);
  assign take      = (build_r == BUILD_PILOTS) ? has_pilot :
                     (build_r == BUILD_OTHERS) ? (non_null && !has_pilot) : 1'b0;
  assign last_k = build_k_r == half_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      build_r        <= BUILD_IDLE;
      build_k_r      <= '0;
      build_idx_r    <= '0;
      build_pilots_r <= '0;
    end else if (i_commit) begin
      build_r        <= BUILD_PILOTS;
      build_k_r      <= '0;
      build_idx_r    <= '0;
      build_pilots_r <= '0;
    end else if (build_r != BUILD_IDLE) begin
      build_idx_r <= build_idx_r + (ENTRY_W + 1)'(take);
      if (last_k) begin
        build_k_r <= '0;
        if (build_r == BUILD_PILOTS) begin
          build_r        <= BUILD_OTHERS;
          build_pilots_r <= build_idx_r + (ENTRY_W + 1)'(take);
        end else begin
          build_r <= BUILD_IDLE;
        end
      end else begin
        build_k_r <= build_k_r + 1'b1;
      end
    end
  end

  // BANK STATE
  // The bank select fans out to every table read and write. Each group of loads has its own
  // copy in select_r, and every copy toggles on its own output rather than loading bank_r, so
  // synthesis keeps them apart and placement can put each near its loads.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r        <= 1'b0;
      select_r      <= '0;
      commit_pend_r <= 1'b0;
    end else begin
      if (i_commit) begin
        commit_pend_r <= 1'b1;
      end else if (i_swap) begin
        commit_pend_r <= 1'b0;
        bank_r        <= ~bank_r;
        select_r      <= ~select_r;
      end
    end
  end

  assign o_commit_pend = commit_pend_r;
  assign o_sched_ready = commit_pend_r && (build_r == BUILD_IDLE);
  assign o_bank        = bank_r;

  // BANK WRITES
  fgr_tmap_t       tmap_new;
  fgr_tone_e       old_kind;
  logic      [1:0] tmap_bucket;

  assign tmap_new    = i_wdata[5:0];
  assign old_kind    = tmap_r[idle_write][i_tone[TONE_IDX_W-1:0]].kind;
  assign tmap_bucket = bucket_of(i_tone[TONE_W-1:TONE_W-3]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < 2; b++) begin
        cfg_words_r[b]  <= CFG_RESETS;
        tmpl_words_r[b] <= '0;
        for (int t = 0; t < TONES; t++) begin
          tmap_r[b][t] <= '0;
        end
        for (int e = 0; e < ENTRIES; e++) begin
          sched_r[b][e] <= '0;
        end
        sc_count_r[b]   <= '0;
        sc_pilots_r[b]  <= '0;
        data_tones_r[b] <= '0;
        for (int u = 0; u < BUCKETS; u++) begin
          null_count_r[b][u] <= (u < 2) ? 9'd64 : (u == 2) ? 9'd128 : 9'd256;
          data_count_r[b][u] <= '0;
        end
        // Buckets beyond the build's tones hold no tone.
        for (int u = 0; u < BUCKETS; u++) begin
          if (u + 6 > FFT_LOG2_MAX) begin
            null_count_r[b][u] <= '0;
          end
        end
      end
    end else begin
      if (i_cfg_wr) begin
        cfg_words_r[idle_write][i_cfg_idx] <= i_wdata & CFG_MASK[i_cfg_idx];
      end
      if (i_tmpl_wr) begin
        tmpl_words_r[idle_write][i_tmpl_idx] <= i_wdata;
      end
      if (i_tmap_wr) begin
        tmap_r[idle_write][i_tone[TONE_IDX_W-1:0]] <= tmap_new;
        null_count_r[idle_write][tmap_bucket] <= null_count_r[idle_write][tmap_bucket]
            + COUNT_W'(tmap_new.kind == TONE_NULL) - COUNT_W'(old_kind == TONE_NULL);
        data_count_r[idle_write][tmap_bucket] <= data_count_r[idle_write][tmap_bucket]
            + COUNT_W'(tmap_new.kind == TONE_DATA) - COUNT_W'(old_kind == TONE_DATA);
      end
      if (i_commit) begin
        data_tones_r[idle_check] <= (TONE_W + 1)'(next_data);
      end
      if (take) begin
        sched_r[idle_build][build_idx_r[ENTRY_W-1:0]] <= entry;
      end
      if ((build_r == BUILD_OTHERS) && last_k) begin
        sc_count_r[idle_build]  <= build_idx_r + (ENTRY_W + 1)'(take);
        sc_pilots_r[idle_build] <= build_pilots_r;
      end
    end
  end

  // FIRMWARE READBACK
  assign o_cfg_words  = cfg_words_r[idle_write];
  assign o_tmpl_words = tmpl_words_r[idle_write];
  assign o_tmap_word  = DATA_W'(tmap_r[idle_write][i_tone[TONE_IDX_W-1:0]]);

  // ACTIVE READ PORTS
  function automatic fgr_sched_t sched_at(input logic [ENTRY_W-1:0] addr, input logic bank);
    if (int'(addr) < ENTRIES) begin
      return sched_r[bank][addr];
    end
    return '0;
  endfunction

  function automatic fgr_tmap_t tmap_at(input logic [TONE_W-1:0] addr, input logic bank);
    if (int'(addr) < TONES) begin
      return tmap_r[bank][addr[TONE_IDX_W-1:0]];
    end
    return '0;
  endfunction

  assign o_cfg = unpack_cfg(cfg_words_r[select_r[SEL_CFG]]);
  assign o_template = {
    tmpl_words_r[select_r[SEL_TEMPLATE]][3],
    tmpl_words_r[select_r[SEL_TEMPLATE]][2],
    tmpl_words_r[select_r[SEL_TEMPLATE]][1],
    tmpl_words_r[select_r[SEL_TEMPLATE]][0]
  };
  assign o_est_tm = tmap_at(i_est_tm_addr, select_r[SEL_EST_TM]);
  assign o_eq_tm = tmap_at(i_eq_tm_addr, select_r[SEL_EQ_TM]);
  assign o_est_sc = sched_at(i_est_sc_addr, select_r[SEL_EST_SC]);
  assign o_eq_sc = sched_at(i_eq_sc_addr, select_r[SEL_EQ_SC]);
  assign o_sc_count = sc_count_r[select_r[SEL_COUNTS]];
  assign o_sc_pilots = sc_pilots_r[select_r[SEL_COUNTS]];
  assign o_data_tones = data_tones_r[select_r[SEL_COUNTS]];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_write_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    commit_pend_r |-> !(i_cfg_wr || i_tmpl_wr || i_tmap_wr || i_commit));

  a_swap_needs_schedule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_swap |-> (commit_pend_r && build_r == BUILD_IDLE));

  a_schedule_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> int'(build_idx_r) < ENTRIES);

  a_tmap_kind_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tmap_wr |-> i_wdata[1:0] != 2'b11);

  a_select_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) select_r == {SELECTS{bank_r}});

  a_tone_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tmap_wr |-> int'(i_tone) < TONES);
`endif

endmodule
