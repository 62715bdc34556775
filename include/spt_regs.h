/* Sampit-BB register map */

#ifndef SPT_REGS_H
#define SPT_REGS_H

/* Access kinds */
#define SPT_ACCESS_RO  0u
#define SPT_ACCESS_RW  1u
#define SPT_ACCESS_W1C 2u
#define SPT_ACCESS_WO  3u

/* Address windows */
#define SPT_GLOBAL_BASE     0x00000u
#define SPT_CHAN_BASE       0x01000u
#define SPT_CHAN_STRIDE     0x80u
#define SPT_MON_BASE        0x08000u
#define SPT_MON_STRIDE      0x20u
#define SPT_CODE_BASE       0x40000u
#define SPT_CODE_STRIDE     0x800u
#define SPT_NUM_CHANNELS    64u
#define SPT_CODE_WORDS      320u
#define SPT_SEC_BASE_WORD   320u
#define SPT_SEC_WORDS       64u
#define SPT_CFG_WORDS       23u
#define SPT_CFG_WORDS_ALL   27u

#define SPT_CHAN_ADDR(chan, offset) \
  (SPT_CHAN_BASE + SPT_CHAN_STRIDE * (unsigned)(chan) + (unsigned)(offset))
#define SPT_MON_ADDR(chan, offset) \
  (SPT_MON_BASE + SPT_MON_STRIDE * (unsigned)(chan) + (unsigned)(offset))
#define SPT_CODE_ADDR(chan, word) \
  (SPT_CODE_BASE + SPT_CODE_STRIDE * (unsigned)(chan) + 4u * (unsigned)(word))
#define SPT_SEC_ADDR(chan, word) SPT_CODE_ADDR((chan), SPT_SEC_BASE_WORD + (unsigned)(word))

/* Field helpers */
#define SPT_FIELD_GET(name, value) (((value) & name##_MASK) >> name##_SHIFT)
#define SPT_FIELD_SET(name, field) (((unsigned)(field) << name##_SHIFT) & name##_MASK)

/* Global registers */
#define SPT_VERSION                  0x000u
#define SPT_VERSION_ACCESS           SPT_ACCESS_RO
#define SPT_VERSION_RESET            0x00010100u
#define SPT_VERSION_MAJOR_MASK       0xFFFF0000u
#define SPT_VERSION_MAJOR_SHIFT      16u
#define SPT_VERSION_MINOR_MASK       0x0000FF00u
#define SPT_VERSION_MINOR_SHIFT      8u
#define SPT_VERSION_PATCH_MASK       0x000000FFu
#define SPT_VERSION_PATCH_SHIFT      0u

#define SPT_BUILD                    0x004u
#define SPT_BUILD_ACCESS             SPT_ACCESS_RO
#define SPT_BUILD_NUM_ENGINES_MASK   0x000000FFu
#define SPT_BUILD_NUM_ENGINES_SHIFT  0u
#define SPT_BUILD_VEVL_ENABLE_MASK   0x00000100u
#define SPT_BUILD_VEVL_ENABLE_SHIFT  8u
#define SPT_BUILD_SECONDARY_ENABLE_MASK  0x00000200u
#define SPT_BUILD_SECONDARY_ENABLE_SHIFT 9u

#define SPT_CONTROL                  0x008u
#define SPT_CONTROL_ACCESS           SPT_ACCESS_RW
#define SPT_CONTROL_RESET            0x00000000u
#define SPT_CONTROL_INTAKE_EN_MASK   0x00000001u
#define SPT_CONTROL_INTAKE_EN_SHIFT  0u
#define SPT_CONTROL_PARITY_INJECT_MASK  0x00000002u
#define SPT_CONTROL_PARITY_INJECT_SHIFT 1u

#define SPT_SAMPLE_COUNT_LO          0x010u
#define SPT_SAMPLE_COUNT_LO_ACCESS   SPT_ACCESS_RW
#define SPT_SAMPLE_COUNT_LO_RESET    0x00000000u

#define SPT_SAMPLE_COUNT_HI          0x014u
#define SPT_SAMPLE_COUNT_HI_ACCESS   SPT_ACCESS_RW
#define SPT_SAMPLE_COUNT_HI_RESET    0x00000000u

#define SPT_FILL_BLOCK               0x018u
#define SPT_FILL_BLOCK_ACCESS        SPT_ACCESS_RO
#define SPT_FILL_BLOCK_RESET         0x00000000u

