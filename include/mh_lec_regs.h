/* Mahina-LEC register map */

#ifndef MH_LEC_REGS_H
#define MH_LEC_REGS_H

/* Global registers, byte offsets from the block base */
#define MH_LEC_ID                0x000u
#define MH_LEC_CONFIG            0x004u
#define MH_LEC_STATUS            0x008u
#define MH_LEC_IRQ_STATUS        0x00Cu
#define MH_LEC_IRQ_ENABLE        0x010u
#define MH_LEC_FRAME_COUNT       0x014u
#define MH_LEC_FRAME_LOAD        0x018u
#define MH_LEC_STROBE_ERR_COUNT  0x01Cu
#define MH_LEC_PROTOCOL_COUNT    0x020u
#define MH_LEC_LATE_SOUT_COUNT   0x024u
#define MH_LEC_LATE_ROUT_COUNT   0x028u
#define MH_LEC_EPC_COUNT         0x02Cu
#define MH_LEC_UNDERRUN_FLAGS    0x030u
#define MH_LEC_OVERRUN_FLAGS     0x034u
#define MH_LEC_DROP_FLAGS        0x038u
#define MH_LEC_DIVERGE_COUNT     0x03Cu

/* Shadowed configuration */
#define MH_LEC_CH_ENABLE         0x040u
#define MH_LEC_CH_WIDEBAND       0x044u
#define MH_LEC_CH_FREEZE         0x048u
#define MH_LEC_CH_BYPASS         0x04Cu
#define MH_LEC_CH_NLP_ENABLE     0x050u
#define MH_LEC_CH_TONE_ENABLE    0x054u
#define MH_LEC_CH_CLEAR          0x058u
#define MH_LEC_MU                0x060u
#define MH_LEC_ALPHA             0x064u
#define MH_LEC_DELTA             0x068u
#define MH_LEC_EPS               0x06Cu
#define MH_LEC_FAR_FLOOR         0x070u

/* Detector, NLP and tone configuration */
#define MH_LEC_DTD_GEIGEL        0x080u
#define MH_LEC_DTD_NCC           0x084u
#define MH_LEC_EPC_DETECT        0x088u
#define MH_LEC_EPC_BOOST         0x08Cu
#define MH_LEC_DIVERGE           0x090u
#define MH_LEC_NLP_GATE          0x0A0u
#define MH_LEC_NLP_RAMP          0x0A4u
#define MH_LEC_NLP_BACKGROUND    0x0A8u
#define MH_LEC_NLP_CNG           0x0ACu
#define MH_LEC_TONE_COEF         0x0C0u
#define MH_LEC_TONE_BLOCK        0x0C4u
#define MH_LEC_TONE_LEVEL        0x0C8u
#define MH_LEC_TONE_TIMING       0x0CCu
#define MH_LEC_TONE_ROT_NB       0x0D0u
#define MH_LEC_TONE_ROT_WB       0x0D4u
#define MH_LEC_TONE_RELEASE      0x0D8u
#define MH_LEC_TONE_SINE         0x0DCu

/* Per-channel block */
#define MH_LEC_CH_BASE           0x400u
#define MH_LEC_CH_STRIDE         0x020u
#define MH_LEC_CH(c)             (MH_LEC_CH_BASE + MH_LEC_CH_STRIDE * (unsigned)(c))

#define MH_LEC_CH_STATE_OFFSET           0x00u
#define MH_LEC_CH_POWER_OFFSET           0x04u
#define MH_LEC_CH_L1_OFFSET              0x08u
#define MH_LEC_CH_ERLE_OFFSET            0x0Cu
#define MH_LEC_CH_UNDERRUN_COUNT_OFFSET  0x10u
#define MH_LEC_CH_OVERRUN_COUNT_OFFSET   0x14u
#define MH_LEC_CH_DROP_COUNT_OFFSET      0x18u
#define MH_LEC_CH_TONE_OFFSET            0x1Cu

