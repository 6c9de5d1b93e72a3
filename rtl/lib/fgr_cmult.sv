// Pipelined complex multiplier with optional conjugate, rounding and saturation.
module fgr_cmult #(
    parameter int A_W   = 16,
    parameter int B_W   = 16,
    parameter int OUT_W = 16,
    parameter int SHIFT = 15,
    parameter int TAG_W = 1
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_vld,
    input  logic signed [  A_W-1:0] i_a_re,
    input  logic signed [  A_W-1:0] i_a_im,
    input  logic signed [  B_W-1:0] i_b_re,
    input  logic signed [  B_W-1:0] i_b_im,
    input  logic                    i_conj_b,
    input  logic        [TAG_W-1:0] i_tag,
    output logic                    o_vld,
    output logic signed [OUT_W-1:0] o_re,
    output logic signed [OUT_W-1:0] o_im,
    output logic                    o_sat,
    output logic        [TAG_W-1:0] o_tag
);

  localparam int LATENCY = 2;

  localparam int PROD_W = A_W + B_W;
  localparam int PART_W = PROD_W + 1;  // one operand carries a pre-add bit
  localparam int SUM_W = PROD_W + 1;
  localparam int SHIFTED_W = SUM_W - SHIFT;
  localparam logic signed [SUM_W-1:0] BIAS = (SHIFT > 0) ? (SUM_W'(1) <<< (SHIFT - 1)) : '0;
  localparam logic signed [SHIFTED_W-1:0] OUT_MAX = SHIFTED_W'((64'sd1 <<< (OUT_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] OUT_MIN = -SHIFTED_W'(64'sd1 <<< (OUT_W - 1));

  // PRE-ADDS
  // Three products replace four: k = a_re (b_re +- b_im), m1 = b_im (a_re + a_im) and
  // m2 = b_re (a_im - a_re), so that Re p = k -+ m1 and Im p = k + m2 exactly.
  logic signed [B_W:0] b_pair;
  logic signed [A_W:0] a_sum;
  logic signed [A_W:0] a_diff;

  assign b_pair = i_conj_b ? (B_W + 1)'(i_b_re) - (B_W + 1)'(i_b_im)
                           : (B_W + 1)'(i_b_re) + (B_W + 1)'(i_b_im);
  assign a_sum  = (A_W + 1)'(i_a_re) + (A_W + 1)'(i_a_im);
  assign a_diff = (A_W + 1)'(i_a_im) - (A_W + 1)'(i_a_re);

  // PRODUCTS
  logic signed [PART_W-1:0] k_r;
  logic signed [PART_W-1:0] m1_r;
  logic signed [PART_W-1:0] m2_r;
  logic                     conj_r;
  logic                     vld_r;
  logic        [ TAG_W-1:0] tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      k_r    <= '0;
      m1_r   <= '0;
      m2_r   <= '0;
      conj_r <= 1'b0;
      vld_r  <= 1'b0;
      tag_r  <= '0;
    end else begin
      k_r    <= PART_W'(i_a_re) * PART_W'(b_pair);
      m1_r   <= PART_W'(i_b_im) * PART_W'(a_sum);
      m2_r   <= PART_W'(i_b_re) * PART_W'(a_diff);
      conj_r <= i_conj_b;
      vld_r  <= i_vld;
      tag_r  <= i_tag;
    end
  end

  // SUMS, ROUNDING AND SATURATION
  logic signed [    SUM_W-1:0] sum_re;
  logic signed [    SUM_W-1:0] sum_im;
  logic signed [SHIFTED_W-1:0] shifted_re;
  logic signed [SHIFTED_W-1:0] shifted_im;
  logic                        over_re;
  logic                        over_im;

  assign sum_re = conj_r ? SUM_W'(k_r) + SUM_W'(m1_r) : SUM_W'(k_r) - SUM_W'(m1_r);
  assign sum_im = SUM_W'(k_r) + SUM_W'(m2_r);
  assign shifted_re = SHIFTED_W'((sum_re + BIAS) >>> SHIFT);
  assign shifted_im = SHIFTED_W'((sum_im + BIAS) >>> SHIFT);
  assign over_re = shifted_re > OUT_MAX || shifted_re < OUT_MIN;
  assign over_im = shifted_im > OUT_MAX || shifted_im < OUT_MIN;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_re  <= '0;
      o_im  <= '0;
      o_sat <= 1'b0;
      o_vld <= 1'b0;
      o_tag <= '0;
    end else begin
      o_re <= over_re ? (shifted_re[SHIFTED_W-1] ? OUT_W'(OUT_MIN) : OUT_W'(OUT_MAX))
                      : OUT_W'(shifted_re);
      o_im <= over_im ? (shifted_im[SHIFTED_W-1] ? OUT_W'(OUT_MIN) : OUT_W'(OUT_MAX))
                      : OUT_W'(shifted_im);
      o_sat <= over_re || over_im;
      o_vld <= vld_r;
      o_tag <= tag_r;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vld |-> ##LATENCY o_vld)
  else $error("fgr_cmult: result missing %0d clocks after its input", LATENCY);
`endif

endmodule
