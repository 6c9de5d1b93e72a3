// Derotation, LS weighting and accumulation of training tones in the two tone banks.
module fgr_est_acc
  import fgr_pkg::*;
  import fgr_est_pkg::*;
#(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9,
    parameter int BANK_AW      = 11,
    parameter int PAIR_W       = 8
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic        [  TONE_W-1:0]               i_half_n,
    input  logic        [NTRAIN_W-1:0]               i_ntrain,
    input  logic                                     i_epoch,
    input  logic                                     i_live,
    input  logic                                     i_accept,
    input  fgr_tone_t                                i_tone,
    input  logic signed [ ANGLE_W-1:0]               i_phase,
    input  logic signed [         4:0]               i_d,
    input  fgr_tmap_t                                i_tm,
    input  logic                                     i_pair,
    input  logic        [  PAIR_W-1:0]               i_pair_index,
    input  logic                                     i_end,
    input  logic signed [         3:0][ ANGLE_W-1:0] i_a,
    input  logic signed [         3:0][ ANGLE_W-1:0] i_b,
    input  logic        [         3:0][  GAIN_W-1:0] i_gain,
    output logic                                     o_wide_vld,
    output wide_t                                    o_wide_p,
    output wide_t                                    o_wide_q,
    output logic        [  GAIN_W-1:0]               o_wide_gain,
    input  logic signed [         3:0][WIDE_P_W-1:0] i_wide_prod,
    input  logic                                     i_out_issue,
    input  logic        [ BANK_AW-1:0]               i_out_addr_lo,
    input  logic        [ BANK_AW-1:0]               i_out_addr_hi,
    output logic                                     o_s0_vld,
    output logic                                     o_wr_vld,
    output word_t                                    o_rd_lo,
    output word_t                                    o_rd_hi,
    output logic                                     o_pair_vld,
    output logic                                     o_pair_end,
    output logic                                     o_pair_epoch,
    output logic        [ CHAIN_W-1:0]               o_pair_chain,
    output logic        [  PAIR_W-1:0]               o_pair_index,
    output word_t                                    o_pair_lo,
    output word_t                                    o_pair_hi
);

  localparam int HALF = 2 ** (FFT_LOG2_MAX - 1);
  localparam int BANK_DEPTH = NUM_CHAINS * HALF;
  localparam int CORDIC_W = 18;
  localparam int CTAG_W = CHAIN_W + TONE_W + 2 + 5 + 3 + 3 + PAIR_W + 1;

  // STAGE 0
  logic                      s0_vld;
  logic        [CHAIN_W-1:0] s0_chain;
  logic        [ TONE_W-1:0] s0_tone;
  logic        [        1:0] s0_idx;
  logic signed [        4:0] s0_d;
  fgr_uv_e                   s0_code;
  logic                      s0_null;
  logic                      s0_pair;
  logic        [ PAIR_W-1:0] s0_index;
  logic                      s0_end;
  logic                      s0_epoch;
  fgr_cplx_t                 s0_y;
  logic signed [ANGLE_W-1:0] s0_phase;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_vld <= 1'b0;
      s0_chain <= '0;
      s0_tone <= '0;
      s0_idx <= '0;
      s0_d <= '0;
      s0_code <= UV_P1;
      s0_null <= 1'b0;
      s0_pair <= 1'b0;
      s0_index <= '0;
      s0_end <= 1'b0;
      s0_epoch <= 1'b0;
      s0_y <= '0;
      s0_phase <= '0;
    end else begin
      s0_vld <= i_accept;
      s0_chain <= i_tone.chain;
      s0_tone <= i_tone.tone;
      s0_idx <= i_tone.tag.idx[1:0];
      s0_d <= i_d;
      s0_code <= i_tm.ltf;
      s0_null <= (i_tm.kind == TONE_NULL);
      s0_pair <= i_pair;
      s0_index <= i_pair_index;
      s0_end <= i_end;
      s0_epoch <= i_epoch;
      s0_y <= i_tone.y;
      s0_phase <= i_phase;
    end
  end

  assign o_s0_vld = s0_vld;

  // WEIGHT ANGLES
  // A low tone takes the channel weight on AP and the image weight on AQ, a high tone the
  // reverse. DC and N/2 keep the wanted-only weights.
  logic                      s0_self;
  logic                      s0_high;
  logic signed [ANGLE_W-1:0] angle_chan;
  logic signed [ANGLE_W-1:0] angle_image;
  logic signed [ANGLE_W-1:0] angle_p;
  logic signed [ANGLE_W-1:0] angle_q;

  assign s0_self = (s0_tone == '0) || (s0_tone == i_half_n);
  assign s0_high = (s0_tone > i_half_n);
  assign angle_chan = i_b[s0_idx] - s0_phase;
  assign angle_image = -i_a[s0_idx] - i_b[s0_idx] - s0_phase;

  always_comb begin
    if (s0_self) begin
      angle_p = -s0_phase;
      angle_q = -s0_phase;
    end else if (s0_high) begin
      angle_p = angle_image;
      angle_q = angle_chan;
    end else begin
      angle_p = angle_chan;
      angle_q = angle_image;
    end
  end

  // ROTATION
  logic        [  CTAG_W-1:0] rot_tag_in;
  logic                       rot_vld;
  logic signed [CORDIC_W-1:0] rot_x;
  logic signed [CORDIC_W-1:0] rot_y;
  logic signed [ ANGLE_W-1:0] rot_z_unused;
  logic        [  CTAG_W-1:0] rot_tag;
  logic                       rot_q_vld_unused;
  logic signed [CORDIC_W-1:0] rot_q_x;
  logic signed [CORDIC_W-1:0] rot_q_y;
  logic signed [ ANGLE_W-1:0] rot_q_z_unused;
  logic                       rot_q_tag_unused;

  assign rot_tag_in = {
    s0_chain, s0_tone, s0_idx, s0_d, s0_code, s0_null, s0_pair, s0_end, s0_epoch, s0_index, s0_self
  };

  fgr_cordic #(
      .DATA_W             (CORDIC_W),
      .ANGLE_W            (ANGLE_W),
      .ITER               (14),
      .ROTATIONS_PER_STAGE(2),
      .TAG_W              (CTAG_W)
  ) u_rot (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_vld   (s0_vld),
      .i_vector(1'b0),
      .i_x     (CORDIC_W'(s0_y.re)),
      .i_y     (CORDIC_W'(s0_y.im)),
      .i_z     (angle_p),
      .i_tag   (rot_tag_in),
      .o_vld   (rot_vld),
      .o_x     (rot_x),
      .o_y     (rot_y),
      .o_z     (rot_z_unused),
      .o_tag   (rot_tag)
  );

  fgr_cordic #(
      .DATA_W             (CORDIC_W),
      .ANGLE_W            (ANGLE_W),
      .ITER               (14),
      .ROTATIONS_PER_STAGE(2),
      .TAG_W              (1)
  ) u_rot_q (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_vld   (s0_vld),
      .i_vector(1'b0),
      .i_x     (CORDIC_W'(s0_y.re)),
      .i_y     (CORDIC_W'(s0_y.im)),
      .i_z     (angle_q),
      .i_tag   (1'b0),
      .o_vld   (rot_q_vld_unused),
      .o_x     (rot_q_x),
      .o_y     (rot_q_y),
      .o_z     (rot_q_z_unused),
      .o_tag   (rot_q_tag_unused)
  );

  // ALIGNMENT
  logic        [CHAIN_W-1:0] rt_chain;
  logic        [ TONE_W-1:0] rt_tone;
  logic        [        1:0] rt_idx;
  logic signed [        4:0] rt_d;
  fgr_uv_e                   rt_code;
  logic                      rt_null;
  logic                      rt_pair;
  logic        [ PAIR_W-1:0] rt_index;
  logic                      rt_end;
  logic                      rt_epoch;
  logic                      rt_self;
  logic        [        1:0] rt_left;
  wide_t                     rt_xp;
  wide_t                     rt_xq;

  assign {rt_chain, rt_tone, rt_idx, rt_d, rt_code, rt_null, rt_pair, rt_end, rt_epoch,
          rt_index, rt_self} = rot_tag;

  // A left shift is applied after the gain product, which keeps its operand at 18 bits
  // and gives exactly the same sum.
  always_comb begin
    if (rt_d >= 0) begin
      rt_left = 2'(rt_d);
      rt_xp   = '{re: rot_x, im: rot_y};
      rt_xq   = '{re: rot_q_x, im: rot_q_y};
    end else begin
      rt_left = 2'd0;
      rt_xp   = '{re: rot_x >>> (-rt_d), im: rot_y >>> (-rt_d)};
      rt_xq   = '{re: rot_q_x >>> (-rt_d), im: rot_q_y >>> (-rt_d)};
    end
  end

  // GAIN STAGE
  // Symbols before the last take their gain on the shared products, the last one needs
  // none because its gain is one.
  logic                  g0_vld;
  logic    [CHAIN_W-1:0] g0_chain;
  logic    [ TONE_W-1:0] g0_tone;
  logic    [        1:0] g0_idx;
  fgr_uv_e               g0_code;
  logic                  g0_null;
  logic                  g0_pair;
  logic    [ PAIR_W-1:0] g0_index;
  logic                  g0_end;
  logic                  g0_epoch;
  logic                  g0_scale;
  logic    [ GAIN_W-1:0] g0_gain;
  logic    [        1:0] g0_left;
  wide_t                 g0_xp;
  wide_t                 g0_xq;
  logic                  g0_high;
  logic    [ TONE_W-1:0] g0_offset;
  logic    [BANK_AW-1:0] g0_addr;
  logic    [BANK_AW-1:0] g0_mirror_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g0_vld <= 1'b0;
      g0_chain <= '0;
      g0_tone <= '0;
      g0_idx <= '0;
      g0_code <= UV_P1;
      g0_null <= 1'b0;
      g0_pair <= 1'b0;
      g0_index <= '0;
      g0_end <= 1'b0;
      g0_epoch <= 1'b0;
      g0_scale <= 1'b0;
      g0_gain <= '0;
      g0_left <= '0;
      g0_xp <= '0;
      g0_xq <= '0;
    end else begin
      g0_vld <= rot_vld;
      g0_chain <= rt_chain;
      g0_tone <= rt_tone;
      g0_idx <= rt_idx;
      g0_code <= rt_code;
      g0_null <= rt_null;
      g0_pair <= rt_pair;
      g0_index <= rt_index;
      g0_end <= rt_end;
      g0_epoch <= rt_epoch;
      g0_scale <= rot_vld && (rt_idx != 2'(i_ntrain - 3'd1));
      g0_gain <= rt_self ? GAIN_W'(16384) : i_gain[rt_idx];
      g0_left <= rt_left;
      g0_xp <= rt_xp;
      g0_xq <= rt_xq;
    end
  end

  assign g0_high = (g0_tone >= i_half_n);
  assign g0_offset = g0_high ? TONE_W'(g0_tone - i_half_n) : g0_tone;
  assign g0_addr = BANK_AW'(32'(g0_chain) * HALF + 32'(g0_offset));
  assign g0_mirror_addr = BANK_AW'(32'(g0_chain) * HALF + 32'(TONE_W'(i_half_n - g0_offset)));

  assign o_wide_vld = g0_scale && i_live;
  assign o_wide_p = g0_xp;
  assign o_wide_q = g0_xq;
  assign o_wide_gain = g0_gain;

  // rnd((x g) << left, 14)
  function automatic logic signed [ACC_W-1:0] gain_round(logic signed [WIDE_P_W-1:0] value,
                                                         logic [1:0] left);
    logic signed [WIDE_P_W+3:0] biased;
    biased = ((WIDE_P_W + 4)'(value) <<< left) + (WIDE_P_W + 4)'(8192);
    return ACC_W'(biased >>> 14);
  endfunction

  function automatic term_t align(wide_t value, logic [1:0] left);
    return '{re: TERM_W'(value.re) <<< left, im: TERM_W'(value.im) <<< left};
  endfunction

  logic                  g1_vld;
  logic    [CHAIN_W-1:0] g1_chain;
  logic    [        1:0] g1_idx;
  fgr_uv_e               g1_code;
  logic                  g1_null;
  logic                  g1_pair;
  logic    [ PAIR_W-1:0] g1_index;
  logic                  g1_end;
  logic                  g1_epoch;
  logic                  g1_scale;
  logic                  g1_high;
  logic    [BANK_AW-1:0] g1_addr;
  logic    [        1:0] g1_left;
  term_t                 g1_xp;
  term_t                 g1_xq;
  acc_t                  g1_tp;
  acc_t                  g1_tq;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g1_vld <= 1'b0;
      g1_chain <= '0;
      g1_idx <= '0;
      g1_code <= UV_P1;
      g1_null <= 1'b0;
      g1_pair <= 1'b0;
      g1_index <= '0;
      g1_end <= 1'b0;
      g1_epoch <= 1'b0;
      g1_scale <= 1'b0;
      g1_high <= 1'b0;
      g1_addr <= '0;
      g1_left <= '0;
      g1_xp <= '0;
      g1_xq <= '0;
    end else begin
      g1_vld <= g0_vld;
      g1_chain <= g0_chain;
      g1_idx <= g0_idx;
      g1_code <= g0_code;
      g1_null <= g0_null;
      g1_pair <= g0_vld && g0_pair;
      g1_index <= g0_index;
      g1_end <= g0_vld && g0_end;
      g1_epoch <= g0_epoch;
      g1_scale <= g0_scale;
      g1_high <= g0_high;
      g1_addr <= g0_addr;
      g1_left <= g0_left;
      g1_xp <= align(g0_xp, g0_left);
      g1_xq <= align(g0_xq, g0_left);
    end
  end

  always_comb begin
    if (g1_scale) begin
      g1_tp.re = gain_round(i_wide_prod[0], g1_left);
      g1_tp.im = gain_round(i_wide_prod[1], g1_left);
      g1_tq.re = gain_round(i_wide_prod[2], g1_left);
      g1_tq.im = gain_round(i_wide_prod[3], g1_left);
    end else begin
      g1_tp.re = ACC_W'(g1_xp.re);
      g1_tp.im = ACC_W'(g1_xp.im);
      g1_tq.re = ACC_W'(g1_xq.re);
      g1_tq.im = ACC_W'(g1_xq.im);
    end
    if (g1_idx[0]) begin
      g1_tq.re = -g1_tq.re;
      g1_tq.im = -g1_tq.im;
    end
  end

  // ACCUMULATOR UPDATE
  logic                  wr_vld;
  logic                  wr_high;
  logic    [BANK_AW-1:0] wr_addr;
  logic    [CHAIN_W-1:0] wr_chain;
  logic    [        1:0] wr_idx;
  fgr_uv_e               wr_code;
  logic                  wr_null;
  logic                  wr_pair;
  logic                  wr_end;
  logic                  wr_epoch;
  acc_t                  wr_tp;
  acc_t                  wr_tq;
  word_t                 wr_old;
  word_t                 wr_word;
  word_t                 rd_lo_r;
  word_t                 rd_hi_r;
  word_t                 bank_lo_rd;
  word_t                 bank_hi_rd;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_vld <= 1'b0;
      wr_high <= 1'b0;
      wr_addr <= '0;
      wr_chain <= '0;
      wr_idx <= '0;
      wr_code <= UV_P1;
      wr_null <= 1'b0;
      wr_pair <= 1'b0;
      o_pair_index <= '0;
      wr_end <= 1'b0;
      wr_epoch <= 1'b0;
      wr_tp <= '0;
      wr_tq <= '0;
      rd_lo_r <= '0;
      rd_hi_r <= '0;
    end else begin
      wr_vld <= g1_vld;
      wr_high <= g1_high;
      wr_addr <= g1_addr;
      wr_chain <= g1_chain;
      wr_idx <= g1_idx;
      wr_code <= g1_code;
      wr_null <= g1_null;
      wr_pair <= g1_pair;
      o_pair_index <= g1_index;
      wr_end <= g1_end;
      wr_epoch <= g1_epoch;
      wr_tp <= g1_tp;
      wr_tq <= g1_tq;
      rd_lo_r <= bank_lo_rd;
      rd_hi_r <= bank_hi_rd;
    end
  end

  // Steps still in flight when a flush ends the burst run out without touching the banks or
  // the shared products, because the tone map and N may already belong to another bank.
  logic g0_live;
  logic wr_live;

  assign g0_live  = g0_vld && i_live;
  assign wr_live  = wr_vld && i_live;
  assign o_wr_vld = wr_vld;
  assign o_rd_lo  = rd_lo_r;
  assign o_rd_hi  = rd_hi_r;
  assign wr_old   = wr_high ? rd_hi_r : rd_lo_r;

  always_comb begin
    wr_word.null_tone = wr_null;
    wr_word.code = wr_code;
    if (wr_idx == 2'd0) begin
      wr_word.ap = wr_tp;
      wr_word.aq = wr_tq;
    end else begin
      wr_word.ap.re = wr_old.ap.re + wr_tp.re;
      wr_word.ap.im = wr_old.ap.im + wr_tp.im;
      wr_word.aq.re = wr_old.aq.re + wr_tq.re;
      wr_word.aq.im = wr_old.aq.im + wr_tq.im;
    end
  end

  // MIRROR FORWARDING
  // The bank read is registered, so a tone reads two clocks before its own write. A
  // mirror that the tone before it writes is not in the bank yet, and one that the tone
  // two places ahead writes lands in the clock of the read, which the macros do not
  // resolve. Both are taken from the words just written instead.
  logic  g1_hit_near;  // mirror written by the tone one place ahead
  logic  g1_hit_far;  // mirror written by the tone two places ahead
  logic  hit_near_now;
  logic  hit_far_now;
  logic  wr_hit_near;
  logic  wr_hit_far;
  word_t word_d1;
  word_t word_d2;

  assign hit_near_now = g0_live && g0_pair && g1_vld && (g1_high != g0_high) &&
      (g1_addr == g0_mirror_addr);
  assign hit_far_now = g0_live && g0_pair && wr_vld && (wr_high != g0_high) &&
      (wr_addr == g0_mirror_addr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g1_hit_near <= 1'b0;
      g1_hit_far <= 1'b0;
      wr_hit_near <= 1'b0;
      wr_hit_far <= 1'b0;
      word_d1 <= '0;
      word_d2 <= '0;
    end else begin
      g1_hit_near <= hit_near_now;
      g1_hit_far <= hit_far_now && !hit_near_now;
      wr_hit_near <= g1_hit_near;
      wr_hit_far <= g1_hit_far;
      word_d1 <= wr_word;
      word_d2 <= word_d1;
    end
  end

  // TONE BANKS
  logic                rd_en_lo;
  logic                rd_en_hi;
  logic  [BANK_AW-1:0] rd_addr_lo;
  logic  [BANK_AW-1:0] rd_addr_hi;
  logic                mirror_rd;
  word_t               bank_lo_unused;
  word_t               bank_hi_unused;

  assign mirror_rd  = g0_live && g0_pair && !hit_near_now && !hit_far_now;
  assign rd_en_lo   = (g0_live && !g0_high) || (mirror_rd && g0_high) || i_out_issue;
  assign rd_en_hi   = (g0_live && g0_high) || (mirror_rd && !g0_high) || i_out_issue;
  assign rd_addr_lo = i_out_issue ? i_out_addr_lo : g0_high ? g0_mirror_addr : g0_addr;
  assign rd_addr_hi = i_out_issue ? i_out_addr_hi : g0_high ? g0_addr : g0_mirror_addr;

  fgr_ram_2p #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(WORD_W)
  ) u_bank_lo (
      .i_clk    (i_clk),
      .i_a_en   (rd_en_lo),
      .i_a_we   (1'b0),
      .i_a_addr (rd_addr_lo),
      .i_a_wdata('0),
      .o_a_rdata(bank_lo_rd),
      .i_b_en   (wr_live && !wr_high),
      .i_b_we   (1'b1),
      .i_b_addr (wr_addr),
      .i_b_wdata(wr_word),
      .o_b_rdata(bank_lo_unused)
  );

  fgr_ram_2p #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(WORD_W)
  ) u_bank_hi (
      .i_clk    (i_clk),
      .i_a_en   (rd_en_hi),
      .i_a_we   (1'b0),
      .i_a_addr (rd_addr_hi),
      .i_a_wdata('0),
      .o_a_rdata(bank_hi_rd),
      .i_b_en   (wr_live && wr_high),
      .i_b_we   (1'b1),
      .i_b_addr (wr_addr),
      .i_b_wdata(wr_word),
      .o_b_rdata(bank_hi_unused)
  );

  // PAIR WORDS
  word_t mirror_word;

  assign mirror_word = wr_hit_near ? word_d1 : wr_hit_far ? word_d2 : wr_high ? rd_lo_r : rd_hi_r;
  assign o_pair_lo = wr_high ? mirror_word : wr_word;
  assign o_pair_hi = wr_high ? wr_word : mirror_word;
  assign o_pair_vld = wr_pair && i_live;
  assign o_pair_end = wr_end && i_live;
  assign o_pair_epoch = wr_epoch;
  assign o_pair_chain = wr_chain;

  logic unused_ok;
  assign unused_ok = ^{
    i_tone, i_tm, rot_z_unused, rot_q_vld_unused, rot_q_z_unused, rot_q_tag_unused,
    wr_old.code, wr_old.null_tone, bank_lo_unused, bank_hi_unused
  };

  // ASSERTIONS
`ifndef SYNTHESIS
  a_mirror_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_pair && wr_epoch == i_epoch |-> (wr_idx == 2'(i_ntrain - 3'd1)))
  else $error("fgr_est_acc: pair moment taken outside the last training symbol");

  a_read_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_out_issue |-> !g0_vld)
  else $error("fgr_est_acc: stream read while a training tone is accumulated");
`endif

endmodule
