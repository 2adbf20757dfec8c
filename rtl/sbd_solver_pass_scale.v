// Operand scaling of a solver pass. The five operands of the products are
// registered with their shift amounts and brought to the multiplier and
// residual widths by saturating shifts, which adds two more cycles. The
// correlator result gets 15 more fraction bits and the loading term of the
// refined system after its register, and its length goes back to the core.
module sbd_solver_pass_scale #(
    parameter VEC_W   = 28,
    parameter V_W     = 35,
    parameter FIELD_W = 96,
    parameter RW      = 48,
    parameter PW      = 24,
    parameter MW      = 25,
    parameter SE_W    = 12,
    parameter LEN_W   = 7
) (
    input  wire                clk,
    input  wire                init,
    input  wire                diff,
    // Sources
    input  wire [ FIELD_W-1:0] rd_i,
    input  wire [ FIELD_W-1:0] rd_q,
    input  wire [FIELD_W+15:0] term_i,
    input  wire [FIELD_W+15:0] term_q,
    input  wire [      RW-1:0] r_old_i,
    input  wire [      RW-1:0] r_old_q,
    input  wire [     V_W-1:0] x_op_i,
    input  wire [     V_W-1:0] x_op_q,
    input  wire [     V_W-1:0] x0_i,
    input  wire [     V_W-1:0] x0_q,
    input  wire [   VEC_W-1:0] z_op_i,
    input  wire [   VEC_W-1:0] z_op_q,
    // Shift amounts
    input  wire [    SE_W-1:0] q_shift,
    input  wire [    SE_W-1:0] r0_shift,
    input  wire [    SE_W-1:0] r_up,
    input  wire [    SE_W-1:0] r_down,
    input  wire [    SE_W-1:0] z_shift,
    input  wire [    SE_W-1:0] x_down,
    // Scaled operands
    output wire [      PW-1:0] q_i,
    output wire [      PW-1:0] q_q,
    output wire [      RW-1:0] src_i,
    output wire [      RW-1:0] src_q,
    output wire [      MW-1:0] r_low_i,
    output wire [      MW-1:0] r_low_q,
    output wire [      PW-1:0] z_i,
    output wire [      PW-1:0] z_q,
    output wire [      PW-1:0] x_low_i,
    output wire [      PW-1:0] x_low_q,
    output wire [   LEN_W-1:0] q_len
);

  localparam integer DIFF_W = V_W + 1;
  localparam integer LOADED_W = FIELD_W + 16;

  // Operands and shift amounts
  wire signed [FIELD_W-1:0] r_wide_i = {{(FIELD_W - RW) {r_old_i[RW-1]}}, r_old_i};
  wire signed [FIELD_W-1:0] r_wide_q = {{(FIELD_W - RW) {r_old_q[RW-1]}}, r_old_q};
  wire signed [DIFF_W-1:0] x_wide_i = {x_op_i[V_W-1], x_op_i};
  wire signed [DIFF_W-1:0] x_wide_q = {x_op_q[V_W-1], x_op_q};
  wire signed [DIFF_W-1:0] diff_i = {x0_i[V_W-1], x0_i} - x_wide_i;
  wire signed [DIFF_W-1:0] diff_q = {x0_q[V_W-1], x0_q} - x_wide_q;

  reg signed [FIELD_W-1:0] q_in_i_reg;
  reg signed [FIELD_W-1:0] q_in_q_reg;
  reg signed [LOADED_W-1:0] term_i_reg;
  reg signed [LOADED_W-1:0] term_q_reg;
  reg signed [SE_W-1:0] q_amount_reg;
  reg init_reg;
  reg signed [FIELD_W-1:0] src_in_i_reg;
  reg signed [FIELD_W-1:0] src_in_q_reg;
  reg signed [SE_W-1:0] src_amount_reg;
  reg signed [RW-1:0] low_in_i_reg;
  reg signed [RW-1:0] low_in_q_reg;
  reg signed [SE_W-1:0] low_amount_reg;
  reg signed [VEC_W-1:0] z_in_i_reg;
  reg signed [VEC_W-1:0] z_in_q_reg;
  reg signed [SE_W-1:0] z_amount_reg;
  reg signed [DIFF_W-1:0] x_in_i_reg;
  reg signed [DIFF_W-1:0] x_in_q_reg;
  reg signed [SE_W-1:0] x_amount_reg;

  always @(posedge clk) begin
    q_in_i_reg     <= rd_i;
    q_in_q_reg     <= rd_q;
    term_i_reg     <= term_i;
    term_q_reg     <= term_q;
    q_amount_reg   <= q_shift;
    init_reg       <= init;
    src_in_i_reg   <= r_wide_i;
    src_in_q_reg   <= r_wide_q;
    src_amount_reg <= init ? r0_shift : r_up;
    low_in_i_reg   <= r_old_i;
    low_in_q_reg   <= r_old_q;
    low_amount_reg <= r_down;
    z_in_i_reg     <= z_op_i;
    z_in_q_reg     <= z_op_q;
    z_amount_reg   <= z_shift;
    x_in_i_reg     <= diff ? diff_i : x_wide_i;
    x_in_q_reg     <= diff ? diff_q : x_wide_q;
    x_amount_reg   <= x_down;
  end

  // Loaded correlator result, residual or product, and its length
  wire signed [LOADED_W-1:0] loaded_i = {q_in_i_reg[FIELD_W-1], q_in_i_reg, 15'd0} + term_i_reg;
  wire signed [LOADED_W-1:0] loaded_q = {q_in_q_reg[FIELD_W-1], q_in_q_reg, 15'd0} + term_q_reg;
  wire signed [LOADED_W-1:0] src_wide_i = {
    {(LOADED_W - FIELD_W) {src_in_i_reg[FIELD_W-1]}}, src_in_i_reg
  };
  wire signed [LOADED_W-1:0] src_wide_q = {
    {(LOADED_W - FIELD_W) {src_in_q_reg[FIELD_W-1]}}, src_in_q_reg
  };

  sbd_solver_len #(
      .IN_W (LOADED_W),
      .LEN_W(LEN_W)
  ) u_q_len (
      .clk    (clk),
      .in_i   (loaded_i),
      .in_q   (loaded_q),
      .out_len(q_len)
  );

  // Scaling units
  sbd_solver_shift #(
      .IN_W    (LOADED_W),
      .OUT_W   (PW),
      .AMOUNT_W(SE_W),
      .LEFT_MAX(0)
  ) u_q (
      .clk      (clk),
      .in_i     (loaded_i),
      .in_q     (loaded_q),
      .in_amount(q_amount_reg),
      .out_i    (q_i),
      .out_q    (q_q)
  );

  sbd_solver_shift #(
      .IN_W    (LOADED_W),
      .OUT_W   (RW),
      .AMOUNT_W(SE_W),
      .LEFT_MAX(RW)
  ) u_src (
      .clk      (clk),
      .in_i     (init_reg ? loaded_i : src_wide_i),
      .in_q     (init_reg ? loaded_q : src_wide_q),
      .in_amount(src_amount_reg),
      .out_i    (src_i),
      .out_q    (src_q)
  );

  sbd_solver_shift #(
      .IN_W    (RW),
      .OUT_W   (MW),
      .AMOUNT_W(SE_W),
      .LEFT_MAX(0)
  ) u_r_low (
      .clk      (clk),
      .in_i     (low_in_i_reg),
      .in_q     (low_in_q_reg),
      .in_amount(low_amount_reg),
      .out_i    (r_low_i),
      .out_q    (r_low_q)
  );

  sbd_solver_shift #(
      .IN_W    (VEC_W),
      .OUT_W   (PW),
      .AMOUNT_W(SE_W),
      .LEFT_MAX(PW)
  ) u_z (
      .clk      (clk),
      .in_i     (z_in_i_reg),
      .in_q     (z_in_q_reg),
      .in_amount(z_amount_reg),
      .out_i    (z_i),
      .out_q    (z_q)
  );

  sbd_solver_shift #(
      .IN_W    (DIFF_W),
      .OUT_W   (PW),
      .AMOUNT_W(SE_W),
      .LEFT_MAX(0)
  ) u_x_low (
      .clk      (clk),
      .in_i     (x_in_i_reg),
      .in_q     (x_in_q_reg),
      .in_amount(x_amount_reg),
      .out_i    (x_low_i),
      .out_q    (x_low_q)
  );

endmodule
