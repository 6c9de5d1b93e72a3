// Saturating quotient from a numerator and a reciprocal mantissa.
module fgr_recip_mul #(
    parameter int NUM_W   = 32,
    parameter int Q_W     = 16,
    parameter int FRAC    = 12,
    parameter int SHIFT_W = 5,
    parameter int TAG_W   = 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_vld,
    input  logic signed [  NUM_W-1:0] i_num,
    input  logic        [       17:0] i_mant,
    input  logic        [SHIFT_W-1:0] i_shift,
    input  logic        [  TAG_W-1:0] i_tag,
    output logic                      o_vld,
    output logic signed [    Q_W-1:0] o_q,
    output logic                      o_sat,
    output logic        [  TAG_W-1:0] o_tag
);

  localparam int LATENCY = 3;

  // INTERNAL FORMATS
  localparam int MANT_W = 18;
  localparam int PROD_W = 2 * MANT_W;
  localparam int LEAD_W = (NUM_W > 1) ? $clog2(NUM_W) : 1;
  localparam int WIDE_W = NUM_W + MANT_W - 1;
  localparam int BITS = Q_W - 1;
  // The quotient is product >> (BASE + shift - lead).
  localparam int BASE = PROD_W - 1 - FRAC;
  localparam int EXP_W = ((SHIFT_W > LEAD_W) ? SHIFT_W : LEAD_W) + 8;
  localparam logic [BITS-1:0] Q_MAX = '1;

  typedef logic signed [EXP_W-1:0] exp_t;

  // NORMALIZE THE NUMERATOR
  logic [ NUM_W-1:0] magnitude;
  logic [LEAD_W-1:0] lead;

  assign magnitude = i_num[NUM_W-1] ? $unsigned(-i_num) : $unsigned(i_num);

  always_comb begin
    lead = '0;
    for (int b = 0; b < NUM_W; b++) begin
      if (magnitude[b]) lead = LEAD_W'(b);
    end
  end

  logic [MANT_W-1:0] num_r;
  logic [MANT_W-1:0] mant_r;
  exp_t              right_r;
  logic              neg_r;
  logic              nonzero_r;
  logic              vld_r;
  logic [ TAG_W-1:0] tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      num_r     <= '0;
      mant_r    <= '0;
      right_r   <= '0;
      neg_r     <= 1'b0;
      nonzero_r <= 1'b0;
      vld_r     <= 1'b0;
      tag_r     <= '0;
    end else begin
      num_r     <= MANT_W'(({magnitude, {(MANT_W - 1) {1'b0}}} << (LEAD_W'(NUM_W - 1) - lead)) >>
                           (WIDE_W - MANT_W));
      mant_r <= i_mant;
      right_r <= exp_t'(BASE) + exp_t'(i_shift) - exp_t'(lead);
      neg_r <= i_num[NUM_W-1];
      nonzero_r <= magnitude != '0;
      vld_r <= i_vld;
      tag_r <= i_tag;
    end
  end

  // PRODUCT
  logic [PROD_W-1:0] prod_r;
  exp_t              right_prod_r;
  logic              neg_prod_r;
  logic              nonzero_prod_r;
  logic              vld_prod_r;
  logic [ TAG_W-1:0] tag_prod_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_r         <= '0;
      right_prod_r   <= '0;
      neg_prod_r     <= 1'b0;
      nonzero_prod_r <= 1'b0;
      vld_prod_r     <= 1'b0;
      tag_prod_r     <= '0;
    end else begin
      prod_r         <= num_r * mant_r;
      right_prod_r   <= right_r;
      neg_prod_r     <= neg_r;
      nonzero_prod_r <= nonzero_r;
      vld_prod_r     <= vld_r;
      tag_prod_r     <= tag_r;
    end
  end

  // SHIFT, ROUND AND SATURATE
  // A left shift, or a right shift that leaves more than BITS bits, always saturates, because
  // the product of two normalized mantissas is at least 2^(PROD_W-2).
  logic [PROD_W:0] rounded;
  logic [PROD_W:0] q_wide;
  logic            over;
  logic [BITS-1:0] q_mag;

  always_comb begin
    rounded = '0;
    q_wide  = '0;
    over    = 1'b0;
    if (!nonzero_prod_r) begin
      q_wide = '0;
    end else if (right_prod_r < 1) begin
      over = 1'b1;
    end else if (right_prod_r <= exp_t'(PROD_W)) begin
      rounded = {1'b0, prod_r} + ((PROD_W + 1)'(1) << (right_prod_r - 1));
      q_wide  = rounded >> right_prod_r;
      over    = q_wide > (PROD_W + 1)'(Q_MAX);
    end
  end

  assign q_mag = over ? Q_MAX : BITS'(q_wide);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_q   <= '0;
      o_sat <= 1'b0;
      o_vld <= 1'b0;
      o_tag <= '0;
    end else begin
      o_q   <= neg_prod_r ? -$signed({1'b0, q_mag}) : $signed({1'b0, q_mag});
      o_sat <= over;
      o_vld <= vld_prod_r;
      o_tag <= tag_prod_r;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vld |-> ##LATENCY o_vld)
  else $error("fgr_recip_mul: result missing %0d clocks after its input", LATENCY);

  a_mant_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vld |-> i_mant[MANT_W-1])
  else $error("fgr_recip_mul: reciprocal mantissa not normalized");

  a_quotient_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vld |-> o_q != $signed(
      {1'b1, {BITS{1'b0}}}
  ))
  else $error("fgr_recip_mul: quotient outside the symmetric range");
`endif

endmodule
