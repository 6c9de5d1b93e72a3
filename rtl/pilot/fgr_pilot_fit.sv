// Slope numerator Ns with the reciprocal of D, and the phase sum with the reciprocal of P.
module fgr_pilot_fit
  import fgr_pkg::*;
#(
    parameter bit LIMB_PRODUCTS = 1'b0,
    parameter int CNT_W = 10,
    parameter int SK_W = 20,
    parameter int SD_W = 26,
    parameter int SKD_W = 36,
    parameter int NS_W = 48,
    parameter int RECIP_W = 13,
    parameter int LEN_W = 6,
    parameter int COUNT_LEN_W = 4,
    localparam int SS_W = NS_W + RECIP_W + 1,
    localparam int SC_W = SD_W + RECIP_W + 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_tot_vld,
    input  logic                      i_tot_multi,
    input  logic        [  CNT_W-1:0] i_tot_count,
    input  logic signed [   SK_W-1:0] i_tot_k,
    input  logic signed [   SD_W-1:0] i_tot_d,
    input  logic signed [  SKD_W-1:0] i_tot_kd,
    input  logic signed [ANGLE_W-1:0] i_tot_base,
    input  logic                      i_recip_vld,
    input  logic signed [RECIP_W-1:0] i_recip_q,
    input  logic        [    LEN_W:0] i_recip_tag,
    input  logic                      i_count_recip_vld,
    input  logic signed [RECIP_W-1:0] i_count_recip_q,
    input  logic    [COUNT_LEN_W-1:0] i_count_recip_len,
    output logic                      o_scale_vld,
    output logic signed [   SS_W-1:0] o_scale_slope,
    output logic signed [   SC_W-1:0] o_scale_phase,
    output logic        [  LEN_W-1:0] o_scale_len,
    output logic    [COUNT_LEN_W-1:0] o_scale_count_len,
    output logic                      o_scale_zero,
    output logic signed [ANGLE_W-1:0] o_scale_base
);

  // 17-bit limbs of a signed operand of the given width, the top one of up to 18 bits
  function automatic int limbs(int width);
    return (width <= 18) ? 1 : 1 + (width - 18 + 16) / 17;
  endfunction

  // OUTPUTS TO THE ROUNDING
  logic                      scale_vld_r;
  logic signed [   SS_W-1:0] scale_slope_r;
  logic signed [   SC_W-1:0] scale_phase_r;
  logic        [  LEN_W-1:0] scale_len_r;
  logic    [COUNT_LEN_W-1:0] scale_count_len_r;
  logic                      scale_zero_r;
  logic signed [ANGLE_W-1:0] scale_base_r;

  // reciprocal of P, held until the phase product takes it
  logic        [    RECIP_W-1:0] count_recip_r;
  logic        [COUNT_LEN_W-1:0] count_len_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_recip_r <= '0;
      count_len_r   <= '0;
    end else if (i_count_recip_vld) begin
      count_recip_r <= $unsigned(i_count_recip_q);
      count_len_r   <= i_count_recip_len;
    end
  end

  if (LIMB_PRODUCTS) begin : g_fit_limbs
    // Four exact products share one multiplier in this order: S1 Skd, Sk Sd, then Ns R once the
    // numerator and the reciprocal of D are in, and Sd Rp.
    localparam int FA_W = NS_W;
    localparam int FB_W = SKD_W;
    localparam int FP_W = FA_W + FB_W;

    typedef enum logic [2:0] {
      JOB_S1_SKD = 3'd0,
      JOB_SK_SD  = 3'd1,
      JOB_NS_R   = 3'd2,
      JOB_SD_RP  = 3'd3,
      JOB_IDLE   = 3'd4
    } job_e;

    job_e                      job_r;
    job_e                      res_r;  // job of the next result
    logic                      fit_ready;
    logic                      fit_out_vld;
    logic signed [ FP_W-1:0]   fit_out;
    logic                      job_go;
    logic signed [ FA_W-1:0]   job_a;
    logic signed [ FB_W-1:0]   job_b;
    logic        [      2:0]   job_a_limbs;
    logic        [      2:0]   job_b_limbs;
    logic signed [ FP_W-1:0]   first_prod_r;
    logic signed [ NS_W-1:0]   ns_r;
    logic                      ns_ok_r;
    logic                      recip_ok_r;
    logic        [RECIP_W-1:0] recip_r;
    logic        [  LEN_W-1:0] recip_len_r;
    logic                      recip_zero_r;
    logic signed [  SS_W-1:0]  slope_prod_r;
    logic signed [ANGLE_W-1:0] fit_base_r;

    always_comb begin
      job_a = '0;
      job_b = '0;
      job_a_limbs = 3'd1;
      job_b_limbs = 3'd1;
      case (job_r)
        JOB_S1_SKD: begin
          job_a = FA_W'($signed({1'b0, i_tot_count}));
          job_b = FB_W'(i_tot_kd);
          job_a_limbs = 3'(limbs(CNT_W + 1));
          job_b_limbs = 3'(limbs(SKD_W));
        end
        JOB_SK_SD: begin
          job_a = FA_W'(i_tot_k);
          job_b = FB_W'(i_tot_d);
          job_a_limbs = 3'(limbs(SK_W));
          job_b_limbs = 3'(limbs(SD_W));
        end
        JOB_NS_R: begin
          job_a = FA_W'(ns_r);
          job_b = FB_W'($signed({1'b0, recip_r}));
          job_a_limbs = 3'(limbs(NS_W));
          job_b_limbs = 3'(limbs(RECIP_W + 1));
        end
        JOB_SD_RP: begin
          job_a = FA_W'(i_tot_d);
          job_b = FB_W'($signed({1'b0, count_recip_r}));
          job_a_limbs = 3'(limbs(SD_W));
          job_b_limbs = 3'(limbs(RECIP_W + 1));
        end
        default: ;
      endcase
    end

    assign job_go = fit_ready && (job_r != JOB_IDLE) && (job_r != JOB_NS_R || (ns_ok_r && recip_ok_r));

    fgr_pilot_mul #(
        .A_W    (FA_W),
        .B_W    (FB_W),
        .LIMB_CW(3)
    ) u_fit_mul (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_start  (job_go),
        .i_a      (job_a),
        .i_b      (job_b),
        .i_a_limbs(job_a_limbs),
        .i_b_limbs(job_b_limbs),
        .o_ready  (fit_ready),
        .o_vld    (fit_out_vld),
        .o_p      (fit_out)
    );


    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        job_r <= JOB_IDLE;
        res_r <= JOB_S1_SKD;
        first_prod_r <= '0;
        ns_r <= '0;
        ns_ok_r <= 1'b0;
        recip_ok_r <= 1'b0;
        recip_r <= '0;
        recip_len_r <= '0;
        recip_zero_r <= 1'b1;
        slope_prod_r <= '0;
        fit_base_r <= '0;
        scale_vld_r   <= 1'b0;
        scale_slope_r <= '0;
        scale_phase_r <= '0;
        scale_len_r   <= '0;
        scale_count_len_r <= '0;
        scale_zero_r  <= 1'b1;
        scale_base_r  <= '0;
      end else begin
        // jobs in order, a symbol with one pilot has none
        if (i_tot_vld && i_tot_multi) begin
          job_r <= JOB_S1_SKD;
          res_r <= JOB_S1_SKD;
          fit_base_r <= i_tot_base;
          ns_ok_r <= 1'b0;
        end else if (job_go) begin
          job_r <= (job_r == JOB_SD_RP) ? JOB_IDLE : job_e'(job_r + 1'b1);
        end

        // the reciprocal of this symbol comes after its totals
        if (i_tot_vld) begin
          recip_ok_r <= 1'b0;
        end else if (i_recip_vld) begin
          recip_ok_r <= 1'b1;
          recip_r <= $unsigned(i_recip_q);
          recip_len_r <= i_recip_tag[LEN_W-1:0];
          recip_zero_r <= i_recip_tag[LEN_W];
        end

        if (fit_out_vld) begin
          res_r <= job_e'(res_r + 1'b1);
          case (res_r)
            JOB_S1_SKD: first_prod_r <= fit_out;
            JOB_SK_SD: begin
              ns_r <= NS_W'(first_prod_r - fit_out);
              ns_ok_r <= 1'b1;
            end
            JOB_NS_R: slope_prod_r <= SS_W'(fit_out);
            default: ;
          endcase
        end

        // a single pilot leaves at once with D = 0
        scale_vld_r <= (i_tot_vld && !i_tot_multi) || (fit_out_vld && res_r == JOB_SD_RP);
        if (i_tot_vld && !i_tot_multi) begin
          scale_phase_r <= '0;
          scale_zero_r <= 1'b1;
          scale_base_r <= i_tot_base;
        end else if (fit_out_vld && res_r == JOB_SD_RP) begin
          scale_slope_r <= slope_prod_r;
          scale_phase_r <= SC_W'(fit_out);
          scale_len_r <= recip_len_r;
          scale_count_len_r <= count_len_r;
          scale_zero_r <= recip_zero_r;
          scale_base_r <= fit_base_r;
        end
      end
    end

    // ASSERTIONS
