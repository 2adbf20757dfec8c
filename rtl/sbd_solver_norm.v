// Normalisation of a complex value to an OUT_W-bit mantissa, in two stages:
// the signed length of the wider part, then the shift. The mantissa is the
// value times 2^shift with shift = OUT_W - length, so the wider part fills
// exactly OUT_W bits and a right shift rounds towards minus infinity.
module sbd_solver_norm #(
    parameter IN_W  = 48,
    parameter OUT_W = 28,
    parameter LEN_W = 7
) (
    input  wire             clk,
    input  wire [ IN_W-1:0] in_i,
    input  wire [ IN_W-1:0] in_q,
    output reg  [OUT_W-1:0] out_i,
    output reg  [OUT_W-1:0] out_q,
    output reg  [  LEN_W:0] out_shift,
    output reg              out_zero
);

  localparam integer WIDE_W = IN_W + OUT_W;
  localparam integer OUT_INT = OUT_W;
  localparam [LEN_W:0] OUT_LEN = OUT_INT[LEN_W:0];

  // Length
  wire [LEN_W-1:0] len;
  reg signed [IN_W-1:0] value_i_reg;
  reg signed [IN_W-1:0] value_q_reg;
  reg zero_reg;

  sbd_solver_len #(
      .IN_W (IN_W),
      .LEN_W(LEN_W)
  ) u_len (
      .clk    (clk),
      .in_i   (in_i),
      .in_q   (in_q),
      .out_len(len)
  );

  always @(posedge clk) begin
    value_i_reg <= in_i;
    value_q_reg <= in_q;
    zero_reg    <= in_i == {IN_W{1'b0}} && in_q == {IN_W{1'b0}};
  end

  // Shift, as value * 2^OUT_W shifted right by the length
  wire signed [WIDE_W-1:0] wide_i = {value_i_reg, {OUT_W{1'b0}}};
  wire signed [WIDE_W-1:0] wide_q = {value_q_reg, {OUT_W{1'b0}}};
  wire signed [WIDE_W-1:0] shifted_i = wide_i >>> len;
  wire signed [WIDE_W-1:0] shifted_q = wide_q >>> len;
  wire [2*IN_W-1:0] shifted_high_unused = {shifted_i[WIDE_W-1:OUT_W], shifted_q[WIDE_W-1:OUT_W]};

  always @(posedge clk) begin
    out_i     <= shifted_i[OUT_W-1:0];
    out_q     <= shifted_q[OUT_W-1:0];
    out_shift <= OUT_LEN - {1'b0, len};
    out_zero  <= zero_reg;
  end

endmodule
