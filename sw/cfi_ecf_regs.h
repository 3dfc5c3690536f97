#ifndef CFI_ECF_REGS_H
#define CFI_ECF_REGS_H

/* byte offsets in the APB window */
#define CFI_ECF_REG_ID                  0x000u
#define CFI_ECF_REG_CONTROL             0x004u
#define CFI_ECF_REG_STATUS              0x008u
#define CFI_ECF_REG_IRQ_STATUS          0x00Cu
#define CFI_ECF_REG_IRQ_ENABLE          0x010u
#define CFI_ECF_REG_FRAMES              0x020u
#define CFI_ECF_REG_PIXELS              0x024u
#define CFI_ECF_REG_SUBSPACE            0x028u
#define CFI_ECF_REG_RANK                0x02Cu
#define CFI_ECF_REG_TAU                 0x030u
#define CFI_ECF_REG_START               0x034u
#define CFI_ECF_REG_GAIN                0x038u
#define CFI_ECF_REG_LAST_BLOCK          0x040u
#define CFI_ECF_REG_BLOCKS_DONE         0x080u
#define CFI_ECF_REG_BLOCKS_DROPPED      0x084u
#define CFI_ECF_REG_STRAY_BEATS         0x088u
#define CFI_ECF_REG_SATURATED           0x08Cu

/* Ritz values of the last block, j from 0 to 7 */
#define CFI_ECF_REG_RITZ_BASE           0x060u
#define CFI_ECF_REG_RITZ_STRIDE         0x004u
#define CFI_ECF_REG_RITZ(j)             (CFI_ECF_REG_RITZ_BASE + (j) * CFI_ECF_REG_RITZ_STRIDE)
#define CFI_ECF_RITZ_COUNT              8u
#define CFI_ECF_RITZ_VALUE_SHIFT        0u
#define CFI_ECF_RITZ_VALUE_MASK         0x00FFFFFFu
#define CFI_ECF_RITZ_RESET              0x00000000u

/* start-basis window, element n of start vector j in page p */
#define CFI_ECF_REG_START_BASE          0x800u
#define CFI_ECF_REG_START_PAGE_STRIDE   0x400u
#define CFI_ECF_REG_START_VECTOR_STRIDE 0x080u
#define CFI_ECF_REG_START_INDEX_STRIDE  0x004u
#define CFI_ECF_REG_START_BASIS(p, j, n) \
  (CFI_ECF_REG_START_BASE + (p) * CFI_ECF_REG_START_PAGE_STRIDE + \
   (j) * CFI_ECF_REG_START_VECTOR_STRIDE + (n) * CFI_ECF_REG_START_INDEX_STRIDE)
#define CFI_ECF_START_PAGES             2u
#define CFI_ECF_START_VECTORS           8u
#define CFI_ECF_START_INDICES           32u
#define CFI_ECF_START_RE_SHIFT          0u
#define CFI_ECF_START_RE_MASK           0x0000FFFFu
#define CFI_ECF_START_IM_SHIFT          16u
#define CFI_ECF_START_IM_MASK           0xFFFF0000u
#define CFI_ECF_START_FRAC_BITS         14u

/* ID, block code and release 1.0 */
#define CFI_ECF_ID_CODE_SHIFT           16u
#define CFI_ECF_ID_CODE_MASK            0xFFFF0000u
#define CFI_ECF_ID_MAJOR_SHIFT          8u
#define CFI_ECF_ID_MAJOR_MASK           0x0000FF00u
#define CFI_ECF_ID_MINOR_SHIFT          0u
#define CFI_ECF_ID_MINOR_MASK           0x000000FFu
#define CFI_ECF_ID_CODE                 0xECF0u
#define CFI_ECF_ID_MAJOR                1u
#define CFI_ECF_ID_MINOR                1u
#define CFI_ECF_ID_RESET                0xECF00101u

/* CONTROL */
#define CFI_ECF_CONTROL_ENABLE_SHIFT    0u
#define CFI_ECF_CONTROL_ENABLE_MASK     0x00000001u
#define CFI_ECF_CONTROL_COMMIT_SHIFT    1u
#define CFI_ECF_CONTROL_COMMIT_MASK     0x00000002u
#define CFI_ECF_CONTROL_RESET           0x00000000u

/* STATUS */
#define CFI_ECF_STATUS_ENABLED_SHIFT    0u
#define CFI_ECF_STATUS_ENABLED_MASK     0x00000001u
#define CFI_ECF_STATUS_COMMIT_SHIFT     1u
#define CFI_ECF_STATUS_COMMIT_MASK      0x00000002u
#define CFI_ECF_STATUS_BLOCK_OPEN_SHIFT 2u
#define CFI_ECF_STATUS_BLOCK_OPEN_MASK  0x00000004u
#define CFI_ECF_STATUS_PAGE0_SHIFT      3u
#define CFI_ECF_STATUS_PAGE0_MASK       0x00000008u
#define CFI_ECF_STATUS_PAGE1_SHIFT      4u
#define CFI_ECF_STATUS_PAGE1_MASK       0x00000010u
#define CFI_ECF_STATUS_BUSY_SHIFT       5u
#define CFI_ECF_STATUS_BUSY_MASK        0x00000020u
#define CFI_ECF_STATUS_WARM_SHIFT       6u
#define CFI_ECF_STATUS_WARM_MASK        0x00000040u
#define CFI_ECF_STATUS_RESET            0x00000000u

