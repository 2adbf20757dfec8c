`include "sbd_defs.vh"
`include "sbd_regs.vh"

// One transmit chain: input register, two CFR stages and the actuator.
// sbd_chain_input zeroes beats that were not accepted and carries the
// accepted flag alongside the CFR stages to the actuator input.
module sbd_chain (
    input wire clk,
    input wire rst_n,
    input wire [`SBD_BEAT_CNT_W-1:0] beat_count,
    input wire [`SBD_BEAT_W-1:0] s_data,
    input wire s_valid,
    output wire [`SBD_BEAT_W-1:0] m_data,
    output wire m_valid,
    output wire [`SBD_BEAT_W-1:0] act_in_data,
    input wire [`SBD_CFR_CTRL_EN_W-1:0] cfr_enable,
    input wire [`SBD_CFR_CTRL_WIN_W-1:0] cfr_win,
    input wire [`SBD_SAMPLE_W-1:0] cfr_thr1,
    input wire [`SBD_SAMPLE_W-1:0] cfr_thr2,
    input wire [`SBD_CFR_GAIN_W-1:0] cfr_gain1,
    input wire [`SBD_CFR_GAIN_W-1:0] cfr_gain2,
    output wire [`SBD_CFR_CTRL_EN_W*`SBD_CFR_GENS-1:0] gen_busy,
    output wire [$clog2(`SBD_LANES+1)-1:0] drop1_inc,
    output wire [$clog2(`SBD_LANES+1)-1:0] drop2_inc,
    input wire pulse_wr_en,
    input wire [$clog2(`SBD_CFR_TAPS)-1:0] pulse_addr,
    input wire [`SBD_CSAMPLE_W-1:0] pulse_wr_data,
    output wire [`SBD_CSAMPLE_W-1:0] pulse_rd_data,
    input wire act_bypass,
    input wire [`SBD_SHIFT_W-1:0] act_shift,
    input wire [`SBD_TABLES*2*`SBD_TAP_W-1:0] act_taps,
    input wire commit_req,
    input wire [`SBD_BEAT_CNT_W-1:0] commit_beat,
    input wire [`SBD_COMMIT_LANE_W-1:0] commit_lane,
    output wire active_bank,
    output wire commit_pending,
    output wire commit_late,
    input wire tbl_wr_en,
    input wire [$clog2(`SBD_TABLES)-1:0] tbl_wr_table,
    input wire [`SBD_INDEX_W-1:0] tbl_wr_entry,
    input wire [`SBD_TABLE_WORD_W-1:0] tbl_wr_data,
    input wire [2*(`SBD_SAMPLE_W+1)-1:0] resid_bound_sq,
    output wire [$clog2(`SBD_LANES+1)-1:0] resid_inc,
    output wire sat_pulse
);

  localparam GEN_SEL_W = $clog2(`SBD_CFR_GENS);
  localparam OFFSET_W = $clog2(2 * `SBD_LANES);
  localparam ALPHA_PAIR_W = 2 * `SBD_ALPHA_W;
  localparam STAGE2 = 1;

  // Input register and accepted flag
  wire [`SBD_BEAT_W-1:0] in_data;
  wire                   act_valid;

  sbd_chain_input u_input (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_data   (s_data),
      .s_valid  (s_valid),
      .m_data   (in_data),
      .act_valid(act_valid)
  );

  // The input register holds beat t - 1 in cycle t, and blocks start on even
  // beats, so a block starts whenever the cycle number is odd.
  wire                    block_first = beat_count[0];

  // CFR search
  wire                    alloc1_valid;
  wire [   GEN_SEL_W-1:0] alloc1_gen;
  wire [    OFFSET_W-1:0] alloc1_offset;
  wire [ALPHA_PAIR_W-1:0] alloc1_alpha;
  wire                    alloc2_valid;
  wire [   GEN_SEL_W-1:0] alloc2_gen;
  wire [    OFFSET_W-1:0] alloc2_offset;
  wire [ALPHA_PAIR_W-1:0] alloc2_alpha;
  wire [ `SBD_BEAT_W-1:0] mid_data;
  wire [ `SBD_BEAT_W-1:0] cfr_data;

  sbd_cfr_search u_search (
      .clk          (clk),
      .rst_n        (rst_n),
      .block_first  (block_first),
      .s1_data      (in_data),
      .s2_data      (mid_data),
      .enable       (cfr_enable),
      .win          (cfr_win),
      .thr1         (cfr_thr1),
      .thr2         (cfr_thr2),
      .gain1        (cfr_gain1),
      .gain2        (cfr_gain2),
      .alloc1_valid (alloc1_valid),
      .alloc1_gen   (alloc1_gen),
      .alloc1_offset(alloc1_offset),
      .alloc1_alpha (alloc1_alpha),
      .alloc2_valid (alloc2_valid),
      .alloc2_gen   (alloc2_gen),
      .alloc2_offset(alloc2_offset),
      .alloc2_alpha (alloc2_alpha),
      .gen_busy     (gen_busy),
      .drop1_inc    (drop1_inc),
      .drop2_inc    (drop2_inc)
  );

  // CFR cancellation
  sbd_cfr_cancel u_cancel (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_data       (in_data),
      .mid_data     (mid_data),
      .m_data       (cfr_data),
      .alloc1_valid (alloc1_valid),
      .alloc1_gen   (alloc1_gen),
      .alloc1_offset(alloc1_offset),
      .alloc1_alpha (alloc1_alpha),
      .alloc2_valid (alloc2_valid),
      .alloc2_gen   (alloc2_gen),
      .alloc2_offset(alloc2_offset),
      .alloc2_alpha (alloc2_alpha),
      .pulse_wr_en  (pulse_wr_en),
      .pulse_addr   (pulse_addr),
      .pulse_wr_data(pulse_wr_data),
      .pulse_rd_data(pulse_rd_data)
  );

  assign act_in_data = cfr_data;

  // Actuator
  sbd_actuator u_actuator (
      .clk           (clk),
      .rst_n         (rst_n),
      .beat_count    (beat_count),
      .s_data        (cfr_data),
      .s_valid       (act_valid),
      .bypass        (act_bypass),
      .shift         (act_shift),
      .taps          (act_taps),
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
      .resid_en      (cfr_enable[STAGE2]),
      .resid_bound_sq(resid_bound_sq),
      .resid_inc     (resid_inc),
      .sat_pulse     (sat_pulse),
      .m_data        (m_data),
      .m_valid       (m_valid)
  );

endmodule