#define SPT_MEAS_PERIOD              0x020u
#define SPT_MEAS_PERIOD_ACCESS       SPT_ACCESS_RW
#define SPT_MEAS_PERIOD_RESET        0x00000000u
#define SPT_MEAS_PERIOD_MIN          512u

#define SPT_MEAS_FIRST_LO            0x024u
#define SPT_MEAS_FIRST_LO_ACCESS     SPT_ACCESS_RW
#define SPT_MEAS_FIRST_LO_RESET      0x00000000u

#define SPT_MEAS_FIRST_HI            0x028u
#define SPT_MEAS_FIRST_HI_ACCESS     SPT_ACCESS_RW
#define SPT_MEAS_FIRST_HI_RESET      0x00000000u

#define SPT_MEAS_CONTROL             0x02Cu
#define SPT_MEAS_CONTROL_ACCESS      SPT_ACCESS_RW
#define SPT_MEAS_CONTROL_RESET       0x00000000u
#define SPT_MEAS_CONTROL_ENABLE_MASK  0x00000001u
#define SPT_MEAS_CONTROL_ENABLE_SHIFT 0u

/* IRQ_STATUS and IRQ_ENABLE share their bits; CHANNEL is read-only */
#define SPT_IRQ_STATUS               0x030u
#define SPT_IRQ_STATUS_ACCESS        SPT_ACCESS_W1C
#define SPT_IRQ_STATUS_RESET         0x00000000u
#define SPT_IRQ_ENABLE               0x034u
#define SPT_IRQ_ENABLE_ACCESS        SPT_ACCESS_RW
#define SPT_IRQ_ENABLE_RESET         0x00000000u
#define SPT_IRQ_CHANNEL_MASK         0x00000001u
#define SPT_IRQ_CHANNEL_SHIFT        0u
#define SPT_IRQ_PARITY_MASK          0x00000002u
#define SPT_IRQ_PARITY_SHIFT         1u
#define SPT_IRQ_OVERRUN_MASK         0x00000004u
#define SPT_IRQ_OVERRUN_SHIFT        2u
#define SPT_IRQ_RECORD_LOSS_MASK     0x00000008u
#define SPT_IRQ_RECORD_LOSS_SHIFT    3u
#define SPT_IRQ_REFUSED_MASK         0x00000010u
#define SPT_IRQ_REFUSED_SHIFT        4u

/* One bit a channel, channels 0 to 31 in LO and 32 to 63 in HI */
#define SPT_CHAN_EVENT_LO            0x038u
#define SPT_CHAN_EVENT_LO_ACCESS     SPT_ACCESS_W1C
#define SPT_CHAN_EVENT_LO_RESET      0x00000000u
#define SPT_CHAN_EVENT_HI            0x03Cu
#define SPT_CHAN_EVENT_HI_ACCESS     SPT_ACCESS_W1C
#define SPT_CHAN_EVENT_HI_RESET      0x00000000u

#define SPT_RECORD_DROPS             0x040u
#define SPT_RECORD_DROPS_ACCESS      SPT_ACCESS_RO
#define SPT_RECORD_DROPS_RESET       0x00000000u

#define SPT_REFUSAL                  0x044u
#define SPT_REFUSAL_ACCESS           SPT_ACCESS_RO
#define SPT_REFUSAL_RESET            0x00000000u
#define SPT_REFUSAL_CHANNEL_MASK     0x0000003Fu
#define SPT_REFUSAL_CHANNEL_SHIFT    0u
#define SPT_REFUSAL_CAUSE_MASK       0x00000F00u
#define SPT_REFUSAL_CAUSE_SHIFT      8u

/* Channel registers, offsets inside a channel window. Words marked cfg and
 * the handover words are undefined after reset and must be written before
 * the first COMMIT and START. */
#define SPT_CH_MODE                  0x00u
#define SPT_CH_MODE_ACCESS           SPT_ACCESS_RW
#define SPT_CH_MODE_BOC_MASK         0x00000001u
#define SPT_CH_MODE_BOC_SHIFT        0u
#define SPT_CH_MODE_PILOT_MASK       0x00000002u
#define SPT_CH_MODE_PILOT_SHIFT      1u
#define SPT_CH_MODE_M_MASK           0x000000F0u
#define SPT_CH_MODE_M_SHIFT          4u

