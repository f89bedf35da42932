#ifndef CUWB_REGS_H
#define CUWB_REGS_H

/* Byte offsets from the block base. Masks are given in place. */

/* identification */
#define CUWB_ID_OFFSET                      0x000u
#define CUWB_ID_RESET                       0x43555742u
#define CUWB_VERSION_OFFSET                 0x004u
#define CUWB_VERSION_RESET                  0x00010000u

/* control, write only, reads as zero */
#define CUWB_CTRL_OFFSET                    0x008u
#define CUWB_CTRL_RESET                     0x00000000u
#define CUWB_CTRL_START_SHIFT               0u
#define CUWB_CTRL_START_MASK                0x00000001u
#define CUWB_CTRL_ABORT_SHIFT               1u
#define CUWB_CTRL_ABORT_MASK                0x00000002u
#define CUWB_CTRL_FLUSH_SHIFT               2u
#define CUWB_CTRL_FLUSH_MASK                0x00000004u

/* status; FLUSH_REQ is set when the block leaves reset */
#define CUWB_STATUS_OFFSET                  0x00Cu
#define CUWB_STATUS_RESET                   0x00000020u
#define CUWB_STATUS_BUSY_SHIFT              0u
#define CUWB_STATUS_BUSY_MASK               0x00000001u
#define CUWB_STATUS_PHASE_SHIFT             1u
#define CUWB_STATUS_PHASE_MASK              0x0000000Eu
#define CUWB_STATUS_DRAIN_SHIFT             4u
#define CUWB_STATUS_DRAIN_MASK              0x00000010u
#define CUWB_STATUS_FLUSH_REQ_SHIFT         5u
#define CUWB_STATUS_FLUSH_REQ_MASK          0x00000020u
#define CUWB_STATUS_RESULT_VALID_SHIFT      6u
#define CUWB_STATUS_RESULT_VALID_MASK       0x00000040u

#define CUWB_PHASE_IDLE                     0u
#define CUWB_PHASE_ACQ                      1u
#define CUWB_PHASE_SFD                      2u
#define CUWB_PHASE_STS                      3u
#define CUWB_PHASE_RESULT                   4u

/* events, write one to clear; IRQ_EN uses the same bits */
#define CUWB_EVENTS_OFFSET                  0x010u
#define CUWB_EVENTS_RESET                   0x00000000u
#define CUWB_EVENTS_MASK                    0x00000FFFu
#define CUWB_EVENTS_DONE_SHIFT              0u
#define CUWB_EVENTS_DONE_MASK               0x00000001u
#define CUWB_EVENTS_RX_TIMEOUT_SHIFT        1u
#define CUWB_EVENTS_RX_TIMEOUT_MASK         0x00000002u
#define CUWB_EVENTS_SFD_TIMEOUT_SHIFT       2u
#define CUWB_EVENTS_SFD_TIMEOUT_MASK        0x00000004u
#define CUWB_EVENTS_UNDERRUN_SHIFT          3u
#define CUWB_EVENTS_UNDERRUN_MASK           0x00000008u
#define CUWB_EVENTS_LENGTH_SHIFT            4u
#define CUWB_EVENTS_LENGTH_MASK             0x00000010u
#define CUWB_EVENTS_START_ERR_SHIFT         5u
#define CUWB_EVENTS_START_ERR_MASK          0x00000020u
#define CUWB_EVENTS_CFG_ERR_SHIFT           6u
#define CUWB_EVENTS_CFG_ERR_MASK            0x00000040u
#define CUWB_EVENTS_ADC_GAP_SHIFT           7u
#define CUWB_EVENTS_ADC_GAP_MASK            0x00000080u
#define CUWB_EVENTS_ABORTED_SHIFT           8u
#define CUWB_EVENTS_ABORTED_MASK            0x00000100u
#define CUWB_EVENTS_PRE_CONFIRM_SHIFT       9u
#define CUWB_EVENTS_PRE_CONFIRM_MASK        0x00000200u
#define CUWB_EVENTS_SFD_MATCH_SHIFT         10u
#define CUWB_EVENTS_SFD_MATCH_MASK          0x00000400u
#define CUWB_EVENTS_PRE_LOSS_SHIFT          11u
#define CUWB_EVENTS_PRE_LOSS_MASK           0x00000800u

#define CUWB_IRQ_EN_OFFSET                  0x014u
#define CUWB_IRQ_EN_RESET                   0x00000000u
#define CUWB_IRQ_EN_MASK                    0x00000FFFu

