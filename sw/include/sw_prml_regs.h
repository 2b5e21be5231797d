/* Stanwood-PRML register map: byte offsets, field shifts and in-place masks */

#ifndef SW_PRML_REGS_H
#define SW_PRML_REGS_H

#include <stdint.h>

/* Address map */
#define SW_PRML_GLOBAL_BASE                              0x0000u
#define SW_PRML_MODE_BASE(m)                             (0x0100u + (uint32_t)(m) * 0x0100u)
#define SW_PRML_MODE_COUNT                               4u
#define SW_PRML_MODE_WORDS                               64u
#define SW_PRML_QMON_BASE                                0x0500u
#define SW_PRML_CAPTURE_BASE                             0x1000u
#define SW_PRML_CAPTURE_SIZE                             0x1000u

/* Global registers */
#define SW_PRML_ID                                       0x0000u
#define SW_PRML_VERSION                                  0x0004u
#define SW_PRML_CTRL                                     0x0008u
#define SW_PRML_MODE_CTRL                                0x000Cu
#define SW_PRML_MODE_STATUS                              0x0010u
#define SW_PRML_STATUS                                   0x0014u
#define SW_PRML_NCO_PERIOD                               0x0018u
#define SW_PRML_FREQ                                     0x001Cu
#define SW_PRML_IRQ_STATUS                               0x0020u
#define SW_PRML_IRQ_ENABLE                               0x0024u
#define SW_PRML_CNT_CTRL                                 0x0030u
#define SW_PRML_CNT_ADC_CLIP_LO                          0x0040u
#define SW_PRML_CNT_ADC_CLIP_HI                          0x0044u
#define SW_PRML_CNT_RLL_CORR_LO                          0x0048u
#define SW_PRML_CNT_RLL_CORR_HI                          0x004Cu
#define SW_PRML_CNT_FIFO_OVERFLOW                        0x0050u
#define SW_PRML_CNT_SYNC_FOUND                           0x0054u
#define SW_PRML_CNT_SYNC_INSERTED                        0x0058u
#define SW_PRML_CNT_SLIP                                 0x005Cu
#define SW_PRML_CNT_FRAME_LOST                           0x0060u
#define SW_PRML_CNT_LOCK_LOST                            0x0064u
#define SW_PRML_ADAPT_CTRL                               0x0028u
#define SW_PRML_CNT_DEFECT                               0x0068u
#define SW_PRML_CNT_VIT_DIS_LO                           0x0070u
#define SW_PRML_CNT_VIT_DIS_HI                           0x0074u
#define SW_PRML_CNT_QUALITY_FAIL                         0x0078u
#define SW_PRML_CNT_QUALITY_REINIT                       0x007Cu
#define SW_PRML_DEFECT_LAST                              0x0080u
#define SW_PRML_BASELINE                                 0x0084u
#define SW_PRML_CNT_QUALITY_RESTART                      0x0088u
#define SW_PRML_CNT_ACQ_RESTART                          0x008Cu
#define SW_PRML_EQ_TAP(k)                                (0x00A0u + (uint32_t)(k) * 4u)
#define SW_PRML_EQ_TAP_COUNT                             11u
#define SW_PRML_VIT_LEVEL(k)                             (0x00D0u + (uint32_t)(k) * 4u)
#define SW_PRML_VIT_LEVEL_COUNT                          10u

/* ID and VERSION */
#define SW_PRML_ID_VALUE                                 0x53575052u
#define SW_PRML_VERSION_VALUE                            0x00010000u
#define SW_PRML_VERSION_MINOR_SHIFT                      0u
#define SW_PRML_VERSION_MINOR_MASK                       0x0000FFFFu
#define SW_PRML_VERSION_MAJOR_SHIFT                      16u
#define SW_PRML_VERSION_MAJOR_MASK                       0xFFFF0000u

/* CTRL */
#define SW_PRML_CTRL_DP_RESET_SHIFT                      0u
#define SW_PRML_CTRL_DP_RESET_MASK                       0x00000001u

