`timescale 1ns / 10ps
`include "sbd_defs.vh"
`include "sbd_regs.vh"

// Reset from X on the top-level netlist, registers included
module tb_gates_top;

  localparam integer RESET_CYCLES = 4;
  localparam integer IDLE_CYCLES = 64;
  localparam integer CH = `SBD_CHAINS;
  localparam integer RESET_W = 2 * CH + 4 + `SBD_CHAIN_SEL_W;
  localparam integer IDLE_W = CH + 4;

`include "tb_dpd_harness.vh"

  // The chains and the engine are empty shells here, so their outputs float.
  // Only outputs that must not depend on them are checked after reset.
  wire [RESET_W-1:0] reset_control = {
    s_axis_tx_tready,
    s_axis_obs_tready,
    m_dac_valid,
    m_obs_sel,
    s_apb_pready,
    s_apb_pslverr,
    irq
  };
  wire [IDLE_W-1:0] idle_control = {
    s_axis_tx_tready, s_axis_obs_tready, s_apb_pready, s_apb_pslverr, irq
  };

  always #1.526 clk = !clk;

  integer cycle;
  integer failures;

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    s_axis_tx_tdata = {CH * `SBD_BEAT_W{1'bx}};
    s_axis_tx_tvalid = {CH{1'bx}};
    s_axis_obs_tdata = {`SBD_BEAT_W{1'bx}};
    s_axis_obs_tvalid = 1'bx;
    // APB keeps PSEL low in reset, and the setup phase of a transfer may sit
    // in the last reset cycle, so only the select and enable are known here
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'bx;
    s_apb_paddr = {`SBD_APB_ADDR_W{1'bx}};
    s_apb_pwdata = {`SBD_APB_DATA_W{1'bx}};
    s_apb_pstrb = {`SBD_APB_DATA_W / 8{1'bx}};
    s_apb_pprot = 3'bxxx;
    failures = 0;

    // Reset: every output quiet once the first edge has passed
    @(posedge clk);
    for (cycle = 1; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (reset_control !== {RESET_W{1'b0}}) begin
        failures = failures + 1;
        $display("reset cycle %0d: control outputs %b", cycle, reset_control);
      end
    end

    // Idle after reset
    @(posedge clk);
    #0.5 rst_n = 1'b1;
    s_axis_tx_tvalid = {CH{1'b0}};
    s_axis_obs_tvalid = 1'b0;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;

    for (cycle = 0; cycle < IDLE_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (^idle_control === 1'bx) begin
        failures = failures + 1;
        if (failures <= 5) begin
          $display("cycle %0d after reset: control outputs %b", cycle, idle_control);
        end
      end
    end

    if (failures != 0) begin
      $display("FAIL: control outputs unknown or active in %0d cycles", failures);
    end else begin
      $display("PASS: %0d control outputs quiet in reset, %0d known for %0d cycles after it",
               RESET_W, IDLE_W, IDLE_CYCLES);
    end
    $finish;
  end

endmodule
