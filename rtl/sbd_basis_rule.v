`include "sbd_defs.vh"

// Basis rule of the taps: order 0 only on the lowest table of a data tap, and
// a table that repeats an (m, l) pair is masked
module sbd_basis_rule (
    input  wire [`SBD_TABLES*4-1:0] taps,
    output reg  [  `SBD_TABLES-1:0] mask,
    output reg  [  `SBD_TABLES-1:0] first
);

  localparam integer TABLES = `SBD_TABLES;
  localparam integer TAP_W = `SBD_TAP_W;
  localparam integer TAP_FIELD_W = 2 * TAP_W;

  integer table_num;
  integer lower;

  always @(*) begin
    for (table_num = 0; table_num < TABLES; table_num = table_num + 1) begin
      mask[table_num]  = 1'b0;
      first[table_num] = 1'b1;
      for (lower = 0; lower < table_num; lower = lower + 1) begin
        if (taps[lower*TAP_FIELD_W+:TAP_FIELD_W] == taps[table_num*TAP_FIELD_W+:TAP_FIELD_W]) begin
          mask[table_num] = 1'b1;
        end
        if (taps[lower*TAP_FIELD_W+:TAP_W] == taps[table_num*TAP_FIELD_W+:TAP_W]) begin
          first[table_num] = 1'b0;
        end
      end
    end
  end

endmodule
