// Numerator and denominator of the fitted gain. The exact sums are scaled to
// per-sample means, and the fit steps form Den = P - |a|^2 and
// Num = C - conj(a) b, from which the gain divisions are requested.
module sbd_align_fit_gain #(
    parameter DIV_W = 46,
    parameter SZ_W  = 29,
    parameter SY_W  = 31,
    parameter PZZ_W = 45,
    parameter CZY_W = 47,
    parameter A_W   = 21,
    parameter B_W   = 23
) (
    input  wire               clk,
    input  wire               verify,
    input  wire [ 2*SZ_W-1:0] sum_z,
    input  wire [ 2*SY_W-1:0] sum_y,
    // The scaled power keeps 40 bits of the sum
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  PZZ_W-1:0] sum_pow,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [2*CZY_W-1:0] sum_cross,
    input  wire               fit_mul,
    input  wire               fit_add,
    input  wire               fit_sub,
    input  wire               gain_i,
    output wire [  2*A_W-1:0] z_mean,
    output wire [  2*B_W-1:0] y_mean,
    output wire [        1:0] num_neg,
    output wire               den_positive,
    output wire [  DIV_W-1:0] gain_num,
    output wire [  DIV_W-1:0] gain_den,
    output wire               gain_sat
);

  // Fit windows of 4096 samples, main and verify
  localparam integer FIT_LOG2 = 12;
  localparam integer VERIFY_LOG2 = 12;

  localparam integer P8_W = 41;
  localparam integer C8_W = 43;
  localparam integer AA_W = 2 * A_W;
  localparam integer AB_W = A_W + B_W;
  localparam integer DEN_W = 45;
  localparam integer NUM_W = 46;

  // Sums scaled to the per-sample mean: a = 16 mz, b = 16 my, P8 and C8 in 2^-8
  wire signed [A_W-1:0] mean_z[0:1];
  wire signed [B_W-1:0] mean_y[0:1];
  wire signed [C8_W-1:0] cross8[0:1];
  wire [P8_W-2:0] pow8_bits = verify ? sum_pow[VERIFY_LOG2-8+:P8_W-1] : sum_pow[FIT_LOG2-8+:P8_W-1];
  wire signed [DEN_W-1:0] pow8 = $signed({{(DEN_W - P8_W + 1) {1'b0}}, pow8_bits});

  // The scaled sums fit the kept widths, so their top bits are sign copies
  genvar part;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_mean
      wire signed [SZ_W-1:0] sum_z_part = sum_z[part*SZ_W+:SZ_W];
      wire signed [SY_W-1:0] sum_y_part = sum_y[part*SY_W+:SY_W];
      wire signed [CZY_W-1:0] sum_cross_part = sum_cross[part*CZY_W+:CZY_W];
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [SZ_W-1:0] z_scaled = verify
          ? (sum_z_part >>> (VERIFY_LOG2 - 4)) : (sum_z_part >>> (FIT_LOG2 - 4));
      wire signed [SY_W-1:0] y_scaled = verify
          ? (sum_y_part >>> (VERIFY_LOG2 - 4)) : (sum_y_part >>> (FIT_LOG2 - 4));
      wire signed [CZY_W-1:0] c_scaled = verify
          ? (sum_cross_part >>> (VERIFY_LOG2 - 8)) : (sum_cross_part >>> (FIT_LOG2 - 8));
      /* verilator lint_on UNUSEDSIGNAL */
      assign mean_z[part] = z_scaled[A_W-1:0];
      assign mean_y[part] = y_scaled[B_W-1:0];
      assign cross8[part] = c_scaled[C8_W-1:0];
    end
  endgenerate

  // Fit arithmetic
  reg signed [AA_W-1:0] aa_reg[0:1];
  reg signed [AB_W-1:0] ab_reg[0:3];
  reg signed [AA_W:0] asq_reg;
  reg signed [AB_W:0] conj_ab_reg[0:1];
  reg signed [DEN_W-1:0] den_reg;
  reg signed [NUM_W-1:0] num_reg[0:1];

  always @(posedge clk) begin
    if (fit_mul) begin
      aa_reg[0] <= mean_z[0] * mean_z[0];
      aa_reg[1] <= mean_z[1] * mean_z[1];
      ab_reg[0] <= mean_z[0] * mean_y[0];
      ab_reg[1] <= mean_z[1] * mean_y[1];
      ab_reg[2] <= mean_z[0] * mean_y[1];
      ab_reg[3] <= mean_z[1] * mean_y[0];
    end
    if (fit_add) begin
      asq_reg <= aa_reg[0] + aa_reg[1];
      conj_ab_reg[0] <= ab_reg[0] + ab_reg[1];
      conj_ab_reg[1] <= ab_reg[2] - ab_reg[3];
    end
    if (fit_sub) begin
      den_reg <= pow8 - {{(DEN_W - AA_W - 1) {asq_reg[AA_W]}}, asq_reg};
      num_reg[0] <= {{(NUM_W - C8_W) {cross8[0][C8_W-1]}}, cross8[0]}
          - {{(NUM_W - AB_W - 1) {conj_ab_reg[0][AB_W]}}, conj_ab_reg[0]};
      num_reg[1] <= {{(NUM_W - C8_W) {cross8[1][C8_W-1]}}, cross8[1]}
          - {{(NUM_W - AB_W - 1) {conj_ab_reg[1][AB_W]}}, conj_ab_reg[1]};
    end
  end

  // Division requests. A gain part saturates at |G| >= 2, otherwise |Num| is
  // divided by 2 Den for 17 fraction bits, which is |Num| 2^16 / Den.
  wire [NUM_W-1:0] num_mag_i = num_reg[0][NUM_W-1] ? -num_reg[0] : num_reg[0];
  wire [NUM_W-1:0] num_mag_q = num_reg[1][NUM_W-1] ? -num_reg[1] : num_reg[1];
  wire [NUM_W-1:0] den_twice = {den_reg, 1'b0};

  assign den_positive = den_reg > 0;
  assign gain_num = gain_i ? num_mag_i : num_mag_q;
  assign gain_den = den_twice;
  assign gain_sat = gain_i ? (num_mag_i >= den_twice) : (num_mag_q >= den_twice);
  assign num_neg = {num_reg[1][NUM_W-1], num_reg[0][NUM_W-1]};
  assign z_mean = {mean_z[1], mean_z[0]};
  assign y_mean = {mean_y[1], mean_y[0]};

endmodule
