// Accumulator readback of the solver. We first read the 24 diagonal entries
// and pick for each row the shift h that puts the diagonal into [1, 4) as
// A_ii * 2^(-2h). Then every A entry is scaled by 2^-(h_i + h_j), rounded to an
// 18-bit Q2.15 mantissa and written to the matrix RAM, the diagonal with the
// loading added, and every b entry goes to the vector file as b_i * 2^-h_i
// with a normalised 28-bit mantissa and its own exponent. The refined loading
// is held with the shifts for the refinement that follows.
module sbd_solver_load #(
    parameter N          = 24,
    parameter ACC_W      = 50,
    parameter FIELD_W    = 96,
    parameter RD_ADDR_W  = 9,
    parameter RAM_ADDR_W = 9,
    parameter MANT_W     = 18,
    parameter VEC_W      = 28,
    parameter EXP_W      = 9,
    parameter SHIFT_W    = 5,
    parameter LOAD_W     = 8
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  start,
    input  wire [    LOAD_W-1:0] loading,
    input  wire [    LOAD_W-1:0] refine_loading,
    output reg  [    LOAD_W-1:0] refined_held,
    output wire                  busy,
    output reg                   done,
    output reg                   fail,
    output reg                   acc_rd_en,
    output reg  [ RD_ADDR_W-1:0] acc_rd_addr,
    input  wire [ 2*FIELD_W-1:0] acc_rd_data,
    output reg                   ram_wr_en,
    output reg  [RAM_ADDR_W-1:0] ram_wr_addr,
    output reg  [  2*MANT_W-1:0] ram_wr_data,
    output reg                   vec_wr_en,
    output reg  [           4:0] vec_wr_index,
    output reg  [   2*VEC_W-1:0] vec_wr_mant,
    output reg  [     EXP_W-1:0] vec_wr_exp,
    output wire [ N*SHIFT_W-1:0] row_shift
);

  localparam integer ENTRIES = N * (N + 1) / 2;
  localparam integer LEN_W = 6;
  localparam integer STEER_W = 20;
  localparam integer WIDE_W = ACC_W + 16;
  localparam integer NORM_W = ACC_W + VEC_W - 1;
  localparam [RD_ADDR_W-1:0] B_BASE = ENTRIES[RD_ADDR_W-1:0];
  localparam integer LAST_ADDR_INT = ENTRIES + N - 1;
  localparam [RD_ADDR_W-1:0] LAST_ADDR = LAST_ADDR_INT[RD_ADDR_W-1:0];
  localparam [RD_ADDR_W-1:0] ROW_WORDS = N;
  localparam [4:0] LAST_ROW = N - 1;
  localparam [EXP_W-1:0] EXP_ZERO = {1'b0, {(EXP_W - 1) {1'b1}}};
  localparam signed [MANT_W+1:0] MANT_MAX = (1 << (MANT_W - 1)) - 1;
  localparam signed [MANT_W+1:0] MANT_MIN = -(1 << (MANT_W - 1));
  localparam signed [STEER_W-1:0] STEER_MAX = (1 << (MANT_W)) - 1;
  localparam signed [STEER_W-1:0] STEER_MIN = -(1 << (MANT_W));
  localparam signed [WIDE_W-1:0] STEER_MAX_WIDE = {{(WIDE_W - STEER_W) {1'b0}}, STEER_MAX};
  localparam signed [WIDE_W-1:0] STEER_MIN_WIDE = {{(WIDE_W - STEER_W) {1'b1}}, STEER_MIN};

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_DIAG = 2'd1;
  localparam [1:0] ST_LOAD = 2'd2;
  localparam [1:0] ST_DRAIN = 2'd3;

  reg [1:0] state_reg;
  reg [RD_ADDR_W-1:0] addr_reg;
  reg [4:0] row_reg;
  reg [LOAD_W-1:0] loading_reg;
  reg [4:0] col_reg;
  reg [4:0] pipe_valid_reg;
  reg [SHIFT_W-1:0] shift_reg[0:N-1];

  genvar row;
  generate
    for (row = 0; row < N; row = row + 1) begin : g_row_shift
      assign row_shift[row*SHIFT_W+:SHIFT_W] = shift_reg[row];
    end
  endgenerate

  wire issue_diag = state_reg == ST_DIAG;
  wire pipe_busy = |pipe_valid_reg || acc_rd_en;

  // Read sequence
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      acc_rd_en <= 1'b0;
      done      <= 1'b0;
    end else begin
      acc_rd_en <= 1'b0;
      done      <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg    <= ST_DIAG;
            addr_reg     <= {RD_ADDR_W{1'b0}};
            row_reg      <= 5'd0;
            loading_reg  <= loading;
            refined_held <= refine_loading;
          end
        end
        ST_DIAG: begin
          acc_rd_en   <= 1'b1;
          acc_rd_addr <= addr_reg;
          addr_reg    <= addr_reg + ROW_WORDS - {{(RD_ADDR_W - 5) {1'b0}}, row_reg};
          row_reg     <= row_reg + 1'b1;
          if (row_reg == LAST_ROW) begin
            state_reg <= ST_LOAD;
            addr_reg  <= {RD_ADDR_W{1'b0}};
            row_reg   <= 5'd0;
            col_reg   <= 5'd0;
          end
        end
        ST_LOAD: begin
          // Diagonal shifts must be in place before the first entry returns
          if (!pipe_busy || addr_reg != {RD_ADDR_W{1'b0}}) begin
            acc_rd_en   <= 1'b1;
            acc_rd_addr <= addr_reg;
            addr_reg    <= addr_reg + 1'b1;
            if (col_reg == LAST_ROW) begin
              row_reg <= row_reg + 1'b1;
              col_reg <= row_reg + 1'b1;
            end else begin
              col_reg <= col_reg + 1'b1;
            end
            if (addr_reg == LAST_ADDR) begin
              state_reg <= ST_DRAIN;
            end
          end
        end
        default: begin
          if (!pipe_busy) begin
            state_reg <= ST_IDLE;
            done      <= 1'b1;
          end
        end
      endcase
    end
  end

  assign busy = state_reg != ST_IDLE;

  // Readback tags, aligned with the data
  reg tag_diag_reg;
  reg tag_b_reg;
  reg [4:0] tag_row_reg;
  reg [4:0] tag_col_reg;
  reg [RD_ADDR_W-1:0] tag_addr_reg;

  wire is_b_addr = addr_reg >= B_BASE;
  wire [RD_ADDR_W-1:0] b_index = addr_reg - B_BASE;
  wire [RD_ADDR_W-6:0] b_index_unused = b_index[RD_ADDR_W-1:5];

  reg issue_diag_reg;
  reg issue_b_reg;
  reg [4:0] issue_row_reg;
  reg [4:0] issue_col_reg;
  reg [RD_ADDR_W-1:0] issue_addr_reg;

  always @(posedge clk) begin
    issue_diag_reg <= issue_diag;
    issue_b_reg    <= is_b_addr;
    issue_row_reg  <= is_b_addr ? b_index[4:0] : row_reg;
    issue_col_reg  <= is_b_addr ? b_index[4:0] : issue_diag ? row_reg : col_reg;
    issue_addr_reg <= addr_reg;
    tag_diag_reg   <= issue_diag_reg;
    tag_b_reg      <= issue_b_reg;
    tag_row_reg    <= issue_row_reg;
    tag_col_reg    <= issue_col_reg;
    tag_addr_reg   <= issue_addr_reg;
  end

  wire [ACC_W-1:0] rd_i = acc_rd_data[ACC_W-1:0];
  wire [ACC_W-1:0] rd_q = acc_rd_data[FIELD_W+:ACC_W];
  wire [2*FIELD_W-1:0] rd_data_unused = acc_rd_data;

  // Stage 1: entry and its scale 2^-(h_r + h_c - 15), one extra bit kept for rounding
  reg signed [ACC_W-1:0] x_i_reg;
  reg signed [ACC_W-1:0] x_q_reg;
  reg [6:0] steer_reg;
  reg [SHIFT_W-1:0] b_shift_reg;
  reg is_b1_reg;
  reg is_read1_reg;
  reg is_diag1_reg;
  reg [4:0] index1_reg;
  reg [RAM_ADDR_W-1:0] addr1_reg;

  wire [6:0] pair_shift = {2'b00, shift_reg[tag_row_reg]} + {2'b00, shift_reg[tag_col_reg]};

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid_reg <= 5'd0;
    end else begin
      pipe_valid_reg <= {pipe_valid_reg[3:0], acc_rd_en};
    end
  end

  always @(posedge clk) begin
    x_i_reg      <= rd_i;
    x_q_reg      <= rd_q;
    steer_reg    <= pair_shift;
    b_shift_reg  <= shift_reg[tag_col_reg];
    is_b1_reg    <= tag_b_reg;
    is_read1_reg <= tag_diag_reg;
    is_diag1_reg <= tag_row_reg == tag_col_reg;
    index1_reg   <= tag_col_reg;
    addr1_reg    <= tag_addr_reg[RAM_ADDR_W-1:0];
  end

  // Stage 2: y = x * 2^(16 - h_r - h_c) saturated, or the b length
  wire signed [WIDE_W-1:0] wide_i = {x_i_reg, 16'd0};
  wire signed [WIDE_W-1:0] wide_q = {x_q_reg, 16'd0};
  wire signed [WIDE_W-1:0] steer_i = wide_i >>> steer_reg;
  wire signed [WIDE_W-1:0] steer_q = wide_q >>> steer_reg;

  function automatic signed [STEER_W-1:0] clamp_steer;
    input signed [WIDE_W-1:0] value;
    begin
      if (value > STEER_MAX_WIDE) begin
        clamp_steer = STEER_MAX;
      end else if (value < STEER_MIN_WIDE) begin
        clamp_steer = STEER_MIN;
      end else begin
        clamp_steer = value[STEER_W-1:0];
      end
    end
  endfunction

  reg signed [STEER_W-1:0] y_i_reg;
  reg signed [STEER_W-1:0] y_q_reg;
  reg b_zero_reg;
  reg signed [ACC_W-1:0] b_i_reg;
  reg signed [ACC_W-1:0] b_q_reg;
  reg [SHIFT_W-1:0] b_shift2_reg;
  reg is_b2_reg;
  reg is_read2_reg;
  reg is_diag2_reg;
  reg [4:0] index2_reg;
  reg [RAM_ADDR_W-1:0] addr2_reg;

  wire [LEN_W-1:0] b_len;
  wire [LEN_W-1:0] diag_len;

  sbd_solver_len #(
      .IN_W (ACC_W),
      .LEN_W(LEN_W)
  ) u_len (
      .clk    (clk),
      .in_i   (x_i_reg),
      .in_q   (x_q_reg),
      .out_len(b_len)
  );

  sbd_solver_len #(
      .IN_W (ACC_W),
      .LEN_W(LEN_W)
  ) u_diag_len (
      .clk    (clk),
      .in_i   (x_i_reg),
      .in_q   ({ACC_W{1'b0}}),
      .out_len(diag_len)
  );

  always @(posedge clk) begin
    y_i_reg      <= clamp_steer(steer_i);
    y_q_reg      <= is_diag1_reg ? {STEER_W{1'b0}} : clamp_steer(steer_q);
    b_zero_reg   <= x_i_reg == {ACC_W{1'b0}} && x_q_reg == {ACC_W{1'b0}};
    b_i_reg      <= x_i_reg;
    b_q_reg      <= x_q_reg;
    b_shift2_reg <= b_shift_reg;
    is_b2_reg    <= is_b1_reg;
    is_read2_reg <= is_read1_reg;
    is_diag2_reg <= is_diag1_reg;
    index2_reg   <= index1_reg;
    addr2_reg    <= addr1_reg;
  end

  // Diagonal shifts, h = floor(msb / 2)
  wire [LEN_W-1:0] diag_msb = diag_len - 6'd2;
  wire diag_msb_unused = diag_msb[0];
  wire diag_bad = b_i_reg[ACC_W-1] || b_i_reg == {ACC_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || (state_reg == ST_IDLE && start)) begin
      fail <= 1'b0;
    end else if (pipe_valid_reg[2] && is_read2_reg && diag_bad) begin
      fail <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (is_read2_reg && pipe_valid_reg[2]) begin
      shift_reg[index2_reg] <= diag_bad ? {SHIFT_W{1'b0}} : diag_msb[SHIFT_W:1];
    end
  end

  // Stage 3: rounded mantissa, or the normalised b mantissa
  localparam signed [STEER_W-1:0] HALF = 1;
  wire signed [STEER_W-1:0] half_up_i = (y_i_reg + HALF) >>> 1;
  wire signed [STEER_W-1:0] half_up_q = (y_q_reg + HALF) >>> 1;
  wire signed [NORM_W-1:0] norm_i = {b_i_reg, {(VEC_W - 1) {1'b0}}};
  wire signed [NORM_W-1:0] norm_q = {b_q_reg, {(VEC_W - 1) {1'b0}}};
  wire [LEN_W-1:0] norm_shift = b_len - 1'b1;
  wire signed [NORM_W-1:0] b_norm_i = norm_i >>> norm_shift;
  wire signed [NORM_W-1:0] b_norm_q = norm_q >>> norm_shift;
  wire [NORM_W-VEC_W-1:0] b_norm_unused = b_norm_i[NORM_W-1:VEC_W] ^ b_norm_q[NORM_W-1:VEC_W];

  function automatic signed [MANT_W+1:0] clamp_mant;
    input signed [STEER_W-1:0] value;
    begin
      if (value > MANT_MAX) begin
        clamp_mant = MANT_MAX;
      end else if (value < MANT_MIN) begin
        clamp_mant = MANT_MIN;
      end else begin
        clamp_mant = value[MANT_W+1:0];
      end
    end
  endfunction

  reg signed [MANT_W+1:0] m_i_reg;
  reg signed [MANT_W+1:0] m_q_reg;
  reg [VEC_W-1:0] w_i_reg;
  reg [VEC_W-1:0] w_q_reg;
  reg [EXP_W-1:0] w_exp_reg;
  reg is_b3_reg;
  reg is_read3_reg;
  reg is_diag3_reg;
  reg [4:0] index3_reg;
  reg [RAM_ADDR_W-1:0] addr3_reg;

  always @(posedge clk) begin
    m_i_reg <= clamp_mant(half_up_i);
    m_q_reg <= clamp_mant(half_up_q);
    w_i_reg <= b_norm_i[VEC_W-1:0];
    w_q_reg <= b_norm_q[VEC_W-1:0];
    w_exp_reg    <= b_zero_reg ? EXP_ZERO
        : {{(EXP_W - SHIFT_W) {1'b0}}, b_shift2_reg} + VEC_W[EXP_W-1:0] - {{(EXP_W - LEN_W) {1'b0}}, b_len};
    is_b3_reg <= is_b2_reg;
    is_read3_reg <= is_read2_reg;
    is_diag3_reg <= is_diag2_reg;
    index3_reg <= index2_reg;
    addr3_reg <= addr2_reg;
  end

  // Stage 4: loading on the diagonal, then the writes. The loading is held
  // from the start, so a LOADING write during the load reaches no entry.
  wire signed [MANT_W+1:0] loaded = m_i_reg + $signed(
      {{(MANT_W + 2 - LOAD_W) {1'b0}}, loading_reg}
  );
  wire signed [MANT_W-1:0] loaded_i = loaded > MANT_MAX ? MANT_MAX[MANT_W-1:0] : loaded[MANT_W-1:0];
  wire signed [MANT_W-1:0] entry_i = is_diag3_reg ? loaded_i : m_i_reg[MANT_W-1:0];
  wire [1:0] m_high_unused = m_i_reg[MANT_W+1:MANT_W] ^ m_q_reg[MANT_W+1:MANT_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      ram_wr_en <= 1'b0;
      vec_wr_en <= 1'b0;
    end else begin
      ram_wr_en <= pipe_valid_reg[3] && !is_read3_reg && !is_b3_reg;
      vec_wr_en <= pipe_valid_reg[3] && !is_read3_reg && is_b3_reg;
    end
  end

  always @(posedge clk) begin
    ram_wr_addr  <= addr3_reg;
    ram_wr_data  <= {m_q_reg[MANT_W-1:0], entry_i};
    vec_wr_index <= index3_reg;
    vec_wr_mant  <= {w_q_reg, w_i_reg};
    vec_wr_exp   <= w_exp_reg;
  end

endmodule
