// Prefix-to-tail correlation of one training symbol, read back from the rings.
module fgr_sync_cpc
  import fgr_pkg::*;
#(
    parameter int NUM_CHAINS = 4,
    parameter int RING_AW    = 10
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input fgr_cfg_t i_cfg,

    input logic                i_start,
    input logic [  SLOT_W-1:0] i_slot,
    input logic [NTRAIN_W-1:0] i_idx,
    input logic [  SIDX_W-1:0] i_base,   // first prefix sample used
    input logic [         7:0] i_len,    // prefix samples used
    input logic                i_abort,

    // RING PORT A
    input  logic      [NUM_CHAINS-1:0]              i_blocked,  // chain written this clock
    output logic      [NUM_CHAINS-1:0]              o_rd_en,
    output logic      [NUM_CHAINS-1:0][RING_AW-1:0] o_rd_addr,
    input  fgr_cplx_t [NUM_CHAINS-1:0]              i_rd_data,

    output logic                     o_busy,
    output logic      [  SLOT_W-1:0] o_busy_slot,
    output logic                     o_done,
    output logic      [  SLOT_W-1:0] o_slot,
    output logic      [NTRAIN_W-1:0] o_idx,
    output fgr_corr_t                o_cpc
);

  // SIZES
  localparam int PROD_W = 2 * SAMPLE_W;
  localparam int TERM_W = PROD_W + 1;
  localparam int LANE_W = TERM_W + 7;  // cp up to 128
  localparam int TOTAL_W = LANE_W + 2;

  typedef logic signed [LANE_W-1:0] lane_t;
  typedef logic signed [TOTAL_W-1:0] total_t;

  // smallest right shift that leaves both components within CORR_W signed bits
  function automatic fgr_corr_t corr_norm(total_t re, total_t im);
    total_t re_top;
    total_t im_top;
    int shift;
    fgr_corr_t result;
    shift = 0;
    for (int w = CORR_W; w < TOTAL_W; w++) begin
      re_top = re >>> (w - 1);
      im_top = im >>> (w - 1);
      if ((re_top != 0 && re_top != -1) || (im_top != 0 && im_top != -1)) begin
        shift = w - CORR_W + 1;
      end
    end
    result.re = CORR_W'(re >>> shift);
    result.im = CORR_W'(im >>> shift);
    return result;
  endfunction

  logic  [   RING_AW-1:0] len;
  logic  [           7:0] last_k;
  logic  [           7:0] len_r;
  logic                   busy_r;
  logic  [    SLOT_W-1:0] slot_r;
  logic  [  NTRAIN_W-1:0] idx_r;
  logic  [   RING_AW-1:0] base_r;
  logic  [NUM_CHAINS-1:0] lane_idle;
  lane_t [NUM_CHAINS-1:0] lane_re;
  lane_t [NUM_CHAINS-1:0] lane_im;

  assign len    = RING_AW'(1'b1) << i_cfg.fft_log2;
  assign last_k = len_r - 8'd1;

  // LANES
  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_lane
    logic                     act_r;
    logic        [       7:0] k_r;
    logic                     tail_r;
    logic                     rd_vld_r;
    logic                     rd_tail_r;
    fgr_cplx_t                pre_r;
    logic                     prod_vld_r;
    logic signed [PROD_W-1:0] ac_r;
    logic signed [PROD_W-1:0] bd_r;
    logic signed [PROD_W-1:0] bc_r;
    logic signed [PROD_W-1:0] ad_r;
    lane_t                    acc_re_r;
    lane_t                    acc_im_r;
    logic                     issue;

    assign issue        = act_r && !i_blocked[c];
    assign o_rd_en[c]   = issue;
    assign o_rd_addr[c] = base_r + RING_AW'(k_r) + (tail_r ? len : '0);
    assign lane_idle[c] = !act_r && !rd_vld_r && !prod_vld_r;
    assign lane_re[c]   = acc_re_r;
    assign lane_im[c]   = acc_im_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_abort) begin
        act_r      <= 1'b0;
        k_r        <= '0;
        tail_r     <= 1'b0;
        rd_vld_r   <= 1'b0;
        rd_tail_r  <= 1'b0;
        pre_r      <= '0;
        prod_vld_r <= 1'b0;
        ac_r       <= '0;
        bd_r       <= '0;
        bc_r       <= '0;
        ad_r       <= '0;
        acc_re_r   <= '0;
        acc_im_r   <= '0;
      end else begin
        // read sequence: prefix k, tail k, prefix k+1, ...
        if (i_start) begin
          act_r  <= i_cfg.chain_mask[c];
          k_r    <= '0;
          tail_r   <= 1'b0;
          acc_re_r <= '0;
          acc_im_r <= '0;
        end else if (issue) begin
          tail_r <= !tail_r;
          if (tail_r) begin
            k_r <= k_r + 8'd1;
            if (k_r == last_k) begin
              act_r <= 1'b0;
            end
          end
        end

        rd_vld_r  <= issue && !i_start;
        rd_tail_r <= tail_r;
        if (rd_vld_r && !rd_tail_r) begin
          pre_r <= i_rd_data[c];
        end

        // tail times conj(prefix)
        prod_vld_r <= rd_vld_r && rd_tail_r;
        ac_r <= i_rd_data[c].re * pre_r.re;
        bd_r <= i_rd_data[c].im * pre_r.im;
        bc_r <= i_rd_data[c].im * pre_r.re;
        ad_r <= i_rd_data[c].re * pre_r.im;

        if (prod_vld_r) begin
          acc_re_r <= acc_re_r + LANE_W'(TERM_W'(ac_r) + TERM_W'(bd_r));
          acc_im_r <= acc_im_r + LANE_W'(TERM_W'(bc_r) - TERM_W'(ad_r));
        end
      end
    end
  end

  // CHAIN SUM
  total_t sum_re;
  total_t sum_im;

  always_comb begin
    sum_re = '0;
    sum_im = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      sum_re = sum_re + TOTAL_W'(lane_re[c]);
      sum_im = sum_im + TOTAL_W'(lane_im[c]);
    end
  end

  // CONTROL
  logic started_r;
  logic finish;

  assign finish = busy_r && started_r && &lane_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      busy_r    <= 1'b0;
      started_r <= 1'b0;
      slot_r    <= '0;
      idx_r     <= '0;
      len_r     <= '0;
      base_r    <= '0;
    end else begin
      started_r <= busy_r;
      if (i_start) begin
        busy_r    <= 1'b1;
        started_r <= 1'b0;
        slot_r    <= i_slot;
        idx_r     <= i_idx;
        len_r     <= i_len;
        base_r    <= i_base[RING_AW-1:0];
      end else if (finish) begin
        busy_r <= 1'b0;
      end
    end
  end

  assign o_busy      = busy_r;
  assign o_busy_slot = slot_r;

  // chain sum, then the normalization one clock later
  logic                  total_vld_r;
  total_t                total_re_r;
  total_t                total_im_r;
  logic   [  SLOT_W-1:0] total_slot_r;
  logic   [NTRAIN_W-1:0] total_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      total_vld_r  <= 1'b0;
      total_re_r   <= '0;
      total_im_r   <= '0;
      total_slot_r <= '0;
      total_idx_r  <= '0;
      o_done       <= 1'b0;
      o_slot       <= '0;
      o_idx        <= '0;
      o_cpc        <= '0;
    end else begin
      total_vld_r <= finish && !i_abort;
      if (finish) begin
        total_re_r   <= sum_re;
        total_im_r   <= sum_im;
        total_slot_r <= slot_r;
        total_idx_r  <= idx_r;
      end
      o_done <= total_vld_r && !i_abort;
      if (total_vld_r) begin
        o_slot <= total_slot_r;
        o_idx  <= total_idx_r;
        o_cpc  <= corr_norm(total_re_r, total_im_r);
      end
    end
  end

  // fields that the correlator does not need
  logic unused;
  assign unused = ^{i_cfg, i_base[SIDX_W-1:RING_AW]};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r || i_abort)
  else $error("fgr_sync_cpc: start while busy");

  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_done, o_busy, o_rd_en}))
  else $error("fgr_sync_cpc: unknown control output");

  a_read_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_rd_en & i_blocked) == '0)
  else $error("fgr_sync_cpc: read on a port that is being written");
`endif

endmodule
