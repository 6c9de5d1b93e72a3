// APB4 register file: decode, commands, interrupts, counters and readback.
module fgr_ctl_regs
  import fgr_pkg::*;
  import fgr_regs_pkg::*;
#(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic              i_psel,
    input  logic              i_penable,
    input  logic              i_pwrite,
    input  logic [ADDR_W-1:0] i_paddr,
    input  logic [DATA_W-1:0] i_pwdata,
    input  logic [       3:0] i_pstrb,
    output logic              o_pready,
    output logic [DATA_W-1:0] o_prdata,
    output logic              o_pslverr,

    // TABLES
    output logic                          o_cfg_wr,
    output logic [       2:0]             o_cfg_idx,
    output logic                          o_tmpl_wr,
    output logic [       1:0]             o_tmpl_idx,
    output logic                          o_tmap_wr,
    output logic [TONE_W-1:0]             o_tone,
    output logic [DATA_W-1:0]             o_wdata,
    input  logic [CFG_WORDS-1:0][DATA_W-1:0] i_cfg_words,
    input  logic [       3:0][DATA_W-1:0] i_tmpl_words,
    input  logic [DATA_W-1:0]             i_tmap_word,
    input  logic                          i_commit_ok,
    input  logic                          i_commit_pend,
    input  logic                          i_bank,
    output logic                          o_commit,

    // SEQUENCER COMMANDS AND STATE
    output logic                          o_post,
    output fgr_desc_t                     o_desc,
    output logic                          o_abort,
    output logic                          o_flush,
    input  logic      [QSTAT_COUNT_W-1:0] i_queue_count,
    input  logic      [ STATUS_SEQ_W-1:0] i_seq_state,
    input  logic      [              1:0] i_slot_busy,
    input  logic                          i_hold,
    input  logic      [       SIDX_W-1:0] i_sample_cnt,

    // EVENTS
    input logic        i_adc_ovr,
    input logic        i_fft_ovr,
    input logic        i_fft_sat,
    input logic        i_trig,
    input logic        i_reject,
    input logic        i_rec_done,
    input fgr_status_e i_rec_status,
    input logic        i_swap,

    // CHAIN READBACK
    input fgr_cplx_t [NUM_CHAINS-1:0]       i_iq_w,
    input logic      [NUM_CHAINS-1:0][15:0] i_noise_floor,

    output logic o_irq
);

  localparam int NUM_CNT = 8;
  localparam int TONES = 1 << FFT_LOG2_MAX;
  localparam logic [ADDR_W-1:0] CHAIN_END = REG_CHAIN_W0 + 12'h020;
  localparam logic [3:0] LOG2_FIELD = 4'(FFT_LOG2_MAX);
  localparam logic [2:0] CHAINS_FIELD = 3'(NUM_CHAINS);
  localparam logic [CFG_WORDS-1:0][DATA_W-1:0] CFG_RESETS = {
    CFG5_RESET, CFG4_RESET, CFG3_RESET, CFG2_RESET, CFG1_RESET, CFG0_RESET
  };

  // SETUP PHASE
  // A write is decoded in its setup phase and held in flops, so that no path runs from the APB
  // inputs into the sequencer. Only the tone index of a TMAP access stays live, because the
  // setup read needs it, and it drives just the RAM address and a count region. The capture
  // repeats while reset holds an access phase, so an access in the first clock after reset
  // still has its setup.
  logic              take;
  logic [ADDR_W-1:0] addr;

  assign take = i_psel && !(i_penable && i_rst_n);
  assign addr = i_paddr;

  function automatic logic [DATA_W-1:0] merge(input logic [DATA_W-1:0] old_value,
                                              input logic [DATA_W-1:0] new_value,
                                              input logic [DATA_W-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // ADDRESS DECODE
  typedef enum logic [3:0] {
    T_NONE,
    T_CTRL,
    T_DESC0,
    T_DESC1,
    T_DESC2,
    T_DESC3,
    T_PUSH,
    T_IRQ_STATUS,
    T_IRQ_ENABLE,
    T_CFG,
    T_TMPL,
    T_TMAP
  } target_e;

  logic              hit_tmap;
  logic              hit_tmpl;
  logic              hit_cfg;
  logic              hit_chain;
  logic              hit_cnt;
  logic [       2:0] cfg_idx;
  logic [       1:0] tmpl_idx;
  logic [       1:0] chain_idx;
  logic [       2:0] cnt_idx;
  logic [TONE_W-1:0] tone;
  logic              tmap_kind_bad;
  target_e           target;
  logic              addr_err;

  assign tone = TONE_W'(addr[ADDR_W-2:2]);
  assign hit_tmap = addr[ADDR_W-1] && (addr[1:0] == 2'b00) && (int'(tone) < TONES);
  assign hit_cfg = (addr >= REG_CFG0) && (addr <= REG_CFG5) && (addr[1:0] == 2'b00);
  assign cfg_idx = 3'((addr - REG_CFG0) >> 2);
  assign hit_tmpl  = (addr >= REG_TEMPLATE0) && (addr < REG_TEMPLATE0 + 12'h010) &&
                     (addr[1:0] == 2'b00);
  assign tmpl_idx = addr[3:2];
  assign hit_cnt = (addr >= REG_CNT_REFUSED) && (addr <= REG_CNT_ABORT) && (addr[1:0] == 2'b00);
  assign cnt_idx = 3'((addr - REG_CNT_REFUSED) >> 2);
  assign hit_chain = (addr >= REG_CHAIN_W0) && (addr < CHAIN_END) && (addr[1:0] == 2'b00);
  assign chain_idx = addr[4:3];
  assign tmap_kind_bad = i_pstrb[0] && (i_pwdata[TMAP_KIND_LSB+:2] == 2'd3);

  // The error found here depends on the address, the direction and the data only. Errors that
  // depend on the state are added in the access phase.
  always_comb begin
    target   = T_NONE;
    addr_err = 1'b0;
    if (hit_tmap) begin
      target   = T_TMAP;
      addr_err = i_pwrite && tmap_kind_bad;
    end else if (hit_cfg) begin
      target = T_CFG;
    end else if (hit_tmpl) begin
      target = T_TMPL;
    end else if (hit_cnt || hit_chain) begin
      addr_err = i_pwrite;
    end else begin
      case (addr)
        REG_ID, REG_STATUS, REG_SAMPLE_CNT, REG_QSTAT: addr_err = i_pwrite;
        REG_CTRL:       target = T_CTRL;
        REG_DESC0:      target = T_DESC0;
        REG_DESC1:      target = T_DESC1;
        REG_DESC2:      target = T_DESC2;
        REG_DESC3:      target = T_DESC3;
        REG_PUSH:       target = T_PUSH;
        REG_IRQ_STATUS: target = T_IRQ_STATUS;
        REG_IRQ_ENABLE: target = T_IRQ_ENABLE;
        default:        addr_err = 1'b1;
      endcase
    end
  end

  // SETUP CAPTURE
  logic              access_r;
  logic              write_r;
  logic              addr_err_r;
  target_e           target_r;
  logic [       2:0] cfg_idx_r;
  logic [       1:0] tmpl_idx_r;
  logic [DATA_W-1:0] wdata_r;
  logic [       3:0] strobe_r;
  logic [DATA_W-1:0] write_mask;

  always_ff @(posedge i_clk) begin
    access_r   <= take;
    write_r    <= take && i_pwrite;
    addr_err_r <= take && addr_err;
    if (take) begin
      target_r   <= target;
      cfg_idx_r  <= cfg_idx;
      tmpl_idx_r <= tmpl_idx;
      wdata_r    <= i_pwdata;
      strobe_r   <= i_pstrb;
    end
  end

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      write_mask[8*b+:8] = {8{strobe_r[b]}};
    end
  end

  // REGISTERS
  logic      [           3:0][DATA_W-1:0] desc_r;
  logic      [     IRQ_W-1:0]             irq_status_r;
  logic      [     IRQ_W-1:0]             irq_enable_r;
  logic      [   NUM_CNT-1:0][      31:0] count_r;
  fgr_cplx_t [CHAIN_REGS-1:0]             chain_w_r;
  logic      [CHAIN_REGS-1:0][      15:0] chain_nf_r;

  // DESCRIPTOR CHECK
  fgr_desc_t                              desc;
  logic                                   desc_ok;

  assign desc.window_start = desc_r[0];
  assign desc.window_len = desc_r[1];
  assign desc.mod = desc_r[2][DESC2_MOD_LSB+:DESC2_MOD_W];
  assign desc.n_train = desc_r[2][DESC2_NTRAIN_LSB+:DESC2_NTRAIN_W];
  assign desc.n_sym = desc_r[2][DESC2_NSYM_LSB+:DESC2_NSYM_W];
  assign desc.tag = desc_r[3][DESC3_TAG_W-1:0];
  assign desc_ok = (desc.n_train != '0) && (int'(desc.n_train) <= NTRAIN_MAX) &&
                   (desc.n_sym != '0) && (int'(desc.mod) <= MOD_MAX) &&
                   (desc.window_len != '0);

  // ACCESS PHASE
  logic              wr;
  logic [DATA_W-1:0] ctrl_bits;
  logic              to_ctrl;
  logic              commit_req;
  logic              commit_blocked;
  logic              commit_refused;
  logic              post_blocked;
  logic              post_refused;
  logic              bank_locked;
  logic              state_err;
  logic              wr_err;
  logic              wr_ok;

  assign wr             = i_rst_n && write_r;
  assign ctrl_bits      = wdata_r & write_mask;
  assign to_ctrl        = wr && (target_r == T_CTRL);
  assign commit_req     = to_ctrl && ctrl_bits[CTRL_COMMIT];
  assign commit_blocked = i_commit_pend || !i_commit_ok;
  assign commit_refused = commit_req && commit_blocked;
  assign post_blocked   = (int'(i_queue_count) >= QUEUE_DEPTH) || !desc_ok;
  assign post_refused   = wr && (target_r == T_PUSH) && post_blocked;
  assign bank_locked    = i_commit_pend;

  always_comb begin
    case (target_r)
      T_TMAP, T_CFG, T_TMPL: state_err = bank_locked;
      T_CTRL:                state_err = ctrl_bits[CTRL_COMMIT] && commit_blocked;
      T_PUSH:                state_err = post_blocked;
      default:               state_err = 1'b0;
    endcase
  end

  assign wr_err = addr_err_r || state_err;
  assign wr_ok  = wr && !wr_err;

  // COMMANDS TO TABLES AND SEQUENCER
  assign o_cfg_wr   = wr_ok && (target_r == T_CFG);
  assign o_cfg_idx  = cfg_idx_r;
  assign o_tmpl_wr  = wr_ok && (target_r == T_TMPL);
  assign o_tmpl_idx = tmpl_idx_r;
  assign o_tmap_wr  = wr_ok && (target_r == T_TMAP);
  assign o_tone     = tone;

  always_comb begin
    case (target_r)
      T_CFG:   o_wdata = merge(i_cfg_words[cfg_idx_r], wdata_r, write_mask);
      T_TMPL:  o_wdata = merge(i_tmpl_words[tmpl_idx_r], wdata_r, write_mask);
      T_TMAP:  o_wdata = merge(i_tmap_word, wdata_r, write_mask);
      default: o_wdata = wdata_r;
    endcase
  end

  assign o_commit = wr_ok && to_ctrl && ctrl_bits[CTRL_COMMIT];
  assign o_abort  = wr_ok && to_ctrl && ctrl_bits[CTRL_ABORT];
  assign o_flush  = wr_ok && to_ctrl && ctrl_bits[CTRL_FLUSH];
  assign o_post   = wr_ok && (target_r == T_PUSH);
  assign o_desc   = desc;

  // DESCRIPTOR STAGING AND INTERRUPT ENABLE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_r       <= '0;
      irq_enable_r <= '0;
    end else if (wr_ok) begin
      case (target_r)
        T_DESC0: desc_r[0] <= merge(desc_r[0], wdata_r, write_mask);
        T_DESC1: desc_r[1] <= merge(desc_r[1], wdata_r, write_mask);
        T_DESC2: desc_r[2] <= merge(desc_r[2], wdata_r, write_mask) & 32'h0FFF_0077;
        T_DESC3: desc_r[3] <= merge(desc_r[3], wdata_r, write_mask) & 32'h0000_FFFF;
        T_IRQ_ENABLE: irq_enable_r <= IRQ_W'(merge(DATA_W'(irq_enable_r), wdata_r, write_mask));
        default: ;
      endcase
    end
  end

  // INTERRUPT STATUS
  logic [        IRQ_W-1:0] irq_set;
  logic [        IRQ_W-1:0] irq_clear;
  logic                     queue_drained;
  logic [QSTAT_COUNT_W-1:0] queue_count_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_count_q <= '0;
    end else begin
      queue_count_q <= i_queue_count;
    end
  end

  assign queue_drained = (queue_count_q != '0) && (i_queue_count == '0);

  always_comb begin
    irq_set              = '0;
    irq_set[IRQ_RECORD]  = i_rec_done;
    irq_set[IRQ_REFUSED] = commit_refused || post_refused;
    irq_set[IRQ_ADC_OVR] = i_adc_ovr;
    irq_set[IRQ_BUF_OVR] = i_fft_ovr;
    irq_set[IRQ_FFT_SAT] = i_fft_sat;
    irq_set[IRQ_COMMIT]  = i_swap;
    irq_set[IRQ_EMPTY]   = queue_drained;
    irq_clear            = (wr_ok && (target_r == T_IRQ_STATUS)) ? IRQ_W'(ctrl_bits) : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
    end
  end

  assign o_irq = i_rst_n && ((irq_status_r & irq_enable_r) != '0);

  // COUNTERS
  logic [NUM_CNT-1:0] count_inc;
  logic               clear_counts;

  assign clear_counts = wr_ok && to_ctrl && ctrl_bits[CTRL_CLR_CNT];

  always_comb begin
    count_inc    = '0;
    count_inc[0] = commit_refused || post_refused;
    count_inc[1] = i_adc_ovr;
    count_inc[2] = i_fft_ovr;
    count_inc[3] = i_fft_sat;
    count_inc[4] = i_trig;
    count_inc[5] = i_reject;
    count_inc[6] = i_rec_done && (i_rec_status == ST_TIMEOUT);
    count_inc[7] = i_rec_done && (i_rec_status == ST_ABORTED);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CNT; c++) begin
        if (clear_counts) begin
          count_r[c] <= '0;
        end else if (count_inc[c] && (count_r[c] != '1)) begin
          count_r[c] <= count_r[c] + 1'b1;
        end
      end
    end
  end

  // CHAIN READBACK
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_w_r  <= '0;
      chain_nf_r <= '0;
    end else begin
      for (int c = 0; c < CHAIN_REGS; c++) begin
        if (c < NUM_CHAINS) begin
          chain_w_r[c]  <= i_iq_w[c];
          chain_nf_r[c] <= i_noise_floor[c];
        end
      end
    end
  end

  // READ MUX
  logic [DATA_W-1:0] id_word;
  logic [DATA_W-1:0] status_word;
  logic [DATA_W-1:0] qstat_word;

  assign id_word = {ID_MAGIC, ID_VERSION, LOG2_FIELD, 1'b0, CHAINS_FIELD};

  always_comb begin
    status_word                                 = '0;
    status_word[STATUS_COMMIT_PEND]             = i_commit_pend;
    status_word[STATUS_BANK]                    = i_bank;
    status_word[STATUS_BUSY]                    = i_queue_count != '0;
    status_word[STATUS_HOLD]                    = i_hold;
    status_word[STATUS_SEQ_LSB+:STATUS_SEQ_W]   = i_seq_state;
    status_word[STATUS_SLOT_LSB+:STATUS_SLOT_W] = i_slot_busy;
    qstat_word                                  = '0;
    qstat_word[QSTAT_COUNT_LSB+:QSTAT_COUNT_W]  = i_queue_count;
    qstat_word[QSTAT_FULL]                      = int'(i_queue_count) >= QUEUE_DEPTH;
    qstat_word[QSTAT_EMPTY]                     = i_queue_count == '0;
  end

  logic [DATA_W-1:0] rd_data;

  always_comb begin
    rd_data = '0;
    if (hit_cfg) begin
      rd_data = i_cfg_words[cfg_idx];
    end else if (hit_tmpl) begin
      rd_data = i_tmpl_words[tmpl_idx];
    end else if (hit_cnt) begin
      rd_data = count_r[cnt_idx];
    end else if (hit_chain) begin
      rd_data = addr[2] ? DATA_W'(chain_nf_r[chain_idx]) : DATA_W'(chain_w_r[chain_idx]);
    end else begin
      case (addr)
        REG_ID:         rd_data = id_word;
        REG_STATUS:     rd_data = status_word;
        REG_SAMPLE_CNT: rd_data = i_sample_cnt;
        REG_DESC0:      rd_data = desc_r[0];
        REG_DESC1:      rd_data = desc_r[1];
        REG_DESC2:      rd_data = desc_r[2];
        REG_DESC3:      rd_data = desc_r[3];
        REG_QSTAT:      rd_data = qstat_word;
        REG_IRQ_STATUS: rd_data = DATA_W'(irq_status_r);
        REG_IRQ_ENABLE: rd_data = DATA_W'(irq_enable_r);
        default:        rd_data = '0;
      endcase
    end
  end

  // READ AND ERROR RESPONSE
  // Read data is taken in the setup phase as well, so o_prdata and o_pslverr have no path from
  // the APB inputs. A capture in reset takes the reset image, because the registers read in
  // that clock may still hold their old values.
  logic [DATA_W-1:0] reset_data;
  logic [DATA_W-1:0] prdata_r;
  logic              tmap_read_r;

  always_comb begin
    reset_data = '0;
    if (hit_cfg) begin
      reset_data = CFG_RESETS[cfg_idx];
    end else if (addr == REG_ID) begin
      reset_data = id_word;
    end else if (addr == REG_QSTAT) begin
      reset_data[QSTAT_EMPTY] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    prdata_r    <= '0;
    tmap_read_r <= 1'b0;
    if (take && !i_pwrite) begin
      prdata_r    <= i_rst_n ? rd_data : reset_data;
      tmap_read_r <= i_rst_n && hit_tmap;
    end
  end

  assign o_pready  = i_rst_n;
  assign o_prdata  = i_rst_n ? (prdata_r | (tmap_read_r ? i_tmap_word : '0)) : '0;
  assign o_pslverr = i_rst_n && access_r && (addr_err_r || (write_r && state_err));

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready);

  a_pslverr_only_in_access :
  assert property (@(posedge i_clk) o_pslverr |-> (i_psel && i_penable));

  a_access_follows_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_psel && !i_penable) |=> (i_psel && i_penable));

  a_stable_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_psel && !i_penable) |=> ($stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pwdata
  )));

  a_setup_captured :
  assert property (@(posedge i_clk) (i_rst_n && i_psel && i_penable) |->
    (access_r && (write_r == i_pwrite)));

  a_write_acts_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_cfg_wr || o_tmpl_wr || o_tmap_wr || o_commit || o_abort || o_flush || o_post) |->
    (i_psel && i_penable && i_pwrite));

  a_prdata_only_in_read :
  assert property (@(posedge i_clk) !(i_rst_n && i_psel && i_penable && !i_pwrite) |->
    (o_prdata == '0));

  a_no_commit_when_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_commit |-> (i_commit_ok && !i_commit_pend));

  a_no_post_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_post |-> (int'(i_queue_count) < QUEUE_DEPTH));
`endif

endmodule