/* system time in 1/128 chip; reading LO latches bits 39:32 into HI */
#define CUWB_SYSTIME_LO_OFFSET              0x018u
#define CUWB_SYSTIME_LO_RESET               0x00000000u
#define CUWB_SYSTIME_HI_OFFSET              0x01Cu
#define CUWB_SYSTIME_HI_RESET               0x00000000u
#define CUWB_SYSTIME_HI_MASK                0x000000FFu

/* saturating counters, any write clears */
#define CUWB_CNT_FALSE_DET_OFFSET           0x020u
#define CUWB_CNT_FALSE_DET_RESET            0x00000000u
#define CUWB_CNT_FALSE_DET_MASK             0x0000FFFFu
#define CUWB_CNT_SFD_TO_OFFSET              0x024u
#define CUWB_CNT_SFD_TO_RESET               0x00000000u
#define CUWB_CNT_SFD_TO_MASK                0x0000FFFFu
#define CUWB_CNT_PRE_LOSS_OFFSET            0x028u
#define CUWB_CNT_PRE_LOSS_RESET             0x00000000u
#define CUWB_CNT_PRE_LOSS_MASK              0x0000FFFFu

/* preamble */
#define CUWB_PRE_CFG_OFFSET                 0x040u
#define CUWB_PRE_CFG_RESET                  0x0000047Fu
#define CUWB_PRE_CFG_CODE_LEN_SHIFT         0u
#define CUWB_PRE_CFG_CODE_LEN_MASK          0x0000007Fu
#define CUWB_PRE_CFG_SPREAD_SHIFT           8u
#define CUWB_PRE_CFG_SPREAD_MASK            0x00001F00u

/* acquisition */
#define CUWB_ACQ_CFG_OFFSET                 0x044u
#define CUWB_ACQ_CFG_RESET                  0x00800280u
#define CUWB_ACQ_CFG_DET_FACTOR_SHIFT       0u
#define CUWB_ACQ_CFG_DET_FACTOR_MASK        0x000000FFu
#define CUWB_ACQ_CFG_LAG_TOL_SHIFT          8u
#define CUWB_ACQ_CFG_LAG_TOL_MASK           0x00000F00u
#define CUWB_ACQ_CFG_BIN_COUNT_SHIFT        12u
#define CUWB_ACQ_CFG_BIN_COUNT_MASK         0x0000F000u
#define CUWB_ACQ_CFG_CONF_FACTOR_SHIFT      16u
#define CUWB_ACQ_CFG_CONF_FACTOR_MASK       0x00FF0000u

#define CUWB_NCO_START_OFFSET               0x048u
#define CUWB_NCO_START_RESET                0x00000000u
#define CUWB_NCO_START_MASK                 0x00FFFFFFu
#define CUWB_BIN_STEP_OFFSET                0x04Cu
#define CUWB_BIN_STEP_RESET                 0x00000000u
#define CUWB_BIN_STEP_MASK                  0x00FFFFFFu

/* sfd */
#define CUWB_SFD_CFG_OFFSET                 0x050u
#define CUWB_SFD_CFG_RESET                  0x01008008u
#define CUWB_SFD_CFG_SFD_LEN_SHIFT          0u
#define CUWB_SFD_CFG_SFD_LEN_MASK           0x0000007Fu
#define CUWB_SFD_CFG_SFD_THR_SHIFT          8u
#define CUWB_SFD_CFG_SFD_THR_MASK           0x0000FF00u
#define CUWB_SFD_CFG_SFD_TIMEOUT_SHIFT      16u
#define CUWB_SFD_CFG_SFD_TIMEOUT_MASK       0x0FFF0000u

/* preamble loss and reference of the sfd search */
#define CUWB_SFD_LOSS_OFFSET                0x074u
#define CUWB_SFD_LOSS_RESET                 0x00020860u
#define CUWB_SFD_LOSS_LOSS_FRAC_SHIFT       0u
#define CUWB_SFD_LOSS_LOSS_FRAC_MASK        0x000000FFu
#define CUWB_SFD_LOSS_LOSS_COUNT_SHIFT      8u
#define CUWB_SFD_LOSS_LOSS_COUNT_MASK       0x0000FF00u
#define CUWB_SFD_LOSS_REF_SHIFT_SHIFT       16u
#define CUWB_SFD_LOSS_REF_SHIFT_MASK        0x00030000u

