/* ========================================================================== */
/* tmu_ps_regs.h : pattern sequencer registers, fields and words              */
/* ========================================================================== */

#ifndef TMU_PS_REGS_H
#define TMU_PS_REGS_H

/* ========================================================================== */
/* Geometry                                                                   */
/* ========================================================================== */
#define TMU_PS_PINS                     8u
#define TMU_PS_LINES                    4096u
#define TMU_PS_CAPTURE_ENTRIES          256u
#define TMU_PS_LOOP_DEPTH               4u
#define TMU_PS_CALL_DEPTH               4u
#define TMU_PS_TRACK_DEPTH              64u
#define TMU_PS_VECTOR_BITS              40u

/* ========================================================================== */
/* Register offsets                                                           */
/* ========================================================================== */
#define TMU_PS_ID                       0x0000u
#define TMU_PS_CTRL                     0x0004u
#define TMU_PS_CONFIG                   0x0008u
#define TMU_PS_START_ADDR               0x000Cu
#define TMU_PS_PAD_SET                  0x0010u
#define TMU_PS_STATUS                   0x0014u
#define TMU_PS_IRQ_EN                   0x0018u
#define TMU_PS_IRQ_FLAGS                0x001Cu
#define TMU_PS_ERR_INFO                 0x0020u
#define TMU_PS_ERR_VECTOR_LO            0x0024u
#define TMU_PS_ERR_VECTOR_HI            0x0028u
#define TMU_PS_VECTOR_COUNT_LO          0x002Cu
#define TMU_PS_VECTOR_COUNT_HI          0x0030u
#define TMU_PS_RESULT_COUNT_LO          0x0034u
#define TMU_PS_RESULT_COUNT_HI          0x0038u
#define TMU_PS_FAIL_COUNT               0x003Cu
#define TMU_PS_CAPTURE_COUNT            0x0040u

/* Register arrays and memory windows */
#define TMU_PS_PIN_FAIL_BASE            0x0060u
#define TMU_PS_CAPTURE_BASE             0x4000u
#define TMU_PS_PATTERN_BASE             0x8000u
#define TMU_PS_ENTRY_STRIDE             8u

#define TMU_PS_PIN_FAIL(p)              (TMU_PS_PIN_FAIL_BASE + 4u * (p))
#define TMU_PS_CAPTURE_LO(e)            (TMU_PS_CAPTURE_BASE + TMU_PS_ENTRY_STRIDE * (e))
#define TMU_PS_CAPTURE_HI(e)            (TMU_PS_CAPTURE_LO(e) + 4u)
#define TMU_PS_PATTERN_LO(l)            (TMU_PS_PATTERN_BASE + TMU_PS_ENTRY_STRIDE * (l))
#define TMU_PS_PATTERN_HI(l)            (TMU_PS_PATTERN_LO(l) + 4u)

/* ========================================================================== */
/* Reset values                                                               */
/* ========================================================================== */
#define TMU_PS_ID_VALUE                 0x50530001u
#define TMU_PS_CONFIG_RESET             0x00000002u

/* ========================================================================== */
/* CTRL and CONFIG                                                            */
/* ========================================================================== */
#define TMU_PS_CTRL_START               (1u << 0)
#define TMU_PS_CTRL_ABORT               (1u << 1)

#define TMU_PS_CONFIG_STOP_ON_FAIL      (1u << 0)
#define TMU_PS_CONFIG_LOCAL             (1u << 1)

#define TMU_PS_START_ADDR_MASK          0xFFFu
#define TMU_PS_PAD_SET_MASK             0x3Fu

/* ========================================================================== */
/* STATUS                                                                     */
/* ========================================================================== */
#define TMU_PS_STATUS_RUNNING           (1u << 0)
#define TMU_PS_STATUS_MATCH_WAIT        (1u << 1)
#define TMU_PS_STATUS_END_SENT          (1u << 2)
#define TMU_PS_STATUS_STOPPED           (1u << 3)
#define TMU_PS_STATUS_END_CAUSE_SHIFT   4u
#define TMU_PS_STATUS_END_CAUSE_MASK    (0x3u << 4)
#define TMU_PS_STATUS_OVERFLOW          (1u << 8)
#define TMU_PS_STATUS_WRAP              (1u << 9)

enum tmu_ps_end_cause {
  TMU_PS_END_NONE   = 0,
  TMU_PS_END_NORMAL = 1,
  TMU_PS_END_ERROR  = 2,
  TMU_PS_END_ABORT  = 3
};

/* ========================================================================== */
/* IRQ_EN and IRQ_FLAGS                                                       */
/* ========================================================================== */
#define TMU_PS_IRQ_DONE                 (1u << 0)
#define TMU_PS_IRQ_PATTERN              (1u << 1)
#define TMU_PS_IRQ_SEQUENCE             (1u << 2)
#define TMU_PS_IRQ_TG_ERROR             (1u << 3)
#define TMU_PS_IRQ_MATCH_TIMEOUT        (1u << 4)
#define TMU_PS_IRQ_OVERFLOW             (1u << 5)
#define TMU_PS_IRQ_STOP                 (1u << 6)
#define TMU_PS_IRQ_ALL                  0x7Fu

