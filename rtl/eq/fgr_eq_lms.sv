// Decision-directed LMS update of the W memory, one (entry, chain) per clock.
module fgr_eq_lms
  import fgr_pkg::*;
  import fgr_eq_pkg::*;
#(
    parameter  int NUM_CHAINS = 4,
    parameter  int ENTRIES     = 257,
    parameter  int BEAT_CLOCKS = 1,
    parameter  int DLY_DEPTH   = 128,
    parameter  int ENT_DEPTH   = 64,
    localparam int W_AW        = $clog2(ENTRIES * NUM_CHAINS),
    localparam int E_AW        = $clog2(ENTRIES),
    localparam int B_W         = 20,
    localparam int DLY_AW      = $clog2(DLY_DEPTH),
    localparam int ENT_CW      = $clog2(ENT_DEPTH + 1)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic        [          3:0] i_mu,
    input  logic        [          3:0] i_leak,
    input  logic        [    CHAIN_W:0] i_chain_count,
    input  logic                        i_obs_vld,
    input  logic        [     W_AW-1:0] i_obs_addr,
    input  logic        [4*2*COEF_W-1:0] i_obs_w,
    input  logic signed [      B_W-1:0] i_obs_b0_re,
    input  logic signed [      B_W-1:0] i_obs_b0_im,
    input  logic signed [      B_W-1:0] i_obs_b1_re,
    input  logic signed [      B_W-1:0] i_obs_b1_im,
    input  logic                        i_ent_vld,
    input  logic        [          4:0] i_ent_m,
    input  logic        [          5:0] i_ent_sh,
    input  logic                        i_ent_half,
    input  logic        [  ENTRY_W-1:0] i_ent_entry,
    input  logic                        i_ent_last,
    input  logic                        i_ent_pent,
    input  logic                        i_err_vld,
    input  logic                        i_err_hi,
    input  logic                        i_err_end,
    input  logic        [  ENTRY_W+1:0] i_err_route,
    input  grad_t                       i_err_g,
    input  grad_t                       i_err_gi,
    output logic                        o_w_we,
    output logic        [     W_AW-1:0] o_w_addr,
    output logic        [4*2*COEF_W-1:0] o_w_wdata,
    output logic                        o_sh_we,
    output logic        [     E_AW-1:0] o_sh_addr,
    output logic        [          5:0] o_sh_wdata,
    output logic        [    ENTRY_W:0] o_done_count,
    output logic                        o_sym_done,
    output logic                        o_busy
);

  // FORMATS
  localparam int WORD_W = 4 * 2 * COEF_W;
  localparam int DLY_W = WORD_W + W_AW + 4 * B_W;
  localparam int ENT_W = 5 + 6 + 1 + ENTRY_W + 2;
  localparam int ERR_REC_W = 4 * 2 * GRAD_W;
  localparam int ERR_DEPTH = ENT_DEPTH;  // never more records than queued entries
  localparam int ERR_CW = $clog2(ERR_DEPTH + 1);
  localparam logic [DLY_AW-1:0] DLY_LAST = DLY_AW'(DLY_DEPTH - 1);
  localparam int D_W = GRAD_W + OBS_W + 1;  // exact sum of two products

  typedef logic signed [OBS_W-1:0] obs_t;
  typedef logic signed [D_W-1:0] d_t;
  typedef logic signed [STEP_W-1:0] step_t;

  typedef struct packed {
    logic [WORD_W-1:0]  w;
    logic [W_AW-1:0]    addr;
    logic signed [B_W-1:0] b0_re;
    logic signed [B_W-1:0] b0_im;
    logic signed [B_W-1:0] b1_re;
    logic signed [B_W-1:0] b1_im;
  } dly_t;

  typedef struct packed {
    logic [4:0]         m;
    logic [5:0]         sh;
    logic               half;  // halve W and lower SH by one
    logic [ENTRY_W-1:0] entry;
    logic               last;  // last entry of its symbol
    logic               pent;  // pilot entry, whose record comes from the pilot stream
  } ent_t;

  typedef struct packed {
    grad_t g0;
    grad_t g0i;
    grad_t g1;
    grad_t g1i;
  } err_rec_t;

  // DELAY MEMORY
  logic [DLY_AW-1:0] dly_wr_r;
  logic [DLY_AW-1:0] dly_rd_r;
  logic [  DLY_AW:0] dly_count_r;
  logic              dly_read;
  dly_t              dly_in;
  logic [ DLY_W-1:0] dly_rdata;
  logic [ DLY_W-1:0] dly_unused;

  assign dly_in = '{
          w: i_obs_w,
          addr: i_obs_addr,
          b0_re: i_obs_b0_re,
          b0_im: i_obs_b0_im,
          b1_re: i_obs_b1_re,
          b1_im: i_obs_b1_im
      };

  fgr_ram_2p #(
      .DEPTH(DLY_DEPTH),
      .WIDTH(DLY_W)
  ) u_dly (
      .i_clk    (i_clk),
      .i_a_en   (i_rst_n && i_obs_vld),
      .i_a_we   (1'b1),
      .i_a_addr (dly_wr_r),
      .i_a_wdata(dly_in),
      .o_a_rdata(dly_unused),
      .i_b_en   (i_rst_n && dly_read),
      .i_b_we   (1'b0),
      .i_b_addr (dly_rd_r),
      .i_b_wdata('0),
      .o_b_rdata(dly_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dly_wr_r <= '0;
      dly_rd_r <= '0;
      dly_count_r <= '0;
    end else begin
      if (i_obs_vld) begin
        dly_wr_r <= (dly_wr_r == DLY_LAST) ? '0 : dly_wr_r + 1'b1;
      end
      if (dly_read) begin
        dly_rd_r <= (dly_rd_r == DLY_LAST) ? '0 : dly_rd_r + 1'b1;
      end
      dly_count_r <= dly_count_r + (DLY_AW + 1)'(i_obs_vld) - (DLY_AW + 1)'(dly_read);
    end
  end

  // ENTRY QUEUE
  logic              ent_pop;
  logic [ENT_W-1:0]  ent_rdata;
  logic              ent_full;
  logic              ent_empty;
  logic [ENT_CW-1:0] ent_count;
  ent_t              ent_head;

  fgr_fifo #(
      .WIDTH(ENT_W),
      .DEPTH(ENT_DEPTH)
  ) u_ent (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_ent_vld),
      .i_wdata({i_ent_m, i_ent_sh, i_ent_half, i_ent_entry, i_ent_last, i_ent_pent}),
      .i_pop  (ent_pop),
      .o_rdata(ent_rdata),
      .o_full (ent_full),
      .o_empty(ent_empty),
      .o_count(ent_count)
  );

  assign ent_head = ent_rdata;

  // ERROR ASSEMBLY
  // Data tones come first and the pilots of an updating symbol after them, each stream in
  // schedule order with the low tone first and the last tone of the entry marked. The data
  // tone of a pilot entry waits as a part record, which the pilots of that entry complete.
  typedef struct packed {
    logic [ENTRY_W-1:0] entry;
    logic               hi;
    grad_t              g;
    grad_t              gi;
  } part_t;

  localparam int PART_W = $bits(part_t);

  logic               err_pilot;
  logic               err_pent;
  logic [ENTRY_W-1:0] err_entry;
  logic               part_push;
  logic               part_pop;
  logic [PART_W-1:0]  part_rdata;
  logic               part_full;
  logic               part_empty;
  logic [ENT_CW-1:0]  part_count;
  part_t              part_head;
  logic               part_hit;
  logic               asm_vld;
  grad_t              lo_g_r;
  grad_t              lo_gi_r;
  logic               lo_set_r;
  logic               rec_push;
  logic               pil_push;
  logic               dat_push;
  err_rec_t           rec_in;

  assign err_pilot = i_err_route[ENTRY_W+1];
  assign err_pent = i_err_route[ENTRY_W];
  assign err_entry = i_err_route[ENTRY_W-1:0];
  assign part_push = i_err_vld && !err_pilot && err_pent;
  assign asm_vld = i_err_vld && !part_push;
  assign rec_push = asm_vld && i_err_end;
  assign pil_push = rec_push && err_pilot;
  assign dat_push = rec_push && !err_pilot;
  assign part_head = part_rdata;
  assign part_hit = err_pilot && !part_empty && (part_head.entry == err_entry);
  assign part_pop = pil_push && part_hit;

  fgr_fifo #(
      .WIDTH(PART_W),
      .DEPTH(ENT_DEPTH)
  ) u_part (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (part_push),
      .i_wdata({err_entry, i_err_hi, i_err_g, i_err_gi}),
      .i_pop  (part_pop),
      .o_rdata(part_rdata),
      .o_full (part_full),
      .o_empty(part_empty),
      .o_count(part_count)
  );

  always_comb begin
    rec_in = '0;
    if (i_err_hi) begin
      rec_in.g0 = lo_set_r ? lo_g_r : '0;
      rec_in.g0i = lo_set_r ? lo_gi_r : '0;
      rec_in.g1 = i_err_g;
      rec_in.g1i = i_err_gi;
    end else begin
      rec_in.g0 = i_err_g;
      rec_in.g0i = i_err_gi;
    end
    if (part_hit && part_head.hi) begin
      rec_in.g1 = part_head.g;
      rec_in.g1i = part_head.gi;
    end else if (part_hit) begin
      rec_in.g0 = part_head.g;
      rec_in.g0i = part_head.gi;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lo_g_r <= '0;
      lo_gi_r <= '0;
      lo_set_r <= 1'b0;
    end else if (asm_vld) begin
      lo_g_r <= i_err_g;
      lo_gi_r <= i_err_gi;
      lo_set_r <= !i_err_end && !i_err_hi;
    end
  end

  // records of pilot entries and of the others
  logic                 pil_pop;
  logic [ERR_REC_W-1:0] pil_rdata;
  logic                 pil_full;
  logic                 pil_empty;
  logic [   ERR_CW-1:0] pil_count;

  fgr_fifo #(
      .WIDTH(ERR_REC_W),
      .DEPTH(ERR_DEPTH)
  ) u_err_pilot (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (pil_push),
      .i_wdata(rec_in),
      .i_pop  (pil_pop),
      .o_rdata(pil_rdata),
      .o_full (pil_full),
      .o_empty(pil_empty),
      .o_count(pil_count)
  );

  logic                 err_pop;
  logic [ERR_REC_W-1:0] err_rdata;
  logic                 err_full;
  logic                 err_empty;
  logic [   ERR_CW-1:0] err_count;

  fgr_fifo #(
      .WIDTH(ERR_REC_W),
      .DEPTH(ERR_DEPTH)
  ) u_err (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (dat_push),
      .i_wdata(rec_in),
      .i_pop  (err_pop),
      .o_rdata(err_rdata),
      .o_full (err_full),
      .o_empty(err_empty),
      .o_count(err_count)
  );

  // ENTRY ISSUE
  // Every entry has at least one used tone, so the head error record belongs to the head
  // entry. Its chains are then read one per beat, and the next entry starts in the clock of
  // the last read.
  logic               run_r;
  logic [1:0]         gap_r;  // clocks until the next read may start
  logic [CHAIN_W:0]   chain_r;
  err_rec_t           cur_err_r;
  logic [3:0]         cur_k_r;
  logic signed [7:0]  cur_t_r;
  logic               cur_half_r;
  logic               cur_last_r;
  logic               last_read;
  logic               start;
  logic [3:0]         head_k;
  logic signed [7:0]  head_t;

  assign dly_read = run_r && (gap_r == '0);
  assign last_read = dly_read && (chain_r == i_chain_count - 1'b1);
  assign start = !ent_empty && (ent_head.pent ? !pil_empty : !err_empty) &&
      (!run_r || last_read);
  assign ent_pop = start;
  assign err_pop = start && !ent_head.pent;
  assign pil_pop = start && ent_head.pent;
  assign head_k = (ent_head.m > 5'd7) ? 4'(ent_head.m - 5'd7) : 4'd0;
  assign head_t = 8'(signed'({4'd0, i_mu})) + 8'(signed'({2'd0, ent_head.m, 1'b0})) -
      8'(signed'({4'd0, head_k})) - 8'(signed'({2'd0, ent_head.sh})) - 8'sd5;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      gap_r <= '0;
      chain_r <= '0;
      cur_err_r <= '0;
      cur_k_r <= '0;
      cur_t_r <= '0;
      cur_half_r <= 1'b0;
      cur_last_r <= 1'b0;
    end else begin
      if (start) begin
        run_r <= 1'b1;
        chain_r <= '0;
        cur_err_r <= ent_head.pent ? pil_rdata : err_rdata;
        cur_k_r <= head_k;
        cur_t_r <= head_t;
        cur_half_r <= ent_head.half;
        cur_last_r <= ent_head.last;
      end else if (last_read) begin
        run_r <= 1'b0;
      end else if (dly_read) begin
        chain_r <= chain_r + 1'b1;
      end
      if (dly_read) begin
        gap_r <= 2'(BEAT_CLOCKS - 1);
      end else if (gap_r != '0) begin
        gap_r <= gap_r - 2'd1;
      end
    end
  end

  // SHIFT WRITE
  // The entry's SH has been read by this symbol's data pass, and the next symbol reads it only
  // after the update ends, so the lowered SH is written at the start of the entry.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sh_we <= 1'b0;
      o_sh_addr <= '0;
      o_sh_wdata <= '0;
    end else begin
      o_sh_we <= start && ent_head.half;
      o_sh_addr <= E_AW'(ent_head.entry);
      o_sh_wdata <= ent_head.sh - 6'd1;
    end
  end

  // READ REGISTER
  // The delay memory is a macro, so its read data is registered before the observation shift.
  logic               u1_vld_r;
  err_rec_t           u1_err_r;
  logic [3:0]         u1_k_r;
  logic signed [7:0]  u1_t_r;
  logic               u1_half_r;
  logic [1:0]         u1_done_r;  // last chain of its entry, last entry of its symbol
  logic               u2_vld_r;
  logic               u2_half_r;
  logic [1:0]         u2_done_r;
  err_rec_t           u2_err_r;
  logic [3:0]         u2_k_r;
  logic signed [7:0]  u2_t_r;
  dly_t               u2_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      u1_vld_r <= 1'b0;
      u1_err_r <= '0;
      u1_k_r <= '0;
      u1_t_r <= '0;
      u1_half_r <= 1'b0;
      u1_done_r <= '0;
      u2_vld_r <= 1'b0;
      u2_half_r <= 1'b0;
      u2_done_r <= '0;
      u2_err_r <= '0;
      u2_k_r <= '0;
      u2_t_r <= '0;
      u2_word_r <= '0;
    end else begin
      u1_vld_r <= dly_read;
      u1_err_r <= cur_err_r;
      u1_k_r <= cur_k_r;
      u1_t_r <= cur_t_r;
      u1_half_r <= cur_half_r;
      u1_done_r <= {last_read && cur_last_r, last_read};
      u2_vld_r <= u1_vld_r;
      u2_half_r <= u1_half_r;
      u2_done_r <= u1_done_r;
      u2_err_r <= u1_err_r;
      u2_k_r <= u1_k_r;
      u2_t_r <= u1_t_r;
      u2_word_r <= dly_rdata;
    end
  end

  // OBSERVATION SHIFT AND OPERAND SUMS
  // Each complex product g x takes three multiplies, x.re (g.re + g.im), g.re (x.im - x.re)
  // and g.im (x.re + x.im), whose sums give the real and imaginary parts exactly. The sums of x
  // are shared by the two terms that use each observation.
  typedef struct packed {
    obs_t                    re;
    logic signed [OBS_W+1:0] diff;  // im - re, 256 for conj(v0) of (-128, -128)
    logic signed [OBS_W+1:0] sum;   // re + im
  } obs_pre_t;

  typedef struct packed {
    grad_t                  g;
    logic signed [GRAD_W:0] sum;  // g.re + g.im
  } grad_pre_t;

  typedef struct packed {
    d_t re;
    d_t im;
  } prod_t;

  function automatic grad_pre_t grad_pre(grad_t g);
    return '{g: g, sum: (GRAD_W + 1)'(g.re) + (GRAD_W + 1)'(g.im)};
  endfunction

  function automatic prod_t gauss(grad_pre_t g, obs_pre_t x);
    logic signed [GRAD_W+OBS_W:0] first;
    logic signed [GRAD_W+OBS_W:0] second;
    logic signed [GRAD_W+OBS_W:0] third;
    first = x.re * g.sum;
    second = g.g.re * x.diff;
    third = g.g.im * x.sum;
    return '{re: D_W'(first) - D_W'(third), im: D_W'(first) + D_W'(second)};
  endfunction

  obs_t v0_re;
  obs_t v0_im;
  obs_t v1_re;
  obs_t v1_im;

  assign v0_re = OBS_W'(u2_word_r.b0_re >>> u2_k_r);
  assign v0_im = OBS_W'(u2_word_r.b0_im >>> u2_k_r);
  assign v1_re = OBS_W'(u2_word_r.b1_re >>> u2_k_r);
  assign v1_im = OBS_W'(u2_word_r.b1_im >>> u2_k_r);

  logic               u3_vld_r;
  logic [WORD_W-1:0]  u3_w_r;
  logic [W_AW-1:0]    u3_addr_r;
  logic signed [7:0]  u3_t_r;
  logic               u3_half_r;
  logic [1:0]         u3_done_r;
  obs_pre_t           x0;  // conj(v0)
  obs_pre_t           x1;  // v1
  grad_pre_t [3:0]    grad;  // g0, g0i, g1i, g1

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      u3_w_r <= '0;
      u3_addr_r <= '0;
      u3_t_r <= '0;
      u3_half_r <= 1'b0;
      u3_done_r <= '0;
      x0 <= '0;
      x1 <= '0;
      grad <= '0;
    end else if (u2_vld_r) begin
      u3_w_r <= u2_word_r.w;
      u3_addr_r <= u2_word_r.addr;
      u3_t_r <= u2_t_r;
      u3_half_r <= u2_half_r;
      u3_done_r <= u2_done_r;
      x0 <= '{
          re: v0_re,
          diff: -(OBS_W + 2)'(v0_im) - (OBS_W + 2)'(v0_re),
          sum: (OBS_W + 2)'(v0_re) - (OBS_W + 2)'(v0_im)
      };
      x1 <= '{
          re: v1_re,
          diff: (OBS_W + 2)'(v1_im) - (OBS_W + 2)'(v1_re),
          sum: (OBS_W + 2)'(v1_re) + (OBS_W + 2)'(v1_im)
      };
      grad[3] <= grad_pre(u2_err_r.g0);
      grad[2] <= grad_pre(u2_err_r.g0i);
      grad[1] <= grad_pre(u2_err_r.g1i);
      grad[0] <= grad_pre(u2_err_r.g1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      u3_vld_r <= 1'b0;
    end else begin
      u3_vld_r <= u2_vld_r;
    end
  end

  // UPDATE PRODUCTS
  // The four products of a beat take one clock on four lanes in the large build and four
  // clocks on one lane in the small build.
  localparam int LANES = 4 / BEAT_CLOCKS;

  logic               prod_busy_r;
  logic [1:0]         prod_phase_r;
  logic               prod_act;
  logic [1:0]         prod_phase;
  logic               prod_end;
  logic               u4_vld_r;
  logic [WORD_W-1:0]  u4_w_r;
  logic [W_AW-1:0]    u4_addr_r;
  logic signed [7:0]  u4_t_r;
  logic               u4_half_r;
  logic [1:0]         u4_done_r;
  prod_t [3:0]        u4_d_r;  // D22, D21, D12, D11

  assign prod_act = u3_vld_r || prod_busy_r;
  assign prod_phase = u3_vld_r ? 2'd0 : prod_phase_r;
  assign prod_end = prod_act && (32'(prod_phase) + 1 == BEAT_CLOCKS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_busy_r <= 1'b0;
      prod_phase_r <= '0;
      u4_vld_r <= 1'b0;
      u4_w_r <= '0;
      u4_addr_r <= '0;
      u4_t_r <= '0;
      u4_half_r <= 1'b0;
      u4_done_r <= '0;
      u4_d_r <= '0;
    end else begin
      prod_busy_r <= prod_act && !prod_end;
      prod_phase_r <= prod_phase + 2'd1;
      u4_vld_r <= prod_end;
      if (prod_end) begin
        u4_w_r <= u3_w_r;
        u4_addr_r <= u3_addr_r;
        u4_t_r <= u3_t_r;
        u4_half_r <= u3_half_r;
        u4_done_r <= u3_done_r;
      end
      if (prod_act) begin
        for (int l = 0; l < LANES; l++) begin
          int term;
          term = 32'(prod_phase) * LANES + l;
          u4_d_r[term] <= gauss(grad[term], (term % 2 == 1) ? x0 : x1);
        end
      end
    end
  end

  // STEP, LEAKAGE AND BOUND
  function automatic step_t sat_step(logic signed [39:0] value);
    if (value > 40'sd131071) begin
      return 18'sd131071;
    end else if (value < -40'sd131072) begin
      return -18'sd131072;
    end
    return STEP_W'(value);
  endfunction

  function automatic step_t scale_step(d_t value, logic signed [7:0] t);
    logic signed [39:0] wide;
    logic [4:0] right;
    logic [5:0] left;
    wide = 40'(value);
    if (t > 0) begin
      right = (t > 8'sd31) ? 5'd31 : 5'(t);
      return sat_step((wide + (40'sd1 <<< (right - 5'd1))) >>> right);
    end
    left = 6'(-t);
    if (left >= 6'd20) begin
      return (value == '0) ? '0 : (value < 0) ? -18'sd131072 : 18'sd131071;
    end
    return sat_step(wide <<< left);
  endfunction

  function automatic logic signed [COEF_W-1:0] leak_of(logic signed [COEF_W-1:0] w,
                                                       logic [3:0] mu, logic [3:0] leak);
    logic [5:0] n;
    logic signed [COEF_W+1:0] wide;
    if (leak == '0) begin
      return '0;
    end
    n = 6'(mu) + 6'(leak);
    if (n > 6'd17) begin
      n = 6'd17;
    end
    wide = (COEF_W + 2)'(w) + ((COEF_W + 2)'(1) <<< (n - 6'd1));
    return COEF_W'(wide >>> n);
  endfunction

  function automatic logic signed [COEF_W-1:0] bound(logic signed [STEP_W+1:0] value);
    if (value > (STEP_W + 2)'(W_BOUND)) begin
      return COEF_W'(W_BOUND);
    end else if (value < -(STEP_W + 2)'(W_BOUND)) begin
      return COEF_W'(-W_BOUND);
    end
    return COEF_W'(value);
  endfunction

  function automatic d_t component(prod_t value, logic imaginary);
    return imaginary ? value.im : value.re;
  endfunction

  // STEP AND LEAKAGE
  typedef logic signed [COEF_W-1:0] coef_t;

  logic              u5_vld_r;
  logic              u5_half_r;
  logic [1:0]        u5_done_r;
  logic [W_AW-1:0]   u5_addr_r;
  step_t [7:0]       u5_step_r;
  coef_t [7:0]       u5_keep_r;  // W less its leakage

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      u5_vld_r <= 1'b0;
      u5_half_r <= 1'b0;
      u5_done_r <= '0;
      u5_addr_r <= '0;
      u5_step_r <= '0;
      u5_keep_r <= '0;
    end else begin
      u5_vld_r <= u4_vld_r;
      if (u4_vld_r) begin
        u5_addr_r <= u4_addr_r;
        u5_half_r <= u4_half_r;
        u5_done_r <= u4_done_r;
        for (int i = 0; i < 8; i++) begin
          coef_t w_old;
          w_old = u4_w_r[i*COEF_W+:COEF_W];
          u5_step_r[i] <= scale_step(component(u4_d_r[i/2], i % 2 == 0), u4_t_r);
          u5_keep_r[i] <= w_old - leak_of(w_old, i_mu, i_leak);
        end
      end
    end
  end

  // BOUND
  logic [WORD_W-1:0] w_next;

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      logic signed [STEP_W+1:0] sum;
      sum = (STEP_W + 2)'(u5_keep_r[i]) + (STEP_W + 2)'(u5_step_r[i]);
      if (u5_half_r) begin
        sum = (sum + (STEP_W + 2)'(1)) >>> 1;
      end
      w_next[i*COEF_W+:COEF_W] = bound(sum);
    end
  end

  // W WRITE
  logic [1:0] w_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_w_we <= 1'b0;
      o_w_addr <= '0;
      o_w_wdata <= '0;
      w_done_r <= '0;
    end else begin
      o_w_we <= u5_vld_r;
      o_w_addr <= u5_addr_r;
      o_w_wdata <= w_next;
      w_done_r <= u5_vld_r ? u5_done_r : 2'b00;
    end
  end

  // ENTRIES WRITTEN
  // Entries of the oldest symbol in the update whose every W word is written. The next symbol's
  // walk follows this count.
  logic [ENTRY_W:0] done_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_count_r <= '0;
    end else if (w_done_r[1]) begin
      done_count_r <= '0;
    end else if (w_done_r[0]) begin
      done_count_r <= done_count_r + 1'b1;
    end
  end

  assign o_done_count = done_count_r;
  assign o_sym_done = w_done_r[1];

  assign o_busy = !ent_empty || run_r || u1_vld_r || u2_vld_r || u3_vld_r || prod_busy_r ||
      u4_vld_r || u5_vld_r || o_w_we || o_sh_we;

  logic unused_ok;
  assign unused_ok = ^{dly_unused, ent_full, ent_count, err_full, err_count, pil_full, pil_count, part_full,
                       part_count};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_dly_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_obs_vld |-> (dly_count_r < (DLY_AW + 1)'(DLY_DEPTH) || dly_read))
  else $error("fgr_eq_lms: delay memory overflow");

  a_dly_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dly_read |-> dly_count_r != '0)
  else $error("fgr_eq_lms: delay memory read while empty");

  a_dly_ports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_obs_vld && dly_read) |-> dly_wr_r != dly_rd_r)
  else $error("fgr_eq_lms: delay word read in the clock it is written");

  a_queues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_ent_vld && ent_full && !ent_pop) && !(dat_push && err_full && !err_pop) &&
    !(pil_push && pil_full && !pil_pop) && !(part_push && part_full))
  else $error("fgr_eq_lms: entry or error queue overflow");

  a_error_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_push |-> !ent_empty || i_ent_vld)
  else $error("fgr_eq_lms: error of an entry that was never read");

  a_part_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pil_push && !part_empty |-> part_head.entry >= err_entry)
  else $error("fgr_eq_lms: data error of a pilot entry left without its pilots");

  // -32768 is the only 16-bit value outside the bound
  a_w_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_w_we |-> (o_w_wdata[127:112] != 16'h8000 && o_w_wdata[111:96] != 16'h8000 &&
                o_w_wdata[95:80] != 16'h8000 && o_w_wdata[79:64] != 16'h8000 &&
                o_w_wdata[63:48] != 16'h8000 && o_w_wdata[47:32] != 16'h8000 &&
                o_w_wdata[31:16] != 16'h8000 && o_w_wdata[15:0] != 16'h8000))
  else $error("fgr_eq_lms: coefficient written outside its bound");
`endif

endmodule
