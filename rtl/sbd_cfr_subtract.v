`include "sbd_defs.vh"

// Main path of one CFR cancellation stage. The input beat is delayed by a
// 64-beat RAM and two registers, and the pulse products of the stage's
// generators are summed in pairs, then in full, and subtracted from it at
// Q15 scale. The difference is rounded and saturated into the output
// register. GENS must be even, and the sum width allows at most six.
module sbd_cfr_subtract #(
    parameter GENS = `SBD_CFR_GENS
) (
    input wire clk,
    input wire rst_n,
    input wire [`SBD_BEAT_W-1:0] s_data,
    input wire [5:0] wr_ptr,
    input wire [5:0] rd_ptr,
    input wire delay_valid,
    input wire [GENS*2*`SBD_LANES*(`SBD_ALPHA_W+`SBD_SAMPLE_W+1)-1:0] prod,
    output wire [`SBD_BEAT_W-1:0] m_data
);

  localparam LANES = `SBD_LANES;
  localparam PARTS = 2 * LANES;
  localparam PAIRS = GENS / 2;
  localparam BEAT_W = `SBD_BEAT_W;
  localparam SAMPLE_W = `SBD_SAMPLE_W;
  localparam PROD_W = `SBD_ALPHA_W + SAMPLE_W + 1;
  localparam PAIR_W = PROD_W + 1;
  localparam SUM_W = PAIR_W + 1;
  localparam DIFF_W = SUM_W + 1;
  localparam FRAC_W = SAMPLE_W - 1;
  localparam SCALED_W = DIFF_W - FRAC_W;

  localparam DELAY_DEPTH = 64;
  localparam DELAY_ADDR_W = 6;

  genvar part;

  // Main path delay
  wire [BEAT_W-1:0] delay_rd_data;
  reg  [BEAT_W-1:0] delay1_reg;
  reg  [BEAT_W-1:0] delay2_reg;

  sbd_ram_1r1w #(
      .DEPTH      (DELAY_DEPTH),
      .WIDTH      (BEAT_W),
      .ADDR_W     (DELAY_ADDR_W),
      .READ_ALWAYS(1)
  ) u_delay (
      .clk    (clk),
      .wr_en  (1'b1),
      .wr_addr(wr_ptr),
      .wr_data(s_data),
      .rd_en  (1'b1),
      .rd_addr(rd_ptr),
      .rd_data(delay_rd_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      delay1_reg <= {BEAT_W{1'b0}};
      delay2_reg <= {BEAT_W{1'b0}};
    end else begin
      delay1_reg <= delay_valid ? delay_rd_data : {BEAT_W{1'b0}};
      delay2_reg <= delay1_reg;
    end
  end

  // Pulse sum, subtraction, rounding and saturation per I or Q part
  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_part
      wire signed [SAMPLE_W-1:0] sample = delay2_reg[part*SAMPLE_W+:SAMPLE_W];

      reg signed [PAIR_W-1:0] pair_reg[0:PAIRS-1];
      reg signed [SUM_W-1:0] sum_reg;
      reg signed [SUM_W-1:0] pair_total;
      reg signed [SCALED_W-1:0] scaled_reg;
      reg [SAMPLE_W-1:0] out_reg;

      integer pair;
      integer term;

      always @(posedge clk) begin
        for (pair = 0; pair < PAIRS; pair = pair + 1) begin
          if (!rst_n) begin
            pair_reg[pair] <= {PAIR_W{1'b0}};
          end else begin
            pair_reg[pair] <= $signed(prod[(2*pair*PARTS+part)*PROD_W+:PROD_W]) +
                $signed(prod[((2*pair+1)*PARTS+part)*PROD_W+:PROD_W]);
          end
        end
      end

      always @(*) begin
        pair_total = {SUM_W{1'b0}};
        for (term = 0; term < PAIRS; term = term + 1) begin
          pair_total = pair_total + pair_reg[term];
        end
      end

      // The rounding half sits below the sample bits, so x * 2^15 + 2^14 is a
      // concatenation and the difference is a single subtraction.
      wire signed [DIFF_W-1:0] rounded_sample = {
        {(DIFF_W - SAMPLE_W - FRAC_W) {sample[SAMPLE_W-1]}}, sample, 1'b1, {(FRAC_W - 1) {1'b0}}
      };

      // The shift by 15 drops the fraction bits of the difference
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [DIFF_W-1:0] diff = rounded_sample - sum_reg;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (!rst_n) begin
          sum_reg    <= {SUM_W{1'b0}};
          scaled_reg <= {SCALED_W{1'b0}};
        end else begin
          sum_reg    <= pair_total;
          scaled_reg <= diff[DIFF_W-1:FRAC_W];
        end
      end

      // Saturation
      wire scaled_sign = scaled_reg[SCALED_W-1];
      wire [SCALED_W-SAMPLE_W:0] scaled_top = scaled_reg[SCALED_W-1:SAMPLE_W-1];
      wire in_range = (&scaled_top) || !(|scaled_top);
      wire [SAMPLE_W-1:0] saturated = in_range ? scaled_reg[SAMPLE_W-1:0] :
          {scaled_sign, {(SAMPLE_W - 1) {!scaled_sign}}};

      always @(posedge clk) begin
        if (!rst_n) begin
          out_reg <= {SAMPLE_W{1'b0}};
        end else begin
          out_reg <= saturated;
        end
      end

      assign m_data[part*SAMPLE_W+:SAMPLE_W] = out_reg;
    end
  endgenerate

endmodule
