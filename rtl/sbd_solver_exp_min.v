// Smallest solution exponent e + h over the nonzero entries of a vector file,
// as a registered three-stage tree. Zero entries and an all-zero file give
// the zero code, which also caps the result.
module sbd_solver_exp_min #(
    parameter N       = 24,
    parameter EXP_W   = 9,
    parameter SHIFT_W = 5
) (
    input  wire                 clk,
    input  wire [  N*EXP_W-1:0] file_exp,
    input  wire [N*SHIFT_W-1:0] row_shift,
    output wire [      EXP_W:0] out_min
);

  localparam integer LEAVES = 32;
  localparam integer NODES = 2 * LEAVES - 1;
  localparam integer CUT = 3;
  localparam [EXP_W-1:0] EXP_ZERO = {1'b0, {(EXP_W - 1) {1'b1}}};
  localparam signed [EXP_W:0] NONE = {1'b0, EXP_ZERO};

  // Leaves, registered
  reg signed [EXP_W:0] leaf_reg[0:LEAVES-1];
  integer entry;

  always @(posedge clk) begin
    for (entry = 0; entry < LEAVES; entry = entry + 1) begin
      if (entry < N && file_exp[entry*EXP_W+:EXP_W] != EXP_ZERO) begin
        leaf_reg[entry] <= $signed(file_exp[entry*EXP_W+:EXP_W]) +
            $signed({{(EXP_W - SHIFT_W + 1) {1'b0}}, row_shift[entry*SHIFT_W+:SHIFT_W]});
      end else begin
        leaf_reg[entry] <= NONE;
      end
    end
  end

  // Tree in heap order, node k above 2k + 1 and 2k + 2, registered below node CUT
  wire signed [EXP_W:0] node[0:NODES-1];
  reg signed [EXP_W:0] min_reg;

  genvar k;
  generate
    for (k = 0; k < NODES; k = k + 1) begin : g_node
      if (k >= LEAVES - 1) begin : g_leaf
        assign node[k] = leaf_reg[k-LEAVES+1];
      end else if (k >= CUT && k <= 2 * CUT) begin : g_cut
        reg signed [EXP_W:0] cut_reg;
        always @(posedge clk) begin
          cut_reg <= node[2*k+1] < node[2*k+2] ? node[2*k+1] : node[2*k+2];
        end
        assign node[k] = cut_reg;
      end else begin : g_inner
        assign node[k] = node[2*k+1] < node[2*k+2] ? node[2*k+1] : node[2*k+2];
      end
    end
  endgenerate

  always @(posedge clk) begin
    min_reg <= node[0] < NONE ? node[0] : NONE;
  end

  assign out_min = min_reg;

endmodule
