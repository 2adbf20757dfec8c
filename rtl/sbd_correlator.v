`include "sbd_defs.vh"

// Correlation engine, shared by the chains. In GRAM a sample takes 22 cycles
// of 16 complex MAC lanes, with the products placed by a constant schedule:
// the lane sum of 24 of them gives e(n), the others go to exact accumulators.
// The product modes multiply the held Gram matrix by a vector in limbs and
// sum each row in six 17-bit columns, which are carried into 96 bits at the
// end of the row. VERIFY issues two products a sample to five lanes and
// sums them, for E and X and for the steadiness sums of each segment.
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
    input  wire [                15:0] steady_rho,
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

  // Schedule fields, as written by the generator
  localparam integer KIND_W = 3;
  localparam integer GRAM_FIELD_W = KIND_W + 2 * COL_W;
  localparam integer PROD_FIELD_W = 2 * ENTRY_W + 2;

  // Issue to lane sum: issue register, lane (5), tree
  localparam integer SUM_LAT = 6 + LEVELS;
  localparam integer CLASS_W = 3;

  // Operation control
  wire start_op;
  wire pair_ready;
  wire pair_take;
  wire busy_flag;
  wire done_flag;
  wire [LANE_W-1:0] op_rot;
  wire [LANE_W-1:0] gram_rot;
  wire verify_held;
  wire [TABLES*TAP_FIELD_W-1:0] basis_taps;
  wire [TABLES-1:0] table_mask;
  wire [TABLES-1:0] table_first;
  wire [COLUMNS-1:0] column_mask;
  wire basis_valid;
  wire phase_clear;
  wire vec_load;
  wire [ENTRY_W-1:0] count;
  wire slot;
  wire [ENTRY_W-1:0] slot_cycle;
  wire slot_extra;
  wire slot_end;
  wire ver_first;
  wire ver_second;
  wire [COL_W-1:0] row;
  wire prod_round;
  wire rows_issue;
  wire b_round;
  wire [1:0] a_limb;
  wire v_high;
  wire [2:0] frac_limb;
  wire tag_err0;
  wire tag_err1;
  wire tag_neg;
  wire tag_first;
  wire tag_last;
  wire tag_masked;
  wire [CLASS_W-1:0] tag_class;
  wire result_wr;
  wire [COL_W-1:0] result_row;
  wire steady_busy;

  // Sample start, observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire slot_first;
  /* verilator lint_on UNUSEDSIGNAL */

  sbd_corr_control #(
      .LANES(LANES),
      .SLOTS(SLOTS)
  ) u_control (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .op          (op),
      .taps        (taps),
      .lane_rot    (lane_rot),
      .s_pair_valid(s_pair_valid),
      .s_pair_last (s_pair_last),
      .steady_busy (steady_busy),
      .pair_ready  (pair_ready),
      .pair_take   (pair_take),
      .op_start    (start_op),
      .busy        (busy_flag),
      .done        (done_flag),
      .op_rot      (op_rot),
      .gram_rot    (gram_rot),
      .verify_held (verify_held),
      .basis_taps  (basis_taps),
      .table_mask  (table_mask),
      .table_first (table_first),
      .column_mask (column_mask),
      .basis_valid (basis_valid),
      .clear       (phase_clear),
      .vec_load    (vec_load),
      .count       (count),
      .slot        (slot),
      .slot_cycle  (slot_cycle),
      .slot_extra  (slot_extra),
      .slot_end    (slot_end),
      .slot_first  (slot_first),
      .ver_first   (ver_first),
      .ver_second  (ver_second),
      .row         (row),
      .prod_round  (prod_round),
      .rows_issue  (rows_issue),
      .b_round     (b_round),
      .a_limb      (a_limb),
      .v_high      (v_high),
      .frac_limb   (frac_limb),
      .tag_err0    (tag_err0),
      .tag_err1    (tag_err1),
      .tag_neg     (tag_neg),
      .tag_first   (tag_first),
      .tag_last    (tag_last),
      .tag_masked  (tag_masked),
      .tag_class   (tag_class),
      .result_wr   (result_wr),
      .result_row  (result_row)
  );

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
      .taps       (basis_taps),
      .table_first(table_first),
      .table_mask (table_mask),
      .in_valid   (basis_valid),
      .in_y       (s_pair_y),
      .in_z       (s_pair_z),
      .in_last    (s_pair_last),
      .u_valid    (u_valid),
      .u          (u_bus),
      .u_z        (u_z),
      .u_last     (u_last)
  );

  // z term of e(n)
  wire signed [Z_W:0] z_term_re;
  wire signed [Z_W:0] z_term_im;

  sbd_corr_z_term #(
      .COEF_FRAC(COEF_FRAC)
  ) u_z_term (
      .clk      (clk),
      .in_valid (u_valid),
      .z        (u_z),
      .z_term_re(z_term_re),
      .z_term_im(z_term_im)
  );

  // Schedule ROM
  wire [LANES*GRAM_FIELD_W-1:0] gram_word;
  wire [LANES*PROD_FIELD_W-1:0] prod_word;
  wire [LANE_W+ENTRY_W-1:0] loc_word;
  wire loc_valid;
  wire [LANE_W+ENTRY_W-1:0] b_loc_word;
  wire [ADDR_W-1:0] loc_addr;

  sbd_corr_schedule u_schedule (
      .gram_cycle(slot_cycle),
      .gram_word (gram_word),
      .prod_row  (row),
      .prod_round(prod_round),
      .prod_word (prod_word),
      .loc_addr  (loc_addr),
      .loc_word  (loc_word),
      .loc_valid (loc_valid),
      .b_row     (row),
      .b_word    (b_loc_word)
  );

  // b_i of the current row
  wire [LANE_W-1:0] b_lane = b_loc_word[LANE_W+ENTRY_W-1:ENTRY_W];
  wire [ENTRY_W-1:0] b_entry = b_loc_word[ENTRY_W-1:0];

  // Operand select, then rotation onto the physical lanes
  wire [CPLX_W-1:0] e_next;
  wire [LANES-1:0] iss_file_reg;
  wire [2*LANES-1:0] iss_limb_reg;
  wire [LANES-1:0] iss_conj_reg;
  wire [LANES*CPLX_W-1:0] iss_a_reg;
  wire [LANES*CPLX_W-1:0] iss_b_reg;
  wire [LANES*ENTRY_W-1:0] iss_entry_reg;
  wire [LANES-1:0] iss_acc_reg;
  wire [LANES-1:0] iss_clear_reg;
  wire [LANES-1:0] iss_sum_reg;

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
      .vec_load   (vec_load),
      .count      (count),
      .vec_addr   (vec_addr),
      .vec_data   (vec_data),
      .pair_take  (pair_take),
      .pair_y     (s_pair_y),
      .pair_z     (s_pair_z),
      .clear      (phase_clear),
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
      .ver_first  (ver_first),
      .ver_second (ver_second),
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

  // Lane writes and issued entries, observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANES-1:0] lane_write;
  wire [LANES-1:0] lane_issue_acc;
  wire [LANES*ENTRY_W-1:0] lane_issue_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  // Tags that travel with the issue to the lane sum
  localparam integer TAG_W = 9 + CLASS_W + COL_W;
  localparam integer TAG_ERR0 = 0;
  localparam integer TAG_ERR1 = 1;
  localparam integer TAG_VER_E = 2;
  localparam integer TAG_VER_G = 3;
  localparam integer TAG_ROW = 4;
  localparam integer TAG_NEG = 5;
  localparam integer TAG_FIRST = 6;
  localparam integer TAG_LAST = 7;
  localparam integer TAG_MASKED = 8;
  localparam integer TAG_CLASS = 9;
  localparam integer TAG_INDEX = TAG_CLASS + CLASS_W;

  wire [TAG_W-1:0] tag_in;

  assign tag_in[TAG_ERR0] = tag_err0;
  assign tag_in[TAG_ERR1] = tag_err1;
  assign tag_in[TAG_VER_E] = ver_first;
  assign tag_in[TAG_VER_G] = ver_second;
  assign tag_in[TAG_ROW] = rows_issue;
  assign tag_in[TAG_NEG] = tag_neg;
  assign tag_in[TAG_FIRST] = tag_first;
  assign tag_in[TAG_LAST] = tag_last;
  assign tag_in[TAG_MASKED] = tag_masked;
  assign tag_in[TAG_INDEX-1:TAG_CLASS] = tag_class;
  assign tag_in[TAG_W-1:TAG_INDEX] = row;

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
      .rot             (op_rot),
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
      .tag_row   (tag_out[TAG_ROW]),
      .tag_neg   (tag_out[TAG_NEG]),
      .tag_first (tag_out[TAG_FIRST]),
      .tag_last  (tag_out[TAG_LAST]),
      .tag_masked(tag_out[TAG_MASKED]),
      .tag_class (tag_out[TAG_INDEX-1:TAG_CLASS]),
      .tag_index (tag_out[TAG_W-1:TAG_INDEX]),
      .z_term_re (z_term_re),
      .z_term_im (z_term_im),
      .e_next    (e_next),
      .ver_e     (ver_e),
      .ver_x     (ver_x),
      .result_wr (result_wr),
      .result_row(result_row),
      .rd_en     (result_rd_en),
      .rd_addr   (acc_rd_addr[COL_W-1:0]),
      .rd_data   (result_rd_data)
  );

  // Steadiness of the segments of a VERIFY pass
  wire unsteady;

  sbd_corr_steady #(
      .SUM_W(SUM_W)
  ) u_steady (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start_op),
      .rho      (steady_rho),
      .sum_re   (sum_re),
      .sum_im   (sum_im),
      .tag_power(tag_out[TAG_VER_E]),
      .tag_gain (tag_out[TAG_VER_G]),
      .busy     (steady_busy),
      .unsteady (unsteady)
  );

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
      .busy          (busy_flag),
      .verify_held   (verify_held),
      .gram_rot      (gram_rot),
      .loc_addr      (loc_addr),
      .loc_word      (loc_word),
      .loc_valid     (loc_valid),
      .lane_rd_en    (rd_lane_en),
      .lane_rd_lane  (rd_lane),
      .lane_rd_entry (rd_entry),
      .lane_rd_data  (lane_rd_data),
      .ver_e         (ver_e),
      .ver_x         (ver_x),
      .unsteady      (unsteady),
      .result_rd_en  (result_rd_en),
      .result_rd_data(result_rd_data)
  );

  assign s_pair_ready = pair_ready;
  assign busy = busy_flag;
  assign done = done_flag;

endmodule
