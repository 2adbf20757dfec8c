`include "sbd_defs.vh"

// Alignment of the feedback to the actuator output: the control, the
// envelope correlator, the Farrow taps, the gain and DC fit and the divider
// that the control shares among its three divisions. XCORR_MACS sets the
// correlator width and with it the number of correlation passes.
module sbd_align #(
    parameter COEF_W     = 18,
    parameter VALUE_W    = 18,
    parameter SHIFT_W    = 6,
    parameter XCORR_MACS = 64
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

  localparam integer COUNT_W = 14;
  localparam integer ACC_W = 43;
  localparam integer LAG_W = 10;
  localparam integer LIMB_W = 26;
  localparam integer SUM_LO_W = 35;
  localparam integer SUM_HI_W = 26;
  localparam integer DIV_W = 46;
  localparam integer QUOT_W = 17;
  localparam integer DIV_COUNT_W = 5;

  // Control
  wire xcorr_clear;
  wire xcorr_done;
  wire signed [LAG_W-1:0] peak_lag;
  wire [ACC_W-1:0] peak_prev;
  wire [ACC_W-1:0] peak_value;
  wire [ACC_W-1:0] peak_next;
  wire [SUM_LO_W-1:0] sum_low;
  wire [SUM_HI_W-1:0] sum_high;
  wire div_start;
  wire [DIV_COUNT_W-1:0] div_bits;
  wire [DIV_W-1:0] div_num;
  wire [DIV_W-1:0] div_den;
  wire div_busy;
  wire div_done;
  wire [QUOT_W-1:0] div_quotient;
  wire taps_run;
  wire [2:0] step;
  wire fit_verify;
  wire [COUNT_W-1:0] fit_count;
  wire fit_clear;
  wire fit_collect;
  wire fit_full;
  wire fit_mul;
  wire fit_add;
  wire fit_sub;
  wire gain_i;
  wire gain_q;
  wire dc_mul;
  wire dc_add;
  wire dc_round;
  wire recip_i;
  wire recip_q;
  wire first_step;
  wire den_positive;
  wire [DIV_W-1:0] gain_num;
  wire [DIV_W-1:0] gain_den;
  wire gain_sat;
  wire [2*VALUE_W-1:0] vnorm;
  wire signed [7:0] shift0;
  wire recip_fits;
  wire [DIV_W-1:0] recip_num;
  wire [SHIFT_W-1:0] shift;
  wire publish;

  sbd_align_ctrl #(
      .XCORR_MACS (XCORR_MACS),
      .VALUE_W    (VALUE_W),
      .SHIFT_W    (SHIFT_W),
      .COUNT_W    (COUNT_W),
      .ACC_W      (ACC_W),
      .LAG_W      (LAG_W),
      .LIMB_W     (LIMB_W),
      .SUM_LO_W   (SUM_LO_W),
      .SUM_HI_W   (SUM_HI_W),
      .DIV_W      (DIV_W),
      .QUOT_W     (QUOT_W),
      .DIV_COUNT_W(DIV_COUNT_W)
  ) u_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .verify        (verify),
      .ratio         (ratio),
      .busy          (busy),
      .done          (done),
      .fail          (fail),
      .stream_start  (stream_start),
      .stream_z_first(stream_z_first),
      .stream_z_count(stream_z_count),
      .stream_y_first(stream_y_first),
      .stream_y_count(stream_y_count),
      .stream_busy   (stream_busy),
      .delay_int     (delay_int),
      .delay_frac    (delay_frac),
      .xcorr_clear   (xcorr_clear),
      .xcorr_done    (xcorr_done),
      .peak_lag      (peak_lag),
      .peak_prev     (peak_prev),
      .peak_value    (peak_value),
      .peak_next     (peak_next),
      .sum_low       (sum_low),
      .sum_high      (sum_high),
      .div_start     (div_start),
      .div_bits      (div_bits),
      .div_num       (div_num),
      .div_den       (div_den),
      .div_busy      (div_busy),
      .div_done      (div_done),
      .div_quotient  (div_quotient),
      .taps_run      (taps_run),
      .step          (step),
      .fit_verify    (fit_verify),
      .fit_count     (fit_count),
      .fit_clear     (fit_clear),
      .fit_collect   (fit_collect),
      .fit_full      (fit_full),
      .fit_mul       (fit_mul),
      .fit_add       (fit_add),
      .fit_sub       (fit_sub),
      .gain_i        (gain_i),
      .gain_q        (gain_q),
      .dc_mul        (dc_mul),
      .dc_add        (dc_add),
      .dc_round      (dc_round),
      .recip_i       (recip_i),
      .recip_q       (recip_q),
      .first_step    (first_step),
      .den_positive  (den_positive),
      .gain_num      (gain_num),
      .gain_den      (gain_den),
      .gain_sat      (gain_sat),
      .vnorm         (vnorm),
      .shift0        (shift0),
      .recip_fits    (recip_fits),
      .recip_num     (recip_num),
      .shift         (shift),
      .publish       (publish)
  );

  // Divider
  sbd_divider #(
      .WIDTH  (DIV_W),
      .QUOT_W (QUOT_W),
      .COUNT_W(DIV_COUNT_W)
  ) u_divider (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (div_start),
      .bits    (div_bits),
      .num     (div_num),
      .den     (div_den),
      .busy    (div_busy),
      .done    (div_done),
      .quotient(div_quotient)
  );

  // Correlation
  sbd_xcorr #(
      .MACS    (XCORR_MACS),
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

  // Farrow taps
  sbd_align_taps #(
      .COEF_W(COEF_W)
  ) u_taps (
      .clk  (clk),
      .rst_n(rst_n),
      .run  (taps_run),
      .step (step),
      .mu   (delay_frac),
      .coef (farrow_coef)
  );

  // Gain, DC and reciprocal fit
  sbd_align_fit #(
      .VALUE_W(VALUE_W),
      .SHIFT_W(SHIFT_W),
      .COUNT_W(COUNT_W),
      .DIV_W  (DIV_W),
      .QUOT_W (QUOT_W)
  ) u_fit (
      .clk          (clk),
      .rst_n        (rst_n),
      .verify       (fit_verify),
      .samples      (fit_count),
      .clear        (fit_clear),
      .collect      (fit_collect),
      .aligned_valid(aligned_valid),
      .aligned_z    (aligned_z),
      .aligned_y    (aligned_y),
      .full         (fit_full),
      .fit_mul      (fit_mul),
      .fit_add      (fit_add),
      .fit_sub      (fit_sub),
      .gain_i       (gain_i),
      .gain_q       (gain_q),
      .dc_mul       (dc_mul),
      .dc_add       (dc_add),
      .dc_round     (dc_round),
      .recip_i      (recip_i),
      .recip_q      (recip_q),
      .first_step   (first_step),
      .div_done     (div_done),
      .div_quotient (div_quotient),
      .den_positive (den_positive),
      .gain_num     (gain_num),
      .gain_den     (gain_den),
      .gain_sat     (gain_sat),
      .vnorm        (vnorm),
      .shift0       (shift0),
      .recip_fits   (recip_fits),
      .shift        (shift),
      .recip_num    (recip_num),
      .publish      (publish),
      .gain         (gain),
      .dc           (dc),
      .recip        (recip),
      .recip_shift  (recip_shift)
  );

endmodule
