/* ========================================================================== */
/* hz_ddr5_mc_regs.h : Hazelton-DMC APB register map                          */
/* ========================================================================== */

#ifndef HZ_DDR5_MC_REGS_H
#define HZ_DDR5_MC_REGS_H

/* ========================================================================== */
/* Register offsets                                                           */
/* ========================================================================== */
#define HZ_REG_CTRL                    0x000u
#define HZ_REG_APPLY                   0x004u
#define HZ_REG_MODE                    0x008u
#define HZ_REG_STATUS                  0x00Cu
#define HZ_REG_SCHED                   0x010u
#define HZ_REG_RDIDLE                  0x014u
#define HZ_REG_ABO                     0x018u
#define HZ_REG_REF                     0x01Cu
#define HZ_REG_PRD_PERIOD              0x020u
#define HZ_REG_PRD_CFG                 0x024u
#define HZ_REG_PRD_ROT                 0x028u
#define HZ_REG_ID                      0x03Cu

#define HZ_ID_VALUE                    0x485A0100u

/* ========================================================================== */
/* Global register fields (masks are in place)                                */
/* ========================================================================== */
#define HZ_CTRL_ENABLE_SHIFT           0u
#define HZ_CTRL_ENABLE_MASK            0x00000001u
#define HZ_CTRL_REF_EN_SHIFT           1u
#define HZ_CTRL_REF_EN_MASK            0x00000002u
#define HZ_CTRL_RESET                  0x00000000u

#define HZ_APPLY_APPLY_SHIFT           0u
#define HZ_APPLY_APPLY_MASK            0x00000001u
#define HZ_APPLY_RESET                 0x00000000u

#define HZ_MODE_PERIODIC_SHIFT         0u
#define HZ_MODE_PERIODIC_MASK          0x00000001u
#define HZ_MODE_RESET                  0x00000000u

#define HZ_STATUS_ALERT_PERIODIC_SHIFT 0u
#define HZ_STATUS_ALERT_PERIODIC_MASK  0x00000001u
#define HZ_STATUS_PRD_LATE_SHIFT       1u
#define HZ_STATUS_PRD_LATE_MASK        0x00000002u
#define HZ_STATUS_RD_UNEXPECTED_SHIFT  2u
#define HZ_STATUS_RD_UNEXPECTED_MASK   0x00000004u
#define HZ_STATUS_QUOTA_OVER_SHIFT     3u
#define HZ_STATUS_QUOTA_OVER_MASK      0x00000008u
#define HZ_STATUS_EPISODE_SHIFT        8u
#define HZ_STATUS_EPISODE_MASK         0x00000100u
#define HZ_STATUS_WRITE_MODE_SHIFT     9u
#define HZ_STATUS_WRITE_MODE_MASK      0x00000200u
#define HZ_STATUS_PERIODIC_LIVE_SHIFT  10u
#define HZ_STATUS_PERIODIC_LIVE_MASK   0x00000400u
#define HZ_STATUS_APPLY_PENDING_SHIFT  11u
#define HZ_STATUS_APPLY_PENDING_MASK   0x00000800u
#define HZ_STATUS_W1C_MASK             0x0000000Fu
#define HZ_STATUS_RESET                0x00000000u

#define HZ_SCHED_WQ_HIGH_SHIFT         0u
#define HZ_SCHED_WQ_HIGH_MASK          0x0000003Fu
#define HZ_SCHED_WQ_LOW_SHIFT          8u
#define HZ_SCHED_WQ_LOW_MASK           0x00003F00u
#define HZ_SCHED_WR_FULL_MARGIN_SHIFT  16u
#define HZ_SCHED_WR_FULL_MARGIN_MASK   0x003F0000u
#define HZ_SCHED_RESET                 0x00040818u

#define HZ_RDIDLE_CYCLES_SHIFT         0u
#define HZ_RDIDLE_CYCLES_MASK          0x0000FFFFu
#define HZ_RDIDLE_RESET                0x00000040u

