// Combiner of the solve, from an entry's inverse and its buffered beats to W and shift words.
module fgr_eq_comb
  import fgr_pkg::*;
#(
    parameter  int NUM_CHAINS  = 4,
    parameter  int ENTRIES     = 257,
    parameter  int BEAT_CLOCKS = 2,
    parameter  int REC_W       = 64,
    localparam int W_AW        = $clog2(ENTRIES * NUM_CHAINS),
    localparam int E_AW        = $clog2(ENTRIES),
    localparam int R_W         = 17,
    localparam int RE_W        = 5
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic      [NUM_CHAINS-1:0]           i_mask,
    input  logic      [     CHAIN_W:0]           i_chain_count,
    input  logic      [   CHAIN_W-1:0]           i_last_chain,
    input  logic      [NUM_CHAINS-1:0][ R_W-1:0] i_recip,
    input  logic      [NUM_CHAINS-1:0][RE_W-1:0] i_recip_shift,
    input  logic                                 i_inv_vld,
    input  logic      [     REC_W-1:0]           i_inv_rec,
    input  logic      [       R_W-1:0]           i_inv_q,
    input  logic      [      RE_W-1:0]           i_inv_shift,
    input  logic                                 i_pop_slot,
    output logic                                 o_read,
    input  fgr_cplx_t                            i_a11,
    input  fgr_cplx_t                            i_a12,
    input  fgr_cplx_t                            i_a21,
    input  fgr_cplx_t                            i_a22,
    input  logic      [   CHAIN_W-1:0]           i_chain,
    output logic                                 o_w_we,
    output logic      [      W_AW-1:0]           o_w_addr,
    output logic      [4*2*COEF_W-1:0]           o_w_wdata,
    output logic                                 o_w_last,
    output logic                                 o_w_entry,
    output logic                                 o_sh_we,
    output logic      [      E_AW-1:0]           o_sh_addr,
    output logic      [           5:0]           o_sh_wdata
);

  // FORMATS
  localparam int K_W = 2 * R_W;
  localparam int P_W = 32;
  localparam int M_W = 34;
  localparam int MN_W = 18;
  localparam int PR_W = 35;
  localparam int LANES = 8 / BEAT_CLOCKS;
  localparam int PHASE_W = (BEAT_CLOCKS > 1) ? $clog2(BEAT_CLOCKS) : 1;
  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(BEAT_CLOCKS - 1);
  localparam int DLY_DEPTH = (NUM_CHAINS - 1) * BEAT_CLOCKS + 1;

  typedef logic signed [M_W-1:0] m_t;
  typedef logic signed [PR_W-1:0] r_t;

  typedef struct packed {
    logic               last;
    logic [ENTRY_W-1:0] entry;
    logic [14:0]        g11;
    logic [14:0]        g22;
    logic signed [15:0] g12_re;
    logic signed [15:0] g12_im;
    logic [4:0]         s;
  } rec_t;

  typedef struct packed {
    logic [14:0]        g11;
    logic [14:0]        g22;
    logic signed [15:0] g12_re;
    logic signed [15:0] g12_im;
  } gp_t;

  // one beat on its way through the stages
  typedef struct packed {
    logic               first;
    logic               last;
    logic               end_of_entry;
    logic [CHAIN_W-1:0] chain;
    logic [ENTRY_W-1:0] entry;
    logic [4:0]         qe;
    logic [4:0]         s;
  } info_t;

  // HELPERS
  function automatic logic [5:0] bitlen_r(r_t value);
    logic [PR_W-1:0] mag;
    logic [5:0] n;
    mag = value[PR_W-1] ? ~value : value;
    n   = '0;
    for (int i = 0; i < PR_W; i++) begin
      if (mag[i]) begin
        n = 6'(i + 1);
      end
    end
    return n;
  endfunction

  function automatic logic [5:0] bitlen_m(m_t value);
    return bitlen_r(PR_W'(value));
  endfunction

  function automatic logic [CHAIN_W-1:0] next_chain(logic [NUM_CHAINS-1:0] mask,
                                                    logic [CHAIN_W-1:0] after);
    logic [CHAIN_W-1:0] found;
    found = after;
    for (int c = NUM_CHAINS - 1; c >= 0; c--) begin
      if (mask[c] && c > 32'(after)) begin
        found = CHAIN_W'(c);
      end
    end
    return found;
  endfunction

  function automatic logic [CHAIN_W-1:0] first_chain(logic [NUM_CHAINS-1:0] mask);
    logic [CHAIN_W-1:0] found;
    found = '0;
    for (int c = NUM_CHAINS - 1; c >= 0; c--) begin
      if (mask[c]) begin
        found = CHAIN_W'(c);
      end
    end
    return found;
  endfunction

  // rnd(P, d) is formed as ((P >>> (d - 1)) + 1) >>> 1, which is the same value for d >= 1.
  // A shift of d <= 0 is exact in 16 bits, because the entry's n keeps every component within
  // 15 + d bits.
  function automatic logic signed [15:0] round_w(r_t value, logic signed [7:0] d);
    r_t                 half;
    logic signed [16:0] near;
    if (d <= 0) begin
      return 16'(value) <<< (-d);
    end
    half = value >>> (d - 8'sd1);
    if (half >= 65535) begin
      return 16'sd32767;
    end else if (half < -65537) begin
      return -16'sd32768;
    end
    near = 17'(half) + 17'sd1;
    return 16'(near >>> 1);
  endfunction

  // ENTRY START
  rec_t               cur_r;
  logic [    R_W-1:0] cur_q_r;
  logic [   RE_W-1:0] cur_qe_r;
  logic [  CHAIN_W:0] pop_left_r;
  logic [CHAIN_W-1:0] pop_chain_r;

  assign o_read = (pop_left_r != '0) && i_pop_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_r <= '0;
      cur_q_r <= '0;
      cur_qe_r <= '0;
      pop_left_r <= '0;
      pop_chain_r <= '0;
    end else begin
      if (i_inv_vld) begin
        cur_r <= i_inv_rec;
        cur_q_r <= i_inv_q;
        cur_qe_r <= i_inv_shift;
        pop_left_r <= i_chain_count;
        pop_chain_r <= first_chain(i_mask);
      end else if (o_read) begin
        pop_left_r  <= pop_left_r - 1'b1;
        pop_chain_r <= next_chain(i_mask, pop_chain_r);
      end
    end
  end

  // BEAT READ AND JOINT RECIPROCAL
  // K is formed in the clock of the read, from the chain that the mask gives, because the
  // chain field of the beat arrives only with the read data.
  logic               rd_vld;
  logic               rd_first;
  rec_t               rd_rec;
  logic [   RE_W-1:0] rd_qe;
  logic [PHASE_W-1:0] rd_phase;
  logic [    K_W-1:0] rd_k;
  logic [   RE_W-1:0] rd_re;
  logic [CHAIN_W-1:0] rd_chain;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_vld <= 1'b0;
      rd_first <= 1'b0;
      rd_rec <= '0;
      rd_qe <= '0;
      rd_phase <= '0;
      rd_k <= '0;
      rd_re <= '0;
      rd_chain <= '0;
    end else begin
      if (o_read) begin
        rd_vld   <= 1'b1;
        rd_first <= (pop_left_r == i_chain_count);
        rd_phase <= '0;
        rd_rec   <= cur_r;
        rd_qe    <= cur_qe_r;
        rd_k     <= cur_q_r * i_recip[pop_chain_r];
        rd_re    <= i_recip_shift[pop_chain_r];
        rd_chain <= pop_chain_r;
      end else if (rd_vld && rd_phase != LAST_PHASE) begin
        rd_phase <= rd_phase + 1'b1;
      end else begin
        rd_vld <= 1'b0;
      end
    end
  end

  // BEAT HOLD
  // The buffer's read data is taken into the hold register in the clock after the read, and
  // every phase works from the register. The macro output is too late in the clock to feed a
  // multiplier, and the read port serves the Gram reads between beats.
  logic                    w1_vld;
  gp_t                     w1_g;
  logic      [PHASE_W-1:0] w1_phase;
  info_t                   w1_info;
  fgr_cplx_t [        3:0] held_r;
  logic      [CHAIN_W-1:0] held_chain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
      held_chain_r <= '0;
    end else if (rd_vld && rd_phase == '0) begin
      held_r <= {i_a11, i_a12, i_a21, i_a22};
      held_chain_r <= i_chain;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w1_vld <= 1'b0;
      w1_g <= '0;
      w1_phase <= '0;
      w1_info <= '0;
    end else begin
      w1_vld <= rd_vld;
      w1_g <= '{g11: rd_rec.g11, g22: rd_rec.g22, g12_re: rd_rec.g12_re, g12_im: rd_rec.g12_im};
      w1_phase <= rd_phase;
      w1_info <= '{
          first: rd_first,
          last: rd_rec.last,
          end_of_entry: (rd_chain == i_last_chain),
          chain: rd_chain,
          entry: rd_rec.entry,
          qe: rd_qe,
          s: rd_rec.s
      };
    end
  end

  // The normalized K and its exponent kb - re(c) follow the beat to the reciprocal product.
  typedef struct packed {
    logic [R_W-1:0]    k;
    logic signed [5:0] k_exp;
  } kx_t;

  kx_t [3:0] kx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kx_r <= '0;
    end else begin
      kx_r[0] <= '{
          k: rd_k[K_W-1] ? R_W'(rd_k >> 17) : R_W'(rd_k >> 16),
          k_exp: rd_k[K_W-1] ? 6'sd17 - 6'(rd_re) : 6'sd16 - 6'(rd_re)
      };
      for (int i = 1; i < 4; i++) begin
        kx_r[i] <= kx_r[i-1];
      end
    end
  end

  // ADJOINT PRODUCTS
  // Component c of the beat is M = s2*x2*y2 + s1*x1*y1 + s0*x0*y0, with the signs of adj(G')
  // applied in the sum. Components 7 to 0 are W11, W12, W21 and W22, real before imaginary.
  typedef struct packed {
    logic signed [15:0] x2;
    logic signed [15:0] x1;
    logic signed [15:0] x0;
    logic signed [15:0] y2;
    logic signed [15:0] y1;
    logic signed [15:0] y0;
    logic [2:0]         neg;
  } adj_t;

  function automatic adj_t adj_terms(int c, fgr_cplx_t [3:0] a, gp_t g);
    fgr_cplx_t          x;
    fgr_cplx_t          y;
    logic signed [15:0] d11;
    logic signed [15:0] d22;
    // rows of W11 and W21 read a11 and a12, rows of W12 and W22 read a21 and a22
    x   = (c == 7 || c == 6 || c == 3 || c == 2) ? a[3] : a[1];
    y   = (c == 7 || c == 6 || c == 3 || c == 2) ? a[2] : a[0];
    d11 = signed'({1'b0, g.g11});
    d22 = signed'({1'b0, g.g22});
    case (c)
      7, 5:
      return
      '{x2: d22, x1: g.g12_re, x0: g.g12_im, y2: x.re, y1: y.re, y0: y.im, neg: 3'b011}
      ;
      6, 4:
      return
      '{x2: d22, x1: g.g12_im, x0: g.g12_re, y2: x.im, y1: y.re, y0: y.im, neg: 3'b110}
      ;
      3, 1:
      return
      '{x2: g.g12_re, x1: g.g12_im, x0: d11, y2: x.re, y1: x.im, y0: y.re, neg: 3'b100}
      ;
      default:
      return
      '{x2: g.g12_re, x1: g.g12_im, x0: d11, y2: x.im, y1: x.re, y0: y.im, neg: 3'b001}
      ;
    endcase
  endfunction

  logic                      w2_vld;
  logic        [PHASE_W-1:0] w2_phase;
  info_t                     w2_info;
  adj_t                      terms    [LANES];
  logic signed [    P_W-1:0] prod2    [LANES];
  logic signed [    P_W-1:0] prod1    [LANES];
  logic signed [    P_W-1:0] prod0    [LANES];
  logic        [        2:0] prod_neg [LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      terms[lane] = adj_terms(7 - (32'(w1_phase) * LANES + lane), held_r, w1_g);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w2_vld   <= 1'b0;
      w2_phase <= '0;
      w2_info  <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        prod2[lane] <= '0;
        prod1[lane] <= '0;
        prod0[lane] <= '0;
        prod_neg[lane] <= '0;
      end
    end else begin
      w2_vld   <= w1_vld;
      w2_phase <= w1_phase;
      w2_info  <= w1_info;
      for (int lane = 0; lane < LANES; lane++) begin
        prod2[lane] <= terms[lane].x2 * terms[lane].y2;
        prod1[lane] <= terms[lane].x1 * terms[lane].y1;
        prod0[lane] <= terms[lane].x0 * terms[lane].y0;
        prod_neg[lane] <= terms[lane].neg;
      end
    end
  end

  // ADJOINT SUMS
  function automatic m_t signed_term(logic signed [P_W-1:0] value, logic neg);
    return neg ? -M_W'(value) : M_W'(value);
  endfunction

  logic                w3_vld;
  logic  [PHASE_W-1:0] w3_phase;
  info_t               w3_info;
  m_t                  w3_m     [LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w3_vld   <= 1'b0;
      w3_phase <= '0;
      w3_info  <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        w3_m[lane] <= '0;
      end
    end else begin
      w3_vld   <= w2_vld;
      w3_phase <= w2_phase;
      w3_info  <= w2_info;
      for (int lane = 0; lane < LANES; lane++) begin
        w3_m[lane] <= signed_term(prod2[lane], prod_neg[lane][2]) + signed_term(
            prod1[lane], prod_neg[lane][1]) + signed_term(prod0[lane], prod_neg[lane][0]);
      end
    end
  end

  // COMPONENT NORMALIZATION
  logic                      w4_vld;
  logic        [PHASE_W-1:0] w4_phase;
  info_t                     w4_info;
  logic signed [   MN_W-1:0] w4_mn    [LANES];
  logic        [        4:0] w4_em    [LANES];
  logic        [        5:0] m_bits   [LANES];
  logic        [        4:0] m_cut    [LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      m_bits[lane] = bitlen_m(w3_m[lane]);
      m_cut[lane]  = (m_bits[lane] > 6'd17) ? 5'(m_bits[lane] - 6'd17) : 5'd0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w4_vld   <= 1'b0;
      w4_phase <= '0;
      w4_info  <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        w4_mn[lane] <= '0;
        w4_em[lane] <= '0;
      end
    end else begin
      w4_vld   <= w3_vld;
      w4_phase <= w3_phase;
      w4_info  <= w3_info;
      for (int lane = 0; lane < LANES; lane++) begin
        w4_mn[lane] <= MN_W'(w3_m[lane] >>> m_cut[lane]);
        w4_em[lane] <= m_cut[lane];
      end
    end
  end

  // RECIPROCAL PRODUCT
  logic                      w5_vld;
  logic        [PHASE_W-1:0] w5_phase;
  info_t                     w5_info;
  r_t                        w5_r     [LANES];
  logic signed [        6:0] w5_y     [LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w5_vld   <= 1'b0;
      w5_phase <= '0;
      w5_info  <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        w5_r[lane] <= '0;
        w5_y[lane] <= '0;
      end
    end else begin
      w5_vld   <= w4_vld;
      w5_phase <= w4_phase;
      w5_info  <= w4_info;
      for (int lane = 0; lane < LANES; lane++) begin
        w5_r[lane] <= w4_mn[lane] * signed'({1'b0, kx_r[3].k});
        w5_y[lane] <= 7'(w4_em[lane]) + 7'(kx_r[3].k_exp);
      end
    end
  end

  // PRODUCT BIT LENGTH
  // The largest bit length of a clock's products is registered before the entry's maximum and
  // its shift are formed.
  logic                      w6_vld;
  logic        [PHASE_W-1:0] w6_phase;
  info_t                     w6_info;
  r_t                        w6_r     [LANES];
  logic signed [        6:0] w6_y     [LANES];
  logic        [        6:0] slot_bits;
  logic        [        6:0] lane_bits;

  always_comb begin
    lane_bits = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (7'(bitlen_r(w5_r[lane])) + 7'(w5_y[lane]) > lane_bits) begin
        lane_bits = 7'(bitlen_r(w5_r[lane])) + 7'(w5_y[lane]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w6_vld    <= 1'b0;
      w6_phase  <= '0;
      w6_info   <= '0;
      slot_bits <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        w6_r[lane] <= '0;
        w6_y[lane] <= '0;
      end
    end else begin
      w6_vld    <= w5_vld;
      w6_phase  <= w5_phase;
      w6_info   <= w5_info;
      slot_bits <= lane_bits;
      for (int lane = 0; lane < LANES; lane++) begin
        w6_r[lane] <= w5_r[lane];
        w6_y[lane] <= w5_y[lane];
      end
    end
  end

  // ENTRY EXPONENT
  logic              beat_done;
  logic              entry_start;
  logic        [6:0] run_bits;
  logic        [6:0] max_r;
  logic signed [7:0] n_r;
  logic signed [7:0] n_nxt;
  logic signed [7:0] sh_full;

  assign beat_done   = w6_vld && (w6_phase == LAST_PHASE);
  assign entry_start = w6_info.first && (w6_phase == '0);

  always_comb begin
    run_bits = (entry_start || slot_bits > max_r) ? slot_bits : max_r;
  end

  assign n_nxt   = signed'({1'b0, run_bits}) - 8'sd15;
  assign sh_full = 8'sd17 + signed'({3'b000, w6_info.qe}) + signed'({3'b000, w6_info.s}) - n_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      max_r <= '0;
      n_r <= '0;
      o_sh_we <= 1'b0;
      o_sh_addr <= '0;
      o_sh_wdata <= '0;
    end else begin
      o_sh_we <= 1'b0;
      if (w6_vld) begin
        max_r <= run_bits;
      end
      if (beat_done && w6_info.end_of_entry) begin
        n_r <= n_nxt;
        o_sh_we <= 1'b1;
        o_sh_addr <= E_AW'(w6_info.entry);
        if (sh_full < 0) begin
          o_sh_wdata <= 6'd0;
        end else if (sh_full > 63) begin
          o_sh_wdata <= 6'd63;
        end else begin
          o_sh_wdata <= 6'(sh_full);
        end
      end
    end
  end

  // BEAT ASSEMBLY
  r_t          [7:0]      parts_r;
  r_t          [7:0]      beat_r;
  logic signed [7:0][6:0] parts_y_r;
  logic signed [7:0][6:0] beat_y;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parts_r   <= '0;
      parts_y_r <= '0;
    end else if (w6_vld) begin
      for (int lane = 0; lane < LANES; lane++) begin
        parts_r[7-(32'(w6_phase)*LANES+lane)]   <= w6_r[lane];
        parts_y_r[7-(32'(w6_phase)*LANES+lane)] <= w6_y[lane];
      end
    end
  end

  always_comb begin
    beat_r = parts_r;
    beat_y = parts_y_r;
    for (int lane = 0; lane < LANES; lane++) begin
      beat_r[7-((BEAT_CLOCKS-1)*LANES+lane)] = w6_r[lane];
      beat_y[7-((BEAT_CLOCKS-1)*LANES+lane)] = w6_y[lane];
    end
  end

  // NORMALIZATION DELAY
  // A beat waits until its entry's exponent is known. Beats of an entry leave BEAT_CLOCKS
  // apart, so the tap for C chains is (C - 1) * BEAT_CLOCKS.
  typedef struct packed {
    logic                   vld;
    logic                   last;
    logic                   entry_end;
    logic [ENTRY_W-1:0]     entry;
    logic [CHAIN_W-1:0]     chain;
    logic signed [7:0][6:0] y;
    r_t [7:0]               r;
  } dly_t;

  dly_t [DLY_DEPTH-1:0] dly_r;
  dly_t                 dly_out;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dly_r <= '0;
    end else begin
      dly_r[0] <= '{
          vld: beat_done,
          last: w6_info.last && w6_info.end_of_entry,
          entry_end: w6_info.end_of_entry,
          entry: w6_info.entry,
          chain: w6_info.chain,
          y: beat_y,
          r: beat_r
      };
      for (int i = 1; i < DLY_DEPTH; i++) begin
        dly_r[i] <= dly_r[i-1];
      end
    end
  end

  // An empty mask has no beats, and the tap then stays inside the line.
  assign dly_out = (i_chain_count == '0) ? dly_r[0] : dly_r[(32'(i_chain_count)-1)*BEAT_CLOCKS];

  // W WRITE
  logic signed [7:0][7:0] w_shift;

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      w_shift[i] = n_r - 8'(dly_out.y[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_w_we <= 1'b0;
      o_w_addr <= '0;
      o_w_wdata <= '0;
      o_w_last <= 1'b0;
      o_w_entry <= 1'b0;
    end else begin
      o_w_we   <= dly_out.vld;
      o_w_addr <= W_AW'(32'(dly_out.entry) * NUM_CHAINS + 32'(dly_out.chain));
      for (int i = 0; i < 8; i++) begin
        o_w_wdata[i*COEF_W+:COEF_W] <= round_w(dly_out.r[i], w_shift[i]);
      end
      o_w_last  <= dly_out.vld && dly_out.last;
      o_w_entry <= dly_out.vld && dly_out.entry_end;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic fits_left(r_t [7:0] r, logic signed [7:0][7:0] d);
    for (int i = 0; i < 8; i++) begin
      if (d[i] <= 0 && int'(bitlen_r(r[i])) > 15 + int'(d[i])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_entry_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_inv_vld |-> (pop_left_r <= 1))
  else $error("fgr_eq_comb: entry reciprocal arrived before the previous entry was read");

  a_beat_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_read |-> !(rd_vld && rd_phase != LAST_PHASE))
  else $error("fgr_eq_comb: beat read before the previous beat used every phase");

  a_beat_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w1_vld && w1_phase == '0 |-> held_chain_r == w1_info.chain)
  else $error("fgr_eq_comb: beat read from the buffer is not the chain the mask gives");

  a_joint_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_vld |-> rd_k[K_W-1:K_W-2] != 2'b00)
  else $error("fgr_eq_comb: joint reciprocal below 2^32");

  a_shift_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dly_out.vld |-> fits_left(
      dly_out.r, w_shift
  ))
  else $error("fgr_eq_comb: W component does not fit after its left shift");
`endif

endmodule
