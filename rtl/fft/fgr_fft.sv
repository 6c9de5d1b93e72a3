// FFT unit: window queue, ring reader, block exponents, SDF pipeline and tone buffer.
module fgr_fft
  import fgr_pkg::*;
#(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9
) (
    input logic           i_clk,
    input logic           i_rst_n,
    input logic     [1:0] i_flush,
    // Only fft_log2 and chain_mask of the configuration are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input fgr_cfg_t       i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // SYMBOL WINDOWS
    input logic     i_win_vld,
    // The window's end time is for ctl only.
    /* verilator lint_off UNUSEDSIGNAL */
    input fgr_win_t i_win,
    /* verilator lint_on UNUSEDSIGNAL */

    // RING READ
    output logic                     o_rd_vld,
    output logic      [ CHAIN_W-1:0] o_rd_chain,
    output logic      [LOG2_LIMIT:0] o_rd_addr,
    input  fgr_cplx_t                i_rd_data,

    // TONE STREAM
    output logic      o_tone_vld,
    output fgr_tone_t o_tone,

    // TONE BUFFER
    input  logic                    i_tb_rd_vld,
    input  logic                    i_tb_rd_pp,
    input  logic      [CHAIN_W-1:0] i_tb_rd_chain,
    input  logic      [ TONE_W-1:0] i_tb_rd_k,
    output fgr_cplx_t               o_tb_lo,
    output fgr_cplx_t               o_tb_hi,
    output logic                    o_tb_done_vld,
    output logic                    o_tb_done_pp,
    output fgr_tag_t                o_tb_done_tag,
    input  logic                    i_tb_rel_vld,
    input  logic                    i_tb_rel_pp,

    output logic o_ovr,
    output logic o_sat
);

  localparam int M = FFT_LOG2_MAX;
  localparam int NMAX = 2 ** M;
  localparam int IDX_W = M;
  localparam int RING_W = M + 1;
  localparam int LOG2_W = 4;
  localparam int LOG2_MIN = 6;
  localparam int WMAX = 17 + M;  // stage 0 output
  localparam int RAM_MIN_DEPTH = 128;  // shorter delay lines are flops
  localparam int WIN_DEPTH = 4;
  localparam int BLK_DEPTH = 8;
  localparam int ID_W = $clog2(BLK_DEPTH);
  localparam int DRAIN_W = M + 1;
  localparam int DRAIN_EXTRA = 64;  // pipeline input to output beyond N, with margin
  localparam int ENERGY_W = 33 + M;
  localparam int BITLEN_W = 6;
  localparam int SHIFT_W = 4;
  localparam int SAT_PEND_W = 10;
  localparam int TB_DEPTH = NUM_CHAINS * NMAX;
  localparam int TB_AW = $clog2(TB_DEPTH);
  localparam int HALF_W = M - 1;

  localparam logic [IDX_W-1:0] ALL_IDX = '1;
  localparam logic [IDX_W-1:0] ONE_IDX = 1;
  localparam logic [NUM_CHAINS-1:0] ONE_CHAIN = 1;
  localparam logic [TB_AW-1:0] CHAINS_TB = TB_AW'(unsigned'(NUM_CHAINS));
  localparam logic signed [WMAX:0] ONE_WIDE = 1;
  localparam logic signed [WMAX:0] ZERO_WIDE = 0;

  typedef struct packed {
    fgr_tag_t                   tag;
    logic [LOG2_LIMIT:0]        base;
    logic [MAX_CHAINS-1:0][3:0] lead;
  } symbol_t;

  typedef struct packed {
    symbol_t               sym;
    logic [LOG2_W-1:0]     log2;
    logic [NUM_CHAINS-1:0] mask;
  } queue_entry_t;

  typedef struct packed {
    fgr_tag_t           tag;
    logic [CHAIN_W-1:0] chain;
    logic [3:0]         lead;
    logic               first;  // first chain of the symbol
    logic               last;   // last chain of the symbol
  } block_t;

  // HELPERS
  function automatic logic [CHAIN_W-1:0] lowest_chain(logic [NUM_CHAINS-1:0] mask);
    lowest_chain = '0;
    for (int c = NUM_CHAINS - 1; c >= 0; c--) begin
      if (mask[c]) begin
        lowest_chain = CHAIN_W'(unsigned'(c));
      end
    end
  endfunction

  function automatic logic [BITLEN_W-1:0] bit_length(logic [ENERGY_W-1:0] value);
    bit_length = '0;
    for (int i = 0; i < ENERGY_W; i++) begin
      if (value[i]) begin
        bit_length = BITLEN_W'(unsigned'(i + 1));
      end
    end
  endfunction

  function automatic logic [TONE_W-1:0] bit_reverse(logic [IDX_W-1:0] value,
                                                    logic [LOG2_W-1:0] log2);
    logic [TONE_W-1:0] reversed;
    reversed = '0;
    for (int i = 0; i < IDX_W; i++) begin
      reversed[i] = value[IDX_W-1-i];
    end
    return reversed >> (IDX_W - int'(log2));
  endfunction

  // RUN-TIME SIZE
  logic [LOG2_W-1:0] m_pipe_r;
  logic [ IDX_W-1:0] n_mask;
  logic [ IDX_W-1:0] half_n;
  logic [LOG2_W-1:0] cfg_log2;

  assign n_mask = ~(ALL_IDX << m_pipe_r);
  assign half_n = ONE_IDX << (m_pipe_r - 1'b1);

  always_comb begin
    cfg_log2 = i_cfg.fft_log2;
    if (int'(i_cfg.fft_log2) > M) begin
      cfg_log2 = LOG2_W'(M);
    end else if (int'(i_cfg.fft_log2) < LOG2_MIN) begin
      cfg_log2 = LOG2_W'(LOG2_MIN);
    end
  end

  // WINDOW QUEUE
  queue_entry_t                 queue_r                                               [WIN_DEPTH];
  logic         [          1:0] q_wr_r;
  logic         [          1:0] q_rd_r;
  logic         [          2:0] q_count_r;
  logic         [WIN_DEPTH-1:0] q_dead_r;  // slot flushed since the window was queued
  logic                         win_flushed;
  logic                         head_dead;
  logic                         q_push;
  logic                         q_full_drop;
  logic                         q_pop;
  queue_entry_t                 q_head;
  queue_entry_t                 q_new;

  assign win_flushed = i_flush[i_win.tag.slot];
  assign q_push      = i_win_vld && !win_flushed && (int'(q_count_r) < WIN_DEPTH);
  assign q_full_drop = i_win_vld && !win_flushed && (int'(q_count_r) == WIN_DEPTH);
  assign q_head      = queue_r[q_rd_r];
  assign head_dead   = (q_count_r != '0) && (q_dead_r[q_rd_r] || i_flush[q_head.sym.tag.slot]);

  always_comb begin
    q_new          = '0;
    q_new.sym.tag  = i_win.tag;
    q_new.sym.base = i_win.base;
    q_new.sym.lead = i_win.lead;
    q_new.log2     = cfg_log2;
    q_new.mask     = i_cfg.chain_mask[NUM_CHAINS-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (q_push) begin
      queue_r[q_wr_r] <= q_new;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_wr_r    <= '0;
      q_rd_r    <= '0;
      q_count_r <= '0;
      q_dead_r  <= '0;
    end else begin
      for (int i = 0; i < WIN_DEPTH; i++) begin
        if (i_flush[queue_r[i].sym.tag.slot]) begin
          q_dead_r[i] <= 1'b1;
        end
      end
      if (q_push) begin
        q_dead_r[q_wr_r] <= 1'b0;
      end
      if (q_push) begin
        q_wr_r <= q_wr_r + 1'b1;
      end
      if (q_pop) begin
        q_rd_r <= q_rd_r + 1'b1;
      end
      q_count_r <= q_count_r + 3'(q_push) - 3'(q_pop);
    end
  end

  // RING READER
  logic                     rd_busy_r;
  logic    [     IDX_W-1:0] rd_n_r;
  logic    [   CHAIN_W-1:0] rd_chain_r;
  logic    [NUM_CHAINS-1:0] rd_rest_r;
  logic                     rd_first_r;
  symbol_t                  rd_win_r;
  logic    [      ID_W-1:0] rd_id_r;  // block being read
  logic    [      ID_W-1:0] blk_wr_r;  // next block id
  logic    [ BLK_DEPTH-1:0] blk_used_r;  // blocks started and not yet out
  logic                     rd_abort;
  logic                     rd_cut;
  logic    [      ID_W-1:0] rd_id;
  logic                     rd_chain_end;
  logic                     rd_sym_end;
  logic                     rd_free;
  logic                     head_fits;
  logic                     rd_start;
  logic                     blk_start;
  logic                     blk_done;
  logic    [   CHAIN_W-1:0] head_chain;
  logic    [   CHAIN_W-1:0] rest_chain;

  // A flush of the slot being read stops the reader in the same clock, and a window of another
  // slot may start at once, because the blocks in the pipeline are told apart by their id.
  assign rd_abort     = rd_busy_r && i_flush[rd_win_r.tag.slot];
  assign rd_cut       = rd_abort && (rd_n_r != '0);
  assign rd_chain_end = rd_busy_r && (rd_n_r == n_mask);
  assign rd_sym_end   = rd_chain_end && (rd_rest_r == '0);
  assign rd_free      = !rd_busy_r || rd_sym_end || rd_abort;
  assign head_fits    = (q_head.log2 == m_pipe_r) || (!rd_busy_r && (blk_used_r == '0));
  assign q_pop        = head_dead || (rd_free && (q_count_r != '0) && head_fits);
  assign rd_start     = q_pop && !head_dead && (q_head.mask != '0);
  assign head_chain   = lowest_chain(q_head.mask);
  assign rest_chain   = lowest_chain(rd_rest_r);
  assign blk_start    = rd_busy_r && (rd_n_r == '0) && !rd_abort;
  assign rd_id        = blk_start ? blk_wr_r : rd_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_busy_r  <= 1'b0;
      rd_n_r     <= '0;
      rd_chain_r <= '0;
      rd_rest_r  <= '0;
      rd_first_r <= 1'b0;
      rd_win_r   <= '0;
      m_pipe_r   <= LOG2_W'(LOG2_MIN);
    end else begin
      if (blk_start) begin
        rd_first_r <= 1'b0;
      end
      if (rd_start) begin
        rd_busy_r  <= 1'b1;
        rd_n_r     <= '0;
        rd_chain_r <= head_chain;
        rd_rest_r  <= q_head.mask & ~(ONE_CHAIN << head_chain);
        rd_first_r <= 1'b1;
        rd_win_r   <= q_head.sym;
        m_pipe_r   <= q_head.log2;
      end else if (rd_sym_end || rd_abort) begin
        rd_busy_r <= 1'b0;
        rd_n_r    <= '0;
        rd_rest_r <= '0;
      end else if (rd_chain_end) begin
        rd_n_r     <= '0;
        rd_chain_r <= rest_chain;
        rd_rest_r  <= rd_rest_r & ~(ONE_CHAIN << rest_chain);
      end else if (rd_busy_r) begin
        rd_n_r <= rd_n_r + 1'b1;
      end
    end
  end

  assign o_rd_vld   = rd_busy_r && !rd_abort;
  assign o_rd_chain = rd_chain_r;
  logic [RING_W-1:0] ring_addr;

  assign ring_addr = rd_win_r.base[RING_W-1:0] + RING_W'(rd_n_r);

  if (RING_W > LOG2_LIMIT) begin : g_ring_full
    assign o_rd_addr = ring_addr;
  end else begin : g_ring_part
    assign o_rd_addr = {{(LOG2_LIMIT + 1 - RING_W) {1'b0}}, ring_addr};
  end

  // BLOCK QUEUE
  // Every sample in the pipeline carries the id of its block, so the output finds its block and
  // exponent by id. A block cut short by a flush is freed once its samples can no longer reach
  // the output (drain_r).
  block_t                 blk_r                                        [BLK_DEPTH];
  logic   [  SHIFT_W-1:0] shift_q_r                                    [BLK_DEPTH];
  logic   [BLK_DEPTH-1:0] blk_cut_r;  // cut short by a flush
  logic   [BLK_DEPTH-1:0] blk_kill_r;  // slot flushed, outputs dropped
  logic   [BLK_DEPTH-1:0] shift_vld_r;
  logic   [  DRAIN_W-1:0] drain_r;
  logic                   blk_free;
  logic   [     ID_W-1:0] blk_free_id;
  logic                   shift_push;
  logic   [     ID_W-1:0] shift_id;
  logic   [  SHIFT_W-1:0] shift_new;
  block_t                 blk_new;
  block_t                 blk_head;
  logic   [  SHIFT_W-1:0] shift_head;
  logic   [     ID_W-1:0] z_id;

  always_comb begin
    blk_new       = '0;
    blk_new.tag   = rd_win_r.tag;
    blk_new.chain = rd_chain_r;
    blk_new.lead  = rd_win_r.lead[rd_chain_r];
    blk_new.first = rd_first_r;
    blk_new.last  = (rd_rest_r == '0);
  end

  assign blk_head   = blk_r[z_id];
  assign shift_head = shift_q_r[z_id];

  always_ff @(posedge i_clk) begin
    if (blk_start) begin
      blk_r[blk_wr_r] <= blk_new;
    end
    if (shift_push) begin
      shift_q_r[shift_id] <= shift_new;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blk_wr_r    <= '0;
      rd_id_r     <= '0;
      blk_used_r  <= '0;
      blk_cut_r   <= '0;
      blk_kill_r  <= '0;
      shift_vld_r <= '0;
      drain_r     <= '0;
    end else begin
      if (drain_r != '0) begin
        drain_r <= drain_r - 1'b1;
      end else begin
        blk_used_r <= blk_used_r & ~blk_cut_r;
        blk_cut_r  <= '0;
      end
      for (int i = 0; i < BLK_DEPTH; i++) begin
        if (i_flush[blk_r[i].tag.slot]) begin
          blk_kill_r[i] <= 1'b1;
        end
      end
      if (blk_free) begin
        blk_used_r[blk_free_id] <= 1'b0;
      end
      if (rd_cut) begin
        blk_cut_r[rd_id_r] <= 1'b1;
        drain_r            <= DRAIN_W'(n_mask) + DRAIN_W'(DRAIN_EXTRA);
      end
      if (shift_push) begin
        shift_vld_r[shift_id] <= 1'b1;
      end
      if (blk_start) begin
        blk_wr_r              <= blk_wr_r + 1'b1;
        rd_id_r               <= blk_wr_r;
        blk_used_r[blk_wr_r]  <= 1'b1;
        blk_cut_r[blk_wr_r]   <= 1'b0;
        blk_kill_r[blk_wr_r]  <= 1'b0;
        shift_vld_r[blk_wr_r] <= 1'b0;
      end
    end
  end

  // RING DATA ALIGN
  logic             rp_vld_r [RING_RD_LAT];
  logic [IDX_W-1:0] rp_idx_r [RING_RD_LAT];
  logic [      3:0] rp_lead_r[RING_RD_LAT];
  logic [ ID_W-1:0] rp_id_r  [RING_RD_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < RING_RD_LAT; i++) begin
        rp_vld_r[i]  <= 1'b0;
        rp_idx_r[i]  <= '0;
        rp_lead_r[i] <= '0;
        rp_id_r[i]   <= '0;
      end
    end else begin
      rp_vld_r[0]  <= o_rd_vld;
      rp_idx_r[0]  <= rd_n_r;
      rp_lead_r[0] <= rd_win_r.lead[rd_chain_r];
      rp_id_r[0]   <= rd_id;
      for (int i = 1; i < RING_RD_LAT; i++) begin
        rp_vld_r[i]  <= rp_vld_r[i-1];
        rp_idx_r[i]  <= rp_idx_r[i-1];
        rp_lead_r[i] <= rp_lead_r[i-1];
        rp_id_r[i]   <= rp_id_r[i-1];
      end
    end
  end

  // NORMALIZATION
  logic                    norm_vld_r;
  logic        [IDX_W-1:0] norm_idx_r;
  logic        [ ID_W-1:0] norm_id_r;
  logic signed [     15:0] norm_re_r;
  logic signed [     15:0] norm_im_r;
  logic                    norm_clamp_r;
  logic signed [     31:0] up_re;
  logic signed [     31:0] up_im;
  logic signed [     15:0] sat_re;
  logic signed [     15:0] sat_im;
  logic                    clamp_re;
  logic                    clamp_im;
  logic        [      3:0] lead_now;

  assign lead_now = rp_lead_r[RING_RD_LAT-1];
  assign up_re    = 32'(i_rd_data.re) <<< lead_now;
  assign up_im    = 32'(i_rd_data.im) <<< lead_now;

  always_comb begin
    clamp_re = 1'b1;
    clamp_im = 1'b1;
    if (up_re > 32'sd32767) begin
      sat_re = 16'sh7fff;
    end else if (up_re < -32'sd32768) begin
      sat_re = 16'sh8000;
    end else begin
      sat_re   = 16'(up_re);
      clamp_re = 1'b0;
    end
    if (up_im > 32'sd32767) begin
      sat_im = 16'sh7fff;
    end else if (up_im < -32'sd32768) begin
      sat_im = 16'sh8000;
    end else begin
      sat_im   = 16'(up_im);
      clamp_im = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      norm_vld_r   <= 1'b0;
      norm_idx_r   <= '0;
      norm_id_r    <= '0;
      norm_re_r    <= '0;
      norm_im_r    <= '0;
      norm_clamp_r <= 1'b0;
    end else begin
      norm_vld_r <= rp_vld_r[RING_RD_LAT-1];
      norm_idx_r <= rp_idx_r[RING_RD_LAT-1];
      norm_id_r <= rp_id_r[RING_RD_LAT-1];
      norm_re_r <= rp_vld_r[RING_RD_LAT-1] ? sat_re : 16'sd0;
      norm_im_r <= rp_vld_r[RING_RD_LAT-1] ? sat_im : 16'sd0;
      norm_clamp_r <= rp_vld_r[RING_RD_LAT-1] && (clamp_re || clamp_im) &&
          !blk_kill_r[rp_id_r[RING_RD_LAT-1]];
    end
  end

  // WINDOW ENERGY
  logic                       sq_vld_r;
  logic                       sq_first_r;
  logic                       sq_last_r;
  logic        [    ID_W-1:0] sq_id_r;
  logic signed [        31:0] sq_re_r;
  logic signed [        31:0] sq_im_r;
  logic                       pw_vld_r;
  logic                       pw_first_r;
  logic                       pw_last_r;
  logic        [    ID_W-1:0] pw_id_r;
  logic        [        32:0] pw_r;
  logic        [ENERGY_W-1:0] energy_r;
  logic                       energy_done_r;
  logic        [    ID_W-1:0] energy_id_r;
  logic        [BITLEN_W-1:0] energy_bits;
  logic        [  BITLEN_W:0] total_bits;
  logic        [  BITLEN_W:0] half_bits;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sq_vld_r      <= 1'b0;
      sq_first_r    <= 1'b0;
      sq_last_r     <= 1'b0;
      sq_id_r       <= '0;
      sq_re_r       <= '0;
      sq_im_r       <= '0;
      pw_vld_r      <= 1'b0;
      pw_first_r    <= 1'b0;
      pw_last_r     <= 1'b0;
      pw_id_r       <= '0;
      pw_r          <= '0;
      energy_r      <= '0;
      energy_done_r <= 1'b0;
      energy_id_r   <= '0;
    end else begin
      sq_vld_r      <= norm_vld_r;
      sq_first_r    <= norm_vld_r && (norm_idx_r == '0);
      sq_last_r     <= norm_vld_r && (norm_idx_r == n_mask);
      sq_id_r       <= norm_id_r;
      sq_re_r       <= norm_re_r * norm_re_r;
      sq_im_r       <= norm_im_r * norm_im_r;
      pw_vld_r      <= sq_vld_r;
      pw_first_r    <= sq_first_r;
      pw_last_r     <= sq_last_r;
      pw_id_r       <= sq_id_r;
      pw_r          <= 33'(unsigned'(sq_re_r)) + 33'(unsigned'(sq_im_r));
      energy_done_r <= pw_vld_r && pw_last_r;
      energy_id_r   <= pw_id_r;
      if (pw_vld_r) begin
        energy_r <= (pw_first_r ? '0 : energy_r) + ENERGY_W'(pw_r);
      end
    end
  end

  // OUTPUT SHIFT
  assign energy_bits = bit_length(energy_r);
  assign total_bits  = (energy_bits == '0) ? '0 : (BITLEN_W + 1)'(energy_bits) + (BITLEN_W + 1)'(m_pipe_r);
  assign half_bits = (total_bits + 1'b1) >> 1;
  assign shift_push = energy_done_r;
  assign shift_id = energy_id_r;
  assign shift_new = (half_bits > 7'd15) ? SHIFT_W'(half_bits - 7'd15) : '0;

  // PIPELINE
  logic                    link_vld[M+1];
  logic        [IDX_W-1:0] link_idx[M+1];
  logic        [ ID_W-1:0] link_id [M+1];
  logic signed [ WMAX-1:0] link_re [M+1];
  logic signed [ WMAX-1:0] link_im [M+1];
  logic        [    M-1:0] tw_sat;

  assign link_vld[M] = 1'b0;
  assign link_idx[M] = '0;
  assign link_id[M]  = '0;
  assign link_re[M]  = '0;
  assign link_im[M]  = '0;

  for (genvar d = M - 1; d >= 0; d--) begin : g_stage
    localparam int IN_W = 16 + M - d;
    localparam int OUT_W = 17 + M - d;

    logic                    in_vld;
    logic        [IDX_W-1:0] in_idx;
    logic        [ ID_W-1:0] in_id;
    logic signed [ IN_W-1:0] in_re;
    logic signed [ IN_W-1:0] in_im;
    logic                    bf_vld;
    logic        [IDX_W-1:0] bf_idx;
    logic        [ ID_W-1:0] bf_id;
    logic signed [OUT_W-1:0] bf_re;
    logic signed [OUT_W-1:0] bf_im;

    always_comb begin
      if (int'(m_pipe_r) == d + 1) begin
        in_vld = norm_vld_r;
        in_idx = norm_idx_r;
        in_id  = norm_id_r;
        in_re  = IN_W'(norm_re_r);
        in_im  = IN_W'(norm_im_r);
      end else if (int'(m_pipe_r) > d + 1) begin
        in_vld = link_vld[d+1];
        in_idx = link_idx[d+1];
        in_id  = link_id[d+1];
        in_re  = IN_W'(link_re[d+1]);
        in_im  = IN_W'(link_im[d+1]);
      end else begin
        in_vld = 1'b0;
        in_idx = '0;
        in_id  = '0;
        in_re  = '0;
        in_im  = '0;
      end
    end

    fgr_fft_bf #(
        .STAGE  (d),
        .IN_W   (IN_W),
        .OUT_W  (OUT_W),
        .IDX_W  (IDX_W),
        .ID_W   (ID_W),
        .USE_RAM(2 ** d >= RAM_MIN_DEPTH),
        .ROTATE (d % 2 == 1)
    ) u_bf (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_mask (n_mask),
        .i_vld  (in_vld),
        .i_idx  (in_idx),
        .i_id   (in_id),
        .i_re   (in_re),
        .i_im   (in_im),
        .o_vld  (bf_vld),
        .o_idx  (bf_idx),
        .o_id   (bf_id),
        .o_re   (bf_re),
        .o_im   (bf_im)
    );

    if (d % 2 == 0 && d >= 2) begin : g_twiddle
      logic                    tw_vld;
      logic        [IDX_W-1:0] tw_idx;
      logic        [ ID_W-1:0] tw_id;
      logic signed [OUT_W-1:0] tw_re;
      logic signed [OUT_W-1:0] tw_im;
      logic                    tw_over;

      fgr_fft_tw #(
          .STAGE(d),
          .W    (OUT_W),
          .IDX_W(IDX_W),
          .ID_W (ID_W)
      ) u_tw (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_lone (int'(m_pipe_r) == d + 1),
          .i_vld  (bf_vld),
          .i_idx  (bf_idx),
          .i_id   (bf_id),
          .i_re   (bf_re),
          .i_im   (bf_im),
          .o_vld  (tw_vld),
          .o_idx  (tw_idx),
          .o_id   (tw_id),
          .o_re   (tw_re),
          .o_im   (tw_im),
          .o_sat  (tw_over)
      );

      assign link_vld[d] = tw_vld;
      assign link_idx[d] = tw_idx;
      assign link_id[d]  = tw_id;
      assign link_re[d]  = WMAX'(tw_re);
      assign link_im[d]  = WMAX'(tw_im);
      assign tw_sat[d]   = tw_vld && tw_over && !blk_kill_r[tw_id];
    end else begin : g_direct
      assign link_vld[d] = bf_vld;
      assign link_idx[d] = bf_idx;
      assign link_id[d]  = bf_id;
      if (OUT_W < WMAX) begin : g_extend
        assign link_re[d] = WMAX'(bf_re);
        assign link_im[d] = WMAX'(bf_im);
      end else begin : g_full
        assign link_re[d] = bf_re;
        assign link_im[d] = bf_im;
      end
      assign tw_sat[d] = 1'b0;
    end
  end

  // OUTPUT ROUNDING
  logic                     z_vld;
  logic        [ IDX_W-1:0] z_idx;
  logic                     z_kill;
  logic                     z_live;
  logic                     z_first;
  logic                     z_last;
  logic signed [    WMAX:0] round_bias;
  logic                     o1_vld_r;
  logic        [TONE_W-1:0] o1_tone_r;
  logic                     o1_last_r;
  logic signed [    WMAX:0] o1_re_r;
  logic signed [    WMAX:0] o1_im_r;

  assign z_vld       = link_vld[0];
  assign z_idx       = link_idx[0];
  assign z_id        = link_id[0];
  assign z_kill      = blk_kill_r[z_id] || i_flush[blk_head.tag.slot];
  assign z_live      = z_vld && !z_kill;
  assign z_first     = z_live && (z_idx == '0);
  assign z_last      = z_live && (z_idx == n_mask);
  assign blk_free    = z_vld && (z_idx == n_mask);
  assign blk_free_id = z_id;
  assign round_bias  = (shift_head == '0) ? ZERO_WIDE : (ONE_WIDE <<< (shift_head - 1'b1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o1_vld_r  <= 1'b0;
      o1_tone_r <= '0;
      o1_last_r <= 1'b0;
      o1_re_r   <= '0;
      o1_im_r   <= '0;
    end else begin
      o1_vld_r  <= z_live;
      o1_tone_r <= bit_reverse(z_idx, m_pipe_r);
      o1_last_r <= z_last;
      o1_re_r   <= (WMAX + 1)'(link_re[0]) + round_bias;
      o1_im_r   <= (WMAX + 1)'(link_im[0]) + round_bias;
    end
  end

  // SYMBOL STATE
  logic                      pp_w_r;
  logic        [        1:0] own;
  logic                      size_vld;
  fgr_tag_t                  sym_tag_r;
  logic                      sym_pp_r;
  logic                      sym_write_r;
  logic                      cur_data_r;
  logic                      cur_last_r;
  logic        [CHAIN_W-1:0] cur_chain_r;
  logic        [SHIFT_W-1:0] cur_shift_r;
  logic                      ovr_r;
  logic                      take_open_r;  // latest half taken is not yet handed over
  logic                      take_pp_r;
  logic        [ SLOT_W-1:0] take_slot_r;
  logic signed [  EXP_W-1:0] blk_exp;
  logic                      blk_data;
  logic                      blk_ovr;

  assign blk_exp  = signed'({1'b0, shift_head}) - signed'({1'b0, blk_head.lead});
  assign blk_data = !blk_head.tag.train;
  assign blk_ovr  = z_first && blk_head.first && blk_data && own[pp_w_r];
  assign size_vld = z_first && blk_head.first && blk_data && !blk_ovr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pp_w_r      <= 1'b0;
      sym_tag_r   <= '0;
      sym_pp_r    <= 1'b0;
      sym_write_r <= 1'b0;
      cur_data_r  <= 1'b0;
      cur_last_r  <= 1'b0;
      cur_chain_r <= '0;
      cur_shift_r <= '0;
      ovr_r       <= 1'b0;
      take_open_r <= 1'b0;
      take_pp_r   <= 1'b0;
      take_slot_r <= '0;
    end else begin
      ovr_r <= blk_ovr || q_full_drop;

      // A symbol flushed before its hand-over gives its half back to the next data symbol, so a
      // flush never leaves a free half skipped while eq holds the other one.
      if (size_vld) begin
        take_open_r <= 1'b1;
        take_pp_r   <= pp_w_r;
        take_slot_r <= blk_head.tag.slot;
      end else if (o_tb_done_vld && (o_tb_done_pp == take_pp_r)) begin
        take_open_r <= 1'b0;
      end else if (take_open_r && i_flush[take_slot_r]) begin
        take_open_r <= 1'b0;
        pp_w_r      <= take_pp_r;
      end

      if (z_first) begin
        cur_data_r  <= blk_data;
        cur_last_r  <= blk_head.last;
        cur_chain_r <= blk_head.chain;
        cur_shift_r <= shift_head;
        if (blk_head.first) begin
          sym_tag_r                     <= blk_head.tag;
          sym_tag_r.exp[blk_head.chain] <= unsigned'(blk_exp);
          sym_tag_r.drop                <= blk_head.tag.drop || blk_ovr;
          sym_pp_r                      <= pp_w_r;
          sym_write_r                   <= blk_data && !blk_ovr;
          if (blk_data) begin
            pp_w_r <= !pp_w_r;
          end
        end else begin
          sym_tag_r.exp[blk_head.chain] <= unsigned'(blk_exp);
        end
      end
    end
  end

  assign o_ovr = ovr_r;

  // OUTPUT MANTISSA
  logic signed [    WMAX:0] shifted_re;
  logic signed [    WMAX:0] shifted_im;
  logic signed [      15:0] y_re;
  logic signed [      15:0] y_im;
  logic                     y_sat;
  logic                     tb_we_r;
  logic                     tb_hi_r;
  logic                     tb_pp_r;
  logic        [ TB_AW-1:0] tb_addr_r;
  logic        [HALF_W-1:0] half_low;
  logic                     done_step_r;
  logic                     o1_live;

  assign shifted_re = o1_re_r >>> cur_shift_r;
  assign shifted_im = o1_im_r >>> cur_shift_r;
  assign half_low   = o1_tone_r[HALF_W-1:0] & HALF_W'(half_n - 1'b1);

  always_comb begin
    y_sat = 1'b0;
    y_re  = 16'(shifted_re);
    y_im  = 16'(shifted_im);
    if (shifted_re > (WMAX + 1)'(32767)) begin
      y_re  = 16'sh7fff;
      y_sat = 1'b1;
    end else if (shifted_re < -(WMAX + 1)'(32768)) begin
      y_re  = 16'sh8000;
      y_sat = 1'b1;
    end
    if (shifted_im > (WMAX + 1)'(32767)) begin
      y_im  = 16'sh7fff;
      y_sat = 1'b1;
    end else if (shifted_im < -(WMAX + 1)'(32768)) begin
      y_im  = 16'sh8000;
      y_sat = 1'b1;
    end
  end

  // Nothing of a slot leaves after the clock of its flush.
  assign o1_live  = o1_vld_r && !i_flush[sym_tag_r.slot];
  assign blk_done = o1_live && o1_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tone_vld    <= 1'b0;
      o_tone        <= '0;
      tb_we_r       <= 1'b0;
      tb_hi_r       <= 1'b0;
      tb_pp_r       <= 1'b0;
      tb_addr_r     <= '0;
      done_step_r   <= 1'b0;
      o_tb_done_vld <= 1'b0;
      o_tb_done_pp  <= 1'b0;
      o_tb_done_tag <= '0;
    end else begin
      o_tone_vld <= o1_live;
      o_tone.tag <= o1_live ? sym_tag_r : '0;
      o_tone.chain <= o1_live ? cur_chain_r : '0;
      o_tone.tone <= o1_live ? o1_tone_r : '0;
      o_tone.last <= blk_done;
      o_tone.y.re <= o1_live ? y_re : 16'sd0;
      o_tone.y.im <= o1_live ? y_im : 16'sd0;
      tb_we_r <= o1_live && sym_write_r;
      tb_hi_r <= (o1_tone_r[IDX_W-1:0] & half_n) != '0;
      tb_pp_r <= sym_pp_r;
      tb_addr_r     <= ((TB_AW'(sym_pp_r) * CHAINS_TB + TB_AW'(cur_chain_r)) << HALF_W)
                     + TB_AW'(half_low);
      done_step_r <= blk_done && cur_last_r && cur_data_r;
      o_tb_done_vld <= done_step_r && !i_flush[o_tb_done_tag.slot];
      if (blk_done && cur_last_r && cur_data_r) begin
        o_tb_done_pp  <= sym_pp_r;
        o_tb_done_tag <= sym_tag_r;
      end
    end
  end

  // TONE BUFFER
  fgr_fft_tbuf #(
      .NUM_CHAINS  (NUM_CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_tbuf (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wr_en    (tb_we_r),
      .i_wr_hi    (tb_hi_r),
      .i_wr_addr  (tb_addr_r),
      .i_wr_data  (o_tone.y),
      .i_size_vld (size_vld),
      .i_size_pp  (pp_w_r),
      .i_size_log2(m_pipe_r),
      .i_done_vld (o_tb_done_vld),
      .i_done_pp  (o_tb_done_pp),
      .i_done_drop(o_tb_done_tag.drop),
      .o_own      (own),
      .i_rel_vld  (i_tb_rel_vld),
      .i_rel_pp   (i_tb_rel_pp),
      .i_rd_vld   (i_tb_rd_vld),
      .i_rd_pp    (i_tb_rd_pp),
      .i_rd_chain (i_tb_rd_chain),
      .i_rd_k     (i_tb_rd_k),
      .o_lo       (o_tb_lo),
      .o_hi       (o_tb_hi)
  );

  // SATURATION COUNT
  logic [SAT_PEND_W-1:0] sat_pend_r;
  logic [SAT_PEND_W+1:0] sat_total;
  logic                  sat_out_r;

  always_comb begin
    sat_total = (SAT_PEND_W + 2)'(sat_pend_r) + (SAT_PEND_W + 2)'(norm_clamp_r)
              + (SAT_PEND_W + 2)'(o1_live && y_sat);
    for (int d = 0; d < M; d++) begin
      sat_total = sat_total + (SAT_PEND_W + 2)'(tw_sat[d]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_pend_r <= '0;
      sat_out_r  <= 1'b0;
    end else begin
      sat_out_r <= sat_total != '0;
      if (sat_total == '0) begin
        sat_pend_r <= '0;
      end else if (sat_total - 1'b1 > (SAT_PEND_W + 2)'({SAT_PEND_W{1'b1}})) begin
        sat_pend_r <= '1;
      end else begin
        sat_pend_r <= SAT_PEND_W'(sat_total - 1'b1);
      end
    end
  end

  assign o_sat = sat_out_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_blk_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) blk_start |-> !blk_used_r[blk_wr_r])
  else $error("fgr_fft: block queue overflow");

  a_shift_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) z_first |-> shift_vld_r[z_id])
  else $error("fgr_fft: output of a chain started before its exponent was known");

  a_blk_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) z_vld |-> blk_used_r[z_id])
  else $error("fgr_fft: output without a block");

  a_shift_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    shift_push |-> blk_used_r[shift_id] && !shift_vld_r[shift_id])
  else $error("fgr_fft: exponent without a block");

  a_cut_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) z_vld && blk_cut_r[z_id] |-> drain_r != '0)
  else $error("fgr_fft: output of a cut block after its drain time");

  a_read_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_vld && !blk_start |-> !blk_kill_r[rd_id_r])
  else $error("fgr_fft: ring read for a flushed slot");

  // The last tones of a symbol are written after the next symbol has taken its half, so the
  // check uses the half of the write itself.
  a_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tb_we_r |-> !own[tb_pp_r])
  else $error("fgr_fft: tone buffer write into a half owned by eq");

  a_size_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_start && (q_head.log2 != m_pipe_r) |-> blk_used_r == '0)
  else $error("fgr_fft: size changed with symbols in flight");
`endif

endmodule