/* sts */
#define CUWB_STS_CFG_OFFSET                 0x054u
#define CUWB_STS_CFG_RESET                  0x20001000u
#define CUWB_STS_CFG_SEG_COUNT_M1_SHIFT     0u
#define CUWB_STS_CFG_SEG_COUNT_M1_MASK      0x00000003u
#define CUWB_STS_CFG_SEG_LEN_SHIFT          8u
#define CUWB_STS_CFG_SEG_LEN_MASK           0x0001FF00u
#define CUWB_STS_CFG_WIN_PRE_SHIFT          24u
#define CUWB_STS_CFG_WIN_PRE_MASK           0xFF000000u

#define CUWB_STS_GAP_OFFSET                 0x058u
#define CUWB_STS_GAP_RESET                  0x00000000u
#define CUWB_STS_GAP_MASK                   0x000FFFFFu
#define CUWB_STS_OFFSET_OFFSET              0x05Cu
#define CUWB_STS_OFFSET_RESET               0x00000000u
#define CUWB_STS_OFFSET_MASK                0x000FFFFFu

/* front end */
#define CUWB_FE_CFG_OFFSET                  0x060u
#define CUWB_FE_CFG_RESET                   0x2000040Au
#define CUWB_FE_CFG_DC_SHIFT_SHIFT          0u
#define CUWB_FE_CFG_DC_SHIFT_MASK           0x0000000Fu
#define CUWB_FE_CFG_BLANK_HOLD_SHIFT        8u
#define CUWB_FE_CFG_BLANK_HOLD_MASK         0x0000FF00u
#define CUWB_FE_CFG_DRIFT_RATIO_SHIFT       16u
#define CUWB_FE_CFG_DRIFT_RATIO_MASK        0xFFFF0000u

/* first path */
#define CUWB_FP_CFG_OFFSET                  0x064u
#define CUWB_FP_CFG_RESET                   0x012004B0u
#define CUWB_FP_CFG_NOISE_FACTOR_SHIFT      0u
#define CUWB_FP_CFG_NOISE_FACTOR_MASK       0x000000FFu
#define CUWB_FP_CFG_PEAK_FRAC_SHIFT         8u
#define CUWB_FP_CFG_PEAK_FRAC_MASK          0x0000FF00u
#define CUWB_FP_CFG_QUANTILE_SHIFT          16u
#define CUWB_FP_CFG_QUANTILE_MASK           0x003F0000u
#define CUWB_FP_CFG_RUN_LEN_SHIFT           24u
#define CUWB_FP_CFG_RUN_LEN_MASK            0x07000000u

#define CUWB_FP_CONS_OFFSET                 0x068u
#define CUWB_FP_CONS_RESET                  0x80804008u
#define CUWB_FP_CONS_CONS_TAPS_SHIFT        0u
#define CUWB_FP_CONS_CONS_TAPS_MASK         0x000000FFu
#define CUWB_FP_CONS_CONS_POW_SHIFT         8u
#define CUWB_FP_CONS_CONS_POW_MASK          0x0000FF00u
#define CUWB_FP_CONS_REL_FRAC_SHIFT         16u
#define CUWB_FP_CONS_REL_FRAC_MASK          0x00FF0000u
#define CUWB_FP_CONS_CONS_PRE_SHIFT         24u
#define CUWB_FP_CONS_CONS_PRE_MASK          0xFF000000u

/* receive window in units of 256 chips, 0 for none */
#define CUWB_RX_TIMEOUT_OFFSET              0x06Cu
#define CUWB_RX_TIMEOUT_RESET               0x00000000u
#define CUWB_RX_TIMEOUT_MASK                0x00FFFFFFu

/* interferer notch */
#define CUWB_NBI_CFG_OFFSET                 0x070u
#define CUWB_NBI_CFG_RESET                  0x00016001u
#define CUWB_NBI_CFG_NBI_EN_SHIFT           0u
#define CUWB_NBI_CFG_NBI_EN_MASK            0x00000001u
#define CUWB_NBI_CFG_NBI_THR_SHIFT          8u
#define CUWB_NBI_CFG_NBI_THR_MASK           0x0000FF00u
#define CUWB_NBI_CFG_NBI_MU_SHIFT           16u
#define CUWB_NBI_CFG_NBI_MU_MASK            0x00070000u

