/* ========================================================================== */
/* tmu_regs.h : Tynset-TMU registers, fields and record layout              */
/* ========================================================================== */

#ifndef TMU_REGS_H
#define TMU_REGS_H

/* ========================================================================== */
/* Register offsets                                                           */
/* ========================================================================== */
#define TMU_ID                       0x000u
#define TMU_CTRL                     0x004u
#define TMU_CMD                      0x008u
#define TMU_STATUS                   0x00Cu
#define TMU_IRQ_EN                   0x010u
#define TMU_IRQ_STATUS               0x014u
#define TMU_ERR_INFO                 0x018u
#define TMU_ERR_FLAGS                0x01Cu
#define TMU_MISSED_TRIG              0x020u
#define TMU_PERIOD_FS                0x024u
#define TMU_TAP_NOMINAL              0x028u
#define TMU_CAL_HITS                 0x02Cu
#define TMU_JOBS_DONE                0x030u
#define TMU_JOB_CTRL                 0x040u
#define TMU_JOB_START                0x044u
#define TMU_JOB_STOP                 0x048u
#define TMU_JOB_REPS                 0x04Cu
#define TMU_JOB_TIMEOUT              0x050u

/* ========================================================================== */
/* Reset values                                                               */
/* ========================================================================== */
#define TMU_ID_VALUE                 0x544D5501u
#define TMU_PERIOD_FS_RESET          2777778u
#define TMU_TAP_NOMINAL_RESET        66437u
#define TMU_QUEUE_DEPTH              8u

/* ========================================================================== */
/* CTRL                                                                       */
/* ========================================================================== */
#define TMU_CTRL_CAL_CONTINUOUS      (1u << 0)
#define TMU_CTRL_CAL_REPORT          (1u << 1)

/* ========================================================================== */
/* CMD                                                                        */
/* ========================================================================== */
#define TMU_CMD_PUSH                 (1u << 0)
#define TMU_CMD_ABORT                (1u << 1)
#define TMU_CMD_FLUSH                (1u << 2)
#define TMU_CMD_CAL_START            (1u << 3)
#define TMU_CMD_CAL_STOP             (1u << 4)
#define TMU_CMD_CAL_SWAP             (1u << 5)

/* ========================================================================== */
/* STATUS                                                                     */
/* ========================================================================== */
#define TMU_STATUS_BUSY              (1u << 0)
#define TMU_STATUS_WAIT_TRIG         (1u << 1)
#define TMU_STATUS_QUEUE_LEVEL_SHIFT 2u
#define TMU_STATUS_QUEUE_LEVEL_MASK  (0xFu << 2)
#define TMU_STATUS_QUEUE_FULL        (1u << 6)
#define TMU_STATUS_CAL_COLLECTING    (1u << 7)
#define TMU_STATUS_CAL_PAUSED        (1u << 8)
#define TMU_STATUS_CAL_PASS          (1u << 9)
#define TMU_STATUS_CAL_SWAP_PENDING  (1u << 10)
#define TMU_STATUS_CAL_TABLE_VALID   (1u << 11)

/* ========================================================================== */
/* IRQ_EN and IRQ_STATUS                                                      */
/* ========================================================================== */
#define TMU_IRQ_JOB_DONE             (1u << 0)
#define TMU_IRQ_JOB_ERR              (1u << 1)
#define TMU_IRQ_MEAS_ERR             (1u << 2)
#define TMU_IRQ_APB_ERR              (1u << 3)
#define TMU_IRQ_MISSED               (1u << 4)
#define TMU_IRQ_CAL_DONE             (1u << 5)
#define TMU_IRQ_ALL                  0x3Fu

/* ========================================================================== */
/* ERR_INFO and ERR_FLAGS                                                     */
/* ========================================================================== */
#define TMU_ERR_INFO_CODE_SHIFT      0u
#define TMU_ERR_INFO_CODE_MASK       (0xFu << 0)
#define TMU_ERR_INFO_EDGE_SHIFT      4u
#define TMU_ERR_INFO_EDGE_MASK       (0x3u << 4)
#define TMU_ERR_INFO_TAG_SHIFT       8u
#define TMU_ERR_INFO_TAG_MASK        (0xFFu << 8)
#define TMU_ERR_INFO_REP_SHIFT       16u
#define TMU_ERR_INFO_REP_MASK        (0xFFFFu << 16)

#define TMU_ERR_FLAG(code)           (1u << (code))
#define TMU_ERR_FLAGS_MASK           0x0FFEu

#define TMU_MISSED_TRIG_MASK         0xFFFFu
#define TMU_TAP_NOMINAL_MASK         0x3FFFFu
#define TMU_CAL_HITS_MASK            0xFFFFFFu

/* ========================================================================== */
/* Staged descriptor                                                          */
/* ========================================================================== */
#define TMU_JOB_CTRL_MODE_SHIFT       0u
#define TMU_JOB_CTRL_MODE_MASK        (0x7u << 0)
#define TMU_JOB_CTRL_TRIG_WAIT        (1u << 4)
#define TMU_JOB_CTRL_REPORT           (1u << 5)
#define TMU_JOB_CTRL_HIST_SHIFT_SHIFT 8u
#define TMU_JOB_CTRL_HIST_SHIFT_MASK  (0x3Fu << 8)
#define TMU_JOB_CTRL_TAG_SHIFT        16u
#define TMU_JOB_CTRL_TAG_MASK         (0xFFu << 16)

