#ifndef FGR_REGS_H
#define FGR_REGS_H

/* ADDRESSES */
#define FGR_REG_ID                   0x000u
#define FGR_REG_CTRL                 0x004u
#define FGR_REG_STATUS               0x008u
#define FGR_REG_SAMPLE_CNT           0x00Cu
#define FGR_REG_CFG0                 0x010u
#define FGR_REG_CFG1                 0x014u
#define FGR_REG_CFG2                 0x018u
#define FGR_REG_CFG3                 0x01Cu
#define FGR_REG_CFG4                 0x020u
#define FGR_REG_CFG5                 0x024u
#define FGR_REG_TEMPLATE0            0x030u
#define FGR_REG_DESC0                0x040u
#define FGR_REG_DESC1                0x044u
#define FGR_REG_DESC2                0x048u
#define FGR_REG_DESC3                0x04Cu
#define FGR_REG_PUSH                 0x050u
#define FGR_REG_QSTAT                0x054u
#define FGR_REG_IRQ_STATUS           0x060u
#define FGR_REG_IRQ_ENABLE           0x064u
#define FGR_REG_CNT_REFUSED          0x070u
#define FGR_REG_CNT_ADC_OVR          0x074u
#define FGR_REG_CNT_BUF_OVR          0x078u
#define FGR_REG_CNT_FFT_SAT          0x07Cu
#define FGR_REG_CNT_TRIG             0x080u
#define FGR_REG_CNT_REJECT           0x084u
#define FGR_REG_CNT_TIMEOUT          0x088u
#define FGR_REG_CNT_ABORT            0x08Cu
#define FGR_REG_CHAIN_W0             0x0C0u
#define FGR_REG_CHAIN_NF0            0x0C4u
#define FGR_REG_TMAP0                0x800u
#define FGR_CHAIN_STRIDE             8u
#define FGR_CHAIN_REGS               4u
#define FGR_TMAP_WORDS               512u
#define FGR_TEMPLATE_WORDS           4u

/* ID */
#define FGR_ID_MAGIC                 0x4647u
#define FGR_ID_VERSION               0x1u
#define FGR_ID_CHAINS_LSB            0u
#define FGR_ID_LOG2_LSB              4u
#define FGR_ID_VERSION_LSB           8u
#define FGR_ID_MAGIC_LSB             16u

/* CTRL, WRITE 1 TO REQUEST */
#define FGR_CTRL_COMMIT              0u
#define FGR_CTRL_ABORT               1u
#define FGR_CTRL_FLUSH               2u
#define FGR_CTRL_CLR_CNT             3u

/* STATUS */
#define FGR_STATUS_COMMIT_PEND       0u
#define FGR_STATUS_BANK              1u
#define FGR_STATUS_BUSY              2u
#define FGR_STATUS_HOLD              3u
#define FGR_STATUS_SEQ_LSB           4u
#define FGR_STATUS_SEQ_W             4u
#define FGR_STATUS_SLOT_LSB          8u
#define FGR_STATUS_SLOT_W            2u

/* SEQUENCER STATES IN STATUS */
#define FGR_SEQ_IDLE                 0u
#define FGR_SEQ_SWAP                 1u
#define FGR_SEQ_WAIT                 2u
#define FGR_SEQ_SEARCH               3u
#define FGR_SEQ_GRACE                4u
#define FGR_SEQ_ACQ                  5u

/* CFG0 */
#define FGR_CFG0_FFT_LOG2_LSB        0u
#define FGR_CFG0_FFT_LOG2_W          4u
#define FGR_CFG0_CP_LSB              4u
#define FGR_CFG0_CP_W                8u
#define FGR_CFG0_CHAIN_MASK_LSB      12u
#define FGR_CFG0_CHAIN_MASK_W        4u
#define FGR_CFG0_STF_REPS_LSB        16u
#define FGR_CFG0_STF_REPS_W          5u

/* LEGAL BANK */
#define FGR_FFT_LOG2_MIN             6u
#define FGR_CP_MIN                   8u
#define FGR_STF_REPS_MIN             8u
#define FGR_STF_REPS_MAX             16u

