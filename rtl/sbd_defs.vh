// Seablite-DPD shared widths, formats, latencies and register offsets
`ifndef SBD_DEFS_VH
`define SBD_DEFS_VH

// Chains, lanes and samples
`define SBD_CHAINS          4
`define SBD_LANES           3
`define SBD_SAMPLE_W        16
`define SBD_CSAMPLE_W       32
`define SBD_BEAT_W          96
`define SBD_OBS_W           14

// Beat counter and time points
`define SBD_BEAT_CNT_W      32

// Fixed datapath latencies in cycles
`define SBD_IN_LAT          1
`define SBD_CFR_STAGE_LAT   68
`define SBD_ACT_LAT         11
`define SBD_DP_LAT          148
`define SBD_ACT_NAME_OFS    137

// CFR
`define SBD_CFR_GENS        6
`define SBD_CFR_TAPS        128
`define SBD_CFR_PEAK_TAP    64
`define SBD_CFR_GEN_BLOCKS  26
`define SBD_CFR_ALLOC_LAT   36
`define SBD_CFR_POW_W       32
`define SBD_CORDIC_ITER     16
`define SBD_CORDIC_GUARD    2
`define SBD_CORDIC_W        21
`define SBD_CORDIC_KQ       107922
`define SBD_ALPHA_W         18
`define SBD_CFR_GAIN_W      16
`define SBD_CFR_GAIN_UNITY  16'd24167
`define SBD_DROP_CNT_W      32

// Actuator
`define SBD_TABLES          8
`define SBD_TABLE_ENTRIES   64
`define SBD_TABLE_ADDR_W    7
`define SBD_TABLE_WORD_W    64
`define SBD_GAIN_W          16
`define SBD_GAIN_FRAC       14
`define SBD_INDEX_W         6
`define SBD_FRAC_W          10
`define SBD_SHIFT_W         3
`define SBD_TAP_W           2
`define SBD_TAPSUM_W        18

// APB
`define SBD_APB_ADDR_W      16
`define SBD_APB_DATA_W      32
`define SBD_BLOCK_ID        32'h5BD0_0001

// Global registers
`define SBD_REG_ID          16'h0000
`define SBD_REG_BEAT_COUNT  16'h0004
`define SBD_REG_IRQ_STATUS  16'h0008
`define SBD_REG_IRQ_ENABLE  16'h000C
`define SBD_REG_TBL_ADDR    16'h0010
`define SBD_REG_TBL_GAIN    16'h0014
`define SBD_REG_TBL_SLOPE   16'h0018
`define SBD_REG_PULSE_ADDR  16'h0020
`define SBD_REG_PULSE_DATA  16'h0024

// Per-chain registers, at SBD_CHAIN_BASE + chain * SBD_CHAIN_STRIDE
`define SBD_CHAIN_BASE      16'h0100
`define SBD_CHAIN_STRIDE    16'h0100
`define SBD_REG_CFR_CTRL    8'h00
`define SBD_REG_CFR_THR1    8'h04
`define SBD_REG_CFR_THR2    8'h08
`define SBD_REG_CFR_GAIN1   8'h0C
`define SBD_REG_CFR_GAIN2   8'h10
`define SBD_REG_CFR_DROP1   8'h14
`define SBD_REG_CFR_DROP2   8'h18
`define SBD_REG_CFR_RESID   8'h1C
`define SBD_REG_ACT_CTRL    8'h20
`define SBD_REG_ACT_TAPS    8'h24
`define SBD_REG_ACT_STATUS  8'h28
`define SBD_REG_COMMIT_BEAT 8'h2C
`define SBD_REG_COMMIT      8'h30

// Reset values
`define SBD_RST_CFR_THR     16'h7FFF
`define SBD_RST_ACT_TAPS    32'h7654_3210

// Interrupt status bit groups, one bit per chain
`define SBD_IRQ_ACT_SAT     0
`define SBD_IRQ_CFR_DROP    4
`define SBD_IRQ_CFR_RESID   8
`define SBD_IRQ_LATE_COMMIT 12
`define SBD_IRQ_W           16

`endif
