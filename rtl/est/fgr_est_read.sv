// Read-out weights applied to the accumulators of one schedule entry and chain per clock.
module fgr_est_read
  import fgr_pkg::*;
  import fgr_est_pkg::*;
#(
    parameter int NUM_CHAINS = 4
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_img_off,
    input  logic        [  NTRAIN_W-1:0]               i_ntrain,
    input  logic        [NUM_CHAINS-1:0][         4:0] i_shift,
    input  logic        [      GQ_W-1:0]               i_gq,
    input  read_ctl_t                                  i_ctl,
    input  word_t                                      i_rd_lo,
    input  word_t                                      i_rd_hi,
    output logic                                       o_wide_vld,
    output logic signed [           3:0][WIDE_X_W-1:0] o_wide_x,
    output logic signed [  WIDE_Y_W-1:0]               o_wide_y,
    input  logic signed [           3:0][WIDE_P_W-1:0] i_wide_prod,
    output read_ctl_t                                  o_ctl,
    output fgr_cplx_t                                  o_pk,
    output fgr_cplx_t                                  o_ph,
    output fgr_cplx_t                                  o_qh,
    output fgr_uv_e                                    o_code_lo,
    output fgr_uv_e                                    o_code_hi
);

  typedef struct packed {
    logic signed [KPROD_W-1:0] re;
    logic signed [KPROD_W-1:0] im;
  } kprod_t;

  typedef struct packed {
    logic signed [LS_T_W-1:0] re;
    logic signed [LS_T_W-1:0] im;
  } ls_t;

  // K is 65536 or 21845 = 5 * 17 * 257, so A K is a shift or three shifted adds.
  function automatic logic signed [KPROD_W-1:0] times_k(logic signed [ACC_W-1:0] value,
                                                        logic third);
    logic signed [KPROD_W-1:0] times5;
    logic signed [KPROD_W-1:0] times85;
    if (!third) begin
      return KPROD_W'(value) <<< 16;
    end
    times5  = KPROD_W'(value) + (KPROD_W'(value) <<< 2);
    times85 = times5 + (times5 <<< 4);
    return times85 + (times85 <<< 8);
  endfunction

  function automatic kprod_t scale_k(acc_t value, logic third);
    return '{re: times_k(value.re, third), im: times_k(value.im, third)};
  endfunction

  function automatic fgr_cplx_t round_k(kprod_t value, logic [5:0] shift);
    return '{re: round_sat16(value.re, shift), im: round_sat16(value.im, shift)};
  endfunction

  // sat18(A >>> (m - 2)), or A << 1 for m = 1
  function automatic logic signed [LS_T_W-1:0] ls_value(logic signed [ACC_W-1:0] value,
                                                        logic [4:0] m);
    logic signed [ACC_W:0] shifted;
    if (m == 5'd1) begin
      shifted = (ACC_W + 1)'(value) <<< 1;
    end else begin
      shifted = (ACC_W + 1)'(value) >>> (m - 5'd2);
    end
    if (shifted > (ACC_W + 1)'(131071)) begin
      return LS_T_W'(131071);
    end else if (shifted < -(ACC_W + 1)'(131072)) begin
      return LS_T_W'(-131072);
    end
    return LS_T_W'(shifted);
  endfunction

  function automatic ls_t ls_c(acc_t value, logic [4:0] m);
    return '{re: ls_value(value.re, m), im: ls_value(value.im, m)};
  endfunction

  // sat16(rnd(T Gq, 16))
  function automatic logic signed [15:0] gq_round(logic signed [WIDE_P_W-1:0] value);
    logic signed [WIDE_P_W:0] biased;
    biased = ((WIDE_P_W + 1)'(value) + (WIDE_P_W + 1)'(32768)) >>> 16;
    if (biased > 32767) begin
      return 16'sd32767;
    end else if (biased < -32768) begin
      return -16'sd32768;
    end
    return 16'(biased);
  endfunction

  // WEIGHTS
  read_ctl_t       r1_ctl;
  read_ctl_t       r2_ctl;
  logic            r2_ls;
  logic            r2_third;
  logic      [4:0] r2_ls_shift;
  logic      [5:0] r2_k_shift;
  logic      [1:0] ls_s;
  logic      [1:0] wanted_s;

  always_comb begin
    case (i_ntrain)
      3'd2: begin
        ls_s = 2'd1;
        wanted_s = 2'd1;
      end
      3'd3: begin
        ls_s = 2'd2;
        wanted_s = 2'd0;
      end
      3'd4: begin
        ls_s = 2'd2;
        wanted_s = 2'd2;
      end
      default: begin
        ls_s = 2'd0;
        wanted_s = 2'd0;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_ctl <= '0;
      r2_ctl <= '0;
      r2_ls <= 1'b0;
      r2_third <= 1'b0;
      r2_ls_shift <= '0;
      r2_k_shift <= '0;
    end else begin
      r1_ctl <= i_ctl;
      r2_ctl <= r1_ctl;
      r2_ls <= !i_img_off && (r1_ctl.kind == ENT_PAIR);
      r2_third <= (i_ntrain == 3'd3);
      r2_ls_shift <= 5'(ls_s) + 5'(i_shift[r1_ctl.chain]);
      r2_k_shift <= 6'd16 + 6'(wanted_s) + 6'(i_shift[r1_ctl.chain]);
    end
  end

  // PIPELINE
  // The bank data of stage 2 is already registered, so both forms start from a flop.
  read_ctl_t       r3_ctl;
  read_ctl_t       r4_ctl;
  logic            r3_ls;
  logic            r4_ls;
  ls_t             r3_t_pk;
  ls_t             r3_t_qh;
  kprod_t          r3_k_pk;
  kprod_t          r3_k_ph;
  kprod_t          r3_k_qh;
  logic      [5:0] r3_k_shift;
  fgr_cplx_t       r4_w_pk;
  fgr_cplx_t       r4_w_ph;
  fgr_cplx_t       r4_w_qh;
  fgr_uv_e         r3_code_lo;
  fgr_uv_e         r3_code_hi;
  fgr_uv_e         r4_code_lo;
  fgr_uv_e         r4_code_hi;
  fgr_cplx_t       ls_pk;
  fgr_cplx_t       ls_qh;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r3_ctl <= '0;
      r4_ctl <= '0;
      r3_ls <= 1'b0;
      r4_ls <= 1'b0;
      r3_t_pk <= '0;
      r3_t_qh <= '0;
      r3_k_pk <= '0;
      r3_k_ph <= '0;
      r3_k_qh <= '0;
      r3_k_shift <= '0;
      r4_w_pk <= '0;
      r4_w_ph <= '0;
      r4_w_qh <= '0;
      r3_code_lo <= UV_P1;
      r3_code_hi <= UV_P1;
      r4_code_lo <= UV_P1;
      r4_code_hi <= UV_P1;
      o_ctl <= '0;
      o_pk <= '0;
      o_ph <= '0;
      o_qh <= '0;
      o_code_lo <= UV_P1;
      o_code_hi <= UV_P1;
    end else begin
      // LS values and wanted-only products
      r3_ctl <= r2_ctl;
      r3_ls <= r2_ls;
      r3_t_pk <= ls_c(i_rd_lo.ap, r2_ls_shift);
      r3_t_qh <= ls_c(i_rd_hi.aq, r2_ls_shift);
      r3_k_pk <= scale_k(i_rd_lo.ap, r2_third);
      r3_k_ph <= scale_k(i_rd_hi.ap, r2_third);
      r3_k_qh <= scale_k(i_rd_hi.aq, r2_third);
      r3_k_shift <= r2_k_shift;
      r3_code_lo <= i_rd_lo.code;
      r3_code_hi <= i_rd_hi.code;

      // common gain on the shared products, wanted-only rounding
      r4_ctl <= r3_ctl;
      r4_ls <= r3_ls;
      r4_w_pk <= round_k(r3_k_pk, r3_k_shift);
      r4_w_ph <= round_k(r3_k_ph, r3_k_shift);
      r4_w_qh <= round_k(r3_k_qh, r3_k_shift);
      r4_code_lo <= r3_code_lo;
      r4_code_hi <= r3_code_hi;

      // LS rounding
      o_ctl <= r4_ctl;
      o_pk <= r4_ls ? ls_pk : r4_w_pk;
      o_ph <= r4_w_ph;
      o_qh <= r4_ls ? ls_qh : r4_w_qh;
      o_code_lo <= r4_code_lo;
      o_code_hi <= r4_code_hi;
    end
  end

  assign o_wide_vld = r3_ctl.vld && r3_ls;
  assign o_wide_x[0] = WIDE_X_W'(r3_t_pk.re);
  assign o_wide_x[1] = WIDE_X_W'(r3_t_pk.im);
  assign o_wide_x[2] = WIDE_X_W'(r3_t_qh.re);
  assign o_wide_x[3] = WIDE_X_W'(r3_t_qh.im);
  assign o_wide_y = WIDE_Y_W'(i_gq);

  assign ls_pk.re = gq_round(i_wide_prod[0]);
  assign ls_pk.im = gq_round(i_wide_prod[1]);
  assign ls_qh.re = gq_round(i_wide_prod[2]);
  assign ls_qh.im = gq_round(i_wide_prod[3]);

  logic unused_ok;
  assign unused_ok = ^{i_rd_lo.null_tone, i_rd_hi.null_tone, i_rd_lo.aq};

endmodule
