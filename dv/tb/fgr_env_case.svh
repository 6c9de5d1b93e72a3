  // CASE FILES
  // A test named case_NAME plays dv/tests/cases/NAME.case with the standard flow and the
  // model's prediction. The folder is searched upwards from the run directory, because
  // make runs each test some levels below the repository.
  function string case_path(string name);
    string path;
    string root;
    int    handle;
    path = {"dv/tests/cases/", name, ".case"};
    if ($value$plusargs("root=%s", root)) return {root, "/", path};
    for (int level = 0; level < 8; level++) begin
      handle = $fopen(path, "r");
      if (handle != 0) begin
        $fclose(handle);
        return path;
      end
      path = {"../", path};
    end
    return "";
  endfunction

  function int case_words(string line, output string words[$]);
    string word;
    words.delete();
    word = "";
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == "#") break;
      if (line[i] == " " || line[i] == "\t" || line[i] == "\n" || line[i] == "\r") begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(line[i])};
      end
    end
    if (word.len() > 0) words.push_back(word);
    return words.size();
  endfunction

  function fgr_pkg::fgr_mod_e case_mod(string name);
    case (name)
      "bpsk":   return fgr_pkg::MOD_BPSK;
      "qpsk":   return fgr_pkg::MOD_QPSK;
      "qam16":  return fgr_pkg::MOD_QAM16;
      "qam64":  return fgr_pkg::MOD_QAM64;
      "qam256": return fgr_pkg::MOD_QAM256;
      default: begin
        fail({"unknown modulation ", name});
        return fgr_pkg::MOD_QPSK;
      end
    endcase
  endfunction

  // One burst line: burst MOD N_SYM key=value ...
  function void case_burst(string words[$], ref int start, ref int gap);
    fgr_burst b;
    b = new_burst(cfg, case_mod(words[1]), words[2].atoi(), start);
    for (int i = 3; i < words.size(); i++) begin
      string key, value;
      int    split;
      split = -1;
      for (int j = 0; j < words[i].len(); j++) if (words[i][j] == "=") split = j;
      if (split < 0) begin
        fail({"burst option without a value: ", words[i]});
        continue;
      end
      key   = words[i].substr(0, split - 1);
      value = words[i].substr(split + 1, words[i].len() - 1);
      case (key)
        "n_train":  b.n_train = value.atoi();
        "cfo_hz":   b.cfo_hz = value.atoreal();
        "snr_db":   b.snr_db = value.atoreal();
        "rms":      b.rms = value.atoreal();
        "channel":  if (value == "rayleigh") b.rayleigh(rng);
        "fade_tone": b.fade_tone = value.atoi();
        "fade_db":  b.fade_db = value.atoreal();
        "gap":      gap = value.atoi();
        default:    fail({"unknown burst option ", key});
      endcase
    end
    desc.push_back(b);
    start += b.length() + gap;
  endfunction

  task test_case(string name);
    string path, line, words[$];
    int    handle, start, gap;
    bit    imbalanced;
    path = case_path(name);
    if (path == "") begin
      fail({"no case file dv/tests/cases/", name, ".case"});
      return;
    end

    // READ
    cfg        = new_cfg(6, 16, all_chains());
    start      = 3000;
    gap        = 800;
    imbalanced = 0;
    handle     = $fopen(path, "r");
    while ($fgets(line, handle) > 0) begin
      if (case_words(line, words) == 0) continue;
      case (words[0])
        "seed":       rng = new(longint'(words[1].atoi()) * 1000 + longint'(seed));
        "fft_log2": begin
          cfg.fft_log2 = words[1].atoi();
          cfg.default_map(rng);
        end
        "cp":         cfg.cp = words[1].atoi();
        "chain_mask": cfg.chain_mask = words[1].atoi() & all_chains();
        "backoff":    cfg.backoff = words[1].atoi();
        "map": begin
          if (words[1] == "full") cfg.full_map(rng);
          else if (words[1] == "random") cfg.random_map(rng);
          else cfg.default_map(rng);
        end
        "tone": begin
          if (words[2] == "data") cfg.kind[words[1].atoi()] = fgr_pkg::TONE_DATA;
          else if (words[2] == "pilot") cfg.kind[words[1].atoi()] = fgr_pkg::TONE_PILOT;
          else cfg.kind[words[1].atoi()] = fgr_pkg::TONE_NULL;
        end
        "imbalance":  imbalanced = 1;
        "ready":      sink.ready_prob = words[1].atoreal();
        "burst":      case_burst(words, start, gap);
        default:      fail({"unknown case line ", words[0]});
      endcase
    end
    $fclose(handle);
    if (desc.size() == 0) begin
      fail({"case ", name, " has no burst"});
      return;
    end

    // RUN
    $display("case %s: N %0d cp %0d mask %0h, %0d bursts", name, cfg.n(), cfg.cp, cfg.chain_mask,
             desc.size());
    build_scene(start + 1000);
    if (imbalanced) draw_imbalance();
    scene.convert(rng);
    show_scene();
    run_scenario();
    foreach (desc[i]) require(i, fgr_pkg::ST_DONE, fgr_pkg::CAUSE_NONE);
  endtask
