`include "sbd_defs.vh"

// Accumulator readback of the correlator. GRAM entries, E and X sit at 0 .. 325,
// the steadiness verdict of a VERIFY pass at 326 and the product results
// from 384. We look up the lane and entry of a GRAM
// address in the schedule ROM, undo the lane rotation of the last GRAM, and
// hold the source of the read for the data cycle after it.
module sbd_corr_readback #(
    parameter LANES   = 16,
    parameter ENTRY_W = 5,
    parameter ACC_W   = 50,
    parameter RES_W   = 96,
    parameter COLUMNS = 24,
    parameter ADDR_W  = 9
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             rd_en,
    input  wire [               ADDR_W-1:0] rd_addr,
    output wire [              RES_W*2-1:0] rd_data,
    input  wire                             busy,
    input  wire                             verify_held,
    input  wire [        $clog2(LANES)-1:0] gram_rot,
    output wire [               ADDR_W-1:0] loc_addr,
    input  wire [$clog2(LANES)+ENTRY_W-1:0] loc_word,
    input  wire                             loc_valid,
    output wire                             lane_rd_en,
    output wire [        $clog2(LANES)-1:0] lane_rd_lane,
    output wire [              ENTRY_W-1:0] lane_rd_entry,
    input  wire [        LANES*2*ACC_W-1:0] lane_rd_data,
    input  wire [                ACC_W-1:0] ver_e,
    input  wire [                ACC_W-1:0] ver_x,
    input  wire                             unsteady,
    output wire                             result_rd_en,
    input  wire [              2*RES_W-1:0] result_rd_data
);

  localparam integer LANE_W = $clog2(LANES);

  // Sources and addresses
  localparam [1:0] SRC_ZERO = 2'd0;
  localparam [1:0] SRC_LANE = 2'd1;
  localparam [1:0] SRC_RESULT = 2'd2;
  localparam [1:0] SRC_VERIFY = 2'd3;
  localparam [ADDR_W-1:0] ADDR_EE = 9'd324;
  localparam [ADDR_W-1:0] ADDR_EZ = 9'd325;
  localparam [ADDR_W-1:0] ADDR_STEADY = 9'd326;
  localparam [1:0] RESULT_PAGE = 2'b11;
  localparam [ADDR_W-3:0] RESULT_COUNT = COLUMNS[ADDR_W-3:0];

  reg [1:0] rd_src_reg;
  reg [LANE_W-1:0] rd_lane_reg;
  reg rd_x_reg;
  reg rd_steady_reg;

  wire rd_take = rd_en && !busy;
  wire rd_verify = verify_held &&
      (rd_addr == ADDR_EE || rd_addr == ADDR_EZ || rd_addr == ADDR_STEADY);
  wire rd_result = rd_addr[ADDR_W-1:ADDR_W-2] == RESULT_PAGE && rd_addr[ADDR_W-3:0] < RESULT_COUNT;
  wire [LANE_W-1:0] rd_lane = loc_word[LANE_W+ENTRY_W-1:ENTRY_W] + gram_rot;

  assign loc_addr      = rd_addr;
  assign lane_rd_lane  = rd_lane;
  assign lane_rd_entry = loc_word[ENTRY_W-1:0];
  assign lane_rd_en    = rd_take && loc_valid && !rd_verify;
  assign result_rd_en  = rd_take && rd_result;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_src_reg <= SRC_ZERO;
    end else if (rd_take) begin
      if (rd_verify) begin
        rd_src_reg <= SRC_VERIFY;
      end else if (loc_valid) begin
        rd_src_reg <= SRC_LANE;
      end else if (rd_result) begin
        rd_src_reg <= SRC_RESULT;
      end else begin
        rd_src_reg <= SRC_ZERO;
      end
    end
    if (rd_take) begin
      rd_lane_reg   <= rd_lane;
      rd_x_reg      <= rd_addr == ADDR_EZ;
      rd_steady_reg <= rd_addr == ADDR_STEADY;
    end
  end

  // Read data, entries sign-extended to the result width
  wire [2*ACC_W-1:0] rd_entry_data = lane_rd_data[rd_lane_reg*2*ACC_W+:2*ACC_W];
  wire [  ACC_W-1:0] rd_verify_data = rd_steady_reg ? {{(ACC_W - 1) {1'b0}}, unsteady} :
      rd_x_reg ? ver_x : ver_e;
  reg [2*RES_W-1:0] rd_value;

  always @(*) begin
    case (rd_src_reg)
      SRC_LANE: begin
        rd_value = {
          {(RES_W - ACC_W) {rd_entry_data[2*ACC_W-1]}},
          rd_entry_data[2*ACC_W-1:ACC_W],
          {(RES_W - ACC_W) {rd_entry_data[ACC_W-1]}},
          rd_entry_data[ACC_W-1:0]
        };
      end
      SRC_RESULT: rd_value = result_rd_data;
      SRC_VERIFY:
      rd_value = {{RES_W{1'b0}}, {(RES_W - ACC_W) {rd_verify_data[ACC_W-1]}}, rd_verify_data};
      default: rd_value = {2 * RES_W{1'b0}};
    endcase
  end

  assign rd_data = rd_value;

endmodule
