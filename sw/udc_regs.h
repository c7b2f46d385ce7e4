#ifndef UDC_REGS_H
#define UDC_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define UDC_ID_OFFSET           0x000u
#define UDC_VERSION_OFFSET      0x004u
#define UDC_CTRL_OFFSET         0x008u
#define UDC_COMMIT_OFFSET       0x00Cu
#define UDC_STATUS_OFFSET       0x010u
#define UDC_IRQ_STATUS_OFFSET   0x014u
#define UDC_IRQ_ENABLE_OFFSET   0x018u
#define UDC_PIC_SIZE_OFFSET     0x020u
#define UDC_SLICE_SIZE_OFFSET   0x024u
#define UDC_FORMAT_OFFSET       0x028u
#define UDC_RATE_OFFSET         0x02Cu
#define UDC_RC_CTRL_OFFSET      0x030u
#define UDC_QP_TABLE0_OFFSET    0x040u
#define UDC_THRESH0_OFFSET      0x050u
#define UDC_DRV_CHUNK_OFFSET    0x080u
#define UDC_DRV_RATE_OFFSET     0x084u
#define UDC_DRV_DELAY_OFFSET    0x088u
#define UDC_DRV_MUX_OFFSET      0x08Cu
#define UDC_DRV_LATENCY_OFFSET  0x090u
#define UDC_DRV_BUFFER_OFFSET   0x094u
#define UDC_DRV_LAG_OFFSET      0x098u
#define UDC_DRV_DEAL_OFFSET     0x09Cu
#define UDC_DRV_SLICE_OFFSET    0x0A0u
#define UDC_FRAME_COUNT_OFFSET  0x0C0u
#define UDC_FRAME_BYTES_OFFSET  0x0C4u
#define UDC_FRAME_BITS_OFFSET   0x0C8u
#define UDC_FRAME_STUFF_OFFSET  0x0CCu
#define UDC_QP_HIST0_OFFSET     0x100u

#define UDC_QP_TABLE_REGS       4u
#define UDC_THRESH_REGS         4u
#define UDC_QP_HIST_REGS        23u
#define UDC_QP_TABLE_ENTRIES    16u
#define UDC_THRESHOLDS          15u
#define UDC_ENTRIES_PER_REG     4u

#define UDC_QP_TABLE_OFFSET(n)  (UDC_QP_TABLE0_OFFSET + 4u * (uint32_t)(n))
#define UDC_THRESH_OFFSET(n)    (UDC_THRESH0_OFFSET + 4u * (uint32_t)(n))
#define UDC_QP_HIST_OFFSET(qp)  (UDC_QP_HIST0_OFFSET + 4u * (uint32_t)(qp))

/* CONSTANT REGISTERS */
#define UDC_ID_VALUE            0x55444345u
#define UDC_VERSION_VALUE       0x00010000u  /* release 1.0 */

/* VERSION */
#define UDC_VERSION_MINOR_SHIFT 0u
#define UDC_VERSION_MINOR_MASK  0x0000FFFFu
#define UDC_VERSION_MAJOR_SHIFT 16u
#define UDC_VERSION_MAJOR_MASK  0xFFFF0000u

/* CTRL */
#define UDC_CTRL_ENABLE_SHIFT   0u
#define UDC_CTRL_ENABLE_MASK    0x00000001u
#define UDC_CTRL_ICH_EN_SHIFT   1u
#define UDC_CTRL_ICH_EN_MASK    0x00000002u
#define UDC_CTRL_BP_EN_SHIFT    2u
#define UDC_CTRL_BP_EN_MASK     0x00000004u
#define UDC_CTRL_RESET          0x00000000u

/* COMMIT */
#define UDC_COMMIT_COMMIT_SHIFT 0u
#define UDC_COMMIT_COMMIT_MASK  0x00000001u
#define UDC_COMMIT_RESET        0x00000000u

