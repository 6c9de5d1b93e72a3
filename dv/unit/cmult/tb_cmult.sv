// Complex multiplier test in three shapes.
module tb_cmult #(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9
);

  localparam int BENCHES = 3;

  logic i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  int errors[BENCHES];
  int checks[BENCHES];
  int sats[BENCHES];
  logic [BENCHES-1:0] done;

  cmult_bench #(
      .A_W  (16),
      .B_W  (16),
      .OUT_W(16),
      .SHIFT(15)
  ) u_default (
      .i_clk(i_clk),
      .o_errors(errors[0]),
      .o_checks(checks[0]),
      .o_sats(sats[0]),
      .o_done(done[0])
  );
  cmult_bench #(
      .A_W  (18),
      .B_W  (12),
      .OUT_W(20),
      .SHIFT(10)
  ) u_mixed (
      .i_clk(i_clk),
      .o_errors(errors[1]),
      .o_checks(checks[1]),
      .o_sats(sats[1]),
      .o_done(done[1])
  );
  cmult_bench #(
      .A_W  (8),
      .B_W  (8),
      .OUT_W(12),
      .SHIFT(0)
  ) u_unshifted (
      .i_clk(i_clk),
      .o_errors(errors[2]),
      .o_checks(checks[2]),
      .o_sats(sats[2]),
      .o_done(done[2])
  );

  initial begin
    int seed;
    int total_errors;
    int total_checks;
    int total_sats;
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
        repeat (200000) @(posedge i_clk);
        $display("RESULT FAIL time-out");
        $finish;
      end
    join_any
    total_errors = 0;
    total_checks = 0;
    total_sats   = 0;
    for (int i = 0; i < BENCHES; i++) begin
      total_errors += errors[i];
      total_checks += checks[i];
      total_sats += sats[i];
    end
    $display("MEASURE cmult_saturated %0d of %0d", total_sats, total_checks);
    if (total_errors == 0 && total_checks > 30000 && total_sats > 0) begin
      $display("RESULT PASS %0d products exact", total_checks);
    end else begin
      $display("RESULT FAIL %0d mismatches in %0d products", total_errors, total_checks);
    end
    $finish;
  end

endmodule
