`include "sbd_defs.vh"

// MAC lanes of the correlator with their lane-sum tree. The rotation stage in
// front puts the issue bundle of each logical lane onto its physical lane and
// delays the tags of an issue to come out beside its lane sum.
module sbd_corr_lanes #(
    parameter LANES     = 16,
    parameter PART_W    = 18,
    parameter ACC_W     = 50,
    parameter SLOTS     = 22,
    parameter LIMB_W    = 17,
    parameter TAG_W     = 17,
    parameter TAG_DELAY = 10
) (
    input  wire                                       clk,
    input  wire                                       rst_n,
    input  wire        [           $clog2(LANES)-1:0] rot,
    input  wire        [                   LANES-1:0] issue_file,
    input  wire        [                 2*LANES-1:0] issue_limb,
    input  wire        [                   LANES-1:0] issue_conj,
    input  wire        [          LANES*2*PART_W-1:0] issue_a,
    input  wire        [          LANES*2*PART_W-1:0] issue_b,
    input  wire        [     LANES*$clog2(SLOTS)-1:0] issue_entry,
    input  wire        [                   LANES-1:0] issue_acc,
    input  wire        [                   LANES-1:0] issue_clear,
    input  wire        [                   LANES-1:0] issue_sum,
    input  wire        [                   TAG_W-1:0] tag_in,
    input  wire                                       rd_en,
    input  wire        [           $clog2(LANES)-1:0] rd_lane,
    input  wire        [           $clog2(SLOTS)-1:0] rd_entry,
    output wire        [           LANES*2*ACC_W-1:0] rd_data,
    output wire signed [2*PART_W+1+$clog2(LANES)-1:0] sum_re,
    output wire signed [2*PART_W+1+$clog2(LANES)-1:0] sum_im,
    output wire        [                   TAG_W-1:0] tag_out,
    output wire        [                   LANES-1:0] lane_write,
    output wire        [                   LANES-1:0] lane_issue_acc,
    output wire        [     LANES*$clog2(SLOTS)-1:0] lane_issue_entry
);

  localparam integer LANE_W = $clog2(LANES);
  localparam integer ENTRY_W = $clog2(SLOTS);
  localparam integer CPLX_W = 2 * PART_W;
  localparam integer PROD_W = 2 * PART_W + 1;

  // Rotation and tags
  wire [LANES-1:0] lane_file;
  wire [2*LANES-1:0] lane_limb;
  wire [LANES-1:0] lane_conj;
  wire [LANES*CPLX_W-1:0] lane_a;
  wire [LANES*CPLX_W-1:0] lane_b;
  wire [LANES-1:0] lane_clear;
  wire [LANES-1:0] lane_issue_sum;
  wire [LANES-1:0] lane_rd_en;

  sbd_corr_rotate #(
      .LANES    (LANES),
      .PART_W   (PART_W),
      .SLOTS    (SLOTS),
      .TAG_W    (TAG_W),
      .TAG_DELAY(TAG_DELAY)
  ) u_rotate (
      .clk        (clk),
      .rst_n      (rst_n),
      .rot        (rot),
      .issue_file (issue_file),
      .issue_limb (issue_limb),
      .issue_conj (issue_conj),
      .issue_a    (issue_a),
      .issue_b    (issue_b),
      .issue_entry(issue_entry),
      .issue_acc  (issue_acc),
      .issue_clear(issue_clear),
      .issue_sum  (issue_sum),
      .tag_in     (tag_in),
      .rd_en      (rd_en),
      .rd_lane    (rd_lane),
      .lane_file  (lane_file),
      .lane_limb  (lane_limb),
      .lane_conj  (lane_conj),
      .lane_a     (lane_a),
      .lane_b     (lane_b),
      .lane_entry (lane_issue_entry),
      .lane_acc   (lane_issue_acc),
      .lane_clear (lane_clear),
      .lane_sum   (lane_issue_sum),
      .lane_rd_en (lane_rd_en),
      .tag_out    (tag_out)
  );

  // Lanes
  wire [LANES-1:0] lane_sum;
  wire [LANES*PROD_W-1:0] lane_re;
  wire [LANES*PROD_W-1:0] lane_im;

  genvar phys;
  generate
    for (phys = 0; phys < LANES; phys = phys + 1) begin : g_lane
      sbd_corr_lane #(
          .PART_W (PART_W),
          .ACC_W  (ACC_W),
          .ENTRIES(SLOTS),
          .ENTRY_W(ENTRY_W),
          .LIMB_W (LIMB_W)
      ) u_lane (
          .clk        (clk),
          .rst_n      (rst_n),
          .issue_file (lane_file[phys]),
          .issue_limb (lane_limb[2*phys+:2]),
          .issue_conj (lane_conj[phys]),
          .issue_a    (lane_a[phys*CPLX_W+:CPLX_W]),
          .issue_b    (lane_b[phys*CPLX_W+:CPLX_W]),
          .issue_entry(lane_issue_entry[phys*ENTRY_W+:ENTRY_W]),
          .issue_acc  (lane_issue_acc[phys]),
          .issue_clear(lane_clear[phys]),
          .issue_sum  (lane_issue_sum[phys]),
          .rd_en      (lane_rd_en[phys]),
          .rd_addr    (rd_entry),
          .rd_data    (rd_data[phys*2*ACC_W+:2*ACC_W]),
          .prod_sum   (lane_sum[phys]),
          .prod_re    (lane_re[phys*PROD_W+:PROD_W]),
          .prod_im    (lane_im[phys*PROD_W+:PROD_W]),
          .acc_write  (lane_write[phys])
      );
    end
  endgenerate

  // Lane sum
  sbd_corr_tree #(
      .LANES (LANES),
      .LEVELS(LANE_W),
      .IN_W  (PROD_W)
  ) u_tree (
      .clk   (clk),
      .in_en (lane_sum),
      .in_re (lane_re),
      .in_im (lane_im),
      .sum_re(sum_re),
      .sum_im(sum_im)
  );

endmodule
