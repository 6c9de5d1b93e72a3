// Derotation and even/odd accumulation of training tones in the two tone banks.
module fgr_est_acc
  import fgr_pkg::*;
  import fgr_est_pkg::*;
#(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9,
    parameter int BANK_AW      = 11,
    parameter int PAIR_W       = 8
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic        [ TONE_W-1:0] i_half_n,
    input  logic        [NTRAIN_W-1:0] i_ntrain,
    input  logic                      i_epoch,
    input  logic                      i_accept,
    input  fgr_tone_t                 i_tone,
    input  logic signed [ANGLE_W-1:0] i_phase,
    input  logic signed [        4:0] i_d,
    input  fgr_tmap_t                 i_tm,
    input  logic                      i_pair,
    input  logic        [ PAIR_W-1:0] i_pair_index,
    input  logic                      i_end,
    input  logic                      i_out_issue,
    input  logic        [BANK_AW-1:0] i_out_addr_lo,
    input  logic        [BANK_AW-1:0] i_out_addr_hi,
    output logic                      o_s0_vld,
    output logic                      o_wr_vld,
    output word_t                     o_rd_lo,
    output word_t                     o_rd_hi,
    output logic                      o_pair_vld,
    output logic                      o_pair_end,
    output logic                      o_pair_epoch,
    output logic        [CHAIN_W-1:0] o_pair_chain,
    output logic        [ PAIR_W-1:0] o_pair_index,
    output word_t                     o_pair_lo,
    output word_t                     o_pair_hi
);

  localparam int HALF = 2 ** (FFT_LOG2_MAX - 1);
  localparam int BANK_DEPTH = NUM_CHAINS * HALF;
  localparam int CORDIC_W = 18;
  localparam int CTAG_W = CHAIN_W + TONE_W + 2 + 5 + 3 + 3 + PAIR_W;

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

  // ROTATION
  logic        [  CTAG_W-1:0] rot_tag_in;
  logic                       rot_vld;
  logic signed [CORDIC_W-1:0] rot_x;
  logic signed [CORDIC_W-1:0] rot_y;
  logic signed [ ANGLE_W-1:0] rot_z_unused;
  logic        [  CTAG_W-1:0] rot_tag;

  assign rot_tag_in = {
    s0_chain, s0_tone, s0_idx, s0_d, s0_code, s0_null, s0_pair, s0_end, s0_epoch, s0_index
  };

  fgr_cordic #(
      .DATA_W (CORDIC_W),
      .ANGLE_W(ANGLE_W),
      .ITER   (14),
      .TAG_W  (CTAG_W)
  ) u_rot (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_vld   (s0_vld),
      .i_vector(1'b0),
      .i_x     (CORDIC_W'(s0_y.re)),
      .i_y     (CORDIC_W'(s0_y.im)),
      .i_z     (-s0_phase),
      .i_tag   (rot_tag_in),
      .o_vld   (rot_vld),
      .o_x     (rot_x),
      .o_y     (rot_y),
      .o_z     (rot_z_unused),
      .o_tag   (rot_tag)
  );

  // ACCUMULATOR READ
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
  logic                      rt_high;
  logic        [ TONE_W-1:0] rt_offset;
  logic        [BANK_AW-1:0] rt_addr;
  logic        [BANK_AW-1:0] rt_mirror_addr;
  acc_t                      rt_term;

  assign {rt_chain, rt_tone, rt_idx, rt_d, rt_code, rt_null, rt_pair, rt_end, rt_epoch,
          rt_index} = rot_tag;
  assign rt_high = (rt_tone >= i_half_n);
  assign rt_offset = rt_high ? TONE_W'(rt_tone - i_half_n) : rt_tone;
  assign rt_addr = BANK_AW'(32'(rt_chain) * HALF + 32'(rt_offset));
  assign rt_mirror_addr = BANK_AW'(32'(rt_chain) * HALF + 32'(TONE_W'(i_half_n - rt_offset)));

  always_comb begin
    if (rt_d >= 0) begin
      rt_term.re = ACC_W'(rot_x) <<< rt_d;
      rt_term.im = ACC_W'(rot_y) <<< rt_d;
    end else begin
      rt_term.re = ACC_W'(rot_x) >>> (-rt_d);
      rt_term.im = ACC_W'(rot_y) >>> (-rt_d);
    end
  end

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
  acc_t                  wr_term;
  word_t                 wr_old;
  word_t                 wr_word;
  logic                  mirror_hit;
  logic                  wr_bypass;
  word_t                 wr_bypass_word;

  // The mirror may be written in the clock it is read, when the two tones of a pair
  // are adjacent in the stream. The macros have no collision logic, so the read is
  // suppressed and the word being written is forwarded instead.
  assign mirror_hit = rot_vld && rt_pair && wr_vld && (wr_high != rt_high) &&
      (wr_addr == rt_mirror_addr);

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
      wr_term <= '0;
      wr_bypass <= 1'b0;
      wr_bypass_word <= '0;
    end else begin
      wr_vld <= rot_vld;
      wr_high <= rt_high;
      wr_addr <= rt_addr;
      wr_chain <= rt_chain;
      wr_idx <= rt_idx;
      wr_code <= rt_code;
      wr_null <= rt_null;
      wr_pair <= rot_vld && rt_pair;
      o_pair_index <= rt_index;
      wr_end <= rot_vld && rt_end;
      wr_epoch <= rt_epoch;
      wr_term <= rt_term;
      wr_bypass <= mirror_hit;
      wr_bypass_word <= wr_word;
    end
  end

  assign o_wr_vld = wr_vld;

  // ACCUMULATOR UPDATE
  always_comb begin
    wr_word.null_tone = wr_null;
    wr_word.code = wr_code;
    wr_word.even = wr_old.even;
    wr_word.odd  = wr_old.odd;
    case (wr_idx)
      2'd0: begin
        wr_word.even = wr_term;
        wr_word.odd  = '0;
      end
      2'd1: wr_word.odd = wr_term;
      2'd2: begin
        wr_word.even.re = wr_old.even.re + wr_term.re;
        wr_word.even.im = wr_old.even.im + wr_term.im;
      end
      default: begin
        wr_word.odd.re = wr_old.odd.re + wr_term.re;
        wr_word.odd.im = wr_old.odd.im + wr_term.im;
      end
    endcase
  end

  // TONE BANKS
  logic                rd_en_lo;
  logic                rd_en_hi;
  logic  [BANK_AW-1:0] rd_addr_lo;
  logic  [BANK_AW-1:0] rd_addr_hi;
  logic                mirror_rd;
  word_t               bank_lo_unused;
  word_t               bank_hi_unused;

  assign mirror_rd = rot_vld && rt_pair && !mirror_hit;
  assign rd_en_lo = (rot_vld && !rt_high) || (mirror_rd && rt_high) || i_out_issue;
  assign rd_en_hi = (rot_vld && rt_high) || (mirror_rd && !rt_high) || i_out_issue;
  assign rd_addr_lo = i_out_issue ? i_out_addr_lo : rt_high ? rt_mirror_addr : rt_addr;
  assign rd_addr_hi = i_out_issue ? i_out_addr_hi : rt_high ? rt_addr : rt_mirror_addr;
  assign wr_old = wr_high ? o_rd_hi : o_rd_lo;

  fgr_ram_2p #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(WORD_W)
  ) u_bank_lo (
      .i_clk    (i_clk),
      .i_a_en   (rd_en_lo),
      .i_a_we   (1'b0),
      .i_a_addr (rd_addr_lo),
      .i_a_wdata('0),
      .o_a_rdata(o_rd_lo),
      .i_b_en   (wr_vld && !wr_high),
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
      .o_a_rdata(o_rd_hi),
      .i_b_en   (wr_vld && wr_high),
      .i_b_we   (1'b1),
      .i_b_addr (wr_addr),
      .i_b_wdata(wr_word),
      .o_b_rdata(bank_hi_unused)
  );

  // PAIR WORDS
  word_t mirror_word;

  assign mirror_word = wr_bypass ? wr_bypass_word : wr_high ? o_rd_lo : o_rd_hi;
  assign o_pair_lo = wr_high ? mirror_word : wr_word;
  assign o_pair_hi = wr_high ? wr_word : mirror_word;
  assign o_pair_vld = wr_pair;
  assign o_pair_end = wr_end;
  assign o_pair_epoch = wr_epoch;
  assign o_pair_chain = wr_chain;

  logic unused_ok;
  assign unused_ok = ^{
    i_tone, i_tm, rot_z_unused, wr_old.code, wr_old.null_tone, bank_lo_unused, bank_hi_unused
  };

  // ASSERTIONS
`ifndef SYNTHESIS
  a_mirror_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_pair && wr_epoch == i_epoch |-> (wr_idx == 2'(i_ntrain - 3'd1)))
  else $error("fgr_est_acc: pair moment taken outside the last training symbol");
`endif

endmodule