/* MODE_CTRL */
#define SW_PRML_MODE_CTRL_NEXT_MODE_SHIFT                0u
#define SW_PRML_MODE_CTRL_NEXT_MODE_MASK                 0x00000003u
#define SW_PRML_MODE_CTRL_ARM_FRAME_SHIFT                8u
#define SW_PRML_MODE_CTRL_ARM_FRAME_MASK                 0x00000100u
#define SW_PRML_MODE_CTRL_SWITCH_NOW_SHIFT               9u
#define SW_PRML_MODE_CTRL_SWITCH_NOW_MASK                0x00000200u

/* Quality monitor */
#define SW_PRML_QM_CTRL                                  0x0500u
#define SW_PRML_QM_JITTER                                0x0504u
#define SW_PRML_QM_MARGIN                                0x0508u
#define SW_PRML_QM_STATUS                                0x050Cu
#define SW_PRML_CAP_CTRL                                 0x0510u
#define SW_PRML_CAP_STATUS                               0x0514u
#define SW_PRML_HIST_MARK(n)                             (0x0580u + ((uint32_t)(n) - 1u) * 4u)
#define SW_PRML_HIST_SPACE(n)                            (0x05C0u + ((uint32_t)(n) - 1u) * 4u)
#define SW_PRML_HIST_BINS                                15u
#define SW_PRML_CAPTURE_WORD(k)                          (0x1000u + (uint32_t)(k) * 4u)
#define SW_PRML_CAPTURE_WORDS                            1024u

#define SW_PRML_QM_CTRL_JITTER_LOG2_SHIFT                0u
#define SW_PRML_QM_CTRL_JITTER_LOG2_MASK                 0x0000000Fu
#define SW_PRML_QM_CTRL_MARGIN_LOG2_SHIFT                8u
#define SW_PRML_QM_CTRL_MARGIN_LOG2_MASK                 0x00000F00u
#define SW_PRML_QM_CTRL_CLEAR_SHIFT                      31u
#define SW_PRML_QM_CTRL_CLEAR_MASK                       0x80000000u
#define SW_PRML_QM_JITTER_VALUE_MASK                     0x00FFFFFFu
#define SW_PRML_QM_MARGIN_VALUE_MASK                     0x00000FFFu
#define SW_PRML_QM_STATUS_JITTER_VALID_MASK              0x00000001u
#define SW_PRML_QM_STATUS_MARGIN_VALID_MASK              0x00000002u

#define SW_PRML_CAP_CTRL_TAP_SHIFT                       0u
#define SW_PRML_CAP_CTRL_TAP_MASK                        0x00000007u
#define SW_PRML_CAP_CTRL_TRIGGER_SHIFT                   4u
#define SW_PRML_CAP_CTRL_TRIGGER_MASK                    0x00000030u
#define SW_PRML_CAP_CTRL_PRE_COUNT_SHIFT                 16u
#define SW_PRML_CAP_CTRL_PRE_COUNT_MASK                  0x03FF0000u
#define SW_PRML_CAP_CTRL_ARM_SHIFT                       28u
#define SW_PRML_CAP_CTRL_ARM_MASK                        0x10000000u
#define SW_PRML_CAP_CTRL_SOFT_TRIGGER_SHIFT              29u
#define SW_PRML_CAP_CTRL_SOFT_TRIGGER_MASK               0x20000000u
#define SW_PRML_CAP_CTRL_STOP_SHIFT                      30u
#define SW_PRML_CAP_CTRL_STOP_MASK                       0x40000000u
#define SW_PRML_CAP_TAP_ADC                              0u
#define SW_PRML_CAP_TAP_FRONT_END                        1u
#define SW_PRML_CAP_TAP_INTERP                           2u
#define SW_PRML_CAP_TAP_EQUALIZER                        3u
#define SW_PRML_CAP_TAP_DECISIONS                        4u
#define SW_PRML_CAP_TRIGGER_SOFT                         0u
#define SW_PRML_CAP_TRIGGER_DEFECT                       1u
#define SW_PRML_CAP_TRIGGER_LOCK_LOSS                    2u
#define SW_PRML_CAP_TRIGGER_SLIP                         3u

