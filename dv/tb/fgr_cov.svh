class fgr_cov;
  localparam real EDGE_HZ = 620.0e3;
  localparam real FADE_DB = 30.0;

  // SCENARIO
  covergroup burst_cg with function sample(int fft_log2, int cp_class, int mod, int chains,
                                           int chain_mask, int n_train, int cfo_band, int snr_band,
                                           int step_place, bit present);
    fft_size: coverpoint fft_log2 {
      bins n64  = {6};
      bins n128 = {7};
      bins n256 = {8};
      bins n512 = {9};
    }
    prefix: coverpoint cp_class {
      bins minimum = {0};
      bins between = {1};
      bins quarter = {2};
    }
    modulation: coverpoint mod {
      bins bpsk   = {0};
      bins qpsk   = {1};
      bins qam16  = {2};
      bins qam64  = {3};
      bins qam256 = {4};
    }
    chain_count: coverpoint chains {
      bins one   = {1};
      bins two   = {2};
      bins three = {3};
      bins four  = {4};
    }
    mask: coverpoint chain_mask {
      bins value[] = {[1:15]};  // value[i] is mask i + 1
    }
    training: coverpoint n_train {
      bins one   = {1};
      bins two   = {2};
      bins three = {3};
      bins four  = {4};
    }
    cfo: coverpoint cfo_band {
      bins minus_edge = {-4};
      bins minus_high = {-3};
      bins minus_mid  = {-2};
      bins minus_low  = {-1};
      bins zero       = {0};
      bins plus_low   = {1};
      bins plus_mid   = {2};
      bins plus_high  = {3};
      bins plus_edge  = {4};
    }
    snr: coverpoint snr_band {
      bins under_10 = {0};
      bins from_10  = {1};
      bins from_15  = {2};
      bins from_25  = {3};
      bins from_35  = {4};
      bins over_45  = {5};
    }
    gain_step: coverpoint step_place {
      bins none     = {0};
      bins preamble = {1};
      bins training = {2};
      bins data     = {3};
    }
    sent: coverpoint present {
      bins absent = {0};
      bins sent   = {1};
    }
    size_x_modulation: cross fft_size, modulation;
    size_x_prefix: cross fft_size, prefix;
    chains_x_modulation: cross chain_count, modulation;
  endgroup

  // RECORDS
  // Status and cause are one point with the legal pairs only, because a plain cross
  // would list pairs that the interface never sends.
  covergroup record_cg with function sample(int outcome);
    outcome_point: coverpoint outcome {
      bins done           = {(0 << 4) | 0};
      bins timeout        = {(1 << 4) | 0};
      bins timeout_timing = {(1 << 4) | 10};
      bins trunc_preamble = {(2 << 4) | 8};
      bins trunc_lost     = {(2 << 4) | 9};
      bins saturated      = {(3 << 4) | 0};
      bins fw_abort       = {(4 << 4) | 1};
      bins flush          = {(4 << 4) | 2};
      bins watchdog       = {(4 << 4) | 3};
      bins overflow       = {(4 << 4) | 4};
      bins adc_overrun    = {(4 << 4) | 5};
      bins buffer_overrun = {(4 << 4) | 6};
      bins gain_step      = {(4 << 4) | 7};
    }
  endgroup

  // OUTPUT STREAM
  covergroup stream_cg with function sample(int kind, int stall_band);
    backpressure: coverpoint kind {
      bins none        = {0};
      bins random      = {1};
      bins alternating = {2};
      bins held        = {3};
    }
    stall: coverpoint stall_band {
      bins none      = {0};
      bins short_run = {1};
      bins long_run  = {2};
      bins buffer    = {3};
    }
  endgroup

  // CORNER CASES
  covergroup corner_cg with function sample(bit cfo_plus, bit cfo_minus, bit training_step,
                                            bit mirror_pilot, bit mirror_null, bit faded_pair,
                                            bit preamble_in_last);
    cfo_plus_625k: coverpoint cfo_plus {
      bins hit = {1};
    }
    cfo_minus_625k: coverpoint cfo_minus {
      bins hit = {1};
    }
    gain_step_in_training: coverpoint training_step {
      bins hit = {1};
    }
    data_mirror_pilot: coverpoint mirror_pilot {
      bins hit = {1};
    }
    data_mirror_null: coverpoint mirror_null {
      bins hit = {1};
    }
    all_chains_faded: coverpoint faded_pair {
      bins hit = {1};
    }
    preamble_in_last_symbol: coverpoint preamble_in_last {
      bins hit = {1};
    }
  endgroup

  function new();
    burst_cg  = new;
    record_cg = new;
    stream_cg = new;
    corner_cg = new;
  endfunction

  // BANDS
  function int cp_class(fgr_tb_cfg cfg);
    if (cfg.cp <= 8) return 0;
    if (4 * cfg.cp >= cfg.n()) return 2;
    return 1;
  endfunction

  function int cfo_band(real hz);
    real size;
    int  band;
    size = hz < 0.0 ? -hz : hz;
    band = size < 1.0e3 ? 0 : size <= 50.0e3 ? 1 : size <= 200.0e3 ? 2 : size < EDGE_HZ ? 3 : 4;
    return hz < 0.0 ? -band : band;
  endfunction

  function int snr_band(real db);
    if (db < 10.0) return 0;
    if (db < 15.0) return 1;
    if (db < 25.0) return 2;
    if (db < 35.0) return 3;
    if (db < 45.0) return 4;
    return 5;
  endfunction

  // Place of the first AGC change on an enabled chain within the burst: 0 none,
  // 1 short training, 2 long training, 3 data.
  function int step_place(fgr_burst b, fgr_scene scene);
    int ltf_from, data_from, stop;
    ltf_from  = b.start + 16 * b.cfg.stf_reps;
    data_from = ltf_from + b.n_train * b.sym_len();
    stop      = b.start + (b.cut < 0 ? b.length() : b.cut);
    if (stop > scene.length) stop = scene.length;
    for (int n = b.start + 1; n < stop; n++)
      for (int c = 0; c < 4; c++) begin
        if (!b.cfg.chain_mask[c] || scene.agc[c][n] == scene.agc[c][n-1]) continue;
        return n < ltf_from ? 1 : n < data_from ? 2 : 3;
      end
    return 0;
  endfunction

  // Depth of the deepest tone pair, taken over the enabled chains' strongest tone.
  function real deepest_pair(fgr_burst b, int num_chains);
    real deepest;
    deepest = 0.0;
    for (int k = 1; k < b.cfg.n() / 2; k++) begin
      real depth;
      bit  used;
      depth = 1.0e9;
      used  = b.cfg.kind[k] != fgr_pkg::TONE_NULL || b.cfg.kind[b.cfg.n() - k] != fgr_pkg::TONE_NULL;
      if (!used) continue;
      for (int c = 0; c < num_chains; c++) begin
        real strongest, chain_depth;
        if (!b.cfg.chain_mask[c]) continue;
        strongest = b.tone_power(c, k);
        if (b.tone_power(c, b.cfg.n() - k) > strongest) strongest = b.tone_power(c, b.cfg.n() - k);
        chain_depth = -fgr_math::db10(strongest + 1.0e-30) + (k == b.fade_tone ? b.fade_db : 0.0);
        if (chain_depth < depth) depth = chain_depth;
      end
      if (depth > deepest) deepest = depth;
    end
    return deepest;
  endfunction

  function void mirrors(fgr_tb_cfg cfg, output bit pilot_mirror, output bit null_mirror);
    pilot_mirror = 0;
    null_mirror  = 0;
    for (int k = 1; k < cfg.n(); k++) begin
      if (k == cfg.n() / 2 || cfg.kind[k] != fgr_pkg::TONE_DATA) continue;
      if (cfg.kind[cfg.n() - k] == fgr_pkg::TONE_PILOT) pilot_mirror = 1;
      if (cfg.kind[cfg.n() - k] == fgr_pkg::TONE_NULL) null_mirror = 1;
    end
  endfunction

  // SAMPLING
  // Once per scenario, after the scene is converted and before it is played.
  function void sample_scenario(fgr_tb_cfg cfg, fgr_burst desc[$], fgr_scene scene,
                                int num_chains);
    bit pilot_mirror, null_mirror;
    mirrors(cfg, pilot_mirror, null_mirror);
    foreach (desc[i]) begin
      fgr_burst b;
      int       place;
      bit       cut_by_next;
      b     = desc[i];
      place = b.present ? step_place(b, scene) : 0;
      burst_cg.sample(b.cfg.fft_log2, cp_class(b.cfg), int'(b.mod), $countones(4'(b.cfg.chain_mask)),
                      b.cfg.chain_mask, b.n_train, cfo_band(b.cfo_hz), snr_band(b.snr_db), place,
                      b.present);

      // The next preamble starts inside the sent part of the last data symbol.
      cut_by_next = 0;
      if (b.present && b.cut >= 0)
        foreach (desc[j])
          if (j != i && desc[j].present && desc[j].start >= b.start + b.data_prefix(b.n_sym - 1) &&
              desc[j].start < b.start + b.length())
            cut_by_next = 1;

      if (!b.present) continue;
      corner_cg.sample(b.cfo_hz >= EDGE_HZ, b.cfo_hz <= -EDGE_HZ, place == 2, pilot_mirror,
                       null_mirror, deepest_pair(b, num_chains) >= FADE_DB, cut_by_next);
    end
  endfunction

  function void sample_records(fgr_record got[$]);
    foreach (got[i]) record_cg.sample((int'(got[i].status) << 4) | int'(got[i].cause));
  endfunction

  function void sample_stream(fgr_axis_sink sink);
    int kind, band;
    kind = sink.toggle ? 2 : sink.ready_prob < 1.0 ? 1 : sink.stall_max > 16 ? 3 : 0;
    band = sink.stall_max == 0 ? 0 : sink.stall_max <= 16 ? 1 : sink.stall_max < 1024 ? 2 : 3;
    stream_cg.sample(kind, band);
  endfunction
endclass
