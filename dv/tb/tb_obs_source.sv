// Observation receiver stand-in: low-level noise while any chain transmits
module tb_obs_source (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [ 3:0] tx_on,
    output logic [95:0] tdata,
    output logic        tvalid
);

  // 14-bit noise around zero, sign-extended into a 16-bit field
  function automatic logic [15:0] noise();
    logic signed [13:0] value;
    value = $signed(14'($urandom)) >>> 4;
    return {{2{value[13]}}, value};
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tvalid <= 1'b0;
      tdata  <= '0;
    end else begin
      tvalid <= |tx_on;
      for (int lane = 0; lane < 3; lane++) begin
        tdata[32*lane+:16]    <= noise();
        tdata[32*lane+16+:16] <= noise();
      end
    end
  end

endmodule
