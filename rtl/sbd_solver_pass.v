// Vector passes of the refinement. A pass walks the 24 entries through a
// five-stage pipeline (operands, products, alignment, write-back, and the
// per-entry normalisation into the vector file) and accumulates one real
// inner product. The vectors x, p and r and their exponents live here, and
// the sequencer picks the pass and supplies the scalars alpha and beta.
module sbd_solver_pass #(
    parameter N       = 24,
    parameter VEC_W   = 28,
    parameter EXP_W   = 9,
    parameter SHIFT_W = 5,
    parameter V_W     = 35,
    parameter FIELD_W = 96,
    parameter PW      = 24,
    parameter SE_W    = 12,
    parameter DOT_W   = 50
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
    output wire [     SE_W-1:0] sigma_base,
    output wire [     SE_W-1:0] rho_base,
    // Sources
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
  localparam integer MW = 25;
  localparam integer PROD_W = 2 * MW;
  localparam integer DOT_DROP = 4;
  localparam integer LEN_W = 7;
  localparam integer INC_X_W = V_W + 2;
  localparam integer INC_R_W = RW + 1;
  localparam integer GUARD = 2;

  // Widths and exponent constants in the types they are used with
  localparam [LEN_W-1:0] W_P = PW[LEN_W-1:0];
  localparam [LEN_W-1:0] W_M = MW[LEN_W-1:0];
  localparam [LEN_W-1:0] W_V = V_W[LEN_W-1:0];
  localparam [LEN_W-1:0] W_R = RW[LEN_W-1:0];
  localparam [LEN_W-1:0] W_IX = INC_X_W[LEN_W-1:0];
  localparam [LEN_W-1:0] W_IR = INC_R_W[LEN_W-1:0];
  localparam [LEN_W-1:0] W_VEC = VEC_W[LEN_W-1:0];
  localparam [LEN_W-1:0] W_T = 7'd28;
  localparam [LEN_W-1:0] W_TOP = 7'd46;
  localparam signed [SE_W-1:0] MANT_TOP = 12'sd23;
  localparam signed [SE_W-1:0] MANT_NEXT = 12'sd22;
  localparam signed [SE_W-1:0] S_GUARD = 12'sd2;
  localparam signed [SE_W-1:0] S_DROP = 12'sd4;
  localparam signed [SE_W-1:0] S_SPLIT = 12'sd4;
  localparam signed [SE_W-1:0] S_DIR_P = 12'sd47;

  localparam [EXP_W-1:0] EXP_ZERO = {1'b0, {(EXP_W - 1) {1'b1}}};
  localparam signed [SE_W-1:0] SE_ZERO = 0;

  // Passes
  localparam [2:0] P_COPY = 3'd0;
  localparam [2:0] P_LEN = 3'd1;
  localparam [2:0] P_SIGMA = 3'd2;
  localparam [2:0] P_UPDATE = 3'd3;
  localparam [2:0] P_RHO = 3'd4;
  localparam [2:0] P_DIR = 3'd5;
  localparam [2:0] P_OUT = 3'd6;
  localparam [2:0] P_DIFF = 3'd7;

  // Bits needed for a signed value
  function automatic [LEN_W-1:0] signed_len;
    input [FIELD_W-1:0] value;
    integer bit_index;
    begin
      signed_len = 1;
      for (bit_index = 0; bit_index < FIELD_W - 1; bit_index = bit_index + 1) begin
        if (value[bit_index] != value[FIELD_W-1]) begin
          signed_len = bit_index[LEN_W-1:0] + 7'd2;
        end
      end
    end
  endfunction


  // value * 2^amount, arithmetic on the right, saturating on the left
  function automatic [FIELD_W-1:0] scale_by;
    input signed [FIELD_W-1:0] value;
    input signed [SE_W-1:0] amount;
    input [LEN_W-1:0] width;
    reg signed [FIELD_W-1:0] limit;
    begin
      limit = ({{(FIELD_W - 1) {1'b0}}, 1'b1} <<< (width - 1'b1)) - 1;
      if (amount >= 0) begin
        if (amount >= $signed({{(SE_W - LEN_W) {1'b0}}, width})) begin
          scale_by = value == 0 ? {FIELD_W{1'b0}} : value < 0 ? ~limit : limit;
        end else if ((value <<< amount) >>> amount != value) begin
          scale_by = value < 0 ? ~limit : limit;
        end else begin
          scale_by = value <<< amount;
        end
      end else if (amount <= -$signed(FIELD_W[SE_W-1:0])) begin
        scale_by = value < 0 ? {FIELD_W{1'b1}} : {FIELD_W{1'b0}};
      end else begin
        scale_by = value >>> (-amount);
      end
      if ($signed(scale_by) > limit) begin
        scale_by = limit;
      end else if ($signed(scale_by) < ~limit) begin
        scale_by = ~limit;
      end
    end
  endfunction

  // Sign extension to the working width
  function automatic signed [FIELD_W-1:0] ext24;
    input [23:0] value;
    begin
      ext24 = {{(FIELD_W - 24) {value[23]}}, value};
    end
  endfunction

  function automatic signed [FIELD_W-1:0] ext28;
    input [27:0] value;
    begin
      ext28 = {{(FIELD_W - 28) {value[27]}}, value};
    end
  endfunction

  function automatic signed [FIELD_W-1:0] ext29;
    input [28:0] value;
    begin
      ext29 = {{(FIELD_W - 29) {value[28]}}, value};
    end
  endfunction

  function automatic signed [FIELD_W-1:0] ext35;
    input [34:0] value;
    begin
      ext35 = {{(FIELD_W - 35) {value[34]}}, value};
    end
  endfunction

  function automatic signed [FIELD_W-1:0] ext38;
    input [37:0] value;
    begin
      ext38 = {{(FIELD_W - 38) {value[37]}}, value};
    end
  endfunction

  function automatic signed [FIELD_W-1:0] ext48;
    input [47:0] value;
    begin
      ext48 = {{(FIELD_W - 48) {value[47]}}, value};
    end
  endfunction

  function automatic signed [FIELD_W-1:0] ext50;
    input [49:0] value;
    begin
      ext50 = {{(FIELD_W - 50) {value[49]}}, value};
    end
  endfunction

  // Vectors
  reg signed [V_W-1:0] x_i_reg[0:N-1];
  reg signed [V_W-1:0] x_q_reg[0:N-1];
  reg signed [PW-1:0] p_i_reg[0:N-1];
  reg signed [PW-1:0] p_q_reg[0:N-1];

  // Scales, value = integer * 2^exponent
  reg signed [SE_W-1:0] p_exp_reg;
  reg signed [SE_W-1:0] r_exp_reg;
  reg signed [SE_W-1:0] z_exp_reg;
  reg [LEN_W-1:0] q_len_reg;
  reg [LEN_W-1:0] r_len_reg;
  reg [LEN_W-1:0] r_len_next_reg;
  reg [LEN_W-1:0] x_len_reg;
  reg signed [EXP_W:0] z_min_reg;
  reg signed [DOT_W-1:0] dot_reg;

  // Solution exponents of the vector file
  wire signed [VEC_W-1:0] file_i[0:N-1];
  wire signed [VEC_W-1:0] file_q[0:N-1];
  wire signed [EXP_W:0] file_sol_exp[0:N-1];
  wire file_zero[0:N-1];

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

  reg signed [EXP_W:0] file_min;
  integer scan;
  always @(*) begin
    file_min = {1'b0, EXP_ZERO};
    for (scan = 0; scan < N; scan = scan + 1) begin
      if (!file_zero[scan] && file_sol_exp[scan] < file_min) begin
        file_min = file_sol_exp[scan];
      end
    end
  end

  // Correlator vector: x for the residual, p for the product
  wire signed [PW-1:0] vec_p_i = p_i_reg[vec_addr];
  wire signed [PW-1:0] vec_p_q = p_q_reg[vec_addr];

  assign vec_data = product ? {
    {(V_W - PW) {vec_p_q[PW-1]}}, vec_p_q, {(V_W - PW) {vec_p_i[PW-1]}}, vec_p_i
  } : {x_q_reg[vec_addr], x_i_reg[vec_addr]};


  // Pass issue and its pipeline
  reg [3:0] valid_reg;
  reg [4:0] index_reg[1:4];
  wire r_ram_rd = issuing && (pass == P_UPDATE || pass == P_RHO);
  wire [2*RW-1:0] r_ram_data;
  reg r_ram_wr;
  reg [4:0] r_ram_wr_addr;
  reg [2*RW-1:0] r_ram_wr_data;

  sbd_ram_1r1w #(
      .DEPTH (N),
      .WIDTH (2 * RW),
      .ADDR_W(5)
  ) u_residual (
      .clk    (clk),
      .wr_en  (r_ram_wr),
      .wr_addr(r_ram_wr_addr),
      .wr_data(r_ram_wr_data),
      .rd_en  (r_ram_rd),
      .rd_addr(index),
      .rd_data(r_ram_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 4'd0;
    end else begin
      valid_reg <= {valid_reg[2:0], issuing};
    end
  end

  integer stage;
  always @(posedge clk) begin
    index_reg[1] <= index;
    for (stage = 2; stage <= 4; stage = stage + 1) begin
      index_reg[stage] <= index_reg[stage-1];
    end
  end

  // Stage 1: operands
  wire signed [FIELD_W-1:0] rd_i = acc_rd_data[FIELD_W-1:0];
  wire signed [FIELD_W-1:0] rd_q = acc_rd_data[2*FIELD_W-1:FIELD_W];
  wire [4:0] index1 = index_reg[1];
  wire signed [RW-1:0] r_old_i = r_ram_data[RW-1:0];
  wire signed [RW-1:0] r_old_q = r_ram_data[2*RW-1:RW];
  wire signed [SE_W-1:0] q_shift = q_len_reg > W_P ? -$signed({5'd0, q_len_reg - W_P}) : SE_ZERO;
  wire signed [SE_W-1:0] r0_shift = $signed({5'd0, W_TOP}) - $signed({5'd0, q_len_reg});
  wire signed [SE_W-1:0] r_up = $signed({5'd0, W_TOP}) - $signed({5'd0, r_len_reg});
  wire signed [SE_W-1:0] r_down = r_len_reg > W_P ? -$signed({5'd0, r_len_reg - W_P}) : SE_ZERO;
  wire signed [SE_W-1:0] x_down = x_len_reg > W_P ? -$signed({5'd0, x_len_reg - W_P}) : SE_ZERO;
  wire signed [SE_W-1:0] z_shift = $signed(
      {{(SE_W - EXP_W - 1) {z_min_reg[EXP_W]}}, z_min_reg}
  ) - $signed(
      {{(SE_W - EXP_W - 1) {file_sol_exp[index1][EXP_W]}}, file_sol_exp[index1]}
  ) - S_SPLIT;
  wire signed [V_W-1:0] x_i1 = x_i_reg[index1];
  wire signed [V_W-1:0] x_q1 = x_q_reg[index1];
  wire signed [V_W-1:0] x0_i1 = x0_fixed[V_W-1:0];
  wire signed [V_W-1:0] x0_q1 = x0_fixed[2*V_W-1:V_W];
  wire signed [FIELD_W-1:0] diff_i1 = ext35(x0_i1) - ext35(x_i1);
  wire signed [FIELD_W-1:0] diff_q1 = ext35(x0_q1) - ext35(x_q1);

  wire [FIELD_W-1:0] q_i1 = scale_by(rd_i, q_shift, W_P);
  wire [FIELD_W-1:0] q_q1 = scale_by(rd_q, q_shift, W_P);
  wire [FIELD_W-1:0] z_i1 = file_zero[index1] ? {FIELD_W{1'b0}} : scale_by(
      ext28(file_i[index1]), z_shift, W_P
  );
  wire [FIELD_W-1:0] z_q1 = file_zero[index1] ? {FIELD_W{1'b0}} : scale_by(
      ext28(file_q[index1]), z_shift, W_P
  );

  wire [FIELD_W-1:0] src_i1 = init ? scale_by(
      rd_i, r0_shift, W_R
  ) : scale_by(
      ext48(r_old_i), r_up, W_R
  );
  wire [FIELD_W-1:0] src_q1 = init ? scale_by(
      rd_q, r0_shift, W_R
  ) : scale_by(
      ext48(r_old_q), r_up, W_R
  );
  wire [FIELD_W-1:0] r_low_i1 = scale_by(ext48(r_old_i), r_down, W_M);
  wire [FIELD_W-1:0] r_low_q1 = scale_by(ext48(r_old_q), r_down, W_M);
  wire [FIELD_W-1:0] x_low_i1 = scale_by(ext35(x_i1), x_down, W_P);
  wire [FIELD_W-1:0] x_low_q1 = scale_by(ext35(x_q1), x_down, W_P);
  wire [FIELD_W-1:0] d_low_i1 = scale_by(diff_i1, x_down, W_P);
  wire [FIELD_W-1:0] d_low_q1 = scale_by(diff_q1, x_down, W_P);

  reg signed [MW-1:0] mul_a_reg[0:3];
  reg signed [MW-1:0] mul_b_reg[0:3];
  reg [2:0] pass1_reg;
  reg signed [RW-1:0] src_i_reg;
  reg signed [RW-1:0] src_q_reg;
  reg signed [PW-1:0] z_i_reg[1:2];
  reg signed [PW-1:0] z_q_reg[1:2];
  reg signed [V_W-1:0] x_i_reg1;
  reg signed [V_W-1:0] x_q_reg1;

  wire [MW-1:0] alpha_op = {1'b0, alpha_m};
  wire [MW-1:0] beta_op = beta_zero ? {MW{1'b0}} : {1'b0, beta_m};

  always @(posedge clk) begin
    pass1_reg <= pass;
    z_i_reg[1] <= z_i1[PW-1:0];
    z_q_reg[1] <= z_q1[PW-1:0];
    x_i_reg1 <= x_i1;
    x_q_reg1 <= x_q1;
    src_i_reg <= src_i1[RW-1:0];
    src_q_reg <= src_q1[RW-1:0];
    mul_a_reg[2] <= alpha_op;
    mul_a_reg[3] <= alpha_op;
    mul_b_reg[2] <= {q_i1[PW-1], q_i1[PW-1:0]};
    mul_b_reg[3] <= {q_q1[PW-1], q_q1[PW-1:0]};
    case (pass)
      P_SIGMA: begin
        mul_a_reg[0] <= {p_i_reg[index1][PW-1], p_i_reg[index1]};
        mul_a_reg[1] <= {p_q_reg[index1][PW-1], p_q_reg[index1]};
        mul_b_reg[0] <= {q_i1[PW-1], q_i1[PW-1:0]};
        mul_b_reg[1] <= {q_q1[PW-1], q_q1[PW-1:0]};
      end
      P_RHO: begin
        mul_a_reg[0] <= r_low_i1[MW-1:0];
        mul_a_reg[1] <= r_low_q1[MW-1:0];
        mul_b_reg[0] <= {z_i1[PW-1], z_i1[PW-1:0]};
        mul_b_reg[1] <= {z_q1[PW-1], z_q1[PW-1:0]};
      end
      P_OUT: begin
        mul_a_reg[0] <= x_low_i1[MW-1:0];
        mul_a_reg[1] <= x_low_q1[MW-1:0];
        mul_b_reg[0] <= x_low_i1[MW-1:0];
        mul_b_reg[1] <= x_low_q1[MW-1:0];
      end
      P_DIFF: begin
        mul_a_reg[0] <= d_low_i1[MW-1:0];
        mul_a_reg[1] <= d_low_q1[MW-1:0];
        mul_b_reg[0] <= d_low_i1[MW-1:0];
        mul_b_reg[1] <= d_low_q1[MW-1:0];
      end
      P_DIR: begin
        mul_a_reg[0] <= beta_op;
        mul_a_reg[1] <= beta_op;
        mul_b_reg[0] <= {p_i_reg[index1][PW-1], p_i_reg[index1]};
        mul_b_reg[1] <= {p_q_reg[index1][PW-1], p_q_reg[index1]};
      end
      default: begin
        mul_a_reg[0] <= alpha_op;
        mul_a_reg[1] <= alpha_op;
        mul_b_reg[0] <= {p_i_reg[index1][PW-1], p_i_reg[index1]};
        mul_b_reg[1] <= {p_q_reg[index1][PW-1], p_q_reg[index1]};
      end
    endcase
  end

  // Stage 2: products
  reg signed [PROD_W-1:0] prod_reg[0:3];
  reg [2:0] pass2_reg;
  reg signed [RW-1:0] src_i_reg2;
  reg signed [RW-1:0] src_q_reg2;
  reg signed [V_W-1:0] x_i_reg2;
  reg signed [V_W-1:0] x_q_reg2;

  integer lane;
  always @(posedge clk) begin
    for (lane = 0; lane < 4; lane = lane + 1) begin
      prod_reg[lane] <= mul_a_reg[lane] * mul_b_reg[lane];
    end
    pass2_reg  <= pass1_reg;
    src_i_reg2 <= src_i_reg;
    src_q_reg2 <= src_q_reg;
    x_i_reg2   <= x_i_reg1;
    x_q_reg2   <= x_q_reg1;
    z_i_reg[2] <= z_i_reg[1];
    z_q_reg[2] <= z_q_reg[1];
  end

  // Stage 3: alignment
  wire signed [SE_W-1:0] inc_x_shift = alpha_e + p_exp_reg + $signed({6'd0, frac});
  wire signed [SE_W-1:0] inc_r_shift = alpha_e + p_exp_reg - q_shift - (r_exp_reg - r_up);
  wire signed [SE_W-1:0] dir_top_z = z_exp_reg + MANT_TOP;
  wire signed [SE_W-1:0] dir_top_p = beta_e + p_exp_reg + S_DIR_P;
  wire signed [SE_W-1:0] dir_top = beta_zero || dir_top_z > dir_top_p ? dir_top_z : dir_top_p;
  wire signed [SE_W-1:0] dir_exp = dir_top - MANT_NEXT;

  reg signed [DOT_W-1:0] dot_term_reg;
  reg signed [INC_X_W-1:0] inc_x_i_reg;
  reg signed [INC_X_W-1:0] inc_x_q_reg;
  reg signed [INC_R_W-1:0] inc_r_i_reg;
  reg signed [INC_R_W-1:0] inc_r_q_reg;
  reg signed [PW+GUARD+1:0] term_z_i_reg;
  reg signed [PW+GUARD+1:0] term_z_q_reg;
  reg signed [PW+GUARD+1:0] term_p_i_reg;
  reg signed [PW+GUARD+1:0] term_p_q_reg;
  reg [2:0] pass3_reg;
  reg signed [RW-1:0] src_i_reg3;
  reg signed [RW-1:0] src_q_reg3;
  reg signed [V_W-1:0] x_i_reg3;
  reg signed [V_W-1:0] x_q_reg3;

  wire signed [SE_W-1:0] term_z_shift = z_exp_reg - dir_exp + S_GUARD;
  wire signed [SE_W-1:0] term_p_shift = beta_e + p_exp_reg - dir_exp + S_GUARD;
  wire [FIELD_W-1:0] inc_x_i3 = scale_by(ext50(prod_reg[0]), inc_x_shift, W_IX);
  wire [FIELD_W-1:0] inc_x_q3 = scale_by(ext50(prod_reg[1]), inc_x_shift, W_IX);
  wire [FIELD_W-1:0] inc_r_i3 = scale_by(ext50(prod_reg[2]), inc_r_shift, W_IR);
  wire [FIELD_W-1:0] inc_r_q3 = scale_by(ext50(prod_reg[3]), inc_r_shift, W_IR);
  wire [FIELD_W-1:0] term_z_i3 = scale_by(ext24(z_i_reg[2]), term_z_shift, W_T);
  wire [FIELD_W-1:0] term_z_q3 = scale_by(ext24(z_q_reg[2]), term_z_shift, W_T);
  wire [FIELD_W-1:0] term_p_i3 = scale_by(ext50(prod_reg[0]), term_p_shift, W_T);
  wire [FIELD_W-1:0] term_p_q3 = scale_by(ext50(prod_reg[1]), term_p_shift, W_T);

  always @(posedge clk) begin
    dot_term_reg <= (prod_reg[0] >>> DOT_DROP) + (prod_reg[1] >>> DOT_DROP);
    inc_x_i_reg  <= inc_x_i3[INC_X_W-1:0];
    inc_x_q_reg  <= inc_x_q3[INC_X_W-1:0];
    inc_r_i_reg  <= inc_r_i3[INC_R_W-1:0];
    inc_r_q_reg  <= inc_r_q3[INC_R_W-1:0];
    term_z_i_reg <= term_z_i3[PW+GUARD+1:0];
    term_z_q_reg <= term_z_q3[PW+GUARD+1:0];
    term_p_i_reg <= term_p_i3[PW+GUARD+1:0];
    term_p_q_reg <= term_p_q3[PW+GUARD+1:0];
    pass3_reg    <= pass2_reg;
    src_i_reg3   <= src_i_reg2;
    src_q_reg3   <= src_q_reg2;
    x_i_reg3     <= x_i_reg2;
    x_q_reg3     <= x_q_reg2;
  end

  // Stage 4: accumulate and write back
  wire [4:0] index4 = index_reg[4];
  wire signed [INC_X_W:0] x_sum_i = $signed(
      {{(INC_X_W + 1 - V_W) {x_i_reg3[V_W-1]}}, x_i_reg3}
  ) + $signed(
      {inc_x_i_reg[INC_X_W-1], inc_x_i_reg}
  );
  wire signed [INC_X_W:0] x_sum_q = $signed(
      {{(INC_X_W + 1 - V_W) {x_q_reg3[V_W-1]}}, x_q_reg3}
  ) + $signed(
      {inc_x_q_reg[INC_X_W-1], inc_x_q_reg}
  );
  wire signed [INC_R_W:0] r_sum_i = $signed(
      {{(INC_R_W + 1 - RW) {src_i_reg3[RW-1]}}, src_i_reg3}
  ) - $signed(
      {inc_r_i_reg[INC_R_W-1], inc_r_i_reg}
  );
  wire signed [INC_R_W:0] r_sum_q = $signed(
      {{(INC_R_W + 1 - RW) {src_q_reg3[RW-1]}}, src_q_reg3}
  ) - $signed(
      {inc_r_q_reg[INC_R_W-1], inc_r_q_reg}
  );
  wire signed [PW+GUARD+2:0] dir_sum_i = term_z_i_reg + term_p_i_reg + (1 <<< (GUARD - 1));
  wire signed [PW+GUARD+2:0] dir_sum_q = term_z_q_reg + term_p_q_reg + (1 <<< (GUARD - 1));
  wire [FIELD_W-1:0] x_new_i = scale_by(ext38(x_sum_i), SE_ZERO, W_V);
  wire [FIELD_W-1:0] x_new_q = scale_by(ext38(x_sum_q), SE_ZERO, W_V);
  wire [FIELD_W-1:0] r_new_i = scale_by(ext50(r_sum_i), SE_ZERO, W_R);
  wire [FIELD_W-1:0] r_new_q = scale_by(ext50(r_sum_q), SE_ZERO, W_R);
  wire [FIELD_W-1:0] p_new_i = scale_by(ext29(dir_sum_i), -S_GUARD, W_P);
  wire [FIELD_W-1:0] p_new_q = scale_by(ext29(dir_sum_q), -S_GUARD, W_P);
  wire [LEN_W-1:0] x_new_len = signed_len(
      x_new_i
  ) > signed_len(
      x_new_q
  ) ? signed_len(
      x_new_i
  ) : signed_len(
      x_new_q
  );
  wire [LEN_W-1:0] r_new_len = signed_len(
      r_new_i
  ) > signed_len(
      r_new_q
  ) ? signed_len(
      r_new_i
  ) : signed_len(
      r_new_q
  );
  wire valid4 = valid_reg[3];

  reg norm_valid_reg;
  reg norm_dc_reg;
  reg [4:0] norm_index_reg;
  reg signed [RW-1:0] norm_i_reg;
  reg signed [RW-1:0] norm_q_reg;

  always @(posedge clk) begin
    r_ram_wr_addr <= index4;
    r_ram_wr_data <= {r_new_q[RW-1:0], r_new_i[RW-1:0]};
    norm_index_reg <= index4;
    norm_dc_reg <= pass3_reg == P_OUT;
    if (pass3_reg == P_OUT) begin
      norm_i_reg <= {{(RW - V_W) {x_i_reg3[V_W-1]}}, x_i_reg3};
      norm_q_reg <= {{(RW - V_W) {x_q_reg3[V_W-1]}}, x_q_reg3};
    end else begin
      norm_i_reg <= r_new_i[RW-1:0];
      norm_q_reg <= r_new_q[RW-1:0];
    end
    if (valid4 && pass3_reg == P_UPDATE) begin
      x_i_reg[index4] <= x_new_i[V_W-1:0];
      x_q_reg[index4] <= x_new_q[V_W-1:0];
    end else if (valid_reg[0] && pass1_reg == P_COPY) begin
      x_i_reg[index1] <= x0_i1;
      x_q_reg[index1] <= x0_q1;
    end
    if (valid4 && pass3_reg == P_DIR) begin
      p_i_reg[index4] <= p_new_i[PW-1:0];
      p_q_reg[index4] <= p_new_q[PW-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      r_ram_wr       <= 1'b0;
      norm_valid_reg <= 1'b0;
    end else begin
      r_ram_wr       <= valid4 && pass3_reg == P_UPDATE;
      norm_valid_reg <= valid4 && (pass3_reg == P_UPDATE || pass3_reg == P_OUT);
    end
  end

  // Stage 5: per-entry normalisation into the vector file, S r or dc
  wire [LEN_W-1:0] norm_len = signed_len(
      ext48(norm_i_reg)
  ) > signed_len(
      ext48(norm_q_reg)
  ) ? signed_len(
      ext48(norm_i_reg)
  ) : signed_len(
      ext48(norm_q_reg)
  );
  wire signed [SE_W-1:0] norm_shift = $signed({5'd0, VEC_W[LEN_W-1:0]}) - $signed({5'd0, norm_len});
  wire [FIELD_W-1:0] norm_mant_i = scale_by(ext48(norm_i_reg), norm_shift, W_VEC);
  wire [FIELD_W-1:0] norm_mant_q = scale_by(ext48(norm_q_reg), norm_shift, W_VEC);
  wire signed [SE_W-1:0] norm_h = {
    {(SE_W - SHIFT_W) {1'b0}}, row_shift[norm_index_reg*SHIFT_W+:SHIFT_W]
  };
  wire signed [SE_W-1:0] norm_exp = norm_dc_reg ? $signed(
      {6'd0, frac}
  ) + norm_shift - norm_h : norm_h + norm_shift - r_exp_reg;
  wire norm_zero = norm_i_reg == {RW{1'b0}} && norm_q_reg == {RW{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      vec_wr_en <= 1'b0;
    end else begin
      vec_wr_en <= norm_valid_reg;
    end
  end

  always @(posedge clk) begin
    vec_wr_index <= norm_index_reg;
    vec_wr_mant <= norm_zero ? {2 * VEC_W{1'b0}} : {norm_mant_q[VEC_W-1:0], norm_mant_i[VEC_W-1:0]};
    vec_wr_exp <= norm_zero ? EXP_ZERO : norm_exp[EXP_W-1:0];
  end

  // Lengths and the dot product
  wire [LEN_W-1:0] rd_len_i = signed_len(rd_i);
  wire [LEN_W-1:0] rd_len_q = signed_len(rd_q);
  wire [LEN_W-1:0] rd_len = rd_len_i > rd_len_q ? rd_len_i : rd_len_q;
  wire [LEN_W-1:0] x0_len_i = signed_len(ext35(x0_i1));
  wire [LEN_W-1:0] x0_len_q = signed_len(ext35(x0_q1));
  wire [LEN_W-1:0] x0_len = x0_len_i > x0_len_q ? x0_len_i : x0_len_q;
  wire pass_begin = issuing && index == 5'd0;

  always @(posedge clk) begin
    if (corr_begin) begin
      q_len_reg <= 7'd1;
    end else if (valid_reg[0] && pass1_reg == P_LEN && rd_len > q_len_reg) begin
      q_len_reg <= rd_len;
    end
    if (pass_begin && (pass == P_UPDATE || pass == P_COPY)) begin
      r_len_next_reg <= 7'd1;
      x_len_reg      <= 7'd1;
    end else if (valid4 && pass3_reg == P_UPDATE) begin
      if (r_new_len > r_len_next_reg) begin
        r_len_next_reg <= r_new_len;
      end
      if (x_new_len > x_len_reg) begin
        x_len_reg <= x_new_len;
      end
    end else if (valid_reg[0] && pass1_reg == P_COPY && x0_len > x_len_reg) begin
      x_len_reg <= x0_len;
    end
    if (pass_begin) begin
      dot_reg <= {DOT_W{1'b0}};
    end else if (valid4) begin
      dot_reg <= dot_reg + dot_term_reg;
    end
  end

  // Exponent updates between passes
  wire signed [SE_W-1:0] frac_exp = {6'd0, frac};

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
      z_exp_reg <= S_SPLIT - {{(SE_W - EXP_W - 1) {file_min[EXP_W]}}, file_min};
    end
    if (p_commit) begin
      p_exp_reg <= dir_exp;
    end
  end

  assign sigma_base = p_exp_reg + p_exp_reg - q_shift + S_DROP;
  assign rho_base   = r_exp_reg - r_down + z_exp_reg + S_DROP;
  assign dot        = dot_reg;
  assign x0_index   = index_reg[1];

  wire unused_high = ^{
    src_i1[FIELD_W-1:RW],
    src_q1[FIELD_W-1:RW],
    r_low_i1[FIELD_W-1:MW],
    r_low_q1[FIELD_W-1:MW],
    x_low_i1[FIELD_W-1:MW],
    x_low_q1[FIELD_W-1:MW],
    d_low_i1[FIELD_W-1:MW],
    d_low_q1[FIELD_W-1:MW],
    inc_x_i3[FIELD_W-1:INC_X_W],
    inc_x_q3[FIELD_W-1:INC_X_W],
    inc_r_i3[FIELD_W-1:INC_R_W],
    inc_r_q3[FIELD_W-1:INC_R_W],
    term_z_i3[FIELD_W-1:PW+GUARD+2],
    term_z_q3[FIELD_W-1:PW+GUARD+2],
    term_p_i3[FIELD_W-1:PW+GUARD+2],
    term_p_q3[FIELD_W-1:PW+GUARD+2],
    p_new_i[FIELD_W-1:PW],
    p_new_q[FIELD_W-1:PW],
    norm_mant_i[FIELD_W-1:VEC_W],
    norm_mant_q[FIELD_W-1:VEC_W],
    norm_exp[SE_W-1:EXP_W]
  };

endmodule
