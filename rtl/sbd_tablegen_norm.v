`include "sbd_defs.vh"

// Point stage of the table generator. The order sum of a point is rounded to
// the gain G in Q14, and |G|^2 is formed and tested against the square of the
// gain limit. Both go to the reciprocal square root with G in its side band.
module sbd_tablegen_norm #(
    parameter COEF_W  = 18,
    parameter LIMIT_W = 16
) (
    input  wire                                                 clk,
    input  wire                                                 rst_n,
    input  wire                                                 sum_valid,
    input  wire [           $clog2(`SBD_TABLES)+`SBD_INDEX_W:0] sum_tag,
    input  wire [                                  COEF_W+18:0] sum_i,
    input  wire [                                  COEF_W+18:0] sum_q,
    input  wire [                                  LIMIT_W-1:0] limit,
    output wire                                                 norm_valid,
    output wire [                                 2*COEF_W+7:0] norm,
    output wire [2*COEF_W+$clog2(`SBD_TABLES)+`SBD_INDEX_W+9:0] norm_side
);

  localparam integer TABLE_W = $clog2(`SBD_TABLES);
  localparam integer POINT_W = `SBD_INDEX_W + 1;
  localparam integer POINT_TAG_W = TABLE_W + POINT_W;
  localparam integer AMP_W = 16;
  localparam integer AMP_FRAC = 15;

  // Sum in Q29 and the gain before the clamp in Q14
  localparam integer TERM_W = COEF_W + AMP_W + 1;
  localparam integer SUM_W = TERM_W + 2;
  localparam integer RAW_W = SUM_W - AMP_FRAC;
  localparam integer NORM_W = 2 * RAW_W;
  localparam integer LIMIT_SQ_W = 2 * LIMIT_W;

  localparam [SUM_W-1:0] SUM_HALF = 1 << (AMP_FRAC - 1);

  // Round
  wire [SUM_W-1:0] sum_i_round = sum_i + SUM_HALF;
  wire [SUM_W-1:0] sum_q_round = sum_q + SUM_HALF;
  wire [AMP_FRAC-1:0] sum_round_unused = sum_i_round[AMP_FRAC-1:0] ^ sum_q_round[AMP_FRAC-1:0];

  reg [4:1] point_valid_reg;
  reg [POINT_TAG_W-1:0] point_tag_reg[1:4];
  reg [RAW_W-1:0] raw_i_reg[1:4];
  reg [RAW_W-1:0] raw_q_reg[1:4];
  reg [NORM_W-1:0] square_i_reg;
  reg [NORM_W-1:0] square_q_reg;
  reg [NORM_W-1:0] norm_reg;
  reg [NORM_W-1:0] norm_delay_reg;
  reg [LIMIT_SQ_W-1:0] limit_sq_reg;
  reg over_reg;
  integer point_stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      point_valid_reg <= 4'b0000;
    end else begin
      point_valid_reg <= {point_valid_reg[3:1], sum_valid};
    end
  end

  always @(posedge clk) begin
    point_tag_reg[1] <= sum_tag;
    raw_i_reg[1]     <= sum_i_round[SUM_W-1:AMP_FRAC];
    raw_q_reg[1]     <= sum_q_round[SUM_W-1:AMP_FRAC];
    for (point_stage = 2; point_stage <= 4; point_stage = point_stage + 1) begin
      point_tag_reg[point_stage] <= point_tag_reg[point_stage-1];
      raw_i_reg[point_stage]     <= raw_i_reg[point_stage-1];
      raw_q_reg[point_stage]     <= raw_q_reg[point_stage-1];
    end

    square_i_reg   <= $signed(raw_i_reg[1]) * $signed(raw_i_reg[1]);
    square_q_reg   <= $signed(raw_q_reg[1]) * $signed(raw_q_reg[1]);
    norm_reg       <= square_i_reg + square_q_reg;
    norm_delay_reg <= norm_reg;
    limit_sq_reg   <= limit * limit;
    over_reg       <= norm_reg > {{(NORM_W - LIMIT_SQ_W) {1'b0}}, limit_sq_reg};
  end

  assign norm_valid = point_valid_reg[4];
  assign norm       = norm_delay_reg;
  assign norm_side  = {over_reg, point_tag_reg[4], raw_q_reg[4], raw_i_reg[4]};

endmodule