/* CFG1 */
#define FGR_CFG1_DET_THRESH_LSB      0u
#define FGR_CFG1_DET_THRESH_W        8u
#define FGR_CFG1_DET_PLATEAU_LSB     8u
#define FGR_CFG1_DET_PLATEAU_W       8u
#define FGR_CFG1_DET_CW_LSB          16u
#define FGR_CFG1_DET_CW_W            8u
#define FGR_CFG1_BLANK_LEN_LSB       24u
#define FGR_CFG1_BLANK_LEN_W         8u

/* CFG2 */
#define FGR_CFG2_SAT_LIMIT_LSB       0u
#define FGR_CFG2_SAT_LIMIT_W         8u
#define FGR_CFG2_IMG_CFO_LIMIT_LSB   8u
#define FGR_CFG2_IMG_CFO_LIMIT_W     16u
#define FGR_CFG2_FP_FRAC_LSB         24u
#define FGR_CFG2_FP_FRAC_W           4u

/* CFG3 */
#define FGR_CFG3_FP_WINDOW_LSB       0u
#define FGR_CFG3_FP_WINDOW_W         6u
#define FGR_CFG3_BACKOFF_LSB         8u
#define FGR_CFG3_BACKOFF_W           6u
#define FGR_CFG3_LMS_MU_LSB          16u
#define FGR_CFG3_LMS_MU_W            4u
#define FGR_CFG3_LMS_LEAK_LSB        20u
#define FGR_CFG3_LMS_LEAK_W          4u
#define FGR_CFG3_SMOOTH_LSB          24u
#define FGR_CFG3_SMOOTH_W            3u

/* CFG4 */
#define FGR_CFG4_IQ_MU_LSB           0u
#define FGR_CFG4_IQ_MU_W             4u
#define FGR_CFG4_DC_SHIFT_LSB        4u
#define FGR_CFG4_DC_SHIFT_W          4u
#define FGR_CFG4_WATCHDOG_LSB        16u
#define FGR_CFG4_WATCHDOG_W          16u

/* CFG5 */
#define FGR_CFG5_LOOP_KP_LSB         0u
#define FGR_CFG5_LOOP_KP_W           4u
#define FGR_CFG5_LOOP_KI_LSB         4u
#define FGR_CFG5_LOOP_KI_W           4u
#define FGR_CFG5_DRIFT_SHIFT_LSB     8u
#define FGR_CFG5_DRIFT_SHIFT_W       4u
#define FGR_CFG5_LOOP_EN             16u
#define FGR_CFG5_SLIP_EN             17u
#define FGR_CFG_WORDS                6u

/* DESC2 */
#define FGR_DESC2_MOD_LSB            0u
#define FGR_DESC2_MOD_W              3u
#define FGR_DESC2_NTRAIN_LSB         4u
#define FGR_DESC2_NTRAIN_W           3u
#define FGR_DESC2_NSYM_LSB           16u
#define FGR_DESC2_NSYM_W             12u
#define FGR_DESC3_TAG_W              16u
#define FGR_NTRAIN_MAX               4u
#define FGR_MOD_MAX                  4u

/* QSTAT */
#define FGR_QSTAT_COUNT_LSB          0u
#define FGR_QSTAT_COUNT_W            4u
#define FGR_QSTAT_FULL               4u
#define FGR_QSTAT_EMPTY              5u

/* INTERRUPTS */
#define FGR_IRQ_RECORD               0u
#define FGR_IRQ_REFUSED              1u
#define FGR_IRQ_ADC_OVR              2u
#define FGR_IRQ_BUF_OVR              3u
#define FGR_IRQ_FFT_SAT              4u
#define FGR_IRQ_COMMIT               5u
#define FGR_IRQ_EMPTY                6u
#define FGR_IRQ_W                    7u

/* TMAP WORD */
#define FGR_TMAP_KIND_LSB            0u
#define FGR_TMAP_PILOT_LSB           2u
#define FGR_TMAP_LTF_LSB             4u
#define FGR_TMAP_FIELD_W             2u

