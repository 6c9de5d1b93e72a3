// Random and corner traffic on one complex multiplier against integer arithmetic.
module cmult_bench #(
    parameter int A_W    = 16,
    parameter int B_W    = 16,
    parameter int OUT_W  = 16,
    parameter int SHIFT  = 15,
    parameter int CYCLES = 20000
) (
    input  logic i_clk,
    output int   o_errors,
    output int   o_checks,
    output int   o_sats,
    output logic o_done
);

  localparam int TAG_W = 16;
  localparam int LATENCY = 2;

  logic                    rst_n;
  logic                    vld;
  logic signed [  A_W-1:0] a_re;
  logic signed [  A_W-1:0] a_im;
  logic signed [  B_W-1:0] b_re;
  logic signed [  B_W-1:0] b_im;
  logic                    conj_b;
  logic        [TAG_W-1:0] tag;
  logic                    out_vld;
  logic signed [OUT_W-1:0] out_re;
  logic signed [OUT_W-1:0] out_im;
  logic                    out_sat;
  logic        [TAG_W-1:0] out_tag;

  fgr_cmult #(
      .A_W  (A_W),
      .B_W  (B_W),
      .OUT_W(OUT_W),
      .SHIFT(SHIFT),
      .TAG_W(TAG_W)
  ) u_dut (
      .i_clk   (i_clk),
      .i_rst_n (rst_n),
      .i_vld   (vld),
      .i_a_re  (a_re),
      .i_a_im  (a_im),
      .i_b_re  (b_re),
      .i_b_im  (b_im),
      .i_conj_b(conj_b),
      .i_tag   (tag),
      .o_vld   (out_vld),
      .o_re    (out_re),
      .o_im    (out_im),
      .o_sat   (out_sat),
      .o_tag   (out_tag)
  );

  typedef struct {
    longint re;
    longint im;
    bit     sat;
    int     tag;
  } entry_t;

  entry_t expected[$];

  task automatic fail(string what);
    o_errors++;
    if (o_errors < 10) begin
      $display("cmult %0d/%0d/%0d/%0d: %s", A_W, B_W, OUT_W, SHIFT, what);
    end
  endtask

  // REFERENCE
  function automatic longint scale(longint value, output bit sat);
    longint top;
    longint result;
    top = (64'sd1 <<< (OUT_W - 1)) - 1;
    // round half up: floor(value / 2^SHIFT + 1/2)
    result = (SHIFT == 0) ? value : (value + (64'sd1 <<< (SHIFT - 1))) >>> SHIFT;
    sat = result > top || result < -top - 1;
    return (result > top) ? top : (result < -top - 1) ? -top - 1 : result;
  endfunction

  function automatic longint pick(int bits, int kind);
    longint top;
    top = (64'sd1 <<< (bits - 1)) - 1;
    case (kind)
      0: return -top - 1;
      1: return top;
      2: return 0;
      default: return longint'($urandom_range(32'(2 * top + 1))) - top - 1;
    endcase
  endfunction

  always @(posedge i_clk) begin
    if (rst_n && out_vld) begin
      entry_t e;
      o_checks++;
      if (expected.size() == 0) begin
        fail("output with no input");
      end else begin
        e = expected.pop_front();
        if (out_sat) o_sats++;
        if (longint'(out_re) != e.re || longint'(out_im) != e.im || out_sat != e.sat
            || 32'(out_tag) != e.tag) begin
          fail($sformatf(
               "got (%0d,%0d) sat %0d expected (%0d,%0d) sat %0d",
               out_re,
               out_im,
               out_sat,
               e.re,
               e.im,
               e.sat
               ));
        end
      end
    end
  end

  // STIMULUS
  initial begin
    o_errors = 0;
    o_checks = 0;
    o_sats = 0;
    o_done = 1'b0;
    rst_n = 1'b0;
    vld = 1'b0;
    a_re = '0;
    a_im = '0;
    b_re = '0;
    b_im = '0;
    conj_b = 1'b0;
    tag = '0;
    repeat (3) @(posedge i_clk);
    #1;
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      entry_t e;
      bit     sat_re;
      bit     sat_im;
      longint ar;
      longint ai;
      longint br;
      longint bi;
      if (cycle == CYCLES / 2) begin
        rst_n = 1'b0;
        vld   = 1'b1;
        @(posedge i_clk);
        #1;
        expected.delete();
        rst_n = 1'b1;
      end
      vld = $urandom_range(7) != 0;
      conj_b = $urandom_range(1);
      a_re = A_W'(pick(A_W, ($urandom_range(3) == 0) ? $urandom_range(2) : 3));
      a_im = A_W'(pick(A_W, ($urandom_range(3) == 0) ? $urandom_range(2) : 3));
      b_re = B_W'(pick(B_W, ($urandom_range(3) == 0) ? $urandom_range(2) : 3));
      b_im = B_W'(pick(B_W, ($urandom_range(3) == 0) ? $urandom_range(2) : 3));
      if ($urandom_range(3) == 0) begin
        // small operands make exact ties of the rounding
        a_re = A_W'($signed($urandom_range(16)) - 8);
        a_im = A_W'($signed($urandom_range(16)) - 8);
        b_re = B_W'(($signed($urandom_range(16)) - 8) <<< (SHIFT > 4 ? SHIFT - 4 : 0));
      end
      tag = TAG_W'(cycle);
      if (vld) begin
        ar = longint'(a_re);
        ai = longint'(a_im);
        br = longint'(b_re);
        bi = conj_b ? -longint'(b_im) : longint'(b_im);
        e.re = scale(ar * br - ai * bi, sat_re);
        e.im = scale(ar * bi + ai * br, sat_im);
        e.sat = sat_re || sat_im;
        e.tag = 32'(tag);
        expected.push_back(e);
      end
      @(posedge i_clk);
      #1;
    end
    vld = 1'b0;
    repeat (LATENCY + 2) @(posedge i_clk);
    if (expected.size() != 0) begin
      fail($sformatf("%0d results missing", expected.size()));
    end
    o_done = 1'b1;
  end

endmodule
