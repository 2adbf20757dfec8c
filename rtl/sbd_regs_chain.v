`include "sbd_defs.vh"
`include "sbd_regs.vh"
`include "sbd_regs_sel.vh"

// Registers of one chain: CFR and actuator settings, the commit request with
// its hold during a capture, the drop and residual counters, and the CFR
// bound. We check the access rules of the chain registers here and return
// the read data of the chain while it is addressed.
module sbd_regs_chain (
    input  wire                                        clk,
    input  wire                                        rst_n,
    input  wire [                     `SBD_CSEL_W-1:0] wr,
    input  wire [                     `SBD_CSEL_W-1:0] sel,
    input  wire [                 `SBD_APB_DATA_W-1:0] wdata,
    output wire                                        rule_err,
    input  wire                                        read_hit,
    input  wire [                     `SBD_CSEL_W-1:0] read_sel,
    output wire [                 `SBD_APB_DATA_W-1:0] read_data,
    input  wire [`SBD_CFR_CTRL_EN_W*`SBD_CFR_GENS-1:0] gen_busy,
    output wire                                        pulse_locked,
    input  wire [            $clog2(`SBD_LANES+1)-1:0] drop1_inc,
    input  wire [            $clog2(`SBD_LANES+1)-1:0] drop2_inc,
    input  wire [            $clog2(`SBD_LANES+1)-1:0] resid_inc,
    output wire                                        drop_event,
    output wire                                        resid_event,
    input  wire                                        active_bank,
    input  wire                                        commit_pending,
    input  wire                                        owned,
    input  wire                                        commit_lock,
    input  wire                                        capture_window,
    input  wire                                        table_write,
    input  wire                                        init_done,
    input  wire                                        shadow_drop,
    output wire [              `SBD_CFR_CTRL_EN_W-1:0] cfr_enable,
    output wire [             `SBD_CFR_CTRL_WIN_W-1:0] cfr_win,
    output wire [                   `SBD_SAMPLE_W-1:0] cfr_thr1,
    output wire [                   `SBD_SAMPLE_W-1:0] cfr_thr2,
    output wire [                 `SBD_CFR_GAIN_W-1:0] cfr_gain1,
    output wire [                 `SBD_CFR_GAIN_W-1:0] cfr_gain2,
    output wire                                        act_bypass,
    output wire [                    `SBD_SHIFT_W-1:0] act_shift,
    output wire [        `SBD_TABLES*2*`SBD_TAP_W-1:0] act_taps,
    output wire                                        commit_req,
    output wire [                 `SBD_BEAT_CNT_W-1:0] commit_beat,
    output wire [              `SBD_COMMIT_LANE_W-1:0] commit_lane,
    output wire                                        commit_busy,
    output wire [             2*(`SBD_SAMPLE_W+1)-1:0] resid_bound_sq
);

  localparam DATA_W = `SBD_APB_DATA_W;
  localparam EN_W = `SBD_CFR_CTRL_EN_W;
  localparam WIN_W = `SBD_CFR_CTRL_WIN_W;
  localparam THR_W = `SBD_SAMPLE_W;
  localparam GAIN_W = `SBD_CFR_GAIN_W;
  localparam INC_W = $clog2(`SBD_LANES + 1);
  localparam CNT_W = `SBD_DROP_CNT_W;
  localparam SHIFT_W = `SBD_SHIFT_W;
  localparam TAPS_W = `SBD_TABLES * 2 * `SBD_TAP_W;
  localparam LANE_W = `SBD_COMMIT_LANE_W;
  localparam BOUND_W = THR_W + 1;
  localparam BOUND_SQ_W = 2 * BOUND_W;
  localparam BOUND_SHIFT = 4;
  localparam BANKS = 2;
  localparam [LANE_W-1:0] LANES = `SBD_LANES;
  localparam STAGE1 = 0;
  localparam STAGE2 = 1;

  // Register selects
  localparam C_CFR_CTRL = `SBD_CSEL_CFR_CTRL;
  localparam C_CFR_THR1 = `SBD_CSEL_CFR_THR1;
  localparam C_CFR_THR2 = `SBD_CSEL_CFR_THR2;
  localparam C_CFR_GAIN1 = `SBD_CSEL_CFR_GAIN1;
  localparam C_CFR_GAIN2 = `SBD_CSEL_CFR_GAIN2;
  localparam C_CFR_DROP1 = `SBD_CSEL_CFR_DROP1;
  localparam C_CFR_DROP2 = `SBD_CSEL_CFR_DROP2;
  localparam C_CFR_RESID = `SBD_CSEL_CFR_RESID;
  localparam C_ACT_CTRL = `SBD_CSEL_ACT_CTRL;
  localparam C_ACT_TAPS = `SBD_CSEL_ACT_TAPS;
  localparam C_ACT_STATUS = `SBD_CSEL_ACT_STATUS;
  localparam C_COMMIT_BEAT = `SBD_CSEL_COMMIT_BEAT;
  localparam C_COMMIT = `SBD_CSEL_COMMIT;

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
  reg target_bank_reg;
  reg [BOUND_W-1:0] bound_reg;
  reg [BOUND_SQ_W-1:0] bound_sq_reg;
  reg [DATA_W-1:0] rdata;

  wire [EN_W-1:0] wr_enable = wdata[`SBD_CFR_CTRL_EN_LSB+:EN_W];
  wire [WIN_W-1:0] wr_win = wdata[`SBD_CFR_CTRL_WIN_LSB+:WIN_W];
  wire wr_bypass = wdata[`SBD_ACT_CTRL_BYPASS];
  wire [SHIFT_W-1:0] wr_shift = wdata[`SBD_ACT_CTRL_SHIFT_LSB+:SHIFT_W];
  wire [LANE_W-1:0] wr_lane = wdata[LANE_W-1:0];

  // Access rules
  wire win_change = wr_win != win_reg;
  wire shift_change = wr_shift != shift_reg;
  wire bypass_clear = bypass_reg & ~wr_bypass;
  wire active_loaded = loaded_reg[active_bank];
  wire shadow_loaded = loaded_reg[~active_bank];
  wire target_loaded = loaded_reg[target_bank_reg];

  wire ctrl_err = sel[C_CFR_CTRL] & win_change & ((|enable_reg) | (|wr_enable));
  wire stage1_err = (sel[C_CFR_THR1] | sel[C_CFR_GAIN1]) & enable_reg[STAGE1];
  wire stage2_err = (sel[C_CFR_THR2] | sel[C_CFR_GAIN2]) & enable_reg[STAGE2];
  wire taps_err = sel[C_ACT_TAPS] & (~bypass_reg | owned);
  wire shift_err = shift_change & (~(bypass_reg & wr_bypass) | owned);
  wire bypass_err = bypass_clear & (~active_loaded | (commit_busy & ~target_loaded));
  wire act_err = sel[C_ACT_CTRL] & (shift_err | bypass_err);
  wire commit_err = sel[C_COMMIT] & (commit_busy | commit_lock | (wr_lane >= LANES) |
      (~bypass_reg & ~shadow_loaded));

  assign rule_err = ctrl_err | stage1_err | stage2_err | taps_err | act_err | commit_err;
  assign pulse_locked = (|enable_reg) | (|gen_busy);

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
        thr1_reg <= wdata[THR_W-1:0];
      end
      if (wr[C_CFR_THR2]) begin
        thr2_reg <= wdata[THR_W-1:0];
      end
      if (wr[C_CFR_GAIN1]) begin
        gain1_reg <= wdata[GAIN_W-1:0];
      end
      if (wr[C_CFR_GAIN2]) begin
        gain2_reg <= wdata[GAIN_W-1:0];
      end
      if (wr[C_ACT_CTRL]) begin
        bypass_reg <= wr_bypass;
        shift_reg  <= wr_shift;
      end else if (init_done) begin
        bypass_reg <= 1'b0;
      end
      if (wr[C_ACT_TAPS]) begin
        taps_reg <= wdata[TAPS_W-1:0];
      end
      if (wr[C_COMMIT_BEAT]) begin
        commit_beat_reg <= wdata[`SBD_BEAT_CNT_W-1:0];
      end
    end
  end

  // Bank loaded flags
  always @* begin
    loaded_next = loaded_reg;
    if (wr[C_ACT_TAPS] | (wr[C_ACT_CTRL] & shift_change)) begin
      loaded_next = {BANKS{1'b0}};
    end
    if (table_write) begin
      loaded_next[~active_bank] = 1'b1;
    end
    if (shadow_drop) begin
      loaded_next[~active_bank] = 1'b0;
    end
    if (init_done) begin
      loaded_next = {BANKS{1'b1}};
    end
  end

  // Commit request. A software commit that arrives while the engine
  // captures this chain is held until the capture window has closed, so
  // no swap lands inside a capture.
  wire commit_release = commit_held_reg & ~capture_window;

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_req_reg  <= 1'b0;
      commit_held_reg <= 1'b0;
      req_beat_reg    <= {`SBD_BEAT_CNT_W{1'b0}};
      req_lane_reg    <= {LANE_W{1'b0}};
    end else begin
      commit_req_reg  <= (wr[C_COMMIT] & ~capture_window) | commit_release;
      commit_held_reg <= (wr[C_COMMIT] & capture_window) | (commit_held_reg & ~commit_release);
      if (wr[C_COMMIT]) begin
        req_beat_reg <= commit_beat_reg;
        req_lane_reg <= wr_lane;
      end
    end
  end

  assign commit_busy = commit_pending | commit_held_reg;

  // Bank a pending commit swaps to. The active bank changes three cycles
  // before the pending flag clears, so the shadow bank alone would name the
  // old bank in those cycles.
  always @(posedge clk) begin
    if (!rst_n) begin
      target_bank_reg <= 1'b1;
    end else if (!commit_busy) begin
      target_bank_reg <= ~active_bank;
    end
  end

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
      drop1_reg <= sat_add(wr[C_CFR_DROP1] ? {CNT_W{1'b0}} : drop1_reg, {1'b0, drop1_inc});
      drop2_reg <= sat_add(
          wr[C_CFR_DROP2] ? {CNT_W{1'b0}} : drop2_reg, {1'b0, drop2_inc} + {1'b0, resid_inc}
      );
      resid_reg <= sat_add(wr[C_CFR_RESID] ? {CNT_W{1'b0}} : resid_reg, {1'b0, resid_inc});
      bound_reg <= {1'b0, thr2_reg} + {{BOUND_SHIFT + 1{1'b0}}, thr2_reg[THR_W-1:BOUND_SHIFT]};
      bound_sq_reg <= bound_reg * bound_reg;
    end
  end

  assign drop_event  = (|drop1_inc) | (|drop2_inc);
  assign resid_event = |resid_inc;

  // Read data
  always @* begin
    rdata = {DATA_W{1'b0}};
    case (1'b1)
      read_sel[C_CFR_CTRL]: begin
        rdata[`SBD_CFR_CTRL_EN_LSB+:EN_W]   = enable_reg;
        rdata[`SBD_CFR_CTRL_WIN_LSB+:WIN_W] = win_reg;
      end
      read_sel[C_CFR_THR1]:    rdata[THR_W-1:0] = thr1_reg;
      read_sel[C_CFR_THR2]:    rdata[THR_W-1:0] = thr2_reg;
      read_sel[C_CFR_GAIN1]:   rdata[GAIN_W-1:0] = gain1_reg;
      read_sel[C_CFR_GAIN2]:   rdata[GAIN_W-1:0] = gain2_reg;
      read_sel[C_CFR_DROP1]:   rdata = drop1_reg;
      read_sel[C_CFR_DROP2]:   rdata = drop2_reg;
      read_sel[C_CFR_RESID]:   rdata = resid_reg;
      read_sel[C_ACT_CTRL]: begin
        rdata[`SBD_ACT_CTRL_BYPASS]             = bypass_reg;
        rdata[`SBD_ACT_CTRL_SHIFT_LSB+:SHIFT_W] = shift_reg;
      end
      read_sel[C_ACT_TAPS]:    rdata[TAPS_W-1:0] = taps_reg;
      read_sel[C_ACT_STATUS]: begin
        rdata[`SBD_ACT_STATUS_BANK]              = active_bank;
        rdata[`SBD_ACT_STATUS_PENDING]           = commit_busy;
        rdata[`SBD_ACT_STATUS_LOADED_LSB+:BANKS] = loaded_reg;
      end
      read_sel[C_COMMIT_BEAT]: rdata = commit_beat_reg;
      default:                 ;
    endcase
  end

  assign read_data = read_hit ? rdata : {DATA_W{1'b0}};

  // Outputs
  assign cfr_enable = enable_reg;
  assign cfr_win = win_reg;
  assign cfr_thr1 = thr1_reg;
  assign cfr_thr2 = thr2_reg;
  assign cfr_gain1 = gain1_reg;
  assign cfr_gain2 = gain2_reg;
  assign act_bypass = bypass_reg;
  assign act_shift = shift_reg;
  assign act_taps = taps_reg;
  assign commit_req = commit_req_reg;
  assign commit_beat = req_beat_reg;
  assign commit_lane = req_lane_reg;
  assign resid_bound_sq = bound_sq_reg;

endmodule
