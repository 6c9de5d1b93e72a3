// RAM wrapper test over flop and macro shapes.
module tb_ram #(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9
);

  localparam int BENCHES = 15;

  logic i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  int errors[BENCHES];
  int checks[BENCHES];
  logic [BENCHES-1:0] done;

  ram_bench #(
      .DEPTH(64),
      .WIDTH(16),
      .TWO_PORT(0)
  ) u_b0 (
      .i_clk(i_clk),
      .o_errors(errors[0]),
      .o_checks(checks[0]),
      .o_done(done[0])
  );
  ram_bench #(
      .DEPTH(1024),
      .WIDTH(32),
      .TWO_PORT(0)
  ) u_b1 (
      .i_clk(i_clk),
      .o_errors(errors[1]),
      .o_checks(checks[1]),
      .o_done(done[1])
  );
  ram_bench #(
      .DEPTH(3000),
      .WIDTH(20),
      .TWO_PORT(0)
  ) u_b2 (
      .i_clk(i_clk),
      .o_errors(errors[2]),
      .o_checks(checks[2]),
      .o_done(done[2])
  );
  ram_bench #(
      .DEPTH(600),
      .WIDTH(70),
      .TWO_PORT(0)
  ) u_b3 (
      .i_clk(i_clk),
      .o_errors(errors[3]),
      .o_checks(checks[3]),
      .o_done(done[3])
  );
  ram_bench #(
      .DEPTH(2048),
      .WIDTH(16),
      .TWO_PORT(0)
  ) u_b4 (
      .i_clk(i_clk),
      .o_errors(errors[4]),
      .o_checks(checks[4]),
      .o_done(done[4])
  );
  ram_bench #(
      .DEPTH(512),
      .WIDTH(48),
      .TWO_PORT(0)
  ) u_b5 (
      .i_clk(i_clk),
      .o_errors(errors[5]),
      .o_checks(checks[5]),
      .o_done(done[5])
  );
  ram_bench #(
      .DEPTH(64),
      .WIDTH(32),
      .TWO_PORT(1)
  ) u_b6 (
      .i_clk(i_clk),
      .o_errors(errors[6]),
      .o_checks(checks[6]),
      .o_done(done[6])
  );
  ram_bench #(
      .DEPTH(1024),
      .WIDTH(32),
      .TWO_PORT(1)
  ) u_b7 (
      .i_clk(i_clk),
      .o_errors(errors[7]),
      .o_checks(checks[7]),
      .o_done(done[7])
  );
  ram_bench #(
      .DEPTH(600),
      .WIDTH(40),
      .TWO_PORT(1)
  ) u_b8 (
      .i_clk(i_clk),
      .o_errors(errors[8]),
      .o_checks(checks[8]),
      .o_done(done[8])
  );
  ram_bench #(
      .DEPTH(2048),
      .WIDTH(16),
      .TWO_PORT(1)
  ) u_b9 (
      .i_clk(i_clk),
      .o_errors(errors[9]),
      .o_checks(checks[9]),
      .o_done(done[9])
  );
  ram_bench #(
      .DEPTH(256),
      .WIDTH(24),
      .TWO_PORT(1)
  ) u_b10 (
      .i_clk(i_clk),
      .o_errors(errors[10]),
      .o_checks(checks[10]),
      .o_done(done[10])
  );
  ram_bench #(
      .DEPTH(512),
      .WIDTH(48),
      .TWO_PORT(1)
  ) u_b11 (
      .i_clk(i_clk),
      .o_errors(errors[11]),
      .o_checks(checks[11]),
      .o_done(done[11])
  );

  // FLOP TAIL PAST WHOLE MACROS
  ram_bench #(
      .DEPTH(1028),
      .WIDTH(128),
      .TWO_PORT(1)
  ) u_b12 (
      .i_clk(i_clk),
      .o_errors(errors[12]),
      .o_checks(checks[12]),
      .o_done(done[12])
  );
  ram_bench #(
      .DEPTH(257),
      .WIDTH(32),
      .TWO_PORT(1)
  ) u_b13 (
      .i_clk(i_clk),
      .o_errors(errors[13]),
      .o_checks(checks[13]),
      .o_done(done[13])
  );

  // AT THE MACRO THRESHOLD
  ram_bench #(
      .DEPTH(128),
      .WIDTH(32),
      .TWO_PORT(1)
  ) u_b14 (
      .i_clk(i_clk),
      .o_errors(errors[14]),
      .o_checks(checks[14]),
      .o_done(done[14])
  );

  initial begin
    int seed;
    int total_errors;
    int total_checks;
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
    for (int i = 0; i < BENCHES; i++) begin
      total_errors += errors[i];
      total_checks += checks[i];
    end
    $display("MEASURE ram_checks %0d", total_checks);
    if (total_errors == 0 && total_checks > 10000) begin
      $display("RESULT PASS %0d reads checked", total_checks);
    end else begin
      $display("RESULT FAIL %0d errors in %0d reads", total_errors, total_checks);
    end
    $finish;
  end

endmodule
