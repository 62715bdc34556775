/* Sampit-BB acquisition engine register map */

#ifndef SPT_ACQ_REGS_H
#define SPT_ACQ_REGS_H

/* Access kinds */
#define SPT_ACQ_ACCESS_RO  0u
#define SPT_ACQ_ACCESS_RW  1u
#define SPT_ACQ_ACCESS_W1C 2u
#define SPT_ACQ_ACCESS_WO  3u

/* Build limits */
#define SPT_ACQ_N_MAX_DEFAULT        32768u
#define SPT_ACQ_SNAP_SAMPLES_DEFAULT 131072u
#define SPT_ACQ_LOG_N_MIN            10u
#define SPT_ACQ_MAX_CODE_LEN         10230u
#define SPT_ACQ_M_MAX                12u
#define SPT_ACQ_RATE_MIN             0x08000000u
#define SPT_ACQ_PWR_LOG_MIN          4u
#define SPT_ACQ_PWR_LOG_MAX          16u
#define SPT_ACQ_JOB_QUEUE_DEPTH      2u

/* Field helpers */
#define SPT_ACQ_FIELD_GET(name, value) (((value) & name##_MASK) >> name##_SHIFT)
#define SPT_ACQ_FIELD_SET(name, field) (((unsigned)(field) << name##_SHIFT) & name##_MASK)

/* Registers */
#define SPT_ACQ_VERSION              0x000u
#define SPT_ACQ_VERSION_ACCESS       SPT_ACQ_ACCESS_RO
#define SPT_ACQ_VERSION_RESET        0x00010000u
#define SPT_ACQ_VERSION_MAJOR_MASK   0xFFFF0000u
#define SPT_ACQ_VERSION_MAJOR_SHIFT  16u
#define SPT_ACQ_VERSION_MINOR_MASK   0x0000FFFFu
#define SPT_ACQ_VERSION_MINOR_SHIFT  0u

#define SPT_ACQ_CMD                  0x004u
#define SPT_ACQ_CMD_ACCESS           SPT_ACQ_ACCESS_WO
#define SPT_ACQ_CMD_CAPTURE          0x00000001u
#define SPT_ACQ_CMD_START            0x00000002u
#define SPT_ACQ_CMD_ABORT            0x00000004u
#define SPT_ACQ_CMD_PWR_RESTART      0x00000008u

#define SPT_ACQ_STATUS               0x008u
#define SPT_ACQ_STATUS_ACCESS        SPT_ACQ_ACCESS_RO
#define SPT_ACQ_STATUS_RESET         0x00000000u
#define SPT_ACQ_STATUS_CAPTURE_BUSY_MASK  0x00000001u
#define SPT_ACQ_STATUS_CAPTURE_BUSY_SHIFT 0u
#define SPT_ACQ_STATUS_SNAP_VALID_MASK    0x00000002u
#define SPT_ACQ_STATUS_SNAP_VALID_SHIFT   1u
#define SPT_ACQ_STATUS_JOB_RUNNING_MASK   0x00000004u
#define SPT_ACQ_STATUS_JOB_RUNNING_SHIFT  2u
#define SPT_ACQ_STATUS_JOBS_MASK          0x00000030u
#define SPT_ACQ_STATUS_JOBS_SHIFT         4u
#define SPT_ACQ_STATUS_REFUSAL_MASK       0x00000F00u
#define SPT_ACQ_STATUS_REFUSAL_SHIFT      8u
#define SPT_ACQ_STATUS_TAG_MASK           0xFFFF0000u
#define SPT_ACQ_STATUS_TAG_SHIFT          16u

#define SPT_ACQ_IRQ_STATUS           0x00Cu
#define SPT_ACQ_IRQ_STATUS_ACCESS    SPT_ACQ_ACCESS_W1C
#define SPT_ACQ_IRQ_STATUS_RESET     0x00000000u
#define SPT_ACQ_IRQ_ENABLE           0x010u
#define SPT_ACQ_IRQ_ENABLE_ACCESS    SPT_ACQ_ACCESS_RW
#define SPT_ACQ_IRQ_ENABLE_RESET     0x00000000u

