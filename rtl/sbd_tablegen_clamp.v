`include "sbd_defs.vh"

// Clamp and entry write of the table generator. A gain G above the limit L is
// scaled by L times the reciprocal square root of |G|^2, with the magnitudes
// truncated so that |G| never exceeds L. Entry i - 1 is written with the gain
// of point i - 1 and its slope to point i once point i arrives.
module sbd_tablegen_clamp #(
    parameter COEF_W  = 18,
    parameter LIMIT_W = 16
) (
    input  wire                                                 clk,
    input  wire                                                 rst_n,
    input  wire [                                  LIMIT_W-1:0] limit,
    input  wire                                                 rsqrt_valid,
    input  wire [                                         23:0] rsqrt_data,
    input  wire [                         $clog2(COEF_W+5)-1:0] rsqrt_exp,
    input  wire [2*COEF_W+$clog2(`SBD_TABLES)+`SBD_INDEX_W+9:0] rsqrt_side,
    output wire                                                 tbl_wr_en,
    output wire [                      $clog2(`SBD_TABLES)-1:0] tbl_wr_table,
    output wire [                             `SBD_INDEX_W-1:0] tbl_wr_entry,
    output wire [                        `SBD_TABLE_WORD_W-1:0] tbl_wr_data,
    output wire                                                 count_up,
    output wire                                                 last_write
);

  localparam integer TABLES = `SBD_TABLES;
  localparam integer TABLE_W = $clog2(TABLES);
  localparam integer ENTRIES = `SBD_TABLE_ENTRIES;
  localparam integer ENTRY_W = `SBD_INDEX_W;
  localparam integer POINT_W = ENTRY_W + 1;
  localparam integer POINT_TAG_W = TABLE_W + POINT_W;
  localparam integer GAIN_W = `SBD_GAIN_W;
  localparam integer AMP_W = 16;
  localparam integer AMP_FRAC = 15;

  // Gain before the clamp in Q14
  localparam integer TERM_W = COEF_W + AMP_W + 1;
  localparam integer SUM_W = TERM_W + 2;
  localparam integer RAW_W = SUM_W - AMP_FRAC;
  localparam integer NORM_W = 2 * RAW_W;
  localparam integer SIDE_W = 1 + POINT_TAG_W + 2 * RAW_W;

  // Clamp scale: L * y keeps SCALE_FRAC of the reciprocal's fraction bits
  localparam integer RSQRT_FRAC = 22;
  localparam integer RSQRT_W = RSQRT_FRAC + 2;
  localparam integer RSQRT_EXP_W = $clog2(NORM_W / 2 + 1);
  localparam integer SCALE_PROD_W = LIMIT_W + RSQRT_W;
  localparam integer SCALE_DROP = 14;
  localparam integer SCALE_W = SCALE_PROD_W - SCALE_DROP;
  localparam integer SCALE_FRAC = RSQRT_FRAC - SCALE_DROP;
  localparam integer CLAMP_PROD_W = RAW_W + SCALE_W;
  localparam integer CLAMP_W = LIMIT_W + 1;
  localparam integer SHIFTED_W = CLAMP_PROD_W - SCALE_FRAC;

  localparam integer LAST_TABLE_INT = TABLES - 1;
  localparam integer LAST_ENTRY_INT = ENTRIES - 1;
  localparam [TABLE_W-1:0] LAST_TABLE = LAST_TABLE_INT[TABLE_W-1:0];
  localparam [ENTRY_W-1:0] LAST_ENTRY = LAST_ENTRY_INT[ENTRY_W-1:0];
  localparam [GAIN_W-1:0] GAIN_MAX = {1'b0, {(GAIN_W - 1) {1'b1}}};
  localparam [GAIN_W-1:0] GAIN_MIN = {1'b1, {(GAIN_W - 1) {1'b0}}};

  function automatic [GAIN_W-1:0] saturate;
    input [RAW_W-1:0] value;
    begin
      if (value[RAW_W-1:GAIN_W-1] == {(RAW_W - GAIN_W + 1) {value[RAW_W-1]}}) begin
        saturate = value[GAIN_W-1:0];
      end else begin
        saturate = value[RAW_W-1] ? GAIN_MIN : GAIN_MAX;
      end
    end
  endfunction

  // Clamp: G * (L / |G|), magnitudes truncated so that |G| never exceeds L
  reg [4:1] clamp_valid_reg;
  reg [SIDE_W-1:0] side_reg[1:3];
  reg [SCALE_PROD_W-1:0] scale_prod_reg;
  reg [RSQRT_EXP_W-1:0] exp_reg[1:2];
  reg [RAW_W-1:0] abs_i_reg;
  reg [RAW_W-1:0] abs_q_reg;
  reg [CLAMP_PROD_W-1:0] clamp_prod_i_reg;
  reg [CLAMP_PROD_W-1:0] clamp_prod_q_reg;
  reg [CLAMP_W-1:0] clamp_i_reg;
  reg [CLAMP_W-1:0] clamp_q_reg;
  reg [GAIN_W-1:0] gain_i_reg;
  reg [GAIN_W-1:0] gain_q_reg;
  reg [POINT_TAG_W-1:0] gain_tag_reg;
  reg gain_over_reg;

  wire [RAW_W-1:0] side_raw_i = rsqrt_side[RAW_W-1:0];
  wire [RAW_W-1:0] side_raw_q = rsqrt_side[2*RAW_W-1:RAW_W];
  wire [SCALE_W-1:0] scale = scale_prod_reg[SCALE_PROD_W-1:SCALE_DROP];
  wire [SHIFTED_W-1:0] shifted_i = clamp_prod_i_reg[CLAMP_PROD_W-1:SCALE_FRAC] >> exp_reg[2];
  wire [SHIFTED_W-1:0] shifted_q = clamp_prod_q_reg[CLAMP_PROD_W-1:SCALE_FRAC] >> exp_reg[2];

  wire [RAW_W-1:0] last_raw_i = side_reg[3][RAW_W-1:0];
  wire [RAW_W-1:0] last_raw_q = side_reg[3][2*RAW_W-1:RAW_W];
  wire [RAW_W-1:0] clamp_i_ext = {{(RAW_W - CLAMP_W) {1'b0}}, clamp_i_reg};
  wire [RAW_W-1:0] clamp_q_ext = {{(RAW_W - CLAMP_W) {1'b0}}, clamp_q_reg};
  wire [RAW_W-1:0] signed_i = last_raw_i[RAW_W-1] ? -clamp_i_ext : clamp_i_ext;
  wire [RAW_W-1:0] signed_q = last_raw_q[RAW_W-1] ? -clamp_q_ext : clamp_q_ext;
  wire last_over = side_reg[3][SIDE_W-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      clamp_valid_reg <= 4'b0000;
    end else begin
      clamp_valid_reg <= {clamp_valid_reg[3:1], rsqrt_valid};
    end
  end

  always @(posedge clk) begin
    side_reg[1]      <= rsqrt_side;
    side_reg[2]      <= side_reg[1];
    side_reg[3]      <= side_reg[2];
    exp_reg[1]       <= rsqrt_exp;
    exp_reg[2]       <= exp_reg[1];

    scale_prod_reg   <= limit * rsqrt_data;
    abs_i_reg        <= side_raw_i[RAW_W-1] ? -side_raw_i : side_raw_i;
    abs_q_reg        <= side_raw_q[RAW_W-1] ? -side_raw_q : side_raw_q;

    clamp_prod_i_reg <= abs_i_reg * scale;
    clamp_prod_q_reg <= abs_q_reg * scale;

    clamp_i_reg      <= shifted_i[CLAMP_W-1:0];
    clamp_q_reg      <= shifted_q[CLAMP_W-1:0];

    gain_i_reg       <= last_over ? saturate(signed_i) : saturate(last_raw_i);
    gain_q_reg       <= last_over ? saturate(signed_q) : saturate(last_raw_q);
    gain_tag_reg     <= side_reg[3][SIDE_W-2-:POINT_TAG_W];
    gain_over_reg    <= last_over;
  end

  assign count_up = clamp_valid_reg[4] && gain_over_reg;

  // The shift leaves at most L in the low bits
  wire [SHIFTED_W-CLAMP_W-1:0] shifted_i_unused = shifted_i[SHIFTED_W-1:CLAMP_W];
  wire [SHIFTED_W-CLAMP_W-1:0] shifted_q_unused = shifted_q[SHIFTED_W-1:CLAMP_W];
  wire [SCALE_FRAC-1:0] clamp_i_low_unused = clamp_prod_i_reg[SCALE_FRAC-1:0];
  wire [SCALE_FRAC-1:0] clamp_q_low_unused = clamp_prod_q_reg[SCALE_FRAC-1:0];
  wire [SCALE_DROP-1:0] scale_low_unused = scale_prod_reg[SCALE_DROP-1:0];

  // Entry write: gain of point i - 1 and its slope to point i
  wire [TABLE_W-1:0] gain_table = gain_tag_reg[POINT_TAG_W-1:POINT_W];
  wire [POINT_W-1:0] gain_point = gain_tag_reg[POINT_W-1:0];
  wire [POINT_W-1:0] prev_point = gain_point - 1'b1;
  reg wr_en_reg;
  reg [TABLE_W-1:0] wr_table_reg;
  reg [ENTRY_W-1:0] wr_entry_reg;
  reg [GAIN_W-1:0] prev_i_reg;
  reg [GAIN_W-1:0] prev_q_reg;
  reg [`SBD_TABLE_WORD_W-1:0] wr_data_reg;

  // Adjacent points differ by at most 8 (a + a2 + a3) of point 1, 18,688 LSB a
  // part, and the clamp only moves points closer together, so the slope fits
  // without saturation.
  wire [GAIN_W-1:0] slope_i = gain_i_reg - prev_i_reg;
  wire [GAIN_W-1:0] slope_q = gain_q_reg - prev_q_reg;
  wire prev_point_unused = prev_point[POINT_W-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_en_reg <= 1'b0;
    end else begin
      wr_en_reg <= clamp_valid_reg[4] && (gain_point != {POINT_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    wr_table_reg <= gain_table;
    wr_entry_reg <= prev_point[ENTRY_W-1:0];
    wr_data_reg  <= {slope_q, slope_i, prev_q_reg, prev_i_reg};
    if (clamp_valid_reg[4]) begin
      prev_i_reg <= gain_i_reg;
      prev_q_reg <= gain_q_reg;
    end
  end

  assign last_write   = wr_en_reg && (wr_table_reg == LAST_TABLE) && (wr_entry_reg == LAST_ENTRY);
  assign tbl_wr_en    = wr_en_reg;
  assign tbl_wr_table = wr_table_reg;
  assign tbl_wr_entry = wr_entry_reg;
  assign tbl_wr_data  = wr_data_reg;

endmodule
