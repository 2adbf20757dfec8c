// Step control of the solver. One state machine walks the Cholesky rows, the
// forward and back substitutions and the damped update, and issues one MAC
// operation a cycle with its operand selects and result tag. It also keeps
// the pivot reciprocals, one per row, for the substitutions. During the
// refinement it waits and runs a substitution whenever the refinement asks.
module sbd_solver_ctrl #(
    parameter N           = 24,
    parameter ADDR_W      = 9,
    parameter EXP_W       = 9,
    parameter TAG_W       = 17,
    parameter RECIP_W     = 17,
    parameter RSQRT_EXP_W = 5
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   start,
    input  wire [            4:0] refine_steps,
    output wire                   busy,
    output reg                    done,
    output reg                    pivot_fail,
    // Refinement
    output reg                    refine_start,
    input  wire                   refine_done,
    input  wire                   sub_start,
    output reg                    sub_done,
    output reg                    x0_capture,
    // Load unit
    output wire                   load_start,
    input  wire                   load_busy,
    input  wire                   load_done,
    input  wire                   load_fail,
    // Issue
    output reg                    issue_valid,
    output reg  [            2:0] issue_a_sel,
    output reg  [            2:0] issue_b_sel,
    output reg                    issue_conj,
    output reg                    issue_negate,
    output reg                    issue_first,
    output reg                    issue_last,
    output reg                    issue_cache_wr,
    output reg  [            4:0] issue_index,
    output reg  [      TAG_W-1:0] issue_tag,
    output reg                    ram_rd_en,
    output reg  [     ADDR_W-1:0] ram_rd_addr,
    // Pipeline and results
    input  wire                   pipe_busy,
    input  wire                   factor_busy,
    input  wire                   update_busy,
    input  wire                   mac_out_valid,
    input  wire                   pivot_valid,
    input  wire                   pivot_bad,
    input  wire                   vec_write,
    input  wire                   rsqrt_valid,
    input  wire [    RECIP_W-1:0] recip_new,
    input  wire [RSQRT_EXP_W-1:0] rsqrt_exp,
    // Vector unit
    input  wire [      EXP_W-1:0] row_exp,
    input  wire [      EXP_W-1:0] result_exp,
    input  wire                   result_zero,
    output wire [            4:0] row_index,
    output reg  [      EXP_W-1:0] block,
    output reg  [    RECIP_W-1:0] recip,
    output reg  [RSQRT_EXP_W-1:0] recip_shift,
    output wire                   sub_wait,
    output wire                   sub_norm
);

  localparam integer ENTRIES = N * (N + 1) / 2;
  localparam integer LAST_ADDR_STEP_INT = N - 1;
  localparam integer LAST_BASE_INT = ENTRIES - 1;
  localparam [ADDR_W-1:0] LAST_ADDR_STEP = LAST_ADDR_STEP_INT[ADDR_W-1:0];
  localparam [ADDR_W-1:0] LAST_BASE = LAST_BASE_INT[ADDR_W-1:0];
  localparam [4:0] LAST = N - 1;
  localparam [EXP_W-1:0] EXP_ZERO = {1'b0, {(EXP_W - 1) {1'b1}}};

  // States
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_LOAD = 4'd1;
  localparam [3:0] ST_CHOL = 4'd2;
  localparam [3:0] ST_PIVOT = 4'd3;
  localparam [3:0] ST_SCALE = 4'd4;
  localparam [3:0] ST_DRAIN = 4'd5;
  localparam [3:0] ST_SUB_START = 4'd6;
  localparam [3:0] ST_SUB_SUM = 4'd7;
  localparam [3:0] ST_SUB_WAIT = 4'd8;
  localparam [3:0] ST_SUB_NORM = 4'd9;
  localparam [3:0] ST_SUB_SCALE = 4'd10;
  localparam [3:0] ST_UPDATE = 4'd11;
  localparam [3:0] ST_REFINE = 4'd12;
  localparam [3:0] ST_FINISH = 4'd14;

  // Operand sources
  localparam [2:0] A_ZERO = 3'd0;
  localparam [2:0] A_RAM = 3'd1;
  localparam [2:0] A_VEC = 3'd2;
  localparam [2:0] A_TBUF = 3'd3;
  localparam [2:0] A_SUM = 3'd4;
  localparam [2:0] A_MU_HIGH = 3'd5;
  localparam [2:0] A_MU_LOW = 3'd6;
  localparam [2:0] B_ONE = 3'd0;
  localparam [2:0] B_RAM = 3'd1;
  localparam [2:0] B_CACHE = 3'd2;
  localparam [2:0] B_VEC = 3'd3;
  localparam [2:0] B_RECIP = 3'd4;
  localparam [2:0] B_MU = 3'd5;

  // Result kinds
  localparam [2:0] K_PIVOT = 3'd0;
  localparam [2:0] K_OFF = 3'd1;
  localparam [2:0] K_FACTOR = 3'd2;
  localparam [2:0] K_SUM = 3'd3;
  localparam [2:0] K_VEC = 3'd4;
  localparam [2:0] K_MU_HIGH = 3'd5;
  localparam [2:0] K_MU_LOW = 3'd6;

  reg [3:0] state_reg;
  reg fail_reg;
  reg refine_pass_reg;

  // Sequencer counters
  reg [4:0] row_reg;
  reg [4:0] col_reg;
  reg [4:0] k_reg;
  reg head_reg;
  reg backward_reg;
  reg [ADDR_W-1:0] base_reg;
  reg [ADDR_W-1:0] col_addr_reg;
  reg [ADDR_W-1:0] row_addr_reg;
  reg recip_ready_reg;
  reg signed [EXP_W-1:0] run_min_reg;
  reg [RECIP_W-1:0] recip_mant_reg[0:N-1];
  reg [RSQRT_EXP_W-1:0] recip_exp_reg[0:N-1];

  wire [4:0] next_row = row_reg + 1'b1;
  wire [4:0] prev_row = row_reg - 1'b1;
  wire [ADDR_W-1:0] row_span = N[ADDR_W-1:0] - {{(ADDR_W - 5) {1'b0}}, row_reg};
  wire [ADDR_W-1:0] column_step = LAST_ADDR_STEP - {{(ADDR_W - 5) {1'b0}}, k_reg};
  wire signed [EXP_W-1:0] row_exp_signed = row_exp;
  wire signed [EXP_W-1:0] result_exp_signed = result_exp;

  assign load_start = start && state_reg == ST_IDLE;
  assign row_index  = row_reg;

  // Issue decode
  always @(*) begin
    issue_valid    = 1'b0;
    issue_a_sel    = A_ZERO;
    issue_b_sel    = B_ONE;
    issue_conj     = 1'b0;
    issue_negate   = 1'b0;
    issue_first    = 1'b0;
    issue_last     = 1'b0;
    issue_cache_wr = 1'b0;
    issue_index    = k_reg;
    issue_tag      = {K_PIVOT, col_reg, row_addr_reg};
    ram_rd_en      = 1'b0;
    ram_rd_addr    = row_addr_reg;
    case (state_reg)
      ST_CHOL: begin
        // Sum a_ji - sum over k of conj(u_kj) u_ki, started by a_ji * 1.0
        issue_valid = 1'b1;
        ram_rd_en   = 1'b1;
        issue_a_sel = A_RAM;
        issue_tag   = {(col_reg == row_reg) ? K_PIVOT : K_OFF, col_reg, row_addr_reg};
        if (head_reg) begin
          issue_first = 1'b1;
          issue_last  = row_reg == 5'd0;
        end else begin
          ram_rd_addr    = col_addr_reg;
          issue_b_sel    = (col_reg == row_reg) ? B_RAM : B_CACHE;
          issue_conj     = 1'b1;
          issue_negate   = 1'b1;
          issue_last     = k_reg == prev_row;
          issue_cache_wr = col_reg == row_reg;
        end
      end
      ST_SCALE: begin
        issue_valid = 1'b1;
        issue_a_sel = A_TBUF;
        issue_b_sel = B_RECIP;
        issue_first = 1'b1;
        issue_last  = 1'b1;
        issue_index = col_reg;
        issue_tag   = {K_FACTOR, col_reg, row_addr_reg};
      end
      ST_SUB_SUM: begin
        issue_valid = 1'b1;
        issue_tag   = {K_SUM, row_reg, row_addr_reg};
        if (head_reg) begin
          issue_first = 1'b1;
          issue_last  = backward_reg ? row_reg == LAST : row_reg == 5'd0;
          issue_index = row_reg;
        end else if (backward_reg) begin
          // w_j - sum over i > j of u_ji y_i
          ram_rd_en    = 1'b1;
          issue_a_sel  = A_RAM;
          issue_b_sel  = B_VEC;
          issue_negate = 1'b1;
          issue_last   = col_reg == LAST;
          issue_index  = col_reg;
        end else begin
          // b_j - sum over k < j of conj(u_kj) w_k
          ram_rd_en    = 1'b1;
          ram_rd_addr  = col_addr_reg;
          issue_a_sel  = A_VEC;
          issue_b_sel  = B_RAM;
          issue_conj   = 1'b1;
          issue_negate = 1'b1;
          issue_last   = k_reg == prev_row;
        end
      end
      ST_SUB_SCALE: begin
        issue_valid = 1'b1;
        issue_a_sel = A_SUM;
        issue_b_sel = B_RECIP;
        issue_first = 1'b1;
        issue_last  = 1'b1;
        issue_index = row_reg;
        issue_tag   = {K_VEC, row_reg, row_addr_reg};
      end
      ST_UPDATE: begin
        if (col_reg != LAST || !head_reg) begin
          issue_valid = 1'b1;
        end
        issue_a_sel = k_reg[0] ? A_MU_LOW : A_MU_HIGH;
        issue_b_sel = B_MU;
        issue_first = 1'b1;
        issue_last  = 1'b1;
        issue_index = row_reg;
        issue_tag   = {k_reg[0] ? K_MU_LOW : K_MU_HIGH, row_reg, row_addr_reg};
      end
      default: begin
      end
    endcase
  end

  // Pivot reciprocals
  always @(posedge clk) begin
    if (rsqrt_valid) begin
      recip_mant_reg[row_reg] <= recip_new;
      recip_exp_reg[row_reg]  <= rsqrt_exp;
    end
  end

  // Control
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= ST_IDLE;
      done         <= 1'b0;
      pivot_fail   <= 1'b0;
      refine_start <= 1'b0;
      sub_done     <= 1'b0;
      x0_capture   <= 1'b0;
      fail_reg     <= 1'b0;
    end else begin
      done         <= 1'b0;
      refine_start <= 1'b0;
      sub_done     <= 1'b0;
      x0_capture   <= 1'b0;
      if (pivot_valid && pivot_bad) begin
        fail_reg <= 1'b1;
      end
      if (rsqrt_valid) begin
        recip_ready_reg <= 1'b1;
        recip           <= recip_new;
        recip_shift     <= rsqrt_exp;
      end
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg       <= ST_LOAD;
            pivot_fail      <= 1'b0;
            fail_reg        <= 1'b0;
            refine_pass_reg <= 1'b0;
          end
        end
        ST_LOAD: begin
          if (load_done) begin
            if (load_fail) begin
              state_reg <= ST_FINISH;
              fail_reg  <= 1'b1;
            end else begin
              state_reg       <= ST_CHOL;
              recip_ready_reg <= 1'b0;
              row_reg         <= 5'd0;
              col_reg         <= 5'd0;
              k_reg           <= 5'd0;
              head_reg        <= 1'b1;
              base_reg        <= {ADDR_W{1'b0}};
              row_addr_reg    <= {ADDR_W{1'b0}};
            end
          end
        end
        ST_CHOL: begin
          if (head_reg) begin
            head_reg     <= 1'b0;
            k_reg        <= 5'd0;
            col_addr_reg <= {{(ADDR_W - 5) {1'b0}}, col_reg};
          end else begin
            k_reg        <= k_reg + 1'b1;
            col_addr_reg <= col_addr_reg + column_step;
          end
          if (head_reg ? row_reg == 5'd0 : k_reg == prev_row) begin
            head_reg     <= 1'b1;
            col_reg      <= col_reg + 1'b1;
            row_addr_reg <= row_addr_reg + 1'b1;
            if (col_reg == LAST) begin
              state_reg <= ST_PIVOT;
            end
          end
        end
        ST_PIVOT: begin
          if (fail_reg && !pipe_busy) begin
            state_reg <= ST_FINISH;
          end else if (recip_ready_reg && !pipe_busy) begin
            state_reg    <= ST_SCALE;
            col_reg      <= row_reg;
            row_addr_reg <= base_reg;
          end
        end
        ST_SCALE: begin
          col_reg      <= col_reg + 1'b1;
          row_addr_reg <= row_addr_reg + 1'b1;
          if (col_reg == LAST) begin
            state_reg <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (!pipe_busy && !factor_busy) begin
            base_reg     <= base_reg + row_span;
            row_addr_reg <= base_reg + row_span;
            row_reg      <= next_row;
            col_reg      <= next_row;
            head_reg     <= 1'b1;
            if (row_reg == LAST) begin
              state_reg    <= ST_SUB_START;
              backward_reg <= 1'b0;
              row_reg      <= 5'd0;
              run_min_reg  <= EXP_ZERO;
            end else begin
              state_reg       <= ST_CHOL;
              recip_ready_reg <= 1'b0;
            end
          end
        end
        ST_SUB_START: begin
          block        <= row_exp_signed < run_min_reg ? row_exp : run_min_reg;
          head_reg     <= 1'b1;
          k_reg        <= 5'd0;
          col_reg      <= row_reg + 1'b1;
          col_addr_reg <= {{(ADDR_W - 5) {1'b0}}, row_reg};
          row_addr_reg <= base_reg + 1'b1;
          recip        <= recip_mant_reg[row_reg];
          recip_shift  <= recip_exp_reg[row_reg];
          state_reg    <= ST_SUB_SUM;
        end
        ST_SUB_SUM: begin
          head_reg <= 1'b0;
          if (!head_reg && backward_reg) begin
            col_reg      <= col_reg + 1'b1;
            row_addr_reg <= row_addr_reg + 1'b1;
          end else if (!head_reg) begin
            k_reg        <= k_reg + 1'b1;
            col_addr_reg <= col_addr_reg + column_step;
          end
          if (issue_last) begin
            state_reg <= ST_SUB_WAIT;
          end
        end
        ST_SUB_WAIT: begin
          if (mac_out_valid) begin
            state_reg <= ST_SUB_NORM;
          end
        end
        ST_SUB_NORM: begin
          state_reg <= ST_SUB_SCALE;
        end
        ST_SUB_SCALE: begin
          state_reg <= ST_SUB_WAIT;
        end
        ST_UPDATE: begin
          k_reg <= k_reg + 1'b1;
          if (k_reg[0]) begin
            row_reg <= row_reg + 1'b1;
          end
          if (k_reg[0] && row_reg == LAST) begin
            head_reg <= 1'b1;
            col_reg  <= LAST;
          end
          if (head_reg && col_reg == LAST && !pipe_busy && !update_busy) begin
            state_reg <= ST_FINISH;
          end
        end
        ST_REFINE: begin
          if (sub_start) begin
            state_reg    <= ST_SUB_START;
            backward_reg <= 1'b0;
            row_reg      <= 5'd0;
            run_min_reg  <= EXP_ZERO;
          end else if (refine_done) begin
            state_reg <= ST_UPDATE;
            row_reg   <= 5'd0;
            k_reg     <= 5'd0;
            head_reg  <= 1'b0;
            col_reg   <= 5'd0;
          end
        end
        default: begin
          if (!load_busy && !pipe_busy) begin
            state_reg  <= ST_IDLE;
            done       <= 1'b1;
            pivot_fail <= fail_reg;
          end
        end
      endcase

      // Substitution row complete
      if (state_reg == ST_SUB_WAIT && vec_write) begin
        state_reg <= ST_SUB_START;
        if (backward_reg) begin
          row_reg  <= prev_row;
          base_reg <= base_reg - (N[ADDR_W-1:0] - {{(ADDR_W - 5) {1'b0}}, prev_row});
          if (row_reg == 5'd0) begin
            // Solve complete: the first one is kept, and may start the refinement
            state_reg <= ST_UPDATE;
            row_reg   <= 5'd0;
            k_reg     <= 5'd0;
            head_reg  <= 1'b0;
            col_reg   <= 5'd0;
            if (refine_pass_reg) begin
              state_reg <= ST_REFINE;
              sub_done  <= 1'b1;
            end else begin
              x0_capture <= 1'b1;
              if (refine_steps != 5'd0) begin
                state_reg       <= ST_REFINE;
                refine_start    <= 1'b1;
                refine_pass_reg <= 1'b1;
              end
            end
          end
        end else begin
          row_reg <= next_row;
          if (row_reg == LAST) begin
            row_reg      <= LAST;
            backward_reg <= 1'b1;
            run_min_reg  <= EXP_ZERO;
            base_reg     <= LAST_BASE;
          end
        end
        if (!result_zero && result_exp_signed < run_min_reg) begin
          run_min_reg <= result_exp;
        end
      end
    end
  end

  assign busy     = state_reg != ST_IDLE;
  assign sub_wait = state_reg == ST_SUB_WAIT;
  assign sub_norm = state_reg == ST_SUB_NORM;

endmodule
