`include "sbd_defs.vh"

// Gain, DC and reciprocal fit of the alignment. We sum z, y', |z|^2 and z* y'
// exactly over the aligned stream, scale the sums to per-sample means, and
// form the numerator and denominator of the gain, the DC from the gain, and
// the normalised reciprocal W with its shift S. The divisions are done by
// the caller's divider, and the steps are strobed by its state machine.
module sbd_align_fit #(
    parameter VALUE_W = 18,
    parameter SHIFT_W = 6,
    parameter COUNT_W = 14,
    parameter DIV_W   = 46,
    parameter QUOT_W  = 17
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             verify,
    input  wire        [       COUNT_W-1:0] samples,
    input  wire                             clear,
    input  wire                             collect,
    input  wire                             aligned_valid,
    input  wire        [`SBD_CSAMPLE_W-1:0] aligned_z,
    input  wire        [     2*VALUE_W-1:0] aligned_y,
    output wire                             full,
    input  wire                             fit_mul,
    input  wire                             fit_add,
    input  wire                             fit_sub,
    input  wire                             gain_i,
    input  wire                             gain_q,
    input  wire                             dc_mul,
    input  wire                             dc_add,
    input  wire                             dc_round,
    input  wire                             recip_i,
    input  wire                             recip_q,
    input  wire                             first_step,
    input  wire                             div_done,
    input  wire        [        QUOT_W-1:0] div_quotient,
    output wire                             den_positive,
    output wire        [         DIV_W-1:0] gain_num,
    output wire        [         DIV_W-1:0] gain_den,
    output wire                             gain_sat,
    output wire        [     2*VALUE_W-1:0] vnorm,
    output wire signed [               7:0] shift0,
    output wire                             recip_fits,
    input  wire        [       SHIFT_W-1:0] shift,
    output wire        [         DIV_W-1:0] recip_num,
    input  wire                             publish,
    output wire        [     2*VALUE_W-1:0] gain,
    output wire        [     2*VALUE_W-1:0] dc,
    output wire        [     2*VALUE_W-1:0] recip,
    output wire        [       SHIFT_W-1:0] recip_shift
);

  localparam integer SAMPLE_W = `SBD_SAMPLE_W;

  // Fit windows of 4096 (main) and 2048 (verify) samples
  localparam integer FIT_LOG2 = 12;
  localparam integer VERIFY_LOG2 = 11;

  // Fit sums and their scaled forms
  localparam integer SZ_W = 29;
  localparam integer SY_W = 31;
  localparam integer PZZ_W = 45;
  localparam integer CZY_W = 47;
  localparam integer CP_W = SAMPLE_W + VALUE_W;
  localparam integer A_W = 21;
  localparam integer B_W = 23;
  localparam integer P8_W = 41;
  localparam integer C8_W = 43;
  localparam integer AA_W = 2 * A_W;
  localparam integer AB_W = A_W + B_W;
  localparam integer DEN_W = 45;
  localparam integer NUM_W = 46;
  localparam integer GA_W = VALUE_W + A_W;
  localparam integer D20_W = 42;
  localparam integer DC_SHIFT = 20;
  localparam integer V_W = 2 * VALUE_W;
  localparam signed [VALUE_W-1:0] VALUE_MAX = (1 << (VALUE_W - 1)) - 1;
  localparam signed [VALUE_W-1:0] VALUE_MIN = -(1 << (VALUE_W - 1));

  // Fit sums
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

  // Sums scaled to the per-sample mean: a = 16 mz, b = 16 my, P8 and C8 in 2^-8
  wire signed [A_W-1:0] mean_z[0:1];
  wire signed [B_W-1:0] mean_y[0:1];
  wire signed [C8_W-1:0] cross8[0:1];
  wire [P8_W-2:0] pow8_bits = verify ? sum_pow_reg[VERIFY_LOG2-8+:P8_W-1]
      : sum_pow_reg[FIT_LOG2-8+:P8_W-1];
  wire signed [DEN_W-1:0] pow8 = $signed({{(DEN_W - P8_W + 1) {1'b0}}, pow8_bits});

  // The scaled sums fit the kept widths, so their top bits are sign copies
  genvar part;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_mean
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [SZ_W-1:0] z_scaled = verify
          ? (sum_z_reg[part] >>> (VERIFY_LOG2 - 4)) : (sum_z_reg[part] >>> (FIT_LOG2 - 4));
      wire signed [SY_W-1:0] y_scaled = verify
          ? (sum_y_reg[part] >>> (VERIFY_LOG2 - 4)) : (sum_y_reg[part] >>> (FIT_LOG2 - 4));
      wire signed [CZY_W-1:0] c_scaled = verify
          ? (sum_cross_reg[part] >>> (VERIFY_LOG2 - 8)) : (sum_cross_reg[part] >>> (FIT_LOG2 - 8));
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

  wire [NUM_W-1:0] num_mag_i = num_reg[0][NUM_W-1] ? -num_reg[0] : num_reg[0];
  wire [NUM_W-1:0] num_mag_q = num_reg[1][NUM_W-1] ? -num_reg[1] : num_reg[1];
  wire [NUM_W-1:0] den_twice = {den_reg, 1'b0};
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
      gain_reg[0] <= num_reg[0][NUM_W-1] ? -VALUE_MAX : VALUE_MAX;
    end
    if (gain_q && first_step) begin
      gain_reg[1] <= num_reg[1][NUM_W-1] ? -VALUE_MAX : VALUE_MAX;
    end
    if (div_done && gain_i) begin
      gain_reg[0] <= num_reg[0][NUM_W-1] ? -$signed({1'b0, div_quotient}) :
          $signed({1'b0, div_quotient});
    end
    if (div_done && gain_q) begin
      gain_reg[1] <= num_reg[1][NUM_W-1] ? -$signed({1'b0, div_quotient}) :
          $signed({1'b0, div_quotient});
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

  // Division requests. A gain part saturates at |G| >= 2, otherwise |Num| is
  // divided by 2 Den for 17 fraction bits, which is |Num| 2^16 / Den.
  assign den_positive = den_reg > 0;
  assign gain_num = gain_i ? num_mag_i : num_mag_q;
  assign gain_den = den_twice;
  assign gain_sat = gain_i ? (num_mag_i >= den_twice) : (num_mag_q >= den_twice);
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
