// Both CFR cancellation stages of one chain and their shared pulse RAM. Each
// stage delays its input by 66 cycles through a 64-beat RAM and two registers,
// while six generators play alpha * h(k) onto the same samples. The stage's
// sbd_cfr_subtract takes the pulse sum off the delayed input and rounds and
// saturates it into the stage output register, 68 cycles after the input.
// The delay pointers and generator starts are kept in sbd_cfr_cancel_ctrl.
`include "sbd_defs.vh"

module sbd_cfr_cancel (
    input wire clk,
    input wire rst_n,
    input wire [`SBD_BEAT_W-1:0] s_data,
    output wire [`SBD_BEAT_W-1:0] mid_data,
    output wire [`SBD_BEAT_W-1:0] m_data,
    input wire alloc1_valid,
    input wire [$clog2(`SBD_CFR_GENS)-1:0] alloc1_gen,
    input wire [$clog2(2*`SBD_LANES)-1:0] alloc1_offset,
    input wire [2*`SBD_ALPHA_W-1:0] alloc1_alpha,
    input wire alloc2_valid,
    input wire [$clog2(`SBD_CFR_GENS)-1:0] alloc2_gen,
    input wire [$clog2(2*`SBD_LANES)-1:0] alloc2_offset,
    input wire [2*`SBD_ALPHA_W-1:0] alloc2_alpha,
    input wire pulse_wr_en,
    input wire [$clog2(`SBD_CFR_TAPS)-1:0] pulse_addr,
    input wire [`SBD_CSAMPLE_W-1:0] pulse_wr_data,
    output wire [`SBD_CSAMPLE_W-1:0] pulse_rd_data
);

  localparam STAGES = 2;
  localparam LANES = `SBD_LANES;
  localparam BANKS = `SBD_LANES;
  localparam PARTS = 2 * LANES;
  localparam GENS = `SBD_CFR_GENS;
  localparam READERS = STAGES * GENS;
  localparam TAPS = `SBD_CFR_TAPS;
  localparam BANK_ADDR_W = $clog2(TAPS / BANKS + 1);
  localparam GEN_SEL_W = $clog2(GENS);
  localparam OFFSET_W = $clog2(2 * LANES);
  localparam BEAT_W = `SBD_BEAT_W;
  localparam CSAMPLE_W = `SBD_CSAMPLE_W;
  localparam ALPHA_PAIR_W = 2 * `SBD_ALPHA_W;
  localparam PROD_W = `SBD_ALPHA_W + `SBD_SAMPLE_W + 1;
  localparam PORT_ADDR_W = BANKS * BANK_ADDR_W;
  localparam PORT_DATA_W = BANKS * CSAMPLE_W;

  // Main path: 64 beats in the RAM, then two registers
  localparam DELAY_DEPTH = 64;
  localparam DELAY_ADDR_W = $clog2(DELAY_DEPTH);

  // Pulse path, in cycles after the beat is at the stage input: tap read at
  // 61, taps at 62, products at 63 and 64, pair sums at 65, sum at 66,
  // difference at 67, output at 68. Tap 0 belongs to a beat that entered up to
  // 22 beats ahead of the peak block, whose allocation arrives 36 cycles after
  // the block entered.
  localparam PULSE_PIPE = 7;
  localparam TAP_READ_CYCLE = `SBD_CFR_STAGE_LAT - PULSE_PIPE;
  localparam TAP0_LEAD_BEATS = 22;
  localparam START_DELAY = TAP_READ_CYCLE - `SBD_CFR_ALLOC_LAT - TAP0_LEAD_BEATS;

  genvar stage;
  genvar gen;

  // Pulse RAM and its generator ports, stage 1 first
  wire [READERS*PORT_ADDR_W-1:0] bank_addr;
  wire [READERS*PORT_DATA_W-1:0] bank_data;

  sbd_cfr_pulse #(
      .READERS(READERS)
  ) u_pulse (
      .clk          (clk),
      .pulse_wr_en  (pulse_wr_en),
      .pulse_addr   (pulse_addr),
      .pulse_wr_data(pulse_wr_data),
      .pulse_rd_data(pulse_rd_data),
      .bank_addr    (bank_addr),
      .bank_data    (bank_data)
  );

  // Allocation ports by stage
  wire [STAGES-1:0] alloc_valid = {alloc2_valid, alloc1_valid};
  wire [STAGES*GEN_SEL_W-1:0] alloc_gen = {alloc2_gen, alloc1_gen};
  wire [STAGES*OFFSET_W-1:0] alloc_offset = {alloc2_offset, alloc1_offset};
  wire [STAGES*ALPHA_PAIR_W-1:0] alloc_alpha = {alloc2_alpha, alloc1_alpha};

  // Delay pointers and generator starts
  wire [READERS-1:0] gen_start;
  wire [DELAY_ADDR_W-1:0] wr_ptr;
  wire [DELAY_ADDR_W-1:0] rd_ptr;
  wire delay_valid;

  sbd_cfr_cancel_ctrl u_ctrl (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(alloc_valid),
      .alloc_gen  (alloc_gen),
      .gen_start  (gen_start),
      .wr_ptr     (wr_ptr),
      .rd_ptr     (rd_ptr),
      .delay_valid(delay_valid)
  );

  // Generator state, observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [STAGES*GENS-1:0] gen_playing;
  wire [STAGES*GENS*BANKS-1:0] gen_tap_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [BEAT_W-1:0] stage_in[0:STAGES-1];
  wire [BEAT_W-1:0] stage_out[0:STAGES-1];

  assign stage_in[0] = s_data;
  assign stage_in[1] = stage_out[0];

  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage

      // Generators
      wire [GENS*PARTS*PROD_W-1:0] prod;

      for (gen = 0; gen < GENS; gen = gen + 1) begin : g_gen
        localparam INDEX = stage * GENS + gen;

        sbd_cfr_gen #(
            .START_DELAY(START_DELAY)
        ) u_gen (
            .clk         (clk),
            .rst_n       (rst_n),
            .start       (gen_start[INDEX]),
            .start_offset(alloc_offset[stage*OFFSET_W+:OFFSET_W]),
            .start_alpha (alloc_alpha[stage*ALPHA_PAIR_W+:ALPHA_PAIR_W]),
            .bank_addr   (bank_addr[INDEX*PORT_ADDR_W+:PORT_ADDR_W]),
            .bank_data   (bank_data[INDEX*PORT_DATA_W+:PORT_DATA_W]),
            .playing     (gen_playing[INDEX]),
            .tap_valid   (gen_tap_valid[INDEX*BANKS+:BANKS]),
            .prod        (prod[gen*PARTS*PROD_W+:PARTS*PROD_W])
        );
      end

      // Delay and pulse subtraction
      sbd_cfr_subtract #(
          .GENS(GENS)
      ) u_subtract (
          .clk        (clk),
          .rst_n      (rst_n),
          .s_data     (stage_in[stage]),
          .wr_ptr     (wr_ptr),
          .rd_ptr     (rd_ptr),
          .delay_valid(delay_valid),
          .prod       (prod),
          .m_data     (stage_out[stage])
      );
    end
  endgenerate

  assign mid_data = stage_out[0];
  assign m_data   = stage_out[1];

endmodule
