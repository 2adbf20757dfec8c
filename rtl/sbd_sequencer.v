`include "sbd_defs.vh"
`include "sbd_regs.vh"

// Step machine of the adaptation engine. An iteration owns one chain from
// select to the end of decide and walks capture, align, correlate, solve,
// generate, verify, commit, verify and decide, starting each unit with a
// pulse in the first cycle of its state. A stop request or a failed step is
// acted on only where one step hands over to the next, except that a stop
// also ends the waits that a software commit or the hold-off can stretch.
// Once the swap has been requested every way out of the iteration passes the
// rollback states. An iteration that leaves its own uncommitted or rejected
// tables in the shadow bank marks that bank not loaded on its way out. A
// verify try whose feedback was not steady is discarded after its error
// pass under a reason of its own, and after the commit it rolls the
// iteration back.
module sbd_sequencer (
    input wire clk,
    input wire rst_n,
    input wire [`SBD_SEQ_MODE_W-1:0] mode,
    input wire [`SBD_CHAIN_SEL_W-1:0] single_chain,
    input wire [`SBD_CHAINS-1:0] mask,
    input wire cmd_start,
    input wire cmd_stop,
    input wire cmd_init,
    input wire [15:0] settle,
    input wire [`SBD_RETRY_TRIES_W-1:0] tries,
    input wire [`SBD_RETRY_HOLDOFF_W-1:0] holdoff,
    input wire [8:0] commit_lead,
    input wire [15:0] verify_margin,
    input wire [`SBD_BEAT_CNT_W-1:0] beat_count,
    input wire [`SBD_CHAINS-1:0] act_pending,
    input wire [`SBD_CHAINS-1:0] commit_busy,
    output wire [`SBD_SEQ_STEP_W-1:0] step,
    output wire [`SBD_CHAIN_SEL_W-1:0] chain,
    output wire busy,
    output wire stop_pending,
    output wire [`SBD_CHAINS-1:0] skipped,
    output wire [31:0] iter_cycles,
    output wire [`SBD_CHAINS-1:0] owned,
    output wire [`SBD_CHAINS-1:0] commit_lock,
    output wire [`SBD_CHAINS-1:0] capture_window,
    output wire [`SBD_CHAIN_SEL_W-1:0] obs_sel,
    output wire iter_done_event,
    output wire rollback_event,
    output wire skipped_event,
    output wire pivot_fail_event,
    output wire align_fail_event,
    output wire discard_event,
    output wire [2:0] discard_reason,
    output wire cap_start,
    output wire [`SBD_CAP_BEAT_W-1:0] cap_beats,
    output wire cap_verify,
    input wire cap_done,
    input wire cap_discard,
    input wire [1:0] cap_reason,
    output wire align_start,
    output wire align_verify,
    input wire align_done,
    input wire align_fail,
    output wire rd_start,
    output wire [`SBD_RD_INDEX_W-1:0] rd_first,
    output wire [`SBD_RD_INDEX_W-1:0] rd_count,
    output wire corr_start,
    output wire [1:0] corr_op,
    input wire corr_done,
    output wire acc_rd_en,
    output wire [`SBD_ACC_ADDR_W-1:0] acc_rd_addr,
    input wire [`SBD_ACC_DATA_W-1:0] acc_rd_data,
    output wire solve_start,
    input wire solve_done,
    input wire solve_pivot_fail,
    output wire gen_start,
    output wire gen_current,
    input wire gen_done,
    output wire [`SBD_CHAINS-1:0] commit_req,
    output wire [`SBD_BEAT_CNT_W-1:0] commit_beat,
    output wire coef_commit,
    output wire coef_restore,
    output wire [`SBD_CHAINS-1:0] init_done,
    output wire [`SBD_CHAINS-1:0] shadow_drop
);

  localparam CH = `SBD_CHAINS;
  localparam CHAIN_W = `SBD_CHAIN_SEL_W;
  localparam STEP_W = `SBD_SEQ_STEP_W;
  localparam TRIES_W = `SBD_RETRY_TRIES_W;
  localparam TIMER_W = 16;
  localparam STATE_W = 5;

  // A swap has passed the actuator output this many cycles after its pending flag fell
  localparam [TIMER_W-1:0] QUIET_CYCLES = `SBD_ACT_LAT + 5;

  localparam [`SBD_CAP_BEAT_W-1:0] MAIN_BEATS = `SBD_CAP_BEATS;
  localparam [`SBD_CAP_BEAT_W-1:0] VERIFY_BEATS = `SBD_VERIFY_BEATS;
  localparam [`SBD_RD_INDEX_W-1:0] GRAM_FIRST = `SBD_GRAM_FIRST;
  localparam [`SBD_RD_INDEX_W-1:0] GRAM_COUNT = `SBD_GRAM_COUNT;
  localparam [`SBD_RD_INDEX_W-1:0] VERIFY_FIRST = `SBD_VERIFY_FIRST;
  localparam [`SBD_RD_INDEX_W-1:0] VERIFY_COUNT = `SBD_VERIFY_COUNT;
  localparam [`SBD_ACC_ADDR_W-1:0] ACC_E = `SBD_ACC_E;
  localparam [`SBD_ACC_ADDR_W-1:0] ACC_X = `SBD_ACC_X;
  localparam [`SBD_ACC_ADDR_W-1:0] ACC_STEADY = `SBD_ACC_STEADY;
  // Discard reason of an unsteady verify try, after the four capture rules
  localparam [2:0] REASON_UNSTEADY = 3'd4;

  // Capture phases
  localparam [1:0] PHASE_MAIN = 2'd0;
  localparam [1:0] PHASE_BEFORE = 2'd1;
  localparam [1:0] PHASE_AFTER = 2'd2;

  // States
  localparam [STATE_W-1:0] ST_IDLE = 5'd0;
  localparam [STATE_W-1:0] ST_SELECT = 5'd1;
  localparam [STATE_W-1:0] ST_CAP_QUIET = 5'd2;
  localparam [STATE_W-1:0] ST_CAP_RUN = 5'd3;
  localparam [STATE_W-1:0] ST_CAP_HOLDOFF = 5'd4;
  localparam [STATE_W-1:0] ST_ALIGN = 5'd5;
  localparam [STATE_W-1:0] ST_CORRELATE = 5'd6;
  localparam [STATE_W-1:0] ST_SOLVE = 5'd7;
  localparam [STATE_W-1:0] ST_GEN_WAIT = 5'd8;
  localparam [STATE_W-1:0] ST_GEN = 5'd9;
  localparam [STATE_W-1:0] ST_VERIFY_READ = 5'd10;
  localparam [STATE_W-1:0] ST_VERIFY_E = 5'd11;
  localparam [STATE_W-1:0] ST_VERIFY_X = 5'd12;
  localparam [STATE_W-1:0] ST_VERIFY_SUMS = 5'd13;
  localparam [STATE_W-1:0] ST_COMMIT_WAIT = 5'd14;
  localparam [STATE_W-1:0] ST_SWAP = 5'd15;
  localparam [STATE_W-1:0] ST_SWAP_WAIT = 5'd16;
  localparam [STATE_W-1:0] ST_SWAP_SETTLE = 5'd17;
  localparam [STATE_W-1:0] ST_DECIDE = 5'd18;
  localparam [STATE_W-1:0] ST_ROLL_WAIT = 5'd19;
  localparam [STATE_W-1:0] ST_ROLL_SWAP = 5'd20;
  localparam [STATE_W-1:0] ST_ROLL_SWAP_WAIT = 5'd21;
  localparam [STATE_W-1:0] ST_FINISH = 5'd22;
  localparam [STATE_W-1:0] ST_INIT_WAIT = 5'd23;
  localparam [STATE_W-1:0] ST_INIT_GEN = 5'd24;
  localparam [STATE_W-1:0] ST_INIT_SWAP = 5'd25;
  localparam [STATE_W-1:0] ST_INIT_SWAP_WAIT = 5'd26;
  localparam [STATE_W-1:0] ST_INIT_END = 5'd27;
  localparam [STATE_W-1:0] ST_VERIFY_STEADY = 5'd28;

  function automatic [STEP_W-1:0] step_of;
    input [STATE_W-1:0] state;
    input [1:0] phase;
    reg [STEP_W-1:0] verify_step;
    begin
      verify_step = phase == PHASE_BEFORE ? `SBD_STEP_VERIFY_BEFORE : `SBD_STEP_VERIFY_AFTER;
      case (state)
        ST_SELECT: step_of = `SBD_STEP_SELECT;
        ST_CAP_QUIET, ST_CAP_RUN, ST_CAP_HOLDOFF:
        step_of = phase == PHASE_MAIN ? `SBD_STEP_CAPTURE : verify_step;
        ST_ALIGN: step_of = phase == PHASE_MAIN ? `SBD_STEP_ALIGN : verify_step;
        ST_CORRELATE: step_of = `SBD_STEP_CORRELATE;
        ST_SOLVE: step_of = `SBD_STEP_SOLVE;
        ST_GEN_WAIT, ST_GEN: step_of = `SBD_STEP_GENERATE;
        ST_VERIFY_READ, ST_VERIFY_E, ST_VERIFY_X, ST_VERIFY_STEADY, ST_VERIFY_SUMS:
        step_of = verify_step;
        ST_COMMIT_WAIT, ST_SWAP, ST_SWAP_WAIT, ST_SWAP_SETTLE: step_of = `SBD_STEP_COMMIT;
        ST_DECIDE, ST_ROLL_WAIT, ST_ROLL_SWAP, ST_ROLL_SWAP_WAIT: step_of = `SBD_STEP_DECIDE;
        ST_INIT_WAIT, ST_INIT_GEN, ST_INIT_SWAP, ST_INIT_SWAP_WAIT, ST_INIT_END:
        step_of = `SBD_STEP_INIT;
        default: step_of = `SBD_STEP_IDLE;
      endcase
    end
  endfunction

  // Chain after the given one in the mask, cyclic
  function automatic [CHAIN_W-1:0] next_in_mask;
    input [CHAIN_W-1:0] current;
    input [CH-1:0] enabled;
    integer offset;
    reg [CHAIN_W-1:0] candidate;
    reg found;
    begin
      next_in_mask = current;
      found = 1'b0;
      for (offset = 1; offset <= CH; offset = offset + 1) begin
        candidate = current + offset[CHAIN_W-1:0];
        if (!found && enabled[candidate]) begin
          next_in_mask = candidate;
          found = 1'b1;
        end
      end
    end
  endfunction

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg entered_reg;
  reg [1:0] phase_reg;
  reg [1:0] phase_next;
  reg [CHAIN_W-1:0] chain_reg;
  reg [CHAIN_W-1:0] chain_next;
  reg single_reg;
  reg single_next;
  reg stop_reg;
  reg committed_reg;
  reg completed_reg;
  reg rolled_reg;
  reg written_reg;
  reg [TIMER_W-1:0] timer_reg;
  reg [TRIES_W-1:0] tries_left_reg;
  reg [CHAIN_W-1:0] obs_sel_reg;

  wire [CH-1:0] chain_onehot = {{(CH - 1) {1'b0}}, 1'b1} << chain_reg;
  wire chain_pending = act_pending[chain_reg];
  wire chain_commit_busy = commit_busy[chain_reg];
  wire timer_zero = timer_reg == {TIMER_W{1'b0}};
  wire last_try = tries_left_reg <= {{(TRIES_W - 1) {1'b0}}, 1'b1};
  wire verify_phase = phase_reg != PHASE_MAIN;
  wire compare_done;
  wire compare_rollback;
  wire                start_ok = mode == `SBD_SEQ_MODE_SINGLE ||
      (mode == `SBD_SEQ_MODE_CONTINUOUS && mask != {CH{1'b0}});
  wire [CHAIN_W-1:0] first_chain = next_in_mask({CHAIN_W{1'b1}}, mask);
  wire [CHAIN_W-1:0] following_chain = next_in_mask(chain_reg, mask);

  // A capture that fails for good, or an alignment failure, ends the
  // iteration before the commit and rolls it back after it.
  wire [STATE_W-1:0] give_up_state = phase_reg == PHASE_MAIN ? ST_FINISH : ST_DECIDE;

  // Steadiness verdict of a verify try, read in the cycle after its request
  wire unsteady_seen = state_reg == ST_VERIFY_SUMS && acc_rd_data[0];
  wire steady_retry = unsteady_seen && phase_reg == PHASE_BEFORE && !last_try;
  wire steady_gave_up = unsteady_seen && phase_reg == PHASE_BEFORE && last_try;
  wire steady_rolled = unsteady_seen && !steady_retry;

  // Next chain after an iteration: the mode and mask of this cycle apply
  reg finish_idle;

  always @* begin
    finish_idle = 1'b1;
    chain_next  = chain_reg;
    single_next = single_reg;
    if (!stop_reg && !single_reg) begin
      if (mode == `SBD_SEQ_MODE_SINGLE) begin
        finish_idle = 1'b0;
        chain_next  = single_chain;
        single_next = 1'b1;
      end else if (mode == `SBD_SEQ_MODE_CONTINUOUS && mask != {CH{1'b0}}) begin
        finish_idle = 1'b0;
        chain_next  = following_chain;
      end
    end
  end

  wire round_end = finish_idle || single_reg || single_next || chain_next <= chain_reg;

  // Next state
  always @* begin
    state_next = state_reg;
    phase_next = phase_reg;
    case (state_reg)
      ST_IDLE: begin
        if (cmd_init) begin
          state_next = ST_INIT_WAIT;
        end else if (cmd_start && start_ok) begin
          state_next = ST_SELECT;
        end
      end
      ST_SELECT: begin
        if (!entered_reg && timer_zero) begin
          state_next = ST_CAP_QUIET;
          phase_next = PHASE_MAIN;
        end
      end
      ST_CAP_QUIET: begin
        if (!entered_reg && timer_reg == QUIET_CYCLES) begin
          state_next = ST_CAP_RUN;
        end
      end
      ST_CAP_RUN: begin
        if (cap_done) begin
          if (!cap_discard) begin
            state_next = ST_ALIGN;
          end else if (last_try) begin
            state_next = give_up_state;
          end else begin
            state_next = ST_CAP_HOLDOFF;
          end
        end
      end
      ST_CAP_HOLDOFF: begin
        if (!entered_reg && timer_zero) begin
          state_next = ST_CAP_QUIET;
        end
      end
      ST_ALIGN: begin
        if (align_done) begin
          if (align_fail) begin
            state_next = give_up_state;
          end else begin
            state_next = verify_phase ? ST_VERIFY_READ : ST_CORRELATE;
          end
        end
      end
      ST_CORRELATE: begin
        if (corr_done) begin
          state_next = ST_SOLVE;
        end
      end
      ST_SOLVE: begin
        if (solve_done) begin
          state_next = solve_pivot_fail ? ST_FINISH : ST_GEN_WAIT;
        end
      end
      ST_GEN_WAIT: begin
        if (!chain_commit_busy) begin
          state_next = ST_GEN;
        end
      end
      ST_GEN: begin
        if (gen_done) begin
          state_next = ST_CAP_QUIET;
          phase_next = PHASE_BEFORE;
        end
      end
      ST_VERIFY_READ: begin
        if (corr_done) begin
          state_next = ST_VERIFY_E;
        end
      end
      ST_VERIFY_E:      state_next = ST_VERIFY_X;
      ST_VERIFY_X:      state_next = ST_VERIFY_STEADY;
      ST_VERIFY_STEADY: state_next = ST_VERIFY_SUMS;
      ST_VERIFY_SUMS: begin
        if (steady_retry) begin
          state_next = ST_CAP_HOLDOFF;
        end else if (steady_rolled) begin
          state_next = ST_DECIDE;
        end else begin
          state_next = phase_reg == PHASE_BEFORE ? ST_COMMIT_WAIT : ST_DECIDE;
        end
      end
      ST_COMMIT_WAIT: begin
        if (!chain_commit_busy) begin
          state_next = ST_SWAP;
        end
      end
      ST_SWAP:          state_next = ST_SWAP_WAIT;
      ST_SWAP_WAIT: begin
        if (!chain_pending) begin
          state_next = ST_SWAP_SETTLE;
        end
      end
      ST_SWAP_SETTLE: begin
        if (!entered_reg && timer_zero) begin
          state_next = ST_CAP_QUIET;
          phase_next = PHASE_AFTER;
        end
      end
      ST_DECIDE: begin
        if (rolled_reg) begin
          state_next = ST_ROLL_WAIT;
        end else if (compare_done) begin
          state_next = compare_rollback || stop_reg ? ST_ROLL_WAIT : ST_FINISH;
        end
      end
      ST_ROLL_WAIT: begin
        if (!committed_reg) begin
          state_next = ST_FINISH;
        end else if (!chain_commit_busy) begin
          state_next = ST_ROLL_SWAP;
        end
      end
      ST_ROLL_SWAP:     state_next = ST_ROLL_SWAP_WAIT;
      ST_ROLL_SWAP_WAIT: begin
        if (!chain_pending) begin
          state_next = ST_FINISH;
        end
      end
      ST_FINISH: begin
        state_next = finish_idle ? ST_IDLE : ST_SELECT;
      end
      ST_INIT_WAIT: begin
        if (!chain_commit_busy) begin
          state_next = ST_INIT_GEN;
        end
      end
      ST_INIT_GEN: begin
        if (gen_done) begin
          state_next = committed_reg ? ST_INIT_END : ST_INIT_SWAP;
        end
      end
      ST_INIT_SWAP:     state_next = ST_INIT_SWAP_WAIT;
      ST_INIT_SWAP_WAIT: begin
        if (!chain_pending) begin
          state_next = ST_INIT_GEN;
        end
      end
      ST_INIT_END:      state_next = ST_IDLE;
      default:          state_next = ST_IDLE;
    endcase

    // A stop takes effect where one step of an iteration hands over to the next
    if (stop_reg && state_reg != ST_IDLE && state_reg != ST_FINISH && state_next != ST_FINISH &&
        step_of(
            state_reg, phase_reg
        ) != step_of(
            state_next, phase_next
        ) && step_of(
            state_reg, phase_reg
        ) != `SBD_STEP_DECIDE && step_of(
            state_reg, phase_reg
        ) != `SBD_STEP_INIT) begin
      state_next = committed_reg ? ST_ROLL_WAIT : ST_FINISH;
    end

    // A software commit can hold a capture try or generate back for up to
    // 2^31 - 1 beats, and the hold-off before a try can last 65,535 cycles,
    // so a stop leaves these waits at once. The try that was waiting never
    // starts, and a pending software commit still takes its own bank.
    if (stop_reg && (state_reg == ST_CAP_QUIET || state_reg == ST_CAP_HOLDOFF ||
        state_reg == ST_GEN_WAIT)) begin
      state_next = committed_reg ? ST_ROLL_WAIT : ST_FINISH;
    end
  end

  // Events of the step being left
  wire cap_discarded = state_reg == ST_CAP_RUN && cap_done && cap_discard;
  wire cap_gave_up = cap_discarded && last_try;
  wire try_discarded = cap_discarded || unsteady_seen;
  wire gave_up = cap_gave_up || steady_gave_up;
  wire align_failed = state_reg == ST_ALIGN && align_done && align_fail;
  wire pivot_failed = state_reg == ST_SOLVE && solve_done && solve_pivot_fail;
  wire finishing = state_reg == ST_FINISH;

  // State and control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      entered_reg    <= 1'b0;
      phase_reg      <= PHASE_MAIN;
      chain_reg      <= {CHAIN_W{1'b0}};
      single_reg     <= 1'b0;
      stop_reg       <= 1'b0;
      committed_reg  <= 1'b0;
      completed_reg  <= 1'b0;
      rolled_reg     <= 1'b0;
      written_reg    <= 1'b0;
      timer_reg      <= {TIMER_W{1'b0}};
      tries_left_reg <= {TRIES_W{1'b0}};
      obs_sel_reg    <= {CHAIN_W{1'b0}};
    end else begin
      state_reg   <= state_next;
      phase_reg   <= phase_next;
      entered_reg <= state_next != state_reg || phase_next != phase_reg;

      if (cmd_stop && state_reg != ST_IDLE && step_of(state_reg, phase_reg) != `SBD_STEP_INIT) begin
        stop_reg <= 1'b1;
      end

      // Selection of the first chain
      if (state_reg == ST_IDLE) begin
        stop_reg      <= 1'b0;
        committed_reg <= 1'b0;
        if (cmd_init) begin
          chain_reg <= single_chain;
        end else if (cmd_start && start_ok) begin
          single_reg <= mode == `SBD_SEQ_MODE_SINGLE;
          chain_reg  <= mode == `SBD_SEQ_MODE_SINGLE ? single_chain : first_chain;
        end
      end

      // Step timers: settle, quiet, hold-off
      if (state_next == ST_SELECT && state_reg != ST_SELECT) begin
        committed_reg <= 1'b0;
        completed_reg <= 1'b0;
        rolled_reg    <= 1'b0;
        written_reg   <= 1'b0;
      end
      if (state_reg == ST_SELECT && entered_reg) begin
        obs_sel_reg <= chain_reg;
        timer_reg   <= settle;
      end else if (state_reg == ST_CAP_QUIET) begin
        if (entered_reg || chain_pending) begin
          timer_reg <= {TIMER_W{1'b0}};
        end else begin
          timer_reg <= timer_reg + 1'b1;
        end
      end else if (state_reg == ST_CAP_HOLDOFF && entered_reg) begin
        timer_reg <= holdoff;
      end else if (state_reg == ST_SWAP_SETTLE && entered_reg) begin
        timer_reg <= settle;
      end else if (!timer_zero) begin
        timer_reg <= timer_reg - 1'b1;
      end

      // Tries of a capture step
      if (state_next == ST_CAP_QUIET && phase_next != phase_reg) begin
        tries_left_reg <= tries;
      end else if (state_next == ST_CAP_QUIET && state_reg == ST_SELECT) begin
        tries_left_reg <= tries;
      end else if (try_discarded) begin
        tries_left_reg <= tries_left_reg - 1'b1;
      end

      // Outcome of the iteration
      if (((cap_gave_up || align_failed) && verify_phase) || steady_rolled) begin
        rolled_reg <= 1'b1;
      end
      if (state_reg == ST_GEN) begin
        written_reg <= 1'b1;
      end
      if (state_reg == ST_SWAP || state_reg == ST_INIT_SWAP) begin
        committed_reg <= 1'b1;
      end
      if (state_reg == ST_DECIDE && state_next != ST_DECIDE) begin
        completed_reg <= 1'b1;
        rolled_reg    <= rolled_reg | compare_rollback;
      end
      if (state_reg == ST_ROLL_SWAP) begin
        committed_reg <= 1'b0;
        rolled_reg    <= 1'b1;
      end

      // Chain at the end of an iteration
      if (finishing) begin
        chain_reg  <= chain_next;
        single_reg <= single_next;
      end
    end
  end

  // Verify sums, decision, iteration record and swap point
  sbd_sequencer_record u_record (
      .clk             (clk),
      .rst_n           (rst_n),
      .read_e          (state_reg == ST_VERIFY_X),
      .read_x          (state_reg == ST_VERIFY_STEADY),
      .before_swap     (phase_reg == PHASE_BEFORE),
      .acc_rd_data     (acc_rd_data),
      .compare_start   (state_reg == ST_DECIDE && entered_reg && !rolled_reg),
      .verify_margin   (verify_margin),
      .compare_done    (compare_done),
      .compare_rollback(compare_rollback),
      .iteration_start (state_next == ST_SELECT && state_reg != ST_SELECT),
      .iteration_end   (finishing && completed_reg),
      .iter_cycles     (iter_cycles),
      .chain           (chain_reg),
      .gave_up         (gave_up),
      .round_end       (finishing && round_end),
      .skipped         (skipped),
      .beat_count      (beat_count),
      .commit_lead     (commit_lead),
      .commit_beat     (commit_beat)
  );

  // Unit starts, in the first cycle of their state
  wire swap_now = entered_reg &&
      (state_reg == ST_SWAP || state_reg == ST_ROLL_SWAP || state_reg == ST_INIT_SWAP);

  assign cap_start = state_reg == ST_CAP_RUN && entered_reg;
  assign cap_beats = verify_phase ? VERIFY_BEATS : MAIN_BEATS;
  assign cap_verify = verify_phase;
  assign align_start = state_reg == ST_ALIGN && entered_reg;
  assign align_verify = verify_phase;
  assign rd_start = (state_reg == ST_CORRELATE || state_reg == ST_VERIFY_READ) && entered_reg;
  assign rd_first = verify_phase ? VERIFY_FIRST : GRAM_FIRST;
  assign rd_count = verify_phase ? VERIFY_COUNT : GRAM_COUNT;
  assign corr_start = rd_start;
  assign corr_op = verify_phase ? `SBD_CORR_VERIFY : `SBD_CORR_GRAM;
  assign acc_rd_en    = state_reg == ST_VERIFY_E || state_reg == ST_VERIFY_X ||
      state_reg == ST_VERIFY_STEADY;
  assign acc_rd_addr  = state_reg == ST_VERIFY_E ? ACC_E :
      state_reg == ST_VERIFY_X ? ACC_X : ACC_STEADY;
  assign solve_start = state_reg == ST_SOLVE && entered_reg;
  assign gen_start = (state_reg == ST_GEN || state_reg == ST_INIT_GEN) && entered_reg;
  assign gen_current = step_of(state_reg, phase_reg) == `SBD_STEP_INIT;
  assign commit_req = swap_now ? chain_onehot : {CH{1'b0}};
  assign coef_commit = state_reg == ST_SWAP && entered_reg;
  assign coef_restore = state_reg == ST_ROLL_SWAP && entered_reg;
  assign init_done = state_reg == ST_INIT_END ? chain_onehot : {CH{1'b0}};

  // Raised while the chain is still locked, so no software commit can take
  // the bank in the cycle that it is dropped
  wire leaving = state_next == ST_FINISH && state_reg != ST_FINISH;
  assign shadow_drop = leaving && written_reg && !committed_reg ? chain_onehot : {CH{1'b0}};

  // Status, ownership and events
  wire [STEP_W-1:0] step_now = step_of(state_reg, phase_reg);
  wire in_iteration = state_reg != ST_IDLE;
  wire locked = step_now == `SBD_STEP_GENERATE || step_now == `SBD_STEP_VERIFY_BEFORE ||
      step_now == `SBD_STEP_COMMIT || step_now == `SBD_STEP_VERIFY_AFTER ||
      step_now == `SBD_STEP_DECIDE || step_now == `SBD_STEP_INIT;
  wire window = state_reg == ST_CAP_QUIET || state_reg == ST_CAP_RUN;

  assign step             = step_now;
  assign chain            = chain_reg;
  assign busy             = in_iteration;
  assign stop_pending     = stop_reg;
  assign owned            = in_iteration ? chain_onehot : {CH{1'b0}};
  assign commit_lock      = locked ? chain_onehot : {CH{1'b0}};
  assign capture_window   = window ? chain_onehot : {CH{1'b0}};
  assign obs_sel          = obs_sel_reg;
  assign iter_done_event  = finishing && completed_reg;
  assign rollback_event   = finishing && rolled_reg;
  assign skipped_event    = gave_up;
  assign pivot_fail_event = pivot_failed;
  assign align_fail_event = align_failed && !verify_phase;
  assign discard_event    = try_discarded;
  assign discard_reason   = unsteady_seen ? REASON_UNSTEADY : {1'b0, cap_reason};

endmodule
