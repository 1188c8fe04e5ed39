/* ========================================================================== */
/* tmu_tg_regs.h : timing generator registers, fields and words               */
/* ========================================================================== */

#ifndef TMU_TG_REGS_H
#define TMU_TG_REGS_H

/* ========================================================================== */
/* Geometry                                                                   */
/* ========================================================================== */
#define TMU_TG_PINS                     8u
#define TMU_TG_CHANS                    6u
#define TMU_TG_SETS                     64u
#define TMU_TG_TABLE_WORDS              7u

/* Edge channels */
#define TMU_TG_CH_E0                    0u
#define TMU_TG_CH_E1                    1u
#define TMU_TG_CH_E2                    2u
#define TMU_TG_CH_E3                    3u
#define TMU_TG_CH_C0                    4u
#define TMU_TG_CH_C1                    5u

/* ========================================================================== */
/* Register offsets                                                           */
/* ========================================================================== */
#define TMU_TG_ID                       0x0000u
#define TMU_TG_CTRL                     0x0004u
#define TMU_TG_STATUS                   0x0008u
#define TMU_TG_IRQ_EN                   0x000Cu
#define TMU_TG_IRQ_FLAGS                0x0010u
#define TMU_TG_ERR_INFO                 0x0014u
#define TMU_TG_ERR_VECTOR               0x0018u
#define TMU_TG_VECTOR_COUNT             0x001Cu
#define TMU_TG_RESULT_COUNT             0x0020u
#define TMU_TG_FAIL_COUNT               0x0024u
#define TMU_TG_FIRST_FAIL               0x0028u
#define TMU_TG_FIRST_FAIL_VECTOR        0x002Cu
#define TMU_TG_CAL_PERIOD               0x0030u
#define TMU_TG_CAL_SAMPLES              0x0034u
#define TMU_TG_CAL_NOM_COMPARE          0x0038u
#define TMU_TG_CAL_NOM_DRIVE            0x003Cu
#define TMU_TG_CAL_CTRL                 0x0040u

/* Register arrays */
#define TMU_TG_CAL_STATUS_BASE          0x0060u
#define TMU_TG_PERIOD_BASE              0x0400u
#define TMU_TG_DESKEW_BASE              0x0800u
#define TMU_TG_DESKEW_PIN_STRIDE        0x0020u
#define TMU_TG_TIMING_BASE              0x1000u
#define TMU_TG_TIMING_PIN_STRIDE        0x0800u
#define TMU_TG_TIMING_SET_STRIDE        0x0020u

#define TMU_TG_CAL_STATUS(p)            (TMU_TG_CAL_STATUS_BASE + 4u * (p))
#define TMU_TG_PERIOD(s)                (TMU_TG_PERIOD_BASE + 4u * (s))
#define TMU_TG_DESKEW(p, c)             (TMU_TG_DESKEW_BASE + TMU_TG_DESKEW_PIN_STRIDE * (p) + 4u * (c))
#define TMU_TG_TIMING(p, s, w)          (TMU_TG_TIMING_BASE + TMU_TG_TIMING_PIN_STRIDE * (p) + \
                                         TMU_TG_TIMING_SET_STRIDE * (s) + 4u * (w))

/* ========================================================================== */
/* Reset values and limits                                                    */
/* ========================================================================== */
#define TMU_TG_ID_VALUE                 0x54470001u
#define TMU_TG_CAL_PERIOD_RESET         16u
#define TMU_TG_CAL_SAMPLES_RESET        2u
#define TMU_TG_CAL_NOM_COMPARE_RESET    0x000400u
#define TMU_TG_CAL_NOM_DRIVE_RESET      0x000600u
#define TMU_TG_PERIOD_RESET             0x00010000u

#define TMU_TG_PERIOD_MIN               0x00010000u
#define TMU_TG_DESKEW_MIN               (-256)
#define TMU_TG_DESKEW_MAX               255
#define TMU_TG_CAL_PERIOD_MIN           12u
#define TMU_TG_CAL_PERIOD_MAX           255u
#define TMU_TG_CAL_SAMPLES_MAX          4u

