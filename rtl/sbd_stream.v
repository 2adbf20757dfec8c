`include "sbd_defs.vh"

// Sample stream from one capture buffer. A start request names the first
// sample index and a count, and the stream then issues one sample per advance
// cycle, reading a buffer word at lane 0 and holding it for the other lanes.
// Indices below zero or past the captured samples read as zero.
module sbd_stream #(
    parameter WORD_W   = 96,
    parameter SAMPLE_W = 32
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       advance,
    input  wire                       start,
    input  wire signed [        14:0] first,
    input  wire        [        13:0] count,
    input  wire        [        13:0] limit,
    output wire                       busy,
    output wire                       ram_en,
    output wire        [        11:0] ram_addr,
    input  wire        [  WORD_W-1:0] ram_rdata,
    output wire                       out_valid,
    output wire                       out_first,
    output wire                       out_last,
    output wire        [SAMPLE_W-1:0] out_sample
);

  localparam integer INDEX_W = 15;
  localparam integer COUNT_W = 14;
  localparam integer WORD_ADDR_W = 12;
  localparam integer LANE_W = 2;
  localparam [LANE_W-1:0] LANE_LAST = `SBD_LANES - 1;

  // floor(i / 3) = (i * 21846) >> 16 holds for 0 <= i < 2^15
  localparam integer THIRD_SHIFT = 16;
  localparam [16:0] THIRD_SCALE = 17'd21846;
  localparam integer PROD_W = INDEX_W + 17;

  // Setup
  reg setup_reg;
  reg active_reg;
  reg signed [INDEX_W-1:0] index_reg;
  reg [COUNT_W-1:0] remain_reg;
  // Only the word bits of the scaled index and the lane bits of the rest are used
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PROD_W-1:0] third_reg;
  reg [WORD_ADDR_W-1:0] word_reg;
  reg [LANE_W-1:0] lane_reg;
  reg issue_first_reg;

  wire [WORD_ADDR_W-1:0] start_word = third_reg[THIRD_SHIFT+:WORD_ADDR_W];
  wire [INDEX_W-1:0] start_word_x3 = {3'b000, start_word} + {2'b00, start_word, 1'b0};
  wire [INDEX_W-1:0] start_lane = index_reg - start_word_x3;
  /* verilator lint_on UNUSEDSIGNAL */

  wire issue = active_reg && advance;
  wire in_range = !index_reg[INDEX_W-1] && (index_reg[INDEX_W-2:0] < limit);
  wire last_issue = (remain_reg == 1);

  always @(posedge clk) begin
    if (!rst_n) begin
      setup_reg  <= 1'b0;
      active_reg <= 1'b0;
    end else begin
      setup_reg <= start;
      if (setup_reg) begin
        active_reg <= (remain_reg != {COUNT_W{1'b0}});
      end else if (issue && last_issue) begin
        active_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      index_reg  <= first;
      remain_reg <= count;
      third_reg  <= {{(PROD_W - INDEX_W) {1'b0}}, first} * {{(PROD_W - 17) {1'b0}}, THIRD_SCALE};
    end else if (setup_reg) begin
      issue_first_reg <= 1'b1;
      // Only -1 occurs below zero: it sits at lane 2 of word -1
      if (index_reg[INDEX_W-1]) begin
        word_reg <= {WORD_ADDR_W{1'b1}};
        lane_reg <= LANE_LAST;
      end else begin
        word_reg <= start_word;
        lane_reg <= start_lane[LANE_W-1:0];
      end
    end else if (issue) begin
      issue_first_reg <= 1'b0;
      index_reg <= index_reg + 1'b1;
      remain_reg <= remain_reg - 1'b1;
      if (lane_reg == LANE_LAST) begin
        lane_reg <= {LANE_W{1'b0}};
        word_reg <= word_reg + 1'b1;
      end else begin
        lane_reg <= lane_reg + 1'b1;
      end
    end
  end

  // Read at lane 0, or at the first sample when it starts inside a word
  assign ram_en = issue && in_range && ((lane_reg == {LANE_W{1'b0}}) || issue_first_reg);
  assign ram_addr = word_reg;
  assign busy = setup_reg || active_reg;

  // Read and lane select
  reg read_valid_reg;
  reg read_first_reg;
  reg read_last_reg;
  reg read_zero_reg;
  reg [LANE_W-1:0] read_lane_reg;
  reg out_valid_reg;
  reg out_first_reg;
  reg out_last_reg;
  reg [SAMPLE_W-1:0] out_sample_reg;

  wire [SAMPLE_W-1:0] lane_sample = (read_lane_reg == 2'd2) ? ram_rdata[2*SAMPLE_W+:SAMPLE_W]
      : (read_lane_reg == 2'd1) ? ram_rdata[SAMPLE_W+:SAMPLE_W] : ram_rdata[0+:SAMPLE_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
      out_valid_reg  <= 1'b0;
    end else if (advance) begin
      read_valid_reg <= issue;
      out_valid_reg  <= read_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      read_first_reg <= issue_first_reg;
      read_last_reg  <= last_issue;
      read_zero_reg  <= !in_range;
      read_lane_reg  <= lane_reg;
      out_first_reg  <= read_first_reg;
      out_last_reg   <= read_last_reg;
      out_sample_reg <= read_zero_reg ? {SAMPLE_W{1'b0}} : lane_sample;
    end
  end

  assign out_valid  = out_valid_reg;
  assign out_first  = out_first_reg;
  assign out_last   = out_last_reg;
  assign out_sample = out_sample_reg;

endmodule
