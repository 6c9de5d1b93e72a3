// Pipelined CORDIC in the default shape and a wider one, regrouped and iterative variants.
module tb_cordic #(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9
);

  logic i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  localparam int BENCHES = 6;

  int errors[BENCHES];
  int checks[BENCHES];
  real angle_err[BENCHES];
  real mag_err[BENCHES];
  real rot_err[BENCHES];
  logic [BENCHES-1:0] done;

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

  // REGROUPED AND ITERATIVE
  cordic_bench #(
      .DATA_W(18),
      .ANGLE_W(16),
      .ITER(14),
      .ROTATIONS_PER_STAGE(2)
  ) u_pairs (
      .i_clk(i_clk),
      .o_errors(errors[2]),
      .o_checks(checks[2]),
      .o_angle_err(angle_err[2]),
      .o_mag_err(mag_err[2]),
      .o_rot_err(rot_err[2]),
      .o_done(done[2])
  );
  cordic_bench #(
      .DATA_W(24),
      .ANGLE_W(16),
      .ITER(16),
      .ROTATIONS_PER_STAGE(3)
  ) u_triples (
      .i_clk(i_clk),
      .o_errors(errors[3]),
      .o_checks(checks[3]),
      .o_angle_err(angle_err[3]),
      .o_mag_err(mag_err[3]),
      .o_rot_err(rot_err[3]),
      .o_done(done[3])
  );
  cordic_bench #(
      .DATA_W(18),
      .ANGLE_W(16),
      .ITER(14),
      .CYCLES(190000),
      .ITERATIVE(1'b1)
  ) u_iter_default (
      .i_clk(i_clk),
      .o_errors(errors[4]),
      .o_checks(checks[4]),
      .o_angle_err(angle_err[4]),
      .o_mag_err(mag_err[4]),
      .o_rot_err(rot_err[4]),
      .o_done(done[4])
  );
  cordic_bench #(
      .DATA_W(24),
      .ANGLE_W(16),
      .ITER(16),
      .CYCLES(190000),
      .ITERATIVE(1'b1)
  ) u_iter_wide (
      .i_clk(i_clk),
      .o_errors(errors[5]),
      .o_checks(checks[5]),
      .o_angle_err(angle_err[5]),
      .o_mag_err(mag_err[5]),
      .o_rot_err(rot_err[5]),
      .o_done(done[5])
  );

  // Residual angle of the last micro-rotation plus one LSB for rounding and truncation
  localparam real ANGLE_BOUND = $atan(
      2.0 ** (-13)
  ) / (2.0 * 3.14159265358979323846) * 65536.0 + 1.0;

  initial begin
    int   seed;
    int   total_errors;
    int   total_checks;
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
    $display("MEASURE cordic_angle_err_lsb %0.2f DATA_W=18 ITER=14", angle_err[0]);
    $display("MEASURE cordic_mag_err_lsb %0.2f DATA_W=18 ITER=14", mag_err[0]);
    $display("MEASURE cordic_rot_err_angle_lsb %0.2f DATA_W=18 ITER=14", rot_err[0]);
    $display("MEASURE cordic_angle_err_lsb %0.2f DATA_W=24 ITER=16", angle_err[1]);
    $display("MEASURE cordic_rot_err_angle_lsb %0.2f DATA_W=24 ITER=16", rot_err[1]);
    total_errors = 0;
    total_checks = 0;
    enough = 1'b1;
    for (int i = 0; i < BENCHES; i++) begin
      total_errors += errors[i];
      total_checks += checks[i];
      if (checks[i] <= 10000) enough = 1'b0;
    end
    if (total_errors == 0 && enough && angle_err[0] < ANGLE_BOUND && mag_err[0] < 2.0 &&
        rot_err[0] < ANGLE_BOUND) begin
      $display("RESULT PASS %0d results bit-exact", total_checks);
    end else begin
      $display("RESULT FAIL %0d mismatches in %0d results", total_errors, total_checks);
    end
    $finish;
  end

endmodule
