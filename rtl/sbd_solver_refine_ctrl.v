// Sequencer of the conjugate-gradient refinement. It orders the steps, issues
// the vector passes, and forms alpha, beta, the early exit and the unrefined
// error from the inner products with one scalar multiplier and the shared
// rsqrt unit. Scalars are positive floats, a 24-bit mantissa and exponent.
module sbd_solver_refine_ctrl #(
    parameter N = 24
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 clear,
    input  wire                 start,
    input  wire [          4:0] steps,
    input  wire [         31:0] thresh,
    output reg                  done,
    output wire                 active,
    output reg  [         15:0] unrefined_err,
    output reg                  frac_capture,
    // Correlation and substitution engines
    output reg                  corr_start,
    output reg  [          1:0] corr_op,
    input  wire                 corr_done,
    output reg                  sub_start,
    input  wire                 sub_done,
    // Shared reciprocal square root
    output reg                  rsqrt_valid,
    output reg  [         33:0] rsqrt_data,
    input  wire                 rsqrt_done,
    input  wire [         23:0] rsqrt_mant,
    input  wire [          4:0] rsqrt_exp,
    // Vector passes
    output wire                 issuing,
    output wire [$clog2(N)-1:0] index,
    output wire [          2:0] pass,
    output wire                 init,
    output wire                 product,
    output wire                 corr_begin,
    output wire                 r_init,
    output wire                 r_commit,
    output wire                 z_capture,
    output wire                 p_commit,
    output wire [         23:0] alpha_m,
    output wire [         11:0] alpha_e,
    output wire [         23:0] beta_m,
    output wire [         11:0] beta_e,
    output wire                 beta_zero,
    input  wire [         49:0] dot,
    input  wire [         24:0] dot_mant,
    input  wire [          7:0] dot_shift,
    input  wire [         11:0] sigma_base,
    input  wire [         11:0] rho_base
);

  localparam integer PW = 24;
  localparam integer MW = 25;
  localparam integer DOT_W = 50;
  localparam integer SE_W = 12;
  localparam integer LEN_W = 7;
  localparam integer THRESH_W = 32;
  localparam integer ERR_W = 17;

  // Drain of a pass, and the waits for the exponent minimum and the scaling units
  localparam [4:0] DEPTH = 5'd16;
  localparam [2:0] MIN_WAIT = 3'd2;
  localparam [2:0] FRAC_WAIT = 3'd3;
  localparam [2:0] ERR_WAIT = 3'd3;

  // Widths and exponent constants in the types they are used with
  localparam signed [SE_W-1:0] RSQRT_FRAC = 12'sd22;
  localparam signed [SE_W-1:0] S_THRESH = 12'sd32;
  localparam signed [SE_W-1:0] S_ERR = 12'sd16;
  localparam signed [SE_W-1:0] S_PW = 12'sd24;
  localparam signed [SE_W-1:0] S_PW_LOW = 12'sd23;

  localparam [1:0] OP_RESIDUAL = 2'd2;
  localparam [1:0] OP_PRODUCT = 2'd3;
  localparam integer INDEX_W = $clog2(N);
  localparam integer LAST_INT = N - 1;
  localparam [INDEX_W-1:0] LAST = LAST_INT[INDEX_W-1:0];
  localparam signed [SE_W-1:0] SE_ZERO = 0;

  // Passes
  localparam [2:0] P_COPY = 3'd0;
  localparam [2:0] P_LEN = 3'd1;
  localparam [2:0] P_SIGMA = 3'd2;
  localparam [2:0] P_UPDATE = 3'd3;
  localparam [2:0] P_RHO = 3'd4;
  localparam [2:0] P_DIR = 3'd5;
  localparam [2:0] P_OUT = 3'd6;
  localparam [2:0] P_DIFF = 3'd7;

  // States
  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_FRAC = 5'd1;
  localparam [4:0] ST_PASS = 5'd2;
  localparam [4:0] ST_CORR = 5'd3;
  localparam [4:0] ST_CORR_WAIT = 5'd4;
  localparam [4:0] ST_AFTER_LEN = 5'd5;
  localparam [4:0] ST_ALPHA = 5'd6;
  localparam [4:0] ST_ALPHA_INV = 5'd7;
  localparam [4:0] ST_ALPHA_MUL = 5'd8;
  localparam [4:0] ST_ALPHA_SET = 5'd9;
  localparam [4:0] ST_AFTER_UPDATE = 5'd10;
  localparam [4:0] ST_SUB_WAIT = 5'd11;
  localparam [4:0] ST_RHO = 5'd12;
  localparam [4:0] ST_EXIT = 5'd13;
  localparam [4:0] ST_BETA_INV = 5'd14;
  localparam [4:0] ST_BETA_MUL = 5'd15;
  localparam [4:0] ST_BETA_SET = 5'd16;
  localparam [4:0] ST_AFTER_DIR = 5'd17;
  localparam [4:0] ST_ERR = 5'd18;
  localparam [4:0] ST_ERR_D = 5'd19;
  localparam [4:0] ST_ERR_ROOT = 5'd20;
  localparam [4:0] ST_ERR_T = 5'd21;
  localparam [4:0] ST_ERR_MUL = 5'd22;
  localparam [4:0] ST_ERR_OUT = 5'd23;
  localparam [4:0] ST_RSQRT_WAIT = 5'd24;
  localparam [4:0] ST_MUL = 5'd25;
  localparam [4:0] ST_Z_MIN = 5'd26;

  // Control
  reg [4:0] state_reg;
  reg [4:0] after_reg;
  reg [2:0] pass_reg;
  reg [INDEX_W-1:0] issue_reg;
  reg [4:0] drain_reg;
  reg [2:0] wait_reg;
  reg [4:0] step_reg;
  reg init_reg;
  reg product_reg;
  reg last_reg;

  // Scalars, positive, mantissa in [2^23, 2^24)
  reg [PW-1:0] rho_m_reg;
  reg signed [SE_W-1:0] rho_e_reg;
  reg [PW-1:0] rho0_m_reg;
  reg signed [SE_W-1:0] rho0_e_reg;
  reg [PW-1:0] new_m_reg;
  reg signed [SE_W-1:0] new_e_reg;
  reg [PW-1:0] alpha_m_reg;
  reg signed [SE_W-1:0] alpha_e_reg;
  reg [PW-1:0] beta_m_reg;
  reg signed [SE_W-1:0] beta_e_reg;
  reg beta_zero_reg;
  reg [PW-1:0] sq_m_reg;
  reg signed [SE_W-1:0] sq_e_reg;

  assign active = state_reg != ST_IDLE;

  // Pass control
  assign issuing    = state_reg == ST_PASS && drain_reg == 5'd0;
  assign index      = issue_reg;
  assign pass       = pass_reg;
  assign init       = init_reg;
  assign product    = product_reg;
  assign corr_begin = state_reg == ST_CORR;
  assign r_init     = state_reg == ST_AFTER_LEN && init_reg;
  assign r_commit   = state_reg == ST_AFTER_UPDATE;
  assign z_capture  = state_reg == ST_Z_MIN && wait_reg == MIN_WAIT;
  assign p_commit   = state_reg == ST_AFTER_DIR;
  assign alpha_m    = alpha_m_reg;
  assign alpha_e    = alpha_e_reg;
  assign beta_m     = beta_m_reg;
  assign beta_e     = beta_e_reg;
  assign beta_zero  = beta_zero_reg;

  // Scalar multiply, two cycles
  reg [PW-1:0] mul_x_m_reg;
  reg signed [SE_W-1:0] mul_x_e_reg;
  reg [PW-1:0] mul_y_m_reg;
  reg signed [SE_W-1:0] mul_y_e_reg;
  reg [2*PW-1:0] mul_prod_reg;
  reg signed [SE_W-1:0] mul_exp_reg;
  reg err_zero_reg;
  reg err_full_reg;

  always @(posedge clk) begin
    mul_prod_reg <= mul_x_m_reg * mul_y_m_reg;
    mul_exp_reg  <= mul_x_e_reg + mul_y_e_reg;
  end

  wire mul_high = mul_prod_reg[2*PW-1];
  wire [PW-1:0] mul_m = mul_high ? mul_prod_reg[2*PW-1:PW] : mul_prod_reg[2*PW-2:PW-1];
  wire signed [SE_W-1:0] mul_e = mul_exp_reg + (mul_high ? S_PW : S_PW_LOW);

  // Inner product of the last pass as a scalar, captured at the end of the drain
  reg [PW-1:0] dot_m_reg;
  reg signed [SE_W-1:0] dot_norm_reg;
  reg dot_positive_reg;

  wire dot_mant_unused = dot_mant[MW-1];
  wire signed [SE_W-1:0] dot_shift_wide = {{(SE_W - LEN_W - 1) {dot_shift[LEN_W]}}, dot_shift};

  // Threshold as a scalar
  wire [MW-1:0] thresh_mant;
  wire [LEN_W:0] thresh_shift;
  wire signed [SE_W-1:0] thresh_shift_wide = {
    {(SE_W - LEN_W - 1) {thresh_shift[LEN_W]}}, thresh_shift
  };
  wire signed [SE_W-1:0] thresh_norm = -thresh_shift_wide;
  wire [PW-1:0] thresh_m = thresh_mant[PW-1:0];
  wire [MW-1:0] thresh_q_unused;
  wire thresh_mant_unused = thresh_mant[MW-1];
  wire thresh_zero_unused;

  sbd_solver_norm #(
      .IN_W (THRESH_W + 1),
      .OUT_W(MW),
      .LEN_W(LEN_W)
  ) u_thresh_norm (
      .clk      (clk),
      .in_i     ({1'b0, thresh}),
      .in_q     ({(THRESH_W + 1) {1'b0}}),
      .out_i    (thresh_mant),
      .out_q    (thresh_q_unused),
      .out_shift(thresh_shift),
      .out_zero (thresh_zero_unused)
  );

  // Reciprocal square root of a scalar, exponent made even first
  reg [PW-1:0] rs_m_reg;
  reg signed [SE_W-1:0] rs_e_reg;
  reg signed [SE_W-1:0] rs_half_reg;
  reg [1:0] rs_ready_reg;
  wire [MW-1:0] rs_mant;
  wire [LEN_W:0] rs_shift;
  wire signed [SE_W-1:0] rs_norm = {{(SE_W - LEN_W - 1) {rs_shift[LEN_W]}}, rs_shift};
  wire [PW-1:0] rs_y = rs_mant[PW-1:0];
  reg [4:0] rs_exp_reg;
  wire signed [SE_W-1:0] rs_y_e = -rs_half_reg - RSQRT_FRAC - $signed({7'd0, rs_exp_reg}) - rs_norm;
  wire [MW-1:0] rs_q_unused;
  wire rs_zero_unused;
  wire rs_mant_unused = rs_mant[MW-1];

  sbd_solver_norm #(
      .IN_W (MW),
      .OUT_W(MW),
      .LEN_W(LEN_W)
  ) u_rs_norm (
      .clk      (clk),
      .in_i     ({1'b0, rsqrt_mant}),
      .in_q     ({MW{1'b0}}),
      .out_i    (rs_mant),
      .out_q    (rs_q_unused),
      .out_shift(rs_shift),
      .out_zero (rs_zero_unused)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      rs_ready_reg <= 2'b00;
    end else begin
      rs_ready_reg <= {rs_ready_reg[0], rsqrt_done};
    end
  end

  // The unit moves on, so its exponent is kept while the mantissa is normalised
  always @(posedge clk) begin
    if (rsqrt_done) begin
      rs_exp_reg <= rsqrt_exp;
    end
  end

  // Unrefined error as Q0.16, saturated
  reg [MW-1:0] err_in_reg;
  reg signed [SE_W-1:0] err_shift_reg;
  wire [ERR_W-1:0] err_value;
  wire [ERR_W-1:0] err_q_unused;
  wire err_high_unused = err_value[ERR_W-1];

  sbd_solver_shift #(
      .IN_W    (MW),
      .OUT_W   (ERR_W),
      .AMOUNT_W(SE_W),
      .LEFT_MAX(ERR_W)
  ) u_err (
      .clk      (clk),
      .in_i     (err_in_reg),
      .in_q     ({MW{1'b0}}),
      .in_amount(err_shift_reg),
      .out_i    (err_value),
      .out_q    (err_q_unused)
  );

  always @(posedge clk) begin
    err_in_reg    <= {1'b0, mul_m};
    err_shift_reg <= mul_e + S_ERR;
  end

  // Sequencer
  task automatic begin_pass;
    input [2:0] next_pass;
    input [4:0] after;
    begin
      state_reg <= ST_PASS;
      pass_reg  <= next_pass;
      after_reg <= after;
      issue_reg <= {INDEX_W{1'b0}};
      drain_reg <= 5'd0;
    end
  endtask

  task automatic begin_rsqrt;
    input [PW-1:0] mant;
    input signed [SE_W-1:0] exponent;
    input [4:0] after;
    begin
      rs_m_reg    <= mant;
      rs_e_reg    <= exponent;
      after_reg   <= after;
      state_reg   <= ST_RSQRT_WAIT;
      rsqrt_valid <= 1'b1;
    end
  endtask

  task automatic begin_mul;
    input [PW-1:0] x_mant;
    input signed [SE_W-1:0] x_exp;
    input [PW-1:0] y_mant;
    input signed [SE_W-1:0] y_exp;
    input [4:0] after;
    begin
      mul_x_m_reg <= x_mant;
      mul_x_e_reg <= x_exp;
      mul_y_m_reg <= y_mant;
      mul_y_e_reg <= y_exp;
      after_reg   <= after;
      state_reg   <= ST_MUL;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      unrefined_err <= 16'd0;
    end else if (state_reg == ST_ERR_OUT && wait_reg == ERR_WAIT) begin
      if (err_zero_reg) begin
        unrefined_err <= 16'd0;
      end else if (err_full_reg) begin
        unrefined_err <= 16'hFFFF;
      end else begin
        unrefined_err <= err_value[15:0];
      end
    end
  end
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= ST_IDLE;
      done         <= 1'b0;
      corr_start   <= 1'b0;
      sub_start    <= 1'b0;
      frac_capture <= 1'b0;
      rsqrt_valid  <= 1'b0;
      product_reg  <= 1'b0;
    end else begin
      done         <= 1'b0;
      corr_start   <= 1'b0;
      sub_start    <= 1'b0;
      frac_capture <= 1'b0;
      rsqrt_valid  <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg   <= ST_FRAC;
            wait_reg    <= 3'd0;
            init_reg    <= 1'b1;
            product_reg <= 1'b0;
            step_reg    <= 5'd0;
            last_reg    <= 1'b0;
          end
        end
        ST_FRAC: begin
          // x0 must be in place and its exponent minimum formed before F is taken
          wait_reg     <= wait_reg + 1'b1;
          frac_capture <= wait_reg == FRAC_WAIT - 1'b1;
          if (wait_reg == FRAC_WAIT) begin
            begin_pass(P_COPY, ST_CORR);
          end
        end
        ST_PASS: begin
          if (drain_reg != 5'd0) begin
            drain_reg <= drain_reg + 1'b1;
            if (drain_reg == DEPTH) begin
              state_reg        <= after_reg;
              dot_m_reg        <= dot_mant[PW-1:0];
              dot_norm_reg     <= -dot_shift_wide;
              dot_positive_reg <= !dot[DOT_W-1] && dot != {DOT_W{1'b0}};
            end
          end else begin
            issue_reg <= issue_reg + 1'b1;
            if (issue_reg == LAST) begin
              drain_reg <= 5'd1;
            end
          end
        end
        ST_CORR: begin
          corr_start <= 1'b1;
          corr_op    <= init_reg ? OP_RESIDUAL : OP_PRODUCT;
          state_reg  <= ST_CORR_WAIT;
        end
        ST_CORR_WAIT: begin
          if (corr_done) begin
            begin_pass(P_LEN, ST_AFTER_LEN);
          end
        end
        ST_AFTER_LEN: begin
          if (init_reg) begin
            // r0 goes straight into R and the vector file, x unchanged
            alpha_m_reg <= {PW{1'b0}};
            alpha_e_reg <= SE_ZERO;
            begin_pass(P_UPDATE, ST_AFTER_UPDATE);
          end else begin
            begin_pass(P_SIGMA, ST_ALPHA);
          end
        end
        ST_ALPHA: begin
          if (!dot_positive_reg) begin
            begin_pass(P_OUT, ST_ERR);
          end else begin
            // 1 / sigma as rsqrt(sigma)^2
            begin_rsqrt(dot_m_reg, dot_norm_reg + sigma_base, ST_ALPHA_INV);
          end
        end
        ST_ALPHA_INV: begin
          begin_mul(sq_m_reg, sq_e_reg, sq_m_reg, sq_e_reg, ST_ALPHA_MUL);
        end
        ST_ALPHA_MUL: begin
          begin_mul(mul_m, mul_e, rho_m_reg, rho_e_reg, ST_ALPHA_SET);
        end
        ST_ALPHA_SET: begin
          alpha_m_reg <= mul_m;
          alpha_e_reg <= mul_e;
          step_reg    <= step_reg + 1'b1;
          last_reg    <= step_reg + 1'b1 >= steps;
          begin_pass(P_UPDATE, ST_AFTER_UPDATE);
        end
        ST_AFTER_UPDATE: begin
          if (last_reg) begin
            begin_pass(P_OUT, ST_ERR);
          end else begin
            sub_start <= 1'b1;
            state_reg <= ST_SUB_WAIT;
          end
        end
        ST_SUB_WAIT: begin
          if (sub_done) begin
            state_reg <= ST_Z_MIN;
            wait_reg  <= 3'd0;
          end
        end
        ST_Z_MIN: begin
          wait_reg <= wait_reg + 1'b1;
          if (wait_reg == MIN_WAIT) begin
            begin_pass(P_RHO, ST_RHO);
          end
        end
        ST_RHO: begin
          new_m_reg <= dot_m_reg;
          new_e_reg <= dot_norm_reg + rho_base;
          if (!dot_positive_reg) begin
            begin_pass(P_OUT, ST_ERR);
          end else if (init_reg) begin
            rho_m_reg     <= dot_m_reg;
            rho_e_reg     <= dot_norm_reg + rho_base;
            rho0_m_reg    <= dot_m_reg;
            rho0_e_reg    <= dot_norm_reg + rho_base;
            beta_zero_reg <= 1'b1;
            init_reg      <= 1'b0;
            begin_pass(P_DIR, ST_AFTER_DIR);
          end else begin
            // Early exit against thresh 2^-32 r^H z at x0
            begin_mul(thresh_m, thresh_norm - S_THRESH, rho0_m_reg, rho0_e_reg, ST_EXIT);
          end
        end
        ST_EXIT: begin
          if (thresh != 32'd0 && (new_e_reg < mul_e || (new_e_reg == mul_e && new_m_reg < mul_m))) begin
            begin_pass(P_OUT, ST_ERR);
          end else begin
            begin_rsqrt(rho_m_reg, rho_e_reg, ST_BETA_INV);
          end
        end
        ST_BETA_INV: begin
          begin_mul(sq_m_reg, sq_e_reg, sq_m_reg, sq_e_reg, ST_BETA_MUL);
        end
        ST_BETA_MUL: begin
          begin_mul(mul_m, mul_e, new_m_reg, new_e_reg, ST_BETA_SET);
        end
        ST_BETA_SET: begin
          beta_m_reg    <= mul_m;
          beta_e_reg    <= mul_e;
          beta_zero_reg <= 1'b0;
          rho_m_reg     <= new_m_reg;
          rho_e_reg     <= new_e_reg;
          begin_pass(P_DIR, ST_AFTER_DIR);
        end
        ST_AFTER_DIR: begin
          product_reg <= 1'b1;
          state_reg   <= ST_CORR;
        end
        ST_ERR: begin
          // T = |x|^2 kept, D = |x0 - x|^2 next
          new_m_reg    <= dot_m_reg;
          new_e_reg    <= dot_norm_reg;
          err_full_reg <= !dot_positive_reg;
          begin_pass(P_DIFF, ST_ERR_D);
        end
        ST_ERR_D: begin
          err_zero_reg <= !dot_positive_reg;
          wait_reg     <= 3'd0;
          if (!dot_positive_reg || err_full_reg) begin
            state_reg <= ST_ERR_OUT;
          end else begin
            begin_rsqrt(dot_m_reg, dot_norm_reg, ST_ERR_ROOT);
          end
        end
        ST_ERR_ROOT: begin
          // sqrt(D) = D rsqrt(D), then times rsqrt(T)
          begin_mul(sq_m_reg, sq_e_reg, dot_m_reg, dot_norm_reg, ST_ERR_T);
        end
        ST_ERR_T: begin
          mul_x_m_reg <= mul_m;
          mul_x_e_reg <= mul_e;
          begin_rsqrt(new_m_reg, new_e_reg, ST_ERR_MUL);
        end
        ST_ERR_MUL: begin
          mul_y_m_reg <= sq_m_reg;
          mul_y_e_reg <= sq_e_reg;
          after_reg   <= ST_ERR_OUT;
          state_reg   <= ST_MUL;
          wait_reg    <= 3'd0;
        end
        ST_ERR_OUT: begin
          wait_reg <= wait_reg + 1'b1;
          if (wait_reg == ERR_WAIT) begin
            state_reg <= ST_IDLE;
            done      <= 1'b1;
          end
        end
        ST_RSQRT_WAIT: begin
          if (rs_ready_reg[1]) begin
            sq_m_reg  <= rs_y;
            sq_e_reg  <= rs_y_e;
            state_reg <= after_reg;
          end
        end
        ST_MUL: begin
          // Product registered at the end of this cycle
          state_reg <= after_reg;
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  always @(*) begin
    rsqrt_data = rs_e_reg[0] ? {9'd0, rs_m_reg, 1'b0} : {10'd0, rs_m_reg};
  end

  always @(posedge clk) begin
    if (rsqrt_valid) begin
      rs_half_reg <= (rs_e_reg[0] ? rs_e_reg - 1 : rs_e_reg) >>> 1;
    end
  end

endmodule
