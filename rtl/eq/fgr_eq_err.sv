// LMS error of one rotated output, taken back into the combiner's frame.
module fgr_eq_err
  import fgr_pkg::*;
  import fgr_eq_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_vld,
    input  fgr_cplx_t               i_y,
    input  fgr_mod_e                i_mod,
    input  logic                    i_pilot,
    input  fgr_uv_e                 i_pilot_value,
    input  logic                    i_hi,
    input  logic                    i_end,
    input  logic       [ENTRY_W+1:0] i_route,  // pilot, pilot entry and entry, passed along
    input  logic       [TURN_W-1:0] i_turn,
    input  logic                    i_img_on,
    input  logic       [TURN_W-1:0] i_psi_turn,
    output logic                    o_vld,
    output logic                    o_hi,
    output logic                    o_end,
    output logic       [ENTRY_W+1:0] o_route,
    output grad_t                   o_g,
    output grad_t                   o_gi,
    output logic                    o_busy
);

  // FORMATS
  localparam int DIFF_W = SAMPLE_W + 2;
  localparam int UNIT = 8192;

  typedef logic signed [ERR_W-1:0] err_t;
  typedef logic signed [DIFF_W-1:0] diff_t;

  // DECISION
  logic signed [SAMPLE_W:0] slice_re;
  logic signed [SAMPLE_W:0] slice_im;
  diff_t                    dec_re;
  diff_t                    dec_im;

  fgr_demap_slice u_slice (
      .i_x  (i_y),
      .i_mod(i_mod),
      .o_re (slice_re),
      .o_im (slice_im)
  );

  always_comb begin
    dec_re = DIFF_W'(slice_re);
    dec_im = DIFF_W'(slice_im);
    if (i_pilot) begin
      case (i_pilot_value)
        UV_P1: begin
          dec_re = DIFF_W'(UNIT);
          dec_im = '0;
        end
        UV_M1: begin
          dec_re = -DIFF_W'(UNIT);
          dec_im = '0;
        end
        UV_PJ: begin
          dec_re = '0;
          dec_im = DIFF_W'(UNIT);
        end
        default: begin
          dec_re = '0;
          dec_im = -DIFF_W'(UNIT);
        end
      endcase
    end
  end

  // ROUNDED ERROR
  function automatic err_t round_error(diff_t decision, logic signed [SAMPLE_W-1:0] value);
    diff_t diff;
    diff_t rounded;
    diff = decision - DIFF_W'(value);
    rounded = (diff + DIFF_W'(16)) >>> 5;
    if (rounded > DIFF_W'(127)) begin
      return 8'sd127;
    end else if (rounded < -DIFF_W'(128)) begin
      return -8'sd128;
    end
    return ERR_W'(rounded);
  endfunction

  logic              e1_vld;
  logic              e1_hi;
  logic              e1_end;
  logic [ENTRY_W+1:0] e1_route;
  logic              e1_img_on;
  err_t              e1_re;
  err_t              e1_im;
  logic [TURN_W-1:0] e1_turn;
  logic [TURN_W-1:0] e1_turn_img;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e1_vld <= 1'b0;
      e1_hi <= 1'b0;
      e1_end <= 1'b0;
      e1_route <= '0;
      e1_img_on <= 1'b0;
      e1_re <= '0;
      e1_im <= '0;
      e1_turn <= '0;
      e1_turn_img <= '0;
    end else begin
      e1_vld <= i_vld;
      e1_hi <= i_hi;
      e1_end <= i_end;
      e1_route <= i_route;
      e1_img_on <= i_img_on;
      e1_re <= round_error(dec_re, i_y.re);
      e1_im <= round_error(dec_im, i_y.im);
      e1_turn <= i_turn;
      e1_turn_img <= i_turn - i_psi_turn;
    end
  end

  // TURN INTO THE COMBINER'S FRAME
  // Three multiplies, C (q.re + q.im), q.re (S - C) and q.im (C + S), give the real part as
  // the first less the third and the imaginary part as the first plus the second.
  localparam int TP_W = ERR_W + TRIG_W + 1;

  typedef struct packed {
    logic signed [TP_W-1:0] first;
    logic signed [TP_W-1:0] second;
    logic signed [TP_W-1:0] third;
  } turn_prod_t;

  function automatic turn_prod_t turn_products(err_t re, err_t im, turn_t turn);
    logic signed [ERR_W:0] q_sum;
    logic signed [TRIG_W:0] t_diff;
    logic signed [TRIG_W:0] t_sum;
    turn_prod_t result;
    q_sum = (ERR_W + 1)'(re) + (ERR_W + 1)'(im);
    t_diff = (TRIG_W + 1)'(turn.sin) - (TRIG_W + 1)'(turn.cos);
    t_sum = (TRIG_W + 1)'(turn.cos) + (TRIG_W + 1)'(turn.sin);
    result.first = turn.cos * q_sum;
    result.second = re * t_diff;
    result.third = im * t_sum;
    return result;
  endfunction

  function automatic grad_t turn_sums(turn_prod_t products, logic conj);
    logic signed [TP_W:0] sum_re;
    logic signed [TP_W:0] sum_im;
    grad_t result;
    sum_re = (TP_W + 1)'(products.first) - (TP_W + 1)'(products.third) + 19'sd64;
    sum_im = (TP_W + 1)'(products.first) + (TP_W + 1)'(products.second) + 19'sd64;
    result.re = GRAD_W'(sum_re >>> 7);
    result.im = GRAD_W'(sum_im >>> 7);
    if (conj) begin
      result.im = -result.im;
    end
    return result;
  endfunction

  logic       e2_vld;
  logic       e2_hi;
  logic       e2_end;
  logic [ENTRY_W+1:0] e2_route;
  logic       e2_img_on;
  turn_prod_t e2_g;
  turn_prod_t e2_gi;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e2_vld <= 1'b0;
      e2_hi <= 1'b0;
      e2_end <= 1'b0;
      e2_route <= '0;
      e2_img_on <= 1'b0;
      e2_g <= '0;
      e2_gi <= '0;
    end else begin
      e2_vld <= e1_vld;
      e2_hi <= e1_hi;
      e2_end <= e1_end;
      e2_route <= e1_route;
      e2_img_on <= e1_img_on;
      e2_g <= turn_products(e1_re, e1_im, turn_of(e1_turn));
      e2_gi <= turn_products(e1_re, e1_im, turn_of(e1_turn_img));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_vld <= 1'b0;
      o_hi <= 1'b0;
      o_end <= 1'b0;
      o_route <= '0;
      o_g <= '0;
      o_gi <= '0;
    end else begin
      o_vld <= e2_vld;
      o_hi <= e2_hi;
      o_end <= e2_end;
      o_route <= e2_route;
      o_g <= turn_sums(e2_g, e2_hi);
      o_gi <= e2_img_on ? turn_sums(e2_gi, e2_hi) : '0;
    end
  end

  assign o_busy = e1_vld || e2_vld || o_vld;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_grad_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_vld |-> (o_g.re >= -9'sd182 && o_g.re <= 9'sd182 && o_g.im >= -9'sd182 && o_g.im <= 9'sd182))
  else $error("fgr_eq_err: turned error outside -182..182");
`endif

endmodule
