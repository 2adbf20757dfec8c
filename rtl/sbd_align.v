`include "sbd_defs.vh"

// Alignment of the feedback to the actuator output. A full run correlates the
// envelopes, takes the peak lag and its parabolic fraction, derives the Farrow
// taps, then streams the aligned pairs once to fit gain and DC from exact sums
// and to form W and S. A verify run keeps the delay and the taps and only
// refits over the verify window. The three divisions share one serial divider.
module sbd_align #(
    parameter COEF_W  = 18,
    parameter VALUE_W = 18,
    parameter SHIFT_W = 6
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             start,
    input  wire                             verify,
    input  wire        [               7:0] ratio,
    output wire                             busy,
    output wire                             done,
    output wire                             fail,
    output wire                             stream_start,
    output wire signed [              14:0] stream_z_first,
    output wire        [              13:0] stream_z_count,
    output wire signed [              14:0] stream_y_first,
    output wire        [              13:0] stream_y_count,
    input  wire                             stream_busy,
    input  wire                             z_valid,
    input  wire                             z_first,
    input  wire        [`SBD_CSAMPLE_W-1:0] z_sample,
    input  wire                             y_valid,
    input  wire        [  2*`SBD_OBS_W-1:0] y_sample,
    input  wire                             aligned_valid,
    input  wire        [`SBD_CSAMPLE_W-1:0] aligned_z,
    input  wire        [     2*VALUE_W-1:0] aligned_y,
    output wire        [               7:0] delay_int,
    output wire        [              15:0] delay_frac,
    output wire        [      4*COEF_W-1:0] farrow_coef,
    output wire        [     2*VALUE_W-1:0] gain,
    output wire        [     2*VALUE_W-1:0] dc,
    output wire        [     2*VALUE_W-1:0] recip,
    output wire        [       SHIFT_W-1:0] recip_shift
);

  localparam integer SAMPLE_W = `SBD_SAMPLE_W;
  localparam integer INDEX_W = 15;
  localparam integer COUNT_W = 14;

  // Correlation
  localparam integer ACC_W = 43;
  localparam integer LAG_W = 10;
  localparam integer LIMB_W = 26;
  localparam integer SUM_LO_W = 35;
  localparam integer SUM_HI_W = 26;
  localparam integer PASS_W = 3;
  localparam [PASS_W-1:0] PASS_LAST = 3'd4;
  localparam [COUNT_W-1:0] PASS_SAMPLES = 2112;
  localparam signed [INDEX_W-1:0] LAG_FIRST = -1;
  localparam signed [LAG_W-1:0] LAG_FIRST_W = -1;
  localparam signed [LAG_W-1:0] LAG_LAST_W = 257;
  localparam signed [LAG_W-1:0] DELAY_MAX = 255;

  // Peak-to-mean test: fail when 16 * 259 * R(d*) < ratio * sum of R
  localparam [12:0] PEAK_SCALE = 16 * 259;
  localparam integer P_LO_W = SUM_LO_W + 8;
  localparam integer P_HI_W = SUM_HI_W + 8;
  localparam integer Q_LO_W = LIMB_W + 13;
  localparam integer Q_HI_W = ACC_W - LIMB_W + 13;
  localparam integer D_LO_W = P_LO_W + 1;
  localparam integer D_HI_W = P_HI_W + 1;
  localparam integer H_W = D_HI_W + 1;

  // Fraction
  localparam integer FRAC_BITS = 15;
  localparam [4:0] FRAC_COUNT = 5'd15;
  localparam integer DIFF_W = ACC_W + 1;
  localparam integer CURV_W = ACC_W + 2;
  localparam [15:0] FRAC_HALF = 16'h8000;

  // Divider
  localparam integer DIV_W = 46;
  localparam integer QUOT_W = 17;
  localparam integer DIV_COUNT_W = 5;
  localparam [DIV_COUNT_W-1:0] GAIN_BITS = 17;
  localparam [DIV_COUNT_W-1:0] RECIP_BITS = 16;

  // Fit windows n = 8 .. 4103 (main) and 8 .. 2055 (verify)
  localparam signed [INDEX_W-1:0] FIT_FIRST = 8;
  localparam [COUNT_W-1:0] FIT_SAMPLES = 4096;
  localparam [COUNT_W-1:0] VERIFY_SAMPLES = 2048;
  localparam [COUNT_W-1:0] FARROW_EXTRA = 3;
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

  // Farrow tap generation
  localparam integer T_W = 19;
  localparam integer TP_W = 35;
  localparam integer TQ_W = TP_W - 8;
  localparam integer TX_W = TQ_W + T_W;
  localparam integer TY_W = 28;
  localparam integer TZ_W = TY_W + 24;
  localparam signed [T_W-1:0] T_ONE = 1 << 16;
  localparam signed [T_W-1:0] T_TWO = 1 << 17;
  localparam signed [23:0] SIXTH = 24'sd2796203;
  localparam [2:0] TAP_LAST = 3'd6;

  // States
  localparam [4:0] S_IDLE = 5'd0;
  localparam [4:0] S_XC_ISSUE = 5'd1;
  localparam [4:0] S_XC_WAIT = 5'd2;
  localparam [4:0] S_PEAK_MUL = 5'd3;
  localparam [4:0] S_PEAK_SUB = 5'd4;
  localparam [4:0] S_PEAK_TEST = 5'd5;
  localparam [4:0] S_FRAC_DIV = 5'd6;
  localparam [4:0] S_FRAC = 5'd7;
  localparam [4:0] S_TAPS = 5'd8;
  localparam [4:0] S_FIT_ISSUE = 5'd9;
  localparam [4:0] S_FIT_WAIT = 5'd10;
  localparam [4:0] S_FIT_MUL = 5'd11;
  localparam [4:0] S_FIT_ADD = 5'd12;
  localparam [4:0] S_FIT_SUB = 5'd13;
  localparam [4:0] S_GAIN_I = 5'd14;
  localparam [4:0] S_GAIN_Q = 5'd15;
  localparam [4:0] S_DC_MUL = 5'd16;
  localparam [4:0] S_DC_ADD = 5'd17;
  localparam [4:0] S_DC_ROUND = 5'd18;
  localparam [4:0] S_RECIP_SHIFT = 5'd19;
  localparam [4:0] S_RECIP_I = 5'd20;
  localparam [4:0] S_RECIP_Q = 5'd21;
  localparam [4:0] S_DONE = 5'd22;
  localparam [4:0] S_FAIL = 5'd23;

  reg [4:0] state_reg;
  reg verify_reg;
  reg [PASS_W-1:0] pass_reg;
  reg div_run_reg;
  reg [2:0] step_reg;
  reg done_reg;
  reg fail_reg;

  // Divider
  reg div_start_reg;
  reg [DIV_COUNT_W-1:0] div_bits_reg;
  reg [DIV_W-1:0] div_num_reg;
  reg [DIV_W-1:0] div_den_reg;
  wire div_busy;
  wire div_done;
  wire [QUOT_W-1:0] div_quotient;

  sbd_divider #(
      .WIDTH  (DIV_W),
      .QUOT_W (QUOT_W),
      .COUNT_W(DIV_COUNT_W)
  ) u_divider (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (div_start_reg),
      .bits    (div_bits_reg),
      .num     (div_num_reg),
      .den     (div_den_reg),
      .busy    (div_busy),
      .done    (div_done),
      .quotient(div_quotient)
  );

  // Correlation
  wire xcorr_clear = start && !busy && !verify;
  wire xcorr_done;
  wire signed [LAG_W-1:0] peak_lag;
  wire [ACC_W-1:0] peak_prev;
  wire [ACC_W-1:0] peak_value;
  wire [ACC_W-1:0] peak_next;
  wire [SUM_LO_W-1:0] sum_low;
  wire [SUM_HI_W-1:0] sum_high;

  sbd_xcorr #(
      .ACC_W   (ACC_W),
      .LAG_W   (LAG_W),
      .LIMB_W  (LIMB_W),
      .SUM_LO_W(SUM_LO_W),
      .SUM_HI_W(SUM_HI_W)
  ) u_xcorr (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (xcorr_clear),
      .z_valid   (z_valid),
      .z_first   (z_first),
      .z_sample  (z_sample),
      .y_valid   (y_valid),
      .y_sample  (y_sample),
      .done      (xcorr_done),
      .peak_lag  (peak_lag),
      .peak_prev (peak_prev),
      .peak_value(peak_value),
      .peak_next (peak_next),
      .sum_low   (sum_low),
      .sum_high  (sum_high)
  );

  // Peak test and fraction
  reg [P_LO_W-1:0] p_low_reg;
  reg [P_HI_W-1:0] p_high_reg;
  reg [Q_LO_W-1:0] q_low_reg;
  reg [Q_HI_W-1:0] q_high_reg;
  reg signed [D_LO_W-1:0] d_low_reg;
  reg signed [D_HI_W-1:0] d_high_reg;
  reg signed [DIFF_W-1:0] diff_reg;
  reg signed [CURV_W-1:0] curv_reg;
  reg [DIV_W-1:0] frac_num_reg;
  reg [DIV_W-1:0] frac_den_reg;
  reg frac_neg_reg;
  reg [15:0] frac_q_reg;
  reg peak_fail_reg;

  wire signed [D_LO_W-LIMB_W-1:0] d_low_top = d_low_reg[D_LO_W-1:LIMB_W];
  wire signed [H_W-1:0] peak_margin = $signed(
      {d_high_reg[D_HI_W-1], d_high_reg}
  ) + $signed(
      {{(H_W - D_LO_W + LIMB_W) {d_low_top[D_LO_W-LIMB_W-1]}}, d_low_top}
  );
  wire peak_low_rest = (d_low_reg[LIMB_W-1:0] != {LIMB_W{1'b0}});
  wire ratio_fail = (peak_margin > 0) || ((peak_margin == 0) && peak_low_rest);
  wire lag_fail = (peak_lag == LAG_FIRST_W) || (peak_lag == LAG_LAST_W);

  wire [DIFF_W-1:0] diff_mag = diff_reg[DIFF_W-1] ? -diff_reg : diff_reg;
  wire [CURV_W-1:0] curv_mag = curv_reg[CURV_W-1] ? -curv_reg : curv_reg;
  wire split_down = frac_neg_reg && (frac_q_reg != 16'd0);
  wire signed [LAG_W-1:0] split_int = split_down ? peak_lag - 1'b1 : peak_lag;
  wire [15:0] split_mu = split_down ? 16'd0 - frac_q_reg : frac_q_reg;
  wire split_fail = (split_int < 0) || (split_int > DELAY_MAX);

  // Farrow taps
  reg [7:0] delay_int_reg;
  reg [15:0] delay_frac_reg;
  reg [4*COEF_W-1:0] coef_reg;
  reg signed [T_W-1:0] t_reg;
  reg signed [T_W-1:0] t_minus1_reg;
  reg signed [T_W-1:0] t_plus1_reg;
  reg signed [T_W-1:0] t_minus2_reg;
  reg signed [T_W-1:0] two_minus_t_reg;
  reg signed [TP_W-1:0] tp_a_reg;
  reg signed [TP_W-1:0] tp_b_reg;
  reg signed [TP_W-1:0] tp_c_reg;
  reg signed [TQ_W-1:0] tq_a_reg;
  reg signed [TQ_W-1:0] tq_b_reg;
  reg signed [TQ_W-1:0] tq_c_reg;
  reg signed [TX_W-1:0] tx_reg[0:3];
  reg signed [TY_W-1:0] ty_m1_reg;
  reg signed [TY_W-1:0] ty_2_reg;
  reg signed [TZ_W-1:0] tz_m1_reg;
  reg signed [TZ_W-1:0] tz_2_reg;
  reg signed [COEF_W-1:0] tap0_reg;
  reg signed [COEF_W-1:0] tap1_reg;

  localparam signed [TP_W-1:0] TP_HALF = 1 << 7;
  localparam signed [TX_W-1:0] TX_HALF16 = 1 << 15;
  localparam signed [TX_W-1:0] TX_HALF25 = 1 << 24;
  localparam signed [TZ_W-1:0] TZ_HALF = {{(TZ_W - 32) {1'b0}}, 1'b1, 31'd0};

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
      fit_valid1_reg <= aligned_valid && (state_reg == S_FIT_WAIT);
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
    if (state_reg == S_FIT_ISSUE) begin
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
  end

  // Sums scaled to the per-sample mean: a = 16 mz, b = 16 my, P8 and C8 in 2^-8
  wire signed [A_W-1:0] mean_z[0:1];
  wire signed [B_W-1:0] mean_y[0:1];
  wire signed [C8_W-1:0] cross8[0:1];
  wire [P8_W-2:0] pow8_bits = verify_reg ? sum_pow_reg[VERIFY_LOG2-8+:P8_W-1]
      : sum_pow_reg[FIT_LOG2-8+:P8_W-1];
  wire signed [DEN_W-1:0] pow8 = $signed({{(DEN_W - P8_W + 1) {1'b0}}, pow8_bits});

  // The scaled sums fit the kept widths, so their top bits are sign copies
  genvar part;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_mean
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [SZ_W-1:0] z_scaled = verify_reg
          ? (sum_z_reg[part] >>> (VERIFY_LOG2 - 4)) : (sum_z_reg[part] >>> (FIT_LOG2 - 4));
      wire signed [SY_W-1:0] y_scaled = verify_reg
          ? (sum_y_reg[part] >>> (VERIFY_LOG2 - 4)) : (sum_y_reg[part] >>> (FIT_LOG2 - 4));
      wire signed [CZY_W-1:0] c_scaled = verify_reg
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
  reg [SHIFT_W-1:0] shift_reg;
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
  wire [DIV_W-1:0] recip_num_i = {{(DIV_W - VALUE_W) {1'b0}}, gmag_i} << shift_reg;
  wire [DIV_W-1:0] recip_num_q = {{(DIV_W - VALUE_W) {1'b0}}, gmag_q} << shift_reg;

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

  // Division request for a gain part: saturate at |G| >= 2, otherwise divide
  // |Num| by 2 Den for 17 fraction bits, which is |Num| 2^16 / Den
  wire gain_sat_i = (num_mag_i >= den_twice);
  wire gain_sat_q = (num_mag_q >= den_twice);

  // Control
  wire fit_full = fit_valid2_reg && (fit_count_reg == fit_samples_reg - 1'b1);
  reg  fit_full_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= S_IDLE;
      done_reg <= 1'b0;
      fail_reg <= 1'b0;
      div_start_reg <= 1'b0;
      div_run_reg <= 1'b0;
      fit_full_reg <= 1'b0;
      pass_reg <= {PASS_W{1'b0}};
      step_reg <= 3'd0;
      verify_reg <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      div_start_reg <= 1'b0;
      fit_full_reg <= fit_full;
      case (state_reg)
        S_IDLE: begin
          if (start) begin
            verify_reg <= verify;
            fail_reg   <= 1'b0;
            pass_reg   <= {PASS_W{1'b0}};
            state_reg  <= verify ? S_FIT_ISSUE : S_XC_ISSUE;
          end
        end
        S_XC_ISSUE: begin
          if (!stream_busy) begin
            pass_reg <= pass_reg + 1'b1;
            if (pass_reg == PASS_LAST) begin
              state_reg <= S_XC_WAIT;
            end
          end
        end
        S_XC_WAIT: begin
          if (xcorr_done) begin
            state_reg <= S_PEAK_MUL;
          end
        end
        S_PEAK_MUL: state_reg <= S_PEAK_SUB;
        S_PEAK_SUB: state_reg <= S_PEAK_TEST;
        S_PEAK_TEST: begin
          peak_fail_reg <= ratio_fail || lag_fail;
          div_run_reg   <= 1'b0;
          if (frac_den_reg == {DIV_W{1'b0}}) begin
            frac_q_reg <= 16'd0;
          end else if (frac_num_reg >= frac_den_reg) begin
            frac_q_reg <= FRAC_HALF;
          end else begin
            div_start_reg <= 1'b1;
            div_bits_reg  <= FRAC_COUNT;
            div_num_reg   <= frac_num_reg;
            div_den_reg   <= frac_den_reg;
            div_run_reg   <= 1'b1;
          end
          state_reg <= S_FRAC_DIV;
        end
        S_FRAC_DIV: begin
          if (div_done) begin
            frac_q_reg <= {1'b0, div_quotient[FRAC_BITS-1:0]};
          end
          if (div_done || (!div_run_reg && !div_start_reg)) begin
            state_reg <= S_FRAC;
          end
        end
        S_FRAC: begin
          if (peak_fail_reg || split_fail) begin
            state_reg <= S_FAIL;
          end else begin
            delay_int_reg <= split_int[7:0];
            delay_frac_reg <= split_mu;
            step_reg <= 3'd0;
            state_reg <= S_TAPS;
          end
        end
        S_TAPS: begin
          step_reg <= step_reg + 1'b1;
          if (step_reg == TAP_LAST) begin
            state_reg <= S_FIT_ISSUE;
          end
        end
        S_FIT_ISSUE: begin
          if (!stream_busy) begin
            state_reg <= S_FIT_WAIT;
          end
        end
        S_FIT_WAIT: begin
          if (fit_full_reg) begin
            state_reg <= S_FIT_MUL;
          end
        end
        S_FIT_MUL: state_reg <= S_FIT_ADD;
        S_FIT_ADD: state_reg <= S_FIT_SUB;
        S_FIT_SUB: begin
          step_reg  <= 3'd0;
          state_reg <= S_GAIN_I;
        end
        S_GAIN_I, S_GAIN_Q: begin
          // Step 0 issues the division, step 1 waits for it
          if (step_reg == 3'd0) begin
            if (den_reg <= 0) begin
              state_reg <= S_FAIL;
            end else begin
              div_bits_reg <= GAIN_BITS;
              div_den_reg <= den_twice;
              div_num_reg <= (state_reg == S_GAIN_I) ? num_mag_i : num_mag_q;
              div_start_reg <= !((state_reg == S_GAIN_I) ? gain_sat_i : gain_sat_q);
              step_reg <= 3'd1;
            end
          end else if (!div_start_reg && !div_busy) begin
            step_reg  <= 3'd0;
            state_reg <= (state_reg == S_GAIN_I) ? S_GAIN_Q : S_DC_MUL;
          end
        end
        S_DC_MUL: state_reg <= S_DC_ADD;
        S_DC_ADD: state_reg <= S_DC_ROUND;
        S_DC_ROUND: state_reg <= S_RECIP_SHIFT;
        S_RECIP_SHIFT: begin
          if ((vnorm_reg == {V_W{1'b0}}) || (shift0_reg < 0)) begin
            state_reg <= S_FAIL;
          end else if (gmax_shifted < vnorm_reg) begin
            shift_reg <= shift0_reg[SHIFT_W-1:0];
            step_reg  <= 3'd0;
            state_reg <= S_RECIP_I;
          end else if (shift0_reg == 0) begin
            state_reg <= S_FAIL;
          end else begin
            shift_reg <= shift0_reg[SHIFT_W-1:0] - 1'b1;
            step_reg  <= 3'd0;
            state_reg <= S_RECIP_I;
          end
        end
        S_RECIP_I, S_RECIP_Q: begin
          if (step_reg == 3'd0) begin
            div_bits_reg <= RECIP_BITS;
            div_den_reg <= {{(DIV_W - V_W) {1'b0}}, vnorm_reg};
            div_num_reg <= (state_reg == S_RECIP_I) ? recip_num_i : recip_num_q;
            div_start_reg <= 1'b1;
            step_reg <= 3'd1;
          end else if (!div_start_reg && !div_busy) begin
            step_reg  <= 3'd0;
            state_reg <= (state_reg == S_RECIP_I) ? S_RECIP_Q : S_DONE;
          end
        end
        S_DONE: begin
          done_reg  <= 1'b1;
          state_reg <= S_IDLE;
        end
        S_FAIL: begin
          done_reg  <= 1'b1;
          fail_reg  <= 1'b1;
          state_reg <= S_IDLE;
        end
        default: state_reg <= S_IDLE;
      endcase
    end
  end

  // Peak test and fraction datapath
  always @(posedge clk) begin
    if (state_reg == S_PEAK_MUL) begin
      p_low_reg <= ratio * sum_low;
      p_high_reg <= ratio * sum_high;
      q_low_reg <= PEAK_SCALE * peak_value[LIMB_W-1:0];
      q_high_reg <= PEAK_SCALE * peak_value[ACC_W-1:LIMB_W];
      diff_reg <= $signed({1'b0, peak_prev}) - $signed({1'b0, peak_next});
      curv_reg <= $signed(
          {2'b00, peak_prev}
      ) + $signed(
          {2'b00, peak_next}
      ) - $signed(
          {1'b0, peak_value, 1'b0}
      );
    end
    if (state_reg == S_PEAK_SUB) begin
      d_low_reg <= $signed({1'b0, p_low_reg}) - $signed({{(D_LO_W - Q_LO_W) {1'b0}}, q_low_reg});
      d_high_reg <= $signed({1'b0, p_high_reg}) - $signed({{(D_HI_W - Q_HI_W) {1'b0}}, q_high_reg});
      frac_num_reg <= {{(DIV_W - DIFF_W) {1'b0}}, diff_mag};
      frac_den_reg <= {{(DIV_W - CURV_W) {1'b0}}, curv_mag};
      frac_neg_reg <= diff_reg[DIFF_W-1] ^ curv_reg[CURV_W-1];
    end
  end

  // Rounding drops the low bits, and the taps are far inside the kept range
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [TP_W-1:0] tp_a_round = tp_a_reg + TP_HALF;
  wire signed [TP_W-1:0] tp_b_round = tp_b_reg + TP_HALF;
  wire signed [TP_W-1:0] tp_c_round = tp_c_reg + TP_HALF;
  wire signed [TX_W-1:0] tx_m1_round = tx_reg[0] + TX_HALF16;
  wire signed [TX_W-1:0] tx_0_round = tx_reg[1] + TX_HALF25;
  wire signed [TX_W-1:0] tx_1_round = tx_reg[2] + TX_HALF25;
  wire signed [TX_W-1:0] tx_2_round = tx_reg[3] + TX_HALF16;
  wire signed [TZ_W-1:0] tz_m1_round = tz_m1_reg + TZ_HALF;
  wire signed [TZ_W-1:0] tz_2_round = tz_2_reg + TZ_HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  // Taps from mu: products of two factors, rounded to Q.24, times a third
  // factor, then the two sixths by a constant
  always @(posedge clk) begin
    if (state_reg == S_TAPS) begin
      case (step_reg)
        3'd0: begin
          t_reg <= $signed({3'b000, delay_frac_reg});
          t_minus1_reg <= $signed({3'b000, delay_frac_reg}) - T_ONE;
          t_plus1_reg <= $signed({3'b000, delay_frac_reg}) + T_ONE;
          t_minus2_reg <= $signed({3'b000, delay_frac_reg}) - T_TWO;
          two_minus_t_reg <= T_TWO - $signed({3'b000, delay_frac_reg});
        end
        3'd1: begin
          tp_a_reg <= t_reg * t_minus1_reg;
          tp_b_reg <= t_plus1_reg * t_minus1_reg;
          tp_c_reg <= t_reg * t_plus1_reg;
        end
        3'd2: begin
          tq_a_reg <= tp_a_round[TP_W-1:8];
          tq_b_reg <= tp_b_round[TP_W-1:8];
          tq_c_reg <= tp_c_round[TP_W-1:8];
        end
        3'd3: begin
          tx_reg[0] <= tq_a_reg * two_minus_t_reg;
          tx_reg[1] <= tq_b_reg * t_minus2_reg;
          tx_reg[2] <= tq_c_reg * two_minus_t_reg;
          tx_reg[3] <= tq_a_reg * t_plus1_reg;
        end
        3'd4: begin
          ty_m1_reg <= tx_m1_round[16+:TY_W];
          ty_2_reg  <= tx_2_round[16+:TY_W];
          tap0_reg  <= tx_0_round[25+:COEF_W];
          tap1_reg  <= tx_1_round[25+:COEF_W];
        end
        3'd5: begin
          tz_m1_reg <= ty_m1_reg * SIXTH;
          tz_2_reg  <= ty_2_reg * SIXTH;
        end
        default: begin
          coef_reg[0*COEF_W+:COEF_W] <= tz_m1_round[32+:COEF_W];
          coef_reg[1*COEF_W+:COEF_W] <= tap0_reg;
          coef_reg[2*COEF_W+:COEF_W] <= tap1_reg;
          coef_reg[3*COEF_W+:COEF_W] <= tz_2_round[32+:COEF_W];
        end
      endcase
    end
  end

  // Fit datapath
  always @(posedge clk) begin
    case (state_reg)
      S_FIT_ISSUE: begin
        fit_samples_reg <= verify_reg ? VERIFY_SAMPLES : FIT_SAMPLES;
      end
      S_FIT_MUL: begin
        aa_reg[0] <= mean_z[0] * mean_z[0];
        aa_reg[1] <= mean_z[1] * mean_z[1];
        ab_reg[0] <= mean_z[0] * mean_y[0];
        ab_reg[1] <= mean_z[1] * mean_y[1];
        ab_reg[2] <= mean_z[0] * mean_y[1];
        ab_reg[3] <= mean_z[1] * mean_y[0];
      end
      S_FIT_ADD: begin
        asq_reg <= aa_reg[0] + aa_reg[1];
        conj_ab_reg[0] <= ab_reg[0] + ab_reg[1];
        conj_ab_reg[1] <= ab_reg[2] - ab_reg[3];
      end
      S_FIT_SUB: begin
        den_reg <= pow8 - {{(DEN_W - AA_W - 1) {asq_reg[AA_W]}}, asq_reg};
        num_reg[0] <= {{(NUM_W - C8_W) {cross8[0][C8_W-1]}}, cross8[0]}
            - {{(NUM_W - AB_W - 1) {conj_ab_reg[0][AB_W]}}, conj_ab_reg[0]};
        num_reg[1] <= {{(NUM_W - C8_W) {cross8[1][C8_W-1]}}, cross8[1]}
            - {{(NUM_W - AB_W - 1) {conj_ab_reg[1][AB_W]}}, conj_ab_reg[1]};
      end
      S_DC_MUL: begin
        ga_reg[0]  <= gain_reg[0] * mean_z[0];
        ga_reg[1]  <= gain_reg[1] * mean_z[1];
        ga_reg[2]  <= gain_reg[0] * mean_z[1];
        ga_reg[3]  <= gain_reg[1] * mean_z[0];
        gsq_reg[0] <= gain_sq_i;
        gsq_reg[1] <= gain_sq_q;
      end
      S_DC_ADD: begin
        d20_reg[0] <= y_scaled20[0] + D_HALF - ga_ext[0] + ga_ext[1];
        d20_reg[1] <= y_scaled20[1] + D_HALF - ga_ext[2] - ga_ext[3];
        vnorm_reg  <= gsq_reg[0] + gsq_reg[1];
        gmax_reg   <= (gmag_i > gmag_q) ? gmag_i : gmag_q;
      end
      S_DC_ROUND: begin
        dc_reg[0] <= clamp_value(d20_reg[0][D20_W-1:DC_SHIFT]);
        dc_reg[1] <= clamp_value(d20_reg[1][D20_W-1:DC_SHIFT]);
        shift0_reg <= $signed(
            {1'b0, msb_index(vnorm_reg)}
        ) - $signed(
            {1'b0, msb_index({{(V_W - VALUE_W) {1'b0}}, gmax_reg})}
        );
      end
      default: begin
      end
    endcase

    if ((state_reg == S_GAIN_I) && (step_reg == 3'd0)) begin
      gain_reg[0] <= num_reg[0][NUM_W-1] ? -VALUE_MAX : VALUE_MAX;
    end
    if ((state_reg == S_GAIN_Q) && (step_reg == 3'd0)) begin
      gain_reg[1] <= num_reg[1][NUM_W-1] ? -VALUE_MAX : VALUE_MAX;
    end
    if (div_done && (state_reg == S_GAIN_I)) begin
      gain_reg[0] <= num_reg[0][NUM_W-1] ? -$signed({1'b0, div_quotient}) :
          $signed({1'b0, div_quotient});
    end
    if (div_done && (state_reg == S_GAIN_Q)) begin
      gain_reg[1] <= num_reg[1][NUM_W-1] ? -$signed({1'b0, div_quotient}) :
          $signed({1'b0, div_quotient});
    end
    if (div_done && (state_reg == S_RECIP_I)) begin
      recip_reg[0] <= gain_reg[0][VALUE_W-1] ? -$signed({1'b0, div_quotient}) :
          $signed({1'b0, div_quotient});
    end
    if (div_done && (state_reg == S_RECIP_Q)) begin
      recip_reg[1] <= gain_reg[1][VALUE_W-1] ? $signed({1'b0, div_quotient}) :
          -$signed({1'b0, div_quotient});
    end
  end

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
    end else if (state_reg == S_DONE) begin
      gain_out_reg[0] <= gain_reg[0];
      gain_out_reg[1] <= gain_reg[1];
      dc_out_reg[0] <= dc_reg[0];
      dc_out_reg[1] <= dc_reg[1];
      recip_out_reg[0] <= recip_reg[0];
      recip_out_reg[1] <= recip_reg[1];
      shift_out_reg <= shift_reg;
    end
  end

  // Streams: a correlation pass reads y from lag d0 and z from 0, a fit reads
  // z from n = 8 and y from 8 + D_int - 1, three samples longer
  wire xc_issue = (state_reg == S_XC_ISSUE) && !stream_busy;
  wire fit_issue = (state_reg == S_FIT_ISSUE) && !stream_busy;
  wire signed [INDEX_W-1:0] pass_lag = LAG_FIRST + $signed(
      {{(INDEX_W - PASS_W - 6) {1'b0}}, pass_reg, 6'd0}
  );
  wire [COUNT_W-1:0] fit_count = verify_reg ? VERIFY_SAMPLES : FIT_SAMPLES;

  assign stream_start = xc_issue || fit_issue;
  assign stream_z_first = xc_issue ? {INDEX_W{1'b0}} : FIT_FIRST;
  assign stream_z_count = xc_issue ? PASS_SAMPLES : fit_count;
  assign stream_y_first = xc_issue ? pass_lag : FIT_FIRST + $signed(
      {{(INDEX_W - 8) {1'b0}}, delay_int_reg}
  ) - 1'b1;
  assign stream_y_count = xc_issue ? PASS_SAMPLES : fit_count + FARROW_EXTRA;

  assign busy = (state_reg != S_IDLE);
  assign done = done_reg;
  assign fail = fail_reg;
  assign delay_int = delay_int_reg;
  assign delay_frac = delay_frac_reg;
  assign farrow_coef = coef_reg;
  assign gain = {gain_out_reg[1], gain_out_reg[0]};
  assign dc = {dc_out_reg[1], dc_out_reg[0]};
  assign recip = {recip_out_reg[1], recip_out_reg[0]};
  assign recip_shift = shift_out_reg;

endmodule
