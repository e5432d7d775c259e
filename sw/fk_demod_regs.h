#ifndef FK_DEMOD_REGS_H
#define FK_DEMOD_REGS_H

/* waveform and limits */
#define FK_DEMOD_CHIPS 64u
#define FK_DEMOD_ROWS 64u
#define FK_DEMOD_METRIC_W 6u
#define FK_DEMOD_METRIC_ERASED 20u
#define FK_DEMOD_BURST_SYMS_MIN 1u
#define FK_DEMOD_BURST_SYMS_MAX 1008u
#define FK_DEMOD_PRE_REPS_MAX 63u
#define FK_DEMOD_REPS_MIN 1u
#define FK_DEMOD_REPS_MAX 15u
#define FK_DEMOD_REPS_SLACK 10u
#define FK_DEMOD_BUFFER_BEATS 16u
#define FK_DEMOD_LATENCY 57u

/* R must be at least K_det + P + K_a + 10 after every write of the four */
#define FK_DEMOD_REPS_OK(pre, det, pull, amp)                                                      \
  ((unsigned)(pre) >= (unsigned)(det) + (unsigned)(pull) + (unsigned)(amp) + FK_DEMOD_REPS_SLACK)

/* s_axis sample */
#define FK_DEMOD_SAMPLE_I_SHIFT 0u
#define FK_DEMOD_SAMPLE_I_MASK 0x00000FFFu
#define FK_DEMOD_SAMPLE_Q_SHIFT 16u
#define FK_DEMOD_SAMPLE_Q_MASK 0x0FFF0000u
#define FK_DEMOD_SAMPLE(i, q)                                                                      \
  ((((unsigned)(i) << FK_DEMOD_SAMPLE_I_SHIFT) & FK_DEMOD_SAMPLE_I_MASK) |                         \
   (((unsigned)(q) << FK_DEMOD_SAMPLE_Q_SHIFT) & FK_DEMOD_SAMPLE_Q_MASK))

/* registers */
#define FK_DEMOD_ID 0x000u
#define FK_DEMOD_CTRL 0x004u
#define FK_DEMOD_BURST_SYMS 0x008u
#define FK_DEMOD_CODE_SLOT 0x00Cu
#define FK_DEMOD_PRE_REPS 0x010u
#define FK_DEMOD_DET_REPS 0x014u
#define FK_DEMOD_PULL_REPS 0x018u
#define FK_DEMOD_AMP_REPS 0x01Cu
#define FK_DEMOD_THRESH 0x020u
#define FK_DEMOD_TIMING_ACQ 0x024u
#define FK_DEMOD_TIMING_TRK 0x028u
#define FK_DEMOD_CARRIER_ACQ 0x02Cu
#define FK_DEMOD_CARRIER_TRK 0x030u
#define FK_DEMOD_STATUS 0x040u
#define FK_DEMOD_FREQ_EST 0x044u
#define FK_DEMOD_AMPLITUDE 0x048u
#define FK_DEMOD_NOISE_SUM 0x04Cu
#define FK_DEMOD_GAIN 0x050u
#define FK_DEMOD_DETECTS 0x060u
#define FK_DEMOD_FALSE_DETECTS 0x064u
#define FK_DEMOD_BURSTS 0x068u
#define FK_DEMOD_OVERFLOWS 0x06Cu

/* ID */
#define FK_DEMOD_ID_RESET 0x464B0240u

/* CTRL */
#define FK_DEMOD_CTRL_ENABLE_SHIFT 0u
#define FK_DEMOD_CTRL_ENABLE_MASK 0x00000001u
#define FK_DEMOD_CTRL_RESET 0u

/* BURST_SYMS */
#define FK_DEMOD_BURST_SYMS_VALUE_SHIFT 0u
#define FK_DEMOD_BURST_SYMS_VALUE_MASK 0x000003FFu
#define FK_DEMOD_BURST_SYMS_RESET FK_DEMOD_BURST_SYMS_MAX

/* CODE_SLOT */
#define FK_DEMOD_CODE_SLOT_VALUE_SHIFT 0u
#define FK_DEMOD_CODE_SLOT_VALUE_MASK 0x00000001u
#define FK_DEMOD_CODE_SLOT_RESET 0u

