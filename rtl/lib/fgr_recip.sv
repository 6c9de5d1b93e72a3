// Pipelined reciprocal from a table seed and one Newton step.
module fgr_recip #(
    parameter int DEN_W   = 32,
    parameter int TAG_W   = 1,
    parameter int SHIFT_W = (DEN_W > 1) ? $clog2(DEN_W) : 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_vld,
    input  logic [  DEN_W-1:0] i_den,
    input  logic [  DEN_W-1:0] i_den_min,
    input  logic [  TAG_W-1:0] i_tag,
    output logic               o_vld,
    output logic [       17:0] o_mant,
    output logic [SHIFT_W-1:0] o_shift,
    output logic               o_zero,
    output logic [  TAG_W-1:0] o_tag
);

  localparam int LATENCY = 4;

  // INTERNAL FORMATS
  localparam int MANT_W = 18;
  localparam int INDEX_W = 7;
  localparam int SEED_W = 12;
  localparam int PROD_W = MANT_W + SEED_W;
  localparam int ONE_P = PROD_W - 1;  // weight of 1.0 in d * seed
  localparam int DELTA_SHIFT = 5;
  localparam int CORR_W = SEED_W + 1 + MANT_W;
  localparam int CORR_SHIFT = 18;
  localparam int SEED_SCALE = MANT_W - SEED_W;
  localparam int WIDE_W = DEN_W + MANT_W - 1;

  typedef logic [(1<<INDEX_W)-1:0][SEED_W-1:0] seed_table_t;

  // SEED TABLE
  // Entry i is round(2^20 / (257 + 2i)), the reciprocal of the middle of its interval, which
  // halves the worst seed error against the reciprocal of the interval start.
  function automatic seed_table_t seed_table();
    seed_table_t values;
    for (int i = 0; i < (1 << INDEX_W); i++) begin
      values[i] = SEED_W'(((1 << 21) / (257 + 2 * i) + 1) / 2);
    end
    return values;
  endfunction

  localparam seed_table_t SEED = seed_table();

  // NORMALIZE AND SEED
  logic [  DEN_W-1:0] den_floor;
  logic [  DEN_W-1:0] den_eff;
  logic [SHIFT_W-1:0] lead;
  logic [ MANT_W-1:0] den_norm;

  assign den_floor = (i_den_min > i_den) ? i_den_min : i_den;
  assign den_eff   = (den_floor == '0) ? DEN_W'(1) : den_floor;

  always_comb begin
    lead = '0;
    for (int b = 0; b < DEN_W; b++) begin
      if (den_eff[b]) lead = SHIFT_W'(b);
    end
  end

  assign den_norm = MANT_W'(({den_eff, {(MANT_W - 1) {1'b0}}} << (SHIFT_W'(DEN_W - 1) - lead)) >>
                            (WIDE_W - MANT_W));

  logic [ MANT_W-1:0] den_r;
  logic [ SEED_W-1:0] seed_r;
  logic [SHIFT_W-1:0] shift_r;
  logic               zero_r;
  logic               vld_r;
  logic [  TAG_W-1:0] tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      den_r   <= '0;
      seed_r  <= '0;
      shift_r <= '0;
      zero_r  <= 1'b0;
      vld_r   <= 1'b0;
      tag_r   <= '0;
    end else begin
      den_r   <= den_norm;
      seed_r  <= SEED[den_norm[MANT_W-2-:INDEX_W]];
      shift_r <= lead;
      zero_r  <= den_floor == '0;
      vld_r   <= i_vld;
      tag_r   <= i_tag;
    end
  end

  // NEWTON ERROR TERM
  logic        [ PROD_W-1:0] product;
  logic signed [   PROD_W:0] error_full;
  logic signed [ MANT_W-1:0] delta_r;
  logic        [ SEED_W-1:0] seed_delta_r;
  logic        [SHIFT_W-1:0] shift_delta_r;
  logic                      zero_delta_r;
  logic                      vld_delta_r;
  logic        [  TAG_W-1:0] tag_delta_r;

  assign product = PROD_W'(den_r) * PROD_W'(seed_r);
  assign error_full = $signed((PROD_W + 1)'(1) << ONE_P) - $signed({1'b0, product});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delta_r       <= '0;
      seed_delta_r  <= '0;
      shift_delta_r <= '0;
      zero_delta_r  <= 1'b0;
      vld_delta_r   <= 1'b0;
      tag_delta_r   <= '0;
    end else begin
      delta_r       <= MANT_W'(error_full >>> DELTA_SHIFT);
      seed_delta_r  <= seed_r;
      shift_delta_r <= shift_r;
      zero_delta_r  <= zero_r;
      vld_delta_r   <= vld_r;
      tag_delta_r   <= tag_r;
    end
  end

  // NEWTON CORRECTION
  logic signed [ CORR_W-1:0] corr_r;
  logic        [ SEED_W-1:0] seed_corr_r;
  logic        [SHIFT_W-1:0] shift_corr_r;
  logic                      zero_corr_r;
  logic                      vld_corr_r;
  logic        [  TAG_W-1:0] tag_corr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_r       <= '0;
      seed_corr_r  <= '0;
      shift_corr_r <= '0;
      zero_corr_r  <= 1'b0;
      vld_corr_r   <= 1'b0;
      tag_corr_r   <= '0;
    end else begin
      corr_r       <= $signed({1'b0, seed_delta_r}) * delta_r;
      seed_corr_r  <= seed_delta_r;
      shift_corr_r <= shift_delta_r;
      zero_corr_r  <= zero_delta_r;
      vld_corr_r   <= vld_delta_r;
      tag_corr_r   <= tag_delta_r;
    end
  end

  // ROUNDING
  logic signed [MANT_W:0] corr_round;
  logic signed [MANT_W:0] mant_sum;

  assign corr_round = (MANT_W + 1)'((corr_r + CORR_W'(1 << (CORR_SHIFT - 1))) >>> CORR_SHIFT);
  assign mant_sum   = $signed({1'b0, seed_corr_r, SEED_SCALE'(0)}) + corr_round;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_mant  <= '0;
      o_shift <= '0;
      o_zero  <= 1'b0;
      o_vld   <= 1'b0;
      o_tag   <= '0;
    end else begin
      o_mant  <= MANT_W'(mant_sum);
      o_shift <= shift_corr_r;
      o_zero  <= zero_corr_r;
      o_vld   <= vld_corr_r;
      o_tag   <= tag_corr_r;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vld |-> ##LATENCY o_vld)
  else $error("fgr_recip: result missing %0d clocks after its input", LATENCY);

  a_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vld |-> o_mant[MANT_W-1])
  else $error("fgr_recip: mantissa not normalized");

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vld_corr_r |-> mant_sum[MANT_W] == 1'b0)
  else $error("fgr_recip: mantissa overflow");
`endif

endmodule
