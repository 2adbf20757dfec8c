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
  localparam int OLD = 2 * LANES;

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
    if (checking) a_start_count : assert (dut.u_ctrl.start_reg == (age < START_LAST ? age : START_LAST));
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

    // Two more beats for the compare registers of the unit, oldest first
    logic [POW_W-1:0] power_old[OLD];
    logic [POW_W-1:0] power_log[OLD+HISTORY];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int k = 0; k < OLD; k++) power_old[k] <= '0;
      end else begin
        for (int k = 0; k < OLD - LANES; k++) power_old[k] <= power_old[k+LANES];
        for (int lane = 0; lane < LANES; lane++) power_old[OLD-LANES+lane] <= power[lane];
      end
    end

    always_comb begin
      for (int k = 0; k < OLD; k++) power_log[k] = power_old[k];
      for (int k = 0; k < HISTORY; k++) power_log[OLD+k] = power[k];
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

    // The busy counters and the allocation register against the model
    wire [5:0] busy_count[GENS];
    wire [GENS-1:0] alloc_hit = dut.g_alloc[s].u_alloc.alloc_hit_reg;

    for (genvar g = 0; g < GENS; g++) begin : g_count
      assign busy_count[g] = dut.g_alloc[s].u_alloc.busy_count_reg[g*6+:6];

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

    // Checks
    always_comb begin
      if (checking && PICK_CHECKS) begin
        a_alloc : assert (alloc_valid[s] == expect_alloc);
        a_drop : assert (drop_inc[s] == expect_drop);
        if (alloc_valid[s]) a_offset : assert (alloc_offset[s] == due_pick_offset);
      end
      if (checking) begin
        if (alloc_valid[s]) a_lowest_free : assert (alloc_gen[s] == lowest_free);
        if (alloc_valid[s]) a_not_busy : assert (alloc_gen[s] < 3'(GENS) && free[alloc_gen[s]]);
        if (alloc_valid[s]) a_block_phase : assert (block_first);
        a_busy : assert (gen_busy[s*GENS+:GENS] == model_busy);
      end
    end

    // Model view of each block L cycles after its first beat
    logic [ALLOC_LAT:0] lag_valid;
    logic [4:0] lag_user[ALLOC_LAT+1];

    always_comb begin
      for (int lag = 0; lag <= ALLOC_LAT; lag++) begin
        lag_valid[lag] = 1'b0;
        lag_user[lag] = '0;
        if (lag >= 5) begin
          lag_valid[lag] = due_enable[lag-1] && due_valid[lag-5];
          lag_user[lag] = {due_count[lag-5], due_offset[lag-5]};
        end
      end
    end

    // Helper invariants. Every register between the stage input and the
    // allocation is tied to the model, so an induction of a few steps closes.
    if (PICK_CHECKS) begin : g_helper
      localparam int PICK_DEPTH = s == 0 ? 3 : 4;
      localparam int UNIT_POW_W = 2 * SAMPLE_W;

      wire [2*LANES*UNIT_POW_W-1:0] square = dut.g_stage[s].u_peak.square_reg;
      wire [LANES*UNIT_POW_W-1:0] pow_now = dut.g_stage[s].u_peak.pow_reg;
      wire [LANES*UNIT_POW_W-1:0] pow_prev = dut.g_stage[s].u_peak.pow_prev_reg;
      wire [UNIT_POW_W-1:0] pow_prev2 = dut.g_stage[s].u_peak.pow_prev2_reg;
      wire [UNIT_POW_W-1:0] thr_sq = dut.g_stage[s].u_peak.thr_sq_reg;
      wire [4*LANES*4-1:0] gt = dut.g_stage[s].u_peak.gt_reg;
      wire [4*LANES-1:0] over = dut.g_stage[s].u_peak.over_reg;
      wire [2:0] span = dut.g_stage[s].u_peak.span_reg;
      wire [2:0] en = dut.g_stage[s].u_peak.en_reg;
      wire [5:0] block_win = dut.g_stage[s].u_peak.win_reg;
      wire best_valid = dut.g_stage[s].u_peak.best_valid_reg;
      wire [BLOCK_SAMPLES-1:0] best = dut.g_stage[s].u_peak.best_reg;
      wire [1:0] best_count = dut.g_stage[s].u_peak.best_count_reg;
      wire [PICK_DEPTH-1:0] pick_valid_unit = dut.g_stage[s].u_peak.pick_valid_reg;
      wire [PICK_DEPTH*5-1:0] pick_user_unit = dut.g_stage[s].u_peak.pick_user_reg;

      always_comb begin
        if (!first) begin
          h_thr_sq : assert (thr_sq == UNIT_POW_W'(thr) * UNIT_POW_W'(thr));
          h_pow_prev2 : assert (pow_prev2 == UNIT_POW_W'(power[HISTORY-3*LANES-1]));
          h_best_valid : assert (best_valid == (lag_valid[7] || lag_valid[8]));
          if (best_valid) begin
            h_best : assert (best == BLOCK_SAMPLES'(1) << lag_user[lag_valid[7] ? 7 : 8][2:0]);
            h_best_count : assert (best_count == lag_user[lag_valid[7] ? 7 : 8][4:3]);
          end
        end
      end

      // Powers
      for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
        always_comb begin
          if (!first) begin
            h_square : assert (square[2*lane*UNIT_POW_W+:UNIT_POW_W] + square[(2*lane+1)*UNIT_POW_W+:UNIT_POW_W]
                               == UNIT_POW_W'(power[HISTORY-LANES+lane]));
            h_pow : assert (pow_now[lane*UNIT_POW_W+:UNIT_POW_W] == UNIT_POW_W'(power[HISTORY-2*LANES+lane]));
            h_pow_prev : assert (pow_prev[lane*UNIT_POW_W+:UNIT_POW_W] == UNIT_POW_W'(power[HISTORY-3*LANES+lane]));
          end
        end
      end

      // Compares over the last four beats, sample r at power_log[6+r]
      for (genvar r = 0; r < 4 * LANES; r++) begin : g_sample
        for (genvar d = 1; d <= 4; d++) begin : g_dist
          always_comb begin
            if (!first) h_gt : assert (gt[r*4+d-1] == (power_log[6+r] > power_log[6+r-d]));
          end
        end

        always_comb begin
          if (!first) h_over : assert (over[r] == (POW_W'(power_log[6+r]) > (2 * THR_W)'(thr * thr)));
        end
      end

      for (genvar j = 0; j < 3; j++) begin : g_span
        always_comb begin
          if (!first) h_span : assert (span[j] == (power_log[11+3*j] > power_log[6+3*j]));
        end
      end

      // Enables and picks
      for (genvar k = 0; k < 3; k++) begin : g_en
        always_comb begin
          if (!first) h_en : assert (en[k] == (due_enable[2*k] || due_enable[2*k+1]));
          if (!first && en[k]) h_win : assert (block_win[2*k+:2] == win);
        end
      end

      for (genvar k = 0; k < ALLOC_LAT; k++) begin : g_due
        always_comb begin
          if (!first && due_enable[k]) h_due_enable : assert (due_block[k]);
          if (!first && due_block[k]) h_due_block : assert (block_first == 1'(k % 2));
          if (!first && due_block[k]) h_due_age : assert (age > 7'(k));
          if (!first && age > 7'(k)) h_due_count : assert ((due_count[k] != 2'd0) == due_valid[k]);
        end
      end

      for (genvar k = 0; k < PICK_DEPTH; k++) begin : g_pick
        always_comb begin
          if (!first) begin
            h_pick_valid : assert (pick_valid_unit[k] == (lag_valid[8+2*k] || lag_valid[9+2*k]));
            if (pick_valid_unit[k]) h_pick_user : assert (pick_user_unit[k*5+:5] == lag_user[lag_valid[8+2*k] ? 8+2*k : 9+2*k]);
          end
        end
      end
    end
  end

  // CORDIC and rounding pipeline. A stage 2 block is one cycle further from
  // its first beat than a stage 1 block at the same position. Only blocks
  // that start in a block_first cycle are due, so the two never both are.
  if (PICK_CHECKS) begin : g_pipe_helper
    localparam int DEPTH = `SBD_CORDIC_ITER + 3;
    localparam int SIDE_W = 6;
    localparam int OUT_LAG = ALLOC_LAT - 4;

    wire [DEPTH-1:0] cordic_valid = dut.u_cordic.valid_reg;
    wire [DEPTH*SIDE_W-1:0] cordic_side = dut.u_cordic.side_reg;

    wire prod_valid = dut.u_alpha.prod_valid_reg;
    wire [SIDE_W-1:0] prod_side = {dut.u_alpha.prod_user_reg, dut.u_alpha.prod_sel_reg};
    wire round_valid = dut.u_alpha.round_valid_reg;
    wire [SIDE_W-1:0] round_side = {dut.u_alpha.round_user_reg, dut.u_alpha.round_sel_reg};
    wire pad_valid = dut.u_alpha.pad_valid_reg;
    wire [4:0] pad_user = dut.u_alpha.pad_user_reg;

    function automatic logic [5:0] expect_side(input int stage1_lag);
      if (g_model[1].lag_valid[stage1_lag+1]) return {g_model[1].lag_user[stage1_lag+1], 1'b1};
      return {g_model[0].lag_user[stage1_lag], 1'b0};
    endfunction

    for (genvar p = 0; p < DEPTH; p++) begin : g_cordic
      always_comb begin
        if (!first) begin
          h_cordic_valid : assert (cordic_valid[p] == (g_model[0].lag_valid[OUT_LAG-DEPTH+1+p]
                                                       || g_model[1].lag_valid[OUT_LAG-DEPTH+2+p]));
          if (cordic_valid[p]) h_cordic_side : assert (cordic_side[p*SIDE_W+:SIDE_W] == expect_side(OUT_LAG - DEPTH + 1 + p));
        end
      end
    end

    always_comb begin
      if (!first) begin
        h_prod_valid : assert (prod_valid == (g_model[0].lag_valid[ALLOC_LAT-3] || g_model[1].lag_valid[ALLOC_LAT-2]));
        if (prod_valid) h_prod_side : assert (prod_side == expect_side(ALLOC_LAT - 3));

        h_round_valid : assert (round_valid == (g_model[0].lag_valid[ALLOC_LAT-2] || g_model[1].lag_valid[ALLOC_LAT-1]));
        if (round_valid) h_round_side : assert (round_side == expect_side(ALLOC_LAT - 2));

        h_pad_valid : assert (pad_valid == g_model[0].lag_valid[ALLOC_LAT-1]);
        if (pad_valid) h_pad_user : assert (pad_user == g_model[0].lag_user[ALLOC_LAT-1]);
      end
    end
  end

endmodule
