// Storage and control of the vector passes. We keep the vectors x, p and r
// and their exponents, run the stage pipeline of a pass, read the operands,
// add the loading term to each correlator result, form the shift amounts for
// the scaling, product and sum units, and write the results back, normalising
// r or dc into the vector file. The inner product of the pass is accumulated
// here.
module sbd_solver_pass_core #(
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
    parameter LEN_W   = 7,
    parameter RW      = 48
) (
    input  wire                        clk,
    input  wire                        rst_n,
    // Pass issue
    input  wire                        issuing,
    input  wire        [$clog2(N)-1:0] index,
    input  wire        [          2:0] pass,
    input  wire                        init,
    input  wire                        product,
    input  wire                        corr_begin,
    input  wire                        r_init,
    input  wire                        r_commit,
    input  wire                        z_capture,
    input  wire                        p_commit,
    // Scalars
    input  wire        [          5:0] frac,
    input  wire        [     SE_W-1:0] alpha_e,
    input  wire        [     SE_W-1:0] beta_e,
    input  wire                        beta_zero,
    output wire        [    DOT_W-1:0] dot,
    output wire        [       MW-1:0] dot_mant,
    output wire        [      LEN_W:0] dot_shift,
    output wire        [     SE_W-1:0] sigma_base,
    output wire        [     SE_W-1:0] rho_base,
    // Sources
    output wire                        acc_rd_en,
    output wire        [          8:0] acc_rd_addr,
    output wire        [$clog2(N)-1:0] x0_index,
    input  wire        [    2*V_W-1:0] x0_fixed,
    input  wire        [$clog2(N)-1:0] vec_addr,
    output wire        [    2*V_W-1:0] vec_data,
    input  wire        [N*2*VEC_W-1:0] file_mant,
    input  wire        [  N*EXP_W-1:0] file_exp,
    input  wire        [N*SHIFT_W-1:0] row_shift,
    input  wire        [          7:0] loading,
    output wire        [ FIELD_W+15:0] term_i,
    output wire        [ FIELD_W+15:0] term_q,
    input  wire        [    LEN_W-1:0] q_len,
    output reg                         vec_wr_en,
    output reg         [$clog2(N)-1:0] vec_wr_index,
    output reg         [  2*VEC_W-1:0] vec_wr_mant,
    output reg         [    EXP_W-1:0] vec_wr_exp,
    // Scaling units
    output wire                        diff,
    output wire        [       RW-1:0] r_old_i,
    output wire        [       RW-1:0] r_old_q,
    output wire        [      V_W-1:0] x_op_i,
    output wire        [      V_W-1:0] x_op_q,
    output wire        [    VEC_W-1:0] z_op_i,
    output wire        [    VEC_W-1:0] z_op_q,
    output wire signed [     SE_W-1:0] q_shift,
    output wire signed [     SE_W-1:0] r0_shift,
    output wire signed [     SE_W-1:0] r_up,
    output wire signed [     SE_W-1:0] r_down,
    output wire signed [     SE_W-1:0] z_shift,
    output wire signed [     SE_W-1:0] x_down,
    // Products
    output wire        [          2:0] mul_pass,
    output wire        [       PW-1:0] p_mul_i,
    output wire        [       PW-1:0] p_mul_q,
    // Sums
    output wire        [      V_W-1:0] x_old_i,
    output wire        [      V_W-1:0] x_old_q,
    output wire signed [     SE_W-1:0] inc_x_shift,
    output wire signed [     SE_W-1:0] inc_r_shift,
    output wire signed [     SE_W-1:0] term_z_shift,
    output wire signed [     SE_W-1:0] term_p_shift,
    input  wire signed [    DOT_W-1:0] dot_term,
    input  wire signed [      V_W-1:0] x_new_i,
    input  wire signed [      V_W-1:0] x_new_q,
    input  wire signed [       RW-1:0] r_new_i,
    input  wire signed [       RW-1:0] r_new_q,
    input  wire signed [       PW-1:0] p_new_i,
    input  wire signed [       PW-1:0] p_new_q
);

  localparam integer INDEX_W = $clog2(N);
  localparam integer LOADED_W = FIELD_W + 16;
  localparam integer TERM_W = V_W + 9;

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
  localparam signed [SE_W-1:0] S_LOADED = 12'sd15;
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
  reg [INDEX_W-1:0] index_reg[1:LAST_STAGE];
  reg [2:0] pass_reg[1:LAST_STAGE];
  integer stage;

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

  // Correlator vector: x for the residual, p for the product. The read is
  // registered, so the correlator addresses the entry a cycle ahead of its capture.
  wire signed [ PW-1:0] vec_p_i = p_i_reg[vec_addr];
  wire signed [ PW-1:0] vec_p_q = p_q_reg[vec_addr];
  wire signed [V_W-1:0] vec_p_wide_i = {{(V_W - PW) {vec_p_i[PW-1]}}, vec_p_i};
  wire signed [V_W-1:0] vec_p_wide_q = {{(V_W - PW) {vec_p_q[PW-1]}}, vec_p_q};
  reg [2*V_W-1:0] vec_data_reg;

  always @(posedge clk) begin
    vec_data_reg <= product ? {vec_p_wide_q, vec_p_wide_i} : {x_q_reg[vec_addr], x_i_reg[vec_addr]};
  end

  assign vec_data = vec_data_reg;

  // Reads for the operand stage
  wire [INDEX_W-1:0] index_read = index_reg[S_READ];
  wire [2:0] pass_read = pass_reg[S_READ];
  wire r_ram_rd = valid_reg[S_READ] && (pass_read == P_UPDATE || pass_read == P_RHO);
  wire [2*RW-1:0] r_ram_data;
  wire r_ram_wr;
  wire [2*RW-1:0] r_ram_wr_data;

  assign acc_rd_en = valid_reg[S_READ] && (pass_read == P_LEN || pass_read == P_SIGMA
                                            || pass_read == P_UPDATE);
  assign acc_rd_addr = RESULT_BASE + {{(9 - INDEX_W) {1'b0}}, index_read};
  assign x0_index = index;

  sbd_ram_1r1w #(
      .DEPTH (N),
      .WIDTH (2 * RW),
      .ADDR_W(INDEX_W)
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
  wire [INDEX_W-1:0] index_op = index_reg[S_OPERAND];
  wire [2:0] pass_op = pass_reg[S_OPERAND];
  wire signed [V_W-1:0] x0_i = x0_fixed[V_W-1:0];
  wire signed [V_W-1:0] x0_q = x0_fixed[2*V_W-1:V_W];

  assign q_shift = q_len_reg > W_P ? -$signed({5'd0, q_len_reg - W_P}) : SE_ZERO;
  assign r0_shift = $signed({5'd0, W_TOP}) - $signed({5'd0, q_len_reg});
  assign r_up = $signed({5'd0, W_TOP}) - $signed({5'd0, r_len_reg});
  assign r_down = r_len_reg > W_P ? -$signed({5'd0, r_len_reg - W_P}) : SE_ZERO;
  assign x_down = x_len_reg > W_P ? -$signed({5'd0, x_len_reg - W_P}) : SE_ZERO;
  wire signed [ EXP_W:0] z_sol = file_sol_exp[index_op];
  wire signed [SE_W-1:0] z_min_wide = {{(SE_W - EXP_W - 1) {z_min_reg[EXP_W]}}, z_min_reg};
  wire signed [SE_W-1:0] z_sol_wide = {{(SE_W - EXP_W - 1) {z_sol[EXP_W]}}, z_sol};
  assign z_shift = z_min_wide - z_sol_wide - S_SPLIT;

  // Loading term lambda_r 2^(2h) V of the vector V the correlator used, x0
  // for the residual and p for the product, negated for the residual. The
  // scaling unit adds it to the correlator result, which it first gives 15
  // more fraction bits, so the sum is exact for every shift h.
  wire [INDEX_W-1:0] index_pick = index_reg[S_READ-1];
  wire signed [PW-1:0] pick_p_i = p_i_reg[index_pick];
  wire signed [PW-1:0] pick_p_q = p_q_reg[index_pick];

  reg signed [V_W-1:0] pick_i_reg;
  reg signed [V_W-1:0] pick_q_reg;
  reg [SHIFT_W:0] pick_up_reg;
  reg pick_negate_reg;
  reg signed [LOADED_W-1:0] term_i_reg;
  reg signed [LOADED_W-1:0] term_q_reg;

  wire signed [TERM_W-1:0] product_i = $signed({1'b0, loading}) * pick_i_reg;
  wire signed [TERM_W-1:0] product_q = $signed({1'b0, loading}) * pick_q_reg;
  wire signed [LOADED_W-1:0] up_i = {{(LOADED_W - TERM_W) {product_i[TERM_W-1]}}, product_i} <<<
      pick_up_reg;
  wire signed [LOADED_W-1:0] up_q = {{(LOADED_W - TERM_W) {product_q[TERM_W-1]}}, product_q} <<<
      pick_up_reg;

  always @(posedge clk) begin
    pick_i_reg      <= init ? x_i_reg[index_pick] : {{(V_W - PW) {pick_p_i[PW-1]}}, pick_p_i};
    pick_q_reg      <= init ? x_q_reg[index_pick] : {{(V_W - PW) {pick_p_q[PW-1]}}, pick_p_q};
    pick_up_reg     <= {row_shift[index_pick*SHIFT_W+:SHIFT_W], 1'b0};
    pick_negate_reg <= init;
    term_i_reg      <= pick_negate_reg ? -up_i : up_i;
    term_q_reg      <= pick_negate_reg ? -up_q : up_q;
  end

  assign term_i = term_i_reg;
  assign term_q = term_q_reg;

  // Length of x0
  wire [LEN_W-1:0] x0_len;

  sbd_solver_len #(
      .IN_W (V_W),
      .LEN_W(LEN_W)
  ) u_x0_len (
      .clk    (clk),
      .in_i   (x0_i),
      .in_q   (x0_q),
      .out_len(x0_len)
  );

  // Operands of the scaling units and the products
  assign diff     = pass_op == P_DIFF;
  assign r_old_i  = r_ram_data[RW-1:0];
  assign r_old_q  = r_ram_data[2*RW-1:RW];
  assign x_op_i   = x_i_reg[index_op];
  assign x_op_q   = x_q_reg[index_op];
  assign z_op_i   = file_zero[index_op] ? {VEC_W{1'b0}} : file_i[index_op];
  assign z_op_q   = file_zero[index_op] ? {VEC_W{1'b0}} : file_q[index_op];
  assign mul_pass = pass_reg[S_MUL];
  assign p_mul_i  = p_i_reg[index_reg[S_MUL]];
  assign p_mul_q  = p_q_reg[index_reg[S_MUL]];
  assign x_old_i  = x_i_reg[index_reg[S_SUM]];
  assign x_old_q  = x_q_reg[index_reg[S_SUM]];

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
    inc_r_shift_reg  <= alpha_e + p_exp_reg - S_LOADED - q_shift - (r_exp_reg - r_up);
    dir_exp_reg      <= dir_top - MANT_NEXT;
    term_z_shift_reg <= z_exp_reg - dir_exp_reg + S_GUARD;
    term_p_shift_reg <= beta_e + p_exp_reg - dir_exp_reg + S_GUARD;
  end

  assign inc_x_shift   = inc_x_shift_reg;
  assign inc_r_shift   = inc_r_shift_reg;
  assign term_z_shift  = term_z_shift_reg;
  assign term_p_shift  = term_p_shift_reg;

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

  wire [INDEX_W-1:0] index_norm = index_reg[S_NORM];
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
  wire pass_begin = issuing && index == {INDEX_W{1'b0}};

  always @(posedge clk) begin
    if (corr_begin) begin
      q_len_reg <= 7'd1;
    end else if (stage_is(S_OPERAND + 2, P_LEN) && q_len > q_len_reg) begin
      q_len_reg <= q_len;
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
      dot_reg <= dot_reg + dot_term;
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
      r_exp_reg <= -r0_shift - frac_exp - S_LOADED;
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

  assign sigma_base = p_exp_reg + p_exp_reg - S_LOADED - q_shift + S_DROP;
  assign rho_base   = r_exp_reg - r_down + z_exp_reg + S_DROP;
  assign dot        = dot_reg;

endmodule
