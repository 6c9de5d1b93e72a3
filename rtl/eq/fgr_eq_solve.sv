// Joint 2x2 MMSE solve per schedule entry, from est beats to W, shift and scale words.
module fgr_eq_solve
  import fgr_pkg::*;
#(
    parameter  int NUM_CHAINS = 4,
    parameter  int ENTRIES    = 257,
    localparam int W_AW       = $clog2(ENTRIES * NUM_CHAINS),
    localparam int E_AW       = $clog2(ENTRIES)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic     [NUM_CHAINS-1:0]       i_mask,
    input  logic                            i_noise_vld,
    input  logic     [MAX_CHAINS-1:0][15:0] i_noise,
    input  logic                            i_est_vld,
    input  fgr_est_t                        i_est,
    output logic                            o_busy,
    output logic                            o_done,
    output logic                            o_w_we,
    output logic     [      W_AW-1:0]       o_w_addr,
    output logic     [4*2*COEF_W-1:0]       o_w_wdata,
    output logic                            o_sh_we,
    output logic     [      E_AW-1:0]       o_sh_addr,
    output logic     [           5:0]       o_sh_wdata,
    output logic                            o_scale_we,
    output logic     [      E_AW-1:0]       o_scale_addr,
    output logic     [ 2*SCALE_W-1:0]       o_scale_wdata
);

  // FORMATS
  localparam int T_W = 34;
  localparam int R_W = 27;
  localparam int G_W = 41;
  localparam int M_W = 34;
  localparam int WR_W = 62;
  localparam int BEAT_W = 8 * COEF_W + ENTRY_W + CHAIN_W + 1;
  localparam int FIFO_DEPTH = 128;
  localparam int FIFO_AW = 7;
  localparam int INV_TAG_W = 1 + 1 + ENTRY_W + 15 + 15 + 16 + 16 + 5 + 5;
  localparam int SC_TAG_W = 1 + ENTRY_W + 5;

  typedef logic signed [T_W-1:0] t_t;
  typedef logic signed [G_W-1:0] g_t;
  typedef logic signed [M_W-1:0] m_t;
  typedef logic signed [WR_W-1:0] wr_t;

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

  function automatic logic [5:0] bitlen_s(wr_t value);
    logic [WR_W-1:0] mag;
    logic [5:0] n;
    mag = value[WR_W-1] ? ~value : value;
    n   = '0;
    for (int i = 0; i < WR_W; i++) begin
      if (mag[i]) begin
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

  function automatic logic signed [15:0] round_w(wr_t value, logic [5:0] n);
    logic signed [WR_W:0] biased;
    logic signed [WR_W:0] shifted;
    biased  = (n == '0) ? (WR_W + 1)'(value) : (WR_W + 1)'(value) + ((WR_W + 1)'(1) <<< (n - 6'd1));
    shifted = biased >>> n;
    if (shifted > 32767) begin
      return 16'sd32767;
    end else if (shifted < -32768) begin
      return -16'sd32768;
    end
    return 16'(shifted);
  endfunction

  // CHAINS
  logic [CHAIN_W-1:0] last_chain;
  logic [  CHAIN_W:0] chain_count;

  always_comb begin
    last_chain  = '0;
    chain_count = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (i_mask[c]) begin
        last_chain  = CHAIN_W'(c);
        chain_count = chain_count + 1'b1;
      end
    end
  end

  // NOISE RECIPROCALS
  logic     [NUM_CHAINS-1:0][R_W-1:0] recip_r;
  logic     [NUM_CHAINS-1:0][   15:0] noise_r;
  logic                               noise_busy_r;
  logic     [     CHAIN_W:0]          noise_issue_r;
  logic     [     CHAIN_W:0]          noise_back_r;

  // BEAT INPUT
  logic                               e0_vld;
  fgr_est_t                           e0;
  logic                               e0_first;
  logic                               prev_vld_r;
  logic     [   ENTRY_W-1:0]          prev_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e0_vld <= 1'b0;
      e0 <= '0;
      e0_first <= 1'b0;
      prev_vld_r <= 1'b0;
      prev_entry_r <= '0;
    end else begin
      e0_vld <= i_est_vld;
      e0 <= i_est;
      e0_first <= !prev_vld_r || (i_est.entry != prev_entry_r);
      if (i_est_vld) begin
        prev_vld_r   <= !i_est.last;
        prev_entry_r <= i_est.entry;
      end
    end
  end

  // BEAT FIFO
  logic [FIFO_AW-1:0] fifo_wr_r;
  logic [FIFO_AW-1:0] fifo_rd_r;
  logic [  FIFO_AW:0] fifo_count_r;
  logic               pop;
  logic [ BEAT_W-1:0] fifo_rdata;
  logic [ BEAT_W-1:0] beats_unused;

  fgr_ram_2p #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(BEAT_W)
  ) u_beats (
      .i_clk    (i_clk),
      .i_a_en   (e0_vld),
      .i_a_we   (1'b1),
      .i_a_addr (fifo_wr_r),
      .i_a_wdata({e0.a11, e0.a12, e0.a21, e0.a22, e0.entry, e0.chain, e0.last}),
      .o_a_rdata(beats_unused),
      .i_b_en   (pop),
      .i_b_we   (1'b0),
      .i_b_addr (fifo_rd_r),
      .i_b_wdata('0),
      .o_b_rdata(fifo_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_wr_r <= '0;
      fifo_rd_r <= '0;
      fifo_count_r <= '0;
    end else begin
      fifo_wr_r <= fifo_wr_r + FIFO_AW'(e0_vld);
      fifo_rd_r <= fifo_rd_r + FIFO_AW'(pop);
      fifo_count_r <= fifo_count_r + (FIFO_AW + 1)'(e0_vld) - (FIFO_AW + 1)'(pop);
    end
  end

  // GRAM TERMS
  logic               e1_vld;
  logic               e1_first;
  logic               e1_end;
  logic               e1_last;
  logic [ENTRY_W-1:0] e1_entry;
  logic [CHAIN_W-1:0] e1_chain;
  t_t                 t11;
  t_t                 t22;
  t_t                 t12_re;
  t_t                 t12_im;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e1_vld <= 1'b0;
      e1_first <= 1'b0;
      e1_end <= 1'b0;
      e1_last <= 1'b0;
      e1_entry <= '0;
      e1_chain <= '0;
      t11 <= '0;
      t22 <= '0;
      t12_re <= '0;
      t12_im <= '0;
    end else begin
      e1_vld <= e0_vld;
      e1_first <= e0_first;
      e1_end <= (e0.chain == last_chain);
      e1_last <= e0.last;
      e1_entry <= e0.entry;
      e1_chain <= e0.chain;
      t11 <= T_W'(e0.a11.re * e0.a11.re) + T_W'(e0.a11.im * e0.a11.im) +
          T_W'(e0.a21.re * e0.a21.re) + T_W'(e0.a21.im * e0.a21.im);
      t22 <= T_W'(e0.a12.re * e0.a12.re) + T_W'(e0.a12.im * e0.a12.im) +
          T_W'(e0.a22.re * e0.a22.re) + T_W'(e0.a22.im * e0.a22.im);
      t12_re <= T_W'(e0.a11.re * e0.a12.re) + T_W'(e0.a11.im * e0.a12.im) +
          T_W'(e0.a21.re * e0.a22.re) + T_W'(e0.a21.im * e0.a22.im);
      t12_im <= T_W'(e0.a11.re * e0.a12.im) - T_W'(e0.a11.im * e0.a12.re) +
          T_W'(e0.a21.re * e0.a22.im) - T_W'(e0.a21.im * e0.a22.re);
    end
  end

  // NOISE WEIGHTING
  logic                      e2_vld;
  logic                      e2_first;
  logic                      e2_end;
  logic                      e2_last;
  logic        [ENTRY_W-1:0] e2_entry;
  g_t                        c11;
  g_t                        c22;
  g_t                        c12_re;
  g_t                        c12_im;
  logic signed [      R_W:0] recip_s;

  assign recip_s = signed'({1'b0, recip_r[e1_chain]});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e2_vld <= 1'b0;
      e2_first <= 1'b0;
      e2_end <= 1'b0;
      e2_last <= 1'b0;
      e2_entry <= '0;
      c11 <= '0;
      c22 <= '0;
      c12_re <= '0;
      c12_im <= '0;
    end else begin
      e2_vld <= e1_vld;
      e2_first <= e1_first;
      e2_end <= e1_end;
      e2_last <= e1_last;
      e2_entry <= e1_entry;
      c11 <= G_W'((64'(t11) * 64'(recip_s)) >>> 22);
      c22 <= G_W'((64'(t22) * 64'(recip_s)) >>> 22);
      c12_re <= G_W'((64'(t12_re) * 64'(recip_s)) >>> 22);
      c12_im <= G_W'((64'(t12_im) * 64'(recip_s)) >>> 22);
    end
  end

  // CHAIN SUM
  g_t acc11_r;
  g_t acc22_r;
  g_t acc12_re_r;
  g_t acc12_im_r;
  g_t sum11;
  g_t sum22;
  g_t sum12_re;
  g_t sum12_im;

  assign sum11 = (e2_first ? G_W'(256) : acc11_r) + c11;
  assign sum22 = (e2_first ? G_W'(256) : acc22_r) + c22;
  assign sum12_re = (e2_first ? '0 : acc12_re_r) + c12_re;
  assign sum12_im = (e2_first ? '0 : acc12_im_r) + c12_im;

  logic               e3_vld;
  logic               e3_last;
  logic [ENTRY_W-1:0] e3_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc11_r <= '0;
      acc22_r <= '0;
      acc12_re_r <= '0;
      acc12_im_r <= '0;
      e3_vld <= 1'b0;
      e3_last <= 1'b0;
      e3_entry <= '0;
    end else begin
      if (e2_vld) begin
        acc11_r <= sum11;
        acc22_r <= sum22;
        acc12_re_r <= sum12_re;
        acc12_im_r <= sum12_im;
      end
      e3_vld   <= e2_vld && e2_end;
      e3_last  <= e2_last;
      e3_entry <= e2_entry;
    end
  end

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

  assign g_bits = bitlen_u((acc11_r > acc22_r) ? acc11_r : acc22_r);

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
      e4_vld <= e3_vld;
      e4_last <= e3_last;
      e4_entry <= e3_entry;
      e4_s <= (g_bits > 6'd15) ? 5'(g_bits - 6'd15) : 5'd0;
      e4_g11 <= acc11_r;
      e4_g22 <= acc22_r;
      e4_g12_re <= acc12_re_r;
      e4_g12_im <= acc12_im_r;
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
  logic [29:0] p_re;
  logic [29:0] p_im;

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
      p_diag <= 30'(e5.g11) * 30'(e5.g22);
      p_re <= 30'(32'(e5.g12_re * e5.g12_re));
      p_im <= 30'(32'(e5.g12_im * e5.g12_im));
    end
  end

  rec_t               e7;
  logic               e7_vld;
  logic        [29:0] e7_dm;
  logic signed [31:0] det;
  logic        [29:0] det_floor;

  assign det = 32'(p_diag) - 32'(p_re) - 32'(p_im);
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
    if (noise_busy_r && 32'(noise_issue_r) < NUM_CHAINS) begin
      inv_vld = 1'b1;
      inv_den = 34'(noise_r[noise_issue_r[CHAIN_W-1:0]]) << 18;
      inv_tag = {1'b0, (INV_TAG_W - 1 - CHAIN_W)'(0), noise_issue_r[CHAIN_W-1:0]};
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

  assign sc_tag = {e7.last, e7.entry, e7.s};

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
  logic [ENTRY_W-1:0] sc_entry;
  logic [        4:0] sc_s;

  assign {sc_last, sc_entry, sc_s} = sc_out_tag;

  // COMBINER START
  rec_t             cur_r;
  logic [     15:0] cur_q_r;
  logic [CHAIN_W:0] pop_left_r;
  logic             inv_solve;
  rec_t             inv_out_rec;

  assign inv_solve = inv_out_vld && inv_out_tag[INV_TAG_W-1];
  assign inv_out_rec = inv_out_tag[INV_TAG_W-2:0];
  assign pop = (pop_left_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_r <= '0;
      cur_q_r <= '0;
      pop_left_r <= '0;
    end else begin
      if (inv_solve) begin
        cur_r <= inv_out_rec;
        cur_q_r <= 16'(inv_q);
        pop_left_r <= chain_count;
      end else if (pop) begin
        pop_left_r <= pop_left_r - 1'b1;
      end
    end
  end

  // COMBINER PRODUCTS
  logic        w1_vld;
  logic        w1_first;
  rec_t        w1_rec;
  logic [15:0] w1_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w1_vld <= 1'b0;
      w1_first <= 1'b0;
      w1_rec <= '0;
      w1_q <= '0;
    end else begin
      w1_vld <= pop;
      w1_first <= (pop_left_r == chain_count);
      w1_rec <= cur_r;
      w1_q <= cur_q_r;
    end
  end

  fgr_cplx_t               b11;
  fgr_cplx_t               b12;
  fgr_cplx_t               b21;
  fgr_cplx_t               b22;
  logic      [ENTRY_W-1:0] b_entry;
  logic      [CHAIN_W-1:0] b_chain;
  logic                    b_last;

  assign {b11, b12, b21, b22, b_entry, b_chain, b_last} = fifo_rdata;

  // M = adj(G') A^H, as (re, im) pairs
  logic signed [16:0] ga;
  logic signed [16:0] gd;
  logic signed [16:0] gr;
  logic signed [16:0] gi;

  assign ga = signed'({2'b00, w1_rec.g11});
  assign gd = signed'({2'b00, w1_rec.g22});
  assign gr = 17'(w1_rec.g12_re);
  assign gi = 17'(w1_rec.g12_im);

  // gd * conj(x) - g12 * conj(y)
  function automatic logic [2*M_W-1:0] row0(logic signed [16:0] d, logic signed [16:0] pr,
                                            logic signed [16:0] pi, fgr_cplx_t x, fgr_cplx_t y);
    m_t re;
    m_t im;
    re = M_W'(d * x.re) - (M_W'(pr * y.re) + M_W'(pi * y.im));
    im = -M_W'(d * x.im) - (M_W'(pi * y.re) - M_W'(pr * y.im));
    return {re, im};
  endfunction

  // -conj(g12) * conj(x) + ga * conj(y)
  function automatic logic [2*M_W-1:0] row1(logic signed [16:0] a, logic signed [16:0] pr,
                                            logic signed [16:0] pi, fgr_cplx_t x, fgr_cplx_t y);
    m_t re;
    m_t im;
    re = -(M_W'(pr * x.re) - M_W'(pi * x.im)) + M_W'(a * y.re);
    im = -(-M_W'(pr * x.im) - M_W'(pi * x.re)) - M_W'(a * y.im);
    return {re, im};
  endfunction

  logic                        w2_vld;
  logic                        w2_first;
  rec_t                        w2_rec;
  logic [       15:0]          w2_q;
  logic [CHAIN_W-1:0]          w2_chain;
  logic [        7:0][M_W-1:0] w2_m;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w2_vld <= 1'b0;
      w2_first <= 1'b0;
      w2_rec <= '0;
      w2_q <= '0;
      w2_chain <= '0;
      w2_m <= '0;
    end else begin
      w2_vld <= w1_vld;
      w2_first <= w1_first;
      w2_rec <= w1_rec;
      w2_q <= w1_q;
      w2_chain <= b_chain;
      {w2_m[7], w2_m[6]} <= row0(gd, gr, gi, b11, b12);
      {w2_m[5], w2_m[4]} <= row0(gd, gr, gi, b21, b22);
      {w2_m[3], w2_m[2]} <= row1(ga, gr, gi, b11, b12);
      {w2_m[1], w2_m[0]} <= row1(ga, gr, gi, b21, b22);
    end
  end

  // RECIPROCAL OF THE DETERMINANT
  logic                        w3_vld;
  logic                        w3_first;
  rec_t                        w3_rec;
  logic [CHAIN_W-1:0]          w3_chain;
  logic [        7:0][M_W-1:0] w3_p;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w3_vld <= 1'b0;
      w3_first <= 1'b0;
      w3_rec <= '0;
      w3_chain <= '0;
      w3_p <= '0;
    end else begin
      w3_vld   <= w2_vld;
      w3_first <= w2_first;
      w3_rec   <= w2_rec;
      w3_chain <= w2_chain;
      for (int i = 0; i < 8; i++) begin
        w3_p[i] <= M_W'((64'(signed'(w2_m[i])) * 64'(signed'({1'b0, w2_q}))) >>> 16);
      end
    end
  end

  // NOISE RECIPROCAL PRODUCT
  logic               w4_vld;
  logic               w4_first;
  logic               w4_end;
  rec_t               w4_rec;
  logic [CHAIN_W-1:0] w4_chain;
  wr_t  [        7:0] w4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w4_vld <= 1'b0;
      w4_first <= 1'b0;
      w4_end <= 1'b0;
      w4_rec <= '0;
      w4_chain <= '0;
      w4_r <= '0;
    end else begin
      w4_vld   <= w3_vld;
      w4_first <= w3_first;
      w4_end   <= (w3_chain == last_chain);
      w4_rec   <= w3_rec;
      w4_chain <= w3_chain;
      for (int i = 0; i < 8; i++) begin
        w4_r[i] <= WR_W'(signed'(w3_p[i]) * signed'({1'b0, recip_r[w3_chain]}));
      end
    end
  end

  // ENTRY EXPONENT
  logic [5:0] beat_bits;
  logic [5:0] run_bits;
  logic [5:0] max_r;
  logic [5:0] nsh_r;

  always_comb begin
    beat_bits = '0;
    for (int i = 0; i < 8; i++) begin
      if (bitlen_s(w4_r[i]) > beat_bits) begin
        beat_bits = bitlen_s(w4_r[i]);
      end
    end
    run_bits = (w4_first || beat_bits > max_r) ? beat_bits : max_r;
  end

  logic [6:0] sh_full;
  logic [5:0] nsh_nxt;

  assign nsh_nxt = (run_bits > 6'd15) ? run_bits - 6'd15 : 6'd0;
  assign sh_full = 7'd37 + 7'(w4_rec.s) - 7'(w4_rec.l) - 7'(nsh_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      max_r <= '0;
      nsh_r <= '0;
      o_sh_we <= 1'b0;
      o_sh_addr <= '0;
      o_sh_wdata <= '0;
    end else begin
      o_sh_we <= 1'b0;
      if (w4_vld) begin
        max_r <= run_bits;
      end
      if (w4_vld && w4_end) begin
        nsh_r <= nsh_nxt;
        o_sh_we <= 1'b1;
        o_sh_addr <= E_AW'(w4_rec.entry);
        o_sh_wdata <= sh_full[6] ? 6'd0 : sh_full[5:0];
      end
    end
  end

  // NORMALIZATION DELAY
  typedef struct packed {
    logic               vld;
    logic               last;
    logic [ENTRY_W-1:0] entry;
    logic [CHAIN_W-1:0] chain;
    wr_t [7:0]          r;
  } dly_t;

  dly_t [NUM_CHAINS-1:0] dly_r;
  dly_t                  dly_out;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dly_r <= '0;
    end else begin
      dly_r[0] <= '{
          vld: w4_vld,
          last: w4_rec.last && w4_end,
          entry: w4_rec.entry,
          chain: w4_chain,
          r: w4_r
      };
      for (int i = 1; i < NUM_CHAINS; i++) begin
        dly_r[i] <= dly_r[i-1];
      end
    end
  end

  assign dly_out = dly_r[chain_count-1'b1];

  // W WRITE
  logic w_last_r;
  logic w_done_r;
  logic sc_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_w_we <= 1'b0;
      o_w_addr <= '0;
      o_w_wdata <= '0;
      w_last_r <= 1'b0;
    end else begin
      o_w_we   <= dly_out.vld;
      o_w_addr <= W_AW'(32'(dly_out.entry) * NUM_CHAINS + 32'(dly_out.chain));
      for (int i = 0; i < 8; i++) begin
        o_w_wdata[i*COEF_W+:COEF_W] <= round_w(dly_out.r[i], nsh_r);
      end
      w_last_r <= dly_out.vld && dly_out.last;
    end
  end

  // SCALE WRITE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_scale_we <= 1'b0;
      o_scale_addr <= '0;
      o_scale_wdata <= '0;
    end else begin
      o_scale_we <= sc_out_vld;
      o_scale_addr <= E_AW'(sc_entry);
      o_scale_wdata <= {to_scale(sc1_q, sc_s), to_scale(sc0_q, sc_s)};
    end
  end

  // SOLVE STATE
  logic solve_r;

  logic sc_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      solve_r <= 1'b0;
      w_done_r <= 1'b0;
      sc_done_r <= 1'b0;
      o_done <= 1'b0;
      noise_busy_r <= 1'b0;
      noise_issue_r <= '0;
      noise_back_r <= '0;
      noise_r <= '0;
      recip_r <= '0;
    end else begin
      o_done <= 1'b0;
      if (i_est_vld && !solve_r) begin
        solve_r   <= 1'b1;
        w_done_r  <= 1'b0;
        sc_done_r <= 1'b0;
      end
      if (w_last_r) begin
        w_done_r <= 1'b1;
      end
      if (o_scale_we && sc_last_r) begin
        sc_done_r <= 1'b1;
      end
      if (solve_r && w_done_r && sc_done_r) begin
        solve_r <= 1'b0;
        w_done_r <= 1'b0;
        sc_done_r <= 1'b0;
        o_done <= 1'b1;
      end

      if (i_noise_vld) begin
        noise_busy_r  <= 1'b1;
        noise_issue_r <= '0;
        noise_back_r  <= '0;
        for (int c = 0; c < NUM_CHAINS; c++) begin
          noise_r[c] <= i_noise[c];
        end
      end else if (noise_busy_r) begin
        if (32'(noise_issue_r) < NUM_CHAINS) begin
          noise_issue_r <= noise_issue_r + 1'b1;
        end
        if (inv_out_vld && !inv_out_tag[INV_TAG_W-1]) begin
          recip_r[inv_out_tag[CHAIN_W-1:0]] <= R_W'(inv_q);
          noise_back_r <= noise_back_r + 1'b1;
          if (32'(noise_back_r) == NUM_CHAINS - 1) begin
            noise_busy_r <= 1'b0;
          end
        end
      end
    end
  end


  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sc_last_r <= 1'b0;
    end else begin
      sc_last_r <= sc_out_vld && sc_last;
    end
  end

  assign o_busy = solve_r || noise_busy_r || i_est_vld;

  logic unused_ok;
  assign unused_ok = ^{inv_sat_unused, sc0_sat_unused, sc1_sat_unused, sc1_out_vld_unused,
                       sc1_out_tag_unused, b_entry, b_last, inv_q[27], noise_r, beats_unused,
                       e0.slot, w4_rec};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_fifo_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fifo_count_r <= (FIFO_AW + 1)'(FIFO_DEPTH))
  else $error("fgr_eq_solve: beat buffer overflow");

  a_fifo_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> fifo_count_r != '0)
  else $error("fgr_eq_solve: beat buffer underflow");

  a_entry_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_solve |-> (pop_left_r <= 1))
  else $error("fgr_eq_solve: entry reciprocal arrived before the previous entry was read");

  a_noise_before_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_est_vld |-> !noise_busy_r)
  else $error("fgr_eq_solve: estimate beat while the noise reciprocals are computed");

  a_det_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) e7_vld |-> e7_dm != '0)
  else $error("fgr_eq_solve: determinant floor missing");
`endif

endmodule