#define SW_PRML_CAP_STATUS_STATE_SHIFT                   0u
#define SW_PRML_CAP_STATUS_STATE_MASK                    0x00000003u
#define SW_PRML_CAP_STATUS_TRIGGERED_SHIFT               2u
#define SW_PRML_CAP_STATUS_TRIGGERED_MASK                0x00000004u
#define SW_PRML_CAP_STATUS_COUNT_SHIFT                   16u
#define SW_PRML_CAP_STATUS_COUNT_MASK                    0x07FF0000u
#define SW_PRML_CAP_STATE_IDLE                           0u
#define SW_PRML_CAP_STATE_ARMED                          1u
#define SW_PRML_CAP_STATE_TRIGGERED                      2u
#define SW_PRML_CAP_STATE_DONE                           3u

/* ADAPT_CTRL */
#define SW_PRML_ADAPT_CTRL_TAP_FREEZE_SHIFT              0u
#define SW_PRML_ADAPT_CTRL_TAP_FREEZE_MASK               0x00000001u
#define SW_PRML_ADAPT_CTRL_LEVEL_FREEZE_SHIFT            1u
#define SW_PRML_ADAPT_CTRL_LEVEL_FREEZE_MASK             0x00000002u
#define SW_PRML_ADAPT_CTRL_BASELINE_FREEZE_SHIFT         2u
#define SW_PRML_ADAPT_CTRL_BASELINE_FREEZE_MASK          0x00000004u

/* DEFECT_LAST */
#define SW_PRML_DEFECT_LAST_FIRST_SHIFT                  0u
#define SW_PRML_DEFECT_LAST_FIRST_MASK                   0x0000FFFFu
#define SW_PRML_DEFECT_LAST_LAST_SHIFT                   16u
#define SW_PRML_DEFECT_LAST_LAST_MASK                    0xFFFF0000u

/* MODE_STATUS */
#define SW_PRML_MODE_STATUS_ACTIVE_MODE_SHIFT            0u
#define SW_PRML_MODE_STATUS_ACTIVE_MODE_MASK             0x00000003u
#define SW_PRML_MODE_STATUS_ARMED_SHIFT                  8u
#define SW_PRML_MODE_STATUS_ARMED_MASK                   0x00000100u
#define SW_PRML_MODE_STATUS_IN_FLIGHT_SHIFT              9u
#define SW_PRML_MODE_STATUS_IN_FLIGHT_MASK               0x00000200u

/* STATUS */
#define SW_PRML_STATUS_LOCK_STATE_SHIFT                  0u
#define SW_PRML_STATUS_LOCK_STATE_MASK                   0x00000007u
#define SW_PRML_STATUS_FRAME_LOCKED_SHIFT                4u
#define SW_PRML_STATUS_FRAME_LOCKED_MASK                 0x00000010u
#define SW_PRML_STATUS_NCO_CLAMPED_SHIFT                 5u
#define SW_PRML_STATUS_NCO_CLAMPED_MASK                  0x00000020u
#define SW_PRML_STATUS_DEFECT_ACTIVE_SHIFT               6u
#define SW_PRML_STATUS_DEFECT_ACTIVE_MASK                0x00000040u
#define SW_PRML_STATUS_QUALITY_OK_SHIFT                  7u
#define SW_PRML_STATUS_QUALITY_OK_MASK                   0x00000080u
#define SW_PRML_STATUS_FRAME_CONFIRMED_SHIFT             8u
#define SW_PRML_STATUS_FRAME_CONFIRMED_MASK              0x00000100u
#define SW_PRML_LOCK_FREQ_ACQ                            0u
#define SW_PRML_LOCK_PHASE_ACQ                           1u
#define SW_PRML_LOCK_TRACK                               2u
#define SW_PRML_LOCK_HOLD                                3u
#define SW_PRML_LOCK_HOLD_EXPIRED                        4u

