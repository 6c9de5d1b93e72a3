// Behavioural model of the 512 x 32 dual-port SRAM macro, written from its datasheet.
// verilator lint_off UNUSEDSIGNAL
// The BIST ports are tied off by the wrapper, so only their enables are modelled.
module RM_IHPSG13_2P_512x32_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 8:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic [31:0] A_BM,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 8:0] A_BIST_ADDR,
    input  logic [31:0] A_BIST_DIN,
    input  logic [31:0] A_BIST_BM,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 8:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic [31:0] B_BM,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT,
    input  logic        B_BIST_CLK,
    input  logic        B_BIST_EN,
    input  logic        B_BIST_MEN,
    input  logic        B_BIST_WEN,
    input  logic        B_BIST_REN,
    input  logic [ 8:0] B_BIST_ADDR,
    input  logic [31:0] B_BIST_DIN,
    input  logic [31:0] B_BIST_BM
);

  // Both ports share A_CLK in this model, because the wrapper drives one clock.
  fgr_sram_2p_core #(
      .DEPTH(512),
      .WIDTH(32)
  ) u_core (
      .i_clk      (A_CLK),
      .i_a_men    (A_MEN),
      .i_a_wen    (A_WEN),
      .i_a_ren    (A_REN),
      .i_a_addr   (A_ADDR),
      .i_a_din    (A_DIN),
      .i_a_bm     (A_BM),
      .i_a_bist_en(A_BIST_EN),
      .i_a_dly    (A_DLY),
      .o_a_dout   (A_DOUT),
      .i_b_men    (B_MEN),
      .i_b_wen    (B_WEN),
      .i_b_ren    (B_REN),
      .i_b_addr   (B_ADDR),
      .i_b_din    (B_DIN),
      .i_b_bm     (B_BM),
      .i_b_bist_en(B_BIST_EN),
      .i_b_dly    (B_DLY),
      .o_b_dout   (B_DOUT)
  );

endmodule
// verilator lint_on UNUSEDSIGNAL
