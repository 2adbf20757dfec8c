// Unit bench of sbd_correlator: runs the operations of a stimulus file and logs every readback
`include "sbd_defs.vh"

module tb_sbd_correlator;

  localparam int COEF_BUS_W = `SBD_TABLES * 3 * 36;
  localparam int COLUMNS = 24;
  localparam int MAX_PAIRS = 8192;
  localparam int RESET_CYCLES = 3;
  localparam int TIMEOUT = 400000;
  localparam int ADDR_RESULT = 384;
  localparam int GRAM_ENTRIES = 326;
  localparam int ADDR_EE = 324;

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic                  start = 1'b0;
  logic [           1:0] op = '0;
  logic [          31:0] taps = '0;
  logic [COEF_BUS_W-1:0] coef = '0;
  logic [           3:0] lane_rot = '0;
  logic [          15:0] steady_rho = '0;
  logic                  s_pair_valid = 1'b0;
  logic                  s_pair_ready;
  logic [          31:0] s_pair_z = '0;
  logic [          35:0] s_pair_y = '0;
  logic                  s_pair_last = 1'b0;
  logic [           4:0] vec_addr;
  logic [          69:0] vec_data;
  logic [           5:0] vec_frac = '0;
  logic                  busy;
  logic                  done;
  logic                  acc_rd_en = 1'b0;
  logic [           8:0] acc_rd_addr = '0;
  logic [         191:0] acc_rd_data;

  always #1.526 clk = !clk;

  logic [69:0] vector[  0:COLUMNS-1];
  logic [31:0] pair_z[0:MAX_PAIRS-1];
  logic [35:0] pair_y[0:MAX_PAIRS-1];

  // The solver answers in the cycle after the address, from its own register
  always @(posedge clk) begin
    vec_data <= vector[vec_addr];
  end

  sbd_correlator u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .op          (op),
      .taps        (taps),
      .coef        (coef),
      .lane_rot    (lane_rot),
      .steady_rho  (steady_rho),
      .s_pair_valid(s_pair_valid),
      .s_pair_ready(s_pair_ready),
      .s_pair_z    (s_pair_z),
      .s_pair_y    (s_pair_y),
      .s_pair_last (s_pair_last),
      .vec_addr    (vec_addr),
      .vec_data    (vec_data),
      .vec_frac    (vec_frac),
      .busy        (busy),
      .done        (done),
      .acc_rd_en   (acc_rd_en),
      .acc_rd_addr (acc_rd_addr),
      .acc_rd_data (acc_rd_data)
  );

  int out_fd;
  int case_num;
  int stall_pct;

  // Stream with random valid gaps; the data of a pair is held until it is taken
  // and changes to the next pair right after
  task automatic stream(input int count);
    int sent = 0;
    while (sent < count) begin
      if (!s_pair_valid && $urandom_range(99) >= stall_pct) begin
        s_pair_valid <= 1'b1;
        s_pair_z     <= pair_z[sent];
        s_pair_y     <= pair_y[sent];
        s_pair_last  <= sent == count - 1;
      end
      @(posedge clk);
      if (s_pair_valid && s_pair_ready) begin
        sent++;
        s_pair_valid <= 1'b0;
        s_pair_last  <= 1'b0;
        // Put the next pair on the bus at once, as the capture reader does
        if (sent < count) begin
          s_pair_z <= pair_z[sent];
          s_pair_y <= pair_y[sent];
        end
      end
    end
  endtask

  task automatic read_range(input int first, input int count);
    logic [191:0] held;
    for (int addr = first; addr < first + count; addr++) begin
      acc_rd_en   <= 1'b1;
      acc_rd_addr <= 9'(addr);
      @(posedge clk);
      acc_rd_en <= 1'b0;
      @(posedge clk);
      $fwrite(out_fd, "R %0d %0d %048h %048h\n", case_num, addr, acc_rd_data[191:96],
              acc_rd_data[95:0]);

      // Read data holds until the next read, whatever the address does
      held = acc_rd_data;
      acc_rd_addr <= 9'($urandom_range(0, 407));
      @(posedge clk);
      @(posedge clk);
      if (acc_rd_data !== held) $fwrite(out_fd, "H %0d %0d\n", case_num, addr);
    end
  endtask

  initial begin
    string stim_path;
    string out_path;
    string kind;
    int stim_fd;
    int fields;
    int count;
    int cycles;
    int frac;
    int rot;

    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("out=%s", out_path)) begin
      $fatal(1, "usage: +stim=FILE +out=FILE");
    end
    stim_fd = $fopen(stim_path, "r");
    out_fd  = $fopen(out_path, "w");
    if (stim_fd == 0 || out_fd == 0) begin
      $fatal(1, "cannot open %s or %s", stim_path, out_path);
    end

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case_num = 0;
    forever begin
      fields = $fscanf(stim_fd, "%s", kind);
      if (fields != 1) break;

      if (kind == "G" || kind == "V") begin
        fields = $fscanf(stim_fd, "%d %d %h %h %d %h\n", rot, stall_pct, taps, coef, count,
                         steady_rho);
        for (int pair = 0; pair < count; pair++) begin
          fields = $fscanf(stim_fd, "%h %h\n", pair_z[pair], pair_y[pair]);
        end
        op = kind == "G" ? 2'd0 : 2'd1;
      end else begin
        fields = $fscanf(stim_fd, "%d %d %d\n", rot, frac, count);
        for (int column = 0; column < COLUMNS; column++) begin
          fields = $fscanf(stim_fd, "%h\n", vector[column]);
        end
        op = kind == "Q" ? 2'd3 : 2'd2;
        vec_frac = 6'(frac);
      end
      lane_rot = 4'(rot);

      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      cycles = 1;
      fork
        begin
          if (op <= 2'd1) stream(count);
        end
        begin
          while (!done && cycles < TIMEOUT) begin
            @(posedge clk);
            cycles++;
          end
        end
      join
      if (!done) begin
        $fwrite(out_fd, "T %0d\n", case_num);
        break;
      end
      $fwrite(out_fd, "D %0d %0d\n", case_num, cycles);

      // Scramble the inputs that need not hold after the operation
      taps = $urandom;
      coef = {27{$urandom}};
      lane_rot = 4'($urandom);
      steady_rho = 16'($urandom);
      @(posedge clk);
      if (kind == "G") begin
        read_range(0, GRAM_ENTRIES);
      end else if (kind == "V") begin
        read_range(ADDR_EE, 3);
      end else begin
        read_range(ADDR_RESULT, COLUMNS);
      end
      case_num++;
    end

    $fclose(out_fd);
    $finish;
  end

endmodule

bind sbd_correlator sbd_correlator_checker u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (start),
    .busy        (busy),
    .done        (done),
    .s_pair_valid(s_pair_valid),
    .s_pair_ready(s_pair_ready),
    .s_pair_z    (s_pair_z),
    .s_pair_y    (s_pair_y),
    .s_pair_last (s_pair_last),
    .lane_write  (lane_write),
    .slot_first  (slot_first),
    .issue_acc   (lane_issue_acc),
    .issue_entry (lane_issue_entry)
);
