`include "sbd_defs.vh"

// CFR pulse RAM of one chain, one flop word per tap, with a read port for
// software and one port per generator. A generator port reads one word of
// each phase bank per cycle, where bank b word w holds tap 3w + b. READERS
// counts the generator ports (both stages) and TAPS the words of the pulse.
module sbd_cfr_pulse #(
    parameter READERS = 2 * `SBD_CFR_GENS,
    parameter TAPS = `SBD_CFR_TAPS
) (
    input wire clk,
    input wire pulse_wr_en,
    input wire [$clog2(TAPS)-1:0] pulse_addr,
    input wire [`SBD_CSAMPLE_W-1:0] pulse_wr_data,
    output wire [`SBD_CSAMPLE_W-1:0] pulse_rd_data,
    input wire [READERS*`SBD_LANES*$clog2(TAPS/`SBD_LANES+1)-1:0] bank_addr,
    output wire [READERS*`SBD_LANES*`SBD_CSAMPLE_W-1:0] bank_data
);

  localparam BANKS = `SBD_LANES;
  localparam TAP_ADDR_W = $clog2(TAPS);
  localparam BANK_WORDS = (TAPS + BANKS - 1) / BANKS;
  localparam BANK_ADDR_W = $clog2(TAPS / BANKS + 1);
  localparam CSAMPLE_W = `SBD_CSAMPLE_W;

  genvar tap;
  genvar bank;
  genvar reader;

  // Tap words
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

  // Phase banks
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

  // Generator ports. Addresses past the bank are masked by the generator.
  generate
    for (reader = 0; reader < READERS; reader = reader + 1) begin : g_reader
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_read
        localparam PORT = reader * BANKS + bank;

        assign bank_data[PORT*CSAMPLE_W+:CSAMPLE_W] =
            bank_word[bank][bank_addr[PORT*BANK_ADDR_W+:BANK_ADDR_W]];
      end
    end
  endgenerate

endmodule
