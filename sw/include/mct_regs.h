/* Microcline-TDEC registers, descriptor and completion layouts */
#ifndef MCT_REGS_H
#define MCT_REGS_H

#include <stdint.h>

/* Global registers */
#define MCT_ID                    0x000u
#define MCT_VERSION               0x004u
#define MCT_BUILD                 0x008u
#define MCT_STATUS                0x00Cu
#define MCT_ERROR                 0x010u
#define MCT_IRQ_STATUS            0x014u
#define MCT_IRQ_ENABLE            0x018u
#define MCT_CRC_POLY1             0x020u
#define MCT_CRC_POLY2             0x024u
#define MCT_APPLY                 0x028u
#define MCT_COLPERM(n)            (0x040u + 4u * (n))
#define MCT_LIVE_CRC_POLY1        0x060u
#define MCT_LIVE_CRC_POLY2        0x064u
#define MCT_LIVE_COLPERM(n)       (0x080u + 4u * (n))
#define MCT_FENCE_SET             0x0A0u
#define MCT_FENCE_CLEAR           0x0A4u
#define MCT_FENCE_MASK            0x0A8u
#define MCT_FENCE_ACK             0x0ACu
#define MCT_PERF_CTRL             0x0C0u
#define MCT_PERF_CYCLES           0x0C4u
#define MCT_PERF_BUSY             0x0C8u
#define MCT_PERF_BLOCKS           0x0CCu
#define MCT_PERF_IDLE_READY       0x0D0u
#define MCT_PERF_IDLE_NOT_READY   0x0D4u
#define MCT_PERF_IDLE_MAX         0x0D8u
#define MCT_PERF_ENGINE_BUSY      0x0DCu
#define MCT_PERF_RUNNING_MAX      0x0E0u
#define MCT_PERF_DRAIN_WAIT       0x0E4u

#define MCT_COLPERM_REGS          8u

/* Queue registers */
#define MCT_QUEUE_BASE            0x100u
#define MCT_QUEUE_STRIDE          0x40u
#define MCT_QUEUE(q)              (MCT_QUEUE_BASE + MCT_QUEUE_STRIDE * (q))

#define MCT_Q_CTRL                0x00u
#define MCT_Q_CMD                 0x04u
#define MCT_Q_STATUS              0x08u
#define MCT_SQ_BASE_LO            0x0Cu
#define MCT_SQ_BASE_HI            0x10u
#define MCT_SQ_SIZE               0x14u
#define MCT_SQ_TAIL               0x18u
#define MCT_SQ_HEAD               0x1Cu
#define MCT_CQ_BASE_LO            0x20u
#define MCT_CQ_BASE_HI            0x24u
#define MCT_CQ_SIZE               0x28u
#define MCT_CQ_TAIL               0x2Cu
#define MCT_CQ_HEAD               0x30u
#define MCT_IRQ_COALESCE          0x34u
#define MCT_STAT_DONE             0x38u
#define MCT_STAT_ERROR            0x3Cu

/* Per-queue statistics */
#define MCT_QSTAT_BASE            0x400u
#define MCT_QSTAT_STRIDE          0x40u
#define MCT_QSTAT(q)              (MCT_QSTAT_BASE + MCT_QSTAT_STRIDE * (q))

#define MCT_QSTAT_CTRL            0x00u
#define MCT_QSTAT_OK              0x04u
#define MCT_QSTAT_CRC_FAIL        0x08u
#define MCT_QSTAT_INVALID         0x0Cu
#define MCT_QSTAT_FETCH_ERROR     0x10u
#define MCT_QSTAT_DMA_ERROR       0x14u
#define MCT_QSTAT_ABORTED         0x18u
#define MCT_QSTAT_FLUSHED         0x1Cu
#define MCT_QSTAT_BITS_LO         0x20u
#define MCT_QSTAT_BITS_HI         0x24u
#define MCT_QSTAT_ITERATIONS      0x28u
#define MCT_QSTAT_EARLY_STOP      0x2Cu

/* Reset and constant values */
#define MCT_ID_VALUE              0x4D435444u
#define MCT_VERSION_VALUE         0x00010000u
#define MCT_CRC_POLY1_DEFAULT     0x864CFBu
#define MCT_CRC_POLY2_DEFAULT     0x800063u
#define MCT_Q_CTRL_RESET          0x100u
#define MCT_Q_STATUS_RESET        0x1u
#define MCT_IRQ_COALESCE_RESET    0x1u

