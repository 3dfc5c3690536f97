#ifndef CFI_DAS_REGS_H
#define CFI_DAS_REGS_H

/* byte offsets in the APB window */
#define CFI_DAS_REG_ID                   0x0000u
#define CFI_DAS_REG_CONTROL              0x0004u
#define CFI_DAS_REG_STATUS               0x0008u
#define CFI_DAS_REG_IRQ_STATUS           0x000Cu
#define CFI_DAS_REG_IRQ_ENABLE           0x0010u
#define CFI_DAS_REG_CHANNELS             0x0020u
#define CFI_DAS_REG_SAMPLES              0x0024u
#define CFI_DAS_REG_LINES                0x0028u
#define CFI_DAS_REG_DEPTH                0x002Cu
#define CFI_DAS_REG_RHO                  0x0030u
#define CFI_DAS_REG_ALPHA                0x0034u
#define CFI_DAS_REG_HALF_WIDTH           0x0038u
#define CFI_DAS_REG_SHIFT                0x003Cu
#define CFI_DAS_REG_PAGE                 0x0040u
#define CFI_DAS_REG_MASK_LO              0x0044u
#define CFI_DAS_REG_MASK_HI              0x0048u
#define CFI_DAS_REG_FIRINGS_DONE         0x0050u
#define CFI_DAS_REG_FIRINGS_DROPPED      0x0054u
#define CFI_DAS_REG_STRAY_BEATS          0x0058u
#define CFI_DAS_REG_SATURATED            0x005Cu
#define CFI_DAS_REG_LINE_PAGE            0x0060u

/* channel positions, coordinate j (0 x, 1 z, 2 s) of channel c in page p */
#define CFI_DAS_REG_POSITION_BASE        0x1000u
#define CFI_DAS_REG_POSITION_PAGE_STRIDE 0x0400u
#define CFI_DAS_REG_POSITION_STRIDE      0x0010u
#define CFI_DAS_REG_POSITION(p, c, j) \
  (CFI_DAS_REG_POSITION_BASE + (p) * CFI_DAS_REG_POSITION_PAGE_STRIDE + \
   (c) * CFI_DAS_REG_POSITION_STRIDE + (j) * 4u)
#define CFI_DAS_POSITION_X               0u
#define CFI_DAS_POSITION_Z               1u
#define CFI_DAS_POSITION_S               2u
#define CFI_DAS_POSITION_SHIFT           0u
#define CFI_DAS_POSITION_MASK            0x0FFFFFFFu
#define CFI_DAS_COORD_FRAC_BITS          16u

/* window entry i (0 to 32) of page p, u1.16 */
#define CFI_DAS_REG_WINDOW_BASE          0x1800u
#define CFI_DAS_REG_WINDOW_PAGE_STRIDE   0x0100u
#define CFI_DAS_REG_WINDOW(p, i) \
  (CFI_DAS_REG_WINDOW_BASE + (p) * CFI_DAS_REG_WINDOW_PAGE_STRIDE + (i) * 4u)
#define CFI_DAS_WINDOW_ENTRIES           33u
#define CFI_DAS_WINDOW_SHIFT             0u
#define CFI_DAS_WINDOW_MASK              0x0001FFFFu
#define CFI_DAS_WINDOW_FRAC_BITS         16u

/* line table, field f of entry e in the page that LINE_PAGE selects */
#define CFI_DAS_REG_LINE_BASE            0x8000u
#define CFI_DAS_REG_LINE_STRIDE          0x0040u
#define CFI_DAS_REG_LINE(e, f) \
  (CFI_DAS_REG_LINE_BASE + (e) * CFI_DAS_REG_LINE_STRIDE + (f) * 4u)