/* NCO_PERIOD and FREQ */
#define SW_PRML_NCO_PERIOD_PERIOD_SHIFT                  0u
#define SW_PRML_NCO_PERIOD_PERIOD_MASK                   0x00FFFFFFu
#define SW_PRML_FREQ_WIDTH                               21u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define SW_PRML_IRQ_FIFO_OVERFLOW                        (1u << 0)
#define SW_PRML_IRQ_SWITCH_DONE                          (1u << 1)
#define SW_PRML_IRQ_SWITCH_ABORTED                       (1u << 2)
#define SW_PRML_IRQ_LOCK_ACQUIRED                        (1u << 3)
#define SW_PRML_IRQ_LOCK_LOST                            (1u << 4)
#define SW_PRML_IRQ_HOLD_EXPIRED                         (1u << 5)
#define SW_PRML_IRQ_SYNC_INSERTED                        (1u << 6)
#define SW_PRML_IRQ_FRAME_LOST                           (1u << 7)
#define SW_PRML_IRQ_SLIP                                 (1u << 8)
#define SW_PRML_IRQ_DEFECT_START                         (1u << 9)
#define SW_PRML_IRQ_DEFECT_END                           (1u << 10)
#define SW_PRML_IRQ_NCO_CLAMP                            (1u << 11)
#define SW_PRML_IRQ_ADC_CLIP                             (1u << 12)
#define SW_PRML_IRQ_CAPTURE_DONE                         (1u << 13)
#define SW_PRML_IRQ_QUALITY                              (1u << 14)
#define SW_PRML_IRQ_CFG_REFUSED                          (1u << 15)
#define SW_PRML_IRQ_QUALITY_RESTART                      (1u << 16)
#define SW_PRML_IRQ_ACQ_RESTART                          (1u << 17)
#define SW_PRML_IRQ_ALL_MASK                             0x0003FFFFu

/* Counters */
#define SW_PRML_CNT_CTRL_CLEAR_SHIFT                     0u
#define SW_PRML_CNT_CTRL_CLEAR_MASK                      0x00000001u
#define SW_PRML_CNT_HI_MASK                              0x0000FFFFu

/* Word offsets inside a mode entry */
#define SW_PRML_MW_FE_CTRL                               0x000u
#define SW_PRML_MW_FIR_COEF(k)                           (0x004u + (uint32_t)(k) * 4u)
#define SW_PRML_FIR_TAPS                                 15u
#define SW_PRML_MW_NCO_PERIOD                            0x040u
#define SW_PRML_MW_SYNC_RUNS                             0x044u
#define SW_PRML_MW_DETECT_CTRL                           0x048u
#define SW_PRML_MW_PR_LEVELS                             0x04Cu
#define SW_PRML_MW_TL_GAIN                               0x050u
#define SW_PRML_MW_TL_FD1                                0x054u
#define SW_PRML_MW_TL_FD2                                0x058u
#define SW_PRML_MW_TL_LOCK                               0x05Cu
#define SW_PRML_MW_TL_HOLD                               0x060u
#define SW_PRML_MW_TL_LOSS                               0x064u
#define SW_PRML_MW_TL_ACQ                                0x068u
#define SW_PRML_MW_SYNC_PATTERN                          0x070u
#define SW_PRML_MW_SYNC_MASK                             0x074u
#define SW_PRML_MW_FRAMER_CTRL                           0x078u
#define SW_PRML_MW_FRAME_LEN                             0x07Cu
#define SW_PRML_MW_ASYM_CTRL                             0x080u
#define SW_PRML_MW_LIMIT_EQ                              0x084u
#define SW_PRML_MW_EQ_CTRL                               0x088u
#define SW_PRML_MW_EQ_TAP(k)                             (0x08Cu + (uint32_t)(k) * 4u)
#define SW_PRML_EQ_TAPS                                  11u
#define SW_PRML_MW_VIT_CTRL                              0x0B8u
#define SW_PRML_MW_DEF_ENV                               0x0C0u
#define SW_PRML_MW_DEF_LEVEL                             0x0C4u
#define SW_PRML_MW_DEF_GUARD                             0x0C8u
#define SW_PRML_MW_ASYM_ACQ                              0x0CCu
#define SW_PRML_MW_LQC_CTRL                              0x0D0u
#define SW_PRML_MW_LQC_LIMIT                             0x0D4u
#define SW_PRML_MW_DEF_HYST                              0x0D8u

/* Mode entry fields */
#define SW_PRML_MW_FE_CTRL_GAIN_SHIFT                    0u
#define SW_PRML_MW_FE_CTRL_GAIN_MASK                     0x000000FFu
#define SW_PRML_MW_FE_CTRL_OFFSET_SHIFT                  8u
#define SW_PRML_MW_FE_CTRL_OFFSET_MASK                   0x0000FF00u
#define SW_PRML_MW_FE_CTRL_DECIM_SHIFT                   16u
#define SW_PRML_MW_FE_CTRL_DECIM_MASK                    0x00030000u

