// Consumers of the lane sum: the error of a GRAM sample, the VERIFY sums E
// and X and the row sums of the product modes. A row is summed in six 17-bit limb
// columns, which are carried into the 96-bit result one column a cycle once
// the row is complete.
module sbd_corr_sums #(
    parameter SUM_W  = 41,
    parameter PART_W = 18,
    parameter Z_W    = 32,
    parameter ACC_W  = 50,
    parameter RES_W  = 96,
    parameter ROWS   = 24,
    parameter ROW_W  = 5
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       clear,
    input  wire signed [   SUM_W-1:0] sum_re,
    input  wire signed [   SUM_W-1:0] sum_im,
    input  wire                       tag_err0,
    input  wire                       tag_err1,
    input  wire                       tag_ver_e,
    input  wire                       tag_row,
    input  wire                       tag_neg,
    input  wire                       tag_first,
    input  wire                       tag_last,
    input  wire                       tag_masked,
    input  wire        [         2:0] tag_class,
    input  wire        [   ROW_W-1:0] tag_index,
    input  wire signed [       Z_W:0] z_term_re,
    input  wire signed [       Z_W:0] z_term_im,
    output wire        [2*PART_W-1:0] e_next,
    output wire        [   ACC_W-1:0] ver_e,
    output wire        [   ACC_W-1:0] ver_x,
    output wire                       result_wr,
    output wire        [   ROW_W-1:0] result_row,
    input  wire                       rd_en,
    input  wire        [   ROW_W-1:0] rd_addr,
    output wire        [ 2*RES_W-1:0] rd_data
);

  localparam integer COEF_FRAC = 14;
  localparam integer LIMB_W = 17;
  localparam integer CLASSES = 6;
  localparam integer CLASS_W = 3;
  localparam integer PACC_W = SUM_W + 4;
  localparam integer CHUNKS_W = CLASSES * LIMB_W;
  localparam [2:0] LAST_CLASS = 3'd5;

  reg [2*PART_W-1:0] e_next_reg;

  // Error of the sample: e = clamp18((sum - z·2^14 + 2^13) >> 14)
  reg signed [SUM_W-1:0] err_re0_reg;
  reg signed [SUM_W-1:0] err_im0_reg;
  reg signed [SUM_W:0] err_re_reg;
  reg signed [SUM_W:0] err_im_reg;
  reg err_ready_reg;

  // The shift by 14 drops the fraction bits of the difference
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [PART_W-1:0] error_part;
    input signed [SUM_W:0] total;
    input signed [Z_W:0] z_term;
    reg signed [SUM_W+1:0] diff;
    reg signed [SUM_W-COEF_FRAC+1:0] shifted;
    begin
      diff = {total[SUM_W], total} - {{(SUM_W - Z_W + 1) {z_term[Z_W]}}, z_term};
      shifted = diff[SUM_W+1:COEF_FRAC];
      if (shifted[SUM_W-COEF_FRAC+1:PART_W-1] == {(SUM_W - COEF_FRAC - PART_W + 3) {shifted[SUM_W-COEF_FRAC+1]}}) begin
        error_part = shifted[PART_W-1:0];
      end else begin
        error_part = {shifted[SUM_W-COEF_FRAC+1], {(PART_W - 1) {~shifted[SUM_W-COEF_FRAC+1]}}};
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      err_ready_reg <= 1'b0;
    end else begin
      err_ready_reg <= tag_err1;
    end
    if (tag_err0) begin
      err_re0_reg <= sum_re;
      err_im0_reg <= sum_im;
    end
    if (tag_err1) begin
      err_re_reg <= err_re0_reg + sum_re;
      err_im_reg <= err_im0_reg + sum_im;
    end
    if (err_ready_reg) begin
      e_next_reg <= {error_part(err_im_reg, z_term_im), error_part(err_re_reg, z_term_re)};
    end
  end

  // VERIFY sums, E in the real part of the first issue of a sample and X in its imaginary part
  reg signed  [ACC_W-1:0] ver_e_reg;
  reg signed  [ACC_W-1:0] ver_x_sum_reg;
  wire signed [ACC_W-1:0] ver_e_term = {{(ACC_W - SUM_W) {sum_re[SUM_W-1]}}, sum_re};
  wire signed [ACC_W-1:0] ver_x_term = {{(ACC_W - SUM_W) {sum_im[SUM_W-1]}}, sum_im};

  always @(posedge clk) begin
    if (clear) begin
      ver_e_reg     <= {ACC_W{1'b0}};
      ver_x_sum_reg <= {ACC_W{1'b0}};
    end else begin
      if (tag_ver_e) begin
        ver_e_reg     <= ver_e_reg + ver_e_term;
        ver_x_sum_reg <= ver_x_sum_reg + ver_x_term;
      end
    end
  end

  // Row sums of the product modes, six limb columns a part
  reg signed [PACC_W-1:0] col_re_reg[0:CLASSES-1];
  reg signed [PACC_W-1:0] col_im_reg[0:CLASSES-1];
  reg signed [PACC_W-1:0] col_re_next[0:CLASSES-1];
  reg signed [PACC_W-1:0] col_im_next[0:CLASSES-1];
  wire signed [PACC_W-1:0] sum_re_wide = {{(PACC_W - SUM_W) {sum_re[SUM_W-1]}}, sum_re};
  wire signed [PACC_W-1:0] sum_im_wide = {{(PACC_W - SUM_W) {sum_im[SUM_W-1]}}, sum_im};
  wire signed [PACC_W-1:0] term_re = tag_neg ? -sum_re_wide : sum_re_wide;
  wire signed [PACC_W-1:0] term_im = tag_neg ? -sum_im_wide : sum_im_wide;
  integer class_num;
  integer class_load;

  always @(*) begin
    for (class_num = 0; class_num < CLASSES; class_num = class_num + 1) begin
      col_re_next[class_num] = tag_first ? {PACC_W{1'b0}} : col_re_reg[class_num];
      col_im_next[class_num] = tag_first ? {PACC_W{1'b0}} : col_im_reg[class_num];
      if (tag_class == class_num[CLASS_W-1:0]) begin
        col_re_next[class_num] = col_re_next[class_num] + term_re;
        col_im_next[class_num] = col_im_next[class_num] + term_im;
      end
    end
  end

  // Carry of the six columns into 96 bits, one column a cycle
  reg [PACC_W*CLASSES-1:0] carry_re_cols;
  reg [PACC_W*CLASSES-1:0] carry_im_cols;
  reg signed [PACC_W-1:0] carry_re_reg;
  reg signed [PACC_W-1:0] carry_im_reg;
  reg [CHUNKS_W-1:0] chunk_re_reg;
  reg [CHUNKS_W-1:0] chunk_im_reg;
  reg [2:0] carry_step_reg;
  reg carry_busy_reg;
  reg carry_masked_reg;
  reg [ROW_W-1:0] carry_row_reg;
  reg result_wr_reg;
  reg [ROW_W-1:0] result_row_reg;

  wire signed [PACC_W-1:0] carry_col_re = carry_re_cols[PACC_W-1:0];
  wire signed [PACC_W-1:0] carry_col_im = carry_im_cols[PACC_W-1:0];
  wire signed [PACC_W-1:0] carry_sum_re = carry_col_re + carry_re_reg;
  wire signed [PACC_W-1:0] carry_sum_im = carry_col_im + carry_im_reg;
  wire carry_take = tag_row && tag_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      carry_busy_reg <= 1'b0;
      result_wr_reg  <= 1'b0;
    end else begin
      if (carry_take) begin
        carry_busy_reg <= 1'b1;
      end else if (carry_step_reg == LAST_CLASS) begin
        carry_busy_reg <= 1'b0;
      end
      result_wr_reg <= carry_busy_reg && carry_step_reg == LAST_CLASS;
    end
  end

  always @(posedge clk) begin
    if (tag_row) begin
      for (class_load = 0; class_load < CLASSES; class_load = class_load + 1) begin
        col_re_reg[class_load] <= col_re_next[class_load];
        col_im_reg[class_load] <= col_im_next[class_load];
      end
    end
    if (carry_take) begin
      for (class_load = 0; class_load < CLASSES; class_load = class_load + 1) begin
        carry_re_cols[class_load*PACC_W+:PACC_W] <= col_re_next[class_load];
        carry_im_cols[class_load*PACC_W+:PACC_W] <= col_im_next[class_load];
      end
      carry_re_reg     <= {PACC_W{1'b0}};
      carry_im_reg     <= {PACC_W{1'b0}};
      carry_step_reg   <= 3'd0;
      carry_masked_reg <= tag_masked;
      carry_row_reg    <= tag_index;
    end else if (carry_busy_reg) begin
      carry_re_cols  <= carry_re_cols >> PACC_W;
      carry_im_cols  <= carry_im_cols >> PACC_W;
      carry_re_reg   <= carry_sum_re >>> LIMB_W;
      carry_im_reg   <= carry_sum_im >>> LIMB_W;
      chunk_re_reg   <= {carry_sum_re[LIMB_W-1:0], chunk_re_reg[CHUNKS_W-1:LIMB_W]};
      chunk_im_reg   <= {carry_sum_im[LIMB_W-1:0], chunk_im_reg[CHUNKS_W-1:LIMB_W]};
      carry_step_reg <= carry_step_reg + 3'd1;
    end
    result_row_reg <= carry_row_reg;
  end

  wire [2*RES_W-1:0] result_data = carry_masked_reg ? {2 * RES_W{1'b0}} : {chunk_im_reg[RES_W-1:0], chunk_re_reg[RES_W-1:0]};

  sbd_ram_1r1w #(
      .DEPTH (ROWS),
      .WIDTH (2 * RES_W),
      .ADDR_W(ROW_W)
  ) u_results (
      .clk    (clk),
      .wr_en  (result_wr_reg),
      .wr_addr(result_row_reg),
      .wr_data(result_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  assign e_next = e_next_reg;
  assign ver_e = ver_e_reg;
  assign ver_x = ver_x_sum_reg;
  assign result_wr = result_wr_reg;
  assign result_row = result_row_reg;

endmodule
