// Simulation model of the ASAP7 fakeram7_256x32 macro
// ce_in and we_in are active high. The read is registered and read-first, so
// a write returns the old word. As in the platform model, an edge with ce_in
// low leaves rd_out unknown, which Verilator shows as a wrong word that
// differs at every such edge.
module fakeram7_256x32 (
    input  wire        clk,
    output reg  [31:0] rd_out,
    input  wire        we_in,
    input  wire        ce_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in
);

  reg [31:0] mem[0:255];
  reg [31:0] read_word;
  reg [31:0] stale_edges;

  always @(posedge clk) begin
    if (ce_in) begin
      rd_out <= mem[addr_in];
      read_word <= mem[addr_in];
      stale_edges <= 32'd0;
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
    end else begin
`ifdef VERILATOR
      rd_out <= ~read_word ^ (stale_edges * 32'h9e3779b9);
      stale_edges <= stale_edges + 32'd1;
`else
      rd_out <= {32{1'bx}};
`endif
    end
  end

endmodule
