/* Urmia-MDP registers and memory layouts */

#ifndef UM_MDP_REGS_H
#define UM_MDP_REGS_H

#include <stdint.h>

/* Global registers */
#define UM_REG_ID                0x000u
#define UM_REG_GSTATUS           0x004u
#define UM_REG_TOL               0x008u
#define UM_REG_QUOTA_SUM         0x00Cu
#define UM_REG_CNT_CLEAR         0x040u
#define UM_REG_CNT(k)            (0x080u + 4u * (uint32_t)(k))

/* ID fields */
#define UM_ID_MAGIC_SHIFT        16u
#define UM_ID_MAGIC_MASK         0xFFFF0000u
#define UM_ID_MAJOR_SHIFT        8u
#define UM_ID_MAJOR_MASK         0x0000FF00u
#define UM_ID_MINOR_SHIFT        0u
#define UM_ID_MINOR_MASK         0x000000FFu
#define UM_ID_MAGIC              0x554Du
#define UM_ID_VALUE              0x554D0100u

/* GSTATUS fields */
#define UM_GSTATUS_IDLE          (1u << 0)
#define UM_GSTATUS_BUSY_SHIFT    4u
#define UM_GSTATUS_BUSY_MASK     0x000000F0u
#define UM_GSTATUS_IRQ_SHIFT     8u
#define UM_GSTATUS_IRQ_MASK      0x00000F00u

/* TOL fields */
#define UM_TOL_HERM_SHIFT        0u
#define UM_TOL_HERM_MASK         0x0000003Fu
#define UM_TOL_DEFL_SHIFT        8u
#define UM_TOL_DEFL_MASK         0x00003F00u
#define UM_TOL_RANK_SHIFT        16u
#define UM_TOL_RANK_MASK         0x003F0000u
#define UM_TOL_RESET             0x000D120Cu

/* QUOTA_SUM fields */
#define UM_QUOTA_SUM_MASK        0x000000FFu
#define UM_QUOTA_LIMIT           128u

/* Counters, index k at UM_REG_CNT(k), cleared by bit k of CNT_CLEAR */
#define UM_CNT_STATUS_FIRST      1u
#define UM_CNT_STATUS_LAST       12u
#define UM_CNT_REC_ERROR         13u
#define UM_CNT_REFUSED           14u
#define UM_CNT_INDEX_ERROR       15u
#define UM_CNT_CLEAR_BIT(k)      (1u << (k))

/* Ring registers */
#define UM_NUM_RINGS             4u
#define UM_RING_BASE             0x100u
#define UM_RING_STRIDE           0x080u
#define UM_RING_REG(r, offset)   (UM_RING_BASE + UM_RING_STRIDE * (uint32_t)(r) + (offset))

#define UM_RING_SQ_BASE_LO       0x00u
#define UM_RING_SQ_BASE_HI       0x04u
#define UM_RING_SQ_SIZE          0x08u
#define UM_RING_SQ_PROD          0x0Cu
#define UM_RING_SQ_CONS          0x10u
#define UM_RING_CQ_BASE_LO       0x14u
#define UM_RING_CQ_BASE_HI       0x18u
#define UM_RING_CQ_SIZE          0x1Cu
#define UM_RING_CQ_PROD          0x20u
#define UM_RING_CQ_CONS          0x24u
#define UM_RING_WIN_BASE_LO      0x28u
#define UM_RING_WIN_BASE_HI      0x2Cu
#define UM_RING_WIN_LIMIT_LO     0x30u
#define UM_RING_WIN_LIMIT_HI     0x34u
#define UM_RING_WEIGHT           0x38u
#define UM_RING_QUOTA            0x3Cu
#define UM_RING_CTRL             0x40u
#define UM_RING_STATUS           0x44u
#define UM_RING_ERR_INDEX        0x48u
#define UM_RING_INT_STATUS       0x4Cu
#define UM_RING_INT_ENABLE       0x50u
#define UM_RING_COAL_COUNT       0x54u
#define UM_RING_COAL_TIMER       0x58u

/* Ring register fields */
#define UM_BASE_LO_MASK          0xFFFFFFE0u
#define UM_ADDR_HI_MASK          0x000000FFu
#define UM_LOG2_SIZE_MASK        0x0000000Fu
#define UM_LOG2_SIZE_MIN         1u
#define UM_LOG2_SIZE_MAX         15u
#define UM_INDEX_MASK            0x0000FFFFu
#define UM_WEIGHT_MASK           0x0000000Fu
#define UM_QUOTA_MASK            0x000000FFu
#define UM_COAL_COUNT_MASK       0x000000FFu
#define UM_COAL_TIMER_MASK       0x00FFFFFFu