#define HZ_ABO_STOP_BOUND_SHIFT        0u
#define HZ_ABO_STOP_BOUND_MASK         0x0000003Fu
#define HZ_ABO_RFM_COUNT_SHIFT         8u
#define HZ_ABO_RFM_COUNT_MASK          0x00000300u
#define HZ_ABO_SETTLE_SHIFT            16u
#define HZ_ABO_SETTLE_MASK             0x00FF0000u
#define HZ_ABO_RESET                   0x00080010u

/* RFM_COUNT encodings. The reserved value 3 is stored and read back as 2. */
#define HZ_ABO_RFM_COUNT_1             0u
#define HZ_ABO_RFM_COUNT_2             1u
#define HZ_ABO_RFM_COUNT_4             2u

#define HZ_REF_SAME_BANK_SHIFT         0u
#define HZ_REF_SAME_BANK_MASK          0x00000001u
#define HZ_REF_POSTPONE_SHIFT          4u
#define HZ_REF_POSTPONE_MASK           0x00000070u
#define HZ_REF_PULLIN_SHIFT            8u
#define HZ_REF_PULLIN_MASK             0x00000700u
#define HZ_REF_RESET                   0x00000440u

#define HZ_PRD_PERIOD_CYCLES_SHIFT     0u
#define HZ_PRD_PERIOD_CYCLES_MASK      0x0000FFFFu
#define HZ_PRD_PERIOD_RESET            0x000002AAu

#define HZ_PRD_CFG_QUIET_SHIFT         0u
#define HZ_PRD_CFG_QUIET_MASK          0x000000FFu
#define HZ_PRD_CFG_ACT_CAP_SHIFT       8u
#define HZ_PRD_CFG_ACT_CAP_MASK        0x0000FF00u
#define HZ_PRD_CFG_RESET               0x00000520u

/* Shadow register. 0 is stored as 1 and values above 8 as 8. */
#define HZ_PRD_ROT_ROT_LEN_SHIFT       0u
#define HZ_PRD_ROT_ROT_LEN_MASK        0x0000000Fu
#define HZ_PRD_ROT_ROT_LEN_MAX         8u
#define HZ_PRD_ROT_RESET               0x00000004u

/* ========================================================================== */
/* Timing registers, one field each at bit 0                                  */
/* ========================================================================== */
#define HZ_REG_TIMING_BASE             0x040u
#define HZ_TIMING_STRIDE               0x004u
#define HZ_NUM_TIMING_REGS             29u
#define HZ_REG_TIMING(i)               (HZ_REG_TIMING_BASE + HZ_TIMING_STRIDE * (i))

#define HZ_TIMING_NCK_MASK             0x000007FFu
#define HZ_TIMING_T_REFI_MASK          0x0000FFFFu
#define HZ_TIMING_LATENCY_MASK         0x0000000Fu

/* Register index, then reset value */
#define HZ_TIMING_T_RCD                0u
#define HZ_TIMING_T_RP                 1u
#define HZ_TIMING_T_RAS                2u
#define HZ_TIMING_T_RC                 3u
#define HZ_TIMING_T_CL                 4u
#define HZ_TIMING_T_CWL                5u
#define HZ_TIMING_T_RRD_S              6u
#define HZ_TIMING_T_RRD_L              7u
#define HZ_TIMING_T_FAW                8u
#define HZ_TIMING_T_CCD_S              9u
#define HZ_TIMING_T_CCD_L              10u
#define HZ_TIMING_T_CCD_L_WR           11u
#define HZ_TIMING_T_WR                 12u
#define HZ_TIMING_T_RTP                13u
#define HZ_TIMING_T_RTW                14u
#define HZ_TIMING_T_WTR_S              15u
#define HZ_TIMING_T_WTR_L              16u
#define HZ_TIMING_T_RTRS               17u
#define HZ_TIMING_T_RDRD_DR            18u
#define HZ_TIMING_T_WRWR_DR            19u
#define HZ_TIMING_T_RDWR_DR            20u
#define HZ_TIMING_T_WRRD_DR            21u
#define HZ_TIMING_T_RFC1               22u
#define HZ_TIMING_T_RFCSB              23u
#define HZ_TIMING_T_RREFD              24u
#define HZ_TIMING_T_RFM                25u
#define HZ_TIMING_T_REFI               26u
#define HZ_TIMING_T_WRDATA             27u
#define HZ_TIMING_T_RDDATA_EN          28u

