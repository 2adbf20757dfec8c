// Operand stage of the solver MAC. An issued step is registered here in the
// cycle the matrix RAM returns its data, and its A and B operands are picked
// from the RAM, the vector file, the row cache, the sum buffer, the reciprocal
// or mu. The row cache keeps the pivot row as it is read, the sum buffer keeps
// the off-diagonal sums of the MAC, and factor entries are rounded to Q2.15
// and registered for the RAM write.
module sbd_solver_cache #(
    parameter integer N           = 24,
    parameter integer OP_W        = 18,
    parameter integer ACC_W       = 48,
    parameter integer VEC_W       = 28,
    parameter integer ADDR_W      = 9,
    parameter integer TBUF_W      = 40,
    parameter integer TAG_W       = 17,
    parameter integer RECIP_W     = 17,
    parameter integer RSQRT_EXP_W = 5,
    parameter integer MU_SPLIT    = 14
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     issue_valid,
    input  wire [              2:0] issue_a_sel,
    input  wire [              2:0] issue_b_sel,
    input  wire                     issue_conj,
    input  wire                     issue_negate,
    input  wire                     issue_first,
    input  wire                     issue_last,
    input  wire                     issue_cache_wr,
    input  wire [              4:0] issue_index,
    input  wire [        TAG_W-1:0] issue_tag,
    input  wire [       2*OP_W-1:0] ram_rd_data,
    input  wire [         OP_W-1:0] vec_aligned_i,
    input  wire [         OP_W-1:0] vec_aligned_q,
    input  wire [        ACC_W-1:0] vec_init_i,
    input  wire [        ACC_W-1:0] vec_init_q,
    input  wire [        VEC_W-1:0] op_vec_i,
    input  wire [        VEC_W-1:0] op_vec_q,
    input  wire [         OP_W-1:0] norm_i,
    input  wire [         OP_W-1:0] norm_q,
    input  wire [      RECIP_W-1:0] recip,
    input  wire [  RSQRT_EXP_W-1:0] recip_shift,
    input  wire [             15:0] mu,
    input  wire                     mac_out_valid,
    input  wire signed [ACC_W-1:0]  mac_out_i,
    input  wire signed [ACC_W-1:0]  mac_out_q,
    input  wire [        TAG_W-1:0] mac_out_tag,
    output reg                      op_valid,
    output reg                      op_conj,
    output reg                      op_negate,
    output reg                      op_first,
    output reg                      op_last,
    output reg  [        TAG_W-1:0] op_tag,
    output reg  [         OP_W-1:0] mac_a_i,
    output reg  [         OP_W-1:0] mac_a_q,
    output reg  [         OP_W-1:0] mac_b_i,
    output reg  [         OP_W-1:0] mac_b_q,
    output wire [        ACC_W-1:0] init_i,
    output wire [        ACC_W-1:0] init_q,
    output reg                      factor_wr_en,
    output reg  [       ADDR_W-1:0] factor_wr_addr,
    output reg  [       2*OP_W-1:0] factor_wr_data
);

  localparam signed [OP_W-1:0] ONE = 1 << 15;

  // Operand sources
  localparam [2:0] A_RAM = 3'd1;
  localparam [2:0] A_VEC = 3'd2;
  localparam [2:0] A_TBUF = 3'd3;
  localparam [2:0] A_SUM = 3'd4;
  localparam [2:0] A_MU_HIGH = 3'd5;
  localparam [2:0] A_MU_LOW = 3'd6;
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

  // Operation stage, aligned with the RAM data
  reg [4:0] op_index;
  reg [2:0] op_a_sel_reg;
  reg [2:0] op_b_sel_reg;
  reg op_cache_wr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      op_valid        <= 1'b0;
      op_cache_wr_reg <= 1'b0;
    end else begin
      op_valid        <= issue_valid;
      op_cache_wr_reg <= issue_cache_wr && issue_valid;
    end
  end

  always @(posedge clk) begin
    op_a_sel_reg <= issue_a_sel;
    op_b_sel_reg <= issue_b_sel;
    op_conj      <= issue_conj;
    op_negate    <= issue_negate;
    op_first     <= issue_first;
    op_last      <= issue_last;
    op_index     <= issue_index;
    op_tag       <= issue_tag;
  end

  // Operands
  reg signed [OP_W-1:0] cache_i_reg[0:N-1];
  reg signed [OP_W-1:0] cache_q_reg[0:N-1];
  reg signed [TBUF_W-1:0] tbuf_i_reg[0:N-1];
  reg signed [TBUF_W-1:0] tbuf_q_reg[0:N-1];

  wire signed [OP_W-1:0] ram_i = ram_rd_data[OP_W-1:0];
  wire signed [OP_W-1:0] ram_q = ram_rd_data[2*OP_W-1:OP_W];
  wire signed [TBUF_W-1:0] tbuf_i = tbuf_i_reg[op_index] >>> recip_shift;
  wire signed [TBUF_W-1:0] tbuf_q = tbuf_q_reg[op_index] >>> recip_shift;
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

  always @(*) begin
    case (op_a_sel_reg)
      A_RAM: begin
        mac_a_i = ram_i;
        mac_a_q = ram_q;
      end
      A_VEC: begin
        mac_a_i = vec_aligned_i;
        mac_a_q = vec_aligned_q;
      end
      A_TBUF: begin
        mac_a_i = clamp_op(tbuf_i);
        mac_a_q = clamp_op(tbuf_q);
      end
      A_SUM: begin
        mac_a_i = norm_i;
        mac_a_q = norm_q;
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
        mac_b_i = cache_i_reg[op_index];
        mac_b_q = cache_q_reg[op_index];
      end
      B_VEC: begin
        mac_b_i = vec_aligned_i;
        mac_b_q = vec_aligned_q;
      end
      B_RECIP: begin
        mac_b_i = {1'b0, recip};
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
  wire init_sum = op_first && op_tag[TAG_W-1-:3] == K_SUM;

  assign init_i = init_sum ? vec_init_i : {ACC_W{1'b0}};
  assign init_q = init_sum ? vec_init_q : {ACC_W{1'b0}};

  always @(posedge clk) begin
    if (op_cache_wr_reg) begin
      cache_i_reg[op_index] <= ram_i;
      cache_q_reg[op_index] <= ram_q;
    end
  end

  // Row sums into the sum buffer, factor entries into the RAM
  wire [2:0] out_kind = mac_out_tag[TAG_W-1-:3];
  wire [4:0] out_index = mac_out_tag[ADDR_W+:5];
  wire [ADDR_W-1:0] out_addr = mac_out_tag[ADDR_W-1:0];
  wire signed [ACC_W-1:0] factor_round_i = (mac_out_i + (1 <<< 14)) >>> 15;
  wire signed [ACC_W-1:0] factor_round_q = (mac_out_q + (1 <<< 14)) >>> 15;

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
      factor_wr_en <= 1'b0;
    end else begin
      factor_wr_en <= mac_out_valid && out_kind == K_FACTOR;
    end
  end

  always @(posedge clk) begin
    factor_wr_addr <= out_addr;
    factor_wr_data <= {clamp_factor(factor_round_q), clamp_factor(factor_round_i)};
  end

endmodule
