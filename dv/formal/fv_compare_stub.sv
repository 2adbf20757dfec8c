// Stand-in for sbd_verify_compare whose answer comes from the harness
`include "sbd_defs.vh"

module sbd_verify_compare (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         start,
    input  logic [`SBD_VERIFY_SUM_W-1:0] e_old,
    input  logic [`SBD_VERIFY_SUM_W-1:0] x_old,
    input  logic [`SBD_VERIFY_SUM_W-1:0] e_new,
    input  logic [`SBD_VERIFY_SUM_W-1:0] x_new,
    input  logic [                 15:0] margin,
    output logic                         busy,
    output logic                         done,
    output logic                         rollback
);

  assign busy = 1'b0;
  assign done = compare_env.done;
  assign rollback = compare_env.rollback;

endmodule

module fv_compare_env (
    input logic done,
    input logic rollback
);
endmodule