#define SW_PRML_MW_FIR_COEF_COEF_SHIFT                   0u
#define SW_PRML_MW_FIR_COEF_COEF_MASK                    0x000003FFu

#define SW_PRML_MW_NCO_PERIOD_PERIOD_SHIFT               0u
#define SW_PRML_MW_NCO_PERIOD_PERIOD_MASK                0x00FFFFFFu

#define SW_PRML_MW_SYNC_RUNS_ACQ_RUN_A_SHIFT             0u
#define SW_PRML_MW_SYNC_RUNS_ACQ_RUN_A_MASK              0x0000001Fu
#define SW_PRML_MW_SYNC_RUNS_ACQ_RUN_B_SHIFT             8u
#define SW_PRML_MW_SYNC_RUNS_ACQ_RUN_B_MASK              0x00001F00u
#define SW_PRML_MW_SYNC_RUNS_ACQ_RUN_TOL_SHIFT           16u
#define SW_PRML_MW_SYNC_RUNS_ACQ_RUN_TOL_MASK            0x00030000u
#define SW_PRML_MW_SYNC_RUNS_ACQ_RUN_OFFSET_SHIFT        24u
#define SW_PRML_MW_SYNC_RUNS_ACQ_RUN_OFFSET_MASK         0x3F000000u

#define SW_PRML_MW_DETECT_CTRL_TARGET_SHIFT              0u
#define SW_PRML_MW_DETECT_CTRL_TARGET_MASK               0x00000001u
#define SW_PRML_MW_DETECT_CTRL_RLL_SHIFT                 1u
#define SW_PRML_MW_DETECT_CTRL_RLL_MASK                  0x00000002u
#define SW_PRML_MW_DETECT_CTRL_RLL_ENABLE_SHIFT          2u
#define SW_PRML_MW_DETECT_CTRL_RLL_ENABLE_MASK           0x00000004u
#define SW_PRML_MW_DETECT_CTRL_DETECTOR_SHIFT            3u
#define SW_PRML_MW_DETECT_CTRL_DETECTOR_MASK             0x00000008u
#define SW_PRML_MW_DETECT_CTRL_LIMIT_EQ_BYPASS_SHIFT     4u
#define SW_PRML_MW_DETECT_CTRL_LIMIT_EQ_BYPASS_MASK      0x00000010u

#define SW_PRML_MW_PR_LEVELS_LEVEL_A_SHIFT               0u
#define SW_PRML_MW_PR_LEVELS_LEVEL_A_MASK                0x000001FFu
#define SW_PRML_MW_PR_LEVELS_LEVEL_B_SHIFT               16u
#define SW_PRML_MW_PR_LEVELS_LEVEL_B_MASK                0x01FF0000u

#define SW_PRML_MW_TL_GAIN_KP_ACQ_SHIFT                  0u
#define SW_PRML_MW_TL_GAIN_KP_ACQ_MASK                   0x0000001Fu
#define SW_PRML_MW_TL_GAIN_KI_ACQ_SHIFT                  8u
#define SW_PRML_MW_TL_GAIN_KI_ACQ_MASK                   0x00001F00u
#define SW_PRML_MW_TL_GAIN_KP_TRACK_SHIFT                16u
#define SW_PRML_MW_TL_GAIN_KP_TRACK_MASK                 0x001F0000u
#define SW_PRML_MW_TL_GAIN_KI_TRACK_SHIFT                24u
#define SW_PRML_MW_TL_GAIN_KI_TRACK_MASK                 0x1F000000u

#define SW_PRML_MW_TL_FD1_RUN_MIN_SHIFT                  0u
#define SW_PRML_MW_TL_FD1_RUN_MIN_MASK                   0x0000001Fu
#define SW_PRML_MW_TL_FD1_RUN_MAX_SHIFT                  8u
#define SW_PRML_MW_TL_FD1_RUN_MAX_MASK                   0x00001F00u
#define SW_PRML_MW_TL_FD1_FD1_SHIFT_SHIFT                16u
#define SW_PRML_MW_TL_FD1_FD1_SHIFT_MASK                 0x001F0000u
#define SW_PRML_MW_TL_FD1_FD1_WINDOW_SHIFT               24u
#define SW_PRML_MW_TL_FD1_FD1_WINDOW_MASK                0xFF000000u

