#ifndef ZQ_REGS_H
#define ZQ_REGS_H

#include <stdint.h>

/* A field is read with ZQ_GET(FIELD, word) and placed with ZQ_SET(FIELD, value). Masks are in
 * place, not shifted down. */
#define ZQ_GET(field, word) (((uint32_t)(word) & field##_MASK) >> field##_SHIFT)
#define ZQ_SET(field, value) (((uint32_t)(value) << field##_SHIFT) & field##_MASK)

/* BUS RESPONSES */
#define ZQ_RESP_OKAY   0x0u
#define ZQ_RESP_SLVERR 0x2u

/* REGISTER ADDRESSES */
#define ZQ_REG_ID          0x0000u /* RO */
#define ZQ_REG_BUILD       0x0004u /* RO */
#define ZQ_REG_CTRL        0x0008u /* RW */
#define ZQ_REG_STATUS      0x000Cu /* RO */
#define ZQ_REG_SWAP        0x0010u /* RW */
#define ZQ_REG_R_SWAP      0x0014u /* RO */
#define ZQ_REG_ROUND_START 0x0018u /* static */
#define ZQ_REG_TIMEOUT     0x001Cu /* static */
#define ZQ_REG_DEPTH       0x0020u /* static */
#define ZQ_REG_MAP_COUNTS  0x0024u /* RO */
#define ZQ_REG_WINDOW      0x0028u /* RO */
#define ZQ_REG_FB_LATENCY  0x002Cu /* RO */
#define ZQ_REG_VERSION     0x0030u /* RO */

/* Counters, all RO */
#define ZQ_REG_CNT_DUPLICATE      0x0040u
#define ZQ_REG_CNT_LATE           0x0044u
#define ZQ_REG_CNT_OUT_OF_RANGE   0x0048u
#define ZQ_REG_CNT_UNMAPPED       0x004Cu
#define ZQ_REG_CNT_EXTRA          0x0050u
#define ZQ_REG_CNT_OVERRUN        0x0054u
#define ZQ_REG_CNT_TIMEOUT        0x0058u
#define ZQ_REG_CNT_LEAK           0x005Cu
#define ZQ_REG_CNT_RESYNC         0x0060u
#define ZQ_REG_CNT_SKIPPED_ROUNDS 0x0064u
#define ZQ_REG_CNT_FRAMES         0x0068u
#define ZQ_REG_CNT_GAP_FRAMES     0x006Cu
#define ZQ_REG_CNT_DROPPED_ROUNDS 0x0070u
#define ZQ_REG_CNT_DISCARDED      0x0074u
#define ZQ_REG_CNT_REFUSED        0x0078u
#define ZQ_REG_CNT_SWAPS          0x007Cu
#define ZQ_REG_CNT_STAT_OVERFLOW  0x0080u
#define ZQ_REG_CNT_STAT_SKIPPED   0x0084u

#define ZQ_REG_CNT_BASE 0x0040u /* RO */
#define ZQ_CNT_COUNT    18u
#define ZQ_REG_CNT(i)   (ZQ_REG_CNT_BASE + 4u * (uint32_t)(i))

#define ZQ_REG_CHANNEL_MAP_BASE 0x0400u /* static */
#define ZQ_REG_CHANNEL_MAP(c)   (ZQ_REG_CHANNEL_MAP_BASE + 4u * (uint32_t)(c))

#define ZQ_REG_PARAM_BASE 0x4000u /* shadow */
#define ZQ_REG_PARAM(c, s, w) \
  (ZQ_REG_PARAM_BASE + 64u * (uint32_t)(c) + 16u * (uint32_t)(s) + 4u * (uint32_t)(w))

#define ZQ_REG_STATS_CTRL     0x0100u /* RW */
#define ZQ_REG_STATS_STATUS   0x0104u /* RO */
#define ZQ_REG_HIST_SELECT    0x0108u /* RW */
#define ZQ_REG_HIST_OFFSET    0x010Cu /* RW */
#define ZQ_REG_HIST_SHIFT     0x0110u /* RW */
#define ZQ_REG_CAPTURE_CTRL   0x0114u /* RW */
#define ZQ_REG_CAPTURE_STATUS 0x0118u /* RO */
#define ZQ_REG_MOMENT_SELECT  0x0120u /* RW */

#define ZQ_REG_MOMENT_BASE 0x0140u /* RO */
#define ZQ_REG_MOMENT(i)   (ZQ_REG_MOMENT_BASE + 4u * (uint32_t)(i))

