// Memory-LUT actuator of one chain, three lanes wide, with a fixed latency of
// 11 cycles from s_data to m_data. We keep one beat of sample and index
// history for the memory taps, pick the table bank of every lane at the input
// from the commit point, and write new entries only into the shadow bank.
// Bypassed beats travel the same delay line, so switching bypass never shifts
// the stream.
`include "sbd_defs.vh"

module sbd_actuator (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [  `SBD_BEAT_CNT_W-1:0] beat_count,
    input  wire [      `SBD_BEAT_W-1:0] s_data,
    input  wire                         s_valid,
    input  wire                         bypass,
    input  wire [     `SBD_SHIFT_W-1:0] shift,
    input  wire [    `SBD_TABLES*4-1:0] taps,
    input  wire                         commit_req,
    input  wire [  `SBD_BEAT_CNT_W-1:0] commit_beat,
    input  wire [                  1:0] commit_lane,
    output wire                         active_bank,
    output wire                         commit_pending,
    output wire                         commit_late,
    input  wire                         tbl_wr_en,
    input  wire [                  2:0] tbl_wr_table,
    input  wire [     `SBD_INDEX_W-1:0] tbl_wr_entry,
    input  wire [`SBD_TABLE_WORD_W-1:0] tbl_wr_data,
    input  wire                         resid_en,
    input  wire [  2*`SBD_SAMPLE_W+1:0] resid_bound_sq,
    output wire [                  1:0] resid_inc,
    output wire                         sat_pulse,
    output wire [      `SBD_BEAT_W-1:0] m_data,
    output wire                         m_valid
);

  localparam LANES = `SBD_LANES;
  localparam TAPS = 4;
  localparam TABLES = `SBD_TABLES;
  localparam BEAT_W = `SBD_BEAT_W;
  localparam CSAMPLE_W = `SBD_CSAMPLE_W;
  localparam CNT_W = `SBD_BEAT_CNT_W;
  localparam LANE_W = 2;
  localparam ENTRY_W = `SBD_INDEX_W + `SBD_FRAC_W;
  localparam POWER_W = 2 * `SBD_SAMPLE_W;
  localparam BOUND_W = POWER_W + 2;
  localparam DRAIN_W = 3;

  // Pipeline stages, counted in cycles after the beat is at s_data
  localparam POWER_STAGE = 2;
  localparam INDEX_STAGE = 3;
  localparam PRODUCT_STAGE = 8;
  localparam LAST_STAGE = `SBD_ACT_LAT - 1;

  // Commit point. The pending flag lasts until the swap beat has read its
  // tables in cycle n+3, so that no table write can reach a bank it still reads.
  reg active_bank_reg;
  reg wait_reg;
  reg [CNT_W-1:0] point_beat_reg;
  reg [LANE_W-1:0] point_lane_reg;
  reg [DRAIN_W-1:0] drain_reg;
  reg commit_late_reg;

  wire commit_idle = !wait_reg && (drain_reg == {DRAIN_W{1'b0}});
  wire commit_accept = commit_req && commit_idle;
  wire [CNT_W-1:0] commit_lead = commit_beat - beat_count;
  wire commit_is_late = commit_lead[CNT_W-1];
  wire commit_is_now = commit_is_late || (commit_lead == {CNT_W{1'b0}});
  wire [LANE_W-1:0] request_lane = commit_is_late ? {LANE_W{1'b0}} : commit_lane;
  wire point_reached = wait_reg && (point_beat_reg == beat_count);
  wire swap = (commit_accept && commit_is_now) || point_reached;
  wire [LANE_W-1:0] swap_lane = commit_accept ? request_lane : point_lane_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_bank_reg <= 1'b0;
      wait_reg        <= 1'b0;
      point_beat_reg  <= {CNT_W{1'b0}};
      point_lane_reg  <= {LANE_W{1'b0}};
      drain_reg       <= {DRAIN_W{1'b0}};
      commit_late_reg <= 1'b0;
    end else begin
      active_bank_reg <= active_bank_reg ^ swap;
      drain_reg       <= {drain_reg[DRAIN_W-2:0], swap};
      commit_late_reg <= commit_accept && commit_is_late;

      if (commit_accept && !commit_is_now) begin
        wait_reg       <= 1'b1;
        point_beat_reg <= commit_beat;
        point_lane_reg <= commit_lane;
      end else if (point_reached) begin
        wait_reg <= 1'b0;
      end
    end
  end

  assign active_bank = active_bank_reg;
  assign commit_pending = commit_req || wait_reg || (drain_reg != {DRAIN_W{1'b0}});
  assign commit_late = commit_late_reg;

  // Bank of every lane of the beat at s_data
  wire [LANES-1:0] lane_bank;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane_bank
      assign lane_bank[lane] = active_bank_reg ^ (swap && (lane >= swap_lane));
    end
  endgenerate

  // Control delay lines
  reg [LANES-1:0] bank_delay_reg[1:INDEX_STAGE];
  reg [LAST_STAGE:1] valid_delay_reg;
  reg [LAST_STAGE:1] bypass_delay_reg;
  reg [POWER_STAGE:1] resid_en_delay_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_delay_reg    <= {LAST_STAGE{1'b0}};
      bypass_delay_reg   <= {LAST_STAGE{1'b0}};
      resid_en_delay_reg <= {POWER_STAGE{1'b0}};
    end else begin
      valid_delay_reg    <= {valid_delay_reg[LAST_STAGE-1:1], s_valid};
      bypass_delay_reg   <= {bypass_delay_reg[LAST_STAGE-1:1], bypass};
      resid_en_delay_reg <= {resid_en_delay_reg[POWER_STAGE-1:1], resid_en};
    end
  end

  // Beat delay line. Only the first register is reset, because the beat it
  // holds after reset becomes the history of the first beat at every stage.
  reg [BEAT_W-1:0] beat_delay_reg[1:LAST_STAGE];

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_delay_reg[1] <= {LANES{1'b0}};
      beat_delay_reg[1] <= {BEAT_W{1'b0}};
    end else begin
      bank_delay_reg[1] <= lane_bank;
      beat_delay_reg[1] <= s_data;
    end
  end

  genvar stage;
  generate
    for (stage = 2; stage <= LAST_STAGE; stage = stage + 1) begin : g_stage
      always @(posedge clk) begin
        beat_delay_reg[stage] <= beat_delay_reg[stage-1];
      end

      if (stage <= INDEX_STAGE) begin : g_bank
        always @(posedge clk) begin
          if (!rst_n) begin
            bank_delay_reg[stage] <= {LANES{1'b0}};
          end else begin
            bank_delay_reg[stage] <= bank_delay_reg[stage-1];
          end
        end
      end
    end
  endgenerate

  wire [2*BEAT_W-1:0] product_beats = {
    beat_delay_reg[PRODUCT_STAGE], beat_delay_reg[PRODUCT_STAGE+1]
  };

  // Table writes go to the shadow bank of all lanes
  wire [TABLES-1:0] table_wr_en;
  wire [`SBD_TABLE_ADDR_W-1:0] table_wr_addr = {!active_bank_reg, tbl_wr_entry};

  genvar table_num;
  generate
    for (table_num = 0; table_num < TABLES; table_num = table_num + 1) begin : g_table_wr
      assign table_wr_en[table_num] = tbl_wr_en && (tbl_wr_table == table_num);
    end
  endgenerate

  // Lanes
  wire [LANES*ENTRY_W-1:0] lane_index;
  wire [LANES*POWER_W-1:0] lane_power;
  wire [BEAT_W-1:0] lane_result;
  wire [LANES-1:0] lane_sat;

  reg [LANES*ENTRY_W-1:0] prev_index_reg;

  always @(posedge clk) begin
    prev_index_reg <= lane_index;
  end

  wire [2*LANES*ENTRY_W-1:0] index_beats = {lane_index, prev_index_reg};

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      // Window position tap m is sample 3n + lane - m, counted from lane 0 of
      // the previous beat.
      wire [  TAPS*ENTRY_W-1:0] index_window;
      wire [TAPS*CSAMPLE_W-1:0] sample_window;

      genvar tap;
      for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_window
        assign index_window[tap*ENTRY_W+:ENTRY_W] = index_beats[(LANES+lane-tap)*ENTRY_W+:ENTRY_W];
        assign sample_window[tap*CSAMPLE_W+:CSAMPLE_W] =
            product_beats[(LANES+lane-tap)*CSAMPLE_W+:CSAMPLE_W];
      end

      sbd_act_lane u_lane (
          .clk          (clk),
          .rst_n        (rst_n),
          .sample       (s_data[lane*CSAMPLE_W+:CSAMPLE_W]),
          .shift        (shift),
          .power        (lane_power[lane*POWER_W+:POWER_W]),
          .index        (lane_index[lane*ENTRY_W+:ENTRY_W]),
          .index_window (index_window),
          .bank         (bank_delay_reg[INDEX_STAGE][lane]),
          .taps         (taps),
          .tbl_wr_en    (table_wr_en),
          .tbl_wr_addr  (table_wr_addr),
          .tbl_wr_data  (tbl_wr_data),
          .sample_window(sample_window),
          .result       (lane_result[lane*CSAMPLE_W+:CSAMPLE_W]),
          .result_sat   (lane_sat[lane])
      );
    end
  endgenerate

  // Residual samples
  wire [LANES-1:0] lane_resid;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_resid
      assign lane_resid[lane] = valid_delay_reg[POWER_STAGE] && resid_en_delay_reg[POWER_STAGE]
          && ({{(BOUND_W - POWER_W) {1'b0}}, lane_power[lane*POWER_W+:POWER_W]} > resid_bound_sq);
    end
  endgenerate

  // The count is held back to leave with its beat, so that the residual
  // and saturation events of one beat reach the registers together.
  localparam RESID_DELAY = LAST_STAGE - POWER_STAGE;

  reg [1:0] resid_inc_reg[0:RESID_DELAY];
  integer resid_stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (resid_stage = 0; resid_stage <= RESID_DELAY; resid_stage = resid_stage + 1) begin
        resid_inc_reg[resid_stage] <= 2'd0;
      end
    end else begin
      resid_inc_reg[0] <= {1'b0, lane_resid[0]} + {1'b0, lane_resid[1]} + {1'b0, lane_resid[2]};
      for (resid_stage = 1; resid_stage <= RESID_DELAY; resid_stage = resid_stage + 1) begin
        resid_inc_reg[resid_stage] <= resid_inc_reg[resid_stage-1];
      end
    end
  end

  assign resid_inc = resid_inc_reg[RESID_DELAY];

  // Output register
  wire last_valid = valid_delay_reg[LAST_STAGE];
  wire last_bypass = bypass_delay_reg[LAST_STAGE];

  reg [BEAT_W-1:0] m_data_reg;
  reg m_valid_reg;
  reg sat_pulse_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_data_reg    <= {BEAT_W{1'b0}};
      m_valid_reg   <= 1'b0;
      sat_pulse_reg <= 1'b0;
    end else begin
      m_valid_reg   <= last_valid;
      sat_pulse_reg <= last_valid && !last_bypass && (lane_sat != {LANES{1'b0}});
      if (!last_valid) begin
        m_data_reg <= {BEAT_W{1'b0}};
      end else if (last_bypass) begin
        m_data_reg <= beat_delay_reg[LAST_STAGE];
      end else begin
        m_data_reg <= lane_result;
      end
    end
  end

  // Gated so that the outputs are already zero in the first cycle of reset
  assign m_data = m_data_reg & {BEAT_W{rst_n}};
  assign m_valid = m_valid_reg && rst_n;
  assign sat_pulse = sat_pulse_reg;

endmodule
