`include "sbd_defs.vh"

// Peak search of one CFR stage. We square the input samples, qualify local
// maxima above T^2 within the window W and pick the largest qualified sample
// of every two-beat block. The pick waits in a short queue for the stage's
// slot on the shared CORDIC, and PICK_DEPTH sets that slot.
module sbd_cfr_peak #(
    parameter PICK_DEPTH = 3
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      block_first,
    input  wire                      live,
    input  wire [   `SBD_BEAT_W-1:0] data,
    input  wire                      enable,
    input  wire [               1:0] win,
    input  wire [ `SBD_SAMPLE_W-1:0] thr,
    output wire                      issue_valid,
    output wire [`SBD_CSAMPLE_W-1:0] issue_data,
    output wire [               4:0] issue_user
);

  localparam integer LANES = `SBD_LANES;
  localparam integer BLOCK_SAMPLES = 2 * LANES;
  localparam integer SAMPLE_W = `SBD_SAMPLE_W;
  localparam integer CSAMPLE_W = `SBD_CSAMPLE_W;
  localparam integer BEAT_W = `SBD_BEAT_W;
  localparam integer OFFSET_W = 3;
  localparam integer COUNT_W = 2;
  localparam integer USER_W = OFFSET_W + COUNT_W;

  // I = Q = -32768 gives exactly 2^31, so powers carry one bit more than
  // SBD_CFR_POW_W
  localparam integer POW_W = 2 * SAMPLE_W;

  // Qualification window, compare distances and history
  localparam integer WIN_MAX = 4;
  localparam integer CMP_W = LANES * WIN_MAX;
  localparam integer CMP_BEATS = 4;
  localparam integer SPAN_BEATS = 3;
  localparam integer EN_BLOCKS = 3;
  localparam integer WIN_W = 2;

  // The pick selects from input beats 7 and 6 cycles old
  localparam integer DATA_DELAY = 7;

  genvar l, k, r;

  reg [2*LANES*POW_W-1:0] square_reg;
  reg [LANES*POW_W-1:0] pow_reg;
  reg [LANES*POW_W-1:0] pow_prev_reg;
  reg [POW_W-1:0] pow_prev2_reg;
  reg [POW_W-1:0] thr_sq_reg;
  reg [CMP_BEATS*CMP_W-1:0] gt_reg;
  reg [CMP_BEATS*LANES-1:0] over_reg;
  reg [SPAN_BEATS-1:0] span_reg;
  reg [EN_BLOCKS-1:0] en_reg;
  reg [EN_BLOCKS*WIN_W-1:0] win_reg;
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
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      wire signed [SAMPLE_W-1:0] sample_i = data[l*CSAMPLE_W+:SAMPLE_W];
      wire signed [SAMPLE_W-1:0] sample_q = data[l*CSAMPLE_W+SAMPLE_W+:SAMPLE_W];
      wire signed [POW_W-1:0] square_i = sample_i * sample_i;
      wire signed [POW_W-1:0] square_q = sample_q * sample_q;

      assign square_next[2*l*POW_W+:2*POW_W] = live ? {square_q, square_i} : {2 * POW_W{1'b0}};
      assign pow_next[l*POW_W+:POW_W] = square_reg[2*l*POW_W+:POW_W]
                                      + square_reg[(2*l+1)*POW_W+:POW_W];
    end
  endgenerate

  // Compare every new power with the four before it, and the last lane
  // also with the first lane of the beat before, which may share its block
  wire [(2*LANES+1)*POW_W-1:0] pow_window = {pow_reg, pow_prev_reg, pow_prev2_reg};

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_cmp
      wire [POW_W-1:0] pow_new = pow_window[(LANES+1+l)*POW_W+:POW_W];

      for (k = 1; k <= WIN_MAX; k = k + 1) begin : g_dist
        assign gt_next[l*WIN_MAX+k-1] = pow_new > pow_window[(LANES+1+l-k)*POW_W+:POW_W];
      end

      assign over_next[l] = pow_new > thr_sq_reg;
    end
  endgenerate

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
    thr_sq_reg <= thr * thr;
    data_reg   <= {data, data_reg[DATA_DELAY*BEAT_W-1:BEAT_W]};
  end

  // Qualification, once the next block's second beat has been compared.
  // gt_reg holds four beats, oldest first, so block sample r starts at
  // bit r*WIN_MAX.
  wire [BLOCK_SAMPLES-1:0] qual;
  wire [BLOCK_SAMPLES-1:0] best_next;
  wire [COUNT_W-1:0] qual_count;

  // The window moves with the block like its enable bit, so a window write
  // after the disable never reaches a block already in the search.
  wire [WIN_W-1:0] block_win = win_reg[(EN_BLOCKS-1)*WIN_W+:WIN_W];
  wire [WIN_MAX-1:0] win_mask = {&block_win, block_win[1], |block_win, 1'b1};

  generate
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
  endgenerate

  // Qualified samples are never adjacent, so at most three per block
  assign qual_count = {1'b0, qual[0]} + {1'b0, qual[1]} + {1'b0, qual[2]}
                    + {1'b0, qual[3]} + {1'b0, qual[4]} + {1'b0, qual[5]};

  always @(posedge clk) begin
    if (!rst_n) begin
      en_reg <= {EN_BLOCKS{1'b0}};
      win_reg <= {EN_BLOCKS * WIN_W{1'b0}};
      best_valid_reg <= 1'b0;
    end else if (block_first) begin
      en_reg <= {en_reg[EN_BLOCKS-2:0], enable};
      win_reg <= {win_reg[(EN_BLOCKS-1)*WIN_W-1:0], win};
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

  assign issue_valid = pick_valid_reg[PICK_DEPTH-1];
  assign issue_data  = pick_data_reg[(PICK_DEPTH-1)*CSAMPLE_W+:CSAMPLE_W];
  assign issue_user  = pick_user_reg[(PICK_DEPTH-1)*USER_W+:USER_W];

endmodule
