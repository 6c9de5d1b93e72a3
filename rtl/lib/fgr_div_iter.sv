// Iterative restoring divider with the results of fgr_div.
module fgr_div_iter #(
    parameter int NUM_W          = 32,
    parameter int DEN_W          = 32,
    parameter int Q_W            = 16,
    parameter int FRAC           = 12,
    parameter int BITS_PER_CLOCK = 2,
    parameter int TAG_W          = 1
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_vld,
    output logic                    o_ready,
    input  logic signed [NUM_W-1:0] i_num,
    input  logic        [DEN_W-1:0] i_den,
    input  logic        [DEN_W-1:0] i_den_min,
    input  logic        [TAG_W-1:0] i_tag,
    output logic                    o_vld,
    output logic signed [  Q_W-1:0] o_q,
    output logic                    o_sat,
    output logic        [TAG_W-1:0] o_tag
);

  // INTERNAL FORMATS
  localparam int BITS = Q_W - 1;  // quotient magnitude bits
  localparam int ROUNDS = (BITS + BITS_PER_CLOCK - 1) / BITS_PER_CLOCK;
  localparam int TOTAL = ROUNDS * BITS_PER_CLOCK;  // quotient bits decided, zero-padded on top
  localparam int LATENCY = ROUNDS + 2;
  localparam int DIVIDEND_W = NUM_W + FRAC;
  localparam int LIMIT_W = DEN_W + BITS;
  localparam int REM_W = ((DIVIDEND_W > LIMIT_W) ? DIVIDEND_W : LIMIT_W) + 1;
  localparam int PART_W = DEN_W + 1;
  localparam int LOW_W = (TOTAL > 1) ? TOTAL - 1 : 1;
  localparam int COUNT_W = $clog2(ROUNDS + 1);
  localparam logic [BITS-1:0] Q_MAX = '1;
  localparam logic [DEN_W-1:0] DEN_ONE = {{(DEN_W - 1) {1'b0}}, 1'b1};

  typedef logic [REM_W-1:0] rem_t;
  typedef logic [PART_W-1:0] part_t;
  typedef enum logic [1:0] {
    IDLE,
    LOAD,
    RUN
  } state_t;

  state_t state_r;
  state_t state_nxt;
  logic [COUNT_W-1:0] count_r;
  logic ready_r;
  logic take_in;

  assign take_in = i_vld && ready_r;
  assign o_ready = ready_r;

  // OPERANDS
  logic [NUM_W-1:0] magnitude_r;
  logic [DEN_W-1:0] den_r;
  logic             neg_r;
  logic [TAG_W-1:0] tag_r;
  logic [DEN_W-1:0] den_floor;

  assign den_floor = (i_den_min > i_den) ? i_den_min : i_den;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      magnitude_r <= '0;
      den_r       <= DEN_ONE;
      neg_r       <= 1'b0;
      tag_r       <= '0;
    end else if (take_in) begin
      magnitude_r <= i_num[NUM_W-1] ? $unsigned(-i_num) : $unsigned(i_num);
      den_r       <= (den_floor == '0) ? DEN_ONE : den_floor;
      neg_r       <= i_num[NUM_W-1];
      tag_r       <= i_tag;
    end
  end

  // OVERFLOW CHECK AND FIRST REMAINDER
  rem_t dividend;
  rem_t limit;

  assign dividend = rem_t'(magnitude_r) << FRAC;
  assign limit = rem_t'(den_r) << BITS;

  // RESTORING ROUNDS
  // As in fgr_div, the remainder above the next quotient bit is below twice the divisor unless
  // the quotient saturates, and a saturated quotient is replaced at the end. A round makes the
  // BITS_PER_CLOCK restoring steps at once: the partial remainder with the round's other dividend
  // bits appended is compared with every multiple m * d below 2^BITS_PER_CLOCK * d in parallel,
  // and the largest m that fits is the round's quotient digit. This gives exactly the serial
  // steps, with one subtraction and a select in series instead of one per step.
  localparam int STEP = BITS_PER_CLOCK;
  localparam int MULTIPLES = (1 << STEP) - 1;
  localparam int X_W = DEN_W + STEP;  // partial remainder with the round's bits, below 2^STEP d

  typedef logic [X_W-1:0] wide_t;

  part_t                  part_r;
  logic  [     LOW_W-1:0] low_r;  // dividend bits still to come, next one on top
  logic                   sat_r;
  wide_t [   MULTIPLES:1] multiple;  // m * d, registered for m > 1

  wide_t                  x_round;
  logic  [   MULTIPLES:1] fits;
  wide_t [   MULTIPLES:0] rest_of;
  logic  [      STEP-1:0] digit;
  logic  [     DEN_W-1:0] rest;

  logic  [LOW_W+STEP-1:0] low_ext;

  assign low_ext = {low_r, STEP'(0)};

  if (STEP > 1) begin : g_wide
    assign x_round = {part_r, low_ext[LOW_W+STEP-1-:STEP-1]};
  end else begin : g_narrow
    assign x_round = part_r;
  end

  assign rest_of[0] = x_round;

  for (genvar m = 1; m <= MULTIPLES; m++) begin : g_multiple
    logic [X_W:0] trial;

    assign trial = {1'b0, x_round} - {1'b0, multiple[m]};
    assign fits[m] = !trial[X_W];
    assign rest_of[m] = trial[X_W-1:0];
  end

  always_comb begin
    digit = '0;
    for (int m = 1; m <= MULTIPLES; m++) begin
      if (fits[m]) digit = STEP'(m);
    end
  end

  assign rest = DEN_W'(rest_of[digit]);

  // Only the low BITS quotient bits are kept, because the padding bits above them are zero
  // unless the quotient saturates.
  logic [BITS-1:0] q_mag;
  logic [BITS-1:0] q_round;

  if (BITS > STEP) begin : g_more_rounds
    logic [BITS-STEP-1:0] q_r;

    assign q_round = {q_r, digit};

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        q_r <= '0;
      end else if (state_r == LOAD) begin
        q_r <= '0;
      end else if (state_r == RUN) begin
        q_r <= q_round[BITS-STEP-1:0];
      end
    end
  end else begin : g_one_round
    assign q_round = BITS'(digit);
  end

  assign q_mag = sat_r ? Q_MAX : q_round;

  // Multiples of the divisor as sums of shifted copies, so no multiplier is built.
  function automatic wide_t times(logic [DEN_W-1:0] value, int m);
    wide_t sum;
    sum = '0;
    for (int b = 0; b < STEP; b++) begin
      if (m[b]) sum = sum + (wide_t'(value) << b);
    end
    return sum;
  endfunction

  // d itself is held in den_r, so only the larger multiples get registers.
  assign multiple[1] = wide_t'(den_r);

  for (genvar m = 2; m <= MULTIPLES; m++) begin : g_multiple_reg
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        multiple[m] <= '0;
      end else if (state_r == LOAD) begin
        multiple[m] <= times(den_r, m);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_r <= '0;
      low_r  <= '0;
      sat_r  <= 1'b0;
    end else if (state_r == LOAD) begin
      part_r <= part_t'(dividend >> (TOTAL - 1));
      low_r  <= LOW_W'(dividend << (LOW_W - (TOTAL - 1)));
      sat_r  <= dividend >= limit;
    end else if (state_r == RUN) begin
      part_r <= {rest[DEN_W-1:0], low_ext[LOW_W]};
      low_r  <= low_r << STEP;
    end
  end

  // CONTROL
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      IDLE: if (take_in) state_nxt = LOAD;
      LOAD: state_nxt = RUN;
      RUN: if (count_r == COUNT_W'(1)) state_nxt = IDLE;
      default: state_nxt = IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= IDLE;
      count_r <= '0;
      ready_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      count_r <= (state_r == LOAD) ? COUNT_W'(ROUNDS) : count_r - COUNT_W'(state_r == RUN);
      ready_r <= state_nxt == IDLE;
    end
  end

  // SIGN AND SATURATION
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_q   <= '0;
      o_sat <= 1'b0;
      o_vld <= 1'b0;
      o_tag <= '0;
    end else begin
      o_vld <= 1'b0;
      if (state_r == RUN && count_r == COUNT_W'(1)) begin
        o_q   <= neg_r ? -$signed({1'b0, q_mag}) : $signed({1'b0, q_mag});
        o_sat <= sat_r;
        o_vld <= 1'b1;
        o_tag <= tag_r;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_in |-> ##LATENCY o_vld)
  else $error("fgr_div_iter: result missing %0d clocks after its input", LATENCY);

  a_ready_after_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vld |-> o_ready)
  else $error("fgr_div_iter: not ready after its result");

  a_quotient_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vld |-> o_q != $signed(
      {1'b1, {BITS{1'b0}}}
  ))
  else $error("fgr_div_iter: quotient outside the symmetric range");
`endif

endmodule