#define MH_LEC_CH_STATE(c)           (MH_LEC_CH(c) + MH_LEC_CH_STATE_OFFSET)
#define MH_LEC_CH_POWER(c)           (MH_LEC_CH(c) + MH_LEC_CH_POWER_OFFSET)
#define MH_LEC_CH_L1(c)              (MH_LEC_CH(c) + MH_LEC_CH_L1_OFFSET)
#define MH_LEC_CH_ERLE(c)            (MH_LEC_CH(c) + MH_LEC_CH_ERLE_OFFSET)
#define MH_LEC_CH_UNDERRUN_COUNT(c)  (MH_LEC_CH(c) + MH_LEC_CH_UNDERRUN_COUNT_OFFSET)
#define MH_LEC_CH_OVERRUN_COUNT(c)   (MH_LEC_CH(c) + MH_LEC_CH_OVERRUN_COUNT_OFFSET)
#define MH_LEC_CH_DROP_COUNT(c)      (MH_LEC_CH(c) + MH_LEC_CH_DROP_COUNT_OFFSET)
#define MH_LEC_CH_TONE(c)            (MH_LEC_CH(c) + MH_LEC_CH_TONE_OFFSET)

/* Channel bitmaps */
#define MH_LEC_CHANNEL_BIT(c)    (1u << (unsigned)(c))

/* ID */
#define MH_LEC_ID_VALUE          0x4D484C43u

/* CONFIG */
#define MH_LEC_CONFIG_NUM_CHANNELS_SHIFT  0
#define MH_LEC_CONFIG_NUM_CHANNELS_MASK   0x000000FFu
#define MH_LEC_CONFIG_TAPS_LOG2_SHIFT     8
#define MH_LEC_CONFIG_TAPS_LOG2_MASK      0x00000F00u

/* STATUS */
#define MH_LEC_STATUS_PENDING_SHIFT       0
#define MH_LEC_STATUS_PENDING_MASK        0x00000001u
#define MH_LEC_STATUS_ENGINE_BUSY_SHIFT   1
#define MH_LEC_STATUS_ENGINE_BUSY_MASK    0x00000002u

/* IRQ_STATUS and IRQ_ENABLE */
#define MH_LEC_IRQ_STROBE_ERR_SHIFT       0
#define MH_LEC_IRQ_STROBE_ERR_MASK        0x00000001u
#define MH_LEC_IRQ_PROTOCOL_SHIFT         1
#define MH_LEC_IRQ_PROTOCOL_MASK          0x00000002u
#define MH_LEC_IRQ_UNDERRUN_SHIFT         2
#define MH_LEC_IRQ_UNDERRUN_MASK          0x00000004u
#define MH_LEC_IRQ_OVERRUN_SHIFT          3
#define MH_LEC_IRQ_OVERRUN_MASK           0x00000008u
#define MH_LEC_IRQ_DROP_SHIFT             4
#define MH_LEC_IRQ_DROP_MASK              0x00000010u
#define MH_LEC_IRQ_LATE_SHIFT             5
#define MH_LEC_IRQ_LATE_MASK              0x00000020u
#define MH_LEC_IRQ_FRAME_SHIFT            6
#define MH_LEC_IRQ_FRAME_MASK             0x00000040u
#define MH_LEC_IRQ_DIVERGE_SHIFT          7
#define MH_LEC_IRQ_DIVERGE_MASK           0x00000080u
#define MH_LEC_IRQ_EPC_SHIFT              8
#define MH_LEC_IRQ_EPC_MASK               0x00000100u
#define MH_LEC_IRQ_TONE_ANSWER_SHIFT      9
#define MH_LEC_IRQ_TONE_ANSWER_MASK       0x00000200u
#define MH_LEC_IRQ_TONE_REVERSAL_SHIFT    10
#define MH_LEC_IRQ_TONE_REVERSAL_MASK     0x00000400u
#define MH_LEC_IRQ_ALL_MASK               0x000007FFu

