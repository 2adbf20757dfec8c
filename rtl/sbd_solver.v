// Block-floating-point solver of the normal equations A dc = b. The load unit
// scales A by powers of two and rounds it to Q2.15 in the matrix RAM, which
// the Cholesky factor U = L^H then overwrites row by row, using one complex
// MAC for every inner product and one pipelined reciprocal square root per
// pivot. Forward and back substitution run through the same MAC on the vector
// file (28-bit mantissas, one exponent per entry). With refinement enabled,
// preconditioned conjugate gradient on the exact system improves the first
// solution, and the damped update c - mu dc is formed from the result. The
// refinement solves the system loaded by the refined loading, so at the reset
// setting it settles on the regularised solution of the factor.
module sbd_solver (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         start,
    input  wire [  7:0] loading,
    input  wire [  7:0] refine_loading,
    input  wire [ 15:0] mu,
    input  wire [  4:0] refine_steps,
    input  wire [ 31:0] refine_thresh,
    input  wire [863:0] coef,
    output wire [863:0] coef_pending,
    output wire         busy,
    output wire         done,
    output wire         pivot_fail,
    output wire [ 15:0] unrefined_err,
    output wire         acc_rd_en,
    output wire [  8:0] acc_rd_addr,
    input  wire [191:0] acc_rd_data,
    output wire         corr_start,
    output wire [  1:0] corr_op,
    input  wire         corr_done,
    input  wire [  4:0] vec_addr,
    output wire [ 69:0] vec_data,
    output wire [  5:0] vec_frac,
    input  wire [  5:0] sol_rd_addr,
    output wire [ 63:0] sol_rd_data
);

  localparam integer N = 24;
  localparam integer ENTRIES = N * (N + 1) / 2;
  localparam integer OP_W = 18;
  localparam integer ACC_W = 48;
  localparam integer VEC_W = 28;
  localparam integer EXP_W = 9;
  localparam integer SHIFT_W = 5;
  localparam integer ADDR_W = 9;
  localparam integer COEF_W = 18;
  localparam integer V_W = 35;
  localparam integer RSQRT_IN_W = 34;
  localparam integer RSQRT_FRAC = 22;
  localparam integer RECIP_W = 17;
  localparam integer RSQRT_EXP_W = 5;
  localparam integer TAG_W = 17;

  // Step control
  wire load_start;
  wire load_done;
  wire load_fail;
  wire load_busy;
  wire issue_valid;
  wire [2:0] issue_a_sel;
  wire [2:0] issue_b_sel;
  wire issue_conj;
  wire issue_negate;
  wire issue_first;
  wire issue_last;
  wire issue_cache_wr;
  wire [4:0] issue_index;
  wire [TAG_W-1:0] issue_tag;
  wire ram_rd_en;
  wire [ADDR_W-1:0] ram_rd_addr;
  wire pipe_busy;
  wire update_busy;
  wire mac_out_valid;
  wire signed [ACC_W-1:0] mac_out_i;
  wire signed [ACC_W-1:0] mac_out_q;
  wire [TAG_W-1:0] mac_out_tag;
  wire pivot_valid;
  wire pivot_bad;
  wire vec_write;
  wire rsqrt_valid;
  wire pivot_rsqrt_valid;
  wire [RECIP_W-1:0] recip_new;
  wire [RSQRT_EXP_W-1:0] rsqrt_exp;
  wire [EXP_W-1:0] row_exp;
  wire [EXP_W-1:0] result_exp;
  wire result_zero;
  wire [4:0] row_index;
  wire [EXP_W-1:0] block;
  wire [RECIP_W-1:0] recip;
  wire [RSQRT_EXP_W-1:0] recip_shift;
  wire sub_wait;
  wire sub_norm;
  wire refine_start;
  wire refine_done;
  wire refine_active;
  wire sub_start;
  wire sub_done;
  wire x0_capture;
  wire rsqrt_user;
  wire factor_wr_en;

  sbd_solver_ctrl #(
      .N          (N),
      .ADDR_W     (ADDR_W),
      .EXP_W      (EXP_W),
      .TAG_W      (TAG_W),
      .RECIP_W    (RECIP_W),
      .RSQRT_EXP_W(RSQRT_EXP_W)
  ) u_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .refine_steps  (refine_steps),
      .busy          (busy),
      .done          (done),
      .pivot_fail    (pivot_fail),
      .refine_start  (refine_start),
      .refine_done   (refine_done),
      .sub_start     (sub_start),
      .sub_done      (sub_done),
      .x0_capture    (x0_capture),
      .load_start    (load_start),
      .load_busy     (load_busy),
      .load_done     (load_done),
      .load_fail     (load_fail),
      .issue_valid   (issue_valid),
      .issue_a_sel   (issue_a_sel),
      .issue_b_sel   (issue_b_sel),
      .issue_conj    (issue_conj),
      .issue_negate  (issue_negate),
      .issue_first   (issue_first),
      .issue_last    (issue_last),
      .issue_cache_wr(issue_cache_wr),
      .issue_index   (issue_index),
      .issue_tag     (issue_tag),
      .ram_rd_en     (ram_rd_en),
      .ram_rd_addr   (ram_rd_addr),
      .pipe_busy     (pipe_busy),
      .factor_busy   (factor_wr_en),
      .update_busy   (update_busy),
      .mac_out_valid (mac_out_valid),
      .pivot_valid   (pivot_valid),
      .pivot_bad     (pivot_bad),
      .vec_write     (vec_write),
      .rsqrt_valid   (pivot_rsqrt_valid),
      .recip_new     (recip_new),
      .rsqrt_exp     (rsqrt_exp),
      .row_exp       (row_exp),
      .result_exp    (result_exp),
      .result_zero   (result_zero),
      .row_index     (row_index),
      .block         (block),
      .recip         (recip),
      .recip_shift   (recip_shift),
      .sub_wait      (sub_wait),
      .sub_norm      (sub_norm)
  );

  // Load unit
  wire load_ram_wr_en;
  wire [ADDR_W-1:0] load_ram_wr_addr;
  wire [2*OP_W-1:0] load_ram_wr_data;
  wire load_vec_wr_en;
  wire [4:0] load_vec_wr_index;
  wire [2*VEC_W-1:0] load_vec_wr_mant;
  wire [EXP_W-1:0] load_vec_wr_exp;
  wire [N*SHIFT_W-1:0] row_shift;
  wire load_acc_rd_en;
  wire [8:0] load_acc_rd_addr;
  wire refine_acc_rd_en;
  wire [8:0] refine_acc_rd_addr;
  wire [7:0] refined_held;

  sbd_solver_load u_load (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (load_start),
      .loading       (loading),
      .refine_loading(refine_loading),
      .refined_held  (refined_held),
      .busy          (load_busy),
      .done          (load_done),
      .fail          (load_fail),
      .acc_rd_en     (load_acc_rd_en),
      .acc_rd_addr   (load_acc_rd_addr),
      .acc_rd_data   (acc_rd_data),
      .ram_wr_en     (load_ram_wr_en),
      .ram_wr_addr   (load_ram_wr_addr),
      .ram_wr_data   (load_ram_wr_data),
      .vec_wr_en     (load_vec_wr_en),
      .vec_wr_index  (load_vec_wr_index),
      .vec_wr_mant   (load_vec_wr_mant),
      .vec_wr_exp    (load_vec_wr_exp),
      .row_shift     (row_shift)
  );

  // Matrix RAM, A then U in place
  wire [ADDR_W-1:0] factor_wr_addr;
  wire [2*OP_W-1:0] factor_wr_data;
  wire [2*OP_W-1:0] ram_rd_data;
  wire ram_wr_en;
  wire [ADDR_W-1:0] ram_wr_addr;
  wire [2*OP_W-1:0] ram_wr_data;

  sbd_ram_1r1w #(
      .DEPTH (ENTRIES),
      .WIDTH (2 * OP_W),
      .ADDR_W(ADDR_W)
  ) u_matrix (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // Operation stage, aligned with the RAM data
  wire op_valid;
  wire op_conj;
  wire op_negate;
  wire op_first;
  wire op_last;
  wire [TAG_W-1:0] op_tag;

  // Vector file
  wire [OP_W-1:0] vec_aligned_i;
  wire [OP_W-1:0] vec_aligned_q;
  wire [ACC_W-1:0] vec_init_i;
  wire [ACC_W-1:0] vec_init_q;
  wire signed [VEC_W-1:0] op_vec_i;
  wire signed [VEC_W-1:0] op_vec_q;
  wire [OP_W-1:0] norm_i;
  wire [OP_W-1:0] norm_q;
  wire [N*2*VEC_W-1:0] file_mant;
  wire [N*EXP_W-1:0] file_exp;
  wire [4:0] out_index = mac_out_tag[ADDR_W+:5];
  wire refine_vec_wr_en;
  wire [4:0] refine_vec_wr_index;
  wire [2*VEC_W-1:0] refine_vec_wr_mant;
  wire [EXP_W-1:0] refine_vec_wr_exp;
  wire vec_wr_en;
  wire [4:0] vec_wr_index;
  wire [2*VEC_W-1:0] vec_wr_mant;
  wire [EXP_W-1:0] vec_wr_exp;
  wire sub_capture;

  sbd_solver_vec #(
      .N          (N),
      .VEC_W      (VEC_W),
      .EXP_W      (EXP_W),
      .OP_W       (OP_W),
      .ACC_W      (ACC_W),
      .RSQRT_EXP_W(RSQRT_EXP_W)
  ) u_vec (
      .clk            (clk),
      .load_wr_en     (vec_wr_en),
      .load_wr_index  (vec_wr_index),
      .load_wr_mant   (vec_wr_mant),
      .load_wr_exp    (vec_wr_exp),
      .result_wr_en   (vec_write),
      .result_wr_index(out_index),
      .mac_out_i      (mac_out_i),
      .mac_out_q      (mac_out_q),
      .block          (block),
      .recip_shift    (recip_shift),
      .sub_capture    (sub_capture),
      .sub_norm       (sub_norm),
      .result_exp     (result_exp),
      .result_zero    (result_zero),
      .issue_index    (issue_index),
      .op_aligned_i   (vec_aligned_i),
      .op_aligned_q   (vec_aligned_q),
      .op_init_i      (vec_init_i),
      .op_init_q      (vec_init_q),
      .op_mant_i      (op_vec_i),
      .op_mant_q      (op_vec_q),
      .norm_i         (norm_i),
      .norm_q         (norm_q),
      .row_index      (row_index),
      .row_exp        (row_exp),
      .file_mant      (file_mant),
      .file_exp       (file_exp)
  );

  // Operands, row cache and sum buffer
  wire [ OP_W-1:0] mac_a_i;
  wire [ OP_W-1:0] mac_a_q;
  wire [ OP_W-1:0] mac_b_i;
  wire [ OP_W-1:0] mac_b_q;
  wire [ACC_W-1:0] init_i;
  wire [ACC_W-1:0] init_q;

  sbd_solver_cache #(
      .N          (N),
      .OP_W       (OP_W),
      .ACC_W      (ACC_W),
      .VEC_W      (VEC_W),
      .ADDR_W     (ADDR_W),
      .TAG_W      (TAG_W),
      .RECIP_W    (RECIP_W),
      .RSQRT_EXP_W(RSQRT_EXP_W)
  ) u_cache (
      .clk           (clk),
      .rst_n         (rst_n),
      .issue_valid   (issue_valid),
      .issue_a_sel   (issue_a_sel),
      .issue_b_sel   (issue_b_sel),
      .issue_conj    (issue_conj),
      .issue_negate  (issue_negate),
      .issue_first   (issue_first),
      .issue_last    (issue_last),
      .issue_cache_wr(issue_cache_wr),
      .issue_index   (issue_index),
      .issue_tag     (issue_tag),
      .ram_rd_data   (ram_rd_data),
      .vec_aligned_i (vec_aligned_i),
      .vec_aligned_q (vec_aligned_q),
      .vec_init_i    (vec_init_i),
      .vec_init_q    (vec_init_q),
      .op_vec_i      (op_vec_i),
      .op_vec_q      (op_vec_q),
      .norm_i        (norm_i),
      .norm_q        (norm_q),
      .recip         (recip),
      .recip_shift   (recip_shift),
      .mu            (mu),
      .mac_out_valid (mac_out_valid),
      .mac_out_i     (mac_out_i),
      .mac_out_q     (mac_out_q),
      .mac_out_tag   (mac_out_tag),
      .op_valid      (op_valid),
      .op_conj       (op_conj),
      .op_negate     (op_negate),
      .op_first      (op_first),
      .op_last       (op_last),
      .op_tag        (op_tag),
      .mac_a_i       (mac_a_i),
      .mac_a_q       (mac_a_q),
      .mac_b_i       (mac_b_i),
      .mac_b_q       (mac_b_q),
      .init_i        (init_i),
      .init_q        (init_q),
      .factor_wr_en  (factor_wr_en),
      .factor_wr_addr(factor_wr_addr),
      .factor_wr_data(factor_wr_data)
  );

  wire mac_busy;

  sbd_solver_mac #(
      .OP_W (OP_W),
      .ACC_W(ACC_W),
      .TAG_W(TAG_W)
  ) u_mac (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (op_valid),
      .in_a_i   (mac_a_i),
      .in_a_q   (mac_a_q),
      .in_b_i   (mac_b_i),
      .in_b_q   (mac_b_q),
      .in_conj  (op_conj),
      .in_negate(op_negate),
      .in_first (op_first),
      .in_last  (op_last),
      .in_init_i(init_i),
      .in_init_q(init_q),
      .in_tag   (op_tag),
      .out_valid(mac_out_valid),
      .out_i    (mac_out_i),
      .out_q    (mac_out_q),
      .out_tag  (mac_out_tag),
      .busy     (mac_busy)
  );

  // Port sharing and result decode
  wire high_valid;
  wire low_valid;
  wire refine_rsqrt_done;
  wire rsqrt_in_valid;
  wire [RSQRT_IN_W-1:0] rsqrt_in_data;
  wire [RSQRT_FRAC+1:0] rsqrt_mant;
  wire refine_rsqrt_valid;
  wire [RSQRT_IN_W-1:0] refine_rsqrt_data;

  sbd_solver_route #(
      .OP_W      (OP_W),
      .ACC_W     (ACC_W),
      .VEC_W     (VEC_W),
      .EXP_W     (EXP_W),
      .ADDR_W    (ADDR_W),
      .RSQRT_IN_W(RSQRT_IN_W),
      .RSQRT_FRAC(RSQRT_FRAC),
      .RECIP_W   (RECIP_W)
  ) u_route (
      .refine_active      (refine_active),
      .load_acc_rd_en     (load_acc_rd_en),
      .load_acc_rd_addr   (load_acc_rd_addr),
      .refine_acc_rd_en   (refine_acc_rd_en),
      .refine_acc_rd_addr (refine_acc_rd_addr),
      .acc_rd_en          (acc_rd_en),
      .acc_rd_addr        (acc_rd_addr),
      .load_ram_wr_en     (load_ram_wr_en),
      .load_ram_wr_addr   (load_ram_wr_addr),
      .load_ram_wr_data   (load_ram_wr_data),
      .factor_wr_en       (factor_wr_en),
      .factor_wr_addr     (factor_wr_addr),
      .factor_wr_data     (factor_wr_data),
      .ram_wr_en          (ram_wr_en),
      .ram_wr_addr        (ram_wr_addr),
      .ram_wr_data        (ram_wr_data),
      .load_vec_wr_en     (load_vec_wr_en),
      .load_vec_wr_index  (load_vec_wr_index),
      .load_vec_wr_mant   (load_vec_wr_mant),
      .load_vec_wr_exp    (load_vec_wr_exp),
      .refine_vec_wr_en   (refine_vec_wr_en),
      .refine_vec_wr_index(refine_vec_wr_index),
      .refine_vec_wr_mant (refine_vec_wr_mant),
      .refine_vec_wr_exp  (refine_vec_wr_exp),
      .vec_wr_en          (vec_wr_en),
      .vec_wr_index       (vec_wr_index),
      .vec_wr_mant        (vec_wr_mant),
      .vec_wr_exp         (vec_wr_exp),
      .op_valid           (op_valid),
      .mac_busy           (mac_busy),
      .mac_out_valid      (mac_out_valid),
      .mac_out_i          (mac_out_i),
      .out_kind           (mac_out_tag[TAG_W-1-:3]),
      .sub_wait           (sub_wait),
      .pipe_busy          (pipe_busy),
      .pivot_valid        (pivot_valid),
      .pivot_bad          (pivot_bad),
      .vec_write          (vec_write),
      .high_valid         (high_valid),
      .low_valid          (low_valid),
      .sub_capture        (sub_capture),
      .refine_rsqrt_valid (refine_rsqrt_valid),
      .refine_rsqrt_data  (refine_rsqrt_data),
      .rsqrt_in_valid     (rsqrt_in_valid),
      .rsqrt_in_data      (rsqrt_in_data),
      .rsqrt_valid        (rsqrt_valid),
      .rsqrt_user         (rsqrt_user),
      .rsqrt_mant         (rsqrt_mant),
      .pivot_rsqrt_valid  (pivot_rsqrt_valid),
      .refine_rsqrt_done  (refine_rsqrt_done),
      .recip_new          (recip_new)
  );

  // Reciprocal square root of the pivots, shared with the refinement
  sbd_rsqrt #(
      .IN_W  (RSQRT_IN_W),
      .FRAC_W(RSQRT_FRAC),
      .STEPS (2),
      .USER_W(1)
  ) u_rsqrt (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rsqrt_in_valid),
      .s_data (rsqrt_in_data),
      .s_user (refine_rsqrt_valid),
      .m_valid(rsqrt_valid),
      .m_data (rsqrt_mant),
      .m_exp  (rsqrt_exp),
      .m_user (rsqrt_user)
  );

  // Damped update and readback
  wire frac_capture;
  wire [4:0] x0_index;
  wire [2*V_W-1:0] x0_fixed;

  sbd_solver_update #(
      .N      (N),
      .VEC_W  (VEC_W),
      .EXP_W  (EXP_W),
      .ACC_W  (ACC_W),
      .SHIFT_W(SHIFT_W),
      .COEF_W (COEF_W),
      .V_W    (V_W)
  ) u_update (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (load_start),
      .coef        (coef),
      .coef_pending(coef_pending),
      .busy        (update_busy),
      .high_valid  (high_valid),
      .low_valid   (low_valid),
      .out_index   (out_index),
      .mac_out_i   (mac_out_i),
      .mac_out_q   (mac_out_q),
      .file_mant   (file_mant),
      .file_exp    (file_exp),
      .row_shift   (row_shift),
      .x0_capture  (x0_capture),
      .frac_capture(frac_capture),
      .vec_frac    (vec_frac),
      .x0_index    (x0_index),
      .x0_fixed    (x0_fixed),
      .sol_rd_addr (sol_rd_addr),
      .sol_rd_data (sol_rd_data)
  );

  // Refinement
  sbd_solver_refine #(
      .N      (N),
      .VEC_W  (VEC_W),
      .EXP_W  (EXP_W),
      .SHIFT_W(SHIFT_W),
      .V_W    (V_W)
  ) u_refine (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (load_start),
      .start        (refine_start),
      .steps        (refine_steps),
      .thresh       (refine_thresh),
      .done         (refine_done),
      .active       (refine_active),
      .unrefined_err(unrefined_err),
      .frac_capture (frac_capture),
      .frac         (vec_frac),
      .x0_index     (x0_index),
      .x0_fixed     (x0_fixed),
      .corr_start   (corr_start),
      .corr_op      (corr_op),
      .corr_done    (corr_done),
      .acc_rd_en    (refine_acc_rd_en),
      .acc_rd_addr  (refine_acc_rd_addr),
      .acc_rd_data  (acc_rd_data),
      .vec_addr     (vec_addr),
      .vec_data     (vec_data),
      .sub_start    (sub_start),
      .sub_done     (sub_done),
      .file_mant    (file_mant),
      .file_exp     (file_exp),
      .row_shift    (row_shift),
      .loading      (refined_held),
      .vec_wr_en    (refine_vec_wr_en),
      .vec_wr_index (refine_vec_wr_index),
      .vec_wr_mant  (refine_vec_wr_mant),
      .vec_wr_exp   (refine_vec_wr_exp),
      .rsqrt_valid  (refine_rsqrt_valid),
      .rsqrt_data   (refine_rsqrt_data),
      .rsqrt_done   (refine_rsqrt_done),
      .rsqrt_mant   (rsqrt_mant),
      .rsqrt_exp    (rsqrt_exp)
  );

endmodule