#define HZ_TIMING_T_RCD_RESET          45u
#define HZ_TIMING_T_RP_RESET           45u
#define HZ_TIMING_T_RAS_RESET          90u
#define HZ_TIMING_T_RC_RESET           135u
#define HZ_TIMING_T_CL_RESET           46u
#define HZ_TIMING_T_CWL_RESET          44u
#define HZ_TIMING_T_RRD_S_RESET        8u
#define HZ_TIMING_T_RRD_L_RESET        14u
#define HZ_TIMING_T_FAW_RESET          38u
#define HZ_TIMING_T_CCD_S_RESET        8u
#define HZ_TIMING_T_CCD_L_RESET        14u
#define HZ_TIMING_T_CCD_L_WR_RESET     56u
#define HZ_TIMING_T_WR_RESET           84u
#define HZ_TIMING_T_RTP_RESET          21u
#define HZ_TIMING_T_RTW_RESET          14u
#define HZ_TIMING_T_WTR_S_RESET        7u
#define HZ_TIMING_T_WTR_L_RESET        28u
#define HZ_TIMING_T_RTRS_RESET         2u
#define HZ_TIMING_T_RDRD_DR_RESET      10u
#define HZ_TIMING_T_WRWR_DR_RESET      10u
#define HZ_TIMING_T_RDWR_DR_RESET      12u
#define HZ_TIMING_T_WRRD_DR_RESET      8u
#define HZ_TIMING_T_RFC1_RESET         826u
#define HZ_TIMING_T_RFCSB_RESET        364u
#define HZ_TIMING_T_RREFD_RESET        22u
#define HZ_TIMING_T_RFM_RESET          980u
#define HZ_TIMING_T_REFI_RESET         1365u
#define HZ_TIMING_T_WRDATA_RESET       5u
#define HZ_TIMING_T_RDDATA_EN_RESET    5u

/* Supported DFI latencies, controller cycles */
#define HZ_TIMING_T_WRDATA_MIN         2u
#define HZ_TIMING_T_RDDATA_EN_MIN      1u

/* ========================================================================== */
/* Per-domain shadow registers                                                */
/* ========================================================================== */
#define HZ_NUM_DOMAINS                 16u
#define HZ_REG_DOM_BASE                0x200u
#define HZ_DOM_STRIDE                  0x020u
#define HZ_DOM_CTRL_OFFSET             0x00u
#define HZ_DOM_CAPS_OFFSET             0x04u
#define HZ_DOM_BUDGET_OFFSET           0x08u
#define HZ_DOM_STARVE_OFFSET           0x0Cu
#define HZ_DOM_PRD_OFFSET              0x10u

#define HZ_REG_DOM_CTRL(d)             (HZ_REG_DOM_BASE + HZ_DOM_STRIDE * (d) + HZ_DOM_CTRL_OFFSET)
#define HZ_REG_DOM_CAPS(d)             (HZ_REG_DOM_BASE + HZ_DOM_STRIDE * (d) + HZ_DOM_CAPS_OFFSET)
#define HZ_REG_DOM_BUDGET(d)           (HZ_REG_DOM_BASE + HZ_DOM_STRIDE * (d) + HZ_DOM_BUDGET_OFFSET)
#define HZ_REG_DOM_STARVE(d)           (HZ_REG_DOM_BASE + HZ_DOM_STRIDE * (d) + HZ_DOM_STARVE_OFFSET)
#define HZ_REG_DOM_PRD(d)              (HZ_REG_DOM_BASE + HZ_DOM_STRIDE * (d) + HZ_DOM_PRD_OFFSET)

