// Step order, ownership and table write rules of the adaptation engine
`include "sbd_defs.vh"
`include "sbd_regs.vh"

module sbd_sequencer_checker (
    input logic                        clk,
    input logic                        rst_n,
    input logic [ `SBD_SEQ_STEP_W-1:0] step,
    input logic [`SBD_CHAIN_SEL_W-1:0] chain,
    input logic [     `SBD_CHAINS-1:0] owned,
    input logic [     `SBD_CHAINS-1:0] act_pending,
    input logic [     `SBD_CHAINS-1:0] commit_req,
    input logic [     `SBD_CHAINS-1:0] tbl_wr_en,
    input logic                        gen_done,
    input logic                        coef_commit,
    input logic                        coef_restore
);

  localparam logic [3:0] IDLE = `SBD_STEP_IDLE;
  localparam logic [3:0] SELECT = `SBD_STEP_SELECT;
  localparam logic [3:0] CAPTURE = `SBD_STEP_CAPTURE;
  localparam logic [3:0] ALIGN = `SBD_STEP_ALIGN;
  localparam logic [3:0] CORRELATE = `SBD_STEP_CORRELATE;
  localparam logic [3:0] SOLVE = `SBD_STEP_SOLVE;
  localparam logic [3:0] GENERATE = `SBD_STEP_GENERATE;
  localparam logic [3:0] VERIFY_BEFORE = `SBD_STEP_VERIFY_BEFORE;
  localparam logic [3:0] COMMIT = `SBD_STEP_COMMIT;
  localparam logic [3:0] VERIFY_AFTER = `SBD_STEP_VERIFY_AFTER;
  localparam logic [3:0] DECIDE = `SBD_STEP_DECIDE;
  localparam logic [3:0] INIT = `SBD_STEP_INIT;

  // Steps that may follow each step; any step of an iteration may end it
  // before the commit, and after the commit the way out passes decide.
  function automatic bit allowed(logic [3:0] from, logic [3:0] to);
    case (from)
      IDLE:          return to == SELECT || to == INIT;
      SELECT:        return to == CAPTURE || to == IDLE;
      CAPTURE:       return to == ALIGN || to == IDLE;
      ALIGN:         return to == CORRELATE || to == IDLE;
      CORRELATE:     return to == SOLVE || to == IDLE;
      SOLVE:         return to == GENERATE || to == IDLE;
      GENERATE:      return to == VERIFY_BEFORE || to == IDLE;
      VERIFY_BEFORE: return to == COMMIT || to == DECIDE || to == IDLE;
      COMMIT:        return to == VERIFY_AFTER || to == DECIDE;
      VERIFY_AFTER:  return to == DECIDE;
      DECIDE:        return to == IDLE;
      INIT:          return to == IDLE;
      default:       return 1'b0;
    endcase
  endfunction

  logic [3:0] step_prev;
  logic generated;
  logic swapped;
  logic primed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_prev <= IDLE;
      generated <= 1'b0;
      swapped   <= 1'b0;
      primed    <= 1'b0;
    end else begin
      primed    <= 1'b1;
      step_prev <= step;
      if (step == SELECT || step == IDLE) begin
        generated <= 1'b0;
        swapped   <= 1'b0;
      end
      if (step == GENERATE && gen_done) generated <= 1'b1;
      if (coef_commit) swapped <= 1'b1;
      if (coef_restore) swapped <= 1'b0;
    end
  end

  a_step_order :
  assert property (@(posedge clk) disable iff (!rst_n || !primed) step != step_prev |-> allowed(
      step_prev, step
  ))
  else $error("step %0d follows step %0d", step, step_prev);

  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(owned))
  else $error("chains %b owned at once", owned);

  a_commit_owned :
  assert property (@(posedge clk) disable iff (!rst_n) (commit_req & ~owned) == '0)
  else $error("engine commit for a chain it does not own");

  a_commit_after_generate :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_req != '0 && step == COMMIT |-> generated && coef_commit)
  else $error("engine commit without generated tables");

  a_rollback_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_req != '0 && step == DECIDE |-> swapped && coef_restore)
  else $error("engine swap back without a commit");

  a_commit_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_req != '0 |-> step == COMMIT || step == DECIDE || step == INIT)
  else $error("engine commit in step %0d", step);

  a_verify_after_swap :
  assert property (@(posedge clk) disable iff (!rst_n)
      step == VERIFY_AFTER && step_prev != VERIFY_AFTER |-> swapped && !act_pending[chain])
  else $error("verify after started before the swap had passed");

  a_no_write_to_active :
  assert property (@(posedge clk) disable iff (!rst_n) (tbl_wr_en & act_pending) == '0)
  else $error("engine table write while a swap of that chain is pending");

  a_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n) (tbl_wr_en & ~owned) == '0)
  else $error("engine table write to a chain it does not own");

endmodule

bind sbd_engine sbd_sequencer_checker u_sequencer_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .step        (step),
    .chain       (chain),
    .owned       (owned),
    .act_pending (act_pending),
    .commit_req  (commit_req),
    .tbl_wr_en   (tbl_wr_en),
    .gen_done    (gen_done),
    .coef_commit (coef_commit),
    .coef_restore(coef_restore)
);
