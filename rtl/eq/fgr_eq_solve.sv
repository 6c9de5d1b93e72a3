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
    output logic                            o_entry_done,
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
  // Four chains at N = 64 allow two clocks per beat, and only because the data pass may start
  // on the entries already solved. One chain allows four.
  localparam int BEAT_CLOCKS = (NUM_CHAINS > 1) ? 2 : 4;
  localparam int GRAM_LANES = 4 / BEAT_CLOCKS;
  localparam int PHASE_W = (BEAT_CLOCKS > 1) ? $clog2(BEAT_CLOCKS) : 1;
  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(BEAT_CLOCKS - 1);
  localparam int T_W = 34;
  localparam int TN_W = 18;
  localparam int R_W = 17;
  localparam int RE_W = 5;
  localparam int G_W = 41;
  localparam int TR_W = TN_W + R_W + 1;
  localparam int BEAT_W = 8 * COEF_W + ENTRY_W + CHAIN_W + 2;
  localparam int FIFO_DEPTH = 2 ** $clog2(ENTRIES * NUM_CHAINS / 2 + 64);  // backlog of a burst
  localparam int FIFO_AW = $clog2(FIFO_DEPTH);
  localparam int REC_W = 1 + ENTRY_W + 15 + 15 + 16 + 16 + 5;

  typedef logic signed [T_W-1:0] t_t;
  typedef logic signed [G_W-1:0] g_t;

  typedef struct packed {
    fgr_cplx_t          a11;
    fgr_cplx_t          a12;
    fgr_cplx_t          a21;
    fgr_cplx_t          a22;
    logic [ENTRY_W-1:0] entry;
    logic [CHAIN_W-1:0] chain;
    logic               last;
    logic               first;  // first beat of its entry
  } beat_t;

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
  logic     [NUM_CHAINS-1:0][ R_W-1:0] recip_r;
  logic     [NUM_CHAINS-1:0][RE_W-1:0] recip_e_r;
  logic     [NUM_CHAINS-1:0][    15:0] noise_r;
  logic                                noise_busy_r;
  logic     [     CHAIN_W:0]           noise_issue_r;
  logic     [     CHAIN_W:0]           noise_back_r;

  // BEAT INPUT
  logic                                e0_vld;
  fgr_est_t                            e0;
  logic                                e0_first;
  logic                                prev_vld_r;
  logic     [   ENTRY_W-1:0]           prev_entry_r;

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

  // BEAT BUFFER
  // Beats wait here for the Gram terms and again for the combiner. The Gram terms read in
  // phase 0 of the beat clock, and only once the noise reciprocals are known, and the combiner
  // reads in phase BEAT_CLOCKS/2, so the two never meet on the read port.
  logic  [FIFO_AW-1:0] fifo_wr_r;
  logic  [FIFO_AW-1:0] fifo_rd_r;
  logic  [FIFO_AW-1:0] gram_rd_r;
  logic  [  FIFO_AW:0] fifo_count_r;
  logic  [PHASE_W-1:0] phase_r;
  logic                comb_read;
  logic                gram_read;
  logic                pop_slot;
  beat_t               fifo_in;
  logic  [ BEAT_W-1:0] fifo_rdata;
  logic  [ BEAT_W-1:0] beats_unused;

  assign fifo_in = '{
          a11: e0.a11,
          a12: e0.a12,
          a21: e0.a21,
          a22: e0.a22,
          entry: e0.entry,
          chain: e0.chain,
          last: e0.last,
          first: e0_first
      };
  assign gram_read = (BEAT_CLOCKS > 1) && (phase_r == '0) && (gram_rd_r != fifo_wr_r) && !noise_busy_r;
  assign pop_slot = (BEAT_CLOCKS == 1) || (32'(phase_r) == BEAT_CLOCKS / 2);

  fgr_ram_2p #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(BEAT_W)
  ) u_beats (
      .i_clk    (i_clk),
      .i_a_en   (e0_vld),
      .i_a_we   (1'b1),
      .i_a_addr (fifo_wr_r),
      .i_a_wdata(fifo_in),
      .o_a_rdata(beats_unused),
      .i_b_en   (comb_read || gram_read),
      .i_b_we   (1'b0),
      .i_b_addr (comb_read ? fifo_rd_r : gram_rd_r),
      .i_b_wdata('0),
      .o_b_rdata(fifo_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_wr_r <= '0;
      fifo_rd_r <= '0;
      gram_rd_r <= '0;
      fifo_count_r <= '0;
      phase_r <= '0;
    end else begin
      fifo_wr_r <= fifo_wr_r + FIFO_AW'(e0_vld);
      fifo_rd_r <= fifo_rd_r + FIFO_AW'(comb_read);
      gram_rd_r <= gram_rd_r + FIFO_AW'(gram_read);
      fifo_count_r <= fifo_count_r + (FIFO_AW + 1)'(e0_vld) - (FIFO_AW + 1)'(comb_read);
      phase_r <= (phase_r == LAST_PHASE) ? '0 : phase_r + 1'b1;
    end
  end

  // GRAM SLOTS
  // Each beat takes BEAT_CLOCKS slots, and slot p forms Gram terms p*GRAM_LANES and up. The
  // beat is used from its hold register only, one clock after the read data arrives, because
  // the buffer's macro output is too late in the clock to feed a multiplier.
  logic                s0_vld;
  logic  [PHASE_W-1:0] s0_phase;
  beat_t               s0;
  beat_t               gram_held_r;
  logic                gram_got_r;
  logic  [PHASE_W-1:0] gram_phase_r;
  logic                held_vld_r;
  logic  [PHASE_W-1:0] held_phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gram_got_r   <= 1'b0;
      gram_phase_r <= '0;
      gram_held_r  <= '0;
      held_vld_r   <= 1'b0;
      held_phase_r <= '0;
    end else begin
      held_vld_r   <= gram_got_r;
      held_phase_r <= gram_phase_r;
      if (gram_read) begin
        gram_got_r   <= 1'b1;
        gram_phase_r <= '0;
      end else if (gram_got_r && gram_phase_r != LAST_PHASE) begin
        gram_phase_r <= gram_phase_r + 1'b1;
      end else begin
        gram_got_r <= 1'b0;
      end
      if (gram_got_r && gram_phase_r == '0) begin
        gram_held_r <= fifo_rdata;
      end
    end
  end

  always_comb begin
    if (BEAT_CLOCKS == 1) begin
      s0_vld   = e0_vld;
      s0_phase = '0;
      s0       = fifo_in;
    end else begin
      s0_vld   = held_vld_r;
      s0_phase = held_phase_r;
      s0       = gram_held_r;
    end
  end

  // GRAM TERMS
  // Term 0 is t11, 1 is t22, 2 and 3 are the real and imaginary parts of t12.
  typedef struct packed {
    logic signed [15:0] x3;
    logic signed [15:0] y3;
    logic signed [15:0] x2;
    logic signed [15:0] y2;
    logic signed [15:0] x1;
    logic signed [15:0] y1;
    logic signed [15:0] x0;
    logic signed [15:0] y0;
  } gram_ops_t;

  function automatic gram_ops_t gram_terms(int j, fgr_cplx_t a11, fgr_cplx_t a12, fgr_cplx_t a21,
                                           fgr_cplx_t a22);
    case (j)
      0:
      return
      '{
          x3: a11.re,
          y3: a11.re,
          x2: a11.im,
          y2: a11.im,
          x1: a21.re,
          y1: a21.re,
          x0: a21.im,
          y0: a21.im
      }
      ;
      1:
      return
      '{
          x3: a12.re,
          y3: a12.re,
          x2: a12.im,
          y2: a12.im,
          x1: a22.re,
          y1: a22.re,
          x0: a22.im,
          y0: a22.im
      }
      ;
      2:
      return
      '{
          x3: a11.re,
          y3: a12.re,
          x2: a11.im,
          y2: a12.im,
          x1: a21.re,
          y1: a22.re,
          x0: a21.im,
          y0: a22.im
      }
      ;
      default:
      return
      '{
          x3: a11.re,
          y3: a12.im,
          x2: a11.im,
          y2: a12.re,
          x1: a21.re,
          y1: a22.im,
          x0: a21.im,
          y0: a22.re
      }
      ;
    endcase
  endfunction

  logic                      p1_vld;
  logic                      p1_first;
  logic                      p1_end;
  logic                      p1_last;
  logic        [PHASE_W-1:0] p1_phase;
  logic        [ENTRY_W-1:0] p1_entry;
  logic        [    R_W-1:0] p1_recip;
  logic        [   RE_W-1:0] p1_re;
  gram_ops_t                 gram_ops [GRAM_LANES];
  logic signed [       31:0] gp3      [GRAM_LANES];
  logic signed [       31:0] gp2      [GRAM_LANES];
  logic signed [       31:0] gp1      [GRAM_LANES];
  logic signed [       31:0] gp0      [GRAM_LANES];
  logic                      gram_sub [GRAM_LANES];

  always_comb begin
    for (int lane = 0; lane < GRAM_LANES; lane++) begin
      gram_ops[lane] =
          gram_terms(32'(s0_phase) * GRAM_LANES + lane, s0.a11, s0.a12, s0.a21, s0.a22);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_vld <= 1'b0;
      p1_first <= 1'b0;
      p1_end <= 1'b0;
      p1_last <= 1'b0;
      p1_phase <= '0;
      p1_entry <= '0;
      p1_recip <= '0;
      p1_re <= '0;
      for (int lane = 0; lane < GRAM_LANES; lane++) begin
        gram_sub[lane] <= 1'b0;
        gp3[lane] <= '0;
        gp2[lane] <= '0;
        gp1[lane] <= '0;
        gp0[lane] <= '0;
      end
    end else begin
      p1_vld <= s0_vld;
      p1_first <= s0.first;
      p1_end <= (s0.chain == last_chain);
      p1_last <= s0.last;
      p1_phase <= s0_phase;
      p1_entry <= s0.entry;
      p1_recip <= recip_r[s0.chain];
      p1_re <= recip_e_r[s0.chain];
      for (int lane = 0; lane < GRAM_LANES; lane++) begin
        gram_sub[lane] <= (32'(s0_phase) * GRAM_LANES + lane == 3);
        gp3[lane] <= gram_ops[lane].x3 * gram_ops[lane].y3;
        gp2[lane] <= gram_ops[lane].x2 * gram_ops[lane].y2;
        gp1[lane] <= gram_ops[lane].x1 * gram_ops[lane].y1;
        gp0[lane] <= gram_ops[lane].x0 * gram_ops[lane].y0;
      end
    end
  end

  // GRAM SUMS
  logic                      p2_vld;
  logic                      p2_first;
  logic                      p2_end;
  logic                      p2_last;
  logic        [PHASE_W-1:0] p2_phase;
  logic        [ENTRY_W-1:0] p2_entry;
  logic        [    R_W-1:0] p2_recip;
  logic        [   RE_W-1:0] p2_re;
  t_t                        p2_t     [GRAM_LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_vld   <= 1'b0;
      p2_first <= 1'b0;
      p2_end   <= 1'b0;
      p2_last  <= 1'b0;
      p2_phase <= '0;
      p2_entry <= '0;
      p2_recip <= '0;
      p2_re    <= '0;
      for (int lane = 0; lane < GRAM_LANES; lane++) begin
        p2_t[lane] <= '0;
      end
    end else begin
      p2_vld   <= p1_vld;
      p2_first <= p1_first;
      p2_end   <= p1_end;
      p2_last  <= p1_last;
      p2_phase <= p1_phase;
      p2_entry <= p1_entry;
      p2_recip <= p1_recip;
      p2_re    <= p1_re;
      for (int lane = 0; lane < GRAM_LANES; lane++) begin
        if (gram_sub[lane]) begin
          p2_t[lane] <= T_W'(gp3[lane]) - T_W'(gp2[lane]) + T_W'(gp1[lane]) - T_W'(gp0[lane]);
        end else begin
          p2_t[lane] <= T_W'(gp3[lane]) + T_W'(gp2[lane]) + T_W'(gp1[lane]) + T_W'(gp0[lane]);
        end
      end
    end
  end

  // CUT TO 18 BITS
  function automatic logic [5:0] bitlen_t(t_t value);
    logic [T_W-1:0] mag;
    logic [5:0] n;
    mag = value[T_W-1] ? ~value : value;
    n   = '0;
    for (int i = 0; i < T_W; i++) begin
      if (mag[i]) begin
        n = 6'(i + 1);
      end
    end
    return n;
  endfunction

  logic                      e1_vld;
  logic                      e1_first;
  logic                      e1_end;
  logic                      e1_last;
  logic        [PHASE_W-1:0] e1_phase;
  logic        [ENTRY_W-1:0] e1_entry;
  logic        [    R_W-1:0] e1_recip;
  logic signed [   TN_W-1:0] e1_tn    [GRAM_LANES];
  logic signed [        6:0] e1_k     [GRAM_LANES];
  logic        [        5:0] t_cut    [GRAM_LANES];

  always_comb begin
    for (int lane = 0; lane < GRAM_LANES; lane++) begin
      t_cut[lane] = (bitlen_t(p2_t[lane]) > 6'd17) ? bitlen_t(p2_t[lane]) - 6'd17 : 6'd0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e1_vld   <= 1'b0;
      e1_first <= 1'b0;
      e1_end   <= 1'b0;
      e1_last  <= 1'b0;
      e1_phase <= '0;
      e1_entry <= '0;
      e1_recip <= '0;
      for (int lane = 0; lane < GRAM_LANES; lane++) begin
        e1_tn[lane] <= '0;
        e1_k[lane]  <= '0;
      end
    end else begin
      e1_vld   <= p2_vld;
      e1_first <= p2_first;
      e1_end   <= p2_end;
      e1_last  <= p2_last;
      e1_phase <= p2_phase;
      e1_entry <= p2_entry;
      e1_recip <= p2_recip;
      for (int lane = 0; lane < GRAM_LANES; lane++) begin
        e1_tn[lane] <= TN_W'(p2_t[lane] >>> t_cut[lane]);
        e1_k[lane]  <= 7'sd13 + 7'(p2_re) - 7'(t_cut[lane]);
      end
    end
  end

  // NOISE WEIGHTING
  logic                      e2_vld;
  logic                      e2_first;
  logic                      e2_end;
  logic                      e2_last;
  logic        [PHASE_W-1:0] e2_phase;
  logic        [ENTRY_W-1:0] e2_entry;
  logic signed [   TR_W-1:0] e2_p     [GRAM_LANES];
  logic signed [        6:0] e2_k     [GRAM_LANES];
  g_t                        e2_c     [GRAM_LANES];
  logic signed [      R_W:0] recip_s;

  assign recip_s = signed'({1'b0, e1_recip});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e2_vld   <= 1'b0;
      e2_first <= 1'b0;
      e2_end   <= 1'b0;
      e2_last  <= 1'b0;
      e2_phase <= '0;
      e2_entry <= '0;
      for (int lane = 0; lane < GRAM_LANES; lane++) begin
        e2_p[lane] <= '0;
        e2_k[lane] <= '0;
      end
    end else begin
      e2_vld   <= e1_vld;
      e2_first <= e1_first;
      e2_end   <= e1_end;
      e2_last  <= e1_last;
      e2_phase <= e1_phase;
      e2_entry <= e1_entry;
      for (int lane = 0; lane < GRAM_LANES; lane++) begin
        e2_p[lane] <= e1_tn[lane] * recip_s;
        e2_k[lane] <= e1_k[lane];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < GRAM_LANES; lane++) begin
      if (e2_k[lane] < 0) begin
        e2_c[lane] = G_W'(e2_p[lane]) <<< (-e2_k[lane]);
      end else begin
        e2_c[lane] = G_W'(e2_p[lane] >>> e2_k[lane]);
      end
    end
  end

  // WEIGHT SHIFT
  logic                      term_vld;
  logic                      term_first;
  logic                      term_end;
  logic                      term_last;
  logic        [PHASE_W-1:0] term_phase;
  logic        [ENTRY_W-1:0] term_entry;
  g_t                        term_g   [GRAM_LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      term_vld   <= 1'b0;
      term_first <= 1'b0;
      term_end   <= 1'b0;
      term_last  <= 1'b0;
      term_phase <= '0;
      term_entry <= '0;
      for (int lane = 0; lane < GRAM_LANES; lane++) begin
        term_g[lane] <= '0;
      end
    end else begin
      term_vld   <= e2_vld;
      term_first <= e2_first;
      term_end   <= e2_end;
      term_last  <= e2_last;
      term_phase <= e2_phase;
      term_entry <= e2_entry;
      for (int lane = 0; lane < GRAM_LANES; lane++) begin
        term_g[lane] <= e2_c[lane];
      end
    end
  end

  // CHAIN SUM
  g_t acc_r[4];
  logic term_done;

  assign term_done = term_vld && term_end && (term_phase == LAST_PHASE);

  logic               e3_vld;
  logic               e3_last;
  logic [ENTRY_W-1:0] e3_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int j = 0; j < 4; j++) begin
        acc_r[j] <= '0;
      end
      e3_vld   <= 1'b0;
      e3_last  <= 1'b0;
      e3_entry <= '0;
    end else begin
      if (term_vld) begin
        for (int lane = 0; lane < GRAM_LANES; lane++) begin
          for (int j = 0; j < 4; j++) begin
            if (j == 32'(term_phase) * GRAM_LANES + lane) begin
              acc_r[j] <= (term_first ? ((j < 2) ? G_W'(256) : '0) : acc_r[j]) + term_g[lane];
            end
          end
        end
      end
      e3_vld   <= term_done;
      e3_last  <= term_last;
      e3_entry <= term_entry;
    end
  end

  // INVERSE
  logic               noise_req;
  logic               recip_vld;
  logic [CHAIN_W-1:0] recip_chain;
  logic [    R_W-1:0] recip;
  logic [   RE_W-1:0] recip_e;
  logic               inv_solve;
  logic [  REC_W-1:0] inv_out_rec;
  logic [    R_W-1:0] inv_q;
  logic [   RE_W-1:0] inv_qe;
  logic               scale_last;

  assign noise_req = noise_busy_r && 32'(noise_issue_r) < NUM_CHAINS;

  fgr_eq_inv #(
      .ENTRIES(ENTRIES),
      .REC_W  (REC_W)
  ) u_inv (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_vld        (e3_vld),
      .i_last       (e3_last),
      .i_entry      (e3_entry),
      .i_g11        (acc_r[0]),
      .i_g22        (acc_r[1]),
      .i_g12_re     (acc_r[2]),
      .i_g12_im     (acc_r[3]),
      .i_noise_req  (noise_req),
      .i_noise_chain(noise_issue_r[CHAIN_W-1:0]),
      .i_noise      (noise_r[noise_issue_r[CHAIN_W-1:0]]),
      .o_recip_vld  (recip_vld),
      .o_recip_chain(recip_chain),
      .o_recip      (recip),
      .o_recip_shift(recip_e),
      .o_inv_vld    (inv_solve),
      .o_inv_rec    (inv_out_rec),
      .o_inv_q      (inv_q),
      .o_inv_shift  (inv_qe),
      .o_scale_we   (o_scale_we),
      .o_scale_addr (o_scale_addr),
      .o_scale_wdata(o_scale_wdata),
      .o_scale_last (scale_last)
  );

  // COMBINER
  logic  w_last;
  beat_t read_beat;

  assign read_beat = fifo_rdata;

  fgr_eq_comb #(
      .NUM_CHAINS (NUM_CHAINS),
      .ENTRIES    (ENTRIES),
      .BEAT_CLOCKS(BEAT_CLOCKS),
      .REC_W      (REC_W)
  ) u_comb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_mask       (i_mask),
      .i_chain_count(chain_count),
      .i_last_chain (last_chain),
      .i_recip      (recip_r),
      .i_recip_shift(recip_e_r),
      .i_inv_vld    (inv_solve),
      .i_inv_rec    (inv_out_rec),
      .i_inv_q      (inv_q),
      .i_inv_shift  (inv_qe),
      .i_pop_slot   (pop_slot),
      .o_read       (comb_read),
      .i_a11        (read_beat.a11),
      .i_a12        (read_beat.a12),
      .i_a21        (read_beat.a21),
      .i_a22        (read_beat.a22),
      .i_chain      (read_beat.chain),
      .o_w_we       (o_w_we),
      .o_w_addr     (o_w_addr),
      .o_w_wdata    (o_w_wdata),
      .o_w_last     (w_last),
      .o_w_entry    (o_entry_done),
      .o_sh_we      (o_sh_we),
      .o_sh_addr    (o_sh_addr),
      .o_sh_wdata   (o_sh_wdata)
  );

  // SOLVE STATE
  logic solve_r;
  logic w_done_r;
  logic sc_done_r;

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
      recip_e_r <= '0;
    end else begin
      o_done <= 1'b0;
      if (i_est_vld && !solve_r) begin
        solve_r   <= 1'b1;
        w_done_r  <= 1'b0;
        sc_done_r <= 1'b0;
      end
      if (w_last) begin
        w_done_r <= 1'b1;
      end
      if (o_scale_we && scale_last) begin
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
        if (recip_vld) begin
          recip_r[recip_chain] <= recip;
          recip_e_r[recip_chain] <= recip_e;
          noise_back_r <= noise_back_r + 1'b1;
          if (32'(noise_back_r) == NUM_CHAINS - 1) begin
            noise_busy_r <= 1'b0;
          end
        end
      end
    end
  end

  assign o_busy = solve_r || i_est_vld;

  logic unused_ok;
  assign unused_ok = ^{read_beat.entry, read_beat.last, read_beat.first, beats_unused, e0.slot};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_fifo_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fifo_count_r <= (FIFO_AW + 1)'(FIFO_DEPTH))
  else $error("fgr_eq_solve: beat buffer overflow");

  a_fifo_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) comb_read |-> fifo_count_r != '0)
  else $error("fgr_eq_solve: beat buffer underflow");

  a_read_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(comb_read && gram_read))
  else $error("fgr_eq_solve: Gram read and combiner read in one clock");

  a_noise_before_gram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p1_vld |-> !noise_busy_r)
  else $error("fgr_eq_solve: Gram term weighted before its noise reciprocal is known");
`endif

endmodule
