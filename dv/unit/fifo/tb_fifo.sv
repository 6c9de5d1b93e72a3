// FIFO test over flop and RAM-backed shapes.
module tb_fifo #(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9
);

  localparam int BENCHES = 4;

  logic i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  int errors[BENCHES];
  int pops[BENCHES];
  logic [BENCHES-1:0] done;

  fifo_bench #(
      .WIDTH(16),
      .DEPTH(8)
  ) u_b0 (
      .i_clk(i_clk),
      .o_errors(errors[0]),
      .o_pops(pops[0]),
      .o_done(done[0])
  );
  fifo_bench #(
      .WIDTH(8),
      .DEPTH(5)
  ) u_b1 (
      .i_clk(i_clk),
      .o_errors(errors[1]),
      .o_pops(pops[1]),
      .o_done(done[1])
  );
  fifo_bench #(
      .WIDTH(32),
      .DEPTH(256)
  ) u_b2 (
      .i_clk(i_clk),
      .o_errors(errors[2]),
      .o_pops(pops[2]),
      .o_done(done[2])
  );
  fifo_bench #(
      .WIDTH(48),
      .DEPTH(100)
  ) u_b3 (
      .i_clk(i_clk),
      .o_errors(errors[3]),
      .o_pops(pops[3]),
      .o_done(done[3])
  );

  initial begin
    int seed;
    int total_errors;
    int total_pops;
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
    total_pops   = 0;
    for (int i = 0; i < BENCHES; i++) begin
      total_errors += errors[i];
      total_pops += pops[i];
    end
    $display("MEASURE fifo_pops %0d", total_pops);
    if (total_errors == 0 && total_pops > 10000) begin
      $display("RESULT PASS %0d pops checked", total_pops);
    end else begin
      $display("RESULT FAIL %0d errors in %0d pops", total_errors, total_pops);
    end
    $finish;
  end

endmodule
