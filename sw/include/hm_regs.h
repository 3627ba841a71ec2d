/* Haramosh-OFDMRX register map */

#ifndef HM_REGS_H
#define HM_REGS_H

#include <stdint.h>

/* Register offsets */
#define HM_REG_ID                  0x000u
#define HM_REG_BUILD               0x004u
#define HM_REG_CTRL                0x008u
#define HM_REG_STATUS              0x00Cu
#define HM_REG_IRQ_STATUS          0x010u
#define HM_REG_IRQ_ENABLE          0x014u
#define HM_REG_REPLAY_STATUS       0x018u
#define HM_REG_AGC                 0x020u
#define HM_REG_DROP                0x024u
#define HM_REG_BURST_TIMEOUT       0x028u
#define HM_REG_REPLAY_TIMEOUT      0x02Cu
#define HM_REG_ACQ_LOCK            0x030u
#define HM_REG_CFG_TAG             0x040u
#define HM_REG_CFG_FFT             0x044u
#define HM_REG_CFG_ANT             0x048u
#define HM_REG_CFG_BAND            0x04Cu
#define HM_REG_CFG_MOD             0x050u
#define HM_REG_CFG_SYMBOLS         0x054u
#define HM_REG_CFG_ACQ             0x058u
#define HM_REG_CFG_DET             0x05Cu
#define HM_REG_CFG_PILOT(i)        (0x080u + 4u * (unsigned)(i))
#define HM_REG_CNT_BURSTS          0x100u
#define HM_REG_CNT_FALSE_ALARMS    0x104u
#define HM_REG_CNT_MISSING_LOCKS   0x108u
#define HM_REG_CNT_ABORTS          0x10Cu
#define HM_REG_CNT_DROPPED_SYMBOLS 0x110u
#define HM_REG_CNT_ANT_DROPS       0x114u
#define HM_REG_CNT_OVERFLOWS       0x118u
#define HM_REG_CNT_REJECTS         0x11Cu
#define HM_REG_CNT_CLIPS(i)        (0x120u + 4u * (unsigned)(i))
#define HM_REG_CNT_REPLAY_TIMEOUTS 0x130u
#define HM_REG_CNT_COHERENCE_FAILS 0x134u
#define HM_REG_CNT_CHEST_ERRORS    0x138u
#define HM_REG_LB_ID               0x140u
#define HM_REG_LB_START            0x144u
#define HM_REG_LB_COARSE           0x148u
#define HM_REG_LB_FREQ             0x14Cu
#define HM_REG_LB_RESULT           0x150u
#define HM_REG_ANT_POWER(i)        (0x160u + 4u * (unsigned)(i))

#define HM_PILOT_PAIRS_MAX 16u
#define HM_OCC_HALF_MIN    32u

/* Field helpers */
#define HM_FIELD_MASK(name)       (HM_##name##_MASK << HM_##name##_SHIFT)
#define HM_FIELD_GET(name, value) (((value) >> HM_##name##_SHIFT) & HM_##name##_MASK)
#define HM_FIELD_SET(name, value) (((uint32_t)(value) & HM_##name##_MASK) << HM_##name##_SHIFT)

/* ID */
#define HM_ID_MINOR_SHIFT 0u
#define HM_ID_MINOR_MASK  0xFFu
#define HM_ID_MAJOR_SHIFT 8u
#define HM_ID_MAJOR_MASK  0xFFu
#define HM_ID_CODE_SHIFT  16u
#define HM_ID_CODE_MASK   0xFFFFu
#define HM_ID_RESET       0x484D0100u

/* BUILD */
#define HM_BUILD_ANTENNAS_SHIFT     0u
#define HM_BUILD_ANTENNAS_MASK      0x7u
#define HM_BUILD_FFT_MAX_LOG2_SHIFT 4u
#define HM_BUILD_FFT_MAX_LOG2_MASK  0xFu
#define HM_BUILD_REPLAY_LOG2_SHIFT  8u
#define HM_BUILD_REPLAY_LOG2_MASK   0x1Fu
#define HM_BUILD_RING_LOG2_SHIFT    16u
#define HM_BUILD_RING_LOG2_MASK     0x1Fu
#define HM_BUILD_LARGE              0x000C0EB4u
#define HM_BUILD_SMALL              0x000A0C92u

