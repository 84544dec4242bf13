#ifndef ITC_REGS_H
#define ITC_REGS_H

/* Itchen-UWB register map: byte offsets on the APB port, field masks and shifts. */

#define ITC_FIELD(value, name) (((unsigned long)(value) << name##_SHIFT) & name##_MASK)
#define ITC_GET(word, name)    (((word) & name##_MASK) >> name##_SHIFT)

/* control */
#define ITC_ID                      0x0000u
#define ITC_ID_VALUE                0x49544301u

#define ITC_CMD                     0x0004u
#define ITC_CMD_OP_MASK             0x00000007u
#define ITC_CMD_OP_SHIFT            0u
#define ITC_CMD_WHEN_MASK           0x00000030u
#define ITC_CMD_WHEN_SHIFT          4u
#define ITC_CMD_TURN_MASK           0x00000100u
#define ITC_CMD_TURN_SHIFT          8u
#define ITC_OP_RECEIVE              1u
#define ITC_OP_TRANSMIT             2u
#define ITC_OP_LISTEN               3u
#define ITC_OP_ABORT                4u
#define ITC_WHEN_NOW                0u
#define ITC_WHEN_TIME               1u
#define ITC_WHEN_SYNC               2u

#define ITC_STATUS                  0x0008u
#define ITC_IRQ_EN                  0x000Cu
#define ITC_STATUS_RX_TS            (1u << 0)
#define ITC_STATUS_RX_STS           (1u << 1)
#define ITC_STATUS_RX_PAYLOAD       (1u << 2)
#define ITC_STATUS_TX_DONE          (1u << 3)
#define ITC_STATUS_LISTEN_DONE      (1u << 4)
#define ITC_STATUS_OP_END           (1u << 5)
#define ITC_STATUS_BUSY             (1u << 8)
#define ITC_STATUS_STS_FAIL         (1u << 9)
#define ITC_STATUS_CRC_FAIL         (1u << 10)
#define ITC_STATUS_TS_INVALID       (1u << 11)
#define ITC_STATUS_ADC_GAP          (1u << 16)
#define ITC_STATUS_PRE_TIMEOUT      (1u << 17)
#define ITC_STATUS_SFD_TIMEOUT      (1u << 18)
#define ITC_STATUS_FRAME_TIMEOUT    (1u << 19)
#define ITC_STATUS_CIR_SHORT        (1u << 20)
#define ITC_STATUS_TX_LATE          (1u << 21)
#define ITC_STATUS_TB_JUMP          (1u << 22)
#define ITC_STATUS_CFG_ERR          (1u << 23)
#define ITC_STATUS_ABORTED          (1u << 24)
#define ITC_STATUS_LISTEN_LATE      (1u << 25)
#define ITC_STATUS_ERRORS           0x03FF0000u
#define ITC_STATUS_ALL              0x03FF0F3Fu

#define ITC_STATE                   0x0010u
#define ITC_STATE_OP_MASK           0x00000007u
#define ITC_STATE_OP_SHIFT          0u
#define ITC_STATE_WAITING_MASK      0x00000008u
#define ITC_STATE_WAITING_SHIFT     3u
#define ITC_STATE_PHASE_MASK        0x000000F0u
#define ITC_STATE_PHASE_SHIFT       4u
#define ITC_STATE_FRAME_MASK        0xFFFF0000u
#define ITC_STATE_FRAME_SHIFT       16u
#define ITC_PHASE_IDLE              0u
#define ITC_PHASE_SEARCH            1u
#define ITC_PHASE_SEED              2u
#define ITC_PHASE_ACCUMULATE        3u
#define ITC_PHASE_FIRST_PATH        4u
#define ITC_PHASE_START_OF_FRAME    5u
#define ITC_PHASE_DONE              6u
#define ITC_PHASE_GROUPS            7u

#define ITC_START_TIME_LO           0x0014u
#define ITC_START_TIME_HI           0x0018u
#define ITC_TURN_DELAY              0x001Cu
#define ITC_TB_LO                   0x0020u
#define ITC_TB_HI                   0x0024u
#define ITC_TIME_HI_MASK            0x000000FFu
#define ITC_TIME_HI_SHIFT           0u

