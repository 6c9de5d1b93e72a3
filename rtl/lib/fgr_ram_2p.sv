// Dual-port synchronous RAM wrapper with flop and SRAM-macro back ends.
module fgr_ram_2p #(
    parameter  int DEPTH   = 256,
    parameter  int WIDTH   = 32,
    parameter  bit A_READ  = 1'b1,  // port A returns read data
    parameter  bit B_WRITE = 1'b1,  // port B writes
    localparam int ADDR_W  = $clog2(DEPTH)
) (
    input logic i_clk,

    // PORT A
    input  logic              i_a_en,
    input  logic              i_a_we,
    input  logic [ADDR_W-1:0] i_a_addr,
    input  logic [ WIDTH-1:0] i_a_wdata,
    output logic [ WIDTH-1:0] o_a_rdata,

    // PORT B
    input  logic              i_b_en,
    input  logic              i_b_we,
    input  logic [ADDR_W-1:0] i_b_addr,
    input  logic [ WIDTH-1:0] i_b_wdata,
    output logic [ WIDTH-1:0] o_b_rdata
);

`ifdef FGR_SRAM_MACROS
  localparam bit USE_MACRO = DEPTH * WIDTH >= 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // MACRO SHAPE
  // A few words past a whole number of macros go into a flop tail row, because
  // a row of macros for them would cost far more area than the flops.
  localparam int TAIL_BITS = 1024;
  localparam int MACRO_W = (WIDTH > 16) ? 32 : 16;
  localparam int FIT_D = (DEPTH <= 256) ? 256 : (DEPTH <= 512) ? 512 : 1024;
  localparam int BASE_D = (DEPTH >= 1024) ? 1024 : (DEPTH >= 512) ? 512 : 256;
  localparam int TAIL = (DEPTH > BASE_D) ? DEPTH % BASE_D : 0;
  localparam bit FLOP_TAIL = TAIL > 0 && TAIL * WIDTH <= TAIL_BITS;
  localparam int MACRO_D = FLOP_TAIL ? BASE_D : FIT_D;
  localparam int MACRO_AW = $clog2(MACRO_D);
  localparam int MACRO_ROWS = FLOP_TAIL ? DEPTH / MACRO_D : (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam int ROWS = MACRO_ROWS + (FLOP_TAIL ? 1 : 0);
  localparam int COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int TAIL_AW = (TAIL > 1) ? $clog2(TAIL) : 1;

  if (!USE_MACRO) begin : g_flop

    // Synthesis keeps the wrapper as its own module, so a port that is never used must be left
    // out here. Tied-off inputs would not remove its write muxes or its read tree.
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] b_rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_a_en && i_a_we) begin
        mem[i_a_addr] <= i_a_wdata;
      end
      if (B_WRITE && i_b_en && i_b_we) begin
        mem[i_b_addr] <= i_b_wdata;
      end
    end

    if (A_READ) begin : g_a_read
      logic [WIDTH-1:0] a_rdata_r;

      always_ff @(posedge i_clk) begin
        if (i_a_en) begin
          a_rdata_r <= mem[i_a_addr];
        end
      end

      assign o_a_rdata = a_rdata_r;
    end else begin : g_a_no_read
      assign o_a_rdata = '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_b_en) begin
        b_rdata_r <= mem[i_b_addr];
      end
    end

    assign o_b_rdata = b_rdata_r;

  end else begin : g_macro

    logic [ROW_W-1:0] a_row;
    logic [ROW_W-1:0] b_row;
    logic [ROW_W-1:0] a_row_r;
    logic [ROW_W-1:0] b_row_r;
    logic [MACRO_AW-1:0] a_macro_addr;
    logic [MACRO_AW-1:0] b_macro_addr;
    logic [COLS*MACRO_W-1:0] a_wdata_wide;
    logic [COLS*MACRO_W-1:0] b_wdata_wide;
    logic [ROWS-1:0][COLS*MACRO_W-1:0] a_rdata_wide;
    logic [ROWS-1:0][COLS*MACRO_W-1:0] b_rdata_wide;

    // ROW SELECT
    if (ROWS > 1) begin : g_rows
      assign a_row = ROW_W'(i_a_addr >> MACRO_AW);
      assign b_row = ROW_W'(i_b_addr >> MACRO_AW);
    end else begin : g_one_row
      assign a_row = '0;
      assign b_row = '0;
    end
    assign a_macro_addr = MACRO_AW'(i_a_addr);
    assign b_macro_addr = MACRO_AW'(i_b_addr);
    assign a_wdata_wide = (COLS * MACRO_W)'(i_a_wdata);
    assign b_wdata_wide = (COLS * MACRO_W)'(i_b_wdata);

    // The output selects follow reads only, because a macro port holds its output on a write.
    always_ff @(posedge i_clk) begin
      if (i_a_en && !i_a_we) begin
        a_row_r <= a_row;
      end
      if (i_b_en && !i_b_we) begin
        b_row_r <= b_row;
      end
    end

    assign o_a_rdata = A_READ ? a_rdata_wide[a_row_r][WIDTH-1:0] : '0;
    assign o_b_rdata = b_rdata_wide[b_row_r][WIDTH-1:0];

    // FLOP TAIL
    if (FLOP_TAIL) begin : g_tail
      logic [WIDTH-1:0] tail_mem[TAIL];
      logic [WIDTH-1:0] a_tail_r;
      logic [WIDTH-1:0] b_tail_r;
      logic [TAIL_AW-1:0] a_index;
      logic [TAIL_AW-1:0] b_index;
      logic a_hit;
      logic b_hit;

      assign a_index = TAIL_AW'(a_macro_addr);
      assign b_index = TAIL_AW'(b_macro_addr);
      assign a_hit   = i_a_en && (int'(a_row) == MACRO_ROWS);
      assign b_hit   = i_b_en && (int'(b_row) == MACRO_ROWS);

      // Like a macro port, a tail port holds its read data on a write.
      always_ff @(posedge i_clk) begin
        if (a_hit && i_a_we) begin
          tail_mem[a_index] <= i_a_wdata;
        end
        if (b_hit && i_b_we) begin
          tail_mem[b_index] <= i_b_wdata;
        end
        if (a_hit && !i_a_we) begin
          a_tail_r <= tail_mem[a_index];
        end
        if (b_hit && !i_b_we) begin
          b_tail_r <= tail_mem[b_index];
        end
      end

      assign a_rdata_wide[MACRO_ROWS] = (COLS * MACRO_W)'(a_tail_r);
      assign b_rdata_wide[MACRO_ROWS] = (COLS * MACRO_W)'(b_tail_r);
    end

    // MACRO ARRAY
    for (genvar r = 0; r < MACRO_ROWS; r++) begin : g_row
      logic a_men;
      logic b_men;
      assign a_men = i_a_en && (int'(a_row) == r);
      assign b_men = i_b_en && (int'(b_row) == r);
      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MACRO_W-1:0] a_din;
        logic [MACRO_W-1:0] b_din;
        logic [MACRO_W-1:0] a_dout;
        logic [MACRO_W-1:0] b_dout;
        assign a_din = a_wdata_wide[c*MACRO_W+:MACRO_W];
        assign b_din = b_wdata_wide[c*MACRO_W+:MACRO_W];
        assign a_rdata_wide[r][c*MACRO_W+:MACRO_W] = a_dout;
        assign b_rdata_wide[r][c*MACRO_W+:MACRO_W] = b_dout;
        if (MACRO_W == 32 && MACRO_D == 256) begin : g_256x32
          RM_IHPSG13_2P_256x32_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (a_men),
              .A_WEN      (i_a_we),
              .A_REN      (!i_a_we),
              .A_ADDR     (a_macro_addr),
              .A_DIN      (a_din),
              .A_DLY      (1'b1),
              .A_DOUT     (a_dout),
              .A_BM       ({MACRO_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (i_clk),
              .B_MEN      (b_men),
              .B_WEN      (i_b_we),
              .B_REN      (!i_b_we),
              .B_ADDR     (b_macro_addr),
              .B_DIN      (b_din),
              .B_DLY      (1'b1),
              .B_DOUT     (b_dout),
              .B_BM       ({MACRO_W{1'b1}}),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end else if (MACRO_W == 32 && MACRO_D == 512) begin : g_512x32
          RM_IHPSG13_2P_512x32_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (a_men),
              .A_WEN      (i_a_we),
              .A_REN      (!i_a_we),
              .A_ADDR     (a_macro_addr),
              .A_DIN      (a_din),
              .A_DLY      (1'b1),
              .A_DOUT     (a_dout),
              .A_BM       ({MACRO_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (i_clk),
              .B_MEN      (b_men),
              .B_WEN      (i_b_we),
              .B_REN      (!i_b_we),
              .B_ADDR     (b_macro_addr),
              .B_DIN      (b_din),
              .B_DLY      (1'b1),
              .B_DOUT     (b_dout),
              .B_BM       ({MACRO_W{1'b1}}),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end else if (MACRO_W == 32) begin : g_1024x32
          RM_IHPSG13_2P_1024x32_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (a_men),
              .A_WEN      (i_a_we),
              .A_REN      (!i_a_we),
              .A_ADDR     (a_macro_addr),
              .A_DIN      (a_din),
              .A_DLY      (1'b1),
              .A_DOUT     (a_dout),
              .A_BM       ({MACRO_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (i_clk),
              .B_MEN      (b_men),
              .B_WEN      (i_b_we),
              .B_REN      (!i_b_we),
              .B_ADDR     (b_macro_addr),
              .B_DIN      (b_din),
              .B_DLY      (1'b1),
              .B_DOUT     (b_dout),
              .B_BM       ({MACRO_W{1'b1}}),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end else if (MACRO_D == 256) begin : g_256x16
          RM_IHPSG13_2P_256x16_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (a_men),
              .A_WEN      (i_a_we),
              .A_REN      (!i_a_we),
              .A_ADDR     (a_macro_addr),
              .A_DIN      (a_din),
              .A_DLY      (1'b1),
              .A_DOUT     (a_dout),
              .A_BM       ({MACRO_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (i_clk),
              .B_MEN      (b_men),
              .B_WEN      (i_b_we),
              .B_REN      (!i_b_we),
              .B_ADDR     (b_macro_addr),
              .B_DIN      (b_din),
              .B_DLY      (1'b1),
              .B_DOUT     (b_dout),
              .B_BM       ({MACRO_W{1'b1}}),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end else if (MACRO_D == 512) begin : g_512x16
          RM_IHPSG13_2P_512x16_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (a_men),
              .A_WEN      (i_a_we),
              .A_REN      (!i_a_we),
              .A_ADDR     (a_macro_addr),
              .A_DIN      (a_din),
              .A_DLY      (1'b1),
              .A_DOUT     (a_dout),
              .A_BM       ({MACRO_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (i_clk),
              .B_MEN      (b_men),
              .B_WEN      (i_b_we),
              .B_REN      (!i_b_we),
              .B_ADDR     (b_macro_addr),
              .B_DIN      (b_din),
              .B_DLY      (1'b1),
              .B_DOUT     (b_dout),
              .B_BM       ({MACRO_W{1'b1}}),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end else begin : g_1024x16
          RM_IHPSG13_2P_1024x16_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (a_men),
              .A_WEN      (i_a_we),
              .A_REN      (!i_a_we),
              .A_ADDR     (a_macro_addr),
              .A_DIN      (a_din),
              .A_DLY      (1'b1),
              .A_DOUT     (a_dout),
              .A_BM       ({MACRO_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (i_clk),
              .B_MEN      (b_men),
              .B_WEN      (i_b_we),
              .B_REN      (!i_b_we),
              .B_ADDR     (b_macro_addr),
              .B_DIN      (b_din),
              .B_DLY      (1'b1),
              .B_DOUT     (b_dout),
              .B_BM       ({MACRO_W{1'b1}}),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end
      end
    end

  end

  // ASSERTIONS
  // The first clock edge is not checked, because the units' enables come from
  // registers that a synchronous reset clears only at that edge.
`ifndef SYNTHESIS
  a_a_addr_range :
  assert property (@(posedge i_clk) (1'b1 ##1 i_a_en) |-> int'(i_a_addr) < DEPTH)
  else $error("fgr_ram_2p: port A address %0d beyond DEPTH %0d", i_a_addr, DEPTH);

  a_b_addr_range :
  assert property (@(posedge i_clk) (1'b1 ##1 i_b_en) |-> int'(i_b_addr) < DEPTH)
  else $error("fgr_ram_2p: port B address %0d beyond DEPTH %0d", i_b_addr, DEPTH);

  a_b_write_allowed :
  assert property (@(posedge i_clk) (1'b1 ##1 i_b_en) |-> (B_WRITE || !i_b_we))
  else $error("fgr_ram_2p: port B writes, but it is built without a write port");

  // The macros have no collision logic, so the flop model forbids the same cases.
  a_a_write_collision :
  assert property (@(posedge i_clk) (1'b1 ##1 (i_a_en && i_a_we && i_b_en)) |-> i_a_addr != i_b_addr)
  else $error("fgr_ram_2p: port A writes address %0d while port B accesses it", i_a_addr);

  a_b_write_collision :
  assert property (@(posedge i_clk) (1'b1 ##1 (i_b_en && i_b_we && i_a_en)) |-> i_a_addr != i_b_addr)
  else $error("fgr_ram_2p: port B writes address %0d while port A accesses it", i_b_addr);
`endif

endmodule
