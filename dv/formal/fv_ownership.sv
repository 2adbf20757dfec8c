// Table and commit ownership between software and the adaptation engine
`include "sbd_defs.vh"
`include "sbd_regs.vh"

module fv_ownership (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            psel,
    input logic                            penable,
    input logic                            pwrite,
    input logic [     `SBD_APB_ADDR_W-1:0] paddr,
    input logic [     `SBD_APB_DATA_W-1:0] pwdata,
    input logic [   `SBD_APB_DATA_W/8-1:0] pstrb,
    input logic [         `SBD_CHAINS-1:0] act_pending,
    input logic [         `SBD_CHAINS-1:0] active_bank,
    input logic [         `SBD_CHAINS-1:0] commit_late,
    input logic [`SBD_CHAINS*2*`SBD_CFR_GENS-1:0] gen_busy,
    input logic                            engine_write,
    input logic                            cap_done,
    input logic                            cap_discard,
    input logic                            align_done,
    input logic                            align_fail,
    input logic                            corr_done,
    input logic                            solve_done,
    input logic                            solve_pivot_fail,
    input logic                            gen_done,
    input logic                            compare_done,
    input logic                            compare_rollback,
    input logic [     `SBD_ACC_DATA_W-1:0] acc_rd_data,
    input logic [     `SBD_BEAT_CNT_W-1:0] beat_count
);

  localparam int CH = `SBD_CHAINS;
  localparam int CHAIN_W = `SBD_CHAIN_SEL_W;
  localparam int ADDR_W = `SBD_APB_ADDR_W;
  localparam int DATA_W = `SBD_APB_DATA_W;
  localparam int SHIFT_W = `SBD_SHIFT_W;
  localparam int TAPS_W = `SBD_TABLES * 2 * `SBD_TAP_W;
  localparam int LIMIT_W = `SBD_GAIN_LIMIT_W;
  localparam logic [4:0] ST_CAP_RUN = 5'd3;

  // Sequencer and engine registers
  logic [`SBD_SEQ_MODE_W-1:0] mode;
  logic [CHAIN_W-1:0] seq_chain;
  logic [CH-1:0] mask;
  logic cmd_start;
  logic cmd_stop;
  logic cmd_init;
  logic [15:0] settle;
  logic [`SBD_RETRY_TRIES_W-1:0] tries;
  logic [`SBD_RETRY_HOLDOFF_W-1:0] holdoff;
  logic [8:0] commit_lead;
  logic [15:0] verify_margin;
  logic [CH*LIMIT_W-1:0] gain_limit;
  logic [`SBD_SEQ_STEP_W-1:0] step;
  logic [CHAIN_W-1:0] chain;
  logic busy;
  logic stop_pending;
  logic [CH-1:0] skipped;
  logic [31:0] iter_cycles;
  logic [CH-1:0] owned;
  logic [CH-1:0] commit_lock;
  logic [CH-1:0] capture_window;
  logic [CH-1:0] engine_commit;
  logic [CH-1:0] init_done;
  logic [CH-1:0] shadow_drop;
  logic cap_start;
  logic align_start;
  logic corr_start;
  logic solve_start;
  logic gen_start;
  logic coef_wr_en;
  logic [CHAIN_W-1:0] coef_chain;
  logic [CH-1:0] commit_busy;

  logic [ADDR_W-1:0] engine_setup_addr;
  logic [DATA_W-1:0] engine_setup_wdata;
  logic engine_hit;
  logic [DATA_W-1:0] engine_rdata;
  logic [ADDR_W-1:0] engine_access_addr;
  logic [DATA_W-1:0] engine_access_wdata;
  logic engine_access_write;
  logic engine_err;
  logic engine_wr_en;
  logic engine_rd_en;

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
      .cap_reason      (2'd0),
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
      .commit_req      (engine_commit),
      .commit_beat     (),
      .coef_commit     (),
      .coef_restore    (),
      .init_done       (init_done),
      .shadow_drop     (shadow_drop)
  );

  fv_compare_env compare_env (
      .done    (compare_done),
      .rollback(compare_rollback)
  );

  sbd_engine_regs u_engine_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .setup_addr   (engine_setup_addr),
      .setup_wdata  (engine_setup_wdata),
      .hit          (engine_hit),
      .rdata        (engine_rdata),
      .access_addr  (engine_access_addr),
      .access_wdata (engine_access_wdata),
      .access_write (engine_access_write),
      .err          (engine_err),
      .wr_en        (engine_wr_en),
      .rd_en        (engine_rd_en),
      .mode         (mode),
      .seq_chain    (seq_chain),
      .mask         (mask),
      .lane_rot     (),
      .cmd_start    (cmd_start),
      .cmd_stop     (cmd_stop),
      .cmd_init     (cmd_init),
      .settle       (settle),
      .tries        (tries),
      .holdoff      (holdoff),
      .clip_max     (),
      .low_power    (),
      .align_ratio  (),
      .loading      (),
      .mu           (),
      .refine_steps (),
      .refine_thresh(),
      .verify_margin(verify_margin),
      .commit_lead  (commit_lead),
      .steady_rho   (),
      .gain_limit   (gain_limit),
      .step         (step),
      .status_chain (chain),
      .busy         (busy),
      .stop_pending (stop_pending),
      .skipped      (skipped),
      .iter_cycles  (iter_cycles),
      .owned        (owned),
      .discard_event(1'b0),
      .discard_reason(3'd0),
      .solve_done   (1'b0),
      .pivot_fail   (1'b0),
      .unrefined_err(16'd0),
      .delay_int    (8'd0),
      .delay_frac   (16'd0),
      .farrow_coef  (72'd0),
      .gain         (36'd0),
      .dc           (36'd0),
      .recip        (36'd0),
      .recip_shift  (6'd0),
      .cap_rd_en    (),
      .cap_rd_sel   (),
      .cap_rd_addr  (),
      .cap_rd_data  ('0),
      .acc_rd_en    (),
      .acc_rd_addr  (),
      .acc_rd_data  ('0),
      .sol_rd_addr  (),
      .sol_rd_data  ('0),
      .coef_wr_en   (coef_wr_en),
      .coef_chain   (coef_chain),
      .coef_index   (),
      .coef_part    (),
      .coef_wr_data (),
      .coef_rd_prev (),
      .coef_rd_data ('0),
      .pending      ('0)
  );

  // Register block
  logic [DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic [CH*SHIFT_W-1:0] act_shift;
  logic [CH*TAPS_W-1:0] act_taps;
  logic [CH-1:0] software_commit;
  logic [CH-1:0] software_write;
  logic [CH-1:0] engine_table_write;

  sbd_regs u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .beat_count         (beat_count),
      .s_apb_psel         (psel),
      .s_apb_penable      (penable),
      .s_apb_pwrite       (pwrite),
      .s_apb_paddr        (paddr),
      .s_apb_pwdata       (pwdata),
      .s_apb_pstrb        (pstrb),
      .s_apb_prdata       (prdata),
      .s_apb_pready       (pready),
      .s_apb_pslverr      (pslverr),
      .irq                (),
      .cfr_enable         (),
      .cfr_win            (),
      .cfr_thr1           (),
      .cfr_thr2           (),
      .cfr_gain1          (),
      .cfr_gain2          (),
      .gen_busy           (gen_busy),
      .drop1_inc          ('0),
      .drop2_inc          ('0),
      .pulse_wr_en        (),
      .pulse_addr         (),
      .pulse_wr_data      (),
      .pulse_rd_data      ('0),
      .act_bypass         (),
      .act_shift          (act_shift),
      .act_taps           (act_taps),
      .commit_req         (software_commit),
      .commit_beat        (),
      .commit_lane        (),
      .commit_busy        (commit_busy),
      .active_bank        (active_bank),
      .commit_pending     (act_pending),
      .commit_late        (commit_late),
      .tbl_wr_en          (software_write),
      .tbl_wr_table       (),
      .tbl_wr_entry       (),
      .tbl_wr_data        (),
      .resid_bound_sq     (),
      .resid_inc          ('0),
      .sat_pulse          ('0),
      .owned              (owned),
      .commit_lock        (commit_lock),
      .capture_window     (capture_window),
      .engine_tbl_wr_en   (engine_table_write),
      .init_done          (init_done),
      .shadow_drop        (shadow_drop),
      .engine_irq_event   ('0),
      .engine_setup_addr  (engine_setup_addr),
      .engine_setup_wdata (engine_setup_wdata),
      .engine_hit         (engine_hit),
      .engine_rdata       (engine_rdata),
      .engine_access_addr (engine_access_addr),
      .engine_access_wdata(engine_access_wdata),
      .engine_access_write(engine_access_write),
      .engine_err         (engine_err),
      .engine_wr_en       (engine_wr_en),
      .engine_rd_en       (engine_rd_en)
  );

  // Reset first
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  // APB master: an access phase with the same transfer follows every setup
  // phase and is held while pready is low. In reset the master may drop it.
  logic next_access;
  logic write_before;
  logic [ADDR_W-1:0] addr_before;
  logic [DATA_W-1:0] wdata_before;
  logic [DATA_W/8-1:0] strb_before;

  always_ff @(posedge clk) begin
    next_access  <= psel && (!penable || !pready);
    write_before <= pwrite;
    addr_before  <= paddr;
    wdata_before <= pwdata;
    strb_before  <= pstrb;
  end

  always_comb begin
    if (!first && next_access) begin
      if (rst_n) assume (psel && penable);
      if (psel && penable)
        assume (pwrite == write_before && paddr == addr_before && pwdata == wdata_before &&
                pstrb == strb_before);
    end
    if (!first && !next_access) assume (!(psel && penable));
  end

  // Units, and the table generator writing only while it runs
  fv_unit u_capture (.clk, .rst_n, .start(cap_start), .done(cap_done));
  fv_unit u_align (.clk, .rst_n, .start(align_start), .done(align_done));
  fv_unit u_correlate (.clk, .rst_n, .start(corr_start), .done(corr_done));
  fv_unit u_solve (.clk, .rst_n, .start(solve_start), .done(solve_done));
  fv_unit u_generate (.clk, .rst_n, .start(gen_start), .done(gen_done));
  fv_unit u_compare (.clk, .rst_n, .start(u_sequencer.u_record.compare_start), .done(compare_done));

  assign engine_table_write = engine_write && u_generate.busy ? CH'(1) << chain : '0;

  // The actuator shows a swap as pending from its request until the point
  // has passed, which may take any time
  logic [CH-1:0] pending_before;
  logic [CH-1:0] request;

  assign request = software_commit | engine_commit;

  always_ff @(posedge clk) pending_before <= act_pending;

  always_comb begin
    if (!first) begin
      assume ((request & ~act_pending) == '0);
      assume ((act_pending & ~pending_before & ~request) == '0);
    end
  end

  // Write in the last cycle of its access phase and the resource that it writes
  logic access;
  logic [ADDR_W-1:0] word;
  logic [7:0] page;
  logic [7:0] offset;
  logic on_chain;
  logic [CHAIN_W-1:0] page_chain;
  logic [CHAIN_W-1:0] table_chain;
  logic [CHAIN_W-1:0] memory_chain;
  logic [SHIFT_W-1:0] written_shift;
  logic owned_write;
  logic locked_commit;

  assign access = rst_n && psel && penable && pready && pwrite;
  assign word = {paddr[ADDR_W-1:2], 2'b00};
  assign page = word[15:8];
  assign offset = word[7:0];
  assign on_chain = page >= 8'd1 && page <= 8'(CH);
  assign page_chain = CHAIN_W'(page - 8'd1);
  assign table_chain = u_regs.tbl_chain_reg;
  assign memory_chain = u_engine_regs.mem_chain_reg;
  assign written_shift = pwdata[`SBD_ACT_CTRL_SHIFT_LSB+:SHIFT_W];

  always_comb begin
    owned_write = 1'b0;
    if (word == `SBD_REG_TBL_SLOPE && owned[table_chain]) owned_write = 1'b1;
    if (word == `SBD_REG_MEM_DATA && owned[memory_chain]) owned_write = 1'b1;
    if (on_chain && owned[page_chain]) begin
      if (offset == `SBD_REG_ACT_TAPS || offset == `SBD_REG_GAIN_LIMIT) owned_write = 1'b1;
      if (offset == `SBD_REG_ACT_CTRL && written_shift != act_shift[page_chain*SHIFT_W+:SHIFT_W])
        owned_write = 1'b1;
    end
  end

  assign locked_commit = on_chain && offset == `SBD_REG_COMMIT && commit_lock[page_chain];

  // What a write may change, a cycle later
  logic refused_before;
  logic [CH*SHIFT_W-1:0] shift_before;
  logic [CH*TAPS_W-1:0] taps_before;
  logic [CH*LIMIT_W-1:0] limit_before;
  logic [8:0] table_index_before;
  logic [15:0] memory_word_before;
  logic [CH-1:0] held_before;
  logic [CH-1:0] window_before;
  logic [CHAIN_W-1:0] page_chain_before;
  logic [CH-1:0] held;

  for (genvar k = 0; k < CH; k++) begin : g_held
    assign held[k] = u_regs.g_chain[k].u_chain.commit_held_reg;
  end

  always_ff @(posedge clk) begin
    refused_before     <= access && (owned_write || locked_commit);
    shift_before       <= act_shift;
    taps_before        <= act_taps;
    limit_before       <= gain_limit;
    table_index_before <= u_regs.tbl_index_reg;
    memory_word_before <= u_engine_regs.mem_word_reg;
    held_before        <= held;
    window_before      <= rst_n ? capture_window : '0;
    page_chain_before  <= page_chain;
  end

  // Steps of an iteration before its swap
  logic [4:0] state;
  logic [1:0] phase;
  logic before_swap;

  assign state = u_sequencer.state_reg;
  assign phase = u_sequencer.phase_reg;
  assign before_swap = state == 5'd1 || (state >= 5'd2 && state <= 5'd5 && phase != 2'd2) ||
      (state >= 5'd6 && state <= 5'd9) ||
      ((state >= 5'd10 && state <= 5'd13 || state == 5'd28) && phase == 2'd1) ||
      state == 5'd14 || state == 5'd15;

  // Checks
  logic checking;
  logic capturing;

  assign checking = rst_n && !first;
  assign capturing = u_sequencer.state_reg == ST_CAP_RUN;

  always_comb begin
    if (checking) begin
      // One writer per chain, software outside the locked steps and the engine inside them
      a_software_table_free : assert ((software_write & commit_lock) == '0);
      a_engine_table_locked : assert ((engine_table_write & ~(commit_lock & owned)) == '0);
      a_engine_table_quiet : assert ((engine_table_write & act_pending) == '0);
      a_one_writer : assert ((engine_table_write & software_write) == '0);
      a_coef_free : assert (!coef_wr_en || !owned[coef_chain]);
      a_drop_locked : assert ((shadow_drop & ~commit_lock) == '0);
      a_written_locked :
      assert (!u_sequencer.written_reg || commit_lock != '0 || state == 5'd0 || state == 5'd22);

      // Commits and captures
      a_commit_outside_window : assert ((software_commit & window_before) == '0);
      a_capture_quiet : assert (!capturing || !act_pending[chain]);
      a_capture_no_request :
      assert (!capturing || !software_commit[chain] && !engine_commit[chain]);

      a_uncommitted : assert (!(u_sequencer.committed_reg && before_swap));

      // A held commit waits only for a capture of the chain before generate
      a_held_unlocked : assert ((held & commit_lock) == '0);
      a_held_window : assert ((held & ~window_before) == '0);

      // Writes to what the engine owns
      if (access && owned_write) a_owned_refused : assert (pslverr);
      if (access && locked_commit) a_commit_refused : assert (pslverr);
      if (access && (owned_write || locked_commit)) a_no_coef_write : assert (!coef_wr_en);
      if (refused_before) begin
        a_unchanged_shift : assert (act_shift == shift_before);
        a_unchanged_taps : assert (act_taps == taps_before);
        a_unchanged_limit : assert (gain_limit == limit_before);
        a_unchanged_index : assert (u_regs.tbl_index_reg == table_index_before);
        a_unchanged_memory : assert (u_engine_regs.mem_word_reg == memory_word_before);
        a_no_table_write : assert (software_write == '0);
        a_no_commit :
        assert (held_before[page_chain_before] ||
                !software_commit[page_chain_before] && !held[page_chain_before]);
      end
    end
  end

endmodule