/* configuration, shadowed */
#define ITC_CODE_CFG                0x0100u
#define ITC_CODE_CFG_L_MASK         0x0000007Fu
#define ITC_CODE_CFG_L_SHIFT        0u
#define ITC_CODE_CFG_PREAMBLE_MASK  0x000FFF00u
#define ITC_CODE_CFG_PREAMBLE_SHIFT 8u
#define ITC_CODE_CFG_M_MASK         0x1F000000u
#define ITC_CODE_CFG_M_SHIFT        24u

#define ITC_SFD_PATTERN             0x0104u
#define ITC_SFD_PATTERN_PLUS_MASK   0x0000FFFFu
#define ITC_SFD_PATTERN_PLUS_SHIFT  0u
#define ITC_SFD_PATTERN_MINUS_MASK  0xFFFF0000u
#define ITC_SFD_PATTERN_MINUS_SHIFT 16u

#define ITC_SFD_MATCH               0x0108u
#define ITC_SFD_MATCH_MIN_MASK      0x0000001Fu
#define ITC_SFD_MATCH_MIN_SHIFT     0u

#define ITC_RX_ACC                  0x010Cu
#define ITC_RX_ACC_SYMBOLS_MASK     0x000007FFu
#define ITC_RX_ACC_SYMBOLS_SHIFT    0u
#define ITC_RX_ACC_LOCK_MASK        0x07FF0000u
#define ITC_RX_ACC_LOCK_SHIFT       16u

#define ITC_RX_PEAK                 0x0110u
#define ITC_RX_PEAK_TAP_MASK        0x000003FFu
#define ITC_RX_PEAK_TAP_SHIFT       0u

#define ITC_ACQ_CFG0                0x0114u
#define ITC_ACQ_CFG0_KAPPA_MASK     0x000000FFu
#define ITC_ACQ_CFG0_KAPPA_SHIFT    0u
#define ITC_ACQ_CFG0_SHIFT_MASK     0x00000F00u
#define ITC_ACQ_CFG0_SHIFT_SHIFT    8u
#define ITC_ACQ_CFG0_LAMBDA_MASK    0x00FF0000u
#define ITC_ACQ_CFG0_LAMBDA_SHIFT   16u

#define ITC_ACQ_CFG1                0x0118u
#define ITC_ACQ_CFG1_WARMUP_MASK    0x000000FFu
#define ITC_ACQ_CFG1_WARMUP_SHIFT   0u
#define ITC_ACQ_CFG1_DWELL_MASK     0x00000F00u
#define ITC_ACQ_CFG1_DWELL_SHIFT    8u
#define ITC_ACQ_CFG1_WINDOW_MASK    0x03FF0000u
#define ITC_ACQ_CFG1_WINDOW_SHIFT   16u
#define ITC_ACQ_CFG1_WINDOW_EN_MASK 0x80000000u
#define ITC_ACQ_CFG1_WINDOW_EN_SHIFT 31u

#define ITC_FPD_CFG0                0x011Cu
#define ITC_FPD_CFG0_NOISE_MULT_MASK  0x000000FFu
#define ITC_FPD_CFG0_NOISE_MULT_SHIFT 0u
#define ITC_FPD_CFG0_PEAK_FRAC_MASK   0x0000FF00u
#define ITC_FPD_CFG0_PEAK_FRAC_SHIFT  8u
#define ITC_FPD_CFG0_NOISE_LOG2_MASK  0x000F0000u
#define ITC_FPD_CFG0_NOISE_LOG2_SHIFT 16u
#define ITC_FPD_CFG0_CHAN_WIN_MASK    0x3F000000u
#define ITC_FPD_CFG0_CHAN_WIN_SHIFT   24u

#define ITC_FPD_CFG1                0x0120u
#define ITC_FPD_CFG1_SEARCHBACK_MASK  0x000003FFu
#define ITC_FPD_CFG1_SEARCHBACK_SHIFT 0u

