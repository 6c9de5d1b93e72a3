// Reciprocal test in four shapes, one of them over every 18-bit mantissa.
module tb_recip #(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9
);

  logic i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  localparam int BENCHES = 4;
  localparam real RECIP_BOUND = 1.86e-5;  // 2^-15.7
  localparam real QUOT_BOUND = 3.05e-5;  // 2^-15

  int errors[BENCHES];
  int checks[BENCHES];
  real recip_err[BENCHES];
  real quot_err[BENCHES];
  logic [BENCHES-1:0] done;

  recip_bench #(
      .NUM_W (32),
      .DEN_W (32),
      .Q_W   (16),
      .FRAC  (12),
      .CYCLES(160000),
      .SWEEP (1'b1)
  ) u_default (
      .i_clk      (i_clk),
      .o_errors   (errors[0]),
      .o_checks   (checks[0]),
      .o_recip_err(recip_err[0]),
      .o_quot_err (quot_err[0]),
      .o_done     (done[0])
  );

  recip_bench #(
      .NUM_W(40),
      .DEN_W(40),
      .Q_W  (18),
      .FRAC (14)
  ) u_wide (
      .i_clk      (i_clk),
      .o_errors   (errors[1]),
      .o_checks   (checks[1]),
      .o_recip_err(recip_err[1]),
      .o_quot_err (quot_err[1]),
      .o_done     (done[1])
  );

  // divisor narrower than the mantissa
  recip_bench #(
      .NUM_W(24),
      .DEN_W(12),
      .Q_W  (20),
      .FRAC (8)
  ) u_narrow (
      .i_clk      (i_clk),
      .o_errors   (errors[2]),
      .o_checks   (checks[2]),
      .o_recip_err(recip_err[2]),
      .o_quot_err (quot_err[2]),
      .o_done     (done[2])
  );

  // reciprocal of a wide divisor
  recip_bench #(
      .NUM_W(2),
      .DEN_W(34),
      .Q_W  (28),
      .FRAC (44)
  ) u_reciprocal (
      .i_clk      (i_clk),
      .o_errors   (errors[3]),
      .o_checks   (checks[3]),
      .o_recip_err(recip_err[3]),
      .o_quot_err (quot_err[3]),
      .o_done     (done[3])
  );

  initial begin
    int   seed;
    int   total_errors;
    int   total_checks;
    real  worst_recip;
    real  worst_quot;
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
    worst_recip  = 0.0;
    worst_quot   = 0.0;
    enough       = 1'b1;
    for (int i = 0; i < BENCHES; i++) begin
      total_errors += errors[i];
      total_checks += checks[i];
      if (recip_err[i] > worst_recip) worst_recip = recip_err[i];
      if (quot_err[i] > worst_quot) worst_quot = quot_err[i];
      if (checks[i] <= 10000) enough = 1'b0;
    end
    $display("MEASURE recip_rel_error %.3g (log2 %.2f)", worst_recip, $ln(worst_recip) / $ln(2.0));
    $display("MEASURE quotient_rel_error_beyond_rounding %.3g (log2 %.2f)", worst_quot, $ln
             (worst_quot) / $ln(2.0));
    if (total_errors == 0 && enough && worst_recip <= RECIP_BOUND && worst_quot <= QUOT_BOUND) begin
      $display("RESULT PASS %0d quotients exact", total_checks);
    end else begin
      $display("RESULT FAIL %0d mismatches in %0d quotients, errors %.3g and %.3g", total_errors,
               total_checks, worst_recip, worst_quot);
    end
    $finish;
  end

endmodule
