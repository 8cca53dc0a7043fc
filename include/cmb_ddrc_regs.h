/* Cumbrae-DDRC register map for software */
#ifndef CMB_DDRC_REGS_H
#define CMB_DDRC_REGS_H

/* Identification */
#define CMB_REG_ID                    0x000u
#define CMB_ID_EDGE_SHIFT             0u
#define CMB_ID_EDGE_MASK              0x00000001u
#define CMB_ID_CHANNELS_SHIFT         1u          /* channels minus one */
#define CMB_ID_CHANNELS_MASK          0x00000006u
#define CMB_ID_PORTS_SHIFT            4u
#define CMB_ID_PORTS_MASK             0x000000F0u
#define CMB_ID_VERSION_SHIFT          8u
#define CMB_ID_VERSION_MASK           0x0000FF00u
#define CMB_ID_CODE_SHIFT             16u
#define CMB_ID_CODE_MASK              0xFFFF0000u
#define CMB_ID_CODE                   0x0DD5u
#define CMB_ID_VERSION                0x01u
#define CMB_ID_RESET_SERVER           0x0DD50140u
#define CMB_ID_RESET_EDGE             0x0DD50121u
#define CMB_ID_RESET_DUAL             0x0DD50182u

/* Control */
#define CMB_REG_CTRL                  0x004u
#define CMB_CTRL_TRAFFIC_EN_SHIFT     0u
#define CMB_CTRL_TRAFFIC_EN_MASK      0x00000001u
#define CMB_CTRL_RESET                0x00000000u

/* Status */
#define CMB_REG_STATUS                0x008u
#define CMB_STATUS_LIST_BUSY_SHIFT    0u
#define CMB_STATUS_LIST_BUSY_MASK     0x00000001u
#define CMB_STATUS_LIST_DONE_SHIFT    1u
#define CMB_STATUS_LIST_DONE_MASK     0x00000002u
#define CMB_STATUS_DRAM_RESET_N_SHIFT 2u
#define CMB_STATUS_DRAM_RESET_N_MASK  0x00000004u
#define CMB_STATUS_TRAFFIC_EN_SHIFT   3u
#define CMB_STATUS_TRAFFIC_EN_MASK    0x00000008u
#define CMB_STATUS_IDLE_SHIFT         4u
#define CMB_STATUS_IDLE_MASK          0x00000010u
#define CMB_STATUS_DRAM_RESET_N1_SHIFT 5u         /* two-channel build */
#define CMB_STATUS_DRAM_RESET_N1_MASK 0x00000020u
#define CMB_STATUS_REF_DEBT0_SHIFT    8u
#define CMB_STATUS_REF_DEBT0_MASK     0x00000F00u
#define CMB_STATUS_REF_DEBT1_SHIFT    12u
#define CMB_STATUS_REF_DEBT1_MASK     0x0000F000u
#define CMB_STATUS_POWER_SHIFT        16u
#define CMB_STATUS_POWER_MASK         0x00030000u
#define CMB_STATUS_SR_PENDING_SHIFT   18u
#define CMB_STATUS_SR_PENDING_MASK    0x00040000u
#define CMB_STATUS_REF_DEBT2_SHIFT    20u         /* two-channel build */
#define CMB_STATUS_REF_DEBT2_MASK     0x00F00000u
#define CMB_STATUS_REF_DEBT3_SHIFT    24u         /* two-channel build */
#define CMB_STATUS_REF_DEBT3_MASK     0x0F000000u

/* STATUS.POWER values */
#define CMB_POWER_ACTIVE              0u
#define CMB_POWER_POWER_DOWN          1u
#define CMB_POWER_SELF_REFRESH        2u
#define CMB_POWER_EXITING             3u

/* Command list control */
#define CMB_REG_LIST_CTRL             0x00Cu
#define CMB_LIST_CTRL_START_SHIFT     0u
#define CMB_LIST_CTRL_START_MASK      0x00000001u
#define CMB_LIST_CTRL_RESET           0x00000000u

/* DRAM timings in tCK, one register each, from bit 0 */
#define CMB_REG_TIM_BASE              0x040u
#define CMB_REG_TIM(i)                (CMB_REG_TIM_BASE + 4u * (unsigned)(i))
#define CMB_TIM_COUNT                 20u
#define CMB_TIM_VALUE_SHIFT           0u