/* pulse curvature at the window edges */
#define CUWB_FP_EDGE_OFFSET                 0x078u
#define CUWB_FP_EDGE_RESET                  0x000000DFu
#define CUWB_FP_EDGE_EDGE_CURV_SHIFT        0u
#define CUWB_FP_EDGE_EDGE_CURV_MASK         0x000003FFu

/* ternary tables, element 16*w + j at bits 2j+1:2j of word w */
#define CUWB_PRE_CODE0_OFFSET               0x080u
#define CUWB_PRE_CODE1_OFFSET               0x084u
#define CUWB_PRE_CODE2_OFFSET               0x088u
#define CUWB_PRE_CODE3_OFFSET               0x08Cu
#define CUWB_PRE_CODE4_OFFSET               0x090u
#define CUWB_PRE_CODE5_OFFSET               0x094u
#define CUWB_PRE_CODE6_OFFSET               0x098u
#define CUWB_PRE_CODE7_OFFSET               0x09Cu
#define CUWB_PRE_CODE_OFFSET(w)             (0x080u + 4u * (w))
#define CUWB_PRE_CODE_WORDS                 8u
#define CUWB_PRE_CODE_RESET                 0x00000000u

#define CUWB_SFD_PAT0_OFFSET                0x0A0u
#define CUWB_SFD_PAT1_OFFSET                0x0A4u
#define CUWB_SFD_PAT2_OFFSET                0x0A8u
#define CUWB_SFD_PAT3_OFFSET                0x0ACu
#define CUWB_SFD_PAT_OFFSET(w)              (0x0A0u + 4u * (w))
#define CUWB_SFD_PAT_WORDS                  4u
#define CUWB_SFD_PAT_RESET                  0x00000000u

#define CUWB_TERN_ELEMS_PER_WORD            16u
#define CUWB_TERN_ZERO                      0x0u
#define CUWB_TERN_PLUS                      0x1u
#define CUWB_TERN_MINUS                     0x3u

/* results, zero until STATUS.RESULT_VALID */
#define CUWB_RES_FLAGS_OFFSET               0x100u
#define CUWB_RES_FLAGS_RESET                0x00000000u
#define CUWB_RES_FLAGS_VALID_SHIFT          0u
#define CUWB_RES_FLAGS_VALID_MASK           0x00000001u
#define CUWB_RES_FLAGS_NO_FP_SHIFT          1u
#define CUWB_RES_FLAGS_NO_FP_MASK           0x00000002u
#define CUWB_RES_FLAGS_INCONSISTENT_SHIFT   2u
#define CUWB_RES_FLAGS_INCONSISTENT_MASK    0x00000004u
#define CUWB_RES_FLAGS_NONCOH_SHIFT         3u
#define CUWB_RES_FLAGS_NONCOH_MASK          0x00000008u
#define CUWB_RES_FLAGS_GAIN_CHANGED_SHIFT   4u
#define CUWB_RES_FLAGS_GAIN_CHANGED_MASK    0x00000010u
#define CUWB_RES_FLAGS_PRE_NONE_SHIFT       5u
#define CUWB_RES_FLAGS_PRE_NONE_MASK        0x00000020u
#define CUWB_RES_FLAGS_RELIABLE_SHIFT       8u
#define CUWB_RES_FLAGS_RELIABLE_MASK        0x00000F00u

#define CUWB_RES_TS_LO_OFFSET               0x104u
#define CUWB_RES_TS_LO_RESET                0x00000000u
#define CUWB_RES_TS_HI_OFFSET               0x108u
#define CUWB_RES_TS_HI_RESET                0x00000000u
#define CUWB_RES_TS_HI_MASK                 0x000000FFu

#define CUWB_RES_FP_OFFSET                  0x10Cu
#define CUWB_RES_FP_RESET                   0x00000000u
#define CUWB_RES_FP_FP_TAP_SHIFT            0u
#define CUWB_RES_FP_FP_TAP_MASK             0x000000FFu
#define CUWB_RES_FP_FP_FRAC_SHIFT           8u
#define CUWB_RES_FP_FP_FRAC_MASK            0x00003F00u
#define CUWB_RES_FP_PRE_FP_SHIFT            16u
#define CUWB_RES_FP_PRE_FP_MASK             0x03FF0000u

