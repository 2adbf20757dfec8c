// Seablite-DPD register fields, mirrored in include/sbd_regs.h
`ifndef SBD_REGS_VH
`define SBD_REGS_VH

// Register word address
`define SBD_REG_WORD_LSB           2

// CFR_CTRL
`define SBD_CFR_CTRL_EN_LSB        0
`define SBD_CFR_CTRL_EN_W          2
`define SBD_CFR_CTRL_WIN_LSB       4
`define SBD_CFR_CTRL_WIN_W         2

// ACT_CTRL
`define SBD_ACT_CTRL_BYPASS        0
`define SBD_ACT_CTRL_SHIFT_LSB     4
`define SBD_RST_ACT_CTRL           32'h0000_0001

// ACT_STATUS
`define SBD_ACT_STATUS_BANK        0
`define SBD_ACT_STATUS_PENDING     1
`define SBD_ACT_STATUS_LOADED_LSB  2

// COMMIT
`define SBD_COMMIT_LANE_W          2

// TBL_ADDR
`define SBD_TBL_ADDR_ENTRY_LSB     0
`define SBD_TBL_ADDR_TABLE_LSB     6
`define SBD_TBL_ADDR_CHAIN_LSB     12
`define SBD_CHAIN_SEL_W            2

// PULSE_ADDR
`define SBD_PULSE_ADDR_TAP_LSB     0
`define SBD_PULSE_ADDR_CHAIN_LSB   12

`endif
