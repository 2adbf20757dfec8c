// One write port, one registered read port
module sbd_ram_1r1w #(
    parameter DEPTH       = 128,
    parameter WIDTH       = 64,
    parameter ADDR_W      = 7,
    parameter READ_ALWAYS = 0
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

`ifdef SBD_ASAP7_MACROS
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_MACRO = (DEPTH * WIDTH > FLOP_MAX_BITS);
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
      // Macro tiling
      localparam MACRO_W = 64;
      localparam MACRO_DEPTH = (DEPTH <= 64) ? 64 : 128;
      localparam MACRO_ADDR_W = (DEPTH <= 64) ? 6 : 7;
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
      localparam ROW_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W - MACRO_ADDR_W : 1;
      localparam PAD_W = COLS * MACRO_W;

      wire [PAD_W-1:0] wr_data_pad;
      wire [PAD_W-1:0] rd_data_row[0:ROWS-1];
      wire [MACRO_ADDR_W-1:0] wr_addr_low;
      wire [MACRO_ADDR_W-1:0] rd_addr_low;
      wire [ROW_W-1:0] wr_row;
      wire [ROW_W-1:0] rd_row;
      reg [ROW_W-1:0] rd_row_reg;

      assign wr_data_pad = {{(PAD_W - WIDTH) {1'b0}}, wr_data};

      if (ADDR_W > MACRO_ADDR_W) begin : g_rows
        assign wr_addr_low = wr_addr[MACRO_ADDR_W-1:0];
        assign rd_addr_low = rd_addr[MACRO_ADDR_W-1:0];
        assign wr_row = wr_addr[ADDR_W-1:MACRO_ADDR_W];
        assign rd_row = rd_addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign wr_addr_low = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign rd_addr_low = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        assign wr_row = {ROW_W{1'b0}};
        assign rd_row = {ROW_W{1'b0}};
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_reg <= rd_row;
        end
      end

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_wr_en = wr_en && (wr_row == row);
        wire row_rd_en = rd_en && (rd_row == row);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (MACRO_DEPTH == 64) begin : g_64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .rdata_out(rd_data_row[row][col*MACRO_W+:MACRO_W]),
                .wen_in   (row_wr_en),
                .ren_in   (row_rd_en),
                .raddr_in (rd_addr_low),
                .waddr_in (wr_addr_low),
                .wdata_in (wr_data_pad[col*MACRO_W+:MACRO_W]),
                .wmask_in ({MACRO_W{1'b1}})
            );
          end else begin : g_128
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .rdata_out(rd_data_row[row][col*MACRO_W+:MACRO_W]),
                .wen_in   (row_wr_en),
                .ren_in   (row_rd_en),
                .raddr_in (rd_addr_low),
                .waddr_in (wr_addr_low),
                .wdata_in (wr_data_pad[col*MACRO_W+:MACRO_W]),
                .wmask_in ({MACRO_W{1'b1}})
            );
          end
        end
      end

      // Pad columns past WIDTH are never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PAD_W-1:0] rd_data_pad = rd_data_row[rd_row_reg];
      /* verilator lint_on UNUSEDSIGNAL */

      // Held read word
      // The macros do not hold rdata_out over an edge with ren_in low, so we
      // keep the last word read and return it until the next enabled edge. A
      // parent that ties rd_en high sets READ_ALWAYS and saves the register.
      if (READ_ALWAYS) begin : g_direct
        assign rd_data = rd_data_pad[WIDTH-1:0];
      end else begin : g_hold
        reg rd_en_reg;
        reg [WIDTH-1:0] hold_reg;

        always @(posedge clk) begin
          rd_en_reg <= rd_en;
          if (rd_en_reg) begin
            hold_reg <= rd_data_pad[WIDTH-1:0];
          end
        end

        assign rd_data = rd_en_reg ? rd_data_pad[WIDTH-1:0] : hold_reg;
      end
    end else begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
