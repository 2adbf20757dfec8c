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
`define SBD_REG_GAIN_LIMIT  8'h34

// Adaptation engine registers
`define SBD_REG_SEQ_CTRL        16'h0040
`define SBD_REG_SEQ_CMD         16'h0044
`define SBD_REG_SEQ_STATUS      16'h0048
`define SBD_REG_SETTLE          16'h004C
`define SBD_REG_RETRY           16'h0050
`define SBD_REG_CLIP_MAX        16'h0054
`define SBD_REG_LOW_POWER       16'h0058
`define SBD_REG_ALIGN_RATIO     16'h005C
`define SBD_REG_LOADING         16'h0060
`define SBD_REG_REFINED_LOADING 16'h0078
`define SBD_REG_MU              16'h0064
`define SBD_REG_REFINE          16'h0068
`define SBD_REG_REFINE_THRESH   16'h006C
`define SBD_REG_VERIFY_MARGIN   16'h0070
`define SBD_REG_COMMIT_LEAD     16'h0074
`define SBD_REG_STEADY_RHO      16'h007C
`define SBD_REG_DISCARD_TDD     16'h0080
`define SBD_REG_DISCARD_OBS     16'h0084
`define SBD_REG_DISCARD_CLIP    16'h0088
`define SBD_REG_DISCARD_LOWPWR  16'h008C
`define SBD_REG_DISCARD_UNSTEADY 16'h00C8
`define SBD_REG_ALIGN_DELAY     16'h0090
`define SBD_REG_GAIN_I          16'h0094
`define SBD_REG_GAIN_Q          16'h0098
`define SBD_REG_DC_I            16'h009C
`define SBD_REG_DC_Q            16'h00A0
`define SBD_REG_RECIP_I         16'h00A4
`define SBD_REG_RECIP_Q         16'h00A8
`define SBD_REG_RECIP_SHIFT     16'h00AC
`define SBD_REG_FARROW0         16'h00B0
`define SBD_REG_FARROW1         16'h00B4
`define SBD_REG_FARROW2         16'h00B8
`define SBD_REG_FARROW3         16'h00BC
`define SBD_REG_ITER_CYCLES     16'h00C0
`define SBD_REG_UNREFINED_ERR   16'h00C4
`define SBD_REG_MEM_ADDR        16'h00D0
`define SBD_REG_MEM_DATA        16'h00D4

// Reset values
`define SBD_RST_CFR_THR     16'h7FFF
`define SBD_RST_ACT_TAPS    32'h7654_3210

// Interrupt status bit groups, one bit per chain
`define SBD_IRQ_ACT_SAT     0
`define SBD_IRQ_CFR_DROP    4
`define SBD_IRQ_CFR_RESID   8
`define SBD_IRQ_LATE_COMMIT 12
`define SBD_IRQ_ITER_DONE   16
`define SBD_IRQ_ROLLBACK    17
`define SBD_IRQ_SKIPPED     18
`define SBD_IRQ_PIVOT_FAIL  19
`define SBD_IRQ_ALIGN_FAIL  20
`define SBD_IRQ_W           21

// Adaptation engine: coefficients, Q4.14 parts, I low and Q high
`define SBD_COEFS           24
`define SBD_COEF_W          18
`define SBD_COEF_FRAC       14
`define SBD_COEF_VEC_W      (`SBD_COEFS*2*`SBD_COEF_W)
`define SBD_GAIN_LIMIT_W    16

// Adaptation engine: captures, reader windows and accumulators
`define SBD_CAP_BEAT_W      12
`define SBD_CAP_BEATS       2731
`define SBD_VERIFY_BEATS    1454
`define SBD_RD_INDEX_W      13
`define SBD_GRAM_FIRST      5
`define SBD_GRAM_COUNT      7683
`define SBD_VERIFY_FIRST    8
`define SBD_VERIFY_COUNT    4096
`define SBD_PAIR_Z_W        32
`define SBD_PAIR_Y_W        36
`define SBD_ACC_ADDR_W      9
`define SBD_ACC_DATA_W      192
`define SBD_ACC_E           324
`define SBD_ACC_X           325
`define SBD_ACC_STEADY      326
`define SBD_ACC_PART_W      96
`define SBD_VERIFY_SUM_W    50
`define SBD_SEGMENT_LOG2    8
`define SBD_STEADY_G_W      44
`define SBD_STEADY_X_W      40
`define SBD_STEADY_RHO_W    16
`define SBD_SOL_ADDR_W      6
`define SBD_SOL_DATA_W      64
`define SBD_SOL_X0_BASE     32
`define SBD_CORR_GRAM       2'd0
`define SBD_CORR_VERIFY     2'd1

`endif
