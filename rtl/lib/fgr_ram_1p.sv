// Single-port synchronous RAM wrapper with flop and SRAM-macro back ends.
module fgr_ram_1p #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef FGR_SRAM_MACROS
  localparam bit USE_MACRO = DEPTH * WIDTH >= 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // MACRO SHAPE
  function automatic int macro_depth(int width, int depth);
    int limit;
    limit = (width == 64) ? 2048 : (width == 32) ? 1024 : 4096;
    if (depth <= 256) return 256;
    if (depth <= 512) return 512;
    if (depth <= 1024 || limit == 1024) return 1024;
    if (limit == 2048) return 2048;
    return 4096;
  endfunction

  localparam int MACRO_W = (WIDTH > 32) ? 64 : (WIDTH > 16) ? 32 : 16;
  localparam int MACRO_D = macro_depth(MACRO_W, DEPTH);
  localparam int MACRO_AW = $clog2(MACRO_D);
  localparam int ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam int COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (!USE_MACRO) begin : g_flop

    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end
        rdata_r <= mem[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macro

    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] row_r;
    logic [MACRO_AW-1:0] macro_addr;
    logic [COLS*MACRO_W-1:0] wdata_wide;
    logic [ROWS-1:0][COLS*MACRO_W-1:0] rdata_wide;

    // ROW SELECT
    if (ROWS > 1) begin : g_rows
      assign row = ROW_W'(i_addr >> MACRO_AW);
    end else begin : g_one_row
      assign row = '0;
    end
    assign macro_addr = MACRO_AW'(i_addr);
    assign wdata_wide = (COLS * MACRO_W)'(i_wdata);

    // The output select follows reads only, because a macro holds its output on a write.
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        row_r <= row;
      end
    end

    assign o_rdata = rdata_wide[row_r][WIDTH-1:0];

    // MACRO ARRAY
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic men;
      assign men = i_en && (int'(row) == r);
      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MACRO_W-1:0] din;
        logic [MACRO_W-1:0] dout;
        assign din = wdata_wide[c*MACRO_W+:MACRO_W];
        assign rdata_wide[r][c*MACRO_W+:MACRO_W] = dout;
        if (MACRO_W == 64 && MACRO_D == 256) begin : g_256x64
          RM_IHPSG13_1P_256x64_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (men),
              .A_WEN      (i_we),
              .A_REN      (!i_we),
              .A_ADDR     (macro_addr),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (dout),
              .A_BM       ({MACRO_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MACRO_W == 64 && MACRO_D == 512) begin : g_512x64
          RM_IHPSG13_1P_512x64_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (men),
              .A_WEN      (i_we),
              .A_REN      (!i_we),
              .A_ADDR     (macro_addr),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (dout),
              .A_BM       ({MACRO_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MACRO_W == 64 && MACRO_D == 1024) begin : g_1024x64
          RM_IHPSG13_1P_1024x64_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (men),
              .A_WEN      (i_we),
              .A_REN      (!i_we),
              .A_ADDR     (macro_addr),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (dout),
              .A_BM       ({MACRO_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MACRO_W == 64) begin : g_2048x64
          RM_IHPSG13_1P_2048x64_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (men),
              .A_WEN      (i_we),
              .A_REN      (!i_we),
              .A_ADDR     (macro_addr),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (dout),
              .A_BM       ({MACRO_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MACRO_W == 32 && MACRO_D == 256) begin : g_256x32
          RM_IHPSG13_1P_256x32_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (men),
              .A_WEN      (i_we),
              .A_REN      (!i_we),
              .A_ADDR     (macro_addr),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (dout),
              .A_BM       ({MACRO_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MACRO_W == 32 && MACRO_D == 512) begin : g_512x32
          RM_IHPSG13_1P_512x32_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (men),
              .A_WEN      (i_we),
              .A_REN      (!i_we),
              .A_ADDR     (macro_addr),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (dout),
              .A_BM       ({MACRO_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MACRO_W == 32) begin : g_1024x32
          RM_IHPSG13_1P_1024x32_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (men),
              .A_WEN      (i_we),
              .A_REN      (!i_we),
              .A_ADDR     (macro_addr),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (dout),
              .A_BM       ({MACRO_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MACRO_D == 256) begin : g_256x16
          RM_IHPSG13_1P_256x16_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (men),
              .A_WEN      (i_we),
              .A_REN      (!i_we),
              .A_ADDR     (macro_addr),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (dout),
              .A_BM       ({MACRO_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MACRO_D == 512) begin : g_512x16
          RM_IHPSG13_1P_512x16_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (men),
              .A_WEN      (i_we),
              .A_REN      (!i_we),
              .A_ADDR     (macro_addr),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (dout),
              .A_BM       ({MACRO_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MACRO_D == 1024) begin : g_1024x16
          RM_IHPSG13_1P_1024x16_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (men),
              .A_WEN      (i_we),
              .A_REN      (!i_we),
              .A_ADDR     (macro_addr),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (dout),
              .A_BM       ({MACRO_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else begin : g_4096x16
          RM_IHPSG13_1P_4096x16_c3_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (men),
              .A_WEN      (i_we),
              .A_REN      (!i_we),
              .A_ADDR     (macro_addr),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (dout),
              .A_BM       ({MACRO_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end
      end
    end

  end

  // ASSERTIONS
  // The first clock edge is not checked, because the units' enables come from
  // registers that a synchronous reset clears only at that edge.
`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) (1'b1 ##1 i_en) |-> int'(i_addr) < DEPTH)
  else $error("fgr_ram_1p: address %0d beyond DEPTH %0d", i_addr, DEPTH);
`endif

endmodule
