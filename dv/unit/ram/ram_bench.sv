// Random read and write traffic on one RAM wrapper against a shadow array.
module ram_bench #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    parameter bit TWO_PORT = 1'b0,
    parameter int CYCLES = 4000
) (
    input  logic i_clk,
    output int   o_errors,
    output int   o_checks,
    output logic o_done
);

  localparam int ADDR_W = $clog2(DEPTH);
`ifdef FGR_SRAM_MACROS
  localparam bit HOLD_ON_WRITE = DEPTH * WIDTH >= 4096;
`else
  localparam bit HOLD_ON_WRITE = 1'b0;
`endif

  logic              a_en;
  logic              a_we;
  logic [ADDR_W-1:0] a_addr;
  logic [ WIDTH-1:0] a_wdata;
  logic [ WIDTH-1:0] a_rdata;
  logic              b_en;
  logic              b_we;
  logic [ADDR_W-1:0] b_addr;
  logic [ WIDTH-1:0] b_wdata;
  logic [ WIDTH-1:0] b_rdata;

  if (TWO_PORT) begin : g_2p
    fgr_ram_2p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .i_clk    (i_clk),
        .i_a_en   (a_en),
        .i_a_we   (a_we),
        .i_a_addr (a_addr),
        .i_a_wdata(a_wdata),
        .o_a_rdata(a_rdata),
        .i_b_en   (b_en),
        .i_b_we   (b_we),
        .i_b_addr (b_addr),
        .i_b_wdata(b_wdata),
        .o_b_rdata(b_rdata)
    );
  end else begin : g_1p
    fgr_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .i_clk  (i_clk),
        .i_en   (a_en),
        .i_we   (a_we),
        .i_addr (a_addr),
        .i_wdata(a_wdata),
        .o_rdata(a_rdata)
    );
    assign b_rdata = '0;
  end

  // SHADOW MODEL
  logic [WIDTH-1:0] shadow   [DEPTH];
  bit               written  [DEPTH];
  logic [WIDTH-1:0] a_expect;
  logic [WIDTH-1:0] b_expect;
  bit               a_known;
  bit               b_known;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    // A small hot set makes read-after-write and row boundaries frequent
    if ($urandom_range(3) == 0) begin
      return ADDR_W'($urandom_range(3));
    end else if ($urandom_range(3) == 0) begin
      return ADDR_W'(DEPTH - 1 - $urandom_range(3));
    end
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  initial begin
    o_errors = 0;
    o_checks = 0;
    o_done = 1'b0;
    a_en = 1'b0;
    a_we = 1'b0;
    b_en = 1'b0;
    b_we = 1'b0;
    a_addr = '0;
    b_addr = '0;
    a_wdata = '0;
    b_wdata = '0;
    a_known = 1'b0;
    b_known = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      written[i] = 1'b0;
    end
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // drive the next operation
      a_en = $urandom_range(3) != 0;
      a_we = (cycle < DEPTH / 2) ? 1'b1 : ($urandom_range(2) == 0);
      a_addr = random_addr();
      a_wdata = random_word();
      if (TWO_PORT) begin
        b_en = $urandom_range(3) != 0;
        b_we = $urandom_range(3) == 0;
        b_addr = random_addr();
        b_wdata = random_word();
        if (a_en && b_en && a_addr == b_addr && (a_we || b_we)) begin
          b_en = 1'b0;
        end
      end
      @(posedge i_clk);
      #1;
      // expected read data, then the writes
      if (a_en && !(a_we && HOLD_ON_WRITE)) begin
        a_known  = written[a_addr];
        a_expect = shadow[a_addr];
      end
      if (b_en && !(b_we && HOLD_ON_WRITE)) begin
        b_known  = written[b_addr];
        b_expect = shadow[b_addr];
      end
      if (a_en && a_we) begin
        shadow[a_addr]  = a_wdata;
        written[a_addr] = 1'b1;
      end
      if (b_en && b_we) begin
        shadow[b_addr]  = b_wdata;
        written[b_addr] = 1'b1;
      end
      // check the read data of the operation just clocked
      if (a_known) begin
        o_checks++;
        if (a_rdata !== a_expect) begin
          o_errors++;
          if (o_errors < 10) begin
            $display("ram %0dx%0d port A: got %h expected %h", DEPTH, WIDTH, a_rdata, a_expect);
          end
        end
      end
      if (TWO_PORT && b_known) begin
        o_checks++;
        if (b_rdata !== b_expect) begin
          o_errors++;
          if (o_errors < 10) begin
            $display("ram %0dx%0d port B: got %h expected %h", DEPTH, WIDTH, b_rdata, b_expect);
          end
        end
      end
    end
    a_en   = 1'b0;
    b_en   = 1'b0;
    o_done = 1'b1;
  end

endmodule