#define ZQ_REG_HIST_BASE 0x8000u /* RO */
#define ZQ_REG_HIST(bin) (ZQ_REG_HIST_BASE + 4u * (uint32_t)(bin))

#define ZQ_REG_CAPTURE_BASE 0xC000u /* RO */
#define ZQ_REG_CAPTURE(n, w) (ZQ_REG_CAPTURE_BASE + 16u * (uint32_t)(n) + 4u * (uint32_t)(w))

/* ADC build only; these addresses are not listed in the IQ build */
#define ZQ_REG_FEEDLINE_BASE   0x0200u /* static */
#define ZQ_REG_FEEDLINE(f)     (ZQ_REG_FEEDLINE_BASE + 4u * (uint32_t)(f))
#define ZQ_REG_KERNEL_LEN_BASE 0x0210u /* shadow */
#define ZQ_REG_KERNEL_LEN(f)   (ZQ_REG_KERNEL_LEN_BASE + 4u * (uint32_t)(f))
#define ZQ_REG_KERNEL_SELECT   0x0220u /* RW */
#define ZQ_REG_KERNEL_DATA     0x0224u /* shadow */
#define ZQ_REG_OUT_OF_STEP     0x0228u /* W1C */
#define ZQ_REG_OUT_SHIFT_BASE  0x0280u /* shadow */
#define ZQ_REG_OUT_SHIFT(c)    (ZQ_REG_OUT_SHIFT_BASE + 4u * (uint32_t)(c))
#define ZQ_REG_FREQ_BASE       0x0300u /* static */
#define ZQ_REG_FREQ(c)         (ZQ_REG_FREQ_BASE + 4u * (uint32_t)(c))
#define ZQ_REG_PHASE_BASE      0x0380u /* static */
#define ZQ_REG_PHASE(c)        (ZQ_REG_PHASE_BASE + 4u * (uint32_t)(c))

/* Channels of the IQ build and of the ADC build */
#define ZQ_IQ_CHANNELS  256u
#define ZQ_ADC_CHANNELS 32u

/* ID */
#define ZQ_ID_VALUE 0x5A515244u

/* BUILD */
#define ZQ_BUILD_BUILD_SHIFT    0
#define ZQ_BUILD_BUILD_MASK     0x000000FFu
#define ZQ_BUILD_LANES_SHIFT    8
#define ZQ_BUILD_LANES_MASK     0x0000FF00u
#define ZQ_BUILD_CHANNELS_SHIFT 16
#define ZQ_BUILD_CHANNELS_MASK  0xFFFF0000u

#define ZQ_BUILD_IQ  0u
#define ZQ_BUILD_ADC 1u

#define ZQ_BUILD_VALUE_IQ  0x01000100u
#define ZQ_BUILD_VALUE_ADC 0x00200401u

/* CTRL */
#define ZQ_CTRL_ENABLE_SHIFT         0
#define ZQ_CTRL_ENABLE_MASK          0x00000001u
#define ZQ_CTRL_RESTART_SHIFT        1
#define ZQ_CTRL_RESTART_MASK         0x00000002u
#define ZQ_CTRL_CLEAR_COUNTERS_SHIFT 2
#define ZQ_CTRL_CLEAR_COUNTERS_MASK  0x00000004u

/* STATUS */
#define ZQ_STATUS_ENABLED_SHIFT      0
#define ZQ_STATUS_ENABLED_MASK       0x00000001u
#define ZQ_STATUS_DRAINED_SHIFT      1
#define ZQ_STATUS_DRAINED_MASK       0x00000002u
#define ZQ_STATUS_SWAP_PENDING_SHIFT 2
#define ZQ_STATUS_SWAP_PENDING_MASK  0x00000004u
#define ZQ_STATUS_ACTIVE_BANK_SHIFT  3
#define ZQ_STATUS_ACTIVE_BANK_MASK   0x00000008u

/* SWAP */
#define ZQ_SWAP_REQUEST_SHIFT 0
#define ZQ_SWAP_REQUEST_MASK  0x00000001u

/* R_SWAP */
#define ZQ_R_SWAP_ROUND_SHIFT 0
#define ZQ_R_SWAP_ROUND_MASK  0x0000FFFFu

/* ROUND_START */
#define ZQ_ROUND_START_ROUND_SHIFT 0
#define ZQ_ROUND_START_ROUND_MASK  0x0000FFFFu

