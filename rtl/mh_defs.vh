// Mahina-LEC shared definitions

`ifndef MH_DEFS_VH
`define MH_DEFS_VH

// Datapath widths
`define MH_SAMPLE_W 16
`define MH_COEF_W 24
`define MH_ACC_W 48
`define MH_STEP_A_W 24
`define MH_STEP_B_W 16
`define MH_SHIFT_W 6
`define MH_PAIR_W 9
`define MH_ENERGY_W 41
`define MH_L1_W 34
`define MH_WEIGHTED_W 41
`define MH_RECIP_IN_W 48
`define MH_RECIP_MANT_W 16
`define MH_RECIP_EXP_W 6

// Channel and stream fields
`define MH_MAX_CHANNELS 32
`define MH_CH_W 5
`define MH_TUSER_W 6
`define MH_APB_ADDR_W 12
`define MH_APB_DATA_W 32
`define MH_COUNT_W 16

// Pass modes
`define MH_MODE_W 2
`define MH_MODE_ADAPT 2'd0
`define MH_MODE_CLEAR 2'd1
`define MH_MODE_HOLD 2'd2
`define MH_MODE_HOLD_ZERO 2'd3

// Nonlinear processor fields and context words
`define MH_NLP_ORDER 6
`define MH_NLP_ACF_W 40
`define MH_NLP_COUNT_W 8
`define MH_NLP_POWER_W 37
`define MH_NLP_LFSR_W 32
`define MH_NLP_COEF_W 21
`define MH_NLP_GAIN_W 19
`define MH_NLP_WEIGHT_W 17
`define MH_NLP_WORD_W 64
`define MH_NLP_WORD_IDX_W 4
`define MH_NLP_STEP_W 5
`define MH_NLP_STAT_W 2

// Register addresses
`define MH_REG_ID 12'h000
`define MH_REG_CONFIG 12'h004
`define MH_REG_STATUS 12'h008
`define MH_REG_IRQ_STATUS 12'h00C
`define MH_REG_IRQ_ENABLE 12'h010
`define MH_REG_FRAME_COUNT 12'h014
`define MH_REG_FRAME_LOAD 12'h018
`define MH_REG_STROBE_ERR_COUNT 12'h01C
`define MH_REG_PROTOCOL_COUNT 12'h020
`define MH_REG_LATE_SOUT_COUNT 12'h024
`define MH_REG_LATE_ROUT_COUNT 12'h028
`define MH_REG_EPC_COUNT 12'h02C
`define MH_REG_UNDERRUN_FLAGS 12'h030
`define MH_REG_OVERRUN_FLAGS 12'h034
`define MH_REG_DROP_FLAGS 12'h038
`define MH_REG_DIVERGE_COUNT 12'h03C
`define MH_REG_CH_ENABLE 12'h040
`define MH_REG_CH_WIDEBAND 12'h044
`define MH_REG_CH_FREEZE 12'h048
`define MH_REG_CH_BYPASS 12'h04C
`define MH_REG_CH_NLP_ENABLE 12'h050
`define MH_REG_CH_TONE_ENABLE 12'h054
`define MH_REG_CH_CLEAR 12'h058
`define MH_REG_MU 12'h060
`define MH_REG_ALPHA 12'h064
`define MH_REG_DELTA 12'h068
`define MH_REG_EPS 12'h06C
`define MH_REG_FAR_FLOOR 12'h070
`define MH_REG_DTD_GEIGEL 12'h080
`define MH_REG_DTD_NCC 12'h084
`define MH_REG_EPC_DETECT 12'h088
`define MH_REG_EPC_BOOST 12'h08C
`define MH_REG_DIVERGE 12'h090
`define MH_REG_NLP_GATE 12'h0A0
`define MH_REG_NLP_RAMP 12'h0A4
`define MH_REG_NLP_BACKGROUND 12'h0A8
`define MH_REG_NLP_CNG 12'h0AC
`define MH_REG_TONE_COEF 12'h0C0
`define MH_REG_TONE_BLOCK 12'h0C4
`define MH_REG_TONE_LEVEL 12'h0C8
`define MH_REG_TONE_TIMING 12'h0CC
`define MH_REG_TONE_ROT_NB 12'h0D0
`define MH_REG_TONE_ROT_WB 12'h0D4
`define MH_REG_TONE_RELEASE 12'h0D8
`define MH_REG_TONE_SINE 12'h0DC
`define MH_REG_CH_BASE 12'h400
`define MH_REG_CH_STRIDE 12'h020
`define MH_REG_CH_STATE 12'h000
`define MH_REG_CH_POWER 12'h004
`define MH_REG_CH_L1 12'h008
`define MH_REG_CH_ERLE 12'h00C
`define MH_REG_CH_UNDERRUN_COUNT 12'h010
`define MH_REG_CH_OVERRUN_COUNT 12'h014
`define MH_REG_CH_DROP_COUNT 12'h018
`define MH_REG_CH_TONE 12'h01C

// Identification
`define MH_ID_VALUE 32'h4D48_4C43

// Interrupt status bits
`define MH_IRQ_W 11
`define MH_IRQ_STROBE_ERR 0
`define MH_IRQ_PROTOCOL 1
`define MH_IRQ_UNDERRUN 2
`define MH_IRQ_OVERRUN 3
`define MH_IRQ_DROP 4
`define MH_IRQ_LATE 5
`define MH_IRQ_FRAME 6
`define MH_IRQ_DIVERGE 7
`define MH_IRQ_EPC 8
`define MH_IRQ_TONE_ANSWER 9
`define MH_IRQ_TONE_REVERSAL 10

// Channel state bits
`define MH_STATE_W 8
`define MH_STATE_CLEAR_PENDING 0
`define MH_STATE_FAR_ACTIVE 1
`define MH_STATE_MISSING 2
`define MH_STATE_MODE_LSB 3
`define MH_STATE_DISABLED 5
`define MH_STATE_DOUBLE_TALK 6
`define MH_STATE_EPC 7

`endif
