// Per-block sample leads and the window lead that goes out with each symbol window.
module fgr_sync_lead
  import fgr_pkg::*;
#(
    parameter int NUM_CHAINS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic          i_cs_vld,
    input fgr_cs_t       i_cs,
    input logic          i_se,       // end of a sample time in block i_end_blk
    input logic    [5:0] i_end_blk,
    input logic    [1:0] i_flush,

    input logic           i_take,
    input fgr_win_t       i_take_win,  // every field but lead
    input logic     [5:0] i_take_blk,  // block of the window start

    output logic     o_win_vld,
    output fgr_win_t o_win
);

  // SIZES
  localparam int BLOCK_AW = 6;  // 64 blocks of 16 samples

  typedef logic [3:0] lead_t;

  function automatic lead_t sample_lead(fgr_cplx_t x);
    logic [SAMPLE_W:0] mag_re;
    logic [SAMPLE_W:0] mag_im;
    logic [SAMPLE_W:0] peak;
    int bits;
    mag_re = x.re[SAMPLE_W-1] ? unsigned'((SAMPLE_W + 1)'(-x.re)) : unsigned'((SAMPLE_W + 1)'(x.re));
    mag_im = x.im[SAMPLE_W-1] ? unsigned'((SAMPLE_W + 1)'(-x.im)) : unsigned'((SAMPLE_W + 1)'(x.im));
    peak = mag_re > mag_im ? mag_re : mag_im;
    bits = 0;
    for (int b = 0; b <= SAMPLE_W; b++) begin
      if (peak[b]) bits = b + 1;
    end
    return bits >= 15 ? 4'd0 : 4'(unsigned'(15 - bits));
  endfunction

  // LEAD HISTORY
  lead_t [NUM_CHAINS-1:0][(1<<BLOCK_AW)-1:0] blk_lead_r;
  lead_t [NUM_CHAINS-1:0]                    snap_lead_r;  // block of the last sample end, up to it
  lead_t [NUM_CHAINS-1:0][(1<<BLOCK_AW)-1:0] blk_view;
  lead_t                                     beat_lead;
  logic  [  BLOCK_AW-1:0]                    beat_blk;
  logic  [  BLOCK_AW-1:0]                    end_blk;

  assign beat_lead = sample_lead(i_cs.x);
  assign beat_blk  = i_cs.sidx[4+:BLOCK_AW];
  assign end_blk   = i_end_blk;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blk_lead_r <= '1;
    end else if (i_cs_vld) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (int'(i_cs.chain) == c) begin
          if (i_cs.sidx[3:0] == 4'd0 || beat_lead < blk_lead_r[c][beat_blk]) begin
            blk_lead_r[c][beat_blk] <= beat_lead;
          end
        end
      end
    end
  end

  // A window taken between sample ends must not see beats of the sample time in
  // progress, so the current block is read from its copy at the last sample end.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_lead_r <= '1;
    end else if (i_se) begin
      for (int c = 0; c < NUM_CHAINS; c++) snap_lead_r[c] <= blk_lead_r[c][end_blk];
    end
  end

  always_comb begin
    blk_view = blk_lead_r;
    if (!i_se) begin
      for (int c = 0; c < NUM_CHAINS; c++) blk_view[c][end_blk] = snap_lead_r[c];
    end
  end

  // WINDOW LEAD
  logic                           lw_vld_r;
  fgr_win_t                       lw_win_r;
  lead_t    [NUM_CHAINS-1:0][7:0] lw_group_r;
  logic     [  BLOCK_AW-1:0]      blk_first;
  logic     [  BLOCK_AW-1:0]      blk_span;

  assign blk_first = i_take_blk;
  assign blk_span  = i_take_win.wend[4+:BLOCK_AW] - i_take_blk;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lw_vld_r   <= 1'b0;
      lw_win_r   <= '0;
      lw_group_r <= '0;
    end else begin
      lw_vld_r <= i_take && !i_flush[i_take_win.tag.slot];
      if (i_take) begin
        lw_win_r <= i_take_win;
        for (int c = 0; c < NUM_CHAINS; c++) begin
          for (int g = 0; g < 8; g++) begin
            lead_t best;
            best = 4'd15;
            for (int k = 0; k < 8; k++) begin
              logic [BLOCK_AW-1:0] offset;
              offset = BLOCK_AW'(unsigned'(8 * g + k)) - blk_first;
              if (offset <= blk_span && blk_view[c][8*g+k] < best) begin
                best = blk_view[c][8*g+k];
              end
            end
            lw_group_r[c][g] <= best;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_win_vld <= 1'b0;
      o_win     <= '0;
    end else begin
      o_win_vld <= lw_vld_r && !i_flush[lw_win_r.tag.slot];
      if (lw_vld_r) begin
        o_win <= lw_win_r;
        for (int c = 0; c < NUM_CHAINS; c++) begin
          lead_t best;
          best = 4'd15;
          for (int g = 0; g < 8; g++) begin
            if (lw_group_r[c][g] < best) best = lw_group_r[c][g];
          end
          o_win.lead[c] <= best;
        end
      end
    end
  end

  // fields that the leads do not need
  logic unused;
  assign unused = ^{i_cs.sat, i_cs.clip, i_cs.blank, i_cs.en, i_cs.first, i_cs.last, i_take_win.lead};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_win_vld))
  else $error("fgr_sync_lead: unknown window valid");
`endif

endmodule