#define SPT_ACQ_BIN_STATUS           0x014u
#define SPT_ACQ_BIN_STATUS_ACCESS    SPT_ACQ_ACCESS_RO
#define SPT_ACQ_BIN_STATUS_RESET     0x00000000u
#define SPT_ACQ_BIN_STATUS_BIN_MASK  0x000003FFu
#define SPT_ACQ_BIN_STATUS_BIN_SHIFT 0u

#define SPT_ACQ_CAP_CTRL             0x020u
#define SPT_ACQ_CAP_CTRL_ACCESS      SPT_ACQ_ACCESS_RW
#define SPT_ACQ_CAP_CTRL_RESET       0x00000A00u
#define SPT_ACQ_CAP_CTRL_TIMED_MASK     0x00000001u
#define SPT_ACQ_CAP_CTRL_TIMED_SHIFT    0u
#define SPT_ACQ_CAP_CTRL_SHIFT_MASK     0x00000070u
#define SPT_ACQ_CAP_CTRL_SHIFT_SHIFT    4u
#define SPT_ACQ_CAP_CTRL_PWR_LOG_MASK   0x00001F00u
#define SPT_ACQ_CAP_CTRL_PWR_LOG_SHIFT  8u

#define SPT_ACQ_CAP_RATE             0x024u
#define SPT_ACQ_CAP_RATE_ACCESS      SPT_ACQ_ACCESS_RW
#define SPT_ACQ_CAP_RATE_RESET       0x1B4E81B5u

#define SPT_ACQ_CAP_LEN              0x028u
#define SPT_ACQ_CAP_LEN_ACCESS       SPT_ACQ_ACCESS_RW
#define SPT_ACQ_CAP_LEN_RESET        0x00000000u
#define SPT_ACQ_CAP_LEN_LEN_MASK     0x0003FFFFu
#define SPT_ACQ_CAP_LEN_LEN_SHIFT    0u

#define SPT_ACQ_CAP_AT_LO            0x02Cu
#define SPT_ACQ_CAP_AT_HI            0x030u
#define SPT_ACQ_CAP_AT_ACCESS        SPT_ACQ_ACCESS_RW
#define SPT_ACQ_CAP_AT_RESET         0x00000000u

#define SPT_ACQ_CAP_START_LO         0x034u
#define SPT_ACQ_CAP_START_HI         0x038u
#define SPT_ACQ_CAP_START_ACCESS     SPT_ACQ_ACCESS_RO
#define SPT_ACQ_CAP_START_RESET      0x00000000u

#define SPT_ACQ_CAP_SAT              0x03Cu
#define SPT_ACQ_CAP_SAT_ACCESS       SPT_ACQ_ACCESS_RO
#define SPT_ACQ_CAP_SAT_RESET        0x00000000u

/* Reading COUNT_LO holds the upper half for the next read of COUNT_HI */
#define SPT_ACQ_COUNT_LO             0x040u
#define SPT_ACQ_COUNT_HI             0x044u
#define SPT_ACQ_COUNT_ACCESS         SPT_ACQ_ACCESS_RO
#define SPT_ACQ_COUNT_RESET          0x00000000u

#define SPT_ACQ_PWR_MEAN             0x048u
#define SPT_ACQ_PWR_MEAN_ACCESS      SPT_ACQ_ACCESS_RO
#define SPT_ACQ_PWR_MEAN_RESET       0x00000000u
#define SPT_ACQ_PWR_COUNT            0x04Cu
#define SPT_ACQ_PWR_COUNT_ACCESS     SPT_ACQ_ACCESS_RO
#define SPT_ACQ_PWR_COUNT_RESET      0x00000000u

#define SPT_ACQ_SNAP_LEN             0x050u
#define SPT_ACQ_SNAP_LEN_ACCESS      SPT_ACQ_ACCESS_RO
#define SPT_ACQ_SNAP_LEN_RESET       0x00000000u
#define SPT_ACQ_SNAP_LEN_LEN_MASK    0x0003FFFFu
#define SPT_ACQ_SNAP_LEN_LEN_SHIFT   0u

/* Staged job registers, copied by START */
#define SPT_ACQ_JOB_ACCESS           SPT_ACQ_ACCESS_RW
#define SPT_ACQ_JOB_RESET            0x00000000u

