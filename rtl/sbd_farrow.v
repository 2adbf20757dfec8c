`include "sbd_defs.vh"

// Four-tap Farrow interpolator of the feedback stream. Every input sample
// shifts the window, and three advance cycles later the output holds
// y'(n) = (sum of h_k * y(n + D_int + k) + 2^13) >> 14 for the window whose
// newest sample is y(n + D_int + 2).
module sbd_farrow #(
    parameter TAPS   = 4,
    parameter COEF_W = 18,
    parameter OUT_W  = 18
) (
    input  wire                    clk,
    input  wire                    advance,
    input  wire                    in_valid,
    input  wire [2*`SBD_OBS_W-1:0] in_sample,
    input  wire [ TAPS*COEF_W-1:0] coef,
    output wire [     2*OUT_W-1:0] out_sample
);

  localparam integer OBS_W = `SBD_OBS_W;
  localparam integer PROD_W = COEF_W + OBS_W;
  localparam integer PAIR_W = PROD_W + 1;
  localparam integer SUM_W = PROD_W + 2;
  localparam integer ROUND_SHIFT = 14;
  localparam signed [SUM_W-1:0] ROUND_HALF = 1 << (ROUND_SHIFT - 1);

  genvar k, part;

  // Window, oldest tap (k = -1) in slot 0
  reg [TAPS*2*OBS_W-1:0] window_reg;

  always @(posedge clk) begin
    if (advance && in_valid) begin
      window_reg <= {in_sample, window_reg[TAPS*2*OBS_W-1:2*OBS_W]};
    end
  end

  generate
    for (part = 0; part < 2; part = part + 1) begin : g_part
      reg signed [PROD_W-1:0] prod_reg[0:TAPS-1];
      reg signed [PAIR_W-1:0] pair_reg[0:1];
      // Rounding drops the low bits, and the top bits are sign copies
      /* verilator lint_off UNUSEDSIGNAL */
      reg signed [SUM_W-1:0] sum_reg;
      /* verilator lint_on UNUSEDSIGNAL */

      // Products
      for (k = 0; k < TAPS; k = k + 1) begin : g_tap
        wire signed [COEF_W-1:0] h = coef[k*COEF_W+:COEF_W];
        wire signed [ OBS_W-1:0] y = window_reg[(2*k+part)*OBS_W+:OBS_W];

        always @(posedge clk) begin
          if (advance) begin
            prod_reg[k] <= h * y;
          end
        end
      end

      // Sums and rounding
      always @(posedge clk) begin
        if (advance) begin
          pair_reg[0] <= prod_reg[0] + prod_reg[1];
          pair_reg[1] <= prod_reg[2] + prod_reg[3];
          sum_reg <= pair_reg[0] + pair_reg[1] + ROUND_HALF;
        end
      end

      // The taps sum to about one and their magnitudes to at most 1.25, so the
      // result fits 18 bits without a clamp
      assign out_sample[part*OUT_W+:OUT_W] = sum_reg[ROUND_SHIFT+:OUT_W];
    end
  endgenerate

endmodule
