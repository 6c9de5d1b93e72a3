// Exponents and pair completion of the training tones taken from the hold queue.
module fgr_est_track
  import fgr_pkg::*;
#(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9,
    parameter int PAIR_W       = FFT_LOG2_MAX - 1
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic        [    TONE_W-1:0]            i_half_n,
    input  logic        [  NTRAIN_W-1:0]            i_ntrain,
    input  logic                                    i_burst_start,
    input  logic                                    i_accept,
    input  fgr_tone_t                               i_tone,
    output logic                                    o_last_sym,
    output logic signed [           4:0]            o_d,
    output logic        [NUM_CHAINS-1:0][      3:0] o_shift,
    output logic        [NUM_CHAINS-1:0][EXP_W-1:0] o_emax,
    output logic                                    o_pair_second,
    output logic        [    PAIR_W-1:0]            o_pair_index,
    output logic                                    o_chain_end
);

  localparam int HALF = 2 ** (FFT_LOG2_MAX - 1);

  // EXPONENTS
  logic        [NUM_CHAINS-1:0][EXP_W-1:0] e0_r;
  logic        [NUM_CHAINS-1:0][EXP_W-1:0] emax_r;
  logic        [           1:0]            tidx;
  logic        [   CHAIN_W-1:0]            tchain;
  logic signed [     EXP_W-1:0]            texp_in;
  logic signed [           5:0]            exp_diff;

  assign tchain = i_tone.chain;
  assign tidx = i_tone.tag.idx[1:0];
  assign texp_in = i_tone.tag.exp[tchain];
  assign o_last_sym = (i_tone.tag.idx == NSYM_W'(i_ntrain - 3'd1));
  assign o_emax = emax_r;

  always_comb begin
    exp_diff = (tidx == 2'd0) ? 6'sd0 : 6'(texp_in) - 6'(signed'(e0_r[tchain]));
    if (exp_diff > 6'sd3) begin
      o_d = 5'sd3;
    end else if (exp_diff < -6'sd15) begin
      o_d = -5'sd15;
    end else begin
      o_d = 5'(exp_diff);
    end
  end

  // A chain's exponents are final once the first tone of its last symbol is in.
  always_comb begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      o_shift[c] = ((6'(signed'(emax_r[c])) - 6'(signed'(e0_r[c]))) > 6'sd15) ? 4'd15 :
          4'(emax_r[c] - e0_r[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e0_r   <= '0;
      emax_r <= '0;
    end else if (i_accept) begin
      if (tidx == 2'd0) begin
        e0_r[tchain]   <= texp_in;
        emax_r[tchain] <= texp_in;
      end else if (texp_in > signed'(emax_r[tchain])) begin
        emax_r[tchain] <= texp_in;
      end
    end
  end

  // PAIR COMPLETION
  // One bit per pair index marks a pair whose first tone of the last symbol has passed.
  // The tone that finds its bit set completes the pair, whatever the order, and null
  // tones take part so that every pair gets its moments.
  logic [  HALF-1:0] pair_seen_r;
  logic              pair_tone;
  logic [TONE_W-1:0] pair_k;

  assign pair_k = (i_tone.tone < i_half_n) ? i_tone.tone : TONE_W'((i_half_n << 1) - i_tone.tone);
  assign o_pair_index = PAIR_W'(pair_k);
  assign pair_tone = i_accept && o_last_sym && (i_tone.tone != '0) && (i_tone.tone != i_half_n);
  assign o_pair_second = pair_tone && pair_seen_r[o_pair_index];
  assign o_chain_end = i_accept && o_last_sym && i_tone.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_seen_r <= '0;
    end else if (i_burst_start || o_chain_end) begin
      pair_seen_r <= '0;
    end else if (pair_tone) begin
      pair_seen_r[o_pair_index] <= !pair_seen_r[o_pair_index];
    end
  end

  logic unused_ok;
  assign unused_ok = ^{pair_k, i_tone.y};

endmodule