/* VERSION */
#define MCT_VERSION_MINOR_SHIFT   0
#define MCT_VERSION_MINOR_MASK    0x0000FFFFu
#define MCT_VERSION_MAJOR_SHIFT   16
#define MCT_VERSION_MAJOR_MASK    0xFFFF0000u

/* BUILD */
#define MCT_BUILD_ENGINES_SHIFT   0
#define MCT_BUILD_ENGINES_MASK    0x000000FFu
#define MCT_BUILD_QUEUES_SHIFT    8
#define MCT_BUILD_QUEUES_MASK     0x0000FF00u
#define MCT_BUILD_AXI_BITS_SHIFT  16
#define MCT_BUILD_AXI_BITS_MASK   0xFFFF0000u

/* STATUS */
#define MCT_STATUS_QUIESCENT      (1u << 0)
#define MCT_STATUS_ERROR          (1u << 1)

/* ERROR */
#define MCT_ERROR_CPL_WRITE       (1u << 0)
#define MCT_ERROR_QUEUE_SHIFT     8
#define MCT_ERROR_QUEUE_MASK      0x0000FF00u

/* IRQ_STATUS and IRQ_ENABLE */
#define MCT_IRQ_QUEUE(q)          (1u << (q))
#define MCT_IRQ_ERROR             (1u << 16)

/* CRC polynomials */
#define MCT_CRC_POLY_MASK         0x00FFFFFFu

/* APPLY and PERF_CTRL */
#define MCT_APPLY_GO              (1u << 0)
#define MCT_PERF_CTRL_CLEAR       (1u << 0)

/* COLPERMn and LIVE_COLPERMn hold C(4n+i) in bits 8i+4:8i */
#define MCT_COLPERM_SHIFT(i)      (8u * (i))
#define MCT_COLPERM_MASK(i)       (0x1Fu << MCT_COLPERM_SHIFT(i))

/* Q_CTRL */
#define MCT_Q_CTRL_ENABLE         (1u << 0)
#define MCT_Q_CTRL_PAUSE          (1u << 1)
#define MCT_Q_CTRL_WEIGHT_SHIFT   8
#define MCT_Q_CTRL_WEIGHT_MASK    0x00000F00u

/* Q_CMD */
#define MCT_Q_CMD_FLUSH           (1u << 0)
#define MCT_Q_CMD_ABORT           (1u << 1)

/* Q_STATUS */
#define MCT_Q_STATUS_DRAINED      (1u << 0)
#define MCT_Q_STATUS_FLUSH_BUSY   (1u << 1)
#define MCT_Q_STATUS_HEAD_HELD    (1u << 2)
#define MCT_Q_STATUS_RESUME_PENDING (1u << 3)
#define MCT_Q_STATUS_IN_FLIGHT_SHIFT 8
#define MCT_Q_STATUS_IN_FLIGHT_MASK  0x0000FF00u

/* QSTAT_CTRL; with both bits the snapshot is taken before the clear */
#define MCT_QSTAT_CTRL_SNAPSHOT   (1u << 0)
#define MCT_QSTAT_CTRL_CLEAR      (1u << 1)
#define MCT_QSTAT_BITS_HI_MASK    0x0000FFFFu

/* Ring registers */
#define MCT_SQ_BASE_LO_MASK       0xFFFFFFC0u
#define MCT_CQ_BASE_LO_MASK       0xFFFFFFF0u
#define MCT_RING_BASE_HI_MASK     0x000000FFu
#define MCT_RING_SIZE_MASK        0x0000000Fu
#define MCT_RING_SIZE_LOG2_MAX    12u
#define MCT_RING_INDEX_MASK       0x00001FFFu

/* IRQ_COALESCE */
#define MCT_IRQ_COALESCE_COUNT_SHIFT 0
#define MCT_IRQ_COALESCE_COUNT_MASK  0x000000FFu
#define MCT_IRQ_COALESCE_TIMER_SHIFT 16
#define MCT_IRQ_COALESCE_TIMER_MASK  0xFFFF0000u
#define MCT_IRQ_COALESCE_TIMER_CYCLES 16u

/* Descriptor, sixteen little-endian words */
#define MCT_DESC_BYTES            64u
#define MCT_DESC_WORDS            16u

