`timescale 1ns / 10ps
`include "sbd_defs.vh"
`include "sbd_regs.vh"

// Reset from X on the sequencer netlist
module tb_gates_sequencer;

  localparam integer RESET_CYCLES = 4;
  localparam integer IDLE_CYCLES = 64;
  localparam integer CONTROL_W = 56;

  reg                             clk;
  reg                             rst_n;
  reg  [     `SBD_SEQ_MODE_W-1:0] mode;
  reg  [    `SBD_CHAIN_SEL_W-1:0] single_chain;
  reg  [         `SBD_CHAINS-1:0] mask;
  reg                             cmd_start;
  reg                             cmd_stop;
  reg                             cmd_init;
  reg  [                    15:0] settle;
  reg  [  `SBD_RETRY_TRIES_W-1:0] tries;
  reg  [`SBD_RETRY_HOLDOFF_W-1:0] holdoff;
  reg  [                     8:0] commit_lead;
  reg  [                    15:0] verify_margin;
  reg  [     `SBD_BEAT_CNT_W-1:0] beat_count;
  reg  [         `SBD_CHAINS-1:0] act_pending;
  reg  [         `SBD_CHAINS-1:0] commit_busy;
  reg                             cap_done;
  reg                             cap_discard;
  reg  [                     1:0] cap_reason;
  reg                             align_done;
  reg                             align_fail;
  reg                             corr_done;
  reg  [     `SBD_ACC_DATA_W-1:0] acc_rd_data;
  reg                             solve_done;
  reg                             solve_pivot_fail;
  reg                             gen_done;

  wire [     `SBD_SEQ_STEP_W-1:0] step;
  wire [    `SBD_CHAIN_SEL_W-1:0] chain;
  wire                            busy;
  wire                            stop_pending;
  wire [         `SBD_CHAINS-1:0] skipped;
  wire [                    31:0] iter_cycles;
  wire [         `SBD_CHAINS-1:0] owned;
  wire [         `SBD_CHAINS-1:0] commit_lock;
  wire [         `SBD_CHAINS-1:0] capture_window;
  wire [    `SBD_CHAIN_SEL_W-1:0] obs_sel;
  wire                            iter_done_event;
  wire                            rollback_event;
  wire                            skipped_event;
  wire                            pivot_fail_event;
  wire                            align_fail_event;
  wire                            discard_event;
  wire [                     2:0] discard_reason;
  wire                            cap_start;
  wire [     `SBD_CAP_BEAT_W-1:0] cap_beats;
  wire                            cap_verify;
  wire                            align_start;
  wire                            align_verify;
  wire                            rd_start;
  wire [     `SBD_RD_INDEX_W-1:0] rd_first;
  wire [     `SBD_RD_INDEX_W-1:0] rd_count;
  wire                            corr_start;
  wire [                     1:0] corr_op;
  wire                            acc_rd_en;
  wire [     `SBD_ACC_ADDR_W-1:0] acc_rd_addr;
  wire                            solve_start;
  wire                            gen_start;
  wire                            gen_current;
  wire [         `SBD_CHAINS-1:0] commit_req;
  wire [     `SBD_BEAT_CNT_W-1:0] commit_beat;
  wire                            coef_commit;
  wire                            coef_restore;
  wire [         `SBD_CHAINS-1:0] init_done;
  wire [         `SBD_CHAINS-1:0] shadow_drop;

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
      .busy            (busy),
      .stop_pending    (stop_pending),
      .skipped         (skipped),
      .iter_cycles     (iter_cycles),
      .owned           (owned),
      .commit_lock     (commit_lock),
      .capture_window  (capture_window),
      .obs_sel         (obs_sel),
      .iter_done_event (iter_done_event),
      .rollback_event  (rollback_event),
      .skipped_event   (skipped_event),
      .pivot_fail_event(pivot_fail_event),
      .align_fail_event(align_fail_event),
      .discard_event   (discard_event),
      .discard_reason  (discard_reason),
      .cap_start       (cap_start),
      .cap_beats       (cap_beats),
      .cap_verify      (cap_verify),
      .cap_done        (cap_done),
      .cap_discard     (cap_discard),
      .cap_reason      (cap_reason),
      .align_start     (align_start),
      .align_verify    (align_verify),
      .align_done      (align_done),
      .align_fail      (align_fail),
      .rd_start        (rd_start),
      .rd_first        (rd_first),
      .rd_count        (rd_count),
      .corr_start      (corr_start),
      .corr_op         (corr_op),
      .corr_done       (corr_done),
      .acc_rd_en       (acc_rd_en),
      .acc_rd_addr     (acc_rd_addr),
      .acc_rd_data     (acc_rd_data),
      .solve_start     (solve_start),
      .solve_done      (solve_done),
      .solve_pivot_fail(solve_pivot_fail),
      .gen_start       (gen_start),
      .gen_current     (gen_current),
      .gen_done        (gen_done),
      .commit_req      (commit_req),
      .commit_beat     (commit_beat),
      .coef_commit     (coef_commit),
      .coef_restore    (coef_restore),
      .init_done       (init_done),
      .shadow_drop     (shadow_drop)
  );

  // Outputs that steer another block or the host
  wire [CONTROL_W-1:0] control = {
    step,
    chain,
    busy,
    stop_pending,
    skipped,
    owned,
    commit_lock,
    capture_window,
    obs_sel,
    iter_done_event,
    rollback_event,
    skipped_event,
    pivot_fail_event,
    align_fail_event,
    discard_event,
    cap_start,
    cap_verify,
    align_start,
    align_verify,
    rd_start,
    corr_start,
    acc_rd_en,
    solve_start,
    gen_start,
    gen_current,
    commit_req,
    coef_commit,
    coef_restore,
    init_done,
    shadow_drop
  };

  always #1.526 clk = !clk;

  integer cycle;
  integer unknown;
  integer seed;

`include "tb_gates_idle.vh"

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    mode = {`SBD_SEQ_MODE_W{1'bx}};
    single_chain = {`SBD_CHAIN_SEL_W{1'bx}};
    mask = {`SBD_CHAINS{1'bx}};
    cmd_start = 1'bx;
    cmd_stop = 1'bx;
    cmd_init = 1'bx;
    settle = 16'hxxxx;
    tries = {`SBD_RETRY_TRIES_W{1'bx}};
    holdoff = {`SBD_RETRY_HOLDOFF_W{1'bx}};
    commit_lead = 9'hxxx;
    verify_margin = 16'hxxxx;
    beat_count = {`SBD_BEAT_CNT_W{1'bx}};
    act_pending = {`SBD_CHAINS{1'bx}};
    commit_busy = {`SBD_CHAINS{1'bx}};
    cap_done = 1'bx;
    cap_discard = 1'bx;
    cap_reason = 2'bxx;
    align_done = 1'bx;
    align_fail = 1'bx;
    corr_done = 1'bx;
    acc_rd_data = {`SBD_ACC_DATA_W{1'bx}};
    solve_done = 1'bx;
    solve_pivot_fail = 1'bx;
    gen_done = 1'bx;
    unknown = 0;
    seed = 11;

    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // Idle: settings at random, no command, every unit quiet
    mode = $random(seed);
    single_chain = $random(seed);
    mask = $random(seed);
    settle = $random(seed);
    tries = $random(seed);
    holdoff = $random(seed);
    commit_lead = $random(seed);
    verify_margin = $random(seed);
    cmd_start = 1'b0;
    cmd_stop = 1'b0;
    cmd_init = 1'b0;
    beat_count = {`SBD_BEAT_CNT_W{1'b0}};
    act_pending = {`SBD_CHAINS{1'b0}};
    commit_busy = {`SBD_CHAINS{1'b0}};
    cap_done = 1'b0;
    cap_discard = 1'b0;
    cap_reason = 2'd0;
    align_done = 1'b0;
    align_fail = 1'b0;
    corr_done = 1'b0;
    solve_done = 1'b0;
    solve_pivot_fail = 1'b0;
    gen_done = 1'b0;

    check_idle;
    $finish;
  end

endmodule
