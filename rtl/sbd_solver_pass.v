// Vector passes of the refinement. A pass streams the 24 entries through one
// pipeline: operands and their scaling, four products, the alignment of the
// increments, the sums with write-back, and the normalisation of r or dc into
// the vector file, while it accumulates one real inner product. The vectors
// x, p and r and their exponents live here, and the sequencer picks the pass
// and supplies the scalars alpha and beta.
module sbd_solver_pass #(
    parameter N       = 24,
    parameter VEC_W   = 28,
    parameter EXP_W   = 9,
    parameter SHIFT_W = 5,
    parameter V_W     = 35,
    parameter FIELD_W = 96,
    parameter PW      = 24,
    parameter MW      = 25,
    parameter SE_W    = 12,
    parameter DOT_W   = 50,
    parameter LEN_W   = 7
) (
    input  wire                 clk,
    input  wire                 rst_n,
    // Pass issue
    input  wire                 issuing,
    input  wire [          4:0] index,
    input  wire [          2:0] pass,
    input  wire                 init,
    input  wire                 product,
    input  wire                 corr_begin,
    input  wire                 r_init,
    input  wire                 r_commit,
    input  wire                 z_capture,
    input  wire                 p_commit,
    // Scalars
    input  wire [          5:0] frac,
    input  wire [       PW-1:0] alpha_m,
    input  wire [     SE_W-1:0] alpha_e,
    input  wire [       PW-1:0] beta_m,
    input  wire [     SE_W-1:0] beta_e,
    input  wire                 beta_zero,
    output wire [    DOT_W-1:0] dot,
    output wire [       MW-1:0] dot_mant,
    output wire [      LEN_W:0] dot_shift,
    output wire [     SE_W-1:0] sigma_base,
    output wire [     SE_W-1:0] rho_base,
    // Sources
    output wire                 acc_rd_en,
    output wire [          8:0] acc_rd_addr,
    input  wire [2*FIELD_W-1:0] acc_rd_data,
    output wire [          4:0] x0_index,
    input  wire [    2*V_W-1:0] x0_fixed,
    input  wire [          4:0] vec_addr,
    output wire [    2*V_W-1:0] vec_data,
    input  wire [N*2*VEC_W-1:0] file_mant,
    input  wire [  N*EXP_W-1:0] file_exp,
    input  wire [N*SHIFT_W-1:0] row_shift,
    output reg                  vec_wr_en,
    output reg  [          4:0] vec_wr_index,
    output reg  [  2*VEC_W-1:0] vec_wr_mant,
    output reg  [    EXP_W-1:0] vec_wr_exp
);

  localparam integer RW = 48;
  localparam integer PROD_W = 2 * MW;
  localparam integer DOT_DROP = 4;
  localparam integer INC_X_W = V_W + 2;
  localparam integer INC_R_W = RW + 1;
  localparam integer GUARD = 2;
  localparam integer TERM_W = PW + GUARD + 2;
  localparam integer DIFF_W = V_W + 1;

  // Stages counted from the issue cycle, x0 arrives at S_OPERAND
  localparam integer S_READ = 3;
  localparam integer S_OPERAND = 4;
  localparam integer S_MUL = 7;
  localparam integer S_ALIGN = 9;
  localparam integer S_SUM = 11;
  localparam integer S_WRITE = 13;
  localparam integer S_LEN = 14;
  localparam integer S_NORM = 15;
  localparam integer LAST_STAGE = S_NORM;

  localparam [LEN_W-1:0] W_P = PW[LEN_W-1:0];
  localparam [LEN_W-1:0] W_TOP = 7'd46;
  localparam signed [SE_W-1:0] MANT_NEXT = 12'sd22;
  localparam signed [SE_W-1:0] MANT_TOP = 12'sd23;
  localparam signed [SE_W-1:0] S_GUARD = 12'sd2;
  localparam signed [SE_W-1:0] S_DROP = 12'sd4;
  localparam signed [SE_W-1:0] S_SPLIT = 12'sd4;
  localparam signed [SE_W-1:0] S_DIR_P = 12'sd47;
  localparam signed [SE_W-1:0] SE_ZERO = 0;
  localparam [8:0] RESULT_BASE = 9'd384;
  localparam [EXP_W-1:0] EXP_ZERO = {1'b0, {(EXP_W - 1) {1'b1}}};

  // Passes
  localparam [2:0] P_COPY = 3'd0;
  localparam [2:0] P_LEN = 3'd1;
  localparam [2:0] P_SIGMA = 3'd2;
  localparam [2:0] P_UPDATE = 3'd3;
  localparam [2:0] P_RHO = 3'd4;
  localparam [2:0] P_DIR = 3'd5;
  localparam [2:0] P_OUT = 3'd6;
  localparam [2:0] P_DIFF = 3'd7;

  // Vectors
  reg signed [V_W-1:0] x_i_reg[0:N-1];
  reg signed [V_W-1:0] x_q_reg[0:N-1];
  reg signed [PW-1:0] p_i_reg[0:N-1];
  reg signed [PW-1:0] p_q_reg[0:N-1];

  // Scales, value = integer * 2^exponent
  reg signed [SE_W-1:0] p_exp_reg;
  reg signed [SE_W-1:0] r_exp_reg;
  reg signed [SE_W-1:0] z_exp_reg;
  reg signed [EXP_W:0] z_min_reg;
  reg [LEN_W-1:0] q_len_reg;
  reg [LEN_W-1:0] r_len_reg;
  reg [LEN_W-1:0] r_len_next_reg;
  reg [LEN_W-1:0] x_len_reg;
  reg signed [DOT_W-1:0] dot_reg;

  // Pipeline control
  reg [LAST_STAGE:1] valid_reg;
  reg [4:0] index_reg[1:LAST_STAGE];
  reg [2:0] pass_reg[1:LAST_STAGE];
  integer stage;
  integer keep;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LAST_STAGE{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LAST_STAGE-1:1], issuing};
    end
  end

  always @(posedge clk) begin
    index_reg[1] <= index;
    pass_reg[1]  <= pass;
    for (stage = 2; stage <= LAST_STAGE; stage = stage + 1) begin
      index_reg[stage] <= index_reg[stage-1];
      pass_reg[stage]  <= pass_reg[stage-1];
    end
  end

  function automatic stage_is;
    input integer at_stage;
    input [2:0] at_pass;
    begin
      stage_is = valid_reg[at_stage] && pass_reg[at_stage] == at_pass;
    end
  endfunction

  // Solution exponents of the vector file and their minimum
  wire signed [VEC_W-1:0] file_i[0:N-1];
  wire signed [VEC_W-1:0] file_q[0:N-1];
  wire signed [EXP_W:0] file_sol_exp[0:N-1];
  wire file_zero[0:N-1];
  wire [EXP_W:0] file_min;
  wire signed [SE_W-1:0] file_min_wide = {{(SE_W - EXP_W - 1) {file_min[EXP_W]}}, file_min};

  genvar entry;
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_file
      assign file_i[entry] = file_mant[entry*2*VEC_W+:VEC_W];
      assign file_q[entry] = file_mant[entry*2*VEC_W+VEC_W+:VEC_W];
      assign file_zero[entry] = file_exp[entry*EXP_W+:EXP_W] == EXP_ZERO;
      assign file_sol_exp[entry] = $signed(
          file_exp[entry*EXP_W+:EXP_W]
      ) + $signed(
          {{(EXP_W - SHIFT_W + 1) {1'b0}}, row_shift[entry*SHIFT_W+:SHIFT_W]}
      );
    end
  endgenerate

  sbd_solver_exp_min #(
      .N      (N),
      .EXP_W  (EXP_W),
      .SHIFT_W(SHIFT_W)
  ) u_file_min (
      .clk      (clk),
      .file_exp (file_exp),
      .row_shift(row_shift),
      .out_min  (file_min)
  );

  // Correlator vector: x for the residual, p for the product
  wire signed [ PW-1:0] vec_p_i = p_i_reg[vec_addr];
  wire signed [ PW-1:0] vec_p_q = p_q_reg[vec_addr];
  wire signed [V_W-1:0] vec_p_wide_i = {{(V_W - PW) {vec_p_i[PW-1]}}, vec_p_i};
  wire signed [V_W-1:0] vec_p_wide_q = {{(V_W - PW) {vec_p_q[PW-1]}}, vec_p_q};

  assign vec_data = product ? {vec_p_wide_q, vec_p_wide_i} : {x_q_reg[vec_addr], x_i_reg[vec_addr]};

  // Reads for the operand stage
  wire [4:0] index_read = index_reg[S_READ];
  wire [2:0] pass_read = pass_reg[S_READ];
  wire r_ram_rd = valid_reg[S_READ] && (pass_read == P_UPDATE || pass_read == P_RHO);
  wire [2*RW-1:0] r_ram_data;
  wire r_ram_wr;
  wire [2*RW-1:0] r_ram_wr_data;

  assign acc_rd_en = valid_reg[S_READ] && (pass_read == P_LEN || pass_read == P_SIGMA
                                            || pass_read == P_UPDATE);
  assign acc_rd_addr = RESULT_BASE + {4'd0, index_read};
  assign x0_index = index;

  sbd_ram_1r1w #(
      .DEPTH (N),
      .WIDTH (2 * RW),
      .ADDR_W(5)
  ) u_residual (
      .clk    (clk),
      .wr_en  (r_ram_wr),
      .wr_addr(index_reg[S_WRITE]),
      .wr_data(r_ram_wr_data),
      .rd_en  (r_ram_rd),
      .rd_addr(index_read),
      .rd_data(r_ram_data)
  );

  // Operand stage: values and shift amounts of the scaling units
  wire [4:0] index_op = index_reg[S_OPERAND];
  wire [2:0] pass_op = pass_reg[S_OPERAND];
  wire signed [FIELD_W-1:0] rd_i = acc_rd_data[FIELD_W-1:0];
  wire signed [FIELD_W-1:0] rd_q = acc_rd_data[2*FIELD_W-1:FIELD_W];
  wire signed [RW-1:0] r_old_i = r_ram_data[RW-1:0];
  wire signed [RW-1:0] r_old_q = r_ram_data[2*RW-1:RW];
  wire signed [FIELD_W-1:0] r_wide_i = {{(FIELD_W - RW) {r_old_i[RW-1]}}, r_old_i};
  wire signed [FIELD_W-1:0] r_wide_q = {{(FIELD_W - RW) {r_old_q[RW-1]}}, r_old_q};
  wire signed [V_W-1:0] x_op_i = x_i_reg[index_op];
  wire signed [V_W-1:0] x_op_q = x_q_reg[index_op];
  wire signed [V_W-1:0] x0_i = x0_fixed[V_W-1:0];
  wire signed [V_W-1:0] x0_q = x0_fixed[2*V_W-1:V_W];
  wire signed [DIFF_W-1:0] x_wide_i = {x_op_i[V_W-1], x_op_i};
  wire signed [DIFF_W-1:0] x_wide_q = {x_op_q[V_W-1], x_op_q};
  wire signed [DIFF_W-1:0] diff_i = {x0_i[V_W-1], x0_i} - x_wide_i;
  wire signed [DIFF_W-1:0] diff_q = {x0_q[V_W-1], x0_q} - x_wide_q;

  wire signed [SE_W-1:0] q_shift = q_len_reg > W_P ? -$signed({5'd0, q_len_reg - W_P}) : SE_ZERO;
  wire signed [SE_W-1:0] r0_shift = $signed({5'd0, W_TOP}) - $signed({5'd0, q_len_reg});
  wire signed [SE_W-1:0] r_up = $signed({5'd0, W_TOP}) - $signed({5'd0, r_len_reg});
  wire signed [SE_W-1:0] r_down = r_len_reg > W_P ? -$signed({5'd0, r_len_reg - W_P}) : SE_ZERO;
  wire signed [SE_W-1:0] x_down = x_len_reg > W_P ? -$signed({5'd0, x_len_reg - W_P}) : SE_ZERO;
  wire signed [EXP_W:0] z_sol = file_sol_exp[index_op];
  wire signed [SE_W-1:0] z_min_wide = {{(SE_W - EXP_W - 1) {z_min_reg[EXP_W]}}, z_min_reg};
  wire signed [SE_W-1:0] z_sol_wide = {{(SE_W - EXP_W - 1) {z_sol[EXP_W]}}, z_sol};
  wire signed [SE_W-1:0] z_shift = z_min_wide - z_sol_wide - S_SPLIT;

  reg signed [FIELD_W-1:0] q_in_i_reg;
  reg signed [FIELD_W-1:0] q_in_q_reg;
  reg signed [SE_W-1:0] q_amount_reg;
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
    q_amount_reg   <= q_shift;
    src_in_i_reg   <= init ? rd_i : r_wide_i;
    src_in_q_reg   <= init ? rd_q : r_wide_q;
    src_amount_reg <= init ? r0_shift : r_up;
    low_in_i_reg   <= r_old_i;
    low_in_q_reg   <= r_old_q;
    low_amount_reg <= r_down;
    z_in_i_reg     <= file_zero[index_op] ? {VEC_W{1'b0}} : file_i[index_op];
    z_in_q_reg     <= file_zero[index_op] ? {VEC_W{1'b0}} : file_q[index_op];
    z_amount_reg   <= z_shift;
    x_in_i_reg     <= pass_op == P_DIFF ? diff_i : x_wide_i;
    x_in_q_reg     <= pass_op == P_DIFF ? diff_q : x_wide_q;
    x_amount_reg   <= x_down;
  end

  // Lengths of q and x0
  wire [LEN_W-1:0] rd_len;
  wire [LEN_W-1:0] x0_len;

  sbd_solver_len #(
      .IN_W (FIELD_W),
      .LEN_W(LEN_W)
  ) u_q_len (
      .clk    (clk),
      .in_i   (rd_i),
      .in_q   (rd_q),
      .out_len(rd_len)
  );

  sbd_solver_len #(
      .IN_W (V_W),
      .LEN_W(LEN_W)
  ) u_x0_len (
      .clk    (clk),
      .in_i   (x0_i),
      .in_q   (x0_q),
      .out_len(x0_len)
  );

  // Scaling of the operands
  wire signed [PW-1:0] q_i;
  wire signed [PW-1:0] q_q;
  wire signed [RW-1:0] src_i;
  wire signed [RW-1:0] src_q;
  wire signed [MW-1:0] r_low_i;
  wire signed [MW-1:0] r_low_q;
  wire signed [PW-1:0] z_i;
  wire signed [PW-1:0] z_q;
  wire signed [PW-1:0] x_low_i;
  wire signed [PW-1:0] x_low_q;

  sbd_solver_shift #(
      .IN_W    (FIELD_W),
      .OUT_W   (PW),
      .AMOUNT_W(SE_W),
      .LEFT_MAX(0)
  ) u_q (
      .clk      (clk),
      .in_i     (q_in_i_reg),
      .in_q     (q_in_q_reg),
      .in_amount(q_amount_reg),
      .out_i    (q_i),
      .out_q    (q_q)
  );

  sbd_solver_shift #(
      .IN_W    (FIELD_W),
      .OUT_W   (RW),
      .AMOUNT_W(SE_W),
      .LEFT_MAX(RW)
  ) u_src (
      .clk      (clk),
      .in_i     (src_in_i_reg),
      .in_q     (src_in_q_reg),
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

  // Multiplier operands
  wire [4:0] index_mul = index_reg[S_MUL];
  wire signed [PW-1:0] p_mul_i_short = p_i_reg[index_mul];
  wire signed [PW-1:0] p_mul_q_short = p_q_reg[index_mul];
  wire signed [MW-1:0] p_mul_i = {p_mul_i_short[PW-1], p_mul_i_short};
  wire signed [MW-1:0] p_mul_q = {p_mul_q_short[PW-1], p_mul_q_short};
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
  reg signed [PW-1:0] z_keep_i_reg[S_MUL:S_ALIGN-1];
  reg signed [PW-1:0] z_keep_q_reg[S_MUL:S_ALIGN-1];
  reg signed [RW-1:0] src_keep_i_reg[S_MUL:S_SUM-1];
  reg signed [RW-1:0] src_keep_q_reg[S_MUL:S_SUM-1];

  always @(posedge clk) begin
    mul_a_reg[2] <= alpha_op;
    mul_a_reg[3] <= alpha_op;
    mul_b_reg[2] <= q_mul_i;
    mul_b_reg[3] <= q_mul_q;
    case (pass_reg[S_MUL])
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

  // z and the residual source wait for the increments
  always @(posedge clk) begin
    z_keep_i_reg[S_MUL]   <= z_i;
    z_keep_q_reg[S_MUL]   <= z_q;
    src_keep_i_reg[S_MUL] <= src_i;
    src_keep_q_reg[S_MUL] <= src_q;
    for (keep = S_MUL + 1; keep < S_ALIGN; keep = keep + 1) begin
      z_keep_i_reg[keep] <= z_keep_i_reg[keep-1];
      z_keep_q_reg[keep] <= z_keep_q_reg[keep-1];
    end
    for (keep = S_MUL + 1; keep < S_SUM; keep = keep + 1) begin
      src_keep_i_reg[keep] <= src_keep_i_reg[keep-1];
      src_keep_q_reg[keep] <= src_keep_q_reg[keep-1];
    end
  end

  // Products
  reg signed [PROD_W-1:0] prod_reg[0:3];
  integer lane;

  always @(posedge clk) begin
    for (lane = 0; lane < 4; lane = lane + 1) begin
      prod_reg[lane] <= mul_a_reg[lane] * mul_b_reg[lane];
    end
  end

  // Alignment amounts, constant through a pass
  wire signed [SE_W-1:0] frac_exp = {6'd0, frac};
  wire signed [SE_W-1:0] dir_top_z = z_exp_reg + MANT_TOP;
  wire signed [SE_W-1:0] dir_top_p = beta_e + p_exp_reg + S_DIR_P;
  wire signed [SE_W-1:0] dir_top = beta_zero || dir_top_z > dir_top_p ? dir_top_z : dir_top_p;

  reg signed  [SE_W-1:0] inc_x_shift_reg;
  reg signed  [SE_W-1:0] inc_r_shift_reg;
  reg signed  [SE_W-1:0] dir_exp_reg;
  reg signed  [SE_W-1:0] term_z_shift_reg;
  reg signed  [SE_W-1:0] term_p_shift_reg;

  always @(posedge clk) begin
    inc_x_shift_reg  <= alpha_e + p_exp_reg + frac_exp;
    inc_r_shift_reg  <= alpha_e + p_exp_reg - q_shift - (r_exp_reg - r_up);
    dir_exp_reg      <= dir_top - MANT_NEXT;
    term_z_shift_reg <= z_exp_reg - dir_exp_reg + S_GUARD;
    term_p_shift_reg <= beta_e + p_exp_reg - dir_exp_reg + S_GUARD;
  end

  // Alignment of the increments, and the inner product
  wire signed [INC_X_W-1:0] inc_x_i;
  wire signed [INC_X_W-1:0] inc_x_q;
  wire signed [INC_R_W-1:0] inc_r_i;
  wire signed [INC_R_W-1:0] inc_r_q;
  wire signed [ TERM_W-1:0] term_z_i;
  wire signed [ TERM_W-1:0] term_z_q;
  wire signed [ TERM_W-1:0] term_p_i;
  wire signed [ TERM_W-1:0] term_p_q;
  reg signed  [  DOT_W-1:0] dot_term_reg;

  always @(posedge clk) begin
    dot_term_reg <= (prod_reg[0] >>> DOT_DROP) + (prod_reg[1] >>> DOT_DROP);
  end

  sbd_solver_shift #(
      .IN_W    (PROD_W),
      .OUT_W   (INC_X_W),
      .AMOUNT_W(SE_W),
      .LEFT_MAX(INC_X_W)
  ) u_inc_x (
      .clk      (clk),
      .in_i     (prod_reg[0]),
      .in_q     (prod_reg[1]),
      .in_amount(inc_x_shift_reg),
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
      .in_i     (prod_reg[2]),
      .in_q     (prod_reg[3]),
      .in_amount(inc_r_shift_reg),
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
      .in_i     (z_keep_i_reg[S_ALIGN-1]),
      .in_q     (z_keep_q_reg[S_ALIGN-1]),
      .in_amount(term_z_shift_reg),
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
      .in_i     (prod_reg[0]),
      .in_q     (prod_reg[1]),
      .in_amount(term_p_shift_reg),
      .out_i    (term_p_i),
      .out_q    (term_p_q)
  );

  // Sums, then saturated to the vector widths
  wire signed [V_W-1:0] x_sum_old_i = x_i_reg[index_reg[S_SUM]];
  wire signed [V_W-1:0] x_sum_old_q = x_q_reg[index_reg[S_SUM]];
  wire signed [RW-1:0] src_sum_i = src_keep_i_reg[S_SUM-1];
  wire signed [RW-1:0] src_sum_q = src_keep_q_reg[S_SUM-1];
  wire signed [INC_X_W:0] x_sum_i = {{(INC_X_W + 1 - V_W) {x_sum_old_i[V_W-1]}}, x_sum_old_i}
      + {inc_x_i[INC_X_W-1], inc_x_i};
  wire signed [INC_X_W:0] x_sum_q = {{(INC_X_W + 1 - V_W) {x_sum_old_q[V_W-1]}}, x_sum_old_q}
      + {inc_x_q[INC_X_W-1], inc_x_q};
  wire signed [INC_R_W:0] r_sum_i = {{(INC_R_W + 1 - RW) {src_sum_i[RW-1]}}, src_sum_i}
      - {inc_r_i[INC_R_W-1], inc_r_i};
  wire signed [INC_R_W:0] r_sum_q = {{(INC_R_W + 1 - RW) {src_sum_q[RW-1]}}, src_sum_q}
      - {inc_r_q[INC_R_W-1], inc_r_q};
  wire signed [TERM_W:0] dir_sum_i = term_z_i + term_p_i + (1 <<< (GUARD - 1));
  wire signed [TERM_W:0] dir_sum_q = term_z_q + term_p_q + (1 <<< (GUARD - 1));
  wire signed [V_W-1:0] x_new_i;
  wire signed [V_W-1:0] x_new_q;
  wire signed [RW-1:0] r_new_i;
  wire signed [RW-1:0] r_new_q;
  wire signed [PW-1:0] p_new_i;
  wire signed [PW-1:0] p_new_q;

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

  // Write-back, x0 goes into x in the copy pass
  assign r_ram_wr      = stage_is(S_WRITE, P_UPDATE);
  assign r_ram_wr_data = {r_new_q, r_new_i};

  always @(posedge clk) begin
    if (stage_is(S_OPERAND, P_COPY)) begin
      x_i_reg[index_op] <= x0_i;
      x_q_reg[index_op] <= x0_q;
    end else if (stage_is(S_WRITE, P_UPDATE)) begin
      x_i_reg[index_reg[S_WRITE]] <= x_new_i;
      x_q_reg[index_reg[S_WRITE]] <= x_new_q;
    end
    if (stage_is(S_WRITE, P_DIR)) begin
      p_i_reg[index_reg[S_WRITE]] <= p_new_i;
      p_q_reg[index_reg[S_WRITE]] <= p_new_q;
    end
  end

  // Lengths of the new x and r
  wire [LEN_W-1:0] x_new_len;
  wire [LEN_W-1:0] r_new_len;

  sbd_solver_len #(
      .IN_W (V_W),
      .LEN_W(LEN_W)
  ) u_x_new_len (
      .clk    (clk),
      .in_i   (x_new_i),
      .in_q   (x_new_q),
      .out_len(x_new_len)
  );

  sbd_solver_len #(
      .IN_W (RW),
      .LEN_W(LEN_W)
  ) u_r_new_len (
      .clk    (clk),
      .in_i   (r_new_i),
      .in_q   (r_new_q),
      .out_len(r_new_len)
  );

  // Normalisation into the vector file, S r or dc
  wire signed [V_W-1:0] x_out_i = x_i_reg[index_reg[S_WRITE]];
  wire signed [V_W-1:0] x_out_q = x_q_reg[index_reg[S_WRITE]];
  wire signed [RW-1:0] x_out_wide_i = {{(RW - V_W) {x_out_i[V_W-1]}}, x_out_i};
  wire signed [RW-1:0] x_out_wide_q = {{(RW - V_W) {x_out_q[V_W-1]}}, x_out_q};
  wire dc_write = pass_reg[S_WRITE] == P_OUT;
  wire [VEC_W-1:0] norm_mant_i;
  wire [VEC_W-1:0] norm_mant_q;
  wire signed [LEN_W:0] norm_shift;
  wire norm_zero;

  sbd_solver_norm #(
      .IN_W (RW),
      .OUT_W(VEC_W),
      .LEN_W(LEN_W)
  ) u_norm (
      .clk      (clk),
      .in_i     (dc_write ? x_out_wide_i : r_new_i),
      .in_q     (dc_write ? x_out_wide_q : r_new_q),
      .out_i    (norm_mant_i),
      .out_q    (norm_mant_q),
      .out_shift(norm_shift),
      .out_zero (norm_zero)
  );

  wire [4:0] index_norm = index_reg[S_NORM];
  wire signed [SE_W-1:0] norm_shift_wide = {{(SE_W - LEN_W - 1) {norm_shift[LEN_W]}}, norm_shift};
  wire signed [SE_W-1:0] norm_h = {
    {(SE_W - SHIFT_W) {1'b0}}, row_shift[index_norm*SHIFT_W+:SHIFT_W]
  };
  wire signed [SE_W-1:0] norm_exp = pass_reg[S_NORM] == P_OUT ? frac_exp + norm_shift_wide - norm_h
      : norm_h + norm_shift_wide - r_exp_reg;
  wire [SE_W-EXP_W-1:0] norm_exp_unused = norm_exp[SE_W-1:EXP_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      vec_wr_en <= 1'b0;
    end else begin
      vec_wr_en <= stage_is(S_NORM, P_UPDATE) || stage_is(S_NORM, P_OUT);
    end
  end

  always @(posedge clk) begin
    vec_wr_index <= index_norm;
    vec_wr_mant  <= norm_zero ? {2 * VEC_W{1'b0}} : {norm_mant_q, norm_mant_i};
    vec_wr_exp   <= norm_zero ? EXP_ZERO : norm_exp[EXP_W-1:0];
  end

  // Length bookkeeping and the inner product
  wire pass_begin = issuing && index == 5'd0;

  always @(posedge clk) begin
    if (corr_begin) begin
      q_len_reg <= 7'd1;
    end else if (stage_is(S_OPERAND + 1, P_LEN) && rd_len > q_len_reg) begin
      q_len_reg <= rd_len;
    end
    if (pass_begin && (pass == P_UPDATE || pass == P_COPY)) begin
      r_len_next_reg <= 7'd1;
      x_len_reg      <= 7'd1;
    end else if (stage_is(S_LEN, P_UPDATE)) begin
      if (r_new_len > r_len_next_reg) begin
        r_len_next_reg <= r_new_len;
      end
      if (x_new_len > x_len_reg) begin
        x_len_reg <= x_new_len;
      end
    end else if (stage_is(S_OPERAND + 1, P_COPY) && x0_len > x_len_reg) begin
      x_len_reg <= x0_len;
    end
    if (pass_begin) begin
      dot_reg <= {DOT_W{1'b0}};
    end else if (valid_reg[S_ALIGN+1]) begin
      dot_reg <= dot_reg + dot_term_reg;
    end
  end

  wire [MW-1:0] dot_norm_q_unused;
  wire dot_norm_zero_unused;

  sbd_solver_norm #(
      .IN_W (DOT_W),
      .OUT_W(MW),
      .LEN_W(LEN_W)
  ) u_dot_norm (
      .clk      (clk),
      .in_i     (dot_reg),
      .in_q     ({DOT_W{1'b0}}),
      .out_i    (dot_mant),
      .out_q    (dot_norm_q_unused),
      .out_shift(dot_shift),
      .out_zero (dot_norm_zero_unused)
  );

  // Exponent updates between passes
  always @(posedge clk) begin
    if (r_init) begin
      r_exp_reg <= -r0_shift - frac_exp;
    end
    if (r_commit) begin
      r_len_reg <= r_len_next_reg;
      if (!init) begin
        r_exp_reg <= r_exp_reg - r_up;
      end
    end
    if (z_capture) begin
      z_min_reg <= file_min;
      z_exp_reg <= S_SPLIT - file_min_wide;
    end
    if (p_commit) begin
      p_exp_reg <= dir_exp_reg;
    end
  end

  assign sigma_base = p_exp_reg + p_exp_reg - q_shift + S_DROP;
  assign rho_base   = r_exp_reg - r_down + z_exp_reg + S_DROP;
  assign dot        = dot_reg;

endmodule
