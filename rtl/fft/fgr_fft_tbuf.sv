// Ping-pong tone buffer of the FFT with its two tone-half banks and eq ownership.
module fgr_fft_tbuf
  import fgr_pkg::*;
#(
    parameter  int NUM_CHAINS   = 4,
    parameter  int FFT_LOG2_MAX = 9,
    localparam int TB_DEPTH     = NUM_CHAINS * 2 ** FFT_LOG2_MAX,
    localparam int TB_AW        = $clog2(TB_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // WRITE
    input logic                  i_wr_en,
    input logic                  i_wr_hi,
    input logic      [TB_AW-1:0] i_wr_addr,
    input fgr_cplx_t             i_wr_data,

    // SYMBOL SIZE AND OWNERSHIP
    input  logic       i_size_vld,
    input  logic       i_size_pp,
    input  logic [3:0] i_size_log2,
    input  logic       i_done_vld,
    input  logic       i_done_pp,
    input  logic       i_done_drop,
    output logic [1:0] o_own,
    input  logic       i_rel_vld,
    input  logic       i_rel_pp,

    // READ
    input  logic                    i_rd_vld,
    input  logic                    i_rd_pp,
    input  logic      [CHAIN_W-1:0] i_rd_chain,
    // Tone indices above N_max/2 cannot be read, so the top bits of k are not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [ TONE_W-1:0] i_rd_k,
    /* verilator lint_on UNUSEDSIGNAL */
    output fgr_cplx_t               o_lo,
    output fgr_cplx_t               o_hi
);

  localparam int IDX_W = FFT_LOG2_MAX;
  localparam int HALF_W = FFT_LOG2_MAX - 1;
  localparam int LOG2_MIN = 6;
  localparam logic [IDX_W-1:0] ONE_IDX = 1;
  localparam logic [TB_AW-1:0] CHAINS_TB = TB_AW'(unsigned'(NUM_CHAINS));

  // OWNERSHIP
  logic [1:0] own_r;
  logic [3:0] size_log2_r[2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_r          <= '0;
      size_log2_r[0] <= 4'(LOG2_MIN);
      size_log2_r[1] <= 4'(LOG2_MIN);
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (i_rel_vld && (int'(i_rel_pp) == p)) begin
          own_r[p] <= 1'b0;
        end else if (i_done_vld && !i_done_drop && (int'(i_done_pp) == p)) begin
          own_r[p] <= 1'b1;
        end
      end
      if (i_size_vld) begin
        size_log2_r[i_size_pp] <= i_size_log2;
      end
    end
  end

  assign o_own = own_r;

  // READ ADDRESS
  logic [ TB_AW-1:0] rd_lo_addr_r;
  logic [ TB_AW-1:0] rd_hi_addr_r;
  logic              rd_en_r;
  logic              rd_data_vld_r;
  logic [ IDX_W-1:0] rd_half;
  logic [HALF_W-1:0] rd_low_mask;
  logic [HALF_W-1:0] rd_k;
  logic [HALF_W-1:0] rd_mirror;
  logic [ TB_AW-1:0] rd_base;
  logic [      31:0] lo_rdata;
  logic [      31:0] hi_rdata;

  assign rd_half     = ONE_IDX << (size_log2_r[i_rd_pp] - 1'b1);
  assign rd_low_mask = HALF_W'(rd_half - 1'b1);
  assign rd_k        = i_rd_k[HALF_W-1:0] & rd_low_mask;
  assign rd_mirror   = (rd_k == '0) ? '0 : HALF_W'(rd_half - IDX_W'(rd_k));
  assign rd_base     = (TB_AW'(i_rd_pp) * CHAINS_TB + TB_AW'(i_rd_chain)) << HALF_W;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_lo_addr_r  <= '0;
      rd_hi_addr_r  <= '0;
      rd_en_r       <= 1'b0;
      rd_data_vld_r <= 1'b0;
    end else begin
      rd_en_r       <= i_rd_vld;
      rd_lo_addr_r  <= rd_base + TB_AW'(rd_k);
      rd_hi_addr_r  <= rd_base + TB_AW'(rd_mirror);
      rd_data_vld_r <= rd_en_r;
    end
  end

  // BANKS
  fgr_ram_2p #(
      .DEPTH(TB_DEPTH),
      .WIDTH(32)
  ) u_lo (
      .i_clk    (i_clk),
      .i_a_en   (i_wr_en && !i_wr_hi),
      .i_a_we   (1'b1),
      .i_a_addr (i_wr_addr),
      .i_a_wdata(i_wr_data),
      // Port A only writes, so its read data is left open.
      /* verilator lint_off PINCONNECTEMPTY */
      .o_a_rdata(),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_b_en   (rd_en_r),
      .i_b_we   (1'b0),
      .i_b_addr (rd_lo_addr_r),
      .i_b_wdata('0),
      .o_b_rdata(lo_rdata)
  );

  fgr_ram_2p #(
      .DEPTH(TB_DEPTH),
      .WIDTH(32)
  ) u_hi (
      .i_clk    (i_clk),
      .i_a_en   (i_wr_en && i_wr_hi),
      .i_a_we   (1'b1),
      .i_a_addr (i_wr_addr),
      .i_a_wdata(i_wr_data),
      // Port A only writes, so its read data is left open.
      /* verilator lint_off PINCONNECTEMPTY */
      .o_a_rdata(),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_b_en   (rd_en_r),
      .i_b_we   (1'b0),
      .i_b_addr (rd_hi_addr_r),
      .i_b_wdata('0),
      .o_b_rdata(hi_rdata)
  );

  assign o_lo = rd_data_vld_r ? fgr_cplx_t'(lo_rdata) : '0;
  assign o_hi = rd_data_vld_r ? fgr_cplx_t'(hi_rdata) : '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_release_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rel_vld |-> own_r[i_rel_pp])
  else $error("fgr_fft_tbuf: release of a half that eq does not own");

  a_done_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_vld && !i_done_drop |-> !own_r[i_done_pp])
  else $error("fgr_fft_tbuf: hand-over of a half that eq already owns");

  a_read_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_vld |-> ##TB_RD_LAT rd_data_vld_r)
  else $error("fgr_fft_tbuf: read latency differs from TB_RD_LAT");
`endif

endmodule
