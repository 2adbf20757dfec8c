`include "sbd_defs.vh"

// Peak search of both CFR stages of one chain. Each stage picks the largest
// qualified sample of every two-beat block in its own sbd_cfr_peak. The stages
// take turns on one CORDIC and one gain multiplier, and sbd_cfr_alloc gives
// each pick the lowest free generator of its stage 36 cycles after the block's
// first beat was at the stage input.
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

  genvar s;

  // Start-up mask and CORDIC turns
  wire [STAGES-1:0] stage_live;
  wire [STAGES-1:0] issue_valid;
  wire [STAGES*CSAMPLE_W-1:0] issue_data;
  wire [STAGES*USER_W-1:0] issue_user;
  wire issue_sel_valid;
  wire [CSAMPLE_W-1:0] issue_sel_data;
  wire [USER_W-1:0] issue_sel_user;

  sbd_cfr_search_ctrl u_ctrl (
      .clk         (clk),
      .rst_n       (rst_n),
      .block_first (block_first),
      .stage_live  (stage_live),
      .issue_valid (issue_valid),
      .issue_data  (issue_data),
      .issue_user  (issue_user),
      .cordic_valid(issue_sel_valid),
      .cordic_data (issue_sel_data),
      .cordic_user (issue_sel_user)
  );

  wire [STAGES*BEAT_W-1:0] stage_data = {s2_data, s1_data};
  wire [STAGES*SAMPLE_W-1:0] stage_thr = {thr2, thr1};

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
      .s_valid(issue_sel_valid),
      .s_sel  (block_first),
      .s_data (issue_sel_data),
      .s_user (issue_sel_user),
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

  // Generator allocation per stage
  wire [STAGES-1:0] alloc_valid;
  wire [STAGES*GEN_W-1:0] alloc_gen;
  wire [STAGES*OFFSET_W-1:0] alloc_offset;
  wire [STAGES*2*ALPHA_W-1:0] alloc_alpha;
  wire [STAGES*COUNT_W-1:0] drop_inc;

  generate
    for (s = 0; s < STAGES; s = s + 1) begin : g_alloc
      sbd_cfr_alloc u_alloc (
          .clk         (clk),
          .rst_n       (rst_n),
          .result_valid(result_valid[s]),
          .result_user (result_user[s*USER_W+:USER_W]),
          .result_alpha(result_alpha[s*2*ALPHA_W+:2*ALPHA_W]),
          .alloc_valid (alloc_valid[s]),
          .alloc_gen   (alloc_gen[s*GEN_W+:GEN_W]),
          .alloc_offset(alloc_offset[s*OFFSET_W+:OFFSET_W]),
          .alloc_alpha (alloc_alpha[s*2*ALPHA_W+:2*ALPHA_W]),
          .drop_inc    (drop_inc[s*COUNT_W+:COUNT_W]),
          .gen_busy    (gen_busy[s*GENS+:GENS])
      );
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
