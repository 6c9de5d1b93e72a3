// Pipelined restoring divider with a regularization floor and a saturating quotient.
module fgr_div #(
    parameter int NUM_W = 32,
    parameter int DEN_W = 32,
    parameter int Q_W   = 16,
    parameter int FRAC  = 12,
    parameter int TAG_W = 1
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_vld,
    input  logic signed [NUM_W-1:0] i_num,
    input  logic        [DEN_W-1:0] i_den,
    input  logic        [DEN_W-1:0] i_den_min,
    input  logic        [TAG_W-1:0] i_tag,
    output logic                    o_vld,
    output logic signed [  Q_W-1:0] o_q,
    output logic                    o_sat,
    output logic        [TAG_W-1:0] o_tag
);

  localparam int LATENCY = Q_W + 2;

  // INTERNAL FORMATS
  localparam int BITS = Q_W - 1;  // quotient magnitude bits
  localparam int DIVIDEND_W = NUM_W + FRAC;
  localparam int LIMIT_W = DEN_W + BITS;
  localparam int REM_W = ((DIVIDEND_W > LIMIT_W) ? DIVIDEND_W : LIMIT_W) + 1;
  localparam int PART_W = DEN_W + 1;  // partial remainder, below twice the divisor
  localparam int LOW_N = (BITS > 1) ? BITS - 1 : 1;
  localparam logic [BITS-1:0] Q_MAX = '1;
  localparam logic [DEN_W-1:0] DEN_ONE = {{(DEN_W - 1) {1'b0}}, 1'b1};

  typedef logic [REM_W-1:0] rem_t;
  typedef logic [PART_W-1:0] part_t;

  // OPERANDS
  logic [NUM_W-1:0] magnitude;
  logic [DEN_W-1:0] den_floor;
  logic [DEN_W-1:0] den_eff;

  assign magnitude = i_num[NUM_W-1] ? $unsigned(-i_num) : $unsigned(i_num);
  assign den_floor = (i_den_min > i_den) ? i_den_min : i_den;
  assign den_eff   = (den_floor == '0) ? DEN_ONE : den_floor;

  logic [NUM_W-1:0] magnitude_r;
  logic [DEN_W-1:0] den_in_r;
  logic             neg_in_r;
  logic             vld_in_r;
  logic [TAG_W-1:0] tag_in_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      magnitude_r <= '0;
      den_in_r <= DEN_ONE;
      neg_in_r <= 1'b0;
      vld_in_r <= 1'b0;
      tag_in_r <= '0;
    end else begin
      magnitude_r <= magnitude;
      den_in_r <= den_eff;
      neg_in_r <= i_num[NUM_W-1];
      vld_in_r <= i_vld;
      tag_in_r <= i_tag;
    end
  end

  // OVERFLOW CHECK
  rem_t dividend;
  rem_t limit;

  assign dividend = rem_t'(magnitude_r) << FRAC;
  assign limit = rem_t'(den_in_r) << BITS;

  part_t [BITS-1:0]            part_r;
  logic  [LOW_N-1:0][BITS-1:0] low_r;  // dividend bits still to come, next one on top
  logic  [BITS-1:0][DEN_W-1:0] den_r;
  logic  [  BITS:0][ BITS-1:0] q_r;
  logic  [  BITS:0]            neg_r;
  logic  [  BITS:0]            sat_r;
  logic  [  BITS:0]            vld_r;
  logic  [  BITS:0][TAG_W-1:0] tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_r[0] <= '0;
      low_r[0]  <= '0;
      den_r[0]  <= DEN_ONE;
      q_r[0]    <= '0;
      neg_r[0]  <= 1'b0;
      sat_r[0]  <= 1'b0;
      vld_r[0]  <= 1'b0;
      tag_r[0]  <= '0;
    end else begin
      part_r[0] <= part_t'(dividend >> (BITS - 1));
      low_r[0]  <= BITS'(dividend << 1);
      den_r[0]  <= den_in_r;
      q_r[0]    <= '0;
      neg_r[0]  <= neg_in_r;
      sat_r[0]  <= dividend >= limit;
      vld_r[0]  <= vld_in_r;
      tag_r[0]  <= tag_in_r;
    end
  end

  // RESTORING STAGES
  // Stage s decides quotient bit BITS-1-s from the remainder above that bit alone, which is below
  // twice the divisor unless the quotient saturates, and then the bits are replaced anyway.
  for (genvar s = 0; s < BITS; s++) begin : g_stage
    localparam int J = BITS - 1 - s;  // quotient bit of this stage
    logic [PART_W:0] trial;
    logic            take;

    // The borrow of the trial subtraction is the comparison, so no comparator is built.
    assign trial = {1'b0, part_r[s]} - (PART_W + 1)'(den_r[s]);
    assign take  = !trial[PART_W];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        q_r[s+1]   <= '0;
        neg_r[s+1] <= 1'b0;
        sat_r[s+1] <= 1'b0;
        vld_r[s+1] <= 1'b0;
        tag_r[s+1] <= '0;
      end else begin
        q_r[s+1]   <= q_r[s] | (BITS'(take) << J);
        neg_r[s+1] <= neg_r[s];
        sat_r[s+1] <= sat_r[s];
        vld_r[s+1] <= vld_r[s];
        tag_r[s+1] <= tag_r[s];
      end
    end

    if (s + 1 < BITS) begin : g_carry
      logic [DEN_W-1:0] rest;

      assign rest = take ? trial[DEN_W-1:0] : part_r[s][DEN_W-1:0];

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          part_r[s+1] <= '0;
          den_r[s+1]  <= DEN_ONE;
        end else begin
          part_r[s+1] <= {rest, low_r[s][BITS-1]};
          den_r[s+1]  <= den_r[s];
        end
      end
    end

    if (s + 2 < BITS) begin : g_low
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          low_r[s+1] <= '0;
        end else begin
          low_r[s+1] <= low_r[s] << 1;
        end
      end
    end
  end

  // SIGN AND SATURATION
  logic [BITS-1:0] q_mag;
  assign q_mag = sat_r[BITS] ? Q_MAX : q_r[BITS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_q   <= '0;
      o_sat <= 1'b0;
      o_vld <= 1'b0;
      o_tag <= '0;
    end else begin
      o_q   <= neg_r[BITS] ? -$signed({1'b0, q_mag}) : $signed({1'b0, q_mag});
      o_sat <= sat_r[BITS];
      o_vld <= vld_r[BITS];
      o_tag <= tag_r[BITS];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vld |-> ##LATENCY o_vld)
  else $error("fgr_div: result missing %0d clocks after its input", LATENCY);

  a_quotient_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vld |-> o_q != $signed(
      {1'b1, {BITS{1'b0}}}
  ))
  else $error("fgr_div: quotient outside the symmetric range");
`endif

endmodule
