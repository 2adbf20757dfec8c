// Handshake, operation and accumulator rules of sbd_correlator
module sbd_correlator_checker #(
    parameter int LANES   = 16,
    parameter int SLOTS   = 22,
    parameter int ENTRY_W = 5
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     start,
    input logic                     busy,
    input logic                     done,
    input logic                     s_pair_valid,
    input logic                     s_pair_ready,
    input logic [             31:0] s_pair_z,
    input logic [             35:0] s_pair_y,
    input logic                     s_pair_last,
    input logic [        LANES-1:0] lane_write,
    input logic                     slot_first,
    input logic [        LANES-1:0] issue_acc,
    input logic [LANES*ENTRY_W-1:0] issue_entry
);

  // Accumulator entries issued since the start of the sample
  logic [LANES-1:0][SLOTS-1:0] used;
  logic [LANES-1:0] reuse;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      reuse[lane] = issue_acc[lane] && !slot_first && used[lane][issue_entry[lane*ENTRY_W+:ENTRY_W]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || (start && !busy)) begin
      used <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (slot_first) begin
          used[lane] <= '0;
        end
        if (issue_acc[lane]) begin
          used[lane][issue_entry[lane*ENTRY_W+:ENTRY_W]] <= 1'b1;
        end
      end
    end
  end

  // Pair stream: the source holds a pair until it is taken
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_pair_valid && !s_pair_ready |=> s_pair_valid && $stable(
      s_pair_z
  ) && $stable(
      s_pair_y
  ) && $stable(
      s_pair_last
  ))
  else $error("pair changed or dropped before it was taken");

  a_ready_in_operation :
  assert property (@(posedge clk) disable iff (!rst_n) s_pair_ready |-> busy)
  else $error("ready outside an operation");

  // Operation
  a_busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) start && !busy |=> busy)
  else $error("busy not raised after start");

  // The last reset cycle reads as idle, because the reset ends an operation without done
  a_busy_ends_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n && busy) && !busy |-> done)
  else $error("busy fell without done");

  a_done_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy)
  else $error("done while busy");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done)
  else $error("done longer than one cycle");

  // Accumulators
  a_write_in_operation :
  assert property (@(posedge clk) disable iff (!rst_n) lane_write != '0 |-> busy)
  else $error("accumulator write outside an operation");

  a_slot_once :
  assert property (@(posedge clk) disable iff (!rst_n) reuse == '0)
  else $error("accumulator entry issued twice in one sample, lanes %b", reuse);

endmodule

// Steadiness test of a VERIFY pass: a finished segment never waits for the
// test of the one before, and a verdict holds until the next operation
module sbd_corr_steady_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       start,
    input logic       segment_end,
    input logic [2:0] phase,
    input logic       unsteady
);

  localparam logic [2:0] T_IDLE = 3'd0;
  localparam logic [2:0] T_COMPARE = 3'd5;
  localparam int TEST_CYCLES = 161;

  a_segment_free :
  assert property (@(posedge clk) disable iff (!rst_n) segment_end |-> phase == T_IDLE)
  else $error("segment finished while the test of the one before ran");

  a_test_length :
  assert property (@(posedge clk) disable iff (!rst_n || start)
      phase == T_IDLE ##1 phase != T_IDLE |-> ##(TEST_CYCLES - 1) phase == T_COMPARE)
  else $error("steadiness test not %0d cycles long", TEST_CYCLES);

  a_verdict_held :
  assert property (@(posedge clk) disable iff (!rst_n) unsteady && !start |=> unsteady)
  else $error("unsteady verdict dropped within an operation");

endmodule

bind sbd_corr_steady sbd_corr_steady_checker u_steady_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (start),
    .segment_end(segment_end),
    .phase      (phase_reg),
    .unsteady   (unsteady_reg)
);