/* TIMEOUT, in cycles, 0 refused */
#define ZQ_TIMEOUT_CYCLES_SHIFT 0
#define ZQ_TIMEOUT_CYCLES_MASK  0x00FFFFFFu
#define ZQ_TIMEOUT_RESET        0x00010000u

/* DEPTH, 1 to 16 */
#define ZQ_DEPTH_ROUNDS_SHIFT 0
#define ZQ_DEPTH_ROUNDS_MASK  0x0000001Fu
#define ZQ_DEPTH_MIN          1u
#define ZQ_DEPTH_MAX          16u

/* MAP_COUNTS */
#define ZQ_MAP_COUNTS_CHECK_COUNT_SHIFT 0
#define ZQ_MAP_COUNTS_CHECK_COUNT_MASK  0x000001FFu
#define ZQ_MAP_COUNTS_DATA_COUNT_SHIFT  16
#define ZQ_MAP_COUNTS_DATA_COUNT_MASK   0x01FF0000u

/* WINDOW */
#define ZQ_WINDOW_BASE_SHIFT 0
#define ZQ_WINDOW_BASE_MASK  0x0000FFFFu
#define ZQ_WINDOW_EMIT_SHIFT 16
#define ZQ_WINDOW_EMIT_MASK  0xFFFF0000u

/* FB_LATENCY */
#define ZQ_FB_LATENCY_CYCLES_SHIFT 0
#define ZQ_FB_LATENCY_CYCLES_MASK  0x000000FFu
#define ZQ_FB_LATENCY_IQ           24u
#define ZQ_FB_LATENCY_ADC          35u

/* VERSION, release 1.0 */
#define ZQ_VERSION_MINOR_SHIFT 0
#define ZQ_VERSION_MINOR_MASK  0x000000FFu
#define ZQ_VERSION_MAJOR_SHIFT 8
#define ZQ_VERSION_MAJOR_MASK  0x0000FF00u
#define ZQ_VERSION_VALUE       0x00000100u

/* CHANNEL_MAP ENTRY */
#define ZQ_MAP_QUBIT_SHIFT  0
#define ZQ_MAP_QUBIT_MASK   0x000000FFu
#define ZQ_MAP_INDEX_SHIFT  8
#define ZQ_MAP_INDEX_MASK   0x0000FF00u
#define ZQ_MAP_ROLE_SHIFT   16
#define ZQ_MAP_ROLE_MASK    0x00010000u
#define ZQ_MAP_ENABLE_SHIFT 31
#define ZQ_MAP_ENABLE_MASK  0x80000000u

#define ZQ_ROLE_CHECK 0u
#define ZQ_ROLE_DATA  1u

/* PARAMETER WINDOW */
#define ZQ_PARAM_WORDS  4u
#define ZQ_PARAM_STATES 3u

/* Word 0 */
#define ZQ_PARAM_MU_I_SHIFT 0
#define ZQ_PARAM_MU_I_MASK  0x0000FFFFu
#define ZQ_PARAM_MU_Q_SHIFT 16
#define ZQ_PARAM_MU_Q_MASK  0xFFFF0000u

/* Word 1 */
#define ZQ_PARAM_M11_SHIFT 0
#define ZQ_PARAM_M11_MASK  0x0000FFFFu
#define ZQ_PARAM_M21_SHIFT 16
#define ZQ_PARAM_M21_MASK  0xFFFF0000u

/* Word 2 */
#define ZQ_PARAM_M22_SHIFT     0
#define ZQ_PARAM_M22_MASK      0x0000FFFFu
#define ZQ_PARAM_SHIFT_SHIFT   16
#define ZQ_PARAM_SHIFT_MASK    0x001F0000u
#define ZQ_PARAM_FIELD_A_SHIFT 21
#define ZQ_PARAM_FIELD_A_MASK  0xFFE00000u

/* Word 3 */
#define ZQ_PARAM_K_SHIFT       0
#define ZQ_PARAM_K_MASK        0x000FFFFFu
#define ZQ_PARAM_FIELD_B_SHIFT 20
#define ZQ_PARAM_FIELD_B_MASK  0xFFF00000u

/* Channel fields within field A of state 0, placed with ZQ_SET(ZQ_PARAM_FIELD_A, ...) */
#define ZQ_PARAM_A_THREE_STATES_SHIFT 0
#define ZQ_PARAM_A_THREE_STATES_MASK  0x001u
#define ZQ_PARAM_A_LEAK_ENABLE_SHIFT  1
#define ZQ_PARAM_A_LEAK_ENABLE_MASK   0x002u
#define ZQ_PARAM_A_BIT_VALUE_SHIFT    2
#define ZQ_PARAM_A_BIT_VALUE_MASK     0x01Cu