#define SPT_ACQ_JOB_CODE             0x080u
#define SPT_ACQ_JOB_CODE_BANK_MASK       0x00000001u
#define SPT_ACQ_JOB_CODE_BANK_SHIFT      0u
#define SPT_ACQ_JOB_CODE_M_MASK          0x000000F0u
#define SPT_ACQ_JOB_CODE_M_SHIFT         4u
#define SPT_ACQ_JOB_CODE_CODE_LEN_MASK   0x3FFF0000u
#define SPT_ACQ_JOB_CODE_CODE_LEN_SHIFT  16u

#define SPT_ACQ_JOB_STEP             0x084u

#define SPT_ACQ_JOB_SIZE             0x088u
#define SPT_ACQ_JOB_SIZE_LOG_N_MASK      0x0000000Fu
#define SPT_ACQ_JOB_SIZE_LOG_N_SHIFT     0u
#define SPT_ACQ_JOB_SIZE_PADDED_MASK     0x00000010u
#define SPT_ACQ_JOB_SIZE_PADDED_SHIFT    4u
#define SPT_ACQ_JOB_SIZE_K_MASK          0x0000FF00u
#define SPT_ACQ_JOB_SIZE_K_SHIFT         8u
#define SPT_ACQ_JOB_SIZE_B_MASK          0x03FF0000u
#define SPT_ACQ_JOB_SIZE_B_SHIFT         16u

#define SPT_ACQ_JOB_F0               0x08Cu
#define SPT_ACQ_JOB_DF               0x090u
#define SPT_ACQ_JOB_DRIFT0           0x094u
#define SPT_ACQ_JOB_DRIFT_STEP       0x098u
#define SPT_ACQ_DRIFT_FRAC_BITS      16u

#define SPT_ACQ_JOB_SCALE_FWD        0x09Cu
#define SPT_ACQ_JOB_SCALE_FWD_CODE_MASK  0x0000FFFFu
#define SPT_ACQ_JOB_SCALE_FWD_CODE_SHIFT 0u
#define SPT_ACQ_JOB_SCALE_FWD_DATA_MASK  0xFFFF0000u
#define SPT_ACQ_JOB_SCALE_FWD_DATA_SHIFT 16u

#define SPT_ACQ_JOB_SCALE_INV        0x0A0u
#define SPT_ACQ_JOB_SCALE_INV_INV_MASK         0x0000FFFFu
#define SPT_ACQ_JOB_SCALE_INV_INV_SHIFT        0u
#define SPT_ACQ_JOB_SCALE_INV_MUL_SHIFT_MASK   0x001F0000u
#define SPT_ACQ_JOB_SCALE_INV_MUL_SHIFT_SHIFT  16u
#define SPT_ACQ_JOB_SCALE_INV_PWR_SHIFT_MASK   0x0F000000u
#define SPT_ACQ_JOB_SCALE_INV_PWR_SHIFT_SHIFT  24u

#define SPT_ACQ_JOB_DETECT           0x0A4u
#define SPT_ACQ_JOB_DETECT_THR_MASK      0x0000FFFFu
#define SPT_ACQ_JOB_DETECT_THR_SHIFT     0u
#define SPT_ACQ_JOB_DETECT_EXCL_MASK     0x00FF0000u
#define SPT_ACQ_JOB_DETECT_EXCL_SHIFT    16u
#define SPT_ACQ_THR_FRAC_BITS        8u

#define SPT_ACQ_JOB_TAG              0x0A8u
#define SPT_ACQ_JOB_TAG_TAG_MASK     0x0000FFFFu
#define SPT_ACQ_JOB_TAG_TAG_SHIFT    0u

#define SPT_ACQ_TEST                 0x0C0u
#define SPT_ACQ_TEST_ACCESS          SPT_ACQ_ACCESS_RW
#define SPT_ACQ_TEST_RESET           0x00000000u
#define SPT_ACQ_TEST_PARITY_INVERT_MASK  0x00000001u
#define SPT_ACQ_TEST_PARITY_INVERT_SHIFT 0u

