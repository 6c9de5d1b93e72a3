// Pair moments summed over the smoothing window of each pair and divided into its image ratio.
module fgr_est_smooth
  import fgr_pkg::*;
  import fgr_est_pkg::*;
#(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic        [      TONE_W-1:0] i_half_n,
    input  logic        [             2:0] i_smooth,
    input  logic        [  NUM_CHAINS-1:0] i_mask,
    input  logic                           i_burst_start,
    input  logic                           i_skip,
    input  logic                           i_pair_vld,
    input  logic        [     CHAIN_W-1:0] i_pair_chain,
    input  logic        [FFT_LOG2_MAX-2:0] i_pair_index,
    input  logic signed [    MOMENT_W-1:0] i_num_re,
    input  logic signed [    MOMENT_W-1:0] i_num_im,
    input  logic        [    MOMENT_W-1:0] i_den,
    input  logic                           i_end_vld,
    input  logic        [     CHAIN_W-1:0] i_end_chain,
    input  logic                           i_req_vld,
    input  logic                           i_req_pair,
    input  logic        [     CHAIN_W-1:0] i_req_chain,
    input  logic        [      TONE_W-1:0] i_req_k,
    output logic                           o_ready,
    output logic                           o_rho_vld,
    output fgr_cplx_t                      o_rho
);

  localparam int HALF = 2 ** (FFT_LOG2_MAX - 1);
  localparam int DEPTH = NUM_CHAINS * HALF;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int INDEX_W = (NUM_CHAINS > 1) ? $clog2(NUM_CHAINS) : 1;
  localparam int DIV_Q_W = 17;
  localparam int RECIP_LAT = 4;
  localparam int RECIP_SHIFT_W = $clog2(RATIO_W);

  typedef struct packed {
    logic signed [RATIO_W-1:0] num_re;
    logic signed [RATIO_W-1:0] num_im;
    logic [RATIO_W-1:0]        den;
  } sums_t;

  localparam int SUMS_W = $bits(sums_t);

  function automatic logic [ADDR_W-1:0] address(logic [CHAIN_W-1:0] chain, logic [TONE_W-1:0] pair);
    return ADDR_W'(32'(chain) * HALF + 32'(pair));
  endfunction

  function automatic sums_t add_sums(sums_t a, sums_t b);
    return '{num_re: a.num_re + b.num_re, num_im: a.num_im + b.num_im, den: a.den + b.den};
  endfunction

  // PREFIX PASS
  // After a chain's last moment the pass replaces each pair's moments by the sums over
  // pairs 1 to p, in place. Moment writes of the next chain keep port B, so the pass
  // holds its write and its next read in such a clock. A burst without image columns
  // (i_skip) uses no ratio, so it makes no pass and is ready after its last moment.
  logic  [NUM_CHAINS-1:0] pend_r;
  logic  [NUM_CHAINS-1:0] done_r;
  logic                   pass_r;
  logic  [   CHAIN_W-1:0] pass_chain_r;
  logic  [    TONE_W-1:0] pass_p_r;
  logic                   rd_back_r;  // a pass read returns this clock
  logic                   held_r;  // its sum waits for port B
  logic  [    ADDR_W-1:0] held_addr_r;
  logic  [    TONE_W-1:0] held_p_r;
  sums_t                  prefix_r;
  sums_t                  ram_a_rdata;
  sums_t                  ram_b_rdata;
  sums_t                  prefix_nxt;
  logic                   want_wr;
  logic                   pass_wr;
  logic                   pass_rd;
  logic                   pass_last;
  logic  [   INDEX_W-1:0] end_index;
  logic  [   INDEX_W-1:0] pass_index;

  assign end_index = INDEX_W'(i_end_chain);
  assign pass_index = INDEX_W'(pass_chain_r);
  assign prefix_nxt = add_sums(prefix_r, ram_a_rdata);
  assign want_wr = rd_back_r || held_r;
  assign pass_wr = want_wr && !i_pair_vld;
  assign pass_last = (held_p_r == i_half_n - 1'b1);
  assign pass_rd = pass_r && (pass_p_r < i_half_n) && (!want_wr || (pass_wr && !pass_last));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
      done_r <= '0;
      pass_r <= 1'b0;
      pass_chain_r <= '0;
      pass_p_r <= '0;
      rd_back_r <= 1'b0;
      held_r <= 1'b0;
      held_addr_r <= '0;
      held_p_r <= '0;
      prefix_r <= '0;
    end else if (i_burst_start) begin
      pend_r <= '0;
      done_r <= '0;
      pass_r <= 1'b0;
      rd_back_r <= 1'b0;
      held_r <= 1'b0;
    end else begin
      if (i_end_vld) begin
        pend_r[end_index] <= 1'b1;
      end

      rd_back_r <= pass_rd;
      if (pass_rd) begin
        held_addr_r <= address(pass_chain_r, pass_p_r);
        held_p_r <= pass_p_r;
        pass_p_r <= pass_p_r + 1'b1;
      end

      if (pass_wr) begin
        held_r   <= 1'b0;
        prefix_r <= prefix_nxt;
        if (pass_last) begin
          pass_r <= 1'b0;
          done_r[pass_index] <= 1'b1;
        end
      end else if (want_wr) begin
        held_r <= 1'b1;
      end

      // the lowest pending chain starts once the previous pass has ended
      if (!pass_r && !want_wr && !i_skip) begin
        for (int c = NUM_CHAINS - 1; c >= 0; c--) begin
          if (pend_r[c] && !done_r[c]) begin
            pass_r <= 1'b1;
            pass_chain_r <= CHAIN_W'(c);
            pass_p_r <= TONE_W'(1);
            prefix_r <= '0;
          end
        end
      end
    end
  end

  assign o_ready = i_skip ? ((pend_r & i_mask) == i_mask) : ((done_r & i_mask) == i_mask) && !pass_r;

  // WINDOW
  logic        [TONE_W-1:0] req_lo;
  logic        [TONE_W-1:0] req_hi;
  logic                     req_base;  // the window starts above pair 1
  logic signed [TONE_W+1:0] lo_wide;
  logic        [TONE_W+1:0] hi_wide;

  assign lo_wide = $signed({2'b00, i_req_k}) - $signed((TONE_W + 2)'(i_smooth));
  assign hi_wide = {2'b00, i_req_k} + (TONE_W + 2)'(i_smooth);
  assign req_lo = (lo_wide < 1) ? TONE_W'(1) : TONE_W'(lo_wide);
  assign req_hi = (hi_wide > (TONE_W + 2)'(i_half_n - 1'b1)) ? TONE_W'(i_half_n - 1'b1) :
      TONE_W'(hi_wide);
  assign req_base = i_req_pair && (req_lo > TONE_W'(1));

  // RAM PORTS
  logic               a_en;
  logic  [ADDR_W-1:0] a_addr;
  logic               b_en;
  logic               b_we;
  logic  [ADDR_W-1:0] b_addr;
  sums_t              b_wdata;
  sums_t              pair_word;

  assign pair_word = '{
          num_re: RATIO_W'(i_num_re),
          num_im: RATIO_W'(i_num_im),
          den: RATIO_W'(i_den)
      };

  always_comb begin
    a_en = 1'b0;
    a_addr = address(pass_chain_r, pass_p_r);
    b_en = 1'b0;
    b_we = 1'b0;
    b_addr = held_addr_r;
    b_wdata = prefix_nxt;
    if (i_req_vld && i_req_pair) begin
      a_en   = 1'b1;
      a_addr = address(i_req_chain, req_hi);
      b_en   = req_base;
      b_addr = address(i_req_chain, req_lo - 1'b1);
    end else begin
      a_en = pass_rd;
      if (i_pair_vld) begin
        b_en = 1'b1;
        b_we = 1'b1;
        b_addr = address(i_pair_chain, TONE_W'(i_pair_index));
        b_wdata = pair_word;
      end else if (pass_wr) begin
        b_en = 1'b1;
        b_we = 1'b1;
      end
    end
  end

  fgr_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(SUMS_W)
  ) u_sums (
      .i_clk    (i_clk),
      .i_a_en   (a_en),
      .i_a_we   (1'b0),
      .i_a_addr (a_addr),
      .i_a_wdata('0),
      .o_a_rdata(ram_a_rdata),
      .i_b_en   (b_en),
      .i_b_we   (b_we),
      .i_b_addr (b_addr),
      .i_b_wdata(b_wdata),
      .o_b_rdata(ram_b_rdata)
  );

  // RATIO
  logic                      s1_vld;
  logic                      s1_pair;
  logic                      s1_base;
  logic                      s2_vld;
  logic signed [RATIO_W-1:0] s2_num_re;
  logic signed [RATIO_W-1:0] s2_num_im;
  logic        [RATIO_W-1:0] s2_den;
  sums_t                     s1_low;

  assign s1_low = s1_base ? ram_b_rdata : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_vld <= 1'b0;
      s1_pair <= 1'b0;
      s1_base <= 1'b0;
      s2_vld <= 1'b0;
      s2_num_re <= '0;
      s2_num_im <= '0;
      s2_den <= '0;
    end else begin
      s1_vld <= i_req_vld;
      s1_pair <= i_req_vld && i_req_pair;
      s1_base <= req_base;
      s2_vld <= s1_vld;
      // DC and N/2 have no ratio
      s2_num_re <= s1_pair ? ram_a_rdata.num_re - s1_low.num_re : '0;
      s2_num_im <= s1_pair ? ram_a_rdata.num_im - s1_low.num_im : '0;
      s2_den <= s1_pair ? ram_a_rdata.den - s1_low.den : '0;
    end
  end

  function automatic logic signed [15:0] sat_ratio(logic signed [DIV_Q_W-1:0] value);
    if (value > 32767) begin
      return 16'sd32767;
    end else if (value < -32767) begin
      return -16'sd32767;
    end
    return 16'(value);
  endfunction

  // RECIPROCAL
  logic signed [    RECIP_LAT-1:0][RATIO_W-1:0] num_re_r;  // numerators wait for the reciprocal
  logic signed [    RECIP_LAT-1:0][RATIO_W-1:0] num_im_r;
  logic                                         recip_vld;
  logic        [             17:0]              recip_mant;
  logic        [RECIP_SHIFT_W-1:0]              recip_shift;
  logic                                         recip_zero_unused;
  logic                                         recip_tag_unused;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      num_re_r <= '0;
      num_im_r <= '0;
    end else begin
      num_re_r <= {num_re_r[RECIP_LAT-2:0], s2_num_re};
      num_im_r <= {num_im_r[RECIP_LAT-2:0], s2_num_im};
    end
  end

  fgr_recip #(
      .DEN_W  (RATIO_W),
      .TAG_W  (1),
      .SHIFT_W(RECIP_SHIFT_W)
  ) u_recip (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_vld    (s2_vld),
      .i_den    (s2_den),
      .i_den_min(RATIO_W'(1)),
      .i_tag    (1'b0),
      .o_vld    (recip_vld),
      .o_mant   (recip_mant),
      .o_shift  (recip_shift),
      .o_zero   (recip_zero_unused),
      .o_tag    (recip_tag_unused)
  );

  // QUOTIENTS
  logic                      re_vld;
  logic                      im_vld_unused;
  logic signed [DIV_Q_W-1:0] re_q;
  logic signed [DIV_Q_W-1:0] im_q;
  logic                      re_sat_unused;
  logic                      im_sat_unused;
  logic                      re_tag_unused;
  logic                      im_tag_unused;

  fgr_recip_mul #(
      .NUM_W  (RATIO_W),
      .Q_W    (DIV_Q_W),
      .FRAC   (15),
      .SHIFT_W(RECIP_SHIFT_W),
      .TAG_W  (1)
  ) u_mul_re (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_vld  (recip_vld),
      .i_num  (num_re_r[RECIP_LAT-1]),
      .i_mant (recip_mant),
      .i_shift(recip_shift),
      .i_tag  (1'b0),
      .o_vld  (re_vld),
      .o_q    (re_q),
      .o_sat  (re_sat_unused),
      .o_tag  (re_tag_unused)
  );

  fgr_recip_mul #(
      .NUM_W  (RATIO_W),
      .Q_W    (DIV_Q_W),
      .FRAC   (15),
      .SHIFT_W(RECIP_SHIFT_W),
      .TAG_W  (1)
  ) u_mul_im (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_vld  (recip_vld),
      .i_num  (num_im_r[RECIP_LAT-1]),
      .i_mant (recip_mant),
      .i_shift(recip_shift),
      .i_tag  (1'b0),
      .o_vld  (im_vld_unused),
      .o_q    (im_q),
      .o_sat  (im_sat_unused),
      .o_tag  (im_tag_unused)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rho_vld <= 1'b0;
      o_rho <= '0;
    end else begin
      o_rho_vld <= re_vld;
      o_rho <= '{re: sat_ratio(re_q), im: sat_ratio(im_q)};
    end
  end

  logic unused_ok;
  assign unused_ok = ^{
    im_vld_unused,
    re_sat_unused,
    im_sat_unused,
    re_tag_unused,
    im_tag_unused,
    recip_zero_unused,
    recip_tag_unused,
    lo_wide,
    hi_wide,
    i_end_chain
  };

  // ASSERTIONS
`ifndef SYNTHESIS
  a_stream_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_vld |-> (!i_pair_vld && !pass_r && !want_wr))
  else $error("fgr_est_smooth: stream read during the moments or a pass");

  a_pass_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pass_r && i_pair_vld) |-> (i_pair_chain != pass_chain_r))
  else $error("fgr_est_smooth: moment written into the chain being summed");
`endif

endmodule
