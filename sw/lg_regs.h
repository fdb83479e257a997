/* Lagos-EGR register map, descriptor and record layouts */
#ifndef LG_REGS_H
#define LG_REGS_H

#include <stdint.h>

/* Global registers */
#define LG_REG_ID               0x0000u
#define LG_REG_CAPS             0x0004u
#define LG_REG_STATUS           0x0008u
#define LG_REG_IRQ_STATUS       0x0010u
#define LG_REG_IRQ_ENABLE       0x0014u
#define LG_REG_RETIRED_LO       0x0020u
#define LG_REG_RETIRED_HI       0x0024u

#define LG_ID_VALUE             0x4C475231u

#define LG_CAPS_CACHE           (1u << 0)
#define LG_CAPS_UPDATE          (1u << 1)
#define LG_STATUS_INIT_DONE     (1u << 0)
#define LG_STATUS_IDLE          (1u << 1)

#define LG_IRQ_COMP(q)          (1u << (q))
#define LG_IRQ_QERR             (1u << 16)
#define LG_IRQ_TBL_DONE         (1u << 17)
#define LG_IRQ_RETIRE           (1u << 18)
#define LG_IRQ_ABORT_DONE       (1u << 19)

/* Table staging and commands */
#define LG_REG_TBL_BASE_LO      0x0100u
#define LG_REG_TBL_BASE_HI      0x0104u
#define LG_REG_TBL_ROWS_LO      0x0108u
#define LG_REG_TBL_ROWS_HI      0x010Cu
#define LG_REG_TBL_DIM          0x0110u
#define LG_REG_TBL_FMT          0x0114u
#define LG_REG_TBL_STRIDE       0x0118u
#define LG_REG_TBL_GEN          0x011Cu
#define LG_REG_INV_FIRST        0x0120u
#define LG_REG_INV_COUNT_LO     0x0124u
#define LG_REG_INV_COUNT_HI     0x0128u
#define LG_REG_TBL_CMD          0x0130u
#define LG_REG_TBL_CMD_STAT     0x0134u
#define LG_REG_TBL_SEL          0x0140u
#define LG_REG_TBL_INFO         0x0144u
#define LG_REG_TBL_REFCNT       0x0148u
#define LG_REG_TBL_GENS         0x014Cu

#define LG_TBL_FMT_CACHE        (1u << 8)
#define LG_TBL_CMD(op, t)       ((((uint32_t)(op) & 3u) << 8) | ((uint32_t)(t) & 0x3Fu))
#define LG_TC_DEFINE            1u
#define LG_TC_ACTIVATE          2u
#define LG_TC_INVALIDATE        3u

#define LG_TBL_STAT_PENDING     (1u << 0)
#define LG_TBL_STAT_RESULT(s)   (((s) >> 4) & 0xFu)
#define LG_TR_OK                0u
#define LG_TR_BUSY              1u
#define LG_TR_INVALID           2u
#define LG_TR_NOT_DEFINED       3u

/* Queue register blocks */
#define LG_REG_QUEUE(q)         (0x1000u + 0x40u * (uint32_t)(q))
#define LG_Q_SQ_BASE_LO         0x00u
#define LG_Q_SQ_BASE_HI         0x04u
#define LG_Q_SQ_SIZE            0x08u
#define LG_Q_SQ_TAIL            0x0Cu
#define LG_Q_SQ_HEAD            0x10u
#define LG_Q_CQ_BASE_LO         0x14u
#define LG_Q_CQ_BASE_HI         0x18u
#define LG_Q_CQ_SIZE            0x1Cu
#define LG_Q_CQ_TAIL            0x20u
#define LG_Q_CQ_HEAD            0x24u
#define LG_Q_CMD                0x28u
#define LG_Q_STATUS             0x2Cu
#define LG_Q_WEIGHT             0x30u

#define LG_QC_RESUME            1u
#define LG_QC_PAUSE             2u
#define LG_QC_DRAIN             3u
#define LG_QC_ABORT             4u