/* Interrupt bits of IRQ_STATUS and IRQ_ENABLE */
#define SPT_ACQ_IRQ_JOB_DONE         0x00000001u
#define SPT_ACQ_IRQ_DETECT           0x00000002u
#define SPT_ACQ_IRQ_CAPTURE_DONE     0x00000004u
#define SPT_ACQ_IRQ_REFUSED          0x00000008u
#define SPT_ACQ_IRQ_PARITY           0x00000010u
#define SPT_ACQ_IRQ_ALL              0x0000001Fu

/* Refusal causes in STATUS */
#define SPT_ACQ_REFUSE_NONE          0u
#define SPT_ACQ_REFUSE_BUSY          1u
#define SPT_ACQ_REFUSE_CONFIG        2u
#define SPT_ACQ_REFUSE_NO_SNAPSHOT   3u
#define SPT_ACQ_REFUSE_CAP_JOBS      4u
#define SPT_ACQ_REFUSE_CAP_ACTIVE    5u
#define SPT_ACQ_REFUSE_CAP_CONFIG    6u

/* Code window: two banks of 320 words, 32 chips a word */
#define SPT_ACQ_CODE_BASE            0x01000u
#define SPT_ACQ_CODE_STRIDE          0x800u
#define SPT_ACQ_CODE_BANKS           2u
#define SPT_ACQ_CODE_WORDS           320u
#define SPT_ACQ_CODE_CHIPS_PER_WORD  32u
#define SPT_ACQ_CODE_ADDR(bank, word) \
  (SPT_ACQ_CODE_BASE + SPT_ACQ_CODE_STRIDE * (unsigned)(bank) + 4u * (unsigned)(word))

/* Snapshot window: four samples a word, I in the low nibble of each byte */
#define SPT_ACQ_SNAP_BASE            0x20000u
#define SPT_ACQ_SNAP_SAMPLES_PER_WORD 4u
#define SPT_ACQ_SNAP_ADDR(word)      (SPT_ACQ_SNAP_BASE + 4u * (unsigned)(word))
#define SPT_ACQ_SNAP_I(word, lane)   (((unsigned)(word) >> (8u * (unsigned)(lane))) & 0xFu)
#define SPT_ACQ_SNAP_Q(word, lane)   (((unsigned)(word) >> (8u * (unsigned)(lane) + 4u)) & 0xFu)

