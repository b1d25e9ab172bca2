/* Fulvetta-NPU register map and command layout for host software */
#ifndef FNP_REGS_H
#define FNP_REGS_H

#include <stdint.h>

/* Register offsets in the 4 KiB APB space */
#define FNP_ID             0x000u
#define FNP_VERSION        0x004u
#define FNP_CTRL           0x008u
#define FNP_STATUS         0x00Cu
#define FNP_IRQ_STATUS     0x010u
#define FNP_IRQ_ENABLE     0x014u
#define FNP_PREC           0x018u
#define FNP_RING_BASE_LO   0x020u
#define FNP_RING_BASE_HI   0x024u
#define FNP_RING_SIZE      0x028u
#define FNP_RING_HEAD      0x02Cu
#define FNP_RING_TAIL      0x030u
#define FNP_ERR_CODE       0x040u
#define FNP_ERR_INDEX      0x044u
#define FNP_ERR_NEXT       0x048u
#define FNP_NAN_INDEX      0x04Cu
#define FNP_BARRIER_INDEX  0x050u
#define FNP_BARRIER_COUNT  0x054u
#define FNP_CYCLES_LO      0x080u
#define FNP_CYCLES_HI      0x084u
#define FNP_MAC_BUSY_LO    0x088u
#define FNP_MAC_BUSY_HI    0x08Cu
#define FNP_CONFLICT_LO    0x090u
#define FNP_CONFLICT_HI    0x094u
#define FNP_DMA_STALL_LO   0x098u
#define FNP_DMA_STALL_HI   0x09Cu

#define FNP_ID_VALUE       0x464E5055u

/* CTRL */
#define FNP_CTRL_ENABLE         (1u << 0)
#define FNP_CTRL_ABORT          (1u << 1)
#define FNP_CTRL_COUNTER_CLEAR  (1u << 2)

/* STATUS */
#define FNP_STATUS_IDLE         (1u << 0)
#define FNP_STATUS_STOPPED      (1u << 1)
#define FNP_STATUS_ABORTING     (1u << 2)
#define FNP_STATUS_ABORT_DONE   (1u << 3)
#define FNP_STATUS_NAN_SEEN     (1u << 4)

/* IRQ_STATUS and IRQ_ENABLE */
#define FNP_IRQ_BARRIER         (1u << 0)
#define FNP_IRQ_ERROR           (1u << 1)
#define FNP_IRQ_NAN             (1u << 2)
#define FNP_IRQ_ABORT_DONE      (1u << 3)

/* PREC fields and their codes */
#define FNP_PREC_ACT_SHIFT      0u
#define FNP_PREC_WGT_SHIFT      2u
#define FNP_PREC_GRAD_SHIFT     4u
#define FNP_PREC_ACCUM_SHIFT    6u
#define FNP_PREC_FIELD_MASK     0x3u
#define FNP_PREC_BF16           0x0u
#define FNP_PREC_FP32           0x1u
#define FNP_PREC_INT8           0x2u

/* ERR_CODE values */
#define FNP_ERR_NONE            0u
#define FNP_ERR_ILLEGAL_OPCODE  1u
#define FNP_ERR_ILLEGAL_FORMAT  2u
#define FNP_ERR_ILLEGAL_FIELD   3u
#define FNP_ERR_REGION_OVERLAP  4u
#define FNP_ERR_SLVERR          8u
#define FNP_ERR_DECERR          9u
#define FNP_ERR_FETCH_SLVERR    10u
#define FNP_ERR_FETCH_DECERR    11u

/* Commands: 64 bytes, sixteen little-endian words */
#define FNP_CMD_BYTES           64u
#define FNP_CMD_WORDS           16u

#define FNP_OP_NOP              0u
#define FNP_OP_LOOP             1u
#define FNP_OP_PARAM            2u
#define FNP_OP_CONFIG           3u
#define FNP_OP_CONTRACT         4u
#define FNP_OP_DMA_LOAD         5u
#define FNP_OP_DMA_STORE        6u
#define FNP_OP_VECTOR           7u
#define FNP_OP_BARRIER          8u

#define FNP_BARRIER_IRQ         (1u << 8)

