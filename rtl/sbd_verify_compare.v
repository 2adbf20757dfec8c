`include "sbd_defs.vh"

// Rollback test of the verify step, E_new X_old 2^16 > E_old X_new (2^16 + m),
// computed exactly. We form the three 4 x 4 digit products Y = X_new (2^16 + m),
// E_old Y and E_new X_old 2^16 one 16-bit digit product at a time, summing
// each column in a narrow accumulator, then compare the two results digit by
// digit from the top. A decision takes about 210 cycles.
module sbd_verify_compare (
    input wire clk,
    input wire rst_n,
    input wire start,
    input wire [`SBD_VERIFY_SUM_W-1:0] e_old,
    input wire [`SBD_VERIFY_SUM_W-1:0] x_old,
    input wire [`SBD_VERIFY_SUM_W-1:0] e_new,
    input wire [`SBD_VERIFY_SUM_W-1:0] x_new,
    input wire [15:0] margin,
    output wire busy,
    output wire done,
    output wire rollback
);

  localparam SUM_W = `SBD_VERIFY_SUM_W;
  localparam DIGIT_W = 16;
  localparam DIGITS = 4;
  localparam OPERAND_W = DIGITS * DIGIT_W;
  localparam PRODUCT_W = 2 * OPERAND_W;
  localparam COLUMNS = 2 * DIGITS;
  localparam INDEX_W = $clog2(DIGITS);
  localparam COLUMN_W = $clog2(COLUMNS);
  localparam ACC_W = 2 * DIGIT_W + 4;
  localparam X_W = OPERAND_W - DIGIT_W;

  // Passes
  localparam [1:0] PASS_Y = 2'd0;
  localparam [1:0] PASS_OLD = 2'd1;
  localparam [1:0] PASS_NEW = 2'd2;
  localparam [1:0] PASS_COMPARE = 2'd3;

  localparam [INDEX_W-1:0] LAST_INDEX = {INDEX_W{1'b1}};
  localparam [COLUMN_W-1:0] LAST_COLUMN = {COLUMN_W{1'b1}};

  reg                  busy_reg;
  reg                  done_reg;
  reg                  rollback_reg;
  reg  [          1:0] pass_reg;
  reg  [ COLUMN_W-1:0] column_reg;
  reg  [  INDEX_W-1:0] index_reg;
  reg                  add_phase_reg;
  reg                  decided_reg;
  reg  [OPERAND_W-1:0] y_reg;
  reg  [PRODUCT_W-1:0] old_reg;
  reg  [PRODUCT_W-1:0] product_reg;
  reg  [    ACC_W-1:0] acc_reg;
  reg  [2*DIGIT_W-1:0] term_reg;

  // X is at most 2^43 (4,096 samples of at most 2^31), so X 2^16 fits four digits
  wire [OPERAND_W-1:0] factor = {{(OPERAND_W - DIGIT_W - 1) {1'b0}}, 1'b1, margin};
  wire [OPERAND_W-1:0] e_old_wide = {{(OPERAND_W - SUM_W) {1'b0}}, e_old};
  wire [OPERAND_W-1:0] e_new_wide = {{(OPERAND_W - SUM_W) {1'b0}}, e_new};
  wire [OPERAND_W-1:0] x_new_wide = {{(OPERAND_W - SUM_W) {1'b0}}, x_new};
  wire [OPERAND_W-1:0] x_old_scaled = {x_old[X_W-1:0], {DIGIT_W{1'b0}}};
  wire                 unused_x = &{1'b0, x_old[SUM_W-1:X_W]};

  reg  [OPERAND_W-1:0] left;
  reg  [OPERAND_W-1:0] right;

  always @* begin
    case (pass_reg)
      PASS_Y: begin
        left  = x_new_wide;
        right = factor;
      end
      PASS_OLD: begin
        left  = e_old_wide;
        right = y_reg;
      end
      default: begin
        left  = e_new_wide;
        right = x_old_scaled;
      end
    endcase
  end

  // Digit product of the column, zero where the index pair is outside the operands
  wire [ COLUMN_W:0] other = {1'b0, column_reg} - {{(COLUMN_W - INDEX_W + 1) {1'b0}}, index_reg};
  wire               in_range = other < DIGITS;
  wire [INDEX_W-1:0] other_index = other[INDEX_W-1:0];
  wire [DIGIT_W-1:0] left_digit = left[index_reg*DIGIT_W+:DIGIT_W];
  wire [DIGIT_W-1:0] right_digit = right[other_index*DIGIT_W+:DIGIT_W];

  wire [  ACC_W-1:0] column_sum = acc_reg + {{(ACC_W - 2 * DIGIT_W) {1'b0}}, term_reg};
  wire               column_end = index_reg == LAST_INDEX;
  wire               pass_end = column_end && column_reg == LAST_COLUMN;

  // Digits of the two sides, top digit first
  wire [DIGIT_W-1:0] new_digit = product_reg[column_reg*DIGIT_W+:DIGIT_W];
  wire [DIGIT_W-1:0] old_digit = old_reg[column_reg*DIGIT_W+:DIGIT_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg      <= 1'b0;
      done_reg      <= 1'b0;
      rollback_reg  <= 1'b0;
      pass_reg      <= PASS_Y;
      column_reg    <= {COLUMN_W{1'b0}};
      index_reg     <= {INDEX_W{1'b0}};
      add_phase_reg <= 1'b0;
      decided_reg   <= 1'b0;
      acc_reg       <= {ACC_W{1'b0}};
      term_reg      <= {2 * DIGIT_W{1'b0}};
      y_reg         <= {OPERAND_W{1'b0}};
      old_reg       <= {PRODUCT_W{1'b0}};
      product_reg   <= {PRODUCT_W{1'b0}};
    end else begin
      done_reg <= 1'b0;
      if (start && !busy_reg) begin
        busy_reg      <= 1'b1;
        rollback_reg  <= 1'b0;
        pass_reg      <= PASS_Y;
        column_reg    <= {COLUMN_W{1'b0}};
        index_reg     <= {INDEX_W{1'b0}};
        add_phase_reg <= 1'b0;
        decided_reg   <= 1'b0;
        acc_reg       <= {ACC_W{1'b0}};
      end else if (busy_reg && pass_reg == PASS_COMPARE) begin
        if (!decided_reg && new_digit != old_digit) begin
          decided_reg  <= 1'b1;
          rollback_reg <= new_digit > old_digit;
        end
        column_reg <= column_reg - 1'b1;
        if (column_reg == {COLUMN_W{1'b0}}) begin
          busy_reg <= 1'b0;
          done_reg <= 1'b1;
        end
      end else if (busy_reg && !add_phase_reg) begin
        term_reg      <= in_range ? left_digit * right_digit : {2 * DIGIT_W{1'b0}};
        add_phase_reg <= 1'b1;
      end else if (busy_reg) begin
        add_phase_reg <= 1'b0;
        index_reg     <= index_reg + 1'b1;
        if (column_end) begin
          product_reg[column_reg*DIGIT_W+:DIGIT_W] <= column_sum[DIGIT_W-1:0];
          acc_reg <= column_sum >> DIGIT_W;
          column_reg <= column_reg + 1'b1;
        end else begin
          acc_reg <= column_sum;
        end
        if (pass_end) begin
          acc_reg  <= {ACC_W{1'b0}};
          pass_reg <= pass_reg + 1'b1;
          if (pass_reg == PASS_Y) begin
            y_reg <= product_reg[OPERAND_W-1:0];
          end
          if (pass_reg == PASS_OLD) begin
            old_reg <= {column_sum[DIGIT_W-1:0], product_reg[PRODUCT_W-DIGIT_W-1:0]};
          end
          if (pass_reg == PASS_NEW) begin
            column_reg <= LAST_COLUMN;
          end
        end
      end
    end
  end

  assign busy     = busy_reg;
  assign done     = done_reg;
  assign rollback = rollback_reg;

endmodule
