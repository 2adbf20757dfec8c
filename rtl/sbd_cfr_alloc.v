`include "sbd_defs.vh"

// Generator allocation of one CFR stage. A result from sbd_cfr_alpha takes the
// lowest free generator of the stage, and the qualified samples of its block
// that got no generator are counted as drops. A counter per generator then
// keeps it busy for the length of its pulse.
module sbd_cfr_alloc (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      result_valid,
    input  wire [               4:0] result_user,
    input  wire [2*`SBD_ALPHA_W-1:0] result_alpha,
    output wire                      alloc_valid,
    output wire [               2:0] alloc_gen,
    output wire [               2:0] alloc_offset,
    output wire [2*`SBD_ALPHA_W-1:0] alloc_alpha,
    output wire [               1:0] drop_inc,
    output wire [ `SBD_CFR_GENS-1:0] gen_busy
);

  localparam integer GENS = `SBD_CFR_GENS;
  localparam integer GEN_W = 3;
  localparam integer OFFSET_W = 3;
  localparam integer COUNT_W = 2;
  localparam integer ALPHA_W = `SBD_ALPHA_W;

  // Generator busy time, from the cycle after the allocation
  localparam integer BUSY_W = 6;
  localparam [BUSY_W-1:0] BUSY_CYCLES = 2 * `SBD_CFR_GEN_BLOCKS - 1;
  localparam [BUSY_W-1:0] BUSY_LAST = 1;

  genvar g;

  wire [OFFSET_W-1:0] result_offset = result_user[0+:OFFSET_W];
  wire [COUNT_W-1:0] result_count = result_user[OFFSET_W+:COUNT_W];

  reg [GENS*BUSY_W-1:0] busy_count_reg;
  reg [GENS-1:0] busy_reg;
  reg [GENS-1:0] alloc_hit_reg;
  reg alloc_valid_reg;
  reg [GEN_W-1:0] alloc_gen_reg;
  reg [OFFSET_W-1:0] alloc_offset_reg;
  reg [2*ALPHA_W-1:0] alloc_alpha_reg;
  reg [COUNT_W-1:0] drop_reg;

  // A generator whose count is down to one is free in the allocation cycle
  wire [GENS-1:0] free;

  generate
    for (g = 0; g < GENS; g = g + 1) begin : g_free
      assign free[g] = busy_count_reg[g*BUSY_W+:BUSY_W] <= BUSY_LAST;
    end
  endgenerate

  wire [GENS-1:0] first_free = free & ~(free - {{(GENS - 1) {1'b0}}, 1'b1});
  wire any_free = |free;
  wire take = result_valid & any_free;

  // Lowest free generator
  reg [GEN_W-1:0] first_gen;
  integer idx;

  always @(*) begin
    first_gen = {GEN_W{1'b0}};
    for (idx = 0; idx < GENS; idx = idx + 1) begin
      if (first_free[idx]) begin
        first_gen = first_gen | idx[GEN_W-1:0];
      end
    end
  end

  // Allocation and drops
  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_valid_reg <= 1'b0;
      alloc_hit_reg <= {GENS{1'b0}};
      drop_reg <= {COUNT_W{1'b0}};
    end else begin
      alloc_valid_reg <= take;
      alloc_hit_reg <= take ? first_free : {GENS{1'b0}};
      drop_reg <= result_valid ? result_count - {{(COUNT_W - 1) {1'b0}}, any_free} : {COUNT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    alloc_gen_reg <= first_gen;
    alloc_offset_reg <= result_offset;
    alloc_alpha_reg <= result_alpha;
  end

  // Busy counters
  generate
    for (g = 0; g < GENS; g = g + 1) begin : g_busy
      wire [BUSY_W-1:0] count = busy_count_reg[g*BUSY_W+:BUSY_W];

      always @(posedge clk) begin
        if (!rst_n) begin
          busy_count_reg[g*BUSY_W+:BUSY_W] <= {BUSY_W{1'b0}};
          busy_reg[g] <= 1'b0;
        end else begin
          if (alloc_hit_reg[g]) begin
            busy_count_reg[g*BUSY_W+:BUSY_W] <= BUSY_CYCLES;
          end else if (count != {BUSY_W{1'b0}}) begin
            busy_count_reg[g*BUSY_W+:BUSY_W] <= count - BUSY_LAST;
          end
          busy_reg[g] <= alloc_hit_reg[g] | (count > BUSY_LAST);
        end
      end
    end
  endgenerate

  assign alloc_valid = alloc_valid_reg;
  assign alloc_gen = alloc_gen_reg;
  assign alloc_offset = alloc_offset_reg;
  assign alloc_alpha = alloc_alpha_reg;
  assign drop_inc = drop_reg;
  assign gen_busy = busy_reg;

endmodule