#define TMU_JOB_EDGE_PIN_SHIFT        0u
#define TMU_JOB_EDGE_PIN_MASK         (0x7u << 0)
#define TMU_JOB_EDGE_COMPARATOR       (1u << 3)
#define TMU_JOB_EDGE_FALLING          (1u << 4)
#define TMU_JOB_EDGE_ORDINAL_SHIFT    8u
#define TMU_JOB_EDGE_ORDINAL_MASK     (0xFu << 8)

#define TMU_JOB_REPS_REPS_SHIFT       0u
#define TMU_JOB_REPS_REPS_MASK        (0xFFFFu << 0)
#define TMU_JOB_REPS_LEAD_SHIFT       16u
#define TMU_JOB_REPS_LEAD_MASK        (0xFFFFu << 16)

/* Descriptor limits */
#define TMU_HIST_SHIFT_MAX            47u
#define TMU_ORDINAL_MAX               15u
#define TMU_REPS_MAX                  65535u

/* ========================================================================== */
/* Modes                                                                      */
/* ========================================================================== */
enum tmu_mode {
  TMU_MODE_RISE   = 0,
  TMU_MODE_FALL   = 1,
  TMU_MODE_PROP   = 2,
  TMU_MODE_WIDTH  = 3,
  TMU_MODE_PERIOD = 4,
  TMU_MODE_DUTY   = 5,
  TMU_MODE_FREQ   = 6
};

/* ========================================================================== */
/* Error codes                                                                */
/* ========================================================================== */
enum tmu_err {
  TMU_ERR_NONE            = 0,
  TMU_ERR_MISSING_TRIGGER = 1,
  TMU_ERR_MISSING_EDGE    = 2,
  TMU_ERR_RANGE           = 3,
  TMU_ERR_GUARD           = 4,
  TMU_ERR_CODE            = 5,
  TMU_ERR_COARSE          = 6,
  TMU_ERR_QUEUE_FULL      = 7,
  TMU_ERR_BAD_DESC        = 8,
  TMU_ERR_BAD_ADDR        = 9,
  TMU_ERR_MISSED_TRIGGER  = 10,
  TMU_ERR_ABORTED         = 11
};

/* ========================================================================== */
/* Stream records                                                             */
/* ========================================================================== */
enum tmu_rec {
  TMU_REC_MEAS = 1,
  TMU_REC_HIST = 2,
  TMU_REC_SUM  = 3,
  TMU_REC_CAL  = 4
};

/* Header beat, 64 bits */
#define TMU_HDR_TYPE_SHIFT            60u
#define TMU_HDR_TYPE_MASK             0xFull
#define TMU_HDR_MODE_SHIFT            56u
#define TMU_HDR_MODE_MASK             0xFull
#define TMU_HDR_TAG_SHIFT             48u
#define TMU_HDR_TAG_MASK              0xFFull
#define TMU_HDR_REP_SHIFT             32u
#define TMU_HDR_REP_MASK              0xFFFFull
#define TMU_HDR_BEATS_SHIFT           23u
#define TMU_HDR_BEATS_MASK            0x1FFull
#define TMU_HDR_CODE_SHIFT            19u
#define TMU_HDR_CODE_MASK             0xFull
#define TMU_HDR_EDGE_SHIFT            17u
#define TMU_HDR_EDGE_MASK             0x3ull
#define TMU_HDR_FLAGS_SHIFT           13u
#define TMU_HDR_FLAGS_MASK            0xFull

/* Measurement flags in the header FLAGS field */
#define TMU_FLAG_RANGE                (1u << 0)
#define TMU_FLAG_COARSE               (1u << 1)
#define TMU_FLAG_GUARD                (1u << 2)
#define TMU_FLAG_CODE                 (1u << 3)

/* Payload beats */
#define TMU_MEAS_BEATS_INTERVAL       1u
#define TMU_MEAS_BEATS_RATIO          3u
#define TMU_SUM_BEATS                 8u
#define TMU_HIST_BEATS                16u
#define TMU_HIST_BINS                 64u
#define TMU_CAL_BEATS                 256u

/* Summary counts beat */
#define TMU_SUM_VALID_SHIFT           0u
#define TMU_SUM_DROPPED_SHIFT         16u
#define TMU_SUM_CODE_ERR_SHIFT        32u
#define TMU_SUM_RETRIES_SHIFT         48u
#define TMU_SUM_COUNT_MASK            0xFFFFull

/* Calibration beat */
#define TMU_CAL_BIN_SHIFT             56u
#define TMU_CAL_BIN_MASK              0xFFull
#define TMU_CAL_HITS_SHIFT            32u
#define TMU_CAL_HITS_BEAT_MASK        0xFFFFFFull
#define TMU_CAL_CENTER_SHIFT          0u
#define TMU_CAL_CENTER_MASK           0x3FFFFull

#endif /* TMU_REGS_H */
