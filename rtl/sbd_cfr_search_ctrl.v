`include "sbd_defs.vh"

// Start-up mask and CORDIC turns of the two search stages. A counter from
// reset marks each stage live from the first cycle with a real beat at its
// input, and the shared CORDIC takes the stage 2 pick in block_first cycles
// and the stage 1 pick in the others.
module sbd_cfr_search_ctrl (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         block_first,
    output wire [                  1:0] stage_live,
    input  wire [                  1:0] issue_valid,
    input  wire [2*`SBD_CSAMPLE_W-1:0] issue_data,
    input  wire [                  9:0] issue_user,
    output wire                         cordic_valid,
    output wire [  `SBD_CSAMPLE_W-1:0] cordic_data,
    output wire [                  4:0] cordic_user
);

  localparam integer CSAMPLE_W = `SBD_CSAMPLE_W;
  localparam integer USER_W = 5;

  // First cycle after reset with a real beat at each stage input
  localparam integer START_W = 7;
  localparam [START_W-1:0] S1_START = `SBD_IN_LAT;
  localparam [START_W-1:0] S2_START = `SBD_IN_LAT + `SBD_CFR_STAGE_LAT;
  localparam [START_W-1:0] START_STEP = 1;

  // After reset the first beat reaches stage 2 only in cycle 69, and until
  // then its input can carry stale delay-line data, so we treat the samples
  // of both stages as zero before their first beat.
  reg [START_W-1:0] start_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_reg <= {START_W{1'b0}};
    end else if (start_reg != S2_START) begin
      start_reg <= start_reg + START_STEP;
    end
  end

  assign stage_live = {start_reg == S2_START, start_reg >= S1_START};

  // CORDIC input
  assign cordic_valid = block_first ? issue_valid[1] : issue_valid[0];
  assign cordic_data = block_first ? issue_data[CSAMPLE_W+:CSAMPLE_W] : issue_data[0+:CSAMPLE_W];
  assign cordic_user = block_first ? issue_user[USER_W+:USER_W] : issue_user[0+:USER_W];

endmodule
