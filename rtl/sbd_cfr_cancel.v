// Both CFR cancellation stages of one chain and their shared pulse RAM. Each
// stage delays its input by 66 cycles through a 64-beat RAM and two registers,
// while six generators play alpha * h(k) onto the same samples. The pulse sum
// is subtracted from the delayed input at Q15 scale, then rounded and
// saturated into the stage output register, 68 cycles after the input.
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
  localparam PAIRS = GENS / 2;
  localparam TAPS = `SBD_CFR_TAPS;
  localparam TAP_ADDR_W = $clog2(TAPS);
  localparam BANK_WORDS = (TAPS + BANKS - 1) / BANKS;
  localparam BANK_ADDR_W = $clog2(TAPS / BANKS + 1);
  localparam GEN_SEL_W = $clog2(GENS);
  localparam OFFSET_W = $clog2(2 * LANES);
  localparam BEAT_W = `SBD_BEAT_W;
  localparam SAMPLE_W = `SBD_SAMPLE_W;
  localparam CSAMPLE_W = `SBD_CSAMPLE_W;
  localparam ALPHA_PAIR_W = 2 * `SBD_ALPHA_W;
  localparam PROD_W = `SBD_ALPHA_W + SAMPLE_W + 1;
  localparam PAIR_W = PROD_W + 1;
  localparam SUM_W = PAIR_W + 1;
  localparam DIFF_W = SUM_W + 1;
  localparam FRAC_W = SAMPLE_W - 1;
  localparam SCALED_W = DIFF_W - FRAC_W;

  // Main path: 64 beats in the RAM, then two registers
  localparam DELAY_DEPTH = 64;
  localparam DELAY_ADDR_W = $clog2(DELAY_DEPTH);
  localparam [DELAY_ADDR_W-1:0] FILL_FULL = {DELAY_ADDR_W{1'b1}};
  localparam [DELAY_ADDR_W-1:0] PTR_STEP = 1;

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
  genvar tap;
  genvar bank;
  genvar part;

  // Pulse RAM, one flop word per tap
  wire [CSAMPLE_W-1:0] tap_word[0:TAPS-1];

  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_tap
      localparam [TAP_ADDR_W-1:0] TAP_ADDR = tap;

      reg [CSAMPLE_W-1:0] data_reg;

      always @(posedge clk) begin
        if (pulse_wr_en && (pulse_addr == TAP_ADDR)) begin
          data_reg <= pulse_wr_data;
        end
      end

      assign tap_word[tap] = data_reg;
    end
  endgenerate

  assign pulse_rd_data = tap_word[pulse_addr];

  // Phase banks, bank b word w holds tap 3w + b
  wire [CSAMPLE_W-1:0] bank_word[0:BANKS-1][0:BANK_WORDS-1];

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      for (tap = bank; tap < BANKS * BANK_WORDS; tap = tap + BANKS) begin : g_word
        if (tap < TAPS) begin : g_used
          assign bank_word[bank][tap/BANKS] = tap_word[tap];
        end else begin : g_unused
          assign bank_word[bank][tap/BANKS] = {CSAMPLE_W{1'b0}};
        end
      end
    end
  endgenerate

  // Delay line write pointer and fill count, shared by both stages
  reg [DELAY_ADDR_W-1:0] wr_ptr_reg;
  reg [DELAY_ADDR_W-1:0] fill_reg;
  reg delay_valid_reg;

  wire [DELAY_ADDR_W-1:0] rd_ptr = wr_ptr_reg + PTR_STEP;
  wire delay_full = (fill_reg == FILL_FULL);

  // A read returns the beat written 63 cycles before, which is only trusted
  // once that write happened after reset.
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg      <= {DELAY_ADDR_W{1'b0}};
      fill_reg        <= {DELAY_ADDR_W{1'b0}};
      delay_valid_reg <= 1'b0;
    end else begin
      wr_ptr_reg      <= rd_ptr;
      delay_valid_reg <= delay_full;
      if (!delay_full) begin
        fill_reg <= fill_reg + PTR_STEP;
      end
    end
  end

  // Allocation ports by stage
  wire [STAGES-1:0] alloc_valid = {alloc2_valid, alloc1_valid};
  wire [STAGES*GEN_SEL_W-1:0] alloc_gen = {alloc2_gen, alloc1_gen};
  wire [STAGES*OFFSET_W-1:0] alloc_offset = {alloc2_offset, alloc1_offset};
  wire [STAGES*ALPHA_PAIR_W-1:0] alloc_alpha = {alloc2_alpha, alloc1_alpha};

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

      // Main path delay
      wire [BEAT_W-1:0] delay_rd_data;
      reg  [BEAT_W-1:0] delay1_reg;
      reg  [BEAT_W-1:0] delay2_reg;

      sbd_ram_1r1w #(
          .DEPTH (DELAY_DEPTH),
          .WIDTH (BEAT_W),
          .ADDR_W(DELAY_ADDR_W)
      ) u_delay (
          .clk    (clk),
          .wr_en  (1'b1),
          .wr_addr(wr_ptr_reg),
          .wr_data(stage_in[stage]),
          .rd_en  (1'b1),
          .rd_addr(rd_ptr),
          .rd_data(delay_rd_data)
      );

      always @(posedge clk) begin
        if (!rst_n) begin
          delay1_reg <= {BEAT_W{1'b0}};
          delay2_reg <= {BEAT_W{1'b0}};
        end else begin
          delay1_reg <= delay_valid_reg ? delay_rd_data : {BEAT_W{1'b0}};
          delay2_reg <= delay1_reg;
        end
      end

      // Generators
      wire [GENS*PARTS*PROD_W-1:0] prod;

      for (gen = 0; gen < GENS; gen = gen + 1) begin : g_gen
        localparam [GEN_SEL_W-1:0] GEN_SEL = gen;
        localparam INDEX = stage * GENS + gen;

        wire start = alloc_valid[stage] && (alloc_gen[stage*GEN_SEL_W+:GEN_SEL_W] == GEN_SEL);
        wire [BANKS*BANK_ADDR_W-1:0] bank_addr;
        wire [BANKS*CSAMPLE_W-1:0] bank_data;

        for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_read
          // Addresses past the bank are masked by the generator
          assign bank_data[bank*CSAMPLE_W+:CSAMPLE_W] =
              bank_word[bank][bank_addr[bank*BANK_ADDR_W+:BANK_ADDR_W]];
        end

        sbd_cfr_gen #(
            .START_DELAY(START_DELAY)
        ) u_gen (
            .clk         (clk),
            .rst_n       (rst_n),
            .start       (start),
            .start_offset(alloc_offset[stage*OFFSET_W+:OFFSET_W]),
            .start_alpha (alloc_alpha[stage*ALPHA_PAIR_W+:ALPHA_PAIR_W]),
            .bank_addr   (bank_addr),
            .bank_data   (bank_data),
            .playing     (gen_playing[INDEX]),
            .tap_valid   (gen_tap_valid[INDEX*BANKS+:BANKS]),
            .prod        (prod[gen*PARTS*PROD_W+:PARTS*PROD_W])
        );
      end

      // Pulse sum, subtraction, rounding and saturation per I or Q part
      wire [BEAT_W-1:0] out_beat;

      for (part = 0; part < PARTS; part = part + 1) begin : g_part
        wire signed [SAMPLE_W-1:0] sample = delay2_reg[part*SAMPLE_W+:SAMPLE_W];

        reg signed [PAIR_W-1:0] pair_reg[0:PAIRS-1];
        reg signed [SUM_W-1:0] sum_reg;
        reg signed [SCALED_W-1:0] scaled_reg;
        reg [SAMPLE_W-1:0] out_reg;

        integer pair;

        always @(posedge clk) begin
          for (pair = 0; pair < PAIRS; pair = pair + 1) begin
            if (!rst_n) begin
              pair_reg[pair] <= {PAIR_W{1'b0}};
            end else begin
              pair_reg[pair] <= $signed(prod[(2*pair*PARTS+part)*PROD_W+:PROD_W]) +
                  $signed(prod[((2*pair+1)*PARTS+part)*PROD_W+:PROD_W]);
            end
          end
        end

        // The rounding half sits below the sample bits, so x * 2^15 + 2^14 is a
        // concatenation and the difference is a single subtraction.
        wire signed [DIFF_W-1:0] rounded_sample = {
          {(DIFF_W - SAMPLE_W - FRAC_W) {sample[SAMPLE_W-1]}}, sample, 1'b1, {(FRAC_W - 1) {1'b0}}
        };

        // The shift by 15 drops the fraction bits of the difference
        /* verilator lint_off UNUSEDSIGNAL */
        wire signed [DIFF_W-1:0] diff = rounded_sample - sum_reg;
        /* verilator lint_on UNUSEDSIGNAL */

        always @(posedge clk) begin
          if (!rst_n) begin
            sum_reg    <= {SUM_W{1'b0}};
            scaled_reg <= {SCALED_W{1'b0}};
          end else begin
            sum_reg    <= pair_reg[0] + pair_reg[1] + pair_reg[2];
            scaled_reg <= diff[DIFF_W-1:FRAC_W];
          end
        end

        // Saturation
        wire scaled_sign = scaled_reg[SCALED_W-1];
        wire [SCALED_W-SAMPLE_W:0] scaled_top = scaled_reg[SCALED_W-1:SAMPLE_W-1];
        wire in_range = (&scaled_top) || !(|scaled_top);
        wire [SAMPLE_W-1:0] saturated = in_range ? scaled_reg[SAMPLE_W-1:0] :
            {scaled_sign, {(SAMPLE_W - 1) {!scaled_sign}}};

        always @(posedge clk) begin
          if (!rst_n) begin
            out_reg <= {SAMPLE_W{1'b0}};
          end else begin
            out_reg <= saturated;
          end
        end

        assign out_beat[part*SAMPLE_W+:SAMPLE_W] = out_reg;
      end

      assign stage_out[stage] = out_beat;
    end
  endgenerate

  assign mid_data = stage_out[0];
  assign m_data   = stage_out[1];

endmodule