/* STATUS */
#define UDC_STATUS_CFG_STATE_SHIFT  0u
#define UDC_STATUS_CFG_STATE_MASK   0x00000003u
#define UDC_STATUS_CODE_SHIFT       8u
#define UDC_STATUS_CODE_MASK        0x00000F00u
#define UDC_STATUS_READY_SHIFT      16u
#define UDC_STATUS_READY_MASK       0x00010000u
#define UDC_STATUS_SET0_BUSY_SHIFT  17u
#define UDC_STATUS_SET0_BUSY_MASK   0x00020000u
#define UDC_STATUS_SET1_BUSY_SHIFT  18u
#define UDC_STATUS_SET1_BUSY_MASK   0x00040000u
#define UDC_STATUS_RESET            0x00000000u

#define UDC_CFG_STATE_NONE      0u
#define UDC_CFG_STATE_BUSY      1u
#define UDC_CFG_STATE_VALID     2u
#define UDC_CFG_STATE_ERROR     3u

/* STATUS CODES */
#define UDC_CODE_OK             0u
#define UDC_CODE_SLICE_WIDTH    1u
#define UDC_CODE_PIC_WIDTH      2u
#define UDC_CODE_SLICE_HEIGHT   3u
#define UDC_CODE_PIC_HEIGHT     4u
#define UDC_CODE_BPC            5u
#define UDC_CODE_FORMAT         6u
#define UDC_CODE_BPP            7u
#define UDC_CODE_FORCED_SIZE    8u
#define UDC_CODE_LATENCY        9u
#define UDC_CODE_RATE_BUFFER    10u  /* reserved, never raised */
#define UDC_CODE_UNSUPPORTED    11u  /* reserved, never raised */

/* DERIVATION TIMING
 * Cycles from the access phase of the COMMIT write to the end of its derivation.
 * STATUS, the derived registers and IRQ_STATUS hold the result one cycle later. */
#define UDC_DERIVE_CYCLES        442u  /* the configuration passes codes 1 to 7 */
#define UDC_DERIVE_RANGE_CYCLES  23u   /* it fails one of codes 1 to 7 */

/* IRQ_STATUS AND IRQ_ENABLE */
#define UDC_IRQ_FRAMING_SHIFT     0u
#define UDC_IRQ_FRAMING_MASK      0x00000001u
#define UDC_IRQ_UNDERFLOW_SHIFT   1u
#define UDC_IRQ_UNDERFLOW_MASK    0x00000002u
#define UDC_IRQ_OVERFLOW_SHIFT    2u
#define UDC_IRQ_OVERFLOW_MASK     0x00000004u
#define UDC_IRQ_CFG_ERROR_SHIFT   3u
#define UDC_IRQ_CFG_ERROR_MASK    0x00000008u
#define UDC_IRQ_FRAME_DONE_SHIFT  4u
#define UDC_IRQ_FRAME_DONE_MASK   0x00000010u
#define UDC_IRQ_CFG_DONE_SHIFT    5u
#define UDC_IRQ_CFG_DONE_MASK     0x00000020u
#define UDC_IRQ_ALL_MASK          0x0000003Fu
#define UDC_IRQ_STATUS_RESET      0x00000000u
#define UDC_IRQ_ENABLE_RESET      0x00000000u

/* PIC_SIZE */
#define UDC_PIC_SIZE_PIC_WIDTH_SHIFT    0u
#define UDC_PIC_SIZE_PIC_WIDTH_MASK     0x00001FFFu
#define UDC_PIC_SIZE_PIC_WIDTH_RESET    1024u
#define UDC_PIC_SIZE_PIC_HEIGHT_SHIFT   16u
#define UDC_PIC_SIZE_PIC_HEIGHT_MASK    0xFFFF0000u
#define UDC_PIC_SIZE_PIC_HEIGHT_RESET   64u
#define UDC_PIC_SIZE_RESET              0x00400400u

/* SLICE_SIZE */
#define UDC_SLICE_SIZE_SLICE_WIDTH_SHIFT   0u
#define UDC_SLICE_SIZE_SLICE_WIDTH_MASK    0x000007FFu
#define UDC_SLICE_SIZE_SLICE_WIDTH_RESET   256u
#define UDC_SLICE_SIZE_SLICE_HEIGHT_SHIFT  16u
#define UDC_SLICE_SIZE_SLICE_HEIGHT_MASK   0x007F0000u
#define UDC_SLICE_SIZE_SLICE_HEIGHT_RESET  16u
#define UDC_SLICE_SIZE_RESET               0x00100100u

