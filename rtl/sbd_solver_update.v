// Damped update and readback of the solver. The MAC forms mu * W in two
// halves of the mantissa, and we add them, round c - mu * dc to Q4.14 and
// saturate it into coef_pending. The first solution x0 is kept in its own
// file for the readback and is handed to the refinement as V = x0 * 2^F.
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
  localparam integer FRAC_HEADROOM = 4;
  localparam integer DELTA_EXP_INT = DELTA_W - 2;
  localparam integer DELTA_EXP_MIN_INT = -COEF_W - 2;
  localparam integer DELTA_SAT = COEF_W + 1;
  localparam signed [EXP_W:0] VEC_DIST = VEC_W[EXP_W:0];
  localparam signed [EXP_W:0] V_DIST = V_W[EXP_W:0];
  localparam signed [EXP_W:0] EXP_NONE = 0;
  localparam signed [EXP_W:0] DELTA_EXP = DELTA_EXP_INT[EXP_W:0];
  localparam signed [EXP_W:0] DELTA_EXP_MIN = DELTA_EXP_MIN_INT[EXP_W:0];
  localparam signed [EXP_W:0] FRAC_HEADROOM_EXP = FRAC_HEADROOM[EXP_W:0];
  localparam [EXP_W-1:0] EXP_ZERO = {1'b0, {(EXP_W - 1) {1'b1}}};
  localparam [4:0] LAST = N - 1;

  // File entries
  wire signed [VEC_W-1:0] vec_i[0:N-1];
  wire signed [VEC_W-1:0] vec_q[0:N-1];
  wire signed [EXP_W-1:0] vec_exp[0:N-1];

  // First solution, copied when the first solve ends
  reg [N*2*VEC_W-1:0] x0_mant_reg;
  reg [N*EXP_W-1:0] x0_exp_reg;

  always @(posedge clk) begin
    if (x0_capture) begin
      x0_mant_reg <= file_mant;
      x0_exp_reg  <= file_exp;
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
  reg [4:0] upd_index_reg[1:3];
  reg signed [DELTA_W-1:0] prod_i_reg;
  reg signed [DELTA_W-1:0] prod_q_reg;
  reg signed [EXP_W:0] upd_exp_reg[1:2];
  reg upd_zero_reg[1:2];
  reg signed [DELTA_W:0] num_i_reg;
  reg signed [DELTA_W:0] num_q_reg;
  reg signed [COEF_W+2:0] delta_i_reg;
  reg signed [COEF_W+2:0] delta_q_reg;

  wire signed [ACC_W-1:0] out_i = mac_out_i;
  wire signed [ACC_W-1:0] out_q = mac_out_q;
  wire [2*(ACC_W-DELTA_W)-1:0] out_high_unused = {out_i[ACC_W-1:DELTA_W], out_q[ACC_W-1:DELTA_W]};
  wire signed [EXP_W:0] x_exp = vec_exp[out_index] + $signed(
      {{(EXP_W - SHIFT_W + 1) {1'b0}}, row_shift[out_index*SHIFT_W+:SHIFT_W]}
  );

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

  // D = mu W, then c + floor((2^E - D) / 2^(E + 1)) for dc = W 2^-E
  always @(posedge clk) begin
    prod_i_reg       <= (high_i_reg <<< MU_SPLIT) + out_i[DELTA_W-1:0];
    prod_q_reg       <= (high_q_reg <<< MU_SPLIT) + out_q[DELTA_W-1:0];
    upd_exp_reg[1]   <= x_exp;
    upd_zero_reg[1]  <= vec_exp[out_index] == EXP_ZERO;
    upd_index_reg[1] <= out_index;
  end

  function automatic signed [DELTA_W:0] rounding_num;
    input signed [DELTA_W-1:0] prod;
    input signed [EXP_W:0] exponent;
    begin
      if (exponent >= EXP_NONE && exponent < DELTA_EXP) begin
        rounding_num = $signed({{(DELTA_W) {1'b0}}, 1'b1} << exponent) - prod;
      end else begin
        rounding_num = -prod;
      end
    end
  endfunction

  function automatic signed [COEF_W+2:0] shift_delta;
    input signed [DELTA_W:0] num;
    input signed [EXP_W:0] exponent;
    input zero;
    reg signed [DELTA_W:0] shifted;
    begin
      if (zero || exponent >= DELTA_EXP) begin
        shifted = 0;
      end else if (exponent >= 0) begin
        shifted = num >>> (exponent + 1);
      end else if (num == 0) begin
        shifted = 0;
      end else if (exponent <= DELTA_EXP_MIN) begin
        shifted = num[DELTA_W] ? -(1 <<< DELTA_SAT) : (1 <<< DELTA_SAT);
      end else begin
        shifted = num <<< (-exponent - 1);
      end
      if (shifted > (1 <<< DELTA_SAT)) begin
        shift_delta = 1 <<< DELTA_SAT;
      end else if (shifted < -(1 <<< DELTA_SAT)) begin
        shift_delta = -(1 <<< DELTA_SAT);
      end else begin
        shift_delta = shifted[COEF_W+2:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    num_i_reg        <= rounding_num(prod_i_reg, upd_exp_reg[1]);
    num_q_reg        <= rounding_num(prod_q_reg, upd_exp_reg[1]);
    upd_exp_reg[2]   <= upd_exp_reg[1];
    upd_zero_reg[2]  <= upd_zero_reg[1];
    upd_index_reg[2] <= upd_index_reg[1];
    delta_i_reg      <= shift_delta(num_i_reg, upd_exp_reg[2], upd_zero_reg[2]);
    delta_q_reg      <= shift_delta(num_q_reg, upd_exp_reg[2], upd_zero_reg[2]);
    upd_index_reg[3] <= upd_index_reg[2];
  end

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

  wire [4:0] upd_index = upd_index_reg[3];
  wire signed [COEF_W-1:0] old_i = coef[upd_index*2*COEF_W+:COEF_W];
  wire signed [COEF_W-1:0] old_q = coef[upd_index*2*COEF_W+COEF_W+:COEF_W];
  wire signed [COEF_W+2:0] new_i = {{3{old_i[COEF_W-1]}}, old_i} + delta_i_reg;
  wire signed [COEF_W+2:0] new_q = {{3{old_q[COEF_W-1]}}, old_q} + delta_q_reg;

  always @(posedge clk) begin
    if (upd_valid_reg[2]) begin
      coef_pending[upd_index*2*COEF_W+:2*COEF_W] <= {clamp_coef(new_q), clamp_coef(new_i)};
    end
  end

  assign busy = upd_valid_reg != 4'd0;

  // Smallest solution exponent for the correlator fraction
  reg signed [EXP_W:0] min_exp;
  integer scan;
  always @(*) begin
    min_exp = {1'b0, EXP_ZERO};
    for (scan = 0; scan < N; scan = scan + 1) begin
      if (x0_sol_exp[scan] < min_exp) begin
        min_exp = x0_sol_exp[scan];
      end
    end
  end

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

  function automatic [V_W-1:0] fixed_part;
    input signed [VEC_W-1:0] mant;
    input signed [EXP_W:0] distance;
    reg signed [V_W+VEC_W-1:0] wide;
    reg signed [VEC_W:0] rounded;
    begin
      wide = {{V_W{mant[VEC_W-1]}}, mant};
      if (distance >= 0) begin
        if (distance > V_DIST) begin
          wide = wide <<< V_W;
        end else begin
          wide = wide <<< distance;
        end
        if (wide > (1 <<< (V_W - 1)) - 1) begin
          fixed_part = {1'b0, {(V_W - 1) {1'b1}}};
        end else if (wide < -(1 <<< (V_W - 1))) begin
          fixed_part = {1'b1, {(V_W - 1) {1'b0}}};
        end else begin
          fixed_part = wide[V_W-1:0];
        end
      end else if (distance < -VEC_DIST) begin
        fixed_part = {V_W{1'b0}};
      end else begin
        rounded = ($signed({mant[VEC_W-1], mant}) +
                   $signed({{VEC_W{1'b0}}, 1'b1} << (-distance - 1))) >>> (-distance);
        fixed_part = {{(V_W - VEC_W - 1) {rounded[VEC_W]}}, rounded};
      end
    end
  endfunction

  function automatic [VEC_W-1:0] sat_mant;
    input signed [V_W-1:0] value;
    begin
      if (value > (1 <<< (VEC_W - 1)) - 1) begin
        sat_mant = {1'b0, {(VEC_W - 1) {1'b1}}};
      end else if (value < -(1 <<< (VEC_W - 1))) begin
        sat_mant = {1'b1, {(VEC_W - 1) {1'b0}}};
      end else begin
        sat_mant = value[VEC_W-1:0];
      end
    end
  endfunction

  wire signed [EXP_W:0] x0_distance = {{(EXP_W - 5) {1'b0}}, vec_frac} - x0_sol_exp[x0_index];
  wire x0_zero = x0_exp[x0_index] == EXP_ZERO;

  assign x0_fixed = x0_zero ? {2 * V_W{1'b0}} : {fixed_part(
      x0_q[x0_index], x0_distance
  ), fixed_part(
      x0_i[x0_index], x0_distance
  )};

  // Solution readback: dc at 0..23, x0 at 32..55
  wire [4:0] sol_index = sol_rd_addr[4:0];
  wire sol_first = sol_rd_addr[5];
  wire sol_valid = sol_index <= LAST;
  wire signed [VEC_W-1:0] sol_i = sol_first ? x0_i[sol_index] : vec_i[sol_index];
  wire signed [VEC_W-1:0] sol_q = sol_first ? x0_q[sol_index] : vec_q[sol_index];
  wire sol_zero = sol_first ? x0_exp[sol_index] == EXP_ZERO : vec_exp[sol_index] == EXP_ZERO;
  wire signed [EXP_W:0] sol_e = sol_first ? x0_sol_exp[sol_index] : sol_exp[sol_index];

  always @(*) begin
    sol_rd_data = 64'd0;
    if (sol_valid && !sol_zero) begin
      if (sol_e < 0) begin
        // Too large to read back exactly, so the mantissa saturates
        sol_rd_data[VEC_W-1:0]       = sat_mant(fixed_part(sol_i, -sol_e));
        sol_rd_data[2*VEC_W-1:VEC_W] = sat_mant(fixed_part(sol_q, -sol_e));
      end else if (sol_e > 63) begin
        sol_rd_data[VEC_W-1:0]       = sol_i >>> (sol_e - 63);
        sol_rd_data[2*VEC_W-1:VEC_W] = sol_q >>> (sol_e - 63);
        sol_rd_data[61:56]           = 6'd63;
      end else begin
        sol_rd_data[VEC_W-1:0]       = sol_i;
        sol_rd_data[2*VEC_W-1:VEC_W] = sol_q;
        sol_rd_data[61:56]           = sol_e[5:0];
      end
    end
  end

endmodule
