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
  // the quotient saturates, and a saturated quotient is replaced at the end.
  part_t                               part_r;
  logic  [       LOW_W-1:0]            low_r;  // dividend bits still to come, next one on top
  logic  [       TOTAL-1:0]            q_r;
  logic                                sat_r;

  part_t [BITS_PER_CLOCK:0]            part_step;
  logic  [BITS_PER_CLOCK:0][LOW_W-1:0] low_step;
  logic  [BITS_PER_CLOCK:0][TOTAL-1:0] q_step;

  assign part_step[0] = part_r;
  assign low_step[0]  = low_r;
  assign q_step[0]    = q_r;

  for (genvar s = 0; s < BITS_PER_CLOCK; s++) begin : g_step
    logic [ PART_W:0] trial;
    logic             take;
    logic [DEN_W-1:0] rest;

    assign trial = {1'b0, part_step[s]} - (PART_W + 1)'(den_r);
    assign take = !trial[PART_W];
    assign rest = take ? trial[DEN_W-1:0] : part_step[s][DEN_W-1:0];
    assign part_step[s+1] = {rest, low_step[s][LOW_W-1]};
    assign low_step[s+1] = low_step[s] << 1;
    assign q_step[s+1] = {q_step[s][TOTAL-2:0], take};
  end

  logic [BITS-1:0] q_mag;
  assign q_mag = sat_r ? Q_MAX : q_step[BITS_PER_CLOCK][BITS-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_r <= '0;
      low_r  <= '0;
      q_r    <= '0;
      sat_r  <= 1'b0;
    end else if (state_r == LOAD) begin
      part_r <= part_t'(dividend >> (TOTAL - 1));
      low_r  <= LOW_W'(dividend << (LOW_W - (TOTAL - 1)));
      q_r    <= '0;
      sat_r  <= dividend >= limit;
    end else if (state_r == RUN) begin
      part_r <= part_step[BITS_PER_CLOCK];
      low_r  <= low_step[BITS_PER_CLOCK];
      q_r    <= q_step[BITS_PER_CLOCK];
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
