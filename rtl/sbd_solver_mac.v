// Complex multiply-accumulate of the solver. Each operation multiplies a by b
// (or by conj(b)) and adds the product to, or subtracts it from, the running
// sum. The first operation of a sum starts from init, and the last one
// presents the sum on out with its tag, four cycles after it was accepted.
module sbd_solver_mac #(
    parameter OP_W  = 18,
    parameter ACC_W = 48,
    parameter TAG_W = 17
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire [ OP_W-1:0] in_a_i,
    input  wire [ OP_W-1:0] in_a_q,
    input  wire [ OP_W-1:0] in_b_i,
    input  wire [ OP_W-1:0] in_b_q,
    input  wire             in_conj,
    input  wire             in_negate,
    input  wire             in_first,
    input  wire             in_last,
    input  wire [ACC_W-1:0] in_init_i,
    input  wire [ACC_W-1:0] in_init_q,
    input  wire [TAG_W-1:0] in_tag,
    output wire             out_valid,
    output wire [ACC_W-1:0] out_i,
    output wire [ACC_W-1:0] out_q,
    output wire [TAG_W-1:0] out_tag,
    output wire             busy
);

  localparam integer PROD_W = 2 * OP_W;
  localparam integer SUM_W = PROD_W + 1;

  // Stage valids
  reg [3:0] valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 4'b0000;
    end else begin
      valid_reg <= {valid_reg[2:0], in_valid};
    end
  end

  // Operands
  reg signed [ OP_W-1:0] a_i_reg;
  reg signed [ OP_W-1:0] a_q_reg;
  reg signed [ OP_W-1:0] b_i_reg;
  reg signed [ OP_W-1:0] b_q_reg;
  reg        [      3:0] ctrl0_reg;
  reg        [ACC_W-1:0] init0_i_reg;
  reg        [ACC_W-1:0] init0_q_reg;
  reg        [TAG_W-1:0] tag0_reg;

  always @(posedge clk) begin
    a_i_reg     <= in_a_i;
    a_q_reg     <= in_a_q;
    b_i_reg     <= in_b_i;
    b_q_reg     <= in_b_q;
    ctrl0_reg   <= {in_conj, in_negate, in_first, in_last};
    init0_i_reg <= in_init_i;
    init0_q_reg <= in_init_q;
    tag0_reg    <= in_tag;
  end

  // Partial products
  reg signed [PROD_W-1:0] prod_ii_reg;
  reg signed [PROD_W-1:0] prod_qq_reg;
  reg signed [PROD_W-1:0] prod_iq_reg;
  reg signed [PROD_W-1:0] prod_qi_reg;
  reg        [       3:0] ctrl1_reg;
  reg        [ ACC_W-1:0] init1_i_reg;
  reg        [ ACC_W-1:0] init1_q_reg;
  reg        [ TAG_W-1:0] tag1_reg;

  always @(posedge clk) begin
    prod_ii_reg <= a_i_reg * b_i_reg;
    prod_qq_reg <= a_q_reg * b_q_reg;
    prod_iq_reg <= a_i_reg * b_q_reg;
    prod_qi_reg <= a_q_reg * b_i_reg;
    ctrl1_reg   <= ctrl0_reg;
    init1_i_reg <= init0_i_reg;
    init1_q_reg <= init0_q_reg;
    tag1_reg    <= tag0_reg;
  end

  // Complex product, a * conj(b) when asked
  wire                    conj1 = ctrl1_reg[3];
  wire signed [SUM_W-1:0] ext_ii = {prod_ii_reg[PROD_W-1], prod_ii_reg};
  wire signed [SUM_W-1:0] ext_qq = {prod_qq_reg[PROD_W-1], prod_qq_reg};
  wire signed [SUM_W-1:0] ext_iq = {prod_iq_reg[PROD_W-1], prod_iq_reg};
  wire signed [SUM_W-1:0] ext_qi = {prod_qi_reg[PROD_W-1], prod_qi_reg};

  reg signed  [SUM_W-1:0] term_i_reg;
  reg signed  [SUM_W-1:0] term_q_reg;
  reg         [      2:0] ctrl2_reg;
  reg         [ACC_W-1:0] init2_i_reg;
  reg         [ACC_W-1:0] init2_q_reg;
  reg         [TAG_W-1:0] tag2_reg;

  always @(posedge clk) begin
    term_i_reg  <= conj1 ? ext_ii + ext_qq : ext_ii - ext_qq;
    term_q_reg  <= conj1 ? ext_qi - ext_iq : ext_qi + ext_iq;
    ctrl2_reg   <= ctrl1_reg[2:0];
    init2_i_reg <= init1_i_reg;
    init2_q_reg <= init1_q_reg;
    tag2_reg    <= tag1_reg;
  end

  // Accumulate
  reg signed  [ACC_W-1:0] acc_i_reg;
  reg signed  [ACC_W-1:0] acc_q_reg;
  reg                     last3_reg;
  reg         [TAG_W-1:0] tag3_reg;

  wire                    negate2 = ctrl2_reg[2];
  wire                    first2 = ctrl2_reg[1];
  wire signed [ACC_W-1:0] term_i_ext = {{(ACC_W - SUM_W) {term_i_reg[SUM_W-1]}}, term_i_reg};
  wire signed [ACC_W-1:0] term_q_ext = {{(ACC_W - SUM_W) {term_q_reg[SUM_W-1]}}, term_q_reg};
  wire signed [ACC_W-1:0] base_i = first2 ? init2_i_reg : acc_i_reg;
  wire signed [ACC_W-1:0] base_q = first2 ? init2_q_reg : acc_q_reg;

  always @(posedge clk) begin
    if (valid_reg[2]) begin
      acc_i_reg <= negate2 ? base_i - term_i_ext : base_i + term_i_ext;
      acc_q_reg <= negate2 ? base_q - term_q_ext : base_q + term_q_ext;
    end
    last3_reg <= ctrl2_reg[0];
    tag3_reg  <= tag2_reg;
  end

  assign out_valid = valid_reg[3] && last3_reg;
  assign out_i     = acc_i_reg;
  assign out_q     = acc_q_reg;
  assign out_tag   = tag3_reg;
  assign busy      = |valid_reg;

endmodule
