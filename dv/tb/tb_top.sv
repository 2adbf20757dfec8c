// Case-file testbench for sbd_dpd
`include "sbd_defs.vh"

module tb_top;

  localparam int CHAINS = 4;
  localparam int LANES = 3;
  localparam int BEAT_W = 96;
  localparam int INIT_RESET = 3;
  localparam int WATCHDOG_MARGIN = 1000;
  localparam int MAX_REPORT = 10;
  localparam realtime HALF_PERIOD = 1.526ns;
  localparam realtime DRIVE_SKEW = 0.2ns;

  // APB command kinds as read from cmds.txt
  localparam logic [7:0] KIND_WRITE = "W";
  localparam logic [7:0] KIND_READ = "R";

  typedef struct packed {
    logic [7:0]  kind;
    int          cycle;
    logic [15:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic [3:0]  strb;
    logic        slverr;
  } apb_cmd_t;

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

  tb_obs_source obs_source (
      .clk   (clk),
      .rst_n (rst_n),
      .tx_on (m_dac_valid),
      .tdata (s_axis_obs_tdata),
      .tvalid(s_axis_obs_tvalid)
  );

  // Case contents
  string              case_dir;
  string              case_name;
  int                 cycles;
  int                 stim_fd;
  int                 expect_fd;
  apb_cmd_t           apb_cmds    [     $];
  int                 next_cmd;
  bit                 in_reset    [    ];
  bit                 after_reset [    ];

  // CFR bound check
  bit                 bound_on    [CHAINS];
  longint             bound_sq    [CHAINS];
  int unsigned        bound_count [CHAINS];
  bit                 resid_seen  [CHAINS];
  bit                 drop2_seen  [CHAINS];
  logic        [31:0] resid_read  [CHAINS];
  logic        [31:0] drop2_read  [CHAINS];

  // Results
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
  endfunction

  function automatic string beat_text(logic [BEAT_W-1:0] beat);
    string text = "";
    for (int lane = 0; lane < LANES; lane++) begin
      shortint i_part = beat[32*lane+:16];
      shortint q_part = beat[32*lane+16+:16];
      text = {text, $sformatf(" (%0d,%0d)", i_part, q_part)};
    end
    return text;
  endfunction

  function automatic string base_name(string path);
    int last = path.len() - 1;
    while (last > 0 && path[last] == "/") last--;
    for (int i = last; i >= 0; i--) begin
      if (path[i] == "/") return path.substr(i + 1, last);
    end
    return path.substr(0, last);
  endfunction

  // Chain register address decode, -1 when not a chain register at that offset
  function automatic int chain_of(logic [15:0] addr, int offset);
    for (int k = 0; k < CHAINS; k++) begin
      int register = int'(`SBD_CHAIN_BASE) + int'(`SBD_CHAIN_STRIDE) * k + offset;
      if (addr[15:2] == 14'(register >> 2)) return k;
    end
    return -1;
  endfunction

  // Case loading
  task automatic load_case();
    int    fd;
    int    count;
    string line;
    string kind;

    if (!$value$plusargs("case=%s", case_dir)) begin
      case_name = "unnamed";
      fail_now("no +case=DIR given");
    end
    case_name = base_name(case_dir);

    fd = $fopen({case_dir, "/meta.txt"}, "r");
    if (fd == 0) fail_now("cannot open meta.txt");
    if ($fscanf(fd, "cycles %d", cycles) != 1 || cycles <= 0)
      fail_now("meta.txt has no cycle count");
    $fclose(fd);

    in_reset = new[cycles];
    after_reset = new[cycles];
    if (cycles > 0) after_reset[0] = 1'b1;

    fd = $fopen({case_dir, "/cmds.txt"}, "r");
    if (fd == 0) fail_now("cannot open cmds.txt");
    forever begin
      apb_cmd_t        command;
      int              cycle;
      int              length;
      int              chain;
      longint          threshold;
      longint          bound;
      logic     [15:0] addr;
      logic     [31:0] data;
      logic     [31:0] mask;
      logic     [ 3:0] strb;
      logic            slverr;

      if ($fgets(line, fd) == 0) break;
      if ($sscanf(line, "%s", kind) != 1) continue;
      if (kind == "W") begin
        count = $sscanf(line, "W %d %h %h %h %h", cycle, addr, data, strb, slverr);
        if (count != 5) fail_now({"bad line in cmds.txt: ", line});
        command = '{KIND_WRITE, cycle, addr, data, '0, strb, slverr};
        apb_cmds.push_back(command);
      end else if (kind == "R") begin
        count = $sscanf(line, "R %d %h %h %h %h", cycle, addr, data, mask, slverr);
        if (count != 5) fail_now({"bad line in cmds.txt: ", line});
        command = '{KIND_READ, cycle, addr, data, mask, '0, slverr};
        apb_cmds.push_back(command);
      end else if (kind == "RST") begin
        if ($sscanf(line, "RST %d %d", cycle, length) != 2)
          fail_now({"bad line in cmds.txt: ", line});
        for (int c = cycle; c < cycle + length && c < cycles; c++) in_reset[c] = 1'b1;
        if (cycle + length < cycles) after_reset[cycle+length] = 1'b1;
      end else if (kind == "BOUND") begin
        if ($sscanf(line, "BOUND %d %h", chain, threshold) != 2 || chain < 0 || chain >= CHAINS)
          fail_now({"bad line in cmds.txt: ", line});
        bound_on[chain] = 1'b1;
        bound = threshold + (threshold >>> 4);
        bound_sq[chain] = bound * bound;
      end else begin
        fail_now({"bad line in cmds.txt: ", line});
      end
    end
    $fclose(fd);

    for (int i = 1; i < apb_cmds.size(); i++) begin
      if (apb_cmds[i].cycle < apb_cmds[i-1].cycle + 2)
        fail_now("APB commands closer than 2 cycles");
    end
    if (apb_cmds.size() > 0 && apb_cmds[0].cycle < 1) fail_now("APB command before cycle 1");

    stim_fd   = $fopen({case_dir, "/stim.hex"}, "r");
    expect_fd = $fopen({case_dir, "/expect.hex"}, "r");
    if (stim_fd == 0 || expect_fd == 0) fail_now("cannot open stim.hex or expect.hex");
  endtask

  // Stimulus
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
  task automatic drive_apb(apb_cmd_t command, logic access);
    if (!access) begin
      s_apb_pwdata = command.kind == KIND_WRITE ? command.data : $urandom;
      s_apb_pprot  = 3'($urandom);
    end
    s_apb_psel    = 1'b1;
    s_apb_penable = access;
    s_apb_pwrite  = command.kind == KIND_WRITE;
    s_apb_paddr   = command.addr;
    s_apb_pstrb   = command.kind == KIND_WRITE ? command.strb : 4'b0000;
  endtask

  task automatic drive_cycle(int cycle);
    logic [CHAINS-1:0] valid;
    logic [BEAT_W-1:0] beat  [CHAINS];

    rst_n = !in_reset[cycle];

    if ($fscanf(stim_fd, "%h %h %h %h %h\n", valid, beat[3], beat[2], beat[1], beat[0]) != 5)
      fail_now($sformatf("stim.hex ends before cycle %0d", cycle));
    s_axis_tx_tvalid = valid;
    for (int k = 0; k < CHAINS; k++) s_axis_tx_tdata[BEAT_W*k+:BEAT_W] = beat[k];

    if (next_cmd < apb_cmds.size() && apb_cmds[next_cmd].cycle == cycle)
      drive_apb(apb_cmds[next_cmd], 1'b1);
    else if (next_cmd < apb_cmds.size() && apb_cmds[next_cmd].cycle == cycle + 1)
      drive_apb(apb_cmds[next_cmd], 1'b0);
    else drive_idle_apb();
  endtask

  // Checks
  task automatic check_apb(int cycle);
    apb_cmd_t command;
    string    kind_text;
    string    message;
    int       chain;

    if (in_reset[cycle] && s_apb_pready) mismatch(cycle, "pready high in reset");
    if (next_cmd >= apb_cmds.size() || apb_cmds[next_cmd].cycle != cycle) return;
    command = apb_cmds[next_cmd];
    next_cmd++;

    if (in_reset[cycle]) begin
      mismatch(cycle, "APB access phase inside reset");
      return;
    end
    if (!s_apb_pready) mismatch(cycle, $sformatf("pready low at access to %h", command.addr));
    kind_text = command.kind == KIND_WRITE ? "write" : "read";
    if (s_apb_pslverr !== command.slverr) begin
      message = $sformatf("%s %h pslverr exp %0d obs %0d", kind_text, command.addr, command.slverr,
                          s_apb_pslverr);
      mismatch(cycle, message);
    end
    if (command.kind != KIND_READ) begin
      if (s_apb_prdata !== 32'h0) mismatch(cycle, $sformatf("prdata %h on write", s_apb_prdata));
      return;
    end

    if ((s_apb_prdata & command.mask) !== (command.data & command.mask)) begin
      message = $sformatf("read %h exp %h obs %h mask %h", command.addr, command.data, s_apb_prdata,
                          command.mask);
      mismatch(cycle, message);
    end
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

  // The count restarts only in reset, so a BOUND case must not clear CFR_RESID on the way
  task automatic count_bound(int cycle);
    for (int k = 0; k < CHAINS; k++) begin
      if (in_reset[cycle]) bound_count[k] = 0;
      if (!bound_on[k] || !m_dac_valid[k]) continue;
      for (int lane = 0; lane < LANES; lane++) begin
        shortint i_part = m_dac_data[BEAT_W*k+32*lane+:16];
        shortint q_part = m_dac_data[BEAT_W*k+32*lane+16+:16];
        longint  power = longint'(i_part) * i_part + longint'(q_part) * q_part;
        if (power > bound_sq[k]) bound_count[k]++;
      end
    end
  endtask

  task automatic check_cycle(int cycle);
    logic  [CHAINS-1:0] valid;
    logic               irq_expect;
    logic  [BEAT_W-1:0] beat          [CHAINS];
    logic               ready;
    int                 count;
    string              expected_text;
    string              observed_text;

    count = $fscanf(expect_fd, "%h %h %h %h %h %h\n", valid, irq_expect, beat[3], beat[2], beat[1],
                    beat[0]);
    if (count != 6) fail_now($sformatf("expect.hex ends before cycle %0d", cycle));

    ready = !(in_reset[cycle] || after_reset[cycle]);
    if (s_axis_tx_tready !== {CHAINS{ready}})
      mismatch(cycle, $sformatf("tx tready exp %h obs %h", {CHAINS{ready}}, s_axis_tx_tready));
    if (s_axis_obs_tready !== ready)
      mismatch(cycle, $sformatf("obs tready exp %0d obs %0d", ready, s_axis_obs_tready));
    if (after_reset[cycle] && m_obs_sel !== 2'd0)
      mismatch(cycle, $sformatf("m_obs_sel %0d after reset", m_obs_sel));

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

    check_apb(cycle);
    count_bound(cycle);
  endtask

  task automatic check_reset_outputs(int cycle);
    if (s_axis_tx_tready !== '0 || s_axis_obs_tready !== 1'b0)
      mismatch(cycle, "tready high in reset");
    if (m_dac_valid !== '0 || m_dac_data !== '0) mismatch(cycle, "m_dac not cleared in reset");
    if (irq !== 1'b0) mismatch(cycle, "irq high in reset");
    if (s_apb_pready !== 1'b0) mismatch(cycle, "pready high in reset");
  endtask

  task automatic check_bounds();
    string message;

    for (int k = 0; k < CHAINS; k++) begin
      if (!bound_on[k]) continue;
      $display("  chain %0d: %0d output samples above the CFR bound", k, bound_count[k]);
      if (!resid_seen[k] || !drop2_seen[k]) begin
        mismatch(cycles, $sformatf("chain %0d has no CFR_RESID or CFR_DROP2 read", k));
        continue;
      end
      if (resid_read[k] != bound_count[k]) begin
        message = $sformatf(
            "chain %0d CFR_RESID %0d but %0d samples above the bound",
            k,
            resid_read[k],
            bound_count[k]
        );
        mismatch(cycles, message);
      end
      if (drop2_read[k] < bound_count[k]) begin
        message = $sformatf(
            "chain %0d CFR_DROP2 %0d below %0d samples above the bound",
            k,
            drop2_read[k],
            bound_count[k]
        );
        mismatch(cycles, message);
      end
    end
  endtask

  // Run
  initial begin
    rst_n = 1'b0;
    s_axis_tx_tvalid = '0;
    s_axis_tx_tdata = '0;
    drive_idle_apb();
    load_case();

    // Initial reset, before cycle 0
    for (int i = 0; i < INIT_RESET; i++) begin
      @(posedge clk);
      #DRIVE_SKEW;
      s_axis_tx_tvalid = CHAINS'($urandom);
      s_axis_tx_tdata  = {12{$urandom}};
      drive_idle_apb();
      @(negedge clk);
      check_reset_outputs(i - INIT_RESET);
    end

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      #DRIVE_SKEW;
      drive_cycle(cycle);
      @(negedge clk);
      check_cycle(cycle);
    end

    if (next_cmd != apb_cmds.size()) mismatch(cycles, "APB commands past the last cycle");
    check_bounds();

    if (errors == 0) begin
      $display("PASS %s", case_name);
      $finish;
    end else begin
      if (errors > MAX_REPORT) first_error = $sformatf("%s (%0d mismatches)", first_error, errors);
      fail_now(first_error);
    end
  end

  // Watchdog
  initial begin
    wait (cycles > 0);
    repeat (INIT_RESET + cycles + WATCHDOG_MARGIN) @(posedge clk);
    fail_now("watchdog expired");
  end

endmodule
