`include "sbd_defs.vh"
`include "sbd_regs.vh"

// Adaptation engine: the capture, correlation, solver and table generator
// units with the sequencer, the coefficient store and the engine registers.
// The streams and settings of the chain in work come from sbd_engine_select.
module sbd_engine (
    input wire clk,
    input wire rst_n,
    input wire [`SBD_BEAT_CNT_W-1:0] beat_count,
    input wire [`SBD_CHAINS*`SBD_BEAT_W-1:0] dac_data,
    input wire [`SBD_CHAINS-1:0] dac_valid,
    input wire [`SBD_CHAINS*`SBD_BEAT_W-1:0] act_in_data,
    input wire [`SBD_CHAINS-1:0] act_bypass,
    input wire [`SBD_BEAT_W-1:0] s_obs_data,
    input wire s_obs_valid,
    input wire [`SBD_CHAINS*`SBD_TABLES*2*`SBD_TAP_W-1:0] act_taps,
    input wire [`SBD_CHAINS*`SBD_SHIFT_W-1:0] act_shift,
    input wire [`SBD_CHAINS-1:0] act_pending,
    input wire [`SBD_CHAINS-1:0] commit_busy,
    output wire [`SBD_CHAIN_SEL_W-1:0] obs_sel,
    output wire [`SBD_CHAINS-1:0] owned,
    output wire [`SBD_CHAINS-1:0] commit_lock,
    output wire [`SBD_CHAINS-1:0] capture_window,
    output wire [`SBD_CHAINS-1:0] tbl_wr_en,
    output wire [$clog2(`SBD_TABLES)-1:0] tbl_wr_table,
    output wire [`SBD_INDEX_W-1:0] tbl_wr_entry,
    output wire [`SBD_TABLE_WORD_W-1:0] tbl_wr_data,
    output wire [`SBD_CHAINS-1:0] commit_req,
    output wire [`SBD_BEAT_CNT_W-1:0] commit_beat,
    output wire [`SBD_CHAINS-1:0] init_done,
    output wire [`SBD_CHAINS-1:0] shadow_drop,
    output wire [`SBD_IRQ_W-`SBD_IRQ_ITER_DONE-1:0] irq_event,
    input wire [`SBD_APB_ADDR_W-1:0] setup_addr,
    input wire [`SBD_APB_DATA_W-1:0] setup_wdata,
    output wire reg_hit,
    output wire [`SBD_APB_DATA_W-1:0] reg_rdata,
    input wire [`SBD_APB_ADDR_W-1:0] access_addr,
    input wire [`SBD_APB_DATA_W-1:0] access_wdata,
    input wire access_write,
    output wire reg_err,
    input wire reg_wr_en,
    input wire reg_rd_en
);

  localparam CH = `SBD_CHAINS;
  localparam CHAIN_W = `SBD_CHAIN_SEL_W;
  localparam BEAT_W = `SBD_BEAT_W;
  localparam TAPS_W = `SBD_TABLES * 2 * `SBD_TAP_W;
  localparam SHIFT_W = `SBD_SHIFT_W;
  localparam LIMIT_W = `SBD_GAIN_LIMIT_W;
  localparam VEC_W = `SBD_COEF_VEC_W;
  localparam ACC_ADDR_W = `SBD_ACC_ADDR_W;
  localparam ACC_DATA_W = `SBD_ACC_DATA_W;

  // Sequencer
  wire [`SBD_SEQ_MODE_W-1:0] mode;
  wire [CHAIN_W-1:0] seq_chain;
  wire [CH-1:0] mask;
  wire [`SBD_SEQ_ROT_W-1:0] lane_rot;
  wire cmd_start;
  wire cmd_stop;
  wire cmd_init;
  wire [15:0] settle;
  wire [`SBD_RETRY_TRIES_W-1:0] tries;
  wire [`SBD_RETRY_HOLDOFF_W-1:0] holdoff;
  wire [15:0] clip_max;
  wire [31:0] low_power;
  wire [7:0] align_ratio;
  wire [7:0] loading;
  wire [7:0] refine_loading;
  wire [15:0] mu;
  wire [4:0] refine_steps;
  wire [31:0] refine_thresh;
  wire [15:0] verify_margin;
  wire [8:0] commit_lead;
  wire [`SBD_STEADY_RHO_W-1:0] steady_rho;
  wire [CH*LIMIT_W-1:0] gain_limit;

  wire [`SBD_SEQ_STEP_W-1:0] step;
  wire [CHAIN_W-1:0] chain;
  wire busy;
  wire stop_pending;
  wire [CH-1:0] skipped;
  wire [31:0] iter_cycles;
  wire iter_done_event;
  wire rollback_event;
  wire skipped_event;
  wire pivot_fail_event;
  wire align_fail_event;
  wire discard_event;
  wire [2:0] discard_reason;

  wire cap_start;
  wire [`SBD_CAP_BEAT_W-1:0] cap_beats;
  wire cap_verify;
  wire cap_done;
  wire cap_discard;
  wire [1:0] cap_reason;
  wire align_start;
  wire align_verify;
  wire align_done;
  wire align_fail;
  wire rd_start;
  wire [`SBD_RD_INDEX_W-1:0] rd_first;
  wire [`SBD_RD_INDEX_W-1:0] rd_count;
  wire seq_corr_start;
  wire [1:0] seq_corr_op;
  wire corr_done;
  wire seq_acc_rd_en;
  wire [ACC_ADDR_W-1:0] seq_acc_rd_addr;
  wire [ACC_DATA_W-1:0] acc_rd_data;
  wire solve_start;
  wire solve_done;
  wire pivot_fail;
  wire gen_start;
  wire gen_current;
  wire gen_done;
  wire coef_commit;
  wire coef_restore;

  sbd_sequencer u_sequencer (
      .clk             (clk),
      .rst_n           (rst_n),
      .mode            (mode),
      .single_chain    (seq_chain),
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
      .corr_start      (seq_corr_start),
      .corr_op         (seq_corr_op),
      .corr_done       (corr_done),
      .acc_rd_en       (seq_acc_rd_en),
      .acc_rd_addr     (seq_acc_rd_addr),
      .acc_rd_data     (acc_rd_data),
      .solve_start     (solve_start),
      .solve_done      (solve_done),
      .solve_pivot_fail(pivot_fail),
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

  assign irq_event = {
    align_fail_event, pivot_fail_event, skipped_event, rollback_event, iter_done_event
  };

  // Streams and settings of the chain in work
  wire [BEAT_W-1:0] tx_beat;
  wire tx_valid;
  wire [TAPS_W-1:0] taps;
  wire [SHIFT_W-1:0] shift;
  wire [LIMIT_W-1:0] limit;
  wire [VEC_W-1:0] gen_coef;
  wire gen_wr_en;
  wire corr_start;
  wire [1:0] corr_op;
  wire acc_rd_en;
  wire [ACC_ADDR_W-1:0] acc_rd_addr;
  wire solver_corr_start;
  wire [1:0] solver_corr_op;
  wire solver_acc_rd_en;
  wire [ACC_ADDR_W-1:0] solver_acc_rd_addr;
  wire regs_acc_rd_en;
  wire [ACC_ADDR_W-1:0] regs_acc_rd_addr;
  wire [VEC_W-1:0] coef;
  wire [VEC_W-1:0] coef_pending;

  sbd_engine_select u_select (
      .clk               (clk),
      .chain             (chain),
      .dac_data          (dac_data),
      .dac_valid         (dac_valid),
      .act_in_data       (act_in_data),
      .act_bypass        (act_bypass),
      .act_taps          (act_taps),
      .act_shift         (act_shift),
      .gain_limit        (gain_limit),
      .cap_verify        (cap_verify),
      .gen_current       (gen_current),
      .coef              (coef),
      .coef_pending      (coef_pending),
      .gen_wr_en         (gen_wr_en),
      .seq_corr_start    (seq_corr_start),
      .seq_corr_op       (seq_corr_op),
      .seq_acc_rd_en     (seq_acc_rd_en),
      .seq_acc_rd_addr   (seq_acc_rd_addr),
      .solver_corr_start (solver_corr_start),
      .solver_corr_op    (solver_corr_op),
      .solver_acc_rd_en  (solver_acc_rd_en),
      .solver_acc_rd_addr(solver_acc_rd_addr),
      .regs_acc_rd_en    (regs_acc_rd_en),
      .regs_acc_rd_addr  (regs_acc_rd_addr),
      .tx_beat           (tx_beat),
      .tx_valid          (tx_valid),
      .taps              (taps),
      .shift             (shift),
      .limit             (limit),
      .gen_coef          (gen_coef),
      .tbl_wr_en         (tbl_wr_en),
      .corr_start        (corr_start),
      .corr_op           (corr_op),
      .acc_rd_en         (acc_rd_en),
      .acc_rd_addr       (acc_rd_addr)
  );

  // Capture and alignment
  wire [7:0] delay_int;
  wire [15:0] delay_frac;
  wire [71:0] farrow_coef;
  wire [35:0] gain;
  wire [35:0] dc;
  wire [35:0] recip;
  wire [5:0] recip_shift;
  wire pair_valid;
  wire pair_ready;
  wire [`SBD_PAIR_Z_W-1:0] pair_z;
  wire [`SBD_PAIR_Y_W-1:0] pair_y;
  wire pair_last;
  wire mem_rd_en;
  wire mem_sel;
  wire [`SBD_CAP_BEAT_W-1:0] mem_addr;
  wire [BEAT_W-1:0] mem_rd_data;
  wire capture_busy;

  sbd_capture u_capture (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (cap_start),
      .beats       (cap_beats),
      .s_tx_data   (tx_beat),
      .s_tx_valid  (tx_valid),
      .s_obs_data  (s_obs_data),
      .s_obs_valid (s_obs_valid),
      .clip_max    (clip_max),
      .low_power   (low_power),
      .cap_done    (cap_done),
      .cap_discard (cap_discard),
      .cap_reason  (cap_reason),
      .align_start (align_start),
      .align_verify(align_verify),
      .align_ratio (align_ratio),
      .align_done  (align_done),
      .align_fail  (align_fail),
      .delay_int   (delay_int),
      .delay_frac  (delay_frac),
      .farrow_coef (farrow_coef),
      .gain        (gain),
      .dc          (dc),
      .recip       (recip),
      .recip_shift (recip_shift),
      .rd_start    (rd_start),
      .rd_first    (rd_first),
      .rd_count    (rd_count),
      .m_pair_valid(pair_valid),
      .m_pair_ready(pair_ready),
      .m_pair_z    (pair_z),
      .m_pair_y    (pair_y),
      .m_pair_last (pair_last),
      .mem_rd_en   (mem_rd_en),
      .mem_sel     (mem_sel),
      .mem_addr    (mem_addr),
      .mem_rd_data (mem_rd_data),
      .busy        (capture_busy)
  );

  // Coefficients
  wire coef_wr_en;
  wire [CHAIN_W-1:0] coef_chain;
  wire [$clog2(`SBD_COEFS)-1:0] coef_index;
  wire coef_part;
  wire [`SBD_COEF_W-1:0] coef_wr_data;
  wire coef_rd_prev;
  wire [`SBD_COEF_W-1:0] coef_rd_data;

  sbd_coef_store u_coef_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .chain      (chain),
      .coef       (coef),
      .commit     (coef_commit),
      .restore    (coef_restore),
      .pending    (coef_pending),
      .mem_wr_en  (coef_wr_en),
      .mem_chain  (coef_chain),
      .mem_index  (coef_index),
      .mem_part   (coef_part),
      .mem_wr_data(coef_wr_data),
      .mem_rd_prev(coef_rd_prev),
      .mem_rd_data(coef_rd_data)
  );

  // Correlation engine, shared by the sequencer, the solver and register reads
  wire [4:0] vec_addr;
  wire [69:0] vec_data;
  wire [5:0] vec_frac;
  wire corr_busy;

  sbd_correlator u_correlator (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (corr_start),
      .op          (corr_op),
      .taps        (taps),
      .coef        (coef),
      .lane_rot    (lane_rot),
      .steady_rho  (steady_rho),
      .s_pair_valid(pair_valid),
      .s_pair_ready(pair_ready),
      .s_pair_z    (pair_z),
      .s_pair_y    (pair_y),
      .s_pair_last (pair_last),
      .vec_addr    (vec_addr),
      .vec_data    (vec_data),
      .vec_frac    (vec_frac),
      .busy        (corr_busy),
      .done        (corr_done),
      .acc_rd_en   (acc_rd_en),
      .acc_rd_addr (acc_rd_addr),
      .acc_rd_data (acc_rd_data)
  );

  // Solver
  wire solver_busy;
  wire [15:0] unrefined_err;
  wire [`SBD_SOL_ADDR_W-1:0] sol_rd_addr;
  wire [`SBD_SOL_DATA_W-1:0] sol_rd_data;

  sbd_solver u_solver (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (solve_start),
      .loading       (loading),
      .refine_loading(refine_loading),
      .mu            (mu),
      .refine_steps  (refine_steps),
      .refine_thresh (refine_thresh),
      .coef          (coef),
      .coef_pending  (coef_pending),
      .busy          (solver_busy),
      .done          (solve_done),
      .pivot_fail    (pivot_fail),
      .unrefined_err (unrefined_err),
      .acc_rd_en     (solver_acc_rd_en),
      .acc_rd_addr   (solver_acc_rd_addr),
      .acc_rd_data   (acc_rd_data),
      .corr_start    (solver_corr_start),
      .corr_op       (solver_corr_op),
      .corr_done     (corr_done),
      .vec_addr      (vec_addr),
      .vec_data      (vec_data),
      .vec_frac      (vec_frac),
      .sol_rd_addr   (sol_rd_addr),
      .sol_rd_data   (sol_rd_data)
  );

  // Table generator, writing the shadow bank of the chain in work
  wire gen_busy;
  wire [9:0] clamp_count;

  sbd_tablegen u_tablegen (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (gen_start),
      .coef        (gen_coef),
      .taps        (taps),
      .shift       (shift),
      .gain_limit  (limit),
      .busy        (gen_busy),
      .done        (gen_done),
      .tbl_wr_en   (gen_wr_en),
      .tbl_wr_table(tbl_wr_table),
      .tbl_wr_entry(tbl_wr_entry),
      .tbl_wr_data (tbl_wr_data),
      .clamp_count (clamp_count)
  );

  // Unit status that the sequencer does not need
  wire [13:0] unused_status = {capture_busy, corr_busy, solver_busy, gen_busy, clamp_count};

  // Registers
  sbd_engine_regs u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .setup_addr    (setup_addr),
      .setup_wdata   (setup_wdata),
      .hit           (reg_hit),
      .rdata         (reg_rdata),
      .access_addr   (access_addr),
      .access_wdata  (access_wdata),
      .access_write  (access_write),
      .err           (reg_err),
      .wr_en         (reg_wr_en),
      .rd_en         (reg_rd_en),
      .mode          (mode),
      .seq_chain     (seq_chain),
      .mask          (mask),
      .lane_rot      (lane_rot),
      .cmd_start     (cmd_start),
      .cmd_stop      (cmd_stop),
      .cmd_init      (cmd_init),
      .settle        (settle),
      .tries         (tries),
      .holdoff       (holdoff),
      .clip_max      (clip_max),
      .low_power     (low_power),
      .align_ratio   (align_ratio),
      .loading       (loading),
      .refine_loading(refine_loading),
      .mu            (mu),
      .refine_steps  (refine_steps),
      .refine_thresh (refine_thresh),
      .verify_margin (verify_margin),
      .commit_lead   (commit_lead),
      .steady_rho    (steady_rho),
      .gain_limit    (gain_limit),
      .step          (step),
      .status_chain  (chain),
      .busy          (busy),
      .stop_pending  (stop_pending),
      .skipped       (skipped),
      .iter_cycles   (iter_cycles),
      .owned         (owned),
      .discard_event (discard_event),
      .discard_reason(discard_reason),
      .solve_done    (solve_done),
      .pivot_fail    (pivot_fail),
      .unrefined_err (unrefined_err),
      .delay_int     (delay_int),
      .delay_frac    (delay_frac),
      .farrow_coef   (farrow_coef),
      .gain          (gain),
      .dc            (dc),
      .recip         (recip),
      .recip_shift   (recip_shift),
      .cap_rd_en     (mem_rd_en),
      .cap_rd_sel    (mem_sel),
      .cap_rd_addr   (mem_addr),
      .cap_rd_data   (mem_rd_data),
      .acc_rd_en     (regs_acc_rd_en),
      .acc_rd_addr   (regs_acc_rd_addr),
      .acc_rd_data   (acc_rd_data),
      .sol_rd_addr   (sol_rd_addr),
      .sol_rd_data   (sol_rd_data),
      .coef_wr_en    (coef_wr_en),
      .coef_chain    (coef_chain),
      .coef_index    (coef_index),
      .coef_part     (coef_part),
      .coef_wr_data  (coef_wr_data),
      .coef_rd_prev  (coef_rd_prev),
      .coef_rd_data  (coef_rd_data),
      .pending       (coef_pending)
  );

endmodule