#define CMB_TIM_RCD                   0u
#define CMB_TIM_RP                    1u
#define CMB_TIM_RAS                   2u
#define CMB_TIM_RC                    3u
#define CMB_TIM_RRD_S                 4u
#define CMB_TIM_RRD_L                 5u
#define CMB_TIM_CCD_S                 6u
#define CMB_TIM_CCD_L                 7u
#define CMB_TIM_WTR_S                 8u
#define CMB_TIM_WTR_L                 9u
#define CMB_TIM_FAW                   10u
#define CMB_TIM_RTP                   11u
#define CMB_TIM_WR                    12u
#define CMB_TIM_RFC_AB                13u
#define CMB_TIM_RFC_SB                14u
#define CMB_TIM_RTW                   15u
#define CMB_TIM_CWL                   16u
#define CMB_TIM_XS                    17u
#define CMB_TIM_XP                    18u
#define CMB_TIM_REFSBRD               19u

#define CMB_REG_TIM_RCD               CMB_REG_TIM(CMB_TIM_RCD)
#define CMB_REG_TIM_RP                CMB_REG_TIM(CMB_TIM_RP)
#define CMB_REG_TIM_RAS               CMB_REG_TIM(CMB_TIM_RAS)
#define CMB_REG_TIM_RC                CMB_REG_TIM(CMB_TIM_RC)
#define CMB_REG_TIM_RRD_S             CMB_REG_TIM(CMB_TIM_RRD_S)
#define CMB_REG_TIM_RRD_L             CMB_REG_TIM(CMB_TIM_RRD_L)
#define CMB_REG_TIM_CCD_S             CMB_REG_TIM(CMB_TIM_CCD_S)
#define CMB_REG_TIM_CCD_L             CMB_REG_TIM(CMB_TIM_CCD_L)
#define CMB_REG_TIM_WTR_S             CMB_REG_TIM(CMB_TIM_WTR_S)
#define CMB_REG_TIM_WTR_L             CMB_REG_TIM(CMB_TIM_WTR_L)
#define CMB_REG_TIM_FAW               CMB_REG_TIM(CMB_TIM_FAW)
#define CMB_REG_TIM_RTP               CMB_REG_TIM(CMB_TIM_RTP)
#define CMB_REG_TIM_WR                CMB_REG_TIM(CMB_TIM_WR)
#define CMB_REG_TIM_RFC_AB            CMB_REG_TIM(CMB_TIM_RFC_AB)
#define CMB_REG_TIM_RFC_SB            CMB_REG_TIM(CMB_TIM_RFC_SB)
#define CMB_REG_TIM_RTW               CMB_REG_TIM(CMB_TIM_RTW)
#define CMB_REG_TIM_CWL               CMB_REG_TIM(CMB_TIM_CWL)
#define CMB_REG_TIM_XS                CMB_REG_TIM(CMB_TIM_XS)
#define CMB_REG_TIM_XP                CMB_REG_TIM(CMB_TIM_XP)
#define CMB_REG_TIM_REFSBRD           CMB_REG_TIM(CMB_TIM_REFSBRD)

/* Value mask of each timing register */
#define CMB_TIM_RCD_MASK              0x0000003Fu
#define CMB_TIM_RP_MASK               0x0000003Fu
#define CMB_TIM_RAS_MASK              0x0000007Fu
#define CMB_TIM_RC_MASK               0x000000FFu
#define CMB_TIM_RRD_S_MASK            0x0000001Fu
#define CMB_TIM_RRD_L_MASK            0x0000001Fu
#define CMB_TIM_CCD_S_MASK            0x0000001Fu
#define CMB_TIM_CCD_L_MASK            0x0000003Fu
#define CMB_TIM_WTR_S_MASK            0x0000001Fu
#define CMB_TIM_WTR_L_MASK            0x0000003Fu
#define CMB_TIM_FAW_MASK              0x0000007Fu
#define CMB_TIM_RTP_MASK              0x0000001Fu
#define CMB_TIM_WR_MASK               0x0000007Fu
#define CMB_TIM_RFC_AB_MASK           0x000007FFu
#define CMB_TIM_RFC_SB_MASK           0x000003FFu
#define CMB_TIM_RTW_MASK              0x0000003Fu
#define CMB_TIM_CWL_MASK              0x0000007Fu
#define CMB_TIM_XS_MASK               0x000007FFu
#define CMB_TIM_XP_MASK               0x0000003Fu
#define CMB_TIM_REFSBRD_MASK          0x000000FFu

