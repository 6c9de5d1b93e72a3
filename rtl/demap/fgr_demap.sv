// Gray square-QAM max-log soft demapper with per-tone SNR scaling and decision-directed EVM.
module fgr_demap
  import fgr_pkg::*;
  import fgr_demap_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_dt_vld,
    input  fgr_dtone_t              i_dt,
    output logic                    o_llr_vld,
    output fgr_llr_t                o_llr,
    output logic                    o_evm_vld,
    output logic       [SLOT_W-1:0] o_evm_slot,
    output logic       [      15:0] o_evm
);

  // FORMATS
  localparam int WEIGHT_W = SCALE_W + 1;  // round(scale * a), u8.8
  localparam int PROD_W = WEIGHT_W + L_W + 1;
  localparam int PROD_SHIFT = 8 + X_F;
  localparam int LLR_MAX = 31;
  localparam int ERR_W = X_W + 2;
  localparam int POWER_W = 2 * ERR_W;
  localparam int POWER_SHIFT = 2 * X_F - 16;  // error power to u.16
  localparam int EPOWER_W = 20;  // one tone's error power, u4.16 saturated
  localparam int COUNT_W = 22;
  localparam int ACC_W = EPOWER_W + COUNT_W;

  typedef logic signed [PROD_W-1:0] prod_t;

  // STAGE 1: METRICS, WEIGHT, SLICE
  metric_t [AXIS_BITS-1:0] metric_re;
  metric_t [AXIS_BITS-1:0] metric_im;
  int                      bits_axis;
  int                      mod_index;

  assign mod_index = (i_dt.mod > MOD_QAM256) ? int'(MOD_QAM256) : int'(i_dt.mod);
  assign bits_axis = axis_bits(fgr_mod_e'(mod_index));
  assign metric_re = axis_metrics(i_dt.x.re, bits_axis, mod_index);
  assign metric_im = axis_metrics(i_dt.x.im, bits_axis, mod_index);

  // THRESHOLD CORRECTIONS
  // Thresholds above T_1 differ from T_1 shifted by at most two LSB, so T_k W is formed
  // from the one product T_1 W and a small multiple of W.
  typedef logic signed [2:0] correction_t;
  typedef correction_t [4:0][AXIS_BITS-1:0] correction_table_t;

  function automatic correction_table_t correction_table();
    correction_table_t values;
    values = '0;
    for (int m = 0; m < 5; m++) begin
      for (int k = 2; k < AXIS_BITS; k++) begin
        if (k < axis_bits(fgr_mod_e'(m))) begin
          values[m][k] = 3'(int'(THRESHOLD[m][k]) - (int'(THRESHOLD[m][1]) << (k - 1)));
        end
      end
    end
    return values;
  endfunction

  localparam correction_table_t CORRECTION = correction_table();

  // STAGE 1 REGISTERS
  fgr_tag_t                        s1_tag_r;
  logic        [       TONE_W-1:0] s1_tone_r;
  logic                            s1_last_r;
  fgr_mod_e                        s1_mod_r;
  logic                            s1_vld_r;
  fgr_cplx_t                       s1_x_r;
  logic        [    AXIS_BITS-2:0] s1_neg_re_r;  // signs of M_0 to M_(b-2)
  logic        [    AXIS_BITS-2:0] s1_neg_im_r;
  logic        [     WEIGHT_W-1:0] s1_weight_r;
  logic        [          X_W-1:0] s1_t1_r;
  logic signed [        ERR_W-1:0] s1_err_re_r;
  logic signed [        ERR_W-1:0] s1_err_im_r;
  logic        [SCALE_W+AMP_W-1:0] weight_full;
  logic signed [            X_W:0] slice_re;
  logic signed [            X_W:0] slice_im;
  logic        [    AXIS_BITS-2:0] neg_re;
  logic        [    AXIS_BITS-2:0] neg_im;

  assign weight_full = i_dt.scale * AMP[mod_index];

  fgr_demap_slice u_slice (
      .i_x  (i_dt.x),
      .i_mod(i_dt.mod),
      .o_re (slice_re),
      .o_im (slice_im)
  );

  always_comb begin
    for (int j = 0; j < AXIS_BITS - 1; j++) begin
      neg_re[j] = metric_re[j][L_W-1];
      neg_im[j] = metric_im[j][L_W-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_vld_r <= 1'b0;
      s1_tag_r <= '0;
      s1_tone_r <= '0;
      s1_last_r <= 1'b0;
      s1_mod_r <= MOD_BPSK;
      s1_x_r <= '0;
      s1_neg_re_r <= '0;
      s1_neg_im_r <= '0;
      s1_weight_r <= '0;
      s1_t1_r <= '0;
      s1_err_re_r <= '0;
      s1_err_im_r <= '0;
    end else begin
      s1_vld_r <= i_dt_vld;
      s1_tag_r <= i_dt.tag;
      s1_tone_r <= i_dt.tone;
      s1_last_r <= i_dt.last;
      s1_mod_r <= i_dt.mod;
      s1_x_r <= i_dt.x;
      s1_neg_re_r <= neg_re;
      s1_neg_im_r <= neg_im;
      s1_weight_r <= WEIGHT_W'((weight_full + (1 << 14)) >> 15);
      s1_t1_r <= THRESHOLD[mod_index][1];
      s1_err_re_r <= ERR_W'(i_dt.x.re) - ERR_W'(slice_re);
      s1_err_im_r <= ERR_W'(i_dt.x.im) - ERR_W'(slice_im);
    end
  end

  // STAGE 2: PRODUCTS
  // Every metric is x, |x| or a threshold combined by sums and magnitudes, so its product
  // with W follows from x W and T_1 W.
  logic signed [   WEIGHT_W:0] s1_weight_signed;
  logic        [   PROD_W-2:0] threshold_product;
  fgr_tag_t                    s2_tag_r;
  logic        [   TONE_W-1:0] s2_tone_r;
  logic                        s2_last_r;
  fgr_mod_e                    s2_mod_r;
  logic                        s2_vld_r;
  prod_t                       s2_xw_re_r;
  prod_t                       s2_xw_im_r;
  prod_t                       s2_tw_r;
  logic        [ WEIGHT_W-1:0] s2_weight_r;
  logic        [AXIS_BITS-2:0] s2_neg_re_r;
  logic        [AXIS_BITS-2:0] s2_neg_im_r;
  logic        [  POWER_W-1:0] s2_power_r;
  logic signed [  POWER_W-1:0] square_re;
  logic signed [  POWER_W-1:0] square_im;

  assign s1_weight_signed = $signed({1'b0, s1_weight_r});
  assign threshold_product = s1_t1_r * s1_weight_r;
  assign square_re = s1_err_re_r * s1_err_re_r;
  assign square_im = s1_err_im_r * s1_err_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_vld_r <= 1'b0;
      s2_tag_r <= '0;
      s2_tone_r <= '0;
      s2_last_r <= 1'b0;
      s2_mod_r <= MOD_BPSK;
      s2_xw_re_r <= '0;
      s2_xw_im_r <= '0;
      s2_tw_r <= '0;
      s2_weight_r <= '0;
      s2_neg_re_r <= '0;
      s2_neg_im_r <= '0;
      s2_power_r <= '0;
    end else begin
      s2_vld_r <= s1_vld_r;
      s2_tag_r <= s1_tag_r;
      s2_tone_r <= s1_tone_r;
      s2_last_r <= s1_last_r;
      s2_mod_r <= s1_mod_r;
      s2_xw_re_r <= s1_x_r.re * s1_weight_signed;
      s2_xw_im_r <= s1_x_r.im * s1_weight_signed;
      s2_tw_r <= $signed({1'b0, threshold_product});
      s2_weight_r <= s1_weight_r;
      s2_neg_re_r <= s1_neg_re_r;
      s2_neg_im_r <= s1_neg_im_r;
      s2_power_r <= $unsigned(square_re) + $unsigned(square_im);
    end
  end

  // STAGE 3: METRIC PRODUCTS, ROUNDING AND SATURATION
  function automatic prod_t negate_if(prod_t value, logic negate);
    return negate ? -value : value;
  endfunction

  function automatic prod_t times_correction(logic [WEIGHT_W-1:0] weight, correction_t c);
    prod_t weight_wide;
    weight_wide = PROD_W'(weight);
    case (c)
      -3'sd1:  return -weight_wide;
      -3'sd2:  return -(weight_wide <<< 1);
      3'sd1:   return weight_wide;
      3'sd2:   return weight_wide <<< 1;
      default: return '0;
    endcase
  endfunction

  // M_0 W, then T_(b-1) W - |x| W, then |M_(j-1) W| - T_(b-j) W
  function automatic prod_t [AXIS_BITS-1:0] axis_products(
      prod_t xw, prod_t [AXIS_BITS-1:1] threshold_products, logic [AXIS_BITS-2:0] neg, int bits);
    prod_t [AXIS_BITS-1:0] result;
    result = '0;
    result[0] = xw;
    for (int j = 1; j < AXIS_BITS; j++) begin
      if (j == 1 && bits > 1) begin
        result[1] = threshold_products[bits-1] - negate_if(xw, neg[0]);
      end else if (j < bits) begin
        result[j] = negate_if(result[j-1], neg[j-1]) - threshold_products[bits-j];
      end
    end
    return result;
  endfunction

  function automatic logic [LLR_W-1:0] llr_of(prod_t product);
    logic signed [PROD_W-1:0] rounded;
    rounded = (product + (PROD_W'(1) <<< (PROD_SHIFT - 1))) >>> PROD_SHIFT;
    if (rounded > PROD_W'(LLR_MAX)) begin
      return LLR_W'(LLR_MAX);
    end else if (rounded < -PROD_W'(LLR_MAX)) begin
      return LLR_W'(-LLR_MAX);
    end
    return LLR_W'($unsigned(rounded));
  endfunction

  int                       s2_mod_index;
  int                       s2_bits_axis;
  prod_t [   AXIS_BITS-1:1] tw;
  prod_t [   AXIS_BITS-1:0] products_re;
  prod_t [   AXIS_BITS-1:0] products_im;
  prod_t [LLR_PER_BEAT-1:0] products;

  assign s2_mod_index = (s2_mod_r > MOD_QAM256) ? int'(MOD_QAM256) : int'(s2_mod_r);
  assign s2_bits_axis = axis_bits(fgr_mod_e'(s2_mod_index));

  always_comb begin
    tw[1] = s2_tw_r;
    for (int k = 2; k < AXIS_BITS; k++) begin
      tw[k] = (s2_tw_r <<< (k - 1)) + times_correction(s2_weight_r, CORRECTION[s2_mod_index][k]);
    end
  end

  assign products_re = axis_products(s2_xw_re_r, tw, s2_neg_re_r, s2_bits_axis);
  assign products_im = axis_products(s2_xw_im_r, tw, s2_neg_im_r, s2_bits_axis);

  // I products first, then Q, in bit order
  always_comb begin
    products = '0;
    for (int j = 0; j < AXIS_BITS; j++) begin
      if (j < s2_bits_axis) begin
        products[j] = products_re[j];
        if (s2_mod_index != int'(MOD_BPSK)) begin
          products[s2_bits_axis+j] = products_im[j];
        end
      end
    end
  end

  logic [EPOWER_W-1:0] tone_power;
  assign tone_power = (s2_power_r >> POWER_SHIFT) > POWER_W'({EPOWER_W{1'b1}})
                    ? '1 : EPOWER_W'(s2_power_r >> POWER_SHIFT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_llr_vld <= 1'b0;
      o_llr <= '0;
    end else begin
      o_llr_vld  <= s2_vld_r;
      o_llr.tag  <= s2_tag_r;
      o_llr.tone <= s2_tone_r;
      o_llr.last <= s2_last_r;
      for (int j = 0; j < LLR_PER_BEAT; j++) begin
        o_llr.llr[j] <= llr_of(products[j]);
      end
    end
  end

  // EVM ACCUMULATION
  // A burst starts at data symbol 0 after a symbol boundary or on a change of slot.
  logic               boundary_r;
  logic [ SLOT_W-1:0] slot_r;
  logic [  ACC_W-1:0] acc_power_r;
  logic [COUNT_W-1:0] acc_count_r;
  logic               burst_start;
  logic               burst_end;
  logic [  ACC_W-1:0] acc_power_nxt;
  logic [COUNT_W-1:0] acc_count_nxt;

  assign burst_start = (boundary_r && s2_tag_r.idx == '0) || s2_tag_r.slot != slot_r;
  assign burst_end = s2_tag_r.last && s2_last_r;
  assign acc_power_nxt = (burst_start ? '0 : acc_power_r) + ACC_W'(tone_power);
  assign acc_count_nxt = (burst_start ? '0 : acc_count_r) + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      boundary_r <= 1'b1;
      slot_r <= '0;
      acc_power_r <= '0;
      acc_count_r <= '0;
    end else if (s2_vld_r) begin
      boundary_r <= s2_last_r;
      slot_r <= s2_tag_r.slot;
      acc_power_r <= acc_power_nxt;
      acc_count_r <= acc_count_nxt;
    end
  end

  // MEAN ERROR POWER
  // One quotient bit per clock takes 18 clocks, and the register after the divider keeps the 19
  // clocks of the pipelined divider, so o_evm keeps its clock.
  logic                     div_ready;
  logic                     div_vld;
  logic signed [      16:0] div_q;
  logic                     div_sat;
  logic        [SLOT_W-1:0] div_slot;
  logic                     mean_vld;
  logic        [      16:0] mean_q;
  logic                     mean_sat;
  logic        [SLOT_W-1:0] mean_slot;

  fgr_div_iter #(
      .NUM_W         (ACC_W + 1),
      .DEN_W         (COUNT_W),
      .Q_W           (17),
      .FRAC          (0),
      .BITS_PER_CLOCK(1),
      .TAG_W         (SLOT_W)
  ) u_mean (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_vld    (s2_vld_r && burst_end),
      .o_ready  (div_ready),
      .i_num    ($signed({1'b0, acc_power_nxt})),
      .i_den    (acc_count_nxt),
      .i_den_min('0),
      .i_tag    (s2_tag_r.slot),
      .o_vld    (div_vld),
      .o_q      (div_q),
      .o_sat    (div_sat),
      .o_tag    (div_slot)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mean_vld  <= 1'b0;
      mean_q    <= '0;
      mean_sat  <= 1'b0;
      mean_slot <= '0;
    end else begin
      mean_vld <= div_vld;
      if (div_vld) begin
        mean_q    <= $unsigned(div_q);
        mean_sat  <= div_sat;
        mean_slot <= div_slot;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_evm_vld <= 1'b0;
      o_evm_slot <= '0;
      o_evm <= '0;
    end else begin
      o_evm_vld <= mean_vld;
      if (mean_vld) begin
        o_evm_slot <= mean_slot;
        o_evm <= mean_sat ? 16'hFFFF : mean_q[15:0];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_mod_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dt_vld |-> i_dt.mod <= MOD_QAM256)
  else $error("fgr_demap: illegal modulation %0d", i_dt.mod);

  a_llr_symmetric :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_llr_vld |-> !$isunknown(o_llr))
  else $error("fgr_demap: unknown LLR beat");

  a_divider_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (s2_vld_r && burst_end) |-> div_ready)
  else $error("fgr_demap: burst ended while the EVM divider is busy");

  a_mean_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mean_vld |-> !mean_q[16])
  else $error("fgr_demap: negative mean error power");

  initial begin
    for (int m = 0; m < 5; m++) begin
      for (int k = 2; k < axis_bits(fgr_mod_e'(m)); k++) begin
        a_correction_exact :
        assert (int'(THRESHOLD[m][k]) - (int'(THRESHOLD[m][1]) << (k - 1)) ==
                int'(CORRECTION[m][k]) && CORRECTION[m][k] >= -3'sd2 && CORRECTION[m][k] <= 3'sd2)
        else $fatal(1, "fgr_demap: threshold %0d of modulation %0d is off T_1 shifted", k, m);
      end
    end
  end

  a_count_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_vld_r |-> acc_count_r != '1)
  else $error("fgr_demap: EVM tone count overflow");
`endif

endmodule
