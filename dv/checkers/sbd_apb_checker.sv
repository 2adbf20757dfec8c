// APB4 slave protocol and register map checks at the top level
`include "sbd_defs.vh"

module sbd_apb_checker (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         psel,
    input logic                         penable,
    input logic                         pwrite,
    input logic [  `SBD_APB_ADDR_W-1:0] paddr,
    input logic [  `SBD_APB_DATA_W-1:0] pwdata,
    input logic [`SBD_APB_DATA_W/8-1:0] pstrb,
    input logic [  `SBD_APB_DATA_W-1:0] prdata,
    input logic                         pready,
    input logic                         pslverr,
    input logic                         irq
);

  localparam int WORD_LSB = 2;
  // Gap between TBL_SLOPE and PULSE_ADDR
  localparam logic [`SBD_APB_ADDR_W-1:0] UNMAPPED_ADDR = 16'h001C;

  logic setup;
  logic access;
  logic waiting;
  logic complete;
  logic setup_before;
  logic held_before;
  logic waiting_before;
  logic [`SBD_APB_ADDR_W-1:0] word_addr;

  assign setup = psel && !penable;
  assign access = psel && penable;
  assign waiting = rst_n && access && !pready;
  assign complete = rst_n && access && pready;
  assign word_addr = {paddr[`SBD_APB_ADDR_W-1:WORD_LSB], {WORD_LSB{1'b0}}};

  // Kept through reset on purpose, because a transfer may be held through one
  always_ff @(posedge clk) begin
    setup_before   <= setup;
    held_before    <= access && !pready;
    waiting_before <= waiting;
  end

  // Master behaviour assumed by the slave
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access)
  else $error("setup phase not followed by an access phase");

  a_access_after_setup :
  assert property (@(posedge clk) rst_n && access |-> setup_before || held_before)
  else $error("access phase without a setup phase or a held access phase before it");

  a_wait_held :
  assert property (@(posedge clk) disable iff (!rst_n) waiting |=> access)
  else $error("access phase dropped in its wait state");

  // Every cycle of an access phase against the cycle before, the last reset cycle included
  a_stable_transfer :
  assert property (@(posedge clk) rst_n && access |-> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("transfer changed during its setup or access phase");

  // Reset
  a_no_pready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready)
  else $error("pready high in reset");

  a_no_irq_in_reset :
  assert property (@(posedge clk) !rst_n |-> !irq)
  else $error("irq high in reset");

  // One wait state, in the first cycle of an access phase outside reset that
  // does not directly follow its setup phase
  a_wait_state :
  assert property (@(posedge clk) rst_n |->
      pready == !(access && !setup_before && !waiting_before))
  else $error("pready %0d, setup phase before %0d, wait state before %0d", pready, setup_before,
              waiting_before);

  // Response, only meaningful in the last cycle of the access phase
  a_pslverr_known :
  assert property (@(posedge clk) complete |-> !$isunknown(pslverr))
  else $error("pslverr unknown in access phase");

  a_prdata_known :
  assert property (@(posedge clk) complete && !pwrite |-> !$isunknown(prdata))
  else $error("prdata unknown in access phase of a read");

  a_error_reads_zero :
  assert property (@(posedge clk) complete && !pwrite && pslverr |-> prdata == '0)
  else $error("refused read returned %h", prdata);

  a_partial_write_refused :
  assert property (@(posedge clk) complete && pwrite && !(&pstrb) |-> pslverr)
  else $error("write with pstrb %b accepted", pstrb);

  a_read_only_refused :
  assert property (@(posedge clk) complete && pwrite &&
      (word_addr == `SBD_REG_ID || word_addr == `SBD_REG_BEAT_COUNT) |-> pslverr)
  else $error("write to read-only register %h accepted", paddr);

  a_unmapped_refused :
  assert property (@(posedge clk) complete && word_addr == UNMAPPED_ADDR |-> pslverr)
  else $error("access to unmapped address %h accepted", paddr);

  a_block_id :
  assert property (@(posedge clk) complete && !pwrite && word_addr ==
  `SBD_REG_ID
  |-> prdata == `SBD_BLOCK_ID && !pslverr)
  else $error("ID read returned %h", prdata);

  c_read :
  cover property (@(posedge clk) complete && !pwrite && !pslverr);
  c_write :
  cover property (@(posedge clk) complete && pwrite && !pslverr);
  c_error :
  cover property (@(posedge clk) complete && pslverr);
  c_back_to_back :
  cover property (@(posedge clk) complete ##1 setup);
  c_held_through_reset :
  cover property (@(posedge clk) !rst_n && access ##1 waiting ##1 complete);
  c_irq :
  cover property (@(posedge clk) rst_n && irq);

endmodule
