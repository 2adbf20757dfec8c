`include "sbd_defs.vh"

// Table generator, shared by the chains. We walk the eight tables of one chain
// point by point, i = 0 .. 64, and sum the three order terms of a point one
// term a cycle. A point above the gain limit is scaled back onto it with the
// reciprocal square root, and entry i - 1 is written as (G_(i-1), G_i - G_(i-1))
// once point i is known. A masked table runs with zero coefficients, so its
// entries come out as zeros.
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

  localparam integer TABLES = `SBD_TABLES;
  localparam integer TABLE_W = $clog2(TABLES);
  localparam integer TAP_W = `SBD_TAP_W;
  localparam integer TAP_FIELD_W = 2 * TAP_W;
  localparam integer ENTRIES = `SBD_TABLE_ENTRIES;
  localparam integer ENTRY_W = `SBD_INDEX_W;
  localparam integer POINT_W = ENTRY_W + 1;
  localparam integer ORDER_W = 2;
  localparam integer POWER_W = 2;
  localparam integer COEF_PAIR_W = 2 * COEF_W;
  localparam integer TABLE_COEF_W = ORDERS * COEF_PAIR_W;
  localparam integer SHIFT_W = `SBD_SHIFT_W;
  localparam integer GAIN_W = `SBD_GAIN_W;

  // Amplitudes and powers in Q1.15, 1.0 = 32768
  localparam integer AMP_W = 16;
  localparam integer AMP_FRAC = 15;
  localparam integer AMP_PROD_W = 2 * AMP_W;

  // Sum in Q29 and the gain before the clamp in Q14
  localparam integer TERM_W = COEF_W + AMP_W + 1;
  localparam integer SUM_W = TERM_W + 2;
  localparam integer RAW_W = SUM_W - AMP_FRAC;
  localparam integer NORM_W = 2 * RAW_W;
  localparam integer LIMIT_SQ_W = 2 * LIMIT_W;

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

  // Pipeline of the order terms
  localparam integer TERM_STAGES = 8;
  localparam integer MAG_STAGE = 6;

  localparam integer LAST_TABLE_INT = TABLES - 1;
  localparam integer LAST_ENTRY_INT = ENTRIES - 1;
  localparam integer LAST_ORDER_INT = ORDERS - 1;
  localparam [TABLE_W-1:0] LAST_TABLE = LAST_TABLE_INT[TABLE_W-1:0];
  localparam [POINT_W-1:0] LAST_POINT = ENTRIES[POINT_W-1:0];
  localparam [ENTRY_W-1:0] LAST_ENTRY = LAST_ENTRY_INT[ENTRY_W-1:0];
  localparam [ORDER_W-1:0] LAST_ORDER = LAST_ORDER_INT[ORDER_W-1:0];
  localparam [AMP_W-1:0] UNITY = 1 << AMP_FRAC;
  localparam [AMP_PROD_W-1:0] AMP_HALF = 1 << (AMP_FRAC - 1);
  localparam [SUM_W-1:0] SUM_HALF = 1 << (AMP_FRAC - 1);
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

  // Basis rule: order 0 only on the lowest table of a data tap, and a table
  // that repeats an (m, l) pair is masked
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

  // Run control and term issue
  reg busy_reg;
  reg done_reg;
  reg issue_reg;
  reg [TABLE_W-1:0] table_reg;
  reg [POINT_W-1:0] point_reg;
  reg [ORDER_W-1:0] order_reg;
  reg [TABLES-1:0] mask_reg;
  reg [TABLES-1:0] first_reg;
  reg [SHIFT_W-1:0] shift_reg;
  reg [LIMIT_W-1:0] limit_reg;
  reg [COUNT_W-1:0] count_reg;

  reg wr_en_reg;
  reg [TABLE_W-1:0] wr_table_reg;
  reg [ENTRY_W-1:0] wr_entry_reg;

  wire start_run = start && !busy_reg;
  wire last_write = wr_en_reg && (wr_table_reg == LAST_TABLE) && (wr_entry_reg == LAST_ENTRY);
  wire count_up;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b0;
      done_reg  <= 1'b0;
      issue_reg <= 1'b0;
      table_reg <= {TABLE_W{1'b0}};
      point_reg <= {POINT_W{1'b0}};
      order_reg <= {ORDER_W{1'b0}};
      mask_reg  <= {TABLES{1'b0}};
      first_reg <= {TABLES{1'b0}};
      shift_reg <= {SHIFT_W{1'b0}};
      limit_reg <= {LIMIT_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      done_reg <= last_write;

      if (start_run) begin
        busy_reg  <= 1'b1;
        issue_reg <= 1'b1;
        table_reg <= {TABLE_W{1'b0}};
        point_reg <= {POINT_W{1'b0}};
        order_reg <= {ORDER_W{1'b0}};
        mask_reg  <= mask_next;
        first_reg <= first_next;
        shift_reg <= shift;
        limit_reg <= gain_limit;
        count_reg <= {COUNT_W{1'b0}};
      end else begin
        if (last_write) begin
          busy_reg <= 1'b0;
        end

        if (count_up) begin
          count_reg <= count_reg + 1'b1;
        end

        if (issue_reg) begin
          if (order_reg != LAST_ORDER) begin
            order_reg <= order_reg + 1'b1;
          end else begin
            order_reg <= {ORDER_W{1'b0}};
            if (point_reg != LAST_POINT) begin
              point_reg <= point_reg + 1'b1;
            end else begin
              point_reg <= {POINT_W{1'b0}};
              table_reg <= table_reg + 1'b1;
              if (table_reg == LAST_TABLE) begin
                issue_reg <= 1'b0;
              end
            end
          end
        end
      end
    end
  end

  // Term selection
  wire [       AMP_W-1:0] r64;
  wire [       AMP_W-1:0] r128;
  wire [TABLE_COEF_W-1:0] table_coef = coef[table_reg*TABLE_COEF_W+:TABLE_COEF_W];
  wire [ COEF_PAIR_W-1:0] order_coef = table_coef[order_reg*COEF_PAIR_W+:COEF_PAIR_W];
  wire [       AMP_W-1:0] rom_amp = shift_reg[0] ? r128 : r64;
  wire [     POWER_W-1:0] power = order_reg + {{(POWER_W - 1) {1'b0}}, !first_reg[table_reg]};

  sbd_sqrt_rom u_sqrt_rom (
      .point(point_reg),
      .r64  (r64),
      .r128 (r128)
  );

  // Term pipeline, stages 1 .. TERM_STAGES after issue
  localparam integer TAG_W = TABLE_W + POINT_W + ORDER_W;

  reg [TERM_STAGES:1] term_valid_reg;
  reg [TAG_W-1:0] tag_reg[1:TERM_STAGES];
  reg [COEF_PAIR_W-1:0] coef_reg[1:MAG_STAGE];
  reg [POWER_W-1:0] power_reg[1:MAG_STAGE-1];
  reg [AMP_W-1:0] amp_reg[1:MAG_STAGE-1];
  reg [AMP_PROD_W-1:0] square_prod_reg;
  reg [AMP_W-1:0] amp2_reg[3:MAG_STAGE-1];
  reg [AMP_PROD_W-1:0] cube_prod_reg;
  reg [AMP_W-1:0] amp3_reg;
  reg [AMP_W-1:0] mag_reg;
  reg [TERM_W-1:0] term_i_reg;
  reg [TERM_W-1:0] term_q_reg;
  reg [SUM_W-1:0] sum_i_reg;
  reg [SUM_W-1:0] sum_q_reg;
  integer stage;

  wire [AMP_PROD_W-1:0] square_round = square_prod_reg + AMP_HALF;
  wire [AMP_PROD_W-1:0] cube_round = cube_prod_reg + AMP_HALF;
  wire [AMP_FRAC:0] square_round_unused = {square_round[AMP_PROD_W-1], square_round[AMP_FRAC-1:0]};
  wire [AMP_FRAC:0] cube_round_unused = {cube_round[AMP_PROD_W-1], cube_round[AMP_FRAC-1:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      term_valid_reg <= {TERM_STAGES{1'b0}};
    end else begin
      term_valid_reg <= {term_valid_reg[TERM_STAGES-1:1], issue_reg};
    end
  end

  always @(posedge clk) begin
    tag_reg[1]   <= {table_reg, point_reg, order_reg};
    coef_reg[1]  <= mask_reg[table_reg] ? {COEF_PAIR_W{1'b0}} : order_coef;
    power_reg[1] <= power;
    amp_reg[1]   <= rom_amp >> shift_reg[SHIFT_W-1:1];

    for (stage = 2; stage <= TERM_STAGES; stage = stage + 1) begin
      tag_reg[stage] <= tag_reg[stage-1];
    end
    for (stage = 2; stage <= MAG_STAGE; stage = stage + 1) begin
      coef_reg[stage] <= coef_reg[stage-1];
    end
    for (stage = 2; stage < MAG_STAGE; stage = stage + 1) begin
      power_reg[stage] <= power_reg[stage-1];
      amp_reg[stage]   <= amp_reg[stage-1];
    end

    // a2 and a3
    square_prod_reg <= amp_reg[1] * amp_reg[1];
    amp2_reg[3]     <= square_round[AMP_FRAC+:AMP_W];
    cube_prod_reg   <= amp2_reg[3] * amp_reg[3];
    amp2_reg[4]     <= amp2_reg[3];
    amp3_reg        <= cube_round[AMP_FRAC+:AMP_W];
    amp2_reg[5]     <= amp2_reg[4];

    case (power_reg[MAG_STAGE-1])
      2'd0:    mag_reg <= UNITY;
      2'd1:    mag_reg <= amp_reg[MAG_STAGE-1];
      2'd2:    mag_reg <= amp2_reg[MAG_STAGE-1];
      default: mag_reg <= amp3_reg;
    endcase

    term_i_reg <= $signed(coef_reg[MAG_STAGE][COEF_W-1:0]) * $signed({1'b0, mag_reg});
    term_q_reg <= $signed(coef_reg[MAG_STAGE][COEF_PAIR_W-1:COEF_W]) * $signed({1'b0, mag_reg});
  end

  // Accumulate the orders of a point
  wire [ORDER_W-1:0] sum_order = tag_reg[TERM_STAGES-1][ORDER_W-1:0];
  wire [  SUM_W-1:0] term_i_ext = {{(SUM_W - TERM_W) {term_i_reg[TERM_W-1]}}, term_i_reg};
  wire [  SUM_W-1:0] term_q_ext = {{(SUM_W - TERM_W) {term_q_reg[TERM_W-1]}}, term_q_reg};

  always @(posedge clk) begin
    if (sum_order == {ORDER_W{1'b0}}) begin
      sum_i_reg <= term_i_ext;
      sum_q_reg <= term_q_ext;
    end else begin
      sum_i_reg <= sum_i_reg + term_i_ext;
      sum_q_reg <= sum_q_reg + term_q_ext;
    end
  end

  // Point pipeline: round, |G|^2 and the limit test
  localparam integer POINT_TAG_W = TABLE_W + POINT_W;

  wire [ORDER_W-1:0] done_order = tag_reg[TERM_STAGES][ORDER_W-1:0];
  wire sum_valid = term_valid_reg[TERM_STAGES] && (done_order == LAST_ORDER);
  wire [SUM_W-1:0] sum_i_round = sum_i_reg + SUM_HALF;
  wire [SUM_W-1:0] sum_q_round = sum_q_reg + SUM_HALF;
  wire [AMP_FRAC-1:0] sum_round_unused = sum_i_round[AMP_FRAC-1:0] ^ sum_q_round[AMP_FRAC-1:0];

  reg [4:1] point_valid_reg;
  reg [POINT_TAG_W-1:0] point_tag_reg[1:4];
  reg [RAW_W-1:0] raw_i_reg[1:4];
  reg [RAW_W-1:0] raw_q_reg[1:4];
  reg [NORM_W-1:0] square_i_reg;
  reg [NORM_W-1:0] square_q_reg;
  reg [NORM_W-1:0] norm_reg;
  reg [NORM_W-1:0] norm_delay_reg;
  reg [LIMIT_SQ_W-1:0] limit_sq_reg;
  reg over_reg;
  integer point_stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      point_valid_reg <= 4'b0000;
    end else begin
      point_valid_reg <= {point_valid_reg[3:1], sum_valid};
    end
  end

  always @(posedge clk) begin
    point_tag_reg[1] <= tag_reg[TERM_STAGES][TAG_W-1:ORDER_W];
    raw_i_reg[1]     <= sum_i_round[SUM_W-1:AMP_FRAC];
    raw_q_reg[1]     <= sum_q_round[SUM_W-1:AMP_FRAC];
    for (point_stage = 2; point_stage <= 4; point_stage = point_stage + 1) begin
      point_tag_reg[point_stage] <= point_tag_reg[point_stage-1];
      raw_i_reg[point_stage]     <= raw_i_reg[point_stage-1];
      raw_q_reg[point_stage]     <= raw_q_reg[point_stage-1];
    end

    square_i_reg   <= $signed(raw_i_reg[1]) * $signed(raw_i_reg[1]);
    square_q_reg   <= $signed(raw_q_reg[1]) * $signed(raw_q_reg[1]);
    norm_reg       <= square_i_reg + square_q_reg;
    norm_delay_reg <= norm_reg;
    limit_sq_reg   <= limit_reg * limit_reg;
    over_reg       <= norm_reg > {{(NORM_W - LIMIT_SQ_W) {1'b0}}, limit_sq_reg};
  end

  // Reciprocal square root of |G|^2
  localparam integer SIDE_W = 1 + POINT_TAG_W + 2 * RAW_W;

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
      .s_valid(point_valid_reg[4]),
      .s_data (norm_delay_reg),
      .s_user ({over_reg, point_tag_reg[4], raw_q_reg[4], raw_i_reg[4]}),
      .m_valid(rsqrt_valid),
      .m_data (rsqrt_data),
      .m_exp  (rsqrt_exp),
      .m_user (rsqrt_side)
  );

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

    scale_prod_reg   <= limit_reg * rsqrt_data;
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

  assign busy         = busy_reg;
  assign done         = done_reg;
  assign tbl_wr_en    = wr_en_reg;
  assign tbl_wr_table = wr_table_reg;
  assign tbl_wr_entry = wr_entry_reg;
  assign tbl_wr_data  = wr_data_reg;
  assign clamp_count  = count_reg;

endmodule
