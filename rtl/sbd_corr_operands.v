`include "sbd_defs.vh"

// Operand side of the correlator. We time the 22-cycle sample slots of GRAM,
// keep the basis of the current and the previous sample, e(n-1), z, the
// product-mode vector and the VERIFY pair, and pick the two factors, the
// accumulator entry and the flags of every logical lane from the schedule
// words. The selection is registered before it is rotated onto the lanes.
module sbd_corr_operands #(
    parameter LANES   = 16,
    parameter PART_W  = 18,
    parameter Z_W     = 32,
    parameter COLUMNS = 24,
    parameter SLOTS   = 22,
    parameter ENTRY_W = 5,
    parameter VEC_W   = 35,
    parameter LIMB_W  = 17
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   start,
    input  wire                                   u_valid,
    input  wire                                   u_last,
    input  wire [           COLUMNS*2*PART_W-1:0] u_bus,
    input  wire [                        Z_W-1:0] u_z,
    input  wire [                   2*PART_W-1:0] e_next,
    input  wire                                   vec_load,
    input  wire [                    ENTRY_W-1:0] count,
    output wire [                    ENTRY_W-1:0] vec_addr,
    input  wire [                    2*VEC_W-1:0] vec_data,
    input  wire                                   pair_take,
    input  wire [                   2*PART_W-1:0] pair_y,
    input  wire [                        Z_W-1:0] pair_z,
    input  wire                                   clear,
    output wire                                   slot,
    output wire [                    ENTRY_W-1:0] slot_cycle,
    output wire                                   slot_extra,
    output wire                                   slot_end,
    input  wire [LANES*(3+2*$clog2(COLUMNS))-1:0] gram_word,
    input  wire [                    COLUMNS-1:0] column_mask,
    input  wire [           COLUMNS*2*PART_W-1:0] coef,
    input  wire                                   rows_issue,
    input  wire                                   b_round,
    input  wire [                            1:0] a_limb,
    input  wire                                   v_high,
    input  wire [        LANES*(2*ENTRY_W+2)-1:0] prod_word,
    input  wire [              $clog2(LANES)-1:0] b_lane,
    input  wire [                    ENTRY_W-1:0] b_entry,
    input  wire [                            5:0] vec_frac,
    output wire [                            2:0] frac_limb,
    input  wire                                   ver_first,
    input  wire                                   ver_second,
    output wire [                      LANES-1:0] issue_file,
    output wire [                    2*LANES-1:0] issue_limb,
    output wire [                      LANES-1:0] issue_conj,
    output wire [             LANES*2*PART_W-1:0] issue_a,
    output wire [             LANES*2*PART_W-1:0] issue_b,
    output wire [              LANES*ENTRY_W-1:0] issue_entry,
    output wire [                      LANES-1:0] issue_acc,
    output wire [                      LANES-1:0] issue_clear,
    output wire [                      LANES-1:0] issue_sum
);

  localparam integer LANE_W = $clog2(LANES);
  localparam integer COL_W = $clog2(COLUMNS);
  localparam integer CPLX_W = 2 * PART_W;
  localparam integer Z_PART_W = Z_W / 2;

  // Schedule fields, as written by the generator
  localparam integer KIND_W = 3;
  localparam integer GRAM_FIELD_W = KIND_W + 2 * COL_W;
  localparam integer PROD_FIELD_W = 2 * ENTRY_W + 2;
  localparam [KIND_W-1:0] KIND_ERR = 3'd1;
  localparam [KIND_W-1:0] KIND_GRAM = 3'd2;
  localparam [KIND_W-1:0] KIND_BVEC = 3'd3;
  localparam [KIND_W-1:0] KIND_EE = 3'd4;
  localparam [KIND_W-1:0] KIND_EZ = 3'd5;

  localparam integer FRAC_W = 6;
  localparam [PART_W-1:0] UNITY = 1 << 15;
  localparam [PART_W-1:0] ONE = 1;

  function automatic [PART_W-1:0] v_limb;
    input [VEC_W-1:0] value;
    input high;
    begin
      if (high) begin
        v_limb = value[VEC_W-1:LIMB_W];
      end else begin
        v_limb = {{(PART_W - LIMB_W) {1'b0}}, value[LIMB_W-1:0]};
      end
    end
  endfunction

  function automatic [PART_W-1:0] z_part;
    input [Z_PART_W-1:0] value;
    begin
      z_part = {{(PART_W - Z_PART_W) {value[Z_PART_W-1]}}, value};
    end
  endfunction

  function automatic [PART_W-1:0] z_negated;
    input [Z_PART_W-1:0] value;
    begin
      z_negated = -z_part(value);
    end
  endfunction

  // Sample slots: three pairs fill the memory taps, e lags one sample
  localparam integer LAST_SLOT_INT = SLOTS - 1;
  localparam [ENTRY_W-1:0] LAST_SLOT = LAST_SLOT_INT[ENTRY_W-1:0];
  localparam [2:0] GRAM_FIRST = 3'd3;
  localparam [2:0] BVEC_FIRST = 3'd4;

  reg slot_reg;
  reg [ENTRY_W-1:0] slot_cycle_reg;
  reg slot_extra_reg;
  reg slot_last_reg;
  reg [2:0] started_reg;
  reg gram_en_reg;
  reg bvec_en_reg;

  wire extra_start = slot_end && slot_last_reg && !slot_extra_reg;
  wire slot_start = u_valid || extra_start;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_reg       <= 1'b0;
      slot_cycle_reg <= {ENTRY_W{1'b0}};
      slot_extra_reg <= 1'b0;
      slot_last_reg  <= 1'b0;
      started_reg    <= 3'd0;
      gram_en_reg    <= 1'b0;
      bvec_en_reg    <= 1'b0;
    end else if (start) begin
      slot_reg    <= 1'b0;
      started_reg <= 3'd0;
    end else if (slot_start) begin
      slot_reg       <= 1'b1;
      slot_cycle_reg <= {ENTRY_W{1'b0}};
      slot_extra_reg <= extra_start;
      slot_last_reg  <= u_last;
      gram_en_reg    <= !extra_start && started_reg >= GRAM_FIRST;
      bvec_en_reg    <= started_reg >= BVEC_FIRST;
      if (started_reg != BVEC_FIRST) begin
        started_reg <= started_reg + 3'd1;
      end
    end else if (slot_end) begin
      slot_reg <= 1'b0;
    end else if (slot_reg) begin
      slot_cycle_reg <= slot_cycle_reg + 1'b1;
    end
  end

  assign slot = slot_reg;
  assign slot_cycle = slot_cycle_reg;
  assign slot_extra = slot_extra_reg;
  assign slot_end = slot_reg && slot_cycle_reg == LAST_SLOT;

  // Basis of this and the previous sample, e(n-1) and z
  reg [CPLX_W-1:0] u_cur[0:COLUMNS-1];
  reg [CPLX_W-1:0] u_prev[0:COLUMNS-1];
  reg [CPLX_W-1:0] e_prev_reg;
  reg [Z_W-1:0] z_cur_reg;
  integer col;

  always @(posedge clk) begin
    if (slot_start) begin
      for (col = 0; col < COLUMNS; col = col + 1) begin
        u_prev[col] <= u_cur[col];
      end
      e_prev_reg <= e_next;
    end
    if (u_valid) begin
      for (col = 0; col < COLUMNS; col = col + 1) begin
        u_cur[col] <= u_bus[col*CPLX_W+:CPLX_W];
      end
      z_cur_reg <= u_z;
    end
  end

  // VERIFY pair. The first issue of a sample sums |ỹ - x|^2 in the real part
  // and |x|^2, as conj(x)·jx, in the imaginary part. The second sums
  // conj(x)·(ỹ - x) for the steadiness check.
  reg [CPLX_W-1:0] ver_y_reg;
  reg [Z_W-1:0] ver_x_reg;

  always @(posedge clk) begin
    if (pair_take) begin
      ver_y_reg <= pair_y;
      ver_x_reg <= pair_z;
    end
  end

  wire [Z_PART_W-1:0] ver_x_i = ver_x_reg[Z_PART_W-1:0];
  wire [Z_PART_W-1:0] ver_x_q = ver_x_reg[Z_W-1:Z_PART_W];
  wire [CPLX_W-1:0] ver_x_operand = {z_part(ver_x_q), z_part(ver_x_i)};
  wire [CPLX_W-1:0] ver_x_negated = {z_negated(ver_x_q), z_negated(ver_x_i)};
  wire [CPLX_W-1:0] ver_x_turned = {z_part(ver_x_i), z_negated(ver_x_q)};

  // Vector of the product modes. The solver registers its read port, so we
  // address each entry a cycle before we capture it and hold entry 0 between
  // loads. The solver's vector must therefore be in place in the start cycle.
  localparam integer LAST_COLUMN_INT = COLUMNS - 1;
  localparam [ENTRY_W-1:0] LAST_COLUMN = LAST_COLUMN_INT[ENTRY_W-1:0];

  reg [2*VEC_W-1:0] vec_file[0:COLUMNS-1];

  assign vec_addr = vec_load && count != LAST_COLUMN ? count + 1'b1 : {ENTRY_W{1'b0}};

  always @(posedge clk) begin
    if (vec_load) begin
      vec_file[count] <= vec_data;
    end
  end

  // 2^F of the vector as 2^f at limb column F / 17
  localparam [FRAC_W-1:0] FRAC_LIMB1 = 6'd17;
  localparam [FRAC_W-1:0] FRAC_LIMB2 = 6'd34;
  localparam [FRAC_W-1:0] FRAC_LIMB3 = 6'd51;

  reg [FRAC_W-1:0] frac_reg;
  reg [2:0] frac_limb_reg;
  reg [PART_W-1:0] frac_scale_reg;

  always @(posedge clk) begin
    if (vec_load) begin
      frac_reg <= vec_frac;
    end
  end

  always @(posedge clk) begin
    if (frac_reg >= FRAC_LIMB3) begin
      frac_limb_reg  <= 3'd3;
      frac_scale_reg <= ONE << (frac_reg - FRAC_LIMB3);
    end else if (frac_reg >= FRAC_LIMB2) begin
      frac_limb_reg  <= 3'd2;
      frac_scale_reg <= ONE << (frac_reg - FRAC_LIMB2);
    end else if (frac_reg >= FRAC_LIMB1) begin
      frac_limb_reg  <= 3'd1;
      frac_scale_reg <= ONE << (frac_reg - FRAC_LIMB1);
    end else begin
      frac_limb_reg  <= 3'd0;
      frac_scale_reg <= ONE << frac_reg;
    end
  end

  assign frac_limb = frac_limb_reg;

  // Selection for each logical lane
  reg [LANES-1:0] iss_file;
  reg [2*LANES-1:0] iss_limb;
  reg [LANES-1:0] iss_conj;
  reg [LANES*CPLX_W-1:0] iss_a;
  reg [LANES*CPLX_W-1:0] iss_b;
  reg [LANES*ENTRY_W-1:0] iss_entry;
  reg [LANES-1:0] iss_acc;
  reg [LANES-1:0] iss_clear;
  reg [LANES-1:0] iss_sum;

  reg [KIND_W-1:0] kind;
  reg [COL_W-1:0] index_i;
  reg [COL_W-1:0] index_j;
  reg diagonal_fill;
  reg [PROD_FIELD_W-1:0] term;
  reg [2*VEC_W-1:0] vec_value;
  integer lane;

  always @(*) begin
    iss_file      = {LANES{1'b0}};
    iss_limb      = {2 * LANES{1'b0}};
    iss_conj      = {LANES{1'b0}};
    iss_a         = {LANES * CPLX_W{1'b0}};
    iss_b         = {LANES * CPLX_W{1'b0}};
    iss_entry     = {LANES * ENTRY_W{1'b0}};
    iss_acc       = {LANES{1'b0}};
    iss_clear     = {LANES{1'b0}};
    iss_sum       = {LANES{1'b0}};
    kind          = {KIND_W{1'b0}};
    index_i       = {COL_W{1'b0}};
    index_j       = {COL_W{1'b0}};
    diagonal_fill = 1'b0;
    term          = {PROD_FIELD_W{1'b0}};
    vec_value     = {2 * VEC_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (clear) begin
        iss_acc[lane] = 1'b1;
        iss_clear[lane] = 1'b1;
        iss_entry[lane*ENTRY_W+:ENTRY_W] = count;
      end else if (slot_reg) begin
        kind = gram_word[lane*GRAM_FIELD_W+:KIND_W];
        index_i = gram_word[lane*GRAM_FIELD_W+KIND_W+:COL_W];
        index_j = gram_word[lane*GRAM_FIELD_W+KIND_W+COL_W+:COL_W];
        diagonal_fill = index_i == index_j && column_mask[index_i];
        iss_entry[lane*ENTRY_W+:ENTRY_W] = slot_cycle_reg;
        case (kind)
          KIND_ERR: begin
            iss_a[lane*CPLX_W+:CPLX_W] = u_cur[index_j];
            iss_b[lane*CPLX_W+:CPLX_W] = coef[index_j*CPLX_W+:CPLX_W];
            iss_sum[lane] = !slot_extra_reg;
          end
          KIND_GRAM: begin
            iss_a[lane*CPLX_W+:CPLX_W] = diagonal_fill ? {{PART_W{1'b0}}, UNITY} : u_cur[index_i];
            iss_b[lane*CPLX_W+:CPLX_W] = diagonal_fill ? {{PART_W{1'b0}}, UNITY} : u_cur[index_j];
            iss_conj[lane] = 1'b1;
            iss_acc[lane] = gram_en_reg;
          end
          KIND_BVEC: begin
            iss_a[lane*CPLX_W+:CPLX_W] = u_prev[index_i];
            iss_b[lane*CPLX_W+:CPLX_W] = e_prev_reg;
            iss_conj[lane] = 1'b1;
            iss_acc[lane] = bvec_en_reg;
          end
          KIND_EE: begin
            iss_a[lane*CPLX_W+:CPLX_W] = e_prev_reg;
            iss_b[lane*CPLX_W+:CPLX_W] = e_prev_reg;
            iss_conj[lane] = 1'b1;
            iss_acc[lane] = bvec_en_reg;
          end
          KIND_EZ: begin
            iss_a[lane*CPLX_W+:CPLX_W] = {
              z_part(z_cur_reg[Z_W-1:Z_PART_W]), z_part(z_cur_reg[Z_PART_W-1:0])
            };
            iss_b[lane*CPLX_W+:CPLX_W] = iss_a[lane*CPLX_W+:CPLX_W];
            iss_conj[lane] = 1'b1;
            iss_acc[lane] = gram_en_reg;
          end
          default: begin
          end
        endcase
      end else if (rows_issue && !b_round) begin
        term = prod_word[lane*PROD_FIELD_W+:PROD_FIELD_W];
        vec_value = vec_file[term[PROD_FIELD_W-1:ENTRY_W+2]];
        iss_file[lane] = 1'b1;
        iss_limb[2*lane+:2] = a_limb;
        iss_conj[lane] = term[ENTRY_W+1];
        iss_entry[lane*ENTRY_W+:ENTRY_W] = term[ENTRY_W:1];
        iss_b[lane*CPLX_W+:CPLX_W] = {
          v_limb(vec_value[2*VEC_W-1:VEC_W], v_high), v_limb(vec_value[VEC_W-1:0], v_high)
        };
        iss_sum[lane] = term[0];
      end else if (rows_issue && lane[LANE_W-1:0] == b_lane) begin
        iss_file[lane] = 1'b1;
        iss_limb[2*lane+:2] = a_limb;
        iss_entry[lane*ENTRY_W+:ENTRY_W] = b_entry;
        iss_b[lane*CPLX_W+:CPLX_W] = {{PART_W{1'b0}}, frac_scale_reg};
        iss_sum[lane] = 1'b1;
      end else if (ver_first) begin
        if (lane == 0) begin
          iss_a[lane*CPLX_W+:CPLX_W] = ver_y_reg;
          iss_b[lane*CPLX_W+:CPLX_W] = ver_y_reg;
        end else if (lane == 1) begin
          iss_a[lane*CPLX_W+:CPLX_W] = ver_y_reg;
          iss_b[lane*CPLX_W+:CPLX_W] = ver_x_negated;
        end else if (lane == 2) begin
          iss_a[lane*CPLX_W+:CPLX_W] = ver_x_negated;
          iss_b[lane*CPLX_W+:CPLX_W] = ver_y_reg;
        end else if (lane == 3) begin
          iss_a[lane*CPLX_W+:CPLX_W] = ver_x_operand;
          iss_b[lane*CPLX_W+:CPLX_W] = ver_x_operand;
        end else if (lane == 4) begin
          iss_a[lane*CPLX_W+:CPLX_W] = ver_x_operand;
          iss_b[lane*CPLX_W+:CPLX_W] = ver_x_turned;
        end
        iss_sum[lane]  = lane < 5;
        iss_conj[lane] = 1'b1;
      end else if (ver_second) begin
        if (lane == 0) begin
          iss_a[lane*CPLX_W+:CPLX_W] = ver_x_operand;
          iss_b[lane*CPLX_W+:CPLX_W] = ver_y_reg;
        end else if (lane == 1) begin
          iss_a[lane*CPLX_W+:CPLX_W] = ver_x_operand;
          iss_b[lane*CPLX_W+:CPLX_W] = ver_x_negated;
        end
        iss_sum[lane]  = lane < 2;
        iss_conj[lane] = 1'b1;
      end
    end
  end

  // Issue register
  reg [LANES-1:0] iss_file_reg;
  reg [2*LANES-1:0] iss_limb_reg;
  reg [LANES-1:0] iss_conj_reg;
  reg [LANES*CPLX_W-1:0] iss_a_reg;
  reg [LANES*CPLX_W-1:0] iss_b_reg;
  reg [LANES*ENTRY_W-1:0] iss_entry_reg;
  reg [LANES-1:0] iss_acc_reg;
  reg [LANES-1:0] iss_clear_reg;
  reg [LANES-1:0] iss_sum_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      iss_file_reg <= {LANES{1'b0}};
      iss_acc_reg  <= {LANES{1'b0}};
      iss_sum_reg  <= {LANES{1'b0}};
    end else begin
      iss_file_reg <= iss_file;
      iss_acc_reg  <= iss_acc;
      iss_sum_reg  <= iss_sum;
    end
    iss_limb_reg  <= iss_limb;
    iss_conj_reg  <= iss_conj;
    iss_a_reg     <= iss_a;
    iss_b_reg     <= iss_b;
    iss_entry_reg <= iss_entry;
    iss_clear_reg <= iss_clear;
  end


  assign issue_file  = iss_file_reg;
  assign issue_limb  = iss_limb_reg;
  assign issue_conj  = iss_conj_reg;
  assign issue_a     = iss_a_reg;
  assign issue_b     = iss_b_reg;
  assign issue_entry = iss_entry_reg;
  assign issue_acc   = iss_acc_reg;
  assign issue_clear = iss_clear_reg;
  assign issue_sum   = iss_sum_reg;

endmodule
