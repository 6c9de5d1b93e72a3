// Types and arithmetic helpers shared by the estimation modules.
package fgr_est_pkg;
  import fgr_pkg::*;

  // WIDTHS
  localparam int ACC_W = 22;  // even and odd accumulators
  localparam int SUM_W = 24;  // Ev + c Od
  localparam int PROD_W = SUM_W + 18;  // S K before rounding
  localparam int WORD_W = 4 * ACC_W + 3;
  localparam int MOMENT_W = 34;  // one pair's moment terms
  localparam int RATIO_W = 44;  // moment sums per chain and window
  localparam int RHO_LAT = 22;  // stream request to its image ratio

  // TYPES
  typedef struct packed {
    logic signed [ACC_W-1:0] re;
    logic signed [ACC_W-1:0] im;
  } acc_t;

  typedef struct packed {
    logic    null_tone;
    fgr_uv_e code;
    acc_t    even;
    acc_t    odd;
  } word_t;

  typedef struct packed {
    logic signed [SUM_W-1:0] re;
    logic signed [SUM_W-1:0] im;
  } sum_t;

  typedef struct packed {
    logic signed [PROD_W-1:0] re;
    logic signed [PROD_W-1:0] im;
  } prod_t;

  // READ-OUT BEAT CONTROL
  typedef struct packed {
    logic               vld;
    logic               last;
    logic [ENTRY_W-1:0] entry;
    logic [CHAIN_W-1:0] chain;
    logic [TONE_W-1:0]  k;
    fgr_entry_e         kind;
    fgr_tone_e          kind_lo;
    fgr_tone_e          kind_hi;
  } read_ctl_t;

  // LS SUMS
  function automatic sum_t sum_p(acc_t even, acc_t odd, logic doubled);
    sum_t result;
    result.re = SUM_W'(even.re) + (SUM_W'(odd.re) <<< doubled);
    result.im = SUM_W'(even.im) + (SUM_W'(odd.im) <<< doubled);
    return result;
  endfunction

  function automatic sum_t sum_q(acc_t even, acc_t odd, logic doubled);
    sum_t result;
    result.re = SUM_W'(even.re) - (SUM_W'(odd.re) <<< doubled);
    result.im = SUM_W'(even.im) - (SUM_W'(odd.im) <<< doubled);
    return result;
  endfunction

  // ROUNDING
  function automatic logic signed [15:0] sat16(logic signed [PROD_W:0] value);
    if (value > 32767) begin
      return 16'sd32767;
    end else if (value < -32768) begin
      return -16'sd32768;
    end
    return 16'(value);
  endfunction

  function automatic logic signed [15:0] round_sat16(logic signed [PROD_W-1:0] value,
                                                     logic [5:0] shift);
    logic signed [PROD_W:0] biased;
    biased = (PROD_W + 1)'(value) + ((PROD_W + 1)'(1) <<< (shift - 6'd1));
    return sat16(biased >>> shift);
  endfunction

  // Equal to round_sat16(value * 65536, 16 + shift), because K = 65536 only moves the
  // rounding point.
  function automatic logic signed [15:0] round_sat16_unit(logic signed [SUM_W-1:0] value,
                                                          logic [4:0] shift);
    logic signed [PROD_W:0] biased;
    biased = (PROD_W + 1)'(value);
    if (shift != '0) begin
      biased = biased + ((PROD_W + 1)'(1) <<< (shift - 5'd1));
    end
    return sat16(biased >>> shift);
  endfunction

  function automatic fgr_cplx_t round_c(prod_t value, logic [5:0] shift);
    return '{re: round_sat16(value.re, shift), im: round_sat16(value.im, shift)};
  endfunction

  function automatic fgr_cplx_t round_unit_c(sum_t value, logic [4:0] shift);
    return '{re: round_sat16_unit(value.re, shift), im: round_sat16_unit(value.im, shift)};
  endfunction

endpackage