#define SPT_CH_CODE                  0x04u
#define SPT_CH_CODE_ACCESS           SPT_ACCESS_RW
#define SPT_CH_CODE_CODE_LEN_MASK    0x00003FFFu
#define SPT_CH_CODE_CODE_LEN_SHIFT   0u
#define SPT_CH_CODE_EPOCH_LEN_MASK   0x3FFF0000u
#define SPT_CH_CODE_EPOCH_LEN_SHIFT  16u
#define SPT_CODE_LEN_MAX             10230u

#define SPT_CH_INTEG                 0x08u
#define SPT_CH_INTEG_ACCESS          SPT_ACCESS_RW
#define SPT_CH_INTEG_INTEG_EPOCHS_MASK     0x000000FFu
#define SPT_CH_INTEG_INTEG_EPOCHS_SHIFT    0u
#define SPT_CH_INTEG_EPOCHS_PER_CODE_MASK  0x0000FF00u
#define SPT_CH_INTEG_EPOCHS_PER_CODE_SHIFT 8u
#define SPT_CH_INTEG_SEC_LEN_MASK    0x0FFF0000u
#define SPT_CH_INTEG_SEC_LEN_SHIFT   16u
#define SPT_SEC_LEN_MAX              2048u

#define SPT_CH_SPACING               0x0Cu
#define SPT_CH_SPACING_ACCESS        SPT_ACCESS_RW
#define SPT_SPACING_LIMIT            0x80000000u

#define SPT_CH_CODE_NOMINAL          0x10u
#define SPT_CH_CODE_NOMINAL_ACCESS   SPT_ACCESS_RW

#define SPT_CH_AID                   0x14u
#define SPT_CH_AID_ACCESS            SPT_ACCESS_RW
#define SPT_CH_AID_SCALE_MASK        0x00FFFFFFu
#define SPT_CH_AID_SCALE_SHIFT       0u

#define SPT_CH_KAPPA                 0x18u
#define SPT_CH_KAPPA_ACCESS          SPT_ACCESS_RW
#define SPT_CH_KAPPA_PULL_MASK       0x000000FFu
#define SPT_CH_KAPPA_PULL_SHIFT      0u
#define SPT_CH_KAPPA_TRACK_MASK      0x0000FF00u
#define SPT_CH_KAPPA_TRACK_SHIFT     8u
#define SPT_CH_KAPPA_STEP_MASK       0x00FF0000u
#define SPT_CH_KAPPA_STEP_SHIFT      16u

#define SPT_CH_MON0                  0x1Cu
#define SPT_CH_MON0_ACCESS           SPT_ACCESS_RW
#define SPT_CH_MON0_SIG_THR_MASK     0x000000FFu
#define SPT_CH_MON0_SIG_THR_SHIFT    0u
#define SPT_CH_MON0_AVG_SHIFT_MASK   0x00000F00u
#define SPT_CH_MON0_AVG_SHIFT_SHIFT  8u
#define SPT_CH_MON0_SLIP_SHIFT_MASK  0x0000F000u
#define SPT_CH_MON0_SLIP_SHIFT_SHIFT 12u
#define SPT_CH_MON0_LOCK_ON_MASK     0x00FF0000u
#define SPT_CH_MON0_LOCK_ON_SHIFT    16u
#define SPT_CH_MON0_LOCK_OFF_MASK    0xFF000000u
#define SPT_CH_MON0_LOCK_OFF_SHIFT   24u

#define SPT_CH_MON1                  0x20u
#define SPT_CH_MON1_ACCESS           SPT_ACCESS_RW
#define SPT_CH_MON1_PLI_THR_MASK     0x0000FFFFu
#define SPT_CH_MON1_PLI_THR_SHIFT    0u
#define SPT_CH_MON1_WINDOW_MASK      0x00FF0000u
#define SPT_CH_MON1_WINDOW_SHIFT     16u
#define SPT_CH_MON1_SETTLE_MASK      0xFF000000u
#define SPT_CH_MON1_SETTLE_SHIFT     24u