/* CTRL */
#define HM_CTRL_ENABLE_SHIFT 0u
#define HM_CTRL_ENABLE_MASK  0x1u
#define HM_CTRL_COMMIT_SHIFT 1u
#define HM_CTRL_COMMIT_MASK  0x1u
#define HM_CTRL_CLEAR_SHIFT  2u
#define HM_CTRL_CLEAR_MASK   0x1u
#define HM_CTRL_RESET        0x00000000u

/* STATUS */
#define HM_STATUS_COMMIT_BUSY_SHIFT    0u
#define HM_STATUS_COMMIT_BUSY_MASK     0x1u
#define HM_STATUS_COMMIT_WAITING_SHIFT 1u
#define HM_STATUS_COMMIT_WAITING_MASK  0x1u
#define HM_STATUS_RESULT_SHIFT         2u
#define HM_STATUS_RESULT_MASK          0x3u
#define HM_STATUS_REASON_SHIFT         4u
#define HM_STATUS_REASON_MASK          0x1Fu
#define HM_STATUS_ACTIVE_SLOT_SHIFT    12u
#define HM_STATUS_ACTIVE_SLOT_MASK     0x3u
#define HM_STATUS_SEQ_STATE_SHIFT      16u
#define HM_STATUS_SEQ_STATE_MASK       0x7u
#define HM_STATUS_STREAMING_SHIFT      19u
#define HM_STATUS_STREAMING_MASK       0x1u
#define HM_STATUS_ANT_DROPPED_SHIFT    20u
#define HM_STATUS_ANT_DROPPED_MASK     0xFu
#define HM_STATUS_ANT_STALLED_SHIFT    24u
#define HM_STATUS_ANT_STALLED_MASK     0xFu
#define HM_STATUS_SLOT_HELD_SHIFT      28u
#define HM_STATUS_SLOT_HELD_MASK       0xFu
#define HM_STATUS_RESET                0x00000000u

/* REPLAY_STATUS */
#define HM_REPLAY_STATUS_STORE_FREE_SHIFT 0u
#define HM_REPLAY_STATUS_STORE_FREE_MASK  0x7FFFu
#define HM_REPLAY_STATUS_PENDING_SHIFT    16u
#define HM_REPLAY_STATUS_PENDING_MASK     0x1u
#define HM_REPLAY_STATUS_RESET_LARGE      0x00004000u
#define HM_REPLAY_STATUS_RESET_SMALL      0x00001000u

/* STATUS.RESULT values */
#define HM_RESULT_NONE     0u
#define HM_RESULT_APPLIED  1u
#define HM_RESULT_REJECTED 2u

/* STATUS.SEQ_STATE values */
#define HM_SEQ_IDLE    0u
#define HM_SEQ_ACQUIRE 1u
#define HM_SEQ_FINE    2u
#define HM_SEQ_ADMIT   3u

/* Commit rejection reasons */
#define HM_REASON_NONE          0u
#define HM_REASON_FFT_SIZE      1u
#define HM_REASON_PREFIX        2u
#define HM_REASON_PERIOD        3u
#define HM_REASON_ANT_MASK      4u
#define HM_REASON_FFT_SLOTS     5u
#define HM_REASON_OCC_HALF      6u
#define HM_REASON_PILOT_COUNT   7u
#define HM_REASON_PILOT_RANGE   8u
#define HM_REASON_PILOT_OVERLAP 9u
#define HM_REASON_PILOT_SPAN    10u
#define HM_REASON_MODULATION    11u
#define HM_REASON_SYMBOLS       12u
#define HM_REASON_TRACK_PERIOD  13u
#define HM_REASON_SMOOTH_SPAN   14u
#define HM_REASON_ACQ_WINDOW    15u
#define HM_REASON_REPLAY_FIT    16u
#define HM_REASON_REPLAY_SLOT   17u
#define HM_REASON_BUSY          18u
#define HM_REASON_PLATEAU       19u
#define HM_REASON_NARROW_BAND   20u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define HM_IRQ_COMMIT_APPLIED  (1u << 0)
#define HM_IRQ_COMMIT_REJECTED (1u << 1)
#define HM_IRQ_BURST_ADMITTED  (1u << 2)
#define HM_IRQ_MISSING_LOCK    (1u << 3)
#define HM_IRQ_FALSE_ALARM     (1u << 4)
#define HM_IRQ_BURST_ABORT     (1u << 5)
#define HM_IRQ_ANT_DROP        (1u << 6)
#define HM_IRQ_OVERFLOW        (1u << 7)
#define HM_IRQ_FALLBACK        (1u << 8)
#define HM_IRQ_BURST_DONE      (1u << 9)
#define HM_IRQ_ALL             0x3FFu

