// Select bits of the per-chain register decode in sbd_regs
`ifndef SBD_REGS_SEL_VH
`define SBD_REGS_SEL_VH

`define SBD_CSEL_CFR_CTRL     0
`define SBD_CSEL_CFR_THR1     1
`define SBD_CSEL_CFR_THR2     2
`define SBD_CSEL_CFR_GAIN1    3
`define SBD_CSEL_CFR_GAIN2    4
`define SBD_CSEL_CFR_DROP1    5
`define SBD_CSEL_CFR_DROP2    6
`define SBD_CSEL_CFR_RESID    7
`define SBD_CSEL_ACT_CTRL     8
`define SBD_CSEL_ACT_TAPS     9
`define SBD_CSEL_ACT_STATUS   10
`define SBD_CSEL_COMMIT_BEAT  11
`define SBD_CSEL_COMMIT       12
`define SBD_CSEL_W            13

`endif