#define ITC_AGC_CFG                 0x0124u
#define ITC_AGC_CFG_ENABLE_MASK     0x00000001u
#define ITC_AGC_CFG_ENABLE_SHIFT    0u
#define ITC_AGC_CFG_GAIN_MASK       0x00001F00u
#define ITC_AGC_CFG_GAIN_SHIFT      8u
#define ITC_AGC_CFG_WINDOW_MASK     0x000F0000u
#define ITC_AGC_CFG_WINDOW_SHIFT    16u
#define ITC_AGC_CFG_DC_SHIFT_MASK   0x0F000000u
#define ITC_AGC_CFG_DC_SHIFT_SHIFT  24u

#define ITC_AGC_POWER               0x0128u
#define ITC_AGC_POWER_HIGH_MASK     0x0000FFFFu
#define ITC_AGC_POWER_HIGH_SHIFT    0u
#define ITC_AGC_POWER_LOW_MASK      0xFFFF0000u
#define ITC_AGC_POWER_LOW_SHIFT     16u

#define ITC_NCO_FREQ                0x012Cu
#define ITC_RX_PRE_TIMEOUT          0x0130u
#define ITC_RX_SFD_TIMEOUT          0x0134u
#define ITC_RX_FRAME_TIMEOUT        0x0138u
#define ITC_TIMEOUT_MASK            0x00FFFFFFu
#define ITC_TIMEOUT_SHIFT           0u

#define ITC_TX_ANT_DELAY            0x013Cu
#define ITC_TX_ANT_DELAY_MASK       0x0000FFFFu
#define ITC_TX_ANT_DELAY_SHIFT      0u

#define ITC_STS_CFG                 0x0140u
#define ITC_STS_CFG_BLOCKS_MASK     0x0000007Fu
#define ITC_STS_CFG_BLOCKS_SHIFT    0u
#define ITC_STS_CFG_TOLERANCE_MASK  0x0000FF00u
#define ITC_STS_CFG_TOLERANCE_SHIFT 8u
#define ITC_STS_CFG_FLOOR_MASK      0xFFFF0000u
#define ITC_STS_CFG_FLOOR_SHIFT     16u

#define ITC_PAY_CFG0                0x0144u
#define ITC_PAY_CFG0_SYMBOL_MASK    0x00000FFFu
#define ITC_PAY_CFG0_SYMBOL_SHIFT   0u
#define ITC_PAY_CFG0_BURST_MASK     0x0001F000u
#define ITC_PAY_CFG0_BURST_SHIFT    12u
#define ITC_PAY_CFG0_BYTES_MASK     0x00FE0000u
#define ITC_PAY_CFG0_BYTES_SHIFT    17u
#define ITC_PAY_CFG0_GAP_HI_MASK    0x0F000000u
#define ITC_PAY_CFG0_GAP_HI_SHIFT   24u

#define ITC_PAY_CFG1                0x0148u
#define ITC_PAY_CFG1_BURST_CODE_MASK  0x0000FFFFu
#define ITC_PAY_CFG1_BURST_CODE_SHIFT 0u
#define ITC_PAY_CFG1_GAP_MASK         0xFFFF0000u
#define ITC_PAY_CFG1_GAP_SHIFT        16u
#define ITC_PAY_GAP_MAX_NS          0xFFFFFu

/* the gap is 20 bits, its top four in PAY_CFG0 */
#define ITC_PAY_CFG0_GAP(gap_ns)    ITC_FIELD((unsigned long)(gap_ns) >> 16, ITC_PAY_CFG0_GAP_HI)
#define ITC_PAY_CFG1_GAP(gap_ns)    ITC_FIELD((unsigned long)(gap_ns) & 0xFFFFu, ITC_PAY_CFG1_GAP)
#define ITC_PAY_PIPELINE_NS         24u
#define ITC_PAY_FIRST_PATH_NS       1200u

