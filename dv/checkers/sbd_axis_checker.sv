// Stream handshake, reset and latency checks at the top level
`include "sbd_defs.vh"

module sbd_axis_checker (
    input logic                               clk,
    input logic                               rst_n,
    input logic [            `SBD_CHAINS-1:0] tx_tvalid,
    input logic [            `SBD_CHAINS-1:0] tx_tready,
    input logic                               obs_tready,
    input logic [`SBD_CHAINS*`SBD_BEAT_W-1:0] dac_data,
    input logic [            `SBD_CHAINS-1:0] dac_valid,
    input logic [                        1:0] obs_sel
);

  localparam int CH = `SBD_CHAINS;
  localparam int LATENCY = `SBD_DP_LAT;
  localparam int AGE_W = $clog2(LATENCY + 1);

  // Cycles since the end of reset, held at LATENCY
  logic [AGE_W-1:0] age;
  logic reset_seen;
  logic [CH-1:0] accepted;
  logic [CH-1:0] accepted_pipe[LATENCY];
  logic [CH*`SBD_BEAT_W-1:0] valid_mask;

  initial reset_seen = 1'b0;

  // Plain always, because reset_seen also has an initial value
  always @(posedge clk) begin
    if (!rst_n) begin
      age <= '0;
      reset_seen <= 1'b1;
    end else if (age != AGE_W'(LATENCY)) begin
      age <= age + 1'b1;
    end
  end

  assign accepted = tx_tvalid & tx_tready;

  always_ff @(posedge clk) begin
    accepted_pipe[0] <= accepted;
    for (int i = 1; i < LATENCY; i++) begin
      accepted_pipe[i] <= accepted_pipe[i-1];
    end
  end

  always_comb begin
    for (int k = 0; k < CH; k++) begin
      valid_mask[k*`SBD_BEAT_W+:`SBD_BEAT_W] = {`SBD_BEAT_W{dac_valid[k]}};
    end
  end

  // Reset
  a_tready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> tx_tready == '0 && !obs_tready)
  else $error("tready high in reset");

  a_dac_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> dac_valid == '0 && dac_data == '0)
  else $error("DAC output active in reset");

  a_tready_low_after_reset :
  assert property (@(posedge clk) rst_n && reset_seen && age == '0 |->
      tx_tready == '0 && !obs_tready)
  else $error("tready high in the first cycle after reset");

  a_tready_high :
  assert property (@(posedge clk) rst_n && reset_seen && age != '0 |-> &tx_tready && obs_tready)
  else $error("tready low outside reset");

  // Output data
  a_data_zero_when_invalid :
  assert property (@(posedge clk) (dac_data & ~valid_mask) == '0)
  else $error("m_dac_data non-zero without m_dac_valid (valid %b)", dac_valid);

  a_obs_sel_reset :
  assert property (@(posedge clk) !rst_n || age == '0 |-> obs_sel == '0)
  else $error("m_obs_sel %0d after reset", obs_sel);

  // Beats accepted before the end of reset are lost, later ones come out
  // exactly LATENCY cycles after they were accepted.
  a_latency :
  assert property (@(posedge clk) rst_n && reset_seen |->
      dac_valid == (age == AGE_W'(LATENCY) ? accepted_pipe[LATENCY-1] : '0))
  else
    $error(
        "m_dac_valid %b does not match the beats accepted %0d cycles earlier", dac_valid, LATENCY
    );

  c_valid :
  cover property (@(posedge clk) rst_n && dac_valid != '0);
  c_gap :
  cover property (@(posedge clk) rst_n && age == AGE_W'(LATENCY) && dac_valid != '1);

endmodule
