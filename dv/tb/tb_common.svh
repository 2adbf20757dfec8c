// Shared body of tb_top and tb_loop: the DUT, the command script and the port checks

  localparam int CHAINS = 4;
  localparam int LANES = 3;
  localparam int BEAT_W = 96;
  localparam int INIT_RESET = 3;
  localparam int MAX_INIT_RESET = 16;
  localparam int POLL_INTERVAL = 16;
  localparam int MAX_REPORT = 10;
  localparam realtime HALF_PERIOD = 1.526ns;
  localparam realtime DRIVE_SKEW = 0.2ns;

  // Command kinds of cmds.txt
  localparam byte KIND_WRITE = "W";
  localparam byte KIND_READ = "R";
  localparam byte KIND_WAIT = "P";
  localparam byte KIND_DUMP = "D";
  localparam byte KIND_RESET = "X";
  localparam byte KIND_RESET_WRITE = "H";

  typedef struct {
    byte         kind;
    int          cycle;
    logic [15:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic [3:0]  strb;
    logic        slverr;
    logic        any_answer;
    logic        not_equal;
    int          length;
    int          hold;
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

  // Case contents
  string              case_dir;
  string              case_name = "unnamed";
  int                 cycles;
  int                 watchdog_cycles;
  command_t           commands        [     $];

  // Script state
  int                 next_command;
  int                 offset;
  int                 poll_start = -1;
  int                 poll_next;
  int                 reset_begin;
  int                 reset_end;
  int                 dump_until;
  logic  [CHAINS-1:0] dump_chains;
  int                 reads_fd;
  int                 answers_fd;
  int                 dump_fd;

  // CFR bound check
  bit                 bound_on        [CHAINS];
  longint             bound_sq        [CHAINS];
  int unsigned        bound_count     [CHAINS];
  bit                 resid_seen      [CHAINS];
  bit                 drop2_seen      [CHAINS];
  logic        [31:0] resid_read      [CHAINS];
  logic        [31:0] drop2_read      [CHAINS];

  // Results
  bit                 stop_on_error;
  int                 errors;
  string              first_error;

  function automatic void fail_now(string message);
    $display("FAIL %s %s", case_name, message);
    $fflush();
    $stop;
  endfunction

  function automatic void mismatch(int cycle, string message);
    errors++;
    if (errors == 1) first_error = $sformatf("cycle %0d: %s", cycle, message);
    if (errors <= MAX_REPORT) $display("  cycle %0d: %s", cycle, message);
    if (stop_on_error) fail_now(first_error);
  endfunction

  task automatic finish_case();
    if (errors == 0) begin
      $display("PASS %s", case_name);
      // $finish does not end the task under Verilator, so leave it here
      $finish;
      return;
    end
    if (errors > MAX_REPORT) first_error = $sformatf("%s (%0d mismatches)", first_error, errors);
    fail_now(first_error);
  endtask

  function automatic string base_name(string path);
    int last = path.len() - 1;
    while (last > 0 && path[last] == "/") last--;
    for (int i = last; i >= 0; i--) begin
      if (path[i] == "/") return path.substr(i + 1, last);
    end
    return path.substr(0, last);
  endfunction

  function automatic bit in_reset(int cycle);
    return cycle >= reset_begin && cycle < reset_end;
  endfunction

  function automatic bit after_reset(int cycle);
    return cycle == reset_end;
  endfunction

  // Chain register address decode, -1 when not a chain register at that offset
  function automatic int chain_of(logic [15:0] addr, int register_offset);
    for (int k = 0; k < CHAINS; k++) begin
      int register = int'(`SBD_CHAIN_BASE) + int'(`SBD_CHAIN_STRIDE) * k + register_offset;
      if (addr[15:2] == 14'(register >> 2)) return k;
    end
    return -1;
  endfunction

  // Case loading
  task automatic open_case();
    int fd;

    if (!$value$plusargs("case=%s", case_dir)) fail_now("no +case=DIR given");
    case_name = base_name(case_dir);

    fd = $fopen({case_dir, "/meta.txt"}, "r");
    if (fd == 0) fail_now("cannot open meta.txt");
    if ($fscanf(fd, "cycles %d\n", cycles) != 1 || cycles <= 0)
      fail_now("meta.txt has no cycle count");
    watchdog_cycles = cycles;
    void'($fscanf(fd, "watchdog %d\n", watchdog_cycles));
    if (watchdog_cycles < cycles) fail_now("meta.txt has a watchdog below the cycle count");
    $fclose(fd);
  endtask

  // Optional sixth field of a W or R line: the access phase is held for that
  // many cycles before its last. Verilator's $sscanf gives -1 when it is absent.
  function automatic int held_cycles(string line);
    string       kind;
    int          cycle;
    int          hold;
    logic [31:0] field[4];

    if ($sscanf(line, "%s %d %h %h %h %h %d", kind, cycle, field[0], field[1], field[2], field[3],
                hold) == 7)
      return hold;
    return 0;
  endfunction

  // WAIT, WAITNZ and DUMP move or record the script, so tb_top refuses them
  task automatic load_commands(bit script_commands);
    int       fd;
    int       count;
    int       last_bus;
    int       chain;
    longint   threshold;
    longint   bound;
    string    line;
    string    kind;
    command_t command;

    fd = $fopen({case_dir, "/cmds.txt"}, "r");
    if (fd == 0) fail_now("cannot open cmds.txt");
    last_bus = -2;
    while ($fgets(line, fd) != 0) begin
      if ($sscanf(line, "%s", kind) != 1) continue;
      command = '{default: '0};
      if (kind == "W") begin
        count = $sscanf(line, "W %d %h %h %h %h", command.cycle, command.addr, command.data,
                        command.strb, command.slverr);
        command.hold = held_cycles(line);
        if (command.hold < 0) count = 0;
        command.kind = KIND_WRITE;
      end else if (kind == "R") begin
        count = $sscanf(line, "R %d %h %h %h %h", command.cycle, command.addr, command.data,
                        command.mask, command.slverr);
        command.hold = held_cycles(line);
        if (command.hold < 0) count = 0;
        command.kind = KIND_READ;
      end else if (kind == "WRST") begin
        count = $sscanf(line, "WRST %d %h %h %h %d", command.cycle, command.addr, command.data,
                        command.strb, command.length);
        if (command.length <= 0) count = 0;
        command.kind = KIND_RESET_WRITE;
      end else if (kind == "RST") begin
        count = $sscanf(line, "RST %d %d", command.cycle, command.length) + 3;
        if (command.length <= 0) count = 0;
        command.kind = KIND_RESET;
      end else if (kind == "BOUND") begin
        count = $sscanf(line, "BOUND %d %h", chain, threshold) + 3;
        if (count != 5 || chain < 0 || chain >= CHAINS) fail_now({"bad line in cmds.txt: ", line});
        bound_on[chain] = 1'b1;
        bound = threshold + (threshold >>> 4);
        bound_sq[chain] = bound * bound;
        continue;
      end else if (script_commands && (kind == "WAIT" || kind == "WAITNZ")) begin
        command.not_equal = kind == "WAITNZ";
        if (command.not_equal)
          count = $sscanf(line, "WAITNZ %d %h %h %d", command.cycle, command.addr, command.mask,
                          command.length) + 1;
        else
          count = $sscanf(line, "WAIT %d %h %h %h %d", command.cycle, command.addr, command.mask,
                          command.data, command.length);
        if (command.length <= 0) count = 0;
        command.kind = KIND_WAIT;
      end else if (script_commands && kind == "WANY") begin
        count = $sscanf(line, "WANY %d %h %h %h", command.cycle, command.addr, command.data,
                        command.strb) + 1;
        command.kind = KIND_WRITE;
        command.any_answer = 1'b1;
      end else if (script_commands && kind == "RANY") begin
        count = $sscanf(line, "RANY %d %h", command.cycle, command.addr) + 3;
        command.kind = KIND_READ;
        command.any_answer = 1'b1;
      end else if (script_commands && kind == "DUMP") begin
        count = $sscanf(line, "DUMP %d %d %h", command.cycle, command.length, command.mask) + 2;
        if (command.length <= 0) count = 0;
        command.kind = KIND_DUMP;
      end else begin
        count = 0;
      end
      if (count != 5) fail_now({"bad line in cmds.txt: ", line});

      if (command.kind inside {KIND_WRITE, KIND_READ, KIND_WAIT, KIND_RESET_WRITE}) begin
        if (command.cycle - command.hold < last_bus + 2 || command.cycle < 0)
          fail_now({"APB commands closer than 2 cycles: ", line});
        last_bus = command.cycle;
        if (command.kind == KIND_RESET_WRITE) last_bus += command.length - 1;
      end
      commands.push_back(command);
    end
    $fclose(fd);
  endtask

  // APB
  task automatic drive_idle_apb();
    s_apb_psel    = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite  = 1'($urandom);
    s_apb_paddr   = 16'($urandom);
    s_apb_pwdata  = $urandom;
    s_apb_pstrb   = 4'($urandom);
    s_apb_pprot   = 3'($urandom);
  endtask

  // Every transfer signal holds from setup to access, pprot and a read's pwdata too
  task automatic drive_apb(command_t command, logic access);
    if (!access) begin
      s_apb_pwdata = command.kind inside {KIND_WRITE, KIND_RESET_WRITE} ? command.data : $urandom;
      s_apb_pprot  = 3'($urandom);
    end
    s_apb_psel    = 1'b1;
    s_apb_penable = access;
    s_apb_pwrite  = command.kind inside {KIND_WRITE, KIND_RESET_WRITE};
    s_apb_paddr   = command.addr;
    s_apb_pstrb   = s_apb_pwrite ? command.strb : 4'b0000;
  endtask

  // Script commands run in file order. A WAIT polls every POLL_INTERVAL
  // cycles and moves the rest of the script on by the time it waited.
  task automatic start_events(int cycle);
    command_t command;

    while (next_command < commands.size() && commands[next_command].kind inside {KIND_DUMP,
                                                                                    KIND_RESET}
           && commands[next_command].cycle + offset <= cycle) begin
      command = commands[next_command];
      if (command.kind == KIND_RESET) begin
        reset_begin = cycle;
        reset_end   = cycle + command.length;
      end else begin
        dump_until  = cycle + command.length;
        dump_chains = command.mask[CHAINS-1:0];
        $fwrite(dump_fd, "window %0d %0d %h\n", cycle, command.length, dump_chains);
      end
      next_command++;
    end
  endtask

  // Access cycle of the command at the head of the script, -1 when none
  function automatic int next_access();
    if (next_command >= commands.size()) return -1;
    if (commands[next_command].kind inside {KIND_DUMP, KIND_RESET}) return -1;
    if (commands[next_command].kind == KIND_WAIT && poll_start >= 0) return poll_next;
    return commands[next_command].cycle + offset;
  endfunction

  // A transfer held through a reset may have its setup phase in the cycle
  // before the reset starts, while the reset still heads the script
  function automatic int setup_before_reset(int cycle);
    command_t held;

    if (next_command + 1 >= commands.size()) return -1;
    if (commands[next_command].kind != KIND_RESET) return -1;
    held = commands[next_command+1];
    if (held.hold == 0 || held.cycle + offset - held.hold - 1 != cycle) return -1;
    if (commands[next_command].cycle + offset != cycle + 1)
      fail_now($sformatf("held transfer to %h set up in cycle %0d, not before its reset", held.addr,
                         cycle));
    return next_command + 1;
  endfunction

  task automatic drive_script(int cycle);
    int access;
    int first;
    int held;

    start_events(cycle);
    rst_n  = !in_reset(cycle);
    access = next_access();
    first  = access >= 0 ? access - commands[next_command].hold : -1;
    held   = setup_before_reset(cycle);
    if (access >= 0 && commands[next_command].kind == KIND_RESET_WRITE && access <= cycle)
      drive_apb(commands[next_command], 1'b1);
    else if (access >= 0 && first <= cycle && cycle <= access)
      drive_apb(commands[next_command], 1'b1);
    else if (access >= 0 && first == cycle + 1) drive_apb(commands[next_command], 1'b0);
    else if (held >= 0) drive_apb(commands[held], 1'b0);
    else drive_idle_apb();
  endtask

  task automatic finish_wait(int cycle, command_t command);
    if (poll_start < 0) poll_start = cycle;
    if (s_apb_pslverr) fail_now($sformatf("cycle %0d: wait on %h answers pslverr", cycle,
                                          command.addr));
    if (((s_apb_prdata & command.mask) != (command.data & command.mask)) == command.not_equal)
    begin
      $fwrite(reads_fd, "%0d %0d %h %h 0 wait %0d\n", cycle, command.cycle, command.addr,
              s_apb_prdata, cycle - poll_start);
      $fflush(reads_fd);
      offset += cycle - poll_start;
      poll_start = -1;
      next_command++;
    end else if (cycle - poll_start >= command.length) begin
      fail_now($sformatf("cycle %0d: wait on %h timed out after %0d cycles, last read %h", cycle,
                         command.addr, command.length, s_apb_prdata));
    end else begin
      poll_next = cycle + POLL_INTERVAL;
    end
  endtask

  // A write in reset never sees pready, and the reads after the reset show that it
  // changed nothing. Its setup phase and every access cycle must lie inside the reset.
  task automatic finish_reset_write(int cycle, command_t command, int access);
    if (!in_reset(cycle) || (cycle == access && !in_reset(cycle - 1)))
      mismatch(cycle, $sformatf("write in reset to %h outside reset", command.addr));
    if (s_apb_pready !== 1'b0)
      mismatch(cycle, $sformatf("pready %b at write in reset to %h", s_apb_pready, command.addr));
    if (cycle == access + command.length - 1) next_command++;
  endtask

  task automatic finish_access(int cycle);
    command_t command;
    string    kind_text;
    int       chain;
    int       access;

    access = next_access();
    if (access >= 0 && commands[next_command].kind == KIND_RESET_WRITE && access <= cycle) begin
      finish_reset_write(cycle, commands[next_command], access);
      return;
    end
    if (access < 0) return;
    command = commands[next_command];
    if (cycle >= access - command.hold && cycle < access) begin
      if (s_apb_pready !== 1'b0)
        mismatch(cycle, $sformatf("pready %b in held access phase to %h", s_apb_pready,
                                  command.addr));
      if (command.kind == KIND_WRITE && !in_reset(cycle) && s_apb_prdata !== 32'h0)
        mismatch(cycle, $sformatf("prdata %h in the wait state of a write to %h", s_apb_prdata,
                                  command.addr));
      return;
    end
    if (access != cycle) return;
    if (in_reset(cycle)) begin
      next_command++;
      mismatch(cycle, "APB access phase inside reset");
      return;
    end
    if (!s_apb_pready) mismatch(cycle, $sformatf("pready low at access to %h", command.addr));
    if (command.kind == KIND_WAIT) begin
      finish_wait(cycle, command);
      return;
    end

    next_command++;
    kind_text = command.kind == KIND_WRITE ? "write" : "read";
    if (command.any_answer) begin
      if (answers_fd == 0) fail_now("WANY or RANY without answers.txt");
      $fwrite(answers_fd, "%0d %0d %h %0d\n", cycle, command.cycle, command.addr, s_apb_pslverr);
    end else if (s_apb_pslverr !== command.slverr)
      mismatch(cycle, $sformatf("%s %h pslverr exp %0d obs %0d", kind_text, command.addr,
                                command.slverr, s_apb_pslverr));
    if (command.kind == KIND_WRITE) begin
      if (s_apb_prdata !== 32'h0) mismatch(cycle, $sformatf("prdata %h on write", s_apb_prdata));
      return;
    end

    if (reads_fd != 0) begin
      $fwrite(reads_fd, "%0d %0d %h %h %0d\n", cycle, command.cycle, command.addr, s_apb_prdata,
              s_apb_pslverr);
    end
    if ((s_apb_prdata & command.mask) !== (command.data & command.mask))
      mismatch(cycle, $sformatf("read %h exp %h obs %h mask %h", command.addr, command.data,
                                s_apb_prdata, command.mask));
    chain = chain_of(command.addr, `SBD_REG_CFR_RESID);
    if (chain >= 0) begin
      resid_seen[chain] = 1'b1;
      resid_read[chain] = s_apb_prdata;
    end
    chain = chain_of(command.addr, `SBD_REG_CFR_DROP2);
    if (chain >= 0) begin
      drop2_seen[chain] = 1'b1;
      drop2_read[chain] = s_apb_prdata;
    end
  endtask

  // Port checks
  task automatic check_handshake(int cycle);
    logic ready;

    ready = !(in_reset(cycle) || after_reset(cycle));
    if (s_axis_tx_tready !== {CHAINS{ready}})
      mismatch(cycle, $sformatf("tx tready exp %h obs %h", {CHAINS{ready}}, s_axis_tx_tready));
    if (s_axis_obs_tready !== ready)
      mismatch(cycle, $sformatf("obs tready exp %0d obs %0d", ready, s_axis_obs_tready));
    if (after_reset(cycle) && m_obs_sel !== 2'd0)
      mismatch(cycle, $sformatf("m_obs_sel %0d after reset", m_obs_sel));
    if (in_reset(cycle) && s_apb_pready) mismatch(cycle, "pready high in reset");
  endtask

  task automatic check_reset_outputs(int cycle);
    if (s_axis_tx_tready !== '0 || s_axis_obs_tready !== 1'b0)
      mismatch(cycle, "tready high in reset");
    if (m_dac_valid !== '0 || m_dac_data !== '0) mismatch(cycle, "m_dac not cleared in reset");
    if (irq !== 1'b0) mismatch(cycle, "irq high in reset");
    if (m_obs_sel !== 2'd0) mismatch(cycle, $sformatf("m_obs_sel %0d in reset", m_obs_sel));
    if (s_apb_pready !== 1'b0) mismatch(cycle, "pready high in reset");
  endtask

  // Reset before cycle 0, with random transmit beats offered. A command in
  // cycle 0 has its setup phase in the last reset cycle.
  // Power-on reset of INIT_RESET cycles, or of +init_reset=N cycles
  task automatic initial_reset();
    int length = INIT_RESET;
    if ($value$plusargs("init_reset=%d", length) && (length < 1 || length > MAX_INIT_RESET))
      fail_now($sformatf("power-on reset of %0d cycles", length));
    reset_begin = -length;
    rst_n = 1'b0;
    for (int i = 0; i < length; i++) begin
      @(posedge clk);
      #DRIVE_SKEW;
      s_axis_tx_tvalid = CHAINS'($urandom);
      s_axis_tx_tdata  = {12{$urandom}};
      if (i == length - 1 && next_access() == 0) drive_apb(commands[next_command], 1'b0);
      else drive_idle_apb();
      @(negedge clk);
      check_reset_outputs(i - length);
    end
  endtask

  // The count restarts only in reset, so a BOUND case must not clear CFR_RESID on the way
  task automatic count_bound(int cycle);
    for (int k = 0; k < CHAINS; k++) begin
      if (in_reset(cycle)) bound_count[k] = 0;
      if (!bound_on[k] || !m_dac_valid[k]) continue;
      for (int lane = 0; lane < LANES; lane++) begin
        shortint i_part = m_dac_data[BEAT_W*k+32*lane+:16];
        shortint q_part = m_dac_data[BEAT_W*k+32*lane+16+:16];
        longint  power = longint'(i_part) * i_part + longint'(q_part) * q_part;
        if (power > bound_sq[k]) bound_count[k]++;
      end
    end
  endtask

  task automatic check_bounds(int cycle);
    for (int k = 0; k < CHAINS; k++) begin
      if (!bound_on[k]) continue;
      $display("  chain %0d: %0d output samples above the CFR bound", k, bound_count[k]);
      if (!resid_seen[k] || !drop2_seen[k]) begin
        mismatch(cycle, $sformatf("chain %0d has no CFR_RESID or CFR_DROP2 read", k));
        continue;
      end
      if (resid_read[k] != bound_count[k])
        mismatch(cycle, $sformatf("chain %0d CFR_RESID %0d but %0d samples above the bound", k,
                                  resid_read[k], bound_count[k]));
      if (drop2_read[k] < bound_count[k])
        mismatch(cycle, $sformatf("chain %0d CFR_DROP2 %0d below %0d samples above the bound", k,
                                  drop2_read[k], bound_count[k]));
    end
  endtask
