// A unit that answers within ANSWER cycles of its start
module fv_unit #(
    parameter int ANSWER = 4
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic done
);

  logic busy;
  logic [7:0] age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      age  <= '0;
    end else if (start) begin
      busy <= 1'b1;
      age  <= 8'd1;
    end else if (done) begin
      busy <= 1'b0;
    end else if (busy && age != 8'hFF) begin
      age <= age + 8'd1;
    end
  end

  always_comb begin
    if (rst_n && done) assume (busy && !start);
    if (rst_n && busy && !start && age >= 8'(ANSWER)) assume (done);
  end

endmodule
