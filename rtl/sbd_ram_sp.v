// Single-port RAM with registered read-first output
module sbd_ram_sp #(
    parameter DEPTH  = 2731,
    parameter WIDTH  = 96,
    parameter ADDR_W = 12
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

`ifdef SBD_ASAP7_MACROS
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_MACRO = (DEPTH * WIDTH > FLOP_MAX_BITS);
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
      // Tiled from fakeram7_256x32, which for the capture buffers costs about
      // half the area of fakeram7_2048x39 tiles.
      localparam MACRO_W = 32;
      localparam MACRO_DEPTH = 256;
      localparam MACRO_ADDR_W = 8;
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
      localparam ROW_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W - MACRO_ADDR_W : 1;
      localparam PAD_W = COLS * MACRO_W;

      wire [PAD_W-1:0] wdata_pad;
      wire [PAD_W-1:0] rdata_row[0:ROWS-1];
      wire [MACRO_ADDR_W-1:0] addr_low;
      wire [ROW_W-1:0] row_sel;
      reg [ROW_W-1:0] row_sel_reg;

      assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};

      if (ADDR_W > MACRO_ADDR_W) begin : g_rows
        assign addr_low = addr[MACRO_ADDR_W-1:0];
        assign row_sel  = addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign addr_low = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign row_sel  = {ROW_W{1'b0}};
      end

      always @(posedge clk) begin
        if (en) begin
          row_sel_reg <= row_sel;
        end
      end

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_en = en && (row_sel == row);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          fakeram7_256x32 u_macro (
              .clk   (clk),
              .rd_out(rdata_row[row][col*MACRO_W+:MACRO_W]),
              .we_in (we),
              .ce_in (row_en),
              .addr_in(addr_low),
              .wd_in (wdata_pad[col*MACRO_W+:MACRO_W])
          );
        end
      end

      // Pad columns past WIDTH are never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PAD_W-1:0] rdata_pad = rdata_row[row_sel_reg];
      /* verilator lint_on UNUSEDSIGNAL */

      // Held read word
      // The macros do not hold rd_out over an edge with ce_in low, so we keep
      // the last word read and return it until the next enabled edge.
      reg en_reg;
      reg [WIDTH-1:0] hold_reg;

      always @(posedge clk) begin
        en_reg <= en;
        if (en_reg) begin
          hold_reg <= rdata_pad[WIDTH-1:0];
        end
      end

      assign rdata = en_reg ? rdata_pad[WIDTH-1:0] : hold_reg;
    end else begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          rdata_reg <= mem[addr];
          if (we) begin
            mem[addr] <= wdata;
          end
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
