`include "dv/tb/model_be/fgr_be_util.svh"
`include "dv/tb/model_be/fgr_be_fft.svh"

module tb_fft_dump;

  initial begin : main
    fgr_be_fft fft;
    int        xre[512];
    int        xim[512];
    int        yre[512];
    int        yim[512];
    int        exponent;
    int        fd;
    int        seed;
    string     path;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("out=%s", path)) path = "fft_dump.txt";
    void'($urandom(seed));
    fft = new(9);
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "cannot open %s", path);

    // FULL-SCALE AND SCALED WINDOWS OF EVERY SIZE
    for (int m = 6; m <= 9; m++) begin
      for (int trial = 0; trial < 15; trial++) begin
        automatic int n = 1 << m;
        automatic real freq = real'($urandom % 100000) / 100000.0;
        int  amplitude;
        int  lead;
        case (trial % 5)
          0, 4: amplitude = 32767;
          1: amplitude = 32767 >> ($urandom % 8);
          2: amplitude = 8000;
          default: amplitude = 1 + $urandom % 2000;
        endcase
        for (int i = 0; i < n; i++) begin
          if (trial % 5 == 4) begin
            // full-scale complex tone at a random frequency
            xre[i] = $rtoi($floor(32767.0 * $cos(2.0 * 3.14159265358979 * freq * i) + 0.5));
            xim[i] = $rtoi($floor(32767.0 * $sin(2.0 * 3.14159265358979 * freq * i) + 0.5));
          end else if (trial % 5 == 2) begin
            // OFDM-like Gaussian samples, clipped at full scale
            xre[i] = int'(fgr_be_util::sat(longint'($rtoi(amplitude * fgr_be_util::gauss())), 16));
            xim[i] = int'(fgr_be_util::sat(longint'($rtoi(amplitude * fgr_be_util::gauss())), 16));
          end else begin
            xre[i] = int'($urandom % (2 * amplitude + 1)) - amplitude;
            xim[i] = int'($urandom % (2 * amplitude + 1)) - amplitude;
          end
        end
        lead = 15;
        for (int i = 0; i < n; i++) begin
          if (fgr_be_util::lead16(xre[i]) < lead) lead = fgr_be_util::lead16(xre[i]);
          if (fgr_be_util::lead16(xim[i]) < lead) lead = fgr_be_util::lead16(xim[i]);
        end
        fft.transform(m, lead, xre, xim, yre, yim, exponent);
        $fdisplay(fd, "win %0d %0d %0d %0d %0d", m, lead, exponent, trial % 5, fft.sat_events);
        for (int i = 0; i < n; i++) $fdisplay(fd, "x %0d %0d", xre[i], xim[i]);
        for (int k = 0; k < n; k++) $fdisplay(fd, "y %0d %0d", yre[k], yim[k]);
      end
    end
    $fclose(fd);
    $display("RESULT PASS dumped");
    $finish;
  end

endmodule
