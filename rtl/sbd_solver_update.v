// Damped update and readback of the solver. The MAC forms mu * W in two
// halves of the mantissa, and we add them, round c - mu * dc to Q4.14 and
// saturate it into coef_pending. The first solution x0 is kept in its own
// file for the readback and is handed to the refinement as V = x0 * 2^F,
// three cycles after its index. The readback is registered, so data comes
// the cycle after its address. A solve that fails reads dc and x0 as zero.
module sbd_solver_update #(
    parameter N       = 24,
    parameter VEC_W   = 28,
    parameter EXP_W   = 9,
    parameter ACC_W   = 48,
    parameter SHIFT_W = 5,
    parameter COEF_W  = 18,
    parameter V_W     = 35
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  clear,
    input  wire [N*2*COEF_W-1:0] coef,
    output reg  [N*2*COEF_W-1:0] coef_pending,
    output wire                  busy,
    // MAC results of the update
    input  wire                  high_valid,
    input  wire                  low_valid,
    input  wire [           4:0] out_index,
    input  wire [     ACC_W-1:0] mac_out_i,
    input  wire [     ACC_W-1:0] mac_out_q,
    // Solution
    input  wire [ N*2*VEC_W-1:0] file_mant,
    input  wire [   N*EXP_W-1:0] file_exp,
    input  wire [ N*SHIFT_W-1:0] row_shift,
    // First solution
    input  wire                  x0_capture,
    input  wire                  frac_capture,
    output reg  [           5:0] vec_frac,
    input  wire [           4:0] x0_index,
    output wire [     2*V_W-1:0] x0_fixed,
    // Test readback
    input  wire [           5:0] sol_rd_addr,
    output reg  [          63:0] sol_rd_data
);

  localparam integer MU_SPLIT = 14;
  localparam integer DELTA_W = 46;
  localparam integer STEP_W = COEF_W + 2;
  localparam integer FRAC_HEADROOM = 4;
  localparam integer DELTA_EXP_INT = DELTA_W - 2;
  localparam integer READ_MAX_INT = VEC_W - 1;
  localparam signed [EXP_W:0] EXP_NONE = 0;
  localparam signed [EXP_W:0] DELTA_EXP = DELTA_EXP_INT[EXP_W:0];
  localparam signed [EXP_W:0] FRAC_HEADROOM_EXP = FRAC_HEADROOM[EXP_W:0];
  localparam signed [EXP_W:0] READ_MAX = READ_MAX_INT[EXP_W:0];
  localparam signed [DELTA_W:0] NUM_ZERO = 0;
  localparam [EXP_W-1:0] EXP_ZERO = {1'b0, {(EXP_W - 1) {1'b1}}};
  localparam [4:0] LAST = N - 1;

  // File entries
  wire signed [VEC_W-1:0] vec_i[0:N-1];
  wire signed [VEC_W-1:0] vec_q[0:N-1];
  wire signed [EXP_W-1:0] vec_exp[0:N-1];

  // First solution, copied when the first solve ends
  reg [N*2*VEC_W-1:0] x0_mant_reg;
  reg [N*EXP_W-1:0] x0_exp_reg;

  reg x0_valid_reg;

  always @(posedge clk) begin
    if (x0_capture) begin
      x0_mant_reg <= file_mant;
      x0_exp_reg  <= file_exp;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      x0_valid_reg <= 1'b0;
    end else if (x0_capture) begin
      x0_valid_reg <= 1'b1;
    end
  end

  wire signed [VEC_W-1:0] x0_i[0:N-1];
  wire signed [VEC_W-1:0] x0_q[0:N-1];
  wire signed [EXP_W-1:0] x0_exp[0:N-1];

  // Solution exponents, x = y 2^-h
  wire signed [EXP_W:0] sol_exp[0:N-1];
  wire signed [EXP_W:0] x0_sol_exp[0:N-1];

  genvar entry;
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_entry
      assign vec_i[entry] = file_mant[entry*2*VEC_W+:VEC_W];
      assign vec_q[entry] = file_mant[entry*2*VEC_W+VEC_W+:VEC_W];
      assign vec_exp[entry] = file_exp[entry*EXP_W+:EXP_W];
      assign x0_i[entry] = x0_mant_reg[entry*2*VEC_W+:VEC_W];
      assign x0_q[entry] = x0_mant_reg[entry*2*VEC_W+VEC_W+:VEC_W];
      assign x0_exp[entry] = x0_exp_reg[entry*EXP_W+:EXP_W];
      assign sol_exp[entry] = vec_exp[entry] == EXP_ZERO ? {1'b0, EXP_ZERO}
          : vec_exp[entry] + $signed(
          {{(EXP_W - SHIFT_W + 1) {1'b0}}, row_shift[entry*SHIFT_W+:SHIFT_W]}
      );
      assign x0_sol_exp[entry] = x0_exp[entry] == EXP_ZERO ? {1'b0, EXP_ZERO}
          : x0_exp[entry] + $signed(
          {{(EXP_W - SHIFT_W + 1) {1'b0}}, row_shift[entry*SHIFT_W+:SHIFT_W]}
      );
    end
  endgenerate

  // Damped update
  reg signed [DELTA_W-1:0] high_i_reg;
  reg signed [DELTA_W-1:0] high_q_reg;
  reg [3:0] upd_valid_reg;
  reg [4:0] upd_index_reg[1:4];
  reg signed [DELTA_W-1:0] prod_i_reg;
  reg signed [DELTA_W-1:0] prod_q_reg;
  reg signed [EXP_W:0] upd_exp_reg;
  reg upd_zero_reg;
  reg signed [DELTA_W:0] num_i_reg;
  reg signed [DELTA_W:0] num_q_reg;
  reg signed [EXP_W:0] step_amount_reg;

  wire signed [ACC_W-1:0] out_i = mac_out_i;
  wire signed [ACC_W-1:0] out_q = mac_out_q;
  wire [2*(ACC_W-DELTA_W)-1:0] out_high_unused = {out_i[ACC_W-1:DELTA_W], out_q[ACC_W-1:DELTA_W]};
  wire signed [EXP_W:0] x_exp = vec_exp[out_index] + $signed(
      {{(EXP_W - SHIFT_W + 1) {1'b0}}, row_shift[out_index*SHIFT_W+:SHIFT_W]}
  );
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      upd_valid_reg <= 4'd0;
    end else begin
      upd_valid_reg <= {upd_valid_reg[2:0], low_valid};
    end
  end

  always @(posedge clk) begin
    if (high_valid) begin
      high_i_reg <= out_i[DELTA_W-1:0];
      high_q_reg <= out_q[DELTA_W-1:0];
    end
  end

  always @(posedge clk) begin
    upd_index_reg[1] <= out_index;
    for (stage = 2; stage <= 4; stage = stage + 1) begin
      upd_index_reg[stage] <= upd_index_reg[stage-1];
    end
  end

  // D = mu W, then c + floor((2^E - D) / 2^(E + 1)) for dc = W 2^-E
  wire signed [DELTA_W:0] half_exp = $signed({{(DELTA_W) {1'b0}}, 1'b1} << upd_exp_reg);
  wire half_used = upd_exp_reg >= EXP_NONE && upd_exp_reg < DELTA_EXP;
  wire step_none = upd_zero_reg || upd_exp_reg >= DELTA_EXP;

  always @(posedge clk) begin
    prod_i_reg      <= (high_i_reg <<< MU_SPLIT) + out_i[DELTA_W-1:0];
    prod_q_reg      <= (high_q_reg <<< MU_SPLIT) + out_q[DELTA_W-1:0];
    upd_exp_reg     <= x_exp;
    upd_zero_reg    <= vec_exp[out_index] == EXP_ZERO;
    num_i_reg       <= step_none ? NUM_ZERO : (half_used ? half_exp : NUM_ZERO) - prod_i_reg;
    num_q_reg       <= step_none ? NUM_ZERO : (half_used ? half_exp : NUM_ZERO) - prod_q_reg;
    step_amount_reg <= ~upd_exp_reg;
  end

  // The step saturates at 20 bits, where the coefficient saturates too
  wire signed [STEP_W-1:0] step_i;
  wire signed [STEP_W-1:0] step_q;

  sbd_solver_shift #(
      .IN_W    (DELTA_W + 1),
      .OUT_W   (STEP_W),
      .AMOUNT_W(EXP_W + 1),
      .LEFT_MAX(STEP_W)
  ) u_step (
      .clk      (clk),
      .in_i     (num_i_reg),
      .in_q     (num_q_reg),
      .in_amount(step_amount_reg),
      .out_i    (step_i),
      .out_q    (step_q)
  );

  function automatic [COEF_W-1:0] clamp_coef;
    input signed [COEF_W+2:0] value;
    begin
      if (value > (1 <<< (COEF_W - 1)) - 1) begin
        clamp_coef = {1'b0, {(COEF_W - 1) {1'b1}}};
      end else if (value < -(1 <<< (COEF_W - 1))) begin
        clamp_coef = {1'b1, {(COEF_W - 1) {1'b0}}};
      end else begin
        clamp_coef = value[COEF_W-1:0];
      end
    end
  endfunction

  wire [4:0] upd_index = upd_index_reg[4];
  wire signed [COEF_W-1:0] old_i = coef[upd_index*2*COEF_W+:COEF_W];
  wire signed [COEF_W-1:0] old_q = coef[upd_index*2*COEF_W+COEF_W+:COEF_W];
  wire signed [COEF_W+2:0] new_i = {{3{old_i[COEF_W-1]}}, old_i} + {step_i[STEP_W-1], step_i};
  wire signed [COEF_W+2:0] new_q = {{3{old_q[COEF_W-1]}}, old_q} + {step_q[STEP_W-1], step_q};

  always @(posedge clk) begin
    if (!rst_n) begin
      coef_pending <= {(N * 2 * COEF_W) {1'b0}};
    end else if (upd_valid_reg[3]) begin
      coef_pending[upd_index*2*COEF_W+:2*COEF_W] <= {clamp_coef(new_q), clamp_coef(new_i)};
    end
  end

  assign busy = upd_valid_reg != 4'd0;

  // Smallest solution exponent of x0 for the correlator fraction
  wire [EXP_W:0] min_exp_bits;
  wire signed [EXP_W:0] min_exp = min_exp_bits;

  sbd_solver_exp_min #(
      .N      (N),
      .EXP_W  (EXP_W),
      .SHIFT_W(SHIFT_W)
  ) u_x0_min (
      .clk      (clk),
      .file_exp (x0_exp_reg),
      .row_shift(row_shift),
      .out_min  (min_exp_bits)
  );

  // Refinement hand-off of x0 = V 2^-F
  wire signed [EXP_W:0] frac_target = min_exp + FRAC_HEADROOM_EXP;

  always @(posedge clk) begin
    if (frac_capture) begin
      if (min_exp == {1'b0, EXP_ZERO} || frac_target < 0) begin
        vec_frac <= 6'd0;
      end else if (frac_target > 63) begin
        vec_frac <= 6'd63;
      end else begin
        vec_frac <= frac_target[5:0];
      end
    end
  end

  // V = round(x0 2^(F - e)) saturated to 35 bits, as floor(x0 2^(F - e + 1)) to
  // 36 bits and then (y + 1) >> 1
  reg signed [VEC_W-1:0] hand_i_reg;
  reg signed [VEC_W-1:0] hand_q_reg;
  reg signed [  EXP_W:0] hand_amount_reg;

  always @(posedge clk) begin
    hand_i_reg      <= x0_exp[x0_index] == EXP_ZERO ? {VEC_W{1'b0}} : x0_i[x0_index];
    hand_q_reg      <= x0_exp[x0_index] == EXP_ZERO ? {VEC_W{1'b0}} : x0_q[x0_index];
    hand_amount_reg <= {{(EXP_W - 5) {1'b0}}, vec_frac} - x0_sol_exp[x0_index] + 1'b1;
  end

  wire signed [V_W:0] twice_i;
  wire signed [V_W:0] twice_q;

  sbd_solver_shift #(
      .IN_W    (VEC_W),
      .OUT_W   (V_W + 1),
      .AMOUNT_W(EXP_W + 1),
      .LEFT_MAX(V_W + 1)
  ) u_hand (
      .clk      (clk),
      .in_i     (hand_i_reg),
      .in_q     (hand_q_reg),
      .in_amount(hand_amount_reg),
      .out_i    (twice_i),
      .out_q    (twice_q)
  );

  localparam signed [V_W:0] V_MAX = (1 <<< (V_W - 1)) - 1;
  localparam signed [V_W:0] V_ONE = 1;

  wire signed [  V_W:0] round_i = (twice_i + V_ONE) >>> 1;
  wire signed [  V_W:0] round_q = (twice_q + V_ONE) >>> 1;
  reg signed  [V_W-1:0] fixed_i_reg;
  reg signed  [V_W-1:0] fixed_q_reg;

  always @(posedge clk) begin
    fixed_i_reg <= round_i > V_MAX ? V_MAX[V_W-1:0] : round_i[V_W-1:0];
    fixed_q_reg <= round_q > V_MAX ? V_MAX[V_W-1:0] : round_q[V_W-1:0];
  end

  assign x0_fixed = {fixed_q_reg, fixed_i_reg};

  // Too large to read back exactly, so the mantissa saturates
  function automatic [VEC_W-1:0] read_up;
    input signed [VEC_W-1:0] mant;
    input signed [EXP_W:0] up;
    reg signed [2*VEC_W-1:0] wide;
    begin
      wide = {{VEC_W{mant[VEC_W-1]}}, mant} <<< up[4:0];
      if (up > READ_MAX || wide[2*VEC_W-1:VEC_W-1] != {(VEC_W + 1) {wide[2*VEC_W-1]}}) begin
        read_up = mant == 0 ? {VEC_W{1'b0}} : {mant[VEC_W-1], {(VEC_W - 1) {~mant[VEC_W-1]}}};
      end else begin
        read_up = wide[VEC_W-1:0];
      end
    end
  endfunction

  // Solution readback: dc at 0..23, x0 at 32..55. The file holds partial
  // substitutions after a pivot failure, so dc reads zero then as x0 does.
  wire [4:0] sol_index = sol_rd_addr[4:0];
  wire sol_first = sol_rd_addr[5];
  wire sol_valid = sol_index <= LAST && x0_valid_reg;
  wire signed [VEC_W-1:0] sol_i = sol_first ? x0_i[sol_index] : vec_i[sol_index];
  wire signed [VEC_W-1:0] sol_q = sol_first ? x0_q[sol_index] : vec_q[sol_index];
  wire sol_zero = sol_first ? x0_exp[sol_index] == EXP_ZERO : vec_exp[sol_index] == EXP_ZERO;
  wire signed [EXP_W:0] sol_e = sol_first ? x0_sol_exp[sol_index] : sol_exp[sol_index];

  always @(posedge clk) begin
    sol_rd_data <= 64'd0;
    if (sol_valid && !sol_zero) begin
      if (sol_e < 0) begin
        sol_rd_data[VEC_W-1:0]       <= read_up(sol_i, -sol_e);
        sol_rd_data[2*VEC_W-1:VEC_W] <= read_up(sol_q, -sol_e);
      end else if (sol_e > 63) begin
        sol_rd_data[VEC_W-1:0]       <= sol_i >>> (sol_e - 63);
        sol_rd_data[2*VEC_W-1:VEC_W] <= sol_q >>> (sol_e - 63);
        sol_rd_data[61:56]           <= 6'd63;
      end else begin
        sol_rd_data[VEC_W-1:0]       <= sol_i;
        sol_rd_data[2*VEC_W-1:VEC_W] <= sol_q;
        sol_rd_data[61:56]           <= sol_e[5:0];
      end
    end
  end

endmodule
