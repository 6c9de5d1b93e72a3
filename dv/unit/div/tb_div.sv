// Iterative divider in the default shape and five others.
module tb_div #(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9
);

  logic i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  localparam int BENCHES = 6;

  int errors[BENCHES];
  int checks[BENCHES];
  int sats[BENCHES];
  logic [BENCHES-1:0] done;

  div_bench #(
      .NUM_W         (32),
      .DEN_W         (32),
      .Q_W           (16),
      .FRAC          (12),
      .CYCLES        (170000),
      .BITS_PER_CLOCK(2)
  ) u_default (
      .i_clk(i_clk),
      .o_errors(errors[0]),
      .o_checks(checks[0]),
      .o_sats(sats[0]),
      .o_done(done[0])
  );
  div_bench #(
      .NUM_W         (40),
      .DEN_W         (24),
      .Q_W           (18),
      .FRAC          (14),
      .CYCLES        (170000),
      .BITS_PER_CLOCK(3)
  ) u_other (
      .i_clk(i_clk),
      .o_errors(errors[1]),
      .o_checks(checks[1]),
      .o_sats(sats[1]),
      .o_done(done[1])
  );
  // divisor far narrower than the dividend
  div_bench #(
      .NUM_W         (32),
      .DEN_W         (16),
      .Q_W           (25),
      .FRAC          (8),
      .CYCLES        (170000),
      .BITS_PER_CLOCK(2)
  ) u_narrow (
      .i_clk(i_clk),
      .o_errors(errors[2]),
      .o_checks(checks[2]),
      .o_sats(sats[2]),
      .o_done(done[2])
  );
  // reciprocal of a wide divisor
  div_bench #(
      .NUM_W         (2),
      .DEN_W         (34),
      .Q_W           (28),
      .FRAC          (44),
      .CYCLES        (170000),
      .BITS_PER_CLOCK(4)
  ) u_reciprocal (
      .i_clk(i_clk),
      .o_errors(errors[3]),
      .o_checks(checks[3]),
      .o_sats(sats[3]),
      .o_done(done[3])
  );
  // one quotient bit per clock, as in demap and pilot
  div_bench #(
      .NUM_W         (32),
      .DEN_W         (32),
      .Q_W           (16),
      .FRAC          (12),
      .CYCLES        (250000),
      .BITS_PER_CLOCK(1)
  ) u_single_bit (
      .i_clk(i_clk),
      .o_errors(errors[4]),
      .o_checks(checks[4]),
      .o_sats(sats[4]),
      .o_done(done[4])
  );
  // pilot's reciprocal of the normalized determinant
  div_bench #(
      .NUM_W         (2),
      .DEN_W         (16),
      .Q_W           (13),
      .FRAC          (26),
      .CYCLES        (170000),
      .BITS_PER_CLOCK(1)
  ) u_pilot (
      .i_clk(i_clk),
      .o_errors(errors[5]),
      .o_checks(checks[5]),
      .o_sats(sats[5]),
      .o_done(done[5])
  );

  initial begin
    int   seed;
    int   total_errors;
    int   total_checks;
    int   total_sats;
    logic enough;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    fork
      begin
        repeat (2) @(posedge i_clk);
        wait (&done);
      end
      begin
        repeat (400000) @(posedge i_clk);
        $display("RESULT FAIL time-out");
        $finish;
      end
    join_any
    total_errors = 0;
    total_checks = 0;
    total_sats   = 0;
    enough       = 1'b1;
    for (int i = 0; i < BENCHES; i++) begin
      total_errors += errors[i];
      total_checks += checks[i];
      total_sats += sats[i];
      if (checks[i] <= 10000) enough = 1'b0;
    end
    $display("MEASURE div_saturated %0d of %0d", total_sats, total_checks);
    if (total_errors == 0 && enough) begin
      $display("RESULT PASS %0d quotients exact", total_checks);
    end else begin
      $display("RESULT FAIL %0d mismatches in %0d quotients", total_errors, total_checks);
    end
    $finish;
  end

endmodule
