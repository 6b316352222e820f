/* =============================================================================
 * jcs_regs.h : Jocassee-OFDM register offsets, fields and masks
 * ============================================================================= */
#ifndef JCS_REGS_H
#define JCS_REGS_H

/* -----------------------------------------------------------------------------
 * Offsets (bytes from the APB base)
 * ----------------------------------------------------------------------------- */
#define JCS_CTRL                  0x000u
#define JCS_CMD                   0x004u
#define JCS_IF_WORD               0x010u
#define JCS_PILOT                 0x040u
#define JCS_LFSR_POLY             0x044u
#define JCS_CP_LEN_M1             0x048u
#define JCS_CP_LEN_M2             0x04Cu
#define JCS_CP_LEN_M3             0x050u
#define JCS_GAIN_ACQ_T            0x100u
#define JCS_GAIN_ACQ_C            0x104u
#define JCS_GAIN_ACQ_R            0x108u
#define JCS_GAIN_TRK_T            0x110u
#define JCS_GAIN_TRK_C            0x114u
#define JCS_GAIN_TRK_R            0x118u
#define JCS_DELAY                 0x120u
#define JCS_LOCK_ERR              0x130u
#define JCS_LOCK_PATTERN          0x134u
#define JCS_ACQ                   0x140u
#define JCS_GUARD_CENTER          0x144u
#define JCS_BRANCH_LOSS           0x148u
#define JCS_COHERENCE             0x14Cu
#define JCS_CSI_SCALE             0x150u
#define JCS_SYNC_STATUS           0x200u
#define JCS_CARRIER_OFFSET        0x204u
#define JCS_TIMING_RATE           0x208u
#define JCS_WINDOW_OFFSET         0x20Cu
#define JCS_GUARD_OFFSET          0x210u
#define JCS_CFG_STATUS            0x214u
#define JCS_COMMIT_ERROR          0x218u
#define JCS_CNT_WINDOWS           0x300u
#define JCS_CNT_SYMBOLS           0x304u
#define JCS_CNT_DROP_UNLOCKED     0x308u
#define JCS_CNT_DROP_BUSY         0x30Cu
#define JCS_CNT_DROP_FLUSH        0x310u
#define JCS_CNT_LOCK_LOSSES       0x314u
#define JCS_CNT_COMMITS           0x318u
#define JCS_CNT_REFUSED           0x31Cu
#define JCS_IRQ_RAW               0x380u
#define JCS_IRQ_ENABLE            0x384u
#define JCS_IRQ_STATUS            0x388u
#define JCS_SEED(m, s)            (0x400u + 0x40u * (m) + 4u * (s))  /* mode m = 0 .. 2, segment s = 0 .. 12 */
#define JCS_CP_TABLE(i)           (0x800u + 4u * (i))  /* i = 0 .. 447 */

/* Continual-pilot table word index of each mode */
#define JCS_CP_BASE_M1            0u
#define JCS_CP_BASE_M2            64u
#define JCS_CP_BASE_M3            192u
#define JCS_CP_CAPACITY_M1        64u
#define JCS_CP_CAPACITY_M2        128u
#define JCS_CP_CAPACITY_M3        256u

/* -----------------------------------------------------------------------------
 * Fields: JCS_<REGISTER>_<FIELD>_SHIFT and _MASK (mask in place)
 * ----------------------------------------------------------------------------- */
/* CTRL */
#define JCS_CTRL_ENABLE_SHIFT            0u
#define JCS_CTRL_ENABLE_MASK             0x00000001u
#define JCS_CTRL_BRANCH_EN_SHIFT         4u
#define JCS_CTRL_BRANCH_EN_MASK          0x00000030u
#define JCS_CTRL_GAIN_FORCE_SHIFT        8u
#define JCS_CTRL_GAIN_FORCE_MASK         0x00000300u
#define JCS_GAIN_FORCE_AUTO              0u
#define JCS_GAIN_FORCE_ACQ               1u
#define JCS_GAIN_FORCE_TRACK             2u

/* CMD */
#define JCS_CMD_COMMIT_SHIFT             0u
#define JCS_CMD_COMMIT_MASK              0x00000001u
#define JCS_CMD_RESTART_SHIFT            1u
#define JCS_CMD_RESTART_MASK             0x00000002u

/* PILOT */
#define JCS_PILOT_SPACING_SHIFT          0u
#define JCS_PILOT_SPACING_MASK           0x0000001Fu
#define JCS_PILOT_SHIFT_SHIFT            8u
#define JCS_PILOT_SHIFT_MASK             0x00000F00u
#define JCS_PILOT_BOOST_SHIFT            16u
#define JCS_PILOT_BOOST_MASK             0x0FFF0000u

/* LFSR_POLY, SEED(m, s), CP_LEN_Mx, CP_TABLE(i) */
#define JCS_LFSR_POLY_MASK               0x000007FFu
#define JCS_SEED_MASK                    0x000007FFu
#define JCS_CP_LEN_MASK                  0x000001FFu
#define JCS_CP_TABLE_MASK                0x00001FFFu

/* GAIN_ACQ_T, GAIN_TRK_T */
#define JCS_GAIN_T_KP_SHIFT              0u
#define JCS_GAIN_T_KP_MASK               0x0000FFFFu
#define JCS_GAIN_T_KD_SHIFT              16u
#define JCS_GAIN_T_KD_MASK               0xFFFF0000u

/* GAIN_ACQ_C, GAIN_TRK_C */
#define JCS_GAIN_C_KP_SHIFT              0u
#define JCS_GAIN_C_KP_MASK               0x0000FFFFu
#define JCS_GAIN_C_KI_SHIFT              16u
#define JCS_GAIN_C_KI_MASK               0xFFFF0000u

