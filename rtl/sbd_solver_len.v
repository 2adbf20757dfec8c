// Signed length of a complex value, registered: the bits that the wider of
// the two parts needs in two's complement, 1 for 0 and -1.
module sbd_solver_len #(
    parameter IN_W  = 48,
    parameter LEN_W = 7
) (
    input  wire             clk,
    input  wire [ IN_W-1:0] in_i,
    input  wire [ IN_W-1:0] in_q,
    output reg  [LEN_W-1:0] out_len
);

  reg [LEN_W-1:0] len_i;
  reg [LEN_W-1:0] len_q;
  integer bit_index;

  always @(*) begin
    len_i = 1;
    len_q = 1;
    for (bit_index = 0; bit_index < IN_W - 1; bit_index = bit_index + 1) begin
      if (in_i[bit_index] != in_i[IN_W-1]) begin
        len_i = bit_index[LEN_W-1:0] + 2;
      end
      if (in_q[bit_index] != in_q[IN_W-1]) begin
        len_q = bit_index[LEN_W-1:0] + 2;
      end
    end
  end

  always @(posedge clk) begin
    out_len <= len_i > len_q ? len_i : len_q;
  end

endmodule
