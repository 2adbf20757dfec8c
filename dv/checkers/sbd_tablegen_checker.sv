// Run, write and gain limit rules of sbd_tablegen
`include "sbd_defs.vh"

module sbd_tablegen_checker #(
    parameter int TABLES  = `SBD_TABLES,
    parameter int ENTRIES = `SBD_TABLE_ENTRIES,
    parameter int LIMIT_W = 16,
    parameter int COUNT_W = 10
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         start,
    input logic [          LIMIT_W-1:0] gain_limit,
    input logic                         busy,
    input logic                         done,
    input logic                         tbl_wr_en,
    input logic [   $clog2(TABLES)-1:0] tbl_wr_table,
    input logic [     `SBD_INDEX_W-1:0] tbl_wr_entry,
    input logic [`SBD_TABLE_WORD_W-1:0] tbl_wr_data,
    input logic [          COUNT_W-1:0] clamp_count
);

  localparam int SLOTS = TABLES * ENTRIES;
  localparam int POINTS = TABLES * (ENTRIES + 1);
  localparam int COUNT_MAX_W = $clog2(SLOTS + 1);
  localparam logic [COUNT_MAX_W-1:0] ALL_WRITTEN = COUNT_MAX_W'(SLOTS);
  localparam logic [COUNT_MAX_W-1:0] ONE_LEFT = COUNT_MAX_W'(SLOTS - 1);
  localparam logic [COUNT_W-1:0] MAX_CLAMPS = COUNT_W'(POINTS);
  localparam logic [`SBD_INDEX_W-1:0] LAST_ENTRY = `SBD_INDEX_W'(ENTRIES - 1);
  localparam int GAIN_W = `SBD_GAIN_W;

  // Entries written in this run
  logic [SLOTS-1:0] written;
  logic [COUNT_MAX_W-1:0] write_count;
  logic [$clog2(SLOTS)-1:0] slot;
  logic run_start;

  assign slot = {tbl_wr_table, tbl_wr_entry};
  assign run_start = start && !busy;

  always_ff @(posedge clk) begin
    if (!rst_n || run_start) begin
      written     <= '0;
      write_count <= '0;
    end else if (tbl_wr_en) begin
      written[slot] <= 1'b1;
      write_count   <= write_count + 1'b1;
    end
  end

  // Written gain, and point 64 from the last slope
  logic signed [GAIN_W-1:0] gain_i;
  logic signed [GAIN_W-1:0] gain_q;
  logic signed [GAIN_W-1:0] slope_i;
  logic signed [GAIN_W-1:0] slope_q;
  logic signed [GAIN_W:0] next_i;
  logic signed [GAIN_W:0] next_q;
  logic [2*GAIN_W+1:0] gain_sq;
  logic [2*GAIN_W+1:0] next_sq;
  logic [2*GAIN_W+1:0] limit_sq;
  logic last_entry;

  assign gain_i = tbl_wr_data[GAIN_W-1:0];
  assign gain_q = tbl_wr_data[2*GAIN_W-1:GAIN_W];
  assign slope_i = tbl_wr_data[3*GAIN_W-1:2*GAIN_W];
  assign slope_q = tbl_wr_data[4*GAIN_W-1:3*GAIN_W];
  assign next_i = gain_i + slope_i;
  assign next_q = gain_q + slope_q;
  assign gain_sq = gain_i * gain_i + gain_q * gain_q;
  assign next_sq = next_i * next_i + next_q * next_q;
  assign limit_sq = gain_limit * gain_limit;
  assign last_entry = tbl_wr_entry == LAST_ENTRY;

  // Run and handshake. The last reset cycle reads as idle, because the reset
  // ends a run without done.
  a_busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) run_start |=> busy)
  else $error("busy not raised after start");

  a_busy_ends_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n && busy) && !busy |-> done)
  else $error("busy fell without done");

  a_done_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy)
  else $error("done while busy");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done)
  else $error("done longer than one cycle");

  // Writes
  a_write_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_wr_en |-> busy)
  else $error("table write outside a run");

  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_wr_en |-> !written[slot])
  else $error("table %0d entry %0d written twice", tbl_wr_table, tbl_wr_entry);

  a_done_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_wr_en && write_count == ONE_LEFT |=> done)
  else $error("no done after the last write");

  a_done_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> $past(rst_n && tbl_wr_en))
  else $error("done without a write in the cycle before");

  a_done_all_written :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> write_count == ALL_WRITTEN && &written)
  else $error("done after %0d writes", write_count);

  // Gain limit
  a_gain_limit :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_wr_en |-> gain_sq <= limit_sq)
  else
    $error(
        "table %0d entry %0d: |G|^2 = %0d above %0d", tbl_wr_table, tbl_wr_entry, gain_sq, limit_sq
    );

  a_last_point_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_wr_en && last_entry |-> next_sq <= limit_sq)
  else
    $error("table %0d point %0d: |G|^2 = %0d above %0d", tbl_wr_table, ENTRIES, next_sq, limit_sq);

  a_clamp_count :
  assert property (@(posedge clk) disable iff (!rst_n) clamp_count <= MAX_CLAMPS)
  else $error("clamp count %0d", clamp_count);

endmodule
