`include "sbd_defs.vh"
`include "sbd_regs.vh"

// Current and previous coefficient vectors of every chain, reset to the
// identity postdistorter. A commit moves the pending vector in and keeps the
// old one for a rollback, which copies it back.
module sbd_coef_store #(
    parameter CHAINS = `SBD_CHAINS
) (
    input wire clk,
    input wire rst_n,
    input wire [`SBD_CHAIN_SEL_W-1:0] chain,
    output wire [`SBD_COEF_VEC_W-1:0] coef,
    input wire commit,
    input wire restore,
    input wire [`SBD_COEF_VEC_W-1:0] pending,
    input wire mem_wr_en,
    input wire [`SBD_CHAIN_SEL_W-1:0] mem_chain,
    input wire [$clog2(`SBD_COEFS)-1:0] mem_index,
    input wire mem_part,
    input wire [`SBD_COEF_W-1:0] mem_wr_data,
    input wire mem_rd_prev,
    output wire [`SBD_COEF_W-1:0] mem_rd_data
);

  localparam CH = CHAINS;
  localparam VEC_W = `SBD_COEF_VEC_W;
  localparam COEF_W = `SBD_COEF_W;
  localparam [COEF_W-1:0] ONE = 1 << `SBD_COEF_FRAC;
  localparam [VEC_W-1:0] IDENTITY = {{(VEC_W - COEF_W) {1'b0}}, ONE};

  wire [CH*VEC_W-1:0] current_all;
  wire [CH*VEC_W-1:0] previous_all;

  genvar k;
  generate
    for (k = 0; k < CH; k = k + 1) begin : g_chain
      reg  [VEC_W-1:0] current_reg;
      reg  [VEC_W-1:0] previous_reg;

      wire             own = chain == k;
      wire             write = mem_wr_en & (mem_chain == k);

      always @(posedge clk) begin
        if (!rst_n) begin
          current_reg  <= IDENTITY;
          previous_reg <= IDENTITY;
        end else if (commit & own) begin
          current_reg  <= pending;
          previous_reg <= current_reg;
        end else if (restore & own) begin
          current_reg <= previous_reg;
        end else if (write) begin
          current_reg[{mem_index, mem_part}*COEF_W+:COEF_W] <= mem_wr_data;
        end
      end

      assign current_all[k*VEC_W+:VEC_W]  = current_reg;
      assign previous_all[k*VEC_W+:VEC_W] = previous_reg;
    end
  endgenerate

  // Vector of the chain in work, and one part for register reads
  wire [VEC_W-1:0] mem_vector = mem_rd_prev ? previous_all[mem_chain*VEC_W+:VEC_W] :
      current_all[mem_chain*VEC_W+:VEC_W];

  assign coef        = current_all[chain*VEC_W+:VEC_W];
  assign mem_rd_data = mem_vector[{mem_index, mem_part}*COEF_W+:COEF_W];

endmodule
