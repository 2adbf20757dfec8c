// Increments and sums of a solver pass. The products are aligned to x, r and
// the new direction p, added to the old values and saturated to the vector
// widths, and the first two products also give the term of the inner
// product. z and the residual source enter with the multiplier operands and
// are delayed here to meet the products.
module sbd_solver_pass_sum #(
    parameter V_W   = 35,
    parameter RW    = 48,
    parameter PW    = 24,
    parameter MW    = 25,
    parameter SE_W  = 12,
    parameter DOT_W = 50
) (
    input  wire              clk,
    input  wire [4*2*MW-1:0] prod,
    input  wire [    PW-1:0] z_i,
    input  wire [    PW-1:0] z_q,
    input  wire [    RW-1:0] src_i,
    input  wire [    RW-1:0] src_q,
    input  wire [   V_W-1:0] x_old_i,
    input  wire [   V_W-1:0] x_old_q,
    // Alignment amounts
    input  wire [  SE_W-1:0] inc_x_shift,
    input  wire [  SE_W-1:0] inc_r_shift,
    input  wire [  SE_W-1:0] term_z_shift,
    input  wire [  SE_W-1:0] term_p_shift,
    // Results
    output wire [ DOT_W-1:0] dot_term,
    output wire [   V_W-1:0] x_new_i,
    output wire [   V_W-1:0] x_new_q,
    output wire [    RW-1:0] r_new_i,
    output wire [    RW-1:0] r_new_q,
    output wire [    PW-1:0] p_new_i,
    output wire [    PW-1:0] p_new_q
);

  localparam integer PROD_W = 2 * MW;
  localparam integer DOT_DROP = 4;
  localparam integer INC_X_W = V_W + 2;
  localparam integer INC_R_W = RW + 1;
  localparam integer GUARD = 2;
  localparam integer TERM_W = PW + GUARD + 2;
  localparam integer Z_WAIT = 2;
  localparam integer SRC_WAIT = 4;
  localparam signed [SE_W-1:0] SE_ZERO = 0;
  localparam signed [SE_W-1:0] S_GUARD = 2;

  wire signed [PROD_W-1:0] prod_0 = prod[0+:PROD_W];
  wire signed [PROD_W-1:0] prod_1 = prod[PROD_W+:PROD_W];
  wire signed [PROD_W-1:0] prod_2 = prod[2*PROD_W+:PROD_W];
  wire signed [PROD_W-1:0] prod_3 = prod[3*PROD_W+:PROD_W];

  // z and the residual source wait for the increments
  reg signed [PW-1:0] z_keep_i_reg[0:Z_WAIT-1];
  reg signed [PW-1:0] z_keep_q_reg[0:Z_WAIT-1];
  reg signed [RW-1:0] src_keep_i_reg[0:SRC_WAIT-1];
  reg signed [RW-1:0] src_keep_q_reg[0:SRC_WAIT-1];
  integer keep;

  always @(posedge clk) begin
    z_keep_i_reg[0]   <= z_i;
    z_keep_q_reg[0]   <= z_q;
    src_keep_i_reg[0] <= src_i;
    src_keep_q_reg[0] <= src_q;
    for (keep = 1; keep < Z_WAIT; keep = keep + 1) begin
      z_keep_i_reg[keep] <= z_keep_i_reg[keep-1];
      z_keep_q_reg[keep] <= z_keep_q_reg[keep-1];
    end
    for (keep = 1; keep < SRC_WAIT; keep = keep + 1) begin
      src_keep_i_reg[keep] <= src_keep_i_reg[keep-1];
      src_keep_q_reg[keep] <= src_keep_q_reg[keep-1];
    end
  end

  // Term of the inner product
  reg signed [DOT_W-1:0] dot_term_reg;

  always @(posedge clk) begin
    dot_term_reg <= (prod_0 >>> DOT_DROP) + (prod_1 >>> DOT_DROP);
  end

  assign dot_term = dot_term_reg;

  // Alignment of the increments
  wire signed [INC_X_W-1:0] inc_x_i;
  wire signed [INC_X_W-1:0] inc_x_q;
  wire signed [INC_R_W-1:0] inc_r_i;
  wire signed [INC_R_W-1:0] inc_r_q;
  wire signed [ TERM_W-1:0] term_z_i;
  wire signed [ TERM_W-1:0] term_z_q;
  wire signed [ TERM_W-1:0] term_p_i;
  wire signed [ TERM_W-1:0] term_p_q;

  sbd_solver_shift #(
      .IN_W    (PROD_W),
      .OUT_W   (INC_X_W),
      .AMOUNT_W(SE_W),
      .LEFT_MAX(INC_X_W)
  ) u_inc_x (
      .clk      (clk),
      .in_i     (prod_0),
      .in_q     (prod_1),
      .in_amount(inc_x_shift),
      .out_i    (inc_x_i),
      .out_q    (inc_x_q)
  );

  sbd_solver_shift #(
      .IN_W    (PROD_W),
      .OUT_W   (INC_R_W),
      .AMOUNT_W(SE_W),
      .LEFT_MAX(INC_R_W)
  ) u_inc_r (
      .clk      (clk),
      .in_i     (prod_2),
      .in_q     (prod_3),
      .in_amount(inc_r_shift),
      .out_i    (inc_r_i),
      .out_q    (inc_r_q)
  );

  sbd_solver_shift #(
      .IN_W    (PW),
      .OUT_W   (TERM_W),
      .AMOUNT_W(SE_W),
      .LEFT_MAX(TERM_W)
  ) u_term_z (
      .clk      (clk),
      .in_i     (z_keep_i_reg[Z_WAIT-1]),
      .in_q     (z_keep_q_reg[Z_WAIT-1]),
      .in_amount(term_z_shift),
      .out_i    (term_z_i),
      .out_q    (term_z_q)
  );

  sbd_solver_shift #(
      .IN_W    (PROD_W),
      .OUT_W   (TERM_W),
      .AMOUNT_W(SE_W),
      .LEFT_MAX(TERM_W)
  ) u_term_p (
      .clk      (clk),
      .in_i     (prod_0),
      .in_q     (prod_1),
      .in_amount(term_p_shift),
      .out_i    (term_p_i),
      .out_q    (term_p_q)
  );

  // Sums, then saturated to the vector widths
  wire signed [RW-1:0] src_sum_i = src_keep_i_reg[SRC_WAIT-1];
  wire signed [RW-1:0] src_sum_q = src_keep_q_reg[SRC_WAIT-1];
  wire signed [INC_X_W:0] x_sum_i = {{(INC_X_W + 1 - V_W) {x_old_i[V_W-1]}}, x_old_i}
      + {inc_x_i[INC_X_W-1], inc_x_i};
  wire signed [INC_X_W:0] x_sum_q = {{(INC_X_W + 1 - V_W) {x_old_q[V_W-1]}}, x_old_q}
      + {inc_x_q[INC_X_W-1], inc_x_q};
  wire signed [INC_R_W:0] r_sum_i = {{(INC_R_W + 1 - RW) {src_sum_i[RW-1]}}, src_sum_i}
      - {inc_r_i[INC_R_W-1], inc_r_i};
  wire signed [INC_R_W:0] r_sum_q = {{(INC_R_W + 1 - RW) {src_sum_q[RW-1]}}, src_sum_q}
      - {inc_r_q[INC_R_W-1], inc_r_q};
  wire signed [TERM_W:0] dir_sum_i = term_z_i + term_p_i + (1 <<< (GUARD - 1));
  wire signed [TERM_W:0] dir_sum_q = term_z_q + term_p_q + (1 <<< (GUARD - 1));

  sbd_solver_shift #(
      .IN_W    (INC_X_W + 1),
      .OUT_W   (V_W),
      .AMOUNT_W(SE_W),
      .LEFT_MAX(0)
  ) u_x_new (
      .clk      (clk),
      .in_i     (x_sum_i),
      .in_q     (x_sum_q),
      .in_amount(SE_ZERO),
      .out_i    (x_new_i),
      .out_q    (x_new_q)
  );

  sbd_solver_shift #(
      .IN_W    (INC_R_W + 1),
      .OUT_W   (RW),
      .AMOUNT_W(SE_W),
      .LEFT_MAX(0)
  ) u_r_new (
      .clk      (clk),
      .in_i     (r_sum_i),
      .in_q     (r_sum_q),
      .in_amount(SE_ZERO),
      .out_i    (r_new_i),
      .out_q    (r_new_q)
  );

  sbd_solver_shift #(
      .IN_W    (TERM_W + 1),
      .OUT_W   (PW),
      .AMOUNT_W(SE_W),
      .LEFT_MAX(0)
  ) u_p_new (
      .clk      (clk),
      .in_i     (dir_sum_i),
      .in_q     (dir_sum_q),
      .in_amount(-S_GUARD),
      .out_i    (p_new_i),
      .out_q    (p_new_q)
  );

endmodule
