// Random and corner traffic on one iterative divider against integer division in the testbench.
module div_bench #(
    parameter int NUM_W          = 32,
    parameter int DEN_W          = 32,
    parameter int Q_W            = 16,
    parameter int FRAC           = 12,
    parameter int CYCLES         = 20000,
    parameter int BITS_PER_CLOCK = 2
) (
    input  logic i_clk,
    output int   o_errors,
    output int   o_checks,
    output int   o_sats,
    output logic o_done
);

  localparam int TAG_W = 16;
  localparam int ROUNDS = (Q_W - 1 + BITS_PER_CLOCK - 1) / BITS_PER_CLOCK;
  localparam int LATENCY = ROUNDS + 2;

  logic                    rst_n;
  logic                    vld;
  logic                    ready;
  logic signed [NUM_W-1:0] num;
  logic        [DEN_W-1:0] den;
  logic        [DEN_W-1:0] den_min;
  logic        [TAG_W-1:0] tag;
  logic                    out_vld;
  logic signed [  Q_W-1:0] out_q;
  logic                    out_sat;
  logic        [TAG_W-1:0] out_tag;

  fgr_div_iter #(
      .NUM_W         (NUM_W),
      .DEN_W         (DEN_W),
      .Q_W           (Q_W),
      .FRAC          (FRAC),
      .BITS_PER_CLOCK(BITS_PER_CLOCK),
      .TAG_W         (TAG_W)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (rst_n),
      .i_vld    (vld),
      .o_ready  (ready),
      .i_num    (num),
      .i_den    (den),
      .i_den_min(den_min),
      .i_tag    (tag),
      .o_vld    (out_vld),
      .o_q      (out_q),
      .o_sat    (out_sat),
      .o_tag    (out_tag)
  );

  typedef struct {
    longint q;
    bit     sat;
    int     tag;
    longint num;
    longint den;
    longint den_min;
  } entry_t;

  entry_t expected[$];

  task automatic fail(string what);
    o_errors++;
    if (o_errors < 10) begin
      $display("div %0d/%0d/%0d/%0d/%0d: %s", NUM_W, DEN_W, Q_W, FRAC, BITS_PER_CLOCK, what);
    end
  endtask

  // REFERENCE
  function automatic entry_t reference(longint n, longint d, longint d_min);
    entry_t e;
    longint d_eff;
    longint top;
    longint mag;
    d_eff = (d > d_min) ? d : d_min;
    if (d_eff == 0) d_eff = 1;
    top   = (64'sd1 <<< (Q_W - 1)) - 1;
    mag   = ((n < 0) ? -n : n) * (64'sd1 <<< FRAC) / d_eff;
    e.sat = mag > top;
    if (e.sat) mag = top;
    e.q = (n < 0) ? -mag : mag;
    e.num = n;
    e.den = d;
    e.den_min = d_min;
    return e;
  endfunction

  function automatic longint random_bits(int bits);
    longint value;
    int     length;
    length = $urandom_range(bits);
    value  = (longint'($urandom) << 32) | longint'($urandom);
    return (length == 0) ? 0 : value & ((64'sd1 <<< length) - 1);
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
        if (longint'(out_q) != e.q || out_sat != e.sat || 32'(out_tag) != e.tag) begin
          fail($sformatf(
               "%0d / max(%0d, %0d) got %0d sat %0d tag %0d expected %0d sat %0d tag %0d",
               e.num,
               e.den,
               e.den_min,
               out_q,
               out_sat,
               out_tag,
               e.q,
               e.sat,
               e.tag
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
    num = '0;
    den = '0;
    den_min = '0;
    tag = '0;
    repeat (3) @(posedge i_clk);
    #1;
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      entry_t e;
      if (cycle == CYCLES / 2) begin
        rst_n = 1'b0;
        vld   = 1'b1;
        @(posedge i_clk);
        #1;
        expected.delete();
        rst_n = 1'b1;
      end
      vld = $urandom_range(7) != 0;
      num = NUM_W'(random_bits(NUM_W));
      den = DEN_W'(random_bits(DEN_W));
      den_min = ($urandom_range(1) == 0) ? '0 : DEN_W'(random_bits(DEN_W));
      case ($urandom_range(
          15
      ))
        0: num = {1'b1, {(NUM_W - 1) {1'b0}}};
        1: num = {1'b0, {(NUM_W - 1) {1'b1}}};
        2: den = '0;
        3: den = '1;
        4: begin
          // quotients on either side of the saturation point
          den = DEN_W'($urandom_range(1, 1000));
          num = NUM_W'((longint'(den) << (Q_W - 1 - FRAC)) - $urandom_range(1));
          if ($urandom_range(1) == 1) num = -num;
          den_min = '0;
        end
        default: ;
      endcase
      tag = TAG_W'(cycle);
      if (vld && ready) begin
        e = reference(longint'(num), longint'(den), longint'(den_min));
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
