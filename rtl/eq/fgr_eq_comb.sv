// Combiner of the solve, from an entry's inverse and its buffered beats to W and shift words.
module fgr_eq_comb
  import fgr_pkg::*;
#(
    parameter  int NUM_CHAINS  = 4,
    parameter  int ENTRIES     = 257,
    parameter  int BEAT_CLOCKS = 1,
    parameter  int REC_W       = 64,
    localparam int W_AW        = $clog2(ENTRIES * NUM_CHAINS),
    localparam int E_AW        = $clog2(ENTRIES),
    localparam int R_W         = 27
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic     [   CHAIN_W:0]             i_chain_count,
    input  logic     [ CHAIN_W-1:0]             i_last_chain,
    input  logic     [NUM_CHAINS-1:0][R_W-1:0]  i_recip,
    input  logic                                i_inv_vld,
    input  logic     [     REC_W-1:0]           i_inv_rec,
    input  logic     [          15:0]           i_inv_q,
    input  logic                                i_pop_slot,
    output logic                                o_pop,
    input  fgr_cplx_t                           i_a11,
    input  fgr_cplx_t                           i_a12,
    input  fgr_cplx_t                           i_a21,
    input  fgr_cplx_t                           i_a22,
    input  logic     [ CHAIN_W-1:0]             i_chain,
    output logic                                o_w_we,
    output logic     [      W_AW-1:0]           o_w_addr,
    output logic     [4*2*COEF_W-1:0]           o_w_wdata,
    output logic                                o_w_last,
    output logic                                o_w_entry,
    output logic                                o_sh_we,
    output logic     [      E_AW-1:0]           o_sh_addr,
    output logic     [           5:0]           o_sh_wdata
);

  // FORMATS
  localparam int M_W = 34;
  localparam int WR_W = 62;
  localparam int LANES = 8 / BEAT_CLOCKS;
  localparam int PHASE_W = (BEAT_CLOCKS > 1) ? $clog2(BEAT_CLOCKS) : 1;
  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(BEAT_CLOCKS - 1);
  localparam int DLY_DEPTH = (NUM_CHAINS - 1) * BEAT_CLOCKS + 1;

  typedef logic signed [M_W-1:0] m_t;
  typedef logic signed [WR_W-1:0] wr_t;

  typedef struct packed {
    logic               last;
    logic [ENTRY_W-1:0] entry;
    logic [14:0]        g11;
    logic [14:0]        g22;
    logic signed [15:0] g12_re;
    logic signed [15:0] g12_im;
    logic [4:0]         l;
    logic [4:0]         s;
  } rec_t;

  // HELPERS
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

  // rnd(R, n) is formed as ((R >>> (n - 1)) + 1) >>> 1, which is the same value for n >= 1 and
  // needs an 18-bit adder in place of a full-width one after the shift. n stays below 48.
  function automatic logic signed [15:0] round_w(wr_t value, logic [5:0] n);
    wr_t                half;
    logic signed [16:0] near;
    if (n == '0) begin
      if (value > 32767) begin
        return 16'sd32767;
      end else if (value < -32768) begin
        return -16'sd32768;
      end
      return 16'(value);
    end
    half = value >>> (n - 6'd1);
    if (half >= 65535) begin
      return 16'sd32767;
    end else if (half < -65537) begin
      return -16'sd32768;
    end
    near = 17'(half) + 17'sd1;
    return 16'(near >>> 1);
  endfunction

  // ENTRY START
  rec_t                 cur_r;
  logic [       15:0]   cur_q_r;
  logic [  CHAIN_W:0]   pop_left_r;

  assign o_pop = (pop_left_r != '0) && i_pop_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_r <= '0;
      cur_q_r <= '0;
      pop_left_r <= '0;
    end else begin
      if (i_inv_vld) begin
        cur_r <= i_inv_rec;
        cur_q_r <= i_inv_q;
        pop_left_r <= i_chain_count;
      end else if (o_pop) begin
        pop_left_r <= pop_left_r - 1'b1;
      end
    end
  end

  // BEAT READ
  logic                 rd_vld;
  logic                 rd_first;
  rec_t                 rd_rec;
  logic [         15:0] rd_q;
  logic [  PHASE_W-1:0] rd_phase;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_vld <= 1'b0;
      rd_first <= 1'b0;
      rd_rec <= '0;
      rd_q <= '0;
      rd_phase <= '0;
    end else begin
      if (o_pop) begin
        rd_vld   <= 1'b1;
        rd_first <= (pop_left_r == i_chain_count);
        rd_phase <= '0;
        rd_rec   <= cur_r;
        rd_q     <= cur_q_r;
      end else if (rd_vld && rd_phase != LAST_PHASE) begin
        rd_phase <= rd_phase + 1'b1;
      end else begin
        rd_vld <= 1'b0;
      end
    end
  end

  // BEAT HOLD
  // The buffer's read data is taken into the hold register in the clock after the pop, and
  // every phase works from the register. The macro output is too late in the clock to feed a
  // multiplier, and the read port serves the Gram reads between pops.
  typedef struct packed {
    logic signed [16:0] a;
    logic signed [16:0] d;
    logic signed [16:0] r;
    logic signed [16:0] i;
    logic signed [16:0] neg_a;
    logic signed [16:0] neg_d;
    logic signed [16:0] neg_r;
    logic signed [16:0] neg_i;
  } adj_g_t;

  logic                 w1_vld;
  logic                 w1_first;
  rec_t                 w1_rec;
  logic [         15:0] w1_q;
  logic [  PHASE_W-1:0] w1_phase;
  adj_g_t               w1_g;
  fgr_cplx_t [3:0]      held_r;
  logic [  CHAIN_W-1:0] held_chain_r;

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
      w1_first <= 1'b0;
      w1_rec <= '0;
      w1_q <= '0;
      w1_phase <= '0;
      w1_g <= '0;
    end else begin
      w1_vld <= rd_vld;
      w1_first <= rd_first;
      w1_rec <= rd_rec;
      w1_q <= rd_q;
      w1_phase <= rd_phase;
      w1_g.a <= signed'({2'b00, rd_rec.g11});
      w1_g.d <= signed'({2'b00, rd_rec.g22});
      w1_g.r <= 17'(rd_rec.g12_re);
      w1_g.i <= 17'(rd_rec.g12_im);
      w1_g.neg_a <= -signed'({2'b00, rd_rec.g11});
      w1_g.neg_d <= -signed'({2'b00, rd_rec.g22});
      w1_g.neg_r <= -17'(rd_rec.g12_re);
      w1_g.neg_i <= -17'(rd_rec.g12_im);
    end
  end

  // ADJOINT PRODUCTS
  // Component c of the beat is M = x0*y0 + x1*y1 + x2*y2, with the signs of adj(G') folded
  // into the G' operands. Components 7 to 0 are W11, W12, W21 and W22, real before imaginary.
  typedef struct packed {
    logic signed [16:0] x2;
    logic signed [16:0] x1;
    logic signed [16:0] x0;
    logic signed [15:0] y2;
    logic signed [15:0] y1;
    logic signed [15:0] y0;
  } adj_t;

  function automatic adj_t adj_terms(int c, fgr_cplx_t [3:0] a, adj_g_t g);
    fgr_cplx_t x;
    fgr_cplx_t y;
    // rows of W11 and W21 read a11 and a12, rows of W12 and W22 read a21 and a22
    x = (c == 7 || c == 6 || c == 3 || c == 2) ? a[3] : a[1];
    y = (c == 7 || c == 6 || c == 3 || c == 2) ? a[2] : a[0];
    case (c)
      7, 5: return '{x2: g.d, x1: g.neg_r, x0: g.neg_i, y2: x.re, y1: y.re, y0: y.im};
      6, 4: return '{x2: g.neg_d, x1: g.neg_i, x0: g.r, y2: x.im, y1: y.re, y0: y.im};
      3, 1: return '{x2: g.neg_r, x1: g.i, x0: g.a, y2: x.re, y1: x.im, y0: y.re};
      default: return '{x2: g.r, x1: g.i, x0: g.neg_a, y2: x.im, y1: x.re, y0: y.im};
    endcase
  endfunction

  logic                      w2_vld;
  logic                      w2_first;
  logic                      w2_end;
  rec_t                      w2_rec;
  logic        [       15:0] w2_q;
  logic        [CHAIN_W-1:0] w2_chain;
  logic        [PHASE_W-1:0] w2_phase;
  adj_t                      terms     [LANES];
  logic signed [       32:0] prod2     [LANES];
  logic signed [       32:0] prod1     [LANES];
  logic signed [       32:0] prod0     [LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      terms[lane] = adj_terms(7 - (32'(w1_phase) * LANES + lane), held_r, w1_g);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w2_vld <= 1'b0;
      w2_first <= 1'b0;
      w2_end <= 1'b0;
      w2_rec <= '0;
      w2_q <= '0;
      w2_chain <= '0;
      w2_phase <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        prod2[lane] <= '0;
        prod1[lane] <= '0;
        prod0[lane] <= '0;
      end
    end else begin
      w2_vld   <= w1_vld;
      w2_first <= w1_first;
      w2_end   <= (held_chain_r == i_last_chain);
      w2_rec   <= w1_rec;
      w2_q     <= w1_q;
      w2_chain <= held_chain_r;
      w2_phase <= w1_phase;
      for (int lane = 0; lane < LANES; lane++) begin
        prod2[lane] <= terms[lane].x2 * terms[lane].y2;
        prod1[lane] <= terms[lane].x1 * terms[lane].y1;
        prod0[lane] <= terms[lane].x0 * terms[lane].y0;
      end
    end
  end

  // ADJOINT SUMS
  logic                      w3_vld;
  logic                      w3_first;
  logic                      w3_end;
  rec_t                      w3_rec;
  logic        [       15:0] w3_q;
  logic        [CHAIN_W-1:0] w3_chain;
  logic        [PHASE_W-1:0] w3_phase;
  m_t                        w3_m      [LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w3_vld <= 1'b0;
      w3_first <= 1'b0;
      w3_end <= 1'b0;
      w3_rec <= '0;
      w3_q <= '0;
      w3_chain <= '0;
      w3_phase <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        w3_m[lane] <= '0;
      end
    end else begin
      w3_vld   <= w2_vld;
      w3_first <= w2_first;
      w3_end   <= w2_end;
      w3_rec   <= w2_rec;
      w3_q     <= w2_q;
      w3_chain <= w2_chain;
      w3_phase <= w2_phase;
      for (int lane = 0; lane < LANES; lane++) begin
        w3_m[lane] <= M_W'(prod2[lane]) + M_W'(prod1[lane]) + M_W'(prod0[lane]);
      end
    end
  end

  // RECIPROCAL OF THE DETERMINANT
  localparam int MQ_W = M_W + 17;

  logic                        w4_vld;
  logic                        w4_first;
  logic                        w4_end;
  rec_t                        w4_rec;
  logic [  CHAIN_W-1:0]        w4_chain;
  logic [  PHASE_W-1:0]        w4_phase;
  logic [      R_W-1:0]        w4_recip;
  m_t                          w4_p         [LANES];
  logic signed [MQ_W-1:0]      mq           [LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      mq[lane] = MQ_W'(w3_m[lane]) * MQ_W'(signed'({1'b0, w3_q}));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w4_vld <= 1'b0;
      w4_first <= 1'b0;
      w4_end <= 1'b0;
      w4_rec <= '0;
      w4_chain <= '0;
      w4_phase <= '0;
      w4_recip <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        w4_p[lane] <= '0;
      end
    end else begin
      w4_vld   <= w3_vld;
      w4_first <= w3_first;
      w4_end   <= w3_end;
      w4_rec   <= w3_rec;
      w4_chain <= w3_chain;
      w4_phase <= w3_phase;
      w4_recip <= i_recip[w3_chain];
      for (int lane = 0; lane < LANES; lane++) begin
        w4_p[lane] <= M_W'(mq[lane] >>> 16);
      end
    end
  end

  // NOISE RECIPROCAL PRODUCT
  logic                        w5_vld;
  logic                        w5_first;
  logic                        w5_end;
  rec_t                        w5_rec;
  logic [  CHAIN_W-1:0]        w5_chain;
  logic [  PHASE_W-1:0]        w5_phase;
  wr_t                         w5_r         [LANES];
  logic signed [     R_W:0]    recip_s;

  assign recip_s = signed'({1'b0, w4_recip});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w5_vld <= 1'b0;
      w5_first <= 1'b0;
      w5_end <= 1'b0;
      w5_rec <= '0;
      w5_chain <= '0;
      w5_phase <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        w5_r[lane] <= '0;
      end
    end else begin
      w5_vld   <= w4_vld;
      w5_first <= w4_first;
      w5_end   <= w4_end;
      w5_rec   <= w4_rec;
      w5_chain <= w4_chain;
      w5_phase <= w4_phase;
      for (int lane = 0; lane < LANES; lane++) begin
        w5_r[lane] <= WR_W'(w4_p[lane]) * WR_W'(recip_s);
      end
    end
  end

  // ENTRY EXPONENT
  logic       beat_done;
  logic       entry_start;
  logic [5:0] slot_bits;
  logic [5:0] run_bits;
  logic [5:0] max_r;
  logic [5:0] nsh_r;

  assign beat_done   = w5_vld && (w5_phase == LAST_PHASE);
  assign entry_start = w5_first && (w5_phase == '0);

  always_comb begin
    slot_bits = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (bitlen_s(w5_r[lane]) > slot_bits) begin
        slot_bits = bitlen_s(w5_r[lane]);
      end
    end
    run_bits = (entry_start || slot_bits > max_r) ? slot_bits : max_r;
  end

  logic [6:0] sh_full;
  logic [5:0] nsh_nxt;

  assign nsh_nxt = (run_bits > 6'd15) ? run_bits - 6'd15 : 6'd0;
  assign sh_full = 7'd37 + 7'(w5_rec.s) - 7'(w5_rec.l) - 7'(nsh_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      max_r <= '0;
      nsh_r <= '0;
      o_sh_we <= 1'b0;
      o_sh_addr <= '0;
      o_sh_wdata <= '0;
    end else begin
      o_sh_we <= 1'b0;
      if (w5_vld) begin
        max_r <= run_bits;
      end
      if (beat_done && w5_end) begin
        nsh_r <= nsh_nxt;
        o_sh_we <= 1'b1;
        o_sh_addr <= E_AW'(w5_rec.entry);
        o_sh_wdata <= sh_full[6] ? 6'd0 : sh_full[5:0];
      end
    end
  end

  // BEAT ASSEMBLY
  wr_t [7:0] parts_r;
  wr_t [7:0] beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parts_r <= '0;
    end else if (w5_vld) begin
      for (int lane = 0; lane < LANES; lane++) begin
        parts_r[7-(32'(w5_phase)*LANES+lane)] <= w5_r[lane];
      end
    end
  end

  always_comb begin
    beat_r = parts_r;
    for (int lane = 0; lane < LANES; lane++) begin
      beat_r[7-((BEAT_CLOCKS-1)*LANES+lane)] = w5_r[lane];
    end
  end

  // NORMALIZATION DELAY
  // A beat waits until its entry's exponent is known. Beats of an entry leave BEAT_CLOCKS
  // apart, so the tap for C chains is (C - 1) * BEAT_CLOCKS.
  typedef struct packed {
    logic               vld;
    logic               last;
    logic               entry_end;
    logic [ENTRY_W-1:0] entry;
    logic [CHAIN_W-1:0] chain;
    wr_t [7:0]          r;
  } dly_t;

  dly_t [DLY_DEPTH-1:0] dly_r;
  dly_t                 dly_out;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dly_r <= '0;
    end else begin
      dly_r[0] <= '{
          vld: beat_done,
          last: w5_rec.last && w5_end,
          entry_end: w5_end,
          entry: w5_rec.entry,
          chain: w5_chain,
          r: beat_r
      };
      for (int i = 1; i < DLY_DEPTH; i++) begin
        dly_r[i] <= dly_r[i-1];
      end
    end
  end

  assign dly_out = dly_r[(32'(i_chain_count)-1)*BEAT_CLOCKS];

  // W WRITE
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
        o_w_wdata[i*COEF_W+:COEF_W] <= round_w(dly_out.r[i], nsh_r);
      end
      o_w_last <= dly_out.vld && dly_out.last;
      o_w_entry <= dly_out.vld && dly_out.entry_end;
    end
  end

  logic unused_ok;
  assign unused_ok = ^{w5_rec};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_entry_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_inv_vld |-> (pop_left_r <= 1))
  else $error("fgr_eq_comb: entry reciprocal arrived before the previous entry was read");

  a_beat_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pop |-> !(rd_vld && rd_phase != LAST_PHASE))
  else $error("fgr_eq_comb: beat popped before the previous beat used every phase");
`endif

endmodule
