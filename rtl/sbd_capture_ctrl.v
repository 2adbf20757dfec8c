`include "sbd_defs.vh"

// Run control of the capture unit. It counts the beats of a capture, holds
// the read mode of an aligned read, and shares the two buffer streams between
// the alignment and the reads. Each buffer has one port, which the capture
// writes, the streams read and the registers read back while the unit is idle.
module sbd_capture_ctrl (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               start,
    input  wire        [11:0] beats,
    input  wire               rd_start,
    input  wire        [12:0] rd_first,
    input  wire        [12:0] rd_count,
    input  wire        [ 7:0] delay_int,
    input  wire               align_start,
    input  wire               align_busy,
    input  wire               align_stream_start,
    input  wire signed [14:0] align_z_first,
    input  wire        [13:0] align_z_count,
    input  wire signed [14:0] align_y_first,
    input  wire        [13:0] align_y_count,
    input  wire               pair_valid,
    input  wire               pair_ready,
    input  wire               pair_last,
    input  wire               mem_rd_en,
    input  wire               mem_sel,
    input  wire        [11:0] mem_addr,
    input  wire               write,
    input  wire        [11:0] write_addr,
    input  wire               write_busy,
    input  wire               z_busy,
    input  wire               z_ram_en,
    input  wire        [11:0] z_ram_addr,
    input  wire        [95:0] z_rdata,
    input  wire               y_busy,
    input  wire               y_ram_en,
    input  wire        [11:0] y_ram_addr,
    input  wire        [83:0] y_rdata,
    output wire               capture_start,
    output wire               capture,
    output wire               capture_last,
    output wire        [11:0] capture_word,
    output wire        [13:0] limit,
    output wire               read_mode,
    output wire               align_go,
    output wire               stream_start,
    output wire signed [14:0] z_first,
    output wire        [13:0] z_count,
    output wire signed [14:0] y_first,
    output wire        [13:0] y_count,
    output wire               z_en,
    output wire        [11:0] z_addr,
    output wire               y_en,
    output wire        [11:0] y_addr,
    output wire        [95:0] mem_rd_data,
    output wire               stream_busy,
    output wire               busy
);

  localparam integer BEAT_W = `SBD_BEAT_W;
  localparam integer YWORD_W = `SBD_LANES * 2 * `SBD_OBS_W;
  localparam integer ADDR_W = 12;
  localparam integer INDEX_W = 15;
  localparam integer COUNT_W = 14;
  localparam [COUNT_W-1:0] FARROW_EXTRA = 3;

  // Capture counters
  reg capture_reg;
  reg [ADDR_W-1:0] capture_left_reg;
  reg [ADDR_W-1:0] capture_word_reg;
  reg [COUNT_W-1:0] limit_reg;

  wire unit_busy;

  assign capture_start = start && !unit_busy && (beats != {ADDR_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      capture_reg <= 1'b0;
      capture_left_reg <= {ADDR_W{1'b0}};
      capture_word_reg <= {ADDR_W{1'b0}};
      limit_reg <= {COUNT_W{1'b0}};
    end else if (capture_start) begin
      capture_reg <= 1'b1;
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

  wire capture_busy = capture_reg || write_busy;

  // Read mode, from an accepted read to its last pair
  reg read_mode_reg;
  wire read_issue = rd_start && !unit_busy && (rd_count != 13'd0);
  wire read_end = pair_valid && pair_ready && pair_last;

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

  // Stream requests of the alignment or of a read
  wire signed [INDEX_W-1:0] read_y_first = $signed(
      {2'b00, rd_first}
  ) + $signed(
      {{(INDEX_W - 8) {1'b0}}, delay_int}
  ) - 1'b1;

  assign stream_start = align_stream_start || read_issue;
  assign z_first = read_issue ? $signed({2'b00, rd_first}) : align_z_first;
  assign z_count = read_issue ? {1'b0, rd_count} : align_z_count;
  assign y_first = read_issue ? read_y_first : align_y_first;
  assign y_count = read_issue ? {1'b0, rd_count} + FARROW_EXTRA : align_y_count;

  // Buffer ports
  wire mem_read = mem_rd_en && !unit_busy;

  assign z_en = write || z_ram_en || (mem_read && !mem_sel);
  assign y_en = write || y_ram_en || (mem_read && mem_sel);
  assign z_addr = write ? write_addr : z_ram_en ? z_ram_addr : mem_addr;
  assign y_addr = write ? write_addr : y_ram_en ? y_ram_addr : mem_addr;

  // Readback
  reg mem_sel_reg;

  always @(posedge clk) begin
    if (mem_read) begin
      mem_sel_reg <= mem_sel;
    end
  end

  assign mem_rd_data = mem_sel_reg ? {{(BEAT_W - YWORD_W) {1'b0}}, y_rdata} : z_rdata;

  assign capture = capture_reg;
  assign capture_last = (capture_left_reg == 1);
  assign capture_word = capture_word_reg;
  assign limit = limit_reg;
  assign read_mode = read_mode_reg;
  assign align_go = align_start && !unit_busy;
  assign stream_busy = z_busy || y_busy;
  assign busy = unit_busy || z_busy || y_busy;

endmodule
