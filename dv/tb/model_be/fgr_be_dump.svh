`ifndef FGR_BE_DUMP_SVH
`define FGR_BE_DUMP_SVH

class fgr_be_dump;

  int fd;

  function new(string path);
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "cannot open burst dump %s", path);
  endfunction

  // NUMEROLOGY, PLAN AND TONE MAP
  function void header(fgr_pkg::fgr_cfg_t cfg, fgr_pkg::fgr_tmap_t tmap[512],
                       fgr_pkg::fgr_plan_t plan, longint start);
    int n = 1 << cfg.fft_log2;
    $fdisplay(fd, "fft_log2 %0d", cfg.fft_log2);
    $fdisplay(fd, "cp %0d", cfg.cp);
    $fdisplay(fd, "chain_mask %0d", cfg.chain_mask);
    $fdisplay(fd, "stf_reps %0d", cfg.stf_reps);
    $fdisplay(fd, "backoff %0d", cfg.backoff);
    $fdisplay(fd, "mod %0d", plan.mod);
    $fdisplay(fd, "n_train %0d", plan.n_train);
    $fdisplay(fd, "n_sym %0d", plan.n_sym);
    $fdisplay(fd, "start %0d", start);
    for (int k = 0; k < n; k++)
      $fdisplay(fd, "tmap %0d %0d %0d %0d", k, tmap[k].kind, tmap[k].pilot, tmap[k].ltf);
  endfunction

  // TRUE VALUES FOR THE IDEAL RECEIVER
  function void truth_scalar(string name, real value);
    $fdisplay(fd, "%s %.9g", name, value);
  endfunction

  function void truth_chain(string name, int chain, real re, real im);
    $fdisplay(fd, "%s %0d %.9g %.9g", name, chain, re, im);
  endfunction

  function void tap(int chain, int lag, real re, real im);
    $fdisplay(fd, "tap %0d %0d %.9g %.9g", chain, lag, re, im);
  endfunction

  function void noise_var(int chain, real value);
    $fdisplay(fd, "noise_var %0d %.9g", chain, value);
  endfunction

  // SAMPLES AND TRANSMITTED POINTS
  function void rx(longint sample, int chain, int i, int q);
    $fdisplay(fd, "rx %0d %0d %0d %0d", sample, chain, i, q);
  endfunction

  function void tx(int symbol, int tone, real re, real im);
    $fdisplay(fd, "tx %0d %0d %.9g %.9g", symbol, tone, re, im);
  endfunction

  function void close();
    $fclose(fd);
  endfunction

endclass

`endif
