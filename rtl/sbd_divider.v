// Restoring fraction divider, one quotient bit a clock
module sbd_divider #(
    parameter WIDTH   = 46,
    parameter QUOT_W  = 17,
    parameter COUNT_W = 5
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               start,
    input  wire [COUNT_W-1:0] bits,
    input  wire [  WIDTH-1:0] num,
    input  wire [  WIDTH-1:0] den,
    output wire               busy,
    output wire               done,
    output wire [ QUOT_W-1:0] quotient
);

  // The caller guarantees num < den, so every quotient bit is a fraction bit
  // and the result is floor(num * 2^bits / den).
  reg busy_reg;
  reg done_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [WIDTH-1:0] rem_reg;
  reg [WIDTH-1:0] den_reg;
  reg [QUOT_W-1:0] quot_reg;

  wire [WIDTH:0] trial = {rem_reg, 1'b0} - {1'b0, den_reg};
  wire fits = !trial[WIDTH];

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b0;
      done_reg  <= 1'b0;
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      done_reg <= busy_reg && (count_reg == 1);
      if (start) begin
        busy_reg  <= 1'b1;
        count_reg <= bits;
      end else if (busy_reg) begin
        count_reg <= count_reg - 1'b1;
        if (count_reg == 1) begin
          busy_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      rem_reg  <= num;
      den_reg  <= den;
      quot_reg <= {QUOT_W{1'b0}};
    end else if (busy_reg) begin
      rem_reg  <= fits ? trial[WIDTH-1:0] : {rem_reg[WIDTH-2:0], 1'b0};
      quot_reg <= {quot_reg[QUOT_W-2:0], fits};
    end
  end

  assign busy = busy_reg;
  assign done = done_reg;
  assign quotient = quot_reg;

endmodule
