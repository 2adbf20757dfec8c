`include "sbd_defs.vh"
`include "sbd_regs.vh"

// Chain select of the adaptation engine. It picks the streams, taps, shift
// and gain limit of the chain in work, steers table writes to that chain and
// shares the correlator between the sequencer, the solver and register reads.
// The actuator input x is delayed by the actuator latency so that it meets
// the z beat of the same input beat at the capture. A verify capture shows a
// beat that passed the actuator in bypass as not valid, so the capture is
// discarded under the TDD rule.
module sbd_engine_select (
    input wire clk,
    input wire [`SBD_CHAIN_SEL_W-1:0] chain,
    input wire [`SBD_CHAINS*`SBD_BEAT_W-1:0] dac_data,
    input wire [`SBD_CHAINS-1:0] dac_valid,
    input wire [`SBD_CHAINS*`SBD_BEAT_W-1:0] act_in_data,
    input wire [`SBD_CHAINS-1:0] act_bypass,
    input wire [`SBD_CHAINS*`SBD_TABLES*2*`SBD_TAP_W-1:0] act_taps,
    input wire [`SBD_CHAINS*`SBD_SHIFT_W-1:0] act_shift,
    input wire [`SBD_CHAINS*`SBD_GAIN_LIMIT_W-1:0] gain_limit,
    input wire cap_verify,
    input wire gen_current,
    input wire [`SBD_COEF_VEC_W-1:0] coef,
    input wire [`SBD_COEF_VEC_W-1:0] coef_pending,
    input wire gen_wr_en,
    input wire seq_corr_start,
    input wire [1:0] seq_corr_op,
    input wire seq_acc_rd_en,
    input wire [`SBD_ACC_ADDR_W-1:0] seq_acc_rd_addr,
    input wire solver_corr_start,
    input wire [1:0] solver_corr_op,
    input wire solver_acc_rd_en,
    input wire [`SBD_ACC_ADDR_W-1:0] solver_acc_rd_addr,
    input wire regs_acc_rd_en,
    input wire [`SBD_ACC_ADDR_W-1:0] regs_acc_rd_addr,
    output wire [`SBD_BEAT_W-1:0] tx_beat,
    output wire tx_valid,
    output wire [`SBD_TABLES*2*`SBD_TAP_W-1:0] taps,
    output wire [`SBD_SHIFT_W-1:0] shift,
    output wire [`SBD_GAIN_LIMIT_W-1:0] limit,
    output wire [`SBD_COEF_VEC_W-1:0] gen_coef,
    output wire [`SBD_CHAINS-1:0] tbl_wr_en,
    output wire corr_start,
    output wire [1:0] corr_op,
    output wire acc_rd_en,
    output wire [`SBD_ACC_ADDR_W-1:0] acc_rd_addr
);

  localparam CH = `SBD_CHAINS;
  localparam BEAT_W = `SBD_BEAT_W;
  localparam TAPS_W = `SBD_TABLES * 2 * `SBD_TAP_W;
  localparam SHIFT_W = `SBD_SHIFT_W;
  localparam LIMIT_W = `SBD_GAIN_LIMIT_W;
  localparam X_DELAY = `SBD_ACT_LAT;

  // Streams of the chain in work
  wire [BEAT_W-1:0] z_beat = dac_data[chain*BEAT_W+:BEAT_W];

  reg [BEAT_W-1:0] x_pipe_reg[0:X_DELAY-1];
  reg [X_DELAY-1:0] bypass_pipe_reg;
  integer stage;

  always @(posedge clk) begin
    x_pipe_reg[0] <= act_in_data[chain*BEAT_W+:BEAT_W];
    for (stage = 1; stage < X_DELAY; stage = stage + 1) begin
      x_pipe_reg[stage] <= x_pipe_reg[stage-1];
    end
    bypass_pipe_reg <= {bypass_pipe_reg[X_DELAY-2:0], act_bypass[chain]};
  end

  // The verify compares y with x, which a bypassed beat makes equal whatever
  // the tables, so such a beat must not reach the verify sums
  wire x_bypassed = cap_verify && bypass_pipe_reg[X_DELAY-1];

  assign tx_beat = cap_verify ? x_pipe_reg[X_DELAY-1] : z_beat;
  assign tx_valid = dac_valid[chain] && !x_bypassed;

  // Settings of the chain in work
  assign taps = act_taps[chain*TAPS_W+:TAPS_W];
  assign shift = act_shift[chain*SHIFT_W+:SHIFT_W];
  assign limit = gain_limit[chain*LIMIT_W+:LIMIT_W];
  assign gen_coef = gen_current ? coef : coef_pending;
  assign tbl_wr_en = gen_wr_en ? {{(CH - 1) {1'b0}}, 1'b1} << chain : {CH{1'b0}};

  // Correlator requests, solver first
  assign corr_start = seq_corr_start | solver_corr_start;
  assign corr_op = solver_corr_start ? solver_corr_op : seq_corr_op;
  assign acc_rd_en = solver_acc_rd_en | seq_acc_rd_en | regs_acc_rd_en;
  assign acc_rd_addr = solver_acc_rd_en ? solver_acc_rd_addr :
      seq_acc_rd_en ? seq_acc_rd_addr : regs_acc_rd_addr;

endmodule
