// APB register map: addresses, fields and reset values.
package fgr_regs_pkg;

  localparam int ADDR_W = 12;
  localparam int DATA_W = 32;

  // ADDRESSES
  localparam logic [ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [ADDR_W-1:0] REG_SAMPLE_CNT = 12'h00C;
  localparam logic [ADDR_W-1:0] REG_CFG0 = 12'h010;
  localparam logic [ADDR_W-1:0] REG_CFG1 = 12'h014;
  localparam logic [ADDR_W-1:0] REG_CFG2 = 12'h018;
  localparam logic [ADDR_W-1:0] REG_CFG3 = 12'h01C;
  localparam logic [ADDR_W-1:0] REG_CFG4 = 12'h020;
  localparam logic [ADDR_W-1:0] REG_CFG5 = 12'h024;
  localparam logic [ADDR_W-1:0] REG_TEMPLATE0 = 12'h030;  // four words, 16 taps each
  localparam logic [ADDR_W-1:0] REG_DESC0 = 12'h040;  // window_start
  localparam logic [ADDR_W-1:0] REG_DESC1 = 12'h044;  // window_len
  localparam logic [ADDR_W-1:0] REG_DESC2 = 12'h048;  // mod, n_train, n_sym
  localparam logic [ADDR_W-1:0] REG_DESC3 = 12'h04C;  // tag
  localparam logic [ADDR_W-1:0] REG_PUSH = 12'h050;
  localparam logic [ADDR_W-1:0] REG_QSTAT = 12'h054;
  localparam logic [ADDR_W-1:0] REG_IRQ_STATUS = 12'h060;
  localparam logic [ADDR_W-1:0] REG_IRQ_ENABLE = 12'h064;
  localparam logic [ADDR_W-1:0] REG_CNT_REFUSED = 12'h070;
  localparam logic [ADDR_W-1:0] REG_CNT_ADC_OVR = 12'h074;
  localparam logic [ADDR_W-1:0] REG_CNT_BUF_OVR = 12'h078;
  localparam logic [ADDR_W-1:0] REG_CNT_FFT_SAT = 12'h07C;
  localparam logic [ADDR_W-1:0] REG_CNT_TRIG = 12'h080;
  localparam logic [ADDR_W-1:0] REG_CNT_REJECT = 12'h084;
  localparam logic [ADDR_W-1:0] REG_CNT_TIMEOUT = 12'h088;
  localparam logic [ADDR_W-1:0] REG_CNT_ABORT = 12'h08C;
  localparam logic [ADDR_W-1:0] REG_CHAIN_W0 = 12'h0C0;  // stride 8 per chain
  localparam logic [ADDR_W-1:0] REG_CHAIN_NF0 = 12'h0C4;  // stride 8 per chain
  localparam logic [ADDR_W-1:0] REG_TMAP0 = 12'h800;  // 512 words, one per tone

  localparam int CHAIN_STRIDE = 8;
  localparam int CHAIN_REGS = 4;  // readback pairs, in both builds
  localparam int TMAP_WORDS = 512;
  localparam int TEMPLATE_WORDS = 4;

  // ID
  localparam logic [15:0] ID_MAGIC = 16'h4647;
  localparam logic [7:0] ID_VERSION = 8'h01;
  localparam int ID_CHAINS_LSB = 0;  // NUM_CHAINS
  localparam int ID_LOG2_LSB = 4;  // FFT_LOG2_MAX
  localparam int ID_VERSION_LSB = 8;
  localparam int ID_MAGIC_LSB = 16;

  // CTRL bits, write 1 to request
  localparam int CTRL_COMMIT = 0;
  localparam int CTRL_ABORT = 1;
  localparam int CTRL_FLUSH = 2;
  localparam int CTRL_CLR_CNT = 3;

  // STATUS bits
  localparam int STATUS_COMMIT_PEND = 0;
  localparam int STATUS_BANK = 1;
  localparam int STATUS_BUSY = 2;
  localparam int STATUS_HOLD = 3;
  localparam int STATUS_SEQ_LSB = 4;  // four-bit sequencer state
  localparam int STATUS_SEQ_W = 4;
  localparam int STATUS_SLOT_LSB = 8;  // one busy bit per burst slot
  localparam int STATUS_SLOT_W = 2;

  // SEQUENCER STATES, as read in STATUS
  localparam int SEQ_IDLE = 0;  // no descriptor waiting
  localparam int SEQ_SWAP = 1;  // head needs the committed bank
  localparam int SEQ_WAIT = 2;  // before the window or no free slot
  localparam int SEQ_SEARCH = 3;  // window open, det armed
  localparam int SEQ_GRACE = 4;  // window closed, det still armed
  localparam int SEQ_ACQ = 5;  // qualified, waiting for timing

  // CFG0
  localparam int CFG0_FFT_LOG2_LSB = 0;
  localparam int CFG0_FFT_LOG2_W = 4;
  localparam int CFG0_CP_LSB = 4;
  localparam int CFG0_CP_W = 8;
  localparam int CFG0_CHAIN_MASK_LSB = 12;
  localparam int CFG0_CHAIN_MASK_W = 4;
  localparam int CFG0_STF_REPS_LSB = 16;
  localparam int CFG0_STF_REPS_W = 5;
  localparam int FFT_LOG2_MIN = 6;
  localparam int CP_MIN = 8;
  localparam int STF_REPS_MIN = 8;
  localparam int STF_REPS_MAX = 16;

  // CFG1
  localparam int CFG1_DET_THRESH_LSB = 0;
  localparam int CFG1_DET_THRESH_W = 8;
  localparam int CFG1_DET_PLATEAU_LSB = 8;
  localparam int CFG1_DET_PLATEAU_W = 8;
  localparam int CFG1_DET_CW_LSB = 16;
  localparam int CFG1_DET_CW_W = 8;
  localparam int CFG1_BLANK_LEN_LSB = 24;
  localparam int CFG1_BLANK_LEN_W = 8;

  // CFG2
  localparam int CFG2_SAT_LIMIT_LSB = 0;
  localparam int CFG2_SAT_LIMIT_W = 8;
  localparam int CFG2_IMG_CFO_LIMIT_LSB = 8;
  localparam int CFG2_IMG_CFO_LIMIT_W = 16;
  localparam int CFG2_FP_FRAC_LSB = 24;
  localparam int CFG2_FP_FRAC_W = 4;

  // CFG3
  localparam int CFG3_FP_WINDOW_LSB = 0;
  localparam int CFG3_FP_WINDOW_W = 6;
  localparam int CFG3_BACKOFF_LSB = 8;
  localparam int CFG3_BACKOFF_W = 6;
  localparam int CFG3_LMS_MU_LSB = 16;
  localparam int CFG3_LMS_MU_W = 4;
  localparam int CFG3_LMS_LEAK_LSB = 20;
  localparam int CFG3_LMS_LEAK_W = 4;
  localparam int CFG3_SMOOTH_LSB = 24;
  localparam int CFG3_SMOOTH_W = 3;

  // CFG4
  localparam int CFG4_IQ_MU_LSB = 0;
  localparam int CFG4_IQ_MU_W = 4;
  localparam int CFG4_DC_SHIFT_LSB = 4;
  localparam int CFG4_DC_SHIFT_W = 4;
  localparam int CFG4_WATCHDOG_LSB = 16;
  localparam int CFG4_WATCHDOG_W = 16;

  // CFG5
  localparam int CFG5_LOOP_KP_LSB = 0;
  localparam int CFG5_LOOP_KP_W = 4;
  localparam int CFG5_LOOP_KI_LSB = 4;
  localparam int CFG5_LOOP_KI_W = 4;
  localparam int CFG5_DRIFT_SHIFT_LSB = 8;
  localparam int CFG5_DRIFT_SHIFT_W = 4;
  localparam int CFG5_LOOP_EN = 16;
  localparam int CFG5_SLIP_EN = 17;
  localparam int CFG_WORDS = 6;

  // DESC2
  localparam int DESC2_MOD_LSB = 0;
  localparam int DESC2_MOD_W = 3;
  localparam int DESC2_NTRAIN_LSB = 4;
  localparam int DESC2_NTRAIN_W = 3;
  localparam int DESC2_NSYM_LSB = 16;
  localparam int DESC2_NSYM_W = 12;
  localparam int DESC3_TAG_W = 16;
  localparam int NTRAIN_MAX = 4;
  localparam int MOD_MAX = 4;  // MOD_QAM256

  // QSTAT
  localparam int QSTAT_COUNT_LSB = 0;  // four bits, 0..8
  localparam int QSTAT_COUNT_W = 4;
  localparam int QSTAT_FULL = 4;
  localparam int QSTAT_EMPTY = 5;

  // IRQ bits
  localparam int IRQ_RECORD = 0;  // a status record was accepted by the stream
  localparam int IRQ_REFUSED = 1;  // a post or commit was refused
  localparam int IRQ_ADC_OVR = 2;
  localparam int IRQ_BUF_OVR = 3;
  localparam int IRQ_FFT_SAT = 4;
  localparam int IRQ_COMMIT = 5;  // banks swapped
  localparam int IRQ_EMPTY = 6;  // queue became empty
  localparam int IRQ_W = 7;

  // TMAP word
  localparam int TMAP_KIND_LSB = 0;
  localparam int TMAP_PILOT_LSB = 2;
  localparam int TMAP_LTF_LSB = 4;
  localparam int TMAP_FIELD_W = 2;

  // STATUS RECORD BEATS
  localparam int REC_BEAT_HEAD = 0;  // tag, status, cause, sample index
  localparam int REC_BEAT_COUNT = 1;  // symbols, mod, n_train, LLR count
  localparam int REC_BEAT_MEAS = 2;  // CFO, EVM, image columns off
  localparam int REC_BEAT_CHAIN0 = 3;  // beats 3..6, w and ratio per chain
  localparam int REC_BEAT_NOISE = 7;  // noise of chains 0..3
  localparam int REC_TAG_LSB = 0;
  localparam int REC_STATUS_LSB = 16;
  localparam int REC_CAUSE_LSB = 20;
  localparam int REC_SIDX_LSB = 32;
  localparam int REC_NSYM_LSB = 0;
  localparam int REC_MOD_LSB = 16;
  localparam int REC_NTRAIN_LSB = 20;
  localparam int REC_LLR_LSB = 32;
  localparam int REC_CFO_LSB = 0;  // NCO increment, sign-extended to 32 bits
  localparam int REC_EVM_LSB = 32;
  localparam int REC_IMG_OFF = 48;
  localparam int REC_W_LSB = 0;  // w.im in 15:0, w.re in 31:16
  localparam int REC_RATIO_LSB = 32;  // ratio.im in 47:32, ratio.re in 63:48
  localparam int REC_NOISE_W = 16;

  // LLR BEAT AND BUFFER
  localparam int LLR_TONE_LSB = 48;
  localparam int LLR_BUF_DEPTH = 512;

  // RESET VALUES OF THE CONFIGURATION
  localparam logic [DATA_W-1:0] CFG0_RESET = 32'h000A_1106;   // fft_log2 6, cp 16, chain 0, stf_reps 10
  localparam logic [DATA_W-1:0] CFG1_RESET = 32'h1060_1030;   // thresh 3.0, plateau 16, cw 0.75, blank 16
  localparam logic [DATA_W-1:0] CFG2_RESET = 32'h0CFC_0008;  // sat 8, img limit 0xFC00, frac 12/16
  localparam logic [DATA_W-1:0] CFG3_RESET = 32'h0284_0820;   // window 32, backoff 8, mu 4, leak 8, smooth 2
  localparam logic [DATA_W-1:0] CFG4_RESET = 32'h0400_0084;  // iq_mu 4, dc_shift 8, watchdog 1024
  localparam logic [DATA_W-1:0] CFG5_RESET = 32'h0003_0362;  // kp 2, ki 6, drift 3, loop and slip on

  // RULES
  localparam int MIN_NULL_TONES = 4;  // DC and N/2 count when null

  // DESCRIPTOR AS POSTED
  typedef struct packed {
    logic [31:0] window_start;
    logic [31:0] window_len;
    logic [DESC2_MOD_W-1:0]    mod;
    logic [DESC2_NTRAIN_W-1:0] n_train;
    logic [DESC2_NSYM_W-1:0]   n_sym;
    logic [DESC3_TAG_W-1:0]    tag;
  } fgr_desc_t;

endpackage
