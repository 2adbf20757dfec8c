`include "sbd_defs.vh"

// Allocation rules of sbd_cfr_search, per stage
module sbd_cfr_search_checker (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       block_first,
    input logic [                1:0] enable,
    input logic                       alloc1_valid,
    input logic [                2:0] alloc1_gen,
    input logic [                2:0] alloc1_offset,
    input logic                       alloc2_valid,
    input logic [                2:0] alloc2_gen,
    input logic [                2:0] alloc2_offset,
    input logic [2*`SBD_CFR_GENS-1:0] gen_busy,
    input logic [                1:0] drop1_inc,
    input logic [                1:0] drop2_inc,
    input logic [                6:0] start_count,
    input logic [ 6*`SBD_CFR_GENS-1:0] busy_count1,
    input logic [ 6*`SBD_CFR_GENS-1:0] busy_count2,
    input logic [  `SBD_CFR_GENS-1:0] alloc_hit1,
    input logic [  `SBD_CFR_GENS-1:0] alloc_hit2
);

  localparam int STAGES = 2;
  localparam int GENS = `SBD_CFR_GENS;
  localparam int BLOCK_SAMPLES = 2 * `SBD_LANES;
  localparam int ALLOC_LAT = `SBD_CFR_ALLOC_LAT;
  localparam int BUSY_CYCLES = 2 * `SBD_CFR_GEN_BLOCKS - 1;
  localparam int AGE_MAX = 255;
  localparam logic [2:0] OFFSET_END = 3'(BLOCK_SAMPLES);
  localparam logic [2:0] GEN_END = 3'(GENS);

  logic [STAGES-1:0] alloc_valid;
  logic [2:0] alloc_gen[STAGES];
  logic [2:0] alloc_offset[STAGES];
  logic [1:0] drop_inc[STAGES];

  assign alloc_valid = {alloc2_valid, alloc1_valid};
  assign alloc_gen[0] = alloc1_gen;
  assign alloc_gen[1] = alloc2_gen;
  assign alloc_offset[0] = alloc1_offset;
  assign alloc_offset[1] = alloc2_offset;
  assign drop_inc[0] = drop1_inc;
  assign drop_inc[1] = drop2_inc;

  logic [6*GENS-1:0] busy_count[STAGES];
  logic [GENS-1:0] alloc_hit[STAGES];

  assign busy_count[0] = busy_count1;
  assign busy_count[1] = busy_count2;
  assign alloc_hit[0] = alloc_hit1;
  assign alloc_hit[1] = alloc_hit2;

  // Start-up count against the cycles since reset
  localparam int START_LAST = `SBD_IN_LAT + `SBD_CFR_STAGE_LAT;

  int unsigned since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < AGE_MAX) since_reset <= since_reset + 1;
  end

  a_start_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_count == 7'(since_reset < START_LAST ? since_reset : START_LAST));

  // Enable of the block whose first beat was at the stage input ALLOC_LAT
  // cycles ago, cleared by reset
  logic [ALLOC_LAT-1:0] block_enabled[STAGES];

  for (genvar s = 0; s < STAGES; s++) begin : g_history
    always_ff @(posedge clk) begin
      if (!rst_n) block_enabled[s] <= '0;
      else block_enabled[s] <= {block_enabled[s][ALLOC_LAT-2:0], block_first & enable[s]};
    end
  end

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    // Cycles since each generator was last allocated
    int unsigned gen_age[GENS];

    for (genvar g = 0; g < GENS; g++) begin : g_gen
      wire hit = alloc_valid[s] && alloc_gen[s] == g;

      always_ff @(posedge clk) begin
        if (!rst_n) gen_age[g] <= AGE_MAX;
        else if (hit) gen_age[g] <= 1;
        else if (gen_age[g] < AGE_MAX) gen_age[g] <= gen_age[g] + 1;
      end

      // One peak per generator at a time, and busy for exactly its pulse
      a_one_peak :
      assert property (@(posedge clk) disable iff (!rst_n) hit |-> gen_age[g] > BUSY_CYCLES);

      a_busy_time :
      assert property (@(posedge clk) disable iff (!rst_n)
          gen_busy[s*GENS+g] == (gen_age[g] <= BUSY_CYCLES));

      // The busy counter runs down from the allocation
      a_busy_count :
      assert property (@(posedge clk) disable iff (!rst_n)
          busy_count[s][g*6+:6] == 6'(gen_age[g] > BUSY_CYCLES ? 0 : BUSY_CYCLES + 1 - gen_age[g]));
    end

    a_alloc_hit :
    assert property (@(posedge clk) disable iff (!rst_n)
        alloc_hit[s] == (alloc_valid[s] ? GENS'(1) << alloc_gen[s] : '0));

    // Allocations come in the first-beat phase, so one per block at most
    a_block_phase :
    assert property (@(posedge clk) disable iff (!rst_n) alloc_valid[s] |-> block_first);

    a_one_per_block :
    assert property (@(posedge clk) disable iff (!rst_n) alloc_valid[s] |=> !alloc_valid[s]);

    a_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        alloc_valid[s] |-> alloc_offset[s] < OFFSET_END && alloc_gen[s] < GEN_END);

    a_not_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        alloc_valid[s] |-> !gen_busy[s*GENS+int'(alloc_gen[s])]);

    // The lowest free generator is taken, and a drop with one free means the block also allocated
    logic [2:0] lowest_free;
    logic any_free;

    always_comb begin
      lowest_free = '0;
      any_free = 1'b0;
      for (int g = GENS - 1; g >= 0; g--) begin
        if (gen_age[g] > BUSY_CYCLES) begin
          lowest_free = 3'(g);
          any_free = 1'b1;
        end
      end
    end

    a_lowest_free :
    assert property (@(posedge clk) disable iff (!rst_n) alloc_valid[s] |-> alloc_gen[s] == lowest_free);

    a_drop_with_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        drop_inc[s] != 0 && any_free |-> alloc_valid[s]);

    // Allocations and drops only for blocks that were enabled at their first beat
    a_enabled :
    assert property (@(posedge clk) disable iff (!rst_n)
        alloc_valid[s] || drop_inc[s] != 0 |-> block_enabled[s][ALLOC_LAT-1]);
  end

endmodule

bind sbd_cfr_search sbd_cfr_search_checker u_sbd_cfr_search_checker (
    .start_count(u_ctrl.start_reg),
    .busy_count1(g_alloc[0].u_alloc.busy_count_reg),
    .busy_count2(g_alloc[1].u_alloc.busy_count_reg),
    .alloc_hit1 (g_alloc[0].u_alloc.alloc_hit_reg),
    .alloc_hit2 (g_alloc[1].u_alloc.alloc_hit_reg),
    .*
);
