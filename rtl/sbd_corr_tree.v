// Registered adder tree over the lane products, one level a cycle
module sbd_corr_tree #(
    parameter LANES  = 16,
    parameter LEVELS = 4,
    parameter IN_W   = 37
) (
    input  wire                   clk,
    input  wire [      LANES-1:0] in_en,
    input  wire [ LANES*IN_W-1:0] in_re,
    input  wire [ LANES*IN_W-1:0] in_im,
    output wire [IN_W+LEVELS-1:0] sum_re,
    output wire [IN_W+LEVELS-1:0] sum_im
);

  localparam integer OUT_W = IN_W + LEVELS;

  // Node 0 .. LANES-1 are the masked lane products, then each level's sums
  wire signed [OUT_W-1:0] leaf_re[0:LANES-1];
  wire signed [OUT_W-1:0] leaf_im[0:LANES-1];
  reg signed [OUT_W-1:0] node_re[LANES:2*LANES-2];
  reg signed [OUT_W-1:0] node_im[LANES:2*LANES-2];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_leaf
      wire signed [IN_W-1:0] lane_re = in_re[lane*IN_W+:IN_W];
      wire signed [IN_W-1:0] lane_im = in_im[lane*IN_W+:IN_W];
      assign leaf_re[lane] = in_en[lane] ? {{LEVELS{lane_re[IN_W-1]}}, lane_re} : {OUT_W{1'b0}};
      assign leaf_im[lane] = in_en[lane] ? {{LEVELS{lane_im[IN_W-1]}}, lane_im} : {OUT_W{1'b0}};
    end
  endgenerate

  genvar level;
  genvar node;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer IN_BASE = 2 * LANES - (2 * LANES >> (level - 1));
      localparam integer OUT_BASE = 2 * LANES - (2 * LANES >> level);
      for (node = 0; node < (LANES >> level); node = node + 1) begin : g_node
        if (level == 1) begin : g_first
          always @(posedge clk) begin
            node_re[OUT_BASE+node] <= leaf_re[2*node] + leaf_re[2*node+1];
            node_im[OUT_BASE+node] <= leaf_im[2*node] + leaf_im[2*node+1];
          end
        end else begin : g_upper
          always @(posedge clk) begin
            node_re[OUT_BASE+node] <= node_re[IN_BASE+2*node] + node_re[IN_BASE+2*node+1];
            node_im[OUT_BASE+node] <= node_im[IN_BASE+2*node] + node_im[IN_BASE+2*node+1];
          end
        end
      end
    end
  endgenerate

  assign sum_re = node_re[2*LANES-2];
  assign sum_im = node_im[2*LANES-2];

endmodule
