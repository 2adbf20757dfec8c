`include "sbd_defs.vh"

// Pipelined CORDIC that turns a picked sample into its excess over the
// threshold, along the sample's angle. We vector the sample onto the X axis,
// subtract K*T of the issuing stage and rotate back with the recorded
// directions, two micro-rotations per pipeline stage. Both CFR stages of a
// chain share it and are told apart by s_sel, which also picks the threshold.
module sbd_cordic #(
    parameter USER_W = 1
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [ `SBD_SAMPLE_W-1:0] thr1,
    input  wire [ `SBD_SAMPLE_W-1:0] thr2,
    input  wire                      s_valid,
    input  wire                      s_sel,
    input  wire [`SBD_CSAMPLE_W-1:0] s_data,
    input  wire [        USER_W-1:0] s_user,
    output wire                      m_valid,
    output wire                      m_sel,
    output wire [ `SBD_CORDIC_W-1:0] m_x,
    output wire [ `SBD_CORDIC_W-1:0] m_y,
    output wire [        USER_W-1:0] m_user
);

  localparam integer SAMPLE_W = `SBD_SAMPLE_W;
  localparam integer W = `SBD_CORDIC_W;
  localparam integer GUARD = `SBD_CORDIC_GUARD;
  localparam integer STEPS = 2;
  localparam integer ROUNDS = `SBD_CORDIC_ITER / STEPS;
  localparam integer EXT_W = W - SAMPLE_W - GUARD;

  // Pipe positions: 0 pre-flip, 1..ROUNDS vectoring, SUB_POS excess,
  // then ROUNDS rotation positions and the un-flip at OUT_POS
  localparam integer SUB_POS = ROUNDS + 1;
  localparam integer OUT_POS = SUB_POS + ROUNDS + 1;
  localparam integer DEPTH = OUT_POS + 1;

  // K*T in the units of X
  localparam integer KQ_W = 17;
  localparam integer KQ_FRAC = 16;
  localparam integer KT_SHIFT = KQ_FRAC - GUARD;
  localparam integer KT_PROD_W = SAMPLE_W + KQ_W;
  localparam integer KT_W = KT_PROD_W - KT_SHIFT;
  localparam [KQ_W-1:0] KQ = `SBD_CORDIC_KQ;
  localparam [KT_PROD_W-1:0] KT_HALF = {{(KT_PROD_W - 1) {1'b0}}, 1'b1} << (KT_SHIFT - 1);

  // A direction pair is made in vectoring round r and used in rotation
  // round r, which is ROUNDS + 1 positions later
  localparam integer DIR_LEN = ROUNDS + 1;

  // Side band: select and user
  localparam integer SIDE_W = 1 + USER_W;

  integer                                pos;

  reg         [               DEPTH-1:0] valid_reg;
  reg         [        DEPTH*SIDE_W-1:0] side_reg;
  reg         [             OUT_POS-1:0] flip_reg;
  reg         [        (ROUNDS+1)*W-1:0] vec_x_reg;
  reg         [            ROUNDS*W-1:0] vec_y_reg;
  reg         [        (ROUNDS+1)*W-1:0] rot_x_reg;
  reg         [            ROUNDS*W-1:0] rot_y_reg;
  reg         [ROUNDS*DIR_LEN*STEPS-1:0] dir_reg;
  reg signed  [                   W-1:0] out_x_reg;
  reg signed  [                   W-1:0] out_y_reg;
  reg         [           KT_PROD_W-1:0] kt1_prod_reg;
  reg         [           KT_PROD_W-1:0] kt2_prod_reg;
  reg         [                KT_W-1:0] kt1_reg;
  reg         [                KT_W-1:0] kt2_reg;

  wire        [        (ROUNDS+1)*W-1:0] vec_x_next;
  wire        [            ROUNDS*W-1:0] vec_y_next;
  wire        [        (ROUNDS+1)*W-1:0] rot_x_next;
  wire        [            ROUNDS*W-1:0] rot_y_next;
  wire        [        ROUNDS*STEPS-1:0] dir_next;

  // Pre-flip into the right half plane
  wire signed [            SAMPLE_W-1:0] in_i = s_data[SAMPLE_W-1:0];
  wire signed [            SAMPLE_W-1:0] in_q = s_data[2*SAMPLE_W-1:SAMPLE_W];
  wire signed [                   W-1:0] in_x = {{EXT_W{in_i[SAMPLE_W-1]}}, in_i, {GUARD{1'b0}}};
  wire signed [                   W-1:0] in_y = {{EXT_W{in_q[SAMPLE_W-1]}}, in_q, {GUARD{1'b0}}};
  wire                                   in_flip = in_i[SAMPLE_W-1];

  assign vec_x_next[W-1:0] = in_flip ? -in_x : in_x;
  assign vec_y_next[W-1:0] = in_flip ? -in_y : in_y;

  // Vectoring
  genvar r;
  generate
    for (r = 0; r < ROUNDS; r = r + 1) begin : g_vec
      localparam integer SHIFT = STEPS * r;
      wire signed [W-1:0] x_in = vec_x_reg[r*W+:W];
      wire signed [W-1:0] y_in = vec_y_reg[r*W+:W];
      wire dir_first = ~y_in[W-1];
      wire signed [W-1:0] x_mid = dir_first ? x_in + (y_in >>> SHIFT) : x_in - (y_in >>> SHIFT);
      wire signed [W-1:0] y_mid = dir_first ? y_in - (x_in >>> SHIFT) : y_in + (x_in >>> SHIFT);
      wire dir_second = ~y_mid[W-1];

      assign vec_x_next[(r+1)*W+:W] = dir_second ? x_mid + (y_mid >>> (SHIFT + 1))
                                                 : x_mid - (y_mid >>> (SHIFT + 1));
      assign dir_next[r*STEPS+:STEPS] = {dir_second, dir_first};

      // Y after the last round is not needed
      if (r < ROUNDS - 1) begin : g_y
        assign vec_y_next[(r+1)*W+:W] = dir_second ? y_mid - (x_mid >>> (SHIFT + 1))
                                                   : y_mid + (x_mid >>> (SHIFT + 1));
      end
    end
  endgenerate

  // Excess over K*T, clamped at zero
  wire sub_sel = side_reg[(SUB_POS-1)*SIDE_W];
  wire signed [W-1:0] sub_x = vec_x_reg[ROUNDS*W+:W];
  wire signed [W-1:0] sub_kt = {{(W - KT_W) {1'b0}}, sub_sel ? kt2_reg : kt1_reg};
  wire signed [W-1:0] sub_diff = sub_x - sub_kt;

  assign rot_x_next[W-1:0] = sub_diff[W-1] ? {W{1'b0}} : sub_diff;

  // Rotation back from (E, 0)
  generate
    for (r = 0; r < ROUNDS; r = r + 1) begin : g_rot
      localparam integer SHIFT = STEPS * r;
      wire [STEPS-1:0] dir = dir_reg[(r*DIR_LEN+DIR_LEN-1)*STEPS+:STEPS];
      wire signed [W-1:0] x_in = rot_x_reg[r*W+:W];
      wire signed [W-1:0] y_in;
      wire signed [W-1:0] x_mid = dir[0] ? x_in - (y_in >>> SHIFT) : x_in + (y_in >>> SHIFT);
      wire signed [W-1:0] y_mid = dir[0] ? y_in + (x_in >>> SHIFT) : y_in - (x_in >>> SHIFT);

      if (r == 0) begin : g_first
        assign y_in = {W{1'b0}};
      end else begin : g_next
        assign y_in = rot_y_reg[(r-1)*W+:W];
      end

      assign rot_x_next[(r+1)*W+:W] = dir[1] ? x_mid - (y_mid >>> (SHIFT + 1))
                                             : x_mid + (y_mid >>> (SHIFT + 1));
      assign rot_y_next[r*W+:W] = dir[1] ? y_mid + (x_mid >>> (SHIFT + 1))
                                         : y_mid - (x_mid >>> (SHIFT + 1));
    end
  endgenerate

  // Un-flip
  wire out_flip = flip_reg[OUT_POS-1];
  wire signed [W-1:0] last_x = rot_x_reg[ROUNDS*W+:W];
  wire signed [W-1:0] last_y = rot_y_reg[(ROUNDS-1)*W+:W];

  // K*T per stage, from the quasi-static thresholds
  wire [KT_PROD_W-1:0] kt1_sum = kt1_prod_reg + KT_HALF;
  wire [KT_PROD_W-1:0] kt2_sum = kt2_prod_reg + KT_HALF;
  wire [KT_SHIFT-1:0] kt1_frac_unused = kt1_sum[KT_SHIFT-1:0];
  wire [KT_SHIFT-1:0] kt2_frac_unused = kt2_sum[KT_SHIFT-1:0];

  always @(posedge clk) begin
    kt1_prod_reg <= {{KQ_W{1'b0}}, thr1} * {{SAMPLE_W{1'b0}}, KQ};
    kt2_prod_reg <= {{KQ_W{1'b0}}, thr2} * {{SAMPLE_W{1'b0}}, KQ};
    kt1_reg <= kt1_sum[KT_PROD_W-1:KT_SHIFT];
    kt2_reg <= kt2_sum[KT_PROD_W-1:KT_SHIFT];
  end

  // Valid bits
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {DEPTH{1'b0}};
    end else begin
      valid_reg <= {valid_reg[DEPTH-2:0], s_valid};
    end
  end

  // Datapath
  always @(posedge clk) begin
    side_reg  <= {side_reg[(DEPTH-1)*SIDE_W-1:0], s_user, s_sel};
    flip_reg  <= {flip_reg[OUT_POS-2:0], in_flip};

    vec_x_reg <= vec_x_next;
    vec_y_reg <= vec_y_next;
    rot_x_reg <= rot_x_next;
    rot_y_reg <= rot_y_next;

    for (pos = 0; pos < ROUNDS; pos = pos + 1) begin
      dir_reg[pos*DIR_LEN*STEPS+:DIR_LEN*STEPS] <= {
        dir_reg[pos*DIR_LEN*STEPS+:(DIR_LEN-1)*STEPS], dir_next[pos*STEPS+:STEPS]
      };
    end

    out_x_reg <= out_flip ? -last_x : last_x;
    out_y_reg <= out_flip ? -last_y : last_y;
  end

  assign m_valid = valid_reg[DEPTH-1];
  assign m_sel = side_reg[(DEPTH-1)*SIDE_W];
  assign m_user = side_reg[(DEPTH-1)*SIDE_W+1+:USER_W];
  assign m_x = out_x_reg;
  assign m_y = out_y_reg;

endmodule