/* IRQ_STATUS and IRQ_ENABLE */
#define CFI_ECF_IRQ_DONE_SHIFT          0u
#define CFI_ECF_IRQ_DONE_MASK           0x00000001u
#define CFI_ECF_IRQ_STOPPED_SHIFT       1u
#define CFI_ECF_IRQ_STOPPED_MASK        0x00000002u
#define CFI_ECF_IRQ_DROPPED_SHIFT       2u
#define CFI_ECF_IRQ_DROPPED_MASK        0x00000004u
#define CFI_ECF_IRQ_SATURATED_SHIFT     3u
#define CFI_ECF_IRQ_SATURATED_MASK      0x00000008u
#define CFI_ECF_IRQ_CONFIG_SHIFT        4u
#define CFI_ECF_IRQ_CONFIG_MASK         0x00000010u
#define CFI_ECF_IRQ_BASIS_SHIFT         5u
#define CFI_ECF_IRQ_BASIS_MASK          0x00000020u
#define CFI_ECF_IRQ_DONE_LINE_MASK      0x00000003u
#define CFI_ECF_IRQ_ERROR_LINE_MASK     0x0000003Cu
#define CFI_ECF_IRQ_STATUS_RESET        0x00000000u
#define CFI_ECF_IRQ_ENABLE_RESET        0x00000000u

/* FRAMES */
#define CFI_ECF_FRAMES_N_SHIFT          0u
#define CFI_ECF_FRAMES_N_MASK           0x0000003Fu
#define CFI_ECF_FRAMES_MIN              8u
#define CFI_ECF_FRAMES_MAX              32u
#define CFI_ECF_FRAMES_RESET            0x00000010u

/* PIXELS */
#define CFI_ECF_PIXELS_P_SHIFT          0u
#define CFI_ECF_PIXELS_P_MASK           0x00000FFFu
#define CFI_ECF_PIXELS_MIN              64u
#define CFI_ECF_PIXELS_MAX              2048u
#define CFI_ECF_BLOCK_SAMPLES_MAX       16384u
#define CFI_ECF_PIXELS_RESET            0x00000200u

/* SUBSPACE */
#define CFI_ECF_SUBSPACE_VECTORS_SHIFT  0u
#define CFI_ECF_SUBSPACE_VECTORS_MASK   0x0000000Fu
#define CFI_ECF_SUBSPACE_ITERS_SHIFT    8u
#define CFI_ECF_SUBSPACE_ITERS_MASK     0x00001F00u
#define CFI_ECF_VECTORS_MIN             2u
#define CFI_ECF_VECTORS_MAX             8u
#define CFI_ECF_ITERS_MIN               1u
#define CFI_ECF_ITERS_MAX               16u
#define CFI_ECF_SUBSPACE_RESET          0x00000404u

/* RANK */
#define CFI_ECF_RANK_FIXED_SHIFT        0u
#define CFI_ECF_RANK_FIXED_MASK         0x0000000Fu
#define CFI_ECF_RANK_ADAPTIVE_SHIFT     8u
#define CFI_ECF_RANK_ADAPTIVE_MASK      0x00000100u
#define CFI_ECF_RANK_MIN_SHIFT          16u
#define CFI_ECF_RANK_MIN_MASK           0x000F0000u
#define CFI_ECF_RANK_MAX_SHIFT          24u
#define CFI_ECF_RANK_MAX_MASK           0x0F000000u
#define CFI_ECF_RANK_RESET              0x02000002u

/* TAU, an unsigned fraction of 2^16 */
#define CFI_ECF_TAU_VALUE_SHIFT         0u
#define CFI_ECF_TAU_VALUE_MASK          0x0000FFFFu
#define CFI_ECF_TAU_RESET               0x00000100u

/* START */
#define CFI_ECF_START_WARM_SHIFT        0u
#define CFI_ECF_START_WARM_MASK         0x00000001u
#define CFI_ECF_START_PAGE_SHIFT        8u
#define CFI_ECF_START_PAGE_MASK         0x00000100u
#define CFI_ECF_START_RESET             0x00000000u

/* GAIN */
#define CFI_ECF_GAIN_SHIFT_SHIFT        0u
#define CFI_ECF_GAIN_SHIFT_MASK         0x0000000Fu
#define CFI_ECF_GAIN_RESET              0x00000000u

/* LAST_BLOCK */
#define CFI_ECF_LAST_RANK_SHIFT         0u
#define CFI_ECF_LAST_RANK_MASK          0x0000000Fu
#define CFI_ECF_LAST_ZERO_SHIFT         4u
#define CFI_ECF_LAST_ZERO_MASK          0x000000F0u
#define CFI_ECF_LAST_EXP_SHIFT          16u
#define CFI_ECF_LAST_EXP_MASK           0x007F0000u
#define CFI_ECF_LAST_VALID_SHIFT        31u
#define CFI_ECF_LAST_VALID_MASK         0x80000000u
#define CFI_ECF_LAST_BLOCK_RESET        0x00000000u

/* counters, a write of any value clears */
#define CFI_ECF_COUNTER_RESET           0x00000000u
#define CFI_ECF_COUNTER_MAX             0xFFFFFFFFu

#endif
