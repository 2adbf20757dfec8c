`include "sbd_defs.vh"

// Basis generator of the correlation engine. Each pair first gets its
// magnitude a, a2 and a3, which then enter the memory taps together with the
// sample. The 24 columns are formed one table a cycle from the taps, three
// products at a time, and held until the next pair. Pairs must come at least
// 22 cycles apart, so at most two are in flight.
module sbd_corr_basis #(
    parameter PART_W  = 18,
    parameter Z_W     = 32,
    parameter COLUMNS = 24
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [   `SBD_TABLES*4-1:0] taps,
    input  wire [     `SBD_TABLES-1:0] table_first,
    input  wire [     `SBD_TABLES-1:0] table_mask,
    input  wire                        in_valid,
    input  wire [        2*PART_W-1:0] in_y,
    input  wire [             Z_W-1:0] in_z,
    input  wire                        in_last,
    output wire                        u_valid,
    output wire [COLUMNS*2*PART_W-1:0] u,
    output wire [             Z_W-1:0] u_z,
    output wire                        u_last
);

  localparam integer TABLES = `SBD_TABLES;
  localparam integer TABLE_W = $clog2(TABLES);
  localparam integer TAP_W = `SBD_TAP_W;
  localparam integer TAP_FIELD_W = 2 * TAP_W;
  localparam integer DEPTH = 1 << TAP_W;
  localparam integer ORDERS = 3;
  localparam integer CPLX_W = 2 * PART_W;
  localparam integer MULT_W = 2 * PART_W;
  localparam integer POWER_W = 2 * PART_W;
  localparam integer ROOT_W = POWER_W / 2;
  localparam integer MAG_W = PART_W - 1;
  localparam integer FRAC = 15;
  localparam integer SQRT_LAT = ROOT_W;

  // Input, square, power, root, a, a·a, a2, a2·a, a3
  localparam integer STAGES = SQRT_LAT + 8;

  localparam [MAG_W-1:0] MAG_MAX = {MAG_W{1'b1}};
  localparam [PART_W-1:0] UNITY = 1 << FRAC;
  localparam [MULT_W-1:0] HALF = 1 << (FRAC - 1);
  localparam integer LAST_TABLE_INT = TABLES - 1;
  localparam [TABLE_W-1:0] LAST_TABLE = LAST_TABLE_INT[TABLE_W-1:0];

  // Rounding drops the fraction bits of the products
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [MAG_W-1:0] round_power;
    input [2*MAG_W-1:0] product;
    reg [2*MAG_W:0] total;
    reg [2*MAG_W-FRAC:0] rounded;
    begin
      total   = {1'b0, product} + HALF[2*MAG_W:0];
      rounded = total[2*MAG_W:FRAC];
      if (rounded > {{(2 * MAG_W - FRAC + 1 - MAG_W) {1'b0}}, MAG_MAX}) begin
        round_power = MAG_MAX;
      end else begin
        round_power = rounded[MAG_W-1:0];
      end
    end
  endfunction

  function automatic [PART_W-1:0] round_part;
    input signed [MULT_W-1:0] product;
    reg signed [MULT_W-1:0] total;
    reg signed [MULT_W-FRAC-1:0] rounded;
    begin
      total   = product + $signed(HALF);
      rounded = total[MULT_W-1:FRAC];
      if (rounded[MULT_W-FRAC-1:PART_W-1] == {(MULT_W - FRAC - PART_W + 1) {rounded[MULT_W-FRAC-1]}}) begin
        round_part = rounded[PART_W-1:0];
      end else begin
        round_part = {rounded[MULT_W-FRAC-1], {(PART_W - 1) {~rounded[MULT_W-FRAC-1]}}};
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Pair in flight: two holding slots, written and read in turn
  reg [STAGES-1:0] stage_valid;
  reg wr_slot_reg;
  reg rd_slot_reg;
  reg [CPLX_W-1:0] hold_y[0:1];
  reg [Z_W-1:0] hold_z[0:1];
  reg hold_last[0:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= {STAGES{1'b0}};
      wr_slot_reg <= 1'b0;
      rd_slot_reg <= 1'b0;
    end else begin
      stage_valid <= {stage_valid[STAGES-2:0], in_valid};
      if (in_valid) begin
        wr_slot_reg <= !wr_slot_reg;
      end
      if (stage_valid[STAGES-1]) begin
        rd_slot_reg <= !rd_slot_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      hold_y[wr_slot_reg]    <= in_y;
      hold_z[wr_slot_reg]    <= in_z;
      hold_last[wr_slot_reg] <= in_last;
    end
  end

  // Magnitude and powers. The pipeline runs freely on in_y, so a, a2 and a3
  // must leave it in the same cycle, or the next pair on the bus leaks in.
  reg signed [PART_W-1:0] y_re_reg;
  reg signed [PART_W-1:0] y_im_reg;
  reg [POWER_W-1:0] re_sq_reg;
  reg [POWER_W-1:0] im_sq_reg;
  reg [POWER_W-1:0] power_reg;
  wire [ROOT_W-1:0] root;
  reg [MAG_W-1:0] a1_reg;
  reg [2*MAG_W-1:0] a1_sq_reg;
  reg [MAG_W-1:0] a1_hold_reg;
  reg [MAG_W-1:0] a2_reg;
  reg [MAG_W-1:0] a1_late_reg;
  reg [MAG_W-1:0] a1_wait_reg;
  reg [2*MAG_W-1:0] a2_a1_reg;
  reg [MAG_W-1:0] a2_hold_reg;
  reg [MAG_W-1:0] a3_reg;
  reg [MAG_W-1:0] a1_out_reg;
  reg [MAG_W-1:0] a2_out_reg;

  always @(posedge clk) begin
    y_re_reg  <= in_y[PART_W-1:0];
    y_im_reg  <= in_y[CPLX_W-1:PART_W];
    re_sq_reg <= y_re_reg * y_re_reg;
    im_sq_reg <= y_im_reg * y_im_reg;
    power_reg <= re_sq_reg + im_sq_reg;
  end

  sbd_isqrt #(
      .IN_W(POWER_W)
  ) u_isqrt (
      .clk     (clk),
      .radicand(power_reg),
      .root    (root)
  );

  always @(posedge clk) begin
    a1_reg      <= (root > {{(ROOT_W - MAG_W) {1'b0}}, MAG_MAX}) ? MAG_MAX : root[MAG_W-1:0];
    a1_sq_reg   <= a1_reg * a1_reg;
    a1_hold_reg <= a1_reg;
    a2_reg      <= round_power(a1_sq_reg);
    a1_late_reg <= a1_hold_reg;
    a2_a1_reg   <= a2_reg * a1_late_reg;
    a2_hold_reg <= a2_reg;
    a3_reg      <= round_power(a2_a1_reg);
    a1_wait_reg <= a1_late_reg;
    a1_out_reg  <= a1_wait_reg;
    a2_out_reg  <= a2_hold_reg;
  end

  // Memory taps, index k holding sample n - k
  reg [CPLX_W-1:0] y_tap[0:DEPTH-1];
  reg [MAG_W-1:0] a1_tap[0:DEPTH-1];
  reg [MAG_W-1:0] a2_tap[0:DEPTH-1];
  reg [MAG_W-1:0] a3_tap[0:DEPTH-1];
  reg [Z_W-1:0] z_reg;
  reg last_reg;
  integer lag;

  wire tap_shift = stage_valid[STAGES-1];

  always @(posedge clk) begin
    if (tap_shift) begin
      for (lag = DEPTH - 1; lag > 0; lag = lag - 1) begin
        y_tap[lag]  <= y_tap[lag-1];
        a1_tap[lag] <= a1_tap[lag-1];
        a2_tap[lag] <= a2_tap[lag-1];
        a3_tap[lag] <= a3_tap[lag-1];
      end
      y_tap[0]  <= hold_y[rd_slot_reg];
      a1_tap[0] <= a1_out_reg;
      a2_tap[0] <= a2_out_reg;
      a3_tap[0] <= a3_reg;
      z_reg     <= hold_z[rd_slot_reg];
      last_reg  <= hold_last[rd_slot_reg];
    end
  end

  // Column walk, one table a cycle
  reg walk_reg;
  reg [TABLE_W-1:0] walk_table_reg;
  reg sel_valid_reg;
  reg [TABLE_W-1:0] sel_table_reg;
  reg prod_valid_reg;
  reg [TABLE_W-1:0] prod_table_reg;
  reg done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_reg       <= 1'b0;
      walk_table_reg <= {TABLE_W{1'b0}};
      sel_valid_reg  <= 1'b0;
      prod_valid_reg <= 1'b0;
      done_reg       <= 1'b0;
    end else begin
      if (tap_shift) begin
        walk_reg       <= 1'b1;
        walk_table_reg <= {TABLE_W{1'b0}};
      end else if (walk_reg) begin
        walk_reg       <= walk_table_reg != LAST_TABLE;
        walk_table_reg <= walk_table_reg + 1'b1;
      end
      sel_valid_reg  <= walk_reg;
      prod_valid_reg <= sel_valid_reg;
      done_reg       <= prod_valid_reg && prod_table_reg == LAST_TABLE;
    end
  end

  // Operands of the three columns of the table
  wire [TAP_FIELD_W-1:0] walk_taps = taps[walk_table_reg*TAP_FIELD_W+:TAP_FIELD_W];
  wire [TAP_W-1:0] walk_m = walk_taps[TAP_W-1:0];
  wire [TAP_W-1:0] walk_l = walk_taps[TAP_FIELD_W-1:TAP_W];
  wire walk_first = table_first[walk_table_reg];
  wire walk_mask = table_mask[walk_table_reg];

  reg [CPLX_W-1:0] sel_y_reg;
  reg [PART_W-1:0] sel_weight_reg[0:ORDERS-1];
  reg signed [MULT_W-1:0] prod_re_reg[0:ORDERS-1];
  reg signed [MULT_W-1:0] prod_im_reg[0:ORDERS-1];
  reg [CPLX_W-1:0] column_reg[0:COLUMNS-1];
  integer order;
  integer column_order;

  // Orders 0 to 2 on the first table of a data tap, 1 to 3 on the others
  always @(posedge clk) begin
    sel_y_reg     <= y_tap[walk_m];
    sel_table_reg <= walk_table_reg;
    if (walk_mask) begin
      sel_weight_reg[0] <= {PART_W{1'b0}};
      sel_weight_reg[1] <= {PART_W{1'b0}};
      sel_weight_reg[2] <= {PART_W{1'b0}};
    end else if (walk_first) begin
      sel_weight_reg[0] <= UNITY;
      sel_weight_reg[1] <= {1'b0, a1_tap[walk_l]};
      sel_weight_reg[2] <= {1'b0, a2_tap[walk_l]};
    end else begin
      sel_weight_reg[0] <= {1'b0, a1_tap[walk_l]};
      sel_weight_reg[1] <= {1'b0, a2_tap[walk_l]};
      sel_weight_reg[2] <= {1'b0, a3_tap[walk_l]};
    end
  end

  always @(posedge clk) begin
    prod_table_reg <= sel_table_reg;
    for (order = 0; order < ORDERS; order = order + 1) begin
      prod_re_reg[order] <= $signed(sel_y_reg[PART_W-1:0]) * $signed(sel_weight_reg[order]);
      prod_im_reg[order] <= $signed(sel_y_reg[CPLX_W-1:PART_W]) * $signed(sel_weight_reg[order]);
    end
  end

  always @(posedge clk) begin
    if (prod_valid_reg) begin
      for (column_order = 0; column_order < ORDERS; column_order = column_order + 1) begin
        column_reg[prod_table_reg*ORDERS+column_order] <= {
          round_part(prod_im_reg[column_order]), round_part(prod_re_reg[column_order])
        };
      end
    end
  end

  genvar column;
  generate
    for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
      assign u[column*CPLX_W+:CPLX_W] = column_reg[column];
    end
  endgenerate

  assign u_valid = done_reg;
  assign u_z = z_reg;
  assign u_last = last_reg;

endmodule