/* Reference timing set (DDR5 16 Gb x4, tCK 0.375 ns) */
#define CMB_TIM_RCD_RESET             43u
#define CMB_TIM_RP_RESET              43u
#define CMB_TIM_RAS_RESET             86u
#define CMB_TIM_RC_RESET              128u
#define CMB_TIM_RRD_S_RESET           8u
#define CMB_TIM_RRD_L_RESET           14u
#define CMB_TIM_CCD_S_RESET           8u
#define CMB_TIM_CCD_L_RESET           14u
#define CMB_TIM_WTR_S_RESET           7u
#define CMB_TIM_WTR_L_RESET           27u
#define CMB_TIM_FAW_RESET             36u
#define CMB_TIM_RTP_RESET             20u
#define CMB_TIM_WR_RESET              80u
#define CMB_TIM_RFC_AB_RESET          787u
#define CMB_TIM_RFC_SB_RESET          347u
#define CMB_TIM_RTW_RESET             14u
#define CMB_TIM_CWL_RESET             42u
#define CMB_TIM_XS_RESET              814u
#define CMB_TIM_XP_RESET              20u
#define CMB_TIM_REFSBRD_RESET         80u

/* Command codes, also the list entry op of a DRAM command */
#define CMB_CMD_NOP                   0u
#define CMB_CMD_ACT                   1u
#define CMB_CMD_RD                    2u
#define CMB_CMD_WR                    3u
#define CMB_CMD_PRE                   4u
#define CMB_CMD_PREA                  5u
#define CMB_CMD_PRESB                 6u
#define CMB_CMD_REFAB                 7u
#define CMB_CMD_REFSB                 8u
#define CMB_CMD_RFMAB                 9u
#define CMB_CMD_RFMSB                 10u
#define CMB_CMD_MRW                   11u
#define CMB_CMD_MPC                   12u
#define CMB_CMD_SRE                   13u
#define CMB_CMD_SRX                   14u
#define CMB_CMD_PDE                   15u
#define CMB_CMD_PDX                   16u
#define CMB_CMD_COUNT                 17u

/* Slot occupancy, four bits per command code */
#define CMB_REG_OCC0                  0x0A0u
#define CMB_REG_OCC1                  0x0A4u
#define CMB_REG_OCC2                  0x0A8u
#define CMB_REG_OCC(code)             (CMB_REG_OCC0 + 4u * ((unsigned)(code) / 8u))
#define CMB_OCC_SHIFT(code)           (4u * ((unsigned)(code) % 8u))
#define CMB_OCC_MASK(code)            (0xFu << CMB_OCC_SHIFT(code))
#define CMB_OCC0_RESET                0x11112221u
#define CMB_OCC1_RESET                0x11112111u
#define CMB_OCC2_RESET                0x00000001u

/* PHY data delays in controller cycles */
#define CMB_REG_PHY_DLY               0x0B0u
#define CMB_PHY_DLY_RD_LAT_SHIFT      0u
#define CMB_PHY_DLY_RD_LAT_MASK       0x0000003Fu
#define CMB_PHY_DLY_WR_DLY_SHIFT      8u
#define CMB_PHY_DLY_WR_DLY_MASK       0x00003F00u
#define CMB_PHY_DLY_RESET             0x00000608u

/* Channel 1's delays, two-channel build, same fields as PHY_DLY */
#define CMB_REG_PHY_DLY1              0x0B4u

/* Address map: a 5-bit line address bit select per byte lane, 31 reads zero */
#define CMB_MAP_LANE_SHIFT(lane)      (8u * (unsigned)(lane))
#define CMB_MAP_LANE_MASK(lane)       (0x1Fu << CMB_MAP_LANE_SHIFT(lane))
#define CMB_MAP_SEL_ZERO              31u

