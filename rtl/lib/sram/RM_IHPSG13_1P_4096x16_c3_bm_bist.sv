// Behavioural model of the 4096 x 16 single-port SRAM macro, written from its datasheet.
// verilator lint_off UNUSEDSIGNAL
// The BIST port is tied off by the wrapper, so only its enable is modelled.
module RM_IHPSG13_1P_4096x16_c3_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [11:0] A_ADDR,
    input  logic [15:0] A_DIN,
    input  logic [15:0] A_BM,
    input  logic        A_DLY,
    output logic [15:0] A_DOUT,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [11:0] A_BIST_ADDR,
    input  logic [15:0] A_BIST_DIN,
    input  logic [15:0] A_BIST_BM
);

  fgr_sram_1p_core #(
      .DEPTH(4096),
      .WIDTH(16)
  ) u_core (
      .i_clk    (A_CLK),
      .i_men    (A_MEN),
      .i_wen    (A_WEN),
      .i_ren    (A_REN),
      .i_addr   (A_ADDR),
      .i_din    (A_DIN),
      .i_bm     (A_BM),
      .i_bist_en(A_BIST_EN),
      .i_dly    (A_DLY),
      .o_dout   (A_DOUT)
  );

endmodule
// verilator lint_on UNUSEDSIGNAL
