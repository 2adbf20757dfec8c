// Handshake, correlator request and RAM write rules of sbd_solver
module sbd_solver_checker (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic busy,
    input logic done,
    input logic pivot_fail,
    input logic corr_start,
    input logic [1:0] corr_op,
    input logic corr_done,
    input logic acc_rd_en,
    input logic ram_wr_en
);

  // Correlator request in flight
  logic corr_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corr_pending <= 1'b0;
    end else if (corr_start) begin
      corr_pending <= 1'b1;
    end else if (corr_done) begin
      corr_pending <= 1'b0;
    end
  end

  // Run and handshake. The last reset cycle reads as idle, because the reset
  // ends a run without done.
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy)
  else $error("start while busy");

  a_busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) start && !busy |=> busy)
  else $error("busy not raised after start");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done)
  else $error("done longer than one cycle");

  a_done_ends_run :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy && $past(rst_n && busy))
  else $error("done outside the end of a run");

  a_busy_ends_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n && busy) && !busy |-> done)
  else $error("busy fell without done");

  a_fail_with_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      pivot_fail && !$past(rst_n && pivot_fail) |-> done)
  else $error("pivot_fail raised without done");

  // Correlator requests one at a time, only while solving
  a_corr_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) corr_start |-> !corr_pending)
  else $error("correlator request while one is outstanding");

  a_corr_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) corr_start |-> busy)
  else $error("correlator request outside a run");

  a_corr_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) corr_done |-> corr_pending)
  else $error("correlator done without a request");

  a_corr_op_product :
  assert property (@(posedge clk) disable iff (!rst_n) corr_start |-> corr_op inside {2'd2, 2'd3})
  else $error("correlator request is not RESIDUAL or PRODUCT");

  // The correlator ignores readback while an operation runs
  a_read_between_ops :
  assert property (@(posedge clk) disable iff (!rst_n) acc_rd_en |-> !corr_pending && !corr_start)
  else $error("accumulator read while a correlator operation runs");

  a_done_after_corr :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !corr_pending)
  else $error("done while a correlator request is outstanding");

  // Reads and writes only inside a run
  a_read_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) acc_rd_en |-> busy)
  else $error("accumulator read outside a run");

  a_write_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) ram_wr_en |-> busy)
  else $error("matrix RAM write outside a run");

endmodule
