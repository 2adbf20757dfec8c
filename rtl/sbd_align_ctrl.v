`include "sbd_defs.vh"

// Control of the alignment. A full run issues the correlation passes, tests
// the peak against the mean and takes its parabolic fraction, derives the
// Farrow taps, then streams the aligned pairs once for the fit. A verify run
// keeps the delay and the taps and only refits over the verify window. The
// three divisions go to the serial divider, and the fit steps are strobed
// from here.
module sbd_align_ctrl #(
    parameter XCORR_MACS  = 64,
    parameter VALUE_W     = 18,
    parameter SHIFT_W     = 6,
    parameter COUNT_W     = 14,
    parameter ACC_W       = 43,
    parameter LAG_W       = 10,
    parameter LIMB_W      = 26,
    parameter SUM_LO_W    = 35,
    parameter SUM_HI_W    = 26,
    parameter DIV_W       = 46,
    parameter QUOT_W      = 17,
    parameter DIV_COUNT_W = 5
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          start,
    input  wire                          verify,
    input  wire        [            7:0] ratio,
    output wire                          busy,
    output wire                          done,
    output wire                          fail,
    output wire                          stream_start,
    output wire signed [           14:0] stream_z_first,
    output wire        [           13:0] stream_z_count,
    output wire signed [           14:0] stream_y_first,
    output wire        [           13:0] stream_y_count,
    input  wire                          stream_busy,
    output wire        [            7:0] delay_int,
    output wire        [           15:0] delay_frac,
    output wire                          xcorr_clear,
    input  wire                          xcorr_done,
    input  wire signed [      LAG_W-1:0] peak_lag,
    input  wire        [      ACC_W-1:0] peak_prev,
    input  wire        [      ACC_W-1:0] peak_value,
    input  wire        [      ACC_W-1:0] peak_next,
    input  wire        [   SUM_LO_W-1:0] sum_low,
    input  wire        [   SUM_HI_W-1:0] sum_high,
    output wire                          div_start,
    output wire        [DIV_COUNT_W-1:0] div_bits,
    output wire        [      DIV_W-1:0] div_num,
    output wire        [      DIV_W-1:0] div_den,
    input  wire                          div_busy,
    input  wire                          div_done,
    // Only the fraction division reads the quotient here, and it has 15 bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire        [     QUOT_W-1:0] div_quotient,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                          taps_run,
    output wire        [            2:0] step,
    output wire                          fit_verify,
    output wire        [    COUNT_W-1:0] fit_count,
    output wire                          fit_clear,
    output wire                          fit_collect,
    input  wire                          fit_full,
    output wire                          fit_mul,
    output wire                          fit_add,
    output wire                          fit_sub,
    output wire                          gain_i,
    output wire                          gain_q,
    output wire                          dc_mul,
    output wire                          dc_add,
    output wire                          dc_round,
    output wire                          recip_i,
    output wire                          recip_q,
    output wire                          first_step,
    input  wire                          den_positive,
    input  wire        [      DIV_W-1:0] gain_num,
    input  wire        [      DIV_W-1:0] gain_den,
    input  wire                          gain_sat,
    input  wire        [  2*VALUE_W-1:0] vnorm,
    // Once the gain check passes, shift0 lies in 13 to 18 and only its low bits are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire signed [            7:0] shift0,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                          recip_fits,
    input  wire        [      DIV_W-1:0] recip_num,
    output wire        [    SHIFT_W-1:0] shift,
    output wire                          publish
);

  localparam integer INDEX_W = 15;

  // Correlation passes of XCORR_MACS lags, 2048 samples long plus one per MAC
  localparam integer LAGS = 259;
  localparam integer PASSES = (LAGS + XCORR_MACS - 1) / XCORR_MACS;
  localparam integer PASS_W = (PASSES > 1) ? $clog2(PASSES) : 1;
  localparam integer PASS_LAST_INDEX = PASSES - 1;
  localparam [PASS_W-1:0] PASS_LAST = PASS_LAST_INDEX[PASS_W-1:0];
  localparam integer PASS_LENGTH = 2048 + XCORR_MACS;
  localparam [COUNT_W-1:0] PASS_SAMPLES = PASS_LENGTH[COUNT_W-1:0];
  localparam [INDEX_W-1:0] PASS_STRIDE = XCORR_MACS[INDEX_W-1:0];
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
  localparam [DIV_COUNT_W-1:0] GAIN_BITS = 17;
  localparam [DIV_COUNT_W-1:0] RECIP_BITS = 16;

  // |G|^2 of 1/8 in Q2.16
  localparam [2*VALUE_W-1:0] GAIN_FLOOR = {{(2 * VALUE_W - 27) {1'b0}}, 1'b1, 26'd0};

  // Fit window n = 8 .. 4103 of main and verify captures
  localparam signed [INDEX_W-1:0] FIT_FIRST = 8;
  localparam [COUNT_W-1:0] FIT_SAMPLES = 4096;
  localparam [COUNT_W-1:0] VERIFY_SAMPLES = 4096;
  localparam [COUNT_W-1:0] FARROW_EXTRA = 3;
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

  // Divider requests
  reg div_start_reg;
  reg [DIV_COUNT_W-1:0] div_bits_reg;
  reg [DIV_W-1:0] div_num_reg;
  reg [DIV_W-1:0] div_den_reg;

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

  // A gain below 1/8 leaves too few bits in G for a reciprocal within 2^-12,
  // so it fails the alignment, a fit of zero included. Above it S is 12 to 17.
  wire gain_small = (vnorm < GAIN_FLOOR);

  // Delay and fit window
  reg [7:0] delay_int_reg;
  reg [15:0] delay_frac_reg;
  reg [SHIFT_W-1:0] shift_reg;
  reg fit_full_reg;

  assign fit_count = verify_reg ? VERIFY_SAMPLES : FIT_SAMPLES;

  // State machine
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
      delay_int_reg <= 8'd0;
      delay_frac_reg <= 16'd0;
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
            if (!den_positive) begin
              state_reg <= S_FAIL;
            end else begin
              div_bits_reg <= GAIN_BITS;
              div_den_reg <= gain_den;
              div_num_reg <= gain_num;
              div_start_reg <= !gain_sat;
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
          if (gain_small) begin
            state_reg <= S_FAIL;
          end else if (recip_fits) begin
            shift_reg <= shift0[SHIFT_W-1:0];
            step_reg  <= 3'd0;
            state_reg <= S_RECIP_I;
          end else begin
            shift_reg <= shift0[SHIFT_W-1:0] - 1'b1;
            step_reg  <= 3'd0;
            state_reg <= S_RECIP_I;
          end
        end
        S_RECIP_I, S_RECIP_Q: begin
          if (step_reg == 3'd0) begin
            div_bits_reg <= RECIP_BITS;
            div_den_reg <= {{(DIV_W - 2 * VALUE_W) {1'b0}}, vnorm};
            div_num_reg <= recip_num;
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

  // Streams: a correlation pass reads y from lag d0 and z from 0, a fit reads
  // z from n = 8 and y from 8 + D_int - 1, three samples longer
  wire xc_issue = (state_reg == S_XC_ISSUE) && !stream_busy;
  wire fit_issue = (state_reg == S_FIT_ISSUE) && !stream_busy;
  wire [INDEX_W-1:0] pass_offset = {{(INDEX_W - PASS_W) {1'b0}}, pass_reg} * PASS_STRIDE;
  wire signed [INDEX_W-1:0] pass_lag = LAG_FIRST + $signed(pass_offset);

  assign stream_start = xc_issue || fit_issue;
  assign stream_z_first = xc_issue ? {INDEX_W{1'b0}} : FIT_FIRST;
  assign stream_z_count = xc_issue ? PASS_SAMPLES : fit_count;
  assign stream_y_first = xc_issue ? pass_lag : FIT_FIRST + $signed(
      {{(INDEX_W - 8) {1'b0}}, delay_int_reg}
  ) - 1'b1;
  assign stream_y_count = xc_issue ? PASS_SAMPLES : fit_count + FARROW_EXTRA;

  // Strobes to the correlator, taps, divider and fit
  assign xcorr_clear = start && !busy && !verify;
  assign div_start = div_start_reg;
  assign div_bits = div_bits_reg;
  assign div_num = div_num_reg;
  assign div_den = div_den_reg;
  assign taps_run = (state_reg == S_TAPS);
  assign step = step_reg;
  assign fit_verify = verify_reg;
  assign fit_clear = (state_reg == S_FIT_ISSUE);
  assign fit_collect = (state_reg == S_FIT_WAIT);
  assign fit_mul = (state_reg == S_FIT_MUL);
  assign fit_add = (state_reg == S_FIT_ADD);
  assign fit_sub = (state_reg == S_FIT_SUB);
  assign gain_i = (state_reg == S_GAIN_I);
  assign gain_q = (state_reg == S_GAIN_Q);
  assign dc_mul = (state_reg == S_DC_MUL);
  assign dc_add = (state_reg == S_DC_ADD);
  assign dc_round = (state_reg == S_DC_ROUND);
  assign recip_i = (state_reg == S_RECIP_I);
  assign recip_q = (state_reg == S_RECIP_Q);
  assign first_step = (step_reg == 3'd0);
  assign shift = shift_reg;
  assign publish = (state_reg == S_DONE);

  assign busy = (state_reg != S_IDLE);
  assign done = done_reg;
  assign fail = fail_reg;
  assign delay_int = delay_int_reg;
  assign delay_frac = delay_frac_reg;

endmodule