/* FRAME_LOAD */
#define MH_LEC_FRAME_LOAD_CYCLES_SHIFT    0
#define MH_LEC_FRAME_LOAD_CYCLES_MASK     0x0000FFFFu

/* MU and ALPHA */
#define MH_LEC_MU_MU_SHIFT                0
#define MH_LEC_MU_MU_MASK                 0x0000FFFFu
#define MH_LEC_ALPHA_KA_SHIFT             0
#define MH_LEC_ALPHA_KA_MASK              0x0000FFFFu

/* DTD_GEIGEL */
#define MH_LEC_DTD_GEIGEL_THETA_SHIFT     0
#define MH_LEC_DTD_GEIGEL_THETA_MASK      0x0000FFFFu
#define MH_LEC_DTD_GEIGEL_HANGOVER_SHIFT  16
#define MH_LEC_DTD_GEIGEL_HANGOVER_MASK   0xFFFF0000u

/* DTD_NCC */
#define MH_LEC_DTD_NCC_NCC_T2_SHIFT       0
#define MH_LEC_DTD_NCC_NCC_T2_MASK        0x0000FFFFu
#define MH_LEC_DTD_NCC_SMOOTH_SHIFT       16
#define MH_LEC_DTD_NCC_SMOOTH_MASK        0x000F0000u
#define MH_LEC_DTD_NCC_TRACK_SHIFT        20
#define MH_LEC_DTD_NCC_TRACK_MASK         0x00F00000u

/* EPC_DETECT */
#define MH_LEC_EPC_DETECT_DROP_SHIFT      0
#define MH_LEC_EPC_DETECT_DROP_MASK       0x0000FFFFu
#define MH_LEC_EPC_DETECT_HOLD_SHIFT      16
#define MH_LEC_EPC_DETECT_HOLD_MASK       0xFFFF0000u

/* EPC_BOOST */
#define MH_LEC_EPC_BOOST_MU_EPC_SHIFT     0
#define MH_LEC_EPC_BOOST_MU_EPC_MASK      0x0000FFFFu
#define MH_LEC_EPC_BOOST_TIME_SHIFT       16
#define MH_LEC_EPC_BOOST_TIME_MASK        0xFFFF0000u

/* DIVERGE */
#define MH_LEC_DIVERGE_LIMIT_SHIFT        0
#define MH_LEC_DIVERGE_LIMIT_MASK         0x0000FFFFu
#define MH_LEC_DIVERGE_TIME_SHIFT         16
#define MH_LEC_DIVERGE_TIME_MASK          0xFFFF0000u

/* NLP_GATE */
#define MH_LEC_NLP_GATE_THRESHOLD_SHIFT   0
#define MH_LEC_NLP_GATE_THRESHOLD_MASK    0x0000FFFFu

/* NLP_RAMP */
#define MH_LEC_NLP_RAMP_ATTACK_SHIFT      0
#define MH_LEC_NLP_RAMP_ATTACK_MASK       0x0000FFFFu
#define MH_LEC_NLP_RAMP_CROSSFADE_SHIFT   16
#define MH_LEC_NLP_RAMP_CROSSFADE_MASK    0xFFFF0000u

/* NLP_BACKGROUND */
#define MH_LEC_NLP_BACKGROUND_SMOOTH_SHIFT       0
#define MH_LEC_NLP_BACKGROUND_SMOOTH_MASK        0x000000FFu
#define MH_LEC_NLP_BACKGROUND_MIN_QUALIFY_SHIFT  16
#define MH_LEC_NLP_BACKGROUND_MIN_QUALIFY_MASK   0xFFFF0000u

/* NLP_CNG */
#define MH_LEC_NLP_CNG_SEED_SHIFT         0
#define MH_LEC_NLP_CNG_SEED_MASK          0x0000FFFFu

/* TONE_COEF */
#define MH_LEC_TONE_COEF_NB_SHIFT         0
#define MH_LEC_TONE_COEF_NB_MASK          0x0000FFFFu
#define MH_LEC_TONE_COEF_WB_SHIFT         16
#define MH_LEC_TONE_COEF_WB_MASK          0xFFFF0000u