#define MCT_DESC_W0_OP_SHIFT      0
#define MCT_DESC_W0_OP_MASK       0x0000000Fu
#define MCT_DESC_W0_ALGO_SHIFT    4
#define MCT_DESC_W0_ALGO_MASK     0x00000010u
#define MCT_DESC_W0_CRC_SHIFT     5
#define MCT_DESC_W0_CRC_MASK      0x00000060u
#define MCT_DESC_W0_STOP_SHIFT    7
#define MCT_DESC_W0_STOP_MASK     0x00000180u
#define MCT_DESC_W0_HARQ_SHIFT    9
#define MCT_DESC_W0_HARQ_MASK     0x00000600u
#define MCT_DESC_W0_RV_SHIFT      11
#define MCT_DESC_W0_RV_MASK       0x00001800u
#define MCT_DESC_W0_CODE_SHIFT    13
#define MCT_DESC_W0_CODE_MASK     0x00002000u
#define MCT_DESC_W0_TAG_SHIFT     16
#define MCT_DESC_W0_TAG_MASK      0xFFFF0000u

#define MCT_DESC_W1_K_SHIFT       0
#define MCT_DESC_W1_K_MASK        0x00001FFFu
#define MCT_DESC_W1_FILLER_SHIFT  16
#define MCT_DESC_W1_FILLER_MASK   0x1FFF0000u

#define MCT_DESC_W2_F1_SHIFT      0
#define MCT_DESC_W2_F1_MASK       0x00001FFFu
#define MCT_DESC_W2_F2_SHIFT      16
#define MCT_DESC_W2_F2_MASK       0x1FFF0000u

#define MCT_DESC_W3_E_SHIFT       0
#define MCT_DESC_W3_E_MASK        0x000FFFFFu

#define MCT_DESC_W4_NCB_SHIFT     0
#define MCT_DESC_W4_NCB_MASK      0x00007FFFu
#define MCT_DESC_W4_SCALE_SHIFT   16
#define MCT_DESC_W4_SCALE_MASK    0x001F0000u
#define MCT_DESC_W4_IT_MIN_SHIFT  24
#define MCT_DESC_W4_IT_MIN_MASK   0x0F000000u
#define MCT_DESC_W4_IT_MAX_SHIFT  28
#define MCT_DESC_W4_IT_MAX_MASK   0xF0000000u

/* Duo-binary jobs (code 1): N, P0 and P1 take the k, f1 and f2 fields */
#define MCT_DESC_W1_N_SHIFT       MCT_DESC_W1_K_SHIFT
#define MCT_DESC_W1_N_MASK        MCT_DESC_W1_K_MASK
#define MCT_DESC_W2_P0_SHIFT      MCT_DESC_W2_F1_SHIFT
#define MCT_DESC_W2_P0_MASK       MCT_DESC_W2_F1_MASK
#define MCT_DESC_W2_P1_SHIFT      MCT_DESC_W2_F2_SHIFT
#define MCT_DESC_W2_P1_MASK       MCT_DESC_W2_F2_MASK

#define MCT_DESC_W5_P2_SHIFT      0
#define MCT_DESC_W5_P2_MASK       0x00001FFFu
#define MCT_DESC_W5_P3_SHIFT      16
#define MCT_DESC_W5_P3_MASK       0x1FFF0000u

/* Pattern bit i covers couples j with j mod period = i, and a period is written minus 1 */
#define MCT_DESC_W14_Y_PATTERN_SHIFT 0
#define MCT_DESC_W14_Y_PATTERN_MASK  0x0000FFFFu
#define MCT_DESC_W14_W_PATTERN_SHIFT 16
#define MCT_DESC_W14_W_PATTERN_MASK  0xFFFF0000u
#define MCT_DESC_W15_Y_PERIOD_SHIFT  0
#define MCT_DESC_W15_Y_PERIOD_MASK   0x0000000Fu
#define MCT_DESC_W15_W_PERIOD_SHIFT  4
#define MCT_DESC_W15_W_PERIOD_MASK   0x000000F0u

#define MCT_DB_N_MIN              24u
#define MCT_DB_N_MAX              2400u
#define MCT_DB_PERIOD_MAX         16u

/* Addresses are 40 bits in word pairs, low word first */
#define MCT_DESC_IN_WORD          6u
#define MCT_DESC_HARQ_IN_WORD     8u
#define MCT_DESC_HARQ_OUT_WORD    10u
#define MCT_DESC_OUT_WORD         12u
#define MCT_DESC_ADDR_HI_MASK     0x000000FFu
#define MCT_BUFFER_ALIGN          64u

