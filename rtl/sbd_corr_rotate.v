`include "sbd_defs.vh"

// Lane rotation of the correlator issue bundle, and the tag delay line. Physical
// lane p takes the bundle of logical lane p - rot, which is a 16:1 select per
// bundle bit and lane. The tags of an issue are delayed to come out beside its
// lane sum, and the readback lane number is decoded to one enable per lane.
module sbd_corr_rotate #(
    parameter LANES     = 16,
    parameter PART_W    = 18,
    parameter SLOTS     = 22,
    parameter TAG_W     = 17,
    parameter TAG_DELAY = 10
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire [      $clog2(LANES)-1:0] rot,
    input  wire [              LANES-1:0] issue_file,
    input  wire [            2*LANES-1:0] issue_limb,
    input  wire [              LANES-1:0] issue_conj,
    input  wire [     LANES*2*PART_W-1:0] issue_a,
    input  wire [     LANES*2*PART_W-1:0] issue_b,
    input  wire [LANES*$clog2(SLOTS)-1:0] issue_entry,
    input  wire [              LANES-1:0] issue_acc,
    input  wire [              LANES-1:0] issue_clear,
    input  wire [              LANES-1:0] issue_sum,
    input  wire [              TAG_W-1:0] tag_in,
    input  wire                           rd_en,
    input  wire [      $clog2(LANES)-1:0] rd_lane,
    output wire [              LANES-1:0] lane_file,
    output wire [            2*LANES-1:0] lane_limb,
    output wire [              LANES-1:0] lane_conj,
    output wire [     LANES*2*PART_W-1:0] lane_a,
    output wire [     LANES*2*PART_W-1:0] lane_b,
    output wire [LANES*$clog2(SLOTS)-1:0] lane_entry,
    output wire [              LANES-1:0] lane_acc,
    output wire [              LANES-1:0] lane_clear,
    output wire [              LANES-1:0] lane_sum,
    output wire [              LANES-1:0] lane_rd_en,
    output wire [              TAG_W-1:0] tag_out
);

  localparam integer LANE_W = $clog2(LANES);
  localparam integer ENTRY_W = $clog2(SLOTS);
  localparam integer CPLX_W = 2 * PART_W;

  // Rotation and read enables
  genvar phys;
  generate
    for (phys = 0; phys < LANES; phys = phys + 1) begin : g_lane
      localparam [LANE_W-1:0] PHYS = phys;
      wire [LANE_W-1:0] logical = PHYS - rot;

      assign lane_file[phys] = issue_file[logical];
      assign lane_limb[2*phys+:2] = issue_limb[2*logical+:2];
      assign lane_conj[phys] = issue_conj[logical];
      assign lane_a[phys*CPLX_W+:CPLX_W] = issue_a[logical*CPLX_W+:CPLX_W];
      assign lane_b[phys*CPLX_W+:CPLX_W] = issue_b[logical*CPLX_W+:CPLX_W];
      assign lane_entry[phys*ENTRY_W+:ENTRY_W] = issue_entry[logical*ENTRY_W+:ENTRY_W];
      assign lane_acc[phys] = issue_acc[logical];
      assign lane_clear[phys] = issue_clear[logical];
      assign lane_sum[phys] = issue_sum[logical];
      assign lane_rd_en[phys] = rd_en && rd_lane == PHYS;
    end
  endgenerate

  // Tags, from the cycle before the issue register
  reg [TAG_W-1:0] tag_pipe[0:TAG_DELAY-1];
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < TAG_DELAY; stage = stage + 1) begin
        tag_pipe[stage] <= {TAG_W{1'b0}};
      end
    end else begin
      tag_pipe[0] <= tag_in;
      for (stage = 1; stage < TAG_DELAY; stage = stage + 1) begin
        tag_pipe[stage] <= tag_pipe[stage-1];
      end
    end
  end

  assign tag_out = tag_pipe[TAG_DELAY-1];

endmodule
