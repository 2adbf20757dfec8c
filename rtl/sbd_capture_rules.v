`include "sbd_defs.vh"

// Write pipeline and discard rules of a capture. Every captured beat is
// registered once, written to both buffers from that register, and judged on
// its way through the square, power and beat stages. The first of the TDD,
// observation and clipping rules to fire sets the reason, and the low-power
// rule is tried on the power sum after the last beat.
module sbd_capture_rules (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire [11:0] beats,
    input  wire        capture,
    input  wire        capture_last,
    input  wire [11:0] capture_word,
    input  wire [95:0] s_tx_data,
    input  wire        s_tx_valid,
    input  wire [95:0] s_obs_data,
    input  wire        s_obs_valid,
    input  wire [15:0] clip_max,
    input  wire [31:0] low_power,
    output wire        write,
    output wire [11:0] write_addr,
    output wire [95:0] write_z,
    output wire [83:0] write_y,
    output wire        busy,
    output wire        done,
    output wire        discard,
    output wire [ 1:0] reason
);

  localparam integer LANES = `SBD_LANES;
  localparam integer SAMPLE_W = `SBD_SAMPLE_W;
  localparam integer CSAMPLE_W = `SBD_CSAMPLE_W;
  localparam integer BEAT_W = `SBD_BEAT_W;
  localparam integer OBS_W = `SBD_OBS_W;
  localparam integer YSAMPLE_W = 2 * OBS_W;
  localparam integer YWORD_W = LANES * YSAMPLE_W;
  localparam integer ADDR_W = 12;

  // Discard reasons, lowest code first on a tie
  localparam [1:0] REASON_TDD = 2'd0;
  localparam [1:0] REASON_OBS = 2'd1;
  localparam [1:0] REASON_CLIP = 2'd2;
  localparam [1:0] REASON_POWER = 2'd3;

  // Feedback clipping codes and the power sum
  localparam signed [OBS_W-1:0] OBS_MIN = -(1 << (OBS_W - 1));
  localparam signed [OBS_W-1:0] OBS_MAX = (1 << (OBS_W - 1)) - 1;
  localparam integer CLIP_W = 14;
  localparam integer SQ_W = 2 * SAMPLE_W;
  localparam integer POW_W = SQ_W + 1;
  localparam integer BEAT_POW_W = POW_W + 2;
  localparam integer POWER_W = 45;
  localparam integer POWER_SHIFT = 13;
  localparam integer SHORT_POWER_SHIFT = 12;
  localparam [11:0] SHORT_CAPTURE_BEATS = 12'd2048;

  genvar lane;

  // A verify capture holds about half the samples of a main capture, so its
  // power sum is scaled by 2^-12 instead of 2^-13 to give the mean
  reg short_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      short_reg <= 1'b0;
    end else if (start) begin
      short_reg <= (beats < SHORT_CAPTURE_BEATS);
    end
  end

  // Input register
  reg in_valid_reg;
  reg in_last_reg;
  reg in_tx_valid_reg;
  reg in_obs_valid_reg;
  reg [ADDR_W-1:0] in_word_reg;
  reg [BEAT_W-1:0] in_tx_reg;
  // The sign copies above the 14-bit feedback fields are not stored
  /* verilator lint_off UNUSEDSIGNAL */
  reg [BEAT_W-1:0] in_obs_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= capture;
    end
  end

  always @(posedge clk) begin
    in_last_reg <= capture_last;
    in_tx_valid_reg <= s_tx_valid;
    in_obs_valid_reg <= s_obs_valid;
    in_word_reg <= capture_word;
    in_tx_reg <= s_tx_data;
    in_obs_reg <= s_obs_data;
  end

  // Feedback word: 14-bit I and Q per lane, lane 0 in the low bits
  wire [YWORD_W-1:0] in_y_word;
  wire [LANES-1:0] in_clip;
  wire [2*LANES*SQ_W-1:0] in_squares;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire signed [OBS_W-1:0] obs_i = in_obs_reg[lane*CSAMPLE_W+:OBS_W];
      wire signed [OBS_W-1:0] obs_q = in_obs_reg[lane*CSAMPLE_W+SAMPLE_W+:OBS_W];
      wire signed [SAMPLE_W-1:0] tx_i = in_tx_reg[lane*CSAMPLE_W+:SAMPLE_W];
      wire signed [SAMPLE_W-1:0] tx_q = in_tx_reg[lane*CSAMPLE_W+SAMPLE_W+:SAMPLE_W];
      wire signed [SQ_W-1:0] sq_i = tx_i * tx_i;
      wire signed [SQ_W-1:0] sq_q = tx_q * tx_q;

      assign in_y_word[lane*YSAMPLE_W+:YSAMPLE_W] = {obs_q, obs_i};
      assign in_clip[lane] = (obs_i == OBS_MIN) || (obs_i == OBS_MAX) || (obs_q == OBS_MIN)
          || (obs_q == OBS_MAX);
      assign in_squares[(2*lane)*SQ_W+:SQ_W] = sq_i;
      assign in_squares[(2*lane+1)*SQ_W+:SQ_W] = sq_q;
    end
  endgenerate

  // Squares and clip count of the beat
  reg sq_valid_reg;
  reg sq_last_reg;
  reg sq_tdd_reg;
  reg sq_obs_reg;
  reg [1:0] sq_clip_reg;
  reg [2*LANES*SQ_W-1:0] sq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sq_valid_reg <= 1'b0;
    end else begin
      sq_valid_reg <= in_valid_reg;
    end
  end

  always @(posedge clk) begin
    sq_last_reg <= in_last_reg;
    sq_tdd_reg <= !in_tx_valid_reg;
    sq_obs_reg <= !in_obs_valid_reg;
    sq_clip_reg <= {1'b0, in_clip[0]} + {1'b0, in_clip[1]} + {1'b0, in_clip[2]};
    sq_reg <= in_squares;
  end

  // Sample powers and clip total
  reg pow_valid_reg;
  reg pow_last_reg;
  reg pow_tdd_reg;
  reg pow_obs_reg;
  reg [LANES*POW_W-1:0] pow_reg;
  reg [CLIP_W-1:0] clip_total_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pow_valid_reg  <= 1'b0;
      clip_total_reg <= {CLIP_W{1'b0}};
    end else begin
      pow_valid_reg <= sq_valid_reg;
      if (start) begin
        clip_total_reg <= {CLIP_W{1'b0}};
      end else if (sq_valid_reg) begin
        clip_total_reg <= clip_total_reg + {{(CLIP_W - 2) {1'b0}}, sq_clip_reg};
      end
    end
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_pow
      always @(posedge clk) begin
        pow_reg[lane*POW_W+:POW_W] <= {1'b0, sq_reg[(2*lane)*SQ_W+:SQ_W]}
            + {1'b0, sq_reg[(2*lane+1)*SQ_W+:SQ_W]};
      end
    end
  endgenerate

  always @(posedge clk) begin
    pow_last_reg <= sq_last_reg;
    pow_tdd_reg  <= sq_tdd_reg;
    pow_obs_reg  <= sq_obs_reg;
  end

  // Power sum state, read by the low-power rule
  reg power_last_reg;
  reg [POWER_W-1:0] power_reg;
  reg done_reg;

  wire [POWER_W-POWER_SHIFT-1:0] power_mean = power_reg[POWER_W-1:POWER_SHIFT];
  wire [POWER_W-SHORT_POWER_SHIFT-1:0] short_power_mean = power_reg[POWER_W-1:SHORT_POWER_SHIFT];
  wire power_low = short_reg ? (short_power_mean < {1'b0, low_power}) : (power_mean < low_power);

  // Beat power and the first reason among TDD, observation and clipping
  reg beat_valid_reg;
  reg beat_last_reg;
  reg [BEAT_POW_W-1:0] beat_pow_reg;
  reg discard_reg;
  reg [1:0] reason_reg;

  wire clip_over = ({2'b00, clip_total_reg} > clip_max);

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
      discard_reg <= 1'b0;
      reason_reg <= REASON_TDD;
    end else begin
      beat_valid_reg <= pow_valid_reg;
      if (start) begin
        discard_reg <= 1'b0;
        reason_reg  <= REASON_TDD;
      end else if (pow_valid_reg && !discard_reg) begin
        if (pow_tdd_reg) begin
          discard_reg <= 1'b1;
          reason_reg  <= REASON_TDD;
        end else if (pow_obs_reg) begin
          discard_reg <= 1'b1;
          reason_reg  <= REASON_OBS;
        end else if (clip_over) begin
          discard_reg <= 1'b1;
          reason_reg  <= REASON_CLIP;
        end
      end else if (power_last_reg && !discard_reg && power_low) begin
        discard_reg <= 1'b1;
        reason_reg  <= REASON_POWER;
      end
    end
  end

  always @(posedge clk) begin
    beat_last_reg <= pow_last_reg;
    beat_pow_reg <= {2'b00, pow_reg[0+:POW_W]} + {2'b00, pow_reg[POW_W+:POW_W]}
        + {2'b00, pow_reg[2*POW_W+:POW_W]};
  end

  // Power sum, then the low-power rule after the last beat
  always @(posedge clk) begin
    if (!rst_n) begin
      power_last_reg <= 1'b0;
      done_reg <= 1'b0;
      power_reg <= {POWER_W{1'b0}};
    end else begin
      power_last_reg <= beat_valid_reg && beat_last_reg;
      done_reg <= power_last_reg;
      if (start) begin
        power_reg <= {POWER_W{1'b0}};
      end else if (beat_valid_reg) begin
        power_reg <= power_reg + {{(POWER_W - BEAT_POW_W) {1'b0}}, beat_pow_reg};
      end
    end
  end

  assign write = in_valid_reg;
  assign write_addr = in_word_reg;
  assign write_z = in_tx_reg;
  assign write_y = in_y_word;
  assign busy = in_valid_reg || sq_valid_reg || pow_valid_reg || beat_valid_reg || power_last_reg;
  assign done = done_reg;
  assign discard = discard_reg;
  assign reason = reason_reg;

endmodule
