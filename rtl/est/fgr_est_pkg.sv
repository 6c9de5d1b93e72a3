// Types and arithmetic helpers shared by the estimation modules.
package fgr_est_pkg;
  import fgr_pkg::*;

  // WIDTHS
  localparam int ACC_W = 26;  // channel and image sums
  localparam int KPROD_W = ACC_W + 17;  // A K of the wanted-only read-out
  localparam int WORD_W = 4 * ACC_W + 3;
  localparam int GAIN_W = 16;  // symbol gain, u2.14
  localparam int GQ_W = 17;  // common gain, u3.14
  localparam int TERM_W = 21;  // aligned CORDIC output
  localparam int LS_T_W = 18;  // read-out value before the common gain
  localparam int WIDE_X_W = 18;  // wide shared products, x operand
  localparam int WIDE_Y_W = 18;  // wide shared products, y operand
  localparam int WIDE_P_W = WIDE_X_W + WIDE_Y_W;
  localparam int MOMENT_W = 34;  // one pair's moment terms
  localparam int RATIO_W = 44;  // moment sums per chain and window
  localparam int RHO_LAT = 10;  // stream request to its image ratio

  // TYPES
  typedef struct packed {
    logic signed [ACC_W-1:0] re;
    logic signed [ACC_W-1:0] im;
  } acc_t;

  typedef struct packed {
    logic    null_tone;
    fgr_uv_e code;
    acc_t    ap;
    acc_t    aq;
  } word_t;

  typedef struct packed {
    logic signed [TERM_W-1:0] re;
    logic signed [TERM_W-1:0] im;
  } term_t;

  typedef struct packed {
    logic signed [WIDE_X_W-1:0] re;
    logic signed [WIDE_X_W-1:0] im;
  } wide_t;

  // WEIGHT DIVISIONS ON THE SHARED DIVIDER
  localparam int WDIV_NUM_W = 21;
  localparam int WDIV_DEN_W = 20;
  localparam int WDIV_Q_W = 18;
  localparam int WDIV_TAG_W = 4;

  typedef struct packed {
    logic                         vld;
    logic signed [WDIV_NUM_W-1:0] num;
    logic [WDIV_DEN_W-1:0]        den;
    logic [WDIV_TAG_W-1:0]        tag;
  } wdiv_req_t;

  typedef struct packed {
    logic                       vld;
    logic signed [WDIV_Q_W-1:0] q;
    logic [WDIV_TAG_W-1:0]      tag;
  } wdiv_rsp_t;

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

  // CHAIN ORDER
  function automatic logic [CHAIN_W-1:0] lowest_chain(logic [MAX_CHAINS-1:0] mask);
    for (int c = 0; c < MAX_CHAINS; c++) begin
      if (mask[c]) begin
        return CHAIN_W'(c);
      end
    end
    return '0;
  endfunction

  function automatic logic [CHAIN_W-1:0] highest_chain(logic [MAX_CHAINS-1:0] mask);
    for (int c = MAX_CHAINS - 1; c >= 0; c--) begin
      if (mask[c]) begin
        return CHAIN_W'(c);
      end
    end
    return '0;
  endfunction

  // the lowest enabled chain above the current one, or the current one at the top
  function automatic logic [CHAIN_W-1:0] chain_after(logic [MAX_CHAINS-1:0] mask,
                                                     logic [CHAIN_W-1:0] chain);
    for (int c = 0; c < MAX_CHAINS; c++) begin
      if (mask[c] && CHAIN_W'(c) > chain) begin
        return CHAIN_W'(c);
      end
    end
    return chain;
  endfunction

  // ROUNDING
  function automatic logic signed [15:0] sat16(logic signed [KPROD_W:0] value);
    if (value > 32767) begin
      return 16'sd32767;
    end else if (value < -32768) begin
      return -16'sd32768;
    end
    return 16'(value);
  endfunction

  // sat16(rnd(value, shift)) with rnd(x, 0) = x
  function automatic logic signed [15:0] round_sat16(logic signed [KPROD_W-1:0] value,
                                                     logic [5:0] shift);
    logic signed [KPROD_W:0] biased;
    biased = (KPROD_W + 1)'(value);
    if (shift != '0) begin
      biased = biased + ((KPROD_W + 1)'(1) <<< (shift - 6'd1));
    end
    return sat16(biased >>> shift);
  endfunction

  function automatic fgr_cplx_t round_acc_c(acc_t value, logic [5:0] shift);
    return
    '{re: round_sat16(KPROD_W'(value.re), shift), im: round_sat16(KPROD_W'(value.im), shift)}
    ;
  endfunction

endpackage
