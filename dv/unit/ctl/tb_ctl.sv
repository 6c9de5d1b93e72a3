// Unit testbench of fgr_ctl with an APB driver and behavioural models of the datapath events.
`timescale 1ns / 1ps

module tb_ctl
  import fgr_pkg::*;
  import fgr_regs_pkg::*;
#(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9
);

  localparam int CLK_HALF = 6;
  localparam int MAX_TONES = 1 << FFT_LOG2_MAX;
  localparam int CHAIN_MASK = (1 << NUM_CHAINS) - 1;
  localparam int NO_STEP = -1000;
  localparam int GRACE_SAMPLES = DET_LAG + DET_Q;
  localparam int ACQ_STEPS[4] = '{2, -4, -5, -12};  // step sample times against t0

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(CLK_HALF) clk = ~clk;

  // DUT SIGNALS
  logic                               psel = 0;
  logic                               penable = 0;
  logic                               pwrite = 0;
  logic        [          11:0]       paddr = 0;
  logic        [          31:0]       pwdata = 0;
  logic        [           3:0]       pstrb = 0;
  logic                               pready;
  logic        [          31:0]       prdata;
  logic                               pslverr;
  logic                               tvalid;
  logic                               tready = 1;
  logic        [    AXIS_W-1:0]       tdata;
  logic                               tuser;
  logic                               tlast;
  logic                               irq;
  fgr_cfg_t                           cfg;
  logic        [TEMPLATE_W-1:0]       template_taps;
  logic        [    TONE_W-1:0]       tm_addr = 0;
  fgr_tmap_t                          est_tm;
  logic        [   ENTRY_W-1:0]       sc_addr = 0;
  fgr_sched_t                         eq_sc;
  logic        [     ENTRY_W:0]       sc_count;
  logic        [     ENTRY_W:0]       sc_pilots;
  logic        [   ENTRY_W-1:0]       sc_last;
  logic                               sc_last_hi;
  logic                               plan_vld;
  fgr_plan_t                          plan;
  logic                               det_arm;
  logic        [    SLOT_W-1:0]       trig_slot;
  logic                               acq_vld;
  fgr_plan_t                          acq;
  logic        [    SIDX_W-1:0]       acq_start;
  logic        [           1:0]       flush;
  logic                               hold;
  logic                               iq_freeze;
  logic                               fe_vld = 0;
  fgr_cs_t                            fe_cs = '0;
  logic        [NUM_CHAINS-1:0]       adc_ovr = '0;
  logic        [NUM_CHAINS-1:0]       gain_step = '0;
  fgr_cplx_t   [NUM_CHAINS-1:0]       iq_w;
  logic                               trig = 0;
  logic        [    SIDX_W-1:0]       trig_start = 0;
  logic                               qual = 0;
  logic                               rej = 0;
  logic        [NUM_CHAINS-1:0][15:0] noise_floor;
  logic        [                39:0] qual_energy = '0;
  logic                               cfo_vld = 0;
  logic                               cfo_fine = 0;
  logic        [    SLOT_W-1:0]       cfo_slot = 0;
  logic signed [     NCO_W-1:0]       cfo_inc = 0;
  logic                               ncorr_vld = 0;
  fgr_nco_corr_t                      ncorr = '0;
  logic                               tim_vld = 0;
  logic        [    SLOT_W-1:0]       tim_slot = 0;
  logic        [    SIDX_W-1:0]       tim = 0;
  logic                               tim_fail = 0;
  logic                               win_vld = 0;
  fgr_win_t                           win = '0;
  logic                               noise_vld = 0;
  fgr_cplx_t   [MAX_CHAINS-1:0]       ratio;
  logic                               bnoise_vld = 0;
  logic        [    SLOT_W-1:0]       bnoise_slot = 0;
  logic        [MAX_CHAINS-1:0][15:0] bnoise = '0;
  logic                               sym_req_vld = 0;
  fgr_tag_t                           sym_req_tag = '0;
  logic                               sym_go;
  logic                               sym_drop;
  logic                               llr_vld = 0;
  fgr_llr_t                           llr = '0;
  logic                               evm_vld = 0;
  logic        [    SLOT_W-1:0]       evm_slot = 0;
  logic        [          15:0]       evm = 0;

  fgr_ctl #(
      .NUM_CHAINS  (NUM_CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (3'b000),
      .o_pready     (pready),
      .o_prdata     (prdata),
      .o_pslverr    (pslverr),
      .o_tvalid     (tvalid),
      .i_tready     (tready),
      .o_tdata      (tdata),
      .o_tuser      (tuser),
      .o_tlast      (tlast),
      .o_irq        (irq),
      .o_cfg        (cfg),
      .o_template   (template_taps),
      .i_est_tm_addr(tm_addr),
      .o_est_tm     (est_tm),
      .i_eq_sc_addr (sc_addr),
      .o_eq_sc      (eq_sc),
      .o_sc_count   (sc_count),
      .o_sc_pilots  (sc_pilots),
      .o_sc_last    (sc_last),
      .o_sc_last_hi (sc_last_hi),
      .o_plan_vld   (plan_vld),
      .o_plan       (plan),
      .o_det_arm    (det_arm),
      .o_trig_slot  (trig_slot),
      .o_acq_vld    (acq_vld),
      .o_acq        (acq),
      .o_acq_start  (acq_start),
      .o_flush      (flush),
      .o_hold       (hold),
      .o_iq_freeze  (iq_freeze),
      .i_fe_vld     (fe_vld),
      .i_fe_cs      (fe_cs),
      .i_adc_ovr    (adc_ovr),
      .i_gain_step  (gain_step),
      .i_iq_w       (iq_w),
      .i_trig       (trig),
      .i_trig_start (trig_start),
      .i_qual       (qual),
      .i_rej        (rej),
      .i_stf_end_vld(1'b0),
      .i_stf_end    ('0),
      .i_noise_floor(noise_floor),
      .i_qual_energy(qual_energy),
      .i_nco_load   (1'b0),
      .i_cfo_vld    (cfo_vld),
      .i_cfo_fine   (cfo_fine),
      .i_cfo_slot   (cfo_slot),
      .i_cfo_inc    (cfo_inc),
      .i_ncorr_vld  (ncorr_vld),
      .i_ncorr      (ncorr),
      .i_tim_vld    (tim_vld),
      .i_tim_slot   (tim_slot),
      .i_tim        (tim),
      .i_tim_fail   (tim_fail),
      .i_win_vld    (win_vld),
      .i_win        (win),
      .i_fft_ovr    (1'b0),
      .i_fft_sat    (1'b0),
      .i_noise_vld  (noise_vld),
      .i_ratio      (ratio),
      .i_img_off    (1'b0),
      .i_bnoise_vld (bnoise_vld),
      .i_bnoise_slot(bnoise_slot),
      .i_bnoise     (bnoise),
      .i_sym_req_vld(sym_req_vld),
      .i_sym_req_tag(sym_req_tag),
      .o_sym_go     (sym_go),
      .o_sym_drop   (sym_drop),
      .i_llr_vld    (llr_vld),
      .i_llr        (llr),
      .i_evm_vld    (evm_vld),
      .i_evm_slot   (evm_slot),
      .i_evm        (evm)
  );

  // CONSTANT MEASUREMENTS
  bit floor_raised = 0;
  bit floor_flat = 0;  // every chain's floor at 0x40

  always_comb begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      iq_w[c].re     = 16'(16'h0100 + c);
      iq_w[c].im     = 16'(16'hFF00 - c);
      noise_floor[c] = floor_raised ? 16'hFFFF : floor_flat ? 16'h0040 : 16'(16'h0040 + c);
    end
    for (int c = 0; c < MAX_CHAINS; c++) begin
      ratio[c].re = 16'(16'h0010 + c);
      ratio[c].im = 16'(16'h0020 + c);
    end
  end

  // BOOKKEEPING
  int errors = 0;
  int checks = 0;
  int seed = 1;
  int unsigned rng;
  logic [SIDX_W-1:0] sidx_now = 0;
  longint cycle = 0;
  int epoch = 0;

  task automatic fail(input string msg);
    errors++;
    $display("RESULT FAIL %s (time %0t)", msg, $time);
  endtask

  task automatic check_eq(input string what, input longint got, input longint want);
    checks++;
    if (got != want) begin
      fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, want));
    end
  endtask

  function automatic int unsigned urand();
    rng = rng * 1664525 + 1013904223;
    return rng;
  endfunction

  // FRONT-END SAMPLE STREAM
  // One sample time every four clocks, NUM_CHAINS beats, with the chain mask of the active bank.
  // Enabled beats carry a constant sample, except from quiet_from up to quiet_to.
  localparam logic signed [15:0] SIGNAL_RE = 16'sh0100;
  localparam int SIGNAL_ENERGY = 256;  // (0x100 >>> 4) squared
  logic   [31:0] quiet_from = 0;
  logic   [31:0] quiet_to = 0;
  logic signed [15:0] quiet_re = 0;  // level of the quiet stretch
  int            sat_burst = 0;
  logic   [31:0] sat_from = 0;  // chain 0 also saturates from sat_from up to sat_to
  logic   [31:0] sat_to = 0;
  int            sat_seen = 0;
  longint        sat_end_cycle = 0;
  logic   [31:0] sat_end_sidx = 0;

  always begin
    @(negedge clk);
    if (!rst_n) begin
      fe_vld   = 0;
      sidx_now = 0;
      for (int w = 0; w < 3; w++) @(negedge clk);
    end else begin
      for (int c = 0; c < 4; c++) begin
        if (c < NUM_CHAINS) begin
          fe_vld = 1;
          fe_cs = '0;
          fe_cs.sidx = sidx_now;
          fe_cs.chain = CHAIN_W'(c);
          fe_cs.first = (c == 0);
          fe_cs.last = (c == NUM_CHAINS - 1);
          fe_cs.en = cfg.chain_mask[c];
          if (fe_cs.en) fe_cs.x.re = in_quiet(sidx_now) ? quiet_re : SIGNAL_RE;
          fe_cs.sat = ((sat_burst > 0) || in_range(sidx_now, sat_from, sat_to)) && (c == 0);
          if (fe_cs.sat) begin
            sat_seen++;
            // sat_limit is 8, so the ninth saturated sample of a symbol ends the burst
            if (sat_seen == 9) begin
              sat_end_cycle = cycle;
              sat_end_sidx  = sidx_now;
            end
          end
        end else begin
          fe_vld = 0;
        end
        if (c < 3) @(negedge clk);
        if (!rst_n) break;
      end
      if (sat_burst > 0) sat_burst--;
      sidx_now++;
    end
  end

  // The sample counter as specified: sidx of the last sample time seen.
  logic [SIDX_W-1:0] model_sample_cnt = 0;
  logic [SIDX_W-1:0] apb_sample_cnt = 0;

  always @(posedge clk) begin
    if (!rst_n) model_sample_cnt <= 0;
    else if (fe_vld) model_sample_cnt <= fe_cs.sidx;
  end

  // DETECTOR ARM
  // The arm as det takes it, two clocks after the first beat of each sample time. Every trigger
  // of the detector model must fall on a sample time recorded as armed.
  bit               armed_at[logic [31:0]];
  logic [1:0]       arm_first_d = '0;
  logic [1:0][31:0] arm_sidx_d = '0;
  logic [31:0]      trig_checks[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      arm_first_d <= '0;
      armed_at.delete();
      trig_checks.delete();
    end else begin
      arm_first_d <= {arm_first_d[0], fe_vld && fe_cs.first};
      arm_sidx_d  <= {arm_sidx_d[0], fe_cs.sidx};
      if (arm_first_d[1]) begin
        armed_at[arm_sidx_d[1]] = det_arm;
        if (armed_at.exists(arm_sidx_d[1] - 32'd8192)) armed_at.delete(arm_sidx_d[1] - 32'd8192);
      end
      if (trig) trig_checks.push_back(trig_start + DET_LAG);
      while ((trig_checks.size() != 0) && armed_at.exists(trig_checks[0])) begin
        check_eq($sformatf("det armed for the trigger at sample time %0d", trig_checks[0]),
                 armed_at[trig_checks[0]], 1);
        void'(trig_checks.pop_front());
      end
    end
  end

  // Samples from first to last that det took as armed differ from the range want_first to
  // want_last.
  task automatic check_armed_span(input string what, input logic [31:0] first,
                                  input logic [31:0] last, input logic [31:0] want_first,
                                  input logic [31:0] want_last);
    int wrong;
    wrong = 0;
    for (logic [31:0] n = first; $signed(n - last) <= 0; n++) begin
      bit want;
      want = ($signed(n - want_first) >= 0) && ($signed(n - want_last) <= 0);
      if (!armed_at.exists(n) || (armed_at[n] != want)) begin
        if (wrong == 0) fail($sformatf("%s: arm of sample time %0d wrong", what, n));
        wrong++;
      end
    end
    check_eq({what, ": sample times armed wrongly"}, wrong, 0);
  endtask

  function automatic bit in_range(input logic [31:0] n, input logic [31:0] from,
                                 input logic [31:0] to);
    return ($signed(n - from) >= 0) && ($signed(n - to) < 0);
  endfunction

  function automatic bit in_quiet(input logic [31:0] n);
    return in_range(n, quiet_from, quiet_to);
  endfunction

  // Stretch energy of a window and the loss threshold, from the stream sent above.
  function automatic longint window_energy(input logic [31:0] wend);
    logic [31:0] first;
    int enabled;
    longint energy;
    first = (((wend + 1) >> 4) - 4) << 4;
    enabled = 0;
    for (int c = 0; c < NUM_CHAINS; c++) if (cfg.chain_mask[c]) enabled++;
    energy = 0;
    for (int i = 0; i < 64; i++) begin
      if (!in_quiet(first + 32'(i))) energy += longint'(enabled * SIGNAL_ENERGY);
      else energy += longint'(enabled) * longint'(quiet_re >>> 4) * longint'(quiet_re >>> 4);
    end
    return energy;
  endfunction

  function automatic longint loss_threshold();
    longint sum;
    sum = 0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (cfg.chain_mask[c]) sum += floor_flat ? longint'(16'h0040) : longint'(16'h0040 + c);
    end
    return 16 * sum;
  endfunction

  task automatic wait_sample(input logic [SIDX_W-1:0] s);
    while ($signed(sidx_now - s) < 0) @(negedge clk);
  endtask

  // APB DRIVER
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    /*verilator no_inline_task*/
    @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'h0;
    @(negedge clk);
    penable = 1;
    apb_sample_cnt = model_sample_cnt;
    apb_cycle = cycle;
    @(posedge clk);
    while (!pready) @(posedge clk);
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel = 0;
    penable = 0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input bit expect_err = 0);
    logic [31:0] rdata;
    logic err;
    apb(1, addr, data, 4'hF, rdata, err);
    check_eq($sformatf("pslverr on write 0x%03h", addr), err, expect_err);
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data, input bit expect_err = 0);
    logic err;
    apb(0, addr, 0, 4'h0, data, err);
    check_eq($sformatf("pslverr on read 0x%03h", addr), err, expect_err);
  endtask

  // Two transfers with no idle clock between them: the second setup phase follows the first
  // access phase at once.
  task automatic apb_pair(input bit first_write, input logic [11:0] first_addr,
                          input logic [31:0] first_data, input bit second_write,
                          input logic [11:0] second_addr, input logic [31:0] second_data,
                          output logic [31:0] first_rdata, output logic [31:0] second_rdata,
                          output logic first_err, output logic second_err);
    @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = first_write;
    paddr = first_addr;
    pwdata = first_data;
    pstrb = first_write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1;
    @(posedge clk);
    first_rdata = prdata;
    first_err = pslverr;
    @(negedge clk);
    penable = 0;
    pwrite = second_write;
    paddr = second_addr;
    pwdata = second_data;
    pstrb = second_write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1;
    @(posedge clk);
    second_rdata = prdata;
    second_err = pslverr;
    @(negedge clk);
    psel = 0;
    penable = 0;
  endtask

  task automatic write_then_read(input logic [11:0] addr, input logic [31:0] data,
                                 input logic [31:0] want, input bit write_err = 0);
    logic [31:0] unused_rdata;
    logic [31:0] rdata;
    logic write_pslverr;
    logic read_pslverr;
    apb_pair(1, addr, data, 0, addr, 0, unused_rdata, rdata, write_pslverr, read_pslverr);
    check_eq($sformatf("pslverr on back-to-back write 0x%03h", addr), write_pslverr, write_err);
    check_eq($sformatf("pslverr on back-to-back read 0x%03h", addr), read_pslverr, 0);
    check_eq($sformatf("back-to-back read 0x%03h after write", addr), rdata, want);
  endtask

  task automatic read_then_write(input logic [11:0] addr, input logic [31:0] data,
                                 input logic [31:0] want);
    logic [31:0] rdata;
    logic [31:0] unused_rdata;
    logic read_pslverr;
    logic write_pslverr;
    apb_pair(0, addr, 0, 1, addr, data, rdata, unused_rdata, read_pslverr, write_pslverr);
    check_eq($sformatf("pslverr on back-to-back read 0x%03h", addr), read_pslverr, 0);
    check_eq($sformatf("pslverr on back-to-back write 0x%03h", addr), write_pslverr, 0);
    check_eq($sformatf("back-to-back read 0x%03h before write", addr), rdata, want);
  endtask

  task automatic rd_check(input logic [11:0] addr, input logic [31:0] want);
    logic [31:0] data;
    rd(addr, data);
    check_eq($sformatf("read 0x%03h", addr), data, want);
  endtask

  // TONE MAPS AND THE REFERENCE SCHEDULE
  fgr_tmap_t tmap   [MAX_TONES];
  int        tmap_n;

  function automatic fgr_tone_e kind_at(input int t);
    return tmap[t].kind;
  endfunction

  // Variant 0: guard band and DC null, four pilot pairs, data elsewhere.
  // Variant 1: as 0 with a data tone against a pilot and a data tone against a null.
  // Variant 2: random kinds.
  task automatic make_tmap(input int n, input int variant);
    tmap_n = n;
    for (int t = 0; t < MAX_TONES; t++) begin
      tmap[t] = '0;
    end
    for (int t = 0; t < n; t++) begin
      int k;
      k = (t < n / 2) ? t : t - n;
      tmap[t].ltf = fgr_uv_e'(urand() % 4);
      if (t == 0 || (k >= n / 2 - n / 8) || (k < -(n / 2 - n / 8 - 1))) begin
        tmap[t].kind = TONE_NULL;
      end else begin
        tmap[t].kind = TONE_DATA;
      end
      if (variant == 2) begin
        tmap[t].kind = fgr_tone_e'(urand() % 3);
      end
    end
    if (variant != 2) begin
      for (int p = 0; p < 4; p++) begin
        int k;
        k = (p + 1) * n / 10;
        tmap[k].kind = TONE_PILOT;
        tmap[k].pilot = fgr_uv_e'(p);
        tmap[n-k].kind = TONE_PILOT;
        tmap[n-k].pilot = fgr_uv_e'(3 - p);
      end
    end
    if (variant == 1) begin
      tmap[n-3].kind = TONE_PILOT;
      tmap[3].kind   = TONE_DATA;
      tmap[n-5].kind = TONE_NULL;
      tmap[5].kind   = TONE_DATA;
      tmap[n/2].kind = TONE_DATA;
    end
    if (variant == 2) begin
      for (int t = 0; t < 4; t++) tmap[t*n/4].kind = TONE_NULL;
      tmap[1].kind = TONE_DATA;
    end
  endtask

  fgr_sched_t ref_sched      [$];
  int         ref_pilots;
  int         ref_last;
  bit         ref_last_hi;
  int         ref_tones      [$];  // data tones in stream order
  int         ref_data_tones;

  task automatic build_reference(input int n);
    fgr_sched_t pilot_entries[$];
    fgr_sched_t other_entries[$];
    ref_sched.delete();
    ref_tones.delete();
    for (int k = 0; k <= n / 2; k++) begin
      fgr_sched_t e;
      e = '0;
      e.k = TONE_W'(k);
      e.mirror = TONE_W'(k);
      e.kind_lo = kind_at(k);
      e.pilot_lo = tmap[k].pilot;
      e.kind_hi = TONE_NULL;
      e.pilot_hi = UV_P1;
      if (k == 0) e.kind = ENT_DC;
      else if (k == n / 2) e.kind = ENT_NYQ;
      else begin
        e.kind = ENT_PAIR;
        e.mirror = TONE_W'(n - k);
        e.kind_hi = kind_at(n - k);
        e.pilot_hi = tmap[n-k].pilot;
      end
      if (e.kind_lo == TONE_PILOT || e.kind_hi == TONE_PILOT) pilot_entries.push_back(e);
      else if (e.kind_lo != TONE_NULL || e.kind_hi != TONE_NULL) other_entries.push_back(e);
    end
    ref_pilots = pilot_entries.size();
    foreach (pilot_entries[i]) ref_sched.push_back(pilot_entries[i]);
    foreach (other_entries[i]) ref_sched.push_back(other_entries[i]);
    ref_last = 0;
    ref_last_hi = 0;
    foreach (ref_sched[i]) begin
      if (ref_sched[i].kind_lo == TONE_DATA) begin
        ref_tones.push_back(int'(ref_sched[i].k));
        ref_last = i;
        ref_last_hi = 0;
      end
      if (ref_sched[i].kind == ENT_PAIR && ref_sched[i].kind_hi == TONE_DATA) begin
        ref_tones.push_back(n - int'(ref_sched[i].k));
        ref_last = i;
        ref_last_hi = 1;
      end
    end
    ref_data_tones = ref_tones.size();
  endtask

  task automatic load_bank(input int log2n, input int cp, input int variant);
    int n;
    n = 1 << log2n;
    make_tmap(n, variant);
    wr(REG_CFG0,
       32'((log2n) | (cp << CFG0_CP_LSB) | (CHAIN_MASK << CFG0_CHAIN_MASK_LSB) |
                     (10 << CFG0_STF_REPS_LSB)));
    wr(REG_CFG2, CFG2_RESET);
    wr(REG_CFG4, 32'(CFG4_RESET & 32'h0000_FFFF) | (32'd64 << CFG4_WATCHDOG_LSB));
    for (int w = 0; w < 4; w++) wr(REG_TEMPLATE0 + 12'(4 * w), 32'hA5A5_0000 + 32'(w));
    for (int t = 0; t < MAX_TONES; t++) begin
      wr(REG_TMAP0 + 12'(4 * t), 32'(tmap[t]));
    end
  endtask

  // ACTIVE TABLE CHECK
  task automatic check_active_tables(input string name, input int n);
    @(negedge clk);
    check_eq({name, " sc_count"}, sc_count, ref_sched.size());
    check_eq({name, " sc_pilots"}, sc_pilots, ref_pilots);
    check_eq({name, " sc_last"}, sc_last, ref_last);
    check_eq({name, " sc_last_hi"}, sc_last_hi, ref_last_hi);
    // both reads are registered, so an address set now is answered after the next edge
    for (int e = 0; e < ref_sched.size(); e++) begin
      sc_addr = ENTRY_W'(e);
      @(negedge clk);
      check_eq($sformatf("%s eq_sc[%0d]", name, e), eq_sc, ref_sched[e]);
    end
    for (int t = 0; t < n; t++) begin
      tm_addr = TONE_W'(t);
      @(negedge clk);
      check_eq($sformatf("%s est_tm[%0d]", name, t), est_tm, tmap[t]);
    end
  endtask

  // SCOREBOARD
  typedef struct packed {
    logic              user;
    logic              last;
    logic [AXIS_W-1:0] data;
  } beat_t;

  beat_t              expected         [$];
  logic  [AXIS_W-1:0] dont_care        [$];
  int                 beats_seen = 0;
  int                 records_seen = 0;
  int                 stall_pct = 0;

  always @(posedge clk) begin
    if (rst_n && tvalid && tready) begin
      beats_seen++;
      if (tuser && tlast) records_seen++;
      if (expected.size() == 0) begin
        fail($sformatf("unexpected beat 0x%016h user %0b", tdata, tuser));
      end else begin
        beat_t want;
        logic [AXIS_W-1:0] mask;
        want = expected.pop_front();
        mask = dont_care.pop_front();
        checks++;
        if ({tuser, tlast, tdata | mask} != {want.user, want.last, want.data | mask}) begin
          fail($sformatf(
               "beat %0d: got user %0b last %0b 0x%016h, expected user %0b last %0b 0x%016h",
               beats_seen,
               tuser,
               tlast,
               tdata,
               want.user,
               want.last,
               want.data
               ));
        end
      end
    end
  end

  // Latency from the first LLR beat of a burst to its first stream beat, sink always ready.
  int latency_probe = 0;
  longint llr_clock = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (latency_probe == 1 && llr_vld) begin
      llr_clock <= cycle;
      latency_probe <= 2;
    end
    if (latency_probe == 2 && tvalid && !tuser) begin
      $display("MEASURE ctl_llr_to_tvalid_clocks %0d", cycle - llr_clock);
      latency_probe <= 3;
    end
  end

  int stalled_llr = 0;

  always @(posedge clk) begin
    if (stall_pct == 100 && llr_vld && rst_n) stalled_llr <= stalled_llr + 1;
  end

  // Random sink with a settable stall percentage.
  always @(negedge clk) begin
    tready = (stall_pct == 0) ? 1'b1 : ((urand() % 100) >= stall_pct);
  end

  function automatic logic [47:0] llr_payload(input int tag, input int sym, input int tone);
    logic [47:0] v;
    v = {16'(tag), 16'(sym * 977 + tone), 16'(tone * 31 + 7)};
    return v;
  endfunction

  function automatic int bits_of(input int mod);
    return bits_per_tone(fgr_mod_e'(mod));
  endfunction

  task automatic push_beat(input beat_t b, input logic [AXIS_W-1:0] mask = '0);
    expected.push_back(b);
    dont_care.push_back(mask);
  endtask

  task automatic clear_expected();
    expected.delete();
    dont_care.delete();
  endtask

  // Whole-burst noise that the estimation model sends for a burst.
  function automatic logic [15:0] bnoise_of(input int tag, input int c);
    return 16'(tag * 37 + c * 5 + 16'h0100);
  endfunction

  task automatic expect_record(
      input int tag, input int status, input int cause, input logic [31:0] sidx, input int nsym,
      input int mod, input int ntrain, input int llr_count, input bit done, input bit any_sidx = 0,
      input bit noise_lapsed = 0);
    /*verilator no_inline_task*/
    beat_t b;
    for (int i = 0; i < REC_BEATS; i++) begin
      b.user = 1;
      b.last = (i == REC_BEATS - 1);
      b.data = '0;
      case (i)
        REC_BEAT_HEAD: begin
          b.data[15:0]  = 16'(tag);
          b.data[18:16] = 3'(status);
          b.data[23:20] = 4'(cause);
          b.data[63:32] = sidx;
        end
        REC_BEAT_COUNT: begin
          b.data[11:0]  = 12'(nsym);
          b.data[18:16] = 3'(mod);
          b.data[22:20] = 3'(ntrain);
          b.data[63:32] = 32'(llr_count);
        end
        REC_BEAT_MEAS: begin
          if (done) begin
            b.data[31:0]  = expected_cfo(tag, nsym);
            b.data[47:32] = 16'(tag + 5);
          end
        end
        REC_BEAT_NOISE: begin
          if (done && !noise_lapsed) begin
            for (int c = 0; c < NUM_CHAINS; c++) b.data[16*c+:16] = bnoise_of(tag, c);
          end
        end
        default: begin
          if (done && (i - REC_BEAT_CHAIN0) < NUM_CHAINS) begin
            int c;
            c = i - REC_BEAT_CHAIN0;
            b.data[15:0] = 16'(16'hFF00 - c);
            b.data[31:16] = 16'(16'h0100 + c);
            b.data[47:32] = 16'(16'h0020 + c);
            b.data[63:48] = 16'(16'h0010 + c);
          end
        end
      endcase
      push_beat(b, (any_sidx && i == REC_BEAT_HEAD) ? {32'hFFFF_FFFF, 32'h0} : '0);
    end
  endtask

  // DATAPATH MODEL
  // Pulses from several processes are serialized through these queues, one event per clock.
  logic     [31:0] ws;
  fgr_win_t        win_q  [$];
  int              cur_n;
  int              cur_cp;

  always begin
    @(negedge clk);
    win_vld = 0;
    if (win_q.size() != 0 && rst_n) begin
      win = win_q.pop_front();
      win_vld = 1;
    end
  end

  // Per-burst bookkeeping of the event tests. Their expected beats are pushed as the
  // model decides each symbol request from the request time and the injected event.
  typedef struct {
    bit          dynamic;
    int          mod;
    int          ntrain;
    int          nsym;
    int          pushed;
    int          answered;
    int          gos;
    bit          emitted;
    bit          record_pushed;
    longint      end_cycle;
    bit          trunc;
    logic [31:0] trunc_at;
    int          status;
    int          cause;
    logic [31:0] sidx;
    int          gain_at;
    int          abort_at;
    int          abort_on_wend;
    bit          trunc_seen;
    int          sat_at;
    int          stop_at;
    bit          any_sidx;
    int          early_pushed;
    int          early_answered;
    logic [31:0] win_last;  // last sample time of the descriptor's window
    int          withdraw_at;  // window index after which timing is withdrawn
    bit          withdraw_on_arrival;  // in the clock in which that window reaches ctl
    int          withdraw_ctrl;  // CTRL write in the clock of the withdrawal
    bit          withdrawn;
  } burst_t;

  typedef struct {
    fgr_tag_t    t;
    int          tag;
    longint      cycle;
    logic [31:0] wend;
  } req_t;

  burst_t       bursts          [int];
  req_t         req_q           [$];
  logic   [1:0] flush_seen = '0;
  longint       apb_cycle = 0;

  int flush_count[2] = '{0, 0};

  always @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (flush[s]) flush_seen[s] <= 1'b1;
      if (flush[s] && rst_n) flush_count[s]++;
    end
    if (acq_vld) flush_seen[acq.slot] <= 1'b0;
  end

  // ESTIMATION MODEL
  // The whole-burst noise follows the last data window by the FFT time and est's divisions,
  // unless the slot was flushed first. Tests move or suppress it through these settings.
  typedef struct {
    int     slot;
    int     tag;
    longint due;
  } bnoise_t;

  bnoise_t bnoise_q[$];
  int      bnoise_delay = -1;  // clocks after the last window, -1 for the FFT time
  bit      bnoise_skip = 0;
  int      bnoise_tag = -1;  // tag of the latest pulse
  longint  bnoise_cycle = 0;

  task automatic schedule_bnoise(input int slot, input int tag);
    bnoise_t n;
    if (bnoise_skip) return;
    n.slot = slot;
    n.tag = tag;
    n.due = cycle + ((bnoise_delay < 0) ? longint'((NUM_CHAINS + 1) * cur_n + 65) :
                     longint'(bnoise_delay));
    bnoise_q.push_back(n);
  endtask

  always begin
    @(negedge clk);
    bnoise_vld = 0;
    if (bnoise_q.size() != 0 && rst_n && cycle >= bnoise_q[0].due) begin
      bnoise_t n;
      n = bnoise_q.pop_front();
      if (!flush_seen[n.slot] && !flush[n.slot]) begin
        bnoise_vld = 1;
        bnoise_slot = SLOT_W'(n.slot);
        for (int c = 0; c < MAX_CHAINS; c++) bnoise[c] = bnoise_of(n.tag, c);
        bnoise_tag = n.tag;
        bnoise_cycle = cycle;
      end
    end
  end

  function automatic burst_t new_burst(input int mod, input int ntrain, input int nsym);
    burst_t b;
    b = '{default: 0};
    b.dynamic = 1;
    b.mod = mod;
    b.ntrain = ntrain;
    b.nsym = nsym;
    b.end_cycle = 64'h7FFF_FFFF_FFFF_FFFF;
    b.status = ST_DONE;
    b.cause = CAUSE_NONE;
    b.gain_at = -1;
    b.abort_at = -1;
    b.abort_on_wend = -1;
    b.sat_at = -1;
    b.stop_at = -1;
    b.withdraw_at = -1;
    return b;
  endfunction

  // A test can watch o_hold from a taken trigger to the timing point, and send a second
  // trigger in the clock of the qualification.
  bit     hold_watch = 0;
  bit     watching = 0;
  bit     retrig_at_qual = 0;
  int     hold_gaps = 0;

  always @(negedge clk) begin
    if (watching && !hold) hold_gaps++;
  end

  // A test can hold the last symbol request of one burst until it sets hold_go, and every
  // request from symbol hold_from on while hold_from stays at or below it.
  int     hold_tag = -1;
  bit     hold_go = 0;
  int     hold_from = -1;
  int     slot_of[int];

  // The request the equalizer model waits on, so a record is not expected before its answer.
  int     inflight_tag = -1;
  longint inflight_cycle = 0;
  longint evm_cycle = 0;

  task automatic maybe_push_record(input int tag);
    bit settled;
    if (!bursts.exists(tag) || !bursts[tag].dynamic || bursts[tag].record_pushed) return;
    settled = bursts[tag].emitted && (bursts[tag].answered == bursts[tag].pushed);
    // after an abort the record does not wait for later requests, which are all dropped
    if (!bursts[tag].trunc_seen && cycle > bursts[tag].end_cycle &&
        !(inflight_tag == tag && inflight_cycle < bursts[tag].end_cycle)) begin
      settled = 1;
    end
    // a truncated record waits only for the symbols whose windows end before the preamble
    if (bursts[tag].trunc_seen && bursts[tag].early_answered == bursts[tag].early_pushed) begin
      settled = 1;
    end
    if (settled) begin
      bursts[tag].record_pushed = 1;
      expect_record(tag, bursts[tag].status, bursts[tag].cause, bursts[tag].sidx, bursts[tag].gos,
                    bursts[tag].mod, bursts[tag].ntrain, bursts[tag].gos * ref_data_tones * bits_of(
                    bursts[tag].mod), bursts[tag].status == ST_DONE, bursts[tag].any_sidx);
    end
  endtask

  // Equalizer model: requests follow their window by the FFT time, one at a time.
  always begin
    @(negedge clk);
    if (req_q.size() != 0 && rst_n) begin
      req_t   r;
      int     my_epoch;
      longint req_cycle;
      bit     got_go;
      my_epoch = epoch;
      r = req_q.pop_front();
      while (cycle < r.cycle + longint'((NUM_CHAINS + 1) * cur_n + 40) && epoch == my_epoch) begin
        @(negedge clk);
      end
      while (r.tag == hold_tag && r.t.last && !hold_go && epoch == my_epoch) @(negedge clk);
      while (r.tag == hold_tag && hold_from >= 0 && int'(r.t.idx) >= hold_from &&
             epoch == my_epoch) begin
        @(negedge clk);
      end
      sym_req_tag = r.t;
      sym_req_vld = 1;
      req_cycle = cycle;
      inflight_tag = r.tag;
      inflight_cycle = req_cycle;
      @(negedge clk);
      sym_req_vld = 0;
      while (!sym_go && !sym_drop && epoch == my_epoch) @(negedge clk);
      got_go = sym_go;
      inflight_tag = -1;
      if (epoch == my_epoch && bursts.exists(r.tag) && bursts[r.tag].dynamic) begin
        bit want_go;
        // an ended burst admits exactly the symbols whose windows end before its cut sample
        want_go = bursts[r.tag].trunc ? ($signed(r.wend - bursts[r.tag].trunc_at) < 0) :
            (req_cycle < bursts[r.tag].end_cycle);
        check_eq($sformatf("burst 0x%0h symbol %0d admitted", r.tag, r.t.idx), got_go, want_go);
        bursts[r.tag].answered++;
        if (bursts[r.tag].trunc && $signed(r.wend - bursts[r.tag].trunc_at) < 0) begin
          bursts[r.tag].early_answered++;
        end
        if (got_go) begin
          beat_t b;
          bursts[r.tag].gos++;
          foreach (ref_tones[i]) begin
            b = '0;
            b.data[47:0] = llr_payload(r.tag, int'(r.t.idx), ref_tones[i]);
            b.data[56:48] = 9'(ref_tones[i]);
            push_beat(b);
          end
        end
        maybe_push_record(r.tag);
      end
      if (got_go && epoch == my_epoch) begin
        // the pilot loop's trim of the symbol comes before its data tones leave eq
        ncorr_vld = 1;
        ncorr = '0;
        ncorr.slot = r.t.slot;
        ncorr.dphase = 16'(r.tag);
        ncorr.dinc = trim_of(r.tag, int'(r.t.idx));
        @(negedge clk);
        ncorr_vld = 0;
        for (int i = 0; i < ref_tones.size(); i++) begin
          if (epoch != my_epoch) break;
          llr_vld = 1;
          llr = '0;
          llr.tag = r.t;
          llr.tone = TONE_W'(ref_tones[i]);
          llr.last = (i == ref_tones.size() - 1);
          llr.llr = llr_payload(r.tag, int'(r.t.idx), ref_tones[i]);
          if (llr.last && r.t.last) begin
            evm_cycle = cycle;
            evm_vld = 1;
            evm_slot = r.t.slot;
            evm = 16'(r.tag + 5);
          end
          @(negedge clk);
          llr_vld = 0;
          evm_vld = 0;
        end
      end
    end
  end

  // An ended burst keeps the symbols whose windows end before its cut. Every window pushed so
  // far ends before the cut in these tests.
  task automatic end_at_cut(input int tag, input logic [31:0] cut);
    bursts[tag].trunc = 1;
    bursts[tag].trunc_at = cut;
    bursts[tag].trunc_seen = 1;
    bursts[tag].early_pushed = bursts[tag].pushed;
    bursts[tag].early_answered = bursts[tag].answered;
  endtask

  // TIMING WITHDRAWAL
  // The sync model withdraws the timing point of a running burst with i_tim_fail and stops its
  // windows. A burst without an outcome ends TIMEOUT NO_TIMING at its window's last sample, and
  // its cut is SAMPLE_CNT in the clock of the withdrawal.
  int withdraw_at_qual = -1;  // tag withdrawn in the clock of the next qualification
  int withdraw_cut[int];

  task automatic note_withdrawal(input int tag);
    if (bursts[tag].status == ST_DONE) begin
      bursts[tag].status = ST_TIMEOUT;
      bursts[tag].cause = CAUSE_NO_TIMING;
      bursts[tag].sidx = bursts[tag].win_last;
      bursts[tag].end_cycle = cycle;
      end_at_cut(tag, model_sample_cnt + 1);
    end
    withdraw_cut[tag] = int'(model_sample_cnt);
    bursts[tag].withdrawn = 1;
  endtask

  task automatic withdraw(input int tag);
    /*verilator no_inline_task*/
    tim_fail = 1;
    tim_slot = SLOT_W'(slot_of[tag]);
    note_withdrawal(tag);
    @(negedge clk);
    tim_fail = 0;
    maybe_push_record(tag);
  endtask

  // One burst: trigger, qualification, timing, windows and measurements.
  int tim_delay = 20;  // timing report after t0, in sample times
  int trig_lag = 0;  // clocks from the first beat of the trigger sample time to the trigger

  task automatic run_burst(input logic [31:0] start, input int tag, input int ntrain,
                           input int nsym, output logic [31:0] last_wend, input bit fail_timing = 0,
                           input bit reject = 0, input int acq_step = NO_STEP);
    /*verilator no_inline_task*/
    logic [31:0] t0;
    int slot;
    int my_epoch;
    int withdrawn_tag;
    my_epoch = epoch;
    wait_sample(start + DET_LAG);
    @(negedge clk);
    repeat (trig_lag) @(negedge clk);
    trig = 1;
    trig_start = start;
    @(negedge clk);
    trig = 0;
    watching = hold_watch;
    wait_sample(start + DET_LAG + DET_Q);
    @(negedge clk);
    if (reject) begin
      rej = 1;
      @(negedge clk);
      rej = 0;
      return;
    end
    qual = 1;
    if (retrig_at_qual) begin
      trig = 1;
      trig_start = start + 4;
    end
    withdrawn_tag = withdraw_at_qual;
    if (withdrawn_tag >= 0) begin
      tim_fail = 1;
      tim_slot = SLOT_W'(slot_of[withdrawn_tag]);
      note_withdrawal(withdrawn_tag);
      withdraw_at_qual = -1;
    end
    @(negedge clk);
    qual = 0;
    trig = 0;
    tim_fail = 0;
    if (withdrawn_tag >= 0) maybe_push_record(withdrawn_tag);
    while (!acq_vld && epoch == my_epoch) @(negedge clk);
    slot = int'(acq.slot);
    foreach (bursts[k]) begin
      if (bursts[k].trunc && bursts[k].trunc_at == start) begin
        bursts[k].trunc_seen = 1;
        maybe_push_record(k);
      end
    end
    check_eq("acq_start", acq_start, start);
    check_eq("plan tag", plan.tag, tag);
    slot_of[tag] = slot;
    repeat (8) @(negedge clk);
    cfo_vld = 1;
    cfo_fine = 1;
    cfo_slot = SLOT_W'(slot);
    cfo_inc = NCO_W'(32'sd1000 * (tag % 7) - 32'sd3000);
    @(negedge clk);
    cfo_vld = 0;
    cfo_fine = 0;
    t0 = start + 32'(16 * 10 + cur_cp);

    // gain step while fine timing has not yet reported t0
    if (acq_step != NO_STEP) begin
      while ($signed(model_sample_cnt - (t0 + 32'(acq_step))) < 0) @(negedge clk);
      gain_step = NUM_CHAINS'(1);
      if ($signed(model_sample_cnt + 32'd4 - t0) >= 0) begin
        bursts[tag].status = ST_ABORTED;
        bursts[tag].cause = CAUSE_GAIN_STEP;
        bursts[tag].sidx = model_sample_cnt;
        bursts[tag].end_cycle = cycle;
        end_at_cut(tag, model_sample_cnt + 4);
      end
      @(negedge clk);
      gain_step = '0;
      maybe_push_record(tag);
    end

    wait_sample(t0 + 32'(tim_delay));
    @(negedge clk);
    if (fail_timing) begin
      tim_fail = 1;
      @(negedge clk);
      tim_fail = 0;
      repeat (3) @(negedge clk);
      check_eq("flush after a failed timing search", flush_seen[slot], 1);
      return;
    end
    tim_vld = 1;
    tim_slot = SLOT_W'(slot);
    tim = t0;
    @(negedge clk);
    tim_vld = 0;
    watching = 0;
    for (int s = 0; s < ntrain + nsym; s++) begin
      fgr_win_t        w;
      logic     [31:0] wend;
      req_t            r;
      wend = t0 + 32'(s * (cur_n + cur_cp) + cur_n - 1);
      if (bursts.exists(tag) && s >= ntrain && (s - ntrain) == bursts[tag].abort_on_wend) begin
        while (model_sample_cnt != wend) @(negedge clk);
        wr(REG_CTRL, 32'h2);
        check_eq("abort with SAMPLE_CNT at the window end", apb_sample_cnt, wend);
        bursts[tag].end_cycle = apb_cycle;
        bursts[tag].sidx = apb_sample_cnt;
        end_at_cut(tag, apb_sample_cnt);
        maybe_push_record(tag);
      end
      wait_sample(wend + 1);
      if (epoch != my_epoch) return;
      // the sync model stops the slot's windows at its flush and at a withdrawal
      if (flush_seen[slot]) break;
      if (bursts.exists(tag) && bursts[tag].withdrawn) break;
      w = '0;
      w.tag.slot = SLOT_W'(slot);
      w.tag.train = (s < ntrain);
      w.tag.idx = NSYM_W'((s < ntrain) ? s : s - ntrain);
      w.tag.last = (s == ntrain + nsym - 1);
      w.wend = wend;
      win_q.push_back(w);
      last_wend = wend;
      if (w.tag.last) schedule_bnoise(slot, tag);
      if (s >= ntrain) begin
        r.t = w.tag;
        r.tag = tag;
        r.cycle = cycle;
        r.wend = wend;
        req_q.push_back(r);
        if (bursts.exists(tag)) begin
          bursts[tag].pushed++;
          if (bursts[tag].trunc && $signed(wend - bursts[tag].trunc_at) < 0) begin
            bursts[tag].early_pushed++;
          end
        end
      end
      if (bursts.exists(tag) && s == bursts[tag].withdraw_at) begin
        if (bursts[tag].withdraw_on_arrival) begin
          do begin
            @(negedge clk);
            #1;
          end while (!(win_vld && win.wend == wend));
        end else begin
          repeat (20) @(negedge clk);
        end
        if (bursts[tag].withdraw_ctrl != 0) begin
          fork
            wr(REG_CTRL, 32'(bursts[tag].withdraw_ctrl));
            begin
              do begin
                @(negedge clk);
                #1;
              end while (!(psel && penable));
              bursts[tag].status = ST_ABORTED;
              bursts[tag].cause = (bursts[tag].withdraw_ctrl == 4) ? CAUSE_FLUSH : CAUSE_FW_ABORT;
              bursts[tag].sidx = model_sample_cnt;
              bursts[tag].end_cycle = cycle;
              end_at_cut(tag, model_sample_cnt);
              withdraw(tag);
            end
          join
        end else begin
          withdraw(tag);
        end
        break;
      end
      if (s == ntrain - 1) begin
        repeat (30) @(negedge clk);
        noise_vld = 1;
        @(negedge clk);
        noise_vld = 0;
      end
      if (bursts.exists(tag) && s >= ntrain && (s - ntrain) == bursts[tag].gain_at) begin
        repeat (10) @(negedge clk);
        gain_step = NUM_CHAINS'(1);
        bursts[tag].end_cycle = cycle;
        bursts[tag].sidx = model_sample_cnt;
        end_at_cut(tag, model_sample_cnt + 4);
        @(negedge clk);
        gain_step = '0;
        maybe_push_record(tag);
      end
      if (bursts.exists(tag) && s >= ntrain && (s - ntrain) == bursts[tag].sat_at) begin
        repeat (10) @(negedge clk);
        sat_seen = 0;
        sat_end_cycle = 0;
        sat_burst = 12;
        while (sat_end_cycle == 0) @(negedge clk);
        bursts[tag].end_cycle = sat_end_cycle;
        bursts[tag].sidx = sat_end_sidx;
        end_at_cut(tag, sat_end_sidx);
        @(negedge clk);
        maybe_push_record(tag);
      end
      if (bursts.exists(tag) && s >= ntrain && (s - ntrain) == bursts[tag].stop_at) break;
      if (bursts.exists(tag) && s >= ntrain && (s - ntrain) == bursts[tag].abort_at) begin
        repeat (10) @(negedge clk);
        wr(REG_CTRL, 32'h2);
        bursts[tag].end_cycle = apb_cycle;
        bursts[tag].sidx = apb_sample_cnt;
        end_at_cut(tag, apb_sample_cnt);
        maybe_push_record(tag);
      end
    end
    if (bursts.exists(tag)) begin
      bursts[tag].emitted = 1;
      maybe_push_record(tag);
    end
  endtask

  task automatic post(input logic [31:0] ws, input logic [31:0] wl, input int mod, input int ntrain,
                      input int nsym, input int tag, input bit expect_err = 0);
    /*verilator no_inline_task*/
    wr(REG_DESC0, ws);
    wr(REG_DESC1, wl);
    wr(REG_DESC2, 32'(mod | (ntrain << DESC2_NTRAIN_LSB) | (nsym << DESC2_NSYM_LSB)));
    wr(REG_DESC3, 32'(tag));
    wr(REG_PUSH, 32'h1, expect_err);
  endtask

  // Carrier loop trim that the pilot model sends with an admitted data symbol.
  function automatic logic signed [NCO_W-1:0] trim_of(input int tag, input int idx);
    return NCO_W'(tag % 13) - NCO_W'(idx * 3) + NCO_W'(5);
  endfunction

  // A DONE record holds the fine estimate plus the trims of all its data symbols.
  function automatic logic [31:0] expected_cfo(input int tag, input int nsym);
    logic signed [NCO_W-1:0] inc;
    inc = NCO_W'(32'sd1000 * (tag % 7) - 32'sd3000);
    for (int s = 0; s < nsym; s++) inc = inc + trim_of(tag, s);
    return 32'(inc);
  endfunction

  task automatic expect_burst(input int tag, input int mod, input int ntrain, input int nsym,
                              input logic [31:0] last_wend, input bit noise_lapsed = 0);
    /*verilator no_inline_task*/
    beat_t b;
    for (int s = 0; s < nsym; s++) begin
      foreach (ref_tones[i]) begin
        b.user = 0;
        b.last = 0;
        b.data = '0;
        b.data[47:0] = llr_payload(tag, s, ref_tones[i]);
        b.data[56:48] = 9'(ref_tones[i]);
        push_beat(b);
      end
    end
    expect_record(tag, ST_DONE, CAUSE_NONE, last_wend, nsym, mod, ntrain,
                  nsym * ref_data_tones * bits_of(mod), 1, 0, noise_lapsed);
  endtask

  function automatic logic [31:0] burst_last_wend(input logic [31:0] start, input int ntrain,
                                                  input int nsym);
    return start + 32'(16 * 10 + cur_cp) + 32'((ntrain + nsym - 1) * (cur_n + cur_cp) + cur_n - 1);
  endfunction

  task automatic wait_record(input int tag, input int limit);
    /*verilator no_inline_task*/
    int cycles;
    cycles = 0;
    while (!bursts[tag].record_pushed && cycles < limit) begin
      @(negedge clk);
      cycles++;
    end
    if (!bursts[tag].record_pushed) fail($sformatf("no record expected for 0x%0h", tag));
  endtask

  task automatic wait_drained(input int limit);
    /*verilator no_inline_task*/
    int cycles;
    cycles = 0;
    while ((expected.size() != 0) && cycles < limit) begin
      @(negedge clk);
      cycles++;
    end
    if (expected.size() != 0)
      fail($sformatf("%0d beats missing after %0d clocks", expected.size(), limit));
  endtask

  task automatic commit_and_swap(input int log2n, input int cp, input int variant,
                                 input string name);
    logic [31:0] status;
    load_bank(log2n, cp, variant);
    build_reference(1 << log2n);
    wr(REG_CTRL, 32'h1);
    // firmware reads of the pending bank share the builder's port
    for (int t = 0; t < 24; t++) rd_check(REG_TMAP0 + 12'(4 * (t * 5 % (1 << log2n))),
                                          32'(tmap[t * 5 % (1 << log2n)]));
    rd(REG_STATUS, status);
    check_eq({name, " commit pending"}, status[STATUS_COMMIT_PEND], 1);
    wr(REG_TMAP0, 32'h1, 1);
    wr(REG_CTRL, 32'h1, 1);
    // a short TIMEOUT descriptor makes the swap happen
    ws = sidx_now + 50;
    post(ws, 10, 1, 1, 1, 16'h5000 + variant);
    expect_record(16'h5000 + variant, ST_TIMEOUT, CAUSE_NONE, ws + 9, 0, 1, 1, 0, 0);
    status = 32'(1 << STATUS_COMMIT_PEND);
    while (status[STATUS_COMMIT_PEND]) rd(REG_STATUS, status);
    check_eq({name, " bank swapped"}, status[STATUS_BANK], ++bank_model);
    cur_n  = 1 << log2n;
    cur_cp = cp;
    check_active_tables(name, 1 << log2n);
  endtask

  // A burst that ends in acquisition, with the stream stalled. o_hold falls in the clock after
  // the CTRL write and o_iq_freeze in the clock in which SAMPLE_CNT reaches C + 16, long before
  // the record is accepted.
  task automatic end_in_acquisition(input int tag, input logic [31:0] ctrl, input int cause);
    /*verilator no_inline_task*/
    logic [31:0] start;
    logic [31:0] cut;
    ws = sidx_now + 100;
    start = ws + 10;
    post(ws, 100, MOD_QPSK, 1, 2, tag);
    stall_pct = 100;
    wait_sample(start + DET_LAG);
    @(negedge clk);
    trig = 1;
    trig_start = start;
    @(negedge clk);
    trig = 0;
    wait_sample(start + DET_LAG + DET_Q);
    @(negedge clk);
    qual = 1;
    @(negedge clk);
    qual = 0;
    while (!acq_vld) @(negedge clk);
    repeat (40) @(negedge clk);
    check_eq("hold in acquisition", hold, 1);
    wr(REG_CTRL, ctrl);
    cut = apb_sample_cnt;
    check_eq("clock after the CTRL write", cycle - apb_cycle, 1);
    check_eq("hold released in the clock after the CTRL write", hold, 0);
    while (model_sample_cnt != cut + 32'd16) begin
      check_eq("IQ freeze held until C + 16", iq_freeze, 1);
      @(negedge clk);
    end
    check_eq("IQ freeze released when SAMPLE_CNT reaches C + 16", iq_freeze, 0);
    repeat (400) @(negedge clk);
    check_eq("hold low while the record is stalled", hold, 0);
    check_eq("IQ freeze low while the record is stalled", iq_freeze, 0);
    expect_record(tag, ST_ABORTED, cause, cut, 0, MOD_QPSK, 1, 0, 0);
    stall_pct = 0;
    wait_drained(2000);
  endtask

  // Saturated samples on chain 0 from t0 + first up to t0 + last, before the timing report at
  // t0 + 20 and after it. The beats before the report seed the count that the report starts,
  // so the burst ends at t0 when more than sat_limit of them lie at or after t0, and at the
  // ninth saturated sample when the ninth arrives later but before the first window.
  task automatic saturated_before_report(input int tag, input int first, input int last,
                                         input int status, input int end_offset);
    /*verilator no_inline_task*/
    logic [31:0] t0;
    ws = sidx_now + 100;
    t0 = ws + 10 + 32'(16 * 10 + cur_cp);
    sat_from = t0 + 32'(first);
    sat_to = t0 + 32'(last + 1);
    bursts[tag] = new_burst(MOD_QPSK, 1, 2);
    bursts[tag].status = status;
    if (status == ST_SATURATED) begin
      bursts[tag].sidx = t0 + 32'(end_offset);
      end_at_cut(tag, t0 + 32'(end_offset));
      maybe_push_record(tag);
    end else begin
      bursts[tag].sidx = burst_last_wend(ws + 10, 1, 2);
    end
    post(ws, 100, MOD_QPSK, 1, 2, tag);
    run_burst(ws + 10, tag, 1, 2, wend_a);
    wait_record(tag, 8000);
    wait_drained(8000);
    sat_to = sat_from;
    check_eq($sformatf("burst 0x%0h saturation at t0 %0d to t0 %0d: record sent", tag, first, last),
             bursts[tag].record_pushed, 1);
    check_eq($sformatf("burst 0x%0h saturation at t0 %0d to t0 %0d: symbols", tag, first, last),
             bursts[tag].gos, (status == ST_SATURATED) ? 0 : 2);
  endtask

  // TESTS
  logic        bank_model = 0;
  logic [31:0] data;
  logic [31:0] wend_a;
  logic [31:0] wend_b;
  int          t_start;
  int          t_end;
  int          records_before;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    rng = 32'(seed) ^ 32'h1234_5678;
    cur_n = 64;
    cur_cp = 16;
    repeat (5) @(negedge clk);
    check_eq("pready in reset", pready, 0);
    check_eq("tvalid in reset", tvalid, 0);
    rst_n = 1;

    // REGISTER RESET VALUES AND ACCESS RULES
    rd_check(REG_ID, {ID_MAGIC, ID_VERSION, 4'(FFT_LOG2_MAX), 1'b0, 3'(NUM_CHAINS)});
    rd_check(REG_CFG0, CFG0_RESET);
    rd_check(REG_CFG1, CFG1_RESET);
    rd_check(REG_CFG2, CFG2_RESET);
    rd_check(REG_CFG3, CFG3_RESET);
    rd_check(REG_CFG4, CFG4_RESET);
    rd_check(REG_CFG5, CFG5_RESET);
    // the tone map reads null after reset, also around the first tone written in a word
    rd_check(REG_TMAP0, 0);
    rd_check(REG_TMAP0 + 12'(4 * (MAX_TONES - 1)), 0);
    wr(REG_TMAP0 + 12'd20, 32'h39);
    rd_check(REG_TMAP0 + 12'd20, 32'h39);
    rd_check(REG_TMAP0 + 12'd16, 0);
    rd_check(REG_TMAP0 + 12'd24, 0);
    wr(REG_TMAP0 + 12'd20, 0);
    rd_check(REG_TMAP0 + 12'd20, 0);
    rd_check(REG_QSTAT, 32'h20);
    rd_check(REG_STATUS, 0);
    rd_check(REG_IRQ_STATUS, 0);
    rd_check(REG_CNT_REFUSED, 0);
    rd_check(REG_CHAIN_W0, {16'h0100, 16'hFF00});
    rd_check(REG_CHAIN_NF0 + 12'(CHAIN_STRIDE * (NUM_CHAINS - 1)), 32'(16'h0040 + NUM_CHAINS - 1));
    rd(12'h028, data, 1);
    rd(12'h7FC, data, 1);
    rd(12'h002, data, 1);
    if (FFT_LOG2_MAX < 9) rd(REG_TMAP0 + 12'(4 * MAX_TONES), data, 1);
    wr(REG_ID, 0, 1);
    wr(REG_STATUS, 0, 1);
    wr(REG_SAMPLE_CNT, 0, 1);
    wr(REG_QSTAT, 0, 1);
    wr(REG_CNT_TRIG, 0, 1);
    wr(REG_CHAIN_W0, 0, 1);
    wr(12'h100, 0, 1);
    wr(REG_TMAP0 + 12'd8, 32'h3, 1);
    // the reset bank has no data tone, so its commit is refused and counted
    wr(REG_CTRL, 32'h1, 1);
    rd_check(REG_CNT_REFUSED, 1);
    rd_check(REG_IRQ_STATUS, 32'(1 << IRQ_REFUSED));
    wr(REG_IRQ_ENABLE, 32'(1 << IRQ_REFUSED));
    @(negedge clk);
    check_eq("irq on refused", irq, 1);
    wr(REG_IRQ_STATUS, 32'(1 << IRQ_REFUSED));
    @(negedge clk);
    check_eq("irq cleared", irq, 0);
    wr(REG_IRQ_ENABLE, 0);
    // back-to-back write and read of one address: the read returns the written value, and a
    // read just before a write returns the old one
    write_then_read(REG_DESC3, 32'h0000_1234, 32'h0000_1234);
    read_then_write(REG_DESC3, 32'h0000_5678, 32'h0000_1234);
    rd_check(REG_DESC3, 32'h0000_5678);
    write_then_read(REG_DESC3, 0, 0);
    write_then_read(REG_CFG2, 32'h0123_4567, 32'h0123_4567 & 32'h0FFF_FFFF);
    read_then_write(REG_CFG2, CFG2_RESET, 32'h0123_4567 & 32'h0FFF_FFFF);
    rd_check(REG_CFG2, CFG2_RESET);
    write_then_read(REG_TEMPLATE0 + 12'd8, 32'hA5A5_5A5A, 32'hA5A5_5A5A);
    write_then_read(REG_TEMPLATE0 + 12'd8, 0, 0);
    write_then_read(REG_TMAP0 + 12'd36, 32'h2E, 32'h2E);
    read_then_write(REG_TMAP0 + 12'd36, 32'h0, 32'h2E);
    write_then_read(REG_TMAP0 + 12'd40, 32'h3, 0, 1);
    rd_check(REG_TMAP0 + 12'd36, 0);
    write_then_read(REG_IRQ_ENABLE, 32'h7F, 32'h7F);
    write_then_read(REG_IRQ_ENABLE, 0, 0);
    wr(REG_CTRL, 32'h1, 1);
    write_then_read(REG_IRQ_STATUS, 32'(1 << IRQ_REFUSED), 0);
    write_then_read(REG_CTRL, 32'h8, 0);
    rd_check(REG_CNT_REFUSED, 0);
    write_then_read(REG_CTRL, 32'h1, 0, 1);
    rd_check(REG_CNT_REFUSED, 1);
    write_then_read(REG_ID, 0, {ID_MAGIC, ID_VERSION, 4'(FFT_LOG2_MAX), 1'b0, 3'(NUM_CHAINS)}, 1);
    // strobes keep unstrobed bytes
    begin
      logic [31:0] r;
      logic e;
      apb(1, REG_CFG1, 32'hFFFF_FFFF, 4'b0100, r, e);
      rd_check(REG_CFG1, CFG1_RESET | 32'h00FF_0000);
      wr(REG_CFG1, CFG1_RESET);
    end
    // malformed descriptors
    post(1000, 10, 5, 1, 1, 1, 1);
    post(1000, 10, 1, 0, 1, 1, 1);
    post(1000, 10, 1, 5, 1, 1, 1);
    post(1000, 10, 1, 1, 0, 1, 1);
    post(1000, 0, 1, 1, 1, 1, 1);
    rd_check(REG_CNT_REFUSED, 6);
    // a bank with too few null tones is refused
    make_tmap(64, 0);
    for (int t = 0; t < 64; t++) begin
      wr(REG_TMAP0 + 12'(4 * t), (t < 3) ? 32'h0 : 32'h1);
    end
    wr(REG_CFG4, 32'(CFG4_RESET & 32'h0000_FFFF) | (32'd64 << CFG4_WATCHDOG_LSB));
    wr(REG_CTRL, 32'h1, 1);
    wr(REG_TMAP0 + 12'd12, 32'h0);
    wr(REG_CFG0, 32'h000A_1005 | (CHAIN_MASK << CFG0_CHAIN_MASK_LSB));
    wr(REG_CTRL, 32'h1, 1);
    wr(REG_CFG0, 32'h000A_1006 | (32'h10 << CFG0_CHAIN_MASK_LSB), NUM_CHAINS > 4);
    if (NUM_CHAINS < 4) begin
      wr(REG_CFG0, 32'h000A_1006 | (32'h8 << CFG0_CHAIN_MASK_LSB));
      wr(REG_CTRL, 32'h1, 1);
    end
    rd_check(REG_CNT_REFUSED, (NUM_CHAINS < 4) ? 9 : 8);
    wr(REG_CTRL, 32'h8);
    rd_check(REG_CNT_REFUSED, 0);
    $display("INFO register checks done, %0d errors", errors);

    // SCHEDULES FOR SEVERAL TONE MAPS
    commit_and_swap(6, 16, 0, "map0 N64");
    commit_and_swap(7, 16, 1, "map1 N128");
    if (FFT_LOG2_MAX >= 9) commit_and_swap(9, 32, 2, "map2 N512");
    commit_and_swap(6, 16, 1, "map1 N64");
    wait_drained(2000);
    $display("INFO schedule checks done, %0d errors", errors);

    // DONE BURST AND TIMEOUT, QUEUE ORDER
    wr(REG_CTRL, 32'h8);
    ws = sidx_now + 100;
    post(ws, 200, MOD_QAM16, 2, 3, 16'h0101);
    post(ws + 2000, 300, MOD_QAM64, 1, 2, 16'h0102);
    post(ws + 4000, 100, MOD_BPSK, 1, 1, 16'h0103);
    expect_burst(16'h0101, MOD_QAM16, 2, 3, burst_last_wend(ws + 50, 2, 3));
    expect_record(16'h0102, ST_TIMEOUT, CAUSE_NONE, ws + 2000 + 299, 0, MOD_QAM64, 1, 0, 0);
    expect_burst(16'h0103, MOD_BPSK, 1, 1, burst_last_wend(ws + 4000 + 99, 1, 1));
    latency_probe = 1;
    run_burst(ws + 50, 16'h0101, 2, 3, wend_a);
    check_eq("burst A last wend", wend_a, burst_last_wend(ws + 50, 2, 3));
    run_burst(ws + 4000 + 99, 16'h0103, 1, 1, wend_b);
    wait_drained(4000);
    rd_check(REG_CNT_TIMEOUT, 1);
    rd_check(REG_QSTAT, 32'h20);
    $display("INFO done and timeout checks done, %0d errors", errors);

    // COMMIT ORDERED AGAINST QUEUED DESCRIPTORS
    load_bank(7, 16, 0);
    ws = sidx_now + 100;
    post(ws, 100, MOD_QPSK, 1, 2, 16'h0201);
    wr(REG_CTRL, 32'h1);
    post(ws + 3000, 100, MOD_QPSK, 1, 2, 16'h0202);
    // D1 still runs with the old bank
    expect_burst(16'h0201, MOD_QPSK, 1, 2, burst_last_wend(ws + 10, 1, 2));
    fork
      run_burst(ws + 10, 16'h0201, 1, 2, wend_a);
      begin
        while (!acq_vld) @(negedge clk);
        check_eq("old bank N during D1", cfg.fft_log2, 6);
        rd(REG_STATUS, data);
        check_eq("commit pending during D1", data[STATUS_COMMIT_PEND], 1);
      end
    join
    wait_drained(4000);
    build_reference(128);
    cur_n  = 128;
    cur_cp = 16;
    expect_burst(16'h0202, MOD_QPSK, 1, 2, burst_last_wend(ws + 3000 + 5, 1, 2));
    fork
      run_burst(ws + 3000 + 5, 16'h0202, 1, 2, wend_b);
      begin
        while (!acq_vld) @(negedge clk);
        check_eq("new bank N during D2", cfg.fft_log2, 7);
      end
    join
    wait_drained(6000);
    check_active_tables("committed N128", 128);
    $display("INFO commit ordering checks done, %0d errors", errors);

    // BACKPRESSURE WITH A RANDOM SINK
    stall_pct = 60;
    ws = sidx_now + 100;
    for (int d = 0; d < 4; d++) begin
      post(ws + 32'(d * 1500), 100, d + 1, 2, 3, 16'h0300 + d);
      expect_burst(16'h0300 + d, d + 1, 2, 3, burst_last_wend(ws + 32'(d * 1500 + 20), 2, 3));
    end
    rd_check(REG_QSTAT, 32'h4);
    for (int d = 0; d < 4; d++) run_burst(ws + 32'(d * 1500 + 20), 16'h0300 + d, 2, 3, wend_a);
    t_start = $time;
    wait_drained(20000);
    stall_pct = 0;
    $display("MEASURE ctl_backpressure_beats %0d", beats_seen);
    $display("INFO backpressure checks done, %0d errors", errors);

    // LONG STALL: FIVE SYMBOLS FIT, THE SIXTH OVERFLOWS
    stall_pct = 100;
    ws = sidx_now + 100;
    post(ws, 100, MOD_QAM256, 1, 5, 16'h0401);
    expect_burst(16'h0401, MOD_QAM256, 1, 5, burst_last_wend(ws + 10, 1, 5));
    run_burst(ws + 10, 16'h0401, 1, 5, wend_a);
    repeat (4 * (cur_n + cur_cp) * 2) @(negedge clk);
    check_eq("record held by the stall", records_seen, records_seen);
    $display("MEASURE ctl_stalled_beats %0d of %0d buffer entries", stalled_llr, LLR_BUF_DEPTH);
    stall_pct = 0;
    wait_drained(20000);
    if (5 * ref_data_tones <= LLR_BUF_DEPTH && 6 * ref_data_tones > LLR_BUF_DEPTH) begin
      stall_pct = 100;
      ws = sidx_now + 100;
      post(ws, 100, MOD_QAM256, 1, 8, 16'h0402);
      begin
        beat_t b;
        for (int s = 0; s < 5; s++) begin
          foreach (ref_tones[i]) begin
            b = '0;
            b.data[47:0] = llr_payload(16'h0402, s, ref_tones[i]);
            b.data[56:48] = 9'(ref_tones[i]);
            push_beat(b);
          end
        end
      end
      expect_record(16'h0402, ST_ABORTED, CAUSE_OVERFLOW, 0, 5, MOD_QAM256, 1,
                    5 * ref_data_tones * 8, 0, 1);
      run_burst(ws + 10, 16'h0402, 1, 8, wend_a);
      repeat (4 * (cur_n + cur_cp) * 2) @(negedge clk);
      stall_pct = 0;
      wait_drained(20000);
      rd_check(REG_CNT_ABORT, 1);

      // abort after windows 5 and 6 have ended, then symbol 5 finds no room and symbol 6
      // is requested once the stream has drained
      begin
        logic  [31:0] t0;
        logic  [31:0] cut;
        beat_t        b;
        int           waited;
        stall_pct = 100;
        ws = sidx_now + 100;
        t0 = ws + 10 + 32'(16 * 10 + cur_cp);
        hold_tag = 16'h0403;
        hold_from = 5;
        post(ws, 100, MOD_QAM256, 1, 8, 16'h0403);
        for (int s = 0; s < 5; s++) begin
          foreach (ref_tones[i]) begin
            b = '0;
            b.data[47:0] = llr_payload(16'h0403, s, ref_tones[i]);
            b.data[56:48] = 9'(ref_tones[i]);
            push_beat(b);
          end
        end
        fork
          run_burst(ws + 10, 16'h0403, 1, 8, wend_a);
          begin
            wait_sample(t0 + 32'(7 * (cur_n + cur_cp) + cur_n + 1));
            wr(REG_CTRL, 32'h2);
            cut = apb_sample_cnt;
            expect_record(16'h0403, ST_ABORTED, CAUSE_FW_ABORT, cut, 5, MOD_QAM256, 1,
                          5 * ref_data_tones * 8, 0);
            hold_from = 6;
            while (!sym_go && !sym_drop) @(negedge clk);
            check_eq("aborted burst: symbol 5 without room dropped", sym_drop, 1);
            stall_pct = 0;
            waited = 0;
            while (expected.size() > REC_BEATS && waited < 4000) begin
              @(negedge clk);
              waited++;
            end
            hold_from = -1;
            hold_go   = 1;
            while (!sym_go && !sym_drop) @(negedge clk);
            check_eq("aborted burst: symbol 6 after a dropped symbol", sym_drop, 1);
          end
        join
        wait_drained(20000);
        hold_tag = -1;
        hold_go  = 0;
      end
    end else begin
      fail("long-stall tone map does not fit the overflow case");
    end
    $display("INFO long stall checks done, %0d errors", errors);

    // FLUSH
    ws = sidx_now + 5000;
    post(ws, 100, MOD_QPSK, 1, 1, 16'h0501);
    post(ws + 500, 100, MOD_QPSK, 1, 1, 16'h0502);
    post(ws + 900, 100, MOD_QPSK, 1, 1, 16'h0503);
    repeat (20) @(negedge clk);
    wr(REG_CTRL, 32'h4);
    for (int d = 0; d < 3; d++) begin
      expect_record(16'h0501 + d, ST_ABORTED, CAUSE_FLUSH, apb_sample_cnt, 0, MOD_QPSK, 1, 0, 0);
    end
    wait_drained(2000);
    rd_check(REG_CNT_ABORT, 5);
    rd_check(REG_QSTAT, 32'h20);
    $display("INFO flush checks done, %0d errors", errors);

    // EVENT TABLE: NO TIMING, GAIN STEP, FIRMWARE ABORT, TRUNCATION, LATE PREAMBLE
    wr(REG_CTRL, 32'h8);
    ws = sidx_now + 100;
    post(ws, 100, MOD_QPSK, 1, 2, 16'h0801);
    expect_record(16'h0801, ST_TIMEOUT, CAUSE_NO_TIMING, ws + 99, 0, MOD_QPSK, 1, 0, 0);
    run_burst(ws + 10, 16'h0801, 1, 2, wend_a, 1);
    wait_drained(4000);
    rd_check(REG_CNT_REJECT, 1);

    ws = sidx_now + 100;
    bursts[16'h0802] = new_burst(MOD_QAM64, 2, 5);
    bursts[16'h0802].gain_at = 2;
    bursts[16'h0802].status = ST_ABORTED;
    bursts[16'h0802].cause = CAUSE_GAIN_STEP;
    post(ws, 100, MOD_QAM64, 2, 5, 16'h0802);
    run_burst(ws + 10, 16'h0802, 2, 5, wend_a);
    wait_record(16'h0802, 8000);
    wait_drained(8000);
    check_eq("gain-step record sent", bursts[16'h0802].record_pushed, 1);

    ws = sidx_now + 100;
    bursts[16'h0803] = new_burst(MOD_QAM16, 1, 5);
    bursts[16'h0803].abort_at = 1;
    bursts[16'h0803].status = ST_ABORTED;
    bursts[16'h0803].cause = CAUSE_FW_ABORT;
    post(ws, 100, MOD_QAM16, 1, 5, 16'h0803);
    run_burst(ws + 10, 16'h0803, 1, 5, wend_a);
    wait_record(16'h0803, 8000);
    wait_drained(8000);
    check_eq("abort record sent", bursts[16'h0803].record_pushed, 1);

    // the next preamble starts 8 samples before the last data window of the burst ends
    ws = sidx_now + 100;
    wend_a = burst_last_wend(ws + 10, 1, 3);
    bursts[16'h0804] = new_burst(MOD_QPSK, 1, 3);
    bursts[16'h0804].trunc = 1;
    bursts[16'h0804].trunc_at = wend_a - 8;
    bursts[16'h0804].status = ST_TRUNCATED;
    bursts[16'h0804].cause = CAUSE_PREAMBLE;
    bursts[16'h0804].sidx = wend_a - 8;
    bursts[16'h0805] = new_burst(MOD_QPSK, 1, 2);
    bursts[16'h0805].sidx = burst_last_wend(wend_a - 8, 1, 2);
    post(ws, 100, MOD_QPSK, 1, 3, 16'h0804);
    post(wend_a - 100, 200, MOD_QPSK, 1, 2, 16'h0805);
    fork
      run_burst(ws + 10, 16'h0804, 1, 3, wend_b);
      run_burst(wend_a - 8, 16'h0805, 1, 2, wend_b);
    join
    wait_record(16'h0805, 8000);
    wait_drained(8000);
    check_eq("truncated record sent", bursts[16'h0804].record_pushed, 1);
    check_eq("truncated burst delivered", bursts[16'h0804].gos, 2);

    // the next preamble starts right after the last data window: DONE, not TRUNCATED
    ws = sidx_now + 100;
    wend_a = burst_last_wend(ws + 10, 1, 3);
    bursts[16'h0806] = new_burst(MOD_QPSK, 1, 3);
    bursts[16'h0806].sidx = wend_a;
    bursts[16'h0807] = new_burst(MOD_QPSK, 1, 2);
    bursts[16'h0807].sidx = burst_last_wend(wend_a + 1, 1, 2);
    post(ws, 100, MOD_QPSK, 1, 3, 16'h0806);
    post(wend_a - 100, 200, MOD_QPSK, 1, 2, 16'h0807);
    fork
      run_burst(ws + 10, 16'h0806, 1, 3, wend_b);
      run_burst(wend_a + 1, 16'h0807, 1, 2, wend_b);
    join
    wait_record(16'h0807, 8000);
    wait_drained(8000);
    check_eq("late preamble leaves DONE", bursts[16'h0806].gos, 3);
    rd_check(REG_CNT_ABORT, 2);

    // ARMING BY THE WINDOW
    // Burst A ends 20 samples before B starts, and B's window opens 40 samples before B. A chance
    // trigger on A's falling edge at window_start + 30 would have its start two samples before
    // the window, so det must not be armed there. It is armed from window_start + DET_LAG, and B
    // is taken.
    begin
      logic [31:0] ws_b;
      ws = sidx_now + 100;
      wend_a = burst_last_wend(ws + 10, 1, 2);
      ws_b = wend_a + 20 - 40;
      expect_burst(16'h0810, MOD_QPSK, 1, 2, wend_a);
      expect_burst(16'h0811, MOD_QPSK, 1, 2, burst_last_wend(ws_b + 40, 1, 2));
      post(ws, 100, MOD_QPSK, 1, 2, 16'h0810);
      post(ws_b, 120, MOD_QPSK, 1, 2, 16'h0811);
      fork
        run_burst(ws + 10, 16'h0810, 1, 2, wend_b);
        run_burst(ws_b + 40, 16'h0811, 1, 2, wend_b);
        begin
          wait_sample(ws_b + 30 + 1);
          repeat (8) @(negedge clk);
          check_eq("det armed for a trigger whose start lies before the window",
                   armed_at.exists(ws_b + 30) && armed_at[ws_b + 30], 0);
        end
      join
      check_armed_span("start of B's window", ws_b - 8, ws_b + 40, ws_b + DET_LAG, ws_b + 40 + DET_LAG);
      wait_drained(8000);
    end

    // Descriptor C times out without a trigger, and det is armed from window_start + DET_LAG to
    // the window's last sample + DET_LAG. D is taken on a trigger at its last armed sample time,
    // which reaches ctl with det's latency after o_det_arm has fallen.
    begin
      logic [31:0] ws_d;
      ws = sidx_now + 100;
      ws_d = ws + 400;
      expect_record(16'h0812, ST_TIMEOUT, CAUSE_NONE, ws + 99, 0, MOD_QPSK, 1, 0, 0);
      expect_burst(16'h0813, MOD_QPSK, 1, 2, burst_last_wend(ws_d + 99, 1, 2));
      post(ws, 100, MOD_QPSK, 1, 2, 16'h0812);
      post(ws_d, 100, MOD_QPSK, 1, 2, 16'h0813);
      wait_sample(ws + 99 + GRACE_SAMPLES + 4);
      check_armed_span("window without a burst", ws - 8, ws + 99 + GRACE_SAMPLES + 1, ws + DET_LAG,
                       ws + 99 + DET_LAG);
      trig_lag = NUM_CHAINS + 7;
      fork
        run_burst(ws_d + 99, 16'h0813, 1, 2, wend_b);
        begin
          do @(posedge clk); while (!trig);
          check_eq("o_det_arm fallen when the last armed trigger arrives", det_arm, 0);
        end
      join
      trig_lag = 0;
      wait_drained(8000);
    end
    $display("INFO arming checks done, %0d errors", errors);

    // CFO CREDIT BY SLOT
    // The last trim of a burst comes after the next burst, in the other slot, has qualified
    // and sent its fine estimate. A correction report of cfo tagged with the first slot comes
    // in between. Each record must hold its own estimate and trims only.
    ws = sidx_now + 100;
    wend_a = burst_last_wend(ws + 10, 1, 3);
    bursts[16'h0820] = new_burst(MOD_QPSK, 1, 3);
    bursts[16'h0820].sidx = wend_a;
    bursts[16'h0821] = new_burst(MOD_QPSK, 1, 2);
    bursts[16'h0821].sidx = burst_last_wend(wend_a + 1, 1, 2);
    post(ws, 100, MOD_QPSK, 1, 3, 16'h0820);
    post(wend_a - 100, 200, MOD_QPSK, 1, 2, 16'h0821);
    hold_tag = 16'h0820;
    hold_go = 0;
    fork
      run_burst(ws + 10, 16'h0820, 1, 3, wend_b);
      run_burst(wend_a + 1, 16'h0821, 1, 2, wend_b);
      begin
        while (!(acq_vld && acq.tag == 16'h0821)) @(negedge clk);
        repeat (20) @(negedge clk);
        cfo_vld = 1;
        cfo_fine = 0;
        cfo_slot = SLOT_W'(slot_of[16'h0820]);
        cfo_inc = NCO_W'(24'h0F_0F0F);
        @(negedge clk);
        cfo_vld = 0;
        repeat (5) @(negedge clk);
        hold_go = 1;
      end
    join
    wait_record(16'h0821, 8000);
    wait_drained(8000);
    check_eq("bursts in both slots", 64'(slot_of[16'h0820] != slot_of[16'h0821]), 1);
    check_eq("late trim burst DONE", bursts[16'h0820].gos, 3);
    hold_tag = -1;

    // the next preamble starts on the last sample of the last data window: TRUNCATED
    ws = sidx_now + 100;
    wend_a = burst_last_wend(ws + 10, 1, 3);
    bursts[16'h080C] = new_burst(MOD_QPSK, 1, 3);
    bursts[16'h080C].trunc = 1;
    bursts[16'h080C].trunc_at = wend_a;
    bursts[16'h080C].status = ST_TRUNCATED;
    bursts[16'h080C].cause = CAUSE_PREAMBLE;
    bursts[16'h080C].sidx = wend_a;
    bursts[16'h080D] = new_burst(MOD_QPSK, 1, 2);
    bursts[16'h080D].sidx = burst_last_wend(wend_a, 1, 2);
    post(ws, 100, MOD_QPSK, 1, 3, 16'h080C);
    post(wend_a - 100, 200, MOD_QPSK, 1, 2, 16'h080D);
    fork
      run_burst(ws + 10, 16'h080C, 1, 3, wend_b);
      run_burst(wend_a, 16'h080D, 1, 2, wend_b);
    join
    wait_record(16'h080D, 8000);
    wait_drained(8000);
    check_eq("edge truncated record sent", bursts[16'h080C].record_pushed, 1);
    check_eq("edge truncated burst delivered", bursts[16'h080C].gos, 2);

    // gain steps between the timing point and its report, at both edges of the rule
    foreach (ACQ_STEPS[i]) begin
      int tag;
      tag = 16'h0820 + i;
      ws = sidx_now + 100;
      bursts[tag] = new_burst(MOD_QPSK, 2, 3);
      bursts[tag].sidx = burst_last_wend(ws + 10, 2, 3);
      post(ws, 100, MOD_QPSK, 2, 3, 16'(tag));
      run_burst(ws + 10, tag, 2, 3, wend_a, 0, 0, ACQ_STEPS[i]);
      wait_record(tag, 8000);
      wait_drained(8000);
      check_eq($sformatf("step at t0%0d: record sent", ACQ_STEPS[i]), bursts[tag].record_pushed, 1);
      check_eq($sformatf("step at t0%0d: aborted", ACQ_STEPS[i]),
               bursts[tag].status == ST_ABORTED, ACQ_STEPS[i] >= -4);
    end
    $display("INFO event table checks done, %0d errors", errors);

    // saturation in the third data symbol
    ws = sidx_now + 100;
    bursts[16'h0808] = new_burst(MOD_QPSK, 1, 5);
    bursts[16'h0808].sat_at = 2;
    bursts[16'h0808].status = ST_SATURATED;
    post(ws, 100, MOD_QPSK, 1, 5, 16'h0808);
    run_burst(ws + 10, 16'h0808, 1, 5, wend_a);
    wait_record(16'h0808, 8000);
    wait_drained(8000);

    // a rejected trigger inside the last data window holds and then releases the symbol
    ws = sidx_now + 100;
    wend_a = burst_last_wend(ws + 10, 1, 3);
    bursts[16'h0809] = new_burst(MOD_QPSK, 1, 3);
    bursts[16'h0809].sidx = wend_a;
    post(ws, 100, MOD_QPSK, 1, 3, 16'h0809);
    post(wend_a - 100, 120, MOD_QPSK, 1, 2, 16'h080A);
    fork
      run_burst(ws + 10, 16'h0809, 1, 3, wend_b);
      run_burst(wend_a - 8, 16'h080A, 1, 2, wend_b, 0, 1);
    join
    wait_record(16'h0809, 8000);
    expect_record(16'h080A, ST_TIMEOUT, CAUSE_NONE, wend_a + 19, 0, MOD_QPSK, 1, 0, 0);
    wait_drained(8000);
    check_eq("rejected trigger leaves DONE", bursts[16'h0809].gos, 3);

    // windows stop after the second data symbol, so the watchdog closes the burst
    ws = sidx_now + 100;
    bursts[16'h080B] = new_burst(MOD_QPSK, 1, 4);
    bursts[16'h080B].stop_at = 1;
    bursts[16'h080B].status = ST_ABORTED;
    bursts[16'h080B].cause = CAUSE_WATCHDOG;
    bursts[16'h080B].any_sidx = 1;
    post(ws, 100, MOD_QPSK, 1, 4, 16'h080B);
    run_burst(ws + 10, 16'h080B, 1, 4, wend_a);
    wait_record(16'h080B, 20000);
    wait_drained(20000);
    // gain steps, firmware abort and watchdog since the counters were cleared
    rd_check(REG_CNT_ABORT, 5);
    $display("INFO more event checks done, %0d errors", errors);

    // SIGNAL LOSS
    // The stream goes quiet four samples into the energy stretch of the third data window, and
    // later in the middle of the second data window's body. The floor input is raised after
    // each qualification, so only the floors held from it may set the threshold. The third case
    // drops the stream to a low level that is still nonzero, below the floor term, while the
    // qualification energy changes and must have no effect.
    for (int k = 0; k < 3; k++) begin
      logic [31:0] t0;
      logic [31:0] wend;
      logic [31:0] lost_wend;
      int ntrain;
      int nsym;
      int lost;
      int tag;
      tag = 16'h0810 + k;
      ntrain = (k == 1) ? 2 : 1;
      quiet_re = (k == 2) ? 16'sh0030 : 16'sh0000;
      qual_energy = (k == 2) ? 40'(64 * 256 / 2 * NUM_CHAINS) << 9 : '0;
      nsym = 5;
      ws = sidx_now + 100;
      t0 = ws + 10 + 32'(16 * 10 + cur_cp);
      wend = t0 + 32'((ntrain + ((k == 1) ? 1 : 2)) * (cur_n + cur_cp) + cur_n - 1);
      quiet_from = (k != 1) ? ((((wend + 1) >> 4) - 4) << 4) + 4 : wend - 32'(cur_n / 2);
      quiet_to = quiet_from + 32'(8 * (cur_n + cur_cp));
      lost = -1;
      for (int d = 0; d < nsym && lost < 0; d++) begin
        wend = t0 + 32'((ntrain + d) * (cur_n + cur_cp) + cur_n - 1);
        if (window_energy(wend) < loss_threshold()) begin
          lost = d;
          lost_wend = wend;
        end
      end
      check_eq("a data window below the threshold", lost >= 0, 1);
      bursts[tag] = new_burst(MOD_QPSK, ntrain, nsym);
      bursts[tag].trunc = 1;
      bursts[tag].trunc_at = lost_wend - 32'(cur_n) + 1;
      bursts[tag].status = ST_TRUNCATED;
      bursts[tag].cause = CAUSE_LOST;
      bursts[tag].sidx = lost_wend - 32'(cur_n) + 1;
      post(ws, 100, MOD_QPSK, ntrain, nsym, tag);
      fork
        run_burst(ws + 10, tag, ntrain, nsym, wend_a);
        begin
          while (!acq_vld) @(negedge clk);
          floor_raised = 1;
          qual_energy = '1;
          // decided at the end of sample time wend + 16
          wait_sample(lost_wend + 17);
          bursts[tag].trunc_seen = 1;
          maybe_push_record(tag);
          repeat (4) @(negedge clk);
          check_eq("hold released after the loss", hold, 0);
        end
      join
      wait_record(tag, 8000);
      wait_drained(8000);
      floor_raised = 0;
      quiet_to = quiet_from;
      quiet_re = 0;
      qual_energy = '0;
      check_eq("lost burst record sent", bursts[tag].record_pushed, 1);
      check_eq("lost burst delivered", bursts[tag].gos, lost);
    end
    $display("INFO signal loss checks done, %0d errors", errors);

    // WHOLE-BURST NOISE
    // A pulse long after the EVM holds the DONE record, but not the IQ freeze.
    ws = sidx_now + 100;
    bnoise_delay = (NUM_CHAINS + 1) * cur_n + 2000;
    post(ws, 100, MOD_QPSK, 1, 2, 16'h0901);
    expect_burst(16'h0901, MOD_QPSK, 1, 2, burst_last_wend(ws + 10, 1, 2));
    records_before = records_seen;
    fork
      run_burst(ws + 10, 16'h0901, 1, 2, wend_a);
      begin
        evm_cycle = 0;
        while (evm_cycle == 0) @(negedge clk);
        while (iq_freeze) @(negedge clk);
        check_eq("IQ freeze released two clocks after the EVM", cycle - evm_cycle, 2);
      end
    join
    while (bnoise_tag != 16'h0901) @(negedge clk);
    check_eq("DONE record held until its noise", records_seen, records_before);
    check_eq("IQ freeze released while the record waits", iq_freeze, 0);
    check_eq("EVM before the late noise", 64'(evm_cycle < bnoise_cycle), 1);
    while (!(tvalid && tuser)) @(negedge clk);
    $display("MEASURE ctl_bnoise_to_record_clocks %0d", cycle - bnoise_cycle);
    wait_drained(4000);
    check_eq("late noise record sent", records_seen, records_before + 1);

    // a firmware abort while the DONE record waits for its noise leaves it DONE
    ws = sidx_now + 100;
    post(ws, 100, MOD_QPSK, 1, 2, 16'h0904);
    expect_burst(16'h0904, MOD_QPSK, 1, 2, burst_last_wend(ws + 10, 1, 2));
    records_before = records_seen;
    evm_cycle = 0;
    run_burst(ws + 10, 16'h0904, 1, 2, wend_a);
    while (evm_cycle == 0) @(negedge clk);
    repeat (20) @(negedge clk);
    wr(REG_CTRL, 32'h2);
    check_eq("abort before the late noise", 64'(bnoise_tag != 16'h0904), 1);
    while (bnoise_tag != 16'h0904) @(negedge clk);
    wait_drained(4000);
    check_eq("aborted-while-waiting record sent", records_seen, records_before + 1);

    // without a pulse the watchdog releases the record with zero noise
    ws = sidx_now + 100;
    bnoise_delay = -1;
    bnoise_skip = 1;
    post(ws, 100, MOD_QPSK, 1, 2, 16'h0902);
    expect_burst(16'h0902, MOD_QPSK, 1, 2, burst_last_wend(ws + 10, 1, 2), 1);
    records_before = records_seen;
    run_burst(ws + 10, 16'h0902, 1, 2, wend_a);
    while (records_seen == records_before && !(tvalid && tuser)) @(negedge clk);
    $display("MEASURE ctl_missing_noise_record_clocks %0d", cycle - evm_cycle);
    check_eq("record held for the watchdog period", 64'(cycle - evm_cycle >= 64'd4000), 1);
    wait_drained(4000);
    bnoise_skip = 0;

    // a pulse that reaches an aborted burst is taken and not used
    ws = sidx_now + 100;
    bnoise_delay = 24;
    bursts[16'h0903] = new_burst(MOD_QPSK, 1, 2);
    bursts[16'h0903].abort_at = 1;
    bursts[16'h0903].status = ST_ABORTED;
    bursts[16'h0903].cause = CAUSE_FW_ABORT;
    post(ws, 100, MOD_QPSK, 1, 2, 16'h0903);
    run_burst(ws + 10, 16'h0903, 1, 2, wend_a);
    wait_record(16'h0903, 8000);
    wait_drained(8000);
    check_eq("pulse of the aborted burst sent", bnoise_tag, 16'h0903);
    check_eq("aborted burst delivered", bursts[16'h0903].gos, 2);
    bnoise_delay = -1;
    $display("INFO whole-burst noise checks done, %0d errors", errors);

    // LOSS AT THE THRESHOLD
    // Every chain's floor is 0x40 and every data window's stretch carries samples of 0x40, so
    // E equals the threshold exactly. A symbol is lost only when E is below it.
    floor_flat = 1;
    quiet_re = 16'sh0040;
    ws = sidx_now + 100;
    quiet_from = ws;
    quiet_to = ws + 32'(4000);
    wend_a = burst_last_wend(ws + 10, 1, 3);
    check_eq("window energy at the threshold", window_energy(wend_a), loss_threshold());
    post(ws, 100, MOD_QPSK, 1, 3, 16'h0A02);
    expect_burst(16'h0A02, MOD_QPSK, 1, 3, wend_a);
    run_burst(ws + 10, 16'h0A02, 1, 3, wend_b);
    wait_drained(8000);
    floor_flat = 0;
    quiet_re = 0;
    quiet_to = quiet_from;

    // FLUSH AT C + 16
    // A firmware abort in a clock in which SAMPLE_CNT equals the end C of a data window, whose
    // window then arrives. That window is not before the cut, so o_flush comes two clocks after
    // SAMPLE_CNT reaches C + 16 or the earlier window's request is answered, whichever is later,
    // and long before the request of the window that ends at C.
    ws = sidx_now + 100;
    bursts[16'h0A03] = new_burst(MOD_QPSK, 1, 3);
    bursts[16'h0A03].abort_on_wend = 1;
    bursts[16'h0A03].status = ST_ABORTED;
    bursts[16'h0A03].cause = CAUSE_FW_ABORT;
    post(ws, 100, MOD_QPSK, 1, 3, 16'h0A03);
    fork
      run_burst(ws + 10, 16'h0A03, 1, 3, wend_a);
      begin
        logic [31:0] cut;
        longint      settle_cycle;
        longint      answer_cycle;
        cut = burst_last_wend(ws + 10, 1, 2);
        settle_cycle = 0;
        answer_cycle = 0;
        while (flush == '0) begin
          @(negedge clk);
          if (settle_cycle == 0 && model_sample_cnt == cut + 32'd16) settle_cycle = cycle;
          // answers to the requests of the windows before the cut
          if ((sym_go || sym_drop) && slot_of.exists(16'h0A03) &&
              sym_req_tag.slot == SLOT_W'(slot_of[16'h0A03]) &&
              !sym_req_tag.train && sym_req_tag.idx == '0) begin
            answer_cycle = cycle;
          end
        end
        check_eq("SAMPLE_CNT reached C + 16 before o_flush", 64'(settle_cycle != 0), 1);
        check_eq("o_flush two clocks after its last condition",
                 cycle - ((settle_cycle > answer_cycle) ? settle_cycle : answer_cycle), 2);
      end
    join
    wait_record(16'h0A03, 8000);
    wait_drained(8000);
    check_eq("abort on a window end delivered", bursts[16'h0A03].gos, 1);

    // HOLD ACROSS THE QUALIFICATION
    // A second trigger in the clock of the qualification is ignored, and o_hold stays high
    // from the taken trigger to the timing point.
    ws = sidx_now + 100;
    post(ws, 100, MOD_QPSK, 1, 2, 16'h0A01);
    expect_burst(16'h0A01, MOD_QPSK, 1, 2, burst_last_wend(ws + 10, 1, 2));
    hold_watch = 1;
    retrig_at_qual = 1;
    hold_gaps = 0;
    run_burst(ws + 10, 16'h0A01, 1, 2, wend_a);
    hold_watch = 0;
    retrig_at_qual = 0;
    check_eq("clocks without o_hold from the trigger to the timing point", hold_gaps, 0);
    wait_drained(8000);

    // ENDS IN ACQUISITION
    end_in_acquisition(16'h0B01, 32'h2, CAUSE_FW_ABORT);
    end_in_acquisition(16'h0B02, 32'h4, CAUSE_FLUSH);
    $display("INFO acquisition end checks done, %0d errors", errors);

    // STATUS.SEQ WHILE THE HEAD PASSES ON
    // STATUS shows the source below in the setup phase of a read. The head passes from the
    // first burst's timing point to a queued descriptor, which times out, and from its TIMEOUT
    // to a third one whose window has closed too. No clock may show IDLE before the third one
    // enters GRACE.
    ws = sidx_now + 100;
    post(ws, 100, MOD_QPSK, 1, 2, 16'h0C01);
    post(ws + 600, 50, MOD_QPSK, 1, 2, 16'h0C02);
    post(ws + 600, 40, MOD_QPSK, 1, 2, 16'h0C03);
    expect_burst(16'h0C01, MOD_QPSK, 1, 2, burst_last_wend(ws + 10, 1, 2));
    expect_record(16'h0C02, ST_TIMEOUT, CAUSE_NONE, ws + 649, 0, MOD_QPSK, 1, 0, 0);
    expect_record(16'h0C03, ST_TIMEOUT, CAUSE_NONE, ws + 639, 0, MOD_QPSK, 1, 0, 0);
    fork
      run_burst(ws + 10, 16'h0C01, 1, 2, wend_a);
      begin
        int idle_clocks;
        int acq_to_wait;
        int grace_entries;
        logic [3:0] previous;
        idle_clocks = 0;
        acq_to_wait = 0;
        grace_entries = 0;
        while (!acq_vld) @(negedge clk);
        previous = 4'(SEQ_ACQ);
        while (grace_entries < 2) begin
          @(negedge clk);
          if (u_dut.seq_state == 4'(SEQ_IDLE)) idle_clocks++;
          if (previous == 4'(SEQ_ACQ) && u_dut.seq_state == 4'(SEQ_WAIT)) acq_to_wait++;
          if (previous != 4'(SEQ_GRACE) && u_dut.seq_state == 4'(SEQ_GRACE)) grace_entries++;
          previous = u_dut.seq_state;
        end
        check_eq("clocks of STATUS.seq IDLE while a descriptor waits", idle_clocks, 0);
        check_eq("STATUS.seq from ACQ to WAIT", acq_to_wait, 1);
      end
    join
    wait_drained(8000);
    $display("INFO STATUS.seq checks done, %0d errors", errors);

    // SATURATION BEFORE THE TIMING REPORT
    saturated_before_report(16'h0D01, 5, 13, ST_SATURATED, 0);
    saturated_before_report(16'h0D02, -1, 7, ST_DONE, 0);
    saturated_before_report(16'h0D03, -9, -1, ST_DONE, 0);
    begin
      // five before the report and four after it, before the first window
      logic [31:0] t0;
      ws = sidx_now + 100;
      t0 = ws + 10 + 32'(16 * 10 + cur_cp);
      bursts[16'h0D04] = new_burst(MOD_QPSK, 1, 2);
      bursts[16'h0D04].status = ST_SATURATED;
      bursts[16'h0D04].sidx = t0 + 33;
      end_at_cut(16'h0D04, t0 + 33);
      maybe_push_record(16'h0D04);
      post(ws, 100, MOD_QPSK, 1, 2, 16'h0D04);
      fork
        run_burst(ws + 10, 16'h0D04, 1, 2, wend_a);
        begin
          sat_from = t0 + 8;
          sat_to = t0 + 13;
          wait_sample(t0 + 14);
          sat_from = t0 + 30;
          sat_to = t0 + 34;
        end
      join
      wait_record(16'h0D04, 8000);
      wait_drained(8000);
      sat_to = sat_from;
      check_eq("saturation across the report: symbols", bursts[16'h0D04].gos, 0);
    end
    // a late report counts back one symbol period only
    tim_delay = cur_n + cur_cp + 40;
    saturated_before_report(16'h0D05, 5, 13, ST_DONE, 0);
    saturated_before_report(16'h0D06, 45, 53, ST_SATURATED, 0);
    tim_delay = 20;
    $display("INFO saturation before the report checks done, %0d errors", errors);

    // ABORT WITH BOTH SLOTS BUSY
    // Burst A is in its data in one slot with its last request held back, burst A2 has
    // qualified in the other, and descriptor B waits for a slot with its window open. A firmware
    // abort ends A and A2. A2's record is complete at C + 16 and leaves its slot, so B is armed
    // five clocks after SAMPLE_CNT reaches C + 16, while A's record still waits.
    wr(REG_CTRL, 32'h8);
    begin
      logic [31:0] last_a;
      logic [31:0] cut;
      longint      settle_cycle;
      logic [31:0] arm_sample;
      bit          armed;
      ws = sidx_now + 100;
      last_a = burst_last_wend(ws + 10, 1, 6);
      bursts[16'h0E01] = new_burst(MOD_QPSK, 1, 6);
      bursts[16'h0E01].status = ST_ABORTED;
      bursts[16'h0E01].cause = CAUSE_FW_ABORT;
      post(ws, 100, MOD_QPSK, 1, 6, 16'h0E01);
      post(last_a - 50, 150, MOD_QPSK, 1, 2, 16'h0E02);
      post(last_a + 50, 300, MOD_QPSK, 1, 2, 16'h0E03);
      hold_tag = 16'h0E01;
      hold_go = 0;
      fork
        run_burst(ws + 10, 16'h0E01, 1, 6, wend_a);
        begin
          wait_sample(last_a + 1 + DET_LAG);
          @(negedge clk);
          trig = 1;
          trig_start = last_a + 1;
          @(negedge clk);
          trig = 0;
          wait_sample(last_a + 1 + DET_LAG + DET_Q);
          @(negedge clk);
          qual = 1;
          @(negedge clk);
          qual = 0;
          while (!(acq_vld && acq.tag == 16'h0E02)) @(negedge clk);
          repeat (40) @(negedge clk);
          check_eq("both slots busy before the abort", u_dut.slot_busy, 2'b11);
          check_eq("A2 in acquisition at the abort", u_dut.seq_state, 4'(SEQ_ACQ));
          wr(REG_CTRL, 32'h2);
          cut = apb_sample_cnt;
          bursts[16'h0E01].sidx = cut;
          bursts[16'h0E01].end_cycle = apb_cycle;
          end_at_cut(16'h0E01, cut);
          maybe_push_record(16'h0E01);
          settle_cycle = 0;
          armed = 0;
          while ($signed(model_sample_cnt - (cut + 32'd200)) < 0) begin
            if (settle_cycle == 0 && model_sample_cnt == cut + 32'd16) settle_cycle = cycle;
            if (det_arm) begin
              armed = 1;
              break;
            end
            @(negedge clk);
          end
          arm_sample = model_sample_cnt;
          check_eq("B armed after the abort", armed, 1);
          check_eq("B armed within 64 sample times of the abort",
                   64'($signed(arm_sample - cut) <= 64), 1);
          check_eq("B armed five clocks after SAMPLE_CNT reaches C + 16",
                   cycle - settle_cycle, 5);
          check_eq("A's record still waits when B is armed", bursts[16'h0E01].record_pushed, 0);
          $display("MEASURE ctl_abort_to_arm_samples %0d", arm_sample - cut);
          wait_sample(cut + 100);
          hold_go = 1;
          wait_record(16'h0E01, 8000);
          expect_record(16'h0E02, ST_ABORTED, CAUSE_FW_ABORT, cut, 0, MOD_QPSK, 1, 0, 0);
          expect_record(16'h0E03, ST_TIMEOUT, CAUSE_NONE, last_a + 349, 0, MOD_QPSK, 1, 0, 0);
        end
      join
      wait_drained(8000);
      check_eq("aborted burst A delivered its last symbol", bursts[16'h0E01].gos, 6);
      hold_tag = -1;
      hold_go = 0;
    end
    $display("INFO abort with both slots busy done, %0d errors", errors);

    // TIMING WITHDRAWAL
    // Before any data window: no LLR, TIMEOUT NO_TIMING at the window's last sample, a flush of
    // the slot, and the next head, taken at the timing point, received as if nothing happened.
    wr(REG_CTRL, 32'h8);
    begin
      logic [31:0] t0w;
      int          flushes;
      ws = sidx_now + 100;
      t0w = ws + 10 + 32'(16 * 10 + cur_cp);
      bursts[16'h0F01] = new_burst(MOD_QPSK, 2, 2);
      bursts[16'h0F01].win_last = ws + 99;
      bursts[16'h0F01].withdraw_at = 0;
      post(ws, 100, MOD_QPSK, 2, 2, 16'h0F01);
      post(t0w + 32'(cur_n + 40), 200, MOD_QAM16, 1, 2, 16'h0F02);
      fork
        run_burst(ws + 10, 16'h0F01, 2, 2, wend_a);
        begin
          while (!(acq_vld && acq.tag == 16'h0F01)) @(negedge clk);
          flushes = flush_count[acq.slot];
          while (!bursts[16'h0F01].withdrawn) @(negedge clk);
          check_eq("head stays in WAIT at the withdrawal", u_dut.seq_state, 4'(SEQ_WAIT));
          @(negedge clk);
          check_eq("head stays in WAIT after the withdrawal", u_dut.seq_state, 4'(SEQ_WAIT));
          wait_record(16'h0F01, 8000);
          expect_burst(16'h0F02, MOD_QAM16, 1, 2, burst_last_wend(t0w + 32'(cur_n + 50), 1, 2));
          run_burst(t0w + 32'(cur_n + 50), 16'h0F02, 1, 2, wend_b);
        end
      join
      wait_drained(8000);
      check_eq("withdrawal before data: symbols", bursts[16'h0F01].gos, 0);
      check_eq("withdrawal before data: one flush of the slot",
               flush_count[slot_of[16'h0F01]] - flushes, 1);
    end

    // after data window 1: symbols 0 and 1 delivered, requested after the withdrawal
    ws = sidx_now + 100;
    bursts[16'h0F03] = new_burst(MOD_QAM16, 1, 4);
    bursts[16'h0F03].win_last = ws + 99;
    bursts[16'h0F03].withdraw_at = 2;
    post(ws, 100, MOD_QAM16, 1, 4, 16'h0F03);
    run_burst(ws + 10, 16'h0F03, 1, 4, wend_a);
    wait_record(16'h0F03, 8000);
    wait_drained(8000);
    check_eq("withdrawal after data window 1: symbols", bursts[16'h0F03].gos, 2);

    // in the clock in which data window 2 reaches ctl, which is before the cut
    ws = sidx_now + 100;
    bursts[16'h0F04] = new_burst(MOD_QPSK, 1, 4);
    bursts[16'h0F04].win_last = ws + 99;
    bursts[16'h0F04].withdraw_at = 3;
    bursts[16'h0F04].withdraw_on_arrival = 1;
    post(ws, 100, MOD_QPSK, 1, 4, 16'h0F04);
    run_burst(ws + 10, 16'h0F04, 1, 4, wend_a);
    wait_record(16'h0F04, 8000);
    wait_drained(8000);
    check_eq("withdrawal with data window 2: symbols", bursts[16'h0F04].gos, 3);

    // in the clock of a firmware abort and of a flush: the CTRL outcome stands
    ws = sidx_now + 100;
    bursts[16'h0F05] = new_burst(MOD_QPSK, 2, 2);
    bursts[16'h0F05].win_last = ws + 99;
    bursts[16'h0F05].withdraw_at = 0;
    bursts[16'h0F05].withdraw_ctrl = 2;
    post(ws, 100, MOD_QPSK, 2, 2, 16'h0F05);
    run_burst(ws + 10, 16'h0F05, 2, 2, wend_a);
    wait_record(16'h0F05, 8000);
    wait_drained(8000);
    check_eq("withdrawal with an abort: status", bursts[16'h0F05].status, ST_ABORTED);

    ws = sidx_now + 100;
    bursts[16'h0F06] = new_burst(MOD_QPSK, 2, 2);
    bursts[16'h0F06].win_last = ws + 99;
    bursts[16'h0F06].withdraw_at = 0;
    bursts[16'h0F06].withdraw_ctrl = 4;
    post(ws, 100, MOD_QPSK, 2, 2, 16'h0F06);
    run_burst(ws + 10, 16'h0F06, 2, 2, wend_a);
    wait_record(16'h0F06, 8000);
    wait_drained(8000);
    check_eq("withdrawal with a flush: status", bursts[16'h0F06].status, ST_ABORTED);

    // in the clock in which the next burst qualifies in the other slot: TIMEOUT, not TRUNCATED,
    // and the next burst is received
    begin
      logic [31:0] t0w;
      ws = sidx_now + 100;
      t0w = ws + 10 + 32'(16 * 10 + cur_cp);
      bursts[16'h0F07] = new_burst(MOD_QPSK, 2, 2);
      bursts[16'h0F07].win_last = ws + 99;
      post(ws, 100, MOD_QPSK, 2, 2, 16'h0F07);
      post(t0w + 30, 200, MOD_QPSK, 1, 2, 16'h0F08);
      fork
        run_burst(ws + 10, 16'h0F07, 2, 2, wend_a);
        begin
          while (!(acq_vld && acq.tag == 16'h0F07)) @(negedge clk);
          withdraw_at_qual = 16'h0F07;
          run_burst(t0w + 40, 16'h0F08, 1, 2, wend_b);
        end
        begin
          while (!bursts[16'h0F07].record_pushed) @(negedge clk);
          expect_burst(16'h0F08, MOD_QPSK, 1, 2, burst_last_wend(t0w + 40, 1, 2));
        end
      join
      wait_drained(8000);
      check_eq("withdrawal at a qualification: status", bursts[16'h0F07].status, ST_TIMEOUT);
      check_eq("withdrawal at a qualification: other slot", slot_of[16'h0F08] != slot_of[16'h0F07],
               1);
    end

    // in the clock in which the stream accepts the other slot's record
    begin
      logic [31:0] last_p;
      ws = sidx_now + 100;
      last_p = burst_last_wend(ws + 10, 1, 2);
      bursts[16'h0F0A] = new_burst(MOD_QPSK, 2, 2);
      bursts[16'h0F0A].win_last = last_p + 99;
      post(ws, 100, MOD_QPSK, 1, 2, 16'h0F09);
      post(last_p - 50, 150, MOD_QPSK, 2, 2, 16'h0F0A);
      expect_burst(16'h0F09, MOD_QPSK, 1, 2, last_p);
      stall_pct = 100;
      fork
        run_burst(ws + 10, 16'h0F09, 1, 2, wend_a);
        run_burst(last_p + 1, 16'h0F0A, 2, 2, wend_b);
        begin
          while (!(acq_vld && acq.tag == 16'h0F0A)) @(negedge clk);
          repeat (2) @(negedge clk);
          do begin
            @(negedge clk);
            #1;
          end while (!(tim_vld && tim_slot == SLOT_W'(slot_of[16'h0F0A])));
          stall_pct = 0;
          do begin
            @(negedge clk);
            #1;
          end while (!(tvalid && tready && tuser && tlast));
          withdraw(16'h0F0A);
        end
      join
      wait_record(16'h0F0A, 8000);
      wait_drained(8000);
      check_eq("withdrawal at the other record: symbols", bursts[16'h0F0A].gos, 0);
    end
    // after a firmware abort, before the flush: the ABORTED record and its cut stand, and the
    // withdrawal still counts in CNT_REJECT
    ws = sidx_now + 100;
    bursts[16'h0F0B] = new_burst(MOD_QPSK, 1, 3);
    bursts[16'h0F0B].win_last = ws + 99;
    bursts[16'h0F0B].abort_at = 0;
    bursts[16'h0F0B].status = ST_ABORTED;
    bursts[16'h0F0B].cause = CAUSE_FW_ABORT;
    post(ws, 100, MOD_QPSK, 1, 3, 16'h0F0B);
    fork
      run_burst(ws + 10, 16'h0F0B, 1, 3, wend_a);
      begin
        while (!bursts[16'h0F0B].trunc_seen) @(negedge clk);
        repeat (8) @(negedge clk);
        check_eq("no flush before the late withdrawal", flush_seen[slot_of[16'h0F0B]], 0);
        withdraw(16'h0F0B);
      end
    join
    wait_record(16'h0F0B, 8000);
    wait_drained(8000);
    check_eq("withdrawal after an abort: status", bursts[16'h0F0B].status, ST_ABORTED);
    check_eq("withdrawal after an abort: symbols", bursts[16'h0F0B].gos, 1);
    rd_check(REG_CNT_REJECT, 8);
    rd_check(REG_CNT_TIMEOUT, 5);
    rd_check(REG_CNT_ABORT, 3);
    $display("INFO timing withdrawal checks done, %0d errors", errors);

    // RESET IN MID-TRAFFIC
    ws = sidx_now + 100;
    post(ws, 100, MOD_QAM16, 1, 4, 16'h0601);
    expect_burst(16'h0601, MOD_QAM16, 1, 4, burst_last_wend(ws + 10, 1, 4));
    stall_pct = 50;
    fork
      run_burst(ws + 10, 16'h0601, 1, 4, wend_a);
    join_none
    while (!(tvalid && !tuser)) @(negedge clk);
    repeat (7) @(negedge clk);
    rst_n = 0;
    epoch++;
    clear_expected();
    win_q.delete();
    req_q.delete();
    bnoise_q.delete();
    repeat (2) @(negedge clk);
    check_eq("pready low in reset", pready, 0);
    check_eq("tvalid low in reset", tvalid, 0);
    check_eq("irq low in reset", irq, 0);
    disable fork;
    trig = 0;
    qual = 0;
    tim_vld = 0;
    // setup phase in the last reset clock, access phase in the first clock after it, on a
    // tone that both banks held as data before the reset
    psel = 1;
    penable = 0;
    pwrite = 0;
    paddr = REG_TMAP0 + 12'd20;
    tm_addr = TONE_W'(5);
    @(negedge clk);
    rst_n   = 1;
    penable = 1;
    #1;
    check_eq("pready in first clock after reset", pready, 1);
    check_eq("tmap in first clock after reset", prdata, 0);
    check_eq("pslverr in first clock after reset", pslverr, 0);
    check_eq("est tone map after reset", est_tm, 0);
    @(negedge clk);
    psel = 0;
    penable = 0;
    rd_check(REG_QSTAT, 32'h20);
    rd_check(REG_ID, {ID_MAGIC, ID_VERSION, 4'(FFT_LOG2_MAX), 1'b0, 3'(NUM_CHAINS)});
    rd_check(REG_STATUS, 0);
    rd_check(REG_CFG0, CFG0_RESET);
    repeat (200) @(negedge clk);
    check_eq("no beat after reset", tvalid, 0);
    bank_model = 0;
    stall_pct  = 0;
    // the block works again after reset
    commit_and_swap(6, 16, 0, "after reset");
    ws = sidx_now + 100;
    post(ws, 100, MOD_QPSK, 1, 2, 16'h0701);
    expect_burst(16'h0701, MOD_QPSK, 1, 2, burst_last_wend(ws + 10, 1, 2));
    run_burst(ws + 10, 16'h0701, 1, 2, wend_a);
    wait_drained(4000);
    $display("INFO reset checks done, %0d errors", errors);

    $display("MEASURE ctl_checks %0d", checks);
    $display("MEASURE ctl_records %0d", records_seen);
    if (errors == 0) $display("RESULT PASS tb_ctl (%0d checks)", checks);
    $finish;
  end

  // TIME LIMIT
  initial begin
    #(64'd40_000_000);
    $display("RESULT FAIL tb_ctl time limit");
    $finish;
  end

endmodule
