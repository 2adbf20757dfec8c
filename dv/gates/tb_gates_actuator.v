`timescale 1ns / 10ps
`include "sbd_defs.vh"

// Reset from X on the actuator netlist, with the lanes as empty shells
module tb_gates_actuator;

  localparam integer RESET_CYCLES = 4;
  localparam integer IDLE_CYCLES = 64;
  localparam integer CONTROL_W = 7;

  reg                          clk;
  reg                          rst_n;
  reg  [  `SBD_BEAT_CNT_W-1:0] beat_count;
  reg  [      `SBD_BEAT_W-1:0] s_data;
  reg                          s_valid;
  reg                          bypass;
  reg  [     `SBD_SHIFT_W-1:0] shift;
  reg  [    `SBD_TABLES*4-1:0] taps;
  reg                          commit_req;
  reg  [  `SBD_BEAT_CNT_W-1:0] commit_beat;
  reg  [                  1:0] commit_lane;
  reg                          tbl_wr_en;
  reg  [                  2:0] tbl_wr_table;
  reg  [     `SBD_INDEX_W-1:0] tbl_wr_entry;
  reg  [`SBD_TABLE_WORD_W-1:0] tbl_wr_data;
  reg                          resid_en;
  reg  [  2*`SBD_SAMPLE_W+1:0] resid_bound_sq;

  wire                         active_bank;
  wire                         commit_pending;
  wire                         commit_late;
  wire [                  1:0] resid_inc;
  wire                         sat_pulse;
  wire [      `SBD_BEAT_W-1:0] m_data;
  wire                         m_valid;

  sbd_actuator dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .beat_count    (beat_count),
      .s_data        (s_data),
      .s_valid       (s_valid),
      .bypass        (bypass),
      .shift         (shift),
      .taps          (taps),
      .commit_req    (commit_req),
      .commit_beat   (commit_beat),
      .commit_lane   (commit_lane),
      .active_bank   (active_bank),
      .commit_pending(commit_pending),
      .commit_late   (commit_late),
      .tbl_wr_en     (tbl_wr_en),
      .tbl_wr_table  (tbl_wr_table),
      .tbl_wr_entry  (tbl_wr_entry),
      .tbl_wr_data   (tbl_wr_data),
      .resid_en      (resid_en),
      .resid_bound_sq(resid_bound_sq),
      .resid_inc     (resid_inc),
      .sat_pulse     (sat_pulse),
      .m_data        (m_data),
      .m_valid       (m_valid)
  );

  wire [CONTROL_W-1:0] control = {
    m_valid, active_bank, commit_pending, commit_late, resid_inc, sat_pulse
  };

  always #1.526 clk = !clk;

  integer cycle;
  integer unknown;
  integer seed;

`include "tb_gates_idle.vh"

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    beat_count = {`SBD_BEAT_CNT_W{1'bx}};
    s_data = {`SBD_BEAT_W{1'bx}};
    s_valid = 1'bx;
    bypass = 1'bx;
    shift = {`SBD_SHIFT_W{1'bx}};
    taps = {`SBD_TABLES * 4{1'bx}};
    commit_req = 1'bx;
    commit_beat = {`SBD_BEAT_CNT_W{1'bx}};
    commit_lane = 2'bxx;
    tbl_wr_en = 1'bx;
    tbl_wr_table = 3'bxxx;
    tbl_wr_entry = {`SBD_INDEX_W{1'bx}};
    tbl_wr_data = {`SBD_TABLE_WORD_W{1'bx}};
    resid_en = 1'bx;
    resid_bound_sq = {2 * `SBD_SAMPLE_W + 2{1'bx}};
    unknown = 0;
    seed = 7;

    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // Idle: settings at random, no beats, commits or table writes
    beat_count = {`SBD_BEAT_CNT_W{1'b0}};
    s_valid = 1'b0;
    bypass = $random(seed);
    shift = $random(seed);
    taps = $random(seed);
    commit_req = 1'b0;
    tbl_wr_en = 1'b0;
    resid_en = $random(seed);
    resid_bound_sq = {$random(seed), $random(seed)};

    check_idle;
    $finish;
  end

endmodule
