// Beat and control delay lines of one actuator, with one beat of index history
`include "sbd_defs.vh"

module sbd_act_history (
    input  wire                                             clk,
    input  wire                                             rst_n,
    input  wire [                          `SBD_BEAT_W-1:0] s_data,
    input  wire                                             s_valid,
    input  wire                                             bypass,
    input  wire                                             resid_en,
    input  wire [`SBD_LANES*(`SBD_INDEX_W+`SBD_FRAC_W)-1:0] lane_index,
    output wire [`SBD_LANES*(`SBD_INDEX_W+`SBD_FRAC_W)-1:0] prev_index,
    output wire [                        2*`SBD_BEAT_W-1:0] product_beats,
    output wire                                             power_valid,
    output wire                                             power_resid_en,
    output wire [                          `SBD_BEAT_W-1:0] last_beat,
    output wire                                             last_valid,
    output wire                                             last_bypass
);

  localparam LANES = `SBD_LANES;
  localparam BEAT_W = `SBD_BEAT_W;
  localparam ENTRY_W = `SBD_INDEX_W + `SBD_FRAC_W;

  // Pipeline stages, counted in cycles after the beat is at s_data
  localparam POWER_STAGE = 2;
  localparam PRODUCT_STAGE = 8;
  localparam LAST_STAGE = `SBD_ACT_LAT - 1;

  // Control delay lines
  reg [ LAST_STAGE:1] valid_delay_reg;
  reg [ LAST_STAGE:1] bypass_delay_reg;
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

  assign power_valid = valid_delay_reg[POWER_STAGE];
  assign power_resid_en = resid_en_delay_reg[POWER_STAGE];
  assign last_valid = valid_delay_reg[LAST_STAGE];
  assign last_bypass = bypass_delay_reg[LAST_STAGE];

  // Beat delay line. Only the first register is reset, because the beat it
  // holds after reset becomes the history of the first beat at every stage.
  reg [BEAT_W-1:0] beat_delay_reg[1:LAST_STAGE];

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_delay_reg[1] <= {BEAT_W{1'b0}};
    end else begin
      beat_delay_reg[1] <= s_data;
    end
  end

  genvar stage;
  generate
    for (stage = 2; stage <= LAST_STAGE; stage = stage + 1) begin : g_stage
      always @(posedge clk) begin
        beat_delay_reg[stage] <= beat_delay_reg[stage-1];
      end
    end
  endgenerate

  assign product_beats = {beat_delay_reg[PRODUCT_STAGE], beat_delay_reg[PRODUCT_STAGE+1]};
  assign last_beat = beat_delay_reg[LAST_STAGE];

  // Index of the previous beat
  reg [LANES*ENTRY_W-1:0] prev_index_reg;

  always @(posedge clk) begin
    prev_index_reg <= lane_index;
  end

  assign prev_index = prev_index_reg;

endmodule
