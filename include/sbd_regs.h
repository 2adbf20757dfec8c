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
#define SBD_REG_GAIN_LIMIT         0x34u

/* Adaptation engine registers */
#define SBD_REG_SEQ_CTRL           0x040u
#define SBD_REG_SEQ_CMD            0x044u
#define SBD_REG_SEQ_STATUS         0x048u
#define SBD_REG_SETTLE             0x04Cu
#define SBD_REG_RETRY              0x050u
#define SBD_REG_CLIP_MAX           0x054u
#define SBD_REG_LOW_POWER          0x058u
#define SBD_REG_ALIGN_RATIO        0x05Cu
#define SBD_REG_LOADING            0x060u
#define SBD_REG_REFINED_LOADING    0x078u
#define SBD_REG_MU                 0x064u
#define SBD_REG_REFINE             0x068u
#define SBD_REG_REFINE_THRESHOLD   0x06Cu
#define SBD_REG_VERIFY_MARGIN      0x070u
#define SBD_REG_COMMIT_LEAD        0x074u
#define SBD_REG_STEADY_RHO         0x07Cu
#define SBD_REG_DISCARD_TDD        0x080u
#define SBD_REG_DISCARD_OBS        0x084u
#define SBD_REG_DISCARD_CLIP       0x088u
#define SBD_REG_DISCARD_LOWPWR     0x08Cu
#define SBD_REG_DISCARD_UNSTEADY   0x0C8u
#define SBD_REG_ALIGN_DELAY        0x090u
#define SBD_REG_GAIN_I             0x094u
#define SBD_REG_GAIN_Q             0x098u
#define SBD_REG_DC_I               0x09Cu
#define SBD_REG_DC_Q               0x0A0u
#define SBD_REG_RECIP_I            0x0A4u
#define SBD_REG_RECIP_Q            0x0A8u
#define SBD_REG_RECIP_SHIFT        0x0ACu
#define SBD_REG_FARROW(k)          (0x0B0u + 4u * (unsigned)(k))
#define SBD_REG_ITER_CYCLES        0x0C0u
#define SBD_REG_UNREFINED_ERR      0x0C4u
#define SBD_REG_MEM_ADDR           0x0D0u
#define SBD_REG_MEM_DATA           0x0D4u

/* Reset values */
#define SBD_RST_CFR_CTRL           0x00000000u
#define SBD_RST_CFR_THR            0x00007FFFu
#define SBD_RST_CFR_GAIN           24167u
#define SBD_RST_ACT_CTRL           0x00000001u
#define SBD_RST_ACT_TAPS           0x76543210u
#define SBD_RST_GAIN_LIMIT         24576u
#define SBD_RST_SETTLE             512u
#define SBD_RST_RETRY              0x04000003u
#define SBD_RST_CLIP_MAX           16u
#define SBD_RST_LOW_POWER          0x00100000u
#define SBD_RST_ALIGN_RATIO        20u
#define SBD_RST_LOADING            8u
#define SBD_RST_REFINED_LOADING    8u
#define SBD_RST_MU                 0x8000u
#define SBD_RST_REFINE             12u
#define SBD_RST_REFINE_THRESHOLD   0x100u
#define SBD_RST_VERIFY_MARGIN      37888u
#define SBD_RST_COMMIT_LEAD        64u
#define SBD_RST_STEADY_RHO         3264u

/* IRQ_STATUS and IRQ_ENABLE, one bit per chain in each group */
#define SBD_IRQ_ACT_SAT_SHIFT      0u
#define SBD_IRQ_CFR_DROP_SHIFT     4u
#define SBD_IRQ_CFR_RESID_SHIFT    8u
#define SBD_IRQ_LATE_COMMIT_SHIFT  12u
#define SBD_IRQ_ACT_SAT(chain)     (1u << (SBD_IRQ_ACT_SAT_SHIFT + (chain)))
#define SBD_IRQ_CFR_DROP(chain)    (1u << (SBD_IRQ_CFR_DROP_SHIFT + (chain)))
#define SBD_IRQ_CFR_RESID(chain)   (1u << (SBD_IRQ_CFR_RESID_SHIFT + (chain)))
#define SBD_IRQ_LATE_COMMIT(chain) (1u << (SBD_IRQ_LATE_COMMIT_SHIFT + (chain)))
#define SBD_IRQ_ITER_DONE          (1u << 16)
#define SBD_IRQ_ROLLBACK           (1u << 17)
#define SBD_IRQ_SKIPPED            (1u << 18)
#define SBD_IRQ_PIVOT_FAIL         (1u << 19)
#define SBD_IRQ_ALIGN_FAIL         (1u << 20)
#define SBD_IRQ_MASK               0x001FFFFFu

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

