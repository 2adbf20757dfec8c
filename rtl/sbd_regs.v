`include "sbd_defs.vh"
`include "sbd_regs.vh"

// APB4 register block with the per-chain settings, counters and interrupt.
// We decode the address and capture the read data in the setup phase, then
// check the access rules against the state of the access-phase cycle and
// write at the edge that ends it, so pready and pslverr never wait. Table
// and pulse writes leave here as one-cycle strobes to the chains. Engine
// registers answer through the engine port, and the chain that an iteration
// owns is closed to the software writes that would change its tables.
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
  localparam CNT_W = `SBD_DROP_CNT_W;
  localparam TAP_ADDR_W = $clog2(`SBD_CFR_TAPS);
  localparam PULSE_W = `SBD_CSAMPLE_W;
  localparam SHIFT_W = `SBD_SHIFT_W;
  localparam TAPS_W = `SBD_TABLES * 2 * `SBD_TAP_W;
  localparam LANE_W = `SBD_COMMIT_LANE_W;
  localparam TABLE_SEL_W = $clog2(`SBD_TABLES);
  localparam ENTRY_W = `SBD_INDEX_W;
  localparam TBL_INDEX_W = TABLE_SEL_W + ENTRY_W;
  localparam HALF_W = `SBD_TABLE_WORD_W / 2;
  localparam BOUND_W = THR_W + 1;
  localparam BOUND_SQ_W = 2 * BOUND_W;
  localparam BOUND_SHIFT = 4;
  localparam IRQ_W = `SBD_IRQ_W;
  localparam BANKS = 2;
  localparam [LANE_W-1:0] LANES = `SBD_LANES;
  localparam STAGE1 = 0;
  localparam STAGE2 = 1;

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
  localparam C_CFR_CTRL = 0;
  localparam C_CFR_THR1 = 1;
  localparam C_CFR_THR2 = 2;
  localparam C_CFR_GAIN1 = 3;
  localparam C_CFR_GAIN2 = 4;
  localparam C_CFR_DROP1 = 5;
  localparam C_CFR_DROP2 = 6;
  localparam C_CFR_RESID = 7;
  localparam C_ACT_CTRL = 8;
  localparam C_ACT_TAPS = 9;
  localparam C_ACT_STATUS = 10;
  localparam C_COMMIT_BEAT = 11;
  localparam C_COMMIT = 12;
  localparam C_REGS = 13;

  localparam [DATA_W-1:0] RST_ACT_CTRL = `SBD_RST_ACT_CTRL;

  // Reset value of the CFR bound square, matching the reset threshold
  localparam [THR_W-1:0] RST_THR = `SBD_RST_CFR_THR;
  localparam [BOUND_W-1:0] RST_BOUND = {1'b0, RST_THR} +
      {{BOUND_SHIFT + 1{1'b0}}, RST_THR[THR_W-1:BOUND_SHIFT]};
  localparam [BOUND_SQ_W-1:0] RST_BOUND_SQ = {{BOUND_W{1'b0}}, RST_BOUND} *
      {{BOUND_W{1'b0}}, RST_BOUND};

  function automatic [CNT_W-1:0] sat_add;
    input [CNT_W-1:0] count;
    input [INC_W:0] increment;
    reg [CNT_W:0] sum;
    begin
      sum = {1'b0, count} + {{(CNT_W - INC_W) {1'b0}}, increment};
      sat_add = sum[CNT_W] ? {CNT_W{1'b1}} : sum[CNT_W-1:0];
    end
  endfunction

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
      `SBD_REG_CFR_CTRL:    offset_sel[C_CFR_CTRL] = 1'b1;
      `SBD_REG_CFR_THR1:    offset_sel[C_CFR_THR1] = 1'b1;
      `SBD_REG_CFR_THR2:    offset_sel[C_CFR_THR2] = 1'b1;
      `SBD_REG_CFR_GAIN1:   offset_sel[C_CFR_GAIN1] = 1'b1;
      `SBD_REG_CFR_GAIN2:   offset_sel[C_CFR_GAIN2] = 1'b1;
      `SBD_REG_CFR_DROP1:   offset_sel[C_CFR_DROP1] = 1'b1;
      `SBD_REG_CFR_DROP2:   offset_sel[C_CFR_DROP2] = 1'b1;
      `SBD_REG_CFR_RESID:   offset_sel[C_CFR_RESID] = 1'b1;
      `SBD_REG_ACT_CTRL:    offset_sel[C_ACT_CTRL] = 1'b1;
      `SBD_REG_ACT_TAPS:    offset_sel[C_ACT_TAPS] = 1'b1;
      `SBD_REG_ACT_STATUS:  offset_sel[C_ACT_STATUS] = 1'b1;
      `SBD_REG_COMMIT_BEAT: offset_sel[C_COMMIT_BEAT] = 1'b1;
      `SBD_REG_COMMIT:      offset_sel[C_COMMIT] = 1'b1;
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

  always @(posedge clk) begin
    if (!rst_n) begin
      access_reg        <= 1'b0;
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
    end else begin
      access_reg <= setup;
      if (setup) begin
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
      end
    end
  end

  // Access phase checks
  wire [CH-1:0] chain_rule_err;
  wire [CH-1:0] pulse_locked;
  wire access = access_reg & s_apb_psel & s_apb_penable;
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

  assign s_apb_pready        = rst_n;
  assign s_apb_pslverr       = access_reg & err;
  assign s_apb_prdata        = rdata_reg;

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

  // Every PULSE_DATA access steps the tap, including refused writes.
  always @(posedge clk) begin
    if (!rst_n) begin
      pulse_tap_reg   <= {TAP_ADDR_W{1'b0}};
      pulse_chain_reg <= {CHAIN_SEL_W{1'b0}};
    end else begin
      if (global_wr[G_PULSE_ADDR]) begin
        pulse_tap_reg   <= wdata_reg[`SBD_PULSE_ADDR_TAP_LSB+:TAP_ADDR_W];
        pulse_chain_reg <= wdata_reg[`SBD_PULSE_ADDR_CHAIN_LSB+:CHAIN_SEL_W];
      end else if (access & global_sel_reg[G_PULSE_DATA]) begin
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
      reg [EN_W-1:0] enable_reg;
      reg [WIN_W-1:0] win_reg;
      reg [THR_W-1:0] thr1_reg;
      reg [THR_W-1:0] thr2_reg;
      reg [GAIN_W-1:0] gain1_reg;
      reg [GAIN_W-1:0] gain2_reg;
      reg [CNT_W-1:0] drop1_reg;
      reg [CNT_W-1:0] drop2_reg;
      reg [CNT_W-1:0] resid_reg;
      reg bypass_reg;
      reg [SHIFT_W-1:0] shift_reg;
      reg [TAPS_W-1:0] taps_reg;
      reg [`SBD_BEAT_CNT_W-1:0] commit_beat_reg;
      reg commit_req_reg;
      reg commit_held_reg;
      reg [`SBD_BEAT_CNT_W-1:0] req_beat_reg;
      reg [LANE_W-1:0] req_lane_reg;
      reg [BANKS-1:0] loaded_reg;
      reg [BANKS-1:0] loaded_next;
      reg [BOUND_W-1:0] bound_reg;
      reg [BOUND_SQ_W-1:0] bound_sq_reg;
      reg [DATA_W-1:0] rdata;

      wire [C_REGS-1:0] wr = chain_reg_wr & {C_REGS{chain_sel_reg[k]}};
      wire [C_REGS-1:0] sel = chain_reg_sel_reg & {C_REGS{chain_sel_reg[k]}};

      wire [EN_W-1:0] wr_enable = wdata_reg[`SBD_CFR_CTRL_EN_LSB+:EN_W];
      wire [WIN_W-1:0] wr_win = wdata_reg[`SBD_CFR_CTRL_WIN_LSB+:WIN_W];
      wire wr_bypass = wdata_reg[`SBD_ACT_CTRL_BYPASS];
      wire [SHIFT_W-1:0] wr_shift = wdata_reg[`SBD_ACT_CTRL_SHIFT_LSB+:SHIFT_W];
      wire [LANE_W-1:0] wr_lane = wdata_reg[LANE_W-1:0];

      wire [INC_W-1:0] drop1_in = drop1_inc[k*INC_W+:INC_W];
      wire [INC_W-1:0] drop2_in = drop2_inc[k*INC_W+:INC_W];
      wire [INC_W-1:0] resid_in = resid_inc[k*INC_W+:INC_W];

      // Access rules
      wire win_change = wr_win != win_reg;
      wire shift_change = wr_shift != shift_reg;
      wire bypass_clear = bypass_reg & ~wr_bypass;
      wire active_loaded = loaded_reg[active_bank[k]];

      wire ctrl_err = sel[C_CFR_CTRL] & win_change & ((|enable_reg) | (|wr_enable));
      wire stage1_err = (sel[C_CFR_THR1] | sel[C_CFR_GAIN1]) & enable_reg[STAGE1];
      wire stage2_err = (sel[C_CFR_THR2] | sel[C_CFR_GAIN2]) & enable_reg[STAGE2];
      wire taps_err = sel[C_ACT_TAPS] & (~bypass_reg | owned[k]);
      wire shift_err = shift_change & (~(bypass_reg & wr_bypass) | owned[k]);
      wire bypass_err = bypass_clear & ~active_loaded;
      wire act_err = sel[C_ACT_CTRL] & (shift_err | bypass_err);
      wire commit_err = sel[C_COMMIT] & (commit_busy[k] | commit_lock[k] | (wr_lane >= LANES));

      assign chain_rule_err[k] = ctrl_err | stage1_err | stage2_err | taps_err | act_err |
          commit_err;
      assign pulse_locked[k] = (|enable_reg) | (|gen_busy[k*BUSY_W+:BUSY_W]);

      // Settings
      always @(posedge clk) begin
        if (!rst_n) begin
          enable_reg      <= {EN_W{1'b0}};
          win_reg         <= {WIN_W{1'b0}};
          thr1_reg        <= `SBD_RST_CFR_THR;
          thr2_reg        <= `SBD_RST_CFR_THR;
          gain1_reg       <= `SBD_CFR_GAIN_UNITY;
          gain2_reg       <= `SBD_CFR_GAIN_UNITY;
          bypass_reg      <= RST_ACT_CTRL[`SBD_ACT_CTRL_BYPASS];
          shift_reg       <= RST_ACT_CTRL[`SBD_ACT_CTRL_SHIFT_LSB+:SHIFT_W];
          taps_reg        <= `SBD_RST_ACT_TAPS;
          commit_beat_reg <= {`SBD_BEAT_CNT_W{1'b0}};
        end else begin
          if (wr[C_CFR_CTRL]) begin
            enable_reg <= wr_enable;
            win_reg    <= wr_win;
          end
          if (wr[C_CFR_THR1]) begin
            thr1_reg <= wdata_reg[THR_W-1:0];
          end
          if (wr[C_CFR_THR2]) begin
            thr2_reg <= wdata_reg[THR_W-1:0];
          end
          if (wr[C_CFR_GAIN1]) begin
            gain1_reg <= wdata_reg[GAIN_W-1:0];
          end
          if (wr[C_CFR_GAIN2]) begin
            gain2_reg <= wdata_reg[GAIN_W-1:0];
          end
          if (wr[C_ACT_CTRL]) begin
            bypass_reg <= wr_bypass;
            shift_reg  <= wr_shift;
          end else if (init_done[k]) begin
            bypass_reg <= 1'b0;
          end
          if (wr[C_ACT_TAPS]) begin
            taps_reg <= wdata_reg[TAPS_W-1:0];
          end
          if (wr[C_COMMIT_BEAT]) begin
            commit_beat_reg <= wdata_reg[`SBD_BEAT_CNT_W-1:0];
          end
        end
      end

      // Bank loaded flags
      always @* begin
        loaded_next = loaded_reg;
        if (wr[C_ACT_TAPS] | (wr[C_ACT_CTRL] & shift_change)) begin
          loaded_next = {BANKS{1'b0}};
        end
        if (tbl_store[k] | engine_tbl_wr_en[k]) begin
          loaded_next[~active_bank[k]] = 1'b1;
        end
        if (init_done[k]) begin
          loaded_next = {BANKS{1'b1}};
        end
      end

      // Commit request. A software commit that arrives while the engine
      // captures this chain is held until the capture window has closed, so
      // no swap lands inside a capture.
      wire commit_release = commit_held_reg & ~capture_window[k];

      always @(posedge clk) begin
        if (!rst_n) begin
          commit_req_reg  <= 1'b0;
          commit_held_reg <= 1'b0;
          req_beat_reg    <= {`SBD_BEAT_CNT_W{1'b0}};
          req_lane_reg    <= {LANE_W{1'b0}};
        end else begin
          commit_req_reg <= (wr[C_COMMIT] & ~capture_window[k]) | commit_release;
          commit_held_reg <= (wr[C_COMMIT] & capture_window[k]) | (commit_held_reg & ~commit_release);
          if (wr[C_COMMIT]) begin
            req_beat_reg <= commit_beat_reg;
            req_lane_reg <= wr_lane;
          end
        end
      end

      assign commit_busy[k] = commit_pending[k] | commit_held_reg;

      // Commit request, counters and CFR bound
      always @(posedge clk) begin
        if (!rst_n) begin
          loaded_reg   <= {BANKS{1'b0}};
          drop1_reg    <= {CNT_W{1'b0}};
          drop2_reg    <= {CNT_W{1'b0}};
          resid_reg    <= {CNT_W{1'b0}};
          bound_reg    <= RST_BOUND;
          bound_sq_reg <= RST_BOUND_SQ;
        end else begin
          loaded_reg <= loaded_next;
          drop1_reg <= sat_add(wr[C_CFR_DROP1] ? {CNT_W{1'b0}} : drop1_reg, {1'b0, drop1_in});
          drop2_reg <= sat_add(
              wr[C_CFR_DROP2] ? {CNT_W{1'b0}} : drop2_reg, {1'b0, drop2_in} + {1'b0, resid_in}
          );
          resid_reg <= sat_add(wr[C_CFR_RESID] ? {CNT_W{1'b0}} : resid_reg, {1'b0, resid_in});
          bound_reg <= {1'b0, thr2_reg} + {{BOUND_SHIFT + 1{1'b0}}, thr2_reg[THR_W-1:BOUND_SHIFT]};
          bound_sq_reg <= bound_reg * bound_reg;
        end
      end

      assign drop_event[k]  = (|drop1_in) | (|drop2_in);
      assign resid_event[k] = |resid_in;

      // Read data
      always @* begin
        rdata = {DATA_W{1'b0}};
        case (1'b1)
          offset_sel[C_CFR_CTRL]: begin
            rdata[`SBD_CFR_CTRL_EN_LSB+:EN_W]   = enable_reg;
            rdata[`SBD_CFR_CTRL_WIN_LSB+:WIN_W] = win_reg;
          end
          offset_sel[C_CFR_THR1]:    rdata[THR_W-1:0] = thr1_reg;
          offset_sel[C_CFR_THR2]:    rdata[THR_W-1:0] = thr2_reg;
          offset_sel[C_CFR_GAIN1]:   rdata[GAIN_W-1:0] = gain1_reg;
          offset_sel[C_CFR_GAIN2]:   rdata[GAIN_W-1:0] = gain2_reg;
          offset_sel[C_CFR_DROP1]:   rdata = drop1_reg;
          offset_sel[C_CFR_DROP2]:   rdata = drop2_reg;
          offset_sel[C_CFR_RESID]:   rdata = resid_reg;
          offset_sel[C_ACT_CTRL]: begin
            rdata[`SBD_ACT_CTRL_BYPASS]             = bypass_reg;
            rdata[`SBD_ACT_CTRL_SHIFT_LSB+:SHIFT_W] = shift_reg;
          end
          offset_sel[C_ACT_TAPS]:    rdata[TAPS_W-1:0] = taps_reg;
          offset_sel[C_ACT_STATUS]: begin
            rdata[`SBD_ACT_STATUS_BANK]              = active_bank[k];
            rdata[`SBD_ACT_STATUS_PENDING]           = commit_busy[k];
            rdata[`SBD_ACT_STATUS_LOADED_LSB+:BANKS] = loaded_reg;
          end
          offset_sel[C_COMMIT_BEAT]: rdata = commit_beat_reg;
          default:                   ;
        endcase
      end

      assign chain_rdata[k*DATA_W+:DATA_W] = chain_sel[k] ? rdata : {DATA_W{1'b0}};

      // Outputs
      assign cfr_enable[k*EN_W+:EN_W] = enable_reg;
      assign cfr_win[k*WIN_W+:WIN_W] = win_reg;
      assign cfr_thr1[k*THR_W+:THR_W] = thr1_reg;
      assign cfr_thr2[k*THR_W+:THR_W] = thr2_reg;
      assign cfr_gain1[k*GAIN_W+:GAIN_W] = gain1_reg;
      assign cfr_gain2[k*GAIN_W+:GAIN_W] = gain2_reg;
      assign act_bypass[k] = bypass_reg;
      assign act_shift[k*SHIFT_W+:SHIFT_W] = shift_reg;
      assign act_taps[k*TAPS_W+:TAPS_W] = taps_reg;
      assign commit_req[k] = commit_req_reg;
      assign commit_beat[k*`SBD_BEAT_CNT_W+:`SBD_BEAT_CNT_W] = req_beat_reg;
      assign commit_lane[k*LANE_W+:LANE_W] = req_lane_reg;
      assign resid_bound_sq[k*BOUND_SQ_W+:BOUND_SQ_W] = bound_sq_reg;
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
      global_sel[G_BEAT_COUNT]: read_value = beat_count;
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
