// Behavioural PA: generalized memory polynomial on one chain's DAC beats
module tb_pa #(
    parameter string COEF_FILE = "dv/tests/cases/pa_coefs.txt"
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [95:0] in_data,
    input  logic        in_valid,
    output real         out_i    [3],
    output real         out_q    [3],
    output logic        out_valid
);
  timeunit 1ns; timeprecision 1ps;

  localparam int MAX_TERMS = 64;
  localparam int MAX_REACH = 7;
  localparam int HISTORY = MAX_REACH + 1;

  int  term_count;
  int  term_order [MAX_TERMS];
  int  term_tap   [MAX_TERMS];
  int  term_lag   [MAX_TERMS];
  real term_re    [MAX_TERMS];
  real term_im    [MAX_TERMS];

  real hist_i [HISTORY];
  real hist_q [HISTORY];
  real cur_i  [3];
  real cur_q  [3];

  // Coefficient table
  initial begin
    string path;
    string line;
    int fd, fields, order, tap, lag;
    real re, im;

    if (!$value$plusargs("pa_coefs=%s", path)) path = COEF_FILE;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_pa: cannot open %s", path);
    term_count = 0;
    while ($fgets(line, fd) != 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      fields = $sscanf(line, "%d %d %d %f %f", order, tap, lag, re, im);
      if (fields != 5) $fatal(1, "tb_pa: bad line in %s: %s", path, line);
      if (order < 1 || order % 2 == 0 || tap < 0 || lag < 0 || tap + lag > MAX_REACH
          || (order == 1 && lag != 0))
        $fatal(1, "tb_pa: bad term in %s: %s", path, line);
      if (term_count == MAX_TERMS) $fatal(1, "tb_pa: too many terms in %s", path);
      term_order[term_count] = order;
      term_tap[term_count]   = tap;
      term_lag[term_count]   = lag;
      term_re[term_count]    = re;
      term_im[term_count]    = im;
      term_count++;
    end
    $fclose(fd);
    if (term_count == 0) $fatal(1, "tb_pa: no terms in %s", path);
  end

  // Samples of this beat in full-scale units, cur[0] the latest
  always_comb
    for (int lane = 0; lane < 3; lane++) begin
      cur_i[2-lane] = real'($signed(in_data[32*lane+:16])) / 32768.0;
      cur_q[2-lane] = real'($signed(in_data[32*lane+16+:16])) / 32768.0;
    end

  // Sample j places before the latest one of the beat
  function automatic real sample_i(int j);
    return j < 3 ? cur_i[j] : hist_i[j-3];
  endfunction

  function automatic real sample_q(int j);
    return j < 3 ? cur_q[j] : hist_q[j-3];
  endfunction

  function automatic real envelope(int j);
    real si, sq;
    si = sample_i(j);
    sq = sample_q(j);
    return si * si + sq * sq;
  endfunction

  // Products in the same order as the NumPy model, which compares them bit for bit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < HISTORY; j++) begin
        hist_i[j] <= 0.0;
        hist_q[j] <= 0.0;
      end
      for (int lane = 0; lane < 3; lane++) begin
        out_i[lane] <= 0.0;
        out_q[lane] <= 0.0;
      end
      out_valid <= 1'b0;
    end else begin
      for (int lane = 0; lane < 3; lane++) begin
        real yi, yq, power, ti, tq, env;
        yi = 0.0;
        yq = 0.0;
        for (int t = 0; t < term_count; t++) begin
          int j;
          j = 2 - lane + term_tap[t];
          env = envelope(j + term_lag[t]);
          power = 1.0;
          for (int k = 0; k < (term_order[t] - 1) / 2; k++) power = power * env;
          ti = sample_i(j) * power;
          tq = sample_q(j) * power;
          yi = yi + (term_re[t] * ti - term_im[t] * tq);
          yq = yq + (term_re[t] * tq + term_im[t] * ti);
        end
        out_i[lane] <= yi;
        out_q[lane] <= yq;
      end

      for (int j = 0; j < HISTORY; j++) begin
        hist_i[j] <= sample_i(j);
        hist_q[j] <= sample_q(j);
      end
      out_valid <= in_valid;
    end
  end

endmodule