/* TONE_BLOCK */
#define MH_LEC_TONE_BLOCK_NB_SHIFT        0
#define MH_LEC_TONE_BLOCK_NB_MASK         0x000000FFu
#define MH_LEC_TONE_BLOCK_WB_SHIFT        8
#define MH_LEC_TONE_BLOCK_WB_MASK         0x0000FF00u

/* TONE_LEVEL */
#define MH_LEC_TONE_LEVEL_ABS_SHIFT       0
#define MH_LEC_TONE_LEVEL_ABS_MASK        0x0000FFFFu
#define MH_LEC_TONE_LEVEL_REL_SHIFT       16
#define MH_LEC_TONE_LEVEL_REL_MASK        0xFFFF0000u

/* TONE_TIMING */
#define MH_LEC_TONE_TIMING_MIN_BLOCKS_SHIFT  0
#define MH_LEC_TONE_TIMING_MIN_BLOCKS_MASK   0x000000FFu
#define MH_LEC_TONE_TIMING_REV_MIN_SHIFT     8
#define MH_LEC_TONE_TIMING_REV_MIN_MASK      0x0000FF00u
#define MH_LEC_TONE_TIMING_REV_MAX_SHIFT     16
#define MH_LEC_TONE_TIMING_REV_MAX_MASK      0x00FF0000u

/* TONE_ROT_NB and TONE_ROT_WB */
#define MH_LEC_TONE_ROT_COS_SHIFT         0
#define MH_LEC_TONE_ROT_COS_MASK          0x0000FFFFu
#define MH_LEC_TONE_ROT_SIN_SHIFT         16
#define MH_LEC_TONE_ROT_SIN_MASK          0xFFFF0000u

/* TONE_RELEASE */
#define MH_LEC_TONE_RELEASE_BLOCKS_SHIFT  0
#define MH_LEC_TONE_RELEASE_BLOCKS_MASK   0x0000FFFFu

/* TONE_SINE */
#define MH_LEC_TONE_SINE_NB_SHIFT         0
#define MH_LEC_TONE_SINE_NB_MASK          0x0000FFFFu
#define MH_LEC_TONE_SINE_WB_SHIFT         16
#define MH_LEC_TONE_SINE_WB_MASK          0xFFFF0000u

/* CH_STATE */
#define MH_LEC_CH_STATE_CLEAR_PENDING_SHIFT  0
#define MH_LEC_CH_STATE_CLEAR_PENDING_MASK   0x00000001u
#define MH_LEC_CH_STATE_FAR_ACTIVE_SHIFT     1
#define MH_LEC_CH_STATE_FAR_ACTIVE_MASK      0x00000002u
#define MH_LEC_CH_STATE_MISSING_SHIFT        2
#define MH_LEC_CH_STATE_MISSING_MASK         0x00000004u
#define MH_LEC_CH_STATE_MODE_SHIFT           3
#define MH_LEC_CH_STATE_MODE_MASK            0x00000018u
#define MH_LEC_CH_STATE_DISABLED_SHIFT       5
#define MH_LEC_CH_STATE_DISABLED_MASK        0x00000020u
#define MH_LEC_CH_STATE_DOUBLE_TALK_SHIFT    6
#define MH_LEC_CH_STATE_DOUBLE_TALK_MASK     0x00000040u
#define MH_LEC_CH_STATE_EPC_SHIFT            7
#define MH_LEC_CH_STATE_EPC_MASK             0x00000080u

/* CH_STATE.MODE values */
#define MH_LEC_MODE_ADAPT                 0u
#define MH_LEC_MODE_CLEAR                 1u
#define MH_LEC_MODE_HOLD                  2u
#define MH_LEC_MODE_HOLD_ZERO             3u

/* CH_ERLE */
#define MH_LEC_CH_ERLE_ERLE_SHIFT         0
#define MH_LEC_CH_ERLE_ERLE_MASK          0x0000FFFFu
#define MH_LEC_CH_ERLE_ERL_SHIFT          16
#define MH_LEC_CH_ERLE_ERL_MASK           0xFFFF0000u

