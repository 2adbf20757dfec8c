`include "sbd_defs.vh"

// Operation control of the correlator. A start takes the operation, the lane
// rotation and, for GRAM, the taps with their basis rule, and walks the phases
// clear, stream and drain, or vector load, rows and combine in the product
// modes. In the rows phase we step the limbs of A and V of every row and form
// the tags that travel with each issue to the lane sum.
module sbd_corr_control #(
    parameter LANES = 16,
    parameter SLOTS = 22
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            start,
    input  wire [                     1:0] op,
    input  wire [       `SBD_TABLES*4-1:0] taps,
    input  wire [       $clog2(LANES)-1:0] lane_rot,
    input  wire                            s_pair_valid,
    input  wire                            s_pair_last,
    input  wire                            steady_busy,
    output wire                            pair_ready,
    output wire                            pair_take,
    output wire                            op_start,
    output wire                            busy,
    output wire                            done,
    output wire [       $clog2(LANES)-1:0] op_rot,
    output wire [       $clog2(LANES)-1:0] gram_rot,
    output wire                            verify_held,
    output wire [       `SBD_TABLES*4-1:0] basis_taps,
    output wire [         `SBD_TABLES-1:0] table_mask,
    output wire [         `SBD_TABLES-1:0] table_first,
    output wire [       3*`SBD_TABLES-1:0] column_mask,
    output wire                            basis_valid,
    output wire                            clear,
    output wire                            vec_load,
    output wire [       $clog2(SLOTS)-1:0] count,
    input  wire                            slot,
    input  wire [       $clog2(SLOTS)-1:0] slot_cycle,
    input  wire                            slot_extra,
    input  wire                            slot_end,
    output wire                            slot_first,
    output wire                            ver_first,
    output wire                            ver_second,
    output wire [$clog2(3*`SBD_TABLES)-1:0] row,
    output wire                            prod_round,
    output wire                            rows_issue,
    output wire                            b_round,
    output wire [                     1:0] a_limb,
    output wire                            v_high,
    input  wire [                     2:0] frac_limb,
    output wire                            tag_err0,
    output wire                            tag_err1,
    output wire                            tag_neg,
    output wire                            tag_first,
    output wire                            tag_last,
    output wire                            tag_masked,
    output wire [                     2:0] tag_class,
    input  wire                            result_wr,
    input  wire [$clog2(3*`SBD_TABLES)-1:0] result_row
);

  localparam integer TABLES = `SBD_TABLES;
  localparam integer TAP_FIELD_W = 2 * `SBD_TAP_W;
  localparam integer LANE_W = $clog2(LANES);
  localparam integer COLUMNS = 3 * TABLES;
  localparam integer COL_W = $clog2(COLUMNS);
  localparam integer ENTRY_W = $clog2(SLOTS);
  localparam integer LEVELS = LANE_W;

  // Operations
  localparam [1:0] OP_GRAM = 2'd0;
  localparam [1:0] OP_VERIFY = 2'd1;
  localparam [1:0] OP_RESIDUAL = 2'd2;

  // Phases
  localparam [2:0] PH_IDLE = 3'd0;
  localparam [2:0] PH_CLEAR = 3'd1;
  localparam [2:0] PH_STREAM = 3'd2;
  localparam [2:0] PH_VLOAD = 3'd3;
  localparam [2:0] PH_ROWS = 3'd4;
  localparam [2:0] PH_DRAIN = 3'd5;
  localparam [2:0] PH_COMBINE = 3'd6;

  // Sample spacing of the pair stream
  localparam integer GAP_W = ENTRY_W;
  localparam integer GRAM_GAP_INT = SLOTS - 1;
  localparam [GAP_W-1:0] GRAM_GAP = GRAM_GAP_INT[GAP_W-1:0];
  localparam [GAP_W-1:0] VERIFY_GAP = 1;

  // Issue to lane sum: issue register, lane (5), tree
  localparam integer SUM_LAT = 6 + LEVELS;
  localparam integer DRAIN_INT = SUM_LAT + 2;
  localparam integer LAST_SLOT_INT = SLOTS - 1;
  localparam integer LAST_COLUMN_INT = COLUMNS - 1;
  localparam [ENTRY_W-1:0] DRAIN_CYCLES = DRAIN_INT[ENTRY_W-1:0];
  localparam [ENTRY_W-1:0] LAST_SLOT = LAST_SLOT_INT[ENTRY_W-1:0];
  localparam [COL_W-1:0] LAST_COLUMN = LAST_COLUMN_INT[COL_W-1:0];

  // Product rows: six limb steps a round, limbs of A (k) and of V (l)
  localparam integer CLASS_W = 3;
  localparam [2:0] LAST_STEP = 3'd5;
  localparam [2:0] B_LAST_STEP = 3'd2;
  localparam [1:0] B_ROUND = 2'd2;

  // Limb k of A and l of V of each step, k + l is the column of the sum
  function automatic [1:0] step_a_limb;
    input [2:0] step;
    begin
      case (step)
        3'd1, 3'd4: step_a_limb = 2'd1;
        3'd3, 3'd5: step_a_limb = 2'd2;
        default: step_a_limb = 2'd0;
      endcase
    end
  endfunction

  function automatic step_v_limb;
    input [2:0] step;
    begin
      step_v_limb = step == 3'd2 || step == 3'd4 || step == 3'd5;
    end
  endfunction

  // Operation state and settings
  reg [2:0] phase_reg;
  reg [1:0] op_reg;
  reg busy_reg;
  reg done_reg;
  reg [LANE_W-1:0] op_rot_reg;
  reg [LANE_W-1:0] gram_rot_reg;
  reg [TABLES*TAP_FIELD_W-1:0] taps_reg;
  reg [TABLES-1:0] table_mask_reg;
  reg [TABLES-1:0] table_first_reg;
  reg verify_held_reg;
  reg [ENTRY_W-1:0] count_reg;
  reg [GAP_W-1:0] gap_reg;
  reg stream_done_reg;
  reg [COL_W-1:0] row_reg;
  reg [1:0] round_reg;
  reg [2:0] step_reg;

  wire start_op = start && !busy_reg;
  wire gram_op = op_reg == OP_GRAM;
  wire residual_op = op_reg == OP_RESIDUAL;
  wire ready = phase_reg == PH_STREAM && !stream_done_reg && gap_reg == {GAP_W{1'b0}};
  wire take = ready && s_pair_valid;

  // Basis rule of the taps
  wire [TABLES-1:0] mask_next;
  wire [TABLES-1:0] first_next;

  sbd_basis_rule u_basis_rule (
      .taps (taps),
      .mask (mask_next),
      .first(first_next)
  );

  genvar column;
  generate
    for (column = 0; column < COLUMNS; column = column + 1) begin : g_column_mask
      assign column_mask[column] = table_mask_reg[column/3];
    end
  endgenerate

  // VERIFY pair, issued in two cycles
  reg ver_first_reg;
  reg ver_second_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ver_first_reg  <= 1'b0;
      ver_second_reg <= 1'b0;
    end else begin
      ver_first_reg  <= take && !gram_op;
      ver_second_reg <= ver_first_reg;
    end
  end

  // Sample start, for the bound checker
  reg slot_first_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_first_reg <= 1'b0;
    end else begin
      slot_first_reg <= slot && slot_cycle == {ENTRY_W{1'b0}};
    end
  end

  // Limbs and tags of the row steps
  wire rows_step = phase_reg == PH_ROWS;
  wire b_step = round_reg == B_ROUND;
  wire row_last_step = b_step ? step_reg == B_LAST_STEP : !residual_op && round_reg[0] && step_reg == LAST_STEP;
  wire rows_end = rows_step && row_reg == LAST_COLUMN && row_last_step;
  wire [CLASS_W-1:0] a_class = {1'b0, step_a_limb(step_reg)} + {2'b0, step_v_limb(step_reg)};
  wire [CLASS_W-1:0] b_class = {1'b0, step_reg[1:0]} + frac_limb;

  assign a_limb = b_step ? step_reg[1:0] : step_a_limb(step_reg);
  assign v_high = step_v_limb(step_reg);
  assign tag_err0 = slot && !slot_extra && slot_cycle == {ENTRY_W{1'b0}};
  assign tag_err1 = slot && !slot_extra && slot_cycle == {{(ENTRY_W - 1) {1'b0}}, 1'b1};
  assign tag_neg = residual_op && !b_step;
  assign tag_first = round_reg == 2'd0 && step_reg == 3'd0;
  assign tag_last = row_last_step;
  assign tag_masked = column_mask[row_reg];
  assign tag_class = b_step ? b_class : a_class;

  // Operation sequence
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg       <= PH_IDLE;
      op_reg          <= OP_GRAM;
      busy_reg        <= 1'b0;
      done_reg        <= 1'b0;
      op_rot_reg      <= {LANE_W{1'b0}};
      gram_rot_reg    <= {LANE_W{1'b0}};
      taps_reg        <= {TABLES * TAP_FIELD_W{1'b0}};
      table_mask_reg  <= {TABLES{1'b0}};
      table_first_reg <= {TABLES{1'b0}};
      verify_held_reg <= 1'b0;
      count_reg       <= {ENTRY_W{1'b0}};
      gap_reg         <= {GAP_W{1'b0}};
      stream_done_reg <= 1'b0;
      row_reg         <= {COL_W{1'b0}};
      round_reg       <= 2'd0;
      step_reg        <= 3'd0;
    end else begin
      done_reg <= 1'b0;
      if (gap_reg != {GAP_W{1'b0}}) begin
        gap_reg <= gap_reg - 1'b1;
      end
      case (phase_reg)
        PH_IDLE: begin
          if (start_op) begin
            busy_reg        <= 1'b1;
            op_reg          <= op;
            count_reg       <= {ENTRY_W{1'b0}};
            stream_done_reg <= 1'b0;
            gap_reg         <= {GAP_W{1'b0}};
            row_reg         <= {COL_W{1'b0}};
            round_reg       <= 2'd0;
            step_reg        <= 3'd0;
            if (op == OP_GRAM) begin
              phase_reg       <= PH_CLEAR;
              op_rot_reg      <= lane_rot;
              gram_rot_reg    <= lane_rot;
              taps_reg        <= taps;
              table_mask_reg  <= mask_next;
              table_first_reg <= first_next;
              verify_held_reg <= 1'b0;
            end else if (op == OP_VERIFY) begin
              phase_reg       <= PH_STREAM;
              op_rot_reg      <= lane_rot;
              verify_held_reg <= 1'b1;
            end else begin
              phase_reg  <= PH_VLOAD;
              op_rot_reg <= gram_rot_reg;
            end
          end
        end
        PH_CLEAR: begin
          count_reg <= count_reg + 1'b1;
          if (count_reg == LAST_SLOT) begin
            phase_reg <= PH_STREAM;
          end
        end
        PH_STREAM: begin
          if (take) begin
            gap_reg         <= gram_op ? GRAM_GAP : VERIFY_GAP;
            stream_done_reg <= s_pair_last;
          end
          if (gram_op ? slot_end && slot_extra : stream_done_reg && !ver_first_reg && !ver_second_reg) begin
            phase_reg <= PH_DRAIN;
            count_reg <= {ENTRY_W{1'b0}};
          end
        end
        PH_VLOAD: begin
          count_reg <= count_reg + 1'b1;
          if (count_reg == LAST_COLUMN) begin
            phase_reg <= PH_ROWS;
          end
        end
        PH_ROWS: begin
          if (row_last_step) begin
            step_reg  <= 3'd0;
            round_reg <= 2'd0;
            row_reg   <= row_reg + 1'b1;
          end else if (b_step || step_reg != LAST_STEP) begin
            step_reg <= step_reg + 3'd1;
          end else begin
            step_reg  <= 3'd0;
            round_reg <= round_reg + 2'd1;
          end
          if (rows_end) begin
            phase_reg <= PH_COMBINE;
          end
        end
        PH_COMBINE: begin
          if (result_wr && result_row == LAST_COLUMN) begin
            phase_reg <= PH_IDLE;
            busy_reg  <= 1'b0;
            done_reg  <= 1'b1;
          end
        end
        PH_DRAIN: begin
          if (count_reg != DRAIN_CYCLES) begin
            count_reg <= count_reg + 1'b1;
          end
          // A VERIFY pass ends once the test of its last segment has finished
          if (count_reg == DRAIN_CYCLES && !steady_busy) begin
            phase_reg <= PH_IDLE;
            busy_reg  <= 1'b0;
            done_reg  <= 1'b1;
          end
        end
        default: begin
          phase_reg <= PH_IDLE;
          busy_reg  <= 1'b0;
        end
      endcase
    end
  end

  assign pair_ready = ready;
  assign pair_take = take;
  assign op_start = start_op;
  assign busy = busy_reg;
  assign done = done_reg;
  assign op_rot = op_rot_reg;
  assign gram_rot = gram_rot_reg;
  assign verify_held = verify_held_reg;
  assign basis_taps = taps_reg;
  assign table_mask = table_mask_reg;
  assign table_first = table_first_reg;
  assign basis_valid = take && gram_op;
  assign clear = phase_reg == PH_CLEAR;
  assign vec_load = phase_reg == PH_VLOAD;
  assign count = count_reg;
  assign slot_first = slot_first_reg;
  assign ver_first = ver_first_reg;
  assign ver_second = ver_second_reg;
  assign row = row_reg;
  assign prod_round = round_reg[0];
  assign rows_issue = rows_step;
  assign b_round = b_step;

endmodule
