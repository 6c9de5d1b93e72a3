// Behavioural single-port SRAM macro array for simulation of the macro path.
module fgr_sram_1p_core #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_men,
    input  logic              i_wen,
    input  logic              i_ren,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_din,
    input  logic [ WIDTH-1:0] i_bm,
    input  logic              i_bist_en,
    input  logic              i_dly,
    output logic [ WIDTH-1:0] o_dout
);

  logic [WIDTH-1:0] mem    [DEPTH];
  logic [WIDTH-1:0] dout_r;
  logic [WIDTH-1:0] merged;
  logic             act;

  assign act = i_men && !i_bist_en;
  assign merged = (mem[i_addr] & ~i_bm) | (i_din & i_bm);

  // ARRAY
  always_ff @(posedge i_clk) begin
    if (act) begin
      if (i_wen) begin
        mem[i_addr] <= merged;
      end
      if (i_ren) begin
        dout_r <= i_wen ? merged : mem[i_addr];
      end
    end
  end

  assign o_dout = dout_r;

  // ASSERTIONS
  a_dly_tied :
  assert property (@(posedge i_clk) i_dly)
  else $error("SRAM model: DLY must be tied to 1");

  a_bist_off :
  assert property (@(posedge i_clk) !i_bist_en)
  else $error("SRAM model: BIST mode is not modelled");

endmodule