#define ITC_LED_CFG0                0x0150u
#define ITC_LED_CFG0_TS_MASK        0x000003FFu
#define ITC_LED_CFG0_TS_SHIFT       0u
#define ITC_LED_CFG0_TSTEP_MASK     0x00007C00u
#define ITC_LED_CFG0_TSTEP_SHIFT    10u
#define ITC_LED_CFG0_TW_MASK        0x007F0000u
#define ITC_LED_CFG0_TW_SHIFT       16u
#define ITC_LED_CFG0_PG_MASK        0x3F000000u
#define ITC_LED_CFG0_PG_SHIFT       24u

#define ITC_LED_CFG1                0x0154u
#define ITC_LED_CFG1_DE_DELAY_MASK  0x000000FFu
#define ITC_LED_CFG1_DE_DELAY_SHIFT 0u
#define ITC_LED_CFG1_DUMP_MASK      0x00001F00u
#define ITC_LED_CFG1_DUMP_SHIFT     8u
#define ITC_LED_CFG1_RESET_MASK     0x001F0000u
#define ITC_LED_CFG1_RESET_SHIFT    16u
#define ITC_LED_CFG1_HANDOFF_MASK   0x80000000u
#define ITC_LED_CFG1_HANDOFF_SHIFT  31u

#define ITC_LED_CFG2                0x0158u
#define ITC_LED_CFG2_SEARCHBACK_MASK  0x000003FFu
#define ITC_LED_CFG2_SEARCHBACK_SHIFT 0u
#define ITC_TRK_CFG0                0x0160u
#define ITC_TRK_CFG0_DLL_PROP_MASK  0x0000001Fu
#define ITC_TRK_CFG0_DLL_PROP_SHIFT 0u
#define ITC_TRK_CFG0_DLL_RATE_MASK  0x00001F00u
#define ITC_TRK_CFG0_DLL_RATE_SHIFT 8u
#define ITC_TRK_CFG0_CARRIER_MASK   0x001F0000u
#define ITC_TRK_CFG0_CARRIER_SHIFT  16u
#define ITC_TRK_CFG1                0x0164u

/* results */
#define ITC_INFO_FRAME_MASK         0x0000FFFFu
#define ITC_INFO_FRAME_SHIFT        0u
#define ITC_INFO_VALID_MASK         0x00010000u
#define ITC_INFO_VALID_SHIFT        16u

#define ITC_RX_INFO                 0x0200u
#define ITC_RX_INFO_TS_INVALID_MASK  0x00020000u
#define ITC_RX_INFO_TS_INVALID_SHIFT 17u
#define ITC_RX_TS_LO                0x0204u
#define ITC_RX_TS_HI                0x0208u

#define ITC_FP_INDEX                0x020Cu
#define ITC_FP_INDEX_OFFSET_MASK    0x000007FFu
#define ITC_FP_INDEX_OFFSET_SHIFT   0u
#define ITC_FP_INDEX_FRAC_MASK      0x007F0000u
#define ITC_FP_INDEX_FRAC_SHIFT     16u

#define ITC_FP_TAP                  0x0210u
#define ITC_FP_TAP_TAP_MASK         0x000003FFu
#define ITC_FP_TAP_TAP_SHIFT        0u
#define ITC_FP_TAP_PEAK_MASK        0x03FF0000u
#define ITC_FP_TAP_PEAK_SHIFT       16u

#define ITC_FP_VALUE(n)             (0x0214u + 4u * (n))
#define ITC_FP_VALUE_BEFORE_I       ITC_FP_VALUE(0)
#define ITC_FP_VALUE_BEFORE_Q       ITC_FP_VALUE(1)
#define ITC_FP_VALUE_AT_I           ITC_FP_VALUE(2)
#define ITC_FP_VALUE_AT_Q           ITC_FP_VALUE(3)
#define ITC_FP_VALUE_AFTER_I        ITC_FP_VALUE(4)
#define ITC_FP_VALUE_AFTER_Q        ITC_FP_VALUE(5)

#define ITC_PEAK_MAG                0x022Cu
#define ITC_NOISE                   0x0230u
#define ITC_THRESHOLD               0x0234u
#define ITC_MAG_MASK                0x01FFFFFFu
#define ITC_MAG_SHIFT               0u
#define ITC_CLOCK_OFFSET            0x0238u
#define ITC_NCO_PHASE               0x023Cu
#define ITC_NCO_FREQ_RX             0x0240u