#define SW_PRML_MW_TL_FD2_FD2_RANGE_SHIFT                0u
#define SW_PRML_MW_TL_FD2_FD2_RANGE_MASK                 0x00000FFFu
#define SW_PRML_MW_TL_FD2_FD2_SHIFT_SHIFT                24u
#define SW_PRML_MW_TL_FD2_FD2_SHIFT_MASK                 0x1F000000u

#define SW_PRML_MW_TL_LOCK_FREQ_LOCK_WORDS_SHIFT         0u
#define SW_PRML_MW_TL_LOCK_FREQ_LOCK_WORDS_MASK          0x000000FFu
#define SW_PRML_MW_TL_LOCK_PHASE_LOCK_LEVEL_SHIFT        8u
#define SW_PRML_MW_TL_LOCK_PHASE_LOCK_LEVEL_MASK         0x0000FF00u
#define SW_PRML_MW_TL_LOCK_PHASE_LOCK_WORDS_SHIFT        16u
#define SW_PRML_MW_TL_LOCK_PHASE_LOCK_WORDS_MASK         0x00FF0000u

#define SW_PRML_MW_TL_HOLD_HOLD_LIMIT_SHIFT              0u
#define SW_PRML_MW_TL_HOLD_HOLD_LIMIT_MASK               0x0000FFFFu
#define SW_PRML_MW_TL_HOLD_FRAME_RECIP_SHIFT             16u
#define SW_PRML_MW_TL_HOLD_FRAME_RECIP_MASK              0xFFFF0000u

#define SW_PRML_MW_TL_LOSS_LOSS_VIOL_LIMIT_SHIFT         0u
#define SW_PRML_MW_TL_LOSS_LOSS_VIOL_LIMIT_MASK          0x000000FFu
#define SW_PRML_MW_TL_LOSS_LOSS_WINDOW_SHIFT             8u
#define SW_PRML_MW_TL_LOSS_LOSS_WINDOW_MASK              0x0000FF00u
#define SW_PRML_MW_TL_LOSS_LOSS_PHASE_LEVEL_SHIFT        16u
#define SW_PRML_MW_TL_LOSS_LOSS_PHASE_LEVEL_MASK         0x00FF0000u

#define SW_PRML_MW_TL_ACQ_ACQ_TIMEOUT_SHIFT              0u
#define SW_PRML_MW_TL_ACQ_ACQ_TIMEOUT_MASK               0x0000FFFFu

#define SW_PRML_MW_FRAMER_CTRL_SYNC_LEN_SHIFT            0u
#define SW_PRML_MW_FRAMER_CTRL_SYNC_LEN_MASK             0x0000003Fu
#define SW_PRML_MW_FRAMER_CTRL_TOLERANCE_SHIFT           8u
#define SW_PRML_MW_FRAMER_CTRL_TOLERANCE_MASK            0x00000F00u
#define SW_PRML_MW_FRAMER_CTRL_WINDOW_SHIFT              16u
#define SW_PRML_MW_FRAMER_CTRL_WINDOW_MASK               0x00FF0000u
#define SW_PRML_MW_FRAMER_CTRL_MISS_LIMIT_SHIFT          24u
#define SW_PRML_MW_FRAMER_CTRL_MISS_LIMIT_MASK           0x0F000000u

#define SW_PRML_MW_FRAME_LEN_FRAME_LEN_SHIFT             0u
#define SW_PRML_MW_FRAME_LEN_FRAME_LEN_MASK              0x0000FFFFu

#define SW_PRML_MW_ASYM_CTRL_BASELINE_SHIFT_SHIFT        0u
#define SW_PRML_MW_ASYM_CTRL_BASELINE_SHIFT_MASK         0x0000001Fu
#define SW_PRML_MW_ASYM_CTRL_CROSS_SHIFT_SHIFT           8u
#define SW_PRML_MW_ASYM_CTRL_CROSS_SHIFT_MASK            0x00001F00u
#define SW_PRML_MW_ASYM_CTRL_LIMIT_LEVEL_SHIFT           16u
#define SW_PRML_MW_ASYM_CTRL_LIMIT_LEVEL_MASK            0x03FF0000u

#define SW_PRML_MW_LIMIT_EQ_BOOST_SHIFT                  0u
#define SW_PRML_MW_LIMIT_EQ_BOOST_MASK                   0x000003FFu