#define CMB_REG_MAP_SEL0              0x100u
#define CMB_MAP_SEL0_SC_SHIFT         0u
#define CMB_MAP_SEL0_SC_MASK          0x0000001Fu
#define CMB_MAP_SEL0_BG0_SHIFT        8u
#define CMB_MAP_SEL0_BG0_MASK         0x00001F00u
#define CMB_MAP_SEL0_BG1_SHIFT        16u
#define CMB_MAP_SEL0_BG1_MASK         0x001F0000u
#define CMB_MAP_SEL0_BG2_SHIFT        24u
#define CMB_MAP_SEL0_BG2_MASK         0x1F000000u
#define CMB_MAP_SEL0_RESET_SERVER     0x0A090800u
#define CMB_MAP_SEL0_RESET_EDGE       0x09080700u
#define CMB_MAP_SEL0_RESET_DUAL       0x0B0A0900u

#define CMB_REG_MAP_SEL1              0x104u
#define CMB_MAP_SEL1_BA0_SHIFT        0u
#define CMB_MAP_SEL1_BA0_MASK         0x0000001Fu
#define CMB_MAP_SEL1_BA1_SHIFT        8u
#define CMB_MAP_SEL1_BA1_MASK         0x00001F00u
#define CMB_MAP_SEL1_RESET_SERVER     0x00000C0Bu
#define CMB_MAP_SEL1_RESET_EDGE       0x00000B0Au
#define CMB_MAP_SEL1_RESET_DUAL       0x00000D0Cu

/* Column bits 0..3 in COL0, 4..6 in COL1, lane = bit % 4 */
#define CMB_REG_MAP_COL0              0x108u
#define CMB_REG_MAP_COL1              0x10Cu
#define CMB_REG_MAP_COL(bit)          (CMB_REG_MAP_COL0 + 4u * ((unsigned)(bit) / 4u))
#define CMB_MAP_COL0_RESET            0x04030201u
#define CMB_MAP_COL1_RESET_SERVER     0x00070605u
#define CMB_MAP_COL1_RESET_EDGE       0x001F0605u
#define CMB_MAP_COL0_RESET_DUAL       0x05040302u
#define CMB_MAP_COL1_RESET_DUAL       0x00080706u
#define CMB_MAP_COL0_WRITABLE         0x1F1F1F1Fu
#define CMB_MAP_COL1_WRITABLE         0x001F1F1Fu

/* Row bits 0..16 in ROW0..ROW4, four per word, lane = bit % 4 */
#define CMB_REG_MAP_ROW0              0x110u
#define CMB_REG_MAP_ROW(word)         (CMB_REG_MAP_ROW0 + 4u * (unsigned)(word))
#define CMB_REG_MAP_ROW_FOR_BIT(bit)  CMB_REG_MAP_ROW((unsigned)(bit) / 4u)
#define CMB_MAP_ROW_COUNT             5u
#define CMB_MAP_ROW0_RESET_SERVER     0x100F0E0Du
#define CMB_MAP_ROW1_RESET_SERVER     0x14131211u
#define CMB_MAP_ROW2_RESET_SERVER     0x18171615u
#define CMB_MAP_ROW3_RESET_SERVER     0x1C1B1A19u
#define CMB_MAP_ROW4_RESET_SERVER     0x0000001Fu
#define CMB_MAP_ROW0_RESET_EDGE       0x0F0E0D0Cu
#define CMB_MAP_ROW1_RESET_EDGE       0x13121110u
#define CMB_MAP_ROW2_RESET_EDGE       0x17161514u
#define CMB_MAP_ROW3_RESET_EDGE       0x1B1A1918u
#define CMB_MAP_ROW4_RESET_EDGE       0x0000001Fu
#define CMB_MAP_ROW0_RESET_DUAL       0x11100F0Eu
#define CMB_MAP_ROW1_RESET_DUAL       0x15141312u
#define CMB_MAP_ROW2_RESET_DUAL       0x19181716u
#define CMB_MAP_ROW3_RESET_DUAL       0x1D1C1B1Au
#define CMB_MAP_ROW4_RESET_DUAL       0x0000001Eu
#define CMB_MAP_ROW_WRITABLE          0x1F1F1F1Fu
#define CMB_MAP_ROW4_WRITABLE         0x0000001Fu

