`include "sbd_defs.vh"

// Steadiness check of a VERIFY pass. We sum g_k = conj(x)·(ỹ - x) and
// X_k = |x|^2 over each segment of 256 samples, then test
// 2^32·|g_k|^2 > (rho·X_k)^2 exactly with one shift-and-add multiplier while
// the next segment accumulates. The test takes 161 cycles and a segment at
// least 512, so a segment never waits for the one before.
module sbd_corr_steady #(
    parameter SUM_W = 41
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                start,
    input  wire        [`SBD_STEADY_RHO_W-1:0] rho,
    input  wire signed [            SUM_W-1:0] sum_re,
    input  wire signed [            SUM_W-1:0] sum_im,
    input  wire                                tag_power,
    input  wire                                tag_gain,
    output wire                                busy,
    output wire                                unsteady
);

  localparam integer SEGMENT_LOG2 = `SBD_SEGMENT_LOG2;
  localparam integer G_W = `SBD_STEADY_G_W;
  localparam integer X_W = `SBD_STEADY_X_W;
  localparam integer RHO_W = `SBD_STEADY_RHO_W;
  localparam integer POWER_W = 32;
  localparam integer T_W = X_W + RHO_W;
  localparam integer P_W = 2 * T_W;
  localparam integer L_W = 2 * G_W;
  localparam integer CMP_W = L_W + 2 * RHO_W;
  localparam integer STEP_W = 6;

  // Test phases
  localparam [2:0] T_IDLE = 3'd0;
  localparam [2:0] T_SQUARE_RE = 3'd1;
  localparam [2:0] T_SQUARE_IM = 3'd2;
  localparam [2:0] T_SCALE = 3'd3;
  localparam [2:0] T_SQUARE_SCALED = 3'd4;
  localparam [2:0] T_COMPARE = 3'd5;

  localparam [STEP_W-1:0] G_STEPS = G_W[STEP_W-1:0];
  localparam [STEP_W-1:0] RHO_STEPS = RHO_W[STEP_W-1:0];
  localparam [STEP_W-1:0] T_STEPS = T_W[STEP_W-1:0];
  localparam [SEGMENT_LOG2-1:0] LAST_SAMPLE = {SEGMENT_LOG2{1'b1}};

  function automatic [G_W-1:0] magnitude;
    input signed [G_W-1:0] value;
    begin
      magnitude = value[G_W-1] ? -value : value;
    end
  endfunction

  // Segment sums
  reg [RHO_W-1:0] rho_reg;
  reg signed [G_W-1:0] g_re_reg;
  reg signed [G_W-1:0] g_im_reg;
  reg [X_W-1:0] x_reg;
  reg [SEGMENT_LOG2-1:0] count_reg;

  wire signed [G_W-1:0] g_re_next = g_re_reg + {{(G_W - SUM_W) {sum_re[SUM_W-1]}}, sum_re};
  wire signed [G_W-1:0] g_im_next = g_im_reg + {{(G_W - SUM_W) {sum_im[SUM_W-1]}}, sum_im};
  wire [X_W-1:0] power = {{(X_W - POWER_W) {1'b0}}, sum_im[POWER_W-1:0]};
  wire segment_end = tag_gain && count_reg == LAST_SAMPLE;

  // |x|^2 is never negative and below 2^32, so the upper bits of the sum are zero here
  wire unused_power = &{1'b0, sum_im[SUM_W-1:POWER_W]};

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {SEGMENT_LOG2{1'b0}};
    end else if (start) begin
      count_reg <= {SEGMENT_LOG2{1'b0}};
    end else if (tag_gain) begin
      count_reg <= count_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      rho_reg  <= rho;
      g_re_reg <= {G_W{1'b0}};
      g_im_reg <= {G_W{1'b0}};
      x_reg    <= {X_W{1'b0}};
    end else begin
      if (tag_power) begin
        x_reg <= x_reg + power;
      end
      if (segment_end) begin
        g_re_reg <= {G_W{1'b0}};
        g_im_reg <= {G_W{1'b0}};
        x_reg    <= {X_W{1'b0}};
      end else if (tag_gain) begin
        g_re_reg <= g_re_next;
        g_im_reg <= g_im_next;
      end
    end
  end

  // Test of a finished segment: |g|^2, then rho·X, then its square
  reg [2:0] phase_reg;
  reg [STEP_W-1:0] steps_reg;
  reg [P_W-1:0] multiplicand_reg;
  reg [T_W-1:0] multiplier_reg;
  reg [P_W-1:0] acc_reg;
  reg [G_W-1:0] g_im_held_reg;
  reg [X_W-1:0] x_held_reg;
  reg [L_W-1:0] gain_power_reg;
  reg unsteady_reg;

  wire [P_W-1:0] acc_next = acc_reg + (multiplier_reg[0] ? multiplicand_reg : {P_W{1'b0}});
  wire last_step = steps_reg == {{(STEP_W - 1) {1'b0}}, 1'b1};
  wire [G_W-1:0] g_re_size = magnitude(g_re_next);
  wire [G_W-1:0] g_im_size = magnitude(g_im_next);
  wire [T_W-1:0] scaled = acc_next[T_W-1:0];
  wire [CMP_W-1:0] left_side = {gain_power_reg, {(2 * RHO_W) {1'b0}}};
  wire [CMP_W-1:0] right_side = {{(CMP_W - P_W) {1'b0}}, acc_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg    <= T_IDLE;
      unsteady_reg <= 1'b0;
    end else if (start) begin
      phase_reg    <= T_IDLE;
      unsteady_reg <= 1'b0;
    end else begin
      case (phase_reg)
        T_IDLE: begin
          if (segment_end && rho_reg != {RHO_W{1'b0}}) begin
            phase_reg <= T_SQUARE_RE;
          end
        end
        T_SQUARE_RE: begin
          if (last_step) begin
            phase_reg <= T_SQUARE_IM;
          end
        end
        T_SQUARE_IM: begin
          if (last_step) begin
            phase_reg <= T_SCALE;
          end
        end
        T_SCALE: begin
          if (last_step) begin
            phase_reg <= T_SQUARE_SCALED;
          end
        end
        T_SQUARE_SCALED: begin
          if (last_step) begin
            phase_reg <= T_COMPARE;
          end
        end
        T_COMPARE: begin
          phase_reg <= T_IDLE;
          if (left_side > right_side) begin
            unsteady_reg <= 1'b1;
          end
        end
        default: phase_reg <= T_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    multiplicand_reg <= multiplicand_reg << 1;
    multiplier_reg   <= multiplier_reg >> 1;
    acc_reg          <= acc_next;
    steps_reg        <= steps_reg - 1'b1;
    if (phase_reg == T_IDLE) begin
      multiplicand_reg <= {{(P_W - G_W) {1'b0}}, g_re_size};
      multiplier_reg   <= {{(T_W - G_W) {1'b0}}, g_re_size};
      acc_reg          <= {P_W{1'b0}};
      steps_reg        <= G_STEPS;
      g_im_held_reg    <= g_im_size;
      x_held_reg       <= x_reg;
    end else if (last_step && phase_reg == T_SQUARE_RE) begin
      multiplicand_reg <= {{(P_W - G_W) {1'b0}}, g_im_held_reg};
      multiplier_reg   <= {{(T_W - G_W) {1'b0}}, g_im_held_reg};
      steps_reg        <= G_STEPS;
    end else if (last_step && phase_reg == T_SQUARE_IM) begin
      gain_power_reg   <= acc_next[L_W-1:0];
      multiplicand_reg <= {{(P_W - X_W) {1'b0}}, x_held_reg};
      multiplier_reg   <= {{(T_W - RHO_W) {1'b0}}, rho_reg};
      acc_reg          <= {P_W{1'b0}};
      steps_reg        <= RHO_STEPS;
    end else if (last_step && phase_reg == T_SCALE) begin
      multiplicand_reg <= {{(P_W - T_W) {1'b0}}, scaled};
      multiplier_reg   <= scaled;
      acc_reg          <= {P_W{1'b0}};
      steps_reg        <= T_STEPS;
    end
  end

  assign busy     = count_reg != {SEGMENT_LOG2{1'b0}} || phase_reg != T_IDLE;
  assign unsteady = unsteady_reg;

endmodule