/* Coefficient sets of seven words each */
#define SPT_CH_COEF_TRACK            0x24u
#define SPT_CH_COEF_WIDE             0x40u
#define SPT_CH_COEF_ACCESS           SPT_ACCESS_RW
#define SPT_CH_COEF(set, index)      ((set) + 4u * (unsigned)(index))
#define SPT_COEF_DLL_K1              0u
#define SPT_COEF_DLL_K2              1u
#define SPT_COEF_PLL_K1              2u
#define SPT_COEF_PLL_K2              3u
#define SPT_COEF_PLL_K3              4u
#define SPT_COEF_FLL_K1              5u
#define SPT_COEF_FLL_K2              6u
#define SPT_COEF_MANT_MASK           0x0000FFFFu
#define SPT_COEF_MANT_SHIFT          0u
#define SPT_COEF_SHIFT_MASK          0x001F0000u
#define SPT_COEF_SHIFT_SHIFT         16u

#define SPT_CH_LOCK_STATUS           0x5Cu
#define SPT_CH_LOCK_STATUS_ACCESS    SPT_ACCESS_RO
#define SPT_CH_LOCK_STATUS_RESET     0x00000000u
#define SPT_CH_LOCK_STATUS_CODE_LOCK_MASK     0x00000001u
#define SPT_CH_LOCK_STATUS_CODE_LOCK_SHIFT    0u
#define SPT_CH_LOCK_STATUS_CARRIER_LOCK_MASK  0x00000002u
#define SPT_CH_LOCK_STATUS_CARRIER_LOCK_SHIFT 1u
#define SPT_CH_LOCK_STATUS_SIDE_PEAK_MASK     0x00000004u
#define SPT_CH_LOCK_STATUS_SIDE_PEAK_SHIFT    2u
#define SPT_CH_LOCK_STATUS_RECOVERY_MASK      0x00000008u
#define SPT_CH_LOCK_STATUS_RECOVERY_SHIFT     3u
#define SPT_CH_LOCK_STATUS_CN0_MASK           0xFFFF0000u
#define SPT_CH_LOCK_STATUS_CN0_SHIFT          16u

/* Handover words */
#define SPT_CH_HO_START              0x60u
#define SPT_CH_HO_CHIP               0x64u
#define SPT_CH_HO_FRAC               0x68u
#define SPT_CH_HO_CODE_RATE          0x6Cu
#define SPT_CH_HO_PHASE              0x70u
#define SPT_CH_HO_CARRIER_RATE       0x74u
#define SPT_CH_HO_COUNTS             0x78u
#define SPT_CH_HO_ACCESS             SPT_ACCESS_RW
#define SPT_CH_HO_CHIP_CHIP_MASK     0x00003FFFu
#define SPT_CH_HO_CHIP_CHIP_SHIFT    0u
#define SPT_CH_HO_CHIP_ECHIP_MASK    0x3FFF0000u
#define SPT_CH_HO_CHIP_ECHIP_SHIFT   16u
#define SPT_CH_HO_COUNTS_ECOUNT_MASK 0x000000FFu
#define SPT_CH_HO_COUNTS_ECOUNT_SHIFT 0u
#define SPT_CH_HO_COUNTS_SEC_MASK    0x07FF0000u
#define SPT_CH_HO_COUNTS_SEC_SHIFT   16u

/* COMMAND on write, STATUS on read */
#define SPT_CH_COMMAND               0x7Cu
#define SPT_CH_COMMAND_ACCESS        SPT_ACCESS_WO
#define SPT_CH_COMMAND_OP_MASK       0x00000003u
#define SPT_CH_COMMAND_OP_SHIFT      0u
#define SPT_CMD_COMMIT               1u
#define SPT_CMD_START                2u
#define SPT_CMD_STOP                 3u

#define SPT_CH_STATUS                0x7Cu
#define SPT_CH_STATUS_ACCESS         SPT_ACCESS_RO
#define SPT_CH_STATUS_RESET          0x00000000u
#define SPT_CH_STATUS_RUNNING_MASK   0x00000001u
#define SPT_CH_STATUS_RUNNING_SHIFT  0u
#define SPT_CH_STATUS_COMMIT_BUSY_MASK  0x00000002u
#define SPT_CH_STATUS_COMMIT_BUSY_SHIFT 1u
#define SPT_CH_STATUS_CAUSE_MASK     0x000000F0u
#define SPT_CH_STATUS_CAUSE_SHIFT    4u
#define SPT_CH_STATUS_GEN_MASK       0x00000F00u
#define SPT_CH_STATUS_GEN_SHIFT      8u
#define SPT_CH_STATUS_SESSION_MASK   0x00FF0000u
#define SPT_CH_STATUS_SESSION_SHIFT  16u

