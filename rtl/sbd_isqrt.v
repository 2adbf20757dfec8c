// Floor square root, one result bit a stage
module sbd_isqrt #(
    parameter IN_W = 36
) (
    input  wire              clk,
    input  wire [  IN_W-1:0] radicand,
    output wire [IN_W/2-1:0] root
);

  localparam integer ROOT_W = IN_W / 2;
  localparam integer REM_W = ROOT_W + 2;

  reg [  IN_W-1:0] rest_reg[0:ROOT_W-1];
  reg [ REM_W-1:0] rem_reg [0:ROOT_W-1];
  reg [ROOT_W-1:0] root_reg[0:ROOT_W-1];

  // Stage k brings down the next two radicand bits and tries a one in the root
  genvar stage;
  generate
    for (stage = 0; stage < ROOT_W; stage = stage + 1) begin : g_stage
      wire [  IN_W-1:0] rest_in;
      wire [ REM_W-3:0] rem_in;
      wire [ROOT_W-1:0] root_in;
      wire [ REM_W-1:0] rem_shift;
      wire [ REM_W-1:0] trial;
      wire              fits;

      if (stage == 0) begin : g_first
        assign rest_in = radicand;
        assign rem_in  = {(REM_W - 2) {1'b0}};
        assign root_in = {ROOT_W{1'b0}};
      end else begin : g_next
        assign rest_in = rest_reg[stage-1];
        assign rem_in  = rem_reg[stage-1][REM_W-3:0];
        assign root_in = root_reg[stage-1];
      end

      assign rem_shift = {rem_in, rest_in[IN_W-1:IN_W-2]};
      assign trial = {root_in, 2'b01};
      assign fits = rem_shift >= trial;

      always @(posedge clk) begin
        rest_reg[stage] <= {rest_in[IN_W-3:0], 2'b00};
        rem_reg[stage]  <= fits ? rem_shift - trial : rem_shift;
        root_reg[stage] <= {root_in[ROOT_W-2:0], fits};
      end
    end
  endgenerate

  assign root = root_reg[ROOT_W-1];

endmodule
