// The four products of a solver pass. The pass code picks the operands of
// products 0 and 1, while products 2 and 3 always form alpha q. Operands and
// products are registered, so a product is out two cycles after its operands.
module sbd_solver_pass_mul #(
    parameter PW = 24,
    parameter MW = 25
) (
    input  wire              clk,
    input  wire [       2:0] pass,
    // Operands
    input  wire [    PW-1:0] p_i,
    input  wire [    PW-1:0] p_q,
    input  wire [    PW-1:0] q_i,
    input  wire [    PW-1:0] q_q,
    input  wire [    MW-1:0] r_low_i,
    input  wire [    MW-1:0] r_low_q,
    input  wire [    PW-1:0] z_i,
    input  wire [    PW-1:0] z_q,
    input  wire [    PW-1:0] x_low_i,
    input  wire [    PW-1:0] x_low_q,
    input  wire [    PW-1:0] alpha_m,
    input  wire [    PW-1:0] beta_m,
    input  wire              beta_zero,
    // Products
    output wire [4*2*MW-1:0] prod
);

  localparam integer PROD_W = 2 * MW;

  localparam [2:0] P_SIGMA = 3'd2;
  localparam [2:0] P_RHO = 3'd4;
  localparam [2:0] P_DIR = 3'd5;
  localparam [2:0] P_OUT = 3'd6;
  localparam [2:0] P_DIFF = 3'd7;

  // Operands, sign extended
  wire signed [MW-1:0] p_mul_i = {p_i[PW-1], p_i};
  wire signed [MW-1:0] p_mul_q = {p_q[PW-1], p_q};
  wire signed [MW-1:0] q_mul_i = {q_i[PW-1], q_i};
  wire signed [MW-1:0] q_mul_q = {q_q[PW-1], q_q};
  wire signed [MW-1:0] z_mul_i = {z_i[PW-1], z_i};
  wire signed [MW-1:0] z_mul_q = {z_q[PW-1], z_q};
  wire signed [MW-1:0] x_mul_i = {x_low_i[PW-1], x_low_i};
  wire signed [MW-1:0] x_mul_q = {x_low_q[PW-1], x_low_q};
  wire signed [MW-1:0] alpha_op = {1'b0, alpha_m};
  wire signed [MW-1:0] beta_op = beta_zero ? {MW{1'b0}} : {1'b0, beta_m};

  reg signed [MW-1:0] mul_a_reg[0:3];
  reg signed [MW-1:0] mul_b_reg[0:3];

  always @(posedge clk) begin
    mul_a_reg[2] <= alpha_op;
    mul_a_reg[3] <= alpha_op;
    mul_b_reg[2] <= q_mul_i;
    mul_b_reg[3] <= q_mul_q;
    case (pass)
      P_SIGMA: begin
        mul_a_reg[0] <= p_mul_i;
        mul_a_reg[1] <= p_mul_q;
        mul_b_reg[0] <= q_mul_i;
        mul_b_reg[1] <= q_mul_q;
      end
      P_RHO: begin
        mul_a_reg[0] <= r_low_i;
        mul_a_reg[1] <= r_low_q;
        mul_b_reg[0] <= z_mul_i;
        mul_b_reg[1] <= z_mul_q;
      end
      P_OUT, P_DIFF: begin
        mul_a_reg[0] <= x_mul_i;
        mul_a_reg[1] <= x_mul_q;
        mul_b_reg[0] <= x_mul_i;
        mul_b_reg[1] <= x_mul_q;
      end
      P_DIR: begin
        mul_a_reg[0] <= beta_op;
        mul_a_reg[1] <= beta_op;
        mul_b_reg[0] <= p_mul_i;
        mul_b_reg[1] <= p_mul_q;
      end
      default: begin
        mul_a_reg[0] <= alpha_op;
        mul_a_reg[1] <= alpha_op;
        mul_b_reg[0] <= p_mul_i;
        mul_b_reg[1] <= p_mul_q;
      end
    endcase
  end

  // Products
  reg signed [PROD_W-1:0] prod_reg[0:3];
  integer lane;

  always @(posedge clk) begin
    for (lane = 0; lane < 4; lane = lane + 1) begin
      prod_reg[lane] <= mul_a_reg[lane] * mul_b_reg[lane];
    end
  end

  assign prod = {prod_reg[3], prod_reg[2], prod_reg[1], prod_reg[0]};

endmodule
