// Estimate beats of the stream: channel terms from the tone banks, image terms from rho.
module fgr_est_out
  import fgr_pkg::*;
  import fgr_est_pkg::*;
#(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9,
    parameter int BANK_AW      = 11
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic      [    TONE_W-1:0]           i_half_n,
    input  logic                                 i_img_off,
    input  logic      [  NTRAIN_W-1:0]           i_ntrain,
    input  logic      [NUM_CHAINS-1:0][     4:0] i_shift,
    input  logic      [      GQ_W-1:0]           i_gq,
    input  logic      [    SLOT_W-1:0]           i_slot,
    input  read_ctl_t                            i_ctl,
    output logic                                 o_bank_issue,
    output logic      [   BANK_AW-1:0]           o_addr_lo,
    output logic      [   BANK_AW-1:0]           o_addr_hi,
    input  word_t                                i_rd_lo,
    input  word_t                                i_rd_hi,
    output logic                                 o_wide_vld,
    output logic signed [3:0][WIDE_X_W-1:0]      o_wide_x,
    output logic signed [WIDE_Y_W-1:0]           o_wide_y,
    input  logic signed [3:0][WIDE_P_W-1:0]      i_wide_prod,
    input  logic                                 i_rho_vld,
    input  fgr_cplx_t                            i_rho,
    output fgr_cplx_t                            o_rho,
    output fgr_cplx_t                            o_a11,
    output fgr_cplx_t                            o_a22,
    input  fgr_cplx_t                            i_a12,
    input  fgr_cplx_t                            i_a21,
    output logic                                 o_busy,
    output logic                                 o_est_vld,
    output fgr_est_t                             o_est
);

  localparam int HALF = 2 ** (FFT_LOG2_MAX - 1);
  localparam int READ_LAT = 5;  // bank issue to the read-out weights
  localparam int DELAY = RHO_LAT - READ_LAT;  // rho request to bank issue

  // BANK ISSUE
  // The bank read waits until rho of the same beat is due, so both meet at the products.
  read_ctl_t [DELAY-1:0] delay_r;
  read_ctl_t             bank_ctl;
  logic      [DELAY-1:0] delay_vld;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_r <= '0;
    end else begin
      delay_r <= {delay_r[DELAY-2:0], i_ctl};
    end
  end

  assign bank_ctl = delay_r[DELAY-1];
  assign o_bank_issue = bank_ctl.vld;

  always_comb begin
    for (int i = 0; i < DELAY; i++) begin
      delay_vld[i] = delay_r[i].vld;
    end
    o_addr_lo = BANK_AW'(32'(bank_ctl.chain) * HALF);
    o_addr_hi = BANK_AW'(32'(bank_ctl.chain) * HALF);
    if (bank_ctl.kind == ENT_PAIR || bank_ctl.kind == ENT_DC) begin
      o_addr_lo = BANK_AW'(32'(bank_ctl.chain) * HALF + 32'(bank_ctl.k));
    end
    if (bank_ctl.kind == ENT_PAIR) begin
      o_addr_hi = BANK_AW'(32'(bank_ctl.chain) * HALF + 32'(i_half_n - bank_ctl.k));
    end
  end

  // READ-OUT WEIGHTS
  read_ctl_t r4_ctl;
  fgr_cplx_t r4_pk;
  fgr_cplx_t r4_ph;
  fgr_cplx_t r4_qh;
  fgr_uv_e   r4_code_lo;
  fgr_uv_e   r4_code_hi;

  fgr_est_read #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_read (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_img_off(i_img_off),
      .i_ntrain (i_ntrain),
      .i_shift  (i_shift),
      .i_gq     (i_gq),
      .i_ctl    (bank_ctl),
      .i_rd_lo  (i_rd_lo),
      .i_rd_hi  (i_rd_hi),
      .o_wide_vld (o_wide_vld),
      .o_wide_x   (o_wide_x),
      .o_wide_y   (o_wide_y),
      .i_wide_prod(i_wide_prod),
      .o_ctl    (r4_ctl),
      .o_pk     (r4_pk),
      .o_ph     (r4_ph),
      .o_qh     (r4_qh),
      .o_code_lo(r4_code_lo),
      .o_code_hi(r4_code_hi)
  );

  // CHANNEL TERMS
  always_comb begin
    o_a11 = '0;
    o_a22 = '0;
    if (r4_ctl.kind == ENT_PAIR) begin
      if (r4_ctl.kind_lo != TONE_NULL) begin
        o_a11 = unit_mul(r4_pk, unit_conj(r4_code_lo));
      end
      if (r4_ctl.kind_hi != TONE_NULL) begin
        o_a22 = conj16(unit_mul(r4_qh, unit_conj(r4_code_hi)));
      end
    end else if (r4_ctl.kind == ENT_DC) begin
      o_a11 = unit_mul(r4_pk, unit_conj(r4_code_lo));
    end else begin
      o_a11 = unit_mul(r4_ph, unit_conj(r4_code_hi));
    end
  end

  assign o_rho = i_rho;

  // ESTIMATE BEAT
  // The image products are registered in the moment unit, so the channel terms wait
  // one clock for them.
  read_ctl_t r5_ctl;
  fgr_cplx_t r5_a11;
  fgr_cplx_t r5_a22;
  fgr_est_t  beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r5_ctl <= '0;
      r5_a11 <= '0;
      r5_a22 <= '0;
    end else begin
      r5_ctl <= r4_ctl;
      r5_a11 <= o_a11;
      r5_a22 <= o_a22;
    end
  end

  always_comb begin
    beat = '0;
    beat.slot = i_slot;
    beat.entry = r5_ctl.entry;
    beat.chain = r5_ctl.chain;
    beat.last = r5_ctl.last;
    beat.a11 = r5_a11;
    beat.a22 = r5_a22;
    if (r5_ctl.kind == ENT_PAIR && !i_img_off) begin
      beat.a12 = i_a12;
      beat.a21 = i_a21;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_est_vld <= 1'b0;
      o_est <= '0;
    end else begin
      o_est_vld <= r5_ctl.vld;
      o_est <= r5_ctl.vld ? beat : '0;
    end
  end

  logic [READ_LAT-1:0] read_vld_r;  // beats inside the read-out weights

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_vld_r <= '0;
    end else begin
      read_vld_r <= {read_vld_r[READ_LAT-2:0], bank_ctl.vld};
    end
  end

  assign o_busy = (|delay_vld) || (|read_vld_r) || r5_ctl.vld || o_est_vld;

  logic unused_ok;
  assign unused_ok = ^{i_rho_vld, r5_ctl};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rho_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r4_ctl.vld |-> i_rho_vld)
  else $error("fgr_est_out: image ratio not aligned with its beat");

  a_beat_gapless :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_est_vld && !o_est.last |=> o_est_vld)
  else $error("fgr_est_out: gap inside the estimate stream");
`endif

endmodule