#define UM_CTRL_ENABLE           (1u << 0)
#define UM_CTRL_ABORT            (1u << 1)

#define UM_STATUS_ENABLED        (1u << 0)
#define UM_STATUS_BUSY           (1u << 1)
#define UM_STATUS_ABORTING       (1u << 2)
#define UM_STATUS_ERROR          (1u << 3)
#define UM_STATUS_REFUSED        (1u << 4)

#define UM_INT_CPL               (1u << 0)
#define UM_INT_ERR               (1u << 1)
#define UM_INT_ABORT_DONE        (1u << 2)
#define UM_INT_MASK              0x00000007u

/* Descriptor fields */
enum um_mode {
  UM_MODE_QRD = 0,
  UM_MODE_SQRD = 1,
  UM_MODE_EVD = 2,
  UM_MODE_GMD = 3
};

enum um_in_fmt {
  UM_IN_B16 = 0,
  UM_IN_B32 = 1,
  UM_IN_FIXED = 2
};

enum um_out_fmt {
  UM_OUT_B16 = 0,
  UM_OUT_B32 = 1
};

enum um_shift {
  UM_SHIFT_RAYLEIGH = 0,
  UM_SHIFT_WILKINSON = 1
};

#define UM_ADDR_MASK             0x000000FFFFFFFFFFull
#define UM_ADDR_ALIGN            32u
#define UM_ORDER_MIN             2u
#define UM_ORDER_MAX             8u
#define UM_ITER_CAP_MIN          1u
#define UM_ITER_CAP_MAX          64u

#define UM_DESC_MODE_SHIFT       0u
#define UM_DESC_MODE_MASK        0x0Fu
#define UM_DESC_ORDER_SHIFT      4u
#define UM_DESC_ORDER_MASK       0xF0u
#define UM_DESC_IN_FMT_SHIFT     0u
#define UM_DESC_IN_FMT_MASK      0x03u
#define UM_DESC_OUT_FMT_SHIFT    2u
#define UM_DESC_OUT_FMT_MASK     0x04u
#define UM_DESC_SHIFT_SEL_SHIFT  3u
#define UM_DESC_SHIFT_SEL_MASK   0x08u
#define UM_DESC_ITER_CAP_MASK    0x7Fu

/* Submission descriptor, 32 bytes, little-endian */
struct um_desc {
  uint64_t in_addr;      /* bits 39:0 used */
  uint64_t out_addr;     /* bits 39:0 used */
  uint32_t tag;
  uint8_t mode_order;    /* mode 3:0, order 7:4 */
  uint8_t format;        /* in_fmt 1:0, out_fmt 2, shift_sel 3 */
  uint8_t iter_cap;      /* bits 6:0 */
  int8_t block_exp;
  uint32_t reserved[2];
};

/* Completion status codes */
enum um_status {
  UM_ST_OK = 0,
  UM_ST_BAD_MODE = 1,
  UM_ST_BAD_ORDER = 2,
  UM_ST_BAD_ITER_CAP = 3,
  UM_ST_MISALIGNED = 4,
  UM_ST_WINDOW = 5,
  UM_ST_NONFINITE = 6,
  UM_ST_NOT_HERMITIAN = 7,
  UM_ST_READ_ERROR = 8,
  UM_ST_DESC_ERROR = 9,
  UM_ST_WRITE_ERROR = 10,
  UM_ST_ABORTED = 11,
  UM_ST_UNSUPPORTED = 12
};

/* Completion flags */
#define UM_FLAG_ZERO_LINE        (1u << 0)
#define UM_FLAG_RANK_FALLBACK    (1u << 1)
#define UM_FLAG_ITER_CAP         (1u << 2)
#define UM_FLAG_ROUND_CAP        (1u << 3)
#define UM_FLAG_SATURATED        (1u << 4)
#define UM_FLAG_UNDERFLOW        (1u << 5)

/* Record perm and iterations word */
#define UM_REC_PERM_MASK         0x00FFFFFFu
#define UM_REC_PERM_BITS         3u
#define UM_REC_ITER_SHIFT        24u
#define UM_REC_ITER_MASK         0xFF000000u

/* Completion record, 16 bytes, little-endian, valid only below CQ_PROD */
struct um_record {
  uint32_t tag;
  uint16_t index;
  uint8_t status;
  uint8_t flags;
  uint32_t perm_iter;    /* perm 23:0, iterations 31:24 */
  uint32_t reserved;
};

/* Sizes */
#define UM_DESC_BYTES            32u
#define UM_RECORD_BYTES          16u

typedef char um_desc_size_check[(sizeof(struct um_desc) == UM_DESC_BYTES) ? 1 : -1];
typedef char um_record_size_check[(sizeof(struct um_record) == UM_RECORD_BYTES) ? 1 : -1];

#endif
