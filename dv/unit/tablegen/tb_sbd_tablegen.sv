// Unit bench of sbd_tablegen: runs the cases of a stimulus file and logs every table write
`include "sbd_defs.vh"

module tb_sbd_tablegen;

  localparam int COEF_BUS_W = `SBD_TABLES * 3 * 36;
  localparam real HALF_PERIOD = 1.526;
  localparam int MAX_RUN = 2000;
  localparam int RESET_CYCLES = 3;
  localparam int QUIET_CYCLES = 40;

  // Case kinds besides a plain run (0)
  localparam int KIND_RESET = 1;
  localparam int KIND_RESTART = 2;

  logic                         clk;
  logic                         rst_n = 1'b0;
  logic                         start = 1'b0;
  logic [       COEF_BUS_W-1:0] coef;
  logic [    `SBD_TABLES*4-1:0] taps;
  logic [     `SBD_SHIFT_W-1:0] shift;
  logic [                 15:0] gain_limit;
  logic                         busy;
  logic                         done;
  logic                         tbl_wr_en;
  logic [                  2:0] tbl_wr_table;
  logic [     `SBD_INDEX_W-1:0] tbl_wr_entry;
  logic [`SBD_TABLE_WORD_W-1:0] tbl_wr_data;
  logic [                  9:0] clamp_count;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  sbd_tablegen u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .coef        (coef),
      .taps        (taps),
      .shift       (shift),
      .gain_limit  (gain_limit),
      .busy        (busy),
      .done        (done),
      .tbl_wr_en   (tbl_wr_en),
      .tbl_wr_table(tbl_wr_table),
      .tbl_wr_entry(tbl_wr_entry),
      .tbl_wr_data (tbl_wr_data),
      .clamp_count (clamp_count)
  );

  int out_fd;
  int case_num;

  // Write log
  always @(posedge clk) begin
    if (rst_n && tbl_wr_en) begin
      $fwrite(out_fd, "W %0d %0d %0d %016h\n", case_num, tbl_wr_table, tbl_wr_entry, tbl_wr_data);
    end
  end

  initial begin
    string stim_path;
    string out_path;
    int stim_fd;
    int fields;
    int kind;
    int idle;
    int event_at;
    int cycles;
    logic aborted;

    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("out=%s", out_path)) begin
      $fatal(1, "usage: +stim=FILE +out=FILE");
    end
    stim_fd = $fopen(stim_path, "r");
    out_fd  = $fopen(out_path, "w");
    if (stim_fd == 0 || out_fd == 0) begin
      $fatal(1, "cannot open %s or %s", stim_path, out_path);
    end

    // Inputs are random until the first case
    coef = {COEF_BUS_W{1'b1}};
    taps = '1;
    shift = '1;
    gain_limit = '1;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    case_num = 0;
    forever begin
      fields = $fscanf(stim_fd, "%d %d %d %h %h %h %h\n", kind, idle, event_at, coef, taps, shift,
                       gain_limit);
      if (fields != 7) break;

      repeat (idle) @(posedge clk);
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;

      // Wait for done; a restart case pulses start again, a reset case aborts the run
      cycles  = 1;
      aborted = 1'b0;
      while (!done && !aborted && cycles <= MAX_RUN) begin
        if (kind == KIND_RESTART && (cycles == event_at || cycles == event_at + 700)) begin
          start <= 1'b1;
        end else begin
          start <= 1'b0;
        end
        if (kind == KIND_RESET && cycles == event_at) begin
          rst_n <= 1'b0;
          repeat (RESET_CYCLES) @(posedge clk);
          rst_n <= 1'b1;
          aborted = 1'b1;
        end
        @(posedge clk);
        cycles++;
      end
      start <= 1'b0;

      if (aborted) begin
        // Nothing may be left of the run after the reset
        for (int quiet = 0; quiet < QUIET_CYCLES; quiet++) begin
          if (busy || done || tbl_wr_en) begin
            $fwrite(out_fd, "E %0d activity after reset\n", case_num);
          end
          @(posedge clk);
        end
        $fwrite(out_fd, "A %0d\n", case_num);
      end else if (!done) begin
        $fwrite(out_fd, "T %0d\n", case_num);
      end else begin
        $fwrite(out_fd, "D %0d %0d %0d\n", case_num, cycles, clamp_count);
        @(posedge clk);
      end
      case_num++;
    end

    $fclose(out_fd);
    $finish;
  end

endmodule

bind sbd_tablegen sbd_tablegen_checker u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (start),
    .gain_limit  (gain_limit),
    .busy        (busy),
    .done        (done),
    .tbl_wr_en   (tbl_wr_en),
    .tbl_wr_table(tbl_wr_table),
    .tbl_wr_entry(tbl_wr_entry),
    .tbl_wr_data (tbl_wr_data),
    .clamp_count (clamp_count)
);
