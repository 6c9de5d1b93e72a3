module tb_fft;
  import fgr_pkg::*;

  parameter int NUM_CHAINS = 4;
  parameter int FFT_LOG2_MAX = 9;

  localparam int NMAX = 2 ** FFT_LOG2_MAX;
  localparam int RING = 2 * NMAX;
  localparam int MAX_SYMS = 300;
  localparam int DRAIN_LIMIT = 40;
  localparam int START_LIMIT = 2;
  localparam int TIMEOUT = 2_000_000;

  // STIMULUS KINDS
  localparam int KIND_TONE_FS = 0;
  localparam int KIND_OFF_FS = 1;
  localparam int KIND_TONE_30 = 2;
  localparam int KIND_OFF_30 = 3;
  localparam int KIND_NOISE_FS = 4;
  localparam int KIND_NOISE_30 = 5;
  localparam int KINDS = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  fgr_cfg_t                 cfg;
  logic      [         1:0] flush;
  logic                     win_vld;
  fgr_win_t                 win;
  logic                     rd_vld;
  logic      [ CHAIN_W-1:0] rd_chain;
  logic      [LOG2_LIMIT:0] rd_addr;
  fgr_cplx_t                rd_data;
  logic                     tone_vld;
  fgr_tone_t                tone;
  logic                     tb_rd_vld;
  logic                     tb_rd_pp;
  logic      [ CHAIN_W-1:0] tb_rd_chain;
  logic      [  TONE_W-1:0] tb_rd_k;
  fgr_cplx_t                tb_lo;
  fgr_cplx_t                tb_hi;
  logic                     tb_done_vld;
  logic                     tb_done_pp;
  fgr_tag_t                 tb_done_tag;
  logic                     tb_rel_vld;
  logic                     tb_rel_pp;
  logic                     ovr;
  logic                     sat;

  fgr_fft #(
      .NUM_CHAINS  (NUM_CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_flush      (flush),
      .i_cfg        (cfg),
      .i_win_vld    (win_vld),
      .i_win        (win),
      .o_rd_vld     (rd_vld),
      .o_rd_chain   (rd_chain),
      .o_rd_addr    (rd_addr),
      .i_rd_data    (rd_data),
      .o_tone_vld   (tone_vld),
      .o_tone       (tone),
      .i_tb_rd_vld  (tb_rd_vld),
      .i_tb_rd_pp   (tb_rd_pp),
      .i_tb_rd_chain(tb_rd_chain),
      .i_tb_rd_k    (tb_rd_k),
      .o_tb_lo      (tb_lo),
      .o_tb_hi      (tb_hi),
      .o_tb_done_vld(tb_done_vld),
      .o_tb_done_pp (tb_done_pp),
      .o_tb_done_tag(tb_done_tag),
      .i_tb_rel_vld (tb_rel_vld),
      .i_tb_rel_pp  (tb_rel_pp),
      .o_ovr        (ovr),
      .o_sat        (sat)
  );

  // SYMBOL RECORDS
  int sym_m[MAX_SYMS];
  int sym_mask[MAX_SYMS];
  int sym_base[MAX_SYMS];
  int sym_lead[MAX_SYMS][MAX_CHAINS];
  int sym_kind[MAX_SYMS][MAX_CHAINS];
  bit sym_train[MAX_SYMS];
  bit sym_abort[MAX_SYMS];
  bit sym_drop[MAX_SYMS];
  int sym_issue[MAX_SYMS];
  int sym_first_rd[MAX_SYMS];
  int blk_last_rd[MAX_SYMS][MAX_CHAINS];
  int blk_count[MAX_SYMS][MAX_CHAINS];
  int blk_exp[MAX_SYMS][MAX_CHAINS];
  bit blk_done[MAX_SYMS][MAX_CHAINS];
  shortint samp_re[MAX_SYMS*MAX_CHAINS*NMAX];
  shortint samp_im[MAX_SYMS*MAX_CHAINS*NMAX];
  shortint out_re[MAX_SYMS*MAX_CHAINS*NMAX];
  shortint out_im[MAX_SYMS*MAX_CHAINS*NMAX];
  int num_syms = 0;
  int errors = 0;
  int drain_max[16];
  int sat_pulses = 0;
  int ovr_pulses = 0;
  int tb_checked = 0;
  int start_max = 0;
  int ring_free_at = 0;  // clock of the last flush, the earliest start after it
  int fd_in;
  int fd_out;
  int fd_sym;
  int seed = 1;
  string outdir = ".";

  function automatic int slot(int s, int c, int n);
    return (s * MAX_CHAINS + c) * NMAX + n;
  endfunction

  function automatic int bitrev(int v, int m);
    int r = 0;
    for (int i = 0; i < m; i++) if (v[i]) r[m-1-i] = 1'b1;
    return r;
  endfunction

  function automatic int chains_of(int mask);
    int n = 0;
    for (int c = 0; c < NUM_CHAINS; c++) if (mask[c]) n++;
    return n;
  endfunction

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", cycle, msg);
  endtask

  // STIMULUS
  function automatic real gauss();
    real acc = 0.0;
    for (int i = 0; i < 4; i++) acc += real'($urandom_range(0, 65535)) / 65536.0 - 0.5;
    return acc * 1.7320508;
  endfunction

  function automatic int redundant_bits(int v);
    int n = 0;
    for (int b = 14; b >= 0; b--) begin
      if (v[b] != v[15]) break;
      n++;
    end
    return n;
  endfunction

  task automatic make_block(int s, int c, int kind, int lead_error);
    /*verilator no_inline_task*/
    int  n_pts = 2 ** sym_m[s];
    real amp;
    real bin;
    real phase;
    real x_re;
    real x_im;
    int  v_re;
    int  v_im;
    int  lead = 15;
    amp = (kind == KIND_TONE_FS || kind == KIND_OFF_FS || kind == KIND_NOISE_FS) ? 32000.0 : 1012.0;
    bin = real'($urandom_range(0, n_pts - 1));
    if (kind == KIND_OFF_FS || kind == KIND_OFF_30)
      bin += 0.2 + 0.6 * real'($urandom_range(0, 1000)) / 1000.0;
    phase = 6.283185307 * real'($urandom_range(0, 9999)) / 10000.0;
    for (int n = 0; n < n_pts; n++) begin
      if (kind == KIND_NOISE_FS || kind == KIND_NOISE_30) begin
        x_re = amp / 4.5 * gauss();
        x_im = amp / 4.5 * gauss();
      end else begin
        x_re = amp * $cos(6.283185307 * bin * real'(n) / real'(n_pts) + phase);
        x_im = amp * $sin(6.283185307 * bin * real'(n) / real'(n_pts) + phase);
      end
      v_re = int'($floor(x_re + 0.5));
      v_im = int'($floor(x_im + 0.5));
      v_re = (v_re > 32767) ? 32767 : (v_re < -32768) ? -32768 : v_re;
      v_im = (v_im > 32767) ? 32767 : (v_im < -32768) ? -32768 : v_im;
      samp_re[slot(s, c, n)] = shortint'(v_re);
      samp_im[slot(s, c, n)] = shortint'(v_im);
      if (redundant_bits(v_re) < lead) lead = redundant_bits(v_re);
      if (redundant_bits(v_im) < lead) lead = redundant_bits(v_im);
      $fdisplay(fd_in, "%0d %0d %0d %0d %0d", s, c, n, v_re, v_im);
    end
    sym_kind[s][c] = kind;
    sym_lead[s][c] = (lead + lead_error > 15) ? 15 : lead + lead_error;
    $fdisplay(fd_sym, "%0d %0d %0d %0d %0d %0d", s, c, sym_m[s], kind, sym_lead[s][c], lead_error);
  endtask

  // The window of a symbol goes out later through issue().
  task automatic make_symbol(int m, int mask, bit train, int kind_base, int lead_error);
    /*verilator no_inline_task*/
    int s = num_syms;
    if (s >= MAX_SYMS) $fatal(1, "too many symbols");
    num_syms++;
    sym_m[s]        = m;
    sym_mask[s]     = mask;
    sym_train[s]    = train;
    sym_abort[s]    = 1'b0;
    sym_drop[s]     = 1'b0;
    sym_base[s]     = $urandom_range(0, RING - 1);
    sym_issue[s]    = -1;
    sym_first_rd[s] = -1;
    for (int c = 0; c < MAX_CHAINS; c++) begin
      sym_lead[s][c] = 0;
      blk_count[s][c] = 0;
      blk_done[s][c] = 1'b0;
      blk_last_rd[s][c] = -1;
      blk_exp[s][c] = 0;
      if (c < NUM_CHAINS && mask[c])
        make_block(s, c, (kind_base + s * NUM_CHAINS + c) % KINDS, lead_error);
    end
  endtask

  // WINDOW ISSUE
  int issued = 0;

  task automatic issue(int s);
    /*verilator no_inline_task*/
    cfg.fft_log2   <= 4'(sym_m[s]);
    cfg.chain_mask <= MAX_CHAINS'(sym_mask[s]);
    win_vld        <= 1'b1;
    win            <= '0;
    win.tag.slot   <= SLOT_W'(s % 2);
    win.tag.train  <= sym_train[s];
    win.tag.idx    <= NSYM_W'(s);
    win.wend       <= SIDX_W'(cycle);
    win.base       <= (LOG2_LIMIT + 1)'(sym_base[s]);
    for (int c = 0; c < MAX_CHAINS; c++) win.lead[c] <= 4'(sym_lead[s][c]);
    sym_issue[s] = cycle + 1;
    @(posedge clk);
    win_vld <= 1'b0;
    issued = s + 1;
  endtask

  task automatic wait_first_read(int s);
    int start = cycle;
    while (sym_first_rd[s] < 0) begin
      @(posedge clk);
      if (cycle - start > TIMEOUT / 10) begin
        fail($sformatf("symbol %0d never read", s));
        return;
      end
    end
  endtask

  // Issues the symbol so that its first read follows the previous symbol's last read by gap clocks.
  task automatic issue_after(int s, int gap);
    /*verilator no_inline_task*/
    int prev = s - 1;
    int busy;
    if (prev < 0 || sym_abort[prev] || sym_m[prev] != sym_m[s]) begin
      repeat (gap) @(posedge clk);
      issue(s);
      return;
    end
    wait_first_read(prev);
    busy = chains_of(sym_mask[prev]) * (2 ** sym_m[prev]);
    while (cycle < sym_first_rd[prev] + busy - 3 + gap) @(posedge clk);
    issue(s);
  endtask

  // RING MODEL
  int rd_sym = 0;
  int rd_chain_idx = 0;
  int rd_n = 0;
  fgr_cplx_t rd_pipe[RING_RD_LAT];

  function automatic int nth_chain(int mask, int idx);
    int k = 0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (mask[c]) begin
        if (k == idx) return c;
        k++;
      end
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    fgr_cplx_t data;
    int c;
    int ready;
    int prev;
    data = '0;
    if (rst_n && rd_vld) begin
      while (rd_sym < issued && (sym_abort[rd_sym] || chains_of(sym_mask[rd_sym]) == 0)) rd_sym++;
      if (rd_sym >= issued) begin
        fail($sformatf("ring read without a window (next %0d, issued %0d)", rd_sym, issued));
      end else begin
        c = nth_chain(sym_mask[rd_sym], rd_chain_idx);
        if (rd_n == 0 && rd_chain_idx == 0) begin
          sym_first_rd[rd_sym] = cycle;
          ready = sym_issue[rd_sym];
          if (rd_sym > 0 && sym_abort[rd_sym-1] && ring_free_at > ready) ready = ring_free_at;
          prev = rd_sym - 1;
          while (prev >= 0 && sym_abort[prev]) prev--;
          if (prev >= 0 && sym_m[prev] == sym_m[rd_sym]) begin
            for (int p = 0; p < NUM_CHAINS; p++) begin
              if (sym_mask[prev][p] && blk_last_rd[prev][p] + 1 > ready)
                ready = blk_last_rd[prev][p] + 1;
            end
          end
          if (rd_sym == 0 || sym_m[rd_sym-1] == sym_m[rd_sym]) begin
            if (cycle - ready > start_max) start_max = cycle - ready;
          end
        end
        if (int'(rd_chain) != c)
          fail($sformatf("symbol %0d read chain %0d, expected %0d", rd_sym, rd_chain, c));
        if (int'(rd_addr) != (sym_base[rd_sym] + rd_n) % RING)
          fail($sformatf(
               "symbol %0d chain %0d sample %0d read address %0d", rd_sym, c, rd_n, rd_addr));
        data.re = samp_re[slot(rd_sym, c, rd_n)];
        data.im = samp_im[slot(rd_sym, c, rd_n)];
        if (rd_n == 2 ** sym_m[rd_sym] - 1) begin
          blk_last_rd[rd_sym][c] = cycle;
          rd_n = 0;
          rd_chain_idx++;
          if (rd_chain_idx == chains_of(sym_mask[rd_sym])) begin
            rd_chain_idx = 0;
            rd_sym++;
          end
        end else begin
          rd_n++;
        end
      end
    end
    rd_pipe[0] <= data;
    for (int i = 1; i < RING_RD_LAT; i++) rd_pipe[i] <= rd_pipe[i-1];
  end

  assign rd_data = rd_pipe[RING_RD_LAT-1];

  // TONE MONITOR
  always @(posedge clk) begin
    int s;
    int c;
    int k;
    int n_pts;
    int e;
    if (rst_n && tone_vld) begin
      s = int'(tone.tag.idx);
      c = int'(tone.chain);
      k = int'(tone.tone);
      e = int'($signed(tone.tag.exp[c]));
      if (s >= issued || sym_abort[s]) begin
        fail($sformatf("tone of symbol %0d that was not issued", s));
      end else begin
        n_pts = 2 ** sym_m[s];
        if (blk_count[s][c] == 0) blk_exp[s][c] = e;
        if (k != bitrev(blk_count[s][c], sym_m[s]))
          fail($sformatf("symbol %0d chain %0d output %0d is tone %0d", s, c, blk_count[s][c], k));
        if (e != blk_exp[s][c]) fail($sformatf("symbol %0d chain %0d exponent changed", s, c));
        if (tone.tag.train != sym_train[s] || int'(tone.tag.slot) != s % 2)
          fail($sformatf("symbol %0d tag fields", s));
        if (tone.tag.drop != sym_drop[s])
          fail($sformatf("symbol %0d drop flag %0d", s, tone.tag.drop));
        for (int p = 0; p < c; p++) begin
          if (sym_mask[s][p] && int'($signed(tone.tag.exp[p])) != blk_exp[s][p])
            fail($sformatf("symbol %0d chain %0d lost the exponent of chain %0d", s, c, p));
        end
        out_re[slot(s, c, k)] = tone.y.re;
        out_im[slot(s, c, k)] = tone.y.im;
        blk_count[s][c]++;
        $fdisplay(fd_out, "%0d %0d %0d %0d %0d %0d", s, c, k, out_re[slot(s, c, k)], out_im[slot(
                  s, c, k)], e);
        if (tone.last != (blk_count[s][c] == n_pts))
          fail($sformatf("symbol %0d chain %0d last flag", s, c));
        if (blk_count[s][c] == n_pts) begin
          blk_done[s][c] = 1'b1;
          if (cycle - blk_last_rd[s][c] > drain_max[sym_m[s]])
            drain_max[sym_m[s]] = cycle - blk_last_rd[s][c];
          if (cycle - blk_last_rd[s][c] > n_pts + DRAIN_LIMIT)
            fail($sformatf(
                 "symbol %0d chain %0d drained %0d clocks after its last read",
                 s,
                 c,
                 cycle - blk_last_rd[s][c]
                 ));
        end
      end
    end
    if (rst_n && sat) sat_pulses++;
    if (rst_n && ovr) ovr_pulses++;
  end

  // TONE BUFFER READER
  // Like eq, each tb_done is taken in turn, every chain is read back and the half is released.
  int done_sym_q[$];
  int done_pp_q[$];
  bit hold_release = 1'b0;
  int rb_state = 0;
  int rb_sym;
  int rb_pp;
  int rb_chain_idx;
  int rb_k;
  int rb_exp_s[RING_RD_LAT+1];
  int rb_exp_c[RING_RD_LAT+1];
  int rb_exp_k[RING_RD_LAT+1];
  bit rb_exp_v[RING_RD_LAT+1];

  always @(posedge clk) begin
    int s;
    int c;
    int k;
    int n_pts;
    int mirror;
    if (!rst_n) begin
      done_sym_q.delete();
      done_pp_q.delete();
      rb_state   <= 0;
      tb_rd_vld  <= 1'b0;
      tb_rel_vld <= 1'b0;
      for (int i = 0; i <= RING_RD_LAT; i++) rb_exp_v[i] = 1'b0;
    end else begin
      if (tb_done_vld) begin
        s = int'(tb_done_tag.idx);
        if (s >= issued || sym_train[s] || sym_abort[s]) begin
          fail($sformatf("tone buffer done for symbol %0d", s));
        end else begin
          if (tb_done_tag.drop != sym_drop[s]) fail($sformatf("symbol %0d done drop flag", s));
          for (int p = 0; p < NUM_CHAINS; p++) begin
            if (sym_mask[s][p] && !blk_done[s][p])
              fail($sformatf("symbol %0d done before chain %0d", s, p));
            if (sym_mask[s][p] && int'($signed(tb_done_tag.exp[p])) != blk_exp[s][p])
              fail($sformatf("symbol %0d done tag exponent of chain %0d", s, p));
          end
          if (!tb_done_tag.drop) begin
            done_sym_q.push_back(s);
            done_pp_q.push_back(int'(tb_done_pp));
          end
        end
      end

      // read-back check, TB_RD_LAT after each request
      if (rb_exp_v[RING_RD_LAT]) begin
        s = rb_exp_s[RING_RD_LAT];
        c = rb_exp_c[RING_RD_LAT];
        k = rb_exp_k[RING_RD_LAT];
        n_pts = 2 ** sym_m[s];
        mirror = (k == 0) ? n_pts / 2 : n_pts - k;
        if (tb_lo.re != out_re[slot(s, c, k)] || tb_lo.im != out_im[slot(s, c, k)])
          fail($sformatf("tone buffer symbol %0d chain %0d tone %0d", s, c, k));
        if (tb_hi.re != out_re[slot(s, c, mirror)] || tb_hi.im != out_im[slot(s, c, mirror)])
          fail($sformatf("tone buffer symbol %0d chain %0d tone %0d", s, c, mirror));
        tb_checked++;
      end
      for (int i = RING_RD_LAT; i > 0; i--) begin
        rb_exp_v[i] = rb_exp_v[i-1];
        rb_exp_s[i] = rb_exp_s[i-1];
        rb_exp_c[i] = rb_exp_c[i-1];
        rb_exp_k[i] = rb_exp_k[i-1];
      end
      rb_exp_v[0] = 1'b0;

      tb_rd_vld  <= 1'b0;
      tb_rel_vld <= 1'b0;
      case (rb_state)
        0: begin
          if (done_sym_q.size() > 0 && !hold_release) begin
            rb_sym = done_sym_q.pop_front();
            rb_pp = done_pp_q.pop_front();
            rb_chain_idx = 0;
            rb_k = 0;
            rb_state <= 1;
          end
        end
        1: begin
          c = nth_chain(sym_mask[rb_sym], rb_chain_idx);
          tb_rd_vld   <= 1'b1;
          tb_rd_pp    <= rb_pp[0];
          tb_rd_chain <= CHAIN_W'(c);
          tb_rd_k     <= TONE_W'(rb_k);
          rb_exp_v[0] = 1'b1;
          rb_exp_s[0] = rb_sym;
          rb_exp_c[0] = c;
          rb_exp_k[0] = rb_k;
          if (rb_k == 2 ** sym_m[rb_sym] / 2 - 1) begin
            rb_k = 0;
            rb_chain_idx++;
            if (rb_chain_idx == chains_of(sym_mask[rb_sym])) rb_state <= 2;
          end else begin
            rb_k++;
          end
        end
        2: rb_state <= 3;
        3: begin
          tb_rel_vld <= 1'b1;
          tb_rel_pp  <= rb_pp[0];
          rb_state   <= 0;
        end
        default: rb_state <= 0;
      endcase
    end
  end

  // FLUSH COUNTS
  int cut_blocks = 0;
  int dropped_windows = 0;
  int dropped_tones = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.rd_cut) cut_blocks++;
    if (rst_n && u_dut.head_dead) dropped_windows++;
    if (rst_n && u_dut.z_vld && u_dut.z_kill) dropped_tones++;
  end

  // SEQUENCE
  task automatic wait_idle();
    /*verilator no_inline_task*/
    int start = cycle;
    int quiet = 0;
    while (quiet < 2 * NMAX + 200) begin
      @(posedge clk);
      quiet = (rd_vld || tone_vld || rb_state != 0 || done_sym_q.size() != 0) ? 0 : quiet + 1;
      if (cycle - start > TIMEOUT / 4) begin
        fail("pipeline never went idle");
        return;
      end
    end
  endtask

  task automatic check_complete(int first, int last);
    /*verilator no_inline_task*/
    for (int s = first; s < last; s++) begin
      if (sym_abort[s]) continue;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (sym_mask[s][c] && !blk_done[s][c])
          fail(
              $sformatf(
              "symbol %0d chain %0d produced %0d of %0d tones", s, c, blk_count[s][c], 2 ** sym_m[s]
              ));
      end
    end
  endtask

  // Flushes the slots in mask for one clock. Everything of a flushed symbol may still be seen in
  // the clock of the flush and nothing from the next clock on.
  task automatic flush_slots(int mask, int from, int upto);
    /*verilator no_inline_task*/
    flush <= 2'(mask);
    @(posedge clk);
    flush <= 2'b00;
    @(negedge clk);
    ring_free_at = cycle;
    for (int s = from; s < upto; s++) begin
      if (mask[s%2] && !sym_abort[s]) begin
        sym_abort[s] = 1'b1;
        $fdisplay(fd_sym, "abort %0d", s);
        if (s == rd_sym) begin
          rd_chain_idx = 0;
          rd_n = 0;
        end
      end
    end
  endtask

  function automatic int build_mask(int want);
    int mask = want & ((1 << NUM_CHAINS) - 1);
    return (mask == 0) ? 1 : mask;
  endfunction

  initial begin
    int first;
    int all_mask = (1 << NUM_CHAINS) - 1;
    int masks[6] = '{15, 5, 10, 8, 1, 6};
    int sat_before;
    int ovr_before;
    int gap;
    int cp;
    int flush_at;
    int ovr_total;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("outdir=%s", outdir));
    void'($urandom(seed));
    fd_in  = $fopen({outdir, "/fft_in.txt"}, "w");
    fd_out = $fopen({outdir, "/fft_out.txt"}, "w");
    fd_sym = $fopen({outdir, "/fft_blocks.txt"}, "w");
    if (fd_in == 0 || fd_out == 0 || fd_sym == 0) $fatal(1, "cannot open dump files in %s", outdir);
    for (int i = 0; i < 16; i++) drain_max[i] = 0;
    cfg = '0;
    flush = 2'b00;
    cfg.fft_log2 = 4'(6);
    cfg.chain_mask = 4'(all_mask);
    win_vld = 1'b0;
    win = '0;
    tb_rd_vld = 1'b0;
    tb_rd_pp = 1'b0;
    tb_rd_chain = '0;
    tb_rd_k = '0;
    tb_rel_vld = 1'b0;
    tb_rel_pp = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // every size, all chains, random gaps up to 4 cp with cp = N/4
    for (int m = 6; m <= FFT_LOG2_MAX; m++) begin
      first = num_syms;
      for (int i = 0; i < 8; i++) make_symbol(m, all_mask, i < 2, m, 0);
      for (int s = first; s < num_syms; s++) issue_after(s, $urandom_range(0, 2 ** m));
      wait_idle();
      check_complete(first, num_syms);
    end

    // every gap from 0 to 4 cp at N = 64, cp = 16, changing chain masks
    cp = 16;
    first = num_syms;
    for (gap = 0; gap <= 4 * cp; gap++) begin
      make_symbol(6, build_mask(masks[gap%6]), gap % 5 == 0, gap, 0);
      issue_after(num_syms - 1, gap);
    end
    wait_idle();
    check_complete(first, num_syms);

    // two windows queued while a third is read
    first = num_syms;
    for (int i = 0; i < 3; i++) make_symbol(7 <= FFT_LOG2_MAX ? 7 : 6, all_mask, 1'b0, i, 0);
    issue(first);
    issue(first + 1);
    issue(first + 2);
    wait_idle();
    check_complete(first, num_syms);

    // size changes with the previous symbol still in the pipeline
    if (FFT_LOG2_MAX >= 7) begin
      first = num_syms;
      make_symbol(7, all_mask, 1'b0, 0, 0);
      make_symbol(6, all_mask, 1'b0, 1, 0);
      make_symbol(7, all_mask, 1'b1, 2, 0);
      issue(first);
      issue(first + 1);
      issue(first + 2);
      wait_idle();
      check_complete(first, num_syms);
    end

    // overrun: eq keeps both halves, so the next two data symbols are dropped
    first = num_syms;
    ovr_before = ovr_pulses;
    hold_release = 1'b1;
    for (int i = 0; i < 5; i++) make_symbol(6, all_mask, 1'b0, i, 0);
    sym_drop[first+2] = 1'b1;
    sym_drop[first+3] = 1'b1;
    for (int s = first; s < first + 4; s++) issue_after(s, 8);
    repeat (4 * NMAX) @(posedge clk);
    hold_release = 1'b0;
    repeat (2 * NMAX) @(posedge clk);
    issue(first + 4);
    wait_idle();
    check_complete(first, num_syms);
    if (ovr_pulses - ovr_before != 2)
      fail($sformatf("%0d overrun pulses, expected 2", ovr_pulses - ovr_before));

    // overrun with back-to-back symbols, so the last tones of a written symbol are still in
    // flight when the next symbol finds its half owned
    first = num_syms;
    ovr_before = ovr_pulses;
    hold_release = 1'b1;
    for (int i = 0; i < 5; i++) make_symbol(6, all_mask, 1'b0, i + 3, 0);
    sym_drop[first+2] = 1'b1;
    sym_drop[first+3] = 1'b1;
    for (int s = first; s < first + 4; s++) issue_after(s, 0);
    repeat (6 * NMAX) @(posedge clk);
    hold_release = 1'b0;
    repeat (2 * NMAX) @(posedge clk);
    issue(first + 4);
    wait_idle();
    check_complete(first, num_syms);
    if (ovr_pulses - ovr_before != 2)
      fail($sformatf("%0d back-to-back overrun pulses, expected 2", ovr_pulses - ovr_before));
    ovr_total = ovr_pulses;

    // saturation is counted, never silent
    if (sat_pulses != 0) fail($sformatf("%0d saturation pulses on clean input", sat_pulses));
    sat_before = sat_pulses;
    first = num_syms;
    make_symbol(6, all_mask, 1'b1, KIND_TONE_FS - (first * NUM_CHAINS) % KINDS + KINDS, 2);
    issue(first);
    wait_idle();
    check_complete(first, num_syms);
    if (sat_pulses == sat_before) fail("input clamped without a saturation pulse");

    // flush of the slot being read, with a window of that slot and one of the other slot
    // queued: the other slot's window starts at once and the block before keeps its tones
    first = num_syms;
    for (int i = 0; i < 5; i++) make_symbol(FFT_LOG2_MAX, all_mask, 1'b0, i, 0);
    for (int s = first; s < first + 4; s++) issue(s);
    wait_first_read(first + 1);
    repeat ((NUM_CHAINS > 1 ? NMAX : 0) + NMAX / 3) @(posedge clk);
    flush_at = cycle;
    flush_slots(1 << ((first + 1) % 2), first, first + 4);
    wait_first_read(first + 2);
    if (sym_first_rd[first+2] - flush_at > 2)
      fail($sformatf(
           "window after the flush started %0d clocks after it", sym_first_rd[first+2] - flush_at));
    $display("MEASURE flush_to_read %0d clocks", sym_first_rd[first+2] - flush_at);
    issue_after(first + 4, 0);
    wait_idle();
    check_complete(first, num_syms);

    // flush of a slot whose last chain is still in the pipeline, with a window of that slot in
    // the clock of the flush and the other slot's window being read
    first = num_syms;
    for (int i = 0; i < 4; i++) make_symbol(FFT_LOG2_MAX, all_mask, 1'b0, i + 2, 0);
    issue(first);
    issue(first + 1);
    wait_first_read(first + 1);
    repeat (NMAX / 2) @(posedge clk);
    cfg.fft_log2   <= 4'(sym_m[first+2]);
    cfg.chain_mask <= MAX_CHAINS'(sym_mask[first+2]);
    win_vld        <= 1'b1;
    win            <= '0;
    win.tag.slot   <= SLOT_W'((first + 2) % 2);
    win.tag.idx    <= NSYM_W'(first + 2);
    win.base       <= (LOG2_LIMIT + 1)'(sym_base[first+2]);
    sym_issue[first+2] = cycle + 1;
    issued = first + 3;
    flush_slots(1 << (first % 2), first, first + 3);
    win_vld <= 1'b0;
    issue_after(first + 3, 0);
    wait_idle();
    check_complete(first, num_syms);
    if (ovr_pulses != ovr_total)
      fail($sformatf("%0d overrun pulses around the flushes", ovr_pulses - ovr_total));

    // flush of both slots in mid-read, then at once a window of another size, which waits for
    // the cut block to drain
    first = num_syms;
    make_symbol(FFT_LOG2_MAX, all_mask, 1'b0, 0, 0);
    make_symbol(FFT_LOG2_MAX, all_mask, 1'b1, 1, 0);
    make_symbol(6, all_mask, 1'b0, 2, 0);
    issue(first);
    issue(first + 1);
    wait_first_read(first);
    repeat (NMAX / 2 + 7) @(posedge clk);
    flush_slots(3, first, first + 2);
    issue(first + 2);
    wait_idle();
    check_complete(first, num_syms);

    // flushes at random points of four queued windows, of every size and chain mask, then one
    // more window of each slot. The mask is kept within a trial, so that the read-back of a
    // symbol never falls behind and no overrun is due.
    for (int trial = 0; trial < 24; trial++) begin
      int m = $urandom_range(6, FFT_LOG2_MAX);
      int mask = build_mask($urandom_range(1, 15));
      int busy = 5 * chains_of(mask) * (2 ** m);
      first = num_syms;
      for (int i = 0; i < 4; i++) make_symbol(m, mask, $urandom_range(0, 3) == 0, trial + i, 0);
      for (int s = first; s < first + 4; s++) issue(s);
      repeat ($urandom_range(0, busy)) @(posedge clk);
      flush_slots($urandom_range(1, 3), first, first + 4);
      for (int i = 0; i < 2; i++) make_symbol(m, mask, 1'b0, trial + 4 + i, 0);
      issue(first + 4);
      issue(first + 5);
      wait_idle();
      check_complete(first, num_syms);
    end
    if (ovr_pulses != ovr_total)
      fail($sformatf("%0d overrun pulses in the random flushes", ovr_pulses - ovr_total));

    // reset in mid-symbol, then a window in the first clock after reset
    first = num_syms;
    make_symbol(6, all_mask, 1'b0, 0, 0);
    make_symbol(6, all_mask, 1'b0, 1, 0);
    issue(first);
    wait_first_read(first);
    repeat (2 ** 6 + 10) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    sym_abort[first] = 1'b1;
    $fdisplay(fd_sym, "abort %0d", first);
    repeat (2) @(posedge clk);
    rd_sym = first + 1;
    rd_chain_idx = 0;
    rd_n = 0;
    rst_n <= 1'b1;
    issue(first + 1);
    wait_idle();
    check_complete(first, num_syms);

    $fclose(fd_in);
    $fclose(fd_out);
    $fclose(fd_sym);

    for (int m = 6; m <= FFT_LOG2_MAX; m++) begin
      $display("MEASURE drain_n%0d %0d clocks (limit %0d)", 2 ** m, drain_max[m],
               2 ** m + DRAIN_LIMIT);
    end
    $display("MEASURE tone_buffer_reads %0d", tb_checked);
    $display("MEASURE window_to_read %0d clocks max", start_max);
    $display("MEASURE flush_drops %0d blocks cut, %0d queued windows, %0d tones at the output",
             cut_blocks, dropped_windows, dropped_tones);
    if (cut_blocks == 0 || dropped_windows == 0 || dropped_tones == 0)
      fail("a kind of flush drop was never exercised");
    if (start_max > START_LIMIT)
      fail($sformatf("a symbol started %0d clocks after its window", start_max));
    if (tb_checked == 0) fail("no tone buffer read-back");
    if (errors == 0) $display("RESULT PASS sim %0d symbols", num_syms);
    else $display("RESULT FAIL sim %0d errors", errors);
    $finish;
  end

  initial begin
    #(TIMEOUT * 10);
    $display("RESULT FAIL timeout");
    $finish;
  end

endmodule