#define SW_PRML_MW_EQ_CTRL_MU_SHIFT_SHIFT                0u
#define SW_PRML_MW_EQ_CTRL_MU_SHIFT_MASK                 0x0000001Fu
#define SW_PRML_MW_EQ_CTRL_LEAK_SHIFT_SHIFT              8u
#define SW_PRML_MW_EQ_CTRL_LEAK_SHIFT_MASK               0x00001F00u

#define SW_PRML_MW_EQ_TAP_TAP_INIT_SHIFT                 0u
#define SW_PRML_MW_EQ_TAP_TAP_INIT_MASK                  0x000003FFu

#define SW_PRML_MW_VIT_CTRL_THRESHOLD_SHIFT              0u
#define SW_PRML_MW_VIT_CTRL_THRESHOLD_MASK               0x000000FFu

#define SW_PRML_MW_DEF_ENV_ATTACK_SHIFT_SHIFT            0u
#define SW_PRML_MW_DEF_ENV_ATTACK_SHIFT_MASK             0x0000001Fu
#define SW_PRML_MW_DEF_ENV_DECAY_SHIFT_SHIFT             8u
#define SW_PRML_MW_DEF_ENV_DECAY_SHIFT_MASK              0x00001F00u

#define SW_PRML_MW_DEF_LEVEL_DROPOUT_LEVEL_SHIFT         0u
#define SW_PRML_MW_DEF_LEVEL_DROPOUT_LEVEL_MASK          0x000003FFu
#define SW_PRML_MW_DEF_LEVEL_BRIGHT_LEVEL_SHIFT          16u
#define SW_PRML_MW_DEF_LEVEL_BRIGHT_LEVEL_MASK           0x03FF0000u

#define SW_PRML_MW_DEF_GUARD_PRE_GUARD_SHIFT             0u
#define SW_PRML_MW_DEF_GUARD_PRE_GUARD_MASK              0x000000FFu
#define SW_PRML_MW_DEF_GUARD_POST_GUARD_SHIFT            8u
#define SW_PRML_MW_DEF_GUARD_POST_GUARD_MASK             0x000FFF00u

#define SW_PRML_MW_ASYM_ACQ_BASELINE_ACQ_SHIFT_SHIFT     0u
#define SW_PRML_MW_ASYM_ACQ_BASELINE_ACQ_SHIFT_MASK      0x0000001Fu
#define SW_PRML_MW_ASYM_ACQ_BASELINE_ACQ_WORDS_SHIFT     8u
#define SW_PRML_MW_ASYM_ACQ_BASELINE_ACQ_WORDS_MASK      0x0000FF00u

#define SW_PRML_MW_LQC_CTRL_WINDOW_SHIFT_SHIFT           0u
#define SW_PRML_MW_LQC_CTRL_WINDOW_SHIFT_MASK            0x00000007u
#define SW_PRML_MW_LQC_CTRL_SETTLE_WINDOWS_SHIFT         8u
#define SW_PRML_MW_LQC_CTRL_SETTLE_WINDOWS_MASK          0x00000F00u
#define SW_PRML_MW_LQC_CTRL_VIOL_LIMIT_SHIFT             16u
#define SW_PRML_MW_LQC_CTRL_VIOL_LIMIT_MASK              0x00FF0000u

#define SW_PRML_MW_LQC_LIMIT_MEAN_LIMIT_SHIFT            0u
#define SW_PRML_MW_LQC_LIMIT_MEAN_LIMIT_MASK             0x000000FFu
#define SW_PRML_MW_LQC_LIMIT_MSQ_LIMIT_SHIFT             8u
#define SW_PRML_MW_LQC_LIMIT_MSQ_LIMIT_MASK              0x0000FF00u
#define SW_PRML_MW_LQC_LIMIT_PHASE_LIMIT_SHIFT           16u
#define SW_PRML_MW_LQC_LIMIT_PHASE_LIMIT_MASK            0x00FF0000u

#define SW_PRML_MW_DEF_HYST_DROPOUT_HYST_SHIFT           0u
#define SW_PRML_MW_DEF_HYST_DROPOUT_HYST_MASK            0x000003FFu
#define SW_PRML_MW_DEF_HYST_BRIGHT_HYST_SHIFT            16u
#define SW_PRML_MW_DEF_HYST_BRIGHT_HYST_MASK             0x03FF0000u

