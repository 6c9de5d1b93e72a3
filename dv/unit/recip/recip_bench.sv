// Reciprocal and saturating quotient against a model of the library section and real division.
module recip_bench #(
    parameter int NUM_W  = 32,
    parameter int DEN_W  = 32,
    parameter int Q_W    = 16,
    parameter int FRAC   = 12,
    parameter int CYCLES = 20000,
    parameter bit SWEEP  = 1'b0
) (
    input  logic i_clk,
    output int   o_errors,
    output int   o_checks,
    output real  o_recip_err,
    output real  o_quot_err,
    output logic o_done
);

  localparam int TAG_W = 16;
  localparam int SHIFT_W = (DEN_W > 1) ? $clog2(DEN_W) : 1;
  localparam int RECIP_LATENCY = 4;
  localparam int MUL_LATENCY = 3;
  localparam longint Q_MAX = (64'sd1 <<< (Q_W - 1)) - 1;

  logic                      rst_n;
  logic                      vld;
  logic signed [  NUM_W-1:0] num;
  logic        [  DEN_W-1:0] den;
  logic        [  DEN_W-1:0] den_min;
  logic        [  TAG_W-1:0] tag;
  logic                      recip_vld;
  logic        [       17:0] recip_mant;
  logic        [SHIFT_W-1:0] recip_shift;
  logic                      recip_zero;
  logic        [  TAG_W-1:0] recip_tag;
  logic signed [  NUM_W-1:0] num_pipe    [RECIP_LATENCY];
  logic                      quot_vld;
  logic signed [    Q_W-1:0] quot_q;
  logic                      quot_sat;
  logic        [  TAG_W-1:0] quot_tag;

  fgr_recip #(
      .DEN_W(DEN_W),
      .TAG_W(TAG_W)
  ) u_recip (
      .i_clk    (i_clk),
      .i_rst_n  (rst_n),
      .i_vld    (vld),
      .i_den    (den),
      .i_den_min(den_min),
      .i_tag    (tag),
      .o_vld    (recip_vld),
      .o_mant   (recip_mant),
      .o_shift  (recip_shift),
      .o_zero   (recip_zero),
      .o_tag    (recip_tag)
  );

  // The numerator waits for its reciprocal, as a caller would delay it.
  always @(posedge i_clk) begin
    num_pipe[0] <= num;
    for (int i = 1; i < RECIP_LATENCY; i++) num_pipe[i] <= num_pipe[i-1];
  end

  fgr_recip_mul #(
      .NUM_W  (NUM_W),
      .Q_W    (Q_W),
      .FRAC   (FRAC),
      .SHIFT_W(SHIFT_W),
      .TAG_W  (TAG_W)
  ) u_mul (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_vld  (recip_vld),
      .i_num  (num_pipe[RECIP_LATENCY-1]),
      .i_mant (recip_mant),
      .i_shift(recip_shift),
      .i_tag  (recip_tag),
      .o_vld  (quot_vld),
      .o_q    (quot_q),
      .o_sat  (quot_sat),
      .o_tag  (quot_tag)
  );

  typedef struct {
    longint num;
    longint den;
    longint den_min;
    longint mant;
    longint shift;
    bit     zero;
    longint q;
    bit     sat;
    int     tag;
  } entry_t;

  entry_t recip_expected[$];
  entry_t quot_expected [$];

  task automatic fail(string what);
    o_errors++;
    if (o_errors < 10) begin
      $display("recip %0d/%0d/%0d/%0d: %s", NUM_W, DEN_W, Q_W, FRAC, what);
    end
  endtask

  // MODEL
  function automatic int leading_one(longint value);
    int position;
    position = 0;
    for (int b = 0; b < 63; b++) begin
      if (value[b]) position = b;
    end
    return position;
  endfunction

  function automatic longint normalize18(longint value, int lead);
    return (lead >= 17) ? (value >> (lead - 17)) : (value << (17 - lead));
  endfunction

  function automatic void model(ref entry_t e);
    longint d;
    longint d18;
    longint seed;
    longint delta;
    longint corr;
    longint magnitude;
    longint a18;
    longint product;
    longint q;
    int     lead;
    int     right;
    d = (e.den > e.den_min) ? e.den : e.den_min;
    e.zero = d == 0;
    if (d == 0) d = 1;
    lead = leading_one(d);
    d18 = normalize18(d, lead);
    seed = ((64'sd1 <<< 21) / (257 + 2 * ((d18 >> 10) & 127)) + 1) / 2;
    delta = ((64'sd1 <<< 29) - d18 * seed) >>> 5;
    corr = seed * delta;
    e.mant = seed * 64 + ((corr + (64'sd1 <<< 17)) >>> 18);
    e.shift = lead;

    magnitude = (e.num < 0) ? -e.num : e.num;
    e.q = 0;
    e.sat = 1'b0;
    if (magnitude != 0) begin
      lead = leading_one(magnitude);
      a18 = normalize18(magnitude, lead);
      product = a18 * e.mant;
      right = 35 - FRAC + int'(e.shift) - lead;
      if (right < 1) begin
        e.sat = 1'b1;
      end else if (right <= 36) begin
        q = (product + (64'sd1 <<< (right - 1))) >> right;
        e.sat = q > Q_MAX;
        e.q = e.sat ? 0 : q;
      end
      if (e.sat) e.q = Q_MAX;
      if (e.num < 0) e.q = -e.q;
    end
  endfunction

  function automatic longint random_bits(int bits);
    longint value;
    int     length;
    length = $urandom_range(bits);
    value  = (longint'($urandom) << 32) | longint'($urandom);
    return (length == 0) ? 0 : value & ((64'sd1 <<< length) - 1);
  endfunction

  function automatic real to_real(longint value);
    return real'(value);
  endfunction

  // CHECKS
  always @(posedge i_clk) begin
    if (rst_n && recip_vld) begin
      entry_t e;
      real    d;
      real    error;
      if (recip_expected.size() == 0) begin
        fail("reciprocal with no input");
      end else begin
        e = recip_expected.pop_front();
        if (longint'(recip_mant) != e.mant || longint'(recip_shift) != e.shift ||
            recip_zero != e.zero || 32'(recip_tag) != e.tag) begin
          fail($sformatf(
               "1 / max(%0d, %0d) got %0d shift %0d zero %0d expected %0d shift %0d zero %0d",
               e.den,
               e.den_min,
               recip_mant,
               recip_shift,
               recip_zero,
               e.mant,
               e.shift,
               e.zero
               ));
        end
        d = to_real((e.den > e.den_min) ? e.den : e.den_min);
        if (d < 1.0) d = 1.0;
        error = real'(recip_mant) * (2.0 ** (-18.0 - real'(recip_shift))) * d - 1.0;
        if (error < 0.0) error = -error;
        if (error > o_recip_err) o_recip_err = error;
      end
    end
  end

  always @(posedge i_clk) begin
    if (rst_n && quot_vld) begin
      entry_t e;
      real    d;
      real    exact;
      real    error;
      o_checks++;
      if (quot_expected.size() == 0) begin
        fail("quotient with no input");
      end else begin
        e = quot_expected.pop_front();
        if (longint'(quot_q) != e.q || quot_sat != e.sat || 32'(quot_tag) != e.tag) begin
          fail($sformatf(
               "%0d / max(%0d, %0d) got %0d sat %0d expected %0d sat %0d",
               e.num,
               e.den,
               e.den_min,
               quot_q,
               quot_sat,
               e.q,
               e.sat
               ));
        end

        // Error beyond the half LSB of the rounding, relative to the real quotient.
        d = to_real((e.den > e.den_min) ? e.den : e.den_min);
        if (d < 1.0) d = 1.0;
        exact = to_real(e.num) * (2.0 ** real'(FRAC)) / d;
        if (exact > real'(Q_MAX)) exact = real'(Q_MAX);
        if (exact < -real'(Q_MAX)) exact = -real'(Q_MAX);
        error = real'(quot_q) - exact;
        if (error < 0.0) error = -error;
        if (exact < 0.0) exact = -exact;
        if (exact >= 1.0) begin
          error = (error - 0.5) / exact;
          if (error > o_quot_err) o_quot_err = error;
        end
      end
    end
  end

  // STIMULUS
  initial begin
    longint sweep_den;
    o_errors = 0;
    o_checks = 0;
    o_recip_err = 0.0;
    o_quot_err = 0.0;
    o_done = 1'b0;
    rst_n = 1'b0;
    vld = 1'b0;
    num = '0;
    den = '0;
    den_min = '0;
    tag = '0;
    sweep_den = 64'sd1 <<< 17;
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
        recip_expected.delete();
        quot_expected.delete();
        rst_n = 1'b1;
      end
      vld = $urandom_range(7) != 0;
      num = NUM_W'(random_bits(NUM_W));
      den = DEN_W'(random_bits(DEN_W));
      den_min = ($urandom_range(1) == 0) ? '0 : DEN_W'(random_bits(DEN_W));
      if (SWEEP && cycle < (1 << 17)) begin
        // every 18-bit mantissa once, at a random exponent
        vld = 1'b1;
        den = DEN_W'(sweep_den << $urandom_range(DEN_W - 18));
        den_min = '0;
        sweep_den++;
      end else begin
        case ($urandom_range(
            15
        ))
          0: num = {1'b1, {(NUM_W - 1) {1'b0}}};
          1: num = {1'b0, {(NUM_W - 1) {1'b1}}};
          2: den = '0;
          3: den = '1;
          4: begin
            den = DEN_W'($urandom_range(1, 1000));
            num = NUM_W'((longint'(den) << (Q_W - 1 - FRAC)) - $urandom_range(1));
            if ($urandom_range(1) == 1) num = -num;
            den_min = '0;
          end
          5: begin
            den = DEN_W'(64'sd1 <<< $urandom_range(DEN_W - 1));
            den_min = '0;
          end
          6: begin
            den = '0;
            den_min = '0;
          end
          default: ;
        endcase
      end
      tag = TAG_W'(cycle);
      if (vld) begin
        e.num = longint'(num);
        e.den = longint'(den);
        e.den_min = longint'(den_min);
        e.tag = 32'(tag);
        model(e);
        recip_expected.push_back(e);
        quot_expected.push_back(e);
      end
      @(posedge i_clk);
      #1;
    end
    vld = 1'b0;
    repeat (RECIP_LATENCY + MUL_LATENCY + 2) @(posedge i_clk);
    if (recip_expected.size() != 0 || quot_expected.size() != 0) begin
      fail($sformatf("%0d results missing", quot_expected.size()));
    end
    o_done = 1'b1;
  end

endmodule
