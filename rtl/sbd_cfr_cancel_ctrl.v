`include "sbd_defs.vh"

// Delay-line pointers of both cancellation stages and the start of every
// generator. The stages share one write pointer and fill count, and a
// generator starts when its stage's allocation port names it.
module sbd_cfr_cancel_ctrl (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire [                            1:0] alloc_valid,
    input  wire [   2*$clog2(`SBD_CFR_GENS)-1:0] alloc_gen,
    output wire [           2*`SBD_CFR_GENS-1:0] gen_start,
    output wire [                            5:0] wr_ptr,
    output wire [                            5:0] rd_ptr,
    output wire                                   delay_valid
);

  localparam STAGES = 2;
  localparam GENS = `SBD_CFR_GENS;
  localparam GEN_SEL_W = $clog2(GENS);

  // Main path: 64 beats in the RAM
  localparam DELAY_DEPTH = 64;
  localparam DELAY_ADDR_W = $clog2(DELAY_DEPTH);
  localparam [DELAY_ADDR_W-1:0] FILL_FULL = {DELAY_ADDR_W{1'b1}};
  localparam [DELAY_ADDR_W-1:0] PTR_STEP = 1;

  genvar stage;
  genvar gen;

  // Write pointer and fill count
  reg [DELAY_ADDR_W-1:0] wr_ptr_reg;
  reg [DELAY_ADDR_W-1:0] fill_reg;
  reg delay_valid_reg;

  wire delay_full = (fill_reg == FILL_FULL);

  assign rd_ptr = wr_ptr_reg + PTR_STEP;

  // A read returns the beat written 63 cycles before, which is only trusted
  // once that write happened after reset.
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg      <= {DELAY_ADDR_W{1'b0}};
      fill_reg        <= {DELAY_ADDR_W{1'b0}};
      delay_valid_reg <= 1'b0;
    end else begin
      wr_ptr_reg      <= rd_ptr;
      delay_valid_reg <= delay_full;
      if (!delay_full) begin
        fill_reg <= fill_reg + PTR_STEP;
      end
    end
  end

  assign wr_ptr = wr_ptr_reg;
  assign delay_valid = delay_valid_reg;

  // Generator starts, stage 1 first
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      for (gen = 0; gen < GENS; gen = gen + 1) begin : g_gen
        localparam [GEN_SEL_W-1:0] GEN_SEL = gen;

        assign gen_start[stage*GENS+gen] = alloc_valid[stage] && (alloc_gen[stage*GEN_SEL_W+:GEN_SEL_W] == GEN_SEL);
      end
    end
  endgenerate

endmodule
