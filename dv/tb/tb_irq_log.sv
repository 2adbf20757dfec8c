// irq level changes of the closed-loop testbench, by cycle after reset
module tb_irq_log (
    input logic clk,
    input logic rst_n,
    input logic irq
);
  timeunit 1ns; timeprecision 1ps;

  int     fd;
  longint cycle;
  logic   last;

  initial begin
    string case_dir;
    fd = 0;
    if ($value$plusargs("case=%s", case_dir)) fd = $fopen({case_dir, "/irq.txt"}, "w");
  end

  // Sampled with the APB read data, so a level here matches a read in the same cycle
  always @(negedge clk) begin
    if (!rst_n) begin
      cycle = 0;
      last  = 1'b0;
    end else begin
      if (fd != 0 && (cycle == 0 || irq !== last)) begin
        $fwrite(fd, "%0d %0d\n", cycle, irq);
        $fflush(fd);
      end
      last = irq;
      cycle++;
    end
  end

endmodule

bind tb_loop tb_irq_log irq_log (
    .clk  (clk),
    .rst_n(rst_n),
    .irq  (irq)
);