#define CUWB_RES_POW_OFFSET                 0x110u
#define CUWB_RES_POW_RESET                  0x00000000u
#define CUWB_RES_POW_FP_POW_SHIFT           0u
#define CUWB_RES_POW_FP_POW_MASK            0x0000FFFFu
#define CUWB_RES_POW_PEAK_POW_SHIFT         16u
#define CUWB_RES_POW_PEAK_POW_MASK          0xFFFF0000u

#define CUWB_RES_NOISE_OFFSET               0x114u
#define CUWB_RES_NOISE_RESET                0x00000000u
#define CUWB_RES_NOISE_NOISE_SHIFT          0u
#define CUWB_RES_NOISE_NOISE_MASK           0x0000FFFFu
#define CUWB_RES_NOISE_QUALITY_SHIFT        16u
#define CUWB_RES_NOISE_QUALITY_MASK         0xFFFF0000u

#define CUWB_RES_FREQ_OFFSET                0x118u
#define CUWB_RES_FREQ_RESET                 0x00000000u
#define CUWB_RES_FREQ_MASK                  0x00FFFFFFu

#define CUWB_RES_GAIN_OFFSET                0x11Cu
#define CUWB_RES_GAIN_RESET                 0x00000000u
#define CUWB_RES_GAIN_GAIN_SHIFT            0u
#define CUWB_RES_GAIN_GAIN_MASK             0x0000003Fu
#define CUWB_RES_GAIN_SLIP_SHIFT            8u
#define CUWB_RES_GAIN_SLIP_MASK             0x0000FF00u

#define CUWB_RES_PHASE0_OFFSET              0x120u
#define CUWB_RES_PHASE1_OFFSET              0x124u
#define CUWB_RES_PHASE2_OFFSET              0x128u
#define CUWB_RES_PHASE3_OFFSET              0x12Cu
#define CUWB_RES_PHASE_OFFSET(s)            (0x120u + 4u * (s))
#define CUWB_RES_PHASE_RESET                0x00000000u
#define CUWB_RES_PHASE_MASK                 0x0000FFFFu

#define CUWB_RES_BLANK0_OFFSET              0x130u
#define CUWB_RES_BLANK1_OFFSET              0x134u
#define CUWB_RES_BLANK2_OFFSET              0x138u
#define CUWB_RES_BLANK3_OFFSET              0x13Cu
#define CUWB_RES_BLANK_OFFSET(s)            (0x130u + 4u * (s))
#define CUWB_RES_BLANK_RESET                0x00000000u
#define CUWB_RES_BLANK_MASK                 0x0003FFFFu

#define CUWB_RES_NBI_OFFSET                 0x140u
#define CUWB_RES_NBI_RESET                  0x00000000u
#define CUWB_RES_NBI_NBI_FREQ_SHIFT         0u
#define CUWB_RES_NBI_NBI_FREQ_MASK          0x00FFFFFFu
#define CUWB_RES_NBI_NBI_STATE_SHIFT        24u
#define CUWB_RES_NBI_NBI_STATE_MASK         0x03000000u

#define CUWB_NBI_STATE_OFF                  0u
#define CUWB_NBI_STATE_SEARCHING            1u
#define CUWB_NBI_STATE_NOTCHING             2u
#define CUWB_NBI_STATE_TRACKING             3u

/* cir readout, only while STATUS.BUSY is clear */
#define CUWB_CIR_SEL_OFFSET                 0x200u
#define CUWB_CIR_SEL_RESET                  0x00000000u
#define CUWB_CIR_SEL_MEM_SHIFT              0u
#define CUWB_CIR_SEL_MEM_MASK               0x00000001u
#define CUWB_CIR_SEL_PAGE_SHIFT             2u
#define CUWB_CIR_SEL_PAGE_MASK              0x0000000Cu
#define CUWB_CIR_SEL_FIELD_SHIFT            4u
#define CUWB_CIR_SEL_FIELD_MASK             0x00000030u

#define CUWB_CIR_MEM_PRE                    0u
#define CUWB_CIR_MEM_STS                    1u
#define CUWB_CIR_FIELD_RE                   0u
#define CUWB_CIR_FIELD_IM                   1u
#define CUWB_CIR_FIELD_NONCOH_LO            2u
#define CUWB_CIR_FIELD_NONCOH_HI            3u

#define CUWB_CIR_WIN_OFFSET                 0x800u
#define CUWB_CIR_WIN_WORDS                  256u
#define CUWB_CIR_WIN_WORD_OFFSET(n)         (0x800u + 4u * (n))

#endif
