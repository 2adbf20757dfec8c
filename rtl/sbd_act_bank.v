// Bank control of one actuator. We hold the commit point until its beat
// arrives, give every lane of the beat at the actuator input its bank and
// delay those banks to the table reads. Table writes are decoded here and
// always go to the shadow bank.
`include "sbd_defs.vh"

module sbd_act_bank (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [  `SBD_BEAT_CNT_W-1:0] beat_count,
    input  wire                         commit_req,
    input  wire [  `SBD_BEAT_CNT_W-1:0] commit_beat,
    input  wire [                  1:0] commit_lane,
    output wire                         active_bank,
    output wire                         commit_pending,
    output wire                         commit_late,
    output wire [       `SBD_LANES-1:0] read_bank,
    input  wire                         tbl_wr_en,
    input  wire [                  2:0] tbl_wr_table,
    input  wire [     `SBD_INDEX_W-1:0] tbl_wr_entry,
    output wire [      `SBD_TABLES-1:0] table_wr_en,
    output wire [`SBD_TABLE_ADDR_W-1:0] table_wr_addr
);

  localparam LANES = `SBD_LANES;
  localparam TABLES = `SBD_TABLES;
  localparam CNT_W = `SBD_BEAT_CNT_W;
  localparam LANE_W = 2;
  localparam DRAIN_W = 3;
  localparam INDEX_STAGE = 3;

  // Commit point. The pending flag lasts until the swap beat has read its
  // tables in cycle n+3, so that no table write can reach a bank it still reads.
  reg active_bank_reg;
  reg wait_reg;
  reg [CNT_W-1:0] point_beat_reg;
  reg [LANE_W-1:0] point_lane_reg;
  reg [DRAIN_W-1:0] drain_reg;
  reg commit_late_reg;

  wire commit_idle = !wait_reg && (drain_reg == {DRAIN_W{1'b0}});
  wire commit_accept = commit_req && commit_idle;
  wire [CNT_W-1:0] commit_lead = commit_beat - beat_count;
  wire commit_is_late = commit_lead[CNT_W-1];
  wire commit_is_now = commit_is_late || (commit_lead == {CNT_W{1'b0}});
  wire [LANE_W-1:0] request_lane = commit_is_late ? {LANE_W{1'b0}} : commit_lane;
  wire point_reached = wait_reg && (point_beat_reg == beat_count);
  wire swap = (commit_accept && commit_is_now) || point_reached;
  wire [LANE_W-1:0] swap_lane = commit_accept ? request_lane : point_lane_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_bank_reg <= 1'b0;
      wait_reg        <= 1'b0;
      point_beat_reg  <= {CNT_W{1'b0}};
      point_lane_reg  <= {LANE_W{1'b0}};
      drain_reg       <= {DRAIN_W{1'b0}};
      commit_late_reg <= 1'b0;
    end else begin
      active_bank_reg <= active_bank_reg ^ swap;
      drain_reg       <= {drain_reg[DRAIN_W-2:0], swap};
      commit_late_reg <= commit_accept && commit_is_late;

      if (commit_accept && !commit_is_now) begin
        wait_reg       <= 1'b1;
        point_beat_reg <= commit_beat;
        point_lane_reg <= commit_lane;
      end else if (point_reached) begin
        wait_reg <= 1'b0;
      end
    end
  end

  assign active_bank = active_bank_reg;
  assign commit_pending = commit_req || wait_reg || (drain_reg != {DRAIN_W{1'b0}});
  assign commit_late = commit_late_reg;

  // Bank of every lane of the beat at s_data
  wire [LANES-1:0] lane_bank;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane_bank
      assign lane_bank[lane] = active_bank_reg ^ (swap && (lane >= swap_lane));
    end
  endgenerate

  // Bank delay to the table reads
  reg [LANES-1:0] bank_delay_reg[1:INDEX_STAGE];

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_delay_reg[1] <= {LANES{1'b0}};
    end else begin
      bank_delay_reg[1] <= lane_bank;
    end
  end

  genvar stage;
  generate
    for (stage = 2; stage <= INDEX_STAGE; stage = stage + 1) begin : g_bank
      always @(posedge clk) begin
        if (!rst_n) begin
          bank_delay_reg[stage] <= {LANES{1'b0}};
        end else begin
          bank_delay_reg[stage] <= bank_delay_reg[stage-1];
        end
      end
    end
  endgenerate

  assign read_bank = bank_delay_reg[INDEX_STAGE];

  // Table writes go to the shadow bank of all lanes
  assign table_wr_addr = {!active_bank_reg, tbl_wr_entry};

  genvar table_num;
  generate
    for (table_num = 0; table_num < TABLES; table_num = table_num + 1) begin : g_table_wr
      assign table_wr_en[table_num] = tbl_wr_en && (tbl_wr_table == table_num);
    end
  endgenerate

endmodule
