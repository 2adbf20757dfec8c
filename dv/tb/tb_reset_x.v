`timescale 1ns / 10ps
`include "sbd_defs.vh"
`include "sbd_regs.vh"

// MEM_DATA read around a power-on reset from X, one reset and setup cycle per run
module tb_reset_x;

  localparam integer CH = `SBD_CHAINS;
  localparam integer CONTROL_W = 2 * CH + 4 + `SBD_CHAIN_SEL_W;
  localparam integer IDLE_CYCLES = 100;
  localparam integer MAX_REPORT = 5;
  localparam [`SBD_APB_ADDR_W-1:0] MEM_ADDR = 16'h00D0;
  localparam [`SBD_APB_ADDR_W-1:0] MEM_DATA = 16'h00D4;

`include "tb_dpd_harness.vh"

  wire [CONTROL_W-1:0] control = {
    s_axis_tx_tready,
    s_axis_obs_tready,
    m_dac_valid,
    m_obs_sel,
    s_apb_pready,
    s_apb_pslverr,
    irq
  };

  always #1.526 clk = !clk;

  integer             reset_cycles;
  integer             setup;
  integer             done;
  integer             last;
  integer             cycle;
  integer             mismatches;
  integer             unknown;
  reg                 refused;
  reg     [     31:0] expect_addr;
  reg     [8*160-1:0] scenario;
  reg     [8*160-1:0] first_mismatch;

  // APB drivers
  task apb_idle;
    begin
      s_apb_psel = 1'b0;
      s_apb_penable = 1'b0;
      s_apb_pwrite = 1'bx;
      s_apb_paddr = {`SBD_APB_ADDR_W{1'bx}};
      s_apb_pwdata = {`SBD_APB_DATA_W{1'bx}};
      s_apb_pstrb = {`SBD_APB_DATA_W / 8{1'bx}};
      s_apb_pprot = 3'bxxx;
    end
  endtask

  task apb_read(input [`SBD_APB_ADDR_W-1:0] address, input access);
    begin
      s_apb_psel = 1'b1;
      s_apb_penable = access;
      s_apb_pwrite = 1'b0;
      s_apb_paddr = address;
      s_apb_pwdata = {`SBD_APB_DATA_W{1'bx}};
      s_apb_pstrb = {`SBD_APB_DATA_W / 8{1'b0}};
      s_apb_pprot = 3'bxxx;
    end
  endtask

  task mismatch(input [8*160-1:0] text);
    begin
      if (mismatches == 0) first_mismatch = text;
      mismatches = mismatches + 1;
      if (mismatches <= MAX_REPORT) $display("  %0s", text);
    end
  endtask

  task check_answer(input [8*16-1:0] name, input expect_slverr, input [31:0] expect_data,
                    input check_data);
    reg [8*160-1:0] text;
    begin
      if (s_apb_pready !== 1'b1 || s_apb_pslverr !== expect_slverr ||
          (check_data && s_apb_prdata !== expect_data)) begin
        if (check_data)
          $sformat(text, "cycle %0d: %0s read, pready pslverr prdata exp 1 %b %h obs %b %b %h",
                   cycle, name, expect_slverr, expect_data, s_apb_pready, s_apb_pslverr,
                   s_apb_prdata);
        else
          $sformat(text, "cycle %0d: %0s read, pready pslverr exp 1 %b obs %b %b (prdata %h)",
                   cycle, name, expect_slverr, s_apb_pready, s_apb_pslverr, s_apb_prdata);
        mismatch(text);
      end
    end
  endtask

  // Inputs of cycle, with cycle 0 the first after reset
  task drive;
    begin
      rst_n = cycle >= 0;
      if (cycle == 0) begin
        s_axis_tx_tvalid  = {CH{1'b0}};
        s_axis_obs_tvalid = 1'b0;
      end

      if (cycle == setup) apb_read(MEM_DATA, 1'b0);
      else if (cycle > setup && cycle <= done) apb_read(MEM_DATA, 1'b1);
      else if (cycle == done + 1) apb_read(MEM_ADDR, 1'b0);
      else if (cycle == done + 2) apb_read(MEM_ADDR, 1'b1);
      else apb_idle;
    end
  endtask

  // Outputs of cycle, sampled at the falling edge
  task check;
    reg [8*160-1:0] text;
    begin
      if (cycle > setup && cycle < done && s_apb_pready !== 1'b0) begin
        $sformat(text, "cycle %0d: held MEM_DATA read exp pready 0 obs %b", cycle, s_apb_pready);
        mismatch(text);
      end

      if (cycle == done) check_answer("MEM_DATA", refused, 32'h0, refused);
      if (cycle == done + 2) check_answer("MEM_ADDR", 1'b0, expect_addr, 1'b1);

      if (cycle > done && ^control === 1'bx) begin
        unknown = unknown + 1;
        if (unknown <= MAX_REPORT) $display("  cycle %0d: control outputs %b", cycle, control);
      end
    end
  endtask

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    s_axis_tx_tdata = {CH * `SBD_BEAT_W{1'bx}};
    s_axis_tx_tvalid = {CH{1'bx}};
    s_axis_obs_tdata = {`SBD_BEAT_W{1'bx}};
    s_axis_obs_tvalid = 1'bx;
    apb_idle;
    mismatches = 0;
    unknown = 0;

    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 0;
    if (!$value$plusargs("setup=%d", setup)) setup = -reset_cycles - 1;
    if (reset_cycles < 1 || setup < -reset_cycles || setup > 8) begin
      $display("FAIL: give +reset_cycles=N (1 or more) and +setup=S (-N to 8)");
      $finish;
    end

    // A read set up in reset but not in its last cycle is held through the reset
    // and completes in the second cycle after it, after one wait state.
    refused = setup <= 0;
    expect_addr = refused ? 32'd0 : 32'd1;
    done = setup < -1 ? 1 : setup + 1;
    last = done + 2 + IDLE_CYCLES;
    if (setup < -1)
      $sformat(scenario, "reset %0d, MEM_DATA read set up in cycle %0d, held through the reset",
               reset_cycles, setup);
    else if (setup == -1)
      $sformat(scenario, "reset %0d, MEM_DATA read set up in the last reset cycle", reset_cycles);
    else
      $sformat(scenario, "reset %0d, MEM_DATA read set up in cycle %0d after reset",
               reset_cycles, setup);

    // Power-up: the first reset cycle has no rising edge before it
    for (cycle = -reset_cycles; cycle <= last; cycle = cycle + 1) begin
      if (cycle > -reset_cycles) begin
        @(posedge clk);
        #0.2;
      end
      drive;
      if (cycle > -reset_cycles) begin
        @(negedge clk);
        check;
      end
    end

    if (mismatches != 0)
      $display("FAIL %0s: %0d mismatches, first %0s", scenario, mismatches, first_mismatch);
    else if (unknown != 0)
      $display("FAIL %0s: control outputs unknown in %0d of %0d cycles after the read", scenario,
               unknown, last - done);
    else
      $display("PASS %0s: %0s, MEM_ADDR %0d, %0d control outputs known for %0d cycles",
               scenario, refused ? "refused" : "accepted", expect_addr, CONTROL_W, last - done);
    $finish;
  end

endmodule
