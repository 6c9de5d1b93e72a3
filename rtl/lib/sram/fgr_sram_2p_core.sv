// Behavioural dual-port SRAM macro array for simulation of the macro path.
module fgr_sram_2p_core #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_a_men,
    input  logic              i_a_wen,
    input  logic              i_a_ren,
    input  logic [ADDR_W-1:0] i_a_addr,
    input  logic [ WIDTH-1:0] i_a_din,
    input  logic [ WIDTH-1:0] i_a_bm,
    input  logic              i_a_bist_en,
    input  logic              i_a_dly,
    output logic [ WIDTH-1:0] o_a_dout,
    input  logic              i_b_men,
    input  logic              i_b_wen,
    input  logic              i_b_ren,
    input  logic [ADDR_W-1:0] i_b_addr,
    input  logic [ WIDTH-1:0] i_b_din,
    input  logic [ WIDTH-1:0] i_b_bm,
    input  logic              i_b_bist_en,
    input  logic              i_b_dly,
    output logic [ WIDTH-1:0] o_b_dout
);

  logic [WIDTH-1:0] mem      [DEPTH];
  logic [WIDTH-1:0] a_dout_r;
  logic [WIDTH-1:0] b_dout_r;
  logic [WIDTH-1:0] a_merged;
  logic [WIDTH-1:0] b_merged;
  logic             a_act;
  logic             b_act;

  assign a_act = i_a_men && !i_a_bist_en;
  assign b_act = i_b_men && !i_b_bist_en;
  assign a_merged = (mem[i_a_addr] & ~i_a_bm) | (i_a_din & i_a_bm);
  assign b_merged = (mem[i_b_addr] & ~i_b_bm) | (i_b_din & i_b_bm);

  // ARRAY
  always_ff @(posedge i_clk) begin
    if (a_act && i_a_wen) begin
      mem[i_a_addr] <= a_merged;
    end
    if (b_act && i_b_wen) begin
      mem[i_b_addr] <= b_merged;
    end
    if (a_act && i_a_ren) begin
      a_dout_r <= i_a_wen ? a_merged : mem[i_a_addr];
    end
    if (b_act && i_b_ren) begin
      b_dout_r <= i_b_wen ? b_merged : mem[i_b_addr];
    end
  end

  assign o_a_dout = a_dout_r;
  assign o_b_dout = b_dout_r;

  // ASSERTIONS
  a_dly_tied :
  assert property (@(posedge i_clk) i_a_dly && i_b_dly)
  else $error("SRAM model: DLY must be tied to 1");

  a_bist_off :
  assert property (@(posedge i_clk) !i_a_bist_en && !i_b_bist_en)
  else $error("SRAM model: BIST mode is not modelled on the 2-port macros");

  // The macro has no conflict handling, so the model stops on any collision.
  a_collision :
  assert property (@(posedge i_clk)
    (a_act && b_act && (i_a_wen || i_b_wen)) |-> i_a_addr != i_b_addr)
  else $error("SRAM model: write collision at address %0d", i_a_addr);

endmodule
