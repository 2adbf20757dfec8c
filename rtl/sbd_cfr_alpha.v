`include "sbd_defs.vh"

// Alpha of both CFR stages from the shared CORDIC. The excess over the
// threshold is multiplied by the stage gain and rounded to alpha. Stage 1
// results leave one cycle later than they are ready, so that both stages
// reach their allocation at the same point of their block.
module sbd_cfr_alpha (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [`SBD_CFR_GAIN_W-1:0] gain1,
    input  wire [`SBD_CFR_GAIN_W-1:0] gain2,
    input  wire                       cordic_valid,
    input  wire                       cordic_sel,
    input  wire [  `SBD_CORDIC_W-1:0] cordic_x,
    input  wire [  `SBD_CORDIC_W-1:0] cordic_y,
    input  wire [                4:0] cordic_user,
    output wire [                1:0] result_valid,
    output wire [                9:0] result_user,
    output wire [ 4*`SBD_ALPHA_W-1:0] result_alpha
);

  localparam integer USER_W = 5;
  localparam integer ALPHA_W = `SBD_ALPHA_W;
  localparam integer CORDIC_W = `SBD_CORDIC_W;
  localparam integer GAIN_W = `SBD_CFR_GAIN_W;

  // Alpha rounding
  localparam integer PROD_W = CORDIC_W + GAIN_W + 1;
  localparam integer GAIN_SHIFT = 18;
  localparam [PROD_W-1:0] GAIN_HALF = {{(PROD_W - 1) {1'b0}}, 1'b1} << (GAIN_SHIFT - 1);
  localparam integer PROD_TOP_W = PROD_W - GAIN_SHIFT - ALPHA_W;

  // Gain multiply
  wire signed [GAIN_W:0] gain = {1'b0, cordic_sel ? gain2 : gain1};
  wire signed [CORDIC_W-1:0] excess_i = cordic_x;
  wire signed [CORDIC_W-1:0] excess_q = cordic_y;

  reg prod_valid_reg;
  reg prod_sel_reg;
  reg [USER_W-1:0] prod_user_reg;
  reg signed [PROD_W-1:0] prod_i_reg;
  reg signed [PROD_W-1:0] prod_q_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      prod_valid_reg <= 1'b0;
    end else begin
      prod_valid_reg <= cordic_valid;
    end
  end

  always @(posedge clk) begin
    prod_sel_reg <= cordic_sel;
    prod_user_reg <= cordic_user;
    prod_i_reg <= excess_i * gain;
    prod_q_reg <= excess_q * gain;
  end

  // Round to alpha
  wire [PROD_W-1:0] round_i = prod_i_reg + GAIN_HALF;
  wire [PROD_W-1:0] round_q = prod_q_reg + GAIN_HALF;
  wire [ALPHA_W-1:0] alpha_i;
  wire [ALPHA_W-1:0] alpha_q;
  wire [PROD_TOP_W-1:0] round_i_top_unused;
  wire [PROD_TOP_W-1:0] round_q_top_unused;
  wire [GAIN_SHIFT-1:0] round_i_frac_unused;
  wire [GAIN_SHIFT-1:0] round_q_frac_unused;

  assign {round_i_top_unused, alpha_i, round_i_frac_unused} = round_i;
  assign {round_q_top_unused, alpha_q, round_q_frac_unused} = round_q;

  reg round_valid_reg;
  reg round_sel_reg;
  reg [USER_W-1:0] round_user_reg;
  reg [2*ALPHA_W-1:0] round_alpha_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      round_valid_reg <= 1'b0;
    end else begin
      round_valid_reg <= prod_valid_reg;
    end
  end

  always @(posedge clk) begin
    round_sel_reg   <= prod_sel_reg;
    round_user_reg  <= prod_user_reg;
    round_alpha_reg <= {alpha_q, alpha_i};
  end

  // Stage 1 comes out one cycle early and waits
  reg pad_valid_reg;
  reg [USER_W-1:0] pad_user_reg;
  reg [2*ALPHA_W-1:0] pad_alpha_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pad_valid_reg <= 1'b0;
    end else begin
      pad_valid_reg <= round_valid_reg & ~round_sel_reg;
    end
  end

  always @(posedge clk) begin
    pad_user_reg  <= round_user_reg;
    pad_alpha_reg <= round_alpha_reg;
  end

  assign result_valid = {round_valid_reg & round_sel_reg, pad_valid_reg};
  assign result_user  = {round_user_reg, pad_user_reg};
  assign result_alpha = {round_alpha_reg, pad_alpha_reg};

endmodule
