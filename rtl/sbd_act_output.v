// Output register, saturation pulse and residual count of one actuator
`include "sbd_defs.vh"

module sbd_act_output (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  power_valid,
    input  wire                                  power_resid_en,
    input  wire [`SBD_LANES*2*`SBD_SAMPLE_W-1:0] lane_power,
    input  wire [           2*`SBD_SAMPLE_W+1:0] resid_bound_sq,
    input  wire [               `SBD_BEAT_W-1:0] last_beat,
    input  wire                                  last_valid,
    input  wire                                  last_bypass,
    input  wire [               `SBD_BEAT_W-1:0] lane_result,
    input  wire [                `SBD_LANES-1:0] lane_sat,
    output wire [                           1:0] resid_inc,
    output wire                                  sat_pulse,
    output wire [               `SBD_BEAT_W-1:0] m_data,
    output wire                                  m_valid
);

  localparam LANES = `SBD_LANES;
  localparam BEAT_W = `SBD_BEAT_W;
  localparam POWER_W = 2 * `SBD_SAMPLE_W;
  localparam BOUND_W = POWER_W + 2;

  // Stages of the power and of the output, counted from s_data of the actuator
  localparam POWER_STAGE = 2;
  localparam LAST_STAGE = `SBD_ACT_LAT - 1;

  // Residual samples
  wire [LANES-1:0] lane_resid;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_resid
      assign lane_resid[lane] = power_valid && power_resid_en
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
        m_data_reg <= last_beat;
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
