// Empty-bin test of the short training sequence for the CFO ambiguity at 625 kHz.
module fgr_cfo_bins
  import fgr_pkg::*;
#(
    parameter int NUM_CHAINS = 4
) (
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  logic    i_cs_vld,
    input  fgr_cs_t i_cs,
    output logic    o_pos,     // latest block says +625 kHz
    output logic    o_neg      // latest block says -625 kHz
);

  // SIZES
  localparam int TWID_W = 10;
  localparam int PROD_W = SAMPLE_W + TWID_W;
  localparam int BIN_W = 21;  // 16 terms of at most 46,336 in magnitude
  localparam int BIN_SHIFT = 6;
  localparam int Y_W = BIN_W - BIN_SHIFT;
  localparam int ENERGY_W = 2 * SAMPLE_W + 4;
  localparam int NUM_BINS = 4;  // Y0, Y15, Y6, Y9
  localparam int LEVELS = 9;  // 256, 251, 237, 213, 181, 142, 98, 50, 0
  localparam logic signed [SAMPLE_W-1:0] ZERO_SAMPLE = '0;

  typedef logic signed [BIN_W-1:0] bin_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  // A twiddle is a sign and the index of its magnitude in the first quadrant.
  typedef struct packed {
    logic       neg;
    logic [3:0] level;
  } twid_t;

  // cos(2 pi m / 32) scaled by 256, rounded
  function automatic twid_t cos32(logic [4:0] m);
    twid_t q;
    if (m <= 5'd8) q.level = 4'(m);
    else if (m <= 5'd16) q.level = 4'(5'd16 - m);
    else if (m <= 5'd24) q.level = 4'(m - 5'd16);
    else q.level = 4'(6'd32 - 6'(m));
    q.neg = m > 5'd8 && m < 5'd24;
    return q;
  endfunction

  function automatic twid_t sin32(logic [4:0] m);
    return cos32(m - 5'd8);
  endfunction

  // The table holds eight non-zero magnitudes, so a product is a selected sum of
  // shifted operands. The chain below needs 13 adders per operand.
  function automatic prod_t [LEVELS-1:0] multiples(logic signed [SAMPLE_W-1:0] sample);
    prod_t s;
    prod_t x3;
    prod_t x5;
    prod_t x7;
    prod_t [LEVELS-1:0] level;
    s        = PROD_W'(sample);
    x3       = (s <<< 1) + s;
    x5       = (s <<< 2) + s;
    x7       = (s <<< 3) - s;
    level[0] = s <<< 8;
    level[1] = (s <<< 8) - x5;
    level[2] = (s <<< 8) - ((s <<< 4) + x3);
    level[3] = (s <<< 8) - ((x5 <<< 3) + x3);
    level[4] = (s <<< 7) + ((x3 <<< 4) + x5);
    level[5] = ((s <<< 6) + x7) <<< 1;
    level[6] = ((x3 <<< 4) + s) <<< 1;
    level[7] = ((x5 <<< 2) + x5) <<< 1;
    level[8] = '0;
    return level;
  endfunction

  function automatic prod_t times(prod_t [LEVELS-1:0] level, twid_t w);
    prod_t magnitude;
    magnitude = level[w.level];
    return w.neg ? -magnitude : magnitude;
  endfunction

  // INPUT REGISTER
  logic                       bin1_vld_r;
  logic                       bin1_first_r;
  logic                       bin1_last_r;
  logic        [         3:0] bin1_n_r;
  logic        [ CHAIN_W-1:0] bin1_chain_r;
  logic signed [SAMPLE_W-1:0] bin1_a_r;
  logic signed [SAMPLE_W-1:0] bin1_b_r;
  twid_t                      bin1_c1_r;
  twid_t                      bin1_s1_r;
  twid_t                      bin1_c13_r;
  twid_t                      bin1_s13_r;
  logic        [         4:0] m13;

  assign m13 = 5'({i_cs.sidx[3:0], 3'b000} + {i_cs.sidx[3:0], 2'b00} + 7'(i_cs.sidx[3:0]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bin1_vld_r   <= 1'b0;
      bin1_first_r <= 1'b0;
      bin1_last_r  <= 1'b0;
      bin1_n_r     <= '0;
      bin1_chain_r <= '0;
      bin1_a_r     <= '0;
      bin1_b_r     <= '0;
      bin1_c1_r    <= '0;
      bin1_s1_r    <= '0;
      bin1_c13_r   <= '0;
      bin1_s13_r   <= '0;
    end else begin
      bin1_vld_r   <= i_cs_vld;
      bin1_first_r <= i_cs.first;
      bin1_last_r  <= i_cs.last;
      bin1_n_r     <= i_cs.sidx[3:0];
      bin1_chain_r <= i_cs.chain;
      bin1_a_r     <= i_cs.en ? i_cs.x.re : ZERO_SAMPLE;
      bin1_b_r     <= i_cs.en ? i_cs.x.im : ZERO_SAMPLE;
      bin1_c1_r    <= cos32({1'b0, i_cs.sidx[3:0]});
      bin1_s1_r    <= sin32({1'b0, i_cs.sidx[3:0]});
      bin1_c13_r   <= cos32(m13);
      bin1_s13_r   <= sin32(m13);
    end
  end

  // PRODUCTS
  logic                bin2_vld_r;
  logic                bin2_first_r;
  logic                bin2_last_r;
  logic  [        3:0] bin2_n_r;
  logic  [CHAIN_W-1:0] bin2_chain_r;
  prod_t [ LEVELS-1:0] a_level;
  prod_t [ LEVELS-1:0] b_level;
  prod_t               ac1_r;
  prod_t               bs1_r;
  prod_t               bc1_r;
  prod_t               as1_r;
  prod_t               ac13_r;
  prod_t               bs13_r;
  prod_t               bc13_r;
  prod_t               as13_r;

  assign a_level = multiples(bin1_a_r);
  assign b_level = multiples(bin1_b_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bin2_vld_r   <= 1'b0;
      bin2_first_r <= 1'b0;
      bin2_last_r  <= 1'b0;
      bin2_n_r     <= '0;
      bin2_chain_r <= '0;
      ac1_r        <= '0;
      bs1_r        <= '0;
      bc1_r        <= '0;
      as1_r        <= '0;
      ac13_r       <= '0;
      bs13_r       <= '0;
      bc13_r       <= '0;
      as13_r       <= '0;
    end else begin
      bin2_vld_r   <= bin1_vld_r;
      bin2_first_r <= bin1_first_r;
      bin2_last_r  <= bin1_last_r;
      bin2_n_r     <= bin1_n_r;
      bin2_chain_r <= bin1_chain_r;
      ac1_r        <= times(a_level, bin1_c1_r);
      bs1_r        <= times(b_level, bin1_s1_r);
      bc1_r        <= times(b_level, bin1_c1_r);
      as1_r        <= times(a_level, bin1_s1_r);
      ac13_r       <= times(a_level, bin1_c13_r);
      bs13_r       <= times(b_level, bin1_s13_r);
      bc13_r       <= times(b_level, bin1_c13_r);
      as13_r       <= times(a_level, bin1_s13_r);
    end
  end

  // bin sums per chain, order Y0, Y15, Y6, Y9
  bin_t [  NUM_BINS-1:0]               term_re;
  bin_t [  NUM_BINS-1:0]               term_im;
  bin_t [NUM_CHAINS-1:0][NUM_BINS-1:0] acc_re_r;
  bin_t [NUM_CHAINS-1:0][NUM_BINS-1:0] acc_im_r;
  bin_t [  NUM_BINS-1:0]               acc_sel_re;
  bin_t [  NUM_BINS-1:0]               acc_sel_im;
  bin_t [  NUM_BINS-1:0]               sum_re;
  bin_t [  NUM_BINS-1:0]               sum_im;
  logic                                bin3_vld_r;
  logic                                bin3_first_r;
  logic                                bin3_last_r;
  bin_t [  NUM_BINS-1:0]               bin3_re_r;
  bin_t [  NUM_BINS-1:0]               bin3_im_r;

  assign term_re[0] = BIN_W'(((PROD_W + 1)'(ac1_r) + (PROD_W + 1)'(bs1_r)) >>> 8);
  assign term_im[0] = BIN_W'(((PROD_W + 1)'(bc1_r) - (PROD_W + 1)'(as1_r)) >>> 8);
  assign term_re[1] = BIN_W'(((PROD_W + 1)'(ac1_r) - (PROD_W + 1)'(bs1_r)) >>> 8);
  assign term_im[1] = BIN_W'(((PROD_W + 1)'(bc1_r) + (PROD_W + 1)'(as1_r)) >>> 8);
  assign term_re[2] = BIN_W'(((PROD_W + 1)'(ac13_r) + (PROD_W + 1)'(bs13_r)) >>> 8);
  assign term_im[2] = BIN_W'(((PROD_W + 1)'(bc13_r) - (PROD_W + 1)'(as13_r)) >>> 8);
  assign term_re[3] = BIN_W'(((PROD_W + 1)'(ac13_r) - (PROD_W + 1)'(bs13_r)) >>> 8);
  assign term_im[3] = BIN_W'(((PROD_W + 1)'(bc13_r) + (PROD_W + 1)'(as13_r)) >>> 8);

  always_comb begin
    acc_sel_re = acc_re_r[0];
    acc_sel_im = acc_im_r[0];
    for (int c = 1; c < NUM_CHAINS; c++) begin
      if (int'(bin2_chain_r) == c) begin
        acc_sel_re = acc_re_r[c];
        acc_sel_im = acc_im_r[c];
      end
    end
    for (int k = 0; k < NUM_BINS; k++) begin
      sum_re[k] = (bin2_n_r == 4'd0 ? bin_t'(0) : acc_sel_re[k]) + term_re[k];
      sum_im[k] = (bin2_n_r == 4'd0 ? bin_t'(0) : acc_sel_im[k]) + term_im[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_re_r     <= '0;
      acc_im_r     <= '0;
      bin3_vld_r   <= 1'b0;
      bin3_first_r <= 1'b0;
      bin3_last_r  <= 1'b0;
      bin3_re_r    <= '0;
      bin3_im_r    <= '0;
    end else begin
      if (bin2_vld_r) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          if (int'(bin2_chain_r) == c) begin
            acc_re_r[c] <= sum_re;
            acc_im_r[c] <= sum_im;
          end
        end
      end
      bin3_vld_r   <= bin2_vld_r && bin2_n_r == 4'd15;
      bin3_first_r <= bin2_first_r;
      bin3_last_r  <= bin2_last_r;
      if (bin2_vld_r && bin2_n_r == 4'd15) begin
        bin3_re_r <= sum_re;
        bin3_im_r <= sum_im;
      end
    end
  end

  // ENERGY DIFFERENCE
  // Only the sign of Pe - Me is needed, so each pair of bins gives a difference of squares,
  // |u|^2 - |v|^2 = (u.re + v.re)(u.re - v.re) + (u.im + v.im)(u.im - v.im), with four multiplies
  // per chain in place of eight squares.
  // |y| stays below 2^14, so a sum or difference of two fits 16 bits.
  localparam int PAIR_W = Y_W + 1;
  localparam int DIFF_W = 2 * PAIR_W;

  logic                     bin4_vld_r;
  logic                     bin4_first_r;
  logic                     bin4_last_r;
  logic signed [   Y_W-1:0] y_re         [NUM_BINS];
  logic signed [   Y_W-1:0] y_im         [NUM_BINS];
  logic signed [PAIR_W-1:0] sum_pair_re  [       2];
  logic signed [PAIR_W-1:0] sum_pair_im  [       2];
  logic signed [PAIR_W-1:0] diff_pair_re [       2];
  logic signed [PAIR_W-1:0] diff_pair_im [       2];
  logic signed [DIFF_W-1:0] part_re_r    [       2];
  logic signed [DIFF_W-1:0] part_im_r    [       2];

  always_comb begin
    for (int k = 0; k < NUM_BINS; k++) begin
      y_re[k] = Y_W'(bin3_re_r[k] >>> BIN_SHIFT);
      y_im[k] = Y_W'(bin3_im_r[k] >>> BIN_SHIFT);
    end

    // Y0 against Y15, then Y9 against Y6
    sum_pair_re[0]  = PAIR_W'(y_re[0]) + PAIR_W'(y_re[1]);
    diff_pair_re[0] = PAIR_W'(y_re[0]) - PAIR_W'(y_re[1]);
    sum_pair_im[0]  = PAIR_W'(y_im[0]) + PAIR_W'(y_im[1]);
    diff_pair_im[0] = PAIR_W'(y_im[0]) - PAIR_W'(y_im[1]);
    sum_pair_re[1]  = PAIR_W'(y_re[3]) + PAIR_W'(y_re[2]);
    diff_pair_re[1] = PAIR_W'(y_re[3]) - PAIR_W'(y_re[2]);
    sum_pair_im[1]  = PAIR_W'(y_im[3]) + PAIR_W'(y_im[2]);
    diff_pair_im[1] = PAIR_W'(y_im[3]) - PAIR_W'(y_im[2]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bin4_vld_r   <= 1'b0;
      bin4_first_r <= 1'b0;
      bin4_last_r  <= 1'b0;
      for (int k = 0; k < 2; k++) begin
        part_re_r[k] <= '0;
        part_im_r[k] <= '0;
      end
    end else begin
      bin4_vld_r   <= bin3_vld_r;
      bin4_first_r <= bin3_first_r;
      bin4_last_r  <= bin3_last_r;
      for (int k = 0; k < 2; k++) begin
        part_re_r[k] <= DIFF_W'(sum_pair_re[k]) * DIFF_W'(diff_pair_re[k]);
        part_im_r[k] <= DIFF_W'(sum_pair_im[k]) * DIFF_W'(diff_pair_im[k]);
      end
    end
  end

  logic                     bin5_vld_r;
  logic                     bin5_first_r;
  logic                     bin5_last_r;
  logic signed [ENERGY_W:0] excess_r;  // Pe - Me of one chain

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bin5_vld_r   <= 1'b0;
      bin5_first_r <= 1'b0;
      bin5_last_r  <= 1'b0;
      excess_r     <= '0;
    end else begin
      bin5_vld_r <= bin4_vld_r;
      bin5_first_r <= bin4_first_r;
      bin5_last_r <= bin4_last_r;
      excess_r <= (ENERGY_W + 1)'(part_re_r[0]) + (ENERGY_W + 1)'(part_im_r[0])
                + (ENERGY_W + 1)'(part_re_r[1]) + (ENERGY_W + 1)'(part_im_r[1]);
    end
  end

  logic signed [ENERGY_W:0] excess_tot_r;
  logic signed [ENERGY_W:0] excess_tot_nxt;
  logic                     amb_pos_r;
  logic                     amb_neg_r;

  assign excess_tot_nxt = (bin5_first_r ? '0 : excess_tot_r) + excess_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      excess_tot_r <= '0;
      amb_pos_r    <= 1'b0;
      amb_neg_r    <= 1'b0;
    end else if (bin5_vld_r) begin
      excess_tot_r <= excess_tot_nxt;
      if (bin5_last_r) begin
        amb_pos_r <= excess_tot_nxt < 0;
        amb_neg_r <= excess_tot_nxt > 0;
      end
    end
  end

  assign o_pos = amb_pos_r;
  assign o_neg = amb_neg_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_pos, o_neg}))
  else $error("fgr_cfo_bins: unknown decision");

  a_one_side :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_pos && o_neg))
  else $error("fgr_cfo_bins: both sides at once");
`endif

  // fields that the test does not need
  logic unused;
  assign unused = ^{i_cs.sidx[SIDX_W-1:4], i_cs.sat, i_cs.clip, i_cs.blank};

endmodule
