`include "sbd_defs.vh"

// z term of e(n), scaled to the coefficient format less the rounding half
module sbd_corr_z_term #(
    parameter COEF_FRAC = 14
) (
    input  wire                            clk,
    input  wire                            in_valid,
    input  wire [      `SBD_CSAMPLE_W-1:0] z,
    output reg signed [`SBD_CSAMPLE_W:0] z_term_re,
    output reg signed [`SBD_CSAMPLE_W:0] z_term_im
);

  localparam integer Z_PART_W = `SBD_SAMPLE_W;
  localparam integer Z_W = `SBD_CSAMPLE_W;
  localparam [Z_W:0] E_HALF = 1 << (COEF_FRAC - 1);

  wire signed [Z_PART_W-1:0] z_re = z[Z_PART_W-1:0];
  wire signed [Z_PART_W-1:0] z_im = z[Z_W-1:Z_PART_W];
  wire signed [Z_W:0] z_scaled_re = {
    {(Z_W + 1 - Z_PART_W - COEF_FRAC) {z_re[Z_PART_W-1]}}, z_re, {COEF_FRAC{1'b0}}
  };
  wire signed [Z_W:0] z_scaled_im = {
    {(Z_W + 1 - Z_PART_W - COEF_FRAC) {z_im[Z_PART_W-1]}}, z_im, {COEF_FRAC{1'b0}}
  };

  always @(posedge clk) begin
    if (in_valid) begin
      z_term_re <= z_scaled_re - E_HALF;
      z_term_im <= z_scaled_im - E_HALF;
    end
  end

endmodule