/* Channel fields within field B, placed with ZQ_SET(ZQ_PARAM_FIELD_B, ...):
   llr_scale in state 0, leak_threshold in state 2 */
#define ZQ_PARAM_B_LLR_SCALE_SHIFT      0
#define ZQ_PARAM_B_LLR_SCALE_MASK       0x3FFu
#define ZQ_PARAM_B_LEAK_THRESHOLD_SHIFT 0
#define ZQ_PARAM_B_LEAK_THRESHOLD_MASK  0xFFFu

/* STATS_CTRL */
#define ZQ_STATS_CTRL_FREEZE_SHIFT        0
#define ZQ_STATS_CTRL_FREEZE_MASK         0x00000001u
#define ZQ_STATS_CTRL_CLEAR_MOMENTS_SHIFT 1
#define ZQ_STATS_CTRL_CLEAR_MOMENTS_MASK  0x00000002u
#define ZQ_STATS_CTRL_CLEAR_HIST_SHIFT    2
#define ZQ_STATS_CTRL_CLEAR_HIST_MASK     0x00000004u

/* STATS_STATUS */
#define ZQ_STATS_STATUS_CLEARING_MOMENTS_SHIFT 0
#define ZQ_STATS_STATUS_CLEARING_MOMENTS_MASK  0x00000001u
#define ZQ_STATS_STATUS_CLEARING_HIST_SHIFT    1
#define ZQ_STATS_STATUS_CLEARING_HIST_MASK     0x00000002u
#define ZQ_STATS_STATUS_FROZEN_SHIFT           2
#define ZQ_STATS_STATUS_FROZEN_MASK            0x00000004u

/* HIST_SELECT, state 3 takes every label */
#define ZQ_HIST_SELECT_CHANNEL_SHIFT 0
#define ZQ_HIST_SELECT_CHANNEL_MASK  0x000000FFu
#define ZQ_HIST_SELECT_STATE_SHIFT   8
#define ZQ_HIST_SELECT_STATE_MASK    0x00000300u
#define ZQ_HIST_STATE_ANY            3u

/* HIST_OFFSET, s16 each */
#define ZQ_HIST_OFFSET_I_SHIFT 0
#define ZQ_HIST_OFFSET_I_MASK  0x0000FFFFu
#define ZQ_HIST_OFFSET_Q_SHIFT 16
#define ZQ_HIST_OFFSET_Q_MASK  0xFFFF0000u

/* HIST_SHIFT */
#define ZQ_HIST_SHIFT_I_SHIFT 0
#define ZQ_HIST_SHIFT_I_MASK  0x0000000Fu
#define ZQ_HIST_SHIFT_Q_SHIFT 8
#define ZQ_HIST_SHIFT_Q_MASK  0x00000F00u

/* Histogram of 64 x 64 bins, bin 64 * y + x */
#define ZQ_HIST_AXIS_BINS 64u
#define ZQ_HIST_BINS      4096u
#define ZQ_HIST_BIN(x, y) (ZQ_HIST_AXIS_BINS * (uint32_t)(y) + (uint32_t)(x))

/* CAPTURE_CTRL */
#define ZQ_CAPTURE_CTRL_ARM_SHIFT     0
#define ZQ_CAPTURE_CTRL_ARM_MASK      0x00000001u
#define ZQ_CAPTURE_CTRL_FILTER_SHIFT  1
#define ZQ_CAPTURE_CTRL_FILTER_MASK   0x00000002u
#define ZQ_CAPTURE_CTRL_CHANNEL_SHIFT 8
#define ZQ_CAPTURE_CTRL_CHANNEL_MASK  0x0000FF00u

/* CAPTURE_STATUS */
#define ZQ_CAPTURE_STATUS_STORED_SHIFT  0
#define ZQ_CAPTURE_STATUS_STORED_MASK   0x000007FFu
#define ZQ_CAPTURE_STATUS_RUNNING_SHIFT 16
#define ZQ_CAPTURE_STATUS_RUNNING_MASK  0x00010000u

/* Capture record, words 0 to 3 */
#define ZQ_CAPTURE_RECORDS 1024u
#define ZQ_CAPTURE_WORDS   4u

#define ZQ_CAPTURE_I_SHIFT 0
#define ZQ_CAPTURE_I_MASK  0x0000FFFFu
#define ZQ_CAPTURE_Q_SHIFT 16
#define ZQ_CAPTURE_Q_MASK  0xFFFF0000u

