// Idle check shared by the unit benches
//
// The bench declares clk, beat_count, the control vector and CONTROL_W,
// IDLE_CYCLES, cycle and unknown before it includes this file.
task check_idle;
  begin
    for (cycle = 0; cycle < IDLE_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (^control === 1'bx) begin
        unknown = unknown + 1;
        if (unknown <= 5) begin
          $display("cycle %0d after reset: control outputs %b", cycle, control);
        end
      end
      beat_count = beat_count + 1'b1;
    end

    if (unknown != 0) begin
      $display("FAIL: control outputs unknown in %0d of %0d cycles after reset", unknown,
               IDLE_CYCLES);
    end else begin
      $display("PASS: %0d control outputs known for %0d cycles after reset", CONTROL_W,
               IDLE_CYCLES);
    end
  end
endtask
