// Per-entry inverse of the solve, from the Gram sums to the reciprocals and the scales.
module fgr_eq_inv
  import fgr_pkg::*;
#(
    parameter  int ENTRIES = 257,
    parameter  int REC_W   = 64,
    localparam int E_AW    = $clog2(ENTRIES),
    localparam int G_W     = 41,
    localparam int R_W     = 17,
    localparam int RE_W    = 5
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_vld,
    input  logic                        i_last,
    input  logic        [  ENTRY_W-1:0] i_entry,
    input  logic signed [      G_W-1:0] i_g11,
    input  logic signed [      G_W-1:0] i_g22,
    input  logic signed [      G_W-1:0] i_g12_re,
    input  logic signed [      G_W-1:0] i_g12_im,
    input  logic                        i_noise_req,
    input  logic        [  CHAIN_W-1:0] i_noise_chain,
    input  logic        [         15:0] i_noise,
    output logic                        o_recip_vld,
    output logic        [  CHAIN_W-1:0] o_recip_chain,
    output logic        [      R_W-1:0] o_recip,
    output logic        [     RE_W-1:0] o_recip_shift,
    output logic                        o_inv_vld,
    output logic        [    REC_W-1:0] o_inv_rec,
    output logic        [      R_W-1:0] o_inv_q,
    output logic        [     RE_W-1:0] o_inv_shift,
    output logic                        o_scale_we,
    output logic        [     E_AW-1:0] o_scale_addr,
    output logic        [2*SCALE_W-1:0] o_scale_wdata,
    output logic                        o_scale_last
);

  // FORMATS
  localparam int DM_W = 30;
  localparam int INV_TAG_W = REC_W + 1;
  localparam int GP_W = 15;
  localparam int GP_SHIFT_W = 4;
  localparam int Q_SHIFT_W = 6;
  localparam int SC_TAG_W = 1 + 1 + E_AW;
  localparam int SR_TAG_W = SC_TAG_W + DM_W + 5;

  typedef logic signed [G_W-1:0] g_t;

  typedef struct packed {
    logic               last;    // last beat of the burst
    logic [ENTRY_W-1:0] entry;
    logic [GP_W-1:0]    g11;
    logic [GP_W-1:0]    g22;
    logic signed [15:0] g12_re;
    logic signed [15:0] g12_im;
    logic [4:0]         s;
  } rec_t;

  // HELPERS
  function automatic logic [5:0] bitlen_u(logic [G_W-1:0] value);
    logic [5:0] n;
    n = '0;
    for (int i = 0; i < G_W; i++) begin
      if (value[i]) begin
        n = 6'(i + 1);
      end
    end
    return n;
  endfunction

  function automatic logic signed [15:0] sat16_g(g_t value);
    if (value > 32767) begin
      return 16'sd32767;
    end else if (value < -32767) begin
      return -16'sd32767;
    end
    return 16'(value);
  endfunction

  // NORMALIZATION
  logic               e4_vld;
  logic               e4_last;
  logic [ENTRY_W-1:0] e4_entry;
  logic [        4:0] e4_s;
  g_t                 e4_g11;
  g_t                 e4_g22;
  g_t                 e4_g12_re;
  g_t                 e4_g12_im;
  logic [        5:0] g_bits;

  assign g_bits = bitlen_u((i_g11 > i_g22) ? i_g11 : i_g22);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e4_vld <= 1'b0;
      e4_last <= 1'b0;
      e4_entry <= '0;
      e4_s <= '0;
      e4_g11 <= '0;
      e4_g22 <= '0;
      e4_g12_re <= '0;
      e4_g12_im <= '0;
    end else begin
      e4_vld <= i_vld;
      e4_last <= i_last;
      e4_entry <= i_entry;
      e4_s <= (g_bits > 6'd15) ? 5'(g_bits - 6'd15) : 5'd0;
      e4_g11 <= i_g11;
      e4_g22 <= i_g22;
      e4_g12_re <= i_g12_re;
      e4_g12_im <= i_g12_im;
    end
  end

  // Keep the identity at one LSB or more, so that an output whose mirror is null or far
  // stronger keeps its weights once the shift passes 8.
  function automatic logic [GP_W-1:0] floor_one(logic [GP_W-1:0] value);
    return (value == '0) ? GP_W'(1) : value;
  endfunction

  rec_t e5;
  logic e5_vld;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e5_vld <= 1'b0;
      e5 <= '0;
    end else begin
      e5_vld <= e4_vld;
      e5.last <= e4_last;
      e5.entry <= e4_entry;
      e5.g11 <= floor_one(GP_W'(e4_g11 >>> e4_s));
      e5.g22 <= floor_one(GP_W'(e4_g22 >>> e4_s));
      e5.g12_re <= sat16_g(e4_g12_re >>> e4_s);
      e5.g12_im <= sat16_g(e4_g12_im >>> e4_s);
      e5.s <= e4_s;
    end
  end

  // DETERMINANT
  rec_t               e6;
  logic               e6_vld;
  logic        [29:0] p_diag;
  logic signed [31:0] p_re;
  logic signed [31:0] p_im;
  logic        [29:0] diag_prod;
  logic signed [31:0] re_square;
  logic signed [31:0] im_square;

  assign diag_prod = e5.g11 * e5.g22;
  assign re_square = e5.g12_re * e5.g12_re;
  assign im_square = e5.g12_im * e5.g12_im;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e6_vld <= 1'b0;
      e6 <= '0;
      p_diag <= '0;
      p_re <= '0;
      p_im <= '0;
    end else begin
      e6_vld <= e5_vld;
      e6 <= e5;
      p_diag <= diag_prod;
      p_re <= re_square;
      p_im <= im_square;
    end
  end

  rec_t                   e7;
  logic                   e7_vld;
  logic        [DM_W-1:0] e7_dm;
  logic signed [    31:0] det;
  logic        [DM_W-1:0] det_floor;

  assign det = 32'(p_diag) - p_re - p_im;
  assign det_floor = (e6.s < 5'd8) ? DM_W'(1) << (2 * (8 - e6.s)) : DM_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e7_vld <= 1'b0;
      e7 <= '0;
      e7_dm <= DM_W'(1);
    end else begin
      e7_vld <= e6_vld;
      e7 <= e6;
      e7_dm <= (det < signed'(32'(det_floor))) ? det_floor : DM_W'(det);
    end
  end

  // DETERMINANT AND NOISE RECIPROCALS
  logic                 inv_vld;
  logic [     DM_W-1:0] inv_den;
  logic [INV_TAG_W-1:0] inv_tag;
  logic                 inv_out_vld;
  logic [         17:0] inv_mant;
  logic [     RE_W-1:0] inv_shift;
  logic                 inv_zero_unused;
  logic [INV_TAG_W-1:0] inv_out_tag;

  always_comb begin
    inv_vld = 1'b0;
    inv_den = e7_dm;
    inv_tag = {1'b1, e7};
    if (i_noise_req) begin
      inv_vld = 1'b1;
      inv_den = DM_W'(i_noise);
      inv_tag = {1'b0, (INV_TAG_W - 1 - CHAIN_W)'(0), i_noise_chain};
    end else if (e7_vld) begin
      inv_vld = 1'b1;
    end
  end

  fgr_recip #(
      .DEN_W  (DM_W),
      .TAG_W  (INV_TAG_W),
      .SHIFT_W(RE_W)
  ) u_inv (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_vld    (inv_vld),
      .i_den    (inv_den),
      .i_den_min(DM_W'(1)),
      .i_tag    (inv_tag),
      .o_vld    (inv_out_vld),
      .o_mant   (inv_mant),
      .o_shift  (inv_shift),
      .o_zero   (inv_zero_unused),
      .o_tag    (inv_out_tag)
  );

  assign o_recip_vld   = inv_out_vld && !inv_out_tag[INV_TAG_W-1];
  assign o_recip_chain = inv_out_tag[CHAIN_W-1:0];
  assign o_recip       = inv_mant[17:1];
  assign o_recip_shift = inv_shift;
  assign o_inv_vld     = inv_out_vld && inv_out_tag[INV_TAG_W-1];
  assign o_inv_rec     = inv_out_tag[INV_TAG_W-2:0];
  assign o_inv_q       = inv_mant[17:1];
  assign o_inv_shift   = inv_shift;

  // SCALE RECIPROCALS
  // One reciprocal serves both outputs, G22' in the clock of the entry and G11' in the next.
  // Entries are at least two clocks apart in either build.
  typedef struct packed {
    logic            second;  // scale1, from G11'
    logic            last;
    logic [E_AW-1:0] entry;
    logic [DM_W-1:0] dm;
    logic [4:0]      s;
  } sr_tag_t;

  logic                     second_vld_r;
  logic    [      GP_W-1:0] second_g_r;
  sr_tag_t                  second_tag_r;
  logic                     sr_vld;
  logic    [      GP_W-1:0] sr_den;
  sr_tag_t                  sr_tag;
  logic                     sr_out_vld;
  logic    [          17:0] sr_mant;
  logic    [GP_SHIFT_W-1:0] sr_shift;
  logic                     sr_zero_unused;
  sr_tag_t                  sr_out_tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_vld_r <= 1'b0;
      second_g_r   <= '0;
      second_tag_r <= '0;
    end else begin
      second_vld_r <= e7_vld;
      second_g_r   <= e7.g11;
      second_tag_r <= '{second: 1'b1, last: e7.last, entry: E_AW'(e7.entry), dm: e7_dm, s: e7.s};
    end
  end

  always_comb begin
    sr_vld = e7_vld || second_vld_r;
    sr_den = e7.g22;
    sr_tag = '{second: 1'b0, last: e7.last, entry: E_AW'(e7.entry), dm: e7_dm, s: e7.s};
    if (second_vld_r) begin
      sr_den = second_g_r;
      sr_tag = second_tag_r;
    end
  end

  fgr_recip #(
      .DEN_W  (GP_W),
      .TAG_W  (SR_TAG_W),
      .SHIFT_W(GP_SHIFT_W)
  ) u_scale_recip (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_vld    (sr_vld),
      .i_den    (sr_den),
      .i_den_min(GP_W'(1)),
      .i_tag    (sr_tag),
      .o_vld    (sr_out_vld),
      .o_mant   (sr_mant),
      .o_shift  (sr_shift),
      .o_zero   (sr_zero_unused),
      .o_tag    (sr_out_tag)
  );

  // SCALE QUOTIENTS
  // The shift into the multiply carries 2^s, so the quotient is Dm * 2^s / G' with FRAC = 26.
  logic        [Q_SHIFT_W-1:0] sq_shift;
  logic                        sq_out_vld;
  logic signed [         16:0] sq_q;
  logic                        sq_sat_unused;
  logic        [ SC_TAG_W-1:0] sq_out_tag;

  assign sq_shift = Q_SHIFT_W'(sr_shift) + Q_SHIFT_W'(26) - Q_SHIFT_W'(sr_out_tag.s);

  fgr_recip_mul #(
      .NUM_W  (DM_W + 1),
      .Q_W    (17),
      .FRAC   (26),
      .SHIFT_W(Q_SHIFT_W),
      .TAG_W  (SC_TAG_W)
  ) u_scale_mul (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_vld  (sr_out_vld),
      .i_num  (signed'({1'b0, sr_out_tag.dm})),
      .i_mant (sr_mant),
      .i_shift(sq_shift),
      .i_tag  ({sr_out_tag.second, sr_out_tag.last, sr_out_tag.entry}),
      .o_vld  (sq_out_vld),
      .o_q    (sq_q),
      .o_sat  (sq_sat_unused),
      .o_tag  (sq_out_tag)
  );

  // SCALE WRITE
  logic               sq_second;
  logic               sq_last;
  logic [   E_AW-1:0] sq_entry;
  logic [SCALE_W-1:0] scale0_r;

  assign {sq_second, sq_last, sq_entry} = sq_out_tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scale0_r <= '0;
      o_scale_we <= 1'b0;
      o_scale_addr <= '0;
      o_scale_wdata <= '0;
      o_scale_last <= 1'b0;
    end else begin
      o_scale_we   <= 1'b0;
      o_scale_last <= 1'b0;
      if (sq_out_vld && !sq_second) begin
        scale0_r <= SCALE_W'(sq_q);
      end
      if (sq_out_vld && sq_second) begin
        o_scale_we <= 1'b1;
        o_scale_addr <= sq_entry;
        o_scale_wdata <= {SCALE_W'(sq_q), scale0_r};
        o_scale_last <= sq_last;
      end
    end
  end

  logic unused_ok;
  assign unused_ok = ^{inv_zero_unused, sr_zero_unused, sq_sat_unused, inv_mant[0], sq_q[16]};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_det_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) e7_vld |-> e7_dm != '0)
  else $error("fgr_eq_inv: determinant floor missing");

  a_reciprocal_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_noise_req && e7_vld))
  else $error("fgr_eq_inv: noise reciprocal and entry reciprocal in one clock");

  a_entry_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) e7_vld |-> !second_vld_r)
  else $error("fgr_eq_inv: entries less than two clocks apart");

  a_scale_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sq_out_vld |-> !sq_q[16])
  else $error("fgr_eq_inv: negative scale");
`endif

endmodule
