`include "sbd_defs.vh"
`include "sbd_regs.vh"
`include "sbd_regs_sel.vh"

// APB4 register block with the per-chain settings, counters and interrupt.
// We decode the address and capture the read data in the setup phase, check
// the access rules in the access phase and write at the edge that ends it, so
// a transfer needs no wait state unless its access phase was held through a
// reset, which gets one. Table and pulse writes leave here as one-cycle
// strobes to the chains. Engine registers answer through the engine port, and
// the chain that an iteration owns is closed to the software writes that
// would change its tables.
module sbd_regs (
    input wire clk,
    input wire rst_n,
    input wire [`SBD_BEAT_CNT_W-1:0] beat_count,
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [`SBD_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [`SBD_APB_DATA_W-1:0] s_apb_pwdata,
    input wire [`SBD_APB_DATA_W/8-1:0] s_apb_pstrb,
    output wire [`SBD_APB_DATA_W-1:0] s_apb_prdata,
    output wire s_apb_pready,
    output wire s_apb_pslverr,
    output wire irq,
    output wire [`SBD_CHAINS*`SBD_CFR_CTRL_EN_W-1:0] cfr_enable,
    output wire [`SBD_CHAINS*`SBD_CFR_CTRL_WIN_W-1:0] cfr_win,
    output wire [`SBD_CHAINS*`SBD_SAMPLE_W-1:0] cfr_thr1,
    output wire [`SBD_CHAINS*`SBD_SAMPLE_W-1:0] cfr_thr2,
    output wire [`SBD_CHAINS*`SBD_CFR_GAIN_W-1:0] cfr_gain1,
    output wire [`SBD_CHAINS*`SBD_CFR_GAIN_W-1:0] cfr_gain2,
    input wire [`SBD_CHAINS*`SBD_CFR_CTRL_EN_W*`SBD_CFR_GENS-1:0] gen_busy,
    input wire [`SBD_CHAINS*$clog2(`SBD_LANES+1)-1:0] drop1_inc,
    input wire [`SBD_CHAINS*$clog2(`SBD_LANES+1)-1:0] drop2_inc,
    output wire [`SBD_CHAINS-1:0] pulse_wr_en,
    output wire [$clog2(`SBD_CFR_TAPS)-1:0] pulse_addr,
    output wire [`SBD_CSAMPLE_W-1:0] pulse_wr_data,
    input wire [`SBD_CHAINS*`SBD_CSAMPLE_W-1:0] pulse_rd_data,
    output wire [`SBD_CHAINS-1:0] act_bypass,
    output wire [`SBD_CHAINS*`SBD_SHIFT_W-1:0] act_shift,
    output wire [`SBD_CHAINS*`SBD_TABLES*2*`SBD_TAP_W-1:0] act_taps,
    output wire [`SBD_CHAINS-1:0] commit_req,
    output wire [`SBD_CHAINS*`SBD_BEAT_CNT_W-1:0] commit_beat,
    output wire [`SBD_CHAINS*`SBD_COMMIT_LANE_W-1:0] commit_lane,
    output wire [`SBD_CHAINS-1:0] commit_busy,
    input wire [`SBD_CHAINS-1:0] active_bank,
    input wire [`SBD_CHAINS-1:0] commit_pending,
    input wire [`SBD_CHAINS-1:0] commit_late,
    output wire [`SBD_CHAINS-1:0] tbl_wr_en,
    output wire [$clog2(`SBD_TABLES)-1:0] tbl_wr_table,
    output wire [`SBD_INDEX_W-1:0] tbl_wr_entry,
    output wire [`SBD_TABLE_WORD_W-1:0] tbl_wr_data,
    output wire [`SBD_CHAINS*2*(`SBD_SAMPLE_W+1)-1:0] resid_bound_sq,
    input wire [`SBD_CHAINS*$clog2(`SBD_LANES+1)-1:0] resid_inc,
    input wire [`SBD_CHAINS-1:0] sat_pulse,
    input wire [`SBD_CHAINS-1:0] owned,
    input wire [`SBD_CHAINS-1:0] commit_lock,
    input wire [`SBD_CHAINS-1:0] capture_window,
    input wire [`SBD_CHAINS-1:0] engine_tbl_wr_en,
    input wire [`SBD_CHAINS-1:0] init_done,
    input wire [`SBD_CHAINS-1:0] shadow_drop,
    input wire [`SBD_IRQ_W-`SBD_IRQ_ITER_DONE-1:0] engine_irq_event,
    output wire [`SBD_APB_ADDR_W-1:0] engine_setup_addr,
    output wire [`SBD_APB_DATA_W-1:0] engine_setup_wdata,
    input wire engine_hit,
    input wire [`SBD_APB_DATA_W-1:0] engine_rdata,
    output wire [`SBD_APB_ADDR_W-1:0] engine_access_addr,
    output wire [`SBD_APB_DATA_W-1:0] engine_access_wdata,
    output wire engine_access_write,
    input wire engine_err,
    output wire engine_wr_en,
    output wire engine_rd_en
);

  localparam CH = `SBD_CHAINS;
  localparam CHAIN_SEL_W = `SBD_CHAIN_SEL_W;
  localparam ADDR_W = `SBD_APB_ADDR_W;
  localparam DATA_W = `SBD_APB_DATA_W;
  localparam STRB_W = DATA_W / 8;
  localparam WORD_LSB = `SBD_REG_WORD_LSB;
  localparam OFFSET_W = $clog2(`SBD_CHAIN_STRIDE);
  localparam EN_W = `SBD_CFR_CTRL_EN_W;
  localparam WIN_W = `SBD_CFR_CTRL_WIN_W;
  localparam THR_W = `SBD_SAMPLE_W;
  localparam GAIN_W = `SBD_CFR_GAIN_W;
  localparam BUSY_W = EN_W * `SBD_CFR_GENS;
  localparam INC_W = $clog2(`SBD_LANES + 1);
  localparam TAP_ADDR_W = $clog2(`SBD_CFR_TAPS);
  localparam PULSE_W = `SBD_CSAMPLE_W;
  localparam TABLE_SEL_W = $clog2(`SBD_TABLES);
  localparam ENTRY_W = `SBD_INDEX_W;
  localparam TBL_INDEX_W = TABLE_SEL_W + ENTRY_W;
  localparam HALF_W = `SBD_TABLE_WORD_W / 2;
  localparam SHIFT_W = `SBD_SHIFT_W;
  localparam TAPS_W = `SBD_TABLES * 2 * `SBD_TAP_W;
  localparam LANE_W = `SBD_COMMIT_LANE_W;
  localparam BOUND_W = THR_W + 1;
  localparam BOUND_SQ_W = 2 * BOUND_W;
  localparam IRQ_W = `SBD_IRQ_W;

  // Global register selects
  localparam G_ID = 0;
  localparam G_BEAT_COUNT = 1;
  localparam G_IRQ_STATUS = 2;
  localparam G_IRQ_ENABLE = 3;
  localparam G_TBL_ADDR = 4;
  localparam G_TBL_GAIN = 5;
  localparam G_TBL_SLOPE = 6;
  localparam G_PULSE_ADDR = 7;
  localparam G_PULSE_DATA = 8;
  localparam G_REGS = 9;

  // Chain register selects
  localparam C_ACT_STATUS = `SBD_CSEL_ACT_STATUS;
  localparam C_REGS = `SBD_CSEL_W;

  genvar k;
  integer              i;

  // Setup phase decode
  wire                 setup = s_apb_psel & ~s_apb_penable;
  wire                 unused_byte_addr = &{1'b0, s_apb_paddr[WORD_LSB-1:0]};
  wire    [ADDR_W-1:0] word_addr = {s_apb_paddr[ADDR_W-1:WORD_LSB], {WORD_LSB{1'b0}}};

  reg     [G_REGS-1:0] global_sel;
  reg     [C_REGS-1:0] offset_sel;
  wire    [    CH-1:0] chain_sel;

  always @* begin
    global_sel = {G_REGS{1'b0}};
    case (word_addr)
      `SBD_REG_ID:         global_sel[G_ID] = 1'b1;
      `SBD_REG_BEAT_COUNT: global_sel[G_BEAT_COUNT] = 1'b1;
      `SBD_REG_IRQ_STATUS: global_sel[G_IRQ_STATUS] = 1'b1;
      `SBD_REG_IRQ_ENABLE: global_sel[G_IRQ_ENABLE] = 1'b1;
      `SBD_REG_TBL_ADDR:   global_sel[G_TBL_ADDR] = 1'b1;
      `SBD_REG_TBL_GAIN:   global_sel[G_TBL_GAIN] = 1'b1;
      `SBD_REG_TBL_SLOPE:  global_sel[G_TBL_SLOPE] = 1'b1;
      `SBD_REG_PULSE_ADDR: global_sel[G_PULSE_ADDR] = 1'b1;
      `SBD_REG_PULSE_DATA: global_sel[G_PULSE_DATA] = 1'b1;
      default:             ;
    endcase
  end

  always @* begin
    offset_sel = {C_REGS{1'b0}};
    case (word_addr[OFFSET_W-1:0])
      `SBD_REG_CFR_CTRL:    offset_sel[`SBD_CSEL_CFR_CTRL] = 1'b1;
      `SBD_REG_CFR_THR1:    offset_sel[`SBD_CSEL_CFR_THR1] = 1'b1;
      `SBD_REG_CFR_THR2:    offset_sel[`SBD_CSEL_CFR_THR2] = 1'b1;
      `SBD_REG_CFR_GAIN1:   offset_sel[`SBD_CSEL_CFR_GAIN1] = 1'b1;
      `SBD_REG_CFR_GAIN2:   offset_sel[`SBD_CSEL_CFR_GAIN2] = 1'b1;
      `SBD_REG_CFR_DROP1:   offset_sel[`SBD_CSEL_CFR_DROP1] = 1'b1;
      `SBD_REG_CFR_DROP2:   offset_sel[`SBD_CSEL_CFR_DROP2] = 1'b1;
      `SBD_REG_CFR_RESID:   offset_sel[`SBD_CSEL_CFR_RESID] = 1'b1;
      `SBD_REG_ACT_CTRL:    offset_sel[`SBD_CSEL_ACT_CTRL] = 1'b1;
      `SBD_REG_ACT_TAPS:    offset_sel[`SBD_CSEL_ACT_TAPS] = 1'b1;
      `SBD_REG_ACT_STATUS:  offset_sel[`SBD_CSEL_ACT_STATUS] = 1'b1;
      `SBD_REG_COMMIT_BEAT: offset_sel[`SBD_CSEL_COMMIT_BEAT] = 1'b1;
      `SBD_REG_COMMIT:      offset_sel[`SBD_CSEL_COMMIT] = 1'b1;
      default:              ;
    endcase
  end

  generate
    for (k = 0; k < CH; k = k + 1) begin : g_chain_sel
      localparam [ADDR_W-1:0] BASE = `SBD_CHAIN_BASE + k * `SBD_CHAIN_STRIDE;
      assign chain_sel[k] = word_addr[ADDR_W-1:OFFSET_W] == BASE[ADDR_W-1:OFFSET_W];
    end
  endgenerate

  wire [C_REGS-1:0] chain_reg_sel = (|chain_sel) ? offset_sel : {C_REGS{1'b0}};
  wire              mapped = (|global_sel) | (|chain_reg_sel) | engine_hit;

  assign engine_setup_addr  = word_addr;
  assign engine_setup_wdata = s_apb_pwdata;

  // Transfer captured in the setup phase
  reg              access_reg;
  reg              write_reg;
  reg              strobe_ok_reg;
  reg              mapped_reg;
  reg [G_REGS-1:0] global_sel_reg;
  reg [    CH-1:0] chain_sel_reg;
  reg [C_REGS-1:0] chain_reg_sel_reg;
  reg [DATA_W-1:0] wdata_reg;
  reg [DATA_W-1:0] rdata_reg;
  reg [ADDR_W-1:0] addr_reg;
  reg              engine_sel_reg;
  reg [DATA_W-1:0] read_value;

  // An access phase with no setup phase taken in the cycle before, as after
  // a reset, is decoded here like a setup phase with pready low.
  wire             held = rst_n & s_apb_psel & s_apb_penable & ~access_reg;
  wire             decode = setup | held;

  // A setup phase is taken in reset too, so that a transfer whose setup
  // phase is the last reset cycle completes in the first cycle after it.
  always @(posedge clk) begin
    access_reg <= decode;
    if (decode) begin
      write_reg         <= s_apb_pwrite;
      strobe_ok_reg     <= s_apb_pstrb == {STRB_W{1'b1}};
      mapped_reg        <= mapped;
      global_sel_reg    <= global_sel;
      chain_sel_reg     <= chain_sel;
      chain_reg_sel_reg <= chain_reg_sel;
      wdata_reg         <= s_apb_pwdata;
      rdata_reg         <= s_apb_pwrite ? {DATA_W{1'b0}} : read_value;
      addr_reg          <= word_addr;
      engine_sel_reg    <= engine_hit;
    end else if (!rst_n) begin
      write_reg         <= 1'b0;
      strobe_ok_reg     <= 1'b0;
      mapped_reg        <= 1'b0;
      global_sel_reg    <= {G_REGS{1'b0}};
      chain_sel_reg     <= {CH{1'b0}};
      chain_reg_sel_reg <= {C_REGS{1'b0}};
      wdata_reg         <= {DATA_W{1'b0}};
      rdata_reg         <= {DATA_W{1'b0}};
      addr_reg          <= {ADDR_W{1'b0}};
      engine_sel_reg    <= 1'b0;
    end
  end

  // Access phase checks
  // The access phase always follows the setup phase we took, so psel and
  // penable are left out here to keep the APB pins off the engine's write path.
  wire [CH-1:0] chain_rule_err;
  wire [CH-1:0] pulse_locked;
  wire access = rst_n & access_reg;
  wire tbl_err;
  wire pulse_err;

  wire          read_only = global_sel_reg[G_ID] | global_sel_reg[G_BEAT_COUNT] |
      chain_reg_sel_reg[C_ACT_STATUS];
  wire rule_err = (|chain_rule_err) | tbl_err | pulse_err;
  wire write_err = ~strobe_ok_reg | read_only | rule_err;
  wire err = ~mapped_reg | (write_reg & write_err) | (engine_sel_reg & engine_err);
  wire write_ok = access & write_reg & ~err;

  assign engine_access_addr  = addr_reg;
  assign engine_access_wdata = wdata_reg;
  assign engine_access_write = write_reg;
  assign engine_wr_en        = write_ok & engine_sel_reg;
  assign engine_rd_en        = access & ~write_reg & ~err & engine_sel_reg;

  assign s_apb_pready        = rst_n & ~held;
  assign s_apb_pslverr       = rst_n & access_reg & err;
  // Refusal is decided in the access phase, after the read data was taken
  assign s_apb_prdata        = s_apb_pslverr ? {DATA_W{1'b0}} : rdata_reg;

  wire [     G_REGS-1:0] global_wr = {G_REGS{write_ok}} & global_sel_reg;
  wire [     C_REGS-1:0] chain_reg_wr = {C_REGS{write_ok}} & chain_reg_sel_reg;

  // Table address and entry staging
  reg  [TBL_INDEX_W-1:0] tbl_index_reg;
  reg  [CHAIN_SEL_W-1:0] tbl_chain_reg;
  reg  [     HALF_W-1:0] tbl_gain_reg;
  reg  [     HALF_W-1:0] tbl_slope_reg;
  reg  [         CH-1:0] tbl_wr_en_reg;
  reg  [TBL_INDEX_W-1:0] tbl_wr_index_reg;

  wire [         CH-1:0] tbl_store;

  assign tbl_err = global_sel_reg[G_TBL_SLOPE] & (commit_busy[tbl_chain_reg] | owned[tbl_chain_reg]);

  generate
    for (k = 0; k < CH; k = k + 1) begin : g_tbl_store
      assign tbl_store[k] = global_wr[G_TBL_SLOPE] & (tbl_chain_reg == k);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      tbl_index_reg    <= {TBL_INDEX_W{1'b0}};
      tbl_chain_reg    <= {CHAIN_SEL_W{1'b0}};
      tbl_gain_reg     <= {HALF_W{1'b0}};
      tbl_slope_reg    <= {HALF_W{1'b0}};
      tbl_wr_en_reg    <= {CH{1'b0}};
      tbl_wr_index_reg <= {TBL_INDEX_W{1'b0}};
    end else begin
      if (global_wr[G_TBL_ADDR]) begin
        tbl_index_reg <= wdata_reg[`SBD_TBL_ADDR_ENTRY_LSB+:TBL_INDEX_W];
        tbl_chain_reg <= wdata_reg[`SBD_TBL_ADDR_CHAIN_LSB+:CHAIN_SEL_W];
      end else if (global_wr[G_TBL_SLOPE]) begin
        tbl_index_reg <= tbl_index_reg + 1'b1;
      end
      if (global_wr[G_TBL_GAIN]) begin
        tbl_gain_reg <= wdata_reg;
      end
      if (global_wr[G_TBL_SLOPE]) begin
        tbl_slope_reg    <= wdata_reg;
        tbl_wr_index_reg <= tbl_index_reg;
      end
      tbl_wr_en_reg <= tbl_store;
    end
  end

  assign tbl_wr_en    = tbl_wr_en_reg;
  assign tbl_wr_table = tbl_wr_index_reg[ENTRY_W+:TABLE_SEL_W];
  assign tbl_wr_entry = tbl_wr_index_reg[ENTRY_W-1:0];
  assign tbl_wr_data  = {tbl_slope_reg, tbl_gain_reg};

  // Pulse RAM access
  reg [ TAP_ADDR_W-1:0] pulse_tap_reg;
  reg [CHAIN_SEL_W-1:0] pulse_chain_reg;

  assign pulse_err = global_sel_reg[G_PULSE_DATA] & pulse_locked[pulse_chain_reg];

  // Every PULSE_DATA access steps the tap, refused writes included, except a
  // write with partial strobes, which changes nothing.
  always @(posedge clk) begin
    if (!rst_n) begin
      pulse_tap_reg   <= {TAP_ADDR_W{1'b0}};
      pulse_chain_reg <= {CHAIN_SEL_W{1'b0}};
    end else begin
      if (global_wr[G_PULSE_ADDR]) begin
        pulse_tap_reg   <= wdata_reg[`SBD_PULSE_ADDR_TAP_LSB+:TAP_ADDR_W];
        pulse_chain_reg <= wdata_reg[`SBD_PULSE_ADDR_CHAIN_LSB+:CHAIN_SEL_W];
      end else if (access & global_sel_reg[G_PULSE_DATA] & ~(write_reg & ~strobe_ok_reg)) begin
        pulse_tap_reg <= pulse_tap_reg + 1'b1;
      end
    end
  end

  generate
    for (k = 0; k < CH; k = k + 1) begin : g_pulse_wr
      assign pulse_wr_en[k] = global_wr[G_PULSE_DATA] & (pulse_chain_reg == k);
    end
  endgenerate

  assign pulse_addr    = pulse_tap_reg;
  assign pulse_wr_data = wdata_reg[PULSE_W-1:0];

  // Per-chain registers
  wire [CH*DATA_W-1:0] chain_rdata;
  wire [CH-1:0] drop_event;
  wire [CH-1:0] resid_event;

  generate
    for (k = 0; k < CH; k = k + 1) begin : g_chain
      sbd_regs_chain u_chain (
          .clk           (clk),
          .rst_n         (rst_n),
          .wr            (chain_reg_wr & {C_REGS{chain_sel_reg[k]}}),
          .sel           (chain_reg_sel_reg & {C_REGS{chain_sel_reg[k]}}),
          .wdata         (wdata_reg),
          .rule_err      (chain_rule_err[k]),
          .read_hit      (chain_sel[k]),
          .read_sel      (offset_sel),
          .read_data     (chain_rdata[k*DATA_W+:DATA_W]),
          .gen_busy      (gen_busy[k*BUSY_W+:BUSY_W]),
          .pulse_locked  (pulse_locked[k]),
          .drop1_inc     (drop1_inc[k*INC_W+:INC_W]),
          .drop2_inc     (drop2_inc[k*INC_W+:INC_W]),
          .resid_inc     (resid_inc[k*INC_W+:INC_W]),
          .drop_event    (drop_event[k]),
          .resid_event   (resid_event[k]),
          .active_bank   (active_bank[k]),
          .commit_pending(commit_pending[k]),
          .owned         (owned[k]),
          .commit_lock   (commit_lock[k]),
          .capture_window(capture_window[k]),
          .table_write   (tbl_store[k] | engine_tbl_wr_en[k]),
          .init_done     (init_done[k]),
          .shadow_drop   (shadow_drop[k]),
          .cfr_enable    (cfr_enable[k*EN_W+:EN_W]),
          .cfr_win       (cfr_win[k*WIN_W+:WIN_W]),
          .cfr_thr1      (cfr_thr1[k*THR_W+:THR_W]),
          .cfr_thr2      (cfr_thr2[k*THR_W+:THR_W]),
          .cfr_gain1     (cfr_gain1[k*GAIN_W+:GAIN_W]),
          .cfr_gain2     (cfr_gain2[k*GAIN_W+:GAIN_W]),
          .act_bypass    (act_bypass[k]),
          .act_shift     (act_shift[k*SHIFT_W+:SHIFT_W]),
          .act_taps      (act_taps[k*TAPS_W+:TAPS_W]),
          .commit_req    (commit_req[k]),
          .commit_beat   (commit_beat[k*`SBD_BEAT_CNT_W+:`SBD_BEAT_CNT_W]),
          .commit_lane   (commit_lane[k*LANE_W+:LANE_W]),
          .commit_busy   (commit_busy[k]),
          .resid_bound_sq(resid_bound_sq[k*BOUND_SQ_W+:BOUND_SQ_W])
      );
    end
  endgenerate

  // Interrupt
  reg  [IRQ_W-1:0] irq_status_reg;
  reg  [IRQ_W-1:0] irq_enable_reg;
  wire [IRQ_W-1:0] irq_event;
  wire [IRQ_W-1:0] irq_clear = global_wr[G_IRQ_STATUS] ? wdata_reg[IRQ_W-1:0] : {IRQ_W{1'b0}};

  assign irq_event[`SBD_IRQ_ACT_SAT+:CH]       = sat_pulse;
  assign irq_event[`SBD_IRQ_CFR_DROP+:CH]      = drop_event | resid_event;
  assign irq_event[`SBD_IRQ_CFR_RESID+:CH]     = resid_event;
  assign irq_event[`SBD_IRQ_LATE_COMMIT+:CH]   = commit_late;
  assign irq_event[IRQ_W-1:`SBD_IRQ_ITER_DONE] = engine_irq_event;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_enable_reg <= {IRQ_W{1'b0}};
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_event;
      if (global_wr[G_IRQ_ENABLE]) begin
        irq_enable_reg <= wdata_reg[IRQ_W-1:0];
      end
    end
  end

  // Gated with rst_n to stay low in the first reset cycle as well
  assign irq = rst_n & (|(irq_status_reg & irq_enable_reg));

  // Read data, taken in the setup phase
  reg [DATA_W-1:0] chain_read;

  always @* begin
    chain_read = {DATA_W{1'b0}};
    for (i = 0; i < CH; i = i + 1) begin
      chain_read = chain_read | chain_rdata[i*DATA_W+:DATA_W];
    end
  end

  always @* begin
    read_value = {DATA_W{1'b0}};
    case (1'b1)
      global_sel[G_ID]:         read_value = `SBD_BLOCK_ID;
      global_sel[G_BEAT_COUNT]: read_value = rst_n ? beat_count : {DATA_W{1'b0}};
      global_sel[G_IRQ_STATUS]: read_value[IRQ_W-1:0] = irq_status_reg;
      global_sel[G_IRQ_ENABLE]: read_value[IRQ_W-1:0] = irq_enable_reg;
      global_sel[G_TBL_ADDR]: begin
        read_value[`SBD_TBL_ADDR_ENTRY_LSB+:TBL_INDEX_W] = tbl_index_reg;
        read_value[`SBD_TBL_ADDR_CHAIN_LSB+:CHAIN_SEL_W] = tbl_chain_reg;
      end
      global_sel[G_TBL_GAIN]:   read_value = tbl_gain_reg;
      global_sel[G_TBL_SLOPE]:  read_value = tbl_slope_reg;
      global_sel[G_PULSE_ADDR]: begin
        read_value[`SBD_PULSE_ADDR_TAP_LSB+:TAP_ADDR_W] = pulse_tap_reg;
        read_value[`SBD_PULSE_ADDR_CHAIN_LSB+:CHAIN_SEL_W] = pulse_chain_reg;
      end
      global_sel[G_PULSE_DATA]: read_value = pulse_rd_data[pulse_chain_reg*PULSE_W+:PULSE_W];
      default:                  read_value = chain_read | engine_rdata;
    endcase
  end

endmodule
