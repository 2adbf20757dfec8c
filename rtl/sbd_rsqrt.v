// Pipelined reciprocal square root, one input a cycle. We normalise x by an
// even shift so that its mantissa m lies in [1/4, 1), take a seed for 1/sqrt(m)
// from a ROM and refine it with Newton steps y = y (3 - m y^2) / 2. A step
// takes four stages, so that no stage holds both a multiply and an add, and
// the latency is 3 + 4 STEPS cycles.
// Format: x unsigned, m_data * 2^-(FRAC_W + m_exp) <= 1/sqrt(x), m_data Q2.FRAC_W, 0 for x = 0
module sbd_rsqrt #(
    parameter IN_W   = 42,
    parameter FRAC_W = 22,
    parameter STEPS  = 2,
    parameter USER_W = 1
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            s_valid,
    input  wire [                IN_W-1:0] s_data,
    input  wire [              USER_W-1:0] s_user,
    output wire                            m_valid,
    output wire [              FRAC_W+1:0] m_data,
    output wire [$clog2((IN_W+1)/2+1)-1:0] m_exp,
    output wire [              USER_W-1:0] m_user
);

  localparam integer PAIRS = (IN_W + 1) / 2;
  localparam integer EXT_W = 2 * PAIRS;
  localparam integer EXP_W = $clog2(PAIRS + 1);
  localparam integer SHIFT_W = $clog2(EXT_W);
  localparam integer Y_W = FRAC_W + 2;
  localparam integer M_W = FRAC_W + 2;
  localparam integer SQ_W = FRAC_W + 3;
  localparam integer SEED_INDEX_W = 7;
  localparam integer SEED_FRAC = 12;
  localparam integer SEED_W = SEED_FRAC + 2;
  localparam integer STEP_STAGES = 4;
  localparam integer LATENCY = 3 + STEP_STAGES * STEPS;

  // The truncations of a step can raise y by up to 3 LSB. We take BIAS LSB off
  // the constant 3 of the last step, which lowers y by 4 to 8 LSB, so the
  // result stays below 1/sqrt(x) and a value scaled by it never overshoots.
  localparam [Y_W-1:0] BIAS = 8;
  localparam [Y_W-1:0] THREE = 3 << FRAC_W;
  localparam [Y_W-1:0] THREE_LAST = THREE - BIAS;

  // Side band
  reg [       LATENCY-1:0] valid_reg;
  reg [USER_W*LATENCY-1:0] user_reg;
  reg [ EXP_W*LATENCY-1:0] exp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-2:0], s_valid};
    end
  end

  always @(posedge clk) begin
    user_reg <= {user_reg[USER_W*(LATENCY-1)-1:0], s_user};
  end

  // Even normalising shift
  localparam integer TOP_SHIFT_INT = EXT_W - 2;
  localparam [SHIFT_W-1:0] TOP_SHIFT = TOP_SHIFT_INT[SHIFT_W-1:0];
  localparam [SHIFT_W-1:0] PAIR_STEP = 2;

  wire [EXT_W-1:0] x_ext = {{(EXT_W - IN_W) {1'b0}}, s_data};
  reg [SHIFT_W-1:0] norm_shift;
  reg [EXP_W-1:0] norm_exp;
  reg [SHIFT_W-1:0] pair_shift;
  reg [EXP_W-1:0] pair_exp;
  integer pair;

  always @(*) begin
    norm_shift = {SHIFT_W{1'b0}};
    norm_exp   = {EXP_W{1'b0}};
    pair_shift = TOP_SHIFT;
    pair_exp   = {{(EXP_W - 1) {1'b0}}, 1'b1};
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin
      if (x_ext[2*pair+:2] != 2'b00) begin
        norm_shift = pair_shift;
        norm_exp   = pair_exp;
      end
      pair_shift = pair_shift - PAIR_STEP;
      pair_exp   = pair_exp + 1'b1;
    end
  end

  reg [  EXT_W-1:0] x_reg;
  reg [SHIFT_W-1:0] shift_reg;

  always @(posedge clk) begin
    x_reg     <= x_ext;
    shift_reg <= norm_shift;
    exp_reg   <= {exp_reg[EXP_W*(LATENCY-1)-1:0], norm_exp};
  end

  // Mantissa
  wire [    EXT_W-1:0] x_norm = x_reg << shift_reg;
  wire [EXT_W+M_W-1:0] x_pad = {x_norm, {M_W{1'b0}}};
  wire [    EXT_W-1:0] x_pad_unused = x_pad[EXT_W-1:0];
  reg  [      M_W-1:0] mant_reg;

  always @(posedge clk) begin
    mant_reg <= x_pad[EXT_W+M_W-1-:M_W];
  end

  // Seed
  wire [SEED_W-1:0] seed;
  reg  [   Y_W-1:0] seed_reg;
  reg  [   M_W-1:0] seed_mant_reg;

  sbd_rsqrt_seed u_seed (
      .index(mant_reg[M_W-1-:SEED_INDEX_W]),
      .seed (seed)
  );

  always @(posedge clk) begin
    seed_reg      <= {seed, {(FRAC_W - SEED_FRAC) {1'b0}}};
    seed_mant_reg <= mant_reg;
  end

  // Newton steps
  wire [Y_W*(STEPS+1)-1:0] step_y;
  wire [M_W*(STEPS+1)-1:0] step_mant;

  assign step_y[Y_W-1:0]    = seed_reg;
  assign step_mant[M_W-1:0] = seed_mant_reg;

  genvar step;
  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_step
      localparam [Y_W-1:0] STEP_THREE = (step == STEPS - 1) ? THREE_LAST : THREE;

      wire [     Y_W-1:0] y_in = step_y[step*Y_W+:Y_W];
      wire [     M_W-1:0] mant_in = step_mant[step*M_W+:M_W];

      reg  [   2*Y_W-1:0] square_prod_reg;
      reg  [M_W+SQ_W-1:0] scaled_prod_reg;
      reg  [     Y_W-1:0] factor_reg;
      reg  [   2*Y_W-1:0] y_prod_reg;
      reg  [     Y_W-1:0] y_a_reg;
      reg  [     Y_W-1:0] y_b_reg;
      reg  [     Y_W-1:0] y_c_reg;
      reg  [     M_W-1:0] mant_a_reg;
      reg  [     M_W-1:0] mant_b_reg;
      reg  [     M_W-1:0] mant_c_reg;
      reg  [     M_W-1:0] mant_d_reg;

      // y^2 in Q3.FRAC_W and m y^2
      wire [    SQ_W-1:0] square = square_prod_reg[FRAC_W+:SQ_W];
      wire [    SQ_W-1:0] scaled = scaled_prod_reg[M_W+:SQ_W];
      wire [    SQ_W-1:0] factor = {1'b0, STEP_THREE} - scaled;

      always @(posedge clk) begin
        square_prod_reg <= y_in * y_in;
        y_a_reg         <= y_in;
        mant_a_reg      <= mant_in;

        scaled_prod_reg <= mant_a_reg * square;
        y_b_reg         <= y_a_reg;
        mant_b_reg      <= mant_a_reg;

        factor_reg      <= factor[Y_W-1:0];
        y_c_reg         <= y_b_reg;
        mant_c_reg      <= mant_b_reg;

        y_prod_reg      <= y_c_reg * factor_reg;
        mant_d_reg      <= mant_c_reg;
      end

      assign step_y[(step+1)*Y_W+:Y_W] = y_prod_reg[FRAC_W+1+:Y_W];
      assign step_mant[(step+1)*M_W+:M_W] = mant_d_reg;

      // Bits dropped by the truncations
      wire [FRAC_W-1:0] square_low_unused = square_prod_reg[FRAC_W-1:0];
      wire square_high_unused = square_prod_reg[2*Y_W-1];
      wire [M_W-1:0] scaled_low_unused = scaled_prod_reg[M_W-1:0];
      wire factor_high_unused = factor[SQ_W-1];
      wire [FRAC_W:0] y_low_unused = y_prod_reg[FRAC_W:0];
      wire y_high_unused = y_prod_reg[2*Y_W-1];
    end
  endgenerate

  wire [M_W-1:0] last_mant_unused = step_mant[STEPS*M_W+:M_W];

  assign m_valid = valid_reg[LATENCY-1];
  assign m_data  = step_y[STEPS*Y_W+:Y_W];
  assign m_exp   = exp_reg[EXP_W*(LATENCY-1)+:EXP_W];
  assign m_user  = user_reg[USER_W*(LATENCY-1)+:USER_W];

endmodule
