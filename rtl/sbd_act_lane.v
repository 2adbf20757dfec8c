// One actuator lane: the sample index, the interpolated gain of every table,
// the tap sums and the complex memory-tap products of one output sample.
// The lane sees its own sample in cycle n and hands its index to the actuator,
// which returns the index and sample windows across lanes and beats. The
// output is combinational in cycle n+10, and the actuator registers it.
// Fewer tables (an even number up to eight) or taps (two) than the chain's
// eight and four are only built for layout units.
`include "sbd_defs.vh"

module sbd_act_lane #(
    parameter TABLES = `SBD_TABLES,
    parameter TAPS   = 4
) (
    input  wire                                       clk,
    input  wire                                       rst_n,
    input  wire [                 `SBD_CSAMPLE_W-1:0] sample,
    input  wire [                   `SBD_SHIFT_W-1:0] shift,
    output wire [                2*`SBD_SAMPLE_W-1:0] power,
    output wire [       `SBD_INDEX_W+`SBD_FRAC_W-1:0] index,
    input  wire [TAPS*(`SBD_INDEX_W+`SBD_FRAC_W)-1:0] index_window,
    input  wire                                       bank,
    // A lane with fewer taps reads only the low bit of each tap
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              TABLES*`SBD_TAP_W-1:0] index_taps,
    input  wire [              TABLES*`SBD_TAP_W-1:0] data_taps,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                         TABLES-1:0] tbl_wr_en,
    input  wire [              `SBD_TABLE_ADDR_W-1:0] tbl_wr_addr,
    input  wire [              `SBD_TABLE_WORD_W-1:0] tbl_wr_data,
    input  wire [            TAPS*`SBD_CSAMPLE_W-1:0] sample_window,
    output wire [                 `SBD_CSAMPLE_W-1:0] result,
    output wire                                       result_sat
);

  localparam SAMPLE_W = `SBD_SAMPLE_W;
  localparam HALF_TABLES = TABLES / 2;
  localparam HALF_TAPS = TAPS / 2;
  localparam POWER_W = 2 * SAMPLE_W;
  localparam SHIFT_W = `SBD_SHIFT_W;
  localparam SHIFTED_W = POWER_W + (1 << SHIFT_W) - 1;
  localparam INDEX_W = `SBD_INDEX_W;
  localparam FRAC_W = `SBD_FRAC_W;
  localparam ENTRY_W = INDEX_W + FRAC_W;
  localparam POWER_FRAC_LSB = 14;
  localparam POWER_TOP = POWER_FRAC_LSB + ENTRY_W;
  localparam ADDR_W = `SBD_TABLE_ADDR_W;
  localparam WORD_W = `SBD_TABLE_WORD_W;
  localparam GAIN_W = `SBD_GAIN_W;
  localparam GAIN_FRAC = `SBD_GAIN_FRAC;
  localparam INTERP_W = GAIN_W + FRAC_W + 1;
  localparam GT_W = INTERP_W - FRAC_W;
  localparam PART_W = GT_W + 2;
  localparam SUM_W = GT_W + 3;
  localparam TAPSUM_W = `SBD_TAPSUM_W;
  localparam PROD_W = TAPSUM_W + SAMPLE_W;
  localparam ACC_W = PROD_W + 3;
  localparam TAP_FIELD_W = `SBD_TAP_W;
  localparam TAP_W = $clog2(TAPS);

  localparam [INTERP_W-1:0] INTERP_HALF = 1 << (FRAC_W - 1);
  localparam signed [ACC_W-1:0] OUT_HALF = 1 << (GAIN_FRAC - 1);
  localparam signed [PART_W-1:0] PART_ZERO = 0;
  localparam signed [ACC_W-1:0] ACC_ZERO = 0;
  localparam signed [SUM_W-1:0] TAPSUM_MAX = (1 << (TAPSUM_W - 1)) - 1;
  localparam signed [SUM_W-1:0] TAPSUM_MIN = -(1 << (TAPSUM_W - 1));
  localparam SCALED_W = ACC_W - GAIN_FRAC;
  localparam signed [SCALED_W-1:0] SCALED_MAX = (1 << (SAMPLE_W - 1)) - 1;
  localparam signed [SCALED_W-1:0] SCALED_MIN = -(1 << (SAMPLE_W - 1));
  localparam signed [SAMPLE_W-1:0] SAMPLE_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam signed [SAMPLE_W-1:0] SAMPLE_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  // Squares
  wire signed [SAMPLE_W-1:0] sample_i = sample[SAMPLE_W-1:0];
  wire signed [SAMPLE_W-1:0] sample_q = sample[2*SAMPLE_W-1:SAMPLE_W];
  wire signed [POWER_W-1:0] square_i = sample_i * sample_i;
  wire signed [POWER_W-1:0] square_q = sample_q * sample_q;

  reg [POWER_W-1:0] square_i_reg;
  reg [POWER_W-1:0] square_q_reg;
  reg [SHIFT_W-1:0] shift_reg;

  // The entry registers are reset so that the beat in flight during the last
  // reset cycle computes as zero, which is the history of the first beat.
  always @(posedge clk) begin
    if (!rst_n) begin
      square_i_reg <= {POWER_W{1'b0}};
      square_q_reg <= {POWER_W{1'b0}};
      shift_reg    <= {SHIFT_W{1'b0}};
    end else begin
      square_i_reg <= square_i;
      square_q_reg <= square_q;
      shift_reg    <= shift;
    end
  end

  // Power, one bit wider than the spec's 31 bits because -32768 on both parts
  // gives exactly 2^31
  reg [POWER_W-1:0] power_reg;
  reg [SHIFT_W-1:0] power_shift_reg;

  always @(posedge clk) begin
    power_reg       <= square_i_reg + square_q_reg;
    power_shift_reg <= shift_reg;
  end

  assign power = power_reg;

  // Index and fraction
  // Bits below the fraction drop out of the index
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SHIFTED_W-1:0] shifted = {{(SHIFTED_W - POWER_W) {1'b0}}, power_reg} << power_shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire index_full = |shifted[SHIFTED_W-1:POWER_TOP];

  reg [ENTRY_W-1:0] index_reg;

  always @(posedge clk) begin
    if (index_full) begin
      index_reg <= {ENTRY_W{1'b1}};
    end else begin
      index_reg <= shifted[POWER_TOP-1:POWER_FRAC_LSB];
    end
  end

  assign index = index_reg;

  // Interpolated gain of every table
  wire [TABLES*ADDR_W-1:0] table_rd_addr;
  wire [  TABLES*GT_W-1:0] gain_i_all;
  wire [  TABLES*GT_W-1:0] gain_q_all;

  genvar table_num;
  generate
    for (table_num = 0; table_num < TABLES; table_num = table_num + 1) begin : g_table
      wire [  TAP_W-1:0] index_tap = index_taps[TAP_FIELD_W*table_num+:TAP_W];
      wire [ENTRY_W-1:0] entry = index_window[index_tap*ENTRY_W+:ENTRY_W];
      wire [ WORD_W-1:0] word;

      reg  [ FRAC_W-1:0] frac_reg;

      assign table_rd_addr[table_num*ADDR_W+:ADDR_W] = {bank, entry[ENTRY_W-1:FRAC_W]};

      always @(posedge clk) begin
        frac_reg <= entry[FRAC_W-1:0];
      end

      sbd_ram_1r1w #(
          .DEPTH      (1 << ADDR_W),
          .WIDTH      (WORD_W),
          .ADDR_W     (ADDR_W),
          .READ_ALWAYS(1)
      ) u_table (
          .clk    (clk),
          .wr_en  (tbl_wr_en[table_num]),
          .wr_addr(tbl_wr_addr),
          .wr_data(tbl_wr_data),
          .rd_en  (1'b1),
          .rd_addr(table_rd_addr[table_num*ADDR_W+:ADDR_W]),
          .rd_data(word)
      );

      // Slope times fraction
      wire signed [GAIN_W-1:0] word_gain_i = word[GAIN_W-1:0];
      wire signed [GAIN_W-1:0] word_gain_q = word[2*GAIN_W-1:GAIN_W];
      wire signed [GAIN_W-1:0] word_slope_i = word[3*GAIN_W-1:2*GAIN_W];
      wire signed [GAIN_W-1:0] word_slope_q = word[4*GAIN_W-1:3*GAIN_W];
      wire signed [FRAC_W:0] frac_signed = {1'b0, frac_reg};

      reg signed [INTERP_W-1:0] step_i_reg;
      reg signed [INTERP_W-1:0] step_q_reg;
      reg signed [GAIN_W-1:0] base_i_reg;
      reg signed [GAIN_W-1:0] base_q_reg;

      always @(posedge clk) begin
        step_i_reg <= frac_signed * word_slope_i;
        step_q_reg <= frac_signed * word_slope_q;
        base_i_reg <= word_gain_i;
        base_q_reg <= word_gain_q;
      end

      // Gain plus step, rounded, and the fraction bits dropped
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [INTERP_W-1:0] interp_i = $signed(
          {base_i_reg, INTERP_HALF[FRAC_W-1:0]}
      ) + step_i_reg;
      wire signed [INTERP_W-1:0] interp_q = $signed(
          {base_q_reg, INTERP_HALF[FRAC_W-1:0]}
      ) + step_q_reg;
      /* verilator lint_on UNUSEDSIGNAL */

      reg [GT_W-1:0] gain_i_reg;
      reg [GT_W-1:0] gain_q_reg;

      always @(posedge clk) begin
        gain_i_reg <= interp_i[INTERP_W-1:FRAC_W];
        gain_q_reg <= interp_q[INTERP_W-1:FRAC_W];
      end

      assign gain_i_all[table_num*GT_W+:GT_W] = gain_i_reg;
      assign gain_q_all[table_num*GT_W+:GT_W] = gain_q_reg;
    end
  endgenerate

  // Tap sums in two halves, then clamp
  wire [TAPS*ACC_W-1:0] prod_ii_all;
  wire [TAPS*ACC_W-1:0] prod_qq_all;
  wire [TAPS*ACC_W-1:0] prod_iq_all;
  wire [TAPS*ACC_W-1:0] prod_qi_all;

  genvar tap;
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_tap
      wire signed [PART_W-1:0] term_i[0:TABLES-1];
      wire signed [PART_W-1:0] term_q[0:TABLES-1];

      for (table_num = 0; table_num < TABLES; table_num = table_num + 1) begin : g_term
        wire [TAP_W-1:0] data_tap = data_taps[TAP_FIELD_W*table_num+:TAP_W];
        wire [GT_W-1:0] gain_i = gain_i_all[table_num*GT_W+:GT_W];
        wire [GT_W-1:0] gain_q = gain_q_all[table_num*GT_W+:GT_W];
        wire signed [PART_W-1:0] wide_i = {{(PART_W - GT_W) {gain_i[GT_W-1]}}, gain_i};
        wire signed [PART_W-1:0] wide_q = {{(PART_W - GT_W) {gain_q[GT_W-1]}}, gain_q};

        assign term_i[table_num] = (data_tap == tap) ? wide_i : PART_ZERO;
        assign term_q[table_num] = (data_tap == tap) ? wide_q : PART_ZERO;
      end

      wire signed [PART_W-1:0] low_i [0:HALF_TABLES-1];
      wire signed [PART_W-1:0] low_q [0:HALF_TABLES-1];
      wire signed [PART_W-1:0] high_i[0:HALF_TABLES-1];
      wire signed [PART_W-1:0] high_q[0:HALF_TABLES-1];

      assign low_i[0]  = term_i[0];
      assign low_q[0]  = term_q[0];
      assign high_i[0] = term_i[HALF_TABLES];
      assign high_q[0] = term_q[HALF_TABLES];

      for (table_num = 1; table_num < HALF_TABLES; table_num = table_num + 1) begin : g_sum
        assign low_i[table_num]  = low_i[table_num-1] + term_i[table_num];
        assign low_q[table_num]  = low_q[table_num-1] + term_q[table_num];
        assign high_i[table_num] = high_i[table_num-1] + term_i[HALF_TABLES+table_num];
        assign high_q[table_num] = high_q[table_num-1] + term_q[HALF_TABLES+table_num];
      end

      reg signed [PART_W-1:0] low_i_reg;
      reg signed [PART_W-1:0] low_q_reg;
      reg signed [PART_W-1:0] high_i_reg;
      reg signed [PART_W-1:0] high_q_reg;

      always @(posedge clk) begin
        low_i_reg  <= low_i[HALF_TABLES-1];
        low_q_reg  <= low_q[HALF_TABLES-1];
        high_i_reg <= high_i[HALF_TABLES-1];
        high_q_reg <= high_q[HALF_TABLES-1];
      end

      wire signed [SUM_W-1:0] sum_i = low_i_reg + high_i_reg;
      wire signed [SUM_W-1:0] sum_q = low_q_reg + high_q_reg;

      reg signed [TAPSUM_W-1:0] tapsum_i_reg;
      reg signed [TAPSUM_W-1:0] tapsum_q_reg;

      always @(posedge clk) begin
        if (sum_i > TAPSUM_MAX) begin
          tapsum_i_reg <= TAPSUM_MAX[TAPSUM_W-1:0];
        end else if (sum_i < TAPSUM_MIN) begin
          tapsum_i_reg <= TAPSUM_MIN[TAPSUM_W-1:0];
        end else begin
          tapsum_i_reg <= sum_i[TAPSUM_W-1:0];
        end

        if (sum_q > TAPSUM_MAX) begin
          tapsum_q_reg <= TAPSUM_MAX[TAPSUM_W-1:0];
        end else if (sum_q < TAPSUM_MIN) begin
          tapsum_q_reg <= TAPSUM_MIN[TAPSUM_W-1:0];
        end else begin
          tapsum_q_reg <= sum_q[TAPSUM_W-1:0];
        end
      end

      // Complex product with x(n - tap)
      wire signed [SAMPLE_W-1:0] past_i = sample_window[tap*2*SAMPLE_W+:SAMPLE_W];
      wire signed [SAMPLE_W-1:0] past_q = sample_window[tap*2*SAMPLE_W+SAMPLE_W+:SAMPLE_W];

      reg signed  [  PROD_W-1:0] prod_ii_reg;
      reg signed  [  PROD_W-1:0] prod_qq_reg;
      reg signed  [  PROD_W-1:0] prod_iq_reg;
      reg signed  [  PROD_W-1:0] prod_qi_reg;

      always @(posedge clk) begin
        prod_ii_reg <= tapsum_i_reg * past_i;
        prod_qq_reg <= tapsum_q_reg * past_q;
        prod_iq_reg <= tapsum_i_reg * past_q;
        prod_qi_reg <= tapsum_q_reg * past_i;
      end

      assign prod_ii_all[tap*ACC_W+:ACC_W] = {
        {(ACC_W - PROD_W) {prod_ii_reg[PROD_W-1]}}, prod_ii_reg
      };
      assign prod_qq_all[tap*ACC_W+:ACC_W] = {
        {(ACC_W - PROD_W) {prod_qq_reg[PROD_W-1]}}, prod_qq_reg
      };
      assign prod_iq_all[tap*ACC_W+:ACC_W] = {
        {(ACC_W - PROD_W) {prod_iq_reg[PROD_W-1]}}, prod_iq_reg
      };
      assign prod_qi_all[tap*ACC_W+:ACC_W] = {
        {(ACC_W - PROD_W) {prod_qi_reg[PROD_W-1]}}, prod_qi_reg
      };
    end
  endgenerate

  // Sum over the taps in two halves, rounding constant in the first
  wire signed [ACC_W-1:0] sum_low_i [0:HALF_TAPS];
  wire signed [ACC_W-1:0] sum_low_q [0:HALF_TAPS];
  wire signed [ACC_W-1:0] sum_high_i[0:HALF_TAPS];
  wire signed [ACC_W-1:0] sum_high_q[0:HALF_TAPS];

  assign sum_low_i[0]  = OUT_HALF;
  assign sum_low_q[0]  = OUT_HALF;
  assign sum_high_i[0] = ACC_ZERO;
  assign sum_high_q[0] = ACC_ZERO;

  generate
    for (tap = 0; tap < HALF_TAPS; tap = tap + 1) begin : g_acc
      wire signed [ACC_W-1:0] low_ii = prod_ii_all[tap*ACC_W+:ACC_W];
      wire signed [ACC_W-1:0] low_qq = prod_qq_all[tap*ACC_W+:ACC_W];
      wire signed [ACC_W-1:0] low_iq = prod_iq_all[tap*ACC_W+:ACC_W];
      wire signed [ACC_W-1:0] low_qi = prod_qi_all[tap*ACC_W+:ACC_W];
      wire signed [ACC_W-1:0] high_ii = prod_ii_all[(HALF_TAPS+tap)*ACC_W+:ACC_W];
      wire signed [ACC_W-1:0] high_qq = prod_qq_all[(HALF_TAPS+tap)*ACC_W+:ACC_W];
      wire signed [ACC_W-1:0] high_iq = prod_iq_all[(HALF_TAPS+tap)*ACC_W+:ACC_W];
      wire signed [ACC_W-1:0] high_qi = prod_qi_all[(HALF_TAPS+tap)*ACC_W+:ACC_W];

      assign sum_low_i[tap+1]  = sum_low_i[tap] + low_ii - low_qq;
      assign sum_low_q[tap+1]  = sum_low_q[tap] + low_iq + low_qi;
      assign sum_high_i[tap+1] = sum_high_i[tap] + high_ii - high_qq;
      assign sum_high_q[tap+1] = sum_high_q[tap] + high_iq + high_qi;
    end
  endgenerate

  reg signed [ACC_W-1:0] acc_low_i_reg;
  reg signed [ACC_W-1:0] acc_low_q_reg;
  reg signed [ACC_W-1:0] acc_high_i_reg;
  reg signed [ACC_W-1:0] acc_high_q_reg;

  always @(posedge clk) begin
    acc_low_i_reg  <= sum_low_i[HALF_TAPS];
    acc_low_q_reg  <= sum_low_q[HALF_TAPS];
    acc_high_i_reg <= sum_high_i[HALF_TAPS];
    acc_high_q_reg <= sum_high_q[HALF_TAPS];
  end

  // Final add, shift and saturation
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ACC_W-1:0] acc_i = acc_low_i_reg + acc_high_i_reg;
  wire signed [ACC_W-1:0] acc_q = acc_low_q_reg + acc_high_q_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [SCALED_W-1:0] scaled_i = acc_i[ACC_W-1:GAIN_FRAC];
  wire signed [SCALED_W-1:0] scaled_q = acc_q[ACC_W-1:GAIN_FRAC];
  wire over_i = scaled_i > SCALED_MAX;
  wire under_i = scaled_i < SCALED_MIN;
  wire over_q = scaled_q > SCALED_MAX;
  wire under_q = scaled_q < SCALED_MIN;

  wire [SAMPLE_W-1:0] result_i = over_i ? SAMPLE_MAX : under_i ? SAMPLE_MIN : scaled_i[SAMPLE_W-1:0];
  wire [SAMPLE_W-1:0] result_q = over_q ? SAMPLE_MAX : under_q ? SAMPLE_MIN : scaled_q[SAMPLE_W-1:0];

  assign result = {result_q, result_i};
  assign result_sat = over_i || under_i || over_q || under_q;

endmodule
