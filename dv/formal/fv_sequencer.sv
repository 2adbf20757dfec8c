// Iteration time bound of sbd_sequencer with units that answer in time
`include "sbd_defs.vh"
`include "sbd_regs.vh"

module fv_sequencer #(
    parameter int ANSWER = 4,
    parameter int CLEAR = 4,
    parameter int SETTLE_MAX = 3,
    parameter int HOLDOFF_MAX = 3,
    parameter int TRIES_MAX = 2
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [     `SBD_SEQ_MODE_W-1:0] mode,
    input logic [    `SBD_CHAIN_SEL_W-1:0] single_chain,
    input logic [         `SBD_CHAINS-1:0] mask,
    input logic                            cmd_start,
    input logic                            cmd_stop,
    input logic                            cmd_init,
    input logic [                    15:0] settle,
    input logic [  `SBD_RETRY_TRIES_W-1:0] tries,
    input logic [`SBD_RETRY_HOLDOFF_W-1:0] holdoff,
    input logic [                     8:0] commit_lead,
    input logic [                    15:0] verify_margin,
    input logic [     `SBD_BEAT_CNT_W-1:0] beat_count,
    input logic [         `SBD_CHAINS-1:0] act_pending,
    input logic [         `SBD_CHAINS-1:0] commit_busy,
    input logic [         `SBD_CHAINS-1:0] software_commit,
    input logic                            cap_done,
    input logic                            cap_discard,
    input logic [                     1:0] cap_reason,
    input logic                            align_done,
    input logic                            align_fail,
    input logic                            corr_done,
    input logic [     `SBD_ACC_DATA_W-1:0] acc_rd_data,
    input logic                            solve_done,
    input logic                            solve_pivot_fail,
    input logic                            gen_done,
    input logic                            compare_done,
    input logic                            compare_rollback
);

  localparam int CH = `SBD_CHAINS;
  localparam int QUIET = `SBD_ACT_LAT + 5;

  // State encoding of sbd_sequencer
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

  localparam logic [1:0] PHASE_MAIN = 2'd0;
  localparam logic [1:0] PHASE_BEFORE = 2'd1;

  // Longest stay in each kind of state, in cycles
  localparam int UNIT = ANSWER + 1;
  localparam int WAIT = CLEAR + 1;
  localparam int TIMED = SETTLE_MAX + 2;
  localparam int QUIET_STAY = CLEAR + QUIET + 2;
  localparam int HOLD_STAY = HOLDOFF_MAX + 2;
  localparam int TRIES_EFF = TRIES_MAX > 1 ? TRIES_MAX : 1;
  localparam int RETRY = HOLD_STAY + QUIET_STAY + UNIT;
  localparam int CAPTURE = QUIET_STAY + UNIT + (TRIES_EFF - 1) * RETRY;

  // A verify try can also be discarded as unsteady after its error pass and
  // the four single-cycle reads, so a verify retry can take that much longer
  localparam int JUDGE = 2 * UNIT + 4;
  localparam int VERIFY_RETRY = RETRY + JUDGE;
  localparam int VERIFY_CAPTURE = QUIET_STAY + UNIT + (TRIES_EFF - 1) * VERIFY_RETRY;

  // Cycles left after the capture of each phase, and after decide starts
  localparam int TAIL = UNIT + WAIT + 1 + WAIT + 1;
  localparam int REST_AFTER = JUDGE + TAIL;
  localparam int REST_BEFORE = JUDGE + WAIT + 1 + WAIT + TIMED + VERIFY_CAPTURE + REST_AFTER;
  localparam int REST_MAIN = 4 * UNIT + WAIT + VERIFY_CAPTURE + REST_BEFORE;

  // Longest iteration from select to finish, and longest initialise
  localparam int ITERATION_MAX = TIMED + CAPTURE + REST_MAIN;
  localparam int INIT_MAX = 2 * WAIT + 2 * UNIT + 2;

  logic [`SBD_SEQ_STEP_W-1:0] step;
  logic [`SBD_CHAIN_SEL_W-1:0] chain;
  logic [CH-1:0] owned;
  logic [CH-1:0] commit_lock;
  logic [CH-1:0] capture_window;
  logic [CH-1:0] commit_req;
  logic cap_start;
  logic align_start;
  logic corr_start;
  logic solve_start;
  logic gen_start;

  sbd_sequencer dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .mode            (mode),
      .single_chain    (single_chain),
      .mask            (mask),
      .cmd_start       (cmd_start),
      .cmd_stop        (cmd_stop),
      .cmd_init        (cmd_init),
      .settle          (settle),
      .tries           (tries),
      .holdoff         (holdoff),
      .commit_lead     (commit_lead),
      .verify_margin   (verify_margin),
      .beat_count      (beat_count),
      .act_pending     (act_pending),
      .commit_busy     (commit_busy),
      .step            (step),
      .chain           (chain),
      .busy            (),
      .stop_pending    (),
      .skipped         (),
      .iter_cycles     (),
      .owned           (owned),
      .commit_lock     (commit_lock),
      .capture_window  (capture_window),
      .obs_sel         (),
      .iter_done_event (),
      .rollback_event  (),
      .skipped_event   (),
      .pivot_fail_event(),
      .align_fail_event(),
      .discard_event   (),
      .discard_reason  (),
      .cap_start       (cap_start),
      .cap_beats       (),
      .cap_verify      (),
      .cap_done        (cap_done),
      .cap_discard     (cap_discard),
      .cap_reason      (cap_reason),
      .align_start     (align_start),
      .align_verify    (),
      .align_done      (align_done),
      .align_fail      (align_fail),
      .rd_start        (),
      .rd_first        (),
      .rd_count        (),
      .corr_start      (corr_start),
      .corr_op         (),
      .corr_done       (corr_done),
      .acc_rd_en       (),
      .acc_rd_addr     (),
      .acc_rd_data     (acc_rd_data),
      .solve_start     (solve_start),
      .solve_done      (solve_done),
      .solve_pivot_fail(solve_pivot_fail),
      .gen_start       (gen_start),
      .gen_current     (),
      .gen_done        (gen_done),
      .commit_req      (commit_req),
      .commit_beat     (),
      .coef_commit     (),
      .coef_restore    (),
      .init_done       (),
      .shadow_drop     ()
  );

  fv_compare_env compare_env (
      .done    (compare_done),
      .rollback(compare_rollback)
  );

  // Reset first, settings within the stated sizes
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
    assume (settle <= 16'(SETTLE_MAX));
    assume (holdoff <= 16'(HOLDOFF_MAX));
    assume (tries <= 4'(TRIES_MAX));
  end

  // Units
  fv_unit #(.ANSWER(ANSWER)) u_capture (.clk, .rst_n, .start(cap_start), .done(cap_done));
  fv_unit #(.ANSWER(ANSWER)) u_align (.clk, .rst_n, .start(align_start), .done(align_done));
  fv_unit #(.ANSWER(ANSWER)) u_correlate (.clk, .rst_n, .start(corr_start), .done(corr_done));
  fv_unit #(.ANSWER(ANSWER)) u_solve (.clk, .rst_n, .start(solve_start), .done(solve_done));
  fv_unit #(.ANSWER(ANSWER)) u_generate (.clk, .rst_n, .start(gen_start), .done(gen_done));
  fv_unit #(.ANSWER(ANSWER)) u_compare (
      .clk,
      .rst_n,
      .start(dut.u_record.compare_start),
      .done (compare_done)
  );

  // Commit flags of the chains. A swap becomes pending only with a request,
  // software requests never come while the chain is locked or in its
  // capture window, and both flags clear within CLEAR cycles.
  logic [CH-1:0] pending_before;
  logic [CH-1:0] request_before;
  logic [CH-1:0] closed_before;
  logic [7:0] pending_run[CH];
  logic [7:0] busy_run[CH];

  always_ff @(posedge clk) begin
    pending_before <= act_pending;
    request_before <= commit_req | software_commit;
    closed_before  <= commit_lock | capture_window;
    for (int k = 0; k < CH; k++) begin
      pending_run[k] <= act_pending[k] ? pending_run[k] + 8'd1 : 8'd0;
      busy_run[k]    <= commit_busy[k] ? busy_run[k] + 8'd1 : 8'd0;
    end
  end

  always_comb begin
    assume ((software_commit & closed_before) == '0 || first);
    assume ((act_pending & ~pending_before & ~request_before & ~(commit_req | software_commit)) ==
            '0 || first);
    assume ((act_pending & ~commit_busy) == '0);
    for (int k = 0; k < CH; k++) begin
      assume (pending_run[k] < 8'(CLEAR) || !act_pending[k]);
      assume (busy_run[k] < 8'(CLEAR) || !commit_busy[k]);
    end
  end

  // Cycles in the current state, and since the iteration or initialise began
  logic [4:0] state;
  logic [1:0] phase;
  logic [4:0] state_before;
  logic [1:0] phase_before;
  logic running_before;
  logic stop_before;
  logic committed_before;
  logic [7:0] stay_count;
  logic [7:0] stay;
  logic [9:0] age_count;
  logic [9:0] age;

  assign state = dut.state_reg;
  assign phase = dut.phase_reg;
  assign stay = state != state_before ? 8'd0 : stay_count;
  assign age = state != state_before && (state == ST_SELECT || state == ST_INIT_WAIT) ?
      10'd0 : age_count;

  always_ff @(posedge clk) begin
    state_before <= state;
    phase_before <= phase;
    running_before <= rst_n && !first;
    stop_before  <= dut.stop_reg;
    committed_before <= dut.committed_reg;
    stay_count   <= stay == 8'hFF ? stay : stay + 8'd1;
    age_count    <= age == 10'h3FF ? age : age + 10'd1;
  end

  // Longest stay in the current state, and longest time left after it on
  // the path still ahead
  logic [11:0] stay_max;
  logic [11:0] after_capture;
  logic [11:0] retries;
  logic [11:0] retry;
  logic [11:0] judge_retries;
  logic [11:0] rest;

  // Written as conditions rather than a case on the state, which Yosys
  // would turn into a ROM whose contents induction does not hold fixed
  logic stay_timed;
  logic stay_unit;
  logic stay_wait;

  assign stay_timed = state == ST_SELECT || state == ST_SWAP_SETTLE;
  assign stay_unit = state == ST_CAP_RUN || state == ST_ALIGN || state == ST_CORRELATE ||
      state == ST_SOLVE || state == ST_GEN || state == ST_VERIFY_READ || state == ST_DECIDE ||
      state == ST_INIT_GEN;
  assign stay_wait = state == ST_GEN_WAIT || state == ST_COMMIT_WAIT || state == ST_SWAP_WAIT ||
      state == ST_ROLL_WAIT || state == ST_ROLL_SWAP_WAIT || state == ST_INIT_WAIT ||
      state == ST_INIT_SWAP_WAIT;
  assign stay_max = stay_timed ? 12'(TIMED) : state == ST_CAP_QUIET ? 12'(QUIET_STAY) :
      state == ST_CAP_HOLDOFF ? 12'(HOLD_STAY) : stay_unit ? 12'(UNIT) :
      stay_wait ? 12'(WAIT) : 12'd1;

  always_comb begin
    case (phase)
      PHASE_MAIN: after_capture = 12'(REST_MAIN);
      PHASE_BEFORE: after_capture = 12'(REST_BEFORE);
      default: after_capture = 12'(REST_AFTER);
    endcase
  end

  assign retries = dut.tries_left_reg > 4'd1 ? 12'(dut.tries_left_reg - 4'd1) : 12'd0;
  assign retry = phase == PHASE_MAIN ? 12'(RETRY) : 12'(VERIFY_RETRY);
  assign judge_retries = phase == PHASE_MAIN ? 12'd0 : retries * 12'(VERIFY_RETRY);

  always_comb begin
    case (state)
      ST_SELECT: rest = 12'(CAPTURE + REST_MAIN);
      ST_CAP_QUIET: rest = 12'(UNIT) + retries * retry + after_capture;
      ST_CAP_RUN: rest = retries * retry + after_capture;
      ST_CAP_HOLDOFF: rest = 12'(QUIET_STAY + UNIT) + retries * retry + after_capture;
      ST_ALIGN: rest = after_capture - 12'(UNIT) + judge_retries;
      ST_CORRELATE: rest = 12'(REST_MAIN - 2 * UNIT);
      ST_SOLVE: rest = 12'(REST_MAIN - 3 * UNIT);
      ST_GEN_WAIT: rest = 12'(REST_MAIN - 3 * UNIT - WAIT);
      ST_GEN: rest = 12'(VERIFY_CAPTURE + REST_BEFORE);
      ST_VERIFY_READ: rest = after_capture - 12'(2 * UNIT) + judge_retries;
      ST_VERIFY_E: rest = after_capture - 12'(2 * UNIT + 1) + judge_retries;
      ST_VERIFY_X: rest = after_capture - 12'(2 * UNIT + 2) + judge_retries;
      ST_VERIFY_STEADY: rest = after_capture - 12'(2 * UNIT + 3) + judge_retries;
      ST_VERIFY_SUMS: rest = after_capture - 12'(2 * UNIT + 4) + judge_retries;
      ST_COMMIT_WAIT: rest = 12'(WAIT + 1 + TIMED + VERIFY_CAPTURE + REST_AFTER);
      ST_SWAP: rest = 12'(WAIT + TIMED + VERIFY_CAPTURE + REST_AFTER);
      ST_SWAP_WAIT: rest = 12'(TIMED + VERIFY_CAPTURE + REST_AFTER);
      ST_SWAP_SETTLE: rest = 12'(VERIFY_CAPTURE + REST_AFTER);
      ST_DECIDE: rest = 12'(TAIL - UNIT);
      ST_ROLL_WAIT: rest = 12'(1 + WAIT + 1);
      ST_ROLL_SWAP: rest = 12'(WAIT + 1);
      ST_ROLL_SWAP_WAIT: rest = 12'd1;
      ST_INIT_WAIT: rest = 12'(UNIT + 1 + WAIT + UNIT + 1);
      ST_INIT_GEN: rest = dut.committed_reg ? 12'd1 : 12'(1 + WAIT + UNIT + 1);
      ST_INIT_SWAP: rest = 12'(WAIT + UNIT + 1);
      ST_INIT_SWAP_WAIT: rest = 12'(UNIT + 1);
      default: rest = 12'd0;
    endcase
  end

  logic in_iteration;
  logic in_init;
  logic [11:0] left;

  assign in_iteration = state >= ST_SELECT && state <= ST_FINISH;
  assign in_init = state >= ST_INIT_WAIT && state <= ST_INIT_END;
  assign left = stay_max - 12'(stay) + rest;

  // Checks
  logic checking;

  assign checking = rst_n && !first;

  always_comb begin
    // The first cycle of a state is the one that starts its unit
    if (checking && running_before) begin
      a_entered : assert (dut.entered_reg == (state != state_before || phase != phase_before));
    end
    if (checking && (in_iteration || in_init)) begin
      a_stay : assert (12'(stay) < stay_max);
    end
    // A stop leaves the waits before a capture try and before generate
    if (checking && running_before && stop_before && (state_before == ST_CAP_QUIET ||
        state_before == ST_CAP_HOLDOFF || state_before == ST_GEN_WAIT)) begin
      a_stop_wait : assert (state == (committed_before ? ST_ROLL_WAIT : ST_FINISH));
    end
    if (checking && in_iteration) begin
      a_iteration_left : assert (12'(age) + left <= 12'(ITERATION_MAX));
      a_iteration_bound : assert (age < 10'(ITERATION_MAX));
    end
    if (checking && in_init) begin
      a_init_left : assert (12'(age) + left <= 12'(INIT_MAX));
      a_init_bound : assert (age < 10'(INIT_MAX));
    end
  end

endmodule
