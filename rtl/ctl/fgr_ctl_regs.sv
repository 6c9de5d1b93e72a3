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

  // ACCESS PHASE
  logic              access;
  logic              wr;
  logic              rd;
  logic [DATA_W-1:0] strobe_mask;
  logic [ADDR_W-1:0] addr;

  assign access = i_rst_n && i_psel && i_penable;
  assign wr     = access && i_pwrite;
  assign rd     = access && !i_pwrite;
  assign addr   = i_paddr;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      strobe_mask[8*b+:8] = {8{i_pstrb[b]}};
    end
  end

  function automatic logic [DATA_W-1:0] merge(input logic [DATA_W-1:0] old_value,
                                              input logic [DATA_W-1:0] new_value,
                                              input logic [DATA_W-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // DECODE
  logic              hit_tmap;
  logic              hit_tmpl;
  logic              hit_cfg;
  logic              hit_chain;
  logic [       2:0] cfg_idx;
  logic [       1:0] tmpl_idx;
  logic [       1:0] chain_idx;
  logic [       2:0] cnt_idx;
  logic              hit_cnt;
  logic [TONE_W-1:0] tone;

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

  // WRITE DECODE
  logic [DATA_W-1:0] ctrl_bits;
  logic              commit_req;
  logic              commit_refused;
  logic              post_refused;
  logic              is_push;
  logic              tmap_kind_bad;
  logic              bank_locked;
  logic              commit_blocked;
  logic              post_blocked;
  logic              wr_err;
  logic              rd_err;
  logic              rd_mapped;
  logic [DATA_W-1:0] rd_data;

  assign ctrl_bits      = i_pwdata & strobe_mask;
  assign commit_req     = wr && (addr == REG_CTRL) && ctrl_bits[CTRL_COMMIT];
  assign commit_blocked = i_commit_pend || !i_commit_ok;
  assign commit_refused = commit_req && commit_blocked;
  assign is_push        = wr && (addr == REG_PUSH);
  assign post_blocked   = (int'(i_queue_count) >= QUEUE_DEPTH) || !desc_ok;
  assign post_refused   = is_push && post_blocked;
  assign tmap_kind_bad  = i_pstrb[0] && (i_pwdata[TMAP_KIND_LSB+:2] == 2'd3);
  assign bank_locked    = i_commit_pend;

  always_comb begin
    wr_err = 1'b0;
    if (hit_tmap) begin
      wr_err = bank_locked || tmap_kind_bad;
    end else if (hit_cfg || hit_tmpl) begin
      wr_err = bank_locked;
    end else if (hit_cnt || hit_chain) begin
      wr_err = 1'b1;
    end else begin
      case (addr)
        REG_CTRL: wr_err = commit_refused;
        REG_PUSH: wr_err = post_refused;
        REG_DESC0, REG_DESC1, REG_DESC2, REG_DESC3, REG_IRQ_STATUS, REG_IRQ_ENABLE: wr_err = 1'b0;
        default: wr_err = 1'b1;
      endcase
    end
  end

  // COMMANDS TO TABLES AND SEQUENCER
  logic wr_ok;

  assign wr_ok      = wr && !wr_err;
  assign o_cfg_wr   = wr_ok && hit_cfg;
  assign o_cfg_idx  = cfg_idx;
  assign o_tmpl_wr  = wr_ok && hit_tmpl;
  assign o_tmpl_idx = tmpl_idx;
  assign o_tmap_wr  = wr_ok && hit_tmap;
  assign o_tone     = tone;

  always_comb begin
    o_wdata = i_pwdata;
    if (hit_cfg) begin
      o_wdata = merge(i_cfg_words[cfg_idx], i_pwdata, strobe_mask);
    end else if (hit_tmpl) begin
      o_wdata = merge(i_tmpl_words[tmpl_idx], i_pwdata, strobe_mask);
    end else if (hit_tmap) begin
      o_wdata = merge(i_tmap_word, i_pwdata, strobe_mask);
    end
  end

  assign o_commit = wr_ok && (addr == REG_CTRL) && ctrl_bits[CTRL_COMMIT];
  assign o_abort  = wr_ok && (addr == REG_CTRL) && ctrl_bits[CTRL_ABORT];
  assign o_flush  = wr_ok && (addr == REG_CTRL) && ctrl_bits[CTRL_FLUSH];
  assign o_post   = wr_ok && is_push;
  assign o_desc   = desc;

  // DESCRIPTOR STAGING AND INTERRUPT ENABLE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_r       <= '0;
      irq_enable_r <= '0;
    end else if (wr_ok) begin
      case (addr)
        REG_DESC0: desc_r[0] <= merge(desc_r[0], i_pwdata, strobe_mask);
        REG_DESC1: desc_r[1] <= merge(desc_r[1], i_pwdata, strobe_mask);
        REG_DESC2: desc_r[2] <= merge(desc_r[2], i_pwdata, strobe_mask) & 32'h0FFF_0077;
        REG_DESC3: desc_r[3] <= merge(desc_r[3], i_pwdata, strobe_mask) & 32'h0000_FFFF;
        REG_IRQ_ENABLE: irq_enable_r <= IRQ_W'(merge(DATA_W'(irq_enable_r), i_pwdata, strobe_mask));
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
    irq_clear            = (wr_ok && (addr == REG_IRQ_STATUS)) ? IRQ_W'(ctrl_bits) : '0;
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

  assign clear_counts = wr_ok && (addr == REG_CTRL) && ctrl_bits[CTRL_CLR_CNT];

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

  always_comb begin
    rd_data   = '0;
    rd_mapped = 1'b1;
    if (hit_tmap) begin
      rd_data = '0;
    end else if (hit_cfg) begin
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
        REG_CTRL:       rd_data = '0;
        REG_STATUS:     rd_data = status_word;
        REG_SAMPLE_CNT: rd_data = i_sample_cnt;
        REG_DESC0:      rd_data = desc_r[0];
        REG_DESC1:      rd_data = desc_r[1];
        REG_DESC2:      rd_data = desc_r[2];
        REG_DESC3:      rd_data = desc_r[3];
        REG_PUSH:       rd_data = '0;
        REG_QSTAT:      rd_data = qstat_word;
        REG_IRQ_STATUS: rd_data = DATA_W'(irq_status_r);
        REG_IRQ_ENABLE: rd_data = DATA_W'(irq_enable_r);
        default:        rd_mapped = 1'b0;
      endcase
    end
  end

  assign rd_err = !rd_mapped;

  // READ AND ERROR RESPONSE
  // The response is taken in the setup phase and held in flops for the access phase, so that
  // no path runs from the APB inputs to o_prdata or o_pslverr. The capture repeats while reset
  // holds an access phase, and then takes the reset image, because the registers read in that
  // clock may still hold their old values.
  logic              take;
  logic [DATA_W-1:0] reset_data;
  logic              fixed_err;
  logic [DATA_W-1:0] prdata_r;
  logic              tmap_read_r;
  logic              fixed_err_r;
  logic              lock_check_r;
  logic              commit_check_r;
  logic              push_check_r;

  assign take = i_psel && !(i_penable && i_rst_n);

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

  always_comb begin
    fixed_err = !rd_mapped;
    if (i_pwrite) begin
      fixed_err = (hit_tmap && tmap_kind_bad) || hit_cnt || hit_chain;
      if (!(hit_tmap || hit_cfg || hit_tmpl || hit_cnt || hit_chain)) begin
        case (addr)
          REG_CTRL, REG_PUSH, REG_DESC0, REG_DESC1, REG_DESC2, REG_DESC3, REG_IRQ_STATUS,
              REG_IRQ_ENABLE:
          fixed_err = 1'b0;
          default: fixed_err = 1'b1;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    prdata_r       <= '0;
    tmap_read_r    <= 1'b0;
    fixed_err_r    <= take && fixed_err;
    lock_check_r   <= take && i_pwrite && (hit_tmap || hit_cfg || hit_tmpl);
    commit_check_r <= take && i_pwrite && (addr == REG_CTRL) && ctrl_bits[CTRL_COMMIT];
    push_check_r   <= take && i_pwrite && (addr == REG_PUSH);
    if (take && !i_pwrite) begin
      prdata_r    <= i_rst_n ? rd_data : reset_data;
      tmap_read_r <= i_rst_n && hit_tmap;
    end
  end

  assign o_pready  = i_rst_n;
  assign o_prdata  = i_rst_n ? (prdata_r | (tmap_read_r ? i_tmap_word : '0)) : '0;
  assign o_pslverr = i_rst_n && (fixed_err_r || (lock_check_r && bank_locked) ||
                                 (commit_check_r && commit_blocked) ||
                                 (push_check_r && post_blocked));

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

  a_pslverr_as_decided :
  assert property (@(posedge i_clk) (i_rst_n && i_psel && i_penable) |->
    (o_pslverr == ((wr && wr_err) || (rd && rd_err))));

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
