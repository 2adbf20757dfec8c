// Vector file of the substitutions. Each entry holds a 28-bit complex
// mantissa with its own exponent (value = mantissa * 2^-exponent). The MAC
// sees an entry as an 18-bit operand aligned to the block exponent of the
// current row, and a finished row sum is normalised to 18 bits before it is
// scaled by the pivot reciprocal and written back. The operand port is
// registered and addressed with the issue index, so its word is ready in the
// operand stage, in the same cycle as the matrix RAM data.
module sbd_solver_vec #(
    parameter N           = 24,
    parameter VEC_W       = 28,
    parameter EXP_W       = 9,
    parameter OP_W        = 18,
    parameter ACC_W       = 48,
    parameter RSQRT_EXP_W = 5
) (
    input  wire                   clk,
    // Writes from the load unit and from the MAC
    input  wire                   load_wr_en,
    input  wire [            4:0] load_wr_index,
    input  wire [    2*VEC_W-1:0] load_wr_mant,
    input  wire [      EXP_W-1:0] load_wr_exp,
    input  wire                   result_wr_en,
    input  wire [            4:0] result_wr_index,
    input  wire [      ACC_W-1:0] mac_out_i,
    input  wire [      ACC_W-1:0] mac_out_q,
    // Row scale
    input  wire [      EXP_W-1:0] block,
    input  wire [RSQRT_EXP_W-1:0] recip_shift,
    input  wire                   sub_capture,
    input  wire                   sub_norm,
    output wire [      EXP_W-1:0] result_exp,
    output reg                    result_zero,
    // Operands, the cycle after their index
    input  wire [            4:0] issue_index,
    output reg  [       OP_W-1:0] op_aligned_i,
    output reg  [       OP_W-1:0] op_aligned_q,
    output reg  [      ACC_W-1:0] op_init_i,
    output reg  [      ACC_W-1:0] op_init_q,
    output reg  [      VEC_W-1:0] op_mant_i,
    output reg  [      VEC_W-1:0] op_mant_q,
    output reg  [       OP_W-1:0] norm_i,
    output reg  [       OP_W-1:0] norm_q,
    input  wire [            4:0] row_index,
    output wire [      EXP_W-1:0] row_exp,
    // Whole file
    output wire [  N*2*VEC_W-1:0] file_mant,
    output wire [    N*EXP_W-1:0] file_exp
);

  localparam integer LEN_W = 6;
  localparam signed [EXP_W:0] VEC_DIST = VEC_W[EXP_W:0];
  localparam signed [EXP_W:0] ACC_DIST = ACC_W[EXP_W:0];
  localparam [LEN_W:0] OP_LEN = OP_W[LEN_W:0];
  localparam [EXP_W-1:0] EXP_ZERO = {1'b0, {(EXP_W - 1) {1'b1}}};
  localparam signed [VEC_W-1:0] ROUND_HALF = 1;
  localparam signed [VEC_W-1:0] OP_MAX = (1 << (OP_W - 1)) - 1;

  // Vector entry aligned to block exponent G as an 18-bit operand, W * 2^(G - e - 10)
  function automatic [OP_W-1:0] align_operand;
    input signed [VEC_W-1:0] mant;
    input signed [EXP_W-1:0] exponent;
    input signed [EXP_W-1:0] block_exp;
    reg signed [  EXP_W:0] distance;
    reg signed [VEC_W-1:0] shifted;
    reg signed [VEC_W-1:0] rounded;
    begin
      distance = exponent - block_exp + 10;
      if (exponent == EXP_ZERO || distance >= VEC_DIST) begin
        shifted = {VEC_W{1'b0}};
      end else begin
        shifted = mant >>> (distance[4:0] - 1'b1);
      end
      rounded = (shifted + ROUND_HALF) >>> 1;
      if (rounded > OP_MAX) begin
        align_operand = OP_MAX[OP_W-1:0];
      end else begin
        align_operand = rounded[OP_W-1:0];
      end
    end
  endfunction

  // Vector entry as a sum start, W * 2^(5 + G - e)
  function automatic [ACC_W-1:0] align_init;
    input signed [VEC_W-1:0] mant;
    input signed [EXP_W-1:0] exponent;
    input signed [EXP_W-1:0] block_exp;
    reg signed [  EXP_W:0] distance;
    reg signed [ACC_W-1:0] wide;
    begin
      distance = exponent - block_exp;
      wide = {{(ACC_W - VEC_W - 5) {mant[VEC_W-1]}}, mant, 5'd0};
      if (exponent == EXP_ZERO) begin
        align_init = {ACC_W{1'b0}};
      end else if (distance >= ACC_DIST) begin
        align_init = wide >>> (ACC_W - 1);
      end else begin
        align_init = wide >>> distance[5:0];
      end
    end
  endfunction

  reg signed [VEC_W-1:0] vec_i_reg  [0:N-1];
  reg signed [VEC_W-1:0] vec_q_reg  [0:N-1];
  reg signed [EXP_W-1:0] vec_exp_reg[0:N-1];

  genvar entry;
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_file
      assign file_mant[entry*2*VEC_W+:2*VEC_W] = {vec_q_reg[entry], vec_i_reg[entry]};
      assign file_exp[entry*EXP_W+:EXP_W] = vec_exp_reg[entry];
    end
  endgenerate

  // Operands. We read them in the issue cycle, which gives the same words as
  // a read in the operand stage because the control never writes an entry
  // or changes the block exponent in a cycle that issues a vector operand.
  wire signed [VEC_W-1:0] op_vec_i = vec_i_reg[issue_index];
  wire signed [VEC_W-1:0] op_vec_q = vec_q_reg[issue_index];
  wire signed [EXP_W-1:0] op_vec_exp = vec_exp_reg[issue_index];
  wire signed [EXP_W-1:0] block_signed = block;

  always @(posedge clk) begin
    op_aligned_i <= align_operand(op_vec_i, op_vec_exp, block_signed);
    op_aligned_q <= align_operand(op_vec_q, op_vec_exp, block_signed);
    op_init_i    <= align_init(op_vec_i, op_vec_exp, block_signed);
    op_init_q    <= align_init(op_vec_q, op_vec_exp, block_signed);
    op_mant_i    <= op_vec_i;
    op_mant_q    <= op_vec_q;
  end

  assign row_exp = vec_exp_reg[row_index];

  // Row sum and its normalisation to 18 bits
  reg signed [ACC_W-1:0] sum_i_reg;
  reg signed [ACC_W-1:0] sum_q_reg;
  reg signed [LEN_W:0] norm_shift_reg;

  // Length of the MAC output, ready in the cycle after the sum
  wire [LEN_W-1:0] sum_len;

  sbd_solver_len #(
      .IN_W (ACC_W),
      .LEN_W(LEN_W)
  ) u_sum_len (
      .clk    (clk),
      .in_i   (mac_out_i),
      .in_q   (mac_out_q),
      .out_len(sum_len)
  );

  wire signed [ACC_W+OP_W-2:0] sum_wide_i = {sum_i_reg, {(OP_W - 1) {1'b0}}};
  wire signed [ACC_W+OP_W-2:0] sum_wide_q = {sum_q_reg, {(OP_W - 1) {1'b0}}};
  wire signed [ACC_W+OP_W-2:0] sum_norm_i = sum_wide_i >>> (sum_len - 1'b1);
  wire signed [ACC_W+OP_W-2:0] sum_norm_q = sum_wide_q >>> (sum_len - 1'b1);
  wire [2*(ACC_W-1)-1:0] sum_norm_unused = {
    sum_norm_i[ACC_W+OP_W-2:OP_W], sum_norm_q[ACC_W+OP_W-2:OP_W]
  };

  always @(posedge clk) begin
    if (sub_capture) begin
      sum_i_reg <= mac_out_i;
      sum_q_reg <= mac_out_q;
    end
    if (sub_norm) begin
      norm_i         <= sum_norm_i[OP_W-1:0];
      norm_q         <= sum_norm_q[OP_W-1:0];
      norm_shift_reg <= {1'b0, sum_len} - OP_LEN;
      result_zero    <= sum_i_reg == {ACC_W{1'b0}} && sum_q_reg == {ACC_W{1'b0}};
    end
  end

  // Scaled row result into the file
  wire signed [VEC_W-1:0] result_i = mac_out_i[VEC_W+5:6];
  wire signed [VEC_W-1:0] result_q = mac_out_q[VEC_W+5:6];
  wire signed [EXP_W-1:0] result_exp_signed = block_signed
      - {{(EXP_W - LEN_W - 1) {norm_shift_reg[LEN_W]}}, norm_shift_reg}
      + {{(EXP_W - RSQRT_EXP_W) {1'b0}}, recip_shift} - 1'b1;

  assign result_exp = result_exp_signed;

  always @(posedge clk) begin
    if (load_wr_en) begin
      vec_i_reg[load_wr_index]   <= load_wr_mant[VEC_W-1:0];
      vec_q_reg[load_wr_index]   <= load_wr_mant[2*VEC_W-1:VEC_W];
      vec_exp_reg[load_wr_index] <= load_wr_exp;
    end else if (result_wr_en) begin
      vec_i_reg[result_wr_index]   <= result_zero ? {VEC_W{1'b0}} : result_i;
      vec_q_reg[result_wr_index]   <= result_zero ? {VEC_W{1'b0}} : result_q;
      vec_exp_reg[result_wr_index] <= result_zero ? EXP_ZERO : result_exp_signed;
    end
  end

endmodule