/* XOR hashing: row bits folded into each mapped bit */
#define CMB_REG_XOR_SC                0x130u
#define CMB_REG_XOR_BG(i)             (0x134u + 4u * (unsigned)(i))
#define CMB_REG_XOR_BA(i)             (0x140u + 4u * (unsigned)(i))
#define CMB_XOR_ROW_SHIFT             0u
#define CMB_XOR_ROW_MASK              0x0001FFFFu
#define CMB_XOR_RESET                 0x00000000u

/* Channel bit select and hash, two-channel build */
#define CMB_REG_MAP_CH                0x148u
#define CMB_MAP_CH_SHIFT              0u
#define CMB_MAP_CH_MASK               0x0000001Fu
#define CMB_MAP_CH_RESET_DUAL         0x00000001u
#define CMB_REG_XOR_CH                0x14Cu

/* Capacity in lines */
#define CMB_REG_CAPACITY              0x150u
#define CMB_CAPACITY_LINES_SHIFT      0u
#define CMB_CAPACITY_LINES_MASK       0x7FFFFFFFu
#define CMB_CAPACITY_RESET_SERVER     0x20000000u
#define CMB_CAPACITY_RESET_EDGE       0x10000000u
#define CMB_CAPACITY_LINES_MASK_DUAL  0xFFFFFFFFu
#define CMB_CAPACITY_RESET_DUAL       0x80000000u

/* Write batching */
#define CMB_REG_SCHED                 0x160u
#define CMB_SCHED_WQ_HIGH_SHIFT       0u
#define CMB_SCHED_WQ_HIGH_MASK        0x0000003Fu
#define CMB_SCHED_WQ_LOW_SHIFT        8u
#define CMB_SCHED_WQ_LOW_MASK         0x00003F00u
#define CMB_SCHED_STARVE_CAP_SHIFT    16u
#define CMB_SCHED_STARVE_CAP_MASK     0x00FF0000u
#define CMB_SCHED_RESET_SERVER        0x00200818u
#define CMB_SCHED_RESET_EDGE          0x0020040Cu

/* Page policy */
#define CMB_REG_PAGE                  0x164u
#define CMB_PAGE_TIMEOUT_SHIFT        0u
#define CMB_PAGE_TIMEOUT_MASK         0x0000FFFFu
#define CMB_PAGE_HIT_CAP_SHIFT        16u
#define CMB_PAGE_HIT_CAP_MASK         0x00FF0000u
#define CMB_PAGE_CLOSE_SHIFT          24u
#define CMB_PAGE_CLOSE_MASK           0x01000000u
#define CMB_PAGE_RESET                0x00080040u

/* Refresh */
#define CMB_REG_REFRESH               0x170u
#define CMB_REFRESH_EN_SHIFT          0u
#define CMB_REFRESH_EN_MASK           0x00000001u
#define CMB_REFRESH_SAME_BANK_SHIFT   1u
#define CMB_REFRESH_SAME_BANK_MASK    0x00000002u
#define CMB_REFRESH_POSTPONE_SHIFT    4u
#define CMB_REFRESH_POSTPONE_MASK     0x000000F0u
#define CMB_REFRESH_PULLIN_SHIFT      8u
#define CMB_REFRESH_PULLIN_MASK       0x00000F00u
#define CMB_REFRESH_RESET             0x00000220u

#define CMB_REG_REF_INTERVAL          0x174u
#define CMB_REF_INTERVAL_SHIFT        0u
#define CMB_REF_INTERVAL_MASK         0x0000FFFFu
#define CMB_REF_INTERVAL_RESET        1300u

/* Row hammer: activation count thresholds and decrements, 0 turns a threshold off */
#define CMB_REG_ROW_HAMMER0                 0x178u
#define CMB_ROW_HAMMER0_RFM_THRESH_SHIFT    0u
#define CMB_ROW_HAMMER0_RFM_THRESH_MASK     0x000001FFu
#define CMB_ROW_HAMMER0_BLOCK_THRESH_SHIFT  16u
#define CMB_ROW_HAMMER0_BLOCK_THRESH_MASK   0x01FF0000u
#define CMB_ROW_HAMMER0_RFM_SAME_BANK_SHIFT 31u
#define CMB_ROW_HAMMER0_RFM_SAME_BANK_MASK  0x80000000u
#define CMB_ROW_HAMMER0_RESET               0x00000000u
#define CMB_ROW_HAMMER0_EXAMPLE             0x01E00050u