/* STATUS RECORD BEATS */
#define FGR_REC_BEAT_HEAD            0u
#define FGR_REC_BEAT_COUNT           1u
#define FGR_REC_BEAT_MEAS            2u
#define FGR_REC_BEAT_CHAIN0          3u
#define FGR_REC_BEAT_NOISE           7u
#define FGR_REC_TAG_LSB              0u
#define FGR_REC_STATUS_LSB           16u
#define FGR_REC_CAUSE_LSB            20u
#define FGR_REC_SIDX_LSB             32u
#define FGR_REC_NSYM_LSB             0u
#define FGR_REC_MOD_LSB              16u
#define FGR_REC_NTRAIN_LSB           20u
#define FGR_REC_LLR_LSB              32u
#define FGR_REC_CFO_LSB              0u
#define FGR_REC_EVM_LSB              32u
#define FGR_REC_IMG_OFF              48u
#define FGR_REC_W_LSB                0u
#define FGR_REC_RATIO_LSB            32u
#define FGR_REC_NOISE_W              16u
#define FGR_REC_NOISE_MANT_W         14u
#define FGR_REC_NOISE_SCALE_LSB      14u

/* LLR BEAT AND BUFFER */
#define FGR_LLR_TONE_LSB             48u
#define FGR_LLR_BUF_DEPTH            512u

/* RESET VALUES OF THE CONFIGURATION */
#define FGR_CFG0_RESET               0x000A1106u
#define FGR_CFG1_RESET               0x10601030u
#define FGR_CFG2_RESET               0x0CFC0008u
#define FGR_CFG3_RESET               0x02840820u
#define FGR_CFG4_RESET               0x04000084u
#define FGR_CFG5_RESET               0x00030362u

#define FGR_MIN_NULL_TONES           4u

/* STATUS RECORD CODES */
#define FGR_ST_DONE                  0u
#define FGR_ST_TIMEOUT               1u
#define FGR_ST_TRUNCATED             2u
#define FGR_ST_SATURATED             3u
#define FGR_ST_ABORTED               4u
#define FGR_CAUSE_NONE               0u
#define FGR_CAUSE_FW_ABORT           1u
#define FGR_CAUSE_FLUSH              2u
#define FGR_CAUSE_WATCHDOG           3u
#define FGR_CAUSE_OVERFLOW           4u
#define FGR_CAUSE_ADC_OVR            5u
#define FGR_CAUSE_BUF_OVR            6u
#define FGR_CAUSE_GAIN_STEP          7u
#define FGR_CAUSE_PREAMBLE           8u
#define FGR_CAUSE_LOST               9u
#define FGR_CAUSE_NO_TIMING          10u

/* MODULATION AND TONE CODES */
#define FGR_MOD_BPSK                 0u
#define FGR_MOD_QPSK                 1u
#define FGR_MOD_QAM16                2u
#define FGR_MOD_QAM64                3u
#define FGR_MOD_QAM256               4u
#define FGR_TONE_NULL                0u
#define FGR_TONE_DATA                1u
#define FGR_TONE_PILOT               2u
#define FGR_UV_P1                    0u
#define FGR_UV_M1                    1u
#define FGR_UV_PJ                    2u
#define FGR_UV_MJ                    3u

/* QUEUE AND STREAM */
#define FGR_QUEUE_DEPTH              8u
#define FGR_REC_BEATS                8u
#define FGR_LLR_W                    6u
#define FGR_LLR_PER_BEAT             8u

#define FGR_REG_CHAIN_W(c)  (FGR_REG_CHAIN_W0 + FGR_CHAIN_STRIDE * (c))
#define FGR_REG_CHAIN_NF(c) (FGR_REG_CHAIN_NF0 + FGR_CHAIN_STRIDE * (c))
#define FGR_REG_TMAP(t)     (FGR_REG_TMAP0 + 4u * (t))
#define FGR_REG_TEMPLATE(w) (FGR_REG_TEMPLATE0 + 4u * (w))
#define FGR_FIELD(value, lsb, width) (((value) >> (lsb)) & ((1u << (width)) - 1u))

#endif