/* FORMAT */
#define UDC_FORMAT_BPC_SHIFT      0u
#define UDC_FORMAT_BPC_MASK       0x0000000Fu
#define UDC_FORMAT_BPC_RESET      10u
#define UDC_FORMAT_CHROMA_SHIFT   4u
#define UDC_FORMAT_CHROMA_MASK    0x00000030u
#define UDC_FORMAT_CHROMA_RESET   0u
#define UDC_FORMAT_YCBCR_SHIFT    8u
#define UDC_FORMAT_YCBCR_MASK     0x00000100u
#define UDC_FORMAT_YCBCR_RESET    0u
#define UDC_FORMAT_RESET          0x0000000Au

#define UDC_CHROMA_444          0u
#define UDC_CHROMA_422          1u
#define UDC_CHROMA_420          2u

/* RATE */
#define UDC_RATE_BPP16_SHIFT    0u
#define UDC_RATE_BPP16_MASK     0x000000FFu
#define UDC_RATE_BPP16_RESET    128u
#define UDC_RATE_GAP_SHIFT      16u
#define UDC_RATE_GAP_MASK       0xFFFF0000u
#define UDC_RATE_GAP_RESET      0u
#define UDC_RATE_RESET          0x00000080u

/* RC_CTRL */
#define UDC_RC_CTRL_FLAT_QP_SHIFT            0u
#define UDC_RC_CTRL_FLAT_QP_MASK             0x0000001Fu
#define UDC_RC_CTRL_FLAT_QP_RESET            2u
#define UDC_RC_CTRL_FIRST_LINE_OFFSET_SHIFT  8u
#define UDC_RC_CTRL_FIRST_LINE_OFFSET_MASK   0x00001F00u
#define UDC_RC_CTRL_FIRST_LINE_OFFSET_RESET  4u
#define UDC_RC_CTRL_FLAT_THRESHOLD_SHIFT     16u
#define UDC_RC_CTRL_FLAT_THRESHOLD_MASK      0x00FF0000u
#define UDC_RC_CTRL_FLAT_THRESHOLD_RESET     2u
#define UDC_RC_CTRL_RESET                    0x00020402u

/* QP_TABLE0-3: entry 4n + j in bits 8j + 4 to 8j */
#define UDC_QP_TABLE_ENTRY_SHIFT(j)  (8u * (uint32_t)(j))
#define UDC_QP_TABLE_ENTRY_MASK(j)   (0x1Fu << UDC_QP_TABLE_ENTRY_SHIFT(j))
#define UDC_QP_TABLE0_RESET          0x03020100u
#define UDC_QP_TABLE1_RESET          0x07060504u
#define UDC_QP_TABLE2_RESET          0x0A0A0908u
#define UDC_QP_TABLE3_RESET          0x100E0D0Cu

/* RECOMMENDED TABLES FOR 8 AND 12 BITS
 * The reset table and FLAT_QP suit 10 bits, and FLAT_QP at 8 bits stays at its reset value. */
#define UDC_QP_TABLE0_BPC8           0x00000000u
#define UDC_QP_TABLE1_BPC8           0x03020100u
#define UDC_QP_TABLE2_BPC8           0x06060504u
#define UDC_QP_TABLE3_BPC8           0x0C0A0908u
#define UDC_QP_TABLE0_BPC12          0x03020100u
#define UDC_QP_TABLE1_BPC12          0x07060504u
#define UDC_QP_TABLE2_BPC12          0x0D0C0A08u
#define UDC_QP_TABLE3_BPC12          0x1412100Eu
#define UDC_RC_CTRL_BPC12            0x00020404u

/* THRESH0-3: fraction 4n + j in bits 8j + 7 to 8j, THRESH3 bits 31:24 reserved */
#define UDC_THRESH_FRAC_SHIFT(j)     (8u * (uint32_t)(j))
#define UDC_THRESH_FRAC_MASK(j)      (0xFFu << UDC_THRESH_FRAC_SHIFT(j))
#define UDC_THRESH3_MASK             0x00FFFFFFu
#define UDC_THRESH0_RESET            0x40302010u
#define UDC_THRESH1_RESET            0x80706050u
#define UDC_THRESH2_RESET            0xC0B0A090u
#define UDC_THRESH3_RESET            0x00F0E0D0u

