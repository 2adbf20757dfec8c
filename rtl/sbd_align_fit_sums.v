`include "sbd_defs.vh"

// Exact sums of z, y', |z|^2 and z* y' over the aligned stream of the fit.
// The sums clear at the start of a fit, and full marks the last sample of
// the window.
module sbd_align_fit_sums #(
    parameter VALUE_W = 18,
    parameter COUNT_W = 14,
    parameter SZ_W    = 29,
    parameter SY_W    = 31,
    parameter PZZ_W   = 45,
    parameter CZY_W   = 47
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [       COUNT_W-1:0] samples,
    input  wire                      clear,
    input  wire                      collect,
    input  wire                      aligned_valid,
    input  wire [`SBD_CSAMPLE_W-1:0] aligned_z,
    input  wire [     2*VALUE_W-1:0] aligned_y,
    output wire                      full,
    output wire [        2*SZ_W-1:0] sum_z,
    output wire [        2*SY_W-1:0] sum_y,
    output wire [         PZZ_W-1:0] sum_pow,
    output wire [       2*CZY_W-1:0] sum_cross
);

  localparam integer SAMPLE_W = `SBD_SAMPLE_W;
  localparam integer CP_W = SAMPLE_W + VALUE_W;

  reg fit_valid1_reg;
  reg fit_valid2_reg;
  reg [COUNT_W-1:0] fit_count_reg;
  reg [COUNT_W-1:0] fit_samples_reg;
  reg signed [CP_W-1:0] fit_prod_reg[0:3];
  reg [2*SAMPLE_W-1:0] fit_sq_reg[0:1];
  reg signed [SAMPLE_W-1:0] fit_z1_reg[0:1];
  reg signed [VALUE_W-1:0] fit_y1_reg[0:1];
  reg signed [SAMPLE_W-1:0] fit_z2_reg[0:1];
  reg signed [VALUE_W-1:0] fit_y2_reg[0:1];
  reg signed [CP_W:0] fit_cross_reg[0:1];
  reg [2*SAMPLE_W:0] fit_pow_reg;
  reg signed [SZ_W-1:0] sum_z_reg[0:1];
  reg signed [SY_W-1:0] sum_y_reg[0:1];
  reg [PZZ_W-1:0] sum_pow_reg;
  reg signed [CZY_W-1:0] sum_cross_reg[0:1];

  wire signed [SAMPLE_W-1:0] al_z_i = aligned_z[SAMPLE_W-1:0];
  wire signed [SAMPLE_W-1:0] al_z_q = aligned_z[2*SAMPLE_W-1:SAMPLE_W];
  wire signed [VALUE_W-1:0] al_y_i = aligned_y[VALUE_W-1:0];
  wire signed [VALUE_W-1:0] al_y_q = aligned_y[2*VALUE_W-1:VALUE_W];

  wire signed [2*SAMPLE_W-1:0] al_sq_i = al_z_i * al_z_i;
  wire signed [2*SAMPLE_W-1:0] al_sq_q = al_z_q * al_z_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      fit_valid1_reg <= 1'b0;
      fit_valid2_reg <= 1'b0;
    end else begin
      fit_valid1_reg <= aligned_valid && collect;
      fit_valid2_reg <= fit_valid1_reg;
    end
  end

  // Products and powers
  always @(posedge clk) begin
    fit_prod_reg[0] <= al_z_i * al_y_i;
    fit_prod_reg[1] <= al_z_q * al_y_q;
    fit_prod_reg[2] <= al_z_i * al_y_q;
    fit_prod_reg[3] <= al_z_q * al_y_i;
    fit_sq_reg[0] <= al_sq_i;
    fit_sq_reg[1] <= al_sq_q;
    fit_z1_reg[0] <= al_z_i;
    fit_z1_reg[1] <= al_z_q;
    fit_y1_reg[0] <= al_y_i;
    fit_y1_reg[1] <= al_y_q;
    fit_cross_reg[0] <= fit_prod_reg[0] + fit_prod_reg[1];
    fit_cross_reg[1] <= fit_prod_reg[2] - fit_prod_reg[3];
    fit_pow_reg <= {1'b0, fit_sq_reg[0]} + {1'b0, fit_sq_reg[1]};
    fit_z2_reg[0] <= fit_z1_reg[0];
    fit_z2_reg[1] <= fit_z1_reg[1];
    fit_y2_reg[0] <= fit_y1_reg[0];
    fit_y2_reg[1] <= fit_y1_reg[1];
  end

  // Sums
  always @(posedge clk) begin
    if (clear) begin
      fit_count_reg <= {COUNT_W{1'b0}};
      sum_z_reg[0] <= {SZ_W{1'b0}};
      sum_z_reg[1] <= {SZ_W{1'b0}};
      sum_y_reg[0] <= {SY_W{1'b0}};
      sum_y_reg[1] <= {SY_W{1'b0}};
      sum_pow_reg <= {PZZ_W{1'b0}};
      sum_cross_reg[0] <= {CZY_W{1'b0}};
      sum_cross_reg[1] <= {CZY_W{1'b0}};
    end else if (fit_valid2_reg) begin
      fit_count_reg <= fit_count_reg + 1'b1;
      sum_z_reg[0] <= sum_z_reg[0] + {{(SZ_W - SAMPLE_W) {fit_z2_reg[0][SAMPLE_W-1]}}, fit_z2_reg[0]};
      sum_z_reg[1] <= sum_z_reg[1] + {{(SZ_W - SAMPLE_W) {fit_z2_reg[1][SAMPLE_W-1]}}, fit_z2_reg[1]};
      sum_y_reg[0] <= sum_y_reg[0] + {{(SY_W - VALUE_W) {fit_y2_reg[0][VALUE_W-1]}}, fit_y2_reg[0]};
      sum_y_reg[1] <= sum_y_reg[1] + {{(SY_W - VALUE_W) {fit_y2_reg[1][VALUE_W-1]}}, fit_y2_reg[1]};
      sum_pow_reg <= sum_pow_reg + {{(PZZ_W - 2 * SAMPLE_W - 1) {1'b0}}, fit_pow_reg};
      sum_cross_reg[0] <= sum_cross_reg[0] + {{(CZY_W - CP_W - 1) {fit_cross_reg[0][CP_W]}}, fit_cross_reg[0]};
      sum_cross_reg[1] <= sum_cross_reg[1] + {{(CZY_W - CP_W - 1) {fit_cross_reg[1][CP_W]}}, fit_cross_reg[1]};
    end
    if (clear) begin
      fit_samples_reg <= samples;
    end
  end

  assign full = fit_valid2_reg && (fit_count_reg == fit_samples_reg - 1'b1);
  assign sum_z = {sum_z_reg[1], sum_z_reg[0]};
  assign sum_y = {sum_y_reg[1], sum_y_reg[0]};
  assign sum_pow = sum_pow_reg;
  assign sum_cross = {sum_cross_reg[1], sum_cross_reg[0]};

endmodule
