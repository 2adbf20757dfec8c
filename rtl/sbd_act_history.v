// Beat, tap and control delay lines of one actuator, with one beat of index history
`include "sbd_defs.vh"

module sbd_act_history (
    input  wire                                             clk,
    input  wire                                             rst_n,
    input  wire [                          `SBD_BEAT_W-1:0] s_data,
    input  wire                                             s_valid,
    input  wire                                             bypass,
    input  wire [                        `SBD_TABLES*4-1:0] taps,
    input  wire                                             resid_en,
    input  wire [`SBD_LANES*(`SBD_INDEX_W+`SBD_FRAC_W)-1:0] lane_index,
    output wire [`SBD_LANES*(`SBD_INDEX_W+`SBD_FRAC_W)-1:0] prev_index,
    output wire [                        2*`SBD_BEAT_W-1:0] product_beats,
    output wire                                             power_valid,
    output wire                                             power_resid_en,
    output wire [                          `SBD_BEAT_W-1:0] last_beat,
    output wire                                             last_valid,
    output wire                                             last_bypass,
    output wire [               `SBD_TABLES*`SBD_TAP_W-1:0] index_taps,
    output wire [               `SBD_TABLES*`SBD_TAP_W-1:0] data_taps
);

  localparam LANES = `SBD_LANES;
  localparam BEAT_W = `SBD_BEAT_W;
  localparam ENTRY_W = `SBD_INDEX_W + `SBD_FRAC_W;
  localparam TABLES = `SBD_TABLES;
  localparam TAP_W = `SBD_TAP_W;
  localparam TAP_FIELD_W = 4;
  localparam FIELDS_W = TABLES * TAP_W;

  // Pipeline stages, counted in cycles after the beat is at s_data
  localparam POWER_STAGE = 2;
  localparam INDEX_STAGE = 3;
  localparam GAIN_STAGE = 6;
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

  // Taps delay lines
  // The taps travel with their beat, as the shift does, because a write may
  // come while unbypassed beats are still in flight. They are not reset,
  // since they never reach the output of another beat.
  wire [FIELDS_W-1:0] in_index_taps;
  wire [FIELDS_W-1:0] in_data_taps;

  genvar table_num;
  generate
    for (table_num = 0; table_num < TABLES; table_num = table_num + 1) begin : g_taps
      assign in_data_taps[table_num*TAP_W+:TAP_W] = taps[table_num*TAP_FIELD_W+:TAP_W];
      assign in_index_taps[table_num*TAP_W+:TAP_W] = taps[table_num*TAP_FIELD_W+TAP_W+:TAP_W];
    end
  endgenerate

  reg [FIELDS_W-1:0] index_taps_delay_reg[1:INDEX_STAGE];
  reg [FIELDS_W-1:0] data_taps_delay_reg [1:GAIN_STAGE];

  always @(posedge clk) begin
    index_taps_delay_reg[1] <= in_index_taps;
    data_taps_delay_reg[1]  <= in_data_taps;
  end

  generate
    for (stage = 2; stage <= INDEX_STAGE; stage = stage + 1) begin : g_index_taps
      always @(posedge clk) begin
        index_taps_delay_reg[stage] <= index_taps_delay_reg[stage-1];
      end
    end

    for (stage = 2; stage <= GAIN_STAGE; stage = stage + 1) begin : g_data_taps
      always @(posedge clk) begin
        data_taps_delay_reg[stage] <= data_taps_delay_reg[stage-1];
      end
    end
  endgenerate

  assign index_taps = index_taps_delay_reg[INDEX_STAGE];
  assign data_taps  = data_taps_delay_reg[GAIN_STAGE];

endmodule