/* ========================================================================== */
/* CTRL                                                                       */
/* ========================================================================== */
#define TMU_TG_CTRL_ARM                 (1u << 0)
#define TMU_TG_CTRL_START               (1u << 1)
#define TMU_TG_CTRL_ABORT               (1u << 2)
#define TMU_TG_CTRL_CAL_ARM             (1u << 3)

/* ========================================================================== */
/* STATUS                                                                     */
/* ========================================================================== */
#define TMU_TG_STATUS_STATE_SHIFT       0u
#define TMU_TG_STATUS_STATE_MASK        (0x7u << 0)
#define TMU_TG_STATUS_LEVEL_SHIFT       4u
#define TMU_TG_STATUS_LEVEL_MASK        (0x1Fu << 4)
#define TMU_TG_STATUS_END_TAKEN         (1u << 9)

enum tmu_tg_state {
  TMU_TG_STATE_IDLE        = 0,
  TMU_TG_STATE_ARMED       = 1,
  TMU_TG_STATE_RUNNING     = 2,
  TMU_TG_STATE_DRAINING    = 3,
  TMU_TG_STATE_CAL_ARMED   = 4,
  TMU_TG_STATE_CALIBRATING = 5
};

/* ========================================================================== */
/* IRQ_EN and IRQ_FLAGS                                                       */
/* ========================================================================== */
#define TMU_TG_IRQ_DONE                 (1u << 0)
#define TMU_TG_IRQ_UNDERRUN             (1u << 1)
#define TMU_TG_IRQ_TIMING               (1u << 2)
#define TMU_TG_IRQ_MACRO                (1u << 3)
#define TMU_TG_IRQ_ABORT                (1u << 4)
#define TMU_TG_IRQ_CAL_DONE             (1u << 5)
#define TMU_TG_IRQ_CAL_NOT_FOUND        (1u << 6)
#define TMU_TG_IRQ_CAL_RANGE            (1u << 7)
#define TMU_TG_IRQ_ALL                  0xFFu

/* ========================================================================== */
/* ERR_INFO and error codes                                                   */
/* ========================================================================== */
#define TMU_TG_ERR_INFO_CODE_SHIFT      0u
#define TMU_TG_ERR_INFO_CODE_MASK       (0xFu << 0)
#define TMU_TG_ERR_INFO_CAUSE_SHIFT     4u
#define TMU_TG_ERR_INFO_CAUSE_MASK      (0xFu << 4)
#define TMU_TG_ERR_INFO_PIN_SHIFT       8u
#define TMU_TG_ERR_INFO_PIN_MASK        (0x7u << 8)
#define TMU_TG_ERR_INFO_CHANNEL_SHIFT   12u
#define TMU_TG_ERR_INFO_CHANNEL_MASK    (0x7u << 12)

/* ERR_VECTOR of a return when none was due */
#define TMU_TG_ERR_VECTOR_NONE          0xFFFFFFFFu

enum tmu_tg_err {
  TMU_TG_ERR_NONE          = 0,
  TMU_TG_ERR_UNDERRUN      = 1,
  TMU_TG_ERR_TIMING        = 2,
  TMU_TG_ERR_MACRO         = 3,
  TMU_TG_ERR_ABORT         = 4,
  TMU_TG_ERR_CAL_NOT_FOUND = 5,
  TMU_TG_ERR_CAL_RANGE     = 6
};

/* Causes of a timing error */
enum tmu_tg_timing_cause {
  TMU_TG_CAUSE_PAST     = 0,
  TMU_TG_CAUSE_ORDER    = 1,
  TMU_TG_CAUSE_FULL     = 2,
  TMU_TG_CAUSE_WINDOW   = 3,
  TMU_TG_CAUSE_ROB_FULL = 4
};

/* Causes of a macro error */
enum tmu_tg_macro_cause {
  TMU_TG_CAUSE_UNEXPECTED = 0,
  TMU_TG_CAUSE_MISSING    = 1
};

/* ========================================================================== */
/* FIRST_FAIL                                                                 */
/* ========================================================================== */
#define TMU_TG_FIRST_FAIL_MASK_SHIFT    0u
#define TMU_TG_FIRST_FAIL_MASK_MASK     (0xFFu << 0)
#define TMU_TG_FIRST_FAIL_VALID         (1u << 31)

