// Closed-loop testbench: sbd_dpd with four PA models and the observation receiver
module tb_loop;
  timeunit 1ns; timeprecision 1ps;

  localparam int CHAINS = 4;
  localparam int LANES = 3;
  localparam int BEAT_W = 96;
  localparam int INIT_RESET = 3;
  localparam int POLL_INTERVAL = 16;
  localparam realtime HALF_PERIOD = 1.526ns;
  localparam realtime DRIVE_SKEW = 0.2ns;

  // Script command kinds
  localparam byte KIND_WRITE = "W";
  localparam byte KIND_READ = "R";
  localparam byte KIND_WAIT = "P";
  localparam byte KIND_DUMP = "D";

  typedef struct {
    byte         kind;
    int          cycle;
    logic [15:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic        slverr;
    logic        not_equal;
    int          length;
  } command_t;

  // DUT ports
  logic                     clk;
  logic                     rst_n;
  logic [CHAINS*BEAT_W-1:0] s_axis_tx_tdata;
  logic [       CHAINS-1:0] s_axis_tx_tvalid;
  logic [       CHAINS-1:0] s_axis_tx_tready;
  logic [CHAINS*BEAT_W-1:0] m_dac_data;
  logic [       CHAINS-1:0] m_dac_valid;
  logic [       BEAT_W-1:0] s_axis_obs_tdata;
  logic                     s_axis_obs_tvalid;
  logic                     s_axis_obs_tready;
  logic [              1:0] m_obs_sel;
  logic                     s_apb_psel;
  logic                     s_apb_penable;
  logic                     s_apb_pwrite;
  logic [             15:0] s_apb_paddr;
  logic [             31:0] s_apb_pwdata;
  logic [              3:0] s_apb_pstrb;
  logic [              2:0] s_apb_pprot;
  logic [             31:0] s_apb_prdata;
  logic                     s_apb_pready;
  logic                     s_apb_pslverr;
  logic                     irq;

  // Analogue models
  real                      pa_i              [CHAINS][LANES];
  real                      pa_q              [CHAINS][LANES];
  logic [       CHAINS-1:0] pa_valid;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  sbd_dpd dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tx_tdata  (s_axis_tx_tdata),
      .s_axis_tx_tvalid (s_axis_tx_tvalid),
      .s_axis_tx_tready (s_axis_tx_tready),
      .m_dac_data       (m_dac_data),
      .m_dac_valid      (m_dac_valid),
      .s_axis_obs_tdata (s_axis_obs_tdata),
      .s_axis_obs_tvalid(s_axis_obs_tvalid),
      .s_axis_obs_tready(s_axis_obs_tready),
      .m_obs_sel        (m_obs_sel),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .irq              (irq)
  );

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

  // Case contents
  string             case_dir;
  string             case_name;
  int                script_cycles;
  int                watchdog_cycles;
  logic [BEAT_W-1:0] stim_data          [CHAINS][$];
  logic              stim_valid         [CHAINS][$];
  command_t          commands           [$];

  // Script state
  int                next_command;
  int                offset;
  int                poll_start;
  int                poll_next;
  int                dump_until;
  logic [CHAINS-1:0] dump_chains;
  int                reads_fd;
  int                dump_fd;

  function automatic void fail_now(int cycle, string message);
    $display("FAIL %s cycle %0d: %s", case_name, cycle, message);
    $fflush();
    $stop;
  endfunction

  function automatic string base_name(string path);
    int last = path.len() - 1;
    while (last > 0 && path[last] == "/") last--;
    for (int i = last; i >= 0; i--) begin
      if (path[i] == "/") return path.substr(i + 1, last);
    end
    return path.substr(0, last);
  endfunction

  // Case loading
  task automatic load_stimulus(int chain);
    string             path;
    int                fd;
    logic              valid;
    logic [BEAT_W-1:0] beat;

    path = $sformatf("%s/stim%0d.hex", case_dir, chain);
    fd = $fopen(path, "r");
    if (fd == 0) fail_now(0, {"cannot open ", path});
    while ($fscanf(fd, "%h %h\n", valid, beat) == 2) begin
      stim_valid[chain].push_back(valid);
      stim_data[chain].push_back(beat);
    end
    $fclose(fd);
    if (stim_data[chain].size() == 0) fail_now(0, {"empty stimulus ", path});
  endtask

  task automatic load_case();
    int       fd;
    int       count;
    int       last_bus;
    string    line;
    string    kind;
    command_t command;

    if (!$value$plusargs("case=%s", case_dir)) begin
      case_name = "unnamed";
      fail_now(0, "no +case=DIR given");
    end
    case_name = base_name(case_dir);

    fd = $fopen({case_dir, "/meta.txt"}, "r");
    if (fd == 0) fail_now(0, "cannot open meta.txt");
    if ($fscanf(fd, "cycles %d\n", script_cycles) != 1 || script_cycles <= 0)
      fail_now(0, "meta.txt has no cycle count");
    if ($fscanf(fd, "watchdog %d\n", watchdog_cycles) != 1 || watchdog_cycles < script_cycles)
      fail_now(0, "meta.txt has no watchdog at or above the cycle count");
    $fclose(fd);

    for (int chain = 0; chain < CHAINS; chain++) load_stimulus(chain);

    // W and R lines as in the case files of tb_top, plus WAIT, WAITNZ and DUMP
    fd = $fopen({case_dir, "/cmds.txt"}, "r");
    if (fd == 0) fail_now(0, "cannot open cmds.txt");
    last_bus = -2;
    while ($fgets(line, fd) != 0) begin
      if ($sscanf(line, "%s", kind) != 1) continue;
      command = '{default: '0};
      if (kind == "W") begin
        count = $sscanf(line, "W %d %h %h %h %h", command.cycle, command.addr, command.data,
                        command.mask, command.slverr);
        if (count != 5 || command.mask[3:0] != 4'hF) fail_now(0, {"bad line in cmds.txt: ", line});
        command.kind = KIND_WRITE;
      end else if (kind == "R") begin
        count = $sscanf(line, "R %d %h %h %h %h", command.cycle, command.addr, command.data,
                        command.mask, command.slverr);
        if (count != 5) fail_now(0, {"bad line in cmds.txt: ", line});
        command.kind = KIND_READ;
      end else if (kind == "WAIT" || kind == "WAITNZ") begin
        command.not_equal = kind == "WAITNZ";
        if (command.not_equal)
          count = $sscanf(line, "WAITNZ %d %h %h %d", command.cycle, command.addr, command.mask,
                          command.length) + 1;
        else
          count = $sscanf(line, "WAIT %d %h %h %h %d", command.cycle, command.addr, command.mask,
                          command.data, command.length);
        if (count != 5 || command.length <= 0) fail_now(0, {"bad line in cmds.txt: ", line});
        command.kind = KIND_WAIT;
      end else if (kind == "DUMP") begin
        count = $sscanf(line, "DUMP %d %d %h", command.cycle, command.length, command.mask);
        if (count != 3 || command.length <= 0) fail_now(0, {"bad line in cmds.txt: ", line});
        command.kind = KIND_DUMP;
      end else begin
        fail_now(0, {"bad line in cmds.txt: ", line});
      end

      if (command.kind != KIND_DUMP) begin
        if (command.cycle < last_bus + 2 || command.cycle < 1)
          fail_now(0, {"APB commands closer than 2 cycles: ", line});
        last_bus = command.cycle;
      end
      commands.push_back(command);
    end
    $fclose(fd);

    reads_fd = $fopen({case_dir, "/reads.txt"}, "w");
    dump_fd  = $fopen({case_dir, "/dump.txt"}, "w");
    if (reads_fd == 0 || dump_fd == 0) fail_now(0, "cannot open reads.txt or dump.txt");
  endtask

  // Transmit streams, each stimulus file played in a loop from cycle 0
  task automatic drive_stimulus(int cycle);
    for (int chain = 0; chain < CHAINS; chain++) begin
      int index = cycle % stim_data[chain].size();
      s_axis_tx_tvalid[chain] = stim_valid[chain][index];
      s_axis_tx_tdata[BEAT_W*chain+:BEAT_W] = stim_data[chain][index];
    end
  endtask

  // APB
  task automatic drive_idle_apb();
    s_apb_psel    = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite  = 1'b0;
    s_apb_paddr   = '0;
    s_apb_pwdata  = '0;
    s_apb_pstrb   = '0;
    s_apb_pprot   = '0;
  endtask

  task automatic drive_apb(command_t command, logic access);
    s_apb_psel    = 1'b1;
    s_apb_penable = access;
    s_apb_pwrite  = command.kind == KIND_WRITE;
    s_apb_paddr   = command.addr;
    s_apb_pwdata  = command.kind == KIND_WRITE ? command.data : '0;
    s_apb_pstrb   = command.kind == KIND_WRITE ? 4'hF : 4'h0;
    s_apb_pprot   = '0;
  endtask

  // Non-bus commands take effect when their cycle is reached
  task automatic start_dumps(int cycle);
    while (next_command < commands.size() && commands[next_command].kind == KIND_DUMP
           && commands[next_command].cycle + offset <= cycle) begin
      dump_until  = cycle + commands[next_command].length;
      dump_chains = commands[next_command].mask[CHAINS-1:0];
      $fwrite(dump_fd, "window %0d %0d %h\n", cycle, commands[next_command].length, dump_chains);
      next_command++;
    end
  endtask

  // Access cycle of the command at the head of the script, -1 when none
  function automatic int next_access();
    if (next_command >= commands.size() || commands[next_command].kind == KIND_DUMP) return -1;
    if (commands[next_command].kind == KIND_WAIT && poll_start >= 0) return poll_next;
    return commands[next_command].cycle + offset;
  endfunction

  task automatic drive_cycle(int cycle);
    int access;

    start_dumps(cycle);
    drive_stimulus(cycle);
    access = next_access();
    if (access == cycle) drive_apb(commands[next_command], 1'b1);
    else if (access == cycle + 1) drive_apb(commands[next_command], 1'b0);
    else drive_idle_apb();
  endtask

  task automatic finish_access(int cycle);
    command_t command;
    string    text;

    if (next_access() != cycle) return;
    command = commands[next_command];
    if (!s_apb_pready) fail_now(cycle, $sformatf("pready low at access to %h", command.addr));

    // Poll until the condition holds, the rest of the script moves by the time waited
    if (command.kind == KIND_WAIT) begin
      if (poll_start < 0) poll_start = cycle;
      if (s_apb_pslverr) fail_now(cycle, $sformatf("wait on %h answers pslverr", command.addr));
      if (((s_apb_prdata & command.mask) != (command.data & command.mask)) == command.not_equal)
      begin
        $fwrite(reads_fd, "%0d %0d %h %h 0 wait %0d\n", cycle, command.cycle, command.addr,
                s_apb_prdata, cycle - poll_start);
        $fflush(reads_fd);
        offset += cycle - poll_start;
        poll_start = -1;
        next_command++;
      end else if (cycle - poll_start >= command.length) begin
        fail_now(cycle, $sformatf("wait on %h timed out after %0d cycles, last read %h",
                                  command.addr, command.length, s_apb_prdata));
      end else begin
        poll_next = cycle + POLL_INTERVAL;
      end
      return;
    end

    next_command++;
    text = command.kind == KIND_WRITE ? "write" : "read";
    if (s_apb_pslverr !== command.slverr)
      fail_now(cycle, $sformatf("%s %h pslverr exp %0d obs %0d", text, command.addr,
                                command.slverr, s_apb_pslverr));
    if (command.kind == KIND_READ) begin
      $fwrite(reads_fd, "%0d %0d %h %h %0d\n", cycle, command.cycle, command.addr, s_apb_prdata,
              s_apb_pslverr);
      if ((s_apb_prdata & command.mask) !== (command.data & command.mask))
        fail_now(cycle, $sformatf("read %h exp %h obs %h mask %h", command.addr, command.data,
                                  s_apb_prdata, command.mask));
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

  // Run
  initial begin
    rst_n = 1'b0;
    s_axis_tx_tvalid = '0;
    s_axis_tx_tdata = '0;
    drive_idle_apb();
    poll_start = -1;
    load_case();

    repeat (INIT_RESET) @(posedge clk);

    for (int cycle = 0; next_command < commands.size() || cycle < script_cycles + offset; cycle++)
    begin
      @(posedge clk);
      #DRIVE_SKEW;
      rst_n = 1'b1;
      drive_cycle(cycle);
      @(negedge clk);
      finish_access(cycle);
      dump_cycle(cycle);
      if (cycle >= watchdog_cycles) fail_now(cycle, "watchdog expired");
    end

    $fclose(reads_fd);
    $fclose(dump_fd);
    $display("PASS %s", case_name);
    $finish;
  end

endmodule