/* repetition registers */
#define FK_DEMOD_PRE_REPS_VALUE_SHIFT 0u
#define FK_DEMOD_PRE_REPS_VALUE_MASK 0x0000003Fu
#define FK_DEMOD_PRE_REPS_RESET 32u
#define FK_DEMOD_DET_REPS_VALUE_SHIFT 0u
#define FK_DEMOD_DET_REPS_VALUE_MASK 0x0000000Fu
#define FK_DEMOD_DET_REPS_RESET 8u
#define FK_DEMOD_PULL_REPS_VALUE_SHIFT 0u
#define FK_DEMOD_PULL_REPS_VALUE_MASK 0x0000000Fu
#define FK_DEMOD_PULL_REPS_RESET 6u
#define FK_DEMOD_AMP_REPS_VALUE_SHIFT 0u
#define FK_DEMOD_AMP_REPS_VALUE_MASK 0x0000000Fu
#define FK_DEMOD_AMP_REPS_RESET 8u

/* THRESH, in units of 2^-16 */
#define FK_DEMOD_THRESH_VALUE_SHIFT 0u
#define FK_DEMOD_THRESH_VALUE_MASK 0x0000FFFFu
#define FK_DEMOD_THRESH_RESET 2800u

/* loop gain registers, each gain mant / 2^shift */
#define FK_DEMOD_KP_MANT_SHIFT 0u
#define FK_DEMOD_KP_MANT_MASK 0x0000000Fu
#define FK_DEMOD_KP_SHIFT_SHIFT 8u
#define FK_DEMOD_KP_SHIFT_MASK 0x00001F00u
#define FK_DEMOD_KI_MANT_SHIFT 16u
#define FK_DEMOD_KI_MANT_MASK 0x000F0000u
#define FK_DEMOD_KI_SHIFT_SHIFT 24u
#define FK_DEMOD_KI_SHIFT_MASK 0x1F000000u
#define FK_DEMOD_GAINS(kp_mant, kp_shift, ki_mant, ki_shift)                                       \
  ((((unsigned)(kp_mant) << FK_DEMOD_KP_MANT_SHIFT) & FK_DEMOD_KP_MANT_MASK) |                     \
   (((unsigned)(kp_shift) << FK_DEMOD_KP_SHIFT_SHIFT) & FK_DEMOD_KP_SHIFT_MASK) |                  \
   (((unsigned)(ki_mant) << FK_DEMOD_KI_MANT_SHIFT) & FK_DEMOD_KI_MANT_MASK) |                     \
   (((unsigned)(ki_shift) << FK_DEMOD_KI_SHIFT_SHIFT) & FK_DEMOD_KI_SHIFT_MASK))
#define FK_DEMOD_TIMING_ACQ_RESET FK_DEMOD_GAINS(7u, 4u, 10u, 17u)
#define FK_DEMOD_TIMING_TRK_RESET FK_DEMOD_GAINS(9u, 6u, 12u, 17u)
#define FK_DEMOD_CARRIER_ACQ_RESET FK_DEMOD_GAINS(5u, 4u, 13u, 14u)
#define FK_DEMOD_CARRIER_TRK_RESET FK_DEMOD_GAINS(13u, 6u, 10u, 15u)

/* STATUS */
#define FK_DEMOD_STATUS_STATE_SHIFT 0u
#define FK_DEMOD_STATUS_STATE_MASK 0x00000007u
#define FK_DEMOD_STATUS_RESET 0u
#define FK_DEMOD_STATE_IDLE 0u
#define FK_DEMOD_STATE_SEARCH 1u
#define FK_DEMOD_STATE_ACQUIRE 2u
#define FK_DEMOD_STATE_PULL_IN 3u
#define FK_DEMOD_STATE_ESTIMATE 4u
#define FK_DEMOD_STATE_MARKER 5u
#define FK_DEMOD_STATE_PAYLOAD 6u

/* burst values, loaded together when a burst enters PAYLOAD */
#define FK_DEMOD_FREQ_EST_VALUE_MASK 0x0000FFFFu
#define FK_DEMOD_FREQ_EST_FRAC 22u
#define FK_DEMOD_AMPLITUDE_VALUE_MASK 0x003FFFFFu
#define FK_DEMOD_NOISE_SUM_SCALE_SHIFT 10u
#define FK_DEMOD_GAIN_VALUE_MASK 0x0000FFFFu
#define FK_DEMOD_GAIN_FRAC 20u
#define FK_DEMOD_BURST_VALUES_RESET 0u

#define FK_DEMOD_COUNTS_RESET 0u

#endif
