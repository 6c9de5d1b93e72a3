// Twiddle multiplier after an even FFT stage, with its quarter-wave ROM.
module fgr_fft_tw #(
    parameter int STAGE = 2,
    parameter int W     = 24,
    parameter int IDX_W = 9,
    parameter int ID_W  = 3
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_lone,   // stage is the top radix-2 stage of an odd size
    input  logic                    i_vld,
    input  logic        [IDX_W-1:0] i_idx,
    input  logic        [ ID_W-1:0] i_id,
    input  logic signed [    W-1:0] i_re,
    input  logic signed [    W-1:0] i_im,
    output logic                    o_vld,
    output logic        [IDX_W-1:0] o_idx,
    output logic        [ ID_W-1:0] o_id,
    output logic signed [    W-1:0] o_re,
    output logic signed [    W-1:0] o_im,
    output logic                    o_sat
);

  localparam int ROM_W = 9;  // index into a 512-point turn
  localparam int TW_W = 16;
  localparam int TW_FRAC = 14;
  localparam int LONE_SHIFT = ROM_W - 1 - STAGE;
  localparam int PAIR_SHIFT = (STAGE + 2 <= ROM_W) ? ROM_W - 2 - STAGE : 0;

  // ROM INDEX
  logic [STAGE-1:0] offset;
  logic [STAGE+1:0] pair_exp;
  logic [ROM_W-1:0] rom_idx;
  logic             bit_hi;
  logic             bit_lo;

  assign offset = i_idx[STAGE-1:0];
  assign bit_lo = i_idx[STAGE];

  if (STAGE + 1 < IDX_W) begin : g_hi
    assign bit_hi = i_idx[STAGE+1];
  end else begin : g_top
    assign bit_hi = 1'b0;
  end

  always_comb begin
    pair_exp = '0;
    if (bit_hi) begin
      pair_exp = pair_exp + (STAGE + 2)'(offset);
    end
    if (bit_lo) begin
      pair_exp = pair_exp + ((STAGE + 2)'(offset) << 1);
    end
    if (i_lone) begin
      rom_idx = bit_lo ? (ROM_W'(offset) << LONE_SHIFT) : '0;
    end else begin
      rom_idx = ROM_W'(pair_exp) << PAIR_SHIFT;
    end
  end

  // QUADRANT
  logic signed [TW_W-1:0] rom_cos;
  logic signed [TW_W-1:0] rom_sin;
  logic signed [TW_W-1:0] tw_re;
  logic signed [TW_W-1:0] tw_im;

  fgr_fft_twiddle u_rom (
      .i_addr(rom_idx[ROM_W-3:0]),
      .o_cos (rom_cos),
      .o_sin (rom_sin)
  );

  always_comb begin
    unique case (rom_idx[ROM_W-1:ROM_W-2])
      2'd0: begin
        tw_re = rom_cos;
        tw_im = -rom_sin;
      end
      2'd1: begin
        tw_re = -rom_sin;
        tw_im = -rom_cos;
      end
      2'd2: begin
        tw_re = -rom_cos;
        tw_im = rom_sin;
      end
      2'd3: begin
        tw_re = rom_sin;
        tw_im = rom_cos;
      end
    endcase
  end

  // ALIGN
  logic                    vld_r;
  logic        [IDX_W-1:0] idx_r;
  logic        [ ID_W-1:0] id_r;
  logic signed [    W-1:0] re_r;
  logic signed [    W-1:0] im_r;
  logic signed [ TW_W-1:0] tw_re_r;
  logic signed [ TW_W-1:0] tw_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_r   <= 1'b0;
      idx_r   <= '0;
      id_r    <= '0;
      re_r    <= '0;
      im_r    <= '0;
      tw_re_r <= '0;
      tw_im_r <= '0;
    end else begin
      vld_r   <= i_vld;
      idx_r   <= i_idx;
      id_r    <= i_id;
      re_r    <= i_re;
      im_r    <= i_im;
      tw_re_r <= tw_re;
      tw_im_r <= tw_im;
    end
  end

  // MULTIPLY
  fgr_cmult #(
      .A_W  (W),
      .B_W  (TW_W),
      .OUT_W(W),
      .SHIFT(TW_FRAC),
      .TAG_W(ID_W + IDX_W)
  ) u_cmult (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_vld   (vld_r),
      .i_a_re  (re_r),
      .i_a_im  (im_r),
      .i_b_re  (tw_re_r),
      .i_b_im  (tw_im_r),
      .i_conj_b(1'b0),
      .i_tag   ({id_r, idx_r}),
      .o_vld   (o_vld),
      .o_re    (o_re),
      .o_im    (o_im),
      .o_sat   (o_sat),
      .o_tag   ({o_id, o_idx})
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_quadrant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vld |-> rom_idx[ROM_W-1:ROM_W-2] != 2'd3)
  else $error("fgr_fft_tw: stage %0d twiddle beyond three quarters of a turn", STAGE);
`endif

endmodule
