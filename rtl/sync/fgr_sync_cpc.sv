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
    input logic [  SIDX_W-1:0] i_end,    // latest sample time that has ended
    input logic                i_abort,

    // RING PORT A
    input  logic      [NUM_CHAINS-1:0]              i_blocked,  // chain written this clock
    output logic      [NUM_CHAINS-1:0]              o_rd_en,
    output logic      [NUM_CHAINS-1:0][RING_AW-1:0] o_rd_addr,
    input  fgr_cplx_t [NUM_CHAINS-1:0]              i_rd_data,

    input logic              i_commit,
    input logic [SLOT_W-1:0] i_commit_slot,
    input logic [       1:0] i_flush,

    output logic                     o_busy,
    output logic      [  SLOT_W-1:0] o_busy_slot,
    output logic                     o_cpc_vld,
    output fgr_corr_t                o_cpc,
    output logic      [  SLOT_W-1:0] o_cpc_slot,
    output logic      [NTRAIN_W-1:0] o_cpc_idx
);

  // SIZES
  // Every chain delivers one product per sample time, so NUM_CHAINS real multiplies per
  // clock keep up with the stream.
  localparam int MULTS = (NUM_CHAINS > 2) ? 4 : NUM_CHAINS;
  localparam int STEPS = 4 / MULTS;  // clocks per complex product
  localparam int STEP_W = (STEPS > 1) ? $clog2(STEPS) : 1;
  localparam int PROD_W = 2 * SAMPLE_W;
  localparam int TERM_W = PROD_W + 1;
  localparam int TOTAL_W = TERM_W + 9;  // four chains of up to 128 products
  localparam logic [7:0] ENDED_MAX = 8'd255;
  localparam logic [NTRAIN_W-1:0] CPC_COMMIT = 3'd7;

  typedef logic signed [TOTAL_W-1:0] total_t;
  typedef logic signed [SAMPLE_W-1:0] operand_t;
  typedef logic signed [PROD_W-1:0] product_t;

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

  logic      [   RING_AW-1:0] fft_len;
  logic      [           7:0] last_k;
  logic      [           7:0] len_r;
  logic                       busy_r;
  logic      [    SLOT_W-1:0] slot_r;
  logic      [  NTRAIN_W-1:0] idx_r;
  logic      [    SIDX_W-1:0] base_r;
  logic      [           7:0] ended_r;  // tail samples that have ended
  logic      [NUM_CHAINS-1:0] lane_idle;
  logic      [NUM_CHAINS-1:0] lane_full;
  logic      [NUM_CHAINS-1:0] lane_arrive;
  logic      [NUM_CHAINS-1:0] pair_vld;
  logic      [NUM_CHAINS-1:0] grant;
  fgr_cplx_t [NUM_CHAINS-1:0] pair_pre;
  fgr_cplx_t [NUM_CHAINS-1:0] pair_tail;

  assign fft_len = RING_AW'(1'b1) << i_cfg.fft_log2;
  assign last_k  = len_r - 8'd1;

  // ENDED TAIL SAMPLES
  // The count is taken from i_base in the start clock, so that a correlation whose
  // samples are all in the rings reads from the next clock on.
  logic [SIDX_W-1:0] tail_base;
  logic [SIDX_W-1:0] tail_gap;

  assign tail_base = i_start ? i_base : base_r;
  assign tail_gap  = i_end - tail_base - SIDX_W'(fft_len);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ended_r <= '0;
    end else if (tail_gap[SIDX_W-1]) begin
      ended_r <= '0;
    end else if (tail_gap >= SIDX_W'(ENDED_MAX)) begin
      ended_r <= ENDED_MAX;
    end else begin
      ended_r <= 8'(tail_gap) + 8'd1;
    end
  end

  // LANES
  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_lane
    logic            act_r;
    logic      [7:0] k_r;
    logic            tail_r;
    logic            rd_vld_r;
    logic            rd_tail_r;
    fgr_cplx_t       pre_r;
    logic            pair_vld_r;
    fgr_cplx_t       pair_pre_r;
    fgr_cplx_t       pair_tail_r;
    logic            arrive;  // tail data on the read port
    logic            issue;

    // Both reads of a pair wait for the end of its tail sample, because a correlation
    // that starts early also finds its prefix still ahead of the stream.
    assign issue = act_r && !i_blocked[c] && k_r < ended_r && (!tail_r || !pair_vld_r || grant[c]);

    assign o_rd_en[c] = issue;
    assign o_rd_addr[c] = base_r[RING_AW-1:0] + RING_AW'(k_r) + (tail_r ? fft_len : '0);
    assign lane_idle[c] = !act_r && !rd_vld_r && !pair_vld_r;

    // a pair can be granted in the clock its tail arrives, without a stop in the register
    assign arrive = rd_vld_r && rd_tail_r;
    assign lane_full[c] = pair_vld_r;
    assign lane_arrive[c] = arrive;
    assign pair_vld[c] = pair_vld_r || arrive;
    assign pair_pre[c] = pair_vld_r ? pair_pre_r : pre_r;
    assign pair_tail[c] = pair_vld_r ? pair_tail_r : i_rd_data[c];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_abort) begin
        act_r       <= 1'b0;
        k_r         <= '0;
        tail_r      <= 1'b0;
        rd_vld_r    <= 1'b0;
        rd_tail_r   <= 1'b0;
        pre_r       <= '0;
        pair_vld_r  <= 1'b0;
        pair_pre_r  <= '0;
        pair_tail_r <= '0;
      end else begin
        // read sequence: prefix k, tail k, prefix k+1, ...
        if (i_start) begin
          act_r  <= i_cfg.chain_mask[c];
          k_r    <= '0;
          tail_r <= 1'b0;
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

        if (arrive && !grant[c]) begin
          pair_vld_r  <= 1'b1;
          pair_pre_r  <= pre_r;
          pair_tail_r <= i_rd_data[c];
        end else if (grant[c]) begin
          pair_vld_r <= 1'b0;
        end
      end
    end
  end

  // ROUND ROBIN
  logic [CHAIN_W-1:0] next_r;
  logic               op_busy;  // later steps of the previous pair

  always_comb begin
    logic found;
    grant = '0;
    found = 1'b0;
    if (!op_busy) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (!found && pair_vld[c] && c >= int'(next_r)) begin
          grant[c] = 1'b1;
          found    = 1'b1;
        end
      end
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (!found && pair_vld[c]) begin
          grant[c] = 1'b1;
          found    = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (grant[c]) next_r <= (c == NUM_CHAINS - 1) ? '0 : CHAIN_W'(c + 1);
      end
    end
  end

  // SHARED MULTIPLIERS
  // Step s of a pair forms the terms s·MULTS to s·MULTS + MULTS - 1 of (ac, bd, bc, ad)
  // for the tail a+jb and the prefix c+jd. Step 0 is taken straight from the granted
  // pair, so the lane can refill while the later steps run from a copy.
  fgr_cplx_t              held_pre;
  fgr_cplx_t              held_tail;
  logic      [STEP_W-1:0] held_step;
  fgr_cplx_t              sel_pre;
  fgr_cplx_t              sel_tail;
  logic      [STEP_W-1:0] sel_step;
  operand_t  [ MULTS-1:0] op_a;
  operand_t  [ MULTS-1:0] op_b;
  logic                   prod_vld_r;
  logic      [STEP_W-1:0] prod_step_r;
  product_t  [ MULTS-1:0] prod_r;

  if (STEPS > 1) begin : g_steps
    logic                   op_vld_r;
    logic      [STEP_W-1:0] step_r;
    fgr_cplx_t              op_pre_r;
    fgr_cplx_t              op_tail_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_abort) begin
        op_vld_r  <= 1'b0;
        step_r    <= '0;
        op_pre_r  <= '0;
        op_tail_r <= '0;
      end else if (|grant) begin
        op_vld_r  <= 1'b1;
        step_r    <= STEP_W'(1'b1);
        op_pre_r  <= sel_pre;
        op_tail_r <= sel_tail;
      end else if (op_vld_r) begin
        step_r <= step_r + STEP_W'(1'b1);
        if (int'(step_r) == STEPS - 1) begin
          op_vld_r <= 1'b0;
        end
      end
    end

    assign op_busy   = op_vld_r;
    assign held_pre  = op_pre_r;
    assign held_tail = op_tail_r;
    assign held_step = step_r;
  end else begin : g_single
    assign op_busy   = 1'b0;
    assign held_pre  = '0;
    assign held_tail = '0;
    assign held_step = '0;
  end

  always_comb begin
    sel_pre  = held_pre;
    sel_tail = held_tail;
    sel_step = held_step;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (grant[c]) begin
        sel_pre  = pair_pre[c];
        sel_tail = pair_tail[c];
        sel_step = '0;
      end
    end
    for (int m = 0; m < MULTS; m++) begin
      int term;
      term    = int'(sel_step) * MULTS + m;
      op_a[m] = (term == 0 || term == 3) ? sel_tail.re : sel_tail.im;
      op_b[m] = (term == 0 || term == 2) ? sel_pre.re : sel_pre.im;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      prod_vld_r  <= 1'b0;
      prod_step_r <= '0;
      prod_r      <= '0;
    end else begin
      prod_vld_r  <= |grant || op_busy;
      prod_step_r <= sel_step;
      for (int m = 0; m < MULTS; m++) begin
        prod_r[m] <= op_a[m] * op_b[m];
      end
    end
  end

  // ACCUMULATION
  logic signed [TERM_W-1:0] add_re;
  logic signed [TERM_W-1:0] add_im;
  total_t                   acc_re_r;
  total_t                   acc_im_r;

  always_comb begin
    add_re = '0;
    add_im = '0;
    for (int m = 0; m < MULTS; m++) begin
      int term;
      term = int'(prod_step_r) * MULTS + m;
      if (term < 2) begin
        add_re = add_re + TERM_W'(prod_r[m]);
      end else if (term == 2) begin
        add_im = add_im + TERM_W'(prod_r[m]);
      end else begin
        add_im = add_im - TERM_W'(prod_r[m]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      acc_re_r <= '0;
      acc_im_r <= '0;
    end else if (prod_vld_r) begin
      acc_re_r <= acc_re_r + TOTAL_W'(add_re);
      acc_im_r <= acc_im_r + TOTAL_W'(add_im);
    end
  end

  // CONTROL
  logic started_r;
  logic finish;

  assign finish = busy_r && started_r && &lane_idle && !op_busy && !prod_vld_r;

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
        base_r    <= i_base;
      end else if (finish) begin
        busy_r <= 1'b0;
      end
    end
  end

  assign o_busy      = busy_r;
  assign o_busy_slot = slot_r;

  logic                     done_r;
  logic      [  SLOT_W-1:0] done_slot_r;
  logic      [NTRAIN_W-1:0] done_idx_r;
  fgr_corr_t                done_value_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r       <= 1'b0;
      done_slot_r  <= '0;
      done_idx_r   <= '0;
      done_value_r <= '0;
    end else begin
      done_r <= finish && !i_abort;
      if (finish) begin
        done_slot_r  <= slot_r;
        done_idx_r   <= idx_r;
        done_value_r <= corr_norm(acc_re_r, acc_im_r);
      end
    end
  end

  // OUTPUT, commit first
  logic                     res_pend_r;
  logic      [  SLOT_W-1:0] res_slot_r;
  logic      [NTRAIN_W-1:0] res_idx_r;
  fgr_corr_t                res_value_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_pend_r  <= 1'b0;
      res_slot_r  <= '0;
      res_idx_r   <= '0;
      res_value_r <= '0;
      o_cpc_vld   <= 1'b0;
      o_cpc       <= '0;
      o_cpc_slot  <= '0;
      o_cpc_idx   <= '0;
    end else begin
      o_cpc_vld <= 1'b0;
      // a result that meets a commit waits one clock
      if (i_commit) begin
        o_cpc_vld  <= 1'b1;
        o_cpc      <= '0;
        o_cpc_slot <= i_commit_slot;
        o_cpc_idx  <= CPC_COMMIT;
      end else if (res_pend_r) begin
        o_cpc_vld  <= !i_flush[res_slot_r];
        o_cpc      <= res_value_r;
        o_cpc_slot <= res_slot_r;
        o_cpc_idx  <= res_idx_r;
      end else if (done_r) begin
        o_cpc_vld  <= !i_flush[done_slot_r];
        o_cpc      <= done_value_r;
        o_cpc_slot <= done_slot_r;
        o_cpc_idx  <= done_idx_r;
      end

      if (done_r && (i_commit || res_pend_r)) begin
        res_pend_r  <= 1'b1;
        res_slot_r  <= done_slot_r;
        res_idx_r   <= done_idx_r;
        res_value_r <= done_value_r;
      end else if (!i_commit) begin
        res_pend_r <= 1'b0;
      end
    end
  end

  // fields that the correlator does not need
  logic unused;
  assign unused = ^{i_cfg};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r || i_abort)
  else $error("fgr_sync_cpc: start while busy");

  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_cpc_vld, o_busy, o_rd_en}
  ))
  else $error("fgr_sync_cpc: unknown control output");

  a_read_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_rd_en & i_blocked) == '0)
  else $error("fgr_sync_cpc: read on a port that is being written");

  a_pair_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lane_full & lane_arrive) == '0)
  else $error("fgr_sync_cpc: tail data arrived at a full pair register");

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant))
  else $error("fgr_sync_cpc: two pairs granted in one clock");
`endif

endmodule