/* Channel monitor window, offsets inside a channel's monitor window. The four
 * words are configuration words 23 to 26 of a COMMIT, undefined after reset
 * like the others. Other offsets return SLVERR. */
#define SPT_MON_MON2                 0x00u
#define SPT_MON_MON2_ACCESS          SPT_ACCESS_RW
#define SPT_MON_MON2_ENERGY_THR_MASK  0x000000FFu
#define SPT_MON_MON2_ENERGY_THR_SHIFT 0u
#define SPT_MON_MON2_WD_THR_MASK     0x0000FF00u
#define SPT_MON_MON2_WD_THR_SHIFT    8u
#define SPT_MON_MON2_WD_LIMIT_MASK   0x00FF0000u
#define SPT_MON_MON2_WD_LIMIT_SHIFT  16u
#define SPT_MON_MON2_SLIP_THR_MASK   0xFF000000u
#define SPT_MON_MON2_SLIP_THR_SHIFT  24u

#define SPT_MON_REC0                 0x04u
#define SPT_MON_REC0_ACCESS          SPT_ACCESS_RW
#define SPT_MON_REC0_STEP_MASK       0x0000FFFFu
#define SPT_MON_REC0_STEP_SHIFT      0u
#define SPT_MON_REC0_COUNT_MASK      0x00FF0000u
#define SPT_MON_REC0_COUNT_SHIFT     16u
#define SPT_MON_REC0_DWELL_MASK      0x0F000000u
#define SPT_MON_REC0_DWELL_SHIFT     24u
#define SPT_MON_REC0_MAX_FAIL_MASK   0xF0000000u
#define SPT_MON_REC0_MAX_FAIL_SHIFT  28u
#define SPT_REC_SWEEP_MIN            0x30000u

#define SPT_MON_REC1                 0x08u
#define SPT_MON_REC1_ACCESS          SPT_ACCESS_RW
#define SPT_MON_REC1_WAIT_MASK       0x000000FFu
#define SPT_MON_REC1_WAIT_SHIFT      0u
#define SPT_MON_REC1_LOCK_HOLD_MASK  0x0000FF00u
#define SPT_MON_REC1_LOCK_HOLD_SHIFT 8u
#define SPT_MON_REC1_RAMP_HOLD_MASK  0x00FF0000u
#define SPT_MON_REC1_RAMP_HOLD_SHIFT 16u
#define SPT_MON_REC1_CN0_FLOOR_MASK  0xFF000000u
#define SPT_MON_REC1_CN0_FLOOR_SHIFT 24u

#define SPT_MON_MON3                 0x0Cu
#define SPT_MON_MON3_ACCESS          SPT_ACCESS_RW
#define SPT_MON_MON3_NBW_MASK        0x0000FFFFu
#define SPT_MON_MON3_NBW_SHIFT       0u
#define SPT_MON_MON3_CN0_OFFSET_MASK  0xFFFF0000u
#define SPT_MON_MON3_CN0_OFFSET_SHIFT 16u
#define SPT_NBW_ONE                  0x1000u

/* Causes in STATUS and REFUSAL */
#define SPT_CAUSE_NONE               0u
#define SPT_CAUSE_HOST_STOP          1u
#define SPT_CAUSE_PARITY             2u
#define SPT_CAUSE_OVERRUN            3u
#define SPT_CAUSE_RECOVERY_FAILED    4u
#define SPT_CAUSE_START_LATE         5u
#define SPT_CAUSE_CONFIG             6u
#define SPT_CAUSE_BUSY               7u

/* Measurement record, six 64-bit beats */
#define SPT_REC_BEATS                6u
#define SPT_REC_TYPE_MEAS            1u
#define SPT_REC_FLAG_CODE_LOCK       0x0001u
#define SPT_REC_FLAG_CARRIER_LOCK    0x0002u
#define SPT_REC_FLAG_SIDE_PEAK       0x0004u
#define SPT_REC_FLAG_CYCLE_SLIP      0x0008u
#define SPT_REC_FLAG_SATURATION      0x0010u
#define SPT_REC_FLAG_RECOVERY        0x0020u
#define SPT_REC_FLAG_PILOT           0x0040u
#define SPT_REC_FLAG_RECORD_LOSS     0x0080u
#define SPT_REC_FLAG_KAPPA_MASK      0xFF00u
#define SPT_REC_FLAG_KAPPA_SHIFT     8u

#endif
