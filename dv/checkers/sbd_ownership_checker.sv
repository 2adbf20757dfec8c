// Ownership of the chain tables and commits between software and the engine
`include "sbd_defs.vh"
`include "sbd_regs.vh"

module sbd_ownership_checker (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          psel,
    input logic                                          penable,
    input logic                                          pwrite,
    input logic [                   `SBD_APB_ADDR_W-1:0] paddr,
    input logic [                   `SBD_APB_DATA_W-1:0] pwdata,
    input logic                                          pready,
    input logic                                          pslverr,
    input logic [                       `SBD_CHAINS-1:0] owned,
    input logic [                       `SBD_CHAINS-1:0] commit_lock,
    input logic [                       `SBD_CHAINS-1:0] capture_window,
    input logic [                       `SBD_CHAINS-1:0] software_write,
    input logic [                       `SBD_CHAINS-1:0] engine_write,
    input logic [                       `SBD_CHAINS-1:0] software_commit,
    input logic [                       `SBD_CHAINS-1:0] engine_commit,
    input logic [                       `SBD_CHAINS-1:0] commit_pending,
    input logic [                       `SBD_CHAINS-1:0] held,
    input logic [              `SBD_CHAINS*`SBD_SHIFT_W-1:0] act_shift,
    input logic [`SBD_CHAINS*`SBD_TABLES*2*`SBD_TAP_W-1:0] act_taps,
    input logic [         `SBD_CHAINS*`SBD_GAIN_LIMIT_W-1:0] gain_limit,
    input logic [                  `SBD_CHAIN_SEL_W-1:0] table_chain,
    input logic [                                   8:0] table_index,
    input logic [                  `SBD_CHAIN_SEL_W-1:0] memory_chain,
    input logic [                                  15:0] memory_word,
    input logic                                          coef_wr_en,
    input logic [                  `SBD_CHAIN_SEL_W-1:0] coef_chain,
    input logic [                                   4:0] state,
    input logic [                  `SBD_CHAIN_SEL_W-1:0] chain
);

  localparam int CH = `SBD_CHAINS;
  localparam int CHAIN_W = `SBD_CHAIN_SEL_W;
  localparam int SHIFT_W = `SBD_SHIFT_W;
  localparam logic [4:0] ST_CAP_RUN = 5'd3;

  // Last cycle of a write and the resource it changes
  logic access;
  logic [15:0] word;
  logic [7:0] page;
  logic [7:0] offset;
  logic on_chain;
  logic [CHAIN_W-1:0] page_chain;
  logic owned_write;
  logic locked_commit;
  logic refused;

  assign access = psel && penable && pready && pwrite;
  assign word = {paddr[15:2], 2'b00};
  assign page = word[15:8];
  assign offset = word[7:0];
  assign on_chain = page >= 8'd1 && page <= 8'(CH);
  assign page_chain = CHAIN_W'(page - 8'd1);

  always_comb begin
    owned_write = 1'b0;
    if (word == `SBD_REG_TBL_SLOPE && owned[table_chain]) owned_write = 1'b1;
    if (word == `SBD_REG_MEM_DATA && owned[memory_chain]) owned_write = 1'b1;
    if (on_chain && owned[page_chain]) begin
      if (offset == `SBD_REG_ACT_TAPS || offset == `SBD_REG_GAIN_LIMIT) owned_write = 1'b1;
      if (offset == `SBD_REG_ACT_CTRL &&
          pwdata[`SBD_ACT_CTRL_SHIFT_LSB+:SHIFT_W] != act_shift[page_chain*SHIFT_W+:SHIFT_W])
        owned_write = 1'b1;
    end
  end

  assign locked_commit = on_chain && offset == `SBD_REG_COMMIT && commit_lock[page_chain];
  assign refused = access && (owned_write || locked_commit);

  // Capture windows of the cycle before. A reset closes every window, so the
  // last reset cycle reads as closed.
  logic [CH-1:0] window_before;

  always_ff @(posedge clk) window_before <= rst_n ? capture_window : '0;

  // One writer per chain, software outside the locked steps and the engine inside them
  a_software_table_free :
  assert property (@(posedge clk) disable iff (!rst_n) (software_write & commit_lock) == '0)
  else $error("software table write to locked chains %b", software_write & commit_lock);

  a_engine_table_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      (engine_write & ~(commit_lock & owned)) == '0)
  else $error("engine table write outside a locked step");

  a_engine_table_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) (engine_write & commit_pending) == '0)
  else $error("engine table write while a swap is pending");

  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) (engine_write & software_write) == '0)
  else $error("engine and software write the same tables");

  a_coef_free :
  assert property (@(posedge clk) disable iff (!rst_n) coef_wr_en |-> !owned[coef_chain])
  else $error("coefficient write to owned chain %0d", coef_chain);

  // Commits and captures
  a_commit_outside_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      (software_commit & window_before) == '0)
  else $error("software commit issued in a capture window");

  a_capture_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_CAP_RUN |->
      !commit_pending[chain] && !software_commit[chain] && !engine_commit[chain])
  else $error("swap pending or requested during a capture of chain %0d", chain);

  a_held_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) (held & commit_lock) == '0)
  else $error("commit held on a locked chain");

  a_held_window :
  assert property (@(posedge clk) disable iff (!rst_n) (held & ~window_before) == '0)
  else $error("commit held after the capture window");

  // Writes to what the engine owns are refused and change nothing
  a_owned_refused :
  assert property (@(posedge clk) disable iff (!rst_n) access && owned_write |-> pslverr)
  else $error("write to %h accepted while the engine owns it", paddr);

  a_commit_refused :
  assert property (@(posedge clk) disable iff (!rst_n) access && locked_commit |-> pslverr)
  else $error("commit to chain %0d accepted in a locked step", page_chain);

  a_no_coef_write :
  assert property (@(posedge clk) disable iff (!rst_n) refused |-> !coef_wr_en)
  else $error("refused write reached the coefficients");

  a_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n) refused |=>
      $stable(act_shift) && $stable(act_taps) && $stable(gain_limit) && $stable(table_index) &&
      $stable(memory_word) && software_write == '0)
  else $error("refused write changed a setting");

  logic [CHAIN_W-1:0] page_chain_before;
  logic held_before;

  always_ff @(posedge clk) begin
    page_chain_before <= page_chain;
    held_before <= held[page_chain];
  end

  a_no_commit :
  assert property (@(posedge clk) disable iff (!rst_n) refused |=>
      held_before || !software_commit[page_chain_before] && !held[page_chain_before])
  else $error("refused write started a commit");

