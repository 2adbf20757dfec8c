// Vector passes of the refinement. A pass streams the N entries through one
// pipeline: operands and their scaling, four products, the alignment of the
// increments, the sums with write-back, and the normalisation of r or dc into
// the vector file, while it accumulates one real inner product. The core
// holds the vectors x, p and r, their exponents and the stage control, and
// the scaling, product and sum units form the datapath. The sequencer picks
// the pass and supplies the scalars alpha and beta.
module sbd_solver_pass #(
    parameter N       = 24,
    parameter VEC_W   = 28,
    parameter EXP_W   = 9,
    parameter SHIFT_W = 5,
    parameter V_W     = 35,
    parameter FIELD_W = 96,
    parameter PW      = 24,
    parameter MW      = 25,
    parameter SE_W    = 12,
    parameter DOT_W   = 50,
    parameter LEN_W   = 7
) (
    input  wire                 clk,
    input  wire                 rst_n,
    // Pass issue
    input  wire                 issuing,
    input  wire [$clog2(N)-1:0] index,
    input  wire [          2:0] pass,
    input  wire                 init,
    input  wire                 product,
    input  wire                 corr_begin,
    input  wire                 r_init,
    input  wire                 r_commit,
    input  wire                 z_capture,
    input  wire                 p_commit,
    // Scalars
    input  wire [          5:0] frac,
    input  wire [       PW-1:0] alpha_m,
    input  wire [     SE_W-1:0] alpha_e,
    input  wire [       PW-1:0] beta_m,
    input  wire [     SE_W-1:0] beta_e,
    input  wire                 beta_zero,
    output wire [    DOT_W-1:0] dot,
    output wire [       MW-1:0] dot_mant,
    output wire [      LEN_W:0] dot_shift,
    output wire [     SE_W-1:0] sigma_base,
    output wire [     SE_W-1:0] rho_base,
    // Sources
    output wire                 acc_rd_en,
    output wire [          8:0] acc_rd_addr,
    input  wire [2*FIELD_W-1:0] acc_rd_data,
    output wire [$clog2(N)-1:0] x0_index,
    input  wire [    2*V_W-1:0] x0_fixed,
    input  wire [$clog2(N)-1:0] vec_addr,
    output wire [    2*V_W-1:0] vec_data,
    input  wire [N*2*VEC_W-1:0] file_mant,
    input  wire [  N*EXP_W-1:0] file_exp,
    input  wire [N*SHIFT_W-1:0] row_shift,
    input  wire [          7:0] loading,
    output wire                 vec_wr_en,
    output wire [$clog2(N)-1:0] vec_wr_index,
    output wire [  2*VEC_W-1:0] vec_wr_mant,
    output wire [    EXP_W-1:0] vec_wr_exp
);

  localparam integer RW = 48;
  localparam integer LOADED_W = FIELD_W + 16;
  localparam integer PROD_W = 2 * MW;

  // Storage and control
  wire [LOADED_W-1:0] term_i;
  wire [LOADED_W-1:0] term_q;
  wire [LEN_W-1:0] q_len;
  wire diff;
  wire [RW-1:0] r_old_i;
  wire [RW-1:0] r_old_q;
  wire [V_W-1:0] x_op_i;
  wire [V_W-1:0] x_op_q;
  wire [VEC_W-1:0] z_op_i;
  wire [VEC_W-1:0] z_op_q;
  wire [SE_W-1:0] q_shift;
  wire [SE_W-1:0] r0_shift;
  wire [SE_W-1:0] r_up;
  wire [SE_W-1:0] r_down;
  wire [SE_W-1:0] z_shift;
  wire [SE_W-1:0] x_down;
  wire [2:0] mul_pass;
  wire [PW-1:0] p_mul_i;
  wire [PW-1:0] p_mul_q;
  wire [V_W-1:0] x_old_i;
  wire [V_W-1:0] x_old_q;
  wire [SE_W-1:0] inc_x_shift;
  wire [SE_W-1:0] inc_r_shift;
  wire [SE_W-1:0] term_z_shift;
  wire [SE_W-1:0] term_p_shift;
  wire [DOT_W-1:0] dot_term;
  wire [V_W-1:0] x_new_i;
  wire [V_W-1:0] x_new_q;
  wire [RW-1:0] r_new_i;
  wire [RW-1:0] r_new_q;
  wire [PW-1:0] p_new_i;
  wire [PW-1:0] p_new_q;

  sbd_solver_pass_core #(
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
      .LEN_W  (LEN_W),
      .RW     (RW)
  ) u_core (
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
      .alpha_e     (alpha_e),
      .beta_e      (beta_e),
      .beta_zero   (beta_zero),
      .dot         (dot),
      .dot_mant    (dot_mant),
      .dot_shift   (dot_shift),
      .sigma_base  (sigma_base),
      .rho_base    (rho_base),
      .acc_rd_en   (acc_rd_en),
      .acc_rd_addr (acc_rd_addr),
      .x0_index    (x0_index),
      .x0_fixed    (x0_fixed),
      .vec_addr    (vec_addr),
      .vec_data    (vec_data),
      .file_mant   (file_mant),
      .file_exp    (file_exp),
      .row_shift   (row_shift),
      .loading     (loading),
      .term_i      (term_i),
      .term_q      (term_q),
      .q_len       (q_len),
      .vec_wr_en   (vec_wr_en),
      .vec_wr_index(vec_wr_index),
      .vec_wr_mant (vec_wr_mant),
      .vec_wr_exp  (vec_wr_exp),
      .diff        (diff),
      .r_old_i     (r_old_i),
      .r_old_q     (r_old_q),
      .x_op_i      (x_op_i),
      .x_op_q      (x_op_q),
      .z_op_i      (z_op_i),
      .z_op_q      (z_op_q),
      .q_shift     (q_shift),
      .r0_shift    (r0_shift),
      .r_up        (r_up),
      .r_down      (r_down),
      .z_shift     (z_shift),
      .x_down      (x_down),
      .mul_pass    (mul_pass),
      .p_mul_i     (p_mul_i),
      .p_mul_q     (p_mul_q),
      .x_old_i     (x_old_i),
      .x_old_q     (x_old_q),
      .inc_x_shift (inc_x_shift),
      .inc_r_shift (inc_r_shift),
      .term_z_shift(term_z_shift),
      .term_p_shift(term_p_shift),
      .dot_term    (dot_term),
      .x_new_i     (x_new_i),
      .x_new_q     (x_new_q),
      .r_new_i     (r_new_i),
      .r_new_q     (r_new_q),
      .p_new_i     (p_new_i),
      .p_new_q     (p_new_q)
  );

  // Scaling of the operands
  wire [PW-1:0] q_i;
  wire [PW-1:0] q_q;
  wire [RW-1:0] src_i;
  wire [RW-1:0] src_q;
  wire [MW-1:0] r_low_i;
  wire [MW-1:0] r_low_q;
  wire [PW-1:0] z_i;
  wire [PW-1:0] z_q;
  wire [PW-1:0] x_low_i;
  wire [PW-1:0] x_low_q;

  sbd_solver_pass_scale #(
      .VEC_W  (VEC_W),
      .V_W    (V_W),
      .FIELD_W(FIELD_W),
      .RW     (RW),
      .PW     (PW),
      .MW     (MW),
      .SE_W   (SE_W),
      .LEN_W  (LEN_W)
  ) u_scale (
      .clk     (clk),
      .init    (init),
      .diff    (diff),
      .rd_i    (acc_rd_data[FIELD_W-1:0]),
      .rd_q    (acc_rd_data[2*FIELD_W-1:FIELD_W]),
      .term_i  (term_i),
      .term_q  (term_q),
      .q_len   (q_len),
      .r_old_i (r_old_i),
      .r_old_q (r_old_q),
      .x_op_i  (x_op_i),
      .x_op_q  (x_op_q),
      .x0_i    (x0_fixed[V_W-1:0]),
      .x0_q    (x0_fixed[2*V_W-1:V_W]),
      .z_op_i  (z_op_i),
      .z_op_q  (z_op_q),
      .q_shift (q_shift),
      .r0_shift(r0_shift),
      .r_up    (r_up),
      .r_down  (r_down),
      .z_shift (z_shift),
      .x_down  (x_down),
      .q_i     (q_i),
      .q_q     (q_q),
      .src_i   (src_i),
      .src_q   (src_q),
      .r_low_i (r_low_i),
      .r_low_q (r_low_q),
      .z_i     (z_i),
      .z_q     (z_q),
      .x_low_i (x_low_i),
      .x_low_q (x_low_q)
  );

  // Products
  wire [4*PROD_W-1:0] prod;

  sbd_solver_pass_mul #(
      .PW(PW),
      .MW(MW)
  ) u_mul (
      .clk      (clk),
      .pass     (mul_pass),
      .p_i      (p_mul_i),
      .p_q      (p_mul_q),
      .q_i      (q_i),
      .q_q      (q_q),
      .r_low_i  (r_low_i),
      .r_low_q  (r_low_q),
      .z_i      (z_i),
      .z_q      (z_q),
      .x_low_i  (x_low_i),
      .x_low_q  (x_low_q),
      .alpha_m  (alpha_m),
      .beta_m   (beta_m),
      .beta_zero(beta_zero),
      .prod     (prod)
  );

  // Increments, sums and the term of the inner product
  sbd_solver_pass_sum #(
      .V_W  (V_W),
      .RW   (RW),
      .PW   (PW),
      .MW   (MW),
      .SE_W (SE_W),
      .DOT_W(DOT_W)
  ) u_sum (
      .clk         (clk),
      .prod        (prod),
      .z_i         (z_i),
      .z_q         (z_q),
      .src_i       (src_i),
      .src_q       (src_q),
      .x_old_i     (x_old_i),
      .x_old_q     (x_old_q),
      .inc_x_shift (inc_x_shift),
      .inc_r_shift (inc_r_shift),
      .term_z_shift(term_z_shift),
      .term_p_shift(term_p_shift),
      .dot_term    (dot_term),
      .x_new_i     (x_new_i),
      .x_new_q     (x_new_q),
      .r_new_i     (r_new_i),
      .r_new_q     (r_new_q),
      .p_new_i     (p_new_i),
      .p_new_q     (p_new_q)
  );

endmodule
