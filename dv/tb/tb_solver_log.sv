// Solver inputs and factor of every solve, written to solver.txt with +solver_log
module tb_solver_log (
    input logic         clk,
    input logic         rst_n,
    input logic         load_start,
    input logic [  7:0] loading,
    input logic [  7:0] refine_loading,
    input logic         acc_rd_en,
    input logic [  8:0] acc_rd_addr,
    input logic [191:0] acc_rd_data,
    input logic         ram_wr_en,
    input logic [  8:0] ram_wr_addr,
    input logic [ 35:0] ram_wr_data,
    input logic         factor_wr_en,
    input logic [  8:0] factor_wr_addr,
    input logic [ 35:0] factor_wr_data,
    input logic         done,
    input logic         pivot_fail
);
  timeunit 1ns; timeprecision 1ps;

  int         fd;
  longint     cycle;
  logic       read_pending;
  logic [8:0] read_addr;

  initial begin
    string case_dir;
    fd = 0;
    if ($test$plusargs("solver_log") && $value$plusargs("case=%s", case_dir))
      fd = $fopen({case_dir, "/solver.txt"}, "w");
  end

  // The accumulator word returns one cycle after its read
  always @(negedge clk) begin
    if (!rst_n) begin
      cycle        = 0;
      read_pending = 1'b0;
    end else begin
      if (fd != 0) begin
        if (load_start) $fwrite(fd, "S %0d %0d %0d\n", cycle, loading, refine_loading);
        if (read_pending)
          $fwrite(fd, "A %0d %h %h\n", read_addr, acc_rd_data[191:96], acc_rd_data[95:0]);
        if (ram_wr_en) $fwrite(fd, "M %0d %h\n", ram_wr_addr, ram_wr_data);
        if (factor_wr_en) $fwrite(fd, "F %0d %h\n", factor_wr_addr, factor_wr_data);
        if (done) begin
          $fwrite(fd, "D %0d %0d\n", cycle, pivot_fail);
          $fflush(fd);
        end
      end
      read_pending = acc_rd_en;
      read_addr    = acc_rd_addr;
      cycle++;
    end
  end

endmodule

// Wires of the solver container only, so a unit netlist can stand in for any unit
bind sbd_solver tb_solver_log solver_log (
    .clk           (clk),
    .rst_n         (rst_n),
    .load_start    (load_start),
    .loading       (loading),
    .refine_loading(refine_loading),
    .acc_rd_en     (load_acc_rd_en),
    .acc_rd_addr   (load_acc_rd_addr),
    .acc_rd_data   (acc_rd_data),
    .ram_wr_en     (load_ram_wr_en),
    .ram_wr_addr   (load_ram_wr_addr),
    .ram_wr_data   (load_ram_wr_data),
    .factor_wr_en  (factor_wr_en),
    .factor_wr_addr(factor_wr_addr),
    .factor_wr_data(factor_wr_data),
    .done          (done),
    .pivot_fail    (pivot_fail)
);