endmodule

bind sbd_dpd sbd_ownership_checker u_ownership_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .psel           (s_apb_psel),
    .penable        (s_apb_penable),
    .pwrite         (s_apb_pwrite),
    .paddr          (s_apb_paddr),
    .pwdata         (s_apb_pwdata),
    .pready         (s_apb_pready),
    .pslverr        (s_apb_pslverr),
    .owned          (owned),
    .commit_lock    (commit_lock),
    .capture_window (capture_window),
    .software_write (tbl_wr_en),
    .engine_write   (engine_tbl_wr_en),
    .software_commit(commit_req),
    .engine_commit  (engine_commit_req),
    .commit_pending (commit_pending),
    .held           ({u_regs.g_chain[3].u_chain.commit_held_reg,
                      u_regs.g_chain[2].u_chain.commit_held_reg,
                      u_regs.g_chain[1].u_chain.commit_held_reg,
                      u_regs.g_chain[0].u_chain.commit_held_reg}),
    .act_shift      (act_shift),
    .act_taps       (act_taps),
    .gain_limit     (u_engine.gain_limit),
    .table_chain    (u_regs.tbl_chain_reg),
    .table_index    (u_regs.tbl_index_reg),
    .memory_chain   (u_engine.u_regs.mem_chain_reg),
    .memory_word    (u_engine.u_regs.mem_word_reg),
    .coef_wr_en     (u_engine.u_regs.coef_wr_en),
    .coef_chain     (u_engine.u_regs.coef_chain),
    .state          (u_engine.u_sequencer.state_reg),
    .chain          (u_engine.u_sequencer.chain_reg)
);