/* Dataflow modes and route patterns */
#define FNP_MODE_OS             0u
#define FNP_MODE_WS             1u
#define FNP_MODE_IS             2u
#define FNP_ROUTE_IDENTITY      0u
#define FNP_ROUTE_BROADCAST     1u
#define FNP_ROUTE_ROW_MCAST     2u
#define FNP_ROUTE_COL_MCAST     3u
#define FNP_ROUTE_BAND          4u
#define FNP_ROUTE_GRID          5u

/* Operand format fields: a format, or a precision class */
#define FNP_FMT_BF16            0u
#define FNP_FMT_FP32            1u
#define FNP_FMT_INT8            2u
#define FNP_FMT_ACT             4u
#define FNP_FMT_WGT             5u
#define FNP_FMT_GRAD            6u
#define FNP_FMT_ACCUM           7u

/* Region spaces */
#define FNP_SPACE_NONE          0u
#define FNP_SPACE_DRAM          1u
#define FNP_SPACE_UMEM          2u
#define FNP_SPACE_ACC           3u

/* PARAM: w1 to w15 are the FP32 scalars P[0] to P[14] */
#define FNP_PARAM_WORDS         15u

/* VECTOR: operation and scalar base p in w0, rows and columns in w1, one
   word per operand from w2 (base and row pitch in unified-memory words), and
   one format field per operand in w9 */
#define FNP_VEC_OP_SHIFT        4u
#define FNP_VEC_OP_MASK         0xFu
#define FNP_VEC_PARAM_SHIFT     8u
#define FNP_VEC_PARAM_MASK      0xFu
#define FNP_VEC_SHAPE_WORD      1u
#define FNP_VEC_ROWS_SHIFT      0u
#define FNP_VEC_COLS_SHIFT      16u
#define FNP_VEC_OPERAND_WORD    2u
#define FNP_VEC_BASE_SHIFT      0u
#define FNP_VEC_PITCH_SHIFT     16u
#define FNP_VEC_FORMAT_WORD     9u
#define FNP_VEC_FORMAT_BITS     3u
#define FNP_VEC_FORMAT_MASK     0x7u

/* Operand roles, in the order of the operand words and format fields */
#define FNP_VEC_X               0u
#define FNP_VEC_Y               1u
#define FNP_VEC_U               2u
#define FNP_VEC_V               3u
#define FNP_VEC_Z               4u
#define FNP_VEC_Z2              5u
#define FNP_VEC_Z3              6u
#define FNP_VEC_OPERANDS        7u

/* Vector operations */
#define FNP_VOP_COPY            0u
#define FNP_VOP_ADD             1u
#define FNP_VOP_SUB             2u
#define FNP_VOP_MUL             3u
#define FNP_VOP_FMA             4u
#define FNP_VOP_MIN             5u
#define FNP_VOP_MAX             6u
#define FNP_VOP_SCALE           7u
#define FNP_VOP_AXPY            8u
#define FNP_VOP_DIV             9u
#define FNP_VOP_SQRT            10u
#define FNP_VOP_QUANT           11u
#define FNP_VOP_DEQUANT         12u
#define FNP_VOP_SGD             13u
#define FNP_VOP_ADAMW           14u

/* Word 0 of a VECTOR */
static inline uint32_t fnp_vec_word0(uint32_t op, uint32_t scalar_base)
{
    return FNP_OP_VECTOR | ((op & FNP_VEC_OP_MASK) << FNP_VEC_OP_SHIFT)
        | ((scalar_base & FNP_VEC_PARAM_MASK) << FNP_VEC_PARAM_SHIFT);
}

/* Operand word of a VECTOR, written to word FNP_VEC_OPERAND_WORD + role */
static inline uint32_t fnp_vec_operand(uint32_t base, uint32_t pitch)
{
    return ((base & 0xFFFFu) << FNP_VEC_BASE_SHIFT) | ((pitch & 0xFFFFu) << FNP_VEC_PITCH_SHIFT);
}

/* Format field of one operand role, ORed into word FNP_VEC_FORMAT_WORD */
static inline uint32_t fnp_vec_format(uint32_t role, uint32_t format)
{
    return (format & FNP_VEC_FORMAT_MASK) << (FNP_VEC_FORMAT_BITS * role);
}

/* High word of a region: base[39:32], length in 16-byte granules, space */
static inline uint32_t fnp_region_high(uint64_t base, uint32_t granules, uint32_t space)
{
    return (uint32_t)((base >> 32) & 0xFFu) | ((granules & 0x3FFFFFu) << 8) | ((space & 0x3u) << 30);
}

#endif /* FNP_REGS_H */
