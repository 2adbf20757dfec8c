`include "sbd_defs.vh"

// Capture buffers of the adaptation engine, with the discard rules, the
// alignment and the aligned reader. A capture writes one z word and one y
// word per cycle and judges the beats on the way through a short pipeline.
// Alignment and reads share the two buffer streams, and the buffers are
// readable word by word while the unit is idle. The counters and port
// sharing sit in sbd_capture_ctrl, the pipeline in sbd_capture_rules.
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

  // Capture control
  wire capture_start;
  wire capture;
  wire capture_last;
  wire [ADDR_W-1:0] capture_word;
  wire [COUNT_W-1:0] limit;
  wire read_mode;
  wire align_go;
  wire align_busy;

  // Write pipeline and discard rules
  wire write;
  wire [ADDR_W-1:0] write_addr;
  wire [BEAT_W-1:0] write_z;
  wire [YWORD_W-1:0] write_y;
  wire write_busy;

  sbd_capture_rules u_rules (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (capture_start),
      .beats       (beats),
      .capture     (capture),
      .capture_last(capture_last),
      .capture_word(capture_word),
      .s_tx_data   (s_tx_data),
      .s_tx_valid  (s_tx_valid),
      .s_obs_data  (s_obs_data),
      .s_obs_valid (s_obs_valid),
      .clip_max    (clip_max),
      .low_power   (low_power),
      .write       (write),
      .write_addr  (write_addr),
      .write_z     (write_z),
      .write_y     (write_y),
      .busy        (write_busy),
      .done        (cap_done),
      .discard     (cap_discard),
      .reason      (cap_reason)
  );

  // Streams
  wire advance;
  wire align_stream_start;
  wire signed [INDEX_W-1:0] align_z_first;
  wire [COUNT_W-1:0] align_z_count;
  wire signed [INDEX_W-1:0] align_y_first;
  wire [COUNT_W-1:0] align_y_count;
  wire stream_start;
  wire stream_busy;
  wire signed [INDEX_W-1:0] z_first;
  wire [COUNT_W-1:0] z_count;
  wire signed [INDEX_W-1:0] y_first;
  wire [COUNT_W-1:0] y_count;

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
      .limit     (limit),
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
      .limit     (limit),
      .busy      (y_busy),
      .ram_en    (y_ram_en),
      .ram_addr  (y_ram_addr),
      .ram_rdata (y_rdata),
      .out_valid (y_valid),
      .out_first (y_sample_first),
      .out_last  (y_sample_last),
      .out_sample(y_sample)
  );

  // Buffers
  wire z_en;
  wire y_en;
  wire [ADDR_W-1:0] z_addr;
  wire [ADDR_W-1:0] y_addr;

  sbd_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (BEAT_W),
      .ADDR_W(ADDR_W)
  ) u_z_ram (
      .clk  (clk),
      .en   (z_en),
      .we   (write),
      .addr (z_addr),
      .wdata(write_z),
      .rdata(z_rdata)
  );

  sbd_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (YWORD_W),
      .ADDR_W(ADDR_W)
  ) u_y_ram (
      .clk  (clk),
      .en   (y_en),
      .we   (write),
      .addr (y_addr),
      .wdata(write_y),
      .rdata(y_rdata)
  );

  sbd_capture_ctrl u_ctrl (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (start),
      .beats             (beats),
      .rd_start          (rd_start),
      .rd_first          (rd_first),
      .rd_count          (rd_count),
      .delay_int         (delay_int),
      .align_start       (align_start),
      .align_busy        (align_busy),
      .align_stream_start(align_stream_start),
      .align_z_first     (align_z_first),
      .align_z_count     (align_z_count),
      .align_y_first     (align_y_first),
      .align_y_count     (align_y_count),
      .pair_valid        (m_pair_valid),
      .pair_ready        (m_pair_ready),
      .pair_last         (m_pair_last),
      .mem_rd_en         (mem_rd_en),
      .mem_sel           (mem_sel),
      .mem_addr          (mem_addr),
      .write             (write),
      .write_addr        (write_addr),
      .write_busy        (write_busy),
      .z_busy            (z_busy),
      .z_ram_en          (z_ram_en),
      .z_ram_addr        (z_ram_addr),
      .z_rdata           (z_rdata),
      .y_busy            (y_busy),
      .y_ram_en          (y_ram_en),
      .y_ram_addr        (y_ram_addr),
      .y_rdata           (y_rdata),
      .capture_start     (capture_start),
      .capture           (capture),
      .capture_last      (capture_last),
      .capture_word      (capture_word),
      .limit             (limit),
      .read_mode         (read_mode),
      .align_go          (align_go),
      .stream_start      (stream_start),
      .z_first           (z_first),
      .z_count           (z_count),
      .y_first           (y_first),
      .y_count           (y_count),
      .z_en              (z_en),
      .z_addr            (z_addr),
      .y_en              (y_en),
      .y_addr            (y_addr),
      .mem_rd_data       (mem_rd_data),
      .stream_busy       (stream_busy),
      .busy              (busy)
  );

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
      .start         (align_go),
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
      .stream_busy   (stream_busy),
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
      .read_mode    (read_mode),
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

endmodule
