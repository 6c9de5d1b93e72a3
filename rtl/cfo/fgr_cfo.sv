// Coarse and fine CFO estimation with a shared 24-bit NCO derotator.
module fgr_cfo
  import fgr_pkg::*;
#(
    parameter int NUM_CHAINS = 4
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input fgr_cfg_t i_cfg,

    input logic    i_cs_vld,
    input fgr_cs_t i_cs,

    input logic                   i_r16_vld,
    input fgr_corr_t              i_r16,
    input logic      [SLOT_W-1:0] i_trig_slot,

    input logic                     i_cpc_vld,
    input fgr_corr_t                i_cpc,
    input logic      [  SLOT_W-1:0] i_cpc_slot,
    input logic      [NTRAIN_W-1:0] i_cpc_idx,

    input logic          i_ncorr_vld,
    input fgr_nco_corr_t i_ncorr,

    input logic     i_win_vld,
    input fgr_win_t i_win,

    output logic                       o_cs_vld,
    output fgr_cs_t                    o_cs,
    output logic                       o_load,
    output logic        [  SLOT_W-1:0] o_load_slot,
    output logic                       o_cfo_vld,
    output logic signed [   NCO_W-1:0] o_cfo_inc,
    output logic        [  SLOT_W-1:0] o_cfo_slot,
    output logic signed [   NCO_W-1:0] o_nco_inc,
    output logic                       o_tph_vld,
    output logic        [NTRAIN_W-1:0] o_tph_idx,
    output logic signed [ ANGLE_W-1:0] o_tph,
    output logic                       o_cph_vld,
    output logic        [  SLOT_W-1:0] o_cph_slot,
    output logic signed [ ANGLE_W-1:0] o_cph
);

  // CONSTANTS
  localparam int CORDIC_W = 18;
  localparam int VEC_W = 16;  // significant bits into the vectoring CORDIC
  localparam int SUM_W = CORR_W + 3;  // fine correlation sum
  localparam int THETA_W = ANGLE_W + 2;
  localparam int TNC_W = NTRAIN_W + 11;  // idx * (N + cp), or twice the commit distance
  localparam int RESID_W = 18;  // residual increment, |r| <= 2^17
  localparam int TPROD_W = TNC_W + 1 + RESID_W;
  localparam int FINE_LAG = 16;
  localparam int LOOP_LAG = 8;  // window end to the pilot correction
  localparam logic [NTRAIN_W-1:0] CPC_COMMIT = 3'd7;
  localparam logic signed [ANGLE_W-1:0] AMB_ZONE = 16'sd28672;
  localparam int SIDX_LOW_W = 5;  // sidx bits carried through the rotator
  localparam int ROT_TAG_W = $bits(fgr_cs_t) - $bits(fgr_cplx_t) - SIDX_W + SIDX_LOW_W + 1 + SLOT_W;
  localparam int VEC_TAG_W = 2 + NTRAIN_W;
  localparam int VEC_LAT = 17;  // request to angle, as with a pipelined CORDIC
  localparam int ROT_PAD = 7;  // registers after the rotator that keep ROT_LAT at 19

  localparam logic signed [TPROD_W-1:0] TPH_HALF = 128;
  localparam logic signed [TPROD_W-1:0] CPH_HALF = 256;
  localparam logic signed [SIDX_W+1:0] DIST_MAX = (1 <<< TNC_W) - 1;
  localparam logic [SIDX_W-1:0] FINE_LAG_S = FINE_LAG;
  localparam logic [SIDX_W-1:0] LOOP_LAG_S = LOOP_LAG;

  typedef struct packed {
    logic [SIDX_LOW_W-1:0] sidx_low;
    logic [CHAIN_W-1:0]    chain;
    logic                  first;
    logic                  last;
    logic                  en;
    logic                  sat;
    logic                  clip;
    logic                  blank;
    logic                  load;
    logic [SLOT_W-1:0]     load_slot;
  } rot_tag_t;

  typedef struct packed {
    logic                cpc;  // fine request, else R16
    logic                gen;
    logic [NTRAIN_W-1:0] idx;
  } vec_tag_t;

  // smallest right shift that leaves both components within VEC_W signed bits
  function automatic logic [CORDIC_W*2-1:0] vec_norm(logic signed [SUM_W-1:0] re,
                                                     logic signed [SUM_W-1:0] im);
    logic signed [SUM_W-1:0] re_top;
    logic signed [SUM_W-1:0] im_top;
    int shift;
    shift = 0;
    for (int w = VEC_W; w < SUM_W; w++) begin
      re_top = re >>> (w - 1);
      im_top = im >>> (w - 1);
      if ((re_top != 0 && re_top != -1) || (im_top != 0 && im_top != -1)) begin
        shift = w - VEC_W + 1;
      end
    end
    return {CORDIC_W'(re >>> shift), CORDIC_W'(im >>> shift)};
  endfunction

  function automatic logic signed [SAMPLE_W-1:0] sat16(logic signed [CORDIC_W-1:0] value);
    if (value > CORDIC_W'(32767)) return 16'sh7fff;
    if (value < -CORDIC_W'(32768)) return 16'sh8000;
    return SAMPLE_W'(value);
  endfunction

  // EMPTY-BIN TEST
  logic amb_pos_r;  // latest block says +625 kHz
  logic amb_neg_r;  // latest block says -625 kHz

  fgr_cfo_bins #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_bins (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_cs_vld(i_cs_vld),
      .i_cs    (i_cs),
      .o_pos   (amb_pos_r),
      .o_neg   (amb_neg_r)
  );

  // VECTORING REQUESTS
  logic                       owner_vld_r;
  logic        [  SLOT_W-1:0] owner_r;
  logic                       gen_r;
  logic                       cpc_take;
  logic                       commit_take;
  logic                       r16_req_r;
  logic signed [  CORR_W-1:0] r16_re_r;
  logic signed [  CORR_W-1:0] r16_im_r;
  logic        [  SLOT_W-1:0] r16_slot_r;
  logic                       r16_pos_r;
  logic                       r16_neg_r;
  logic                       cpc_req_r;
  logic        [NTRAIN_W-1:0] cpc_idx_r;
  logic signed [   SUM_W-1:0] sum_re_r;
  logic signed [   SUM_W-1:0] sum_im_r;
  logic                       nco_load;  // coarse load taken by a first beat

  assign cpc_take = i_cpc_vld && owner_vld_r && i_cpc_slot == owner_r && i_cpc_idx != CPC_COMMIT;
  assign commit_take = i_cpc_vld && owner_vld_r && i_cpc_slot == owner_r && i_cpc_idx == CPC_COMMIT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r16_req_r  <= 1'b0;
      r16_re_r   <= '0;
      r16_im_r   <= '0;
      r16_slot_r <= '0;
      r16_pos_r  <= 1'b0;
      r16_neg_r  <= 1'b0;
      cpc_req_r  <= 1'b0;
      cpc_idx_r  <= '0;
      sum_re_r   <= '0;
      sum_im_r   <= '0;
    end else begin
      if (i_r16_vld) begin
        r16_req_r  <= 1'b1;
        r16_re_r   <= i_r16.re;
        r16_im_r   <= i_r16.im;
        r16_slot_r <= i_trig_slot;
        r16_pos_r  <= amb_pos_r;
        r16_neg_r  <= amb_neg_r;
      end else if (r16_req_r) begin
        r16_req_r <= 1'b0;
      end

      if (nco_load) begin
        sum_re_r  <= '0;
        sum_im_r  <= '0;
        cpc_req_r <= 1'b0;
      end else if (cpc_take) begin
        sum_re_r  <= sum_re_r + SUM_W'(i_cpc.re);
        sum_im_r  <= sum_im_r + SUM_W'(i_cpc.im);
        cpc_req_r <= 1'b1;
        cpc_idx_r <= i_cpc_idx;
      end else if (cpc_req_r && !r16_req_r) begin
        cpc_req_r <= 1'b0;
      end
    end
  end

  // normalization register, R16 first
  logic                       vec_vld_r;
  logic signed [CORDIC_W-1:0] vec_x_r;
  logic signed [CORDIC_W-1:0] vec_y_r;
  vec_tag_t                   vec_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vec_vld_r <= 1'b0;
      vec_x_r   <= '0;
      vec_y_r   <= '0;
      vec_tag_r <= '0;
    end else begin
      vec_vld_r <= r16_req_r || cpc_req_r;
      if (r16_req_r) begin
        {vec_x_r, vec_y_r} <= vec_norm(SUM_W'(r16_re_r), SUM_W'(r16_im_r));
        vec_tag_r <= '{cpc: 1'b0, gen: gen_r, idx: '0};
      end else if (cpc_req_r) begin
        {vec_x_r, vec_y_r} <= vec_norm(sum_re_r, sum_im_r);
        vec_tag_r <= '{cpc: 1'b1, gen: gen_r, idx: cpc_idx_r};
      end
    end
  end

  // VECTORING
  // The iterative CORDIC makes two micro-rotations per clock, so an R16 and a training event in
  // consecutive clocks both finish within VEC_LAT clocks. Each angle is read from its output
  // register exactly VEC_LAT clocks after the request, as the pipelined CORDIC gave it, which
  // keeps the load and the fine estimate on their clocks.
  logic                       hold_vld_r;
  logic signed [CORDIC_W-1:0] hold_x_r;
  logic signed [CORDIC_W-1:0] hold_y_r;
  vec_tag_t                   hold_tag_r;
  logic                       cordic_ready;
  logic                       cordic_take;
  logic        [ VEC_LAT-1:0] release_r;
  logic                       angle_fresh_r;

  assign cordic_take = (hold_vld_r || vec_vld_r) && cordic_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_vld_r <= 1'b0;
      hold_x_r   <= '0;
      hold_y_r   <= '0;
      hold_tag_r <= '0;
    end else begin
      if (vec_vld_r && (hold_vld_r || !cordic_ready)) begin
        hold_vld_r <= 1'b1;
        hold_x_r   <= vec_x_r;
        hold_y_r   <= vec_y_r;
        hold_tag_r <= vec_tag_r;
      end else if (cordic_take) begin
        hold_vld_r <= 1'b0;
      end
    end
  end

  logic                       vec_cordic_vld;
  logic                       vec_out_vld;
  logic signed [CORDIC_W-1:0] vec_out_x;
  logic signed [CORDIC_W-1:0] vec_out_y;
  logic signed [ ANGLE_W-1:0] vec_out_z;
  vec_tag_t                   vec_out_tag;

  fgr_cordic_iter #(
      .DATA_W             (CORDIC_W),
      .ANGLE_W            (ANGLE_W),
      .ITER               (14),
      .ROTATIONS_PER_CLOCK(2),
      .TAG_W              (VEC_TAG_W)
  ) u_vector (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_vld   (hold_vld_r || vec_vld_r),
      .o_ready (cordic_ready),
      .i_vector(1'b1),
      .i_x     (hold_vld_r ? hold_x_r : vec_x_r),
      .i_y     (hold_vld_r ? hold_y_r : vec_y_r),
      .i_z     ('0),
      .i_tag   (hold_vld_r ? hold_tag_r : vec_tag_r),
      .o_vld   (vec_cordic_vld),
      .o_x     (vec_out_x),
      .o_y     (vec_out_y),
      .o_z     (vec_out_z),
      .o_tag   (vec_out_tag)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_r     <= '0;
      angle_fresh_r <= 1'b0;
    end else begin
      release_r     <= {release_r[VEC_LAT-2:0], vec_vld_r};
      angle_fresh_r <= (angle_fresh_r || vec_cordic_vld) && !vec_out_vld;
    end
  end

  assign vec_out_vld = release_r[VEC_LAT-1];

  // COARSE INCREMENT
  logic signed [THETA_W-1:0] theta_x;
  logic                      load_pend_r;
  logic signed [  NCO_W-1:0] load_inc_r;
  logic        [ SLOT_W-1:0] load_slot_r;
  logic signed [  NCO_W-1:0] coarse_r;

  always_comb begin
    theta_x = THETA_W'(vec_out_z);
    if (vec_out_z >= AMB_ZONE && r16_neg_r) begin
      theta_x = THETA_W'(vec_out_z) - THETA_W'(65536);
    end else if (vec_out_z <= -AMB_ZONE && r16_pos_r) begin
      theta_x = THETA_W'(vec_out_z) + THETA_W'(65536);
    end
  end

  // FINE ESTIMATE
  logic                       fine_vld_r;
  logic        [NTRAIN_W-1:0] fine_idx_r;
  logic signed [   NCO_W-1:0] fine_r;  // residual increment r
  logic        [   TNC_W-1:0] fine_tnc_r;  // idx * (N + cp)
  logic signed [   NCO_W-1:0] resid_r;  // r of the latest estimate, for the commit
  logic signed [   NCO_W+8:0] phi_scaled;
  logic        [        10:0] sym_len;
  logic        [        10:0] fft_size;

  assign fft_size   = 11'd1 << i_cfg.fft_log2;
  assign sym_len    = fft_size + 11'(i_cfg.cp);
  assign phi_scaled = ((NCO_W + 9)'(vec_out_z) <<< 8) + ((NCO_W + 9)'(1) <<< (i_cfg.fft_log2 - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fine_vld_r <= 1'b0;
      fine_idx_r <= '0;
      fine_r     <= '0;
      fine_tnc_r <= '0;
    end else begin
      fine_vld_r <= vec_out_vld && vec_out_tag.cpc && vec_out_tag.gen == gen_r && !nco_load;
      if (vec_out_vld && vec_out_tag.cpc) begin
        fine_idx_r <= vec_out_tag.idx;
        fine_r     <= NCO_W'(phi_scaled >>> i_cfg.fft_log2);
        fine_tnc_r <= TNC_W'(vec_out_tag.idx) * TNC_W'(sym_len);
      end
    end
  end

  // COMMIT PHASE
  // The phase that r gathers from the centre of training window 0 to the commit stays on every
  // later data symbol, because the commit changes the increment only. It is formed on the
  // o_tph multiplier with the r that the NCO takes, in the clock after the commit takes effect.
  logic                      wend0_vld_r;
  logic        [SIDX_W-1:0]  wend0_r;  // training window 0 of the owner
  logic                      cph_calc_r;
  logic        [ TNC_W-1:0]  cph_dist_r;  // 2 (target - wend0) + N - 1

  logic signed [TPROD_W-1:0] tph_prod;
  logic        [  TNC_W-1:0] prod_a;
  logic signed [RESID_W-1:0] prod_b;
  logic                      corr_done_r;  // a pilot correction reached the NCO
  logic        [ SLOT_W-1:0] corr_slot_r;
  logic signed [  NCO_W-1:0] inc_r;

  assign prod_a   = cph_calc_r ? cph_dist_r : fine_tnc_r;
  assign prod_b   = cph_calc_r ? RESID_W'(resid_r) : RESID_W'(fine_r);
  assign tph_prod = TPROD_W'(signed'({1'b0, prod_a})) * TPROD_W'(prod_b);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cfo_vld  <= 1'b0;
      o_cfo_inc  <= '0;
      o_cfo_slot <= '0;
      o_tph_vld <= 1'b0;
      o_tph_idx <= '0;
      o_tph     <= '0;
      o_cph_vld  <= 1'b0;
      o_cph_slot <= '0;
      o_cph      <= '0;
    end else begin
      o_cfo_vld <= (fine_vld_r && !nco_load) || corr_done_r;
      o_tph_vld <= fine_vld_r && !nco_load;
      if (fine_vld_r && !nco_load) begin
        o_cfo_inc  <= coarse_r + fine_r;
        o_cfo_slot <= owner_r;
        o_tph_idx  <= fine_idx_r;
        o_tph      <= ANGLE_W'((tph_prod + TPH_HALF) >>> 8);
      end else if (corr_done_r) begin
        o_cfo_inc  <= inc_r;
        o_cfo_slot <= corr_slot_r;
      end
      o_cph_vld <= cph_calc_r && !nco_load;
      if (cph_calc_r) begin
        o_cph_slot <= owner_r;
        o_cph      <= ANGLE_W'((tph_prod + CPH_HALF) >>> 9);
      end
    end
  end

  // NCO EVENTS
  logic commit_pend_r;
  logic [SIDX_W-1:0] target_r;
  logic [SIDX_W-1:0] last_done_r;  // sidx of the last beat on o_cs with last set
  logic load_busy_r;  // from R16 until its load
  logic [SIDX_W-1:0] win_end_r[2**SLOT_W];
  logic corr_pend_r;
  logic [SIDX_W-1:0] corr_target_r;
  logic signed [ANGLE_W-1:0] corr_phase_r;
  logic signed [NCO_W-1:0] corr_inc_r;
  logic ncorr_take;
  logic boundary;
  logic commit_due;
  logic corr_due;
  logic signed [SIDX_W-1:0] target_diff;
  logic signed [SIDX_W-1:0] corr_diff;

  assign ncorr_take  = i_ncorr_vld && owner_vld_r && i_ncorr.slot == owner_r
                    && !i_r16_vld && !load_busy_r;
  assign boundary = i_cs_vld && i_cs.first;
  assign nco_load = boundary && load_pend_r;
  assign target_diff = $signed(i_cs.sidx - target_r);
  assign commit_due = commit_pend_r && target_diff >= 0;
  assign corr_diff = $signed(i_cs.sidx - corr_target_r);
  assign corr_due = corr_pend_r && corr_diff >= 0;

  logic signed [SIDX_W+1:0] cph_d2;

  assign cph_d2 = ((SIDX_W + 2)'($signed(target_r - wend0_r)) <<< 1)
                + (SIDX_W + 2)'($signed({1'b0, fft_size})) - 1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_pend_r   <= 1'b0;
      load_inc_r    <= '0;
      load_slot_r   <= '0;
      coarse_r      <= '0;
      resid_r       <= '0;
      owner_vld_r   <= 1'b0;
      owner_r       <= '0;
      gen_r         <= 1'b0;
      commit_pend_r <= 1'b0;
      target_r      <= '0;
      load_busy_r   <= 1'b0;
      win_end_r     <= '{default: '0};
      corr_pend_r   <= 1'b0;
      corr_target_r <= '0;
      corr_phase_r  <= '0;
      corr_inc_r    <= '0;
      corr_slot_r   <= '0;
      corr_done_r   <= 1'b0;
      cph_calc_r    <= 1'b0;
      cph_dist_r    <= '0;
      wend0_vld_r   <= 1'b0;
      wend0_r       <= '0;
    end else begin
      // coarse result
      if (vec_out_vld && !vec_out_tag.cpc) begin
        load_pend_r <= 1'b1;
        load_inc_r  <= NCO_W'(theta_x) <<< 4;
        load_slot_r <= r16_slot_r;
      end else if (nco_load) begin
        load_pend_r <= 1'b0;
      end

      if (nco_load) begin
        coarse_r    <= load_inc_r;
        owner_r     <= load_slot_r;
        owner_vld_r <= 1'b1;
        gen_r       <= !gen_r;
        resid_r     <= '0;
      end else if (fine_vld_r) begin
        resid_r <= fine_r;
      end

      // commit
      if (nco_load || (boundary && commit_due)) begin
        commit_pend_r <= 1'b0;
      end
      if (commit_take && !nco_load) begin
        commit_pend_r <= 1'b1;
        target_r      <= last_done_r + FINE_LAG_S;
      end

      // commit phase distance when the commit takes effect, zero without a training window 0
      cph_calc_r <= boundary && commit_due && !load_pend_r && owner_vld_r;
      if (boundary && commit_due && owner_vld_r) begin
        if (!wend0_vld_r || cph_d2 < 0) begin
          cph_dist_r <= '0;
        end else if (cph_d2 > DIST_MAX) begin
          cph_dist_r <= TNC_W'(DIST_MAX);
        end else begin
          cph_dist_r <= TNC_W'(cph_d2);
        end
      end
      if (nco_load) begin
        wend0_vld_r <= 1'b0;
      end else if (i_win_vld && i_win.tag.train && i_win.tag.idx == '0 && owner_vld_r
                   && i_win.tag.slot == owner_r) begin
        wend0_vld_r <= 1'b1;
        wend0_r     <= i_win.wend;
      end

      if (i_r16_vld) begin
        load_busy_r <= 1'b1;
      end else if (nco_load) begin
        load_busy_r <= 1'b0;
      end

      // pilot corrections
      if (i_win_vld) begin
        win_end_r[i_win.tag.slot] <= i_win.wend;
      end
      corr_done_r <= boundary && corr_due && !load_pend_r;
      if (nco_load || (boundary && corr_due)) begin
        corr_pend_r <= 1'b0;
      end
      if (ncorr_take) begin
        corr_pend_r   <= 1'b1;
        corr_target_r <= win_end_r[i_ncorr.slot] + LOOP_LAG_S;
        corr_phase_r  <= i_ncorr.dphase;
        corr_inc_r    <= i_ncorr.dinc;
        corr_slot_r   <= i_ncorr.slot;
      end
    end
  end

  // NCO
  logic        [  NCO_W-1:0] phase_r;
  logic        [  NCO_W-1:0] phase_nxt;
  logic signed [  NCO_W-1:0] inc_nxt;
  logic        [ANGLE_W-1:0] beat_angle;

  always_comb begin
    phase_nxt = phase_r + unsigned'(inc_r);
    inc_nxt   = inc_r;
    if (corr_due) begin
      phase_nxt = phase_nxt + {unsigned'(corr_phase_r), 8'h00};
      inc_nxt   = inc_nxt + corr_inc_r;
    end
    if (commit_due) begin
      inc_nxt = inc_nxt + resid_r;
    end
    if (load_pend_r) begin
      phase_nxt = '0;
      inc_nxt   = load_inc_r;
    end
    beat_angle = i_cs.first ? phase_nxt[NCO_W-1-:ANGLE_W] : phase_r[NCO_W-1-:ANGLE_W];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
      inc_r   <= '0;
    end else if (boundary) begin
      phase_r <= phase_nxt;
      inc_r   <= inc_nxt;
    end
  end

  assign o_nco_inc = inc_r;

  // ROTATOR
  logic                       rot_vld_r;
  logic signed [CORDIC_W-1:0] rot_x_r;
  logic signed [CORDIC_W-1:0] rot_y_r;
  logic signed [ ANGLE_W-1:0] rot_z_r;
  rot_tag_t                   rot_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rot_vld_r <= 1'b0;
      rot_x_r   <= '0;
      rot_y_r   <= '0;
      rot_z_r   <= '0;
      rot_tag_r <= '0;
    end else begin
      rot_vld_r <= i_cs_vld;
      rot_x_r <= CORDIC_W'(i_cs.x.re);
      rot_y_r <= CORDIC_W'(i_cs.x.im);
      rot_z_r <= -$signed(beat_angle);
      rot_tag_r <= '{
          sidx_low: i_cs.sidx[SIDX_LOW_W-1:0],
          chain: i_cs.chain,
          first: i_cs.first,
          last: i_cs.last,
          en: i_cs.en,
          sat: i_cs.sat,
          clip: i_cs.clip,
          blank: i_cs.blank,
          load: nco_load,
          load_slot: load_slot_r
      };
    end
  end

  logic                       rot_out_vld;
  logic signed [CORDIC_W-1:0] rot_out_x;
  logic signed [CORDIC_W-1:0] rot_out_y;
  logic signed [ ANGLE_W-1:0] rot_out_z;
  rot_tag_t                   rot_out_tag;

  fgr_cordic #(
      .DATA_W             (CORDIC_W),
      .ANGLE_W            (ANGLE_W),
      .ITER               (14),
      .ROTATIONS_PER_STAGE(2),
      .TAG_W              (ROT_TAG_W)
  ) u_rotate (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_vld   (rot_vld_r),
      .i_vector(1'b0),
      .i_x     (rot_x_r),
      .i_y     (rot_y_r),
      .i_z     (rot_z_r),
      .i_tag   (rot_tag_r),
      .o_vld   (rot_out_vld),
      .o_x     (rot_out_x),
      .o_y     (rot_out_y),
      .o_z     (rot_out_z),
      .o_tag   (rot_out_tag)
  );

  // LATENCY PAD
  // The rotator is registered after every second micro-rotation. These registers restore the
  // 19 clocks from i_cs to o_cs, on which sync and the reference timeline rely.
  logic     [ROT_PAD-1:0]               pad_vld_r;
  logic     [ROT_PAD-1:0][SAMPLE_W-1:0] pad_re_r;
  logic     [ROT_PAD-1:0][SAMPLE_W-1:0] pad_im_r;
  rot_tag_t [ROT_PAD-1:0]               pad_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pad_vld_r <= '0;
      pad_re_r  <= '0;
      pad_im_r  <= '0;
      pad_tag_r <= '0;
    end else begin
      pad_vld_r <= {pad_vld_r[ROT_PAD-2:0], rot_out_vld};
      pad_re_r  <= {pad_re_r[ROT_PAD-2:0], sat16(rot_out_x)};
      pad_im_r  <= {pad_im_r[ROT_PAD-2:0], sat16(rot_out_y)};
      pad_tag_r <= {pad_tag_r[ROT_PAD-2:0], rot_out_tag};
    end
  end

  // SAMPLE TIME OF THE OUTPUT BEAT
  // Only the low sidx bits travel through the rotator. Consecutive input beats differ in sidx by
  // 0 or 1, so the beat leaving now lies 0 to 19 sample times behind the latest input beat, and
  // its low bits place it exactly.
  logic     [    SIDX_W-1:0] in_sidx_r;
  logic     [SIDX_LOW_W-1:0] sidx_back;
  rot_tag_t                  pad_out_tag;

  assign pad_out_tag = pad_tag_r[ROT_PAD-1];
  assign sidx_back   = in_sidx_r[SIDX_LOW_W-1:0] - pad_out_tag.sidx_low;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_sidx_r <= '0;
    end else if (i_cs_vld) begin
      in_sidx_r <= i_cs.sidx;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cs_vld    <= 1'b0;
      o_cs        <= '0;
      o_load      <= 1'b0;
      o_load_slot <= '0;
      last_done_r <= '0;
    end else begin
      o_cs_vld <= pad_vld_r[ROT_PAD-1];
      o_load   <= pad_vld_r[ROT_PAD-1] && pad_out_tag.load;
      if (pad_vld_r[ROT_PAD-1]) begin
        o_cs.sidx  <= in_sidx_r - SIDX_W'(sidx_back);
        o_cs.chain <= pad_out_tag.chain;
        o_cs.first <= pad_out_tag.first;
        o_cs.last  <= pad_out_tag.last;
        o_cs.en    <= pad_out_tag.en;
        o_cs.sat   <= pad_out_tag.sat;
        o_cs.clip  <= pad_out_tag.clip;
        o_cs.blank <= pad_out_tag.blank;
        o_cs.x.re  <= pad_re_r[ROT_PAD-1];
        o_cs.x.im  <= pad_im_r[ROT_PAD-1];
      end
      if (pad_vld_r[ROT_PAD-1] && pad_out_tag.load) begin
        o_load_slot <= pad_out_tag.load_slot;
      end
      if (o_cs_vld && o_cs.last) begin
        last_done_r <= o_cs.sidx;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_cs_vld, o_load, o_cfo_vld, o_tph_vld, o_nco_inc}
  ))
  else $error("fgr_cfo: unknown control output");

  a_cs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cs_vld |-> !$isunknown(o_cs))
  else $error("fgr_cfo: unknown beat");

  a_load_on_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_load |-> o_cs_vld && o_cs.first)
  else $error("fgr_cfo: load marker off a first beat");

  a_rotator_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cs_vld |-> ##(ROT_PAD+12) o_cs_vld)
  else $error("fgr_cfo: beat lost in the rotator");

  a_tph_with_cfo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tph_vld |-> o_cfo_vld)
  else $error("fgr_cfo: residual phase without its estimate");

  a_one_correction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ncorr_take |-> !corr_pend_r)
  else $error("fgr_cfo: pilot correction while another is pending");

  a_correction_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fine_vld_r && corr_done_r))
  else $error("fgr_cfo: pilot correction and fine estimate in one clock");

  a_commit_phase_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fine_vld_r && cph_calc_r))
  else $error("fgr_cfo: commit phase and fine estimate on the multiplier in one clock");

  a_correction_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (boundary && corr_due && !load_pend_r) |-> owner_vld_r)
  else $error("fgr_cfo: pilot correction without an owner");

  logic sidx_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sidx_seen_r <= 1'b0;
    else if (i_cs_vld) sidx_seen_r <= 1'b1;
  end

  a_sidx_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cs_vld && sidx_seen_r |-> (i_cs.sidx - in_sidx_r) <= SIDX_W'(1))
  else $error("fgr_cfo: input sample times not consecutive");

  a_angle_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vec_out_vld |-> angle_fresh_r || vec_cordic_vld)
  else $error("fgr_cfo: angle not ready %0d clocks after its request", VEC_LAT);

  a_angle_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vec_cordic_vld |-> !angle_fresh_r)
  else $error("fgr_cfo: angle overwritten before it was used");

  a_hold_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (vec_vld_r && hold_vld_r) |-> cordic_take)
  else $error("fgr_cfo: third vectoring request while two wait");

  a_no_r16_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r16_vld |-> !r16_req_r)
  else $error("fgr_cfo: R16 arrived while the previous one waits");
`endif

  // unused CORDIC outputs, configuration and window fields
  logic unused;
  assign unused = ^{vec_out_x, vec_out_y, rot_out_z, i_cfg, i_win};

endmodule
