// Gain, DC and reciprocal of the fit. The gain parts take the divider's
// quotients, the DC follows from the gain and the means, and the reciprocal
// W is normalised by the shift S before its two divisions. The results are
// published together at the end of a successful run.
module sbd_align_fit_result #(
    parameter VALUE_W = 18,
    parameter SHIFT_W = 6,
    parameter DIV_W   = 46,
    parameter QUOT_W  = 17,
    parameter A_W     = 21,
    parameter B_W     = 23
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire        [    2*A_W-1:0] z_mean,
    input  wire        [    2*B_W-1:0] y_mean,
    input  wire        [          1:0] num_neg,
    input  wire                        gain_i,
    input  wire                        gain_q,
    input  wire                        dc_mul,
    input  wire                        dc_add,
    input  wire                        dc_round,
    input  wire                        recip_i,
    input  wire                        recip_q,
    input  wire                        first_step,
    input  wire                        div_done,
    input  wire        [   QUOT_W-1:0] div_quotient,
    output wire        [2*VALUE_W-1:0] vnorm,
    output wire signed [          7:0] shift0,
    output wire                        recip_fits,
    input  wire        [  SHIFT_W-1:0] shift,
    output wire        [    DIV_W-1:0] recip_num,
    input  wire                        publish,
    output wire        [2*VALUE_W-1:0] gain,
    output wire        [2*VALUE_W-1:0] dc,
    output wire        [2*VALUE_W-1:0] recip,
    output wire        [  SHIFT_W-1:0] recip_shift
);

  localparam integer GA_W = VALUE_W + A_W;
  localparam integer D20_W = 42;
  localparam integer DC_SHIFT = 20;
  localparam integer V_W = 2 * VALUE_W;
  localparam signed [VALUE_W-1:0] VALUE_MAX = (1 << (VALUE_W - 1)) - 1;
  localparam signed [VALUE_W-1:0] VALUE_MIN = -(1 << (VALUE_W - 1));

  wire signed [A_W-1:0] mean_z[0:1];
  wire signed [B_W-1:0] mean_y[0:1];

  assign mean_z[0] = z_mean[A_W-1:0];
  assign mean_z[1] = z_mean[2*A_W-1:A_W];
  assign mean_y[0] = y_mean[B_W-1:0];
  assign mean_y[1] = y_mean[2*B_W-1:B_W];

  reg signed [VALUE_W-1:0] gain_reg[0:1];
  reg signed [GA_W-1:0] ga_reg[0:3];
  reg [V_W-1:0] gsq_reg[0:1];
  reg signed [D20_W-1:0] d20_reg[0:1];
  reg [V_W-1:0] vnorm_reg;
  reg [VALUE_W-1:0] gmax_reg;
  reg signed [VALUE_W-1:0] dc_reg[0:1];
  reg signed [7:0] shift0_reg;
  reg signed [VALUE_W-1:0] recip_reg[0:1];
  reg [VALUE_W-1:0] gain_out_reg[0:1];
  reg [VALUE_W-1:0] dc_out_reg[0:1];
  reg [VALUE_W-1:0] recip_out_reg[0:1];
  reg [SHIFT_W-1:0] shift_out_reg;

  wire [VALUE_W-1:0] gmag_i = gain_reg[0][VALUE_W-1] ? -gain_reg[0] : gain_reg[0];
  wire [VALUE_W-1:0] gmag_q = gain_reg[1][VALUE_W-1] ? -gain_reg[1] : gain_reg[1];
  wire [V_W-1:0] gmax_shifted = {{(V_W - VALUE_W) {1'b0}}, gmax_reg} << shift0_reg[5:0];
  wire [DIV_W-1:0] recip_num_i = {{(DIV_W - VALUE_W) {1'b0}}, gmag_i} << shift;
  wire [DIV_W-1:0] recip_num_q = {{(DIV_W - VALUE_W) {1'b0}}, gmag_q} << shift;

  // DC in 2^-20 counts
  localparam signed [D20_W-1:0] D_HALF = 1 << (DC_SHIFT - 1);
  localparam signed [D20_W-DC_SHIFT-1:0] DC_MAX = (1 << (VALUE_W - 1)) - 1;
  localparam signed [D20_W-DC_SHIFT-1:0] DC_MIN = -(1 << (VALUE_W - 1));
  wire signed [D20_W-1:0] y_scaled20[0:1];
  wire signed [D20_W-1:0] ga_ext[0:3];

  assign y_scaled20[0] = {{(D20_W - B_W - 16) {mean_y[0][B_W-1]}}, mean_y[0], 16'h0000};
  assign y_scaled20[1] = {{(D20_W - B_W - 16) {mean_y[1][B_W-1]}}, mean_y[1], 16'h0000};
  assign ga_ext[0] = {{(D20_W - GA_W) {ga_reg[0][GA_W-1]}}, ga_reg[0]};
  assign ga_ext[1] = {{(D20_W - GA_W) {ga_reg[1][GA_W-1]}}, ga_reg[1]};
  assign ga_ext[2] = {{(D20_W - GA_W) {ga_reg[2][GA_W-1]}}, ga_reg[2]};
  assign ga_ext[3] = {{(D20_W - GA_W) {ga_reg[3][GA_W-1]}}, ga_reg[3]};

  wire signed [V_W-1:0] gain_sq_i = gain_reg[0] * gain_reg[0];
  wire signed [V_W-1:0] gain_sq_q = gain_reg[1] * gain_reg[1];

  function [6:0] msb_index;
    input [V_W-1:0] value;
    integer bit_index;
    begin
      msb_index = 7'd0;
      for (bit_index = 0; bit_index < V_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          msb_index = bit_index[6:0];
        end
      end
    end
  endfunction

  function signed [VALUE_W-1:0] clamp_value;
    input signed [D20_W-DC_SHIFT-1:0] value;
    begin
      if (value > DC_MAX) begin
        clamp_value = VALUE_MAX;
      end else if (value < DC_MIN) begin
        clamp_value = VALUE_MIN;
      end else begin
        clamp_value = value[VALUE_W-1:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    if (dc_mul) begin
      ga_reg[0]  <= gain_reg[0] * mean_z[0];
      ga_reg[1]  <= gain_reg[1] * mean_z[1];
      ga_reg[2]  <= gain_reg[0] * mean_z[1];
      ga_reg[3]  <= gain_reg[1] * mean_z[0];
      gsq_reg[0] <= gain_sq_i;
      gsq_reg[1] <= gain_sq_q;
    end
    if (dc_add) begin
      d20_reg[0] <= y_scaled20[0] + D_HALF - ga_ext[0] + ga_ext[1];
      d20_reg[1] <= y_scaled20[1] + D_HALF - ga_ext[2] - ga_ext[3];
      vnorm_reg  <= gsq_reg[0] + gsq_reg[1];
      gmax_reg   <= (gmag_i > gmag_q) ? gmag_i : gmag_q;
    end
    if (dc_round) begin
      dc_reg[0] <= clamp_value(d20_reg[0][D20_W-1:DC_SHIFT]);
      dc_reg[1] <= clamp_value(d20_reg[1][D20_W-1:DC_SHIFT]);
      shift0_reg <= $signed(
          {1'b0, msb_index(vnorm_reg)}
      ) - $signed(
          {1'b0, msb_index({{(V_W - VALUE_W) {1'b0}}, gmax_reg})}
      );
    end

    // A gain part starts saturated and takes the quotient when one is asked for
    if (gain_i && first_step) begin
      gain_reg[0] <= num_neg[0] ? -VALUE_MAX : VALUE_MAX;
    end
    if (gain_q && first_step) begin
      gain_reg[1] <= num_neg[1] ? -VALUE_MAX : VALUE_MAX;
    end
    if (div_done && gain_i) begin
      gain_reg[0] <= num_neg[0] ? -$signed({1'b0, div_quotient}) : $signed({1'b0, div_quotient});
    end
    if (div_done && gain_q) begin
      gain_reg[1] <= num_neg[1] ? -$signed({1'b0, div_quotient}) : $signed({1'b0, div_quotient});
    end
    if (div_done && recip_i) begin
      recip_reg[0] <= gain_reg[0][VALUE_W-1] ? -$signed({1'b0, div_quotient}) :
          $signed({1'b0, div_quotient});
    end
    if (div_done && recip_q) begin
      recip_reg[1] <= gain_reg[1][VALUE_W-1] ? $signed({1'b0, div_quotient}) :
          -$signed({1'b0, div_quotient});
    end
  end

  assign vnorm = vnorm_reg;
  assign shift0 = shift0_reg;
  assign recip_fits = gmax_shifted < vnorm_reg;
  assign recip_num = recip_i ? recip_num_i : recip_num_q;

  // Published results
  always @(posedge clk) begin
    if (!rst_n) begin
      gain_out_reg[0] <= {VALUE_W{1'b0}};
      gain_out_reg[1] <= {VALUE_W{1'b0}};
      dc_out_reg[0] <= {VALUE_W{1'b0}};
      dc_out_reg[1] <= {VALUE_W{1'b0}};
      recip_out_reg[0] <= {VALUE_W{1'b0}};
      recip_out_reg[1] <= {VALUE_W{1'b0}};
      shift_out_reg <= {SHIFT_W{1'b0}};
    end else if (publish) begin
      gain_out_reg[0] <= gain_reg[0];
      gain_out_reg[1] <= gain_reg[1];
      dc_out_reg[0] <= dc_reg[0];
      dc_out_reg[1] <= dc_reg[1];
      recip_out_reg[0] <= recip_reg[0];
      recip_out_reg[1] <= recip_reg[1];
      shift_out_reg <= shift;
    end
  end

  assign gain = {gain_out_reg[1], gain_out_reg[0]};
  assign dc = {dc_out_reg[1], dc_out_reg[0]};
  assign recip = {recip_out_reg[1], recip_out_reg[0]};
  assign recip_shift = shift_out_reg;

endmodule
