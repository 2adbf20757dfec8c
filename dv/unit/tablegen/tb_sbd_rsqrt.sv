// Unit bench of sbd_rsqrt: 1/sqrt of edge and random inputs against the real-valued result

module tb_sbd_rsqrt;

  localparam int IN_W = 44;
  localparam int FRAC_W = 22;
  localparam int EXP_W = $clog2(IN_W / 2 + 1);
  localparam real HALF_PERIOD = 1.526;
  localparam int RANDOM_INPUTS = 400000;
  localparam real MAX_ERROR = 2.0 ** -18;

  logic              clk;
  logic              rst_n;
  logic              s_valid;
  logic [  IN_W-1:0] s_data;
  logic [  IN_W-1:0] s_user;
  logic              m_valid;
  logic [FRAC_W+1:0] m_data;
  logic [ EXP_W-1:0] m_exp;
  logic [  IN_W-1:0] m_user;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  sbd_rsqrt #(
      .IN_W  (IN_W),
      .FRAC_W(FRAC_W),
      .USER_W(IN_W)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_data (s_data),
      .s_user (s_user),
      .m_valid(m_valid),
      .m_data (m_data),
      .m_exp  (m_exp),
      .m_user (m_user)
  );

  int  checked;
  int  bad;
  real worst;

  // The input rides along in the user field
  task automatic check_output();
    real exact;
    real result;
    real error;
    if (rst_n && m_valid) begin
      checked++;
      result = real'(m_data) / real'(64'd1 << (FRAC_W + int'(m_exp)));
      if (m_user == '0) begin
        if (m_data != '0) begin
          bad++;
          $display("rsqrt(0) = %0d", m_data);
        end
      end else begin
        exact = 1.0 / $sqrt(real'(m_user));
        error = (exact - result) / exact;
        if (error > worst) worst = error;
        if (result > exact || error > MAX_ERROR) begin
          bad++;
          if (bad <= 10) begin
            $display("rsqrt(%0d) = %0d * 2^-%0d, relative error %g", m_user, m_data,
                     FRAC_W + int'(m_exp), error);
          end
        end
      end
    end
  endtask

  initial begin
    checked = 0;
    bad = 0;
    worst = 0.0;
    forever begin
      @(posedge clk);
      check_output();
    end
  end

  task automatic feed(input logic [IN_W-1:0] value);
    s_valid <= 1'b1;
    s_data  <= value;
    s_user  <= value;
    @(posedge clk);
  endtask

  initial begin
    logic [IN_W-1:0] value;
    rst_n   = 1'b0;
    s_valid = 1'b0;
    s_data  = '0;
    s_user  = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Zero, powers of two and their neighbours, the seed interval edges
    feed('0);
    for (int bit_num = 0; bit_num < IN_W; bit_num++) begin
      value = {{(IN_W - 1) {1'b0}}, 1'b1} << bit_num;
      feed(value);
      feed(value - 1'b1);
      feed(value + 1'b1);
      feed(value | (value >> 1));
    end
    feed('1);
    for (int index = 32; index < 128; index++) begin
      for (int pos = 7; pos < IN_W; pos += 9) begin
        value = IN_W'(index) << (pos - 7);
        feed(value);
        feed(value - 1'b1);
      end
    end

    // Random values of random length
    for (int count = 0; count < RANDOM_INPUTS; count++) begin
      value = IN_W'({$urandom(), $urandom()});
      feed(value >> ($urandom() % IN_W));
    end
    s_valid <= 1'b0;
    repeat (20) @(posedge clk);

    $display("rsqrt: %0d checked, %0d bad, worst relative error %g", checked, bad, worst);
    if (bad != 0 || checked == 0) $fatal(1, "rsqrt failed");
    $finish;
  end

endmodule
