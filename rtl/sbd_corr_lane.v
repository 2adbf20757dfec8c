// One complex MAC lane of the correlation engine with its accumulator file.
// A product is conj(a)·b or a·b of two 18-bit complex operands. It is added
// to the file entry named with it, or passed on to the lane sum, or both. In
// the product modes operand a is a limb of one of the lane's own entries.
module sbd_corr_lane #(
    parameter PART_W  = 18,
    parameter ACC_W   = 50,
    parameter ENTRIES = 22,
    parameter ENTRY_W = 5,
    parameter LIMB_W  = 17
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                issue_file,
    input  wire [         1:0] issue_limb,
    input  wire                issue_conj,
    input  wire [2*PART_W-1:0] issue_a,
    input  wire [2*PART_W-1:0] issue_b,
    input  wire [ ENTRY_W-1:0] issue_entry,
    input  wire                issue_acc,
    input  wire                issue_clear,
    input  wire                issue_sum,
    input  wire                rd_en,
    input  wire [ ENTRY_W-1:0] rd_addr,
    output wire [ 2*ACC_W-1:0] rd_data,
    output wire                prod_sum,
    output wire [  2*PART_W:0] prod_re,
    output wire [  2*PART_W:0] prod_im,
    output wire                acc_write
);

  localparam integer MULT_W = 2 * PART_W;
  localparam integer PROD_W = MULT_W + 1;
  localparam integer TOP_LIMB_W = ACC_W - 2 * LIMB_W;
  localparam [1:0] LIMB_MID = 2'd1;
  localparam [1:0] LIMB_TOP = 2'd2;

  function automatic [PART_W-1:0] limb_of;
    input [ACC_W-1:0] value;
    input [1:0] limb;
    begin
      case (limb)
        LIMB_MID: limb_of = {{(PART_W - LIMB_W) {1'b0}}, value[2*LIMB_W-1:LIMB_W]};
        LIMB_TOP: limb_of = {{(PART_W - TOP_LIMB_W) {value[ACC_W-1]}}, value[ACC_W-1:2*LIMB_W]};
        default:  limb_of = {{(PART_W - LIMB_W) {1'b0}}, value[LIMB_W-1:0]};
      endcase
    end
  endfunction

  // Issue
  reg file0_reg;
  reg [1:0] limb0_reg;
  reg conj0_reg;
  reg [2*PART_W-1:0] a0_reg;
  reg [2*PART_W-1:0] b0_reg;
  reg [ENTRY_W-1:0] entry0_reg;
  reg acc0_reg;
  reg clear0_reg;
  reg sum0_reg;

  // Operand select
  reg file1_reg;
  reg [1:0] limb1_reg;
  reg conj1_reg;
  reg [2*PART_W-1:0] a1_reg;
  reg [2*PART_W-1:0] b1_reg;
  reg [ENTRY_W-1:0] entry1_reg;
  reg acc1_reg;
  reg clear1_reg;
  reg sum1_reg;

  // Multiply
  reg signed [PART_W-1:0] a_re2_reg;
  reg signed [PART_W-1:0] a_im2_reg;
  reg signed [PART_W-1:0] b_re2_reg;
  reg signed [PART_W-1:0] b_im2_reg;
  reg conj2_reg;
  reg [ENTRY_W-1:0] entry2_reg;
  reg acc2_reg;
  reg clear2_reg;
  reg sum2_reg;

  // Complex combine
  reg signed [MULT_W-1:0] rr3_reg;
  reg signed [MULT_W-1:0] ii3_reg;
  reg signed [MULT_W-1:0] ri3_reg;
  reg signed [MULT_W-1:0] ir3_reg;
  reg conj3_reg;
  reg [ENTRY_W-1:0] entry3_reg;
  reg acc3_reg;
  reg clear3_reg;
  reg sum3_reg;

  // Accumulate
  reg signed [PROD_W-1:0] re4_reg;
  reg signed [PROD_W-1:0] im4_reg;
  reg [ENTRY_W-1:0] entry4_reg;
  reg acc4_reg;
  reg clear4_reg;
  reg sum4_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      file0_reg <= 1'b0;
      acc0_reg  <= 1'b0;
      sum0_reg  <= 1'b0;
      file1_reg <= 1'b0;
      acc1_reg  <= 1'b0;
      sum1_reg  <= 1'b0;
      acc2_reg  <= 1'b0;
      sum2_reg  <= 1'b0;
      acc3_reg  <= 1'b0;
      sum3_reg  <= 1'b0;
      acc4_reg  <= 1'b0;
      sum4_reg  <= 1'b0;
    end else begin
      file0_reg <= issue_file;
      acc0_reg  <= issue_acc;
      sum0_reg  <= issue_sum;
      file1_reg <= file0_reg;
      acc1_reg  <= acc0_reg;
      sum1_reg  <= sum0_reg;
      acc2_reg  <= acc1_reg;
      sum2_reg  <= sum1_reg;
      acc3_reg  <= acc2_reg;
      sum3_reg  <= sum2_reg;
      acc4_reg  <= acc3_reg;
      sum4_reg  <= sum3_reg;
    end
  end

  // Accumulator file
  wire [2*ACC_W-1:0] file_data;
  wire file_rd_en = acc3_reg || file0_reg || rd_en;
  wire [ENTRY_W-1:0] file_rd_addr = acc3_reg ? entry3_reg : file0_reg ? entry0_reg : rd_addr;
  wire signed [ACC_W-1:0] file_re = file_data[ACC_W-1:0];
  wire signed [ACC_W-1:0] file_im = file_data[2*ACC_W-1:ACC_W];
  wire signed [ACC_W-1:0] sum_re = file_re + {{(ACC_W - PROD_W) {re4_reg[PROD_W-1]}}, re4_reg};
  wire signed [ACC_W-1:0] sum_im = file_im + {{(ACC_W - PROD_W) {im4_reg[PROD_W-1]}}, im4_reg};
  wire [2*ACC_W-1:0] wr_data = clear4_reg ? {2 * ACC_W{1'b0}} : {sum_im, sum_re};

  sbd_ram_1r1w #(
      .DEPTH (ENTRIES),
      .WIDTH (2 * ACC_W),
      .ADDR_W(ENTRY_W)
  ) u_file (
      .clk    (clk),
      .wr_en  (acc4_reg),
      .wr_addr(entry4_reg),
      .wr_data(wr_data),
      .rd_en  (file_rd_en),
      .rd_addr(file_rd_addr),
      .rd_data(file_data)
  );

  // Pipeline data
  always @(posedge clk) begin
    limb0_reg  <= issue_limb;
    conj0_reg  <= issue_conj;
    a0_reg     <= issue_a;
    b0_reg     <= issue_b;
    entry0_reg <= issue_entry;
    clear0_reg <= issue_clear;

    limb1_reg  <= limb0_reg;
    conj1_reg  <= conj0_reg;
    a1_reg     <= a0_reg;
    b1_reg     <= b0_reg;
    entry1_reg <= entry0_reg;
    clear1_reg <= clear0_reg;

    if (file1_reg) begin
      a_re2_reg <= limb_of(file_re, limb1_reg);
      a_im2_reg <= limb_of(file_im, limb1_reg);
    end else begin
      a_re2_reg <= a1_reg[PART_W-1:0];
      a_im2_reg <= a1_reg[2*PART_W-1:PART_W];
    end
    b_re2_reg  <= b1_reg[PART_W-1:0];
    b_im2_reg  <= b1_reg[2*PART_W-1:PART_W];
    conj2_reg  <= conj1_reg;
    entry2_reg <= entry1_reg;
    clear2_reg <= clear1_reg;

    rr3_reg    <= a_re2_reg * b_re2_reg;
    ii3_reg    <= a_im2_reg * b_im2_reg;
    ri3_reg    <= a_re2_reg * b_im2_reg;
    ir3_reg    <= a_im2_reg * b_re2_reg;
    conj3_reg  <= conj2_reg;
    entry3_reg <= entry2_reg;
    clear3_reg <= clear2_reg;

    if (conj3_reg) begin
      re4_reg <= rr3_reg + ii3_reg;
      im4_reg <= ri3_reg - ir3_reg;
    end else begin
      re4_reg <= rr3_reg - ii3_reg;
      im4_reg <= ri3_reg + ir3_reg;
    end
    entry4_reg <= entry3_reg;
    clear4_reg <= clear3_reg;
  end

  assign rd_data   = file_data;
  assign prod_sum  = sum4_reg;
  assign prod_re   = re4_reg;
  assign prod_im   = im4_reg;
  assign acc_write = acc4_reg;

endmodule
