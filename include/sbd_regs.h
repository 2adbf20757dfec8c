/* Seablite-DPD register map, byte offsets from the block base */
#ifndef SBD_REGS_H
#define SBD_REGS_H

#define SBD_CHAINS                 4u
#define SBD_BLOCK_ID               0x5BD00001u

/* Global registers */
#define SBD_REG_ID                 0x000u
#define SBD_REG_BEAT_COUNT         0x004u
#define SBD_REG_IRQ_STATUS         0x008u
#define SBD_REG_IRQ_ENABLE         0x00Cu
#define SBD_REG_TBL_ADDR           0x010u
#define SBD_REG_TBL_GAIN           0x014u
#define SBD_REG_TBL_SLOPE          0x018u
#define SBD_REG_PULSE_ADDR         0x020u
#define SBD_REG_PULSE_DATA         0x024u

/* Chain registers, at SBD_CHAIN_REG(chain, offset) */
#define SBD_CHAIN_BASE             0x100u
#define SBD_CHAIN_STRIDE           0x100u
#define SBD_CHAIN_REG(chain, offset) \
  (SBD_CHAIN_BASE + (unsigned)(chain) * SBD_CHAIN_STRIDE + (offset))

#define SBD_REG_CFR_CTRL           0x00u
#define SBD_REG_CFR_THR1           0x04u
#define SBD_REG_CFR_THR2           0x08u
#define SBD_REG_CFR_GAIN1          0x0Cu
#define SBD_REG_CFR_GAIN2          0x10u
#define SBD_REG_CFR_DROP1          0x14u
#define SBD_REG_CFR_DROP2          0x18u
#define SBD_REG_CFR_RESID          0x1Cu
#define SBD_REG_ACT_CTRL           0x20u
#define SBD_REG_ACT_TAPS           0x24u
#define SBD_REG_ACT_STATUS         0x28u
#define SBD_REG_COMMIT_BEAT        0x2Cu
#define SBD_REG_COMMIT             0x30u

/* Reset values */
#define SBD_RST_CFR_CTRL           0x00000000u
#define SBD_RST_CFR_THR            0x00007FFFu
#define SBD_RST_CFR_GAIN           24167u
#define SBD_RST_ACT_CTRL           0x00000001u
#define SBD_RST_ACT_TAPS           0x76543210u

/* IRQ_STATUS and IRQ_ENABLE, one bit per chain in each group */
#define SBD_IRQ_ACT_SAT_SHIFT      0u
#define SBD_IRQ_CFR_DROP_SHIFT     4u
#define SBD_IRQ_CFR_RESID_SHIFT    8u
#define SBD_IRQ_LATE_COMMIT_SHIFT  12u
#define SBD_IRQ_ACT_SAT(chain)     (1u << (SBD_IRQ_ACT_SAT_SHIFT + (chain)))
#define SBD_IRQ_CFR_DROP(chain)    (1u << (SBD_IRQ_CFR_DROP_SHIFT + (chain)))
#define SBD_IRQ_CFR_RESID(chain)   (1u << (SBD_IRQ_CFR_RESID_SHIFT + (chain)))
#define SBD_IRQ_LATE_COMMIT(chain) (1u << (SBD_IRQ_LATE_COMMIT_SHIFT + (chain)))
#define SBD_IRQ_MASK               0x0000FFFFu

/* TBL_ADDR */
#define SBD_TBL_ADDR_ENTRY_SHIFT   0u
#define SBD_TBL_ADDR_ENTRY_MASK    0x0000003Fu
#define SBD_TBL_ADDR_TABLE_SHIFT   6u
#define SBD_TBL_ADDR_TABLE_MASK    0x000001C0u
#define SBD_TBL_ADDR_CHAIN_SHIFT   12u
#define SBD_TBL_ADDR_CHAIN_MASK    0x00003000u

/* TBL_GAIN and TBL_SLOPE, Q2.14 */
#define SBD_TBL_I_SHIFT            0u
#define SBD_TBL_I_MASK             0x0000FFFFu
#define SBD_TBL_Q_SHIFT            16u
#define SBD_TBL_Q_MASK             0xFFFF0000u

/* PULSE_ADDR */
#define SBD_PULSE_ADDR_TAP_SHIFT   0u
#define SBD_PULSE_ADDR_TAP_MASK    0x0000007Fu
#define SBD_PULSE_ADDR_CHAIN_SHIFT 12u
#define SBD_PULSE_ADDR_CHAIN_MASK  0x00003000u

/* PULSE_DATA, Q1.15 */
#define SBD_PULSE_I_SHIFT          0u
#define SBD_PULSE_I_MASK           0x0000FFFFu
#define SBD_PULSE_Q_SHIFT          16u
#define SBD_PULSE_Q_MASK           0xFFFF0000u

/* CFR_CTRL */
#define SBD_CFR_CTRL_EN1           0x00000001u
#define SBD_CFR_CTRL_EN2           0x00000002u
#define SBD_CFR_CTRL_WIN_SHIFT     4u
#define SBD_CFR_CTRL_WIN_MASK      0x00000030u

/* CFR_THR1, CFR_THR2, CFR_GAIN1 and CFR_GAIN2 */
#define SBD_CFR_VALUE_MASK         0x0000FFFFu

/* ACT_CTRL */
#define SBD_ACT_CTRL_BYPASS        0x00000001u
#define SBD_ACT_CTRL_SHIFT_SHIFT   4u
#define SBD_ACT_CTRL_SHIFT_MASK    0x00000070u

/* ACT_TAPS, table t in bits [4t+3:4t] */
#define SBD_ACT_TAPS_DATA_SHIFT(t)  (4u * (t))
#define SBD_ACT_TAPS_INDEX_SHIFT(t) (4u * (t) + 2u)
#define SBD_ACT_TAPS_TAP_MASK       0x3u

/* ACT_STATUS */
#define SBD_ACT_STATUS_BANK        0x00000001u
#define SBD_ACT_STATUS_PENDING     0x00000002u
#define SBD_ACT_STATUS_LOADED0     0x00000004u
#define SBD_ACT_STATUS_LOADED1     0x00000008u

/* COMMIT */
#define SBD_COMMIT_LANE_SHIFT      0u
#define SBD_COMMIT_LANE_MASK       0x00000003u

#endif /* SBD_REGS_H */
