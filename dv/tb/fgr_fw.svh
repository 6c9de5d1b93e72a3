class fgr_fw;
  fgr_apb_drv apb;
  int         num_chains;
  int         fft_log2_max;

  function new(fgr_apb_drv apb_in, int num_chains_in, int fft_log2_max_in);
    apb          = apb_in;
    num_chains   = num_chains_in;
    fft_log2_max = fft_log2_max_in;
  endfunction

  task check_id();
    logic [31:0] id;
    apb.read(fgr_regs_pkg::REG_ID, id);
    if (id !== {fgr_regs_pkg::ID_MAGIC, fgr_regs_pkg::ID_VERSION, 4'(fft_log2_max), 1'b0,
                3'(num_chains)}) begin
      $display("RESULT FAIL fw: ID reads 0x%08h", id);
      apb.errors++;
    end
  endtask

  // Inactive bank: CFG, template and the whole tone map of the build.
  task load_bank(fgr_tb_cfg cfg);
    logic [31:0] word[fgr_regs_pkg::CFG_WORDS];
    cfg.cfg_words(word);
    for (int i = 0; i < fgr_regs_pkg::CFG_WORDS; i++) apb.write(fgr_regs_pkg::REG_CFG0 + 12'(4 * i), word[i]);
    for (int w = 0; w < 4; w++) apb.write(fgr_regs_pkg::REG_TEMPLATE0 + 12'(4 * w), cfg.template_word(w));
    for (int k = 0; k < (1 << fft_log2_max); k++)
      apb.write(fgr_regs_pkg::REG_TMAP0 + 12'(4 * k), (k < cfg.n()) ? cfg.tmap_word(k) : 32'h0);
  endtask

  task commit(bit expect_err = 0);
    apb.write(fgr_regs_pkg::REG_CTRL, 32'(1) << fgr_regs_pkg::CTRL_COMMIT, expect_err);
  endtask

  task ctrl(int bit_index);
    apb.write(fgr_regs_pkg::REG_CTRL, 32'(1) << bit_index);
  endtask

  task post(fgr_burst b, bit expect_err = 0);
    apb.write(fgr_regs_pkg::REG_DESC0, 32'(b.window_start));
    apb.write(fgr_regs_pkg::REG_DESC1, 32'(b.window_len));
    apb.write(fgr_regs_pkg::REG_DESC2, b.desc_word2());
    apb.write(fgr_regs_pkg::REG_DESC3, 32'(b.tag));
    apb.write(fgr_regs_pkg::REG_PUSH, 32'h1, expect_err);
  endtask

  task read_status(output logic [31:0] status);
    apb.read(fgr_regs_pkg::REG_STATUS, status);
  endtask

  task read_qstat(output logic [31:0] qstat);
    apb.read(fgr_regs_pkg::REG_QSTAT, qstat);
  endtask

  task read_counter(logic [11:0] addr, output int value);
    logic [31:0] word;
    apb.read(addr, word);
    value = int'(word);
  endtask
endclass
