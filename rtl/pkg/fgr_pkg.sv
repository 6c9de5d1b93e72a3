// Shared parameters, types and inter-unit records of the receiver.
package fgr_pkg;

  // SIZES
  localparam int MAX_CHAINS   = 4;
  localparam int CHAIN_W      = 2;
  localparam int LOG2_LIMIT   = 9;               // largest FFT_LOG2_MAX of any build
  localparam int TONE_W       = LOG2_LIMIT;      // tone index 0..N-1
  localparam int ENTRY_W      = LOG2_LIMIT;      // pair-schedule entry index
  localparam int CP_W         = 8;               // cp up to N/4 = 128
  localparam int ADC_W        = 12;
  localparam int AGC_W        = 7;
  localparam int SAMPLE_W     = 16;
  localparam int SIDX_W       = 32;              // sample counter
  localparam int NSYM_W       = 12;
  localparam int NTRAIN_W     = 3;
  localparam int TAG_W        = 16;              // firmware tag
  localparam int EXP_W        = 5;               // block exponent, signed
  localparam int LLR_W        = 6;
  localparam int LLR_PER_BEAT = 8;
  localparam int NCO_W        = 24;
  localparam int ANGLE_W      = 16;              // full turn = 2^ANGLE_W
  localparam int CORR_W       = 24;              // correlator outputs to cordic
  localparam int COEF_W       = 16;              // A, W components
  localparam int SCALE_W      = 16;              // per-tone LLR scale
  localparam int AXIS_W       = 64;
  localparam int REC_BEATS    = 8;               // status record length
  localparam int QUEUE_DEPTH  = 8;
  localparam int SLOT_W       = 1;               // two bursts in flight
  localparam int RING_RD_LAT  = 2;               // sync ring read, address to data
  localparam int TB_RD_LAT    = 2;               // tone buffer read, address to data
  localparam int TEMPLATE_W   = 128;             // 64 taps of two sign bits
  localparam int DET_LAG      = 32;              // estimated start = trigger sample - DET_LAG
  localparam int DET_Q        = 48;              // trigger to qualify or reject, sample times
  localparam int REARM_MAX    = 64;              // reject to search, sample times

  // ENUMS
  typedef enum logic [2:0] {
    MOD_BPSK   = 3'd0,
    MOD_QPSK   = 3'd1,
    MOD_QAM16  = 3'd2,
    MOD_QAM64  = 3'd3,
    MOD_QAM256 = 3'd4
  } fgr_mod_e;

  typedef enum logic [2:0] {
    ST_DONE      = 3'd0,
    ST_TIMEOUT   = 3'd1,
    ST_TRUNCATED = 3'd2,
    ST_SATURATED = 3'd3,
    ST_ABORTED   = 3'd4
  } fgr_status_e;

  typedef enum logic [3:0] {
    CAUSE_NONE       = 4'd0,
    CAUSE_FW_ABORT   = 4'd1,
    CAUSE_FLUSH      = 4'd2,
    CAUSE_WATCHDOG   = 4'd3,
    CAUSE_OVERFLOW   = 4'd4,   // LLR buffer lacks room for a symbol
    CAUSE_ADC_OVR    = 4'd5,   // alignment FIFO overrun
    CAUSE_BUF_OVR    = 4'd6,   // buffer still owned at hand-over
    CAUSE_GAIN_STEP  = 4'd7,   // AGC change inside training or data
    CAUSE_PREAMBLE   = 4'd8,   // TRUNCATED by a new preamble
    CAUSE_LOST       = 4'd9,   // TRUNCATED by signal loss
    CAUSE_NO_TIMING  = 4'd10   // TIMEOUT after a failed fine-timing search
  } fgr_cause_e;

  typedef enum logic [1:0] {
    TONE_NULL  = 2'd0,
    TONE_DATA  = 2'd1,
    TONE_PILOT = 2'd2
  } fgr_tone_e;

  // unit-modulus value code
  typedef enum logic [1:0] {
    UV_P1 = 2'd0,   // +1
    UV_M1 = 2'd1,   // -1
    UV_PJ = 2'd2,   // +j
    UV_MJ = 2'd3    // -j
  } fgr_uv_e;

  typedef enum logic [1:0] {
    ENT_PAIR = 2'd0,
    ENT_DC   = 2'd1,
    ENT_NYQ  = 2'd2
  } fgr_entry_e;

  // COMPLEX
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] re;
    logic signed [SAMPLE_W-1:0] im;
  } fgr_cplx_t;

  typedef struct packed {
    logic signed [CORR_W-1:0] re;
    logic signed [CORR_W-1:0] im;
  } fgr_corr_t;

  // TONE MAP ENTRY (one per tone, per bank)
  typedef struct packed {
    fgr_uv_e   ltf;     // long-training value
    fgr_uv_e   pilot;   // pilot value, used when kind is TONE_PILOT
    fgr_tone_e kind;
  } fgr_tmap_t;

  // PAIR SCHEDULE ENTRY
  typedef struct packed {
    fgr_entry_e          kind;
    logic [TONE_W-1:0]   k;         // lower tone, 1..N/2-1 for a pair
    logic [TONE_W-1:0]   mirror;    // N-k for a pair, k for DC and N/2
    fgr_tone_e           kind_lo;   // type of tone k
    fgr_tone_e           kind_hi;   // type of tone N-k
    fgr_uv_e             pilot_lo;  // pilot value of tone k
    fgr_uv_e             pilot_hi;  // pilot value of tone N-k
  } fgr_sched_t;

  // ACTIVE CONFIGURATION (one bank)
  typedef struct packed {
    logic [3:0]          fft_log2;
    logic [CP_W-1:0]     cp;
    logic [MAX_CHAINS-1:0] chain_mask;
    logic [4:0]          stf_reps;
    logic [7:0]          det_thresh;     // trigger ratio, u4.4
    logic [7:0]          det_plateau;    // samples above threshold to qualify
    logic [7:0]          det_cw;         // weight of the lag-8 CW term, u1.7
    logic [7:0]          blank_len;      // samples blanked after a gain step
    logic [7:0]          sat_limit;      // saturated samples per symbol
    logic [15:0]         img_cfo_limit;  // |NCO increment| above which image columns are zeroed
    logic [3:0]          fp_frac;        // first-path fraction of the peak, u0.4
    logic [5:0]          fp_window;      // first-path search, samples before the peak
    logic [5:0]          backoff;        // window backoff into the prefix
    logic [3:0]          lms_mu;         // LMS step, 2^-mu
    logic [3:0]          lms_leak;       // leakage, 2^-leak
    logic [2:0]          smooth;         // smoothing half-width in pairs
    logic [3:0]          iq_mu;          // blind corrector step, 2^-(mu+8)
    logic [3:0]          dc_shift;       // DC tracker time constant, 2^dc_shift samples
    logic [15:0]         watchdog;       // sequencer bound, in sample times x 16
    logic [3:0]          loop_kp;        // carrier loop proportional gain, 2^-kp
    logic [3:0]          loop_ki;        // carrier loop integral gain, 2^-ki
    logic [3:0]          drift_shift;    // drift filter, 2^-drift_shift
    logic                loop_en;        // carrier loop corrections to the NCO
    logic                slip_en;        // window slips from the drift estimate
  } fgr_cfg_t;

  // BURST PLAN (per slot, from the descriptor)
  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    fgr_mod_e            mod;
    logic [NTRAIN_W-1:0] n_train;
    logic [NSYM_W-1:0]   n_sym;
    logic [TAG_W-1:0]    tag;
  } fgr_plan_t;

  // CHAIN SAMPLE (fe, cfo and sync streams)
  typedef struct packed {
    logic [SIDX_W-1:0]   sidx;     // sample time
    logic [CHAIN_W-1:0]  chain;
    logic                first;    // first beat of the sample time
    logic                last;     // last beat of the sample time
    logic                en;       // chain enabled in chain_mask
    logic                sat;      // ADC rail code
    logic                clip;     // above the clipping level
    logic                blank;    // inside gain-step blanking
    fgr_cplx_t           x;
  } fgr_cs_t;

  // SYMBOL TAG
  typedef struct packed {
    logic [SLOT_W-1:0]                   slot;
    logic                                train;
    logic [NSYM_W-1:0]                   idx;     // training or data index
    logic                                last;    // last symbol of the burst
    logic                                drop;
    logic [MAX_CHAINS-1:0][EXP_W-1:0]    exp;     // per-chain output exponent
  } fgr_tag_t;

  // SYMBOL WINDOW (sync to fft and ctl)
  typedef struct packed {
    fgr_tag_t                            tag;
    logic [SIDX_W-1:0]                   wend;    // sample time of the window's last sample
    logic [LOG2_LIMIT:0]                 base;    // ring address of the first body sample
    logic [MAX_CHAINS-1:0][3:0]          lead;    // per-chain leading-zero count of the window peak
  } fgr_win_t;

  // FFT OUTPUT TONE (fft to est)
  typedef struct packed {
    fgr_tag_t            tag;
    logic [CHAIN_W-1:0]  chain;
    logic [TONE_W-1:0]   tone;
    logic                last;     // last tone of this chain's symbol
    fgr_cplx_t           y;
  } fgr_tone_t;

  // TRAINING ESTIMATE (est to eq), one per (entry, chain)
  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    logic [ENTRY_W-1:0]  entry;
    logic [CHAIN_W-1:0]  chain;
    logic                last;     // last beat of the burst's estimate
    fgr_cplx_t           a11;      // alpha H(k) path
    fgr_cplx_t           a12;      // beta H*(-k) path
    fgr_cplx_t           a21;
    fgr_cplx_t           a22;
  } fgr_est_t;

  // PILOT OBSERVATION (eq to pilot)
  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    logic [TONE_W-1:0]   tone;
    logic                first;
    logic                last;
    fgr_cplx_t           z;        // equalized pilot, reference removed
  } fgr_pil_t;

  // PILOT CORRECTION (pilot to eq)
  typedef struct packed {
    logic signed [ANGLE_W-1:0] phase;   // common phase
    logic signed [ANGLE_W-1:0] slope;   // phase per tone
  } fgr_pcorr_t;

  // LOOP OUTPUT (pilot to cfo and sync)
  typedef struct packed {
    logic [SLOT_W-1:0]         slot;
    logic signed [ANGLE_W-1:0] dphase;  // NCO phase step
    logic signed [NCO_W-1:0]   dinc;    // NCO increment trim
  } fgr_nco_corr_t;

  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    logic                late;     // slip one sample later, else earlier
  } fgr_slip_t;

  // EQUALIZED DATA TONE (eq to demap)
  typedef struct packed {
    fgr_tag_t             tag;
    fgr_mod_e             mod;
    logic [TONE_W-1:0]    tone;
    logic                 last;    // last data tone of the symbol
    logic [SCALE_W-1:0]   scale;
    fgr_cplx_t            x;
  } fgr_dtone_t;

  // LLR BEAT (demap to ctl)
  typedef struct packed {
    fgr_tag_t                               tag;
    logic [TONE_W-1:0]                      tone;
    logic                                   last;
    logic [LLR_PER_BEAT-1:0][LLR_W-1:0]     llr;
  } fgr_llr_t;

  // HELPERS
  function automatic int bits_per_tone(fgr_mod_e mod);
    case (mod)
      MOD_BPSK:   return 1;
      MOD_QPSK:   return 2;
      MOD_QAM16:  return 4;
      MOD_QAM64:  return 6;
      default:    return 8;
    endcase
  endfunction


  // UNIT VALUES
  // Negation saturates, so -(-32768) gives 32767.
  function automatic logic signed [15:0] neg16(logic signed [15:0] value);
    return (value == -16'sd32768) ? 16'sd32767 : -value;
  endfunction

  function automatic fgr_cplx_t conj16(fgr_cplx_t value);
    return '{re: value.re, im: neg16(value.im)};
  endfunction

  function automatic fgr_cplx_t unit_mul(fgr_cplx_t value, fgr_uv_e code);
    case (code)
      UV_P1:   return value;
      UV_M1:   return '{re: neg16(value.re), im: neg16(value.im)};
      UV_PJ:   return '{re: neg16(value.im), im: value.re};
      default: return '{re: value.im, im: neg16(value.re)};
    endcase
  endfunction

  function automatic fgr_uv_e unit_conj(fgr_uv_e code);
    case (code)
      UV_PJ:   return UV_MJ;
      UV_MJ:   return UV_PJ;
      default: return code;
    endcase
  endfunction

endpackage
