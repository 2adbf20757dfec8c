`include "sbd_defs.vh"

// Table generator, shared by the chains. We walk the eight tables of one chain
// point by point, i = 0 .. 64, and sum the three order terms of a point one
// term a cycle. A point above the gain limit is scaled back onto it with the
// reciprocal square root, and entry i - 1 is written as (G_(i-1), G_i - G_(i-1))
// once point i is known. A masked table runs with zero coefficients, so its
// entries come out as zeros. The order terms, the point norm and the clamp are
// modules of their own so that each can be laid out alone.
module sbd_tablegen #(
    parameter ORDERS  = 3,
    parameter COEF_W  = 18,
    parameter LIMIT_W = 16,
    parameter COUNT_W = 10
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   start,
    input  wire [`SBD_TABLES*ORDERS*2*COEF_W-1:0] coef,
    input  wire [              `SBD_TABLES*4-1:0] taps,
    input  wire [               `SBD_SHIFT_W-1:0] shift,
    input  wire [                    LIMIT_W-1:0] gain_limit,
    output wire                                   busy,
    output wire                                   done,
    output wire                                   tbl_wr_en,
    output wire [        $clog2(`SBD_TABLES)-1:0] tbl_wr_table,
    output wire [               `SBD_INDEX_W-1:0] tbl_wr_entry,
    output wire [          `SBD_TABLE_WORD_W-1:0] tbl_wr_data,
    output wire [                    COUNT_W-1:0] clamp_count
);

  localparam integer POINT_TAG_W = $clog2(`SBD_TABLES) + `SBD_INDEX_W + 1;
  localparam integer AMP_W = 16;
  localparam integer AMP_FRAC = 15;
  localparam integer SUM_W = COEF_W + AMP_W + 3;
  localparam integer RAW_W = SUM_W - AMP_FRAC;
  localparam integer NORM_W = 2 * RAW_W;
  localparam integer SIDE_W = 1 + POINT_TAG_W + 2 * RAW_W;
  localparam integer RSQRT_FRAC = 22;
  localparam integer RSQRT_W = RSQRT_FRAC + 2;
  localparam integer RSQRT_EXP_W = $clog2(NORM_W / 2 + 1);

  // Run control and order sums
  wire                   last_write;
  wire                   count_up;
  wire [    LIMIT_W-1:0] limit;
  wire                   sum_valid;
  wire [POINT_TAG_W-1:0] sum_tag;
  wire [      SUM_W-1:0] sum_i;
  wire [      SUM_W-1:0] sum_q;

  sbd_tablegen_terms #(
      .ORDERS (ORDERS),
      .COEF_W (COEF_W),
      .LIMIT_W(LIMIT_W),
      .COUNT_W(COUNT_W)
  ) u_terms (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .coef       (coef),
      .taps       (taps),
      .shift      (shift),
      .gain_limit (gain_limit),
      .last_write (last_write),
      .count_up   (count_up),
      .busy       (busy),
      .done       (done),
      .clamp_count(clamp_count),
      .limit      (limit),
      .sum_valid  (sum_valid),
      .sum_tag    (sum_tag),
      .sum_i      (sum_i),
      .sum_q      (sum_q)
  );

  // Round, |G|^2 and the limit test
  wire              norm_valid;
  wire [NORM_W-1:0] norm;
  wire [SIDE_W-1:0] norm_side;

  sbd_tablegen_norm #(
      .COEF_W (COEF_W),
      .LIMIT_W(LIMIT_W)
  ) u_norm (
      .clk       (clk),
      .rst_n     (rst_n),
      .sum_valid (sum_valid),
      .sum_tag   (sum_tag),
      .sum_i     (sum_i),
      .sum_q     (sum_q),
      .limit     (limit),
      .norm_valid(norm_valid),
      .norm      (norm),
      .norm_side (norm_side)
  );

  // Reciprocal square root of |G|^2
  wire                   rsqrt_valid;
  wire [    RSQRT_W-1:0] rsqrt_data;
  wire [RSQRT_EXP_W-1:0] rsqrt_exp;
  wire [     SIDE_W-1:0] rsqrt_side;

  sbd_rsqrt #(
      .IN_W  (NORM_W),
      .FRAC_W(RSQRT_FRAC),
      .USER_W(SIDE_W)
  ) u_rsqrt (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(norm_valid),
      .s_data (norm),
      .s_user (norm_side),
      .m_valid(rsqrt_valid),
      .m_data (rsqrt_data),
      .m_exp  (rsqrt_exp),
      .m_user (rsqrt_side)
  );

  // Clamp and entry write
  sbd_tablegen_clamp #(
      .COEF_W (COEF_W),
      .LIMIT_W(LIMIT_W)
  ) u_clamp (
      .clk         (clk),
      .rst_n       (rst_n),
      .limit       (limit),
      .rsqrt_valid (rsqrt_valid),
      .rsqrt_data  (rsqrt_data),
      .rsqrt_exp   (rsqrt_exp),
      .rsqrt_side  (rsqrt_side),
      .tbl_wr_en   (tbl_wr_en),
      .tbl_wr_table(tbl_wr_table),
      .tbl_wr_entry(tbl_wr_entry),
      .tbl_wr_data (tbl_wr_data),
      .count_up    (count_up),
      .last_write  (last_write)
  );

endmodule