#define HZ_DOM_CTRL_ENABLE_SHIFT       0u
#define HZ_DOM_CTRL_ENABLE_MASK        0x00000001u
#define HZ_DOM_CTRL_WEIGHT_SHIFT       8u
#define HZ_DOM_CTRL_WEIGHT_MASK        0x0000FF00u
#define HZ_DOM_CTRL_RESET              0x00000101u

#define HZ_DOM_CAPS_RD_CAP_SHIFT       0u
#define HZ_DOM_CAPS_RD_CAP_MASK        0x0000007Fu
#define HZ_DOM_CAPS_WR_CAP_SHIFT       8u
#define HZ_DOM_CAPS_WR_CAP_MASK        0x00003F00u
#define HZ_DOM_CAPS_RESET              0x00000810u

#define HZ_DOM_BUDGET_BUDGET_SHIFT     0u
#define HZ_DOM_BUDGET_BUDGET_MASK      0x000000FFu
#define HZ_DOM_BUDGET_RESET            0x00000000u

#define HZ_DOM_STARVE_CYCLES_SHIFT     0u
#define HZ_DOM_STARVE_CYCLES_MASK      0x0000FFFFu
#define HZ_DOM_STARVE_RESET            0x00000400u

/* QUOTA 0 is stored as 1. PHASE resets to the domain index modulo 4. */
#define HZ_DOM_PRD_QUOTA_SHIFT         0u
#define HZ_DOM_PRD_QUOTA_MASK          0x000000FFu
#define HZ_DOM_PRD_PHASE_SHIFT         16u
#define HZ_DOM_PRD_PHASE_MASK          0x00070000u
#define HZ_DOM_PRD_RESET(d)            (0x00000001u | ((((d) % 4u)) << HZ_DOM_PRD_PHASE_SHIFT))

/* ========================================================================== */
/* Counters                                                                   */
/* ========================================================================== */
/* Read LO first, which freezes HI for the following HI read of the same      */
/* counter. A write of any value to LO or HI clears the counter.              */
#define HZ_REG_CNT_BASE                0x400u
#define HZ_CNT_STRIDE                  0x040u
#define HZ_CNT_PAIR_STRIDE             0x008u
#define HZ_CNT_LO_OFFSET               0x000u
#define HZ_CNT_HI_OFFSET               0x004u

#define HZ_CNT_ACT                     0u
#define HZ_CNT_ALERT                   1u
#define HZ_CNT_STALL                   2u
#define HZ_CNT_RFM                     3u
#define HZ_CNT_BYTES                   4u
#define HZ_NUM_DOM_CNT                 5u

#define HZ_REG_CNT_LO(d, k)            (HZ_REG_CNT_BASE + HZ_CNT_STRIDE * (d) + HZ_CNT_PAIR_STRIDE * (k) + HZ_CNT_LO_OFFSET)
#define HZ_REG_CNT_HI(d, k)            (HZ_REG_CNT_BASE + HZ_CNT_STRIDE * (d) + HZ_CNT_PAIR_STRIDE * (k) + HZ_CNT_HI_OFFSET)

#define HZ_REG_GCNT_BASE               0x800u
#define HZ_GCNT_PRD_RFM                0u
#define HZ_GCNT_REF                    1u
#define HZ_GCNT_EPISODE                2u
#define HZ_NUM_GLOBAL_CNT              3u

#define HZ_REG_GCNT_LO(k)              (HZ_REG_GCNT_BASE + HZ_CNT_PAIR_STRIDE * (k) + HZ_CNT_LO_OFFSET)
#define HZ_REG_GCNT_HI(k)              (HZ_REG_GCNT_BASE + HZ_CNT_PAIR_STRIDE * (k) + HZ_CNT_HI_OFFSET)

#define HZ_CNT_RESET                   0x00000000u

#endif /* HZ_DDR5_MC_REGS_H */
