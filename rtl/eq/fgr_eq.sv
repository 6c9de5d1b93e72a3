// Joint equalizer with its per-burst solve, W memory and per-symbol data pass.
module fgr_eq
  import fgr_pkg::*;
  import fgr_eq_pkg::*;
#(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  fgr_cfg_t                                i_cfg,
    input  logic                                    i_plan_vld,
    input  fgr_plan_t                               i_plan,
    input  logic        [           1:0]            i_flush,
    input  logic                                    i_est_vld,
    input  fgr_est_t                                i_est,
    input  logic                                    i_noise_vld,
    input  logic        [MAX_CHAINS-1:0][     15:0] i_noise,
    input  logic        [MAX_CHAINS-1:0][EXP_W-1:0] i_texp,
    output logic                                    o_eq_ready,
    input  logic signed [     NCO_W-1:0]            i_nco_inc,
    input  logic                                    i_fe_first,
    input  logic        [    SIDX_W-1:0]            i_fe_sidx,
    input  logic                                    i_win_vld,
    input  fgr_win_t                                i_win,
    input  logic                                    i_ncorr_vld,
    input  fgr_nco_corr_t                           i_ncorr,
    input  logic                                    i_fine_vld,
    input  logic        [    SLOT_W-1:0]            i_fine_slot,
    input  logic signed [     NCO_W-1:0]            i_fine_inc,
    input  logic                                    i_cph_vld,
    input  logic        [    SLOT_W-1:0]            i_cph_slot,
    input  logic signed [   ANGLE_W-1:0]            i_cph,
    output logic        [   ENTRY_W-1:0]            o_sc_addr,
    input  fgr_sched_t                              i_sc,
    input  logic        [     ENTRY_W:0]            i_sc_count,
    input  logic        [     ENTRY_W:0]            i_sc_pilots,
    input  logic        [   ENTRY_W-1:0]            i_sc_last,
    input  logic                                    i_sc_last_hi,
    input  logic        [   ENTRY_W-1:0]            i_est_sc_addr,
    output logic                                    o_sc_lent,
    input  logic                                    i_tb_done_vld,
    input  logic                                    i_tb_done_pp,
    input  fgr_tag_t                                i_tb_done_tag,
    output logic                                    o_tb_rd_vld,
    output logic                                    o_tb_rd_pp,
    output logic        [   CHAIN_W-1:0]            o_tb_rd_chain,
    output logic        [    TONE_W-1:0]            o_tb_rd_k,
    input  fgr_cplx_t                               i_tb_lo,
    input  fgr_cplx_t                               i_tb_hi,
    output logic                                    o_tb_rel_vld,
    output logic                                    o_tb_rel_pp,
    output logic                                    o_sym_req_vld,
    output fgr_tag_t                                o_sym_req_tag,
    input  logic                                    i_sym_go,
    input  logic                                    i_sym_drop,
    output logic                                    o_pil_vld,
    output fgr_pil_t                                o_pil,
    input  logic                                    i_pc_vld,
    input  fgr_pcorr_t                              i_pc,
    output logic                                    o_dt_vld,
    output fgr_dtone_t                              o_dt
);

  // SIZES
  localparam int ENTRIES = 2 ** (FFT_LOG2_MAX - 1) + 1;
  localparam int W_DEPTH = ENTRIES * NUM_CHAINS;
  localparam int W_AW = $clog2(W_DEPTH);
  localparam int E_AW = $clog2(ENTRIES);
  localparam int B_W = 20;
  localparam int BEAT_CLOCKS = (NUM_CHAINS == 1) ? 4 : 1;  // clocks per (entry, chain) beat

  typedef logic signed [B_W-1:0] b_t;

  typedef enum logic [2:0] {
    SY_IDLE,
    SY_WAIT,
    SY_WALK,
    SY_END,
    SY_REL
  } sym_e;

  // CHAINS
  logic [NUM_CHAINS-1:0]              mask;
  logic [     CHAIN_W:0]              chain_count;
  logic [NUM_CHAINS-1:0][CHAIN_W-1:0] chain_list;
  logic [     CHAIN_W+2:0]            entry_clocks;
  logic [      TONE_W:0]              n_tones;

  always_comb begin
    mask = i_cfg.chain_mask[NUM_CHAINS-1:0];
    chain_count = '0;
    chain_list = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (mask[c]) begin
        chain_list[chain_count[CHAIN_W-1:0]] = CHAIN_W'(c);
        chain_count = chain_count + 1'b1;
      end
    end
  end

  assign entry_clocks = (BEAT_CLOCKS == 1 && chain_count < 2) ? (CHAIN_W + 3)'(2) :
      (CHAIN_W + 3)'(chain_count) * (CHAIN_W + 3)'(BEAT_CLOCKS);
  assign n_tones = (TONE_W + 1)'(1) << i_cfg.fft_log2;

  // PLANS
  fgr_mod_e [1:0] mod_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mod_r <= {MOD_BPSK, MOD_BPSK};
    end else if (i_plan_vld) begin
      mod_r[i_plan.slot] <= i_plan.mod;
    end
  end

  // SOLVE
  logic            solve_busy;
  logic            solve_done;
  logic            solve_entry_done;
  logic            sv_w_we;
  logic [W_AW-1:0] sv_w_addr;
  logic [   127:0] sv_w_wdata;
  logic            sv_sh_we;
  logic [E_AW-1:0] sv_sh_addr;
  logic [     5:0] sv_sh_wdata;
  logic            sv_scale_we;
  logic [E_AW-1:0] sv_scale_addr;
  logic [    31:0] sv_scale_wdata;

  fgr_eq_solve #(
      .NUM_CHAINS(NUM_CHAINS),
      .ENTRIES   (ENTRIES)
  ) u_solve (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_mask       (mask),
      .i_noise_vld  (i_noise_vld),
      .i_noise      (i_noise),
      .i_est_vld    (i_est_vld),
      .i_est        (i_est),
      .o_busy       (solve_busy),
      .o_done       (solve_done),
      .o_entry_done (solve_entry_done),
      .o_w_we       (sv_w_we),
      .o_w_addr     (sv_w_addr),
      .o_w_wdata    (sv_w_wdata),
      .o_sh_we      (sv_sh_we),
      .o_sh_addr    (sv_sh_addr),
      .o_sh_wdata   (sv_sh_wdata),
      .o_scale_we   (sv_scale_we),
      .o_scale_addr (sv_scale_addr),
      .o_scale_wdata(sv_scale_wdata)
  );

  // LMS AND IMAGE STATE
  // The image state is fixed at a symbol's go and holds until its last error is formed, which
  // the next request waits for. The step, leakage and chain count are those of the burst.
  // Both hold every entry of the largest map, because nothing of a symbol is updated before
  // the errors of its pilots, which come after its last data tone.
  localparam int DLY_DEPTH = (NUM_CHAINS * ENTRIES > 128) ? NUM_CHAINS * ENTRIES : 128;
  localparam int ENT_DEPTH = (ENTRIES > 64) ? ENTRIES : 64;

  logic                     lms_busy;
  logic                     lms_on_r;
  logic        [       3:0] mu_r;
  logic        [       3:0] leak_r;
  logic        [ CHAIN_W:0] lms_chains_r;  // chain count of the symbol in the LMS
  logic                     img_on_r;
  logic        [ NCO_W-1:0] psi_r;
  logic        [ NCO_W-1:0] psi_next_r;
  logic        [TURN_W-1:0] psi_turn;
  turn_t                    turn_fwd_r;
  turn_t                    turn_back_r;
  logic        [ENTRY_W:0]  upd_count;  // entries of the oldest updating symbol written
  logic                     upd_sym_done;
  logic                     prev_pend_r;  // update of the previous symbol still running
  logic                     err_busy;
  logic                     rot_busy;

  // 2 inc (N + cp) by shifts and adds
  function automatic logic [NCO_W-1:0] psi_step(logic signed [NCO_W-1:0] inc,
                                                logic [3:0] fft_log2, logic [CP_W-1:0] cp);
    logic [NCO_W-1:0] sum;
    sum = NCO_W'(inc) << fft_log2;
    for (int i = 0; i < CP_W; i++) begin
      if (cp[i]) begin
        sum = sum + (NCO_W'(inc) << i);
      end
    end
    return sum << 1;
  endfunction

  assign psi_turn = img_on_r ? TURN_W'((psi_r + NCO_W'(1 << 16)) >> 17) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_fwd_r  <= '0;
      turn_back_r <= '0;
    end else begin
      turn_fwd_r  <= turn_of(psi_turn);
      turn_back_r <= turn_of(-psi_turn);
    end
  end

  // BURST OWNERSHIP
  logic                             own_r;
  logic [    SLOT_W-1:0]            own_slot_r;
  logic [    SLOT_W-1:0]            solve_slot_r;
  logic [NUM_CHAINS-1:0][EXP_W-1:0] texp_r;
  sym_e                             sym_r;
  logic                             pass_active;

  assign pass_active = (sym_r == SY_WALK) || (sym_r == SY_END);
  assign o_eq_ready  = !solve_busy && !own_r && !pass_active && !i_noise_vld && !lms_busy;

  // SYMBOL QUEUE
  // A dropped symbol owns no half, so it is never queued. Owned halves are at most two.
  logic     head_vld;
  logic     head_pp;
  logic     head_flushed;
  logic     head_flush_hit;
  logic     q_pop;
  logic     q_push;
  fgr_tag_t head;
  logic signed [NCO_W-1:0] head_inc;  // increment that derotated the head symbol
  logic signed [ANGLE_W-1:0] head_step;  // loop phase step after its window

  assign q_push = i_tb_done_vld && !i_tb_done_tag.drop;

  fgr_eq_queue u_queue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_fe_first    (i_fe_first),
      .i_fe_sidx     (i_fe_sidx),
      .i_nco_inc     (i_nco_inc),
      .i_win_data    (i_win_vld && !i_win.tag.train),
      .i_win_slot    (i_win.tag.slot),
      .i_win_idx     (i_win.tag.idx),
      .i_win_wend    (i_win.wend),
      .i_ncorr_vld   (i_ncorr_vld),
      .i_ncorr_slot  (i_ncorr.slot),
      .i_ncorr_dphase(i_ncorr.dphase),
      .i_push        (q_push),
      .i_pp          (i_tb_done_pp),
      .i_tag         (i_tb_done_tag),
      .i_pop         (q_pop),
      .o_vld         (head_vld),
      .o_pp          (head_pp),
      .o_flushed     (head_flushed),
      .o_tag         (head),
      .o_inc         (head_inc),
      .o_step        (head_step),
      .o_flush_hit   (head_flush_hit)
  );

  // PHASE WITHOUT PILOTS
  // Without pilots nothing measures the phase that the fine residual r gathers after training
  // window 0, so eq applies it. A symbol derotated before the commit lacks r over its distance
  // from training window 0, and one after it carries cfo's commit phase.
  localparam int RESID_W = 18;
  localparam int DIST_W = 17;
  localparam logic signed [NCO_W-1:0] RESID_MAX = (1 <<< (RESID_W - 1)) - 1;
  localparam logic [NSYM_W+NTRAIN_W+11:0] DIST_MAX = (1 << DIST_W) - 1;

  logic signed [           NCO_W-1:0] fine_inc_r    [2];  // latest fine estimate of the slot
  logic signed [         ANGLE_W-1:0] commit_phase_r[2];
  logic        [        NTRAIN_W-1:0] n_train_r     [2];
  logic signed [           NCO_W-1:0] fine_gap;
  logic        [NSYM_W+NTRAIN_W+11:0] fine_span;
  logic signed [         RESID_W-1:0] fine_resid_r;
  logic        [          DIST_W-1:0] fine_dist_r;
  logic                               fine_after_r;  // head derotated after its commit
  logic signed [         ANGLE_W-1:0] fine_commit_r;
  logic signed [    RESID_W+DIST_W:0] fine_prod;
  logic signed [         ANGLE_W-1:0] fine_phase;

  assign fine_gap = fine_inc_r[head.slot] - head_inc;
  assign fine_span = (NSYM_W + NTRAIN_W + 12)'((NSYM_W + 1)'(head.idx)
                                               + (NSYM_W + 1)'(n_train_r[head.slot]))
                   * (NSYM_W + NTRAIN_W + 12)'(n_tones + (TONE_W + 1)'(i_cfg.cp));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fine_inc_r     <= '{default: '0};
      commit_phase_r <= '{default: '0};
      n_train_r      <= '{default: '0};
      fine_resid_r   <= '0;
      fine_dist_r    <= '0;
      fine_after_r   <= 1'b1;
      fine_commit_r  <= '0;
    end else begin
      if (i_plan_vld) begin
        fine_inc_r[i_plan.slot]     <= '0;
        commit_phase_r[i_plan.slot] <= '0;
        n_train_r[i_plan.slot]      <= i_plan.n_train;
      end
      if (i_fine_vld) begin
        fine_inc_r[i_fine_slot] <= i_fine_inc;
      end
      if (i_cph_vld) begin
        commit_phase_r[i_cph_slot] <= i_cph;
      end
      fine_resid_r  <= (fine_gap > RESID_MAX) ? RESID_W'(RESID_MAX)
                     : (fine_gap < -RESID_MAX) ? RESID_W'(-RESID_MAX) : RESID_W'(fine_gap);
      fine_dist_r   <= (fine_span > DIST_MAX) ? DIST_W'(DIST_MAX) : DIST_W'(fine_span);
      fine_after_r  <= fine_gap == '0;
      fine_commit_r <= commit_phase_r[head.slot];
    end
  end

  assign fine_prod = fine_resid_r * $signed({1'b0, fine_dist_r});
  assign fine_phase = fine_after_r ? fine_commit_r
                    : ANGLE_W'((fine_prod + (RESID_W + DIST_W + 1)'(128)) >>> 8);

  // WALK
  localparam int FIFO_DEPTH = 2 ** (FFT_LOG2_MAX + 1);  // every output of the pilot entries
  localparam int FIFO_AW = FFT_LOG2_MAX + 1;
  localparam int FIFO_MARGIN = 12;

  logic       [ENTRY_W:0] walk_e_r;
  logic     [CHAIN_W+2:0] walk_j_r;
  logic       [CHAIN_W:0] walk_beat;
  logic                   walk_beat_start;
  logic                   walk_on;
  logic                   walk_stall;
  logic                   walk_entry_end;
  logic                   walk_read;
  logic                   walk_done;
  fgr_pcorr_t             pc_r;
  logic                   pc_got_r;
  logic       [FIFO_AW:0] out_count;
  logic                   out_busy;
  logic                   solving_r;
  logic                   streamed_r;  // est stream of the running solve complete
  logic       [ENTRY_W:0] solved_r;    // entries whose W, SH and scale are written

  // The pilot entries never wait for the output queue, because the phase that drains it needs
  // their pilots. The LMS memories hold every entry of the largest map, and behind a running
  // update the walk reads entry e only once entry e + 1 is written, so the two symbols' words
  // never fill them and the walk never waits for them.
  assign walk_on = (sym_r == SY_WALK);

  assign walk_beat = (CHAIN_W + 1)'(32'(walk_j_r) / BEAT_CLOCKS);
  assign walk_beat_start = (32'(walk_j_r) % BEAT_CLOCKS) == 0;
  assign walk_stall = (!pc_got_r && walk_e_r >= i_sc_pilots &&
                       (32'(out_count) + FIFO_MARGIN >= FIFO_DEPTH)) ||
      (solving_r && walk_e_r >= solved_r) ||
      (prev_pend_r && 32'(upd_count) < 32'(walk_e_r) + 2);
  assign walk_read = walk_on && !walk_stall && walk_beat_start && (walk_beat < chain_count) &&
      (walk_e_r < i_sc_count);
  assign walk_entry_end = (walk_j_r == entry_clocks - 1'b1);
  assign walk_done = walk_on && !walk_stall &&
      ((walk_e_r >= i_sc_count) || (walk_entry_end && walk_e_r + 1'b1 == i_sc_count));

  // SCHEDULE PORT
  // The read is registered, so the walk presents the entry it reads in the next clock. Between
  // walks the port follows est's read-out stream, and o_sc_lent marks the clocks whose entry
  // est asked for.
  logic             walk_go;
  logic             walk_sel;
  logic [ENTRY_W:0] walk_e_nxt;
  logic [ENTRY_W:0] walk_e_prev_r;

  assign walk_go  = (sym_r == SY_WAIT) && !i_sym_drop && i_sym_go;
  assign walk_sel = walk_on || walk_go;

  always_comb begin
    walk_e_nxt = walk_e_r;
    if (walk_go) begin
      walk_e_nxt = '0;
    end else if (walk_on && !walk_done && !walk_stall && walk_entry_end) begin
      walk_e_nxt = walk_e_r + 1'b1;
    end
  end

  assign o_sc_addr = walk_sel ? walk_e_nxt[ENTRY_W-1:0] : i_est_sc_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sc_lent     <= 1'b1;
      walk_e_prev_r <= '0;
    end else begin
      o_sc_lent     <= !walk_sel;
      walk_e_prev_r <= walk_e_nxt;
    end
  end

  // tone-buffer and memory reads
  logic [CHAIN_W-1:0] rd_chain;

  assign rd_chain = chain_list[walk_beat[CHAIN_W-1:0]];
  assign o_tb_rd_vld = walk_read;
  assign o_tb_rd_pp = head_pp;
  assign o_tb_rd_chain = rd_chain;
  assign o_tb_rd_k = (i_sc.kind == ENT_PAIR) ? i_sc.k : '0;

  // MEMORIES
  logic            lms_w_we;
  logic [W_AW-1:0] lms_w_addr;
  logic [   127:0] lms_w_wdata;
  logic            lms_sh_we;
  logic [    E_AW-1:0] lms_sh_addr;
  logic [     5:0] lms_sh_wdata;
  logic [W_AW-1:0] walk_w_addr;
  logic [127:0] w_rdata;
  logic [  5:0] sh_rdata;
  logic [ 31:0] scale_rdata;
  logic         ent_read;

  assign ent_read = walk_read && (walk_beat == chain_count - 1'b1);
  assign walk_w_addr = W_AW'(32'(walk_e_r) * NUM_CHAINS + 32'(rd_chain));

  fgr_eq_mem #(
      .NUM_CHAINS(NUM_CHAINS),
      .ENTRIES   (ENTRIES)
  ) u_mem (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_w_we        (sv_w_we || lms_w_we),
      .i_w_waddr     (lms_w_we ? lms_w_addr : sv_w_addr),
      .i_w_wdata     (lms_w_we ? lms_w_wdata : sv_w_wdata),
      .i_sh_we       (sv_sh_we || lms_sh_we),
      .i_sh_waddr    (lms_sh_we ? lms_sh_addr : sv_sh_addr),
      .i_sh_wdata    (lms_sh_we ? lms_sh_wdata : sv_sh_wdata),
      .i_scale_we    (sv_scale_we),
      .i_scale_waddr (sv_scale_addr),
      .i_scale_wdata (sv_scale_wdata),
      .i_w_re        (walk_read),
      .i_w_raddr     (walk_w_addr),
      .i_entry_re    (ent_read),
      .i_entry_raddr (E_AW'(walk_e_r)),
      .o_w_rdata     (w_rdata),
      .o_sh_rdata    (sh_rdata),
      .o_scale_rdata (scale_rdata)
  );

  // READ PIPELINE CONTROL
  dctl_t            d0;
  dctl_t            d6;
  fgr_cplx_t        x_lo;
  fgr_cplx_t        x_hi;
  logic [     31:0] d6_scale;
  logic             apply_busy;
  logic             obs_push;
  logic [ W_AW-1:0] obs_addr;
  logic [    127:0] obs_w;
  b_t               obs_b0_re;
  b_t               obs_b0_im;
  b_t               obs_b1_re;
  b_t               obs_b1_im;
  logic             ent_push;
  logic [      4:0] ent_bits;
  logic [      5:0] ent_sh;
  logic             ent_half;
  logic [ENTRY_W-1:0] ent_entry;

  always_comb begin
    d0 = '{
        vld: walk_read,
        pil_send: walk_e_r < i_sc_pilots,
        first: walk_beat == '0,
        last: walk_beat == chain_count - 1'b1,
        chain: rd_chain,
        entry: walk_e_r[ENTRY_W-1:0],
        sc: i_sc,
        tag: head
    };
  end

  fgr_eq_apply #(
      .NUM_CHAINS (NUM_CHAINS),
      .ENTRIES    (ENTRIES),
      .BEAT_CLOCKS(BEAT_CLOCKS)
  ) u_apply (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_n_tones    (n_tones),
      .i_texp       (texp_r),
      .i_turn_fwd   (turn_fwd_r),
      .i_turn_back  (turn_back_r),
      .i_lms_on     (lms_on_r),
      .i_d0         (d0),
      .i_w_rdata    (w_rdata),
      .i_sh_rdata   (sh_rdata),
      .i_scale_rdata(scale_rdata),
      .i_tb_lo      (i_tb_lo),
      .i_tb_hi      (i_tb_hi),
      .o_d6         (d6),
      .o_x_lo       (x_lo),
      .o_x_hi       (x_hi),
      .o_scale      (d6_scale),
      .o_busy       (apply_busy),
      .o_obs_vld    (obs_push),
      .o_obs_addr   (obs_addr),
      .o_obs_w      (obs_w),
      .o_obs_b0_re  (obs_b0_re),
      .o_obs_b0_im  (obs_b0_im),
      .o_obs_b1_re  (obs_b1_re),
      .o_obs_b1_im  (obs_b1_im),
      .o_ent_vld    (ent_push),
      .o_ent_m      (ent_bits),
      .o_ent_sh     (ent_sh),
      .o_ent_half   (ent_half),
      .o_ent_entry  (ent_entry)
  );

  // OUTPUT SIDE
  logic                    out_start;
  logic                    out_lms_vld;
  fgr_cplx_t               out_lms_y;
  fgr_mod_e                out_lms_mod;
  logic                    out_lms_pilot;
  logic                    out_lms_pent;
  logic       [ENTRY_W-1:0] out_lms_entry;
  fgr_uv_e                 out_lms_pilot_value;
  logic                    out_lms_hi;
  logic                    out_lms_end;
  logic       [TURN_W-1:0] out_lms_turn;

  assign out_start = (sym_r == SY_WAIT) && !i_sym_drop && i_sym_go;

  fgr_eq_out #(
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_n_tones   (n_tones),
      .i_sc_pilots (i_sc_pilots),
      .i_last_entry(i_sc_last),
      .i_last_hi   (i_sc_last_hi),
      .i_start     (out_start),
      .i_lms_on    (lms_on_r),
      .i_vld       (d6.vld),
      .i_pil_send  (d6.pil_send),
      .i_entry     (d6.entry),
      .i_sc        (d6.sc),
      .i_slot      (d6.tag.slot),
      .i_x_lo      (x_lo),
      .i_x_hi      (x_hi),
      .i_scale     (d6_scale),
      .i_head      (head),
      .i_mod       (mod_r),
      .i_pc_got    (pc_got_r),
      .i_pc        (pc_r),
      .i_walk_over (sym_r == SY_END && !apply_busy),
      .o_count     (out_count),
      .o_busy      (out_busy),
      .o_rot_busy  (rot_busy),
      .o_pil_vld   (o_pil_vld),
      .o_pil       (o_pil),
      .o_dt_vld    (o_dt_vld),
      .o_dt        (o_dt),
      .o_lms_vld        (out_lms_vld),
      .o_lms_y          (out_lms_y),
      .o_lms_mod        (out_lms_mod),
      .o_lms_pilot      (out_lms_pilot),
      .o_lms_pent       (out_lms_pent),
      .o_lms_entry      (out_lms_entry),
      .o_lms_pilot_value(out_lms_pilot_value),
      .o_lms_hi         (out_lms_hi),
      .o_lms_end        (out_lms_end),
      .o_lms_turn       (out_lms_turn)
  );

  // LMS UPDATE
  logic       err_vld;
  logic       err_hi;
  logic       err_end;
  logic [ENTRY_W+1:0] err_route;
  grad_t      err_g;
  grad_t      err_gi;

  fgr_eq_err u_err (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_vld        (out_lms_vld),
      .i_y          (out_lms_y),
      .i_mod        (out_lms_mod),
      .i_pilot      (out_lms_pilot),
      .i_pilot_value(out_lms_pilot_value),
      .i_hi         (out_lms_hi),
      .i_end        (out_lms_end),
      .i_route      ({out_lms_pilot, out_lms_pent, out_lms_entry}),
      .i_turn       (out_lms_turn),
      .i_img_on     (img_on_r),
      .i_psi_turn   (psi_turn),
      .o_vld        (err_vld),
      .o_hi         (err_hi),
      .o_end        (err_end),
      .o_route      (err_route),
      .o_g          (err_g),
      .o_gi         (err_gi),
      .o_busy       (err_busy)
  );

  fgr_eq_lms #(
      .NUM_CHAINS (NUM_CHAINS),
      .ENTRIES    (ENTRIES),
      .BEAT_CLOCKS(BEAT_CLOCKS),
      .DLY_DEPTH  (DLY_DEPTH),
      .ENT_DEPTH  (ENT_DEPTH)
  ) u_lms (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_mu         (mu_r),
      .i_leak       (leak_r),
      .i_chain_count(lms_chains_r),
      .i_obs_vld    (obs_push),
      .i_obs_addr   (obs_addr),
      .i_obs_w      (obs_w),
      .i_obs_b0_re  (obs_b0_re),
      .i_obs_b0_im  (obs_b0_im),
      .i_obs_b1_re  (obs_b1_re),
      .i_obs_b1_im  (obs_b1_im),
      .i_ent_vld    (ent_push),
      .i_ent_m      (ent_bits),
      .i_ent_sh     (ent_sh),
      .i_ent_half   (ent_half),
      .i_ent_entry  (ent_entry),
      .i_ent_last   (32'(ent_entry) + 1 == 32'(i_sc_count)),
      .i_ent_pent   (32'(ent_entry) < 32'(i_sc_pilots)),
      .i_err_vld    (err_vld),
      .i_err_hi     (err_hi),
      .i_err_end    (err_end),
      .i_err_route  (err_route),
      .i_err_g      (err_g),
      .i_err_gi     (err_gi),
      .o_w_we       (lms_w_we),
      .o_w_addr     (lms_w_addr),
      .o_w_wdata    (lms_w_wdata),
      .o_sh_we      (lms_sh_we),
      .o_sh_addr    (lms_sh_addr),
      .o_sh_wdata   (lms_sh_wdata),
      .o_done_count (upd_count),
      .o_sym_done   (upd_sym_done),
      .o_busy       (lms_busy)
  );

  // SYMBOL CONTROL
  logic head_ready;
  logic head_gone;
  logic pipe_busy;
  logic [1:0] dead_r;  // slot flushed and not planned since
  logic [1:0][NSYM_W-1:0] seen_r;  // data windows of the slot since its plan and its flush
  logic head_stale;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dead_r <= '0;
      seen_r <= '0;
    end else begin
      for (int i = 0; i < 2; i++) begin
        if (i_plan_vld && 32'(i_plan.slot) == i) begin
          dead_r[i] <= 1'b0;
        end else if (i_flush[i]) begin
          dead_r[i] <= 1'b1;
        end
        if ((i_plan_vld && 32'(i_plan.slot) == i) || i_flush[i]) begin
          seen_r[i] <= '0;
        end else if (i_win_vld && !i_win.tag.train && 32'(i_win.tag.slot) == i) begin
          seen_r[i] <= i_win.tag.idx + 1'b1;
        end
      end
    end
  end

  // A symbol whose window has not come since its slot's last plan and flush belongs to a burst
  // that has ended, so it is released unread, whatever its index.
  assign head_stale = head.idx >= seen_r[head.slot];

  // The head tag and phase feed the rotation input, so the pass ends only when both are used.
  assign pipe_busy = apply_busy || out_busy;
  // A symbol of the burst being solved may enter once est's stream is complete, and its walk
  // then waits entry by entry for the solve. A schedule without entries has no W to wait for,
  // so its symbols are requested at once and released with no output.
  assign head_ready = head_vld && ((own_r && head.slot == own_slot_r) ||
                                     (solving_r && streamed_r && head.slot == solve_slot_r) ||
                                     (i_sc_count == '0));
  assign head_gone = head_vld && (head_flushed || head_stale || (head_flush_hit && !head_ready));
  // The next symbol may enter while the update of the previous one runs, and its walk follows
  // the update entry by entry. The errors of an updating symbol must be formed first, because
  // they use the image turn that the go replaces.
  assign o_sym_req_vld = (sym_r == SY_IDLE) && !head_gone && head_ready && !prev_pend_r &&
      !(lms_on_r && (rot_busy || err_busy));
  assign o_sym_req_tag = head;
  assign q_pop = (sym_r == SY_REL) || (sym_r == SY_END && !pipe_busy && pc_got_r);
  assign o_tb_rel_vld = q_pop;
  assign o_tb_rel_pp = head_pp;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sym_r <= SY_IDLE;
      walk_e_r <= '0;
      walk_j_r <= '0;
      pc_r <= '0;
      pc_got_r <= 1'b0;
      own_r <= 1'b0;
      own_slot_r <= '0;
      solve_slot_r <= '0;
      texp_r <= '0;
      solving_r <= 1'b0;
      streamed_r <= 1'b0;
      solved_r <= '0;
      lms_on_r <= 1'b0;
      prev_pend_r <= 1'b0;
      mu_r <= '0;
      leak_r <= '0;
      lms_chains_r <= '0;
      img_on_r <= 1'b0;
      psi_r <= '0;
      psi_next_r <= '0;
    end else begin
      // solve bookkeeping
      if (i_noise_vld) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          texp_r[c] <= i_texp[c];
        end
      end
      if (i_est_vld && !solving_r) begin
        streamed_r <= 1'b0;
        solved_r <= '0;
      end else if (solve_entry_done) begin
        solved_r <= solved_r + 1'b1;
      end
      if (i_est_vld && i_est.last) begin
        streamed_r <= 1'b1;
      end
      if (i_est_vld) begin
        img_on_r <= ((!solving_r) ? 1'b0 : img_on_r) ||
            (i_est.a12 != '0) || (i_est.a21 != '0);
        solve_slot_r <= i_est.slot;
        solving_r <= 1'b1;
      end
      // est still streams a burst flushed during its divisions, so a flushed slot never owns W.
      if (solve_done) begin
        own_r <= !dead_r[solve_slot_r] && !i_flush[solve_slot_r];
        own_slot_r <= solve_slot_r;
        solving_r <= 1'b0;
      end else if (own_r && i_flush[own_slot_r]) begin
        own_r <= 1'b0;
      end else if (own_r && head_vld && head.slot != own_slot_r && !pass_active) begin
        own_r <= 1'b0;
      end else if (own_r && q_pop && head.last && head.slot == own_slot_r) begin
        own_r <= 1'b0;
      end

      if (upd_sym_done) begin
        prev_pend_r <= 1'b0;
      end

      if (i_pc_vld && pass_active) begin
        pc_r <= i_pc;
        pc_got_r <= 1'b1;
      end

      case (sym_r)
        SY_IDLE: begin
          if (head_gone) begin
            sym_r <= SY_REL;
          end else if (o_sym_req_vld) begin
            sym_r <= SY_WAIT;
          end
        end
        SY_WAIT: begin
          if (i_sym_drop) begin
            sym_r <= SY_REL;
          end else if (i_sym_go) begin
            lms_on_r <= (i_cfg.lms_mu != '0) && (head.idx != '0);
            prev_pend_r <= lms_busy && !upd_sym_done;
            mu_r <= i_cfg.lms_mu;
            leak_r <= i_cfg.lms_leak;
            lms_chains_r <= chain_count;
            psi_r <= (head.idx == '0) ? '0 : psi_next_r;
            psi_next_r <= ((head.idx == '0) ? '0 : psi_next_r) -
                psi_step(head_inc, i_cfg.fft_log2, i_cfg.cp) - (NCO_W'(head_step) << 9);
            walk_e_r <= '0;
            walk_j_r <= '0;
            pc_r <= '0;
            if (i_sc_pilots == '0) begin
              pc_r.phase <= fine_phase;
            end
            pc_got_r <= (i_sc_pilots == '0);
            sym_r <= SY_WALK;
          end
        end
        SY_WALK: begin
          if (walk_done) begin
            sym_r <= SY_END;
          end else if (!walk_stall) begin
            if (walk_entry_end) begin
              walk_e_r <= walk_e_r + 1'b1;
              walk_j_r <= '0;
            end else begin
              walk_j_r <= walk_j_r + 1'b1;
            end
          end
        end
        SY_END: begin
          if (!pipe_busy && pc_got_r) begin
            sym_r <= SY_IDLE;
          end
        end
        default: sym_r <= SY_IDLE;
      endcase
    end
  end

  logic unused_ok;
  assign unused_ok = ^{i_cfg, i_plan, i_est, d6, i_ncorr.dinc, i_win.base, i_win.lead,
                       i_win.tag.last, i_win.tag.drop, i_win.tag.exp};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_solve_outside_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sv_w_we |-> !pass_active || (solving_r && head.slot == solve_slot_r))
  else $error("fgr_eq: W written during a data pass of another burst");

  a_entry_solved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_read && solving_r |-> walk_e_r < solved_r)
  else $error("fgr_eq: entry read before its solve is written");

  a_pass_after_solve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (sym_r == SY_END && q_pop) |-> !solving_r)
  else $error("fgr_eq: symbol released before the solve of its burst ended");

  a_lms_after_solve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (lms_w_we || lms_sh_we) |-> !sv_w_we && !sv_sh_we && !solving_r)
  else $error("fgr_eq: LMS write while the solve owns the W write port");

  a_lms_read_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (lms_w_we && walk_read) |-> lms_w_addr != walk_w_addr)
  else $error("fgr_eq: LMS write and data-pass read of one W word in one clock");

  a_lms_before_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sym_req_vld |-> !prev_pend_r)
  else $error("fgr_eq: symbol requested before the update of the symbol before last ended");

  a_walk_behind_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_read && prev_pend_r |-> 32'(upd_count) >= 32'(walk_e_r) + 2)
  else $error("fgr_eq: W read before the previous update has written it");

  a_update_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_go && lms_busy |-> (i_cfg.lms_mu == mu_r && i_cfg.lms_leak == leak_r &&
                             chain_count == lms_chains_r))
  else $error("fgr_eq: LMS settings changed while an update runs");

  a_pilot_entry_runs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (walk_on && !pc_got_r && walk_e_r < i_sc_pilots &&
     !(solving_r && walk_e_r >= solved_r)) |-> !walk_stall)
  else $error("fgr_eq: walk paused at a pilot entry before the phase is known");

  a_sc_walk_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_read |-> (!o_sc_lent && walk_e_r == walk_e_prev_r))
  else $error("fgr_eq: schedule entry does not belong to the walk");

  a_sc_lent_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_eq_ready |-> o_sc_lent)
  else $error("fgr_eq: est may start its stream while the walk holds the schedule");

  a_request_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sym_req_vld |-> o_sym_req_tag.idx < seen_r[o_sym_req_tag.slot])
  else $error("fgr_eq: request for a symbol whose window came before its slot's plan or flush");

  a_req_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_sym_go || i_sym_drop) |-> (sym_r == SY_WAIT))
  else $error("fgr_eq: symbol answer without a request");
`endif

endmodule