/* DRV_CHUNK */
#define UDC_DRV_CHUNK_CHUNK_SIZE_SHIFT  0u
#define UDC_DRV_CHUNK_CHUNK_SIZE_MASK   0x000007FFu
#define UDC_DRV_CHUNK_GROUPS_SHIFT      16u
#define UDC_DRV_CHUNK_GROUPS_MASK       0x01FF0000u

/* DRV_RATE */
#define UDC_DRV_RATE_RATE_Q_SHIFT       0u
#define UDC_DRV_RATE_RATE_Q_MASK        0x0000003Fu
#define UDC_DRV_RATE_RATE_R_SHIFT       16u
#define UDC_DRV_RATE_RATE_R_MASK        0x01FF0000u

/* DRV_DELAY */
#define UDC_DRV_DELAY_DRB_SHIFT         0u
#define UDC_DRV_DELAY_DRB_MASK          0x000003FFu
#define UDC_DRV_DELAY_CREDIT_SHIFT      10u
#define UDC_DRV_DELAY_CREDIT_MASK       0x00001C00u
#define UDC_DRV_DELAY_K_SHIFT           16u
#define UDC_DRV_DELAY_K_MASK            0x03FF0000u

/* DRV_MUX */
#define UDC_DRV_MUX_M_SHIFT             0u
#define UDC_DRV_MUX_M_MASK              0x0000001Fu
#define UDC_DRV_MUX_MAX_SE_SHIFT        8u
#define UDC_DRV_MUX_MAX_SE_MASK         0x00007F00u
#define UDC_DRV_MUX_X_SHIFT             16u
#define UDC_DRV_MUX_X_MASK              0x01FF0000u

/* DRV_LATENCY, DRV_BUFFER, DRV_LAG, DRV_DEAL, DRV_SLICE */
#define UDC_DRV_LATENCY_D_SHIFT         0u
#define UDC_DRV_LATENCY_D_MASK          0x00000FFFu
#define UDC_DRV_BUFFER_BS_SHIFT         0u
#define UDC_DRV_BUFFER_BS_MASK          0x0000FFFFu
#define UDC_DRV_LAG_LAG_SHIFT           0u
#define UDC_DRV_LAG_LAG_MASK            0x0001FFFFu
#define UDC_DRV_LAG_LAG_SIGN            0x00010000u
#define UDC_DRV_DEAL_DLIM_SHIFT         0u
#define UDC_DRV_DEAL_DLIM_MASK          0x000003FFu
#define UDC_DRV_SLICE_SB_SHIFT          0u
#define UDC_DRV_SLICE_SB_MASK           0x000FFFFFu

/* The derived registers read 0 until a derivation has finished. */
#define UDC_DRV_RESET                   0x00000000u

/* QP_HIST0-22 */
#define UDC_QP_HIST_GROUPS_SHIFT        0u
#define UDC_QP_HIST_GROUPS_MASK         0x07FFFFFFu

/* HELPERS */
static inline uint32_t udc_field_get(uint32_t reg, uint32_t mask, uint32_t shift)
{
    return (reg & mask) >> shift;
}

static inline uint32_t udc_field_set(uint32_t reg, uint32_t mask, uint32_t shift, uint32_t value)
{
    return (reg & ~mask) | ((value << shift) & mask);
}

/* LAG is a 17-bit two's complement field. */
static inline int32_t udc_drv_lag(uint32_t reg)
{
    uint32_t lag = reg & UDC_DRV_LAG_LAG_MASK;
    return (lag & UDC_DRV_LAG_LAG_SIGN) ? (int32_t)lag - (int32_t)(UDC_DRV_LAG_LAG_MASK + 1u)
                                        : (int32_t)lag;
}

/* FIRST_LINE_OFFSET is a 5-bit two's complement field. */
static inline uint32_t udc_first_line_offset_field(int32_t offset)
{
    return ((uint32_t)offset << UDC_RC_CTRL_FIRST_LINE_OFFSET_SHIFT) &
           UDC_RC_CTRL_FIRST_LINE_OFFSET_MASK;
}

#endif
