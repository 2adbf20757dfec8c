`include "sbd_defs.vh"

// Envelope cross-correlation R(d) over lags -1 .. 257 in passes of MACS lags
// (five passes of 64 in the block). In each pass ey(m) is broadcast to the
// MACs while ez shifts along them, so MAC k accumulates ey(m) * ez(m - d0 - k)
// and ez counts as zero past sample 2047. MAC k takes its last non-zero term
// at arrival 2047 + k, so the MACs are read and cleared one a cycle from
// arrival 2049 on, while the others keep accumulating. The read values go in
// lag order through the peak tracker, which keeps the peak, its neighbours
// and the sum over all lags.
module sbd_xcorr #(
    // Two or more, and the caller's passes must match
    parameter MACS     = 64,
    parameter ACC_W    = 43,
    parameter LAG_W    = 10,
    parameter LIMB_W   = 26,
    parameter SUM_LO_W = 35,
    parameter SUM_HI_W = 26
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             clear,
    input  wire                             z_valid,
    input  wire                             z_first,
    input  wire        [`SBD_CSAMPLE_W-1:0] z_sample,
    input  wire                             y_valid,
    input  wire        [  2*`SBD_OBS_W-1:0] y_sample,
    output wire                             done,
    output wire signed [         LAG_W-1:0] peak_lag,
    output wire        [         ACC_W-1:0] peak_prev,
    output wire        [         ACC_W-1:0] peak_value,
    output wire        [         ACC_W-1:0] peak_next,
    output wire        [      SUM_LO_W-1:0] sum_low,
    output wire        [      SUM_HI_W-1:0] sum_high
);

  localparam integer MAC_W = $clog2(MACS);
  localparam integer LAGS = 259;
  localparam integer PASSES = (LAGS + MACS - 1) / MACS;
  localparam integer PASS_W = (PASSES > 1) ? $clog2(PASSES) : 1;
  localparam integer SAMPLE_W = `SBD_SAMPLE_W;
  localparam integer OBS_W = `SBD_OBS_W;
  localparam integer ENV_W = 16;
  localparam integer PROD_W = 2 * ENV_W;
  localparam integer ARRIVAL_W = 12;
  localparam [ARRIVAL_W-1:0] EZ_SAMPLES = 2048;
  localparam [ARRIVAL_W-1:0] READ_ARRIVAL = 2049;
  localparam signed [LAG_W-1:0] LAG_FIRST = -1;
  localparam signed [LAG_W-1:0] LAG_LAST = 257;
  localparam integer MAC_LAST_INDEX = MACS - 1;
  localparam integer PASS_LAST_INDEX = PASSES - 1;
  localparam [MAC_W-1:0] MAC_LAST = MAC_LAST_INDEX[MAC_W-1:0];
  localparam [PASS_W-1:0] PASS_LAST = PASS_LAST_INDEX[PASS_W-1:0];
  localparam [LAG_W-1:0] LAG_STRIDE = MACS[LAG_W-1:0];

  // Envelope rounding: ez = (|z|^2 + 2^14) >> 15, ey = (|y|^2 + 2^11) >> 12
  localparam integer ZSQ_W = 2 * SAMPLE_W;
  localparam integer ZPOW_W = ZSQ_W + 1;
  localparam integer ZSHIFT = 15;
  localparam integer YSQ_W = 2 * OBS_W;
  localparam integer YPOW_W = YSQ_W + 1;
  localparam integer YSHIFT = 12;
  localparam [ZPOW_W-1:0] ZHALF = 1 << (ZSHIFT - 1);
  localparam [YPOW_W-1:0] YHALF = 1 << (YSHIFT - 1);
  localparam [ENV_W-1:0] ENV_MAX = {ENV_W{1'b1}};

  genvar k;

  // Sample index of z in the pass, for zeroing past 2047
  reg [ARRIVAL_W-1:0] z_index_reg;
  wire [ARRIVAL_W:0] z_index = z_first ? {(ARRIVAL_W + 1) {1'b0}} : {1'b0, z_index_reg};
  wire z_beyond = (z_index >= {1'b0, EZ_SAMPLES});

  always @(posedge clk) begin
    if (z_valid) begin
      z_index_reg <= z_beyond ? EZ_SAMPLES : z_index[ARRIVAL_W-1:0] + 1'b1;
    end
  end

  // Squares
  reg sq_valid_reg;
  reg sq_first_reg;
  reg sq_zero_reg;
  reg [ZSQ_W-1:0] zsq_reg[0:1];
  reg [YSQ_W-1:0] ysq_reg[0:1];

  wire signed [SAMPLE_W-1:0] z_i = z_sample[SAMPLE_W-1:0];
  wire signed [SAMPLE_W-1:0] z_q = z_sample[2*SAMPLE_W-1:SAMPLE_W];
  wire signed [OBS_W-1:0] y_i = y_sample[OBS_W-1:0];
  wire signed [OBS_W-1:0] y_q = y_sample[2*OBS_W-1:OBS_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      sq_valid_reg <= 1'b0;
    end else begin
      sq_valid_reg <= z_valid && y_valid;
    end
  end

  wire signed [ZSQ_W-1:0] zsq_i = z_i * z_i;
  wire signed [ZSQ_W-1:0] zsq_q = z_q * z_q;
  wire signed [YSQ_W-1:0] ysq_i = y_i * y_i;
  wire signed [YSQ_W-1:0] ysq_q = y_q * y_q;

  always @(posedge clk) begin
    sq_first_reg <= z_first;
    sq_zero_reg  <= z_beyond;
    zsq_reg[0]   <= zsq_i;
    zsq_reg[1]   <= zsq_q;
    ysq_reg[0]   <= ysq_i;
    ysq_reg[1]   <= ysq_q;
  end

  // Powers with the rounding constant
  reg pow_valid_reg;
  reg pow_first_reg;
  reg pow_zero_reg;
  // The envelope shifts drop the low bits of the powers
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ZPOW_W-1:0] zpow_reg;
  reg [YPOW_W-1:0] ypow_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      pow_valid_reg <= 1'b0;
    end else begin
      pow_valid_reg <= sq_valid_reg;
    end
  end

  always @(posedge clk) begin
    pow_first_reg <= sq_first_reg;
    pow_zero_reg <= sq_zero_reg;
    zpow_reg <= {1'b0, zsq_reg[0]} + {1'b0, zsq_reg[1]} + ZHALF;
    ypow_reg <= {1'b0, ysq_reg[0]} + {1'b0, ysq_reg[1]} + YHALF;
  end

  wire [ZPOW_W-ZSHIFT-1:0] ez_full = zpow_reg[ZPOW_W-1:ZSHIFT];
  wire [YPOW_W-YSHIFT-1:0] ey_full = ypow_reg[YPOW_W-1:YSHIFT];
  wire [ENV_W-1:0] ez = pow_zero_reg ? {ENV_W{1'b0}}
      : (ez_full > {{(ZPOW_W - ZSHIFT - ENV_W) {1'b0}}, ENV_MAX}) ? ENV_MAX : ez_full[ENV_W-1:0];
  wire [ENV_W-1:0] ey = (ey_full > {{(YPOW_W - YSHIFT - ENV_W) {1'b0}}, ENV_MAX}) ? ENV_MAX
      : ey_full[ENV_W-1:0];

  // Arrivals: ey broadcast, ez shift line
  reg arrive_valid_reg;
  reg [ARRIVAL_W-1:0] arrival_reg;
  reg [ENV_W-1:0] ey_reg;
  reg [MACS*ENV_W-1:0] ez_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      arrive_valid_reg <= 1'b0;
    end else begin
      arrive_valid_reg <= pow_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      ez_line_reg <= {(MACS * ENV_W) {1'b0}};
    end else if (pow_valid_reg) begin
      ey_reg <= ey;
      ez_line_reg <= {ez_line_reg[(MACS-1)*ENV_W-1:0], ez};
      arrival_reg <= pow_first_reg ? {ARRIVAL_W{1'b0}} : arrival_reg + 1'b1;
    end
  end

  // Readout control
  reg read_active_reg;
  reg [MAC_W-1:0] read_mac_reg;
  reg [PASS_W-1:0] pass_reg;
  reg done_reg;

  wire read_start = arrive_valid_reg && (arrival_reg == READ_ARRIVAL);
  wire read_end = read_active_reg && (read_mac_reg == MAC_LAST);
  wire last_pass = (pass_reg == PASS_LAST);

  always @(posedge clk) begin
    if (!rst_n) begin
      read_active_reg <= 1'b0;
      read_mac_reg <= {MAC_W{1'b0}};
      pass_reg <= {PASS_W{1'b0}};
      done_reg <= 1'b0;
    end else begin
      done_reg <= read_end && last_pass;
      if (clear) begin
        read_active_reg <= 1'b0;
        read_mac_reg <= {MAC_W{1'b0}};
        pass_reg <= {PASS_W{1'b0}};
      end else if (read_start) begin
        read_active_reg <= 1'b1;
        read_mac_reg <= {MAC_W{1'b0}};
      end else if (read_active_reg) begin
        read_mac_reg <= read_mac_reg + 1'b1;
        if (read_end) begin
          read_active_reg <= 1'b0;
          pass_reg <= pass_reg + 1'b1;
        end
      end
    end
  end

  // MACs
  wire [MACS*ACC_W-1:0] acc_flat;

  generate
    for (k = 0; k < MACS; k = k + 1) begin : g_mac
      reg [PROD_W-1:0] prod_reg;
      reg [ ACC_W-1:0] acc_reg;

      always @(posedge clk) begin
        prod_reg <= arrive_valid_reg ? ey_reg * ez_line_reg[k*ENV_W+:ENV_W] : {PROD_W{1'b0}};
      end

      // The product dropped by the read-and-clear is always zero
      always @(posedge clk) begin
        if (clear || (read_active_reg && (read_mac_reg == k))) begin
          acc_reg <= {ACC_W{1'b0}};
        end else begin
          acc_reg <= acc_reg + {{(ACC_W - PROD_W) {1'b0}}, prod_reg};
        end
      end

      assign acc_flat[k*ACC_W+:ACC_W] = acc_reg;
    end
  endgenerate

  // Read register
  reg scan_valid_reg;
  reg signed [LAG_W-1:0] scan_lag_reg;
  reg [ACC_W-1:0] scan_value_reg;

  wire [LAG_W-1:0] read_offset = {{(LAG_W - PASS_W) {1'b0}}, pass_reg} * LAG_STRIDE
      + {{(LAG_W - MAC_W) {1'b0}}, read_mac_reg};
  wire signed [LAG_W-1:0] read_lag = LAG_FIRST + $signed(read_offset);

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_valid_reg <= 1'b0;
    end else begin
      scan_valid_reg <= read_active_reg && (read_lag <= LAG_LAST);
    end
  end

  always @(posedge clk) begin
    scan_lag_reg   <= read_lag;
    scan_value_reg <= acc_flat[read_mac_reg*ACC_W+:ACC_W];
  end

  // Peak tracker
  reg [ACC_W-1:0] prev_reg;
  reg [ACC_W-1:0] best_reg;
  reg [ACC_W-1:0] best_prev_reg;
  reg [ACC_W-1:0] best_next_reg;
  reg signed [LAG_W-1:0] best_lag_reg;
  reg next_pending_reg;
  reg [SUM_LO_W-1:0] sum_low_reg;
  reg [SUM_HI_W-1:0] sum_high_reg;

  wire new_best = (scan_lag_reg == LAG_FIRST) || (scan_value_reg > best_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      prev_reg <= {ACC_W{1'b0}};
      best_next_reg <= {ACC_W{1'b0}};
    end else if (clear) begin
      sum_low_reg <= {SUM_LO_W{1'b0}};
      sum_high_reg <= {SUM_HI_W{1'b0}};
      next_pending_reg <= 1'b0;
    end else if (scan_valid_reg) begin
      sum_low_reg <= sum_low_reg + {{(SUM_LO_W - LIMB_W) {1'b0}}, scan_value_reg[LIMB_W-1:0]};
      sum_high_reg <= sum_high_reg
          + {{(SUM_HI_W - ACC_W + LIMB_W) {1'b0}}, scan_value_reg[ACC_W-1:LIMB_W]};
      prev_reg <= scan_value_reg;
      if (new_best) begin
        best_reg <= scan_value_reg;
        best_lag_reg <= scan_lag_reg;
        best_prev_reg <= prev_reg;
        next_pending_reg <= 1'b1;
      end else if (next_pending_reg) begin
        best_next_reg <= scan_value_reg;
        next_pending_reg <= 1'b0;
      end
    end
  end

  assign done = done_reg;
  assign peak_lag = best_lag_reg;
  assign peak_prev = best_prev_reg;
  assign peak_value = best_reg;
  assign peak_next = best_next_reg;
  assign sum_low = sum_low_reg;
  assign sum_high = sum_high_reg;

endmodule