#define CMB_REG_ROW_HAMMER1                 0x17Cu
#define CMB_ROW_HAMMER1_REF_DEC_SHIFT       0u
#define CMB_ROW_HAMMER1_REF_DEC_MASK        0x000001FFu
#define CMB_ROW_HAMMER1_RFM_DEC_SHIFT       16u
#define CMB_ROW_HAMMER1_RFM_DEC_MASK        0x01FF0000u
#define CMB_ROW_HAMMER1_RESET               0x00000000u
#define CMB_ROW_HAMMER1_EXAMPLE             0x00500050u

/* Arbiter aging and bandwidth caps, 0 turns each off */
#define CMB_REG_ARB_AGE                     0x180u
#define CMB_ARB_AGE_LIMIT_SHIFT             0u
#define CMB_ARB_AGE_LIMIT_MASK              0x000003FFu
#define CMB_ARB_AGE_RESET                   0x00000000u

#define CMB_REG_CAP_WINDOW                  0x184u
#define CMB_CAP_WINDOW_SHIFT                0u
#define CMB_CAP_WINDOW_MASK                 0x00000FFFu
#define CMB_CAP_WINDOW_RESET                0x00000000u

#define CMB_REG_CAP_LINES                   0x188u
#define CMB_CAP_LINES_SHIFT(port)           (8u * (unsigned)(port))
#define CMB_CAP_LINES_MASK(port)            (0xFFu << CMB_CAP_LINES_SHIFT(port))
#define CMB_CAP_LINES_RESET                 0x00000000u
#define CMB_CAP_LINES_WRITABLE_SERVER       0xFFFFFFFFu
#define CMB_CAP_LINES_WRITABLE_EDGE         0x0000FFFFu
#define CMB_CAP_LINES_WRITABLE_DUAL         0xFFFFFFFFu

/* Ports 4 to 7, two-channel build */
#define CMB_REG_CAP_LINES1                  0x18Cu
#define CMB_REG_CAP_LINES_FOR_PORT(port)    (CMB_REG_CAP_LINES + 4u * ((unsigned)(port) / 4u))
#define CMB_CAP_LINES1_SHIFT(port)          (8u * ((unsigned)(port) - 4u))
#define CMB_CAP_LINES1_MASK(port)           (0xFFu << CMB_CAP_LINES1_SHIFT(port))
#define CMB_CAP_LINES1_RESET                0x00000000u
#define CMB_CAP_LINES1_WRITABLE_DUAL        0xFFFFFFFFu

/* Patrol scrub */
#define CMB_REG_SCRUB_CTRL                  0x190u
#define CMB_SCRUB_CTRL_EN_SHIFT             0u
#define CMB_SCRUB_CTRL_EN_MASK              0x00000001u
#define CMB_SCRUB_CTRL_INTERVAL_SHIFT       16u
#define CMB_SCRUB_CTRL_INTERVAL_MASK        0xFFFF0000u
#define CMB_SCRUB_CTRL_RESET                0x00000000u

#define CMB_REG_SCRUB_ADDR                  0x194u
#define CMB_SCRUB_ADDR_LINE_SHIFT           0u
#define CMB_SCRUB_ADDR_LINE_MASK            0x3FFFFFFFu
#define CMB_SCRUB_ADDR_LINE_MASK_DUAL       0x7FFFFFFFu
#define CMB_SCRUB_ADDR_RESET                0x00000000u

#define CMB_REG_SCRUB_PASS                  0x198u
#define CMB_SCRUB_PASS_SHIFT                0u
#define CMB_SCRUB_PASS_MASK                 0x0000FFFFu
#define CMB_SCRUB_PASS_RESET                0x00000000u

/* Power idle timers in controller cycles, 0 turns each off */
#define CMB_REG_PD_IDLE                     0x1A0u
#define CMB_PD_IDLE_SHIFT                   0u
#define CMB_PD_IDLE_MASK                    0x0000FFFFu
#define CMB_PD_IDLE_RESET                   0x00000000u

#define CMB_REG_SR_IDLE                     0x1A4u
#define CMB_SR_IDLE_SHIFT                   0u
#define CMB_SR_IDLE_MASK                    0x00FFFFFFu
#define CMB_SR_IDLE_RESET                   0x00000000u

