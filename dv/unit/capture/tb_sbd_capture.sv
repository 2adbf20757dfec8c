// Unit testbench of sbd_capture, driven by a command file from run.py
`timescale 1ns / 1ps

module tb_sbd_capture;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.526 clk = !clk;

  logic start = 1'b0;
  logic [11:0] beats = '0;
  logic [95:0] s_tx_data = '0;
  logic s_tx_valid = 1'b0;
  logic [95:0] s_obs_data = '0;
  logic s_obs_valid = 1'b0;
  logic [15:0] clip_max = '0;
  logic [31:0] low_power = '0;
  logic cap_done;
  logic cap_discard;
  logic [1:0] cap_reason;
  logic align_start = 1'b0;
  logic align_verify = 1'b0;
  logic [7:0] align_ratio = '0;
  logic align_done;
  logic align_fail;
  logic [7:0] delay_int;
  logic [15:0] delay_frac;
  logic [71:0] farrow_coef;
  logic [35:0] gain;
  logic [35:0] dc;
  logic [35:0] recip;
  logic [5:0] recip_shift;
  logic rd_start = 1'b0;
  logic [12:0] rd_first = '0;
  logic [12:0] rd_count = '0;
  logic m_pair_valid;
  logic m_pair_ready = 1'b0;
  logic [31:0] m_pair_z;
  logic [35:0] m_pair_y;
  logic m_pair_last;
  logic mem_rd_en = 1'b0;
  logic mem_sel = 1'b0;
  logic [11:0] mem_addr = '0;
  logic [95:0] mem_rd_data;
  logic busy;

  sbd_capture dut (.*);

  bind sbd_capture sbd_capture_checker u_checker (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .beats       (beats),
      .busy        (busy),
      .z_ram_en    (u_z_ram.en),
      .z_ram_we    (u_z_ram.we),
      .y_ram_en    (u_y_ram.en),
      .y_ram_we    (u_y_ram.we),
      .cap_done    (cap_done),
      .align_done  (align_done),
      .rd_start    (rd_start),
      .rd_count    (rd_count),
      .m_pair_valid(m_pair_valid),
      .m_pair_ready(m_pair_ready),
      .m_pair_z    (m_pair_z),
      .m_pair_y    (m_pair_y),
      .m_pair_last (m_pair_last)
  );

  integer cmd_fd;
  integer out_fd;
  integer reset_cycles;
  integer since_reset = 0;
  integer stim_fd;
  string  cmd_path;
  string  out_path;

  task automatic wait_cycles(input integer n);
    repeat (n) @(posedge clk);
  endtask

  // Cycles since the last reset release
  always @(posedge clk) since_reset <= rst_n ? since_reset + 1 : 0;

  task automatic do_reset(input integer n);
    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(n);
    rst_n <= 1'b1;
    wait_cycles(3);
  endtask

  // Capture of n beats from a stimulus file: tx_valid obs_valid tx obs per line
  task automatic do_capture(input integer n, input string stim_path);
    integer w;
    integer tv;
    integer ov;
    logic [95:0] tx;
    logic [95:0] obs;
    stim_fd = $fopen(stim_path, "r");
    if (stim_fd == 0) $fatal(1, "cannot open %s", stim_path);
    @(posedge clk);
    start <= 1'b1;
    beats <= n[11:0];
    for (w = 0; w < n; w++) begin
      if ($fscanf(stim_fd, "%d %d %h %h\n", tv, ov, tx, obs) != 4) $fatal(1, "short stimulus");
      @(posedge clk);
      start <= 1'b0;
      s_tx_valid <= tv[0];
      s_obs_valid <= ov[0];
      s_tx_data <= tx;
      s_obs_data <= obs;
    end
    $fclose(stim_fd);
    @(posedge clk);
    s_tx_valid  <= 1'b0;
    s_obs_valid <= 1'b0;
    s_tx_data   <= $urandom;
    s_obs_data  <= $urandom;
    @(negedge clk);
    while (!cap_done) @(negedge clk);
    $fdisplay(out_fd, "cap %0d %0d %0d", cap_discard, cap_reason, since_reset);
    while (busy) @(negedge clk);
  endtask

  task automatic do_dump(input integer n);
    integer w;
    integer sel;
    for (sel = 0; sel < 2; sel++) begin
      for (w = 0; w < n; w++) begin
        @(posedge clk);
        mem_rd_en <= 1'b1;
        mem_sel   <= sel[0];
        mem_addr  <= w[11:0];
        @(posedge clk);
        mem_rd_en <= 1'b0;
        mem_addr  <= $urandom;
        @(negedge clk);
        $fdisplay(out_fd, "mem %0d %0d %024h", sel, w, mem_rd_data);
      end
    end
  endtask

  task automatic do_align(input integer verify, input integer ratio);
    integer cycles;
    @(posedge clk);
    align_start  <= 1'b1;
    align_verify <= verify[0];
    align_ratio  <= ratio[7:0];
    @(posedge clk);
    align_start  <= 1'b0;
    align_verify <= $urandom;
    cycles = 1;
    @(negedge clk);
    while (!align_done) begin
      @(negedge clk);
      cycles++;
    end
    $fdisplay(out_fd, "align %0d %0d %0d %018h %09h %09h %09h %0d %0d %0d", align_fail, delay_int,
              delay_frac, farrow_coef, gain, dc, recip, recip_shift, cycles, since_reset);
    while (busy) @(negedge clk);
  endtask

  // Transfers are sampled at the falling edge, before the edge that takes them
  task automatic do_read(input integer first, input integer count, input integer ready_pct);
    integer got;
    integer guard;
    @(posedge clk);
    rd_start <= 1'b1;
    rd_first <= first[12:0];
    rd_count <= count[12:0];
    got   = 0;
    guard = 0;
    @(posedge clk);
    rd_start <= 1'b0;
    m_pair_ready <= ($urandom % 100) < ready_pct;
    forever begin
      @(negedge clk);
      if (m_pair_valid && m_pair_ready) begin
        $fdisplay(out_fd, "pair %08h %09h %0d", m_pair_z, m_pair_y, m_pair_last);
        got++;
      end
      if ((!busy && !m_pair_valid) || guard > 200000) break;
      @(posedge clk);
      m_pair_ready <= ($urandom % 100) < ready_pct;
      guard++;
    end
    @(posedge clk);
    m_pair_ready <= 1'b0;
    $fdisplay(out_fd, "read_end %0d %0d", got, guard);
  endtask

  // Hang guard
  initial begin
    #10ms;
    $fatal(1, "timeout");
  end

  initial begin
    string  op;
    string  path;
    integer a;
    integer b;
    integer c;
    if (!$value$plusargs("cmd=%s", cmd_path)) $fatal(1, "+cmd= missing");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "+out= missing");
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 5;
    cmd_fd = $fopen(cmd_path, "r");
    out_fd = $fopen(out_path, "w");
    s_tx_data = $urandom;
    s_obs_data = $urandom;
    wait_cycles(reset_cycles);
    rst_n <= 1'b1;
    wait_cycles(3);
    while ($fscanf(
        cmd_fd, "%s", op
    ) == 1) begin
      case (op)
        "cap": begin
          void'($fscanf(cmd_fd, "%d %d %d %s", a, b, c, path));
          clip_max  <= b[15:0];
          low_power <= c[31:0];
          do_capture(a, path);
        end
        "dump": begin
          void'($fscanf(cmd_fd, "%d", a));
          do_dump(a);
        end
        "align": begin
          void'($fscanf(cmd_fd, "%d %d", a, b));
          do_align(a, b);
        end
        "read": begin
          void'($fscanf(cmd_fd, "%d %d %d", a, b, c));
          do_read(a, b, c);
        end
        "reset": begin
          void'($fscanf(cmd_fd, "%d", a));
          do_reset(a);
        end
        default: $fatal(1, "unknown command %s", op);
      endcase
    end
    $fdisplay(out_fd, "end");
    $fclose(out_fd);
    $finish;
  end

endmodule
