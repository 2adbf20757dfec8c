// Generator allocation and drop counts of sbd_cfr_search against a model of the spec
`include "sbd_defs.vh"

module fv_cfr_search #(
    parameter int NARROW_W = 2,
    parameter int THR_W = 3,
    parameter bit PICK_CHECKS = 1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [2*`SBD_LANES*NARROW_W-1:0] s1_narrow,
    input logic [2*`SBD_LANES*NARROW_W-1:0] s2_narrow,
    input logic [                       1:0] enable,
    input logic [                       1:0] win,
    input logic [                  THR_W-1:0] thr1_narrow,
    input logic [                  THR_W-1:0] thr2_narrow,
    input logic [      `SBD_CFR_GAIN_W-1:0] gain1,
    input logic [      `SBD_CFR_GAIN_W-1:0] gain2
);

  localparam int LANES = `SBD_LANES;
  localparam int SAMPLE_W = `SBD_SAMPLE_W;
  localparam int GENS = `SBD_CFR_GENS;
  localparam int BLOCK_SAMPLES = 2 * LANES;
  localparam int ALLOC_LAT = `SBD_CFR_ALLOC_LAT;
  localparam int REUSE = 2 * `SBD_CFR_GEN_BLOCKS;
  localparam int POW_W = 2 * NARROW_W;
  localparam int HISTORY = 6 * LANES;

  // Samples are sign-extended from NARROW_W bits
  logic [`SBD_BEAT_W-1:0] s1_data;
  logic [`SBD_BEAT_W-1:0] s2_data;

  always_comb begin
    for (int part = 0; part < 2 * LANES; part++) begin
      s1_data[part*SAMPLE_W+:SAMPLE_W] = SAMPLE_W'(signed'(s1_narrow[part*NARROW_W+:NARROW_W]));
      s2_data[part*SAMPLE_W+:SAMPLE_W] = SAMPLE_W'(signed'(s2_narrow[part*NARROW_W+:NARROW_W]));
    end
  end

  logic block_first;

  always_ff @(posedge clk) block_first <= !block_first;

  logic [1:0] alloc_valid;
  logic [2:0] alloc_gen[2];
  logic [2:0] alloc_offset[2];
  logic [1:0] drop_inc[2];
  logic [2*GENS-1:0] gen_busy;

  sbd_cfr_search dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .block_first  (block_first),
      .s1_data      (s1_data),
      .s2_data      (s2_data),
      .enable       (enable),
      .win          (win),
      .thr1         (SAMPLE_W'(thr1_narrow)),
      .thr2         (SAMPLE_W'(thr2_narrow)),
      .gain1        (gain1),
      .gain2        (gain2),
      .alloc1_valid (alloc_valid[0]),
      .alloc1_gen   (alloc_gen[0]),
      .alloc1_offset(alloc_offset[0]),
      .alloc1_alpha (),
      .alloc2_valid (alloc_valid[1]),
      .alloc2_gen   (alloc_gen[1]),
      .alloc2_offset(alloc_offset[1]),
      .alloc2_alpha (),
      .gen_busy     (gen_busy),
      .drop1_inc    (drop_inc[0]),
      .drop2_inc    (drop_inc[1])
  );

  // Settings hold still, as software changes them only with the stage off
  // and waits for the search to drain
  logic first = 1'b1;
  logic [1:0] win_before;
  logic [THR_W-1:0] thr1_before;
  logic [THR_W-1:0] thr2_before;

  always_ff @(posedge clk) begin
    first <= 1'b0;
    win_before <= win;
    thr1_before <= thr1_narrow;
    thr2_before <= thr2_narrow;
  end

  always_comb begin
    if (first) assume (!rst_n);
    if (!first) assume (win == win_before && thr1_narrow == thr1_before && thr2_narrow == thr2_before);
  end

  // Cycles since reset, for the first beat at each stage input
  logic [6:0] age;

  always_ff @(posedge clk) begin
    if (!rst_n) age <= '0;
    else if (age != 7'd127) age <= age + 7'd1;
  end

  logic checking;

  assign checking = rst_n && !first;

  // Start-up count of the unit
  localparam logic [6:0] START_LAST = 7'(`SBD_IN_LAT + `SBD_CFR_STAGE_LAT);

  always_comb begin
    if (checking) a_start_count : assert (dut.start_reg == (age < START_LAST ? age : START_LAST));
  end

  // Spec model of both stages
  for (genvar s = 0; s < 2; s++) begin : g_model
    wire [2*LANES*NARROW_W-1:0] narrow = s == 0 ? s1_narrow : s2_narrow;
    wire [THR_W-1:0] thr = s == 0 ? thr1_narrow : thr2_narrow;
    wire live = s == 0 ? age >= 7'd1 : age >= 7'(`SBD_IN_LAT + `SBD_CFR_STAGE_LAT);

    // Powers of the last six beats, oldest first
    logic [POW_W-1:0] beat_power[LANES];
    logic [POW_W-1:0] power[HISTORY];

    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic signed [NARROW_W-1:0] part_i;
        logic signed [NARROW_W-1:0] part_q;
        part_i = narrow[2*lane*NARROW_W+:NARROW_W];
        part_q = narrow[(2*lane+1)*NARROW_W+:NARROW_W];
        beat_power[lane] = live ? POW_W'(part_i * part_i) + POW_W'(part_q * part_q) : '0;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int k = 0; k < HISTORY; k++) power[k] <= '0;
      end else begin
        for (int k = 0; k < HISTORY - LANES; k++) power[k] <= power[k+LANES];
        for (int lane = 0; lane < LANES; lane++) power[HISTORY-LANES+lane] <= beat_power[lane];
      end
    end

    // Four cycles after a block's first beat was at the input, power[] holds
    // the block at 6..11 with four samples either side.
    logic [1:0] qual_count;
    logic pick_valid;
    logic [2:0] pick_offset;

    always_comb begin
      logic ok;
      logic [POW_W-1:0] best;
      qual_count = '0;
      pick_valid = 1'b0;
      pick_offset = '0;
      best = '0;
      for (int r = 0; r < BLOCK_SAMPLES; r++) begin
        ok = POW_W'(power[6+r]) > (2 * THR_W)'(thr * thr);
        for (int d = 1; d <= 4; d++) begin
          if (d <= int'(win) + 1) begin
            if (!(power[6+r] > power[6+r-d])) ok = 1'b0;
            if (!(power[6+r] >= power[6+r+d])) ok = 1'b0;
          end
        end
        if (ok) begin
          qual_count = qual_count + 2'd1;
          if (!pick_valid || power[6+r] > best) begin
            pick_valid = 1'b1;
            pick_offset = 3'(r);
            best = power[6+r];
          end
        end
      end
    end

    // Enable of the block at its first beat, and its result at allocation
    logic [ALLOC_LAT-1:0] due_enable;
    logic [ALLOC_LAT-1:0] due_valid;
    logic [1:0] due_count[ALLOC_LAT];
    logic [2:0] due_offset[ALLOC_LAT];
    logic [ALLOC_LAT-1:0] due_block;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        due_block <= '0;
        due_enable <= '0;
      end else begin
        due_block <= {due_block[ALLOC_LAT-2:0], block_first};
        due_enable <= {due_enable[ALLOC_LAT-2:0], block_first && enable[s]};
      end
      due_valid <= {due_valid[ALLOC_LAT-2:0], pick_valid};
      due_count[0] <= qual_count;
      due_offset[0] <= pick_offset;
      for (int k = 1; k < ALLOC_LAT; k++) begin
        due_count[k] <= due_count[k-1];
        due_offset[k] <= due_offset[k-1];
      end
    end

    // The pick of a block is made four cycles after its first beat
    logic is_due;
    logic due_on;
    logic due_pick;
    logic [1:0] due_qual;
    logic [2:0] due_pick_offset;

    assign is_due = due_block[ALLOC_LAT-1];
    assign due_on = due_enable[ALLOC_LAT-1];
    assign due_pick = due_valid[ALLOC_LAT-5];
    assign due_qual = due_count[ALLOC_LAT-5];
    assign due_pick_offset = due_offset[ALLOC_LAT-5];

    // Generators
    logic [5:0] since[GENS];
    logic [GENS-1:0] free;
    logic [2:0] lowest_free;
    logic any_free;

    always_comb begin
      for (int g = 0; g < GENS; g++) free[g] = since[g] >= 6'(REUSE);
    end

    always_comb begin
      any_free = 1'b0;
      lowest_free = '0;
      for (int g = GENS - 1; g >= 0; g--) begin
        if (since[g] >= 6'(REUSE)) begin
          any_free = 1'b1;
          lowest_free = 3'(g);
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int g = 0; g < GENS; g++) begin
        if (!rst_n) since[g] <= 6'(REUSE);
        else if (alloc_valid[s] && alloc_gen[s] == 3'(g)) since[g] <= 6'd1;
        else if (since[g] < 6'(REUSE)) since[g] <= since[g] + 6'd1;
      end
    end

    logic [GENS-1:0] model_busy;

    always_comb begin
      for (int g = 0; g < GENS; g++) model_busy[g] = since[g] != 6'(REUSE) && since[g] != 6'd0;
    end

    // The busy counters and the allocation register against the model. With
    // these and the start-up count the checks are inductive at 40 steps.
    wire [5:0] busy_count[GENS];
    wire [GENS-1:0] alloc_hit = dut.g_alloc[s].alloc_hit_reg;

    for (genvar g = 0; g < GENS; g++) begin : g_count
      assign busy_count[g] = dut.g_alloc[s].busy_count_reg[g*6+:6];

      always_comb begin
        if (checking) a_busy_count : assert (busy_count[g] == 6'(REUSE) - since[g]);
      end
    end

    always_comb begin
      if (checking) a_alloc_hit : assert (alloc_hit == (alloc_valid[s] ? GENS'(1) << alloc_gen[s] : '0));
    end

    logic expect_alloc;
    logic [1:0] expect_drop;

    assign expect_alloc = is_due && due_on && due_pick && any_free;
    assign expect_drop = (is_due && due_on) ? due_qual - 2'(expect_alloc) : 2'd0;

    // Checks, once the history holds real beats
    logic settled;

    assign settled = checking && age >= 7'(ALLOC_LAT + 2);

    always_comb begin
      if (settled && PICK_CHECKS) begin
        a_alloc : assert (alloc_valid[s] == expect_alloc);
        a_drop : assert (drop_inc[s] == expect_drop);
        if (alloc_valid[s]) a_offset : assert (alloc_offset[s] == due_pick_offset);
      end
      if (settled && alloc_valid[s]) a_lowest_free : assert (alloc_gen[s] == lowest_free);
      if (checking) begin
        if (alloc_valid[s]) a_not_busy : assert (alloc_gen[s] < 3'(GENS) && free[alloc_gen[s]]);
        if (alloc_valid[s]) a_block_phase : assert (block_first);
        a_busy : assert (gen_busy[s*GENS+:GENS] == model_busy);
      end
    end
  end

endmodule