/* AGC */
#define HM_AGC_TARGET_SHIFT 0u
#define HM_AGC_TARGET_MASK  0xFFFFu
#define HM_AGC_STEP_SHIFT   16u
#define HM_AGC_STEP_MASK    0xFu
#define HM_AGC_ENABLE_SHIFT 31u
#define HM_AGC_ENABLE_MASK  0x1u
#define HM_AGC_RESET        0x80011000u

/* DROP */
#define HM_DROP_STALL_TIMEOUT_SHIFT 0u
#define HM_DROP_STALL_TIMEOUT_MASK  0xFFFFu
#define HM_DROP_CLIP_LIMIT_SHIFT    16u
#define HM_DROP_CLIP_LIMIT_MASK     0xFFu
#define HM_DROP_RESET               0x00080100u

/* BURST_TIMEOUT, REPLAY_TIMEOUT and ACQ_LOCK */
#define HM_TIMEOUT_MASK         0xFFFFFFu
#define HM_BURST_TIMEOUT_RESET  0x00010000u
#define HM_REPLAY_TIMEOUT_RESET 0x00010000u
#define HM_ACQ_LOCK_MASK        0xFFFFu
#define HM_ACQ_LOCK_RESET       0x00004000u

/* Shortest nonzero REPLAY_TIMEOUT for n_act antennas at N = 2^log2. A
   smaller nonzero value acts as this limit of the active set. */
#define HM_REPLAY_TIMEOUT_MARGIN 256u
#define HM_REPLAY_TIMEOUT_LIMIT(n_act, log2) \
  ((((n_act) + 2u) << (log2)) + HM_REPLAY_TIMEOUT_MARGIN)

/* CFG_TAG */
#define HM_CFG_TAG_SHIFT 0u
#define HM_CFG_TAG_MASK  0xFFu
#define HM_CFG_TAG_RESET 0x00000000u

/* CFG_FFT */
#define HM_CFG_FFT_LOG2_SHIFT 0u
#define HM_CFG_FFT_LOG2_MASK  0xFu
#define HM_CFG_CP_LEN_SHIFT   16u
#define HM_CFG_CP_LEN_MASK    0x3FFu
#define HM_CFG_FFT_RESET      0x00100007u

/* CFG_ANT */
#define HM_CFG_SAMPLE_PERIOD_SHIFT 0u
#define HM_CFG_SAMPLE_PERIOD_MASK  0x7Fu
#define HM_CFG_ANT_MASK_SHIFT      8u
#define HM_CFG_ANT_MASK_MASK       0xFu
#define HM_CFG_ANT_RESET_LARGE     0x00000F04u
#define HM_CFG_ANT_RESET_SMALL     0x00000304u

/* CFG_BAND */
#define HM_CFG_OCC_HALF_SHIFT    0u
#define HM_CFG_OCC_HALF_MASK     0x3FFu
#define HM_CFG_PILOT_PAIRS_SHIFT 16u
#define HM_CFG_PILOT_PAIRS_MASK  0x1Fu
#define HM_CFG_BAND_RESET        0x00040034u