/* ========================================================================== */
/* Calibration registers                                                      */
/* ========================================================================== */
#define TMU_TG_CAL_PERIOD_MASK          0xFFu
#define TMU_TG_CAL_SAMPLES_MASK         0x7u
#define TMU_TG_CAL_NOM_MASK             0xFFFFFFu
#define TMU_TG_CAL_CTRL_REF_ENABLE      (1u << 0)

/* Two bits per channel in CAL_STATUS[p] */
#define TMU_TG_CAL_STATUS_SHIFT(c)      (2u * (c))
#define TMU_TG_CAL_STATUS_MASK(c)       (0x3u << (2u * (c)))

enum tmu_tg_cal_status {
  TMU_TG_CAL_NOT_RUN   = 0,
  TMU_TG_CAL_WRITTEN   = 1,
  TMU_TG_CAL_NOT_FOUND = 2,
  TMU_TG_CAL_RANGE     = 3
};

/* ========================================================================== */
/* PERIOD and DESKEW                                                          */
/* ========================================================================== */

/* PERIOD is unsigned 16.16 in clock periods */
#define TMU_TG_PERIOD_FRAC_BITS         16u

/* DESKEW is signed 2.8 and reads sign-extended */
#define TMU_TG_DESKEW_FRAC_BITS         8u
#define TMU_TG_DESKEW_MASK              0x3FFu

/* ========================================================================== */
/* TIMING words                                                               */
/* ========================================================================== */
#define TMU_TG_TIMING_WORD_E0           0u
#define TMU_TG_TIMING_WORD_E1           1u
#define TMU_TG_TIMING_WORD_E2           2u
#define TMU_TG_TIMING_WORD_E3           3u
#define TMU_TG_TIMING_WORD_C0           4u
#define TMU_TG_TIMING_WORD_C1           5u
#define TMU_TG_TIMING_WORD_CONFIG       6u

/* Words 0 to 5, unsigned 16.8 in clock periods */
#define TMU_TG_TIMING_OFFSET_SHIFT      0u
#define TMU_TG_TIMING_OFFSET_MASK       0xFFFFFFu
#define TMU_TG_TIMING_OFFSET_FRAC_BITS  8u

/* Word 6 */
#define TMU_TG_TIMING_FORMAT_SHIFT      0u
#define TMU_TG_TIMING_FORMAT_MASK       (0x3u << 0)
#define TMU_TG_TIMING_WINDOW            (1u << 2)

enum tmu_tg_format {
  TMU_TG_FMT_NRZ = 0,
  TMU_TG_FMT_RZ  = 1,
  TMU_TG_FMT_RO  = 2,
  TMU_TG_FMT_SBC = 3
};

/* ========================================================================== */
/* Vector word                                                                */
/* ========================================================================== */
#define TMU_TG_VEC_CODE_SHIFT(p)        (3u * (p))
#define TMU_TG_VEC_CODE_MASK(p)         (0x7u << (3u * (p)))
#define TMU_TG_VEC_SET_SHIFT            24u
#define TMU_TG_VEC_SET_MASK             (0x3Fu << 24)
#define TMU_TG_VEC_END                  (1u << 30)
#define TMU_TG_VEC_TRIG                 (1u << 31)

enum tmu_tg_pin_code {
  TMU_TG_PIN_D0   = 0,
  TMU_TG_PIN_D1   = 1,
  TMU_TG_PIN_CL   = 2,
  TMU_TG_PIN_CH   = 3,
  TMU_TG_PIN_CM   = 4,
  TMU_TG_PIN_MASK = 5,
  TMU_TG_PIN_KEEP = 6
};

/* ========================================================================== */
/* Result word                                                                */
/* ========================================================================== */
#define TMU_TG_RES_FAIL_SHIFT           0u
#define TMU_TG_RES_FAIL_MASK            (0xFFu << 0)
#define TMU_TG_RES_COMPARED_SHIFT       8u
#define TMU_TG_RES_COMPARED_MASK        (0xFFu << 8)
#define TMU_TG_RES_SEQ_SHIFT            16u
#define TMU_TG_RES_SEQ_MASK             (0x7FFFu << 16)
#define TMU_TG_RES_ERROR                (1u << 31)

#endif /* TMU_TG_REGS_H */
