// W, shift and scale memories of the equalizer, written by the solve and read by the walk.
module fgr_eq_mem #(
    parameter  int NUM_CHAINS = 4,
    parameter  int ENTRIES    = 257,
    localparam int W_DEPTH    = ENTRIES * NUM_CHAINS,
    localparam int W_AW       = $clog2(W_DEPTH),
    localparam int E_AW       = $clog2(ENTRIES)
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_w_we,
    input  logic [W_AW-1:0] i_w_waddr,
    input  logic [   127:0] i_w_wdata,
    input  logic            i_sh_we,
    input  logic [E_AW-1:0] i_sh_waddr,
    input  logic [     5:0] i_sh_wdata,
    input  logic            i_scale_we,
    input  logic [E_AW-1:0] i_scale_waddr,
    input  logic [    31:0] i_scale_wdata,
    input  logic            i_w_re,
    input  logic [W_AW-1:0] i_w_raddr,
    input  logic            i_entry_re,
    input  logic [E_AW-1:0] i_entry_raddr,
    output logic [   127:0] o_w_rdata,
    output logic [     5:0] o_sh_rdata,
    output logic [    31:0] o_scale_rdata
);

  logic [127:0] w_unused;
  logic [  5:0] sh_unused;
  logic [ 31:0] scale_unused;

  // The solve writes on port A while a data pass of the same burst reads the entries already
  // solved on port B.
  fgr_ram_2p #(
      .DEPTH(W_DEPTH),
      .WIDTH(128)
  ) u_w (
      .i_clk    (i_clk),
      .i_a_en   (i_rst_n && i_w_we),
      .i_a_we   (1'b1),
      .i_a_addr (i_w_waddr),
      .i_a_wdata(i_w_wdata),
      .o_a_rdata(w_unused),
      .i_b_en   (i_rst_n && i_w_re),
      .i_b_we   (1'b0),
      .i_b_addr (i_w_raddr),
      .i_b_wdata('0),
      .o_b_rdata(o_w_rdata)
  );

  fgr_ram_2p #(
      .DEPTH(ENTRIES),
      .WIDTH(6)
  ) u_sh (
      .i_clk    (i_clk),
      .i_a_en   (i_rst_n && i_sh_we),
      .i_a_we   (1'b1),
      .i_a_addr (i_sh_waddr),
      .i_a_wdata(i_sh_wdata),
      .o_a_rdata(sh_unused),
      .i_b_en   (i_rst_n && i_entry_re),
      .i_b_we   (1'b0),
      .i_b_addr (i_entry_raddr),
      .i_b_wdata('0),
      .o_b_rdata(o_sh_rdata)
  );

  fgr_ram_2p #(
      .DEPTH(ENTRIES),
      .WIDTH(32)
  ) u_scale (
      .i_clk    (i_clk),
      .i_a_en   (i_rst_n && i_scale_we),
      .i_a_we   (1'b1),
      .i_a_addr (i_scale_waddr),
      .i_a_wdata(i_scale_wdata),
      .o_a_rdata(scale_unused),
      .i_b_en   (i_rst_n && i_entry_re),
      .i_b_we   (1'b0),
      .i_b_addr (i_entry_raddr),
      .i_b_wdata('0),
      .o_b_rdata(o_scale_rdata)
  );

  logic unused_ok;
  assign unused_ok = ^{w_unused, sh_unused, scale_unused};

endmodule
