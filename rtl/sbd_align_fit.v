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

  // Sum and mean widths
  localparam integer SZ_W = 29;
  localparam integer SY_W = 31;
  localparam integer PZZ_W = 45;
  localparam integer CZY_W = 47;
  localparam integer A_W = 21;
  localparam integer B_W = 23;

  // Sums
  wire [ 2*SZ_W-1:0] sum_z;
  wire [ 2*SY_W-1:0] sum_y;
  wire [  PZZ_W-1:0] sum_pow;
  wire [2*CZY_W-1:0] sum_cross;

  sbd_align_fit_sums #(
      .VALUE_W(VALUE_W),
      .COUNT_W(COUNT_W),
      .SZ_W   (SZ_W),
      .SY_W   (SY_W),
      .PZZ_W  (PZZ_W),
      .CZY_W  (CZY_W)
  ) u_sums (
      .clk          (clk),
      .rst_n        (rst_n),
      .samples      (samples),
      .clear        (clear),
      .collect      (collect),
      .aligned_valid(aligned_valid),
      .aligned_z    (aligned_z),
      .aligned_y    (aligned_y),
      .full         (full),
      .sum_z        (sum_z),
      .sum_y        (sum_y),
      .sum_pow      (sum_pow),
      .sum_cross    (sum_cross)
  );

  // Gain numerator and denominator
  wire [2*A_W-1:0] z_mean;
  wire [2*B_W-1:0] y_mean;
  wire [1:0] num_neg;

  sbd_align_fit_gain #(
      .DIV_W(DIV_W),
      .SZ_W (SZ_W),
      .SY_W (SY_W),
      .PZZ_W(PZZ_W),
      .CZY_W(CZY_W),
      .A_W  (A_W),
      .B_W  (B_W)
  ) u_gain (
      .clk         (clk),
      .verify      (verify),
      .sum_z       (sum_z),
      .sum_y       (sum_y),
      .sum_pow     (sum_pow),
      .sum_cross   (sum_cross),
      .fit_mul     (fit_mul),
      .fit_add     (fit_add),
      .fit_sub     (fit_sub),
      .gain_i      (gain_i),
      .z_mean      (z_mean),
      .y_mean      (y_mean),
      .num_neg     (num_neg),
      .den_positive(den_positive),
      .gain_num    (gain_num),
      .gain_den    (gain_den),
      .gain_sat    (gain_sat)
  );

  // Gain, DC and reciprocal
  sbd_align_fit_result #(
      .VALUE_W(VALUE_W),
      .SHIFT_W(SHIFT_W),
      .DIV_W  (DIV_W),
      .QUOT_W (QUOT_W),
      .A_W    (A_W),
      .B_W    (B_W)
  ) u_result (
      .clk         (clk),
      .rst_n       (rst_n),
      .z_mean      (z_mean),
      .y_mean      (y_mean),
      .num_neg     (num_neg),
      .gain_i      (gain_i),
      .gain_q      (gain_q),
      .dc_mul      (dc_mul),
      .dc_add      (dc_add),
      .dc_round    (dc_round),
      .recip_i     (recip_i),
      .recip_q     (recip_q),
      .first_step  (first_step),
      .div_done    (div_done),
      .div_quotient(div_quotient),
      .vnorm       (vnorm),
      .shift0      (shift0),
      .recip_fits  (recip_fits),
      .shift       (shift),
      .recip_num   (recip_num),
      .publish     (publish),
      .gain        (gain),
      .dc          (dc),
      .recip       (recip),
      .recip_shift (recip_shift)
  );

endmodule
