// Generator allocation, pulse length and pulse write rules of sbd_cfr_cancel
`include "sbd_defs.vh"

module sbd_cfr_cancel_checker (
    input logic clk,
    input logic rst_n,
    input logic alloc1_valid,
    input logic [$clog2(`SBD_CFR_GENS)-1:0] alloc1_gen,
    input logic [$clog2(2*`SBD_LANES)-1:0] alloc1_offset,
    input logic alloc2_valid,
    input logic [$clog2(`SBD_CFR_GENS)-1:0] alloc2_gen,
    input logic [$clog2(2*`SBD_LANES)-1:0] alloc2_offset,
    input logic pulse_wr_en,
    input logic [2*`SBD_CFR_GENS-1:0] gen_playing,
    input logic [2*`SBD_CFR_GENS*`SBD_LANES-1:0] gen_tap_valid
);

  localparam int STAGES = 2;
  localparam int GENS = `SBD_CFR_GENS;
  localparam int BANKS = `SBD_LANES;
  localparam int BLOCK_SAMPLES = 2 * `SBD_LANES;
  localparam int TAPS = `SBD_CFR_TAPS;
  localparam int COUNT_W = $clog2(TAPS + 1) + 1;

  // The search marks a generator busy for this many cycles after allocation
  localparam int BUSY_CYCLES = 51;

  // Allocations
  wire [STAGES-1:0] alloc_valid = {alloc2_valid, alloc1_valid};
  wire [STAGES-1:0][$clog2(GENS)-1:0] alloc_gen = {alloc2_gen, alloc1_gen};
  wire [STAGES-1:0][$clog2(BLOCK_SAMPLES)-1:0] alloc_offset = {alloc2_offset, alloc1_offset};

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    a_gen_exists :
    assert property (@(posedge clk) disable iff (!rst_n)
        alloc_valid[stage] |-> int'(alloc_gen[stage]) < GENS)
    else $error("stage %0d allocation names generator %0d", stage + 1, alloc_gen[stage]);

    a_offset_in_block :
    assert property (@(posedge clk) disable iff (!rst_n)
        alloc_valid[stage] |-> int'(alloc_offset[stage]) < BLOCK_SAMPLES)
    else $error("stage %0d allocation has offset %0d", stage + 1, alloc_offset[stage]);

    a_alloc_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        alloc_valid[stage] && int'(alloc_gen[stage]) < GENS |->
        !gen_playing[stage*GENS+int'(alloc_gen[stage])])
    else $error("stage %0d allocation lands on playing generator %0d", stage + 1, alloc_gen[stage]);
  end

  // Tap count and play length of every generator
  for (genvar index = 0; index < STAGES * GENS; index++) begin : g_gen
    localparam int STAGE = index / GENS;
    localparam int GEN = index % GENS;

    wire start = alloc_valid[STAGE] && (int'(alloc_gen[STAGE]) == GEN);
    wire playing = gen_playing[index];
    wire [BANKS-1:0] tap_valid = gen_tap_valid[index*BANKS+:BANKS];

    logic [COUNT_W-1:0] taps_reg;
    logic [7:0] cycles_reg;
    logic playing_reg;

    // A reset leaves no generator allocated, so the busy window starts closed
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        taps_reg    <= '0;
        cycles_reg  <= '1;
        playing_reg <= 1'b0;
      end else begin
        playing_reg <= playing;
        if (start) begin
          taps_reg   <= '0;
          cycles_reg <= '0;
        end else begin
          taps_reg <= taps_reg + COUNT_W'($countones(tap_valid));
          if (cycles_reg != '1) begin
            cycles_reg <= cycles_reg + 1'b1;
          end
        end
      end
    end

    a_taps_per_pulse :
    assert property (@(posedge clk) disable iff (!rst_n)
        playing_reg && !playing |-> int'(taps_reg) == TAPS)
    else $error("generator %0d of stage %0d played %0d taps", GEN, STAGE + 1, taps_reg);

    a_taps_only_playing :
    assert property (@(posedge clk) disable iff (!rst_n) !playing |-> tap_valid == '0)
    else $error("generator %0d of stage %0d reads taps while idle", GEN, STAGE + 1);

    // The play covers cycles t+1 onwards after an allocation at t
    a_play_within_busy :
    assert property (@(posedge clk) disable iff (!rst_n) playing |-> int'(cycles_reg) < BUSY_CYCLES)
    else $error("generator %0d of stage %0d plays past its busy window", GEN, STAGE + 1);
  end

  // Pulse writes
  a_write_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n) pulse_wr_en |-> gen_playing == '0)
  else $error("pulse write while generators %b play", gen_playing);

endmodule

bind sbd_cfr_cancel sbd_cfr_cancel_checker u_cancel_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .alloc1_valid (alloc1_valid),
    .alloc1_gen   (alloc1_gen),
    .alloc1_offset(alloc1_offset),
    .alloc2_valid (alloc2_valid),
    .alloc2_gen   (alloc2_gen),
    .alloc2_offset(alloc2_offset),
    .pulse_wr_en  (pulse_wr_en),
    .gen_playing  (gen_playing),
    .gen_tap_valid(gen_tap_valid)
);
