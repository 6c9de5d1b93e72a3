// CORDIC test in the default shape and a wider one.
module tb_cordic #(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9
);

  logic i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  int errors[2];
  int checks[2];
  real angle_err[2];
  real mag_err[2];
  real rot_err[2];
  logic [1:0] done;

  cordic_bench #(
      .DATA_W(18),
      .ANGLE_W(16),
      .ITER(14)
  ) u_default (
      .i_clk(i_clk),
      .o_errors(errors[0]),
      .o_checks(checks[0]),
      .o_angle_err(angle_err[0]),
      .o_mag_err(mag_err[0]),
      .o_rot_err(rot_err[0]),
      .o_done(done[0])
  );
  cordic_bench #(
      .DATA_W(24),
      .ANGLE_W(16),
      .ITER(16)
  ) u_wide (
      .i_clk(i_clk),
      .o_errors(errors[1]),
      .o_checks(checks[1]),
      .o_angle_err(angle_err[1]),
      .o_mag_err(mag_err[1]),
      .o_rot_err(rot_err[1]),
      .o_done(done[1])
  );

  // Residual angle of the last micro-rotation plus one LSB for rounding and truncation
  localparam real ANGLE_BOUND = $atan(
      2.0 ** (-13)
  ) / (2.0 * 3.14159265358979323846) * 65536.0 + 1.0;

  initial begin
    int seed;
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
    $display("MEASURE cordic_angle_err_lsb %0.2f DATA_W=18 ITER=14", angle_err[0]);
    $display("MEASURE cordic_mag_err_lsb %0.2f DATA_W=18 ITER=14", mag_err[0]);
    $display("MEASURE cordic_rot_err_angle_lsb %0.2f DATA_W=18 ITER=14", rot_err[0]);
    $display("MEASURE cordic_angle_err_lsb %0.2f DATA_W=24 ITER=16", angle_err[1]);
    $display("MEASURE cordic_rot_err_angle_lsb %0.2f DATA_W=24 ITER=16", rot_err[1]);
    if (errors[0] + errors[1] == 0 && checks[0] > 10000 && checks[1] > 10000
        && angle_err[0] < ANGLE_BOUND && mag_err[0] < 2.0 && rot_err[0] < ANGLE_BOUND) begin
      $display("RESULT PASS %0d results bit-exact", checks[0] + checks[1]);
    end else begin
      $display("RESULT FAIL %0d mismatches in %0d results", errors[0] + errors[1],
               checks[0] + checks[1]);
    end
    $finish;
  end

endmodule
