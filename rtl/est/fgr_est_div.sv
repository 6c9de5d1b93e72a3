// Noise variance and residual ratio quotients of every chain through one shared divider.
module fgr_est_div
  import fgr_pkg::*;
  import fgr_est_pkg::*;
#(
    parameter int NUM_CHAINS = 4,
    parameter int NOISE_W    = 50,
    parameter int COUNT_W    = 12,
    parameter int BSUM_W     = 60,
    parameter int BCOUNT_W   = 22
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_active,
    input  logic                                       i_burst_start,
    input  logic                                       i_ratio_off,
    input  logic                                       i_epoch,
    input  logic        [NUM_CHAINS-1:0]               i_mask,
    input  logic        [NUM_CHAINS-1:0][         3:0] i_shift,
    input  logic                                       i_noise_end,
    input  logic        [   CHAIN_W-1:0]               i_noise_chain,
    input  logic        [NUM_CHAINS-1:0][ NOISE_W-1:0] i_noise_sum,
    input  logic        [NUM_CHAINS-1:0][ COUNT_W-1:0] i_noise_count,
    input  logic                                       i_moment_end,
    input  logic        [   CHAIN_W-1:0]               i_moment_chain,
    input  logic signed [NUM_CHAINS-1:0][ RATIO_W-1:0] i_num_re,
    input  logic signed [NUM_CHAINS-1:0][ RATIO_W-1:0] i_num_im,
    input  logic        [NUM_CHAINS-1:0][ RATIO_W-1:0] i_den,
    input  logic                                       i_taken,
    input  logic                                       i_job_vld,
    input  logic        [NUM_CHAINS-1:0][  BSUM_W-1:0] i_job_sum,
    input  logic        [NUM_CHAINS-1:0][BCOUNT_W-1:0] i_job_count,
    input  logic        [NUM_CHAINS-1:0][         3:0] i_job_shift,
    input  logic                                       i_job_cancel,
    input  wdiv_req_t                                  i_wdiv,
    output logic                                       o_wdiv_take,
    output wdiv_rsp_t                                  o_wdiv,
    output logic                                       o_done,
    output logic        [NUM_CHAINS-1:0][        15:0] o_noise,
    output logic        [NUM_CHAINS-1:0][         1:0] o_noise_scale,
    output fgr_cplx_t   [NUM_CHAINS-1:0]               o_ratio,
    output logic                                       o_job_done,
    output logic                                       o_bnoise_vld,
    output logic        [NUM_CHAINS-1:0][        15:0] o_bnoise
);

  localparam int DIV_NUM_W = 50;
  localparam int DIV_DEN_W = 44;
  localparam int DIV_Q_W = 18;
  localparam int INDEX_W = (NUM_CHAINS > 1) ? $clog2(NUM_CHAINS) : 1;
  localparam int ITEM_W = (INDEX_W > WDIV_TAG_W) ? INDEX_W : WDIV_TAG_W;
  localparam int DTAG_W = 4 + ITEM_W;

  typedef enum logic [2:0] {
    DIV_NOISE,
    DIV_RE,
    DIV_IM,
    DIV_BURST,
    DIV_WEIGHT
  } div_kind_e;

  // A whole-burst numerator of 2^49 or more saturates the record value for any count, so it
  // is limited to the divider's width without changing the result.
  localparam logic [BSUM_W-1:0] BNUM_MAX = BSUM_W'((64'(1) << (DIV_NUM_W - 1)) - 1);

  function automatic logic signed [15:0] sat_ratio(logic signed [DIV_Q_W-1:0] value);
    if (value > 32767) begin
      return 16'sd32767;
    end else if (value < -32767) begin
      return -16'sd32767;
    end
    return 16'(value);
  endfunction

  // The quotient has one bit more than a noise value needs, because the weights share it.
  function automatic logic [15:0] noise_value(logic signed [DIV_Q_W-1:0] value);
    if (value < 18'sd1) begin
      return 16'd1;
    end else if (value > 18'sd65535) begin
      return 16'd65535;
    end
    return 16'(value);
  endfunction

  function automatic logic [DIV_NUM_W-1:0] burst_num(logic [BSUM_W-1:0] sum, logic [3:0] shift);
    logic [BSUM_W-1:0] scaled;
    scaled = sum >> (4 + 2 * shift);
    return (scaled > BNUM_MAX) ? DIV_NUM_W'(BNUM_MAX) : DIV_NUM_W'(scaled);
  endfunction

  // The smallest scale x in 0..3 for which floor((num >> 2x) / count) stays below 2^bits,
  // found by comparison so that the divider runs once.
  function automatic logic [1:0] pick_scale(logic [DIV_NUM_W-1:0] num,
                                            logic [DIV_DEN_W-1:0] count, int bits);
    for (int x = 0; x < 3; x++) begin
      if ((num >> (2 * x)) < (DIV_NUM_W'(count) << bits)) begin
        return 2'(x);
      end
    end
    return 2'd3;
  endfunction

  // A record noise is a 2-bit scale over a 14-bit mantissa.
  function automatic logic [15:0] record_value(logic [1:0] scale,
                                               logic signed [DIV_Q_W-1:0] value);
    if (value < 18'sd1) begin
      return {scale, 14'd1};
    end else if (value > 18'sd16383) begin
      return {scale, 14'd16383};
    end
    return {scale, 14'(value)};
  endfunction

  // ISSUE
  logic        [NUM_CHAINS-1:0] pend_burst_r;
  logic        [NUM_CHAINS-1:0] pend_noise_r;
  logic        [NUM_CHAINS-1:0] pend_re_r;
  logic        [NUM_CHAINS-1:0] pend_im_r;
  logic                         div_vld;
  div_kind_e                    div_kind;
  logic        [   INDEX_W-1:0] div_chain;
  logic signed [ DIV_NUM_W-1:0] div_num;
  logic        [ DIV_DEN_W-1:0] div_den;
  logic        [    DTAG_W-1:0] div_tag;
  logic        [ DIV_DEN_W-1:0] div_den_min;
  logic                         div_ready;
  logic                         div_take;
  logic                         div_out_vld;
  logic signed [   DIV_Q_W-1:0] div_q;
  logic                         div_sat_unused;
  logic        [    DTAG_W-1:0] div_out_tag;
  logic                         div_back;
  div_kind_e                    div_out_kind;
  logic        [   INDEX_W-1:0] div_out_chain;
  logic        [   INDEX_W-1:0] noise_index;
  logic        [   INDEX_W-1:0] moment_index;
  logic        [ DIV_NUM_W-1:0] noise_num;
  logic        [ DIV_NUM_W-1:0] record_num;
  logic        [ DIV_DEN_W-1:0] noise_count;
  logic        [ DIV_DEN_W-1:0] record_count;
  logic        [           1:0] noise_scale;
  logic        [           1:0] record_scale;

  assign noise_index  = INDEX_W'(i_noise_chain);
  assign moment_index = INDEX_W'(i_moment_chain);

  // weights first, then the lowest chain's noise before its ratio, the whole burst last
  always_comb begin
    div_vld   = 1'b0;
    div_kind  = DIV_NOISE;
    div_chain = '0;
    for (int c = NUM_CHAINS - 1; c >= 0; c--) begin
      if (pend_burst_r[c]) begin
        div_vld   = 1'b1;
        div_kind  = DIV_BURST;
        div_chain = INDEX_W'(c);
      end
    end
    if (i_active) begin
      for (int c = NUM_CHAINS - 1; c >= 0; c--) begin
        if (pend_im_r[c]) begin
          div_vld   = 1'b1;
          div_kind  = DIV_IM;
          div_chain = INDEX_W'(c);
        end
      end
      for (int c = NUM_CHAINS - 1; c >= 0; c--) begin
        if (pend_re_r[c]) begin
          div_vld   = 1'b1;
          div_kind  = DIV_RE;
          div_chain = INDEX_W'(c);
        end
      end
      for (int c = NUM_CHAINS - 1; c >= 0; c--) begin
        if (pend_noise_r[c]) begin
          div_vld   = 1'b1;
          div_kind  = DIV_NOISE;
          div_chain = INDEX_W'(c);
        end
      end
    end
    if (i_wdiv.vld) begin
      div_vld  = 1'b1;
      div_kind = DIV_WEIGHT;
    end
  end

  assign div_take = div_vld && div_ready;
  assign o_wdiv_take = div_take && (div_kind == DIV_WEIGHT);

  // NOISE SCALES
  assign noise_num = DIV_NUM_W'(i_noise_sum[div_chain] >> (4 + 2 * i_shift[div_chain]));
  assign noise_count = DIV_DEN_W'(i_noise_count[div_chain]);
  assign noise_scale = pick_scale(noise_num, noise_count, 16);
  assign record_num = burst_num(i_job_sum[div_chain], i_job_shift[div_chain]);
  assign record_count = DIV_DEN_W'(i_job_count[div_chain]);
  assign record_scale = pick_scale(record_num, record_count, 14);

  // A weight quotient has FRAC 14, so its divisor is doubled, and its floor of 2 stands for
  // a floor of 1.
  always_comb begin
    div_den_min = DIV_DEN_W'(1);
    div_tag = {i_epoch, div_kind, ITEM_W'(div_chain)};
    case (div_kind)
      DIV_WEIGHT: begin
        div_num = DIV_NUM_W'(i_wdiv.num);
        div_den = DIV_DEN_W'(i_wdiv.den) << 1;
        div_den_min = DIV_DEN_W'(2);
        div_tag = {1'b0, div_kind, ITEM_W'(i_wdiv.tag)};
      end
      DIV_NOISE: begin
        div_num = noise_num >> (2 * noise_scale);
        div_den = noise_count << 15;
      end
      DIV_RE: begin
        div_num = DIV_NUM_W'(signed'(i_num_re[div_chain]));
        div_den = i_den[div_chain];
      end
      DIV_BURST: begin
        div_num = record_num >> (2 * record_scale);
        div_den = record_count << 15;
      end
      default: begin
        div_num = DIV_NUM_W'(signed'(i_num_im[div_chain]));
        div_den = i_den[div_chain];
      end
    endcase
  end

  fgr_div_iter #(
      .NUM_W         (DIV_NUM_W),
      .DEN_W         (DIV_DEN_W),
      .Q_W           (DIV_Q_W),
      .FRAC          (15),
      .BITS_PER_CLOCK(2),
      .TAG_W         (DTAG_W)
  ) u_div (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_vld    (div_vld),
      .o_ready  (div_ready),
      .i_num    (div_num),
      .i_den    (div_den),
      .i_den_min(div_den_min),
      .i_tag    (div_tag),
      .o_vld    (div_out_vld),
      .o_q      (div_q),
      .o_sat    (div_sat_unused),
      .o_tag    (div_out_tag)
  );

  assign div_out_kind = div_kind_e'(div_out_tag[DTAG_W-2-:3]);
  assign div_back = div_out_vld && (div_out_tag[DTAG_W-1] == i_epoch) &&
      (div_out_kind != DIV_BURST) && (div_out_kind != DIV_WEIGHT);
  assign div_out_chain = div_out_tag[INDEX_W-1:0];
  assign o_wdiv = '{
          vld: div_out_vld && (div_out_kind == DIV_WEIGHT),
          q: div_q,
          tag: div_out_tag[WDIV_TAG_W-1:0]
      };

  // QUOTIENTS
  logic      [NUM_CHAINS-1:0]       got_noise_r;
  logic      [NUM_CHAINS-1:0]       got_re_r;
  logic      [NUM_CHAINS-1:0]       got_im_r;
  logic      [NUM_CHAINS-1:0][15:0] noise_q_r;
  logic      [NUM_CHAINS-1:0][ 1:0] noise_scale_r;
  fgr_cplx_t [NUM_CHAINS-1:0]       ratio_q_r;
  logic      [NUM_CHAINS-1:0]       got_noise_nxt;
  logic      [NUM_CHAINS-1:0]       got_re_nxt;
  logic      [NUM_CHAINS-1:0]       got_im_nxt;

  always_comb begin
    got_noise_nxt = got_noise_r;
    got_re_nxt = got_re_r;
    got_im_nxt = got_im_r;
    o_noise = noise_q_r;
    o_ratio = ratio_q_r;
    if (div_back) begin
      case (div_out_kind)
        DIV_NOISE: begin
          got_noise_nxt[div_out_chain] = 1'b1;
          o_noise[div_out_chain] = noise_value(div_q);
        end
        DIV_RE: begin
          got_re_nxt[div_out_chain] = 1'b1;
          o_ratio[div_out_chain].re = sat_ratio(div_q);
        end
        default: begin
          got_im_nxt[div_out_chain] = 1'b1;
          o_ratio[div_out_chain].im = sat_ratio(div_q);
        end
      endcase
    end
  end

  // Without image columns the ratio is zero, so its two divisions are not made. The moments
  // must still have ended, because the stream takes their products.
  logic [NUM_CHAINS-1:0] moment_seen_r;

  assign o_done = ((got_noise_nxt & (i_ratio_off ? moment_seen_r : got_re_nxt & got_im_nxt) &
                    i_mask) == i_mask);
  assign o_noise_scale = noise_scale_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_noise_r <= '0;
      pend_re_r <= '0;
      pend_im_r <= '0;
      got_noise_r <= '0;
      got_re_r <= '0;
      got_im_r <= '0;
      moment_seen_r <= '0;
      noise_q_r <= '0;
      noise_scale_r <= '0;
      ratio_q_r <= '0;
    end else if (i_burst_start) begin
      pend_noise_r <= '0;
      pend_re_r <= '0;
      pend_im_r <= '0;
      got_noise_r <= '0;
      got_re_r <= '0;
      got_im_r <= '0;
      moment_seen_r <= '0;
      noise_scale_r <= '0;
    end else begin
      got_noise_r <= got_noise_nxt;
      got_re_r <= got_re_nxt;
      got_im_r <= got_im_nxt;
      noise_q_r <= o_noise;
      ratio_q_r <= o_ratio;
      if (div_take && div_kind == DIV_NOISE) begin
        pend_noise_r[div_chain] <= 1'b0;
        noise_scale_r[div_chain] <= noise_scale;
      end
      if (div_take && div_kind == DIV_RE) begin
        pend_re_r[div_chain] <= 1'b0;
      end
      if (div_take && div_kind == DIV_IM) begin
        pend_im_r[div_chain] <= 1'b0;
      end
      // a chain's noise sum is final with its last tone's power, its moments with
      // the last pair behind that tone
      if (i_noise_end) begin
        pend_noise_r[noise_index] <= 1'b1;
      end
      if (i_moment_end) begin
        moment_seen_r[moment_index] <= 1'b1;
      end
      if (i_moment_end && !i_ratio_off) begin
        pend_re_r[moment_index] <= 1'b1;
        pend_im_r[moment_index] <= 1'b1;
      end
    end
  end

  // WHOLE-BURST QUOTIENTS
  logic                        job_started_r;
  logic [NUM_CHAINS-1:0]       got_burst_r;
  logic [NUM_CHAINS-1:0][15:0] burst_q_r;
  logic [NUM_CHAINS-1:0][ 1:0] burst_scale_r;
  logic                        burst_back;
  logic                        job_done;

  assign burst_back = div_out_vld && (div_out_kind == DIV_BURST);
  assign job_done   = job_started_r && ((got_burst_r & i_mask) == i_mask);
  assign o_job_done = job_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_started_r <= 1'b0;
      pend_burst_r <= '0;
      got_burst_r <= '0;
      burst_q_r <= '0;
      burst_scale_r <= '0;
      o_bnoise_vld <= 1'b0;
      o_bnoise <= '0;
    end else begin
      o_bnoise_vld <= job_done && !i_job_cancel;
      if (job_done) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          o_bnoise[c] <= i_mask[c] ? burst_q_r[c] : 16'd1;
        end
      end

      if (job_done) begin
        job_started_r <= 1'b0;
      end else if (i_job_vld && !job_started_r) begin
        job_started_r <= 1'b1;
        pend_burst_r  <= i_mask;
        got_burst_r   <= '0;
      end
      if (div_take && div_kind == DIV_BURST) begin
        pend_burst_r[div_chain]  <= 1'b0;
        burst_scale_r[div_chain] <= record_scale;
      end
      if (burst_back) begin
        got_burst_r[div_out_chain] <= 1'b1;
        burst_q_r[div_out_chain]   <= record_value(burst_scale_r[div_out_chain], div_q);
      end
    end
  end

  logic unused_ok;
  assign unused_ok = ^{div_sat_unused, i_noise_chain, i_moment_chain};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_noise_after_quotients :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_taken |-> ((got_noise_r & (i_ratio_off ? moment_seen_r : got_re_r & got_im_r) & i_mask) ==
                 i_mask))
  else $error("fgr_est_div: noise pulse before every quotient is back");
`endif

endmodule
