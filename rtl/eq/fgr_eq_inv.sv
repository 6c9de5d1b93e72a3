// Per-entry inverse of the solve, from the Gram sums to the reciprocal and the scales.
module fgr_eq_inv
  import fgr_pkg::*;
#(
    parameter  int ENTRIES = 257,
    parameter  int REC_W   = 64,
    localparam int E_AW    = $clog2(ENTRIES),
    localparam int G_W     = 41,
    localparam int R_W     = 27
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_vld,
    input  logic                          i_last,
    input  logic        [    ENTRY_W-1:0] i_entry,
    input  logic signed [        G_W-1:0] i_g11,
    input  logic signed [        G_W-1:0] i_g22,
    input  logic signed [        G_W-1:0] i_g12_re,
    input  logic signed [        G_W-1:0] i_g12_im,
    input  logic                          i_noise_req,
    input  logic        [    CHAIN_W-1:0] i_noise_chain,
    input  logic        [           15:0] i_noise,
    output logic                          o_recip_vld,
    output logic        [    CHAIN_W-1:0] o_recip_chain,
    output logic        [        R_W-1:0] o_recip,
    output logic                          o_inv_vld,
    output logic        [      REC_W-1:0] o_inv_rec,
    output logic        [           15:0] o_inv_q,
    output logic                          o_scale_we,
    output logic        [       E_AW-1:0] o_scale_addr,
    output logic        [2*SCALE_W-1:0]   o_scale_wdata,
    output logic                          o_scale_last
);

  // FORMATS
  localparam int INV_TAG_W = REC_W + 1;
  localparam int SC_TAG_W = 1 + E_AW + 5;

  typedef logic signed [G_W-1:0] g_t;

  typedef struct packed {
    logic               last;    // last beat of the burst
    logic [ENTRY_W-1:0] entry;
    logic [14:0]        g11;
    logic [14:0]        g22;
    logic signed [15:0] g12_re;
    logic signed [15:0] g12_im;
    logic [4:0]         l;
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
  function automatic logic [14:0] floor_one(logic [14:0] value);
    return (value == '0) ? 15'd1 : value;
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
      e5.g11 <= floor_one(15'(e4_g11 >>> e4_s));
      e5.g22 <= floor_one(15'(e4_g22 >>> e4_s));
      e5.g12_re <= sat16_g(e4_g12_re >>> e4_s);
      e5.g12_im <= sat16_g(e4_g12_im >>> e4_s);
      e5.l <= '0;
      e5.s <= e4_s;
    end
  end

  // DETERMINANT
  rec_t        e6;
  logic        e6_vld;
  logic [29:0] p_diag;
  logic signed [31:0] p_re;
  logic signed [31:0] p_im;
  logic [29:0] diag_prod;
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

  rec_t               e7;
  logic               e7_vld;
  logic        [29:0] e7_dm;
  logic signed [31:0] det;
  logic        [29:0] det_floor;

  assign det = 32'(p_diag) - p_re - p_im;
  assign det_floor = (e6.s < 5'd8) ? 30'(1) << (2 * (8 - e6.s)) : 30'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e7_vld <= 1'b0;
      e7 <= '0;
      e7_dm <= 30'(1);
    end else begin
      e7_vld <= e6_vld;
      e7 <= e6;
      e7_dm <= (det < signed'(32'(det_floor))) ? det_floor : 30'(det);
    end
  end

  // RECIPROCAL AND SCALES
  logic [ 5:0] dm_bits;
  logic [ 4:0] l_shift;
  logic [29:0] dn;
  rec_t        inv_rec;

  always_comb begin
    dm_bits = '0;
    for (int i = 0; i < 30; i++) begin
      if (e7_dm[i]) begin
        dm_bits = 6'(i + 1);
      end
    end
  end

  assign l_shift = 5'(6'd30 - dm_bits);
  assign dn = e7_dm << l_shift;

  always_comb begin
    inv_rec   = e7;
    inv_rec.l = l_shift;
  end

  logic                        inv_vld;
  logic signed [          1:0] inv_num;
  logic        [         33:0] inv_den;
  logic        [INV_TAG_W-1:0] inv_tag;
  logic                        inv_out_vld;
  logic signed [         27:0] inv_q;
  logic        [INV_TAG_W-1:0] inv_out_tag;
  logic                        inv_sat_unused;

  always_comb begin
    inv_vld = 1'b0;
    inv_num = 2'sd1;
    inv_den = 34'(dn);
    inv_tag = {1'b1, inv_rec};
    if (i_noise_req) begin
      inv_vld = 1'b1;
      inv_den = 34'(i_noise) << 18;
      inv_tag = {1'b0, (INV_TAG_W - 1 - CHAIN_W)'(0), i_noise_chain};
    end else if (e7_vld) begin
      inv_vld = 1'b1;
    end
  end

  fgr_div #(
      .NUM_W(2),
      .DEN_W(34),
      .Q_W  (28),
      .FRAC (44),
      .TAG_W(INV_TAG_W)
  ) u_inv (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_vld    (inv_vld),
      .i_num    (inv_num),
      .i_den    (inv_den),
      .i_den_min(34'd1),
      .i_tag    (inv_tag),
      .o_vld    (inv_out_vld),
      .o_q      (inv_q),
      .o_sat    (inv_sat_unused),
      .o_tag    (inv_out_tag)
  );

  logic        [SC_TAG_W-1:0] sc_tag;
  logic                       sc_out_vld;
  logic                       sc1_out_vld_unused;
  logic signed [        24:0] sc0_q;
  logic signed [        24:0] sc1_q;
  logic        [SC_TAG_W-1:0] sc_out_tag;
  logic        [SC_TAG_W-1:0] sc1_out_tag_unused;
  logic                       sc0_sat_unused;
  logic                       sc1_sat_unused;

  assign sc_tag = {e7.last, E_AW'(e7.entry), e7.s};

  fgr_div #(
      .NUM_W(32),
      .DEN_W(16),
      .Q_W  (25),
      .FRAC (8),
      .TAG_W(SC_TAG_W)
  ) u_scale0 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_vld    (e7_vld),
      .i_num    (32'(e7_dm)),
      .i_den    (16'(e7.g22)),
      .i_den_min(16'd1),
      .i_tag    (sc_tag),
      .o_vld    (sc_out_vld),
      .o_q      (sc0_q),
      .o_sat    (sc0_sat_unused),
      .o_tag    (sc_out_tag)
  );

  fgr_div #(
      .NUM_W(32),
      .DEN_W(16),
      .Q_W  (25),
      .FRAC (8),
      .TAG_W(SC_TAG_W)
  ) u_scale1 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_vld    (e7_vld),
      .i_num    (32'(e7_dm)),
      .i_den    (16'(e7.g11)),
      .i_den_min(16'd1),
      .i_tag    (sc_tag),
      .o_vld    (sc1_out_vld_unused),
      .o_q      (sc1_q),
      .o_sat    (sc1_sat_unused),
      .o_tag    (sc1_out_tag_unused)
  );

  function automatic logic [15:0] to_scale(logic signed [24:0] q, logic [4:0] s);
    logic [39:0] wide;
    if (s >= 5'd8) begin
      wide = 40'(q) << (s - 5'd8);
    end else begin
      wide = 40'(q) >> (5'd8 - s);
    end
    return (wide > 40'd65535) ? 16'hFFFF : 16'(wide);
  endfunction

  logic               sc_last;
  logic [   E_AW-1:0] sc_entry;
  logic [        4:0] sc_s;

  assign {sc_last, sc_entry, sc_s} = sc_out_tag;

  // RESULTS
  assign o_recip_vld   = inv_out_vld && !inv_out_tag[INV_TAG_W-1];
  assign o_recip_chain = inv_out_tag[CHAIN_W-1:0];
  assign o_recip       = R_W'(inv_q);
  assign o_inv_vld     = inv_out_vld && inv_out_tag[INV_TAG_W-1];
  assign o_inv_rec     = inv_out_tag[INV_TAG_W-2:0];
  assign o_inv_q       = 16'(inv_q);

  // SCALE WRITE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_scale_we <= 1'b0;
      o_scale_addr <= '0;
      o_scale_wdata <= '0;
      o_scale_last <= 1'b0;
    end else begin
      o_scale_we <= sc_out_vld;
      o_scale_addr <= sc_entry;
      o_scale_wdata <= {to_scale(sc1_q, sc_s), to_scale(sc0_q, sc_s)};
      o_scale_last <= sc_out_vld && sc_last;
    end
  end

  logic unused_ok;
  assign unused_ok = ^{inv_sat_unused, sc0_sat_unused, sc1_sat_unused, sc1_out_vld_unused,
                       sc1_out_tag_unused, inv_q[27:16]};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_det_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) e7_vld |-> e7_dm != '0)
  else $error("fgr_eq_inv: determinant floor missing");

  a_divider_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_noise_req && e7_vld))
  else $error("fgr_eq_inv: noise reciprocal and entry reciprocal in one clock");
`endif

endmodule
