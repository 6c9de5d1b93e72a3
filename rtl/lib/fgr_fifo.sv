// Synchronous first-word fall-through FIFO in flops or behind the RAM wrapper.
module fgr_fifo #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 8,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_wdata,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_rdata,
    output logic               o_full,
    output logic               o_empty,
    output logic [COUNT_W-1:0] o_count
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam bit USE_RAM = DEPTH * WIDTH > 4096;
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = DEPTH[COUNT_W-1:0];

  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic             wr_step;
  logic             rd_step;

  // POINTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
    end else begin
      if (wr_step) begin
        wr_ptr_r <= (wr_ptr_r == LAST) ? '0 : wr_ptr_r + 1'b1;
      end
      if (rd_step) begin
        rd_ptr_r <= (rd_ptr_r == LAST) ? '0 : rd_ptr_r + 1'b1;
      end
    end
  end

  assign wr_step = i_push;

  if (!USE_RAM) begin : g_flop

    logic [WIDTH-1:0] mem[DEPTH];
    logic [COUNT_W-1:0] count_r;

    assign rd_step = i_pop;

    // STORAGE
    always_ff @(posedge i_clk) begin
      if (i_push) begin
        mem[wr_ptr_r] <= i_wdata;
      end
    end

    // COUNT
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r <= '0;
      end else if (i_push && !i_pop) begin
        count_r <= count_r + 1'b1;
      end else if (!i_push && i_pop) begin
        count_r <= count_r - 1'b1;
      end
    end

    assign o_count = count_r;
    assign o_empty = count_r == '0;
    assign o_rdata = o_empty ? '0 : mem[rd_ptr_r];

  end else begin : g_ram

    logic [COUNT_W-1:0]            ram_count_r;
    logic                          inflight_r;
    logic [        1:0]            prefetch_count_r;
    logic [        1:0]            prefetch_count_nxt;
    logic [        1:0][WIDTH-1:0] prefetch_r;
    logic [        1:0][WIDTH-1:0] prefetch_nxt;
    logic [        2:0]            committed;
    logic                          ram_read;
    logic [  WIDTH-1:0]            ram_rdata;
    logic [  WIDTH-1:0]            a_rdata_unused;

    // RAM READ ISSUE
    assign committed = 3'(prefetch_count_r) + 3'(inflight_r) - 3'(i_pop);
    assign ram_read  = (ram_count_r != '0) && (committed <= 3'd1);
    assign rd_step   = ram_read;

    fgr_ram_2p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk    (i_clk),
        .i_a_en   (i_push),
        .i_a_we   (1'b1),
        .i_a_addr (wr_ptr_r),
        .i_a_wdata(i_wdata),
        .o_a_rdata(a_rdata_unused),
        .i_b_en   (ram_read),
        .i_b_we   (1'b0),
        .i_b_addr (rd_ptr_r),
        .i_b_wdata('0),
        .o_b_rdata(ram_rdata)
    );

    // PREFETCH QUEUE
    always_comb begin
      prefetch_nxt = prefetch_r;
      prefetch_count_nxt = prefetch_count_r;
      if (i_pop) begin
        prefetch_nxt[0] = prefetch_r[1];
        prefetch_count_nxt = prefetch_count_nxt - 1'b1;
      end
      if (inflight_r) begin
        prefetch_nxt[prefetch_count_nxt[0]] = ram_rdata;
        prefetch_count_nxt = prefetch_count_nxt + 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ram_count_r <= '0;
        inflight_r <= 1'b0;
        prefetch_count_r <= '0;
        prefetch_r <= '0;
      end else begin
        ram_count_r <= ram_count_r + COUNT_W'(i_push) - COUNT_W'(ram_read);
        inflight_r <= ram_read;
        prefetch_count_r <= prefetch_count_nxt;
        prefetch_r <= prefetch_nxt;
      end
    end

    assign o_count = ram_count_r + COUNT_W'(inflight_r) + COUNT_W'(prefetch_count_r);
    assign o_empty = prefetch_count_r == '0;
    assign o_rdata = prefetch_r[0];

  end

  assign o_full = o_count == FULL_COUNT;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_push && o_full) |-> i_pop)
  else $error("fgr_fifo: push while full");

  a_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty)
  else $error("fgr_fifo: pop while empty");

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_count) <= DEPTH)
  else $error("fgr_fifo: count %0d beyond DEPTH %0d", o_count, DEPTH);

  if (!USE_RAM) begin : g_flop_checks
    a_empty_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_empty == (o_count == '0))
    else $error("fgr_fifo: empty flag and count disagree");
  end else begin : g_ram_checks
    a_prefetch_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) g_ram.prefetch_count_r <= 2'd2)
    else $error("fgr_fifo: prefetch queue overrun");
  end
`endif

endmodule
