// Port sharing and result decode of the solver. The load unit and the
// refinement share the accumulator read port and the vector file write port,
// the load unit and the factor write-back share the matrix RAM, and the pivots
// share the reciprocal square root with the refinement. Each MAC result is
// steered by its kind, the top three bits of its tag.
module sbd_solver_route #(
    parameter integer OP_W       = 18,
    parameter integer ACC_W      = 48,
    parameter integer VEC_W      = 28,
    parameter integer EXP_W      = 9,
    parameter integer ADDR_W     = 9,
    parameter integer RSQRT_IN_W = 34,
    parameter integer RSQRT_FRAC = 22,
    parameter integer RECIP_W    = 17
) (
    input  wire                    refine_active,
    input  wire                    load_acc_rd_en,
    input  wire [             8:0] load_acc_rd_addr,
    input  wire                    refine_acc_rd_en,
    input  wire [             8:0] refine_acc_rd_addr,
    output wire                    acc_rd_en,
    output wire [             8:0] acc_rd_addr,
    input  wire                    load_ram_wr_en,
    input  wire [      ADDR_W-1:0] load_ram_wr_addr,
    input  wire [      2*OP_W-1:0] load_ram_wr_data,
    input  wire                    factor_wr_en,
    input  wire [      ADDR_W-1:0] factor_wr_addr,
    input  wire [      2*OP_W-1:0] factor_wr_data,
    output wire                    ram_wr_en,
    output wire [      ADDR_W-1:0] ram_wr_addr,
    output wire [      2*OP_W-1:0] ram_wr_data,
    input  wire                    load_vec_wr_en,
    input  wire [             4:0] load_vec_wr_index,
    input  wire [     2*VEC_W-1:0] load_vec_wr_mant,
    input  wire [       EXP_W-1:0] load_vec_wr_exp,
    input  wire                    refine_vec_wr_en,
    input  wire [             4:0] refine_vec_wr_index,
    input  wire [     2*VEC_W-1:0] refine_vec_wr_mant,
    input  wire [       EXP_W-1:0] refine_vec_wr_exp,
    output wire                    vec_wr_en,
    output wire [             4:0] vec_wr_index,
    output wire [     2*VEC_W-1:0] vec_wr_mant,
    output wire [       EXP_W-1:0] vec_wr_exp,
    input  wire                    op_valid,
    input  wire                    mac_busy,
    input  wire                    mac_out_valid,
    input  wire [       ACC_W-1:0] mac_out_i,
    input  wire [             2:0] out_kind,
    input  wire                    sub_wait,
    output wire                    pipe_busy,
    output wire                    pivot_valid,
    output wire                    pivot_bad,
    output wire                    vec_write,
    output wire                    high_valid,
    output wire                    low_valid,
    output wire                    sub_capture,
    input  wire                    refine_rsqrt_valid,
    input  wire [  RSQRT_IN_W-1:0] refine_rsqrt_data,
    output wire                    rsqrt_in_valid,
    output wire [  RSQRT_IN_W-1:0] rsqrt_in_data,
    input  wire                    rsqrt_valid,
    input  wire                    rsqrt_user,
    input  wire [  RSQRT_FRAC+1:0] rsqrt_mant,
    output wire                    pivot_rsqrt_valid,
    output wire                    refine_rsqrt_done,
    output wire [     RECIP_W-1:0] recip_new
);

  localparam integer RECIP_DROP = RSQRT_FRAC + 2 - RECIP_W;

  // Result kinds
  localparam [2:0] K_PIVOT = 3'd0;
  localparam [2:0] K_VEC = 3'd4;
  localparam [2:0] K_MU_HIGH = 3'd5;
  localparam [2:0] K_MU_LOW = 3'd6;

  // Accumulator reads, never both at once
  assign acc_rd_en   = load_acc_rd_en || refine_acc_rd_en;
  assign acc_rd_addr = refine_active ? refine_acc_rd_addr : load_acc_rd_addr;

  // Matrix RAM writes
  assign ram_wr_en   = load_ram_wr_en || factor_wr_en;
  assign ram_wr_addr = load_ram_wr_en ? load_ram_wr_addr : factor_wr_addr;
  assign ram_wr_data = load_ram_wr_en ? load_ram_wr_data : factor_wr_data;

  // Vector file loads
  assign vec_wr_en    = load_vec_wr_en || refine_vec_wr_en;
  assign vec_wr_index = refine_vec_wr_en ? refine_vec_wr_index : load_vec_wr_index;
  assign vec_wr_mant  = refine_vec_wr_en ? refine_vec_wr_mant : load_vec_wr_mant;
  assign vec_wr_exp   = refine_vec_wr_en ? refine_vec_wr_exp : load_vec_wr_exp;

  // MAC results
  assign pipe_busy   = op_valid || mac_busy;
  assign pivot_valid = mac_out_valid && out_kind == K_PIVOT;
  assign pivot_bad   = mac_out_i[ACC_W-1] || mac_out_i == {ACC_W{1'b0}};
  assign vec_write   = mac_out_valid && out_kind == K_VEC;
  assign high_valid  = mac_out_valid && out_kind == K_MU_HIGH;
  assign low_valid   = mac_out_valid && out_kind == K_MU_LOW;
  assign sub_capture = sub_wait && mac_out_valid;

  // Reciprocal square root, pivots and refinement
  assign rsqrt_in_valid    = (pivot_valid && !pivot_bad) || refine_rsqrt_valid;
  assign rsqrt_in_data     = refine_rsqrt_valid ? refine_rsqrt_data : mac_out_i[RSQRT_IN_W-1:0];
  assign pivot_rsqrt_valid = rsqrt_valid && !rsqrt_user;
  assign refine_rsqrt_done = rsqrt_valid && rsqrt_user;

  // The seed unit returns a Q2.22 mantissa a few LSB below the true value, so
  // rounding it to 17 bits leaves an error of half an LSB and no bias.
  wire [RSQRT_FRAC+1:0] recip_round = rsqrt_mant + (1 << (RECIP_DROP - 1));
  wire [RECIP_DROP-1:0] recip_round_unused = recip_round[RECIP_DROP-1:0];

  assign recip_new = recip_round[RSQRT_FRAC+1:RECIP_DROP];

endmodule
