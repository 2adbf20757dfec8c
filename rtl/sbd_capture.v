`include "sbd_defs.vh"

// Capture buffers of the adaptation engine, with the discard rules, the
// alignment and the aligned reader. A capture writes one z word and one y
// word per cycle and judges the beats on the way through a short pipeline.
// Alignment and reads share the two buffer streams, and the buffers are
// readable word by word while the unit is idle.
module sbd_capture (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire [11:0] beats,
    input  wire [95:0] s_tx_data,
    input  wire        s_tx_valid,
    input  wire [95:0] s_obs_data,
    input  wire        s_obs_valid,
    input  wire [15:0] clip_max,
    input  wire [31:0] low_power,
    output wire        cap_done,
    output wire        cap_discard,
    output wire [ 1:0] cap_reason,
    input  wire        align_start,
    input  wire        align_verify,
    input  wire [ 7:0] align_ratio,
    output wire        align_done,
    output wire        align_fail,
    output wire [ 7:0] delay_int,
    output wire [15:0] delay_frac,
    output wire [71:0] farrow_coef,
    output wire [35:0] gain,
    output wire [35:0] dc,
    output wire [35:0] recip,
    output wire [ 5:0] recip_shift,
    input  wire        rd_start,
    input  wire [12:0] rd_first,
    input  wire [12:0] rd_count,
    output wire        m_pair_valid,
    input  wire        m_pair_ready,
    output wire [31:0] m_pair_z,
    output wire [35:0] m_pair_y,
    output wire        m_pair_last,
    input  wire        mem_rd_en,
    input  wire        mem_sel,
    input  wire [11:0] mem_addr,
    output wire [95:0] mem_rd_data,
    output wire        busy
);

  localparam integer LANES = `SBD_LANES;
  localparam integer SAMPLE_W = `SBD_SAMPLE_W;
  localparam integer CSAMPLE_W = `SBD_CSAMPLE_W;
  localparam integer BEAT_W = `SBD_BEAT_W;
  localparam integer OBS_W = `SBD_OBS_W;
  localparam integer YSAMPLE_W = 2 * OBS_W;
  localparam integer YWORD_W = LANES * YSAMPLE_W;
  localparam integer DEPTH = 2731;
  localparam integer ADDR_W = 12;
  localparam integer INDEX_W = 15;
  localparam integer COUNT_W = 14;
  localparam integer COEF_W = 18;
  localparam integer VALUE_W = 18;
  localparam integer SHIFT_W = 6;
  localparam [COUNT_W-1:0] FARROW_EXTRA = 3;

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
  localparam integer SHORT_POWER_SHIFT = 11;
  localparam [11:0] SHORT_CAPTURE_BEATS = 12'd1366;

  genvar lane;

  // Capture control
  reg capture_reg;
  reg [ADDR_W-1:0] capture_left_reg;
  reg [ADDR_W-1:0] capture_word_reg;
  reg [COUNT_W-1:0] limit_reg;

  // A verify capture holds about a quarter of the samples of a main capture,
  // so its power sum is scaled by 2^-11 instead of 2^-13 to give the mean
  reg short_reg;

  wire unit_busy;
  wire capture_start = start && !unit_busy && (beats != {ADDR_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      capture_reg <= 1'b0;
      capture_left_reg <= {ADDR_W{1'b0}};
      capture_word_reg <= {ADDR_W{1'b0}};
      limit_reg <= {COUNT_W{1'b0}};
      short_reg <= 1'b0;
    end else if (capture_start) begin
      capture_reg <= 1'b1;
      short_reg <= (beats < SHORT_CAPTURE_BEATS);
      capture_left_reg <= beats;
      capture_word_reg <= {ADDR_W{1'b0}};
      limit_reg <= {2'b00, beats} + {1'b0, beats, 1'b0};
    end else if (capture_reg) begin
      capture_left_reg <= capture_left_reg - 1'b1;
      capture_word_reg <= capture_word_reg + 1'b1;
      if (capture_left_reg == 1) begin
        capture_reg <= 1'b0;
      end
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
      in_valid_reg <= capture_reg;
    end
  end

  always @(posedge clk) begin
    in_last_reg <= (capture_left_reg == 1);
    in_tx_valid_reg <= s_tx_valid;
    in_obs_valid_reg <= s_obs_valid;
    in_word_reg <= capture_word_reg;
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
      if (capture_start) begin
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
  wire power_low = short_reg ? (short_power_mean < {2'b00, low_power}) : (power_mean < low_power);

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
      if (capture_start) begin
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
      if (capture_start) begin
        power_reg <= {POWER_W{1'b0}};
      end else if (beat_valid_reg) begin
        power_reg <= power_reg + {{(POWER_W - BEAT_POW_W) {1'b0}}, beat_pow_reg};
      end
    end
  end

  wire capture_busy = capture_reg || in_valid_reg || sq_valid_reg || pow_valid_reg
      || beat_valid_reg || power_last_reg;

  // Reads of the aligned pairs
  reg read_mode_reg;
  wire align_busy;
  wire read_issue = rd_start && !unit_busy && (rd_count != 13'd0);
  wire read_end = m_pair_valid && m_pair_ready && m_pair_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_mode_reg <= 1'b0;
    end else if (read_issue) begin
      read_mode_reg <= 1'b1;
    end else if (read_end) begin
      read_mode_reg <= 1'b0;
    end
  end

  assign unit_busy = capture_busy || align_busy || read_mode_reg;

  // Streams
  wire advance;
  wire align_stream_start;
  wire signed [INDEX_W-1:0] align_z_first;
  wire [COUNT_W-1:0] align_z_count;
  wire signed [INDEX_W-1:0] align_y_first;
  wire [COUNT_W-1:0] align_y_count;

  wire signed [INDEX_W-1:0] read_y_first = $signed(
      {2'b00, rd_first}
  ) + $signed(
      {{(INDEX_W - 8) {1'b0}}, delay_int}
  ) - 1'b1;

  wire stream_start = align_stream_start || read_issue;
  wire signed [INDEX_W-1:0] z_first = read_issue ? $signed({2'b00, rd_first}) : align_z_first;
  wire [COUNT_W-1:0] z_count = read_issue ? {1'b0, rd_count} : align_z_count;
  wire signed [INDEX_W-1:0] y_first = read_issue ? read_y_first : align_y_first;
  wire [COUNT_W-1:0] y_count = read_issue ? {1'b0, rd_count} + FARROW_EXTRA : align_y_count;

  wire z_busy;
  wire z_ram_en;
  wire [ADDR_W-1:0] z_ram_addr;
  wire [BEAT_W-1:0] z_rdata;
  wire z_valid;
  wire z_first_out;
  wire z_last;
  wire [CSAMPLE_W-1:0] z_sample;

  sbd_stream #(
      .WORD_W  (BEAT_W),
      .SAMPLE_W(CSAMPLE_W)
  ) u_z_stream (
      .clk       (clk),
      .rst_n     (rst_n),
      .advance   (advance),
      .start     (stream_start),
      .first     (z_first),
      .count     (z_count),
      .limit     (limit_reg),
      .busy      (z_busy),
      .ram_en    (z_ram_en),
      .ram_addr  (z_ram_addr),
      .ram_rdata (z_rdata),
      .out_valid (z_valid),
      .out_first (z_first_out),
      .out_last  (z_last),
      .out_sample(z_sample)
  );

  wire y_busy;
  wire y_ram_en;
  wire [ADDR_W-1:0] y_ram_addr;
  wire [YWORD_W-1:0] y_rdata;
  wire y_valid;
  // The y stream runs in step with z, whose flags are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire y_sample_first;
  wire y_sample_last;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [YSAMPLE_W-1:0] y_sample;

  sbd_stream #(
      .WORD_W  (YWORD_W),
      .SAMPLE_W(YSAMPLE_W)
  ) u_y_stream (
      .clk       (clk),
      .rst_n     (rst_n),
      .advance   (advance),
      .start     (stream_start),
      .first     (y_first),
      .count     (y_count),
      .limit     (limit_reg),
      .busy      (y_busy),
      .ram_en    (y_ram_en),
      .ram_addr  (y_ram_addr),
      .ram_rdata (y_rdata),
      .out_valid (y_valid),
      .out_first (y_sample_first),
      .out_last  (y_sample_last),
      .out_sample(y_sample)
  );

  // Buffers: capture writes, stream reads and idle readback share one port
  wire mem_read = mem_rd_en && !unit_busy;
  wire z_en = in_valid_reg || z_ram_en || (mem_read && !mem_sel);
  wire y_en = in_valid_reg || y_ram_en || (mem_read && mem_sel);
  wire [ADDR_W-1:0] z_addr = in_valid_reg ? in_word_reg : z_ram_en ? z_ram_addr : mem_addr;
  wire [ADDR_W-1:0] y_addr = in_valid_reg ? in_word_reg : y_ram_en ? y_ram_addr : mem_addr;

  sbd_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (BEAT_W),
      .ADDR_W(ADDR_W)
  ) u_z_ram (
      .clk  (clk),
      .en   (z_en),
      .we   (in_valid_reg),
      .addr (z_addr),
      .wdata(in_tx_reg),
      .rdata(z_rdata)
  );

  sbd_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (YWORD_W),
      .ADDR_W(ADDR_W)
  ) u_y_ram (
      .clk  (clk),
      .en   (y_en),
      .we   (in_valid_reg),
      .addr (y_addr),
      .wdata(in_y_word),
      .rdata(y_rdata)
  );

  reg mem_sel_reg;

  always @(posedge clk) begin
    if (mem_read) begin
      mem_sel_reg <= mem_sel;
    end
  end

  assign mem_rd_data = mem_sel_reg ? {{(BEAT_W - YWORD_W) {1'b0}}, y_rdata} : z_rdata;

  // Alignment
  wire aligned_valid;
  wire [CSAMPLE_W-1:0] aligned_z;
  wire [2*VALUE_W-1:0] aligned_y;

  sbd_align #(
      .COEF_W (COEF_W),
      .VALUE_W(VALUE_W),
      .SHIFT_W(SHIFT_W)
  ) u_align (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (align_start && !unit_busy),
      .verify        (align_verify),
      .ratio         (align_ratio),
      .busy          (align_busy),
      .done          (align_done),
      .fail          (align_fail),
      .stream_start  (align_stream_start),
      .stream_z_first(align_z_first),
      .stream_z_count(align_z_count),
      .stream_y_first(align_y_first),
      .stream_y_count(align_y_count),
      .stream_busy   (z_busy || y_busy),
      .z_valid       (z_valid),
      .z_first       (z_first_out),
      .z_sample      (z_sample),
      .y_valid       (y_valid),
      .y_sample      (y_sample),
      .aligned_valid (aligned_valid),
      .aligned_z     (aligned_z),
      .aligned_y     (aligned_y),
      .delay_int     (delay_int),
      .delay_frac    (delay_frac),
      .farrow_coef   (farrow_coef),
      .gain          (gain),
      .dc            (dc),
      .recip         (recip),
      .recip_shift   (recip_shift)
  );

  // Aligned reader
  sbd_reader #(
      .COEF_W (COEF_W),
      .VALUE_W(VALUE_W),
      .SHIFT_W(SHIFT_W)
  ) u_reader (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_mode    (read_mode_reg),
      .advance      (advance),
      .z_valid      (z_valid),
      .z_last       (z_last),
      .z_sample     (z_sample),
      .y_valid      (y_valid),
      .y_sample     (y_sample),
      .coef         (farrow_coef),
      .dc           (dc),
      .recip        (recip),
      .recip_shift  (recip_shift),
      .aligned_valid(aligned_valid),
      .aligned_z    (aligned_z),
      .aligned_y    (aligned_y),
      .m_pair_valid (m_pair_valid),
      .m_pair_ready (m_pair_ready),
      .m_pair_z     (m_pair_z),
      .m_pair_y     (m_pair_y),
      .m_pair_last  (m_pair_last)
  );

  assign cap_done = done_reg;
  assign cap_discard = discard_reg;
  assign cap_reason = reason_reg;
  assign busy = unit_busy || z_busy || y_busy;

endmodule