`ifndef SYNTHESIS
    a_fit_done :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tot_vld |-> job_r == JOB_IDLE)
    else $error("fgr_pilot: pilots of a symbol before the previous fit ended");

    a_count_recip_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_count_recip_vld |-> job_r == JOB_IDLE)
    else $error("fgr_pilot: reciprocal of P replaced while the fit needs it");
`endif
  end else begin : g_fit_whole
    // Two multipliers take S1 Skd and Sk Sd.
    localparam int KD_PROD_W = CNT_W + 1 + SKD_W;
    localparam int D_PROD_W = SK_W + SD_W;

    logic                        ns_vld_r;
    logic                        ns_multi_r;
    logic signed [     NS_W-1:0] ns_r;
    logic signed [  ANGLE_W-1:0] ns_base_r;
    logic                        second;
    logic signed [KD_PROD_W-1:0] kd_prod;
    logic signed [ D_PROD_W-1:0] d_prod;

    assign second = ns_vld_r && ns_multi_r;
    assign kd_prod = $signed({1'b0, i_tot_count}) * i_tot_kd;
    assign d_prod = i_tot_k * i_tot_d;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ns_vld_r   <= 1'b0;
        ns_multi_r <= 1'b0;
        ns_r       <= '0;
        ns_base_r  <= '0;
      end else begin
        ns_vld_r   <= i_tot_vld;
        ns_multi_r <= i_tot_vld && i_tot_multi;
        ns_r       <= NS_W'(KD_PROD_W'(kd_prod) - KD_PROD_W'(d_prod));
        ns_base_r  <= i_tot_base;
      end
    end

    // SCALING
    // One multiplier takes Ns R in the clock after the reciprocal leaves the divider, then Sd Rp.
    localparam int FACTOR_W = (NS_W > SD_W) ? NS_W : SD_W;

    logic                      nc_vld_r;
    logic                      nc_multi_r;
    logic signed [   SS_W-1:0] nc_slope_r;
    logic        [RECIP_W-1:0] recip_r;
    logic        [  LEN_W-1:0] recip_len_r;
    logic                      recip_zero_r;
    logic signed [ANGLE_W-1:0] nc_base_r;
    logic signed [FACTOR_W-1:0] scale_factor;
    logic        [RECIP_W-1:0] scale_recip;
    logic signed [FACTOR_W+RECIP_W:0] scale_prod;

    assign scale_factor = nc_multi_r ? FACTOR_W'(i_tot_d) : FACTOR_W'(ns_r);
    assign scale_recip  = nc_multi_r ? count_recip_r : recip_r;
    assign scale_prod   = scale_factor * $signed({1'b0, scale_recip});

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        nc_vld_r <= 1'b0;
        nc_multi_r <= 1'b0;
        nc_slope_r <= '0;
        recip_r <= '0;
        recip_len_r <= '0;
        recip_zero_r <= 1'b1;
        nc_base_r <= '0;
      end else begin
        nc_vld_r <= ns_vld_r;
        nc_multi_r <= second;
        nc_slope_r <= SS_W'(scale_prod);
        if (i_recip_vld) begin
          recip_r <= $unsigned(i_recip_q);
          recip_len_r <= i_recip_tag[LEN_W-1:0];
          recip_zero_r <= i_recip_tag[LEN_W];
        end
        nc_base_r <= ns_base_r;
      end
    end


    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        scale_vld_r   <= 1'b0;
        scale_slope_r <= '0;
        scale_phase_r <= '0;
        scale_len_r   <= '0;
        scale_count_len_r <= '0;
        scale_zero_r  <= 1'b1;
        scale_base_r  <= '0;
      end else begin
        scale_vld_r   <= nc_vld_r;
        scale_slope_r <= nc_slope_r;
        scale_phase_r <= nc_multi_r ? SC_W'(scale_prod) : '0;
        scale_len_r   <= recip_len_r;
        scale_count_len_r <= count_len_r;
        scale_zero_r  <= recip_zero_r;
        scale_base_r  <= nc_base_r;
      end
    end

    // ASSERTIONS
`ifndef SYNTHESIS
    a_alignment :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ns_vld_r == $past(i_recip_vld))
    else $error("fgr_pilot: reciprocal and numerators out of step");

    a_numerator_shared :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_tot_vld && i_tot_multi && second))
    else $error("fgr_pilot: two symbols on the scaling multiplier");

    a_count_recip_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_count_recip_vld |-> !ns_vld_r && !nc_vld_r)
    else $error("fgr_pilot: reciprocal of P replaced while the fit needs it");
`endif
  end

  assign o_scale_vld   = scale_vld_r;
  assign o_scale_slope = scale_slope_r;
  assign o_scale_phase = scale_phase_r;
  assign o_scale_len   = scale_len_r;
  assign o_scale_count_len = scale_count_len_r;
  assign o_scale_zero  = scale_zero_r;
  assign o_scale_base  = scale_base_r;

endmodule
