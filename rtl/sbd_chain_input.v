`include "sbd_defs.vh"

// Input register of one chain and the accepted flag of its beat. Beats that
// were not accepted are zeroed, and the flag is delayed alongside the CFR
// stages so that it reaches the actuator input with its beat (c + 137).
module sbd_chain_input (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [`SBD_BEAT_W-1:0] s_data,
    input  wire                   s_valid,
    output wire [`SBD_BEAT_W-1:0] m_data,
    output wire                   act_valid
);

  localparam VALID_DELAY = `SBD_ACT_NAME_OFS - `SBD_IN_LAT;

  // Input register
  reg [`SBD_BEAT_W-1:0] in_data_reg;
  reg                   in_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_data_reg  <= {`SBD_BEAT_W{1'b0}};
      in_valid_reg <= 1'b0;
    end else begin
      in_data_reg  <= s_valid ? s_data : {`SBD_BEAT_W{1'b0}};
      in_valid_reg <= s_valid;
    end
  end

  // Accepted flag to the actuator input
  reg [VALID_DELAY-1:0] valid_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {VALID_DELAY{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[VALID_DELAY-2:0], in_valid_reg};
    end
  end

  assign m_data = in_data_reg;
  assign act_valid = valid_pipe_reg[VALID_DELAY-1];

endmodule