#define ZQ_CAPTURE_CHANNEL_SHIFT  0
#define ZQ_CAPTURE_CHANNEL_MASK   0x000000FFu
#define ZQ_CAPTURE_ROUND_SHIFT    8
#define ZQ_CAPTURE_ROUND_MASK     0x00FFFF00u
#define ZQ_CAPTURE_PREPARED_SHIFT 24
#define ZQ_CAPTURE_PREPARED_MASK  0x03000000u
#define ZQ_CAPTURE_STATUS_SHIFT   26
#define ZQ_CAPTURE_STATUS_MASK    0x1C000000u
#define ZQ_CAPTURE_HARD_SHIFT     29
#define ZQ_CAPTURE_HARD_MASK      0x20000000u
#define ZQ_CAPTURE_LEAK_SHIFT     30
#define ZQ_CAPTURE_LEAK_MASK      0x40000000u
#define ZQ_CAPTURE_ERASURE_SHIFT  31
#define ZQ_CAPTURE_ERASURE_MASK   0x80000000u

#define ZQ_CAPTURE_LLR_SHIFT  0
#define ZQ_CAPTURE_LLR_MASK   0x000000FFu
#define ZQ_CAPTURE_BANK_SHIFT 8
#define ZQ_CAPTURE_BANK_MASK  0x00000100u

/* MOMENT_SELECT, state 3 refused */
#define ZQ_MOMENT_SELECT_CHANNEL_SHIFT 0
#define ZQ_MOMENT_SELECT_CHANNEL_MASK  0x000000FFu
#define ZQ_MOMENT_SELECT_STATE_SHIFT   8
#define ZQ_MOMENT_SELECT_STATE_MASK    0x00000300u

/* MOMENT snapshot: field f in words 2f (bits [31:0]) and 2f + 1 (bits [47:32], extended) */
#define ZQ_MOMENT_WORDS  12u
#define ZQ_MOMENT_FIELDS 6u
#define ZQ_MOMENT_COUNT  0u
#define ZQ_MOMENT_SUM_I  1u
#define ZQ_MOMENT_SUM_Q  2u
#define ZQ_MOMENT_SUM_II 3u
#define ZQ_MOMENT_SUM_QQ 4u
#define ZQ_MOMENT_SUM_IQ 5u

/* ADC BUILD */
#define ZQ_FEEDLINES     4u
#define ZQ_TONES         8u
#define ZQ_ADC_CHANNEL(f, t) (ZQ_TONES * (uint32_t)(f) + (uint32_t)(t))

/* FEEDLINE, static: 4 <= D <= 64, B >= 1, 240 <= B * D <= 4800 and
 * ceil(B * D / 4) + ZQ_ADC_TIMEOUT_MARGIN <= TIMEOUT */
#define ZQ_FEEDLINE_DECIM_SHIFT   0
#define ZQ_FEEDLINE_DECIM_MASK    0x0000007Fu
#define ZQ_FEEDLINE_BOXCARS_SHIFT 8
#define ZQ_FEEDLINE_BOXCARS_MASK  0x0007FF00u
#define ZQ_FEEDLINE_ALIGN_SHIFT   24
#define ZQ_FEEDLINE_ALIGN_MASK    0x1F000000u
#define ZQ_FEEDLINE_RESET         0x00003C04u
#define ZQ_DECIM_MIN              4u
#define ZQ_DECIM_MAX              64u
#define ZQ_WINDOW_MIN             240u
#define ZQ_WINDOW_MAX             4800u

/* TIMEOUT in the ADC build: at least ceil(W / 4) + ZQ_ADC_TIMEOUT_MARGIN, W the largest B * D */
#define ZQ_ADC_TIMEOUT_MARGIN 64u

/* KERNEL_LEN, shadow, 1 to 256 */
#define ZQ_KERNEL_LEN_TAPS_SHIFT 0
#define ZQ_KERNEL_LEN_TAPS_MASK  0x000001FFu
#define ZQ_KERNEL_LEN_RESET      1u
#define ZQ_KERNEL_LEN_MAX        256u

/* KERNEL_SELECT */
#define ZQ_KERNEL_SELECT_TAP_SHIFT      0
#define ZQ_KERNEL_SELECT_TAP_MASK       0x000000FFu
#define ZQ_KERNEL_SELECT_TONE_SHIFT     8
#define ZQ_KERNEL_SELECT_TONE_MASK      0x00000700u
#define ZQ_KERNEL_SELECT_FEEDLINE_SHIFT 12
#define ZQ_KERNEL_SELECT_FEEDLINE_MASK  0x00003000u