/* GAIN_LIMIT, unsigned Q2.14 */
#define SBD_GAIN_LIMIT_MAX         32767u

/* SEQ_CTRL */
#define SBD_SEQ_CTRL_MODE_MASK     0x00000003u
#define SBD_SEQ_MODE_IDLE          0u
#define SBD_SEQ_MODE_SINGLE        1u
#define SBD_SEQ_MODE_CONTINUOUS    2u
#define SBD_SEQ_CTRL_CHAIN_SHIFT   4u
#define SBD_SEQ_CTRL_CHAIN_MASK    0x00000030u
#define SBD_SEQ_CTRL_MASK_SHIFT    8u
#define SBD_SEQ_CTRL_MASK_MASK     0x00000F00u
#define SBD_SEQ_CTRL_ROT_SHIFT     12u
#define SBD_SEQ_CTRL_ROT_MASK      0x0000F000u

/* SEQ_CMD */
#define SBD_SEQ_CMD_START          0x00000001u
#define SBD_SEQ_CMD_STOP           0x00000002u
#define SBD_SEQ_CMD_INIT           0x00000004u

/* SEQ_STATUS */
#define SBD_SEQ_STATUS_STEP_MASK   0x0000000Fu
#define SBD_SEQ_STATUS_CHAIN_SHIFT 4u
#define SBD_SEQ_STATUS_CHAIN_MASK  0x00000030u
#define SBD_SEQ_STATUS_BUSY        0x00000100u
#define SBD_SEQ_STATUS_STOP        0x00000200u
#define SBD_SEQ_STATUS_SKIP_SHIFT  16u
#define SBD_SEQ_STATUS_SKIP_MASK   0x000F0000u

/* Steps in SEQ_STATUS */
#define SBD_STEP_IDLE              0u
#define SBD_STEP_SELECT            1u
#define SBD_STEP_CAPTURE           2u
#define SBD_STEP_ALIGN             3u
#define SBD_STEP_CORRELATE         4u
#define SBD_STEP_SOLVE             5u
#define SBD_STEP_GENERATE          6u
#define SBD_STEP_VERIFY_BEFORE     7u
#define SBD_STEP_COMMIT            8u
#define SBD_STEP_VERIFY_AFTER      9u
#define SBD_STEP_DECIDE            10u
#define SBD_STEP_INIT              11u

/* RETRY */
#define SBD_RETRY_TRIES_MASK       0x0000000Fu
#define SBD_RETRY_HOLDOFF_SHIFT    16u
#define SBD_RETRY_HOLDOFF_MASK     0xFFFF0000u

/* ALIGN_DELAY */
#define SBD_ALIGN_DELAY_INT_MASK   0x000000FFu
#define SBD_ALIGN_DELAY_FRAC_SHIFT 16u

/* REFINE and COMMIT_LEAD limits */
#define SBD_REFINE_MAX             20u
#define SBD_COMMIT_LEAD_MAX        256u

/* MEM_ADDR */
#define SBD_MEM_ADDR_WORD_MASK     0x0000FFFFu
#define SBD_MEM_ADDR_MEM_SHIFT     16u
#define SBD_MEM_ADDR_MEM_MASK      0x000F0000u
#define SBD_MEM_ADDR_CHAIN_SHIFT   20u
#define SBD_MEM_ADDR_CHAIN_MASK    0x00300000u
#define SBD_MEM_Z                  0u
#define SBD_MEM_Y                  1u
#define SBD_MEM_ACC                2u
#define SBD_MEM_COEF               3u
#define SBD_MEM_PREV               4u
#define SBD_MEM_PENDING            5u
#define SBD_MEM_SOLUTION           6u

/* Memory sizes in MEM_DATA words */
#define SBD_MEM_CAPTURE_WORDS      8193u
#define SBD_MEM_ACC_WORDS          1956u
#define SBD_MEM_COEF_WORDS         48u
#define SBD_MEM_SOLUTION_WORDS     96u

#endif /* SBD_REGS_H */
