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

// GAIN_LIMIT
`define SBD_RST_GAIN_LIMIT         16'd24576
`define SBD_GAIN_LIMIT_MAX         16'd32767

// SEQ_CTRL
`define SBD_SEQ_CTRL_MODE_LSB      0
`define SBD_SEQ_MODE_W             2
`define SBD_SEQ_CTRL_CHAIN_LSB     4
`define SBD_SEQ_CTRL_MASK_LSB      8
`define SBD_SEQ_CTRL_ROT_LSB       12
`define SBD_SEQ_ROT_W              4
`define SBD_SEQ_MODE_IDLE          2'd0
`define SBD_SEQ_MODE_SINGLE        2'd1
`define SBD_SEQ_MODE_CONTINUOUS    2'd2

// SEQ_CMD
`define SBD_SEQ_CMD_START          0
`define SBD_SEQ_CMD_STOP           1
`define SBD_SEQ_CMD_INIT           2
`define SBD_SEQ_CMD_W              3

// SEQ_STATUS
`define SBD_SEQ_STATUS_STEP_LSB    0
`define SBD_SEQ_STEP_W             4
`define SBD_SEQ_STATUS_CHAIN_LSB   4
`define SBD_SEQ_STATUS_BUSY        8
`define SBD_SEQ_STATUS_STOP        9
`define SBD_SEQ_STATUS_SKIP_LSB    16

// Steps shown in SEQ_STATUS
`define SBD_STEP_IDLE              4'd0
`define SBD_STEP_SELECT            4'd1
`define SBD_STEP_CAPTURE           4'd2
`define SBD_STEP_ALIGN             4'd3
`define SBD_STEP_CORRELATE         4'd4
`define SBD_STEP_SOLVE             4'd5
`define SBD_STEP_GENERATE          4'd6
`define SBD_STEP_VERIFY_BEFORE     4'd7
`define SBD_STEP_COMMIT            4'd8
`define SBD_STEP_VERIFY_AFTER      4'd9
`define SBD_STEP_DECIDE            4'd10
`define SBD_STEP_INIT              4'd11

// RETRY
`define SBD_RETRY_TRIES_LSB        0
`define SBD_RETRY_TRIES_W          4
`define SBD_RETRY_HOLDOFF_LSB      16
`define SBD_RETRY_HOLDOFF_W        16

// ALIGN_DELAY
`define SBD_ALIGN_DELAY_FRAC_LSB   16

// MEM_ADDR
`define SBD_MEM_ADDR_WORD_LSB      0
`define SBD_MEM_WORD_W             16
`define SBD_MEM_ADDR_MEM_LSB       16
`define SBD_MEM_SEL_W              4
`define SBD_MEM_ADDR_CHAIN_LSB     20
`define SBD_MEM_Z                  4'd0
`define SBD_MEM_Y                  4'd1
`define SBD_MEM_ACC                4'd2
`define SBD_MEM_COEF               4'd3
`define SBD_MEM_PREV               4'd4
`define SBD_MEM_PENDING            4'd5
`define SBD_MEM_SOLUTION           4'd6

// Engine register reset values
`define SBD_RST_SETTLE             16'd512
`define SBD_RST_RETRY              32'h0400_0003
`define SBD_RST_CLIP_MAX           16'd16
`define SBD_RST_LOW_POWER          32'h0010_0000
`define SBD_RST_ALIGN_RATIO        8'd20
`define SBD_RST_LOADING            8'd8
`define SBD_RST_REFINED_LOADING    8'd8
`define SBD_RST_MU                 16'h8000
`define SBD_RST_REFINE             5'd12
`define SBD_REFINE_MAX             5'd20
`define SBD_RST_REFINE_THRESH      32'h0000_0100
`define SBD_RST_VERIFY_MARGIN      16'd37888
`define SBD_RST_STEADY_RHO         16'd3264
`define SBD_RST_COMMIT_LEAD        9'd64
`define SBD_COMMIT_LEAD_MAX        9'd256

`endif
