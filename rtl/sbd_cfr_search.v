`include "sbd_defs.vh"

// Peak search of both CFR stages of one chain. Each stage picks the largest
// qualified sample of every two-beat block in its own sbd_cfr_peak. The stages
// take turns on one CORDIC and one gain multiplier, and each pick goes to the
// lowest free generator of its stage 36 cycles after the block's first beat
// was at the stage input.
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

  // Generator busy time, from the cycle after the allocation
  localparam integer BUSY_W = 6;
  localparam [BUSY_W-1:0] BUSY_CYCLES = 2 * `SBD_CFR_GEN_BLOCKS - 1;
  localparam [BUSY_W-1:0] BUSY_LAST = 1;

  // First cycle after reset with a real beat at each stage input
  localparam integer START_W = 7;
  localparam [START_W-1:0] S1_START = `SBD_IN_LAT;
  localparam [START_W-1:0] S2_START = `SBD_IN_LAT + `SBD_CFR_STAGE_LAT;
  localparam [START_W-1:0] START_STEP = 1;

  genvar s, g;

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

  // Cycles after the block's first beat was at the stage input: squares 1,
  // powers 2, compares 3 to 6, pick 7, selected sample 8, CORDIC issue 13
  // (stage 1) or 14 (stage 2), alpha 34 or 35, allocation 36.
  generate
    for (s = 0; s < STAGES; s = s + 1) begin : g_stage
      // Stage 1 issues from position 2 in the cycle before stage 2 issues
      // from position 3, so the stages alternate on the CORDIC.
      sbd_cfr_peak #(
          .PICK_DEPTH((s == 0) ? 3 : 4)
      ) u_peak (
          .clk        (clk),
          .rst_n      (rst_n),
          .block_first(block_first),
          .live       (stage_live[s]),
          .data       (stage_data[s*BEAT_W+:BEAT_W]),
          .enable     (enable[s]),
          .win        (win),
          .thr        (stage_thr[s*SAMPLE_W+:SAMPLE_W]),
          .issue_valid(issue_valid[s]),
          .issue_data (issue_data[s*CSAMPLE_W+:CSAMPLE_W]),
          .issue_user (issue_user[s*USER_W+:USER_W])
      );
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

  // Gain and rounding
  wire [STAGES-1:0] result_valid;
  wire [STAGES*USER_W-1:0] result_user;
  wire [STAGES*2*ALPHA_W-1:0] result_alpha;

  sbd_cfr_alpha u_alpha (
      .clk         (clk),
      .rst_n       (rst_n),
      .gain1       (gain1),
      .gain2       (gain2),
      .cordic_valid(cordic_valid),
      .cordic_sel  (cordic_sel),
      .cordic_x    (cordic_x),
      .cordic_y    (cordic_y),
      .cordic_user (cordic_user),
      .result_valid(result_valid),
      .result_user (result_user),
      .result_alpha(result_alpha)
  );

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
