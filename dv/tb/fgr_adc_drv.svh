class fgr_adc_drv;
  virtual fgr_adc_if vif;
  fgr_scene          scene;
  longint            phase[4];        // clock of the strobe inside each sample period
  longint            next_sample;     // next scene sample to send
  bit                stop_req;

  function new(virtual fgr_adc_if vif_in);
    vif = vif_in;
    for (int c = 0; c < 4; c++) phase[c] = 0;
    next_sample = 0;
    stop_req    = 0;
  endfunction

  task idle();
    vif.stb      <= '0;
    vif.adc_i    <= '0;
    vif.adc_q    <= '0;
    for (int c = 0; c < 4; c++) vif.agc_gain[c] <= 7'd64;
  endtask

  // Sends samples from next_sample on until the scene ends or stop() is called. Chain c
  // strobes sample n at clock 4n + phase[c]; its AGC gain for sample n changes two clocks
  // before that strobe, so a gain step falls cleanly between two issued sample times.
  task play();
    longint clock, first;
    stop_req = 0;
    first    = longint'(next_sample) * 4;
    clock    = first;
    while (!stop_req) begin
      logic [3:0] stb;
      bit         more;
      stb  = '0;
      more = 0;
      for (int c = 0; c < 4; c++) begin
        longint n, g;
        n = (clock - phase[c]) / 4;
        if (clock >= phase[c] && (clock - phase[c]) % 4 == 0 && n < longint'(scene.length)) begin
          stb[c]       = 1'b1;
          vif.adc_i[c] <= 12'(scene.adc_i[c][n]);
          vif.adc_q[c] <= 12'(scene.adc_q[c][n]);
        end
        g = (clock - phase[c] + 2) / 4;
        if (clock - phase[c] + 2 >= 0 && (clock - phase[c] + 2) % 4 == 0 && g < longint'(scene.length) &&
            g >= next_sample)
          vif.agc_gain[c] <= 7'(scene.agc[c][g]);
        if (n < longint'(scene.length)) more = 1;
      end
      vif.stb <= stb;
      if (!more) break;
      @(posedge vif.clk);
      clock++;
      next_sample = clock / 4;
    end
    vif.stb <= '0;
  endtask

  function void stop();
    stop_req = 1;
  endfunction
endclass