/* Self-refresh commands; a refused write ends with PSLVERR */
#define CMB_REG_POWER_CMD                   0x1A8u
#define CMB_POWER_CMD_SR_ENTER_MASK         0x00000001u
#define CMB_POWER_CMD_SR_EXIT_MASK          0x00000002u
#define CMB_POWER_CMD_RESET                 0x00000000u

/* Least time in power-down (tPD) and self-refresh (tCSSR) in tCK, 0 for none */
#define CMB_REG_POWER_TIM                   0x1B0u
#define CMB_POWER_TIM_PD_SHIFT              0u
#define CMB_POWER_TIM_PD_MASK               0x000000FFu
#define CMB_POWER_TIM_CSSR_SHIFT            16u
#define CMB_POWER_TIM_CSSR_MASK             0x00FF0000u
#define CMB_POWER_TIM_RESET                 0x00000000u

/* Error status, write one to clear */
#define CMB_REG_ERR_STATUS            0x200u
#define CMB_ERR_STATUS_CORR_MASK      0x00000001u
#define CMB_ERR_STATUS_UNCORR_MASK    0x00000002u
#define CMB_ERR_STATUS_POISON_MASK    0x00000004u
#define CMB_ERR_STATUS_PHY_MASK       0x00000008u
#define CMB_ERR_STATUS_RESET          0x00000000u

/* Saturating 16-bit error counters, any write clears */
#define CMB_REG_ERR_COUNT_CORR        0x204u
#define CMB_REG_ERR_COUNT_UNCORR      0x208u
#define CMB_REG_ERR_COUNT_POISON      0x20Cu
#define CMB_REG_ERR_COUNT_PHY         0x210u
#define CMB_ERR_COUNT_RESET           0x00000000u
#define CMB_ERR_COUNT_MASK            0x0000FFFFu
#define CMB_ERR_COUNT_MAX             0x0000FFFFu

/* Error kinds as logged */
#define CMB_ERR_KIND_CORRECTED        0u
#define CMB_ERR_KIND_UNCORRECTABLE    1u
#define CMB_ERR_KIND_POISONED         2u
#define CMB_ERR_KIND_PHY_PROTOCOL     3u

/* First error since the log was cleared, a write to LOG0 clears VALID */
#define CMB_REG_ERR_LOG0              0x214u
#define CMB_ERR_LOG0_COL_SHIFT        0u
#define CMB_ERR_LOG0_COL_MASK         0x0000007Fu
#define CMB_ERR_LOG0_BA_SHIFT         8u
#define CMB_ERR_LOG0_BA_MASK          0x00000300u
#define CMB_ERR_LOG0_BG_SHIFT         10u
#define CMB_ERR_LOG0_BG_MASK          0x00001C00u
#define CMB_ERR_LOG0_DEVICE_SHIFT     16u
#define CMB_ERR_LOG0_DEVICE_MASK      0x000F0000u
#define CMB_ERR_LOG0_SC_SHIFT         24u
#define CMB_ERR_LOG0_SC_MASK          0x01000000u
#define CMB_ERR_LOG0_CH_SHIFT         25u         /* zero with one channel */
#define CMB_ERR_LOG0_CH_MASK          0x02000000u
#define CMB_ERR_LOG0_KIND_SHIFT       28u
#define CMB_ERR_LOG0_KIND_MASK        0x30000000u
#define CMB_ERR_LOG0_OVERFLOW_SHIFT   30u
#define CMB_ERR_LOG0_OVERFLOW_MASK    0x40000000u
#define CMB_ERR_LOG0_VALID_SHIFT      31u
#define CMB_ERR_LOG0_VALID_MASK       0x80000000u
#define CMB_ERR_LOG0_RESET            0x00000000u

#define CMB_REG_ERR_LOG1              0x218u
#define CMB_ERR_LOG1_ROW_SHIFT        0u
#define CMB_ERR_LOG1_ROW_MASK         0x0001FFFFu
#define CMB_ERR_LOG1_RESET            0x00000000u

