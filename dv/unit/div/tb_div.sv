// Divider test in the default shape and a second one.
module tb_div #(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9
);

  logic i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  int errors[2];
  int checks[2];
  int sats[2];
  logic [1:0] done;

  div_bench #(
      .NUM_W(32),
      .DEN_W(32),
      .Q_W  (16),
      .FRAC (12)
  ) u_default (
      .i_clk(i_clk),
      .o_errors(errors[0]),
      .o_checks(checks[0]),
      .o_sats(sats[0]),
      .o_done(done[0])
  );
  div_bench #(
      .NUM_W(40),
      .DEN_W(24),
      .Q_W  (18),
      .FRAC (14)
  ) u_other (
      .i_clk(i_clk),
      .o_errors(errors[1]),
      .o_checks(checks[1]),
      .o_sats(sats[1]),
      .o_done(done[1])
  );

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
    $display("MEASURE div_saturated %0d of %0d", sats[0] + sats[1], checks[0] + checks[1]);
    if (errors[0] + errors[1] == 0 && checks[0] > 10000 && checks[1] > 10000) begin
      $display("RESULT PASS %0d quotients exact", checks[0] + checks[1]);
    end else begin
      $display("RESULT FAIL %0d mismatches in %0d quotients", errors[0] + errors[1],
               checks[0] + checks[1]);
    end
    $finish;
  end

endmodule
