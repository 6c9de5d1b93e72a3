// Random push and pop traffic on one FIFO against a queue model, with resets in mid-traffic.
module fifo_bench #(
    parameter int WIDTH  = 16,
    parameter int DEPTH  = 8,
    parameter int CYCLES = 20000
) (
    input  logic i_clk,
    output int   o_errors,
    output int   o_pops,
    output logic o_done
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam bit USE_RAM = DEPTH * WIDTH > 4096;

  logic               rst_n;
  logic               push;
  logic [  WIDTH-1:0] wdata;
  logic               pop;
  logic [  WIDTH-1:0] rdata;
  logic               full;
  logic               empty;
  logic [COUNT_W-1:0] count;

  fgr_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_push (push),
      .i_wdata(wdata),
      .i_pop  (pop),
      .o_rdata(rdata),
      .o_full (full),
      .o_empty(empty),
      .o_count(count)
  );

  logic [WIDTH-1:0] model    [$];
  int               pushed_at[$];

  task automatic fail(string what);
    o_errors++;
    if (o_errors < 10) begin
      $display("fifo %0dx%0d at %0t: %s", WIDTH, DEPTH, $time, what);
    end
  endtask

  initial begin
    int push_bias;
    int pop_bias;
    o_errors = 0;
    o_pops = 0;
    o_done = 1'b0;
    rst_n = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    wdata = '0;
    push_bias = 50;
    pop_bias = 50;
    repeat (3) @(posedge i_clk);
    #1;
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // traffic phases fill and drain the FIFO
      if (cycle % 500 == 0) begin
        push_bias = $urandom_range(10, 90);
        pop_bias  = $urandom_range(10, 90);
      end

      // state checks before this clock
      if (rst_n) begin
        if (32'(count) != model.size()) begin
          fail($sformatf("count %0d, model %0d", count, model.size()));
        end
        if (full != (model.size() == DEPTH)) begin
          fail("full flag");
        end
        if (!USE_RAM && empty != (model.size() == 0)) begin
          fail("empty flag");
        end
        if (empty && model.size() > 0 && cycle - pushed_at[0] >= 3) begin
          fail("head word not shown three clocks after its push");
        end
        if (!empty && model.size() == 0) begin
          fail("not empty with no data");
        end
      end

      // drive this clock, a reset now and then
      if (cycle % 5000 == 2500) begin
        rst_n = 1'b0;
        push  = $urandom_range(1);
        pop   = 1'b0;
      end else begin
        rst_n = 1'b1;
        pop   = !empty && ($urandom_range(99) < pop_bias);
        push  = (!full || pop) && ($urandom_range(99) < push_bias);
      end
      wdata = WIDTH'($urandom);
      if (rst_n && pop) begin
        o_pops++;
        if (rdata !== model[0]) begin
          fail($sformatf("read %h, expected %h", rdata, model[0]));
        end
      end
      @(posedge i_clk);
      #1;
      if (!rst_n) begin
        model.delete();
        pushed_at.delete();
      end else begin
        if (pop) begin
          void'(model.pop_front());
          void'(pushed_at.pop_front());
        end
        if (push) begin
          model.push_back(wdata);
          pushed_at.push_back(cycle);
        end
      end
    end
    push = 1'b0;
    pop = 1'b0;
    o_done = 1'b1;
  end

endmodule
