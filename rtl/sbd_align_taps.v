// Farrow taps of the alignment from the fractional delay mu, in seven steps
module sbd_align_taps #(
    parameter COEF_W = 18
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                run,
    input  wire [         2:0] step,
    input  wire [        15:0] mu,
    output wire [4*COEF_W-1:0] coef
);

  localparam integer T_W = 19;
  localparam integer TP_W = 35;
  localparam integer TQ_W = TP_W - 8;
  localparam integer TX_W = TQ_W + T_W;
  localparam integer TY_W = 28;
  localparam integer TZ_W = TY_W + 24;
  localparam signed [T_W-1:0] T_ONE = 1 << 16;
  localparam signed [T_W-1:0] T_TWO = 1 << 17;
  localparam signed [23:0] SIXTH = 24'sd2796203;

  localparam signed [TP_W-1:0] TP_HALF = 1 << 7;
  localparam signed [TX_W-1:0] TX_HALF16 = 1 << 15;
  localparam signed [TX_W-1:0] TX_HALF25 = 1 << 24;
  localparam signed [TZ_W-1:0] TZ_HALF = {{(TZ_W - 32) {1'b0}}, 1'b1, 31'd0};

  reg [4*COEF_W-1:0] coef_reg;
  reg signed [T_W-1:0] t_reg;
  reg signed [T_W-1:0] t_minus1_reg;
  reg signed [T_W-1:0] t_plus1_reg;
  reg signed [T_W-1:0] t_minus2_reg;
  reg signed [T_W-1:0] two_minus_t_reg;
  reg signed [TP_W-1:0] tp_a_reg;
  reg signed [TP_W-1:0] tp_b_reg;
  reg signed [TP_W-1:0] tp_c_reg;
  reg signed [TQ_W-1:0] tq_a_reg;
  reg signed [TQ_W-1:0] tq_b_reg;
  reg signed [TQ_W-1:0] tq_c_reg;
  reg signed [TX_W-1:0] tx_reg[0:3];
  reg signed [TY_W-1:0] ty_m1_reg;
  reg signed [TY_W-1:0] ty_2_reg;
  reg signed [TZ_W-1:0] tz_m1_reg;
  reg signed [TZ_W-1:0] tz_2_reg;
  reg signed [COEF_W-1:0] tap0_reg;
  reg signed [COEF_W-1:0] tap1_reg;

  // Rounding drops the low bits, and the taps are far inside the kept range
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [TP_W-1:0] tp_a_round = tp_a_reg + TP_HALF;
  wire signed [TP_W-1:0] tp_b_round = tp_b_reg + TP_HALF;
  wire signed [TP_W-1:0] tp_c_round = tp_c_reg + TP_HALF;
  wire signed [TX_W-1:0] tx_m1_round = tx_reg[0] + TX_HALF16;
  wire signed [TX_W-1:0] tx_0_round = tx_reg[1] + TX_HALF25;
  wire signed [TX_W-1:0] tx_1_round = tx_reg[2] + TX_HALF25;
  wire signed [TX_W-1:0] tx_2_round = tx_reg[3] + TX_HALF16;
  wire signed [TZ_W-1:0] tz_m1_round = tz_m1_reg + TZ_HALF;
  wire signed [TZ_W-1:0] tz_2_round = tz_2_reg + TZ_HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  // Products of two factors, rounded to Q.24, times a third factor, then the
  // two sixths by a constant
  // The taps are readable from reset, so they are reset like the other results
  always @(posedge clk) begin
    if (!rst_n) begin
      coef_reg <= {4 * COEF_W{1'b0}};
    end else if (run) begin
      case (step)
        3'd0: begin
          t_reg <= $signed({3'b000, mu});
          t_minus1_reg <= $signed({3'b000, mu}) - T_ONE;
          t_plus1_reg <= $signed({3'b000, mu}) + T_ONE;
          t_minus2_reg <= $signed({3'b000, mu}) - T_TWO;
          two_minus_t_reg <= T_TWO - $signed({3'b000, mu});
        end
        3'd1: begin
          tp_a_reg <= t_reg * t_minus1_reg;
          tp_b_reg <= t_plus1_reg * t_minus1_reg;
          tp_c_reg <= t_reg * t_plus1_reg;
        end
        3'd2: begin
          tq_a_reg <= tp_a_round[TP_W-1:8];
          tq_b_reg <= tp_b_round[TP_W-1:8];
          tq_c_reg <= tp_c_round[TP_W-1:8];
        end
        3'd3: begin
          tx_reg[0] <= tq_a_reg * two_minus_t_reg;
          tx_reg[1] <= tq_b_reg * t_minus2_reg;
          tx_reg[2] <= tq_c_reg * two_minus_t_reg;
          tx_reg[3] <= tq_a_reg * t_plus1_reg;
        end
        3'd4: begin
          ty_m1_reg <= tx_m1_round[16+:TY_W];
          ty_2_reg  <= tx_2_round[16+:TY_W];
          tap0_reg  <= tx_0_round[25+:COEF_W];
          tap1_reg  <= tx_1_round[25+:COEF_W];
        end
        3'd5: begin
          tz_m1_reg <= ty_m1_reg * SIXTH;
          tz_2_reg  <= ty_2_reg * SIXTH;
        end
        default: begin
          coef_reg[0*COEF_W+:COEF_W] <= tz_m1_round[32+:COEF_W];
          coef_reg[1*COEF_W+:COEF_W] <= tap0_reg;
          coef_reg[2*COEF_W+:COEF_W] <= tap1_reg;
          coef_reg[3*COEF_W+:COEF_W] <= tz_2_round[32+:COEF_W];
        end
      endcase
    end
  end

  assign coef = coef_reg;

endmodule
