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
    input  logic                             i_cfg_wr,
    input  logic [          2:0]             i_cfg_idx,
    input  logic                             i_tmpl_wr,
    input  logic [          1:0]             i_tmpl_idx,
    input  logic                             i_tmap_setup,     // TMAP access in its setup phase
    input  logic                             i_tmap_setup_wr,  // that access is a write
    input  logic                             i_tmap_wr,
    input  logic [   TONE_W-1:0]             i_tone,
    input  logic [   DATA_W-1:0]             i_wdata,
    output logic [CFG_WORDS-1:0][DATA_W-1:0] o_cfg_words,
    output logic [          3:0][DATA_W-1:0] o_tmpl_words,
    output logic [   DATA_W-1:0]             o_tmap_word,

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
    input  logic       [   ENTRY_W-1:0] i_eq_sc_addr,
    output fgr_sched_t                  o_eq_sc,
    output logic       [     ENTRY_W:0] o_sc_count,
    output logic       [     ENTRY_W:0] o_sc_pilots,
    output logic       [   ENTRY_W-1:0] o_sc_last,
    output logic                        o_sc_last_hi,
    output logic       [      TONE_W:0] o_data_tones
);

  localparam int TONES = 1 << FFT_LOG2_MAX;
  localparam int ENTRIES = (TONES / 2) + 1;
  localparam int BUCKETS = 4;
  localparam int COUNT_W = 9;
  localparam int TONE_IDX_W = FFT_LOG2_MAX;
  localparam int TMAP_BITS = $bits(fgr_tmap_t);
  localparam int LANES = 4;  // tones per tone-map word
  localparam int LANE_W = 2;
  localparam int WORDS = TONES / LANES;
  localparam int WORD_AW = TONE_IDX_W - LANE_W;
  localparam int TM_WIDTH = LANES * TMAP_BITS;
  localparam int TM_AW = WORD_AW + 1;
  localparam int SC_DEPTH = 2 * ENTRIES;
  localparam int SC_AW = $clog2(SC_DEPTH);
  localparam int SC_K_W = FFT_LOG2_MAX;  // k is at most N/2

  // Writable bits of CFG0..CFG5
  localparam logic [CFG_WORDS-1:0][DATA_W-1:0] CFG_MASK = {
    32'h0003_0FFF, 32'hFFFF_00FF, 32'h07FF_3F3F, 32'h0FFF_FFFF, 32'hFFFF_FFFF, 32'h001F_FFFF
  };
  localparam logic [CFG_WORDS-1:0][DATA_W-1:0] CFG_RESETS = {
    CFG5_RESET, CFG4_RESET, CFG3_RESET, CFG2_RESET, CFG1_RESET, CFG0_RESET
  };

  typedef fgr_tmap_t [LANES-1:0] tm_word_t;

  // A stored schedule entry leaves out its kind and its mirror, which follow from k and N.
  typedef struct packed {
    logic [SC_K_W-1:0] k;
    fgr_tone_e         kind_lo;
    fgr_tone_e         kind_hi;
    fgr_uv_e           pilot_lo;
    fgr_uv_e           pilot_hi;
  } sc_word_t;

  localparam int SC_WIDTH = $bits(sc_word_t);

  // BANK STATE
  logic bank_r;
  logic idle;
  logic commit_pend_r;

  assign idle = ~bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r        <= 1'b0;
      commit_pend_r <= 1'b0;
    end else if (i_commit) begin
      commit_pend_r <= 1'b1;
    end else if (i_swap) begin
      commit_pend_r <= 1'b0;
      bank_r        <= ~bank_r;
    end
  end

  assign o_commit_pend = commit_pend_r;
  assign o_bank        = bank_r;

  // FLOP STORAGE
  logic [CFG_WORDS-1:0][ DATA_W-1:0] cfg_active_r;
  logic [CFG_WORDS-1:0][ DATA_W-1:0] cfg_shadow_r;  // the inactive bank
  logic [          3:0][ DATA_W-1:0] tmpl_active_r;
  logic [          3:0][ DATA_W-1:0] tmpl_shadow_r;
  logic [1:0][    WORDS-1:0]              tm_valid_r;  // word written since reset
  logic [1:0][    ENTRY_W:0]              sc_count_r;
  logic [1:0][    ENTRY_W:0]              sc_pilots_r;
  logic [1:0][  ENTRY_W-1:0]              sc_last_r;
  logic [1:0]                             sc_last_hi_r;
  logic [1:0][     TONE_W:0]              data_tones_r;
  logic [1:0][  BUCKETS-1:0][COUNT_W-1:0] null_count_r;
  logic [1:0][  BUCKETS-1:0][COUNT_W-1:0] data_count_r;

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

  assign next_log2     = cfg_shadow_r[0][CFG0_FFT_LOG2_LSB+:4];
  assign next_cp       = cfg_shadow_r[0][CFG0_CP_LSB+:CP_W];
  assign next_mask     = cfg_shadow_r[0][CFG0_CHAIN_MASK_LSB+:MAX_CHAINS];
  assign next_reps     = cfg_shadow_r[0][CFG0_STF_REPS_LSB+:5];
  assign next_watchdog = cfg_shadow_r[4][CFG4_WATCHDOG_LSB+:16];
  assign next_n        = {{TONE_W{1'b0}}, 1'b1} << next_log2;

  always_comb begin
    next_nulls = '0;
    next_data  = '0;
    for (int b = 0; b < BUCKETS; b++) begin
      if (int'(next_log2) > b + 5) begin
        next_nulls = next_nulls + (COUNT_W + 2)'(null_count_r[idle][b]);
        next_data  = next_data + (COUNT_W + 2)'(data_count_r[idle][b]);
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

  function automatic fgr_tmap_t lane_of(input tm_word_t word, input logic [LANE_W-1:0] lane);
    return word[lane];
  endfunction

  // TONE-MAP RAM
  // Port A serves firmware and the schedule builder on the inactive bank, port B serves est
  // on the active bank. A firmware access reads in its setup phase, ahead of the builder, so
  // the old entry is there in the access phase.
  logic                    fw_read;
  logic                    fw_bank;
  logic                    build_read;
  logic      [WORD_AW-1:0] build_word;
  logic                    a_en;
  logic      [  TM_AW-1:0] a_addr;
  tm_word_t                a_wdata;
  tm_word_t                a_rdata;
  logic      [WORD_AW-1:0] fw_word;
  logic                    fw_valid_r;
  logic      [ LANE_W-1:0] fw_lane_r;
  tm_word_t                fw_old_word;
  fgr_tmap_t               fw_old;
  logic      [WORD_AW-1:0] est_word;
  logic                    est_valid_r;
  logic      [ LANE_W-1:0] est_lane_r;
  tm_word_t                b_rdata;

  assign fw_word = WORD_AW'(i_tone[TONE_IDX_W-1:LANE_W]);
  // The bank that is inactive in the access phase, also across a swap in the setup clock.
  assign fw_bank = i_swap ? bank_r : idle;
  // A write that will be refused for a pending commit needs no old entry.
  assign fw_read = i_tmap_setup && (!i_tmap_setup_wr || !(commit_pend_r && !i_swap));

  assign fw_old_word = fw_valid_r ? a_rdata : '0;
  assign fw_old = lane_of(fw_old_word, fw_lane_r);

  always_comb begin
    a_wdata = fw_old_word;
    a_wdata[i_tone[LANE_W-1:0]] = i_wdata[TMAP_BITS-1:0];
  end

  assign a_en = i_tmap_wr || fw_read || build_read;
  always_comb begin
    if (i_tmap_wr) begin
      a_addr = {idle, fw_word};
    end else if (fw_read) begin
      a_addr = {fw_bank, fw_word};
    end else begin
      a_addr = {idle, build_word};
    end
  end

  assign est_word = WORD_AW'(i_est_tm_addr[TONE_IDX_W-1:LANE_W]);

  fgr_ram_2p #(
      .DEPTH  (2 * WORDS),
      .WIDTH  (TM_WIDTH),
      .B_WRITE(1'b0)
  ) u_tone_map (
      .i_clk    (i_clk),
      .i_a_en   (a_en),
      .i_a_we   (i_tmap_wr),
      .i_a_addr (a_addr),
      .i_a_wdata(a_wdata),
      .o_a_rdata(a_rdata),
      .i_b_en   (1'b1),
      .i_b_we   (1'b0),
      .i_b_addr ({bank_r, est_word}),
      .i_b_wdata('0),
      .o_b_rdata(b_rdata)
  );

  // These follow the reads and need no reset, because a read is always issued before its data
  // is used, also in the first access after reset.
  always_ff @(posedge i_clk) begin
    if (fw_read) begin
      fw_valid_r <= tm_valid_r[fw_bank][fw_word];
      fw_lane_r  <= i_tone[LANE_W-1:0];
    end
    est_valid_r <= tm_valid_r[bank_r][est_word] && (int'(i_est_tm_addr) < TONES);
    est_lane_r  <= i_est_tm_addr[LANE_W-1:0];
  end

  assign o_est_tm = est_valid_r ? lane_of(b_rdata, est_lane_r) : '0;

  // SCHEDULE BUILDER
  // One pass over k = 0..N/2. An entry is formed in the clock in which the words of both its
  // tones are present, either kept from an earlier read or on the RAM output.
  logic                      build_on_r;
  logic       [TONE_IDX_W:0] build_clocks_r;
  logic                      walk_on_r;
  logic       [  TONE_W-1:0] build_k_r;
  tm_word_t                  lo_word_r;
  logic       [ WORD_AW-1:0] lo_tag_r;
  logic                      lo_ok_r;
  tm_word_t                  hi_word_r;
  logic       [ WORD_AW-1:0] hi_tag_r;
  logic                      hi_ok_r;
  logic                      ret_r;  // a builder read returns in this clock
  logic                      ret_hi_r;
  logic       [ WORD_AW-1:0] ret_tag_r;
  logic                      ret_valid_r;
  logic       [   ENTRY_W:0] pilot_idx_r;
  logic       [   ENTRY_W:0] other_idx_r;
  logic       [ ENTRY_W-1:0] pilot_last_r;  // last pilot entry holding a data tone
  logic                      pilot_last_hi_r;
  logic                      other_last_hi_r;

  logic       [    TONE_W:0] build_n;
  logic       [TONE_IDX_W:0] build_limit;  // the schedule is ready N + 2 clocks after the commit
  logic       [  TONE_W-1:0] half_n;
  logic       [  TONE_W-1:0] mirror_k;
  logic       [ WORD_AW-1:0] lo_need;
  logic       [ WORD_AW-1:0] hi_need;
  tm_word_t                  ret_word;
  logic                      lo_here;
  logic                      hi_here;
  tm_word_t                  lo_word;
  tm_word_t                  hi_word;
  logic                      pair;
  logic                      step;
  logic                      last_k;
  fgr_tmap_t                 tone_lo;
  fgr_tmap_t                 tone_hi;
  fgr_sched_t                entry;
  logic                      has_pilot;
  logic                      has_data;
  logic                      non_null;
  logic                      hi_data;

  assign build_n = {{TONE_W{1'b0}}, 1'b1} << next_log2;
  assign build_limit = (TONE_IDX_W + 1)'(build_n);
  assign half_n = TONE_W'(build_n >> 1);
  assign mirror_k = TONE_W'(build_n - (TONE_W + 1)'(build_k_r));
  assign pair = (build_k_r != '0) && (build_k_r != half_n);
  assign last_k = build_k_r == half_n;
  assign lo_need = WORD_AW'(build_k_r[TONE_IDX_W-1:LANE_W]);
  assign hi_need = WORD_AW'(mirror_k[TONE_IDX_W-1:LANE_W]);

  assign ret_word = ret_valid_r ? a_rdata : '0;
  assign lo_here = (ret_r && !ret_hi_r && ret_tag_r == lo_need) || (lo_ok_r && lo_tag_r == lo_need);
  assign hi_here = (ret_r && ret_hi_r && ret_tag_r == hi_need) || (hi_ok_r && hi_tag_r == hi_need);
  assign lo_word = (ret_r && !ret_hi_r) ? ret_word : lo_word_r;
  assign hi_word = (ret_r && ret_hi_r) ? ret_word : hi_word_r;
  assign step = walk_on_r && lo_here && (!pair || hi_here);

  // the first read goes out with the commit
  assign build_read = i_commit || (walk_on_r && !fw_read && !(lo_here && (!pair || hi_here)));
  assign build_word = (i_commit || !lo_here) ? (i_commit ? '0 : lo_need) : hi_need;

  assign tone_lo = lane_of(lo_word, build_k_r[LANE_W-1:0]);
  assign tone_hi = lane_of(hi_word, mirror_k[LANE_W-1:0]);

  always_comb begin
    entry          = '0;
    entry.kind     = ENT_PAIR;
    entry.k        = build_k_r;
    entry.mirror   = build_k_r;
    entry.kind_lo  = tone_lo.kind;
    entry.pilot_lo = tone_lo.pilot;
    entry.kind_hi  = TONE_NULL;
    entry.pilot_hi = UV_P1;
    if (build_k_r == '0) begin
      entry.kind = ENT_DC;
    end else if (last_k) begin
      entry.kind = ENT_NYQ;
    end else begin
      entry.mirror   = mirror_k;
      entry.kind_hi  = tone_hi.kind;
      entry.pilot_hi = tone_hi.pilot;
    end
  end

  assign has_pilot = (entry.kind_lo == TONE_PILOT) || (entry.kind_hi == TONE_PILOT);
  assign has_data  = (entry.kind_lo == TONE_DATA) || (entry.kind_hi == TONE_DATA);
  assign non_null  = (entry.kind_lo != TONE_NULL) || (entry.kind_hi != TONE_NULL);
  assign hi_data   = entry.kind_hi == TONE_DATA;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      build_on_r      <= 1'b0;
      build_clocks_r  <= '0;
      walk_on_r       <= 1'b0;
      build_k_r       <= '0;
      lo_word_r       <= '0;
      lo_tag_r        <= '0;
      lo_ok_r         <= 1'b0;
      hi_word_r       <= '0;
      hi_tag_r        <= '0;
      hi_ok_r         <= 1'b0;
      ret_r           <= 1'b0;
      ret_hi_r        <= 1'b0;
      ret_tag_r       <= '0;
      ret_valid_r     <= 1'b0;
      pilot_idx_r     <= '0;
      other_idx_r     <= '0;
      pilot_last_r    <= '0;
      pilot_last_hi_r <= 1'b0;
      other_last_hi_r <= 1'b0;
    end else begin
      ret_r       <= build_read;
      ret_hi_r    <= !i_commit && lo_here;
      ret_tag_r   <= build_word;
      ret_valid_r <= tm_valid_r[idle][build_word];

      if (i_commit) begin
        build_on_r     <= 1'b1;
        build_clocks_r <= '0;
        walk_on_r      <= 1'b1;
        build_k_r      <= '0;
        lo_ok_r        <= 1'b0;
        hi_ok_r        <= 1'b0;
        pilot_idx_r    <= '0;
        other_idx_r    <= '0;
        pilot_last_r   <= '0;
      end else if (build_on_r) begin
        build_clocks_r <= build_clocks_r + 1'b1;
        if (!walk_on_r && (build_clocks_r > build_limit)) begin
          build_on_r <= 1'b0;
        end
      end

      // keep the returned word
      if (ret_r && !ret_hi_r) begin
        lo_word_r <= ret_word;
        lo_tag_r  <= ret_tag_r;
        lo_ok_r   <= 1'b1;
      end
      if (ret_r && ret_hi_r) begin
        hi_word_r <= ret_word;
        hi_tag_r  <= ret_tag_r;
        hi_ok_r   <= 1'b1;
      end

      if (step) begin
        build_k_r <= build_k_r + 1'b1;
        if (last_k) begin
          walk_on_r <= 1'b0;
        end
        if (has_pilot) begin
          pilot_idx_r <= pilot_idx_r + 1'b1;
          if (has_data) begin
            pilot_last_r    <= ENTRY_W'(pilot_idx_r);
            pilot_last_hi_r <= hi_data;
          end
        end else if (non_null) begin
          other_idx_r     <= other_idx_r + 1'b1;
          other_last_hi_r <= hi_data;
        end
      end
    end
  end

  assign o_sched_ready = commit_pend_r && !build_on_r;

  // SCHEDULE RAM
  // Entries that hold a pilot fill the bank from the bottom and the others from the top, so
  // that one pass builds both groups. Entry e beyond the pilots sits at ENTRIES - 1 - (e -
  // pilots).
  logic                sc_write;
  logic [   SC_AW-1:0] sc_waddr;
  logic [   SC_AW-1:0] sc_raddr;
  logic [   ENTRY_W:0] sc_place;
  logic [   ENTRY_W:0] sc_read_place;
  logic                sc_range_r;
  logic [         3:0] sc_log2_r;  // fft_log2 of the bank read
  sc_word_t            sc_wdata;
  logic [SC_WIDTH-1:0] sc_rdata;
  logic [SC_WIDTH-1:0] sc_write_rdata;  // port A only writes
  sc_word_t            sc_word;
  logic [  TONE_W:0]   sc_n;
  fgr_sched_t          sc_entry;

  assign sc_write = step && non_null;
  assign sc_place = has_pilot ? pilot_idx_r : (ENTRY_W + 1)'(ENTRIES - 1) - other_idx_r;
  assign sc_waddr = SC_AW'(32'(sc_place) + (idle ? ENTRIES : 0));

  always_comb begin
    sc_read_place = (ENTRY_W + 1)'(i_eq_sc_addr);
    if ((ENTRY_W + 1)'(i_eq_sc_addr) >= sc_pilots_r[bank_r]) begin
      sc_read_place = (ENTRY_W + 1)'(ENTRIES - 1) + sc_pilots_r[bank_r] -
          (ENTRY_W + 1)'(i_eq_sc_addr);
    end
  end

  assign sc_raddr = SC_AW'(32'(sc_read_place) + (bank_r ? ENTRIES : 0));

  always_ff @(posedge i_clk) begin
    sc_range_r <= int'(i_eq_sc_addr) < ENTRIES;
    sc_log2_r  <= cfg_active_r[0][CFG0_FFT_LOG2_LSB+:4];
  end

  always_comb begin
    sc_wdata          = '0;
    sc_wdata.k        = SC_K_W'(entry.k);
    sc_wdata.kind_lo  = entry.kind_lo;
    sc_wdata.kind_hi  = entry.kind_hi;
    sc_wdata.pilot_lo = entry.pilot_lo;
    sc_wdata.pilot_hi = entry.pilot_hi;
  end

  fgr_ram_2p #(
      .DEPTH  (SC_DEPTH),
      .WIDTH  (SC_WIDTH),
      .A_READ (1'b0),
      .B_WRITE(1'b0)
  ) u_schedule (
      .i_clk    (i_clk),
      .i_a_en   (sc_write),
      .i_a_we   (1'b1),
      .i_a_addr (sc_waddr),
      .i_a_wdata(sc_wdata),
      .o_a_rdata(sc_write_rdata),
      .i_b_en   (1'b1),
      .i_b_we   (1'b0),
      .i_b_addr (sc_raddr),
      .i_b_wdata('0),
      .o_b_rdata(sc_rdata)
  );

  assign sc_word = sc_word_t'(sc_rdata);
  assign sc_n    = {{TONE_W{1'b0}}, 1'b1} << sc_log2_r;

  always_comb begin
    sc_entry          = '0;
    sc_entry.k        = TONE_W'(sc_word.k);
    sc_entry.mirror   = TONE_W'(sc_word.k);
    sc_entry.kind_lo  = sc_word.kind_lo;
    sc_entry.kind_hi  = sc_word.kind_hi;
    sc_entry.pilot_lo = sc_word.pilot_lo;
    sc_entry.pilot_hi = sc_word.pilot_hi;
    if (sc_word.k == '0) begin
      sc_entry.kind = ENT_DC;
    end else if ((TONE_W + 1)'(sc_word.k) == (sc_n >> 1)) begin
      sc_entry.kind = ENT_NYQ;
    end else begin
      sc_entry.kind   = ENT_PAIR;
      sc_entry.mirror = TONE_W'(sc_n - (TONE_W + 1)'(sc_word.k));
    end
  end

  assign o_eq_sc = sc_range_r ? sc_entry : '0;

  // BANK WRITES
  logic [1:0] tmap_bucket;
  logic [ENTRY_W:0] build_count;

  assign tmap_bucket = bucket_of(i_tone[TONE_W-1:TONE_W-3]);
  assign build_count = pilot_idx_r + other_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < 2; b++) begin
        tm_valid_r[b]   <= '0;
        sc_count_r[b]   <= '0;
        sc_pilots_r[b]  <= '0;
        sc_last_r[b]    <= '0;
        sc_last_hi_r[b] <= 1'b0;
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
      if (i_tmap_wr) begin
        tm_valid_r[idle][fw_word] <= 1'b1;
        null_count_r[idle][tmap_bucket] <= null_count_r[idle][tmap_bucket] +
            COUNT_W'(i_wdata[1:0] == TONE_NULL) - COUNT_W'(fw_old.kind == TONE_NULL);
        data_count_r[idle][tmap_bucket] <= data_count_r[idle][tmap_bucket] +
            COUNT_W'(i_wdata[1:0] == TONE_DATA) - COUNT_W'(fw_old.kind == TONE_DATA);
      end
      if (i_commit) begin
        data_tones_r[idle] <= (TONE_W + 1)'(next_data);
      end
      if (step && last_k) begin
        sc_count_r[idle]  <= build_count + (ENTRY_W + 1)'(non_null);
        sc_pilots_r[idle] <= pilot_idx_r + (ENTRY_W + 1)'(has_pilot);
        if (other_idx_r != '0 || (non_null && !has_pilot)) begin
          sc_last_r[idle]    <= ENTRY_W'(build_count + (ENTRY_W + 1)'(non_null) - 1'b1);
          sc_last_hi_r[idle] <= (non_null && !has_pilot) ? hi_data : other_last_hi_r;
        end else if (has_pilot && has_data) begin
          sc_last_r[idle]    <= ENTRY_W'(pilot_idx_r);
          sc_last_hi_r[idle] <= hi_data;
        end else begin
          sc_last_r[idle]    <= pilot_last_r;
          sc_last_hi_r[idle] <= pilot_last_hi_r;
        end
      end
    end
  end

  // CONFIGURATION AND TEMPLATE BANKS
  // The active bank and the shadow that firmware writes exchange their contents at the swap,
  // so the units read flops with no bank select in front of them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_active_r  <= CFG_RESETS;
      cfg_shadow_r  <= CFG_RESETS;
      tmpl_active_r <= '0;
      tmpl_shadow_r <= '0;
    end else if (i_swap) begin
      cfg_active_r  <= cfg_shadow_r;
      cfg_shadow_r  <= cfg_active_r;
      tmpl_active_r <= tmpl_shadow_r;
      tmpl_shadow_r <= tmpl_active_r;
    end else begin
      if (i_cfg_wr) begin
        cfg_shadow_r[i_cfg_idx] <= i_wdata & CFG_MASK[i_cfg_idx];
      end
      if (i_tmpl_wr) begin
        tmpl_shadow_r[i_tmpl_idx] <= i_wdata;
      end
    end
  end

  // FIRMWARE READBACK
  // Reads are taken in the setup phase, so they follow a swap in that clock as the TMAP read
  // does. A write never meets a swap, because it is refused while a commit is pending.
  assign o_cfg_words = i_swap ? cfg_active_r : cfg_shadow_r;
  assign o_tmpl_words = i_swap ? tmpl_active_r : tmpl_shadow_r;
  assign o_tmap_word = DATA_W'(fw_old);

  // ACTIVE BANK
  assign o_cfg = unpack_cfg(cfg_active_r);
  assign o_template = {
    tmpl_active_r[3], tmpl_active_r[2], tmpl_active_r[1], tmpl_active_r[0]
  };
  assign o_sc_count = sc_count_r[bank_r];
  assign o_sc_pilots = sc_pilots_r[bank_r];
  assign o_sc_last = sc_last_r[bank_r];
  assign o_sc_last_hi = sc_last_hi_r[bank_r];
  assign o_data_tones = data_tones_r[bank_r];

  logic unused_ok;
  assign unused_ok = ^{sc_write_rdata, tone_lo.ltf, tone_hi.ltf, entry.kind, entry.mirror};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_write_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    commit_pend_r |-> !(i_cfg_wr || i_tmpl_wr || i_tmap_wr || i_commit));

  a_swap_needs_schedule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_swap |-> (commit_pend_r && !build_on_r));

  a_build_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (build_on_r && build_clocks_r == build_limit + 1'b1) |-> !walk_on_r)
  else $error("fgr_ctl_tables: schedule build overran N + 2 clocks");

  a_build_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_on_r |-> commit_pend_r);

  a_schedule_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sc_write |-> (int'(pilot_idx_r) + int'(other_idx_r) < ENTRIES));

  a_tone_map_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tmap_wr |-> !fw_read && !walk_on_r && $past(
      fw_read
  ));

  a_tmap_kind_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tmap_wr |-> i_wdata[1:0] != 2'b11);

  a_tone_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tmap_wr |-> int'(i_tone) < TONES);
`endif

endmodule