/* ========================================================================== */
/* ERR_INFO and error codes                                                   */
/* ========================================================================== */
#define TMU_PS_ERR_INFO_CODE_SHIFT      0u
#define TMU_PS_ERR_INFO_CODE_MASK       (0xFu << 0)
#define TMU_PS_ERR_INFO_CAUSE_SHIFT     4u
#define TMU_PS_ERR_INFO_CAUSE_MASK      (0xFu << 4)
#define TMU_PS_ERR_INFO_LINE_SHIFT      16u
#define TMU_PS_ERR_INFO_LINE_MASK       (0xFFFu << 16)

enum tmu_ps_err {
  TMU_PS_ERR_NONE          = 0,
  TMU_PS_ERR_PATTERN       = 1,
  TMU_PS_ERR_SEQUENCE      = 2,
  TMU_PS_ERR_TG            = 3,
  TMU_PS_ERR_MATCH_TIMEOUT = 4
};

/* Causes of a pattern error */
enum tmu_ps_pattern_cause {
  TMU_PS_CAUSE_RESERVED_OP  = 0,
  TMU_PS_CAUSE_LOOP_DEPTH   = 1,
  TMU_PS_CAUSE_CALL_DEPTH   = 2,
  TMU_PS_CAUSE_MATCH_NESTED = 3,
  TMU_PS_CAUSE_END_IN_MATCH = 4,
  TMU_PS_CAUSE_ENDLOOP      = 5,
  TMU_PS_CAUSE_RETURN       = 6,
  TMU_PS_CAUSE_ENDMATCH     = 7
};

/* Causes of a result sequence error */
enum tmu_ps_sequence_cause {
  TMU_PS_CAUSE_NO_ENTRY = 0,
  TMU_PS_CAUSE_SEQ      = 1,
  TMU_PS_CAUSE_LAST     = 2
};

/* ========================================================================== */
/* Counts                                                                     */
/* ========================================================================== */
#define TMU_PS_COUNT_HI_MASK            0xFFu
#define TMU_PS_CAPTURE_COUNT_MASK       0x1FFu
#define TMU_PS_PIN_FAIL_MASK            0xFFFFu
#define TMU_PS_FAIL_COUNT_MAX           0xFFFFFFFFu
#define TMU_PS_PIN_FAIL_MAX             0xFFFFu

/* ========================================================================== */
/* Program line, low half                                                     */
/* ========================================================================== */
#define TMU_PS_LINE_CODE_SHIFT(p)       (3u * (p))
#define TMU_PS_LINE_CODE_MASK(p)        (0x7u << (3u * (p)))
#define TMU_PS_LINE_SET_SHIFT           24u
#define TMU_PS_LINE_SET_MASK            (0x3Fu << 24)
#define TMU_PS_LINE_TRIG                (1u << 31)

/* Program line, high half */
#define TMU_PS_LINE_OP_SHIFT            0u
#define TMU_PS_LINE_OP_MASK             (0xFu << 0)
#define TMU_PS_LINE_REPEAT_SHIFT        4u
#define TMU_PS_LINE_REPEAT_MASK         (0xFFFu << 4)
#define TMU_PS_LINE_ARG_SHIFT           16u
#define TMU_PS_LINE_ARG_MASK            (0xFFFFu << 16)

enum tmu_ps_op {
  TMU_PS_OP_NEXT     = 0,
  TMU_PS_OP_LOOP     = 1,
  TMU_PS_OP_ENDLOOP  = 2,
  TMU_PS_OP_JUMP     = 3,
  TMU_PS_OP_CALL     = 4,
  TMU_PS_OP_RETURN   = 5,
  TMU_PS_OP_MATCH    = 6,
  TMU_PS_OP_ENDMATCH = 7,
  TMU_PS_OP_END      = 8
};

/* ========================================================================== */
/* Capture entry                                                              */
/* ========================================================================== */

/* Low half holds vector number bits 31:0 */
#define TMU_PS_CAP_VECTOR_HI_SHIFT      0u
#define TMU_PS_CAP_VECTOR_HI_MASK       (0xFFu << 0)
#define TMU_PS_CAP_LINE_SHIFT           8u
#define TMU_PS_CAP_LINE_MASK            (0xFFFu << 8)
#define TMU_PS_CAP_FAIL_SHIFT           20u
#define TMU_PS_CAP_FAIL_MASK            (0xFFu << 20)
#define TMU_PS_CAP_KIND_SHIFT           28u
#define TMU_PS_CAP_KIND_MASK            (0x3u << 28)

enum tmu_ps_capture_kind {
  TMU_PS_KIND_FAIL          = 0,
  TMU_PS_KIND_MATCH_TIMEOUT = 1
};

/* ========================================================================== */
/* Vector and result words                                                    */
/* ========================================================================== */
#define TMU_PS_VEC_END                  (1u << 30)
#define TMU_PS_VEC_TRIG                 (1u << 31)
#define TMU_PS_PAD_CODE                 6u

#define TMU_PS_RES_FAIL_MASK            (0xFFu << 0)
#define TMU_PS_RES_COMPARED_MASK        (0xFFu << 8)
#define TMU_PS_RES_SEQ_SHIFT            16u
#define TMU_PS_RES_SEQ_MASK             (0x7FFFu << 16)
#define TMU_PS_RES_ERROR                (1u << 31)

#endif /* TMU_PS_REGS_H */
