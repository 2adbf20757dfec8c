// Closed-loop testbench: sbd_dpd with four PA models and the observation receiver
`include "sbd_defs.vh"

module tb_loop;
  timeunit 1ns; timeprecision 1ps;

  `include "tb_common.svh"

  // Analogue models
  real               pa_i      [CHAINS][LANES];
  real               pa_q      [CHAINS][LANES];
  logic [CHAINS-1:0] pa_valid;

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_pa
    tb_pa pa (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_data  (m_dac_data[BEAT_W*chain+:BEAT_W]),
        .in_valid (m_dac_valid[chain]),
        .out_i    (pa_i[chain]),
        .out_q    (pa_q[chain]),
        .out_valid(pa_valid[chain])
    );
  end

  tb_orx orx (
      .clk     (clk),
      .rst_n   (rst_n),
      .pa_i    (pa_i),
      .pa_q    (pa_q),
      .pa_valid(pa_valid),
      .sel     (m_obs_sel),
      .tdata   (s_axis_obs_tdata),
      .tvalid  (s_axis_obs_tvalid)
  );

  logic [BEAT_W-1:0] stim_data [CHAINS][$];
  logic              stim_valid[CHAINS][$];
  int                obs_fd;
  int                sel_fd;
  logic [       1:0] sel_logged;
  bit                sel_started;

  // Case loading
  task automatic load_stimulus(int chain);
    string             path;
    int                fd;
    logic              valid;
    logic [BEAT_W-1:0] beat;

    path = $sformatf("%s/stim%0d.hex", case_dir, chain);
    fd = $fopen(path, "r");
    if (fd == 0) fail_now({"cannot open ", path});
    while ($fscanf(fd, "%h %h\n", valid, beat) == 2) begin
      stim_valid[chain].push_back(valid);
      stim_data[chain].push_back(beat);
    end
    $fclose(fd);
    if (stim_data[chain].size() == 0) fail_now({"empty stimulus ", path});
  endtask

  task automatic load_case();
    open_case();
    for (int chain = 0; chain < CHAINS; chain++) load_stimulus(chain);
    load_commands(1'b1);
    reads_fd = $fopen({case_dir, "/reads.txt"}, "w");
    answers_fd = $fopen({case_dir, "/answers.txt"}, "w");
    dump_fd  = $fopen({case_dir, "/dump.txt"}, "w");
    obs_fd   = $fopen({case_dir, "/obs.txt"}, "w");
    sel_fd   = $fopen({case_dir, "/obs_sel.txt"}, "w");
    if (reads_fd == 0 || answers_fd == 0 || dump_fd == 0 || obs_fd == 0 || sel_fd == 0)
      fail_now("cannot open reads.txt, answers.txt, dump.txt, obs.txt or obs_sel.txt");
  endtask

  // Transmit streams, each stimulus file played in a loop from cycle 0
  task automatic drive_cycle(int cycle);
    drive_script(cycle);
    for (int chain = 0; chain < CHAINS; chain++) begin
      int index = cycle % stim_data[chain].size();
      s_axis_tx_tvalid[chain] = stim_valid[chain][index];
      s_axis_tx_tdata[BEAT_W*chain+:BEAT_W] = stim_data[chain][index];
    end
  endtask

  // DAC beat of this cycle, and the PA outputs, which lag it by one cycle
  task automatic dump_cycle(int cycle);
    if (cycle >= dump_until) return;
    $fwrite(dump_fd, "%0d", cycle);
    for (int chain = 0; chain < CHAINS; chain++) begin
      if (!dump_chains[chain]) continue;
      $fwrite(dump_fd, " %0d %h", m_dac_valid[chain], m_dac_data[BEAT_W*chain+:BEAT_W]);
      for (int lane = 0; lane < LANES; lane++)
        $fwrite(dump_fd, " %h %h", $realtobits(pa_i[chain][lane]), $realtobits(pa_q[chain][lane]));
    end
    $fwrite(dump_fd, "\n");
  endtask

  // Every change of m_obs_sel, and the observation beats inside the dump windows
  task automatic log_obs(int cycle);
    if (!sel_started || m_obs_sel !== sel_logged) begin
      $fwrite(sel_fd, "%0d %0d\n", cycle, m_obs_sel);
      sel_logged  = m_obs_sel;
      sel_started = 1'b1;
    end
    if (cycle < dump_until) $fwrite(obs_fd, "%0d %0d %h\n", cycle, s_axis_obs_tvalid, s_axis_obs_tdata);
  endtask

  // Run, stopping at the first mismatch because a loop case runs for long
  initial begin
    s_axis_tx_tvalid = '0;
    s_axis_tx_tdata = '0;
    rst_n = 1'b0;
    drive_idle_apb();
    stop_on_error = 1'b1;
    load_case();
    initial_reset();

    for (int cycle = 0; next_command < commands.size() || cycle < cycles + offset; cycle++) begin
      @(posedge clk);
      #DRIVE_SKEW;
      drive_cycle(cycle);
      @(negedge clk);
      check_handshake(cycle);
      if (in_reset(cycle)) check_reset_outputs(cycle);
      finish_access(cycle);
      count_bound(cycle);
      dump_cycle(cycle);
      log_obs(cycle);
      if (cycle >= watchdog_cycles) fail_now($sformatf("cycle %0d: watchdog expired", cycle));
    end

    check_bounds(cycles + offset);
    $fclose(reads_fd);
    $fclose(answers_fd);
    $fclose(dump_fd);
    $fclose(obs_fd);
    $fclose(sel_fd);
    finish_case();
  end

endmodule