/* Interrupt sources: status is write one to clear, irq is status & enable */
#define CMB_REG_IRQ_STATUS            0x220u
#define CMB_REG_IRQ_ENABLE            0x224u
#define CMB_IRQ_CORR_MASK             0x00000001u
#define CMB_IRQ_UNCORR_MASK           0x00000002u
#define CMB_IRQ_POISON_MASK           0x00000004u
#define CMB_IRQ_PHY_MASK              0x00000008u
#define CMB_IRQ_REF_DEBT_MASK         0x00000010u
#define CMB_IRQ_LIST_DONE_MASK        0x00000020u
#define CMB_IRQ_ALL_MASK              0x0000003Fu
#define CMB_IRQ_STATUS_RESET          0x00000000u
#define CMB_IRQ_ENABLE_RESET          0x00000000u

#define CMB_REG_CORR_THRESH           0x228u
#define CMB_CORR_THRESH_SHIFT         0u
#define CMB_CORR_THRESH_MASK          0x0000FFFFu
#define CMB_CORR_THRESH_RESET         0x00000000u

/* Command list window: two words per entry */
#define CMB_REG_LIST_BASE             0x800u
#define CMB_LIST_ENTRIES              64u
#define CMB_REG_LIST_WORD0(i)         (CMB_REG_LIST_BASE + 8u * (unsigned)(i))
#define CMB_REG_LIST_WORD1(i)         (CMB_REG_LIST_BASE + 8u * (unsigned)(i) + 4u)

#define CMB_LIST_OP_SHIFT             0u
#define CMB_LIST_OP_MASK              0x0000001Fu
#define CMB_LIST_SC_MASK_SHIFT        5u
#define CMB_LIST_SC_MASK_MASK         0x00000060u
#define CMB_LIST_AP_SHIFT             7u
#define CMB_LIST_AP_MASK              0x00000080u
#define CMB_LIST_BG_SHIFT             8u
#define CMB_LIST_BG_MASK              0x00000700u
#define CMB_LIST_BA_SHIFT             11u
#define CMB_LIST_BA_MASK              0x00001800u
#define CMB_LIST_RANK_SHIFT           13u
#define CMB_LIST_RANK_MASK            0x00002000u
#define CMB_LIST_SC_MASK_HIGH_SHIFT   14u         /* subchannels 2 and 3, two-channel build */
#define CMB_LIST_SC_MASK_HIGH_MASK    0x0000C000u
#define CMB_LIST_WAIT_SHIFT           16u
#define CMB_LIST_WAIT_MASK            0xFFFF0000u
#define CMB_LIST_ADDR_SHIFT           0u
#define CMB_LIST_ADDR_MASK            0x0001FFFFu

/* List operations beyond the DRAM command codes */
#define CMB_LIST_OP_NOP               0u
#define CMB_LIST_OP_DRAM_RESET_LOW    24u
#define CMB_LIST_OP_DRAM_RESET_HIGH   25u
#define CMB_LIST_OP_TRAFFIC_ON        26u
#define CMB_LIST_OP_END               31u

/* Word 0 of a list entry. sc_mask has one bit per subchannel (3 to 0) */
#define CMB_LIST_WORD0(op, sc_mask, ap, bg, ba, rank, wait)                          \
  ((((unsigned)(op) << CMB_LIST_OP_SHIFT) & CMB_LIST_OP_MASK) |                     \
   (((unsigned)(sc_mask) << CMB_LIST_SC_MASK_SHIFT) & CMB_LIST_SC_MASK_MASK) |      \
   (((unsigned)(ap) << CMB_LIST_AP_SHIFT) & CMB_LIST_AP_MASK) |                     \
   (((unsigned)(bg) << CMB_LIST_BG_SHIFT) & CMB_LIST_BG_MASK) |                     \
   (((unsigned)(ba) << CMB_LIST_BA_SHIFT) & CMB_LIST_BA_MASK) |                     \
   (((unsigned)(rank) << CMB_LIST_RANK_SHIFT) & CMB_LIST_RANK_MASK) |               \
   ((((unsigned)(sc_mask) >> 2) << CMB_LIST_SC_MASK_HIGH_SHIFT) &                    \
    CMB_LIST_SC_MASK_HIGH_MASK) |                                                    \
   (((unsigned)(wait) << CMB_LIST_WAIT_SHIFT) & CMB_LIST_WAIT_MASK))

#endif /* CMB_DDRC_REGS_H */
