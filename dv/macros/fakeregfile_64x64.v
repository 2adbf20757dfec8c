// Simulation model of the ASAP7 fakeregfile_64x64 macro
// All enables are active high, and a wmask_in bit of 1 lets its data bit be
// written. The read is registered on rclk. As in the platform model, an edge
// with ren_in low leaves rdata_out unknown, which Verilator shows as a wrong
// word that differs at every such edge.
module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        wclk,
    output reg  [63:0] rdata_out,
    input  wire        wen_in,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  reg [63:0] mem[0:63];
  reg [63:0] read_word;
  reg [63:0] stale_edges;

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out   <= mem[raddr_in];
      read_word   <= mem[raddr_in];
      stale_edges <= 64'd0;
    end else begin
`ifdef VERILATOR
      rdata_out   <= ~read_word ^ (stale_edges * 64'h9e3779b97f4a7c15);
      stale_edges <= stale_edges + 64'd1;
`else
      rdata_out <= {64{1'bx}};
`endif
    end
  end

endmodule