#define CFI_DAS_LINE_ENTRIES             512u
#define CFI_DAS_LINE_FIELDS              12u
#define CFI_DAS_LINE_WAIT_STATES         2u
#define CFI_DAS_LINE_X0                  0u
#define CFI_DAS_LINE_Z0                  1u
#define CFI_DAS_LINE_T0                  2u
#define CFI_DAS_LINE_PSI0                3u
#define CFI_DAS_LINE_A0                  4u
#define CFI_DAS_LINE_R0                  5u
#define CFI_DAS_LINE_SX                  6u
#define CFI_DAS_LINE_SZ                  7u
#define CFI_DAS_LINE_TS                  8u
#define CFI_DAS_LINE_PSI_STEP            9u
#define CFI_DAS_LINE_AS                  10u
#define CFI_DAS_LINE_RS                  11u
#define CFI_DAS_LINE_BASE_MASK           0x0FFFFFFFu
#define CFI_DAS_LINE_STEP_FRAC_BITS      28u

/* ID, block code and a version below 1.0 */
#define CFI_DAS_ID_CODE_SHIFT            16u
#define CFI_DAS_ID_CODE_MASK             0xFFFF0000u
#define CFI_DAS_ID_MAJOR_SHIFT           8u
#define CFI_DAS_ID_MAJOR_MASK            0x0000FF00u
#define CFI_DAS_ID_MINOR_SHIFT           0u
#define CFI_DAS_ID_MINOR_MASK            0x000000FFu
#define CFI_DAS_ID_CODE                  0xDA50u
#define CFI_DAS_ID_MAJOR                 0u
#define CFI_DAS_ID_MINOR                 1u
#define CFI_DAS_ID_RESET                 0xDA500001u

/* CONTROL */
#define CFI_DAS_CONTROL_ENABLE_SHIFT     0u
#define CFI_DAS_CONTROL_ENABLE_MASK      0x00000001u
#define CFI_DAS_CONTROL_COMMIT_SHIFT     1u
#define CFI_DAS_CONTROL_COMMIT_MASK      0x00000002u
#define CFI_DAS_CONTROL_RESET            0x00000000u

/* STATUS */
#define CFI_DAS_STATUS_ENABLED_SHIFT     0u
#define CFI_DAS_STATUS_ENABLED_MASK      0x00000001u
#define CFI_DAS_STATUS_COMMIT_SHIFT      1u
#define CFI_DAS_STATUS_COMMIT_MASK       0x00000002u
#define CFI_DAS_STATUS_FIRING_OPEN_SHIFT 2u
#define CFI_DAS_STATUS_FIRING_OPEN_MASK  0x00000004u
#define CFI_DAS_STATUS_PAGE0_SHIFT       3u
#define CFI_DAS_STATUS_PAGE0_MASK        0x00000008u
#define CFI_DAS_STATUS_PAGE1_SHIFT       4u
#define CFI_DAS_STATUS_PAGE1_MASK        0x00000010u
#define CFI_DAS_STATUS_BUSY_SHIFT        5u
#define CFI_DAS_STATUS_BUSY_MASK         0x00000020u
#define CFI_DAS_STATUS_RESET             0x00000000u

/* IRQ_STATUS and IRQ_ENABLE */
#define CFI_DAS_IRQ_DONE_SHIFT           0u
#define CFI_DAS_IRQ_DONE_MASK            0x00000001u
#define CFI_DAS_IRQ_STOPPED_SHIFT        1u
#define CFI_DAS_IRQ_STOPPED_MASK         0x00000002u
#define CFI_DAS_IRQ_DROPPED_SHIFT        2u
#define CFI_DAS_IRQ_DROPPED_MASK         0x00000004u
#define CFI_DAS_IRQ_SATURATED_SHIFT      3u
#define CFI_DAS_IRQ_SATURATED_MASK       0x00000008u
#define CFI_DAS_IRQ_CONFIG_SHIFT         4u
#define CFI_DAS_IRQ_CONFIG_MASK          0x00000010u
#define CFI_DAS_IRQ_PAGE_SHIFT           5u
#define CFI_DAS_IRQ_PAGE_MASK            0x00000020u
#define CFI_DAS_IRQ_DONE_LINE_MASK       0x00000003u
#define CFI_DAS_IRQ_ERROR_LINE_MASK      0x0000003Cu
#define CFI_DAS_IRQ_STATUS_RESET         0x00000000u
#define CFI_DAS_IRQ_ENABLE_RESET         0x00000000u