/* Mode entry words that do not reset to zero */
#define SW_PRML_MW_SYNC_MASK_RESET                       0xFFFFFFFFu
#define SW_PRML_MW_FRAMER_CTRL_RESET                     0x00000020u
#define SW_PRML_MW_ASYM_CTRL_RESET                       0x00000600u
#define SW_PRML_MW_EQ_CTRL_RESET                         0x00000008u
#define SW_PRML_MW_DEF_LEVEL_RESET                       0x00320090u
#define SW_PRML_MW_DEF_GUARD_RESET                       0x00004038u
#define SW_PRML_MW_LQC_CTRL_RESET                        0x00000103u
#define SW_PRML_MW_LQC_LIMIT_RESET                       0x00010101u
#define SW_PRML_MW_DEF_HYST_RESET                        0x00400060u
#define SW_PRML_MW_TL_ACQ_RESET                          0x00001000u

/* Clamp ranges applied at write; BRIGHT_LEVEL is compared as a signed 10-bit value */
#define SW_PRML_EQ_MU_SHIFT_MIN                          8u
#define SW_PRML_DEF_DECAY_SHIFT_MAX                      2u
#define SW_PRML_DEF_DROPOUT_LEVEL_MIN                    144u
#define SW_PRML_DEF_BRIGHT_LEVEL_MIN                     50u
#define SW_PRML_DEF_BRIGHT_LEVEL_MAX                     225u
#define SW_PRML_DEF_PRE_GUARD_MIN                        56u
#define SW_PRML_DEF_POST_GUARD_MIN                       64u
#define SW_PRML_DEF_DROPOUT_HYST_MIN                     96u
#define SW_PRML_DEF_BRIGHT_HYST_MIN                      64u
#define SW_PRML_LQC_WINDOW_SHIFT_MIN                     3u
#define SW_PRML_LQC_WINDOW_SHIFT_MAX                     5u
#define SW_PRML_LQC_SETTLE_MIN                           1u
#define SW_PRML_LQC_SETTLE_MAX                           15u
#define SW_PRML_LQC_LIMIT_MIN                            1u
#define SW_PRML_LQC_MEAN_LIMIT_MAX                       12u
#define SW_PRML_LQC_MSQ_LIMIT_MAX                        255u
#define SW_PRML_LQC_PHASE_LIMIT_MAX                      64u
/* BASELINE_SHIFT 0 is kept, 1 to 7 store the minimum */
#define SW_PRML_ASYM_BASELINE_SHIFT_MIN                  8u
#define SW_PRML_ASYM_CROSS_SHIFT_MIN                     6u
#define SW_PRML_ASYM_CROSS_SHIFT_MAX                     8u
#define SW_PRML_ACQ_TIMEOUT_MIN                          4096u
#define SW_PRML_TL_KP_TRACK_MAX                          14u
#define SW_PRML_TL_LOSS_VIOL_LIMIT_MAX                   16u
#define SW_PRML_TL_LOSS_WINDOW_MAX                       64u
#define SW_PRML_TL_LOSS_PHASE_LEVEL_MAX                  40u

/* Joint rule 3, with the Viterbi selected: LEVEL_B >= LEVEL_A and the target's peak
   2 LEVEL_A + LEVEL_B (PR(a,b,a)) or 2 LEVEL_A + 2 LEVEL_B (PR(a,b,b,a)) in this range */
#define SW_PRML_VIT_PEAK_MIN                             128u
#define SW_PRML_VIT_PEAK_MAX                             511u

/* DETECT_CTRL values */
#define SW_PRML_TARGET_ABA                               0u
#define SW_PRML_TARGET_ABBA                              1u
#define SW_PRML_RLL_D1                                   0u
#define SW_PRML_RLL_D2                                   1u
#define SW_PRML_DETECTOR_THRESHOLD                       0u
#define SW_PRML_DETECTOR_VITERBI                         1u

/* DECIM codes */
#define SW_PRML_DECIM_1                                  0u
#define SW_PRML_DECIM_2                                  1u
#define SW_PRML_DECIM_4                                  2u
#define SW_PRML_DECIM_8                                  3u

#endif /* SW_PRML_REGS_H */
