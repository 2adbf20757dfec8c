`include "sbd_defs.vh"

// Run control and order terms of the table generator. A run issues one term a
// cycle, table by table, point by point and order by order, and the term
// pipeline forms c * a^k with the amplitude a from the square root ROM. The
// terms of a point are summed as they arrive, and the sum leaves with its
// table and point.
module sbd_tablegen_terms #(
    parameter ORDERS  = 3,
    parameter COEF_W  = 18,
    parameter LIMIT_W = 16,
    parameter COUNT_W = 10
) (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire                                      start,
    input  wire [   `SBD_TABLES*ORDERS*2*COEF_W-1:0] coef,
    input  wire [                 `SBD_TABLES*4-1:0] taps,
    input  wire [                  `SBD_SHIFT_W-1:0] shift,
    input  wire [                       LIMIT_W-1:0] gain_limit,
    input  wire                                      last_write,
    input  wire                                      count_up,
    output wire                                      busy,
    output wire                                      done,
    output wire [                       COUNT_W-1:0] clamp_count,
    output wire [                       LIMIT_W-1:0] limit,
    output wire                                      sum_valid,
    output wire [$clog2(`SBD_TABLES)+`SBD_INDEX_W:0] sum_tag,
    output wire [                       COEF_W+18:0] sum_i,
    output wire [                       COEF_W+18:0] sum_q
);

  localparam integer TABLES = `SBD_TABLES;
  localparam integer TABLE_W = $clog2(TABLES);
  localparam integer ENTRIES = `SBD_TABLE_ENTRIES;
  localparam integer ENTRY_W = `SBD_INDEX_W;
  localparam integer POINT_W = ENTRY_W + 1;
  localparam integer ORDER_W = 2;
  localparam integer POWER_W = 2;
  localparam integer COEF_PAIR_W = 2 * COEF_W;
  localparam integer TABLE_COEF_W = ORDERS * COEF_PAIR_W;
  localparam integer SHIFT_W = `SBD_SHIFT_W;

  // Amplitudes and powers in Q1.15, 1.0 = 32768
  localparam integer AMP_W = 16;
  localparam integer AMP_FRAC = 15;
  localparam integer AMP_PROD_W = 2 * AMP_W;

  // Sum in Q29
  localparam integer TERM_W = COEF_W + AMP_W + 1;
  localparam integer SUM_W = TERM_W + 2;

  // Pipeline of the order terms
  localparam integer TERM_STAGES = 8;
  localparam integer MAG_STAGE = 6;

  localparam integer LAST_TABLE_INT = TABLES - 1;
  localparam integer LAST_ORDER_INT = ORDERS - 1;
  localparam [TABLE_W-1:0] LAST_TABLE = LAST_TABLE_INT[TABLE_W-1:0];
  localparam [POINT_W-1:0] LAST_POINT = ENTRIES[POINT_W-1:0];
  localparam [ORDER_W-1:0] LAST_ORDER = LAST_ORDER_INT[ORDER_W-1:0];
  localparam [AMP_W-1:0] UNITY = 1 << AMP_FRAC;
  localparam [AMP_PROD_W-1:0] AMP_HALF = 1 << (AMP_FRAC - 1);

  // Basis rule of the taps
  wire [TABLES-1:0] mask_next;
  wire [TABLES-1:0] first_next;

  sbd_basis_rule u_basis_rule (
      .taps (taps),
      .mask (mask_next),
      .first(first_next)
  );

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

  wire start_run = start && !busy_reg;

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

  // Sum of the last order
  wire [ORDER_W-1:0] done_order = tag_reg[TERM_STAGES][ORDER_W-1:0];

  assign busy        = busy_reg;
  assign done        = done_reg;
  assign clamp_count = count_reg;
  assign limit       = limit_reg;
  assign sum_valid   = term_valid_reg[TERM_STAGES] && (done_order == LAST_ORDER);
  assign sum_tag     = tag_reg[TERM_STAGES][TAG_W-1:ORDER_W];
  assign sum_i       = sum_i_reg;
  assign sum_q       = sum_q_reg;

endmodule
