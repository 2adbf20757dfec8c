// Bank and commit rules of sbd_actuator
// The checker keeps its own copy of the commit point from the port values and
// compares the table reads of every lane against it.
`include "sbd_defs.vh"

module sbd_actuator_checker #(
    parameter int LANES  = `SBD_LANES,
    parameter int TABLES = `SBD_TABLES,
    parameter int ADDR_W = `SBD_TABLE_ADDR_W
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [    `SBD_BEAT_CNT_W-1:0] beat_count,
    input logic                           commit_req,
    input logic [    `SBD_BEAT_CNT_W-1:0] commit_beat,
    input logic [                    1:0] commit_lane,
    input logic                           active_bank,
    input logic                           commit_pending,
    input logic                           commit_late,
    input logic                           tbl_wr_en,
    input logic [             TABLES-1:0] table_wr_en,
    input logic [             ADDR_W-1:0] table_wr_addr,
    input logic [LANES*TABLES*ADDR_W-1:0] table_rd_addr
);

  localparam int CNT_W = `SBD_BEAT_CNT_W;
  localparam int READ_DELAY = 3;
  localparam int DRAIN = 3;

  // Bank bits of the reads
  logic [LANES*TABLES-1:0] read_bank;
  logic [LANES-1:0] lane_bank;
  logic [LANES-1:0] lane_mixed;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int table_num = 0; table_num < TABLES; table_num++) begin
        read_bank[lane*TABLES+table_num] = table_rd_addr[(lane*TABLES+table_num)*ADDR_W+ADDR_W-1];
      end
      lane_bank[lane] = read_bank[lane*TABLES];
      lane_mixed[lane] = (read_bank[lane*TABLES+:TABLES] != {TABLES{1'b0}})
          && (read_bank[lane*TABLES+:TABLES] != {TABLES{1'b1}});
    end
  end

  // Reference commit point
  logic ref_wait;
  logic [CNT_W-1:0] ref_beat;
  logic [1:0] ref_lane;
  logic [DRAIN-1:0] ref_drain;
  logic ref_active;
  logic [READ_DELAY:1] settled;

  logic [CNT_W-1:0] lead;
  logic req_late;
  logic ref_busy;
  logic ref_take;
  logic ref_swap;
  logic [1:0] ref_swap_lane;
  logic [LANES-1:0] ref_lane_bank;

  assign lead = commit_beat - beat_count;
  assign req_late = lead[CNT_W-1];
  assign ref_busy = ref_wait || (ref_drain != '0);
  assign ref_take = commit_req && !ref_busy;
  assign ref_swap = ref_take ? (req_late || (commit_beat == beat_count))
      : (ref_wait && (ref_beat == beat_count));
  assign ref_swap_lane = ref_take ? (req_late ? 2'd0 : commit_lane) : ref_lane;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      ref_lane_bank[lane] = ref_active ^ (ref_swap && (lane >= ref_swap_lane));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_wait   <= 1'b0;
      ref_beat   <= '0;
      ref_lane   <= '0;
      ref_drain  <= '0;
      ref_active <= 1'b0;
      settled    <= '0;
    end else begin
      settled   <= {settled[READ_DELAY-1:1], 1'b1};
      ref_drain <= {ref_drain[DRAIN-2:0], ref_swap};
      if (ref_swap) begin
        ref_active <= !ref_active;
      end
      if (ref_take && !ref_swap) begin
        ref_wait <= 1'b1;
        ref_beat <= commit_beat;
        ref_lane <= commit_lane;
      end else if (ref_swap) begin
        ref_wait <= 1'b0;
      end
    end
  end

  // The bank every lane must read three cycles after its beat was at s_data
  logic [LANES-1:0] expected_bank[1:READ_DELAY];

  always_ff @(posedge clk) begin
    expected_bank[1] <= ref_lane_bank;
    for (int stage = 2; stage <= READ_DELAY; stage++) begin
      expected_bank[stage] <= expected_bank[stage-1];
    end
  end

  // No sample mixes two banks
  a_one_bank_per_lane :
  assert property (@(posedge clk) disable iff (!rst_n) lane_mixed == '0)
  else $error("tables of one lane read from both banks: %b", read_bank);

  // Every lane reads the bank its commit point gives
  a_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled[READ_DELAY] |-> lane_bank == expected_bank[READ_DELAY])
  else $error("lane banks %b, expected %b", lane_bank, expected_bank[READ_DELAY]);

  // The swap and nothing else toggles the active bank, one cycle after the point
  a_active_bank :
  assert property (@(posedge clk) disable iff (!rst_n) active_bank == ref_active)
  else $error("active bank %b, expected %b", active_bank, ref_active);

  a_swap_toggles :
  assert property (@(posedge clk) disable iff (!rst_n) ref_swap |=> active_bank != $past(
      active_bank
  ));

  // Pending from the request through three cycles after the swap
  a_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit_pending == (commit_req || ref_busy))
  else $error("commit_pending %b, expected %b", commit_pending, commit_req || ref_busy);

  a_pending_drops :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_swap && !commit_req |-> ##(DRAIN + 1) !commit_pending);

  // A request seen in the last reset cycle is dropped, so that cycle takes nothing
  a_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_late == $past(rst_n && ref_take && req_late))
  else $error("commit_late %b", commit_late);

  // Table writes only reach the shadow bank, and never while a commit is pending
  a_write_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (table_wr_en != '0) |-> table_wr_addr[ADDR_W-1] != active_bank);

  a_write_one_table :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      table_wr_en
  ) && ((table_wr_en != '0) == tbl_wr_en));

  a_no_write_pending :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_wr_en |-> !commit_pending);

  a_no_request_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit_req |-> !ref_busy);

  // A read never meets a write to the same word
  logic [LANES*TABLES-1:0] read_write_clash;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int table_num = 0; table_num < TABLES; table_num++) begin
        read_write_clash[lane*TABLES+table_num] = table_wr_en[table_num]
            && (table_rd_addr[(lane*TABLES+table_num)*ADDR_W+:ADDR_W] == table_wr_addr);
      end
    end
  end

  a_no_read_write_clash :
  assert property (@(posedge clk) disable iff (!rst_n) read_write_clash == '0);

endmodule

bind sbd_actuator sbd_actuator_checker u_actuator_checker (
    .clk(clk),
    .rst_n(rst_n),
    .beat_count(beat_count),
    .commit_req(commit_req),
    .commit_beat(commit_beat),
    .commit_lane(commit_lane),
    .active_bank(active_bank),
    .commit_pending(commit_pending),
    .commit_late(commit_late),
    .tbl_wr_en(tbl_wr_en),
    .table_wr_en(table_wr_en),
    .table_wr_addr(table_wr_addr),
    .table_rd_addr({
      g_lane[2].u_lane.g_table[7].u_table.rd_addr,
      g_lane[2].u_lane.g_table[6].u_table.rd_addr,
      g_lane[2].u_lane.g_table[5].u_table.rd_addr,
      g_lane[2].u_lane.g_table[4].u_table.rd_addr,
      g_lane[2].u_lane.g_table[3].u_table.rd_addr,
      g_lane[2].u_lane.g_table[2].u_table.rd_addr,
      g_lane[2].u_lane.g_table[1].u_table.rd_addr,
      g_lane[2].u_lane.g_table[0].u_table.rd_addr,
      g_lane[1].u_lane.g_table[7].u_table.rd_addr,
      g_lane[1].u_lane.g_table[6].u_table.rd_addr,
      g_lane[1].u_lane.g_table[5].u_table.rd_addr,
      g_lane[1].u_lane.g_table[4].u_table.rd_addr,
      g_lane[1].u_lane.g_table[3].u_table.rd_addr,
      g_lane[1].u_lane.g_table[2].u_table.rd_addr,
      g_lane[1].u_lane.g_table[1].u_table.rd_addr,
      g_lane[1].u_lane.g_table[0].u_table.rd_addr,
      g_lane[0].u_lane.g_table[7].u_table.rd_addr,
      g_lane[0].u_lane.g_table[6].u_table.rd_addr,
      g_lane[0].u_lane.g_table[5].u_table.rd_addr,
      g_lane[0].u_lane.g_table[4].u_table.rd_addr,
      g_lane[0].u_lane.g_table[3].u_table.rd_addr,
      g_lane[0].u_lane.g_table[2].u_table.rd_addr,
      g_lane[0].u_lane.g_table[1].u_table.rd_addr,
      g_lane[0].u_lane.g_table[0].u_table.rd_addr
    })
);
