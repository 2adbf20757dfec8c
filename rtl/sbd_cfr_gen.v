// One CFR pulse generator. An allocation loads alpha and the peak offset, and
// the generator then steps one word per cycle through each of the three phase
// banks of the pulse RAM, so that every beat gets its three consecutive taps.
// The words are rotated onto the lanes by the lane of tap 0 and multiplied by
// alpha, and the complex products leave through registers.
`include "sbd_defs.vh"

module sbd_cfr_gen #(
    parameter START_DELAY = 3
) (
    input wire clk,
    input wire rst_n,
    input wire start,
    input wire [$clog2(2*`SBD_LANES)-1:0] start_offset,
    input wire [2*`SBD_ALPHA_W-1:0] start_alpha,
    output wire [`SBD_LANES*$clog2(`SBD_CFR_TAPS/`SBD_LANES+1)-1:0] bank_addr,
    input wire [`SBD_LANES*`SBD_CSAMPLE_W-1:0] bank_data,
    output wire playing,
    output wire [`SBD_LANES-1:0] tap_valid,
    output wire [2*`SBD_LANES*(`SBD_ALPHA_W+`SBD_SAMPLE_W+1)-1:0] prod
);

  localparam LANES = `SBD_LANES;
  localparam BANKS = `SBD_LANES;
  localparam TAPS = `SBD_CFR_TAPS;
  localparam BANK_ADDR_W = $clog2(TAPS / BANKS + 1);
  localparam LANE_W = $clog2(LANES);
  localparam SAMPLE_W = `SBD_SAMPLE_W;
  localparam CSAMPLE_W = `SBD_CSAMPLE_W;
  localparam ALPHA_W = `SBD_ALPHA_W;
  localparam PART_W = ALPHA_W + SAMPLE_W;
  localparam PROD_W = PART_W + 1;
  localparam LAST_BANK = BANKS - 1;
  localparam [BANK_ADDR_W-1:0] ADDR_STEP = 1;

  // Bank 1 holds the last tap, so its last word ends the pulse
  localparam END_BANK = (TAPS - 1) % BANKS;
  localparam END_WORD_INDEX = (TAPS - 1) / BANKS;
  localparam [BANK_ADDR_W-1:0] END_WORD = END_WORD_INDEX[BANK_ADDR_W-1:0];

  // Addresses count up from below zero while the generator waits for the
  // beat of tap 0, and every address outside the bank reads as zero.
  localparam [BANK_ADDR_W-1:0] LOAD_ADDR = (1 << BANK_ADDR_W) - (START_DELAY - 1);

  // Tap 0 falls on sample (offset - 64) of the block, which is lane
  // (offset + 2) mod 3 of beat (offset + 2) / 3 - 22.
  reg [LANE_W-1:0] first_lane;
  reg [LANE_W-1:0] first_beat;

  always @* begin
    case (start_offset)
      3'd0: begin
        first_beat = 2'd0;
        first_lane = 2'd2;
      end
      3'd1: begin
        first_beat = 2'd1;
        first_lane = 2'd0;
      end
      3'd2: begin
        first_beat = 2'd1;
        first_lane = 2'd1;
      end
      3'd3: begin
        first_beat = 2'd1;
        first_lane = 2'd2;
      end
      3'd4: begin
        first_beat = 2'd2;
        first_lane = 2'd0;
      end
      default: begin
        first_beat = 2'd2;
        first_lane = 2'd1;
      end
    endcase
  end

  // Tap counter
  reg playing_reg;
  reg [LANE_W-1:0] phase_reg;
  reg [2*ALPHA_W-1:0] alpha_reg;

  wire [BANK_ADDR_W-1:0] end_addr = bank_addr[END_BANK*BANK_ADDR_W+:BANK_ADDR_W];
  wire last_beat = playing_reg && (end_addr == END_WORD);

  // Alpha is reset because idle generators still multiply it by their zero taps
  always @(posedge clk) begin
    if (!rst_n) begin
      playing_reg <= 1'b0;
      phase_reg   <= {LANE_W{1'b0}};
      alpha_reg   <= {2 * ALPHA_W{1'b0}};
    end else if (start) begin
      playing_reg <= 1'b1;
      phase_reg   <= first_lane;
      alpha_reg   <= start_alpha;
    end else if (last_beat) begin
      playing_reg <= 1'b0;
    end
  end

  // Bank addresses and tap read
  wire [BANKS*CSAMPLE_W-1:0] word;

  genvar i;

  generate
    for (i = 0; i < BANKS; i = i + 1) begin : g_bank
      localparam BANK_SIZE = (TAPS - i + BANKS - 1) / BANKS;
      localparam [BANK_ADDR_W-1:0] BANK_END = BANK_SIZE[BANK_ADDR_W-1:0];
      localparam [LANE_W:0] LAG_LANE = BANKS - i;

      // The bank starts one word later when its tap in the first beat lies
      // before tap 0
      wire lag = ({1'b0, first_lane} >= LAG_LANE);
      wire [BANK_ADDR_W-1:0] load_addr = LOAD_ADDR - {{(BANK_ADDR_W - LANE_W) {1'b0}}, first_beat}
          - {{(BANK_ADDR_W - 1) {1'b0}}, lag};

      reg [BANK_ADDR_W-1:0] addr_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          addr_reg <= {BANK_ADDR_W{1'b0}};
        end else if (start) begin
          addr_reg <= load_addr;
        end else if (playing_reg) begin
          addr_reg <= addr_reg + ADDR_STEP;
        end
      end

      assign bank_addr[i*BANK_ADDR_W+:BANK_ADDR_W] = addr_reg;
      assign tap_valid[i] = playing_reg && (addr_reg < BANK_END);
      assign word[i*CSAMPLE_W+:CSAMPLE_W] = tap_valid[i] ? bank_data[i*CSAMPLE_W+:CSAMPLE_W] :
          {CSAMPLE_W{1'b0}};
    end
  endgenerate

  // Lane rotation, lane l takes bank (l - first_lane) mod 3
  reg [LANES*CSAMPLE_W-1:0] tap_reg;
  reg [LANES*CSAMPLE_W-1:0] tap_next;

  always @* begin
    case (phase_reg)
      2'd1:
      tap_next = {
        word[1*CSAMPLE_W+:CSAMPLE_W], word[0+:CSAMPLE_W], word[LAST_BANK*CSAMPLE_W+:CSAMPLE_W]
      };
      2'd2:
      tap_next = {
        word[0+:CSAMPLE_W], word[LAST_BANK*CSAMPLE_W+:CSAMPLE_W], word[1*CSAMPLE_W+:CSAMPLE_W]
      };
      default: tap_next = word;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tap_reg <= {LANES * CSAMPLE_W{1'b0}};
    end else begin
      tap_reg <= tap_next;
    end
  end

  // Products
  genvar lane;

  wire signed [ALPHA_W-1:0] alpha_i = alpha_reg[0+:ALPHA_W];
  wire signed [ALPHA_W-1:0] alpha_q = alpha_reg[ALPHA_W+:ALPHA_W];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire signed [SAMPLE_W-1:0] tap_i = tap_reg[lane*CSAMPLE_W+:SAMPLE_W];
      wire signed [SAMPLE_W-1:0] tap_q = tap_reg[lane*CSAMPLE_W+SAMPLE_W+:SAMPLE_W];

      reg signed  [  PART_W-1:0] ii_reg;
      reg signed  [  PART_W-1:0] qq_reg;
      reg signed  [  PART_W-1:0] iq_reg;
      reg signed  [  PART_W-1:0] qi_reg;
      reg signed  [  PROD_W-1:0] prod_i_reg;
      reg signed  [  PROD_W-1:0] prod_q_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          ii_reg <= {PART_W{1'b0}};
          qq_reg <= {PART_W{1'b0}};
          iq_reg <= {PART_W{1'b0}};
          qi_reg <= {PART_W{1'b0}};
        end else begin
          ii_reg <= alpha_i * tap_i;
          qq_reg <= alpha_q * tap_q;
          iq_reg <= alpha_i * tap_q;
          qi_reg <= alpha_q * tap_i;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          prod_i_reg <= {PROD_W{1'b0}};
          prod_q_reg <= {PROD_W{1'b0}};
        end else begin
          prod_i_reg <= ii_reg - qq_reg;
          prod_q_reg <= iq_reg + qi_reg;
        end
      end

      assign prod[2*lane*PROD_W+:PROD_W] = prod_i_reg;
      assign prod[(2*lane+1)*PROD_W+:PROD_W] = prod_q_reg;
    end
  endgenerate

  assign playing = playing_reg;

endmodule
