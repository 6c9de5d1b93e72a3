// Common phase and phase slope per data symbol from the pilot observations.
module fgr_pilot
  import fgr_pkg::*;
#(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9
) (
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  fgr_cfg_t      i_cfg,
    input  logic          i_plan_vld,
    input  fgr_plan_t     i_plan,
    input  logic          i_pil_vld,
    input  fgr_pil_t      i_pil,
    input  logic          i_win_vld,
    input  fgr_win_t      i_win,
    output logic          o_pc_vld,
    output fgr_pcorr_t    o_pc,
    output logic          o_ncorr_vld,
    output fgr_nco_corr_t o_ncorr,
    output logic          o_slip_vld,
    output fgr_slip_t     o_slip
);

  // WIDTHS
  localparam int K_W = FFT_LOG2_MAX + 1;  // signed tone index
  localparam int CNT_W = FFT_LOG2_MAX + 1;  // pilots per symbol
  localparam int SK_W = K_W + CNT_W;  // sum of k
  localparam int SKK_W = 2 * K_W + CNT_W;  // sum of k squared
  localparam int SD_W = ANGLE_W + CNT_W;  // sum of relative phases
  localparam int SKD_W = K_W + ANGLE_W + CNT_W;  // sum of k times phase
  localparam int DEN_W = CNT_W + SKK_W + 1;  // P sum(k^2) - sum(k)^2
  localparam int NS_W = CNT_W + SKD_W + 2;  // slope numerator
  localparam int LEN_W = $clog2(DEN_W + 1);
  localparam int COUNT_LEN_W = $clog2(CNT_W + 1);
  localparam int SPREAD_BITS = 8;  // log2 of the spread that gets the full drift gain
  localparam int MANT_W = 16;  // normalized denominator
  localparam int RECIP_F = 26;  // reciprocal = floor(2^26 / mantissa)
  localparam int RECIP_W = 13;
  localparam int CORDIC_W = SAMPLE_W;
  localparam int CORDIC_ITER = 13;
  localparam int CORDIC_TAG_W = K_W + 2 + SLOT_W;
  localparam int ANGLE_PAD = 6;  // registers after the CORDIC that keep its 16 clocks
  localparam int RAMP_W = ANGLE_W + K_W;

  // The small build forms the wide products of D and of the fit from 17-bit limbs, which
  // costs up to 19 clocks of latency. The large build keeps them whole, because with four
  // chains at N = 64 a walk with many pilot entries waits for the phase.
  localparam bit LIMB_PRODUCTS = NUM_CHAINS == 1;

  typedef logic signed [K_W-1:0] tone_t;

  // 17-bit limbs of a signed operand of the given width, the top one of up to 18 bits
  function automatic int limbs(int width);
    return (width <= 18) ? 1 : 1 + (width - 18 + 16) / 17;
  endfunction

  // SIGNED TONE INDEX
  logic  [TONE_W:0] fft_size;
  logic  [TONE_W:0] tone_wide;
  tone_t            tone_in;

  assign fft_size = {{TONE_W{1'b0}}, 1'b1} << i_cfg.fft_log2;
  assign tone_wide = ({1'b0, i_pil.tone} > (fft_size >> 1)) ? {1'b0, i_pil.tone} - fft_size
                                                             : {1'b0, i_pil.tone};
  assign tone_in = $signed(tone_wide[K_W-1:0]);

  // SYMBOL FRAMING
  // Beats before the first pilot of a symbol are dropped, so a symbol cut by a reset yields nothing.
  logic in_symbol_r;
  logic accept;

  assign accept = i_pil_vld && (i_pil.first || in_symbol_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_symbol_r <= 1'b0;
    end else if (accept) begin
      in_symbol_r <= !i_pil.last;
    end
  end

  // PILOT GEOMETRY
  // P, sum(k) and sum(k^2) are needed early for the reciprocal, so they are summed at the input.
  logic        [CNT_W-1:0] geo_count_r;
  logic signed [ SK_W-1:0] geo_sum_k_r;
  logic        [SKK_W-1:0] geo_sum_kk_r;
  logic        [CNT_W-1:0] geo_count_nxt;
  logic signed [ SK_W-1:0] geo_sum_k_nxt;
  logic        [SKK_W-1:0] geo_sum_kk_nxt;
  logic        [SKK_W-1:0] tone_sq;

  assign tone_sq = $unsigned(SKK_W'(tone_in) * SKK_W'(tone_in));
  assign geo_count_nxt = i_pil.first ? CNT_W'(1) : geo_count_r + 1'b1;
  assign geo_sum_k_nxt = i_pil.first ? SK_W'(tone_in) : geo_sum_k_r + SK_W'(tone_in);
  assign geo_sum_kk_nxt = i_pil.first ? tone_sq : geo_sum_kk_r + tone_sq;

  logic                    snap_vld_r;
  logic        [CNT_W-1:0] snap_count_r;
  logic signed [ SK_W-1:0] snap_sum_k_r;
  logic        [SKK_W-1:0] snap_sum_kk_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      geo_count_r <= '0;
      geo_sum_k_r <= '0;
      geo_sum_kk_r <= '0;
      snap_vld_r <= 1'b0;
      snap_count_r <= '0;
      snap_sum_k_r <= '0;
      snap_sum_kk_r <= '0;
    end else begin
      if (accept) begin
        geo_count_r  <= geo_count_nxt;
        geo_sum_k_r  <= geo_sum_k_nxt;
        geo_sum_kk_r <= geo_sum_kk_nxt;
      end
      snap_vld_r <= accept && i_pil.last;
      if (accept && i_pil.last) begin
        snap_count_r  <= geo_count_nxt;
        snap_sum_k_r  <= geo_sum_k_nxt;
        snap_sum_kk_r <= geo_sum_kk_nxt;
      end
    end
  end

  // DENOMINATOR
  logic             den_vld_r;
  logic [DEN_W-1:0] den_r;

  if (LIMB_PRODUCTS) begin : g_den_limbs
    // P sum(k^2) and sum(k)^2 take their limbs in turn on one multiplier, so D is exact.
    localparam int DA_W = (SK_W > CNT_W + 1) ? SK_W : CNT_W + 1;
    localparam int DB_W = (SKK_W + 1 > SK_W) ? SKK_W + 1 : SK_W;
    localparam int DP_W = DA_W + DB_W;

    logic                   den_start;
    logic                   den_second_r;  // sum(k)^2 is issued next
    logic                   den_ready;
    logic                   den_out_vld;
    logic signed [DP_W-1:0] den_out;
    logic                   den_first_r;  // the next result is P sum(k^2)
    logic signed [DP_W-1:0] den_count_kk_r;
    logic signed [DA_W-1:0] den_a;
    logic signed [DB_W-1:0] den_b;
    logic        [      2:0] den_a_limbs;
    logic        [      2:0] den_b_limbs;

    assign den_start = snap_vld_r || (den_second_r && den_ready);
    assign den_a = den_second_r ? DA_W'(snap_sum_k_r) : DA_W'($signed({1'b0, snap_count_r}));
    assign den_b = den_second_r ? DB_W'(snap_sum_k_r) : DB_W'($signed({1'b0, snap_sum_kk_r}));
    assign den_a_limbs = den_second_r ? 3'(limbs(SK_W)) : 3'(limbs(CNT_W + 1));
    assign den_b_limbs = den_second_r ? 3'(limbs(SK_W)) : 3'(limbs(SKK_W + 1));

    fgr_pilot_mul #(
        .A_W    (DA_W),
        .B_W    (DB_W),
        .LIMB_CW(3)
    ) u_den_mul (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_start  (den_start),
        .i_a      (den_a),
        .i_b      (den_b),
        .i_a_limbs(den_a_limbs),
        .i_b_limbs(den_b_limbs),
        .o_ready  (den_ready),
        .o_vld    (den_out_vld),
        .o_p      (den_out)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        den_second_r <= 1'b0;
        den_first_r <= 1'b1;
        den_count_kk_r <= '0;
        den_vld_r <= 1'b0;
        den_r <= '0;
      end else begin
        if (snap_vld_r) begin
          den_second_r <= 1'b1;
        end else if (den_second_r && den_ready) begin
          den_second_r <= 1'b0;
        end
        den_vld_r <= den_out_vld && !den_first_r;
        if (den_out_vld) begin
          den_first_r <= !den_first_r;
          if (den_first_r) begin
            den_count_kk_r <= den_out;
          end else begin
            den_r <= DEN_W'(den_count_kk_r - den_out);
          end
        end
      end
    end
  end else begin : g_den_whole
    logic             den_prod_vld_r;
    logic [DEN_W-1:0] den_count_kk_r;
    logic [DEN_W-1:0] den_k_k_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        den_prod_vld_r <= 1'b0;
        den_count_kk_r <= '0;
        den_k_k_r <= '0;
        den_vld_r <= 1'b0;
        den_r <= '0;
      end else begin
        den_prod_vld_r <= snap_vld_r;
        den_count_kk_r <= DEN_W'(snap_count_r) * DEN_W'(snap_sum_kk_r);
        den_k_k_r <= $unsigned(DEN_W'(snap_sum_k_r) * DEN_W'(snap_sum_k_r));
        den_vld_r <= den_prod_vld_r;
        den_r <= den_count_kk_r - den_k_k_r;
      end
    end
  end

  // NORMALIZATION
  logic [ LEN_W-1:0] den_len;
  logic [MANT_W-1:0] den_mant;

  always_comb begin
    den_len = '0;
    for (int i = 0; i < DEN_W; i++) begin
      if (den_r[i]) begin
        den_len = LEN_W'(unsigned'(i + 1));
      end
    end
  end

  assign den_mant = (int'(den_len) >= MANT_W) ? MANT_W'(den_r >> (int'(den_len) - MANT_W))
                                              : MANT_W'(den_r << (MANT_W - int'(den_len)));

  logic              norm_vld_r;
  logic [MANT_W-1:0] norm_mant_r;
  logic [ LEN_W-1:0] norm_len_r;
  logic              norm_zero_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      norm_vld_r  <= 1'b0;
      norm_mant_r <= '0;
      norm_len_r  <= '0;
      norm_zero_r <= 1'b1;
    end else begin
      norm_vld_r  <= den_vld_r;
      norm_mant_r <= den_mant;
      norm_len_r  <= den_len;
      norm_zero_r <= den_r == '0;
    end
  end

  // RECIPROCAL
  // One quotient bit per clock takes 14 clocks, and one register after the divider keeps the 15
  // clocks of the pipelined divider that the numerator path is aligned to.
  logic                      div_ready;
  logic                      div_vld;
  logic signed [RECIP_W-1:0] div_q;
  logic                      div_sat;
  logic        [    LEN_W:0] div_tag;
  logic                      recip_vld;
  logic signed [RECIP_W-1:0] recip_q;
  logic                      recip_sat_unused;
  logic        [    LEN_W:0] recip_tag;

  fgr_div_iter #(
      .NUM_W         (2),
      .DEN_W         (MANT_W),
      .Q_W           (RECIP_W),
      .FRAC          (RECIP_F),
      .BITS_PER_CLOCK(1),
      .TAG_W         (LEN_W + 1)
  ) u_recip (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_vld    (norm_vld_r),
      .o_ready  (div_ready),
      .i_num    (2'sd1),
      .i_den    (norm_mant_r),
      .i_den_min('0),
      .i_tag    ({norm_zero_r, norm_len_r}),
      .o_vld    (div_vld),
      .o_q      (div_q),
      .o_sat    (div_sat),
      .o_tag    (div_tag)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recip_vld        <= 1'b0;
      recip_q          <= '0;
      recip_sat_unused <= 1'b0;
      recip_tag        <= '0;
    end else begin
      recip_vld <= div_vld;
      if (div_vld) begin
        recip_q          <= div_q;
        recip_sat_unused <= div_sat;
        recip_tag        <= div_tag;
      end
    end
  end

  // RECIPROCAL OF P
  // The phase is the mean of the relative phases, so P gets its own divider. P is known with
  // the geometry sums, and the quotient is ready before the phase sums.
  logic [COUNT_LEN_W-1:0] count_len;
  logic [     MANT_W-1:0] count_mant;

  always_comb begin
    count_len = '0;
    for (int i = 0; i < CNT_W; i++) begin
      if (snap_count_r[i]) begin
        count_len = COUNT_LEN_W'(unsigned'(i + 1));
      end
    end
  end

  assign count_mant = MANT_W'({snap_count_r, {MANT_W{1'b0}}} >> count_len);

  logic                      count_norm_vld_r;
  logic [        MANT_W-1:0] count_norm_mant_r;
  logic [   COUNT_LEN_W-1:0] count_norm_len_r;
  logic                      count_div_ready;
  logic                      count_div_vld;
  logic signed [RECIP_W-1:0] count_div_q;
  logic                      count_div_sat;
  logic [   COUNT_LEN_W-1:0] count_div_tag;
  logic                      count_recip_vld;
  logic signed [RECIP_W-1:0] count_recip_q;
  logic [   COUNT_LEN_W-1:0] count_recip_len;
  logic                      count_recip_sat_unused;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_norm_vld_r  <= 1'b0;
      count_norm_mant_r <= '0;
      count_norm_len_r  <= '0;
    end else begin
      count_norm_vld_r  <= snap_vld_r;
      count_norm_mant_r <= count_mant;
      count_norm_len_r  <= count_len;
    end
  end

  fgr_div_iter #(
      .NUM_W         (2),
      .DEN_W         (MANT_W),
      .Q_W           (RECIP_W),
      .FRAC          (RECIP_F),
      .BITS_PER_CLOCK(1),
      .TAG_W         (COUNT_LEN_W)
  ) u_count_recip (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_vld    (count_norm_vld_r),
      .o_ready  (count_div_ready),
      .i_num    (2'sd1),
      .i_den    (count_norm_mant_r),
      .i_den_min('0),
      .i_tag    (count_norm_len_r),
      .o_vld    (count_div_vld),
      .o_q      (count_div_q),
      .o_sat    (count_div_sat),
      .o_tag    (count_div_tag)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_recip_vld        <= 1'b0;
      count_recip_q          <= '0;
      count_recip_len        <= '0;
      count_recip_sat_unused <= 1'b0;
    end else begin
      count_recip_vld <= count_div_vld;
      if (count_div_vld) begin
        count_recip_q          <= count_div_q;
        count_recip_len        <= count_div_tag;
        count_recip_sat_unused <= count_div_sat;
      end
    end
  end

  // PILOT ANGLES
  // A pilot can arrive every second clock, which is too often for an iterative CORDIC, so the
  // pipelined one is registered after every second micro-rotation and padded back to 16 clocks.
  logic                           cordic_vld;
  logic signed [     ANGLE_W-1:0] cordic_z;
  logic        [CORDIC_TAG_W-1:0] cordic_tag;
  logic signed [    CORDIC_W-1:0] ang_x_unused;
  logic signed [    CORDIC_W-1:0] ang_y_unused;

  fgr_cordic #(
      .DATA_W             (CORDIC_W),
      .ANGLE_W            (ANGLE_W),
      .ITER               (CORDIC_ITER),
      .ROTATIONS_PER_STAGE(2),
      .TAG_W              (CORDIC_TAG_W)
  ) u_cordic (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_vld   (accept),
      .i_vector(1'b1),
      .i_x     (i_pil.z.re),
      .i_y     (i_pil.z.im),
      .i_z     ('0),
      .i_tag   ({i_pil.slot, i_pil.first, i_pil.last, tone_in}),
      .o_vld   (cordic_vld),
      .o_x     (ang_x_unused),
      .o_y     (ang_y_unused),
      .o_z     (cordic_z),
      .o_tag   (cordic_tag)
  );

  logic [ANGLE_PAD-1:0]                   pad_vld_r;
  logic [ANGLE_PAD-1:0][     ANGLE_W-1:0] pad_z_r;
  logic [ANGLE_PAD-1:0][CORDIC_TAG_W-1:0] pad_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pad_vld_r <= '0;
      pad_z_r   <= '0;
      pad_tag_r <= '0;
    end else begin
      pad_vld_r <= {pad_vld_r[ANGLE_PAD-2:0], cordic_vld};
      pad_z_r   <= {pad_z_r[ANGLE_PAD-2:0], cordic_z};
      pad_tag_r <= {pad_tag_r[ANGLE_PAD-2:0], cordic_tag};
    end
  end

  logic                           ang_vld;
  logic signed [     ANGLE_W-1:0] ang;
  logic        [CORDIC_TAG_W-1:0] ang_tag;

  assign ang_vld = pad_vld_r[ANGLE_PAD-1];
  assign ang     = $signed(pad_z_r[ANGLE_PAD-1]);
  assign ang_tag = pad_tag_r[ANGLE_PAD-1];

  logic               ang_first;
  logic               ang_last;
  tone_t              ang_tone;
  logic  [SLOT_W-1:0] ang_slot;

  assign ang_slot  = ang_tag[CORDIC_TAG_W-1-:SLOT_W];
  assign ang_first = ang_tag[K_W+1];
  assign ang_last  = ang_tag[K_W];
  assign ang_tone  = $signed(ang_tag[K_W-1:0]);

  // PREDICTED RAMP
  // The drift filter's ramp comes off before the fit, so only its error can wrap the phases.
  logic signed [ANGLE_W-1:0] ramp;
  logic signed [ RAMP_W-1:0] ramp_prod;

  assign ramp_prod = RAMP_W'(ramp) * RAMP_W'(ang_tone);

  logic                      dr_vld_r;
  logic                      dr_first_r;
  logic                      dr_last_r;
  tone_t                     dr_tone_r;
  logic signed [ANGLE_W-1:0] dr_ang_r;
  logic signed [ANGLE_W-1:0] dr_ramp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dr_vld_r   <= 1'b0;
      dr_first_r <= 1'b0;
      dr_last_r  <= 1'b0;
      dr_tone_r  <= '0;
      dr_ang_r   <= '0;
      dr_ramp_r  <= '0;
    end else begin
      dr_vld_r   <= ang_vld;
      dr_first_r <= ang_first;
      dr_last_r  <= ang_last;
      dr_tone_r  <= ang_tone;
      dr_ang_r   <= ang;
      dr_ramp_r  <= ANGLE_W'(ramp_prod >>> 4);
    end
  end

  // RELATIVE PHASE
  // Phases are taken against the first pilot, so that only the spread across the band can wrap.
  logic signed [ANGLE_W-1:0] base_r;
  logic signed [ANGLE_W-1:0] unramped;
  logic signed [ANGLE_W-1:0] rel;

  assign unramped = dr_ang_r - dr_ramp_r;
  assign rel = dr_first_r ? $signed(ANGLE_W'(0)) : unramped - base_r;

  logic                          rel_vld_r;
  logic                          rel_first_r;
  logic                          rel_last_r;
  tone_t                         rel_tone_r;
  logic signed [    ANGLE_W-1:0] rel_r;
  logic signed [K_W+ANGLE_W-1:0] rel_k_r;
  logic signed [    ANGLE_W-1:0] rel_base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r <= '0;
      rel_vld_r <= 1'b0;
      rel_first_r <= 1'b0;
      rel_last_r <= 1'b0;
      rel_tone_r <= '0;
      rel_r <= '0;
      rel_k_r <= '0;
      rel_base_r <= '0;
    end else begin
      if (dr_vld_r && dr_first_r) begin
        base_r <= unramped;
      end
      rel_vld_r <= dr_vld_r;
      rel_first_r <= dr_first_r;
      rel_last_r <= dr_last_r;
      rel_tone_r <= dr_tone_r;
      rel_r <= rel;
      rel_k_r <= (K_W + ANGLE_W)'(dr_tone_r) * (K_W + ANGLE_W)'(rel);
      rel_base_r <= dr_first_r ? unramped : base_r;
    end
  end

  // PHASE SUMS
  logic        [CNT_W-1:0] sum_count_r;
  logic signed [ SK_W-1:0] sum_k_r;
  logic signed [ SD_W-1:0] sum_d_r;
  logic signed [SKD_W-1:0] sum_kd_r;
  logic        [CNT_W-1:0] sum_count_nxt;
  logic signed [ SK_W-1:0] sum_k_nxt;
  logic signed [ SD_W-1:0] sum_d_nxt;
  logic signed [SKD_W-1:0] sum_kd_nxt;

  assign sum_count_nxt = rel_first_r ? CNT_W'(1) : sum_count_r + 1'b1;
  assign sum_k_nxt = rel_first_r ? SK_W'(rel_tone_r) : sum_k_r + SK_W'(rel_tone_r);
  assign sum_d_nxt = rel_first_r ? SD_W'(rel_r) : sum_d_r + SD_W'(rel_r);
  assign sum_kd_nxt = rel_first_r ? SKD_W'(rel_k_r) : sum_kd_r + SKD_W'(rel_k_r);

  // Only symbols with two or more pilots load the totals, because a single-pilot symbol needs
  // no products with its D of zero. The totals hold until the next such symbol.
  logic                      tot_vld_r;
  logic                      tot_multi_r;
  logic        [  CNT_W-1:0] tot_count_r;
  logic signed [   SK_W-1:0] tot_k_r;
  logic signed [   SD_W-1:0] tot_d_r;
  logic signed [  SKD_W-1:0] tot_kd_r;
  logic signed [ANGLE_W-1:0] tot_base_r;
  logic                      multi_nxt;

  assign multi_nxt = sum_count_nxt > CNT_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_count_r <= '0;
      sum_k_r <= '0;
      sum_d_r <= '0;
      sum_kd_r <= '0;
      tot_vld_r <= 1'b0;
      tot_multi_r <= 1'b0;
      tot_count_r <= '0;
      tot_k_r <= '0;
      tot_d_r <= '0;
      tot_kd_r <= '0;
      tot_base_r <= '0;
    end else begin
      if (rel_vld_r) begin
        sum_count_r <= sum_count_nxt;
        sum_k_r <= sum_k_nxt;
        sum_d_r <= sum_d_nxt;
        sum_kd_r <= sum_kd_nxt;
      end
      tot_vld_r <= rel_vld_r && rel_last_r;
      if (rel_vld_r && rel_last_r) begin
        tot_multi_r <= multi_nxt;
        tot_base_r  <= rel_base_r;
      end
      if (rel_vld_r && rel_last_r && multi_nxt) begin
        tot_count_r <= sum_count_nxt;
        tot_k_r <= sum_k_nxt;
        tot_d_r <= sum_d_nxt;
        tot_kd_r <= sum_kd_nxt;
      end
    end
  end

  // NUMERATORS AND SCALING
  localparam int SS_W = NS_W + RECIP_W + 1;
  localparam int SC_W = SD_W + RECIP_W + 1;

  logic                      scale_vld_r;
  logic signed [   SS_W-1:0] scale_slope_r;
  logic signed [   SC_W-1:0] scale_phase_r;
  logic        [  LEN_W-1:0] scale_len_r;
  logic    [COUNT_LEN_W-1:0] scale_count_len_r;
  logic                      scale_zero_r;
  logic signed [ANGLE_W-1:0] scale_base_r;

  fgr_pilot_fit #(
      .LIMB_PRODUCTS(LIMB_PRODUCTS),
      .CNT_W        (CNT_W),
      .SK_W         (SK_W),
      .SD_W         (SD_W),
      .SKD_W        (SKD_W),
      .NS_W         (NS_W),
      .RECIP_W      (RECIP_W),
      .LEN_W        (LEN_W),
      .COUNT_LEN_W  (COUNT_LEN_W)
  ) u_fit (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tot_vld    (tot_vld_r),
      .i_tot_multi  (tot_multi_r),
      .i_tot_count  (tot_count_r),
      .i_tot_k      (tot_k_r),
      .i_tot_d      (tot_d_r),
      .i_tot_kd     (tot_kd_r),
      .i_tot_base   (tot_base_r),
      .i_recip_vld  (recip_vld),
      .i_recip_q    (recip_q),
      .i_recip_tag  (recip_tag),
      .i_count_recip_vld(count_recip_vld),
      .i_count_recip_q  (count_recip_q),
      .i_count_recip_len(count_recip_len),
      .o_scale_vld  (scale_vld_r),
      .o_scale_slope(scale_slope_r),
      .o_scale_phase(scale_phase_r),
      .o_scale_len  (scale_len_r),
      .o_scale_count_len(scale_count_len_r),
      .o_scale_zero (scale_zero_r),
      .o_scale_base (scale_base_r)
  );

  // ROUNDING AND OUTPUT
  localparam logic signed [SS_W-1:0] SLOPE_MAX = SS_W'((1 <<< (ANGLE_W - 1)) - 1);

  logic signed [SS_W-1:0] slope_round;
  logic signed [ANGLE_W-1:0] phase_round;
  logic signed [ANGLE_W-1:0] slope_sat;

  assign slope_round = (scale_slope_r + (SS_W'(1) <<< (int'(scale_len_r) + 5)))
                     >>> (int'(scale_len_r) + 6);
  assign phase_round = ANGLE_W'((scale_phase_r + (SC_W'(1) <<< (int'(scale_count_len_r) + 9)))
                     >>> (int'(scale_count_len_r) + 10));
  assign slope_sat = (slope_round > SLOPE_MAX) ? ANGLE_W'(SLOPE_MAX)
                   : (slope_round < -SLOPE_MAX) ? ANGLE_W'(-SLOPE_MAX) : ANGLE_W'(slope_round);

  logic signed [ANGLE_W-1:0] fit_slope;
  logic signed [ANGLE_W-1:0] fit_phase;

  assign fit_slope = scale_zero_r ? $signed(ANGLE_W'(0)) : slope_sat;
  assign fit_phase = scale_base_r + phase_round;

  // SPREAD WEIGHT
  // A slope from pilots close together is mostly noise, so the drift filter takes its error
  // shifted down by how far the spread D/P falls short of 2^SPREAD_BITS.
  logic signed [LEN_W+1:0] spread_gap;
  logic        [      3:0] fit_shift;

  assign spread_gap = (LEN_W + 2)'(SPREAD_BITS) + (LEN_W + 2)'(scale_count_len_r)
                    - (LEN_W + 2)'(scale_len_r);
  assign fit_shift = (spread_gap <= 0) ? 4'd0 : (spread_gap >= 15) ? 4'd15 : 4'(spread_gap);

  // DRIFT, LOOP AND SLIP
  fgr_pilot_track u_track (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_cfg),
      .i_plan_vld  (i_plan_vld),
      .i_plan      (i_plan),
      .i_start     (ang_vld && ang_first),
      .i_start_slot(ang_slot),
      .o_ramp      (ramp),
      .i_fit_vld   (scale_vld_r),
      .i_fit_slope (fit_slope),
      .i_fit_phase (fit_phase),
      .i_fit_skip  (scale_zero_r),
      .i_fit_shift (fit_shift),
      .i_win_vld   (i_win_vld),
      .i_win       (i_win),
      .o_pc_vld    (o_pc_vld),
      .o_pc        (o_pc),
      .o_ncorr_vld (o_ncorr_vld),
      .o_ncorr     (o_ncorr),
      .o_slip_vld  (o_slip_vld),
      .o_slip      (o_slip)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_fft_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pil_vld |-> int'(i_cfg.fft_log2) <= FFT_LOG2_MAX)
  else $error("fgr_pilot: FFT size beyond the build");

  a_reciprocal_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (recip_vld && !recip_tag[LEN_W]) |-> !recip_sat_unused)
  else $error("fgr_pilot: reciprocal saturated");

  a_divider_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) norm_vld_r |-> div_ready)
  else $error("fgr_pilot: reciprocal requested while the divider is busy");

  a_count_divider_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_norm_vld_r |-> count_div_ready)
  else $error("fgr_pilot: reciprocal of P requested while its divider is busy");

  a_count_reciprocal_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_recip_vld |-> !count_recip_sat_unused)
  else $error("fgr_pilot: reciprocal of P saturated");

  a_first_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_pil_vld && i_pil.first) |-> !in_symbol_r)
  else $error("fgr_pilot: first pilot inside a symbol");

  a_denominator_sign :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) den_vld_r |-> !den_r[DEN_W-1])
  else $error("fgr_pilot: negative denominator");

  a_outputs_known :
  assert property (@(posedge i_clk) !$isunknown({o_pc_vld, o_pc, o_ncorr_vld, o_slip_vld}))
  else $error("fgr_pilot: unknown output");
`endif

endmodule