/* GAIN_ACQ_R, GAIN_TRK_R */
#define JCS_GAIN_R_K_SHIFT               0u
#define JCS_GAIN_R_K_MASK                0x0000FFFFu

/* DELAY: pair p = 4 * mode + guard */
#define JCS_DELAY_SHIFT(p)               (2u * (p))
#define JCS_DELAY_MASK(p)                (0x3u << (2u * (p)))

/* LOCK_ERR */
#define JCS_LOCK_ERR_TERR_SHIFT          0u
#define JCS_LOCK_ERR_TERR_MASK           0x0000FFFFu
#define JCS_LOCK_ERR_CERR_SHIFT          16u
#define JCS_LOCK_ERR_CERR_MASK           0xFFFF0000u

/* LOCK_PATTERN */
#define JCS_LOCK_PATTERN_ENERGY_SHIFT    0u
#define JCS_LOCK_PATTERN_ENERGY_MASK     0x0000FFFFu
#define JCS_LOCK_PATTERN_LOCK_CNT_SHIFT  16u
#define JCS_LOCK_PATTERN_LOCK_CNT_MASK   0x000F0000u
#define JCS_LOCK_PATTERN_LOSS_CNT_SHIFT  24u
#define JCS_LOCK_PATTERN_LOSS_CNT_MASK   0x0F000000u

/* ACQ */
#define JCS_ACQ_THRESHOLD_SHIFT          0u
#define JCS_ACQ_THRESHOLD_MASK           0x000000FFu
#define JCS_ACQ_CONFIRM_SHIFT            8u
#define JCS_ACQ_CONFIRM_MASK             0x00000F00u
#define JCS_ACQ_AVERAGE_SHIFT            12u
#define JCS_ACQ_AVERAGE_MASK             0x0000F000u

/* GUARD_CENTER, BRANCH_LOSS */
#define JCS_GUARD_CENTER_THRESHOLD_MASK  0x000000FFu
#define JCS_BRANCH_LOSS_STROBES_MASK     0x000000FFu

/* COHERENCE, CSI_SCALE */
#define JCS_COHERENCE_THRESHOLD_MASK     0x000000FFu
#define JCS_CSI_SCALE_MASK               0x0000FFFFu

/* SYNC_STATUS */
#define JCS_SYNC_STATUS_STATE_SHIFT      0u
#define JCS_SYNC_STATUS_STATE_MASK       0x00000007u
#define JCS_SYNC_STATUS_MODE_SHIFT       4u
#define JCS_SYNC_STATUS_MODE_MASK        0x00000030u
#define JCS_SYNC_STATUS_GUARD_SHIFT      6u
#define JCS_SYNC_STATUS_GUARD_MASK       0x000000C0u
#define JCS_SYNC_STATUS_PAIR_VALID_MASK  0x00000100u
#define JCS_SYNC_STATUS_LOCK_TIMING_MASK 0x00001000u
#define JCS_SYNC_STATUS_LOCK_CARRIER_MASK 0x00002000u
#define JCS_SYNC_STATUS_LOCK_PATTERN_MASK 0x00004000u
#define JCS_SYNC_STATUS_BRANCH_ACTIVE_SHIFT 16u
#define JCS_SYNC_STATUS_BRANCH_ACTIVE_MASK  0x00030000u
#define JCS_STATE_SEARCH                 0u
#define JCS_STATE_FREQ                   1u
#define JCS_STATE_PHASE                  2u
#define JCS_STATE_TRACK                  3u
#define JCS_STATE_LOCKED                 4u

/* WINDOW_OFFSET */
#define JCS_WINDOW_OFFSET_MASK           0x01FFFFFFu

/* CFG_STATUS */
#define JCS_CFG_STATUS_GENERATION_SHIFT  0u
#define JCS_CFG_STATUS_GENERATION_MASK   0x000000FFu
#define JCS_CFG_STATUS_BANK_SHIFT        8u
#define JCS_CFG_STATUS_BANK_MASK         0x00000300u
#define JCS_CFG_STATUS_PENDING_MASK      0x00010000u
#define JCS_CFG_STATUS_TABLE_BUSY_MASK   0x00020000u

/* COMMIT_ERROR */
#define JCS_COMMIT_ERROR_SPACING_MASK    0x00000001u
#define JCS_COMMIT_ERROR_SHIFT_MASK      0x00000002u
#define JCS_COMMIT_ERROR_CP_LEN_M1_MASK  0x00000004u
#define JCS_COMMIT_ERROR_CP_LEN_M2_MASK  0x00000008u
#define JCS_COMMIT_ERROR_CP_LEN_M3_MASK  0x00000010u
#define JCS_COMMIT_ERROR_DELAY_MASK      0x00000020u

/* IRQ_RAW, IRQ_ENABLE, IRQ_STATUS */
#define JCS_IRQ_LOCK                     0x00000001u
#define JCS_IRQ_UNLOCK                   0x00000002u
#define JCS_IRQ_PAIR_CHANGE              0x00000004u
#define JCS_IRQ_COMMIT_LANDED            0x00000008u
#define JCS_IRQ_COMMIT_REFUSED           0x00000010u
#define JCS_IRQ_DROP                     0x00000020u
#define JCS_IRQ_BRANCH_LOST              0x00000040u
#define JCS_IRQ_OVERRUN                  0x00000080u
#define JCS_IRQ_ALL                      0x000000FFu

#endif /* JCS_REGS_H */