/* CFG_MOD */
#define HM_CFG_MODULATION_SHIFT   0u
#define HM_CFG_MODULATION_MASK    0x7u
#define HM_CFG_BLOCK_MODE_SHIFT   8u
#define HM_CFG_BLOCK_MODE_MASK    0x1u
#define HM_CFG_SMOOTH_SPAN_SHIFT  16u
#define HM_CFG_SMOOTH_SPAN_MASK   0x7u
#define HM_CFG_TRACK_PERIOD_SHIFT 24u
#define HM_CFG_TRACK_PERIOD_MASK  0xFu
#define HM_CFG_MOD_RESET          0x04030001u

/* Modulation codes */
#define HM_MOD_BPSK   0u
#define HM_MOD_QPSK   1u
#define HM_MOD_QAM16  2u
#define HM_MOD_QAM64  3u
#define HM_MOD_QAM256 4u

/* CFG_SYMBOLS */
#define HM_CFG_NUM_SYMBOLS_SHIFT 0u
#define HM_CFG_NUM_SYMBOLS_MASK  0x3FFu
#define HM_CFG_SYMBOLS_RESET     0x00000010u

/* CFG_ACQ */
#define HM_CFG_ACQ_WINDOW_SHIFT  0u
#define HM_CFG_ACQ_WINDOW_MASK   0x1Fu
#define HM_CFG_DET_PLATEAU_SHIFT 8u
#define HM_CFG_DET_PLATEAU_MASK  0xFFu
#define HM_CFG_ACQ_RESET         0x00001010u

/* CFG_DET */
#define HM_CFG_DET_THRESHOLD_SHIFT 0u
#define HM_CFG_DET_THRESHOLD_MASK  0xFFFFu
#define HM_CFG_DET_RESET           0x00004000u

/* CFG_PILOTi, an 11-bit two's complement subcarrier index */
#define HM_CFG_PILOT_BIN_SHIFT 0u
#define HM_CFG_PILOT_BIN_MASK  0x7FFu
#define HM_CFG_PILOT0_RESET    0x000007D5u
#define HM_CFG_PILOT1_RESET    0x000007F1u
#define HM_CFG_PILOT2_RESET    0x0000000Eu
#define HM_CFG_PILOT3_RESET    0x0000002Au

/* LB_ID */
#define HM_LB_ID_BURST_SHIFT 0u
#define HM_LB_ID_BURST_MASK  0xFFu
#define HM_LB_ID_SLOT_SHIFT  8u
#define HM_LB_ID_SLOT_MASK   0x3u
#define HM_LB_ID_TAG_SHIFT   16u
#define HM_LB_ID_TAG_MASK    0xFFu
#define HM_LB_ID_VALID_SHIFT 31u
#define HM_LB_ID_VALID_MASK  0x1u

/* LB_RESULT */
#define HM_LB_RESULT_SYMBOLS_SHIFT  0u
#define HM_LB_RESULT_SYMBOLS_MASK   0x3FFu
#define HM_LB_RESULT_CAUSE_SHIFT    16u
#define HM_LB_RESULT_CAUSE_MASK     0x7u
#define HM_LB_RESULT_FALLBACK_SHIFT 19u
#define HM_LB_RESULT_FALLBACK_MASK  0x1u
#define HM_LB_RESULT_ANT_DROP_SHIFT 20u
#define HM_LB_RESULT_ANT_DROP_MASK  0x1u
#define HM_LB_RESULT_DONE_SHIFT     21u
#define HM_LB_RESULT_DONE_MASK      0x1u
#define HM_LB_RESULT_SNR_SHIFT      24u
#define HM_LB_RESULT_SNR_MASK       0xFFu

/* ANT_POWERi */
#define HM_ANT_POWER_SHIFT 0u
#define HM_ANT_POWER_MASK  0xFFFFu

/* LB_RESULT.CAUSE values */
#define HM_CUT_NONE     0u
#define HM_CUT_PREEMPT  1u
#define HM_CUT_OVERFLOW 2u
#define HM_CUT_ANTENNAS 3u
#define HM_CUT_TIMEOUT  4u
#define HM_CUT_REPLAY   5u
#define HM_CUT_COHERENCE 6u

#endif
