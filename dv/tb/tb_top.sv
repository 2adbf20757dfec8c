// Case-file testbench for sbd_dpd
`include "sbd_defs.vh"

module tb_top;

  localparam int WATCHDOG_MARGIN = 1000;

  `include "tb_common.svh"

  tb_obs_source obs_source (
      .clk   (clk),
      .rst_n (rst_n),
      .tx_on (m_dac_valid),
      .tdata (s_axis_obs_tdata),
      .tvalid(s_axis_obs_tvalid)
  );

  int stim_fd;
  int expect_fd;

  function automatic string beat_text(logic [BEAT_W-1:0] beat);
    string text = "";
    for (int lane = 0; lane < LANES; lane++) begin
      shortint i_part = beat[32*lane+:16];
      shortint q_part = beat[32*lane+16+:16];
      text = {text, $sformatf(" (%0d,%0d)", i_part, q_part)};
    end
    return text;
  endfunction

  task automatic load_case();
    open_case();
    load_commands(1'b0);
    stim_fd   = $fopen({case_dir, "/stim.hex"}, "r");
    expect_fd = $fopen({case_dir, "/expect.hex"}, "r");
    if (stim_fd == 0 || expect_fd == 0) fail_now("cannot open stim.hex or expect.hex");
  endtask

  task automatic drive_cycle(int cycle);
    logic [CHAINS-1:0] valid;
    logic [BEAT_W-1:0] beat  [CHAINS];

    drive_script(cycle);
    if ($fscanf(stim_fd, "%h %h %h %h %h\n", valid, beat[3], beat[2], beat[1], beat[0]) != 5)
      fail_now($sformatf("stim.hex ends before cycle %0d", cycle));
    s_axis_tx_tvalid = valid;
    for (int k = 0; k < CHAINS; k++) s_axis_tx_tdata[BEAT_W*k+:BEAT_W] = beat[k];
  endtask

  task automatic check_cycle(int cycle);
    logic  [CHAINS-1:0] valid;
    logic               irq_expect;
    logic  [BEAT_W-1:0] beat          [CHAINS];
    int                 count;
    string              expected_text;
    string              observed_text;

    count = $fscanf(expect_fd, "%h %h %h %h %h %h\n", valid, irq_expect, beat[3], beat[2], beat[1],
                    beat[0]);
    if (count != 6) fail_now($sformatf("expect.hex ends before cycle %0d", cycle));

    check_handshake(cycle);
    if (m_dac_valid !== valid)
      mismatch(cycle, $sformatf("m_dac_valid exp %h obs %h", valid, m_dac_valid));
    for (int k = 0; k < CHAINS; k++) begin
      if (m_dac_data[BEAT_W*k+:BEAT_W] !== beat[k]) begin
        expected_text = beat_text(beat[k]);
        observed_text = beat_text(m_dac_data[BEAT_W*k+:BEAT_W]);
        mismatch(cycle, $sformatf("chain %0d data exp%s obs%s", k, expected_text, observed_text));
      end
    end
    if (irq !== irq_expect) mismatch(cycle, $sformatf("irq exp %0d obs %0d", irq_expect, irq));
    // The model never starts the engine, so no chain is ever selected, in reset or out of it
    if (m_obs_sel !== 2'd0) mismatch(cycle, $sformatf("m_obs_sel %0d, engine idle", m_obs_sel));

    finish_access(cycle);
    count_bound(cycle);
  endtask

  // Run
  initial begin
    s_axis_tx_tvalid = '0;
    s_axis_tx_tdata = '0;
    rst_n = 1'b0;
    drive_idle_apb();
    load_case();
    initial_reset();

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      #DRIVE_SKEW;
      drive_cycle(cycle);
      @(negedge clk);
      check_cycle(cycle);
    end

    if (next_command != commands.size()) mismatch(cycles, "APB commands past the last cycle");
    check_bounds(cycles);
    finish_case();
  end

  // Watchdog
  initial begin
    wait (cycles > 0);
    repeat (MAX_INIT_RESET + cycles + WATCHDOG_MARGIN) @(posedge clk);
    fail_now("watchdog expired");
  end

endmodule