enum mct_op { MCT_OP_DECODE = 0, MCT_OP_ENCODE = 1 };
enum mct_code { MCT_CODE_LTE = 0, MCT_CODE_DB = 1 };
enum mct_algo { MCT_ALGO_MAXLOG = 0, MCT_ALGO_LOGMAP = 1 };
enum mct_crc_sel { MCT_CRC_SEL_NONE = 0, MCT_CRC_SEL_POLY1 = 1, MCT_CRC_SEL_POLY2 = 2 };
enum mct_stop { MCT_STOP_NONE = 0, MCT_STOP_CRC = 1, MCT_STOP_STABLE = 2, MCT_STOP_EITHER = 3 };
enum mct_harq { MCT_HARQ_NONE = 0, MCT_HARQ_STORE = 1, MCT_HARQ_COMBINE = 2 };

struct mct_desc {
  uint32_t word[MCT_DESC_WORDS];
};

/* Completion record, four little-endian words */
#define MCT_CPL_BYTES             16u
#define MCT_CPL_WORDS             4u

#define MCT_CPL_W0_STATUS_SHIFT   0
#define MCT_CPL_W0_STATUS_MASK    0x000000FFu
#define MCT_CPL_W0_REASON_SHIFT   8
#define MCT_CPL_W0_REASON_MASK    0x0000FF00u
#define MCT_CPL_W0_TAG_SHIFT      16
#define MCT_CPL_W0_TAG_MASK       0xFFFF0000u

#define MCT_CPL_W1_SQ_INDEX_SHIFT 0
#define MCT_CPL_W1_SQ_INDEX_MASK  0x0000FFFFu
#define MCT_CPL_W1_ITER_SHIFT     16
#define MCT_CPL_W1_ITER_MASK      0x000F0000u
#define MCT_CPL_W1_CRC_PASS       (1u << 20)
#define MCT_CPL_W1_CRC_CHECKED    (1u << 21)
#define MCT_CPL_W1_HARQ_PARTIAL   (1u << 22)
#define MCT_CPL_W1_EARLY_STOP     (1u << 23)
#define MCT_CPL_W1_ENCODE         (1u << 24)

#define MCT_CPL_W2_K_SHIFT        0
#define MCT_CPL_W2_K_MASK         0x00001FFFu

struct mct_cpl {
  uint32_t word[MCT_CPL_WORDS];
};

enum mct_cpl_status {
  MCT_CPL_OK = 0,
  MCT_CPL_INVALID = 1,
  MCT_CPL_ABORTED = 2,
  MCT_CPL_FLUSHED = 3,
  MCT_CPL_DMA_ERROR = 4,
  MCT_CPL_FETCH_ERROR = 5
};

enum mct_cpl_reason {
  MCT_RSN_NONE = 0,
  MCT_RSN_OP = 1,
  MCT_RSN_K_RANGE = 2,
  MCT_RSN_F1_EVEN = 3,
  MCT_RSN_F2_ODD = 4,
  MCT_RSN_F_RANGE = 5,
  MCT_RSN_QPP_NOT_PERM = 6,
  MCT_RSN_E_BELOW_K = 7,
  MCT_RSN_RESERVED = 8,
  MCT_RSN_FILLER = 9,
  MCT_RSN_NCB = 10,
  MCT_RSN_ITER = 11,
  MCT_RSN_SCALE = 12,
  MCT_RSN_ALIGN = 13,
  MCT_RSN_DB_N = 14,
  MCT_RSN_DB_P_RANGE = 15,
  MCT_RSN_ARP_NOT_PERM = 16,
  MCT_RSN_DB_PATTERN = 17,
  MCT_RSN_DB_E = 18,
  MCT_RSN_DB_MODE = 19
};

/* DMA_ERROR reason: the channel, plus 128 for DECERR */
enum mct_dma_channel {
  MCT_DMA_CH_LLR = 1,
  MCT_DMA_CH_HARQ_IN = 2,
  MCT_DMA_CH_HARQ_OUT = 3,
  MCT_DMA_CH_OUTPUT = 4,
  MCT_DMA_CH_ENC_IN = 5,
  MCT_DMA_CH_ENC_OUT = 6
};
#define MCT_DMA_REASON_DECERR     0x80u

#endif
