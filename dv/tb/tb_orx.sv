// Behavioural observation receiver: chain switch, delay, gain, DC, noise and a 14-bit ADC
module tb_orx #(
    parameter int          DELAY      = 37,
    parameter real         FRAC       = 0.35,
    parameter real         GAIN_DB    = -1.0,
    parameter real         PHASE_DEG  = 25.0,
    parameter real         DC_I       = 12.0,
    parameter real         DC_Q       = -7.0,
    parameter real         NOISE_DBFS = -70.0,
    parameter int unsigned SEED       = 1
) (
    input  logic        clk,
    input  logic        rst_n,
    input  real         pa_i     [4][3],
    input  real         pa_q     [4][3],
    input  logic [ 3:0] pa_valid,
    input  logic [ 1:0] sel,
    output logic [95:0] tdata,
    output logic        tvalid
);
  timeunit 1ns; timeprecision 1ps;

  localparam int MAX_DELAY = 250;
  localparam int TAPS = 8;
  localparam int CENTRE = 3;
  localparam int HISTORY = MAX_DELAY + TAPS;
  localparam real PI = 3.141592653589793;
  localparam real ADC_SCALE = 8192.0;

  int          delay;
  real         frac, gain_db, phase_deg, dc_i, dc_q, noise_dbfs;
  int unsigned seed;
  real         burst_db;
  longint      burst_start, burst_cycles;
  longint      dropout_start, dropout_cycles, dropout_every;
  longint      rail_start, rail_cycles, rail_every;
  real         fir         [TAPS];
  real         gain_re, gain_im, sigma, burst_gain;

  real         hist_i      [HISTORY];
  real         hist_q      [HISTORY];
  logic        hist_valid  [HISTORY];
  real         cur_i       [3];
  real         cur_q       [3];
  logic        cur_valid;
  logic [31:0] rng;
  longint      cycle;

  // Settings, plusargs over parameters
  initial begin
    real total, t, s, c;

    delay = DELAY;
    frac = FRAC;
    gain_db = GAIN_DB;
    phase_deg = PHASE_DEG;
    dc_i = DC_I;
    dc_q = DC_Q;
    noise_dbfs = NOISE_DBFS;
    seed = SEED;
    burst_db = 0.0;
    burst_start = 0;
    burst_cycles = 0;
    dropout_start = 0;
    dropout_cycles = 0;
    dropout_every = 0;
    rail_start = 0;
    rail_cycles = 0;
    rail_every = 0;
    void'($value$plusargs("orx_delay=%d", delay));
    void'($value$plusargs("orx_frac=%f", frac));
    void'($value$plusargs("orx_gain_db=%f", gain_db));
    void'($value$plusargs("orx_phase_deg=%f", phase_deg));
    void'($value$plusargs("orx_dc_i=%f", dc_i));
    void'($value$plusargs("orx_dc_q=%f", dc_q));
    void'($value$plusargs("orx_noise_dbfs=%f", noise_dbfs));
    void'($value$plusargs("orx_seed=%d", seed));
    void'($value$plusargs("orx_burst_db=%f", burst_db));
    void'($value$plusargs("orx_burst_start=%d", burst_start));
    void'($value$plusargs("orx_burst_cycles=%d", burst_cycles));
    void'($value$plusargs("orx_dropout_start=%d", dropout_start));
    void'($value$plusargs("orx_dropout_cycles=%d", dropout_cycles));
    void'($value$plusargs("orx_dropout_every=%d", dropout_every));
    void'($value$plusargs("orx_rail_start=%d", rail_start));
    void'($value$plusargs("orx_rail_cycles=%d", rail_cycles));
    void'($value$plusargs("orx_rail_every=%d", rail_every));
    if (delay < CENTRE || delay > MAX_DELAY) $fatal(1, "tb_orx: delay %0d out of range", delay);
    if (frac < 0.0 || frac >= 1.0) $fatal(1, "tb_orx: fraction %f out of range", frac);
    if (seed == 0) $fatal(1, "tb_orx: seed must be non-zero");

    // Windowed-sinc fractional delay, unit gain at DC
    total = 0.0;
    for (int k = 0; k < TAPS; k++) begin
      t = real'(k - CENTRE) - frac;
      s = (t == 0.0) ? 1.0 : $sin(PI * t) / (PI * t);
      c = $cos(PI * t / 9.0);
      fir[k] = s * (c * c);
    end
    for (int k = 0; k < TAPS; k++) total = total + fir[k];
    for (int k = 0; k < TAPS; k++) fir[k] = fir[k] / total;

    gain_re = $pow(10.0, gain_db / 20.0) * $cos(phase_deg * PI / 180.0);
    gain_im = $pow(10.0, gain_db / 20.0) * $sin(phase_deg * PI / 180.0);
    sigma = $sqrt($pow(10.0, noise_dbfs / 10.0) / 2.0);
    burst_gain = $pow(10.0, burst_db / 20.0);
  end

  // Selected chain, cur[0] the latest sample
  always_comb begin
    for (int lane = 0; lane < 3; lane++) begin
      cur_i[2-lane] = pa_i[sel][lane];
      cur_q[2-lane] = pa_q[sel][lane];
    end
    cur_valid = pa_valid[sel];
  end

  function automatic real sample_i(int j);
    return j < 3 ? cur_i[j] : hist_i[j-3];
  endfunction

  function automatic real sample_q(int j);
    return j < 3 ? cur_q[j] : hist_q[j-3];
  endfunction

  function automatic logic sample_valid(int j);
    return j < 3 ? cur_valid : hist_valid[j-3];
  endfunction

  // Roughly Gaussian: sum of twelve uniforms from xorshift32
  function automatic real gauss(inout logic [31:0] state);
    real acc;
    acc = 0.0;
    for (int k = 0; k < 12; k++) begin
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      acc = acc + real'(state) / 4294967296.0;
    end
    return sigma * (acc - 6.0);
  endfunction

  function automatic logic [15:0] adc(real v);
    real r;
    r = $floor(v + 0.5);
    if (r > 8191.0) r = 8191.0;
    if (r < -8192.0) r = -8192.0;
    return 16'($rtoi(r));
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < HISTORY; j++) begin
        hist_i[j] <= 0.0;
        hist_q[j] <= 0.0;
        hist_valid[j] <= 1'b0;
      end
      rng <= seed;
      cycle <= 0;
      tdata <= '0;
      tvalid <= 1'b0;
    end else begin
      logic [31:0] state;
      logic        all_valid;
      logic        rail;
      logic        dropout;
      longint      since;
      real         scale;
      state = rng;

      // Extra gain ahead of the ADC inside the burst window, to drive it into clipping
      scale = ADC_SCALE;
      if (cycle >= burst_start && cycle - burst_start < burst_cycles) scale = ADC_SCALE * burst_gain;

      // I held at the positive rail for an exact number of clipped samples
      since = cycle - rail_start;
      if (rail_every > 0) since = since % rail_every;
      rail = cycle >= rail_start && since < rail_cycles;

      all_valid = 1'b1;
      for (int lane = 0; lane < 3; lane++) begin
        real fi, fq, ni, nq;
        fi = 0.0;
        fq = 0.0;
        for (int k = 0; k < TAPS; k++) begin
          fi = fi + fir[k] * sample_i(delay - 1 - lane + k);
          fq = fq + fir[k] * sample_q(delay - 1 - lane + k);
        end
        ni = gauss(state);
        nq = gauss(state);
        tdata[32*lane+:16] <= rail ? 16'd8191
                                   : adc(((gain_re * fi - gain_im * fq) + ni) * scale + dc_i);
        tdata[32*lane+16+:16] <= adc(((gain_re * fq + gain_im * fi) + nq) * scale + dc_q);
        all_valid &= sample_valid(delay + 2 - lane);
      end
      since = cycle - dropout_start;
      if (dropout_every > 0) since = since % dropout_every;
      dropout = cycle >= dropout_start && since < dropout_cycles;
      if (dropout) all_valid = 1'b0;
      rng <= state;
      cycle <= cycle + 1;
      tvalid <= all_valid;

      for (int j = 0; j < HISTORY; j++) begin
        hist_i[j] <= sample_i(j);
        hist_q[j] <= sample_q(j);
        hist_valid[j] <= sample_valid(j);
      end
    end
  end

endmodule