/* KERNEL_DATA, shadow, s16 each; the kernel memories are not reset */
#define ZQ_KERNEL_DATA_WI_SHIFT 0
#define ZQ_KERNEL_DATA_WI_MASK  0x0000FFFFu
#define ZQ_KERNEL_DATA_WQ_SHIFT 16
#define ZQ_KERNEL_DATA_WQ_MASK  0xFFFF0000u
#define ZQ_KERNEL_TAPS          256u

/* OUT_OF_STEP, W1C, one bit per feedline */
#define ZQ_OUT_OF_STEP_FEEDLINES_SHIFT 0
#define ZQ_OUT_OF_STEP_FEEDLINES_MASK  0x0000000Fu
#define ZQ_OUT_OF_STEP_FEEDLINE(f)     (1u << (uint32_t)(f))
#define ZQ_OUT_OF_STEP_LEADS           16u

/* OUT_SHIFT, shadow, 0 to 47 */
#define ZQ_OUT_SHIFT_VALUE_SHIFT 0
#define ZQ_OUT_SHIFT_VALUE_MASK  0x0000003Fu
#define ZQ_OUT_SHIFT_RESET       0u
#define ZQ_OUT_SHIFT_MAX         47u

/* FREQ and PHASE, static, 2^-32 cycle */
#define ZQ_FREQ_RESET  0u
#define ZQ_PHASE_RESET 0u

/* FRAME HEADER, bits [31:0] of beat 0 */
#define ZQ_HEADER_KIND_SHIFT  0
#define ZQ_HEADER_KIND_MASK   0x00000003u
#define ZQ_HEADER_COUNT_SHIFT 2
#define ZQ_HEADER_COUNT_MASK  0x000007FCu
#define ZQ_HEADER_ROUND_SHIFT 16
#define ZQ_HEADER_ROUND_MASK  0xFFFF0000u

#define ZQ_FRAME_DETECTOR 0u
#define ZQ_FRAME_FINAL    1u
#define ZQ_FRAME_GAP      2u

/* Entries per beat, and entries beside the header in beat 0. A gap frame carries its last round
 * in the place of entry 0. */
#define ZQ_FRAME_ENTRIES_PER_BEAT 4u
#define ZQ_FRAME_ENTRIES_BEAT0    2u
#define ZQ_FRAME_ENTRY_BITS       16u

/* FRAME ENTRY */
#define ZQ_ENTRY_VALUE_SHIFT   0
#define ZQ_ENTRY_VALUE_MASK    0x00FFu
#define ZQ_ENTRY_ERASURE_SHIFT 8
#define ZQ_ENTRY_ERASURE_MASK  0x0100u
#define ZQ_ENTRY_LEAK_SHIFT    9
#define ZQ_ENTRY_LEAK_MASK     0x0200u

/* RECORD STATUS */
#define ZQ_RECORD_NORMAL       0u
#define ZQ_RECORD_DUPLICATE    1u
#define ZQ_RECORD_LATE         2u
#define ZQ_RECORD_OUT_OF_RANGE 3u
#define ZQ_RECORD_UNMAPPED     4u
#define ZQ_RECORD_EXTRA        5u
#define ZQ_RECORD_OVERRUN      6u

/* ACCESSORS */
/* A moment field from its two snapshot words, sign-extended for SUM_I, SUM_Q and SUM_IQ */
static inline int64_t zq_moment_field(uint32_t low, uint32_t high)
{
  return (int64_t)(((uint64_t)high << 32) | (uint64_t)low);
}

static inline uint32_t zq_frame_beats(uint32_t entries)
{
  return (entries + ZQ_FRAME_ENTRIES_BEAT0 + ZQ_FRAME_ENTRIES_PER_BEAT - 1u) /
         ZQ_FRAME_ENTRIES_PER_BEAT;
}

static inline int8_t zq_entry_value(uint16_t entry)
{
  return (int8_t)(uint8_t)(entry & ZQ_ENTRY_VALUE_MASK);
}

/* Signed fields (mu, m, k, leak_threshold) of 1 to 31 bits */
static inline int32_t zq_sign_extend(uint32_t value, unsigned bits)
{
  uint32_t sign = 1u << (bits - 1u);
  uint32_t field = value & ((sign << 1) - 1u);
  return (int32_t)(field ^ sign) - (int32_t)sign;
}

#endif
