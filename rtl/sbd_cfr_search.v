`include "sbd_defs.vh"

// Peak search of both CFR stages of one chain. Each stage squares its input
// samples, qualifies local maxima above T^2 and picks the largest qualified
// sample of every two-beat block. The stages take turns on one CORDIC and one
// gain multiplier, and each pick goes to the lowest free generator of its
// stage 36 cycles after the block's first beat was at the stage input.
module sbd_cfr_search (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       block_first,
    input  wire [    `SBD_BEAT_W-1:0] s1_data,
    input  wire [    `SBD_BEAT_W-1:0] s2_data,
    input  wire [                1:0] enable,
    input  wire [                1:0] win,
    input  wire [  `SBD_SAMPLE_W-1:0] thr1,
    input  wire [  `SBD_SAMPLE_W-1:0] thr2,
    input  wire [`SBD_CFR_GAIN_W-1:0] gain1,
    input  wire [`SBD_CFR_GAIN_W-1:0] gain2,
    output wire                       alloc1_valid,
    output wire [                2:0] alloc1_gen,
    output wire [                2:0] alloc1_offset,
    output wire [ 2*`SBD_ALPHA_W-1:0] alloc1_alpha,
    output wire                       alloc2_valid,
    output wire [                2:0] alloc2_gen,
    output wire [                2:0] alloc2_offset,
    output wire [ 2*`SBD_ALPHA_W-1:0] alloc2_alpha,
    output wire [2*`SBD_CFR_GENS-1:0] gen_busy,
    output wire [                1:0] drop1_inc,
    output wire [                1:0] drop2_inc
);

  localparam integer STAGES = 2;
  localparam integer LANES = `SBD_LANES;
  localparam integer BLOCK_SAMPLES = 2 * LANES;
  localparam integer SAMPLE_W = `SBD_SAMPLE_W;
  localparam integer CSAMPLE_W = `SBD_CSAMPLE_W;
  localparam integer BEAT_W = `SBD_BEAT_W;
  localparam integer GENS = `SBD_CFR_GENS;
  localparam integer GEN_W = 3;
  localparam integer OFFSET_W = 3;
  localparam integer COUNT_W = 2;
  localparam integer USER_W = OFFSET_W + COUNT_W;
  localparam integer ALPHA_W = `SBD_ALPHA_W;
  localparam integer CORDIC_W = `SBD_CORDIC_W;
  localparam integer GAIN_W = `SBD_CFR_GAIN_W;

  // I = Q = -32768 gives exactly 2^31, so powers carry one bit more than
  // SBD_CFR_POW_W
  localparam integer POW_W = 2 * SAMPLE_W;

  // Qualification window, compare distances and history
  localparam integer WIN_MAX = 4;
  localparam integer CMP_W = LANES * WIN_MAX;
  localparam integer CMP_BEATS = 4;
  localparam integer SPAN_BEATS = 3;
  localparam integer EN_BLOCKS = 3;

  // The pick selects from input beats 7 and 6 cycles old
  localparam integer DATA_DELAY = 7;

  // Alpha rounding
  localparam integer PROD_W = CORDIC_W + GAIN_W + 1;
  localparam integer GAIN_SHIFT = 18;
  localparam [PROD_W-1:0] GAIN_HALF = {{(PROD_W - 1) {1'b0}}, 1'b1} << (GAIN_SHIFT - 1);
  localparam integer PROD_TOP_W = PROD_W - GAIN_SHIFT - ALPHA_W;

  // Generator busy time, from the cycle after the allocation
  localparam integer BUSY_W = 6;
  localparam [BUSY_W-1:0] BUSY_CYCLES = 2 * `SBD_CFR_GEN_BLOCKS - 1;
  localparam [BUSY_W-1:0] BUSY_LAST = 1;

  // First cycle after reset with a real beat at each stage input
  localparam integer START_W = 7;
  localparam [START_W-1:0] S1_START = `SBD_IN_LAT;
  localparam [START_W-1:0] S2_START = `SBD_IN_LAT + `SBD_CFR_STAGE_LAT;
  localparam [START_W-1:0] START_STEP = 1;

  genvar s, l, k, r, g;

  // Start-up mask. After reset the first beat reaches stage 2 only in cycle
  // 69, and until then its input can carry stale delay-line data, so we treat
  // the samples of both stages as zero before their first beat.
  reg [START_W-1:0] start_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_reg <= {START_W{1'b0}};
    end else if (start_reg != S2_START) begin
      start_reg <= start_reg + START_STEP;
    end
  end

  wire [STAGES-1:0] stage_live = {start_reg == S2_START, start_reg >= S1_START};
  wire [STAGES*BEAT_W-1:0] stage_data = {s2_data, s1_data};
  wire [STAGES*SAMPLE_W-1:0] stage_thr = {thr2, thr1};

  wire [STAGES-1:0] issue_valid;
  wire [STAGES*CSAMPLE_W-1:0] issue_data;
  wire [STAGES*USER_W-1:0] issue_user;

  // Window W as a mask over distances 1..WIN_MAX
  wire [WIN_MAX-1:0] win_mask = {&win, win[1], |win, 1'b1};

  // Cycles after the block's first beat was at the stage input: squares 1,
  // powers 2, compares 3 to 6, pick 7, selected sample 8, CORDIC issue 13
  // (stage 1) or 14 (stage 2), alpha 34 or 35, allocation 36.
  generate
    for (s = 0; s < STAGES; s = s + 1) begin : g_stage
      // Stage 1 issues from position 2 in the cycle before stage 2 issues
      // from position 3, so the stages alternate on the CORDIC.
      localparam integer PICK_DEPTH = (s == 0) ? 3 : 4;

      wire [BEAT_W-1:0] data = stage_data[s*BEAT_W+:BEAT_W];
      wire live = stage_live[s];

      reg [2*LANES*POW_W-1:0] square_reg;
      reg [LANES*POW_W-1:0] pow_reg;
      reg [LANES*POW_W-1:0] pow_prev_reg;
      reg [POW_W-1:0] pow_prev2_reg;
      reg [POW_W-1:0] thr_sq_reg;
      reg [CMP_BEATS*CMP_W-1:0] gt_reg;
      reg [CMP_BEATS*LANES-1:0] over_reg;
      reg [SPAN_BEATS-1:0] span_reg;
      reg [EN_BLOCKS-1:0] en_reg;
      reg [DATA_DELAY*BEAT_W-1:0] data_reg;
      reg best_valid_reg;
      reg [BLOCK_SAMPLES-1:0] best_reg;
      reg [COUNT_W-1:0] best_count_reg;
      reg [PICK_DEPTH-1:0] pick_valid_reg;
      reg [PICK_DEPTH*CSAMPLE_W-1:0] pick_data_reg;
      reg [PICK_DEPTH*USER_W-1:0] pick_user_reg;

      wire [2*LANES*POW_W-1:0] square_next;
      wire [LANES*POW_W-1:0] pow_next;
      wire [CMP_W-1:0] gt_next;
      wire [LANES-1:0] over_next;
      wire span_next;

      // Squares and powers
      for (l = 0; l < LANES; l = l + 1) begin : g_lane
        wire signed [SAMPLE_W-1:0] sample_i = data[l*CSAMPLE_W+:SAMPLE_W];
        wire signed [SAMPLE_W-1:0] sample_q = data[l*CSAMPLE_W+SAMPLE_W+:SAMPLE_W];
        wire signed [POW_W-1:0] square_i = sample_i * sample_i;
        wire signed [POW_W-1:0] square_q = sample_q * sample_q;

        assign square_next[2*l*POW_W+:2*POW_W] = live ? {square_q, square_i} : {2 * POW_W{1'b0}};
        assign pow_next[l*POW_W+:POW_W] = square_reg[2*l*POW_W+:POW_W]
                                        + square_reg[(2*l+1)*POW_W+:POW_W];
      end

      // Compare every new power with the four before it, and the last lane
      // also with the first lane of the beat before, which may share its block
      wire [(2*LANES+1)*POW_W-1:0] pow_window = {pow_reg, pow_prev_reg, pow_prev2_reg};

      for (l = 0; l < LANES; l = l + 1) begin : g_cmp
        wire [POW_W-1:0] pow_new = pow_window[(LANES+1+l)*POW_W+:POW_W];

        for (k = 1; k <= WIN_MAX; k = k + 1) begin : g_dist
          assign gt_next[l*WIN_MAX+k-1] = pow_new > pow_window[(LANES+1+l-k)*POW_W+:POW_W];
        end

        assign over_next[l] = pow_new > thr_sq_reg;
      end

      assign span_next = pow_window[2*LANES*POW_W+:POW_W] > pow_window[POW_W+:POW_W];

      always @(posedge clk) begin
        if (!rst_n) begin
          square_reg <= {2 * LANES * POW_W{1'b0}};
          pow_reg <= {LANES * POW_W{1'b0}};
          pow_prev_reg <= {LANES * POW_W{1'b0}};
          pow_prev2_reg <= {POW_W{1'b0}};
          gt_reg <= {CMP_BEATS * CMP_W{1'b0}};
          over_reg <= {CMP_BEATS * LANES{1'b0}};
          span_reg <= {SPAN_BEATS{1'b0}};
        end else begin
          square_reg <= square_next;
          pow_reg <= pow_next;
          pow_prev_reg <= pow_reg;
          pow_prev2_reg <= pow_prev_reg[(LANES-1)*POW_W+:POW_W];
          gt_reg <= {gt_next, gt_reg[CMP_BEATS*CMP_W-1:CMP_W]};
          over_reg <= {over_next, over_reg[CMP_BEATS*LANES-1:LANES]};
          span_reg <= {span_next, span_reg[SPAN_BEATS-1:1]};
        end
      end

      always @(posedge clk) begin
        thr_sq_reg <= stage_thr[s*SAMPLE_W+:SAMPLE_W] * stage_thr[s*SAMPLE_W+:SAMPLE_W];
        data_reg   <= {data, data_reg[DATA_DELAY*BEAT_W-1:BEAT_W]};
      end

      // Qualification, once the next block's second beat has been compared.
      // gt_reg holds four beats, oldest first, so block sample r starts at
      // bit r*WIN_MAX.
      wire [BLOCK_SAMPLES-1:0] qual;
      wire [BLOCK_SAMPLES-1:0] best_next;
      wire [COUNT_W-1:0] qual_count;

      for (r = 0; r < BLOCK_SAMPLES; r = r + 1) begin : g_qual
        wire [WIN_MAX-1:0] above_before;
        wire [WIN_MAX-1:0] above_after;

        for (k = 1; k <= WIN_MAX; k = k + 1) begin : g_dist
          assign above_before[k-1] = gt_reg[r*WIN_MAX+k-1];
          assign above_after[k-1]  = ~gt_reg[(r+k)*WIN_MAX+k-1];
        end

        assign qual[r] = over_reg[r] & (&(above_before | ~win_mask)) & (&(above_after | ~win_mask));
      end

      // Block pick: beat every other qualified sample, earlier wins a tie
      for (r = 0; r < BLOCK_SAMPLES; r = r + 1) begin : g_best
        wire [BLOCK_SAMPLES-1:0] wins_over;

        for (k = 0; k < BLOCK_SAMPLES; k = k + 1) begin : g_rival
          if (k == r) begin : g_self
            assign wins_over[k] = 1'b1;
          end else if (r - k == BLOCK_SAMPLES - 1) begin : g_span
            assign wins_over[k] = ~qual[k] | span_reg[0];
          end else if (k < r) begin : g_earlier
            assign wins_over[k] = ~qual[k] | gt_reg[r*WIN_MAX+r-k-1];
          end else if (k - r == BLOCK_SAMPLES - 1) begin : g_span_later
            assign wins_over[k] = ~qual[k] | ~span_reg[0];
          end else begin : g_later
            assign wins_over[k] = ~qual[k] | ~gt_reg[k*WIN_MAX+k-r-1];
          end
        end

        assign best_next[r] = qual[r] & (&wins_over);
      end

      // Qualified samples are never adjacent, so at most three per block
      assign qual_count = {1'b0, qual[0]} + {1'b0, qual[1]} + {1'b0, qual[2]}
                        + {1'b0, qual[3]} + {1'b0, qual[4]} + {1'b0, qual[5]};

      always @(posedge clk) begin
        if (!rst_n) begin
          en_reg <= {EN_BLOCKS{1'b0}};
          best_valid_reg <= 1'b0;
        end else if (block_first) begin
          en_reg <= {en_reg[EN_BLOCKS-2:0], enable[s]};
          best_valid_reg <= en_reg[EN_BLOCKS-1] & (|qual);
        end
      end

      always @(posedge clk) begin
        if (block_first) begin
          best_reg <= best_next;
          best_count_reg <= qual_count;
        end
      end

      // Pick sample, then wait for the CORDIC slot
      reg [CSAMPLE_W-1:0] pick_sample;
      reg [OFFSET_W-1:0] pick_offset;
      integer idx;

      always @(*) begin
        pick_sample = {CSAMPLE_W{1'b0}};
        pick_offset = {OFFSET_W{1'b0}};
        for (idx = 0; idx < BLOCK_SAMPLES; idx = idx + 1) begin
          if (best_reg[idx]) begin
            pick_sample = pick_sample | data_reg[idx*CSAMPLE_W+:CSAMPLE_W];
            pick_offset = pick_offset | idx[OFFSET_W-1:0];
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          pick_valid_reg <= {PICK_DEPTH{1'b0}};
        end else if (!block_first) begin
          pick_valid_reg <= {pick_valid_reg[PICK_DEPTH-2:0], best_valid_reg};
        end
      end

      always @(posedge clk) begin
        if (!block_first) begin
          pick_data_reg <= {pick_data_reg[(PICK_DEPTH-1)*CSAMPLE_W-1:0], pick_sample};
          pick_user_reg <= {pick_user_reg[(PICK_DEPTH-1)*USER_W-1:0], best_count_reg, pick_offset};
        end
      end

      assign issue_valid[s] = pick_valid_reg[PICK_DEPTH-1];
      assign issue_data[s*CSAMPLE_W+:CSAMPLE_W] =
          pick_data_reg[(PICK_DEPTH-1)*CSAMPLE_W+:CSAMPLE_W];
      assign issue_user[s*USER_W+:USER_W] = pick_user_reg[(PICK_DEPTH-1)*USER_W+:USER_W];
    end
  endgenerate

  // Shared CORDIC, stage 2 in block_first cycles
  wire cordic_valid;
  wire cordic_sel;
  wire [CORDIC_W-1:0] cordic_x;
  wire [CORDIC_W-1:0] cordic_y;
  wire [USER_W-1:0] cordic_user;

  sbd_cordic #(
      .USER_W(USER_W)
  ) u_cordic (
      .clk    (clk),
      .rst_n  (rst_n),
      .thr1   (thr1),
      .thr2   (thr2),
      .s_valid(block_first ? issue_valid[1] : issue_valid[0]),
      .s_sel  (block_first),
      .s_data (block_first ? issue_data[CSAMPLE_W+:CSAMPLE_W] : issue_data[0+:CSAMPLE_W]),
      .s_user (block_first ? issue_user[USER_W+:USER_W] : issue_user[0+:USER_W]),
      .m_valid(cordic_valid),
      .m_sel  (cordic_sel),
      .m_x    (cordic_x),
      .m_y    (cordic_y),
      .m_user (cordic_user)
  );

  // Gain multiply
  wire signed [GAIN_W:0] gain = {1'b0, cordic_sel ? gain2 : gain1};
  wire signed [CORDIC_W-1:0] excess_i = cordic_x;
  wire signed [CORDIC_W-1:0] excess_q = cordic_y;

  reg prod_valid_reg;
  reg prod_sel_reg;
  reg [USER_W-1:0] prod_user_reg;
  reg signed [PROD_W-1:0] prod_i_reg;
  reg signed [PROD_W-1:0] prod_q_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      prod_valid_reg <= 1'b0;
    end else begin
      prod_valid_reg <= cordic_valid;
    end
  end

  always @(posedge clk) begin
    prod_sel_reg <= cordic_sel;
    prod_user_reg <= cordic_user;
    prod_i_reg <= excess_i * gain;
    prod_q_reg <= excess_q * gain;
  end

  // Round to alpha
  wire [PROD_W-1:0] round_i = prod_i_reg + GAIN_HALF;
  wire [PROD_W-1:0] round_q = prod_q_reg + GAIN_HALF;
  wire [ALPHA_W-1:0] alpha_i;
  wire [ALPHA_W-1:0] alpha_q;
  wire [PROD_TOP_W-1:0] round_i_top_unused;
  wire [PROD_TOP_W-1:0] round_q_top_unused;
  wire [GAIN_SHIFT-1:0] round_i_frac_unused;
  wire [GAIN_SHIFT-1:0] round_q_frac_unused;

  assign {round_i_top_unused, alpha_i, round_i_frac_unused} = round_i;
  assign {round_q_top_unused, alpha_q, round_q_frac_unused} = round_q;

  reg round_valid_reg;
  reg round_sel_reg;
  reg [USER_W-1:0] round_user_reg;
  reg [2*ALPHA_W-1:0] round_alpha_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      round_valid_reg <= 1'b0;
    end else begin
      round_valid_reg <= prod_valid_reg;
    end
  end

  always @(posedge clk) begin
    round_sel_reg   <= prod_sel_reg;
    round_user_reg  <= prod_user_reg;
    round_alpha_reg <= {alpha_q, alpha_i};
  end

  // Stage 1 comes out one cycle early and waits
  reg pad_valid_reg;
  reg [USER_W-1:0] pad_user_reg;
  reg [2*ALPHA_W-1:0] pad_alpha_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pad_valid_reg <= 1'b0;
    end else begin
      pad_valid_reg <= round_valid_reg & ~round_sel_reg;
    end
  end

  always @(posedge clk) begin
    pad_user_reg  <= round_user_reg;
    pad_alpha_reg <= round_alpha_reg;
  end

  wire [STAGES-1:0] result_valid = {round_valid_reg & round_sel_reg, pad_valid_reg};
  wire [STAGES*USER_W-1:0] result_user = {round_user_reg, pad_user_reg};
  wire [STAGES*2*ALPHA_W-1:0] result_alpha = {round_alpha_reg, pad_alpha_reg};

  // Allocation and busy generators
  wire [STAGES-1:0] alloc_valid;
  wire [STAGES*GEN_W-1:0] alloc_gen;
  wire [STAGES*OFFSET_W-1:0] alloc_offset;
  wire [STAGES*2*ALPHA_W-1:0] alloc_alpha;
  wire [STAGES*COUNT_W-1:0] drop_inc;

  generate
    for (s = 0; s < STAGES; s = s + 1) begin : g_alloc
      wire res_valid = result_valid[s];
      wire [OFFSET_W-1:0] res_offset = result_user[s*USER_W+:OFFSET_W];
      wire [COUNT_W-1:0] res_count = result_user[s*USER_W+OFFSET_W+:COUNT_W];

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

      for (g = 0; g < GENS; g = g + 1) begin : g_free
        assign free[g] = busy_count_reg[g*BUSY_W+:BUSY_W] <= BUSY_LAST;
      end

      wire [GENS-1:0] first_free = free & ~(free -{{(GENS - 1) {1'b0}}, 1'b1});
      wire any_free = |free;
      wire take = res_valid & any_free;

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

      always @(posedge clk) begin
        if (!rst_n) begin
          alloc_valid_reg <= 1'b0;
          alloc_hit_reg <= {GENS{1'b0}};
          drop_reg <= {COUNT_W{1'b0}};
        end else begin
          alloc_valid_reg <= take;
          alloc_hit_reg <= take ? first_free : {GENS{1'b0}};
          drop_reg <= res_valid ? res_count - {{(COUNT_W - 1) {1'b0}}, any_free} : {COUNT_W{1'b0}};
        end
      end

      always @(posedge clk) begin
        alloc_gen_reg <= first_gen;
        alloc_offset_reg <= res_offset;
        alloc_alpha_reg <= result_alpha[s*2*ALPHA_W+:2*ALPHA_W];
      end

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

      assign alloc_valid[s] = alloc_valid_reg;
      assign alloc_gen[s*GEN_W+:GEN_W] = alloc_gen_reg;
      assign alloc_offset[s*OFFSET_W+:OFFSET_W] = alloc_offset_reg;
      assign alloc_alpha[s*2*ALPHA_W+:2*ALPHA_W] = alloc_alpha_reg;
      assign drop_inc[s*COUNT_W+:COUNT_W] = drop_reg;
      assign gen_busy[s*GENS+:GENS] = busy_reg;
    end
  endgenerate

  assign alloc1_valid = alloc_valid[0];
  assign alloc1_gen = alloc_gen[0+:GEN_W];
  assign alloc1_offset = alloc_offset[0+:OFFSET_W];
  assign alloc1_alpha = alloc_alpha[0+:2*ALPHA_W];
  assign drop1_inc = drop_inc[0+:COUNT_W];
  assign alloc2_valid = alloc_valid[1];
  assign alloc2_gen = alloc_gen[GEN_W+:GEN_W];
  assign alloc2_offset = alloc_offset[OFFSET_W+:OFFSET_W];
  assign alloc2_alpha = alloc_alpha[2*ALPHA_W+:2*ALPHA_W];
  assign drop2_inc = drop_inc[COUNT_W+:COUNT_W];

endmodule