/* CHANNELS, a multiple of 4 */
#define CFI_DAS_CHANNELS_C_SHIFT         0u
#define CFI_DAS_CHANNELS_C_MASK          0x0000007Fu
#define CFI_DAS_CHANNELS_MIN             4u
#define CFI_DAS_CHANNELS_MAX             64u
#define CFI_DAS_CHANNELS_RESET           0x00000040u

/* SAMPLES */
#define CFI_DAS_SAMPLES_N_SHIFT          0u
#define CFI_DAS_SAMPLES_N_MASK           0x00000FFFu
#define CFI_DAS_SAMPLES_MIN              64u
#define CFI_DAS_SAMPLES_MAX              2048u
#define CFI_DAS_SAMPLES_RESET            0x00000800u

/* LINES */
#define CFI_DAS_LINES_M_SHIFT            0u
#define CFI_DAS_LINES_M_MASK             0x0000001Fu
#define CFI_DAS_LINES_MIN                1u
#define CFI_DAS_LINES_MAX                16u
#define CFI_DAS_LINES_RESET              0x00000010u

/* DEPTH */
#define CFI_DAS_DEPTH_N_SHIFT            0u
#define CFI_DAS_DEPTH_N_MASK             0x00000FFFu
#define CFI_DAS_DEPTH_MIN                16u
#define CFI_DAS_DEPTH_MAX                2048u
#define CFI_DAS_DEPTH_RESET              0x00000400u

/* RHO, u3.28 */
#define CFI_DAS_RHO_SHIFT                0u
#define CFI_DAS_RHO_MASK                 0x7FFFFFFFu
#define CFI_DAS_RHO_FRAC_BITS            28u
#define CFI_DAS_RHO_MAX                  0x40000000u
#define CFI_DAS_RHO_RESET                0x10000000u

/* ALPHA, u2.14 */
#define CFI_DAS_ALPHA_SHIFT              0u
#define CFI_DAS_ALPHA_MASK               0x0000FFFFu
#define CFI_DAS_ALPHA_FRAC_BITS          14u
#define CFI_DAS_ALPHA_RESET              0x00002000u

/* HALF_WIDTH, u11.16 samples */
#define CFI_DAS_HALF_WIDTH_SHIFT         0u
#define CFI_DAS_HALF_WIDTH_MASK          0x07FFFFFFu
#define CFI_DAS_HALF_WIDTH_FRAC_BITS     16u
#define CFI_DAS_HALF_WIDTH_MIN           0x00001000u
#define CFI_DAS_HALF_WIDTH_RESET         0x00010000u

/* SHIFT */
#define CFI_DAS_SHIFT_S_SHIFT            0u
#define CFI_DAS_SHIFT_S_MASK             0x0000000Fu
#define CFI_DAS_SHIFT_RESET              0x00000006u

/* PAGE and LINE_PAGE */
#define CFI_DAS_PAGE_SHIFT               0u
#define CFI_DAS_PAGE_MASK                0x00000001u
#define CFI_DAS_PAGE_RESET               0x00000000u
#define CFI_DAS_LINE_PAGE_SHIFT          0u
#define CFI_DAS_LINE_PAGE_MASK           0x00000001u
#define CFI_DAS_LINE_PAGE_RESET          0x00000000u
#define CFI_DAS_PAGES                    2u

/* MASK_LO and MASK_HI, channel c in bit c % 32 */
#define CFI_DAS_MASK_LO_RESET            0xFFFFFFFFu
#define CFI_DAS_MASK_HI_RESET            0xFFFFFFFFu

/* counters, a write of any value clears */
#define CFI_DAS_COUNTER_RESET            0x00000000u
#define CFI_DAS_COUNTER_MAX              0xFFFFFFFFu

#endif
