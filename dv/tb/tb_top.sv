module tb_top #(
  parameter int NUM_CHAINS   = 4,
  parameter int FFT_LOG2_MAX = 9
);

  logic   clk;
  logic   rst_n;
  longint cycle;
  longint max_cycles;
  logic   irq;

  // CLOCK, 80 MHz
  // The design has no timescale, so the delay is in the simulator's default unit of 1 ps.
  initial clk = 1'b0;
  always #6250 clk = ~clk;

  fgr_apb_if  apb (.clk(clk));
  fgr_adc_if  adc (.clk(clk));
  fgr_axis_if axis (.clk(clk));
  fgr_sys_if  sys (.clk(clk));

  assign rst_n     = sys.rst_n;
  assign sys.irq   = irq;
  assign sys.cycle = cycle;

  logic [NUM_CHAINS-1:0]                    adc_stb;
  logic [NUM_CHAINS-1:0][fgr_pkg::ADC_W-1:0] adc_i;
  logic [NUM_CHAINS-1:0][fgr_pkg::ADC_W-1:0] adc_q;
  logic [NUM_CHAINS-1:0][fgr_pkg::AGC_W-1:0] agc_gain;

  always_comb begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      adc_stb[c]  = adc.stb[c];
      adc_i[c]    = adc.adc_i[c];
      adc_q[c]    = adc.adc_q[c];
      agc_gain[c] = adc.agc_gain[c];
    end
  end

  fgr_top #(
    .NUM_CHAINS   (NUM_CHAINS),
    .FFT_LOG2_MAX (FFT_LOG2_MAX)
  ) u_dut (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_psel     (apb.psel),
    .i_penable  (apb.penable),
    .i_pwrite   (apb.pwrite),
    .i_paddr    (apb.paddr),
    .i_pwdata   (apb.pwdata),
    .i_pstrb    (apb.pstrb),
    .i_pprot    (apb.pprot),
    .o_pready   (apb.pready),
    .o_prdata   (apb.prdata),
    .o_pslverr  (apb.pslverr),
    .i_adc_stb  (adc_stb),
    .i_adc_i    (adc_i),
    .i_adc_q    (adc_q),
    .i_agc_gain (agc_gain),
    .o_agc_hold (adc.agc_hold),
    .o_tvalid   (axis.tvalid),
    .i_tready   (axis.tready),
    .o_tdata    (axis.tdata),
    .o_tuser    (axis.tuser),
    .o_tlast    (axis.tlast),
    .o_irq      (irq)
  );

  // WATCHDOG
  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
  end

  // The clock counter is testbench state with no reset, so it starts from its declaration.
  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("RESULT FAIL watchdog: test still running after %0d clocks", cycle);
      $finish;
    end
  end

  // RESET CHECKS
  // No port may accept a transfer while the block is in reset, and the outputs are quiet.
  // Each kind of violation is reported once, and the test goes on.
  bit reported_reset;
  bit reported_x;

  always @(posedge clk) begin
    if (rst_n === 1'b0 && cycle > 0 && !reported_reset) begin
      if (axis.tvalid !== 1'b0 || apb.pready !== 1'b0 || irq !== 1'b0 || adc.agc_hold !== 1'b0) begin
        $display("RESULT FAIL reset: TVALID %b PREADY %b IRQ %b AGC hold %b in reset at clock %0d",
                 axis.tvalid, apb.pready, irq, adc.agc_hold, cycle);
        reported_reset <= 1'b1;
      end
    end
    if (rst_n === 1'b1 && !reported_x && $isunknown({axis.tvalid, apb.pready, irq, adc.agc_hold})) begin
      $display("RESULT FAIL x: control output unknown at clock %0d", cycle);
      reported_x <= 1'b1;
    end
  end

  // EVENT TRACE
  // With +trace_events the inter-unit events of the top level are printed with the
  // latest sample time, so that a failure can be placed against the model's log.
  bit                      trace;
  logic [31:0]             last_sidx;
  initial trace = $test$plusargs("trace_events");

  always @(posedge clk) begin
    if (u_dut.fe_vld) last_sidx <= u_dut.fe_cs.sidx;
    if (trace && rst_n) begin
      if (u_dut.trig) $display("trace %0d: trig start %0d", last_sidx, u_dut.trig_start);
      if (u_dut.qual) $display("trace %0d: qual r16 %0d %0d", last_sidx, $signed(u_dut.r16.re),
                               $signed(u_dut.r16.im));
      if (u_dut.rej) $display("trace %0d: rej", last_sidx);
      if (u_dut.nco_load) $display("trace %0d: nco load slot %0d", last_sidx, u_dut.nco_load_slot);
      if (u_dut.acq_vld) $display("trace %0d: acq start %0d", last_sidx, u_dut.acq_start);
      if (u_dut.tim_vld) $display("trace %0d: timing %0d slot %0d", last_sidx, u_dut.tim, u_dut.tim_slot);
      if (u_dut.tim_fail) $display("trace %0d: timing failed", last_sidx);
      if (u_dut.win_vld) $display("trace %0d: window wend %0d train %0d idx %0d lead %h base %0d",
                                  last_sidx, u_dut.win.wend, u_dut.win.tag.train, u_dut.win.tag.idx,
                                  u_dut.win.lead, u_dut.win.base);
      if (u_dut.cfo_vld) $display("trace %0d: cfo %0d", last_sidx, u_dut.cfo_inc);
      if (u_dut.cpc_vld) $display("trace %0d: cpc idx %0d", last_sidx, u_dut.cpc_idx);
      if (u_dut.tph_vld) $display("trace %0d: tph idx %0d phase %0d clock %0d", last_sidx,
                                  u_dut.tph_idx, $signed(u_dut.tph), cycle);
      if (u_dut.tone_vld && u_dut.tone.tag.train && (tone_count == 0 || u_dut.tone.last))
        $display("trace %0d: train tone idx %0d chain %0d tone %0d count %0d exp %h clock %0d",
                 last_sidx, u_dut.tone.tag.idx, u_dut.tone.chain, u_dut.tone.tone, tone_count,
                 u_dut.tone.tag.exp, cycle);
      if (u_dut.tone_vld && u_dut.tone.tag.train && trace_tones)
        $display("trace %0d: tone idx %0d chain %0d tone %0d y %0d %0d", last_sidx,
                 u_dut.tone.tag.idx, u_dut.tone.chain, u_dut.tone.tone, tone_re, tone_im);
    end
  end

  // Position of the current tone within its chain's training symbol
  int                         tone_count;
  bit                         trace_tones;
  logic signed [15:0]         tone_re;
  logic signed [15:0]         tone_im;
  assign tone_re = u_dut.tone.y.re;
  assign tone_im = u_dut.tone.y.im;
  initial trace_tones = $test$plusargs("trace_tones");

  always @(posedge clk) begin
    if (!rst_n) tone_count <= 0;
    else if (u_dut.tone_vld) tone_count <= u_dut.tone.last ? 0 : tone_count + 1;
  end

  // TEST
  initial begin
    fgr_env env;
    sys.rst_n = 1'b0;
    env = new(sys, apb, adc, axis, NUM_CHAINS, FFT_LOG2_MAX);
    env.run();
    $finish;
  end

endmodule
