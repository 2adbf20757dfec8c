// Conjugate-gradient refinement of the solver on the loaded system
// (A + lambda_r S^-2) x = b. The correlation engine returns b 2^F - A x and
// A p exactly, the pass adds the loading term, and the
// preconditioner z = (S^-1 U^H U S^-1)^-1 r runs on the substitution engine.
// Here we only connect the sequencer, which also does the scalar arithmetic,
// to the vector passes (inner products p^H q and r^H z, updates of x, r and p).
module sbd_solver_refine #(
    parameter N       = 24,
    parameter VEC_W   = 28,
    parameter EXP_W   = 9,
    parameter SHIFT_W = 5,
    parameter V_W     = 35,
    parameter FIELD_W = 96
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 clear,
    input  wire                 start,
    input  wire [          4:0] steps,
    input  wire [         31:0] thresh,
    output wire                 done,
    output wire                 active,
    output wire [         15:0] unrefined_err,
    // First solution as V = x0 2^F
    output wire                 frac_capture,
    input  wire [          5:0] frac,
    output wire [$clog2(N)-1:0] x0_index,
    input  wire [    2*V_W-1:0] x0_fixed,
    // Correlation engine
    output wire                 corr_start,
    output wire [          1:0] corr_op,
    input  wire                 corr_done,
    output wire                 acc_rd_en,
    output wire [          8:0] acc_rd_addr,
    input  wire [2*FIELD_W-1:0] acc_rd_data,
    input  wire [$clog2(N)-1:0] vec_addr,
    output wire [    2*V_W-1:0] vec_data,
    // Substitution engine and its vector file
    output wire                 sub_start,
    input  wire                 sub_done,
    input  wire [N*2*VEC_W-1:0] file_mant,
    input  wire [  N*EXP_W-1:0] file_exp,
    input  wire [N*SHIFT_W-1:0] row_shift,
    input  wire [          7:0] loading,
    output wire                 vec_wr_en,
    output wire [$clog2(N)-1:0] vec_wr_index,
    output wire [  2*VEC_W-1:0] vec_wr_mant,
    output wire [    EXP_W-1:0] vec_wr_exp,
    // Shared reciprocal square root
    output wire                 rsqrt_valid,
    output wire [         33:0] rsqrt_data,
    input  wire                 rsqrt_done,
    input  wire [         23:0] rsqrt_mant,
    input  wire [          4:0] rsqrt_exp
);

  localparam integer PW = 24;
  localparam integer MW = 25;
  localparam integer DOT_W = 50;
  localparam integer SE_W = 12;
  localparam integer LEN_W = 7;

  // Sequencer
  wire issuing;
  wire [$clog2(N)-1:0] index;
  wire [2:0] pass;
  wire init;
  wire product;
  wire corr_begin;
  wire r_init;
  wire r_commit;
  wire z_capture;
  wire p_commit;
  wire [PW-1:0] alpha_m;
  wire [SE_W-1:0] alpha_e;
  wire [PW-1:0] beta_m;
  wire [SE_W-1:0] beta_e;
  wire beta_zero;
  wire [DOT_W-1:0] dot;
  wire [MW-1:0] dot_mant;
  wire [LEN_W:0] dot_shift;
  wire [SE_W-1:0] sigma_base;
  wire [SE_W-1:0] rho_base;

  sbd_solver_refine_ctrl #(
      .N(N)
  ) u_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .start        (start),
      .steps        (steps),
      .thresh       (thresh),
      .done         (done),
      .active       (active),
      .unrefined_err(unrefined_err),
      .frac_capture (frac_capture),
      .corr_start   (corr_start),
      .corr_op      (corr_op),
      .corr_done    (corr_done),
      .sub_start    (sub_start),
      .sub_done     (sub_done),
      .rsqrt_valid  (rsqrt_valid),
      .rsqrt_data   (rsqrt_data),
      .rsqrt_done   (rsqrt_done),
      .rsqrt_mant   (rsqrt_mant),
      .rsqrt_exp    (rsqrt_exp),
      .issuing      (issuing),
      .index        (index),
      .pass         (pass),
      .init         (init),
      .product      (product),
      .corr_begin   (corr_begin),
      .r_init       (r_init),
      .r_commit     (r_commit),
      .z_capture    (z_capture),
      .p_commit     (p_commit),
      .alpha_m      (alpha_m),
      .alpha_e      (alpha_e),
      .beta_m       (beta_m),
      .beta_e       (beta_e),
      .beta_zero    (beta_zero),
      .dot          (dot),
      .dot_mant     (dot_mant),
      .dot_shift    (dot_shift),
      .sigma_base   (sigma_base),
      .rho_base     (rho_base)
  );

  // Vector passes
  sbd_solver_pass #(
      .N      (N),
      .VEC_W  (VEC_W),
      .EXP_W  (EXP_W),
      .SHIFT_W(SHIFT_W),
      .V_W    (V_W),
      .FIELD_W(FIELD_W),
      .PW     (PW),
      .MW     (MW),
      .SE_W   (SE_W),
      .DOT_W  (DOT_W),
      .LEN_W  (LEN_W)
  ) u_pass (
      .clk         (clk),
      .rst_n       (rst_n),
      .issuing     (issuing),
      .index       (index),
      .pass        (pass),
      .init        (init),
      .product     (product),
      .corr_begin  (corr_begin),
      .r_init      (r_init),
      .r_commit    (r_commit),
      .z_capture   (z_capture),
      .p_commit    (p_commit),
      .frac        (frac),
      .alpha_m     (alpha_m),
      .alpha_e     (alpha_e),
      .beta_m      (beta_m),
      .beta_e      (beta_e),
      .beta_zero   (beta_zero),
      .dot         (dot),
      .dot_mant    (dot_mant),
      .dot_shift   (dot_shift),
      .sigma_base  (sigma_base),
      .rho_base    (rho_base),
      .acc_rd_en   (acc_rd_en),
      .acc_rd_addr (acc_rd_addr),
      .acc_rd_data (acc_rd_data),
      .x0_index    (x0_index),
      .x0_fixed    (x0_fixed),
      .vec_addr    (vec_addr),
      .vec_data    (vec_data),
      .file_mant   (file_mant),
      .file_exp    (file_exp),
      .row_shift   (row_shift),
      .loading     (loading),
      .vec_wr_en   (vec_wr_en),
      .vec_wr_index(vec_wr_index),
      .vec_wr_mant (vec_wr_mant),
      .vec_wr_exp  (vec_wr_exp)
  );

endmodule