#define ITC_RX_DIAG                 0x0244u
#define ITC_RX_DIAG_GAIN_MASK       0x0000001Fu
#define ITC_RX_DIAG_GAIN_SHIFT      0u
#define ITC_RX_DIAG_SATURATED_MASK  0xFFFF0000u
#define ITC_RX_DIAG_SATURATED_SHIFT 16u

#define ITC_RX_ACC_COUNT            0x0248u
#define ITC_RX_ACC_COUNT_MASK       0x000007FFu
#define ITC_RX_ACC_COUNT_SHIFT      0u

#define ITC_STS_INFO                0x0250u
#define ITC_STS_INFO_CONSISTENT_MASK  0x00020000u
#define ITC_STS_INFO_CONSISTENT_SHIFT 17u
#define ITC_STS_FP                  0x0254u
#define ITC_STS_FP_OFFSET_MASK      0x000007FFu
#define ITC_STS_FP_OFFSET_SHIFT     0u
#define ITC_STS_PEAK                0x0258u
#define ITC_STS_NOISE               0x025Cu

#define ITC_PAY_INFO                0x0260u
#define ITC_PAY_INFO_CRC_GOOD_MASK  0x00020000u
#define ITC_PAY_INFO_CRC_GOOD_SHIFT 17u
#define ITC_PAY_INFO_BYTES_MASK     0x7F000000u
#define ITC_PAY_INFO_BYTES_SHIFT    24u

#define ITC_TX_INFO                 0x0270u
#define ITC_TX_TS_LO                0x0274u
#define ITC_TX_TS_HI                0x0278u

#define ITC_LED_INFO                0x0280u
#define ITC_LED_RESULT              0x0284u
#define ITC_LED_RESULT_FOUND_MASK   0x000003FFu
#define ITC_LED_RESULT_FOUND_SHIFT  0u
#define ITC_LED_RESULT_MAX_INDEX_MASK  0x03FF0000u
#define ITC_LED_RESULT_MAX_INDEX_SHIFT 16u
#define ITC_LED_RESULT_MAX_MASK     0xFC000000u
#define ITC_LED_RESULT_MAX_SHIFT    26u
#define ITC_LED_START_LO            0x0288u
#define ITC_LED_START_HI            0x028Cu
#define ITC_NCO_TIME_LO             0x0290u
#define ITC_NCO_TIME_HI             0x0294u

/* windows */
#define ITC_CODE(word)              (0x0400u + 4u * (word))
#define ITC_CODE_WORDS              8u
#define ITC_CHIP_ZERO               0u
#define ITC_CHIP_PLUS               1u
#define ITC_CHIP_MINUS              3u
#define ITC_CODE_CHIP_SHIFT(chip)   (2u * ((chip) % 16u))
#define ITC_CODE_CHIP_WORD(chip)    ((chip) / 16u)

#define ITC_KEY(word)               (0x0500u + 4u * (word))
#define ITC_KEY_TX_COUNTER(word)    (0x0510u + 4u * (word))
#define ITC_KEY_RX_COUNTER(word)    (0x0520u + 4u * (word))
#define ITC_KEY_WORDS               4u
#define ITC_STS_BLOCKS_MAX          64u

#define ITC_TX_BUF(word)            (0x0800u + 4u * (word))
#define ITC_RX_BUF(word)            (0x0900u + 4u * (word))
#define ITC_BUF_WORDS               32u
#define ITC_BUF_BYTES               128u

#define ITC_ADE(index)              (0x1000u + 4u * (index))
#define ITC_ADE_MASK                0x0000003Fu

#define ITC_CIR0_I(tap)             (0x4000u + 8u * (tap))
#define ITC_CIR0_Q(tap)             (0x4004u + 8u * (tap))
#define ITC_CIR1_I(tap)             (0x6000u + 8u * (tap))
#define ITC_CIR1_Q(tap)             (0x6004u + 8u * (tap))

#endif
