// Memory-LUT actuator of one chain, three lanes wide, with a fixed latency of
// 11 cycles from s_data to m_data. We keep one beat of sample and index
// history for the memory taps, pick the table bank of every lane at the input
// from the commit point, carry the taps and shift with every beat, and write
// new entries only into the shadow bank.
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
  localparam ENTRY_W = `SBD_INDEX_W + `SBD_FRAC_W;
  localparam POWER_W = 2 * `SBD_SAMPLE_W;

  // Bank control
  wire [LANES-1:0] read_bank;
  wire [TABLES-1:0] table_wr_en;
  wire [`SBD_TABLE_ADDR_W-1:0] table_wr_addr;

  sbd_act_bank u_bank (
      .clk           (clk),
      .rst_n         (rst_n),
      .beat_count    (beat_count),
      .commit_req    (commit_req),
      .commit_beat   (commit_beat),
      .commit_lane   (commit_lane),
      .active_bank   (active_bank),
      .commit_pending(commit_pending),
      .commit_late   (commit_late),
      .read_bank     (read_bank),
      .tbl_wr_en     (tbl_wr_en),
      .tbl_wr_table  (tbl_wr_table),
      .tbl_wr_entry  (tbl_wr_entry),
      .table_wr_en   (table_wr_en),
      .table_wr_addr (table_wr_addr)
  );

  // Beat and index history
  wire [LANES*ENTRY_W-1:0] lane_index;
  wire [LANES*ENTRY_W-1:0] prev_index;
  wire [2*BEAT_W-1:0] product_beats;
  wire power_valid;
  wire power_resid_en;
  wire [BEAT_W-1:0] last_beat;
  wire last_valid;
  wire last_bypass;
  wire [TABLES*`SBD_TAP_W-1:0] index_taps;
  wire [TABLES*`SBD_TAP_W-1:0] data_taps;

  sbd_act_history u_history (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_data        (s_data),
      .s_valid       (s_valid),
      .bypass        (bypass),
      .taps          (taps),
      .resid_en      (resid_en),
      .lane_index    (lane_index),
      .prev_index    (prev_index),
      .product_beats (product_beats),
      .power_valid   (power_valid),
      .power_resid_en(power_resid_en),
      .last_beat     (last_beat),
      .last_valid    (last_valid),
      .last_bypass   (last_bypass),
      .index_taps    (index_taps),
      .data_taps     (data_taps)
  );

  wire [2*LANES*ENTRY_W-1:0] index_beats = {lane_index, prev_index};

  // Lanes
  wire [LANES*POWER_W-1:0] lane_power;
  wire [BEAT_W-1:0] lane_result;
  wire [LANES-1:0] lane_sat;

  genvar lane;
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
          .bank         (read_bank[lane]),
          .index_taps   (index_taps),
          .data_taps    (data_taps),
          .tbl_wr_en    (table_wr_en),
          .tbl_wr_addr  (table_wr_addr),
          .tbl_wr_data  (tbl_wr_data),
          .sample_window(sample_window),
          .result       (lane_result[lane*CSAMPLE_W+:CSAMPLE_W]),
          .result_sat   (lane_sat[lane])
      );
    end
  endgenerate

  // Output register and residual count
  sbd_act_output u_output (
      .clk           (clk),
      .rst_n         (rst_n),
      .power_valid   (power_valid),
      .power_resid_en(power_resid_en),
      .lane_power    (lane_power),
      .resid_bound_sq(resid_bound_sq),
      .last_beat     (last_beat),
      .last_valid    (last_valid),
      .last_bypass   (last_bypass),
      .lane_result   (lane_result),
      .lane_sat      (lane_sat),
      .resid_inc     (resid_inc),
      .sat_pulse     (sat_pulse),
      .m_data        (m_data),
      .m_valid       (m_valid)
  );

endmodule
