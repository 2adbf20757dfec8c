`include "sbd_defs.vh"

// Correlation engine, shared by the chains. In GRAM a sample takes 22 cycles
// of 16 complex MAC lanes, with the products placed by a constant schedule:
// the lane sum of 24 of them gives e(n), the others go to exact accumulators.
// The product modes multiply the held Gram matrix by a vector in limbs and
// sum each row in six 17-bit columns, which are carried into 96 bits at the
// end of the row. VERIFY only needs three lanes and the lane sum.
module sbd_correlator #(
    parameter LANES = 16
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        start,
    input  wire [                 1:0] op,
    input  wire [   `SBD_TABLES*4-1:0] taps,
    input  wire [`SBD_TABLES*3*36-1:0] coef,
    input  wire [                 3:0] lane_rot,
    input  wire                        s_pair_valid,
    output wire                        s_pair_ready,
    input  wire [                31:0] s_pair_z,
    input  wire [                35:0] s_pair_y,
    input  wire                        s_pair_last,
    output wire [                 4:0] vec_addr,
    input  wire [                69:0] vec_data,
    input  wire [                 5:0] vec_frac,
    output wire                        busy,
    output wire                        done,
    input  wire                        acc_rd_en,
    input  wire [                 8:0] acc_rd_addr,
    output wire [               191:0] acc_rd_data
);

  localparam integer TABLES = `SBD_TABLES;
  localparam integer TAP_W = `SBD_TAP_W;
  localparam integer TAP_FIELD_W = 2 * TAP_W;
  localparam integer LANE_W = $clog2(LANES);
  localparam integer COLUMNS = 3 * TABLES;
  localparam integer COL_W = $clog2(COLUMNS);
  localparam integer SLOTS = 22;
  localparam integer ENTRY_W = $clog2(SLOTS);
  localparam integer PART_W = 18;
  localparam integer CPLX_W = 2 * PART_W;
  localparam integer Z_PART_W = `SBD_SAMPLE_W;
  localparam integer Z_W = `SBD_CSAMPLE_W;
  localparam integer ACC_W = 50;
  localparam integer PROD_W = 2 * PART_W + 1;
  localparam integer LEVELS = LANE_W;
  localparam integer SUM_W = PROD_W + LEVELS;
  localparam integer RES_W = 96;
  localparam integer VEC_W = 35;
  localparam integer LIMB_W = 17;
  localparam integer ADDR_W = 9;
  localparam integer COEF_FRAC = 14;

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

  // Schedule fields, as written by the generator
  localparam integer KIND_W = 3;
  localparam integer GRAM_FIELD_W = KIND_W + 2 * COL_W;
  localparam integer PROD_FIELD_W = 2 * ENTRY_W + 2;

  // Sample spacing of the pair stream
  localparam integer GAP_W = ENTRY_W;
  localparam integer GRAM_GAP_INT = SLOTS - 1;
  localparam [GAP_W-1:0] GRAM_GAP = GRAM_GAP_INT[GAP_W-1:0];
  localparam [GAP_W-1:0] VERIFY_GAP = 3;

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

  localparam [Z_W:0] E_HALF = 1 << (COEF_FRAC - 1);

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

  // Operation control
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

  wire start_op = start && !busy_reg;
  wire gram_op = op_reg == OP_GRAM;
  wire residual_op = op_reg == OP_RESIDUAL;
  wire pair_ready = phase_reg == PH_STREAM && !stream_done_reg && gap_reg == {GAP_W{1'b0}};
  wire pair_take = pair_ready && s_pair_valid;

  // Basis rule of the taps
  reg [TABLES-1:0] mask_next;
  reg [TABLES-1:0] first_next;
  integer table_num;
  integer lower;

  always @(*) begin
    for (table_num = 0; table_num < TABLES; table_num = table_num + 1) begin
      mask_next[table_num]  = 1'b0;
      first_next[table_num] = 1'b1;
      for (lower = 0; lower < table_num; lower = lower + 1) begin
        if (taps[lower*TAP_FIELD_W+:TAP_FIELD_W] == taps[table_num*TAP_FIELD_W+:TAP_FIELD_W]) begin
          mask_next[table_num] = 1'b1;
        end
        if (taps[lower*TAP_FIELD_W+:TAP_W] == taps[table_num*TAP_FIELD_W+:TAP_W]) begin
          first_next[table_num] = 1'b0;
        end
      end
    end
  end

  wire [COLUMNS-1:0] column_mask;
  genvar column;
  generate
    for (column = 0; column < COLUMNS; column = column + 1) begin : g_column_mask
      assign column_mask[column] = table_mask_reg[column/3];
    end
  endgenerate

  // Basis
  wire u_valid;
  wire [COLUMNS*CPLX_W-1:0] u_bus;
  wire [Z_W-1:0] u_z;
  wire u_last;

  sbd_corr_basis #(
      .PART_W (PART_W),
      .Z_W    (Z_W),
      .COLUMNS(COLUMNS)
  ) u_basis (
      .clk        (clk),
      .rst_n      (rst_n),
      .taps       (taps_reg),
      .table_first(table_first_reg),
      .table_mask (table_mask_reg),
      .in_valid   (pair_take && gram_op),
      .in_y       (s_pair_y),
      .in_z       (s_pair_z),
      .in_last    (s_pair_last),
      .u_valid    (u_valid),
      .u          (u_bus),
      .u_z        (u_z),
      .u_last     (u_last)
  );

  // Sample slots of GRAM and the z term of e(n)
  wire slot;
  wire [ENTRY_W-1:0] slot_cycle;
  wire slot_extra;
  wire slot_end;
  wire [CPLX_W-1:0] e_next;
  reg signed [Z_W:0] z_term_re_reg;
  reg signed [Z_W:0] z_term_im_reg;

  wire signed [Z_PART_W-1:0] u_z_re = u_z[Z_PART_W-1:0];
  wire signed [Z_PART_W-1:0] u_z_im = u_z[Z_W-1:Z_PART_W];
  wire signed [Z_W:0] z_scaled_re = {
    {(Z_W + 1 - Z_PART_W - COEF_FRAC) {u_z_re[Z_PART_W-1]}}, u_z_re, {COEF_FRAC{1'b0}}
  };
  wire signed [Z_W:0] z_scaled_im = {
    {(Z_W + 1 - Z_PART_W - COEF_FRAC) {u_z_im[Z_PART_W-1]}}, u_z_im, {COEF_FRAC{1'b0}}
  };

  always @(posedge clk) begin
    if (u_valid) begin
      z_term_re_reg <= z_scaled_re - E_HALF;
      z_term_im_reg <= z_scaled_im - E_HALF;
    end
  end

  // Schedule ROM
  wire [LANES*GRAM_FIELD_W-1:0] gram_word;
  wire [LANES*PROD_FIELD_W-1:0] prod_word;
  wire [LANE_W+ENTRY_W-1:0] loc_word;
  wire loc_valid;
  wire [LANE_W+ENTRY_W-1:0] b_loc_word;
  reg [COL_W-1:0] row_reg;
  reg [1:0] round_reg;
  reg [2:0] step_reg;
  wire [ADDR_W-1:0] loc_addr;

  sbd_corr_schedule u_schedule (
      .gram_cycle(slot_cycle),
      .gram_word (gram_word),
      .prod_row  (row_reg),
      .prod_round(round_reg[0]),
      .prod_word (prod_word),
      .loc_addr  (loc_addr),
      .loc_word  (loc_word),
      .loc_valid (loc_valid),
      .b_row     (row_reg),
      .b_word    (b_loc_word)
  );

  // VERIFY pair, issued in two cycles
  reg ver_first_reg;
  reg ver_second_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ver_first_reg  <= 1'b0;
      ver_second_reg <= 1'b0;
    end else begin
      ver_first_reg  <= pair_take && !gram_op;
      ver_second_reg <= ver_first_reg;
    end
  end

  // b_i of the current row
  wire [LANE_W-1:0] b_lane = b_loc_word[LANE_W+ENTRY_W-1:ENTRY_W];
  wire [ENTRY_W-1:0] b_entry = b_loc_word[ENTRY_W-1:0];

  // Operand select, then rotation onto the physical lanes
  wire rows_issue = phase_reg == PH_ROWS;
  wire b_round = round_reg == B_ROUND;
  wire [1:0] a_limb = b_round ? step_reg[1:0] : step_a_limb(step_reg);
  wire v_high = step_v_limb(step_reg);
  wire [LANES-1:0] iss_file_reg;
  wire [2*LANES-1:0] iss_limb_reg;
  wire [LANES-1:0] iss_conj_reg;
  wire [LANES*CPLX_W-1:0] iss_a_reg;
  wire [LANES*CPLX_W-1:0] iss_b_reg;
  wire [LANES*ENTRY_W-1:0] iss_entry_reg;
  wire [LANES-1:0] iss_acc_reg;
  wire [LANES-1:0] iss_clear_reg;
  wire [LANES-1:0] iss_sum_reg;
  wire [2:0] frac_limb;

  sbd_corr_operands #(
      .LANES  (LANES),
      .PART_W (PART_W),
      .Z_W    (Z_W),
      .COLUMNS(COLUMNS),
      .SLOTS  (SLOTS),
      .ENTRY_W(ENTRY_W),
      .VEC_W  (VEC_W),
      .LIMB_W (LIMB_W)
  ) u_operands (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start_op),
      .u_last     (u_last),
      .u_valid    (u_valid),
      .u_bus      (u_bus),
      .u_z        (u_z),
      .e_next     (e_next),
      .vec_load   (phase_reg == PH_VLOAD),
      .count      (count_reg),
      .vec_data   (vec_data),
      .pair_take  (pair_take),
      .pair_y     (s_pair_y),
      .pair_z     (s_pair_z),
      .clear      (phase_reg == PH_CLEAR),
      .slot       (slot),
      .slot_cycle (slot_cycle),
      .slot_extra (slot_extra),
      .slot_end   (slot_end),
      .gram_word  (gram_word),
      .column_mask(column_mask),
      .coef       (coef),
      .rows_issue (rows_issue),
      .b_round    (b_round),
      .a_limb     (a_limb),
      .v_high     (v_high),
      .prod_word  (prod_word),
      .b_lane     (b_lane),
      .b_entry    (b_entry),
      .vec_frac   (vec_frac),
      .frac_limb  (frac_limb),
      .ver_first  (ver_first_reg),
      .ver_second (ver_second_reg),
      .issue_file (iss_file_reg),
      .issue_limb (iss_limb_reg),
      .issue_conj (iss_conj_reg),
      .issue_a    (iss_a_reg),
      .issue_b    (iss_b_reg),
      .issue_entry(iss_entry_reg),
      .issue_acc  (iss_acc_reg),
      .issue_clear(iss_clear_reg),
      .issue_sum  (iss_sum_reg)
  );

  // Sample start, lane writes and issued entries, observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  reg iss_slot_first_reg;
  wire [LANES-1:0] lane_write;
  wire [LANES-1:0] lane_issue_acc;
  wire [LANES*ENTRY_W-1:0] lane_issue_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      iss_slot_first_reg <= 1'b0;
    end else begin
      iss_slot_first_reg <= slot && slot_cycle == {ENTRY_W{1'b0}};
    end
  end

  // Tags that travel with the issue to the lane sum
  localparam integer TAG_W = 9 + CLASS_W + COL_W;
  localparam integer TAG_ERR0 = 0;
  localparam integer TAG_ERR1 = 1;
  localparam integer TAG_VER_E = 2;
  localparam integer TAG_VER_X = 3;
  localparam integer TAG_ROW = 4;
  localparam integer TAG_NEG = 5;
  localparam integer TAG_FIRST = 6;
  localparam integer TAG_LAST = 7;
  localparam integer TAG_MASKED = 8;
  localparam integer TAG_CLASS = 9;
  localparam integer TAG_INDEX = TAG_CLASS + CLASS_W;

  wire row_last_step = b_round ? step_reg == B_LAST_STEP : !residual_op && round_reg[0] && step_reg == LAST_STEP;
  wire [CLASS_W-1:0] a_class = {1'b0, step_a_limb(step_reg)} + {2'b0, v_high};
  wire [CLASS_W-1:0] b_class = {1'b0, step_reg[1:0]} + frac_limb;
  wire [CLASS_W-1:0] step_class = b_round ? b_class : a_class;
  wire [TAG_W-1:0] tag_in;

  assign tag_in[TAG_ERR0] = slot && !slot_extra && slot_cycle == {ENTRY_W{1'b0}};
  assign tag_in[TAG_ERR1] = slot && !slot_extra && slot_cycle == {{(ENTRY_W - 1) {1'b0}}, 1'b1};
  assign tag_in[TAG_VER_E] = ver_first_reg;
  assign tag_in[TAG_VER_X] = ver_second_reg;
  assign tag_in[TAG_ROW] = rows_issue;
  assign tag_in[TAG_NEG] = residual_op && !b_round;
  assign tag_in[TAG_FIRST] = round_reg == 2'd0 && step_reg == 3'd0;
  assign tag_in[TAG_LAST] = row_last_step;
  assign tag_in[TAG_MASKED] = column_mask[row_reg];
  assign tag_in[TAG_INDEX-1:TAG_CLASS] = step_class;
  assign tag_in[TAG_W-1:TAG_INDEX] = row_reg;

  // Lanes and lane sum
  wire [LANES*2*ACC_W-1:0] lane_rd_data;
  wire [LANE_W-1:0] rd_lane;
  wire [ENTRY_W-1:0] rd_entry;
  wire rd_lane_en;
  wire signed [SUM_W-1:0] sum_re;
  wire signed [SUM_W-1:0] sum_im;
  wire [TAG_W-1:0] tag_out;

  sbd_corr_lanes #(
      .LANES    (LANES),
      .PART_W   (PART_W),
      .ACC_W    (ACC_W),
      .SLOTS    (SLOTS),
      .LIMB_W   (LIMB_W),
      .TAG_W    (TAG_W),
      .TAG_DELAY(SUM_LAT)
  ) u_lanes (
      .clk             (clk),
      .rst_n           (rst_n),
      .rot             (op_rot_reg),
      .issue_file      (iss_file_reg),
      .issue_limb      (iss_limb_reg),
      .issue_conj      (iss_conj_reg),
      .issue_a         (iss_a_reg),
      .issue_b         (iss_b_reg),
      .issue_entry     (iss_entry_reg),
      .issue_acc       (iss_acc_reg),
      .issue_clear     (iss_clear_reg),
      .issue_sum       (iss_sum_reg),
      .tag_in          (tag_in),
      .rd_en           (rd_lane_en),
      .rd_lane         (rd_lane),
      .rd_entry        (rd_entry),
      .rd_data         (lane_rd_data),
      .sum_re          (sum_re),
      .sum_im          (sum_im),
      .tag_out         (tag_out),
      .lane_write      (lane_write),
      .lane_issue_acc  (lane_issue_acc),
      .lane_issue_entry(lane_issue_entry)
  );

  // Lane sum consumers
  wire [ACC_W-1:0] ver_e;
  wire [ACC_W-1:0] ver_x;
  wire result_wr;
  wire [COL_W-1:0] result_row;
  wire [2*RES_W-1:0] result_rd_data;
  wire result_rd_en;

  sbd_corr_sums #(
      .SUM_W (SUM_W),
      .PART_W(PART_W),
      .Z_W   (Z_W),
      .ACC_W (ACC_W),
      .RES_W (RES_W),
      .ROWS  (COLUMNS),
      .ROW_W (COL_W)
  ) u_sums (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (start_op),
      .sum_re    (sum_re),
      .sum_im    (sum_im),
      .tag_err0  (tag_out[TAG_ERR0]),
      .tag_err1  (tag_out[TAG_ERR1]),
      .tag_ver_e (tag_out[TAG_VER_E]),
      .tag_ver_x (tag_out[TAG_VER_X]),
      .tag_row   (tag_out[TAG_ROW]),
      .tag_neg   (tag_out[TAG_NEG]),
      .tag_first (tag_out[TAG_FIRST]),
      .tag_last  (tag_out[TAG_LAST]),
      .tag_masked(tag_out[TAG_MASKED]),
      .tag_class (tag_out[TAG_INDEX-1:TAG_CLASS]),
      .tag_index (tag_out[TAG_W-1:TAG_INDEX]),
      .z_term_re (z_term_re_reg),
      .z_term_im (z_term_im_reg),
      .e_next    (e_next),
      .ver_e     (ver_e),
      .ver_x     (ver_x),
      .result_wr (result_wr),
      .result_row(result_row),
      .rd_en     (result_rd_en),
      .rd_addr   (acc_rd_addr[COL_W-1:0]),
      .rd_data   (result_rd_data)
  );

  // Operation sequence
  wire rows_end = rows_issue && row_reg == LAST_COLUMN && row_last_step;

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
          if (pair_take) begin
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
          end else if (b_round || step_reg != LAST_STEP) begin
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
          count_reg <= count_reg + 1'b1;
          if (count_reg == DRAIN_CYCLES) begin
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

  // Readback
  sbd_corr_readback #(
      .LANES  (LANES),
      .ENTRY_W(ENTRY_W),
      .ACC_W  (ACC_W),
      .RES_W  (RES_W),
      .COLUMNS(COLUMNS),
      .ADDR_W (ADDR_W)
  ) u_readback (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_en         (acc_rd_en),
      .rd_addr       (acc_rd_addr),
      .rd_data       (acc_rd_data),
      .busy          (busy_reg),
      .verify_held   (verify_held_reg),
      .gram_rot      (gram_rot_reg),
      .loc_addr      (loc_addr),
      .loc_word      (loc_word),
      .loc_valid     (loc_valid),
      .lane_rd_en    (rd_lane_en),
      .lane_rd_lane  (rd_lane),
      .lane_rd_entry (rd_entry),
      .lane_rd_data  (lane_rd_data),
      .ver_e         (ver_e),
      .ver_x         (ver_x),
      .result_rd_en  (result_rd_en),
      .result_rd_data(result_rd_data)
  );

  assign s_pair_ready = pair_ready;
  assign vec_addr = count_reg;
  assign busy = busy_reg;
  assign done = done_reg;

endmodule