/* Per-channel counters */
#define MH_LEC_CH_COUNT_SHIFT             0
#define MH_LEC_CH_COUNT_MASK              0x0000FFFFu

/* CH_TONE */
#define MH_LEC_CH_TONE_ANSWER_SHIFT       0
#define MH_LEC_CH_TONE_ANSWER_MASK        0x00000001u
#define MH_LEC_CH_TONE_REVERSAL_SHIFT     1
#define MH_LEC_CH_TONE_REVERSAL_MASK      0x00000002u

/* Reset values */
#define MH_LEC_STATUS_RESET               0x00000000u
#define MH_LEC_IRQ_STATUS_RESET           0x00000000u
#define MH_LEC_IRQ_ENABLE_RESET           0x00000000u
#define MH_LEC_FRAME_COUNT_RESET          0x00000000u
#define MH_LEC_FRAME_LOAD_RESET           0x00000000u
#define MH_LEC_STROBE_ERR_COUNT_RESET     0x00000000u
#define MH_LEC_PROTOCOL_COUNT_RESET       0x00000000u
#define MH_LEC_LATE_SOUT_COUNT_RESET      0x00000000u
#define MH_LEC_LATE_ROUT_COUNT_RESET      0x00000000u
#define MH_LEC_EPC_COUNT_RESET            0x00000000u
#define MH_LEC_DIVERGE_COUNT_RESET        0x00000000u
#define MH_LEC_UNDERRUN_FLAGS_RESET       0x00000000u
#define MH_LEC_OVERRUN_FLAGS_RESET        0x00000000u
#define MH_LEC_DROP_FLAGS_RESET           0x00000000u
#define MH_LEC_CH_ENABLE_RESET            0x00000000u
#define MH_LEC_CH_WIDEBAND_RESET          0x00000000u
#define MH_LEC_CH_FREEZE_RESET            0x00000000u
#define MH_LEC_CH_BYPASS_RESET            0x00000000u
#define MH_LEC_CH_NLP_ENABLE_RESET        0x00000000u
#define MH_LEC_CH_TONE_ENABLE_RESET       0x00000000u
#define MH_LEC_CH_CLEAR_RESET             0x00000000u
#define MH_LEC_MU_RESET                   0x00004000u
#define MH_LEC_ALPHA_RESET                0x00008000u
#define MH_LEC_DELTA_RESET                0x00010000u
#define MH_LEC_EPS_RESET                  0x00002000u
#define MH_LEC_FAR_FLOOR_RESET            0x00002000u
#define MH_LEC_DTD_GEIGEL_RESET           0x00C84000u
#define MH_LEC_DTD_NCC_RESET              0x0096C000u
#define MH_LEC_EPC_DETECT_RESET           0x01900600u
#define MH_LEC_EPC_BOOST_RESET            0x06408000u
#define MH_LEC_DIVERGE_RESET              0x0320FA00u
#define MH_LEC_NLP_GATE_RESET             0x00001200u
#define MH_LEC_NLP_RAMP_RESET             0x00400200u
#define MH_LEC_NLP_BACKGROUND_RESET       0x00400008u
#define MH_LEC_NLP_CNG_RESET              0x00000001u
#define MH_LEC_TONE_COEF_RESET            0x56E3F5F5u
#define MH_LEC_TONE_BLOCK_RESET           0x0000A050u
#define MH_LEC_TONE_LEVEL_RESET           0x40001FE1u
#define MH_LEC_TONE_TIMING_RESET          0x00322805u
#define MH_LEC_TONE_ROT_NB_RESET          0x00007FFFu
#define MH_LEC_TONE_ROT_WB_RESET          0x00007FFFu
#define MH_LEC_TONE_RELEASE_RESET         0x00000019u
#define MH_LEC_TONE_SINE_RESET            0x5DFE7F9Bu

#endif /* MH_LEC_REGS_H */