#define LG_QS_IDLE              0u
#define LG_QS_RUNNING           1u
#define LG_QS_PAUSED            2u
#define LG_QS_DRAINING          3u
#define LG_QS_ERROR             4u
#define LG_QS_ABORTING          5u
#define LG_QS_ABORTED           6u

#define LG_Q_STATUS_STATE(s)    ((s) & 7u)
#define LG_Q_STATUS_QUIET       (1u << 4)
#define LG_Q_STATUS_ERR(s)      (((s) >> 8) & 0xFFu)
#define LG_QE_DESC_READ         1u
#define LG_QE_CMPL_WRITE        2u

/* Encodings */
enum lg_fmt  { LG_FMT_FP32 = 0, LG_FMT_BF16 = 1, LG_FMT_FP16 = 2, LG_FMT_FP8 = 3,
               LG_FMT_INT8 = 4, LG_FMT_INT4 = 5 };
enum lg_op   { LG_OP_GATHER = 0, LG_OP_UPDATE = 1 };
enum lg_pool { LG_POOL_SUM = 0, LG_POOL_MEAN = 1, LG_POOL_WSUM = 2, LG_POOL_MAX = 3 };
enum lg_oob  { LG_OOB_ERROR = 0, LG_OOB_SKIP = 1, LG_OOB_CLAMP = 2 };
enum lg_opt  { LG_OPT_SGD = 0, LG_OPT_ADAGRAD = 1 };

#define LG_JF_FENCE             (1u << 0)
#define LG_JF_IDX64             (1u << 1)
#define LG_JF_RELAXED           (1u << 2)
#define LG_JF_OUT_BF16          (1u << 3)
#define LG_JF_OUT_STREAM        (1u << 4)

/* Job descriptor, 128 bytes, little endian */
struct lg_job_desc {
    uint8_t  op;
    uint8_t  table;
    uint8_t  flags;
    uint8_t  modes;          /* [1:0] pool, [3:2] oob, [4] opt */
    uint32_t tag;
    int64_t  pad;
    uint32_t bags;
    uint32_t num_indices;
    uint64_t idx_base;
    uint64_t off_base;
    uint64_t wgt_base;       /* weights (WSUM) or gradients (UPDATE) */
    uint64_t out_base;
    uint32_t out_stride;
    uint32_t reserved0;
    uint64_t err_base;
    uint64_t state_base;
    uint32_t lr;             /* FP32 bits */
    uint32_t eps;            /* FP32 bits */
    uint8_t  reserved1[40];
};

/* Completion record, 32 bytes */
#define LG_CS_OK                0u
#define LG_CS_ERRORS            1u
#define LG_CS_REJECTED          2u
#define LG_CS_ABORTED           3u

#define LG_RJ_TABLE             1u
#define LG_RJ_FIELD             2u
#define LG_RJ_ALIGN             3u
#define LG_RJ_FORMAT            4u
#define LG_RJ_NO_UPDATE         5u

struct lg_completion {
    uint32_t tag;
    uint8_t  status;
    uint8_t  reject_cause;
    uint8_t  queue;
    uint8_t  table;
    uint16_t generation;
    uint8_t  gen_slot;
    uint8_t  reserved0;
    uint32_t bags;
    uint32_t errored_bags;
    uint8_t  reserved1[12];
};

/* Error record, 16 bytes */
#define LG_EC_OOB               1u
#define LG_EC_MALFORMED         2u
#define LG_EC_ROW_READ          3u
#define LG_EC_INDEX_READ        4u
#define LG_EC_WRITE             5u
#define LG_EC_ABORTED           6u

struct lg_error_record {
    uint32_t tag;
    uint32_t bag;
    uint8_t  cause;
    uint8_t  resp;
    uint8_t  queue;
    uint8_t  reserved;
    uint32_t position;
};

#endif
