// Saturating shift of a complex value by a signed power of two, in two
// stages: the shift, then the clamp to OUT_W bits. A right shift rounds
// towards minus infinity. Left shifts up to LEFT_MAX are formed exactly and a
// larger one saturates every nonzero value, which is exact whenever LEFT_MAX
// is at least OUT_W - 1 or the amount never exceeds LEFT_MAX.
module sbd_solver_shift #(
    parameter IN_W     = 48,
    parameter OUT_W    = 24,
    parameter AMOUNT_W = 12,
    parameter LEFT_MAX = 24
) (
    input  wire                clk,
    input  wire [    IN_W-1:0] in_i,
    input  wire [    IN_W-1:0] in_q,
    input  wire [AMOUNT_W-1:0] in_amount,
    output reg  [   OUT_W-1:0] out_i,
    output reg  [   OUT_W-1:0] out_q
);

  localparam integer WIDE_W = IN_W + LEFT_MAX;
  localparam integer DROP_MAX_INT = WIDE_W - 1;
  localparam integer LEFT_MAX_INT = LEFT_MAX;
  localparam signed [AMOUNT_W:0] DROP_MAX = DROP_MAX_INT[AMOUNT_W:0];
  localparam signed [AMOUNT_W:0] LEFT_LIMIT = LEFT_MAX_INT[AMOUNT_W:0];

  // Shift, as value * 2^LEFT_MAX shifted right by LEFT_MAX - amount
  wire signed [AMOUNT_W:0] amount = {in_amount[AMOUNT_W-1], in_amount};
  wire signed [AMOUNT_W:0] drop = LEFT_LIMIT - amount;
  wire too_far = amount > LEFT_LIMIT;
  wire [AMOUNT_W:0] drop_used = too_far ? {(AMOUNT_W + 1) {1'b0}} : drop > DROP_MAX ? DROP_MAX : drop;
  wire signed [WIDE_W-1:0] wide_i;
  wire signed [WIDE_W-1:0] wide_q;

  generate
    if (LEFT_MAX > 0) begin : g_left
      assign wide_i = {in_i, {LEFT_MAX{1'b0}}};
      assign wide_q = {in_q, {LEFT_MAX{1'b0}}};
    end else begin : g_right
      assign wide_i = in_i;
      assign wide_q = in_q;
    end
  endgenerate

  reg signed [WIDE_W-1:0] shifted_i_reg;
  reg signed [WIDE_W-1:0] shifted_q_reg;
  reg force_i_reg;
  reg force_q_reg;

  always @(posedge clk) begin
    shifted_i_reg <= wide_i >>> drop_used;
    shifted_q_reg <= wide_q >>> drop_used;
    force_i_reg   <= too_far && in_i != {IN_W{1'b0}};
    force_q_reg   <= too_far && in_q != {IN_W{1'b0}};
  end

  // Clamp
  wire [WIDE_W-OUT_W:0] top_i = shifted_i_reg[WIDE_W-1:OUT_W-1];
  wire [WIDE_W-OUT_W:0] top_q = shifted_q_reg[WIDE_W-1:OUT_W-1];
  wire fits_i = !force_i_reg && (&top_i || ~|top_i);
  wire fits_q = !force_q_reg && (&top_q || ~|top_q);
  wire [OUT_W-1:0] limit_i = {shifted_i_reg[WIDE_W-1], {(OUT_W - 1) {~shifted_i_reg[WIDE_W-1]}}};
  wire [OUT_W-1:0] limit_q = {shifted_q_reg[WIDE_W-1], {(OUT_W - 1) {~shifted_q_reg[WIDE_W-1]}}};

  always @(posedge clk) begin
    out_i <= fits_i ? shifted_i_reg[OUT_W-1:0] : limit_i;
    out_q <= fits_q ? shifted_q_reg[OUT_W-1:0] : limit_q;
  end

endmodule
