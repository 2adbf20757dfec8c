// Block-floating-point solver of the normal equations A dc = b. The load unit
// scales A by powers of two and rounds it to Q2.15 in the matrix RAM, which
// the Cholesky factor U = L^H then overwrites row by row, using one complex
// MAC for every inner product and one pipelined reciprocal square root per
// pivot. Forward and back substitution run through the same MAC on the vector
// file (28-bit mantissas, one exponent per entry), and the damped update
// c - mu dc is formed from the result. With refinement enabled we hand the
// first solution to the correlation engine for one exact residual.
module sbd_solver (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         start,
    input  wire [  7:0] loading,
    input  wire [ 15:0] mu,
    input  wire [  4:0] refine_steps,
    input  wire [ 31:0] refine_thresh,
    input  wire [863:0] coef,
    output reg  [863:0] coef_pending,
    output wire         busy,
    output reg          done,
    output reg          pivot_fail,
    output wire [ 15:0] unrefined_err,
    output wire         acc_rd_en,
    output wire [  8:0] acc_rd_addr,
    input  wire [191:0] acc_rd_data,
    output reg          corr_start,
    output wire [  1:0] corr_op,
    input  wire         corr_done,
    input  wire [  4:0] vec_addr,
    output reg  [ 69:0] vec_data,
    output reg  [  5:0] vec_frac,
    input  wire [  5:0] sol_rd_addr,
    output reg  [ 63:0] sol_rd_data
);

  localparam integer N = 24;
  localparam integer ENTRIES = N * (N + 1) / 2;
  localparam integer OP_W = 18;
  localparam integer ACC_W = 48;
  localparam integer VEC_W = 28;
  localparam integer EXP_W = 9;
  localparam integer SHIFT_W = 5;
  localparam integer ADDR_W = 9;
  localparam integer TBUF_W = 40;
  localparam integer COEF_W = 18;
  localparam integer V_W = 35;
  localparam integer LEN_W = 6;
  localparam integer RSQRT_IN_W = 34;
  localparam integer RSQRT_FRAC = 22;
  localparam integer RECIP_W = 17;
  localparam integer RECIP_DROP = RSQRT_FRAC + 2 - RECIP_W;
  localparam integer RSQRT_EXP_W = 5;
  localparam integer TAG_W = 17;
  localparam integer MU_SPLIT = 14;
  localparam integer DELTA_W = 46;
  localparam integer FRAC_HEADROOM = 7;

  localparam [4:0] LAST = 5'd23;
  localparam integer DELTA_EXP_INT = DELTA_W - 2;
  localparam integer DELTA_EXP_MIN_INT = -COEF_W - 2;
  localparam integer LAST_ADDR_STEP_INT = N - 1;
  localparam integer LAST_BASE_INT = ENTRIES - 1;
  localparam signed [EXP_W:0] VEC_DIST = VEC_W[EXP_W:0];
  localparam signed [EXP_W:0] ACC_DIST = ACC_W[EXP_W:0];
  localparam signed [EXP_W:0] V_DIST = V_W[EXP_W:0];
  localparam signed [EXP_W:0] EXP_NONE = 0;
  localparam signed [EXP_W:0] DELTA_EXP = DELTA_EXP_INT[EXP_W:0];
  localparam signed [EXP_W:0] DELTA_EXP_MIN = DELTA_EXP_MIN_INT[EXP_W:0];
  localparam signed [EXP_W:0] FRAC_HEADROOM_EXP = FRAC_HEADROOM[EXP_W:0];
  localparam [ADDR_W-1:0] LAST_ADDR_STEP = LAST_ADDR_STEP_INT[ADDR_W-1:0];
  localparam [ADDR_W-1:0] LAST_BASE = LAST_BASE_INT[ADDR_W-1:0];
  localparam [LEN_W:0] OP_LEN = OP_W[LEN_W:0];
  localparam [EXP_W-1:0] EXP_ZERO = {1'b0, {(EXP_W - 1) {1'b1}}};
  localparam [1:0] OP_RESIDUAL = 2'd2;
  localparam signed [OP_W-1:0] ONE = 1 << 15;
  localparam signed [VEC_W-1:0] ROUND_HALF = 1;
  localparam signed [VEC_W-1:0] OP_MAX = (1 << (OP_W - 1)) - 1;

  // States
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_LOAD = 4'd1;
  localparam [3:0] ST_CHOL = 4'd2;
  localparam [3:0] ST_PIVOT = 4'd3;
  localparam [3:0] ST_SCALE = 4'd4;
  localparam [3:0] ST_DRAIN = 4'd5;
  localparam [3:0] ST_SUB_START = 4'd6;
  localparam [3:0] ST_SUB_SUM = 4'd7;
  localparam [3:0] ST_SUB_WAIT = 4'd8;
  localparam [3:0] ST_SUB_NORM = 4'd9;
  localparam [3:0] ST_SUB_SCALE = 4'd10;
  localparam [3:0] ST_UPDATE = 4'd11;
  localparam [3:0] ST_RESIDUAL = 4'd12;
  localparam [3:0] ST_CORR_WAIT = 4'd13;
  localparam [3:0] ST_FINISH = 4'd14;

  // Operand sources
  localparam [2:0] A_ZERO = 3'd0;
  localparam [2:0] A_RAM = 3'd1;
  localparam [2:0] A_VEC = 3'd2;
  localparam [2:0] A_TBUF = 3'd3;
  localparam [2:0] A_SUM = 3'd4;
  localparam [2:0] A_MU_HIGH = 3'd5;
  localparam [2:0] A_MU_LOW = 3'd6;
  localparam [2:0] B_ONE = 3'd0;
  localparam [2:0] B_RAM = 3'd1;
  localparam [2:0] B_CACHE = 3'd2;
  localparam [2:0] B_VEC = 3'd3;
  localparam [2:0] B_RECIP = 3'd4;
  localparam [2:0] B_MU = 3'd5;

  // Result kinds
  localparam [2:0] K_PIVOT = 3'd0;
  localparam [2:0] K_OFF = 3'd1;
  localparam [2:0] K_FACTOR = 3'd2;
  localparam [2:0] K_SUM = 3'd3;
  localparam [2:0] K_VEC = 3'd4;
  localparam [2:0] K_MU_HIGH = 3'd5;
  localparam [2:0] K_MU_LOW = 3'd6;

  function automatic [LEN_W-1:0] signed_len;
    input [ACC_W-1:0] value;
    integer bit_index;
    begin
      signed_len = 1;
      for (bit_index = 0; bit_index < ACC_W - 1; bit_index = bit_index + 1) begin
        if (value[bit_index] != value[ACC_W-1]) begin
          signed_len = bit_index[LEN_W-1:0] + 6'd2;
        end
      end
    end
  endfunction

  // Vector entry aligned to block exponent G as an 18-bit operand, W * 2^(G - e - 10)
  function automatic [OP_W-1:0] align_operand;
    input signed [VEC_W-1:0] mant;
    input signed [EXP_W-1:0] exponent;
    input signed [EXP_W-1:0] block;
    reg signed [  EXP_W:0] distance;
    reg signed [VEC_W-1:0] shifted;
    reg signed [VEC_W-1:0] rounded;
    begin
      distance = exponent - block + 10;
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
    input signed [EXP_W-1:0] block;
    reg signed [  EXP_W:0] distance;
    reg signed [ACC_W-1:0] wide;
    begin
      distance = exponent - block;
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

  reg [3:0] state_reg;
  reg fail_reg;

  // Load unit
  wire load_done;
  wire load_fail;
  wire load_busy;
  wire load_ram_wr_en;
  wire [ADDR_W-1:0] load_ram_wr_addr;
  wire [2*OP_W-1:0] load_ram_wr_data;
  wire load_vec_wr_en;
  wire [4:0] load_vec_wr_index;
  wire [2*VEC_W-1:0] load_vec_wr_mant;
  wire [EXP_W-1:0] load_vec_wr_exp;
  wire [N*SHIFT_W-1:0] row_shift;
  wire start_solve = start && state_reg == ST_IDLE;

  sbd_solver_load u_load (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start_solve),
      .loading     (loading),
      .busy        (load_busy),
      .done        (load_done),
      .fail        (load_fail),
      .acc_rd_en   (acc_rd_en),
      .acc_rd_addr (acc_rd_addr),
      .acc_rd_data (acc_rd_data),
      .ram_wr_en   (load_ram_wr_en),
      .ram_wr_addr (load_ram_wr_addr),
      .ram_wr_data (load_ram_wr_data),
      .vec_wr_en   (load_vec_wr_en),
      .vec_wr_index(load_vec_wr_index),
      .vec_wr_mant (load_vec_wr_mant),
      .vec_wr_exp  (load_vec_wr_exp),
      .row_shift   (row_shift)
  );

  // Matrix RAM, A then U in place
  reg factor_wr_en_reg;
  reg [ADDR_W-1:0] factor_wr_addr_reg;
  reg [2*OP_W-1:0] factor_wr_data_reg;
  reg ram_rd_en;
  reg [ADDR_W-1:0] ram_rd_addr;
  wire [2*OP_W-1:0] ram_rd_data;
  wire ram_wr_en = load_ram_wr_en || factor_wr_en_reg;

  sbd_ram_1r1w #(
      .DEPTH (ENTRIES),
      .WIDTH (2 * OP_W),
      .ADDR_W(ADDR_W)
  ) u_matrix (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(load_ram_wr_en ? load_ram_wr_addr : factor_wr_addr_reg),
      .wr_data(load_ram_wr_en ? load_ram_wr_data : factor_wr_data_reg),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // Vector file and per-row data
  reg signed [VEC_W-1:0] vec_i_reg[0:N-1];
  reg signed [VEC_W-1:0] vec_q_reg[0:N-1];
  reg signed [EXP_W-1:0] vec_exp_reg[0:N-1];
  reg signed [OP_W-1:0] cache_i_reg[0:N-1];
  reg signed [OP_W-1:0] cache_q_reg[0:N-1];
  reg signed [TBUF_W-1:0] tbuf_i_reg[0:N-1];
  reg signed [TBUF_W-1:0] tbuf_q_reg[0:N-1];
  reg [RECIP_W-1:0] recip_mant_reg[0:N-1];
  reg [RSQRT_EXP_W-1:0] recip_exp_reg[0:N-1];

  // Sequencer counters
  reg [4:0] row_reg;
  reg [4:0] col_reg;
  reg [4:0] k_reg;
  reg head_reg;
  reg backward_reg;
  reg [ADDR_W-1:0] base_reg;
  reg [ADDR_W-1:0] col_addr_reg;
  reg [ADDR_W-1:0] row_addr_reg;
  reg recip_ready_reg;
  reg signed [EXP_W-1:0] block_reg;
  reg signed [EXP_W-1:0] run_min_reg;
  reg [RECIP_W-1:0] recip_reg;
  reg [RSQRT_EXP_W-1:0] recip_shift_reg;
  reg signed [ACC_W-1:0] sum_i_reg;
  reg signed [ACC_W-1:0] sum_q_reg;
  reg signed [OP_W-1:0] norm_i_reg;
  reg signed [OP_W-1:0] norm_q_reg;
  reg signed [LEN_W:0] norm_shift_reg;
  reg norm_zero_reg;
  reg [LEN_W-1:0] sum_len_reg;

  // Issue, one operation a cycle
  reg issue_valid;
  reg [2:0] issue_a_sel;
  reg [2:0] issue_b_sel;
  reg issue_conj;
  reg issue_negate;
  reg issue_first;
  reg issue_last;
  reg issue_cache_wr;
  reg [4:0] issue_index;
  reg [TAG_W-1:0] issue_tag;

  wire mac_busy;
  wire pipe_busy;
  wire mac_out_valid;
  wire signed [ACC_W-1:0] mac_out_i;
  wire signed [ACC_W-1:0] mac_out_q;
  wire [TAG_W-1:0] mac_out_tag;

  wire [4:0] next_row = row_reg + 1'b1;
  wire [4:0] prev_row = row_reg - 1'b1;
  wire [ADDR_W-1:0] row_span = N[ADDR_W-1:0] - {{(ADDR_W - 5) {1'b0}}, row_reg};
  wire [ADDR_W-1:0] column_step = LAST_ADDR_STEP - {{(ADDR_W - 5) {1'b0}}, k_reg};

  always @(*) begin
    issue_valid    = 1'b0;
    issue_a_sel    = A_ZERO;
    issue_b_sel    = B_ONE;
    issue_conj     = 1'b0;
    issue_negate   = 1'b0;
    issue_first    = 1'b0;
    issue_last     = 1'b0;
    issue_cache_wr = 1'b0;
    issue_index    = k_reg;
    issue_tag      = {K_PIVOT, col_reg, row_addr_reg};
    ram_rd_en      = 1'b0;
    ram_rd_addr    = row_addr_reg;
    case (state_reg)
      ST_CHOL: begin
        // Sum a_ji - sum over k of conj(u_kj) u_ki, started by a_ji * 1.0
        issue_valid = 1'b1;
        ram_rd_en   = 1'b1;
        issue_a_sel = A_RAM;
        issue_tag   = {(col_reg == row_reg) ? K_PIVOT : K_OFF, col_reg, row_addr_reg};
        if (head_reg) begin
          issue_first = 1'b1;
          issue_last  = row_reg == 5'd0;
        end else begin
          ram_rd_addr    = col_addr_reg;
          issue_b_sel    = (col_reg == row_reg) ? B_RAM : B_CACHE;
          issue_conj     = 1'b1;
          issue_negate   = 1'b1;
          issue_last     = k_reg == prev_row;
          issue_cache_wr = col_reg == row_reg;
        end
      end
      ST_SCALE: begin
        issue_valid = 1'b1;
        issue_a_sel = A_TBUF;
        issue_b_sel = B_RECIP;
        issue_first = 1'b1;
        issue_last  = 1'b1;
        issue_index = col_reg;
        issue_tag   = {K_FACTOR, col_reg, row_addr_reg};
      end
      ST_SUB_SUM: begin
        issue_valid = 1'b1;
        issue_tag   = {K_SUM, row_reg, row_addr_reg};
        if (head_reg) begin
          issue_first = 1'b1;
          issue_last  = backward_reg ? row_reg == LAST : row_reg == 5'd0;
          issue_index = row_reg;
        end else if (backward_reg) begin
          // w_j - sum over i > j of u_ji y_i
          ram_rd_en    = 1'b1;
          issue_a_sel  = A_RAM;
          issue_b_sel  = B_VEC;
          issue_negate = 1'b1;
          issue_last   = col_reg == LAST;
          issue_index  = col_reg;
        end else begin
          // b_j - sum over k < j of conj(u_kj) w_k
          ram_rd_en    = 1'b1;
          ram_rd_addr  = col_addr_reg;
          issue_a_sel  = A_VEC;
          issue_b_sel  = B_RAM;
          issue_conj   = 1'b1;
          issue_negate = 1'b1;
          issue_last   = k_reg == prev_row;
        end
      end
      ST_SUB_SCALE: begin
        issue_valid = 1'b1;
        issue_a_sel = A_SUM;
        issue_b_sel = B_RECIP;
        issue_first = 1'b1;
        issue_last  = 1'b1;
        issue_index = row_reg;
        issue_tag   = {K_VEC, row_reg, row_addr_reg};
      end
      ST_UPDATE: begin
        if (col_reg != LAST || !head_reg) begin
          issue_valid = 1'b1;
        end
        issue_a_sel = k_reg[0] ? A_MU_LOW : A_MU_HIGH;
        issue_b_sel = B_MU;
        issue_first = 1'b1;
        issue_last  = 1'b1;
        issue_index = row_reg;
        issue_tag   = {k_reg[0] ? K_MU_LOW : K_MU_HIGH, row_reg, row_addr_reg};
      end
      default: begin
      end
    endcase
  end

  // Operation stage, aligned with the RAM data
  reg op_valid_reg;
  reg [2:0] op_a_sel_reg;
  reg [2:0] op_b_sel_reg;
  reg op_conj_reg;
  reg op_negate_reg;
  reg op_first_reg;
  reg op_last_reg;
  reg op_cache_wr_reg;
  reg [4:0] op_index_reg;
  reg [TAG_W-1:0] op_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      op_valid_reg <= 1'b0;
    end else begin
      op_valid_reg <= issue_valid;
    end
  end

  always @(posedge clk) begin
    op_a_sel_reg    <= issue_a_sel;
    op_b_sel_reg    <= issue_b_sel;
    op_conj_reg     <= issue_conj;
    op_negate_reg   <= issue_negate;
    op_first_reg    <= issue_first;
    op_last_reg     <= issue_last;
    op_cache_wr_reg <= issue_cache_wr && issue_valid;
    op_index_reg    <= issue_index;
    op_tag_reg      <= issue_tag;
  end

  // Operands
  wire signed [OP_W-1:0] ram_i = ram_rd_data[OP_W-1:0];
  wire signed [OP_W-1:0] ram_q = ram_rd_data[2*OP_W-1:OP_W];
  wire signed [VEC_W-1:0] op_vec_i = vec_i_reg[op_index_reg];
  wire signed [VEC_W-1:0] op_vec_q = vec_q_reg[op_index_reg];
  wire signed [EXP_W-1:0] op_vec_exp = vec_exp_reg[op_index_reg];
  wire signed [TBUF_W-1:0] tbuf_i = tbuf_i_reg[op_index_reg] >>> recip_shift_reg;
  wire signed [TBUF_W-1:0] tbuf_q = tbuf_q_reg[op_index_reg] >>> recip_shift_reg;
  wire [VEC_W-MU_SPLIT-1:0] mu_high_i = op_vec_i[VEC_W-1:MU_SPLIT];
  wire [VEC_W-MU_SPLIT-1:0] mu_high_q = op_vec_q[VEC_W-1:MU_SPLIT];

  function automatic [OP_W-1:0] clamp_op;
    input signed [TBUF_W-1:0] value;
    begin
      if (value > (1 <<< (OP_W - 1)) - 1) begin
        clamp_op = {1'b0, {(OP_W - 1) {1'b1}}};
      end else if (value < -(1 <<< (OP_W - 1))) begin
        clamp_op = {1'b1, {(OP_W - 1) {1'b0}}};
      end else begin
        clamp_op = value[OP_W-1:0];
      end
    end
  endfunction

  reg [OP_W-1:0] mac_a_i;
  reg [OP_W-1:0] mac_a_q;
  reg [OP_W-1:0] mac_b_i;
  reg [OP_W-1:0] mac_b_q;

  always @(*) begin
    case (op_a_sel_reg)
      A_RAM: begin
        mac_a_i = ram_i;
        mac_a_q = ram_q;
      end
      A_VEC: begin
        mac_a_i = align_operand(op_vec_i, op_vec_exp, block_reg);
        mac_a_q = align_operand(op_vec_q, op_vec_exp, block_reg);
      end
      A_TBUF: begin
        mac_a_i = clamp_op(tbuf_i);
        mac_a_q = clamp_op(tbuf_q);
      end
      A_SUM: begin
        mac_a_i = norm_i_reg;
        mac_a_q = norm_q_reg;
      end
      A_MU_HIGH: begin
        mac_a_i = {{(OP_W - VEC_W + MU_SPLIT) {mu_high_i[VEC_W-MU_SPLIT-1]}}, mu_high_i};
        mac_a_q = {{(OP_W - VEC_W + MU_SPLIT) {mu_high_q[VEC_W-MU_SPLIT-1]}}, mu_high_q};
      end
      A_MU_LOW: begin
        mac_a_i = {{(OP_W - MU_SPLIT) {1'b0}}, op_vec_i[MU_SPLIT-1:0]};
        mac_a_q = {{(OP_W - MU_SPLIT) {1'b0}}, op_vec_q[MU_SPLIT-1:0]};
      end
      default: begin
        mac_a_i = {OP_W{1'b0}};
        mac_a_q = {OP_W{1'b0}};
      end
    endcase
    case (op_b_sel_reg)
      B_RAM: begin
        mac_b_i = ram_i;
        mac_b_q = ram_q;
      end
      B_CACHE: begin
        mac_b_i = cache_i_reg[op_index_reg];
        mac_b_q = cache_q_reg[op_index_reg];
      end
      B_VEC: begin
        mac_b_i = align_operand(op_vec_i, op_vec_exp, block_reg);
        mac_b_q = align_operand(op_vec_q, op_vec_exp, block_reg);
      end
      B_RECIP: begin
        mac_b_i = {1'b0, recip_reg};
        mac_b_q = {OP_W{1'b0}};
      end
      B_MU: begin
        mac_b_i = {2'b00, mu};
        mac_b_q = {OP_W{1'b0}};
      end
      default: begin
        mac_b_i = ONE;
        mac_b_q = {OP_W{1'b0}};
      end
    endcase
  end

  // Sum start of a substitution row
  wire [ACC_W-1:0] init_i = op_first_reg && op_tag_reg[TAG_W-1-:3] == K_SUM ? align_init(
      op_vec_i, op_vec_exp, block_reg
  ) : {ACC_W{1'b0}};
  wire [ACC_W-1:0] init_q = op_first_reg && op_tag_reg[TAG_W-1-:3] == K_SUM ? align_init(
      op_vec_q, op_vec_exp, block_reg
  ) : {ACC_W{1'b0}};

  always @(posedge clk) begin
    if (op_cache_wr_reg) begin
      cache_i_reg[op_index_reg] <= ram_i;
      cache_q_reg[op_index_reg] <= ram_q;
    end
  end

  sbd_solver_mac #(
      .OP_W (OP_W),
      .ACC_W(ACC_W),
      .TAG_W(TAG_W)
  ) u_mac (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (op_valid_reg),
      .in_a_i   (mac_a_i),
      .in_a_q   (mac_a_q),
      .in_b_i   (mac_b_i),
      .in_b_q   (mac_b_q),
      .in_conj  (op_conj_reg),
      .in_negate(op_negate_reg),
      .in_first (op_first_reg),
      .in_last  (op_last_reg),
      .in_init_i(init_i),
      .in_init_q(init_q),
      .in_tag   (op_tag_reg),
      .out_valid(mac_out_valid),
      .out_i    (mac_out_i),
      .out_q    (mac_out_q),
      .out_tag  (mac_out_tag),
      .busy     (mac_busy)
  );

  assign pipe_busy = op_valid_reg || mac_busy;

  wire [2:0] out_kind = mac_out_tag[TAG_W-1-:3];
  wire [4:0] out_index = mac_out_tag[ADDR_W+:5];
  wire [ADDR_W-1:0] out_addr = mac_out_tag[ADDR_W-1:0];
  wire pivot_valid = mac_out_valid && out_kind == K_PIVOT;
  wire pivot_bad = mac_out_i[ACC_W-1] || mac_out_i == {ACC_W{1'b0}};

  // Pivot reciprocal square root
  wire rsqrt_valid;
  wire [RSQRT_FRAC+1:0] rsqrt_mant;
  wire [RSQRT_EXP_W-1:0] rsqrt_exp;
  wire rsqrt_user_unused;
  wire [ACC_W-RSQRT_IN_W-1:0] pivot_high_unused = mac_out_i[ACC_W-1:RSQRT_IN_W];

  sbd_rsqrt #(
      .IN_W  (RSQRT_IN_W),
      .FRAC_W(RSQRT_FRAC),
      .STEPS (2),
      .USER_W(1)
  ) u_rsqrt (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(pivot_valid && !pivot_bad),
      .s_data (mac_out_i[RSQRT_IN_W-1:0]),
      .s_user (1'b0),
      .m_valid(rsqrt_valid),
      .m_data (rsqrt_mant),
      .m_exp  (rsqrt_exp),
      .m_user (rsqrt_user_unused)
  );

  // The seed unit returns a Q2.22 mantissa a few LSB below the true value, so
  // rounding it to 17 bits leaves an error of half an LSB and no bias.
  wire [RSQRT_FRAC+1:0] recip_round = rsqrt_mant + (1 << (RECIP_DROP - 1));
  wire [RECIP_W-1:0] recip_new = recip_round[RSQRT_FRAC+1:RECIP_DROP];
  wire [RECIP_DROP-1:0] recip_round_unused = recip_round[RECIP_DROP-1:0];

  // Results into the sum buffer, the factor and the vector file
  wire signed [ACC_W-1:0] factor_round_i = (mac_out_i + (1 <<< 14)) >>> 15;
  wire signed [ACC_W-1:0] factor_round_q = (mac_out_q + (1 <<< 14)) >>> 15;
  wire signed [VEC_W-1:0] vec_result_i = mac_out_i[VEC_W+5:6];
  wire signed [VEC_W-1:0] vec_result_q = mac_out_q[VEC_W+5:6];
  wire signed [EXP_W-1:0] vec_result_exp = block_reg - {{(EXP_W - LEN_W - 1) {norm_shift_reg[LEN_W]}}, norm_shift_reg}
      + {{(EXP_W - RSQRT_EXP_W) {1'b0}}, recip_shift_reg} - 1'b1;
  wire vec_write = mac_out_valid && out_kind == K_VEC;

  function automatic [OP_W-1:0] clamp_factor;
    input signed [ACC_W-1:0] value;
    begin
      if (value > (1 <<< (OP_W - 1)) - 1) begin
        clamp_factor = {1'b0, {(OP_W - 1) {1'b1}}};
      end else if (value < -(1 <<< (OP_W - 1))) begin
        clamp_factor = {1'b1, {(OP_W - 1) {1'b0}}};
      end else begin
        clamp_factor = value[OP_W-1:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    if (mac_out_valid && (out_kind == K_OFF || out_kind == K_PIVOT)) begin
      tbuf_i_reg[out_index] <= mac_out_i[TBUF_W-1:0];
      tbuf_q_reg[out_index] <= out_kind == K_PIVOT ? {TBUF_W{1'b0}} : mac_out_q[TBUF_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      factor_wr_en_reg <= 1'b0;
    end else begin
      factor_wr_en_reg <= mac_out_valid && out_kind == K_FACTOR;
    end
  end

  always @(posedge clk) begin
    factor_wr_addr_reg <= out_addr;
    factor_wr_data_reg <= {clamp_factor(factor_round_q), clamp_factor(factor_round_i)};
  end

  always @(posedge clk) begin
    if (load_vec_wr_en) begin
      vec_i_reg[load_vec_wr_index]   <= load_vec_wr_mant[VEC_W-1:0];
      vec_q_reg[load_vec_wr_index]   <= load_vec_wr_mant[2*VEC_W-1:VEC_W];
      vec_exp_reg[load_vec_wr_index] <= load_vec_wr_exp;
    end else if (vec_write) begin
      vec_i_reg[out_index]   <= norm_zero_reg ? {VEC_W{1'b0}} : vec_result_i;
      vec_q_reg[out_index]   <= norm_zero_reg ? {VEC_W{1'b0}} : vec_result_q;
      vec_exp_reg[out_index] <= norm_zero_reg ? EXP_ZERO : vec_result_exp;
    end
  end

  always @(posedge clk) begin
    if (rsqrt_valid) begin
      recip_mant_reg[row_reg] <= recip_new;
      recip_exp_reg[row_reg]  <= rsqrt_exp;
    end
  end

  // Sum normalised to 18 bits before its scale
  wire signed [ACC_W+OP_W-2:0] sum_wide_i = {sum_i_reg, {(OP_W - 1) {1'b0}}};
  wire signed [ACC_W+OP_W-2:0] sum_wide_q = {sum_q_reg, {(OP_W - 1) {1'b0}}};
  wire signed [ACC_W+OP_W-2:0] sum_norm_i = sum_wide_i >>> (sum_len_reg - 1'b1);
  wire signed [ACC_W+OP_W-2:0] sum_norm_q = sum_wide_q >>> (sum_len_reg - 1'b1);
  wire [2*(ACC_W-1)-1:0] sum_norm_unused = {
    sum_norm_i[ACC_W+OP_W-2:OP_W], sum_norm_q[ACC_W+OP_W-2:OP_W]
  };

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

  wire [4:0] low_index = out_index;
  wire signed [EXP_W:0] x_exp = vec_exp_reg[low_index] + $signed(
      {{(EXP_W - SHIFT_W + 1) {1'b0}}, row_shift[low_index*SHIFT_W+:SHIFT_W]}
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      upd_valid_reg <= 4'd0;
    end else begin
      upd_valid_reg <= {upd_valid_reg[2:0], mac_out_valid && out_kind == K_MU_LOW};
    end
  end

  always @(posedge clk) begin
    if (mac_out_valid && out_kind == K_MU_HIGH) begin
      high_i_reg <= mac_out_i[DELTA_W-1:0];
      high_q_reg <= mac_out_q[DELTA_W-1:0];
    end
  end

  // D = mu W, then c + floor((2^E - D) / 2^(E + 1)) for dc = W 2^-E
  always @(posedge clk) begin
    prod_i_reg       <= (high_i_reg <<< MU_SPLIT) + mac_out_i[DELTA_W-1:0];
    prod_q_reg       <= (high_q_reg <<< MU_SPLIT) + mac_out_q[DELTA_W-1:0];
    upd_exp_reg[1]   <= x_exp;
    upd_zero_reg[1]  <= vec_exp_reg[low_index] == EXP_ZERO;
    upd_index_reg[1] <= low_index;
  end

  localparam integer DELTA_SAT = COEF_W + 1;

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

  // Solution exponents, x = y 2^-h
  wire signed [EXP_W:0] sol_exp[0:N-1];
  genvar entry;
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_sol_exp
      assign sol_exp[entry] = vec_exp_reg[entry] == EXP_ZERO ? {1'b0, EXP_ZERO}
          : vec_exp_reg[entry] + $signed(
          {{(EXP_W - SHIFT_W + 1) {1'b0}}, row_shift[entry*SHIFT_W+:SHIFT_W]}
      );
    end
  endgenerate

  // Smallest solution exponent for the correlator fraction
  reg signed [EXP_W:0] min_exp;
  integer scan;
  always @(*) begin
    min_exp = {1'b0, EXP_ZERO};
    for (scan = 0; scan < N; scan = scan + 1) begin
      if (sol_exp[scan] < min_exp) begin
        min_exp = sol_exp[scan];
      end
    end
  end

  // Control
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg  <= ST_IDLE;
      done       <= 1'b0;
      pivot_fail <= 1'b0;
      corr_start <= 1'b0;
      fail_reg   <= 1'b0;
    end else begin
      done       <= 1'b0;
      corr_start <= 1'b0;
      if (pivot_valid && pivot_bad) begin
        fail_reg <= 1'b1;
      end
      if (rsqrt_valid) begin
        recip_ready_reg <= 1'b1;
        recip_reg       <= recip_new;
        recip_shift_reg <= rsqrt_exp;
      end
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg  <= ST_LOAD;
            pivot_fail <= 1'b0;
            fail_reg   <= 1'b0;
          end
        end
        ST_LOAD: begin
          if (load_done) begin
            if (load_fail) begin
              state_reg <= ST_FINISH;
              fail_reg  <= 1'b1;
            end else begin
              state_reg       <= ST_CHOL;
              recip_ready_reg <= 1'b0;
              row_reg         <= 5'd0;
              col_reg         <= 5'd0;
              k_reg           <= 5'd0;
              head_reg        <= 1'b1;
              base_reg        <= {ADDR_W{1'b0}};
              row_addr_reg    <= {ADDR_W{1'b0}};
            end
          end
        end
        ST_CHOL: begin
          if (head_reg) begin
            head_reg     <= 1'b0;
            k_reg        <= 5'd0;
            col_addr_reg <= {{(ADDR_W - 5) {1'b0}}, col_reg};
          end else begin
            k_reg        <= k_reg + 1'b1;
            col_addr_reg <= col_addr_reg + column_step;
          end
          if (head_reg ? row_reg == 5'd0 : k_reg == prev_row) begin
            head_reg     <= 1'b1;
            col_reg      <= col_reg + 1'b1;
            row_addr_reg <= row_addr_reg + 1'b1;
            if (col_reg == LAST) begin
              state_reg <= ST_PIVOT;
            end
          end
        end
        ST_PIVOT: begin
          if (fail_reg && !pipe_busy) begin
            state_reg <= ST_FINISH;
          end else if (recip_ready_reg && !pipe_busy) begin
            state_reg    <= ST_SCALE;
            col_reg      <= row_reg;
            row_addr_reg <= base_reg;
          end
        end
        ST_SCALE: begin
          col_reg      <= col_reg + 1'b1;
          row_addr_reg <= row_addr_reg + 1'b1;
          if (col_reg == LAST) begin
            state_reg <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (!pipe_busy && !factor_wr_en_reg) begin
            base_reg     <= base_reg + row_span;
            row_addr_reg <= base_reg + row_span;
            row_reg      <= next_row;
            col_reg      <= next_row;
            head_reg     <= 1'b1;
            if (row_reg == LAST) begin
              state_reg    <= ST_SUB_START;
              backward_reg <= 1'b0;
              row_reg      <= 5'd0;
              run_min_reg  <= EXP_ZERO;
            end else begin
              state_reg       <= ST_CHOL;
              recip_ready_reg <= 1'b0;
            end
          end
        end
        ST_SUB_START: begin
          block_reg <= vec_exp_reg[row_reg] < run_min_reg ? vec_exp_reg[row_reg] : run_min_reg;
          head_reg <= 1'b1;
          k_reg <= 5'd0;
          col_reg <= row_reg + 1'b1;
          col_addr_reg <= {{(ADDR_W - 5) {1'b0}}, row_reg};
          row_addr_reg <= base_reg + 1'b1;
          recip_reg <= recip_mant_reg[row_reg];
          recip_shift_reg <= recip_exp_reg[row_reg];
          state_reg <= ST_SUB_SUM;
        end
        ST_SUB_SUM: begin
          head_reg <= 1'b0;
          if (!head_reg && backward_reg) begin
            col_reg      <= col_reg + 1'b1;
            row_addr_reg <= row_addr_reg + 1'b1;
          end else if (!head_reg) begin
            k_reg        <= k_reg + 1'b1;
            col_addr_reg <= col_addr_reg + column_step;
          end
          if (issue_last) begin
            state_reg <= ST_SUB_WAIT;
          end
        end
        ST_SUB_WAIT: begin
          if (mac_out_valid) begin
            sum_i_reg <= mac_out_i;
            sum_q_reg <= mac_out_q;
            state_reg <= ST_SUB_NORM;
          end
        end
        ST_SUB_NORM: begin
          state_reg <= ST_SUB_SCALE;
        end
        ST_SUB_SCALE: begin
          state_reg <= ST_SUB_WAIT;
        end
        ST_UPDATE: begin
          k_reg <= k_reg + 1'b1;
          if (k_reg[0]) begin
            row_reg <= row_reg + 1'b1;
          end
          if (k_reg[0] && row_reg == LAST) begin
            head_reg <= 1'b1;
            col_reg  <= LAST;
          end
          if (head_reg && col_reg == LAST && !pipe_busy && upd_valid_reg == 4'd0) begin
            if (refine_steps != 5'd0) begin
              state_reg <= ST_RESIDUAL;
            end else begin
              state_reg <= ST_FINISH;
            end
          end
        end
        ST_RESIDUAL: begin
          corr_start <= 1'b1;
          state_reg  <= ST_CORR_WAIT;
        end
        ST_CORR_WAIT: begin
          if (corr_done) begin
            state_reg <= ST_FINISH;
          end
        end
        default: begin
          if (!load_busy && !pipe_busy) begin
            state_reg  <= ST_IDLE;
            done       <= 1'b1;
            pivot_fail <= fail_reg;
          end
        end
      endcase

      // Substitution row complete
      if (state_reg == ST_SUB_WAIT && vec_write) begin
        state_reg <= ST_SUB_START;
        if (backward_reg) begin
          row_reg  <= prev_row;
          base_reg <= base_reg - (N[ADDR_W-1:0] - {{(ADDR_W - 5) {1'b0}}, prev_row});
          if (row_reg == 5'd0) begin
            state_reg <= ST_UPDATE;
            row_reg   <= 5'd0;
            k_reg     <= 5'd0;
            head_reg  <= 1'b0;
            col_reg   <= 5'd0;
          end
        end else begin
          row_reg <= next_row;
          if (row_reg == LAST) begin
            row_reg      <= LAST;
            backward_reg <= 1'b1;
            run_min_reg  <= EXP_ZERO;
            base_reg     <= LAST_BASE;
          end
        end
        if (!norm_zero_reg && vec_result_exp < run_min_reg) begin
          run_min_reg <= vec_result_exp;
        end
      end
    end
  end

  // Normalisation registers
  always @(posedge clk) begin
    if (state_reg == ST_SUB_WAIT) begin
      sum_len_reg <= signed_len(mac_out_i) > signed_len(mac_out_q) ? signed_len(mac_out_i) :
          signed_len(mac_out_q);
    end
    if (state_reg == ST_SUB_NORM) begin
      norm_i_reg     <= sum_norm_i[OP_W-1:0];
      norm_q_reg     <= sum_norm_q[OP_W-1:0];
      norm_shift_reg <= {1'b0, sum_len_reg} - OP_LEN;
      norm_zero_reg  <= sum_i_reg == {ACC_W{1'b0}} && sum_q_reg == {ACC_W{1'b0}};
    end
  end

  // Correlator hand-off of x0 = V 2^-F
  wire signed [EXP_W:0] frac_target = min_exp + FRAC_HEADROOM_EXP;

  always @(posedge clk) begin
    if (state_reg == ST_RESIDUAL) begin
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

  wire signed [EXP_W:0] vec_distance = {{(EXP_W - 5) {1'b0}}, vec_frac} - sol_exp[vec_addr];
  wire vec_zero = vec_exp_reg[vec_addr] == EXP_ZERO;

  always @(*) begin
    if (vec_zero) begin
      vec_data = {2 * V_W{1'b0}};
    end else begin
      vec_data = {
        fixed_part(vec_q_reg[vec_addr], vec_distance), fixed_part(vec_i_reg[vec_addr], vec_distance)
      };
    end
  end

  // Solution readback: dc at 0..23, x0 at 32..55, both the first solution
  wire [4:0] sol_index = sol_rd_addr[4:0];
  wire sol_select_unused = sol_rd_addr[5];
  wire sol_valid = sol_index <= LAST;
  wire signed [EXP_W:0] sol_e = sol_exp[sol_index];

  always @(*) begin
    sol_rd_data = 64'd0;
    if (sol_valid && vec_exp_reg[sol_index] != EXP_ZERO) begin
      if (sol_e < 0) begin
        // Too large to read back exactly, so the mantissa saturates
        sol_rd_data[VEC_W-1:0]       = sat_mant(fixed_part(vec_i_reg[sol_index], -sol_e));
        sol_rd_data[2*VEC_W-1:VEC_W] = sat_mant(fixed_part(vec_q_reg[sol_index], -sol_e));
      end else if (sol_e > 63) begin
        sol_rd_data[VEC_W-1:0]       = vec_i_reg[sol_index] >>> (sol_e - 63);
        sol_rd_data[2*VEC_W-1:VEC_W] = vec_q_reg[sol_index] >>> (sol_e - 63);
        sol_rd_data[61:56]           = 6'd63;
      end else begin
        sol_rd_data[VEC_W-1:0]       = vec_i_reg[sol_index];
        sol_rd_data[2*VEC_W-1:VEC_W] = vec_q_reg[sol_index];
        sol_rd_data[61:56]           = sol_e[5:0];
      end
    end
  end

  assign busy = state_reg != ST_IDLE;
  assign corr_op = OP_RESIDUAL;
  assign unrefined_err = 16'd0;

  wire [31:0] refine_thresh_unused = refine_thresh;

endmodule