/* Records and summaries, five 64-bit beats each */
#define SPT_ACQ_REC_BEATS            5u
#define SPT_ACQ_REC_TYPE_BIN         0x01u
#define SPT_ACQ_REC_TYPE_SUMMARY     0x02u
#define SPT_ACQ_BEAT_GET(name, beat) \
  ((unsigned)(((unsigned long long)(beat) & name##_MASK) >> name##_SHIFT))

/* Beat 0 of both kinds */
#define SPT_ACQ_B0_TYPE_MASK         0xFF00000000000000ull
#define SPT_ACQ_B0_TYPE_SHIFT        56u
#define SPT_ACQ_B0_TAG_MASK          0x0000FFFF00000000ull
#define SPT_ACQ_B0_TAG_SHIFT         32u

/* Bin record */
#define SPT_ACQ_BIN_FLAG_DETECTED    0x01u
#define SPT_ACQ_BIN_FLAG_CELL_SAT    0x02u
#define SPT_ACQ_BIN0_FLAGS_MASK      0x00FF000000000000ull
#define SPT_ACQ_BIN0_FLAGS_SHIFT     48u
#define SPT_ACQ_BIN0_BIN_MASK        0x00000000FFFF0000ull
#define SPT_ACQ_BIN0_BIN_SHIFT       16u
#define SPT_ACQ_BIN0_CELL_MASK       0x000000000000FFFFull
#define SPT_ACQ_BIN0_CELL_SHIFT      0u
#define SPT_ACQ_BIN1_DOPPLER_MASK    0xFFFFFFFF00000000ull
#define SPT_ACQ_BIN1_DOPPLER_SHIFT   32u
#define SPT_ACQ_BIN1_MAX_MASK        0x00000000FFFFFFFFull
#define SPT_ACQ_BIN1_MAX_SHIFT       0u
#define SPT_ACQ_BIN2_LEFT_MASK       0xFFFFFFFF00000000ull
#define SPT_ACQ_BIN2_LEFT_SHIFT      32u
#define SPT_ACQ_BIN2_RIGHT_MASK      0x00000000FFFFFFFFull
#define SPT_ACQ_BIN2_RIGHT_SHIFT     0u
#define SPT_ACQ_BIN3_SECOND_MASK     0xFFFFFFFF00000000ull
#define SPT_ACQ_BIN3_SECOND_SHIFT    32u
#define SPT_ACQ_BIN3_MEAN_MASK       0x00000000FFFFFFFFull
#define SPT_ACQ_BIN3_MEAN_SHIFT      0u
#define SPT_ACQ_BIN4_SECOND_CELL_MASK  0xFFFF000000000000ull
#define SPT_ACQ_BIN4_SECOND_CELL_SHIFT 48u
#define SPT_ACQ_BIN4_SAT_FWD_MASK    0x0000FFFF00000000ull
#define SPT_ACQ_BIN4_SAT_FWD_SHIFT   32u
#define SPT_ACQ_BIN4_SAT_MUL_MASK    0x00000000FFFF0000ull
#define SPT_ACQ_BIN4_SAT_MUL_SHIFT   16u
#define SPT_ACQ_BIN4_SAT_INV_MASK    0x000000000000FFFFull
#define SPT_ACQ_BIN4_SAT_INV_SHIFT   0u

/* Summary */
#define SPT_ACQ_CAUSE_DONE           0u
#define SPT_ACQ_CAUSE_ABORTED        1u
#define SPT_ACQ_CAUSE_PARITY         2u
#define SPT_ACQ_CAUSE_CANCELLED      3u
#define SPT_ACQ_NO_BEST_BIN          0xFFFFu
#define SPT_ACQ_SAT_COUNT_MAX        0xFFFFu
#define SPT_ACQ_SUM0_CAUSE_MASK      0x00FF000000000000ull
#define SPT_ACQ_SUM0_CAUSE_SHIFT     48u
#define SPT_ACQ_SUM0_BEST_BIN_MASK   0x00000000FFFF0000ull
#define SPT_ACQ_SUM0_BEST_BIN_SHIFT  16u
#define SPT_ACQ_SUM0_BINS_MASK       0x000000000000FFFFull
#define SPT_ACQ_SUM0_BINS_SHIFT      0u
#define SPT_ACQ_SUM1_CAP_START(beat) ((unsigned long long)(beat))
#define SPT_ACQ_SUM2_CYCLES_MASK     0xFFFFFFFF00000000ull
#define SPT_ACQ_SUM2_CYCLES_SHIFT    32u
#define SPT_ACQ_SUM2_MAX_MASK        0x00000000FFFFFFFFull
#define SPT_ACQ_SUM2_MAX_SHIFT       0u
#define SPT_ACQ_SUM3_MEAN_MASK       0xFFFFFFFF00000000ull
#define SPT_ACQ_SUM3_MEAN_SHIFT      32u
#define SPT_ACQ_SUM3_CELL_MASK       0x00000000FFFF0000ull
#define SPT_ACQ_SUM3_CELL_SHIFT      16u
#define SPT_ACQ_SUM3_DETECTED_MASK   0x0000000000000100ull
#define SPT_ACQ_SUM3_DETECTED_SHIFT  8u
#define SPT_ACQ_SUM4_SAT_CODE_MASK   0xFFFF000000000000ull
#define SPT_ACQ_SUM4_SAT_CODE_SHIFT  48u
#define SPT_ACQ_SUM4_SAT_FWD_MASK    0x0000FFFF00000000ull
#define SPT_ACQ_SUM4_SAT_FWD_SHIFT   32u
#define SPT_ACQ_SUM4_SAT_MUL_MASK    0x00000000FFFF0000ull
#define SPT_ACQ_SUM4_SAT_MUL_SHIFT   16u
#define SPT_ACQ_SUM4_SAT_INV_MASK    0x000000000000FFFFull
#define SPT_ACQ_SUM4_SAT_INV_SHIFT   0u

#endif
