`include "sbd_defs.vh"

// Aligned reader. The z and y streams start together, y three samples ahead
// of the Farrow window, so z is delayed by the window fill and the Farrow
// pipeline. The aligned pair feeds the gain and DC fit, and in read mode it is
// scaled by W to give ~y(n) and handed to the valid/ready port through a skid
// buffer. The skid register drives advance, which holds every stream and
// pipeline stage while the port is blocked.
module sbd_reader #(
    parameter COEF_W  = 18,
    parameter VALUE_W = 18,
    parameter SHIFT_W = 6
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      read_mode,
    output wire                      advance,
    input  wire                      z_valid,
    input  wire                      z_last,
    input  wire [`SBD_CSAMPLE_W-1:0] z_sample,
    input  wire                      y_valid,
    input  wire [  2*`SBD_OBS_W-1:0] y_sample,
    input  wire [      4*COEF_W-1:0] coef,
    input  wire [     2*VALUE_W-1:0] dc,
    input  wire [     2*VALUE_W-1:0] recip,
    input  wire [       SHIFT_W-1:0] recip_shift,
    output wire                      aligned_valid,
    output wire [`SBD_CSAMPLE_W-1:0] aligned_z,
    output wire [     2*VALUE_W-1:0] aligned_y,
    output wire                      m_pair_valid,
    input  wire                      m_pair_ready,
    output wire [`SBD_CSAMPLE_W-1:0] m_pair_z,
    output wire [     2*VALUE_W-1:0] m_pair_y,
    output wire                      m_pair_last
);

  localparam integer CSAMPLE_W = `SBD_CSAMPLE_W;

  // Window fill (3) plus the Farrow pipeline (4)
  localparam integer Z_DELAY = 7;

  localparam integer DIFF_W = VALUE_W + 1;
  localparam integer PROD_W = DIFF_W + VALUE_W;
  localparam integer SUM_W = PROD_W + 2;
  localparam signed [VALUE_W-1:0] VALUE_MAX = (1 << (VALUE_W - 1)) - 1;
  localparam signed [VALUE_W-1:0] VALUE_MIN = -(1 << (VALUE_W - 1));
  localparam signed [SUM_W-1:0] SUM_MAX = (1 << (VALUE_W - 1)) - 1;
  localparam signed [SUM_W-1:0] SUM_MIN = -(1 << (VALUE_W - 1));

  // Pair written into the skid or output register: z, ~y, last
  localparam integer PAIR_W = CSAMPLE_W + 2 * VALUE_W + 1;

  genvar part;

  reg skid_valid_reg;
  assign advance = !skid_valid_reg;

  // Interpolation
  wire [2*VALUE_W-1:0] farrow_y;

  sbd_farrow #(
      .TAPS  (4),
      .COEF_W(COEF_W),
      .OUT_W (VALUE_W)
  ) u_farrow (
      .clk       (clk),
      .advance   (advance),
      .in_valid  (y_valid),
      .in_sample (y_sample),
      .coef      (coef),
      .out_sample(farrow_y)
  );

  // z delay
  reg [Z_DELAY-1:0] delay_valid_reg;
  reg [Z_DELAY-1:0] delay_last_reg;
  reg [Z_DELAY*CSAMPLE_W-1:0] delay_z_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      delay_valid_reg <= {Z_DELAY{1'b0}};
    end else if (advance) begin
      delay_valid_reg <= {delay_valid_reg[Z_DELAY-2:0], z_valid};
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      delay_last_reg <= {delay_last_reg[Z_DELAY-2:0], z_last};
      delay_z_reg <= {delay_z_reg[(Z_DELAY-1)*CSAMPLE_W-1:0], z_sample};
    end
  end

  wire stage_valid = delay_valid_reg[Z_DELAY-1];
  wire stage_last = delay_last_reg[Z_DELAY-1];
  wire [CSAMPLE_W-1:0] stage_z = delay_z_reg[(Z_DELAY-1)*CSAMPLE_W+:CSAMPLE_W];

  assign aligned_valid = stage_valid && advance;
  assign aligned_z = stage_z;
  assign aligned_y = farrow_y;

  // Rounding constant 2^(S-1)
  wire [SUM_W-1:0] round_half = (recip_shift == {SHIFT_W{1'b0}}) ? {SUM_W{1'b0}}
      : ({{(SUM_W - 1) {1'b0}}, 1'b1} << (recip_shift - 1'b1));

  // Valid, last and z alongside the scaling stages
  localparam integer SCALE_STAGES = 4;

  reg [SCALE_STAGES-1:0] scale_valid_reg;
  reg [SCALE_STAGES-1:0] scale_last_reg;
  reg [SCALE_STAGES*CSAMPLE_W-1:0] scale_z_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      scale_valid_reg <= {SCALE_STAGES{1'b0}};
    end else if (advance) begin
      scale_valid_reg <= {scale_valid_reg[SCALE_STAGES-2:0], stage_valid && read_mode};
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      scale_last_reg <= {scale_last_reg[SCALE_STAGES-2:0], stage_last};
      scale_z_reg <= {scale_z_reg[(SCALE_STAGES-1)*CSAMPLE_W-1:0], stage_z};
    end
  end

  // Offset, products, sums, shift and clamp
  reg signed [DIFF_W-1:0] diff_reg[0:1];
  reg signed [SUM_W-1:0] prod_reg[0:3];
  reg signed [SUM_W-1:0] sum_reg[0:1];
  reg [2*VALUE_W-1:0] scaled_reg;

  wire signed [VALUE_W-1:0] recip_i = recip[VALUE_W-1:0];
  wire signed [VALUE_W-1:0] recip_q = recip[2*VALUE_W-1:VALUE_W];

  generate
    for (part = 0; part < 2; part = part + 1) begin : g_part
      wire signed [VALUE_W-1:0] y_part = farrow_y[part*VALUE_W+:VALUE_W];
      wire signed [VALUE_W-1:0] dc_part = dc[part*VALUE_W+:VALUE_W];
      wire signed [SUM_W-1:0] shifted = sum_reg[part] >>> recip_shift;
      wire over = (shifted > SUM_MAX);
      wire under = (shifted < SUM_MIN);

      always @(posedge clk) begin
        if (advance) begin
          diff_reg[part] <= y_part - dc_part;
          scaled_reg[part*VALUE_W+:VALUE_W] <= over ? VALUE_MAX : under ? VALUE_MIN
              : shifted[VALUE_W-1:0];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (advance) begin
      prod_reg[0] <= diff_reg[0] * recip_i;
      prod_reg[1] <= diff_reg[1] * recip_q;
      prod_reg[2] <= diff_reg[0] * recip_q;
      prod_reg[3] <= diff_reg[1] * recip_i;
      sum_reg[0]  <= prod_reg[0] - prod_reg[1] + $signed(round_half);
      sum_reg[1]  <= prod_reg[2] + prod_reg[3] + $signed(round_half);
    end
  end

  // Skid buffer
  wire push = scale_valid_reg[SCALE_STAGES-1] && advance;
  wire [PAIR_W-1:0] push_pair = {
    scale_last_reg[SCALE_STAGES-1], scaled_reg, scale_z_reg[(SCALE_STAGES-1)*CSAMPLE_W+:CSAMPLE_W]
  };
  wire pop = m_pair_valid && m_pair_ready;

  reg out_valid_reg;
  reg [PAIR_W-1:0] out_pair_reg;
  reg [PAIR_W-1:0] skid_pair_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg  <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else if (skid_valid_reg) begin
      if (pop) begin
        skid_valid_reg <= 1'b0;
      end
    end else if (push) begin
      out_valid_reg  <= 1'b1;
      skid_valid_reg <= out_valid_reg && !pop;
    end else if (pop) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (skid_valid_reg) begin
      if (pop) begin
        out_pair_reg <= skid_pair_reg;
      end
    end else if (push) begin
      if (out_valid_reg && !pop) begin
        skid_pair_reg <= push_pair;
      end else begin
        out_pair_reg <= push_pair;
      end
    end
  end

  assign m_pair_valid = out_valid_reg;
  assign m_pair_z = out_pair_reg[CSAMPLE_W-1:0];
  assign m_pair_y = out_pair_reg[CSAMPLE_W+:2*VALUE_W];
  assign m_pair_last = out_pair_reg[PAIR_W-1];

endmodule
