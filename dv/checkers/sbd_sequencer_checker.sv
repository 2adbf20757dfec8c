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

// Time in each state of the sequencer, which never waits on its own
module sbd_sequencer_step_checker (
    input logic                            clk,
    input logic                            rst_n,
    input logic [                     4:0] state,
    input logic [                     1:0] phase,
    input logic                            entered,
    input logic                            committed,
    input logic                            stop,
    input logic [    `SBD_CHAIN_SEL_W-1:0] chain,
    input logic [                    15:0] settle,
    input logic [`SBD_RETRY_HOLDOFF_W-1:0] holdoff,
    input logic [         `SBD_CHAINS-1:0] act_pending,
    input logic [         `SBD_CHAINS-1:0] commit_busy,
    input logic                            cap_done,
    input logic                            align_done,
    input logic                            corr_done,
    input logic                            solve_done,
    input logic                            gen_done,
    input logic                            compare_done,
    input logic                            rolled,
    input logic                            unsteady,
    input logic                            last_try,
    input logic                            discard_event,
    input logic [                     2:0] discard_reason,
    input logic                            skipped_event
);

  localparam int QUIET = `SBD_ACT_LAT + 5;

  localparam logic [4:0] ST_IDLE = 5'd0;
  localparam logic [4:0] ST_SELECT = 5'd1;
  localparam logic [4:0] ST_CAP_QUIET = 5'd2;
  localparam logic [4:0] ST_CAP_RUN = 5'd3;
  localparam logic [4:0] ST_CAP_HOLDOFF = 5'd4;
  localparam logic [4:0] ST_ALIGN = 5'd5;
  localparam logic [4:0] ST_CORRELATE = 5'd6;
  localparam logic [4:0] ST_SOLVE = 5'd7;
  localparam logic [4:0] ST_GEN_WAIT = 5'd8;
  localparam logic [4:0] ST_GEN = 5'd9;
  localparam logic [4:0] ST_VERIFY_READ = 5'd10;
  localparam logic [4:0] ST_VERIFY_E = 5'd11;
  localparam logic [4:0] ST_VERIFY_X = 5'd12;
  localparam logic [4:0] ST_VERIFY_SUMS = 5'd13;
  localparam logic [4:0] ST_COMMIT_WAIT = 5'd14;
  localparam logic [4:0] ST_SWAP = 5'd15;
  localparam logic [4:0] ST_SWAP_WAIT = 5'd16;
  localparam logic [4:0] ST_SWAP_SETTLE = 5'd17;
  localparam logic [4:0] ST_DECIDE = 5'd18;
  localparam logic [4:0] ST_ROLL_WAIT = 5'd19;
  localparam logic [4:0] ST_ROLL_SWAP = 5'd20;
  localparam logic [4:0] ST_ROLL_SWAP_WAIT = 5'd21;
  localparam logic [4:0] ST_FINISH = 5'd22;
  localparam logic [4:0] ST_INIT_WAIT = 5'd23;
  localparam logic [4:0] ST_INIT_GEN = 5'd24;
  localparam logic [4:0] ST_INIT_SWAP = 5'd25;
  localparam logic [4:0] ST_INIT_SWAP_WAIT = 5'd26;
  localparam logic [4:0] ST_INIT_END = 5'd27;
  localparam logic [4:0] ST_VERIFY_STEADY = 5'd28;

  localparam logic [1:0] PHASE_BEFORE = 2'd1;
  localparam logic [1:0] PHASE_AFTER = 2'd2;
  localparam logic [2:0] REASON_UNSTEADY = 3'd4;

  logic [4:0] state_before;
  logic [1:0] phase_before;
  logic running_before;
  logic [16:0] stay;
  logic [16:0] timed_limit;
  logic [7:0] calm;
  logic answered;
  logic flag_clear;
  logic single;

  always_ff @(posedge clk) begin
    state_before   <= state;
    phase_before   <= phase;
    running_before <= rst_n;
    stay           <= !rst_n || state != state_before ? 17'd1 : stay + 17'd1;
    if (state != state_before) timed_limit <= 17'(state == ST_CAP_HOLDOFF ? holdoff : settle) + 17'd1;
    calm <= state != ST_CAP_QUIET || entered || act_pending[chain] ? 8'd0 :
        calm == 8'hFF ? calm : calm + 8'd1;
  end

  // Answers the current state waits for
  always_comb begin
    case (state)
      ST_CAP_RUN: answered = cap_done;
      ST_ALIGN: answered = align_done;
      ST_CORRELATE, ST_VERIFY_READ: answered = corr_done;
      ST_SOLVE: answered = solve_done;
      ST_GEN, ST_INIT_GEN: answered = gen_done;
      ST_DECIDE: answered = rolled || compare_done;
      default: answered = 1'b0;
    endcase
  end

  assign flag_clear = (state == ST_GEN_WAIT || state == ST_COMMIT_WAIT ||
      state == ST_INIT_WAIT || (state == ST_ROLL_WAIT && committed)) && !commit_busy[chain] ||
      (state == ST_SWAP_WAIT || state == ST_ROLL_SWAP_WAIT || state == ST_INIT_SWAP_WAIT) &&
      !act_pending[chain];
  assign single = state == ST_VERIFY_E || state == ST_VERIFY_X || state == ST_VERIFY_STEADY ||
      state == ST_VERIFY_SUMS ||
      state == ST_SWAP || state == ST_ROLL_SWAP || state == ST_FINISH || state == ST_INIT_SWAP ||
      state == ST_INIT_END || (state == ST_ROLL_WAIT && !committed);

  a_entered :
  assert property (@(posedge clk) disable iff (!rst_n || !running_before)
      entered == (state != state_before || phase != phase_before))
  else $error("entered flag out of step with the state");

  a_leave_on_answer :
  assert property (@(posedge clk) disable iff (!rst_n) answered |=> state != $past(state))
  else $error("state %0d kept after its unit answered", $past(state));

  a_leave_on_clear :
  assert property (@(posedge clk) disable iff (!rst_n) flag_clear |=> state != $past(state))
  else $error("state %0d kept after its commit flag cleared", $past(state));

  a_single_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) single |=> state != $past(state))
  else $error("state %0d kept for a second cycle", $past(state));

  a_timed_stay :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == ST_SELECT || state == ST_SWAP_SETTLE || state == ST_CAP_HOLDOFF) &&
      state == state_before |-> stay <= timed_limit)
  else $error("state %0d held past its timer", state);

  a_quiet_stay :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_CAP_QUIET |-> calm <= 8'(QUIET))
  else $error("quiet wait held past %0d calm cycles", QUIET);

  a_stop_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == ST_CAP_QUIET || state == ST_CAP_HOLDOFF || state == ST_GEN_WAIT) && stop |=>
      state == ($past(committed) ? ST_ROLL_WAIT : ST_FINISH))
  else $error("stop kept waiting in state %0d", $past(state));

  a_uncommitted :
  assert property (@(posedge clk) disable iff (!rst_n) !(committed && (state == ST_SELECT ||
      (state >= ST_CAP_QUIET && state <= ST_ALIGN && phase != 2'd2) ||
      (state >= ST_CORRELATE && state <= ST_GEN) ||
      ((state >= ST_VERIFY_READ && state <= ST_VERIFY_SUMS || state == ST_VERIFY_STEADY) &&
          phase == PHASE_BEFORE) ||
      state == ST_COMMIT_WAIT || state == ST_SWAP)))
  else $error("committed flag set before the swap");

  // An unsteady verify try is counted under its own reason. Before the
  // commit it is retried while tries are left and gives up after the last,
  // and after the commit it rolls back at once.
  logic verdict;

  assign verdict = state == ST_VERIFY_SUMS && unsteady;

  a_unsteady_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict |-> discard_event && discard_reason == REASON_UNSTEADY)
  else $error("unsteady verify try not counted as an unsteady discard");

  a_unsteady_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      discard_event && discard_reason == REASON_UNSTEADY |-> verdict)
  else $error("unsteady discard counted without an unsteady verify try");

  a_unsteady_retry :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict && phase == PHASE_BEFORE && !last_try && !stop |=> state == ST_CAP_HOLDOFF)
  else $error("unsteady verify try before the commit not retried");

  a_unsteady_gave_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict && phase == PHASE_BEFORE && last_try |-> skipped_event ##1 rolled)
  else $error("last unsteady verify try before the commit not given up");

  a_unsteady_after :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict && phase == PHASE_AFTER |-> !skipped_event ##1 rolled &&
      (state == ST_DECIDE || state == ST_ROLL_WAIT))
  else $error("unsteady verify try after the commit did not roll back at once");

  a_steady_compared :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_VERIFY_SUMS && !unsteady |-> !discard_event)
  else $error("steady verify try counted as a discard");

endmodule

bind sbd_sequencer sbd_sequencer_step_checker u_step_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .state       (state_reg),
    .phase       (phase_reg),
    .entered     (entered_reg),
    .committed   (committed_reg),
    .stop        (stop_reg),
    .chain       (chain_reg),
    .settle      (settle),
    .holdoff     (holdoff),
    .act_pending (act_pending),
    .commit_busy (commit_busy),
    .cap_done    (cap_done),
    .align_done  (align_done),
    .corr_done   (corr_done),
    .solve_done  (solve_done),
    .gen_done    (gen_done),
    .compare_done  (compare_done),
    .rolled        (rolled_reg),
    .unsteady      (acc_rd_data[0]),
    .last_try      (last_try),
    .discard_event (discard_event),
    .discard_reason(discard_reason),
    .skipped_event (skipped_event)
);
